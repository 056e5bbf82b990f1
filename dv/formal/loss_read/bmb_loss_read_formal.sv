// Proof harness of the loss counters' read and clear (bmb_loss_counters)
module bmb_loss_read_formal
  import bmb_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [    Lanes-1:0]             drop_valid_i,
    input logic [    Lanes-1:0][PixelBits-1:0] drop_pixel_i,
    input logic                             clip_valid_i,
    input clip_rpt_t                        clip_i,
    input logic [PixelBits-1:0]             read_pixel_i,
    input logic                             read_clear_i
);

  localparam bmb_cfg_t Cfg = CfgSmall;
  localparam logic [LossBits-1:0] LossMax = '1;
  localparam int unsigned Slots = 3;

  typedef logic [31:0] total_t;

  logic [LossBits-1:0] read_count;

  bmb_loss_counters #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drop_valid_i(drop_valid_i),
      .drop_pixel_i(drop_pixel_i),
      .clip_valid_i(clip_valid_i),
      .clip_i      (clip_i),
      .read_pixel_i(read_pixel_i),
      .read_clear_i(read_clear_i),
      .read_count_o(read_count)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // A lane drops only accepted events, so a drop names a pixel of the build
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      assume (!drop_valid_i[lane] || (32'(drop_pixel_i[lane]) < Cfg.Pixels));
    end
  end

  // Tracked pixel, any pixel of the build. It is a flop without reset that holds its value,
  // so the solver picks it once for the whole trace.
  logic [PixelBits-1:0] track;

  always_ff @(posedge clk_i) begin
    track <= track;
  end

  always_comb begin
    assume (32'(track) < Cfg.Pixels);
  end

  // Amounts reported for the tracked pixel, delayed by the two stages in front of the
  // counter. The balance is the sum of the delayed amounts minus the sum of the values that
  // clearing reads returned. We keep the difference in one register rather than the two
  // sums, because the solver then needs no reasoning across two adders (with two sums yices
  // ran for ten minutes at this size without an answer). Both are taken modulo 2^32.
  total_t reported;
  total_t reported_d1;
  total_t reported_d2;
  total_t balance_q;
  total_t base;
  total_t count;
  logic   cleared;
  logic   saturated_q;

  always_comb begin
    reported = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (drop_valid_i[lane] && (drop_pixel_i[lane] == track)) begin
        reported += total_t'(1);
      end
    end
    if (clip_valid_i && (clip_i.pixel == track)) begin
      reported += total_t'(clip_i.count);
    end
  end

  assign count = total_t'(u_dut.count_q[track[clog2(Cfg.Pixels)-1:0]]);
  assign cleared = read_clear_i && (read_pixel_i == track);
  assign base = cleared ? '0 : count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_d1 <= '0;
      reported_d2 <= '0;
      balance_q   <= '0;
      saturated_q <= 1'b0;
    end else begin
      reported_d1 <= reported;
      reported_d2 <= reported_d1;
      balance_q   <= balance_q + reported_d2 - (cleared ? total_t'(read_count) : '0);
      saturated_q <= saturated_q || (base + reported_d2 > total_t'(LossMax));
    end
  end

  // Properties. A clear with no update of the pixel leaves zero, and the read port shows the
  // counter of the pixel it names, or zero for a pixel outside the build.
  logic cleared_alone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_alone_q <= 1'b0;
    end else begin
      cleared_alone_q <= cleared && (reported_d2 == '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (saturated_q || (balance_q == count));
      assert (!cleared_alone_q || (count == '0));
      assert (read_count == ((32'(read_pixel_i) < Cfg.Pixels)
          ? LossBits'(u_dut.count_q[read_pixel_i[clog2(Cfg.Pixels)-1:0]]) : '0));
    end
  end

  // Invariants for the induction step: the report and update registers hold exactly the
  // tracked amounts of the two delay stages, and the updates name distinct pixels
  total_t staged_report;
  total_t staged_update;

  always_comb begin
    staged_report = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (u_dut.drop_valid[lane] && (u_dut.drop_pixel[lane] == track)) begin
        staged_report += total_t'(1);
      end
    end
    if (u_dut.clip_valid && (u_dut.clip_pixel == track)) begin
      staged_report += total_t'(u_dut.clip_count);
    end

    staged_update = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (u_dut.slot_valid[slot] && (u_dut.slot_pixel[slot] == track)) begin
        staged_update += total_t'(u_dut.slot_amount[slot]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (reported_d1 == staged_report);
      assert (reported_d2 == staged_update);
      for (int lane = 0; lane < Lanes; lane++) begin
        assert (!u_dut.drop_valid[lane] || (32'(u_dut.drop_pixel[lane]) < Cfg.Pixels));
      end
      assert (!u_dut.clip_valid || (32'(u_dut.clip_pixel) < Cfg.Pixels));
      for (int slot = 0; slot < Slots; slot++) begin
        assert (!u_dut.slot_valid[slot] || (32'(u_dut.slot_pixel[slot]) < Cfg.Pixels));
        for (int other = slot + 1; other < Slots; other++) begin
          assert (!(u_dut.slot_valid[slot] && u_dut.slot_valid[other]
                    && (u_dut.slot_pixel[slot] == u_dut.slot_pixel[other])));
        end
      end
    end
  end

endmodule

// One event lane of the ingress. The port register (stage 1) feeds the parity, pixel and
// window-length checks, stage 2 reads the pixel's window table entry and measures the time
// against both windows, and stage 3 applies the phase from the sequencer and builds the
// increment. Accepted increments go through a skid buffer and a FIFO to the accumulator, and
// an accepted increment that finds the skid buffer full is dropped and reported.
module bmb_ingress_lane
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type phase_t = bmb_pkg::phase_t,
    parameter type inc_req_t = bmb_pkg::inc_req_t,
    parameter type win_entry_t = bmb_pkg::win_entry_t,
    parameter int unsigned FifoDepth = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [   TimeBits:0] window_ticks_i,
    input  logic                       ev_valid_i,
    input  logic       [PixelBits-1:0] ev_pixel_i,
    input  logic       [ TimeBits-1:0] ev_time_i,
    input  logic                       ev_parity_i,
    output logic       [PixelBits-1:0] win_pixel_o,
    input  win_entry_t                 win_i,
    input  phase_t                     phase_i,
    output logic                       inc_valid_o,
    output inc_req_t                   inc_o,
    input  logic                       inc_ready_i,
    output logic                       rej_parity_o,
    output logic                       rej_pixel_o,
    output logic                       rej_window_o,
    output logic                       rej_phase_o,
    output logic                       rej_fine_o,
    output logic                       accepted_o,
    output logic                       dropped_o,
    output logic       [PixelBits-1:0] drop_pixel_o,
    output logic       [          1:0] busy_o
);

  localparam int unsigned CoarseShift = clog2(Cfg.CoarseBins);
  localparam int unsigned FineShift = clog2(Cfg.FineBins);
  localparam int unsigned TickShift = clog2(Cfg.FineBinTicks);
  localparam int unsigned WindowShift = FineShift + TickShift;
  localparam int unsigned CounterShift = clog2(CountersPerWord);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned OccupancyBits = clog2(FifoDepth + SkidDepth + 1);
  localparam logic [PixelBits:0] PixelLimit = (PixelBits + 1)'(Cfg.Pixels);
  localparam int unsigned HalfCoarse = 0;
  localparam int unsigned HalfFine = 1;

  typedef enum logic [2:0] {
    CheckPass   = 3'd0,
    CheckParity = 3'd1,
    CheckPixel  = 3'd2,
    CheckWindow = 3'd3,
    CheckPhase  = 3'd4,
    CheckFine   = 3'd5
  } check_e;

  // Stage 1: port register
  logic                   s1_valid;
  logic   [PixelBits-1:0] s1_pixel;
  logic   [ TimeBits-1:0] s1_time;
  logic                   s1_parity;
  check_e                 s1_check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid  <= 1'b0;
      s1_pixel  <= '0;
      s1_time   <= '0;
      s1_parity <= 1'b0;
    end else begin
      s1_valid  <= ev_valid_i;
      s1_pixel  <= ev_pixel_i;
      s1_time   <= ev_time_i;
      s1_parity <= ev_parity_i;
    end
  end

  always_comb begin
    if (^{s1_pixel, s1_time, s1_parity}) begin
      s1_check = CheckParity;
    end else if ({1'b0, s1_pixel} >= PixelLimit) begin
      s1_check = CheckPixel;
    end else if ({1'b0, s1_time} >= window_ticks_i) begin
      s1_check = CheckWindow;
    end else begin
      s1_check = CheckPass;
    end
  end

  // Stage 2: window table read and window match
  logic                               s2_valid;
  logic   [PixelBits-1:0]             s2_pixel;
  logic   [ TimeBits-1:0]             s2_time;
  check_e                             s2_check;
  logic   [          1:0][TimeBits:0] s2_offset;
  logic   [          1:0]             s2_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
      s2_pixel <= '0;
      s2_time  <= '0;
      s2_check <= CheckPass;
    end else begin
      s2_valid <= s1_valid;
      s2_pixel <= s1_pixel;
      s2_time  <= s1_time;
      s2_check <= s1_check;
    end
  end

  assign win_pixel_o = s2_pixel;

  // The offset keeps a borrow bit on top, so a time below the base shows as a large offset
  always_comb begin
    for (int window = 0; window < 2; window++) begin
      s2_offset[window] = {1'b0, s2_time} - {1'b0, win_i.base[window]};
      s2_in_window[window] = win_i.win_valid[window]
                           && (s2_offset[window][TimeBits:WindowShift] == '0);
    end
  end

  // Stage 3: phase check and increment
  logic                                    s3_valid;
  logic   [  PixelBits-1:0]                s3_pixel;
  logic   [CoarseShift-1:0]                s3_bin;
  check_e                                  s3_check;
  logic   [            1:0]                s3_in_window;
  logic   [            1:0][FineShift-1:0] s3_offset;
  logic   [    TagBits-1:0]                s3_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid     <= 1'b0;
      s3_pixel     <= '0;
      s3_bin       <= '0;
      s3_check     <= CheckPass;
      s3_in_window <= '0;
      s3_offset    <= '0;
      s3_tag       <= '0;
    end else begin
      s3_valid     <= s2_valid;
      s3_pixel     <= s2_pixel;
      s3_bin       <= s2_time[TimeBits-1-:CoarseShift];
      s3_check     <= s2_check;
      s3_in_window <= s2_in_window;
      s3_offset[0] <= s2_offset[0][WindowShift-1:TickShift];
      s3_offset[1] <= s2_offset[1][WindowShift-1:TickShift];
      s3_tag       <= win_i.tag;
    end
  end

  logic           phase_open;
  logic           phase_fine;
  logic     [1:0] window_hit;
  logic           fine_window;
  check_e         s3_verdict;
  inc_req_t       request;
  logic           accept;
  logic           skid_ready;
  logic           push;
  logic           drop;

  assign phase_open  = phase_i.accept && (phase_i.phase inside {PhaseCoarse, PhaseFine});
  assign phase_fine  = phase_i.phase == PhaseFine;
  assign window_hit  = s3_in_window & {2{s3_tag == phase_i.tag}};

  // Window 0 wins when both match
  assign fine_window = !window_hit[0];

  always_comb begin
    if (s3_check != CheckPass) begin
      s3_verdict = s3_check;
    end else if (!phase_open) begin
      s3_verdict = CheckPhase;
    end else if (phase_fine && (window_hit == '0)) begin
      s3_verdict = CheckFine;
    end else begin
      s3_verdict = CheckPass;
    end
  end

  always_comb begin
    request = '0;
    request.pixel = s3_pixel;
    request.tag = phase_i.tag;
    if (phase_fine) begin
      request.half = 1'(HalfFine);
      request.word = WordMaxBits'({fine_window, s3_offset[fine_window][FineShift-1:CounterShift]});
      request.counter = s3_offset[fine_window][CounterShift-1:0];
    end else begin
      request.half = 1'(HalfCoarse);
      request.word = WordMaxBits'(s3_bin[CoarseShift-1:CounterShift]);
      request.counter = s3_bin[CounterShift-1:0];
    end
  end

  // Drop when the skid buffer cannot take the request. Valid is gated with ready so the
  // channel never withdraws an offered transfer.
  assign accept = s3_valid && (s3_verdict == CheckPass);
  assign push   = accept && skid_ready;
  assign drop   = accept && !skid_ready;

  // Outcome strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rej_parity_o <= 1'b0;
      rej_pixel_o  <= 1'b0;
      rej_window_o <= 1'b0;
      rej_phase_o  <= 1'b0;
      rej_fine_o   <= 1'b0;
      accepted_o   <= 1'b0;
      dropped_o    <= 1'b0;
      drop_pixel_o <= '0;
    end else begin
      rej_parity_o <= s3_valid && (s3_verdict == CheckParity);
      rej_pixel_o  <= s3_valid && (s3_verdict == CheckPixel);
      rej_window_o <= s3_valid && (s3_verdict == CheckWindow);
      rej_phase_o  <= s3_valid && (s3_verdict == CheckPhase);
      rej_fine_o   <= s3_valid && (s3_verdict == CheckFine);
      accepted_o   <= accept;
      dropped_o    <= drop;
      drop_pixel_o <= s3_pixel;
    end
  end

  // Skid buffer and FIFO
  logic     skid_valid;
  inc_req_t skid_data;
  logic     fifo_ready;

  bmb_skid #(
      .T(inc_req_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (skid_ready),
      .in_data_i  (request),
      .out_valid_o(skid_valid),
      .out_ready_i(fifo_ready),
      .out_data_o (skid_data)
  );

  logic [clog2(FifoDepth + 1)-1:0] fifo_count;

  // The FIFO's storage view is for wrappers that scan it, and the lane has no use for it
  /* verilator lint_off PINCONNECTEMPTY */
  bmb_fifo #(
      .T    (inc_req_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_valid),
      .in_ready_o (fifo_ready),
      .in_data_i  (skid_data),
      .out_valid_o(inc_valid_o),
      .out_ready_i(inc_ready_i),
      .out_data_o (inc_o),
      .count_o    (fifo_count),
      .entries_o  (),
      .rd_ptr_o   (),
      .wr_ptr_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Occupancy per half
  logic [1:0][OccupancyBits-1:0] occupancy;
  logic                          pop;

  assign pop = inc_valid_o && inc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        occupancy[half] <= occupancy[half]
                         + OccupancyBits'(push && (request.half == 1'(half)))
                         - OccupancyBits'(pop && (inc_o.half == 1'(half)));
      end
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      busy_o[half] = occupancy[half] != '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned CheckStage = 3;

  // An event at the ports is judged against phase_i exactly CheckStage cycles later. Events
  // presented during reset are never seen, so the check starts CheckStage cycles after it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, 1
  ) && $past(
      rst_ni, 2
  ) && $past(
      rst_ni, CheckStage
  ) |-> s3_valid == $past(
      ev_valid_i, CheckStage
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_o && !inc_ready_i |=>
                   inc_valid_o && $stable(
      inc_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> skid_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && drop));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(occupancy[0]) + 32'(occupancy[1]) <= FifoDepth + SkidDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> occupancy[inc_o.half] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(fifo_count) <= 32'(occupancy[0]) + 32'(occupancy[1]));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {rej_parity_o, rej_pixel_o, rej_window_o, rej_phase_o, rej_fine_o, accepted_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped_o |-> accepted_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && phase_fine |-> window_hit != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_o |->
                   32'(inc_o.pixel) < Cfg.Pixels);

  // Shadow of the accepted requests, oldest at index 0. An accepted request enters when the
  // lane holds fewer than LaneCapacity requests and is dropped otherwise.
  localparam int unsigned LaneCapacity = FifoDepth + SkidDepth;

  logic                     enter;
  inc_req_t                 shadow_q [LaneCapacity + 1];
  logic [OccupancyBits-1:0] shadow_count_q;
  logic [31:0]              accepted_count_q, dropped_count_q, forwarded_count_q;
  logic                     stalled_q;

  assign enter = accept && (32'(shadow_count_q) < LaneCapacity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q    <= '0;
      accepted_count_q  <= '0;
      dropped_count_q   <= '0;
      forwarded_count_q <= '0;
      stalled_q         <= 1'b0;
    end else begin
      shadow_count_q    <= shadow_count_q + OccupancyBits'(enter) - OccupancyBits'(pop);
      accepted_count_q  <= accepted_count_q + 32'(accepted_o);
      dropped_count_q   <= dropped_count_q + 32'(dropped_o);
      forwarded_count_q <= forwarded_count_q + 32'(pop);
      stalled_q         <= (shadow_count_q != '0) && !inc_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LaneCapacity; slot++) begin
      if (pop) begin
        shadow_q[slot] <= shadow_q[slot + 1];
      end
    end
    if (enter) begin
      shadow_q[shadow_count_q - OccupancyBits'(pop)] <= request;
    end
  end

  // Order kept, nothing lost or duplicated, accepted equals forwarded plus dropped plus held
  // (dv/formal/ingress_lane)
  a_shadow_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   32'(shadow_count_q) <= LaneCapacity);
  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            inc_valid_o |-> shadow_count_q != '0 && inc_o == shadow_q[0]);
  a_drop_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                drop == (accept && 32'(shadow_count_q) == LaneCapacity));
  a_accounting: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 accepted_count_q + 32'(accepted_o)
                                 == dropped_count_q + 32'(dropped_o) + forwarded_count_q
                                  + 32'(shadow_count_q));
  a_no_stall: assert property (@(posedge clk_i) disable iff (!rst_ni) stalled_q |-> inc_valid_o);
`endif

endmodule

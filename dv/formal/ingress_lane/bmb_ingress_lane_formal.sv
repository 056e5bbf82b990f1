// Proof harness of one ingress lane (bmb_ingress_lane)
module bmb_ingress_lane_formal
  import bmb_pkg::*;
#(
    parameter int unsigned FifoDepth = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [  TimeBits:0]  window_ticks_i,
    input logic                 ev_valid_i,
    input logic [PixelBits-1:0] ev_pixel_i,
    input logic [ TimeBits-1:0] ev_time_i,
    input logic                 ev_parity_i,
    input win_entry_t           win_i,
    input phase_t               phase_i,
    input logic                 inc_ready_i
);

  localparam int unsigned Capacity = FifoDepth + 2;
  localparam int unsigned CountBits = $clog2(Capacity + 1);
  localparam int unsigned PtrBits = (FifoDepth > 1) ? $clog2(FifoDepth) : 1;

  logic [PixelBits-1:0] win_pixel;
  logic                 inc_valid;
  inc_req_t             inc;
  logic                 rej_parity, rej_pixel, rej_window, rej_phase, rej_fine;
  logic                 accepted;
  logic                 dropped;
  logic [PixelBits-1:0] drop_pixel;
  logic [          1:0] busy;

  bmb_ingress_lane #(
      .Cfg      (CfgSmall),
      .FifoDepth(FifoDepth)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_ticks_i(window_ticks_i),
      .ev_valid_i    (ev_valid_i),
      .ev_pixel_i    (ev_pixel_i),
      .ev_time_i     (ev_time_i),
      .ev_parity_i   (ev_parity_i),
      .win_pixel_o   (win_pixel),
      .win_i         (win_i),
      .phase_i       (phase_i),
      .inc_valid_o   (inc_valid),
      .inc_o         (inc),
      .inc_ready_i   (inc_ready_i),
      .rej_parity_o  (rej_parity),
      .rej_pixel_o   (rej_pixel),
      .rej_window_o  (rej_window),
      .rej_phase_o   (rej_phase),
      .rej_fine_o    (rej_fine),
      .accepted_o    (accepted),
      .dropped_o     (dropped),
      .drop_pixel_o  (drop_pixel),
      .busy_o        (busy)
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

  // Shadow of the accepted requests, oldest at index 0. An accepted request enters when the
  // lane holds fewer than Capacity requests and is dropped otherwise.
  logic                 accept, enter, pop;
  inc_req_t             shadow_q [Capacity + 1];
  logic [CountBits-1:0] shadow_count_q;

  assign accept = u_dut.accept;
  assign enter  = accept && (shadow_count_q < Capacity);
  assign pop    = inc_valid && inc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + CountBits'(enter) - CountBits'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Capacity; slot++) begin
      if (pop) begin
        shadow_q[slot] <= shadow_q[slot + 1];
      end
    end
    if (enter) begin
      shadow_q[shadow_count_q - CountBits'(pop)] <= u_dut.request;
    end
  end

  // Event counts from the strobes and the output
  logic [7:0] accepted_q, dropped_q, forwarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q  <= '0;
      dropped_q   <= '0;
      forwarded_q <= '0;
    end else begin
      accepted_q  <= accepted_q + 8'(accepted);
      dropped_q   <= dropped_q + 8'(dropped);
      forwarded_q <= forwarded_q + 8'(pop);
    end
  end

  // Properties
  logic stalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= (shadow_count_q != '0) && !inc_valid;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (shadow_count_q <= Capacity);
      assert (!inc_valid || (shadow_count_q != '0 && inc == shadow_q[0]));
      assert (u_dut.drop == (accept && shadow_count_q == Capacity));
      assert (accepted_q + 8'(accepted)
              == dropped_q + 8'(dropped) + forwarded_q + 8'(shadow_count_q));
      assert (!stalled_q || inc_valid);
    end
  end

  // Invariants for the induction step: the FIFO holds the oldest requests, the skid buffer's
  // output register the next one and its second entry the newest
  logic [CountBits-1:0] fifo_count;
  logic [  PtrBits-1:0] fifo_rd_ptr;
  logic [  PtrBits-1:0] fifo_wr_ptr;
  logic                 skid_out_valid, skid_valid;
  logic [  PtrBits:0]   slot_ptr [FifoDepth];

  assign fifo_count     = CountBits'(u_dut.u_fifo.count_q);
  assign fifo_rd_ptr    = u_dut.u_fifo.rd_ptr_q;
  assign fifo_wr_ptr    = u_dut.u_fifo.wr_ptr_q;
  assign skid_out_valid = u_dut.u_skid.out_valid_q;
  assign skid_valid     = u_dut.u_skid.skid_valid_q;

  always_comb begin
    for (int slot = 0; slot < FifoDepth; slot++) begin
      slot_ptr[slot] = fifo_rd_ptr + (PtrBits + 1)'(slot);
      if (slot_ptr[slot] >= FifoDepth) begin
        slot_ptr[slot] -= (PtrBits + 1)'(FifoDepth);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (fifo_count <= FifoDepth);
      assert (fifo_rd_ptr < FifoDepth);
      assert (fifo_wr_ptr < FifoDepth);
      assert ((fifo_rd_ptr + fifo_count) % FifoDepth == fifo_wr_ptr);
      assert (!skid_valid || skid_out_valid);
      assert (!skid_valid || fifo_count == FifoDepth);
      assert (shadow_count_q == fifo_count + CountBits'(skid_out_valid) + CountBits'(skid_valid));
      for (int slot = 0; slot < FifoDepth; slot++) begin
        assert (slot >= fifo_count || u_dut.u_fifo.mem_q[slot_ptr[slot]] == shadow_q[slot]);
      end
      assert (!skid_out_valid || u_dut.u_skid.out_data_q == shadow_q[fifo_count]);
      assert (!skid_valid || u_dut.u_skid.skid_data_q == shadow_q[fifo_count + 1]);
    end
  end

endmodule

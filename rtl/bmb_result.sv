// Result store. Every record body gets its check code and waits in a 32-record FIFO, and a
// full FIFO drops the record. Records leaving the FIFO get a ring slot or are dropped, and the
// placed records of one aligned group of 16 slots go out as one AXI4 INCR burst, issued when
// the group is complete, the frame's last pixel is placed or the oldest record has waited
// 4,096 cycles. The write pointer moves when a burst's B comes back OKAY, and an error halts the
// ring until it is disabled and enabled again.
module bmb_result
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type rec_body_t = bmb_pkg::rec_body_t,
    parameter type res_t = bmb_pkg::res_t,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Only the ring fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                            ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [       TsBits-1:0] timestamp_i,
    input  logic                             ts_sweep_i,
    input  logic                             res_valid_i,
    input  res_t                             res_i,
    output logic                             res_ready_o,
    output logic         [    AxiIdBits-1:0] m_axi_awid_o,
    output logic         [  AxiAddrBits-1:0] m_axi_awaddr_o,
    output logic         [              7:0] m_axi_awlen_o,
    output logic         [              2:0] m_axi_awsize_o,
    output logic         [              1:0] m_axi_awburst_o,
    output logic                             m_axi_awlock_o,
    output logic         [              3:0] m_axi_awcache_o,
    output logic         [              2:0] m_axi_awprot_o,
    output logic         [              3:0] m_axi_awqos_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic         [  AxiDataBits-1:0] m_axi_wdata_o,
    output logic         [AxiDataBits/8-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic         [    AxiIdBits-1:0] m_axi_bid_i,
    input  logic         [              1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    output result_stat_t                     stat_o,
    output logic                             evt_threshold_o,
    output logic                             evt_ring_overflow_o,
    output logic                             evt_result_overflow_o,
    output logic                             evt_ring_error_o,

    // Last-good table
    input  logic                             lg_req_valid_i,
    input  lg_req_t                          lg_req_i,
    output logic                             lg_req_ready_o,
    output logic                             lg_rsp_valid_o,
    output lg_rsp_t                          lg_rsp_o,
    input  lg_inject_t                       lg_inject_i,
    output logic                             lg_inject_done_o,
    output logic                             evt_table_error_o,
    output logic                             evt_table_corrected_o
);

  localparam int unsigned RecordFifoDepth = 32;
  localparam int unsigned StageDepth = BurstBeats;
  localparam int unsigned StageBits = $clog2(StageDepth);
  localparam int unsigned StageCountBits = StageBits + 1;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned DescBits = $clog2(DescDepth);
  localparam int unsigned AgeBits = 12;
  localparam int unsigned RecordBytesLog2 = 4;
  localparam int unsigned LastPixel = Cfg.Pixels - 1;
  localparam int unsigned PageBytesLog2 = 12;

  localparam logic [2:0] AxiSizeRecord = 3'(RecordBytesLog2);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0010;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  typedef struct packed {
    logic [CheckBits-1:0] check;
    rec_body_t body;
  } ring_record_t;

  typedef logic [StageBits-1:0] beat_idx_t;
  typedef logic [DescBits-1:0] desc_idx_t;
  typedef logic [RingPtrBits-1:0] ring_ptr_t;

  // Reserved for the record age check
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TsBits-1:0] timestamp_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign timestamp_unused = timestamp_i;

  assign res_ready_o = 1'b1;

  // Check code
  logic         in_valid_q;
  ring_record_t in_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      in_record_q.check <= record_check(bmb_pkg::rec_body_t'(res_i.body));
      in_record_q.body  <= res_i.body;
    end
  end

  // Record FIFO
  logic         fifo_in_ready;
  logic         fifo_out_valid;
  logic         fifo_out_ready;
  ring_record_t fifo_out;
  logic         fifo_drop;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill level is not needed here
  bmb_fifo #(
      .T    (ring_record_t),
      .Depth(RecordFifoDepth)
  ) u_record_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (in_record_q),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign fifo_drop = in_valid_q && !fifo_in_ready;

  // Ring state
  logic                              enable_q;
  logic                              armed_q;
  logic                              rearm_q;
  logic                              halted_q;
  logic         [   AxiAddrBits-1:0] base_q;
  ring_ptr_t                         mask_q;
  logic                              full_q;
  logic                              enable_rise;
  logic                              active;
  logic                              writer_idle;
  logic                              arm_now;

  // Slot allocation and the open burst
  ring_ptr_t                         alloc_q;
  logic         [StageCountBits-1:0] open_len_q;
  logic         [StageCountBits-1:0] open_len_after;
  logic         [       AgeBits-1:0] age_q;
  logic         [StageCountBits-1:0] stage_count_q;
  ring_record_t                      stage_q               [StageDepth];
  logic                              place;
  logic                              drop_full;
  logic                              hold;
  logic                              group_end;
  logic                              last_pixel;
  logic                              age_expired;
  logic                              close;
  ring_ptr_t                         used;
  logic                              full_now;
  logic                              full_after_place;

  // Burst descriptors, each the burst's AWLEN, and their pointers
  beat_idx_t                         desc_q                [ DescDepth];
  desc_idx_t                         close_ptr_q;
  desc_idx_t                         aw_ptr_q;
  desc_idx_t                         aw_done_ptr_q;
  desc_idx_t                         w_ptr_q;
  desc_idx_t                         b_ptr_q;
  desc_idx_t                         outstanding;

  // AXI channel state
  logic                              awvalid_q;
  logic         [   AxiAddrBits-1:0] awaddr_q;
  beat_idx_t                         awlen_q;
  ring_ptr_t                         aw_slot_q;
  logic                              aw_load;
  logic                              wvalid_q;
  logic                              wlast_q;
  ring_record_t                      wdata_q;
  beat_idx_t                         w_index_q;
  beat_idx_t                         w_beat_q;
  logic                              w_load;
  logic                              w_burst_end;
  logic                              bready_q;
  logic                              b_fire;
  logic                              b_okay;
  logic                              b_counted;
  logic         [       StageBits:0] b_len;

  // Pointers and counters
  ring_ptr_t                         wptr_q;
  ring_ptr_t                         wptr;
  logic         [              31:0] sent_q;
  logic         [              31:0] dropped_full_q;
  logic         [              31:0] dropped_fifo_q;
  ring_ptr_t                         unread_q;
  logic                              level_hit;
  logic                              level_hit_q;
  logic                              evt_threshold_q;
  logic                              evt_ring_overflow_q;
  logic                              evt_result_overflow_q;
  logic                              evt_ring_error_q;

  // Arming
  assign enable_rise = ctrl_i.ring_enable && !enable_q;
  assign active = armed_q && !halted_q && ctrl_i.ring_enable;
  assign writer_idle = (open_len_q == '0) && (close_ptr_q == b_ptr_q) && !awvalid_q;
  assign arm_now = rearm_q && ctrl_i.ring_enable && writer_idle;

  // Records wait in the FIFO while a re-arm drains the previous ring's bursts, because their
  // slots and staging entries must not be reused until every old B has returned.
  assign hold = rearm_q || enable_rise;
  assign place = fifo_out_valid && !hold && active && !full_q
      && (stage_count_q != StageCountBits'(StageDepth));
  assign drop_full = fifo_out_valid && !hold && (!active || full_q);
  assign fifo_out_ready = place || drop_full;

  // Ring full check, registered. The pointer distance after this cycle's placement is taken
  // from the current one, so full_q is exact for alloc and one cycle late for rptr.
  assign used = alloc_q - ctrl_i.ring_rptr;
  assign full_now = |(used & ~mask_q);
  assign full_after_place = full_now || (&(used | ~mask_q));

  // Burst closing
  assign group_end = alloc_q[StageBits-1:0] == '1;
  assign last_pixel = fifo_out.body.pixel == PixelBits'(LastPixel);
  assign open_len_after = open_len_q + StageCountBits'(place);
  assign age_expired = (open_len_q != '0) && (age_q == '1);
  assign close = (open_len_after != '0)
      && ((place && (group_end || last_pixel)) || age_expired || !active);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      armed_q  <= 1'b0;
      rearm_q  <= 1'b0;
      halted_q <= 1'b0;
      base_q   <= '0;
      mask_q   <= '0;
      full_q   <= 1'b0;
    end else begin
      enable_q <= ctrl_i.ring_enable;
      full_q   <= place ? full_after_place : full_now;

      if (!ctrl_i.ring_enable) begin
        armed_q <= 1'b0;
        rearm_q <= 1'b0;
      end else if (enable_rise) begin
        armed_q  <= 1'b0;
        rearm_q  <= 1'b1;
        halted_q <= 1'b0;
      end else if (arm_now) begin
        armed_q <= 1'b1;
        rearm_q <= 1'b0;
        base_q  <= ctrl_i.ring_base;
        mask_q  <= ring_ptr_t'({RingPtrBits{1'b1}} >> (RingPtrBits - 32'(ctrl_i.ring_log2size)));
        full_q  <= 1'b0;
      end

      if (b_fire && !b_okay && b_counted) begin
        halted_q <= 1'b1;
      end
    end
  end

  // Placement and staging
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      open_len_q    <= '0;
      age_q         <= '0;
      stage_count_q <= '0;
      close_ptr_q   <= '0;
    end else begin
      if (arm_now) begin
        alloc_q <= '0;
      end else if (place) begin
        alloc_q <= alloc_q + 1'b1;
      end

      open_len_q    <= close ? '0 : open_len_after;
      age_q         <= (close || (open_len_q == '0)) ? '0 : age_q + 1'b1;

      stage_count_q <= stage_count_q + StageCountBits'(place) - StageCountBits'(w_load);

      if (close) begin
        close_ptr_q <= close_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (place) begin
      stage_q[alloc_q[StageBits-1:0]] <= fifo_out;
    end
    if (close) begin
      desc_q[close_ptr_q] <= beat_idx_t'(open_len_after - 1'b1);
    end
  end

  // AW channel
  assign outstanding = aw_ptr_q - b_ptr_q;
  assign aw_load = (aw_ptr_q != close_ptr_q) && (outstanding < DescBits'(MaxOutstanding))
      && (!awvalid_q || m_axi_awready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q     <= 1'b0;
      awaddr_q      <= '0;
      awlen_q       <= '0;
      aw_slot_q     <= '0;
      aw_ptr_q      <= '0;
      aw_done_ptr_q <= '0;
    end else begin
      if (aw_load) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= base_q | (AxiAddrBits'(aw_slot_q & mask_q) << RecordBytesLog2);
        awlen_q   <= desc_q[aw_ptr_q];
        aw_slot_q <= aw_slot_q + RingPtrBits'(desc_q[aw_ptr_q]) + 1'b1;
        aw_ptr_q  <= aw_ptr_q + 1'b1;
      end else if (m_axi_awready_i) begin
        awvalid_q <= 1'b0;
      end

      if (arm_now) begin
        aw_slot_q <= '0;
      end

      if (m_axi_awvalid_o && m_axi_awready_i) begin
        aw_done_ptr_q <= aw_done_ptr_q + 1'b1;
      end
    end
  end

  // W channel, bursts in AW order
  assign w_load = (w_ptr_q != aw_done_ptr_q) && (!wvalid_q || m_axi_wready_i);
  assign w_burst_end = w_beat_q == desc_q[w_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q  <= 1'b0;
      wlast_q   <= 1'b0;
      wdata_q   <= '0;
      w_index_q <= '0;
      w_beat_q  <= '0;
      w_ptr_q   <= '0;
    end else begin
      if (w_load) begin
        wvalid_q  <= 1'b1;
        wlast_q   <= w_burst_end;
        wdata_q   <= stage_q[w_index_q];
        w_index_q <= w_index_q + 1'b1;
        w_beat_q  <= w_burst_end ? '0 : w_beat_q + 1'b1;
        if (w_burst_end) begin
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end else if (m_axi_wready_i) begin
        wvalid_q <= 1'b0;
      end

      if (arm_now) begin
        w_index_q <= '0;
      end
    end
  end

  // B channel. Responses of the previous ring that arrive during a re-arm, and every response
  // after a halt, leave the write pointer alone.
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign b_okay = m_axi_bresp_i == AxiRespOkay;
  assign b_counted = !halted_q && !rearm_q && !enable_rise;
  assign b_len = {1'b0, desc_q[b_ptr_q]} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      b_ptr_q  <= '0;
      wptr_q   <= '0;
      sent_q   <= '0;
    end else begin
      bready_q <= 1'b1;

      if (b_fire) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        if (b_okay) begin
          sent_q <= sent_q + 32'(b_len);
        end
      end

      if (enable_rise) begin
        wptr_q <= '0;
      end else if (b_fire && b_okay && b_counted) begin
        wptr_q <= wptr_q + RingPtrBits'(b_len);
      end
    end
  end

  // The enable edge shows a zero write pointer at once, so that a register read or the
  // threshold in that cycle never sees the previous ring's pointer against the new read pointer.
  assign wptr = enable_rise ? '0 : wptr_q;

  // Drop counters and events
  assign level_hit = (ctrl_i.ring_level != '0) && (unread_q >= ctrl_i.ring_level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_full_q        <= '0;
      dropped_fifo_q        <= '0;
      unread_q              <= '0;
      level_hit_q           <= 1'b0;
      evt_threshold_q       <= 1'b0;
      evt_ring_overflow_q   <= 1'b0;
      evt_result_overflow_q <= 1'b0;
      evt_ring_error_q      <= 1'b0;
    end else begin
      if (drop_full) begin
        dropped_full_q <= dropped_full_q + 1'b1;
      end
      if (fifo_drop) begin
        dropped_fifo_q <= dropped_fifo_q + 1'b1;
      end

      unread_q              <= wptr - ctrl_i.ring_rptr;
      level_hit_q           <= level_hit;
      evt_threshold_q       <= level_hit && !level_hit_q;
      evt_ring_overflow_q   <= drop_full && active;
      evt_result_overflow_q <= fifo_drop;
      evt_ring_error_q      <= b_fire && !b_okay && b_counted;
    end
  end

  // Outputs
  assign m_axi_awid_o          = '0;
  assign m_axi_awaddr_o        = awaddr_q;
  assign m_axi_awlen_o         = 8'(awlen_q);
  assign m_axi_awsize_o        = AxiSizeRecord;
  assign m_axi_awburst_o       = AxiBurstIncr;
  assign m_axi_awlock_o        = 1'b0;
  assign m_axi_awcache_o       = AxiCacheModifiable;
  assign m_axi_awprot_o        = '0;
  assign m_axi_awqos_o         = '0;
  assign m_axi_awvalid_o       = awvalid_q;
  assign m_axi_wdata_o         = AxiDataBits'(wdata_q);
  assign m_axi_wstrb_o         = '1;
  assign m_axi_wlast_o         = wlast_q;
  assign m_axi_wvalid_o        = wvalid_q;
  assign m_axi_bready_o        = bready_q;

  assign stat_o.wptr           = wptr;

  // Not built yet: last-good table, sweep, age check and ring watchdog
  assign lg_req_ready_o = 1'b0;
  assign lg_rsp_valid_o = 1'b0;
  assign lg_rsp_o = '0;
  assign lg_inject_done_o = 1'b0;
  assign evt_table_error_o = 1'b0;
  assign evt_table_corrected_o = 1'b0;
  assign stat_o.dropped_age = '0;
  assign stat_o.error_addr = '0;
  assign stat_o.error_cause = '0;
  assign stat_o.table_updates = '0;
  assign stat_o.table_corrected = '0;
  assign stat_o.table_uncorrectable = '0;
  assign stat_o.sweeps = '0;
  assign stat_o.sweep_marked = '0;
  assign stat_o.sent           = sent_q;
  assign stat_o.dropped_full   = dropped_full_q;
  assign stat_o.dropped_fifo   = dropped_fifo_q;
  assign stat_o.halted         = halted_q && !enable_rise;

  assign evt_threshold_o       = evt_threshold_q;
  assign evt_ring_overflow_o   = evt_ring_overflow_q;
  assign evt_result_overflow_o = evt_result_overflow_q;
  assign evt_ring_error_o      = evt_ring_error_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned PageBeats = 1 << (PageBytesLog2 - RecordBytesLog2);

  logic [RingPtrBits-1:0] aw_offset;
  assign aw_offset = RingPtrBits'(m_axi_awaddr_o >> RecordBytesLog2) & mask_q;

  initial begin
    assert ($bits(ring_record_t) == AxiDataBits);
  end

  // Handshakes hold
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wlast_o
  ));

  // No burst crosses a 4 KB page or the ring's end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[PageBytesLog2-1:RecordBytesLog2])
      + 32'(m_axi_awlen_o) < PageBeats);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> 32'(aw_offset) + 32'(m_axi_awlen_o) <= 32'(mask_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> (m_axi_awaddr_o & ~(AxiAddrBits'(mask_q) << RecordBytesLog2)) == base_q);

  // Responses only for issued bursts, on ID 0
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_bvalid_i |-> m_axi_bid_i == '0 && b_ptr_q != aw_done_ptr_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_bvalid_i && m_axi_bready_o |-> b_ptr_q != w_ptr_q);

  // Bookkeeping bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding) <= MaxOutstanding);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_idx_t'(close_ptr_q - b_ptr_q) <= desc_idx_t'(StageDepth + MaxOutstanding));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stage_count_q) <= StageDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_len_q) <= StageDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(place && drop_full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_q |-> ctrl_i.ring_log2size inside {[4 : 20]});
`endif

endmodule

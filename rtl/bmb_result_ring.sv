// Ring writer. The record at the head of the record queue is committed into the open burst, or
// dropped for its age, a stale mark, a full ring or a stopped ring. A slot is given out only at
// commit, and a burst is opened only when its AW can go out at once when it closes, so its AW
// is offered at most 32 cycles after its first commit. Bursts of one aligned 16-slot group go
// out as AXI4 INCR bursts with up to four outstanding, the write pointer moves on OKAY, and an
// error response or a response watchdog halts the ring.
module bmb_result_ring
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type ring_record_t = bmb_pkg::record_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Only the ring fields, the ages and the watchdog are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t              ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [TsBits-1:0] timestamp_i,
    input  logic               mark_i,
    input  logic  [TsBits-1:0] mark_ts_i,
    output logic               marked_o,

    // Record queue head
    input  logic         rec_valid_i,
    input  ring_record_t rec_i,
    input  logic         rec_stale_i,
    output logic         rec_ready_o,

    // AXI4 write master
    output logic [AxiAddrBits-1:0] m_axi_awaddr_o,
    output logic [            7:0] m_axi_awlen_o,
    output logic                   m_axi_awvalid_o,
    input  logic                   m_axi_awready_i,
    output logic [AxiDataBits-1:0] m_axi_wdata_o,
    output logic                   m_axi_wlast_o,
    output logic                   m_axi_wvalid_o,
    input  logic                   m_axi_wready_i,
    input  logic [  AxiIdBits-1:0] m_axi_bid_i,
    input  logic [            1:0] m_axi_bresp_i,
    input  logic                   m_axi_bvalid_i,
    output logic                   m_axi_bready_o,

    // Status and events
    output logic [RingPtrBits-1:0] wptr_o,
    output logic [           31:0] sent_o,
    output logic [           31:0] dropped_full_o,
    output logic [           31:0] dropped_age_o,
    output logic                   halted_o,
    output logic                   rearm_o,
    output logic [AxiAddrBits-1:0] error_addr_o,
    output logic [            1:0] error_cause_o,
    output logic                   evt_threshold_o,
    output logic                   evt_ring_overflow_o,
    output logic                   evt_ring_error_o
);

  localparam int unsigned StageDepth = BurstBeats;
  localparam int unsigned StageBits = $clog2(StageDepth);
  localparam int unsigned StageCountBits = StageBits + 1;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned OutBits = $clog2(MaxOutstanding);
  localparam int unsigned DescDepth = 32;
  localparam int unsigned DescBits = $clog2(DescDepth);
  localparam int unsigned RecordBytesLog2 = 4;
  localparam int unsigned LastPixel = Cfg.Pixels - 1;
  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned WaitBits = $bits(ctrl_i.watchdog_cycles);
  localparam int unsigned AwDelayMax = 32;

  // The open burst closes when its first record has waited OpenCycles, and its AW follows two
  // cycles later
  localparam int unsigned OpenCycles = AwDelayMax - 3;
  localparam int unsigned OpenBits = $clog2(OpenCycles + 1);

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] CauseTimeout = 2'd1;

  typedef logic [StageBits-1:0] beat_idx_t;
  typedef logic [DescBits-1:0] desc_idx_t;
  typedef logic [RingPtrBits-1:0] ring_ptr_t;

  // Candidate at the commit point
  logic                              cand_valid_q;
  ring_record_t                      cand_q;
  logic                              cand_stale_q;
  logic         [    MaxAgeBits-1:0] cand_max_q;
  logic                              cand_load;
  logic                              cand_leave;
  logic         [        TsBits-1:0] cand_age;
  logic         [        TsBits-1:0] rec_sweep_age;
  logic         [        TsBits-1:0] cand_sweep_age;
  logic                              cand_old_q;
  logic                              cand_marked;
  logic                              cand_stale;
  logic                              cand_too_old;

  // Ring state
  logic                              enable_q;
  logic                              armed_q;
  logic                              rearm_q;
  logic                              previous_q;
  logic                              halted_q;
  logic         [   AxiAddrBits-1:0] base_q;
  ring_ptr_t                         mask_q;
  logic                              full_q;
  logic                              enable_rise;
  logic                              active;
  logic                              writer_idle;
  logic                              arm_now;
  logic                              hold;

  // Commit and the open burst
  ring_ptr_t                         alloc_q;
  logic         [StageCountBits-1:0] open_len_q;
  logic         [StageCountBits-1:0] open_len_after;
  logic         [      OpenBits-1:0] open_age_q;
  logic         [StageCountBits-1:0] stage_count_q;
  ring_record_t                      stage_q             [    StageDepth];
  logic                              can_take;
  logic                              commit;
  logic                              new_burst_ok;
  logic                              drop_stopped;
  logic                              drop_age;
  logic                              drop_full;
  logic                              group_end;
  logic                              last_pixel;
  logic                              open_expired;
  logic                              close;
  ring_ptr_t                         used;
  logic                              full_now;
  logic                              full_after_commit;

  // Burst descriptors, each the burst's AWLEN, and their pointers
  beat_idx_t                         desc_q              [     DescDepth];
  desc_idx_t                         close_ptr_q;
  desc_idx_t                         aw_ptr_q;
  desc_idx_t                         aw_done_ptr_q;
  desc_idx_t                         w_ptr_q;
  desc_idx_t                         wl_done_ptr_q;
  desc_idx_t                         b_ptr_q;
  desc_idx_t                         outstanding;
  desc_idx_t                         w_ahead;
  logic         [   AxiAddrBits-1:0] burst_addr_q        [MaxOutstanding];

  // AXI channel state
  logic                              awvalid_q;
  logic         [   AxiAddrBits-1:0] awaddr_q;
  beat_idx_t                         awlen_q;
  ring_ptr_t                         aw_slot_q;
  logic                              aw_load;
  logic                              aw_fire;
  logic                              wvalid_q;
  logic                              wlast_q;
  ring_record_t                      wdata_q;
  beat_idx_t                         w_index_q;
  beat_idx_t                         w_beat_q;
  logic                              w_load;
  logic                              w_burst_end;
  logic                              wlast_fire;
  logic                              bready_q;
  logic                              b_fire;
  logic                              b_tracked;
  logic                              b_okay;
  logic                              b_counted;
  logic         [       StageBits:0] b_len;

  // Response watchdog
  logic         [      WaitBits-1:0] wait_q              [MaxOutstanding];
  logic         [MaxOutstanding-1:0] overdue;
  logic                              watchdog_on;
  logic                              b_pending;
  logic                              timeout;
  logic                              halt;

  // Pointers, counters and events
  ring_ptr_t                         wptr_q;
  ring_ptr_t                         wptr;
  logic         [              31:0] sent_q;
  logic         [              31:0] dropped_full_q;
  logic         [              31:0] dropped_age_q;
  logic         [   AxiAddrBits-1:0] error_addr_q;
  logic         [               1:0] error_cause_q;
  ring_ptr_t                         unread_q;
  logic                              level_hit;
  logic                              level_hit_q;
  logic                              evt_threshold_q;
  logic                              evt_ring_overflow_q;
  logic                              evt_ring_error_q;
  logic                              marked_q;

  // Candidate: the maximum age is looked up the cycle it loads and every cycle it waits
  assign cand_load   = rec_valid_i && (!cand_valid_q || cand_leave);
  assign rec_ready_o = cand_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_stale_q <= 1'b0;
      cand_max_q   <= '0;
      marked_q     <= 1'b0;
      cand_old_q   <= 1'b0;
    end else begin
      cand_old_q <= cand_load ? (rec_sweep_age >= TsBits'(StaleTicks))
          : (cand_sweep_age >= TsBits'(StaleTicks));
      if (cand_load) begin
        cand_valid_q <= 1'b1;
        cand_stale_q <= rec_stale_i;
        cand_max_q   <= ctrl_i.max_age[rec_i.body.pixel];
      end else begin
        if (cand_leave) begin
          cand_valid_q <= 1'b0;
        end
        cand_stale_q <= cand_stale;
        cand_max_q   <= ctrl_i.max_age[cand_q.body.pixel];
      end
      marked_q <= cand_marked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_load) begin
      cand_q <= rec_i;
    end
  end

  assign cand_age = timestamp_i - cand_q.body.timestamp;
  // The age against the sweep time is registered a cycle ahead of the mark pulse
  assign rec_sweep_age = mark_ts_i - rec_i.body.timestamp;
  assign cand_sweep_age = mark_ts_i - cand_q.body.timestamp;
  assign cand_marked = mark_i && cand_valid_q && !cand_stale_q && cand_old_q;
  assign cand_stale = cand_stale_q || cand_marked;
  assign cand_too_old = cand_age > TsBits'(cand_max_q);
  assign marked_o = marked_q;

  // Arming
  assign enable_rise = ctrl_i.ring_enable && !enable_q;
  assign active = armed_q && !halted_q && ctrl_i.ring_enable;
  assign writer_idle = (open_len_q == '0) && (close_ptr_q == b_ptr_q) && !awvalid_q
      && (wl_done_ptr_q == close_ptr_q) && !wvalid_q;
  assign arm_now = rearm_q && ctrl_i.ring_enable && writer_idle;

  // Commit decision. A burst is opened only when no AW waits and a response slot is free, so
  // that its AW can be offered as soon as it closes.
  assign hold = rearm_q || enable_rise;
  assign can_take = cand_valid_q && !hold;
  assign new_burst_ok = (desc_idx_t'(close_ptr_q - b_ptr_q) < desc_idx_t'(MaxOutstanding))
      && (aw_ptr_q == close_ptr_q) && (!awvalid_q || m_axi_awready_i);
  assign drop_stopped = can_take && !active;
  assign drop_age = can_take && active && (cand_stale || cand_too_old);
  assign drop_full = can_take && active && !drop_age && full_q;
  assign commit = can_take && active && !drop_age && !full_q
      && (stage_count_q != StageCountBits'(StageDepth))
      && ((open_len_q != '0) || new_burst_ok);
  assign cand_leave = drop_stopped || drop_age || drop_full || commit;

  // Ring full check, registered. The pointer distance after this cycle's commit is taken from
  // the current one, so full_q is exact for alloc and one cycle late for rptr.
  assign used = alloc_q - ctrl_i.ring_rptr;
  assign full_now = |(used & ~mask_q);
  assign full_after_commit = full_now || (&(used | ~mask_q));

  // Burst closing
  assign group_end = alloc_q[StageBits-1:0] == '1;
  assign last_pixel = cand_q.body.pixel == PixelBits'(LastPixel);
  assign open_len_after = open_len_q + StageCountBits'(commit);
  assign open_expired = (open_len_q != '0) && (open_age_q == OpenBits'(OpenCycles));
  assign close = (open_len_after != '0)
      && ((commit && (group_end || last_pixel)) || open_expired || !active);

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
      full_q   <= commit ? full_after_commit : full_now;
      halted_q <= halt || (halted_q && !enable_rise);

      if (!ctrl_i.ring_enable) begin
        armed_q <= 1'b0;
        rearm_q <= 1'b0;
      end else if (enable_rise) begin
        armed_q <= 1'b0;
        rearm_q <= 1'b1;
      end else if (arm_now) begin
        armed_q <= 1'b1;
        rearm_q <= 1'b0;
        base_q  <= ctrl_i.ring_base;
        mask_q  <= ring_ptr_t'({RingPtrBits{1'b1}} >> (RingPtrBits - 32'(ctrl_i.ring_log2size)));
        full_q  <= 1'b0;
      end
    end
  end

  // Bursts of an earlier ring may still be open after an enable. That state ends only when
  // every one of them is answered, whatever ENABLE does meanwhile, because a disable during
  // the wait would otherwise let their responses move the new ring's pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= 1'b0;
    end else begin
      previous_q <= enable_rise || (previous_q && !writer_idle);
    end
  end

  assign rearm_o = previous_q;

  // Commit and staging
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      open_len_q    <= '0;
      open_age_q    <= '0;
      stage_count_q <= '0;
      close_ptr_q   <= '0;
    end else begin
      if (arm_now) begin
        alloc_q <= '0;
      end else if (commit) begin
        alloc_q <= alloc_q + 1'b1;
      end

      open_len_q    <= close ? '0 : open_len_after;
      open_age_q    <= (close || (open_len_q == '0)) ? '0 : open_age_q + 1'b1;

      stage_count_q <= stage_count_q + StageCountBits'(commit) - StageCountBits'(w_load);

      if (close) begin
        close_ptr_q <= close_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      stage_q[alloc_q[StageBits-1:0]] <= cand_q;
    end
    if (close) begin
      desc_q[close_ptr_q] <= beat_idx_t'(open_len_after - 1'b1);
    end
  end

  // AW channel
  assign outstanding = aw_ptr_q - b_ptr_q;
  assign aw_load = (aw_ptr_q != close_ptr_q) && (outstanding < DescBits'(MaxOutstanding))
      && (!awvalid_q || m_axi_awready_i);
  assign aw_fire = awvalid_q && m_axi_awready_i;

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

      if (aw_fire) begin
        aw_done_ptr_q <= aw_done_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      burst_addr_q[aw_ptr_q[OutBits-1:0]] <= base_q
          | (AxiAddrBits'(aw_slot_q & mask_q) << RecordBytesLog2);
    end
  end

  // W channel, bursts in AW order. A burst's beats follow as soon as its AW is offered, without
  // waiting for the AW handshake, because an AXI4 slave may hold AWREADY until it sees WVALID.
  assign w_load = (w_ptr_q != aw_ptr_q) && (!wvalid_q || m_axi_wready_i);
  assign w_burst_end = w_beat_q == desc_q[w_ptr_q];
  assign wlast_fire = wvalid_q && m_axi_wready_i && wlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q      <= 1'b0;
      wlast_q       <= 1'b0;
      wdata_q       <= '0;
      w_index_q     <= '0;
      w_beat_q      <= '0;
      w_ptr_q       <= '0;
      wl_done_ptr_q <= '0;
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

      if (wlast_fire) begin
        wl_done_ptr_q <= wl_done_ptr_q + 1'b1;
      end

      if (arm_now) begin
        w_index_q <= '0;
      end
    end
  end

  // Response watchdog. Every response slot counts the cycles since the later of its burst's AW
  // handshake and last W beat and stops at the largest WATCHDOG value, so a wait never wraps.
  // Each count is compared with WATCHDOG on its own and the response pointer only picks a
  // finished compare, which keeps the pointer's fanout and the compare out of series.
  for (genvar i = 0; i < MaxOutstanding; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if ((wlast_fire && (wl_done_ptr_q[OutBits-1:0] == OutBits'(i)))
          || (aw_fire && (aw_done_ptr_q[OutBits-1:0] == OutBits'(i)))) begin
        wait_q[i] <= WaitBits'(1);
      end else if (wait_q[i] != '1) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    assign overdue[i] = wait_q[i] >= ctrl_i.watchdog_cycles;
  end

  // A timed-out burst keeps its place, so every response is matched with its own burst and
  // the re-arm waits for all of them
  assign w_ahead = wl_done_ptr_q - b_ptr_q;
  assign b_pending = (w_ahead != '0) && !w_ahead[DescBits-1] && (aw_done_ptr_q != b_ptr_q);
  assign watchdog_on = ctrl_i.watchdog_cycles != '0;
  assign timeout = b_pending && watchdog_on && !b_tracked && overdue[b_ptr_q[OutBits-1:0]];

  // B channel. Responses of an earlier ring that arrive after an enable move nothing, and
  // responses after a halt count only in RING_SENT.
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign b_tracked = b_fire;
  assign b_okay = m_axi_bresp_i == AxiRespOkay;
  assign b_counted = !halted_q && !previous_q && !enable_rise;
  assign b_len = {1'b0, desc_q[b_ptr_q]} + 1'b1;
  assign halt = ((b_tracked && !b_okay) || timeout) && b_counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      b_ptr_q  <= '0;
      wptr_q   <= '0;
      sent_q   <= '0;
    end else begin
      bready_q <= 1'b1;

      if (b_tracked) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        if (b_okay && !previous_q && !enable_rise) begin
          sent_q <= sent_q + 32'(b_len);
        end
      end

      if (enable_rise) begin
        wptr_q <= '0;
      end else if (b_tracked && b_okay && b_counted) begin
        wptr_q <= wptr_q + RingPtrBits'(b_len);
      end
    end
  end

  // The enable edge shows a zero write pointer at once, so that a register read or the
  // threshold in that cycle never sees the previous ring's pointer against the new read pointer.
  assign wptr = enable_rise ? '0 : wptr_q;

  // Counters, error log and events
  assign level_hit = (ctrl_i.ring_level != '0) && (unread_q >= ctrl_i.ring_level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_full_q      <= '0;
      dropped_age_q       <= '0;
      error_addr_q        <= '0;
      error_cause_q       <= '0;
      unread_q            <= '0;
      level_hit_q         <= 1'b0;
      evt_threshold_q     <= 1'b0;
      evt_ring_overflow_q <= 1'b0;
      evt_ring_error_q    <= 1'b0;
    end else begin
      if (drop_stopped || drop_full) begin
        dropped_full_q <= dropped_full_q + 1'b1;
      end
      if (drop_age) begin
        dropped_age_q <= dropped_age_q + 1'b1;
      end

      if (enable_rise) begin
        error_addr_q  <= '0;
        error_cause_q <= '0;
      end else if (timeout && b_counted) begin
        error_addr_q  <= burst_addr_q[b_ptr_q[OutBits-1:0]];
        error_cause_q <= CauseTimeout;
      end else if (b_tracked && !b_okay && b_counted) begin
        error_addr_q  <= burst_addr_q[b_ptr_q[OutBits-1:0]];
        error_cause_q <= m_axi_bresp_i;
      end

      unread_q            <= wptr - ctrl_i.ring_rptr;
      level_hit_q         <= level_hit;
      evt_threshold_q     <= level_hit && !level_hit_q;
      evt_ring_overflow_q <= drop_full;
      evt_ring_error_q    <= halt;
    end
  end

  // Outputs
  assign m_axi_awaddr_o      = awaddr_q;
  assign m_axi_awlen_o       = 8'(awlen_q);
  assign m_axi_awvalid_o     = awvalid_q;
  assign m_axi_wdata_o       = AxiDataBits'(wdata_q);
  assign m_axi_wlast_o       = wlast_q;
  assign m_axi_wvalid_o      = wvalid_q;
  assign m_axi_bready_o      = bready_q;

  assign wptr_o              = wptr;
  assign sent_o              = sent_q;
  assign dropped_full_o      = dropped_full_q;
  assign dropped_age_o       = dropped_age_q;
  assign halted_o            = halted_q && !enable_rise;
  assign error_addr_o        = error_addr_q;
  assign error_cause_o       = error_cause_q;
  assign evt_threshold_o     = evt_threshold_q;
  assign evt_ring_overflow_o = evt_ring_overflow_q;
  assign evt_ring_error_o    = evt_ring_error_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned PageBeats = 1 << (PageBytesLog2 - RecordBytesLog2);

  logic [RingPtrBits-1:0] aw_offset;
  logic [            5:0] first_wait_q;
  logic                   first_open_q;

  assign aw_offset = RingPtrBits'(m_axi_awaddr_o >> RecordBytesLog2) & mask_q;

  // Cycles since the first commit of the burst whose AW is next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_open_q <= 1'b0;
      first_wait_q <= '0;
    end else if (aw_load) begin
      first_open_q <= 1'b0;
    end else if (commit && (open_len_q == '0)) begin
      first_open_q <= 1'b1;
      first_wait_q <= 6'd1;
    end else if (first_open_q) begin
      first_wait_q <= first_wait_q + 1'b1;
    end
  end

  initial begin
    assert ($bits(ring_record_t) == AxiDataBits);
  end

  // Handshakes hold
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wlast_o
  ));

  // AW at most 32 cycles after the burst's first commit
  a_aw_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_open_q |-> 32'(first_wait_q) <= AwDelayMax);

  // No burst crosses a 4 KB page or the ring's end
  a_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[PageBytesLog2-1:RecordBytesLog2])
      + 32'(m_axi_awlen_o) < PageBeats);
  a_ring_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> 32'(aw_offset) + 32'(m_axi_awlen_o) <= 32'(mask_q));
  a_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> (m_axi_awaddr_o & ~(AxiAddrBits'(mask_q) << RecordBytesLog2)) == base_q);

  // Responses only for bursts whose last beat was written, on ID 0
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid_i |-> m_axi_bid_i == '0);
  // Checked a cycle late on flops, because b_pending moves in the cycle of the response
  logic b_tracked_q;
  logic b_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_tracked_q <= 1'b0;
      b_pending_q <= 1'b0;
    end else begin
      b_tracked_q <= b_tracked;
      b_pending_q <= b_pending;
    end
  end

  a_b_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_tracked_q |-> b_pending_q);

  // No slot for a dropped record, one outcome per record
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit, drop_stopped, drop_age, drop_full}
  ));
  a_no_slot_for_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_age || drop_full || drop_stopped |=> $stable(
      alloc_q
  ) || arm_now);
  a_commit_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> !cand_stale && cand_age <= TsBits'(cand_max_q));

  // Bookkeeping bounds
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding) <= MaxOutstanding);
  a_stage_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stage_count_q) <= StageDepth);
  a_open_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_len_q) <= StageDepth);
  a_previous_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_q |-> wptr_q == '0 && !armed_q);
  a_rearm_previous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rearm_q |-> previous_q);
  a_ring_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      armed_q |-> ctrl_i.ring_log2size inside {[4 : 20]});

  // Bursts as the slave sees them: first slot, AWLEN and whether the armed ring issued them.
  // These are the properties of the formal proof in dv/formal/ring, in the same form.
  logic                   track_in_ring_q;
  ring_ptr_t              track_next_q;
  ring_ptr_t              track_slot_q      [DescDepth];
  logic      [       7:0] track_len_q       [DescDepth];
  logic      [DescDepth-1:0] track_current_q;
  desc_idx_t              track_aw_q;
  desc_idx_t              track_wlast_q;
  desc_idx_t              track_b_q;
  logic      [       7:0] track_beat_q;
  logic                   track_aw_fire;
  logic                   track_w_fire;

  assign track_aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign track_w_fire  = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_in_ring_q <= 1'b0;
      track_next_q    <= '0;
      track_current_q <= '0;
      track_aw_q      <= '0;
      track_wlast_q   <= '0;
      track_b_q       <= '0;
      track_beat_q    <= '0;
    end else begin
      if (enable_rise) begin
        track_in_ring_q <= 1'b0;
        track_current_q <= '0;
      end else if (arm_now) begin
        track_in_ring_q <= 1'b1;
      end

      if (arm_now) begin
        track_next_q <= '0;
      end else if (track_aw_fire) begin
        track_next_q <= track_next_q + RingPtrBits'(m_axi_awlen_o) + 1'b1;
      end

      if (track_aw_fire) begin
        track_aw_q                  <= track_aw_q + 1'b1;
        track_current_q[track_aw_q] <= track_in_ring_q && !enable_rise;
      end

      if (track_w_fire) begin
        track_beat_q <= m_axi_wlast_o ? '0 : track_beat_q + 1'b1;
        if (m_axi_wlast_o) begin
          track_wlast_q <= track_wlast_q + 1'b1;
        end
      end

      if (b_fire) begin
        track_b_q <= track_b_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_aw_fire) begin
      track_slot_q[track_aw_q] <= track_next_q;
      track_len_q[track_aw_q]  <= m_axi_awlen_o;
    end
  end

  // The pointer is frozen once a response of the armed ring has been taken without moving it,
  // because every later slot lies behind that burst
  logic      track_past_q;
  ring_ptr_t track_wptr_q;
  logic      track_b_current_q;
  logic      track_b_okay_q;
  ring_ptr_t track_b_slot_q;
  logic [7:0] track_b_len_q;
  logic      track_frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_past_q      <= 1'b0;
      track_wptr_q      <= '0;
      track_b_current_q <= 1'b0;
      track_b_okay_q    <= 1'b0;
      track_b_slot_q    <= '0;
      track_b_len_q     <= '0;
      track_frozen_q    <= 1'b0;
    end else begin
      track_past_q      <= 1'b1;
      track_wptr_q      <= wptr;
      track_b_current_q <= b_fire && track_current_q[track_b_q] && !enable_rise;
      track_b_okay_q    <= b_okay;
      track_b_slot_q    <= track_slot_q[track_b_q];
      track_b_len_q     <= track_len_q[track_b_q];
      track_frozen_q    <= !enable_rise
          && (track_frozen_q || (track_b_current_q && (wptr == track_wptr_q)));
    end
  end

  // Bursts fill the ring in order, at most 16 beats each
  a_aw_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_aw_fire |-> m_axi_awaddr_o
          == (base_q | (AxiAddrBits'(track_next_q & mask_q) << RecordBytesLog2)));
  a_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> 32'(m_axi_awlen_o) < StageDepth);

  // W beats only for an offered AW, AWLEN + 1 of them, WLAST on the last one only. The burst
  // on W may still be waiting for its AW handshake.
  logic [7:0] track_w_len;

  assign track_w_len = (track_wlast_q == track_aw_q) ? m_axi_awlen_o : track_len_q[track_wlast_q];

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o |-> (track_aw_q != track_wlast_q) || m_axi_awvalid_o);
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_w_fire |-> m_axi_wlast_o == (track_beat_q == track_w_len));

  // At most four bursts between AW and B
  a_outstanding_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(desc_idx_t'(track_aw_q - track_b_q)) + 32'(m_axi_awvalid_o)
          <= MaxOutstanding);

  // The write pointer moves only over a burst of the armed ring answered OKAY, by its length
  // and from its first slot, and never again once a response left it in place
  a_wptr_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_rise |-> wptr == '0);
  a_wptr_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_past_q && !enable_rise && (wptr != track_wptr_q) |-> track_b_current_q
          && track_b_okay_q && !track_frozen_q && (track_wptr_q == track_b_slot_q)
          && (wptr == track_b_slot_q + RingPtrBits'(track_b_len_q) + 1'b1));
`endif

endmodule

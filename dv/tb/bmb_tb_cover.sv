// Cover points of the test plan, bound into bmb_tcspc and read from the coverage database
module bmb_tb_cover
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,
    input logic clip_valid,
    input clip_rpt_t clip,
    input logic res_valid,
    input res_t res,
    input logic res_ready
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned PtrBits = 4;
  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned ClipLsb = CountersPerWord * CounterBits;
  localparam int unsigned Bins = Cfg.CoarseBins;

  // Lane tags of bank requests
  // A tag follows each request of a bank from its push through the queue, its merges and the
  // pipeline stages, so a forward or an add can be traced to the lanes it came from. Bit 2
  // marks a same-word pair, both lanes' events of one cycle in one request.
  typedef logic [2:0] tag_t;

  localparam tag_t TagLane0 = 3'b001;
  localparam tag_t TagLane1 = 3'b010;
  localparam tag_t TagBoth = 3'b011;

  logic [Banks-1:0] fwd_read;
  logic [Banks-1:0] fwd_syndrome;
  logic [Banks-1:0] fwd_correct;
  logic [Banks-1:0] fwd_hold;
  tag_t [Banks-1:0] head_tag;
  logic [Banks-1:0] queue_merge;
  logic [Banks-1:0] queue_full;
  logic [Banks-1:0] scan_slot_waiting;
  logic [Banks-1:0] clip_pair;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    tag_t [1:0] push_tag;
    tag_t [1:0] stage_tag_q;
    tag_t entry_tag_q[QueueDepth];
    tag_t read_tag_q;
    tag_t syndrome_tag_q;
    tag_t correct_tag_q;
    tag_t head;
    tag_t add_tag;
    logic [PtrBits-1:0] write_ptr;
    logic [PtrBits-1:0] read_ptr;
    logic [1:0] fresh;
    logic [1:0][QueueDepth-1:0] merge_hit;
    logic [ClipBits-1:0] clip_before;
    logic [ClipBits-1:0] clip_after;
    logic adding;

    // Push stage
    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        push_tag[lane] = (lane == 0) ? TagLane0 : TagLane1;
      end
      if (u_accum.g_bank[bank].u_bank.push_valid_i[0] && u_accum.same_word) begin
        push_tag[0] = 3'b111;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_accum.g_bank[bank].u_bank.push_valid_i[lane]) begin
          stage_tag_q[lane] <= push_tag[lane];
        end
      end
    end

    // Queue entries, written as the queue writes its own
    assign write_ptr = u_accum.g_bank[bank].u_bank.u_queue.write_ptr_q;
    assign read_ptr = u_accum.g_bank[bank].u_bank.u_queue.read_ptr_q;
    assign fresh = u_accum.g_bank[bank].u_bank.u_queue.fresh;
    assign merge_hit = u_accum.g_bank[bank].u_bank.u_queue.merge_hit;

    always_ff @(posedge clk_i) begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (merge_hit[0][entry]) begin
          entry_tag_q[entry] <= entry_tag_q[entry] | stage_tag_q[0];
        end else if (merge_hit[1][entry]) begin
          entry_tag_q[entry] <= entry_tag_q[entry] | stage_tag_q[1];
        end
      end
      if (|fresh) begin
        entry_tag_q[write_ptr] <= fresh[0] ? stage_tag_q[0] : stage_tag_q[1];
      end
      if (&fresh) begin
        entry_tag_q[write_ptr+PtrBits'(1)] <= stage_tag_q[1];
      end
    end

    // The head is always the entry at the read pointer
    assign head = entry_tag_q[read_ptr];
    assign head_tag[bank] = head;

    // Pipeline stages
    always_ff @(posedge clk_i) begin
      read_tag_q <= u_accum.g_bank[bank].u_bank.read_go ? head : '0;
      syndrome_tag_q <= read_tag_q | (u_accum.g_bank[bank].u_bank.match_read1 ? head : '0);
      correct_tag_q <= syndrome_tag_q | (u_accum.g_bank[bank].u_bank.match_syn ? head : '0);
    end

    // Forwards
    assign fwd_read[bank] = u_accum.g_bank[bank].u_bank.match_read1;
    assign fwd_syndrome[bank] = u_accum.g_bank[bank].u_bank.match_syn;
    assign fwd_correct[bank] = u_accum.g_bank[bank].u_bank.match_fix;
    assign fwd_hold[bank] = u_accum.g_bank[bank].u_bank.absorb;

    // Queue
    assign queue_merge[bank] = |merge_hit;
    assign queue_full[bank] = u_accum.queue_count[bank] == 5'(QueueDepth);

    // Scan slot taken while a queued increment waits for the port
    assign scan_slot_waiting[bank] = u_accum.g_bank[bank].u_bank.scan_first
        && u_accum.g_bank[bank].u_bank.head_valid;

    // Adds of the hold stage that clip a same-word pair
    assign adding = u_accum.g_bank[bank].u_bank.fix_rmw || u_accum.g_bank[bank].u_bank.absorb;
    assign add_tag = u_accum.g_bank[bank].u_bank.fix_rmw
        ? (correct_tag_q | (u_accum.g_bank[bank].u_bank.match_fix ? head : '0)) : head;
    assign clip_before = u_accum.g_bank[bank].u_bank.add_word[ClipLsb+:ClipBits];
    assign clip_after = u_accum.g_bank[bank].u_bank.added[ClipLsb+:ClipBits];
    assign clip_pair[bank] = adding && add_tag[2] && (clip_after >= clip_before + ClipBits'(2));
  end

  // Marker direction, registered beside the shot
  logic jump_back_q;

  always_ff @(posedge clk_i) begin
    jump_back_q <= u_ingress.seq_delta[SeqBits-1];
  end

  // Held frame timestamps newly marked by the sweep
  logic [3:0] frame_marked;

  always_comb begin
    frame_marked[0] = u_seq.u_frame.in_frame_q && u_seq.u_frame.running_frame.stale
        && !u_seq.u_frame.frame_stale_q;
    frame_marked[1] = 1'b0;
    for (int entry = 0; entry < 4; entry++) begin
      if (entry < int'(u_seq.u_aborts.count_q)) begin
        frame_marked[1] |= u_seq.u_aborts.marked[entry].stale
            && !u_seq.u_aborts.entry_q[entry].stale;
      end
    end
    frame_marked[2] = (u_seq.u_jobs.job_q != '0)
        && u_seq.u_jobs.job_frame.stale && !u_seq.u_jobs.job_frame_q.stale;
    frame_marked[3] = u_fine.active_q && u_fine.frame_marked.stale && !u_fine.frame_q.stale;
  end

  // Corner cases of the requirements
  logic search_done;

  assign search_done = u_peak.u_finish.done_o;

  cover_first_coarse_bin :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  search_done && ((u_peak.u_finish.pass_q[0] && u_peak.u_finish.top_q[0].bin == '0)
                  || (u_peak.u_finish.pass_q[1] && u_peak.u_finish.top_q[1].bin == '0)));
  cover_last_coarse_bin :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  search_done && ((u_peak.u_finish.pass_q[0]
                  && 32'(u_peak.u_finish.top_q[0].bin) == Bins - 1)
                  || (u_peak.u_finish.pass_q[1] && 32'(u_peak.u_finish.top_q[1].bin) == Bins - 1)));
  cover_two_returns_one_window :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(u_fine.u_engine.on_second_q));
  cover_merged_return :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  res_valid && res_ready && (res.body.ret[0].merged || res.body.ret[1].merged));
  cover_saturated_bin :
  cover property (@(posedge clk_i) disable iff (!rst_n) clip_valid && clip.count != '0);
  cover_ecc_in_search :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  !u_accum.u_scan.half_q && |(u_accum.scan_ret_valid & u_accum.scan_ret_error));
  cover_reset_fine_lost_marker :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(rst_n)
                  && $past(u_seq.u_frame.in_frame_q && u_seq.u_frame.phase_q == PhaseFine
                  && u_seq.u_frame.degraded_q));

  // Forwarding, any bank
  cover_forward_read_lane0 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_read & tag_match(head_tag, TagLane0)));
  cover_forward_read_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_read & tag_match(head_tag, TagLane1)));
  cover_forward_read_both :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_read & tag_match(head_tag, TagBoth)));
  cover_forward_syndrome_lane0 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_syndrome & tag_match(head_tag, TagLane0)));
  cover_forward_syndrome_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_syndrome & tag_match(head_tag, TagLane1)));
  cover_forward_syndrome_both :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_syndrome & tag_match(head_tag, TagBoth)));
  cover_forward_correct_lane0 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_correct & tag_match(head_tag, TagLane0)));
  cover_forward_correct_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_correct & tag_match(head_tag, TagLane1)));
  cover_forward_correct_both :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_correct & tag_match(head_tag, TagBoth)));
  cover_forward_hold_lane0 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_hold & tag_match(head_tag, TagLane0)));
  cover_forward_hold_lane1 :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_hold & tag_match(head_tag, TagLane1)));
  cover_forward_hold_both :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |(fwd_hold & tag_match(head_tag, TagBoth)));

  // Bank queues, any bank
  cover_queue_merge :
  cover property (@(posedge clk_i) disable iff (!rst_n) |queue_merge);
  cover_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_n) |queue_full);
  cover_clip_both_lanes :
  cover property (@(posedge clk_i) disable iff (!rst_n) |clip_pair);
  cover_scan_slot_full_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  |scan_slot_waiting && (&u_accum.take));

  // Abort causes
  cover_abort_jump_back :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  u_seq.u_frame.mark_abort && !u_seq.u_frame.mark_timeout && jump_back_q);
  cover_abort_jump_forward :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  u_seq.u_frame.mark_abort && !u_seq.u_frame.mark_timeout && !jump_back_q);
  cover_abort_marker_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_n) u_seq.u_frame.mark_timeout);

  // Error words of a host read of the last-good table
  logic table_read_done;

  assign table_read_done = u_regs.done && u_regs.lg_read_q && !u_regs.error_q;

  cover_word_stale :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  table_read_done && u_regs.prdata_q == LgWordStale);
  cover_word_corrupt :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  table_read_done && u_regs.prdata_q == LgWordCorrupt);
  cover_word_empty :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  table_read_done && u_regs.prdata_q == LgWordEmpty);
  cover_word_no_snapshot :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  table_read_done && u_regs.prdata_q == LgWordNoSnapshot);

  // Ring
  logic response_counted;

  assign response_counted = u_result.u_ring.b_tracked && u_result.u_ring.b_counted;

  cover_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_n) u_result.u_ring.drop_full);
  cover_ring_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  u_result.u_ring.commit
                  && ((u_result.u_ring.alloc_q & u_result.u_ring.mask_q) == u_result.u_ring.mask_q));
  cover_ring_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  response_counted && u_result.u_ring.m_axi_bresp_i == 2'b10);
  cover_ring_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  response_counted && u_result.u_ring.m_axi_bresp_i == 2'b11);
  cover_ring_response_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  u_result.u_ring.timeout && u_result.u_ring.b_counted);

  // Interrupt queue
  logic irq_push;

  assign irq_push = u_regs.u_irq_queue.push;

  cover_irq_full_lost :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  u_regs.u_irq_queue.full && u_regs.u_irq_queue.push_request
                  && !u_regs.u_irq_queue.push);
  cover_irq_threshold :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  irq_push && u_regs.u_irq_queue.pending_vector.cls == ClassThreshold);
  cover_irq_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  irq_push && u_regs.u_irq_queue.pending_vector.cls == ClassOverflow);
  cover_irq_error :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  irq_push && u_regs.u_irq_queue.pending_vector.cls == ClassError);
  cover_irq_self_test :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  irq_push && u_regs.u_irq_queue.pending_vector.cls == ClassSelfTest);

  // Wrap sweep marks
  cover_sweep_queued_record :
  cover property (@(posedge clk_i) disable iff (!rst_n)
                  (|u_result.u_record_queue.newly) || u_result.in_marked
                  || u_result.u_ring.cand_marked);
  cover_sweep_table_entry :
  cover property (@(posedge clk_i) disable iff (!rst_n) u_result.u_table.s2_mark);
  cover_sweep_frame_timestamp :
  cover property (@(posedge clk_i) disable iff (!rst_n) |frame_marked);

  // Self-test
  logic selftest_done;
  logic [5:0] selftest_pass;

  assign selftest_done = u_regs.u_selftest.done_q;
  assign selftest_pass = u_regs.u_selftest.pass_q;

  cover_selftest_pass_0 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[0]);
  cover_selftest_pass_1 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[1]);
  cover_selftest_pass_2 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[2]);
  cover_selftest_pass_3 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[3]);
  cover_selftest_pass_4 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[4]);
  cover_selftest_pass_5 :
  cover property (@(posedge clk_i) disable iff (!rst_n) $rose(selftest_done) && selftest_pass[5]);
  cover_selftest_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_n) u_regs.u_selftest.timeout);

  // Builds
  cover_build_default :
  cover property (@(posedge clk_i) disable iff (!rst_n) Cfg == CfgDefault);
  cover_build_small :
  cover property (@(posedge clk_i) disable iff (!rst_n) Cfg == CfgSmall);
  cover_build_wide :
  cover property (@(posedge clk_i) disable iff (!rst_n) Cfg == CfgWide);

  function automatic logic [Banks-1:0] tag_match(tag_t [Banks-1:0] tags, tag_t lanes);
    logic [Banks-1:0] match;
    for (int bank = 0; bank < Banks; bank++) begin
      match[bank] = tags[bank][1:0] == lanes[1:0];
    end
    return match;
  endfunction

endmodule

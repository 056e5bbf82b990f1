// Markers that end a frame at index T + C - 1 out of each of its phases

  localparam int unsigned SkipCoarse = 12;
  localparam int unsigned SkipGap = 16;
  localparam int unsigned SkipFine = 24;
  localparam int unsigned SkipLength = SkipCoarse + SkipGap + SkipFine;
  localparam int unsigned SkipTarget = SkipLength + SkipCoarse - 1;

  // A return in seven pixels of eight over a light ambient
  task automatic scene_skip_returns();
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = 1.0 / real'(1 << TimeBits);
      if (pixel % 8 != 7) spad.add_target(pixel, 300.0 + real'($urandom_range(15600)), 1.5);
    end
  endtask

  // Half 0 on the unit channels after a skip: its first scan word from the next gap start
  // on and the last loss report that no delivered pixel stands behind (the empty of the half
  // the skip left unread)
  longint unsigned skip_marker_cycle;
  longint unsigned skip_gap_cycle;
  longint unsigned skip_first_scan;
  longint unsigned skip_last_report;
  // Context entries with cause deadline by frame tag, one tag per cut search in this test
  int unsigned skip_cut_entries[int];

  task automatic watch_skip_half0();
    longint stopped = 0;
    forever begin
      @(negedge clk);
      if (skip_gap_cycle != 0 && skip_first_scan == 0 && u_dut.u_tb_chan_mon.scan_valid &&
          u_dut.u_tb_chan_mon.scan_ready && !u_dut.u_tb_chan_mon.scan.half)
        skip_first_scan = cycle + 1;
      if (u_dut.u_tb_chan_mon.ctx_valid && u_dut.u_tb_chan_mon.ctx.cause == CauseDeadline) begin
        int tag = int'(u_dut.u_tb_chan_mon.ctx.tag);
        if (!skip_cut_entries.exists(tag)) skip_cut_entries[tag] = 0;
        skip_cut_entries[tag]++;
      end
      if (sb.stopped_reports != stopped) begin
        stopped = sb.stopped_reports;
        if (skip_marker_cycle != 0) skip_last_report = cycle;
      end
    end
  endtask

  task automatic skip_to_last_coarse(int unsigned frame, int unsigned from, bit rest,
                                     string what);
    skip_marker_cycle = 0;
    skip_gap_cycle = 0;
    skip_first_scan = 0;
    skip_last_report = 0;
    skip_markers(frame, from, SkipTarget, rest);
    skip_marker_cycle = cycle;
    check_shot(PhaseCoarse, frame + 1, what);
    wait_marker_index(frame + 1, SkipCoarse);
    skip_gap_cycle = cycle;
    check_shot(PhaseGap, frame + 1, {what, ", gap start one shot later"});
    spad.stream = StreamPhysics;
    wait_marker_index(frame + 1, SkipCoarse + SkipGap);
    $display("FIGURE marker_skip_last_coarse %s: gap start %0d and first half 0 scan word from there %0d cycles after the skip, last loss report without a delivered pixel %0d cycles after it",
             what, skip_gap_cycle - skip_marker_cycle, skip_first_scan - skip_marker_cycle,
             (skip_last_report == 0) ? 0 : skip_last_report - skip_marker_cycle);
  endtask

  task automatic test_marker_skip_last_coarse();
    bit degraded[7] = '{1, 1, 1, 1, 1, 1, 0};
    bit estimated[7] = '{0, 1, 0, 1, 1, 1, 1};
    bit [31:0] misses;
    int unsigned cut_runs = 0;
    sb.allow_partial_scan = 1'b1;
    sb.check_deadline_records = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(SkipCoarse, SkipGap, SkipFine);
    reg_write("SEQ_LIMIT", 255);
    scene_skip_returns();
    fork
      watch_skip_half0();
    join_none
    follow_start();
    begin_frames();

    // Out of the coarse phase: half 0 is emptied while frame 1 has its one coarse shot, so
    // the lanes rest in that shot
    skip_to_last_coarse(0, 5, 1'b1, "coarse phase left");

    // Out of the gap while the search of frame 2 still reads half 0
    skip_to_last_coarse(2, SkipCoarse + 1, 1'b1, "gap left with the search running");

    // Out of the fine phase: frame 5 takes events in its one coarse shot, and its gap start
    // is the deadline of frame 4's estimation. Frame 5's estimation may meet the gap start
    // of frame 6 as well. Frame 6 has a return in every fourth pixel, so its estimation fits
    // in the tail.
    skip_to_last_coarse(4, SkipCoarse + SkipGap + 6, 1'b0, "fine phase left");
    scene_targets(1.0, 0.6);

    check_at(6, 1, PhaseCoarse, "frame 6");
    end_frames();
    wait_frame_done(6);
    drain_block();

    final_checks(1'b1);
    check_pixel_totals();
    foreach (degraded[frame]) begin
      int cause = (frame == 4 || frame == 5) ? -1 : int'(CauseNone);
      check_frame_records(frame, degraded[frame], estimated[frame] ? Cfg.Pixels : 0, cause);
    end
    begin
      int frames[$];
      foreach (estimated[frame]) if (estimated[frame]) frames.push_back(frame);
      check_no_record_lost(frames, "marker_skip_last_coarse");
      if (sb.ring_records != frames.size() * Cfg.Pixels)
        fail($sformatf("the ring holds %0d records, expected %0d for %0d estimated frames",
                       sb.ring_records, frames.size() * Cfg.Pixels, frames.size()));
    end
    if (sb.res_checked + sb.res_cause[CauseDeadline] != sb.res_count)
      fail($sformatf("%0d of %0d records checked against the model or the deadline form",
                     sb.res_checked + sb.res_cause[CauseDeadline], sb.res_count));

    // Every deadline that cut a running search or estimation is one miss: the search of
    // frame 2, the estimation of frame 4 and any other run that sent deadline outputs
    foreach (skip_cut_entries[tag]) cut_runs++;
    for (int frame = 0; frame < 7; frame++)
      if (sb.deadline_records.exists(frame) && sb.deadline_records[frame] != 0) cut_runs++;
    if (!skip_cut_entries.exists(2))
      fail("the search of frame 2 sent no entry with cause deadline, the skip out of its gap did not cut it");
    if (!sb.deadline_records.exists(4) || sb.deadline_records[4] == 0)
      fail("frame 4 has no deadline record, its estimation was not cut by the gap start of frame 5");
    reg_read("DEADLINE_MISSES", misses);
    $display("FIGURE marker_skip_last_coarse DEADLINE_MISSES %0d, runs cut %0d, records %0d, against the model %0d, deadline %0d",
             misses, cut_runs, sb.res_count, sb.res_checked, sb.res_cause[CauseDeadline]);
    if (misses != cut_runs)
      fail($sformatf("DEADLINE_MISSES %0d, %0d runs sent deadline outputs", misses, cut_runs));
    check_marker_counters(6, 7, 0);
  endtask

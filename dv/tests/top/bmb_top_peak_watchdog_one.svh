// WATCHDOG of one cycle through the peak search (Interface specification, Aborted frames
// and watchdogs)

  // WATCHDOG 1 from the gap start to the fine start of each of three frames, so the search
  // gives pixels up before its first scan word arrives and the estimations run without a
  // limit. The coarse phase is long enough for a whole estimation. Every pixel still gets one
  // context per frame, given up or as the model says, and one record.
  task automatic test_peak_watchdog_one();
    localparam int unsigned Coarse = 16;
    localparam int unsigned Gap = 16;
    localparam int unsigned Fine = 4;
    longint entries_before;
    bit [31:0] expiries;
    reset_block();
    wait_cleared();
    setup_block(Coarse, Gap, Fine);
    scene_targets(1.0, 0.6);
    entries_before = cover_counts.ctx_entries;
    start_frames();
    for (int frame = 0; frame < 3; frame++) begin
      wait_frame_index(frame, Coarse);
      reg_write("WATCHDOG", 1);
      wait_frame_index(frame, Coarse + Gap);
      reg_write("WATCHDOG", 0);
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    reg_read("WATCHDOGS", expiries);
    $display("FIGURE peak_watchdog_one: contexts %0d (%0d given up, %0d as the model), records %0d checked %0d with cause watchdog %0d, WATCHDOGS %0d",
             cover_counts.ctx_entries - entries_before, sb.watchdog_ctx, sb.ctx_checked,
             sb.res_count, sb.res_checked, sb.res_cause[CauseWatchdog], expiries);
    for (int frame = 0; frame < 3; frame++) begin
      for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++)
        if (!sb.ctx_store.exists(frame * PixelsMax + pixel))
          fail($sformatf("frame %0d: no context of pixel %0d", frame, pixel));
      if (!sb.frame_records.exists(frame) || sb.frame_records[frame] != Cfg.Pixels)
        fail($sformatf("frame %0d: %0d records, expected %0d", frame,
                       sb.frame_records.exists(frame) ? sb.frame_records[frame] : 0, Cfg.Pixels));
    end
    if (cover_counts.ctx_entries - entries_before != longint'(sb.frames.started) * Cfg.Pixels)
      fail($sformatf("%0d contexts for %0d frames of %0d pixels",
                     cover_counts.ctx_entries - entries_before, sb.frames.started, Cfg.Pixels));
    if (sb.watchdog_ctx == 0) fail("no context given up with WATCHDOG 1");
  endtask

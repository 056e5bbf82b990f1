// Top-level tests of the AXI4 channel order, maintenance writes while frames run and the
// turnaround behind a processing deadline

  // A slave that ties AW to W never holds a handshake back for this long, so a longer wait
  // with AWVALID or WVALID high and no handshake on either channel is a deadlock
  localparam int unsigned AxiStallLimit = 20000;

  task automatic axi_stall_watchdog();
    int unsigned quiet = 0;
    forever begin
      @(posedge clk);
      if (!tb_if.rst_n || !(tb_if.awvalid || tb_if.wvalid) ||
          (tb_if.awvalid && tb_if.awready) || (tb_if.wvalid && tb_if.wready))
        quiet = 0;
      else if (++quiet == AxiStallLimit) begin
        fail($sformatf("AXI deadlock: AWVALID %0d WVALID %0d for %0d cycles with no AW or W handshake (AW offers %0d taken %0d, W bursts %0d)",
                       tb_if.awvalid, tb_if.wvalid, AxiStallLimit, axi.aw_offers, axi.aw_taken,
                       axi.w_bursts));
        finish_test();
      end
    end
  endtask

  // Frames under slaves that tie one channel to the other: W held until its AW is offered,
  // AW held until its data is offered, then both at once. Every record must reach the ring
  // equal to the model's.
  task automatic test_axi_wfirst();
    string names[3] = '{"W waits for AW", "AW waits for W", "both"};
    int unsigned frame_counts[3] = '{2, 2, 1};
    int unsigned bursts[3];
    int unsigned early[3];
    int frames[$];
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    fork
      axi_stall_watchdog();
    join_none
    start_frames();
    foreach (names[mode]) begin
      int unsigned bursts_before = axi.bursts;
      int unsigned early_before = axi.early_beat_total;
      axi.w_waits_for_aw = (mode != 1);
      axi.aw_waits_for_w = (mode != 0);
      $display("axi_wfirst: %s from cycle %0d", names[mode], cycle);
      run_frames(frame_counts[mode]);
      bursts[mode] = axi.bursts - bursts_before;
      early[mode] = axi.early_beat_total - early_before;
    end
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    foreach (sb.frames.done_frames[index]) frames.push_back(int'(sb.frames.done_frames[index]));
    check_no_record_lost(frames, "axi_wfirst");
    foreach (names[mode]) begin
      $display("FIGURE axi_wfirst %s: %0d bursts, %0d W beats taken ahead of their AW", names[mode],
               bursts[mode], early[mode]);
      if (bursts[mode] == 0) fail($sformatf("%s: no burst written", names[mode]));
    end
    if (early[1] == 0) fail("AW waits for W: no W beat was taken ahead of its AW");
    if (axi.aw_taken_without_w != 0 || axi.w_ahead_of_aw != 0)
      fail($sformatf("testbench slave broke its own rule: %0d AW taken without their data, %0d W beats taken before their AW",
                     axi.aw_taken_without_w, axi.w_ahead_of_aw));
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
  endtask

  // A refused GO with WRITE leaves the maintenance registers and the row as they were
  task automatic maint_write_refused(int unsigned row, bit [31:0] ctrl, string what);
    bit [31:0] status_before;
    bit [31:0] status_after;
    bit [31:0] data;
    bit slverr;
    reg_read("MAINT_STATUS", status_before);
    reg_read("STATUS", data);
    if (data[0]) fail($sformatf("%s: STATUS 0x%08h, the case needs IDLE low", what, data));
    apb.write(reg_addr("MAINT_CTRL", 0), ctrl, slverr);
    reg_read("MAINT_STATUS", status_after);
    if (!slverr) begin
      fail($sformatf("%s: MAINT_CTRL 0x%01h to bank 0 row %0d taken while frames run, PSLVERR expected",
                     what, ctrl, row));
      for (int poll = 0; poll < 100 && status_after[0]; poll++)
        reg_read("MAINT_STATUS", status_after);
    end else if (status_after != status_before)
      fail($sformatf("%s: MAINT_STATUS 0x%08h after the refused write, 0x%08h before", what,
                     status_after, status_before));
  endtask

  // GO with WRITE, normal and raw, to bank 0 rows 0 and the first of the fine half in every
  // phase of a running frame, each refused. A GO read in every phase answers within the
  // host bound. Every record and the invariant stay exact.
  task automatic test_maint_write_busy();
    localparam int unsigned CoarseShots = 64;
    localparam int unsigned GapShots = 16;
    localparam int unsigned FineShots = 24;
    phase_e phases[3] = '{PhaseCoarse, PhaseGap, PhaseFine};
    int unsigned indices[3] = '{20, CoarseShots + 4, CoarseShots + GapShots + 8};
    int unsigned rows[2] = '{0, 1 << (row_bits(Cfg) - 1)};
    bit [79:0] pattern = MaintPattern & maint_mask();
    int unsigned frame;
    int unsigned elapsed;
    bit [31:0] status;
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(CoarseShots, GapShots, FineShots);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    frame = sb.frames.frame;
    foreach (phases[phase]) begin
      string what;
      wait_frame_index(frame, indices[phase]);
      what = $sformatf("frame %0d %s", frame, phases[phase].name());
      if (sb.frames.phase != phases[phase])
        fail($sformatf("%s: the frame tracker is in phase %s", what, sb.frames.phase.name()));
      foreach (rows[index]) begin
        maint_load(0, rows[index], pattern, 24'h0);
        maint_write_refused(rows[index], MaintGo | MaintWrite, {what, ", write"});
        maint_write_refused(rows[index], MaintGo | MaintWrite | MaintRaw, {what, ", raw write"});
        maint_timed(32'h0, elapsed, status, {what, ", read"});
        check_host_latency(elapsed, {what, ", read"});
        if ((status & (MaintFlags | MaintTimeout)) != 0)
          fail($sformatf("%s: read of bank 0 row %0d, MAINT_STATUS 0x%08h", what, rows[index],
                         status));
      end
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    foreach (rows[index]) check_word_zero(0, rows[index], "idle block after the refused writes");
    $display("FIGURE maint_write_busy %0d host reads, worst GO to DONE %0d cycles (bound %0d), records %0d checked %0d",
             maint_host_requests, maint_host_worst, MaintHostBound, sb.res_count, sb.res_checked);
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
  endtask

  // AWREADY low from a quarter into frame 0's estimation until frame 2's fine phase. Frame 0's
  // run gets its deadline at frame 1's gap start, and at frame 2's gap start frame 1's fine
  // job is due as well, so it starts with its deadline while frame 2's peak search also needs
  // the scan engine. TURNAROUND of both gaps is read in their fine phases.
  task automatic test_turnaround_late();
    localparam int unsigned CoarseShots = 64;
    localparam int unsigned GapShots = 20;
    localparam int unsigned FineShots = 24;
    localparam int unsigned TurnaroundTarget = 16384;
    bit [31:0] turnaround[3];
    bit [31:0] misses;
    bit [31:0] full;
    bit [31:0] fifo;
    bit [31:0] age;
    int unsigned dropped;
    int unsigned expected;
    reset_block();
    wait_cleared();
    setup_block(CoarseShots, GapShots, FineShots);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    while (!(sb.frame_records.exists(0) && sb.frame_records[0] >= Cfg.Pixels / 4))
      @(negedge clk);
    axi.aw_ready_pct = 0;
    $display("AWREADY low from cycle %0d, %0d records of frame 0 out", cycle, sb.frame_records[0]);

    for (int frame = 1; frame <= 2; frame++) begin
      wait_frame_index(frame, CoarseShots + GapShots + 2);
      reg_read("TURNAROUND", turnaround[frame]);
      $display("FIGURE turnaround_late frame %0d gap: TURNAROUND %0d cycles (target %0d)", frame,
               turnaround[frame], TurnaroundTarget);
      if (turnaround[frame] > TurnaroundTarget || turnaround[frame] == 0)
        fail($sformatf("frame %0d: TURNAROUND %0d outside 1 to %0d", frame, turnaround[frame],
                       TurnaroundTarget));
    end
    axi.aw_ready_pct = 70;
    $display("AWREADY random again from cycle %0d", cycle);

    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    reg_read("DEADLINE_MISSES", misses);
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    reg_read("RING_DROP_AGE", age);
    dropped = full + fifo + age;
    expected = (sb.frames.done_frames.size() + sb.frames.aborted_frames.size()) * Cfg.Pixels;
    $display("FIGURE turnaround_late: records of frame 0 with cause deadline %0d, of frame 1 %0d, DEADLINE_MISSES %0d, ring %0d dropped %0d (full %0d fifo %0d age %0d) of %0d, loss reports of stopped readouts %0d",
             sb.deadline_records.exists(0) ? sb.deadline_records[0] : 0,
             sb.deadline_records.exists(1) ? sb.deadline_records[1] : 0, misses, sb.ring_records,
             dropped, full, fifo, age, expected, sb.stopped_reports);

    // The case is reached only if frame 1's job ran with its deadline due
    if (!sb.cause_records.exists(1) || sb.cause_records[1][CauseDeadline] != Cfg.Pixels)
      fail("frame 1: not every record has cause deadline, so its job did not start with its deadline due");
    foreach (sb.frames.done_frames[index]) begin
      int frame = int'(sb.frames.done_frames[index]);
      if (!sb.frame_records.exists(frame) || sb.frame_records[frame] != Cfg.Pixels)
        fail($sformatf("frame %0d: %0d records, expected %0d", frame,
                       sb.frame_records.exists(frame) ? sb.frame_records[frame] : 0, Cfg.Pixels));
    end
    if (sb.ring_records + dropped != expected)
      fail($sformatf("ring holds %0d records and %0d were dropped, expected %0d", sb.ring_records,
                     dropped, expected));
    // Frames after the stall are estimated in full, every record against the model
    for (int frame = 2; frame <= 3; frame++) begin
      int unsigned in_ring = 0;
      for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++)
        if (sb.ring_store.exists(frame * PixelsMax + pixel)) in_ring++;
      if (!sb.cause_records.exists(frame) || sb.cause_records[frame][CauseNone] != Cfg.Pixels ||
          in_ring != Cfg.Pixels)
        fail($sformatf("frame %0d: %0d records with cause none and %0d in the ring, expected %0d",
                       frame, sb.cause_records.exists(frame) ? sb.cause_records[frame][CauseNone] : 0,
                       in_ring, Cfg.Pixels));
    end
    if (sb.res_checked == 0)
      fail("no record checked against the model");
  endtask

// A frame that leaves its coarse phase one shot short of the next gap, so the gap comes while
// half 0 is still being emptied

  task automatic test_seq_empty_gap();
    localparam int unsigned Coarse = 32;
    localparam int unsigned Gap = 8;
    localparam int unsigned Fine = 16;
    longint gap_cycle = -1;
    longint empty_end = -1;
    longint peak_scan = -1;
    bit empty_at_gap;
    sb.allow_partial_scan = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(Coarse, Gap, Fine);
    reg_write("SEQ_LIMIT", 255);
    scene_targets(1.0, 0.6);
    follow_start();
    begin_frames();

    // Frame 1 jumps from its coarse phase to index T + C - 1, so frame 2 starts in its last
    // coarse shot and half 0 gets an empty
    skip_after_records(1, 3, Coarse + Gap + Fine + Coarse - 1, 1'b1);
    check_shot(PhaseCoarse, 2, "index T + C - 1 out of the coarse phase");

    // The gap of frame 2 must find the empty still running and its scan must wait for it
    wait_marker_index(2, Coarse);
    gap_cycle = cycle;
    empty_at_gap = u_dut.u_seq.clear_run_q && u_dut.u_seq.clear_halves_q[0] && u_dut.clear_busy;
    while (peak_scan < 0 && cycle < gap_cycle + 20000) begin
      @(negedge clk);
      if (empty_end < 0 && !u_dut.clear_busy) empty_end = cycle;
      if (u_dut.scan_cmd.start && !u_dut.scan_cmd.half) begin
        peak_scan = cycle;
        if (u_dut.clear_busy || u_dut.u_seq.clear_run_q)
          fail($sformatf("the peak scan of frame 2 starts at cycle %0d while a clear or empty runs",
                         cycle));
      end
    end
    $display("FIGURE seq_empty_gap: gap marker at cycle %0d, empty running there %0d, empty ended %0d, peak scan started %0d",
             gap_cycle, empty_at_gap, empty_end, peak_scan);
    if (!empty_at_gap) fail("the gap of frame 2 came after the empty of half 0, the case was not reached");
    if (peak_scan < 0) fail("no peak scan for frame 2 within 20,000 cycles of its gap");
    spad.stream = StreamPhysics;

    check_at(3, 1, PhaseCoarse, "frame 3");
    end_frames();
    wait_frame_done(3);
    drain_block();

    final_checks(1'b1);
    check_pixel_totals();
    check_frame_records(0, 1'b0, Cfg.Pixels, CauseNone);
    check_frame_records(1, 1'b1, 0);
    check_frame_records(2, 1'b1, Cfg.Pixels);
    check_frame_records(3, 1'b0, Cfg.Pixels, CauseNone);
    check_marker_counters(2, 4, 0);
  endtask

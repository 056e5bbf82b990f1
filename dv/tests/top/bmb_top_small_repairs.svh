  // Give-ups of the peak search ahead of the scan (Peak search, Watchdog). WATCHDOG = 1 from
  // the gap start gives up the first pixels before the scan reaches them. In a second frame
  // the scan is held 40 cycles at its start, so about 20 pixels go ahead of it, and in a third
  // 400 cycles, so every pixel does. Each pixel must get one entry, and every entry that was
  // not given up must match the model.
  int unsigned ahead_most;
  int unsigned ahead_give_ups;

  task automatic watch_give_ups_ahead();
    forever begin
      @(negedge clk);
      if (u_dut.u_peak.give_up && u_dut.u_peak.out_pixel_q >= u_dut.u_peak.in_pixel_q) begin
        int unsigned lead = int'(u_dut.u_peak.out_pixel_q - u_dut.u_peak.in_pixel_q) + 1;
        ahead_give_ups++;
        if (lead > ahead_most) ahead_most = lead;
      end
    end
  endtask

  task automatic test_peak_give_up_ahead();
    int unsigned holds[3] = '{0, 40, 400};
    int unsigned entries_before;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    fork
      watch_give_ups_ahead();
    join_none
    start_frames();
    run_frames(1);
    foreach (holds[frame]) begin
      while (sb.frames.phase != PhaseCoarse) cycles(16);
      while (sb.frames.phase != PhaseGap) @(negedge clk);
      if (holds[frame] != 0) begin
        force u_dut.scan_valid = 1'b0;
        force u_dut.scan_ready = 1'b0;
      end
      ahead_most = 0;
      ahead_give_ups = 0;
      entries_before = int'(sb.watchdog_ctx);
      reg_write("WATCHDOG", 1);
      if (holds[frame] != 0) begin
        cycles(holds[frame]);
        release u_dut.scan_valid;
        release u_dut.scan_ready;
      end
      while (sb.frames.phase != PhaseFine) cycles(16);
      reg_write("WATCHDOG", 1000000);
      $display("FIGURE peak_give_up_ahead scan held %0d cycles: %0d pixels given up, %0d of them with no word taken, at most %0d ahead of the scan",
               holds[frame], int'(sb.watchdog_ctx) - entries_before, ahead_give_ups, ahead_most);
      if (ahead_give_ups == 0) fail("no pixel given up ahead of the scan");
      if (holds[frame] == 40 && ahead_most <= 4)
        fail($sformatf("a hold of 40 cycles put only %0d pixels ahead of the scan", ahead_most));
      if (holds[frame] == 400 && int'(sb.watchdog_ctx) - entries_before != Cfg.Pixels)
        fail($sformatf("a hold of 400 cycles gave up %0d pixels, expected all %0d",
                       int'(sb.watchdog_ctx) - entries_before, Cfg.Pixels));
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b0);
    check_record_count();
    $display("FIGURE peak_give_up_ahead contexts checked %0d, given up %0d, records checked %0d of %0d",
             sb.ctx_checked, sb.watchdog_ctx, sb.res_checked, sb.res_count);
    if (sb.ctx_checked == 0) fail("no context was checked against the model");
  endtask

  // Markers at the edge that releases the internal reset are ignored (Interface, Reset), and
  // one in the first cycle after it is an ordinary marker. A good and a bad marker are each
  // presented in the last cycle of reset, then a good one in the first cycle after it.
  task automatic reset_with_marker(bit good, int unsigned after);
    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (5) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    tb_if.rst_n = 1'b1;
    // The second rising edge after rst_ni rises releases the internal reset
    repeat (after + 1) @(negedge clk);
    #1;
    tb_if.mk_seq = SeqBits'(7);
    tb_if.mk_parity = good ? ^SeqBits'(7) : !(^SeqBits'(7));
    tb_if.mk_valid = 1'b1;
  endtask

  task automatic test_reset_edge_markers();
    bit [31:0] count;
    int unsigned shots;
    for (int kind = 0; kind < 3; kind++) begin
      shots = 0;
      reset_with_marker(kind != 1, kind == 2 ? 1 : 0);
      repeat (6) begin
        @(posedge clk);
        if (u_dut.shot_valid) shots++;
      end
      reg_read("MARKER_PARITY", count);
      $display("FIGURE reset_edge_markers %s marker %s: shots %0d, MARKER_PARITY %0d",
               kind == 1 ? "bad" : "good", kind == 2 ? "after the release" : "at the release edge",
               shots, count);
      if (kind < 2 && (shots != 0 || count != 0))
        fail("a marker at the edge that releases the reset was taken");
      if (kind == 2 && shots != 1) fail("a marker in the first cycle after reset was not taken");
      wait_cleared();
    end
  endtask

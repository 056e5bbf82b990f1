// Self-tests started just before the wrap sweep

  localparam int unsigned SweepPeriod = 32768;
  localparam int unsigned SweepFirstOffset = 70;
  localparam int unsigned SweepLastOffset = 50;

  // With TS_PRESCALE 0 the timestamp advances every cycle, so the next multiple of 32,768
  // lies a known number of cycles ahead. A crossing closer than 300 cycles is skipped.
  function automatic longint unsigned next_sweep_cycle();
    int unsigned ahead = SweepPeriod - int'(u_dut.u_seq.timestamp_o) % SweepPeriod;
    if (ahead < 300) ahead += SweepPeriod;
    return cycle + ahead;
  endfunction

  task automatic sweep_crossing_seen(longint unsigned crossing);
    while (cycle < crossing) @(negedge clk);
    if (int'(u_dut.u_seq.timestamp_o) % SweepPeriod != 0)
      fail($sformatf("timestamp %0d in cycle %0d, a multiple of %0d expected",
                     u_dut.u_seq.timestamp_o, cycle, SweepPeriod));
  endtask

  task automatic test_selftest_sweep();
    bit [31:0] status;
    bit [31:0] data;
    bit [31:0] uncorrectable_before;
    bit [31:0] updates_before;
    bit [31:0] marked_before;
    bit [31:0] uncorrectable;
    bit [31:0] updates;
    bit [31:0] marked;
    int unsigned passed = 0;

    apb.timeout_cycles = LgReadWaitMax + 16;
    reset_block();
    wait_cleared();
    reg_write("TS_PRESCALE", 0);
    clear_status(32'hFFFF);
    drain_vectors();
    cycles(16);

    for (int offset = SweepFirstOffset; offset >= int'(SweepLastOffset); offset--) begin
      longint unsigned crossing;
      longint unsigned access;
      longint unsigned done_cycle;
      reg_read("TABLE_UNCORRECTABLE", uncorrectable_before);
      reg_read("TABLE_UPDATES", updates_before);
      reg_read("SWEEP_MARKED", marked_before);
      @(negedge clk);
      crossing = next_sweep_cycle();
      fork
        sweep_crossing_seen(crossing);
      join_none

      // GO with the first cycle of its access phase offset cycles before the crossing. The
      // write has one wait state for its idle check, so PREADY comes a cycle later.
      write_at(crossing - offset - 1, "SELFTEST_CTRL", 1);
      done_cycle = cycle;
      access = apb.last_setup_cycle + 1;
      if (access != crossing - offset)
        fail($sformatf("GO access phase at cycle %0d, planned %0d", access, crossing - offset));
      for (int poll = 0; poll < SelftestPolls; poll++) begin
        reg_read("SELFTEST_STATUS", status);
        if (status[1]) break;
      end
      while (cycle <= crossing) @(negedge clk);

      reg_read("TABLE_UNCORRECTABLE", uncorrectable);
      reg_read("TABLE_UPDATES", updates);
      reg_read("SWEEP_MARKED", marked);
      $display("FIGURE selftest_sweep GO %0d cycles before the crossing at cycle %0d, PREADY %0d cycles after the setup: SELFTEST_STATUS 0x%08h, TABLE_UNCORRECTABLE +%0d TABLE_UPDATES +%0d SWEEP_MARKED +%0d",
               offset, crossing, done_cycle - apb.last_setup_cycle, status, uncorrectable - uncorrectable_before,
               updates - updates_before, marked - marked_before);
      if (status != SelftestPassed)
        fail($sformatf("GO %0d cycles before the crossing at cycle %0d: SELFTEST_STATUS 0x%08h, expected 0x%08h",
                       offset, crossing, status, SelftestPassed));
      else passed++;
      reg_read("STATUS", data);
      if (!data[0] || data[5])
        fail($sformatf("GO %0d cycles before the crossing: STATUS 0x%08h after the self-test",
                       offset, data));
      clear_status(32'hFFFF);
      drain_vectors();
    end
    $display("FIGURE selftest_sweep %0d of %0d self-tests passed", passed,
             SweepFirstOffset - SweepLastOffset + 1);
  endtask

// Top-level test of self-tests that meet a wrap sweep

  localparam int unsigned SweepOffsetFirst = 70;
  localparam int unsigned SweepOffsetLast = 50;

  // A GO whose access phase ends the given number of cycles before the cycle in which the
  // timestamp crosses a multiple of 32,768. Cycles are numbered by the edge that ends them.
  task automatic selftest_before_crossing(int unsigned offset);
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] start_counts[string];
    bit [31:0] end_counts[string];
    bit slverr;
    bit [TsBits-1:0] now;
    longint unsigned crossing;
    longint unsigned setup;
    longint unsigned swept = 0;
    bit busy_at_sweep = 1'b0;
    string counters[$] = '{"SWEEPS", "SWEEP_MARKED", "TABLE_UNCORRECTABLE"};
    string label = $sformatf("GO %0d cycles before the crossing", offset);

    foreach (counters[index]) reg_read(counters[index], start_counts[counters[index]]);

    // At TS_PRESCALE 0 the timestamp moves every cycle
    @(negedge clk);
    now = u_dut.u_seq.timestamp_o;
    crossing = cycle + 1 + (32768 - now[14:0]);
    if (crossing < cycle + offset + 16) crossing += 32768;
    setup = crossing - offset - 2;

    fork
      begin
        while (!u_dut.u_seq.ts_sweep_o) @(negedge clk);
        swept = cycle + 1;
        busy_at_sweep = u_dut.u_regs.u_selftest.busy_o;
      end
    join_none
    sync_before(setup);
    apb.transfer(1'b1, reg_addr("SELFTEST_CTRL", 0), 32'h1, 4'hF, data, slverr, 1'b1);
    if (slverr) fail({label, ": GO refused on an idle block"});
    if (apb.last_setup_cycle != setup)
      fail($sformatf("%s: set up at edge %0d, planned %0d", label, apb.last_setup_cycle, setup));
    poll_selftest_done(status, label);
    while (swept == 0 && cycle < crossing + 64) @(negedge clk);

    foreach (counters[index]) reg_read(counters[index], end_counts[counters[index]]);
    $display("FIGURE selftest_sweep offset %0d: SELFTEST_STATUS 0x%08h, sweep at edge %0d (planned %0d), SWEEP_MARKED +%0d, TABLE_UNCORRECTABLE +%0d",
             offset, status, swept, crossing, end_counts["SWEEP_MARKED"] - start_counts["SWEEP_MARKED"],
             end_counts["TABLE_UNCORRECTABLE"] - start_counts["TABLE_UNCORRECTABLE"]);
    if (swept != crossing || !busy_at_sweep)
      fail($sformatf("%s: sweep at edge %0d, busy %0b, planned at %0d while busy", label, swept,
                     busy_at_sweep, crossing));
    if (status != SelftestPassed)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x%08h", label, status,
                     SelftestPassed));

    // Every other entry is empty, and only step 7 meets the corrupt entry
    if (end_counts["SWEEPS"] - start_counts["SWEEPS"] != 1)
      fail($sformatf("%s: SWEEPS grew by %0d, expected 1", label,
                     end_counts["SWEEPS"] - start_counts["SWEEPS"]));
    if (end_counts["SWEEP_MARKED"] != start_counts["SWEEP_MARKED"])
      fail($sformatf("%s: SWEEP_MARKED grew by %0d, expected 0", label,
                     end_counts["SWEEP_MARKED"] - start_counts["SWEEP_MARKED"]));
    if (end_counts["TABLE_UNCORRECTABLE"] - start_counts["TABLE_UNCORRECTABLE"] != 1)
      fail($sformatf("%s: TABLE_UNCORRECTABLE grew by %0d, expected 1", label,
                     end_counts["TABLE_UNCORRECTABLE"] - start_counts["TABLE_UNCORRECTABLE"]));
  endtask

  task automatic test_selftest_sweep();
    reset_block();
    wait_cleared();
    reg_write("TS_PRESCALE", 0);
    for (int offset = SweepOffsetFirst; offset >= int'(SweepOffsetLast); offset--)
      selftest_before_crossing(offset);
  endtask

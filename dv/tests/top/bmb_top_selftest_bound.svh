// Top-level tests of the self-test step bound and of table reads with a wrong record check code

  // Self-test step bound

  localparam int unsigned StepBound = 8192;
  localparam bit [31:0] SelftestPending = 32'h8;
  localparam bit [31:0] TimeoutInStep0 = 32'h0000_0006;
  localparam bit [31:0] TimeoutInStep6 = 32'h0006_0706;
  localparam bit [79:0] SelftestPattern = 80'hA5C3_5A3C_96E1_0F87_4B2D;
  localparam bit [31:0] MaintCorrected0 = 32'h10;
  localparam bit [31:0] MaintDouble0 = 32'h100;
  localparam bit [31:0] MaintAddress0 = 32'h1000;
  localparam bit [31:0] MaintTimeout = 32'h4;
  localparam bit [31:0] MaintPending = 32'h8;
  string bound_counters[$] = '{"ECC_CORRECTED", "ECC_UNCORRECTABLE", "TABLE_CORRECTED",
                               "TABLE_UNCORRECTABLE", "TABLE_UPDATES", "TABLE_CHECK_ERRORS"};

  // Cycles of maintenance requests taken and answered since the last GO, in the numbering of
  // the rising edge that ends the cycle, as sync_before counts setup phases
  longint unsigned maint_answers[$];
  longint unsigned maint_takes[$];

  task automatic watch_maint_answers();
    forever begin
      @(negedge clk);
      if (u_dut.maint_rsp_valid) maint_answers.push_back(cycle + 1);
      if (u_dut.maint_valid && u_dut.maint_ready) maint_takes.push_back(cycle + 1);
    end
  endtask

  task automatic read_counters(output bit [31:0] values[string]);
    foreach (bound_counters[index]) begin
      bit [31:0] value;
      reg_read(bound_counters[index], value);
      values[bound_counters[index]] = value;
    end
  endtask

  // Counter growth since the baseline against the expected growth, unnamed counters 0
  task automatic expect_growth(bit [31:0] baseline[string], int unsigned grown[string],
                               string what);
    bit [31:0] now[string];
    read_counters(now);
    foreach (bound_counters[index]) begin
      string name = bound_counters[index];
      int unsigned expected = grown.exists(name) ? grown[name] : 0;
      if (now[name] - baseline[name] != expected)
        fail($sformatf("%s: %s grew by %0d, expected %0d", what, name, now[name] - baseline[name],
                       expected));
    end
  endtask

  // The queue holds exactly the vectors of these sources, one each
  task automatic expect_only_vectors(int unsigned sources[$], string what);
    int unsigned counts[16];
    int unsigned expected[16];
    pop_vectors(counts);
    foreach (sources[index]) expected[sources[index]] = 1;
    foreach (counts[source])
      if (counts[source] != expected[source])
        fail($sformatf("%s: %0d vectors of source %0d, expected %0d", what, counts[source],
                       source, expected[source]));
  endtask

  // GO with its setup phase at a known edge. SELFTEST_CTRL takes one wait state and a write
  // takes effect in the cycle after its access phase, so BUSY reads 1 from setup + 3.
  task automatic bound_go(output longint unsigned busy_from);
    bit [31:0] data;
    bit slverr;
    longint unsigned setup = cycle + 4;
    maint_answers.delete();
    maint_takes.delete();
    sync_before(setup);
    apb.transfer(1'b1, reg_addr("SELFTEST_CTRL", 0), 32'h1, 4'hF, data, slverr, 1'b1);
    if (slverr) fail("SELFTEST_CTRL.GO refused on an idle block");
    if (apb.last_setup_cycle != setup)
      fail($sformatf("GO set up at edge %0d, planned %0d", apb.last_setup_cycle, setup));
    busy_from = setup + 3;
  endtask

  task automatic expect_selftest_status(bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read("SELFTEST_STATUS", data);
    if (data != expected)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  task automatic poll_selftest_done(output bit [31:0] status, input string what);
    for (int poll = 0; poll < 4000; poll++) begin
      reg_read("SELFTEST_STATUS", status);
      if (status[1]) return;
    end
    // Nothing later can be judged without DONE, so the test ends here
    fail($sformatf("%s: no DONE, SELFTEST_STATUS 0x%08h", what, status));
    finish_test();
  endtask

  // A self-test that must time out. The first cycle of DONE lies in [done_first, done_last];
  // run 0 reads once in the cycle before done_first and sees BUSY, run 1 reads in done_last
  // and sees the final status, PENDING included if it is still set.
  task automatic timeout_run(int run, bit table_step, bit [31:0] final_status, string what,
                             output bit [31:0] status);
    longint unsigned busy_from;
    longint unsigned done_first;
    longint unsigned done_last;
    bit [31:0] data;
    string label = $sformatf("%s, run %0d", what, run);

    bound_go(busy_from);
    if (table_step) begin
      // Step 6 begins in the cycle after the check of step 5, whose answer is the sixth
      while (maint_answers.size() < 6) begin
        @(negedge clk);
        if (cycle > busy_from + StepBound) break;
      end
      if (maint_answers.size() < 6) begin
        fail($sformatf("%s: %0d maintenance answers before the table steps, expected 6", label,
                       maint_answers.size()));
        status = '0;
        return;
      end
      // It begins no later than its own request, which bounds the end from above
      while (!u_dut.lg_req_valid && cycle < busy_from + StepBound) @(negedge clk);
      done_first = maint_answers[5] + 1 + (StepBound - 1) + 2;
      done_last = cycle + 1 + (StepBound - 1) + 2;
      $display("%s: busy from edge %0d, answer of step 5 at edge %0d, request of step 6 from edge %0d",
               label, busy_from, maint_answers[5], cycle + 1);
    end else begin
      done_first = busy_from + (StepBound - 1) + 2;
      done_last = done_first;
    end

    if (run == 0) begin
      reg_read("SELFTEST_STATUS", data);
      if ((data & ~SelftestPending) != SelftestBusy)
        fail($sformatf("%s: SELFTEST_STATUS 0x%08h while it runs, BUSY alone expected", label,
                       data));
      reg_read("STATUS", data);
      if (data[0] || !data[5])
        fail($sformatf("%s: STATUS 0x%08h while it runs, IDLE low and SELFTEST_BUSY high expected",
                       label, data));
      expect_slverr({label, ": CTRL.ENABLE while it runs"}, 1'b1, reg_addr("CTRL", 0), CtrlEnable);
      read_exactly_at(done_first - 1, "SELFTEST_STATUS", data);
      $display("FIGURE selftest_timeout %s: edge %0d after BUSY, SELFTEST_STATUS 0x%08h",
               label, done_first - 1 - busy_from, data);
      if ((data & ~SelftestPending) != SelftestBusy)
        fail($sformatf("%s: SELFTEST_STATUS 0x%08h one cycle before the earliest end, BUSY expected",
                       label, data));
      poll_selftest_done(data, label);
    end else begin
      read_exactly_at(done_last, "SELFTEST_STATUS", data);
      $display("FIGURE selftest_timeout %s: edge %0d after BUSY, SELFTEST_STATUS 0x%08h",
               label, done_last - busy_from, data);
    end
    status = data;
    if ((data & ~SelftestPending) != final_status)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h after the timeout, expected 0x%08h with or without PENDING",
                     label, data, final_status));

    // Idle again, the status held, one SELF_TEST vector
    reg_read("STATUS", data);
    if (!data[0] || data[5])
      fail($sformatf("%s: STATUS 0x%08h after the timeout, IDLE high and SELFTEST_BUSY low expected",
                     label, data));
    cycles(500);
    expect_selftest_status(status, {label, ", 500 cycles later"});
    if ((status & SelftestPending) == 0 && (u_dut.maint_valid || u_dut.lg_req_valid))
      fail($sformatf("%s: request still offered with PENDING clear (maint_valid %0d lg_req_valid %0d)",
                     label, u_dut.maint_valid, u_dut.lg_req_valid));
    reg_read("EVENT_STATUS", data);
    if (!data[RefSrcSelfTest]) fail($sformatf("%s: EVENT_STATUS 0x%04h without SELF_TEST", label, data[15:0]));
    expect_only_vectors('{RefSrcSelfTest}, label);
    clear_status(32'hFFFF);
  endtask

  // PENDING clears within a few cycles once the answer can arrive
  task automatic expect_pending_clear(bit [31:0] final_status, string what);
    bit [31:0] data;
    for (int poll = 0; poll < 4; poll++) begin
      reg_read("SELFTEST_STATUS", data);
      if ((data & SelftestPending) == 0) break;
    end
    if (data != final_status)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h after the release, expected 0x%08h", what, data,
                     final_status));
  endtask

  // The block can be enabled after a timeout
  task automatic enable_after_timeout(string what);
    bit slverr;
    apb.write(reg_addr("CTRL", 0), CtrlEnable, slverr);
    if (slverr) fail($sformatf("%s: CTRL.ENABLE refused after the timeout", what));
    reg_write("CTRL", 32'h0);
    wait_idle();
  endtask

  // The next self-test passes in full and leaves clean rows and empty entries
  task automatic selftest_passes(string what);
    longint unsigned busy_from;
    bit [31:0] status;
    bound_go(busy_from);
    poll_selftest_done(status, what);
    $display("FIGURE selftest_timeout %s: SELFTEST_STATUS 0x%08h", what, status);
    if (status != SelftestPassed)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x%08h", what, status, SelftestPassed));
    expect_only_vectors('{RefSrcSelfTest, RefSrcTableError}, what);
    clear_status(32'hFFFF);
    for (int row = 0; row < 3; row++) maint_read_row(row);
    for (int pixel = 0; pixel < 2; pixel++) expect_lg_entry(pixel, TbLgEmpty, what);
  endtask

  // All four words of an entry read through APB
  task automatic expect_lg_entry(int pixel, bit [31:0] expected, string what);
    apb.timeout_cycles = LgWaitMax + 16;
    for (int word = 0; word < 4; word++) begin
      bit [31:0] data;
      apb.rd(lg_addr(pixel, word), data);
      if (data != expected)
        fail($sformatf("%s: LG[%0d] word %0d reads %s, expected %s", what, pixel, word,
                       tb_lg_word_name(data), tb_lg_word_name(expected)));
    end
    apb.timeout_cycles = 64;
  endtask

  // A host request after the self-test gets its own answer
  task automatic host_maintenance(string what);
    bit [79:0] pattern = MaintPatternOther & maint_mask();
    bit [31:0] status;
    bit [23:0] check;
    bit [23:0] syndrome;
    maint_load(0, 0, pattern, 24'h0);
    maint_go(MaintWrite, status, what);
    if (status != MaintDone) fail($sformatf("%s: write answered MAINT_STATUS 0x%08h", what, status));
    maint_expect(0, 0, MaintDone, pattern, what, check, syndrome);
    maint_load(0, 0, 80'h0, 24'h0);
    maint_go(MaintWrite, status, what);
    maint_read_row(0);
  endtask

  // Frames with exact records. The ring registers are written only once, because they are
  // refused while the ring is enabled. Markers, events and the host's ring polls stop
  // afterwards, so that the exact-cycle reads of the next case find the bus free.
  task automatic frames_after(string what, bit first);
    $display("frames after %s from cycle %0d", what, cycle);
    if (first) setup_block(64, 16, 24);
    scene_targets(0.5, 0.6);
    start_frames();
    run_frames(2);
    stop_frames();
    drain_block();
    drive_markers = 1'b0;
    spad.stream = StreamOff;
    host_running = 1'b0;
    cycles(3 * host_poll_cycles);
  endtask

  task automatic read_exactly_at(longint unsigned setup, string name, output bit [31:0] data);
    read_at(setup, name, data);
    if (apb.last_setup_cycle != setup)
      fail($sformatf("read of %s set up at edge %0d, planned %0d", name, apb.last_setup_cycle,
                     setup));
  endtask

  // Step 0's answer held back and given in one cycle of its own, counted from the first cycle
  // of BUSY as cycle 1: in cycle 8,191 the step completes, in cycle 8,192 it is abandoned
  task automatic answer_in_cycle(int unsigned step_cycle, bit [31:0] final_status);
    longint unsigned busy_from;
    bit [31:0] data;
    string label = $sformatf("step 0 answered in its cycle %0d", step_cycle);
    force u_dut.u_regs.u_selftest.maint_rsp_valid_i = 1'b0;
    bound_go(busy_from);
    while (cycle + 1 < busy_from + step_cycle - 1) @(negedge clk);
    force u_dut.u_regs.u_selftest.maint_rsp_valid_i = 1'b1;
    fork
      begin
        @(negedge clk);
        release u_dut.u_regs.u_selftest.maint_rsp_valid_i;
      end
    join_none
    if (final_status == TimeoutInStep0) begin
      read_exactly_at(busy_from + StepBound + 1, "SELFTEST_STATUS", data);
    end else begin
      poll_selftest_done(data, label);
    end
    $display("FIGURE selftest_timeout %s: SELFTEST_STATUS 0x%08h", label, data);
    if (data != final_status)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x%08h", label, data, final_status));
    if (final_status == TimeoutInStep0) expect_only_vectors('{RefSrcSelfTest}, label);
    else expect_only_vectors('{RefSrcSelfTest, RefSrcTableError}, label);
    clear_status(32'hFFFF);
  endtask

  // Answers are held at inputs inside u_regs that only the self-test or the host's maintenance
  // logic reads, so the result store and the accumulator answer as usual and every assertion
  // of the design stays on
  task automatic hold_table_answers();
    force u_dut.u_regs.u_selftest.lg_rsp_valid_i = 1'b0;
  endtask

  task automatic release_table_answers();
    release u_dut.u_regs.u_selftest.lg_rsp_valid_i;
    @(negedge clk);
  endtask

  // A host read whose answer the host's maintenance logic never sees, after a read of row 0
  // that left CORRECTED set. It ends in cycle 8,192 of BUSY with TIMEOUT, the flags and data
  // registers unchanged and one WATCHDOG vector.
  task automatic host_request_timeout();
    bit [79:0] pattern = SelftestPattern & maint_mask();
    bit [79:0] loaded = MaintPatternOther & maint_mask();
    bit [79:0] data;
    bit [31:0] baseline_watchdogs;
    bit [31:0] word;
    bit [31:0] status;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit slverr;
    longint unsigned setup;
    longint unsigned busy_from;
    bit [31:0] after = MaintDone | MaintTimeout | MaintCorrected0;
    int unsigned no_sources[$];

    maint_load(0, 0, loaded, 24'h0);
    clear_status(32'hFFFF);
    drain_vectors();
    reg_read("WATCHDOGS", baseline_watchdogs);
    force u_dut.u_regs.u_maint.maint_rsp_valid_i = 1'b0;

    // Run 0 reads in cycle 8,192 of BUSY, run 1 in the cycle after it. MAINT_CTRL takes no
    // wait state, so BUSY reads 1 from setup + 2.
    for (int run = 0; run < 2; run++) begin
      string label = $sformatf("host timeout, run %0d", run);
      setup = cycle + 4;
      maint_takes.delete();
      maint_answers.delete();
      sync_before(setup);
      apb.transfer(1'b1, reg_addr("MAINT_CTRL", 0), MaintGo, 4'hF, word, slverr, 1'b1);
      if (slverr) fail({label, ": MAINT_CTRL.GO refused on an idle block"});
      if (apb.last_setup_cycle != setup)
        fail($sformatf("%s: GO set up at edge %0d, planned %0d", label, apb.last_setup_cycle,
                       setup));
      busy_from = setup + 2;
      reg_read("MAINT_STATUS", status);
      if (status != (MaintBusy | MaintCorrected0))
        fail($sformatf("%s: MAINT_STATUS 0x%08h straight after GO, expected 0x%08h", label,
                       status, MaintBusy | MaintCorrected0));
      if (run == 0) maint_refused({label, ": MAINT while BUSY"});

      read_exactly_at(busy_from + StepBound - 1 + run, "MAINT_STATUS", status);
      $display("FIGURE selftest_timeout %s: cycle %0d of BUSY reads MAINT_STATUS 0x%08h", label,
               StepBound + run, status);
      if (run == 0 && status != (MaintBusy | MaintCorrected0))
        fail($sformatf("%s: MAINT_STATUS 0x%08h in cycle %0d of BUSY, BUSY expected", label,
                       status, StepBound));
      if (run == 1 && (status & ~MaintPending) != after)
        fail($sformatf("%s: MAINT_STATUS 0x%08h after the bound, expected 0x%08h with or without PENDING",
                       label, status, after));
      reg_read("MAINT_STATUS", status);
      if (status != after)
        fail($sformatf("%s: MAINT_STATUS 0x%08h, expected 0x%08h (PENDING for one cycle at most)",
                       label, status, after));
      if (maint_takes.size() != 1)
        fail($sformatf("%s: %0d requests taken by the accumulator, one expected", label,
                       maint_takes.size()));
      expect_only_vectors('{RefSrcWatchdog}, label);
      clear_status(32'hFFFF);
    end

    // A late answer changes nothing
    force u_dut.u_regs.u_maint.maint_rsp_valid_i = 1'b1;
    @(negedge clk);
    force u_dut.u_regs.u_maint.maint_rsp_valid_i = 1'b0;
    cycles(4);
    reg_read("MAINT_STATUS", status);
    if (status != after)
      fail($sformatf("host timeout: MAINT_STATUS 0x%08h after a late answer, expected 0x%08h",
                     status, after));
    release u_dut.u_regs.u_maint.maint_rsp_valid_i;

    reg_read("MAINT_DATA0", word);
    data[31:0] = word;
    reg_read("MAINT_DATA1", word);
    data[63:32] = word;
    reg_read("MAINT_DATA2", word);
    data[79:64] = word[15:0];
    if (data != loaded)
      fail($sformatf("host timeout: data registers 0x%020h, 0x%020h as loaded expected", data,
                     loaded));

    expect_only_vectors(no_sources, "host timeout, late answer");
    reg_read("WATCHDOGS", word);
    if (word != baseline_watchdogs)
      fail($sformatf("host timeout: WATCHDOGS 0x%08h, 0x%08h before", word, baseline_watchdogs));

    // The next GO clears TIMEOUT
    maint_expect(0, 0, MaintDone | MaintCorrected0, pattern, "row 0 after the host timeout",
                 check, syndrome);
    host_maintenance("host request after the host timeout");
  endtask

  // Step 0 offers its write in the last cycle of its bound: the self-test sees the host's
  // maintenance logic busy until then. The accumulator takes the write in that cycle and does
  // it after the timeout, with the single-bit fault of step 0 still armed.
  task automatic late_write();
    bit [79:0] pattern = SelftestPattern & maint_mask();
    bit [79:0] data;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit [31:0] status;
    longint unsigned busy_from;
    longint unsigned abandoned;
    longint unsigned released;
    longint unsigned delay;
    string what = "late write of step 0";

    // The Registers document leaves open how many cycles after the end of its wait step 0
    // offers its write, so a self-test that waits only briefly measures it up to the take
    clear_status(32'hFFFF);
    drain_vectors();
    force u_dut.u_regs.u_selftest.host_maint_busy_i = 1'b1;
    bound_go(busy_from);
    while (cycle + 1 < busy_from + 100) @(negedge clk);
    released = cycle + 1;
    release u_dut.u_regs.u_selftest.host_maint_busy_i;
    poll_selftest_done(status, {what, ", measuring self-test"});
    if (status != SelftestPassed)
      fail($sformatf("%s, measuring self-test: SELFTEST_STATUS 0x%08h, expected 0x%08h", what,
                     status, SelftestPassed));
    expect_only_vectors('{RefSrcSelfTest, RefSrcTableError}, {what, ", measuring self-test"});
    if (maint_takes.size() == 0 || maint_takes[0] <= released || maint_takes[0] > released + 1000) begin
      fail($sformatf("%s: the measuring self-test's first request was taken at edge %0d, its wait ended at %0d",
                     what, (maint_takes.size() > 0) ? maint_takes[0] : 0, released));
      return;
    end
    delay = maint_takes[0] - released;
    $display("FIGURE selftest_timeout %s: step 0 taken %0d cycles after its wait ended", what, delay);

    maint_expect(0, 0, MaintDone, 80'h0, {what, ", row 0 before"}, check, syndrome);
    clear_status(32'hFFFF);
    drain_vectors();
    force u_dut.u_regs.u_selftest.host_maint_busy_i = 1'b1;
    bound_go(busy_from);
    abandoned = busy_from + StepBound - 1;
    while (cycle + 1 < abandoned - delay) @(negedge clk);
    release u_dut.u_regs.u_selftest.host_maint_busy_i;
    poll_selftest_done(status, what);
    $display("FIGURE selftest_timeout %s: taken at edge %0d, answered at edge %0d, abandoned at edge %0d, SELFTEST_STATUS 0x%08h",
             what, (maint_takes.size() > 0) ? maint_takes[0] : 0,
             (maint_answers.size() > 0) ? maint_answers[0] : 0, abandoned, status);
    if (maint_takes.size() != 1 || maint_answers.size() != 1 || maint_takes[0] > abandoned
        || maint_answers[0] <= abandoned)
      fail($sformatf("%s: not reached, %0d takes and %0d answers, the first at edges %0d and %0d, abandoned at %0d",
                     what, maint_takes.size(), maint_answers.size(),
                     (maint_takes.size() > 0) ? maint_takes[0] : 0,
                     (maint_answers.size() > 0) ? maint_answers[0] : 0, abandoned));
    if ((status & ~SelftestPending) != TimeoutInStep0)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x%08h with or without PENDING", what,
                     status, TimeoutInStep0));
    expect_pending_clear(TimeoutInStep0, what);
    expect_only_vectors('{RefSrcSelfTest}, what);
    clear_status(32'hFFFF);

    // The late write carries the fault of its step: one flipped data bit of slice 0
    maint_read(0, 0, data, check, status, syndrome, {what, ", row 0 after"});
    $display("FIGURE selftest_timeout %s: row 0 MAINT_STATUS 0x%08h syndrome 0x%06h", what,
             status, syndrome);
    if (status != (MaintDone | MaintCorrected0) || data != pattern
        || !bmb_ref_pkg::ref_syndrome_fits(Cfg, EccCorrected, 0, syndrome[7:0]) || syndrome[23:8] != 0)
      fail($sformatf("%s: row 0 reads MAINT_STATUS 0x%08h data 0x%020h syndrome 0x%06h, expected 0x%08h, the pattern and a data-bit syndrome in slice 0",
                     what, status, data, syndrome, MaintDone | MaintCorrected0));
  endtask

  task automatic test_selftest_timeout();
    bit [31:0] baseline[string];
    bit [79:0] pattern = SelftestPattern & maint_mask();
    bit [79:0] data;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit [31:0] status;
    int unsigned grown[string];
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    clear_status(32'hFFFF);
    drain_vectors();
    fork
      watch_maint_answers();
    join_none
    expect_selftest_status(32'h0, "after reset");

    // Table answers held back from GO until after the timeout of step 6. The result store
    // answers as usual, so the write of step 6 is stored with its fault and the table port
    // is free again before the timeout.
    read_counters(baseline);
    hold_table_answers();
    timeout_run(0, 1'b1, TimeoutInStep6, "table answers held back", status);
    if (status != TimeoutInStep6)
      fail($sformatf("table step: SELFTEST_STATUS 0x%08h, PENDING is never set when the result store answers",
                     status));
    enable_after_timeout("table step");
    release_table_answers();
    grown["TABLE_UPDATES"] = 1;
    expect_growth(baseline, grown, "table step timed out");

    // Left as the steps had left them: the three faults in the rows, entry 0 written with its
    // double-bit fault, entry 1 untouched since reset
    maint_expect(0, 0, MaintDone | MaintCorrected0, pattern, "row 0 after the table timeout",
                 check, syndrome);
    maint_read(0, 1, data, check, status, syndrome, "row 1 after the table timeout");
    if (status != (MaintDone | MaintDouble0))
      fail($sformatf("row 1 after the table timeout: MAINT_STATUS 0x%08h, expected 0x%08h", status,
                     MaintDone | MaintDouble0));
    maint_read(0, 2, data, check, status, syndrome, "row 2 after the table timeout");
    if (status != (MaintDone | MaintAddress0))
      fail($sformatf("row 2 after the table timeout: MAINT_STATUS 0x%08h, expected 0x%08h", status,
                     MaintDone | MaintAddress0));
    read_counters(baseline);
    expect_lg_entry(0, TbLgCorrupt, "entry 0 after the table timeout");
    expect_lg_entry(1, TbLgEmpty, "entry 1 after the table timeout");
    grown.delete();
    grown["TABLE_UNCORRECTABLE"] = 1;
    expect_growth(baseline, grown, "entry 0 read after the table timeout");
    expect_only_vectors('{RefSrcTableError}, "entry 0 read after the table timeout");
    clear_status(32'hFFFF);

    // Once more, then a new self-test
    read_counters(baseline);
    hold_table_answers();
    timeout_run(1, 1'b1, TimeoutInStep6, "table answers held back", status);
    if (status != TimeoutInStep6)
      fail($sformatf("table step, run 1: SELFTEST_STATUS 0x%08h, expected 0x%08h", status,
                     TimeoutInStep6));
    release_table_answers();
    reg_write("SELFTEST_CTRL", 1);
    poll_selftest_done(status, "self-test started after the table timeout");
    $display("FIGURE selftest_timeout self-test started after the table timeout: SELFTEST_STATUS 0x%08h",
             status);
    if (status != SelftestPassed)
      fail($sformatf("self-test started after the table timeout: SELFTEST_STATUS 0x%08h, expected 0x%08h",
                     status, SelftestPassed));
    expect_only_vectors('{RefSrcSelfTest, RefSrcTableError}, "self-test started after the table timeout");
    clear_status(32'hFFFF);
    grown.delete();
    grown["TABLE_UNCORRECTABLE"] = 1;
    grown["TABLE_UPDATES"] = 3;
    expect_growth(baseline, grown, "table timeout and the self-test after it");
    for (int row = 0; row < 3; row++) maint_read_row(row);
    for (int pixel = 0; pixel < 2; pixel++)
      expect_lg_entry(pixel, TbLgEmpty, "self-test after the table timeout");
    host_maintenance("host request after the table timeout");
    frames_after("the table timeout", 1'b1);

    // Maintenance answers held back: step 0 is taken and done, its answer is lost
    clear_status(32'hFFFF);
    drain_vectors();
    read_counters(baseline);
    force u_dut.u_regs.u_selftest.maint_rsp_valid_i = 1'b0;
    for (int run = 0; run < 2; run++) begin
      timeout_run(run, 1'b0, TimeoutInStep0, "maintenance answers held back", status);
      if (status != TimeoutInStep0)
        fail($sformatf("maintenance step: SELFTEST_STATUS 0x%08h, PENDING is set for one cycle at most",
                       status));
    end
    release u_dut.u_regs.u_selftest.maint_rsp_valid_i;
    grown.delete();
    expect_growth(baseline, grown, "maintenance step timed out twice");
    enable_after_timeout("maintenance step");

    // Row 0 holds the pattern of step 0 with its single-bit fault, rows 1 and 2 are as the
    // frames left them
    maint_expect(0, 0, MaintDone | MaintCorrected0, pattern, "row 0 after the maintenance timeout",
                 check, syndrome);
    host_request_timeout();
    maint_read_row(1);
    maint_read_row(2);

    read_counters(baseline);
    selftest_passes("self-test after the maintenance timeout");
    grown.delete();
    grown["TABLE_UNCORRECTABLE"] = 1;
    grown["TABLE_UPDATES"] = 2;
    expect_growth(baseline, grown, "self-test after the maintenance timeout");
    host_maintenance("host request after the maintenance timeout");

    // The edge of the bound
    answer_in_cycle(StepBound - 1, SelftestPassed);
    answer_in_cycle(StepBound, TimeoutInStep0);
    selftest_passes("self-test after an answer in the abandoned cycle");

    // A late write of the self-test
    late_write();
    selftest_passes("self-test after the late write");
    reg_read("ERRLOG_KIND", status);
    if (status != 0) fail($sformatf("ERRLOG_KIND 0x%08h after the self-tests, empty expected", status));
    frames_after("the maintenance timeout", 1'b0);

    final_checks(1'b1);
    check_record_count();
  endtask

  // Table reads with a wrong record check code

  // Hsiao columns of a table slice: 41 slice bits, then the 7 pixel bits, each an odd weight
  // of three or more, weight 3 first and ascending within a weight. The Result store document
  // names the code but not this order, so the test first checks it against the stored words.
  localparam int unsigned TableSliceBits = 41;

  function automatic bit [6:0] table_column(int unsigned index);
    int unsigned found = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 0; value < 128; value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return 7'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

  function automatic bit [6:0] table_code(bit [40:0] slice, int pixel);
    bit [6:0] code = '0;
    bit [6:0] index = 7'(pixel);
    for (int position = 0; position < TableSliceBits; position++)
      if (slice[position]) code ^= table_column(position);
    for (int position = 0; position < 7; position++)
      if (index[position]) code ^= table_column(TableSliceBits + position);
    return code;
  endfunction

  function automatic logic [63:0] table_word(bit [40:0] slice, int pixel);
    return {16'h0, table_code(slice, pixel), slice};
  endfunction

  // TABLE_ERROR pulses, and how many cycles each came after the last table answer
  int unsigned table_error_pulses;
  int unsigned table_error_offset;
  longint unsigned table_answer_cycle;

  task automatic watch_table_errors();
    forever begin
      @(negedge clk);
      if (u_dut.evt_table_error) begin
        table_error_pulses++;
        table_error_offset = int'(cycle - table_answer_cycle);
      end
      if (u_dut.lg_rsp_valid) table_answer_cycle = cycle;
    end
  endtask

  // One read of all four words and of word 0 once more, against the expected word and counts
  task automatic check_code_read(int pixel, bit [31:0] expected, int unsigned corrected,
                                 int unsigned uncorrectable, int unsigned check_errors,
                                 string what);
    tb_lg_words_t words;
    bit [31:0] word0;
    bit [31:0] baseline[string];
    bit [31:0] events;
    int unsigned grown[string];
    int unsigned pulses = table_error_pulses;
    int unsigned error_reads = (uncorrectable + check_errors > 0) ? 2 : 0;
    clear_status(32'hFFFF);
    drain_vectors();
    read_counters(baseline);
    env_table.set_corrupt(pixel, expected == TbLgCorrupt, longint'(cycle));
    lg_read_entry(pixel, words);
    lg_read(pixel, 0, word0);
    $display("FIGURE table_check_count %s: pixel %0d reads %s %s %s %s, again %s", what, pixel,
             tb_lg_word_name(words[0]), tb_lg_word_name(words[1]), tb_lg_word_name(words[2]),
             tb_lg_word_name(words[3]), tb_lg_word_name(word0));
    for (int word = 0; word < 4; word++)
      if (words[word] != expected)
        fail($sformatf("%s: LG[%0d] word %0d reads %s, expected %s", what, pixel, word,
                       tb_lg_word_name(words[word]), tb_lg_word_name(expected)));
    if (word0 != expected)
      fail($sformatf("%s: LG[%0d] word 0 reads %s the second time, expected %s", what, pixel,
                     tb_lg_word_name(word0), tb_lg_word_name(expected)));

    // Each word-0 read counts once
    grown["TABLE_CORRECTED"] = 2 * corrected;
    grown["TABLE_UNCORRECTABLE"] = 2 * uncorrectable;
    grown["TABLE_CHECK_ERRORS"] = 2 * check_errors;
    expect_growth(baseline, grown, what);
    reg_read("EVENT_STATUS", events);
    if (events[RefSrcTableError] != (error_reads > 0) || events[RefSrcEccCorrected] != (corrected > 0))
      fail($sformatf("%s: EVENT_STATUS 0x%04h, expected TABLE_ERROR %0d and ECC_CORRECTED %0d",
                     what, events[15:0], error_reads > 0, corrected > 0));
    begin
      int unsigned sources[$];
      if (corrected > 0) sources.push_back(RefSrcEccCorrected);
      if (error_reads > 0) sources.push_back(RefSrcTableError);
      expect_only_vectors(sources, what);
    end
    if (table_error_pulses - pulses != error_reads)
      fail($sformatf("%s: %0d TABLE_ERROR pulses for %0d CORRUPT word-0 reads", what,
                     table_error_pulses - pulses, error_reads));
    if (check_errors > 0 && table_error_offset != 1)
      fail($sformatf("%s: TABLE_ERROR %0d cycles after the answer, expected in the cycle after it",
                     what, table_error_offset));
    env_table.set_corrupt(pixel, 1'b0, longint'(cycle));
  endtask

  task automatic test_table_check_count();
    string macros[$];
    int unsigned pixels[3] = '{0, 46, 127};
    longint slices_checked = 0;
    longint slices_agree = 0;
    table_env();
    reset_block();
    wait_cleared();
    fill_table(64, 16, 24);
    table_macros(macros);
    if (macros.size() != 3) begin
      fail($sformatf("%0d fakeram7_128x64 models under u_result, the table has three columns",
                     macros.size()));
      final_checks(1'b1);
      table_finish();
      return;
    end
    fork
      watch_table_errors();
    join_none
    lg_read_all();

    // The code as the testbench computes it against every written row
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      if (env_table.versions[pixel].size() == 0) continue;
      foreach (macros[column]) begin
        logic [63:0] stored;
        ram_peek(macros[column], pixel, stored);
        slices_checked++;
        if (stored === table_word(stored[40:0], pixel)) slices_agree++;
      end
    end
    $display("FIGURE table_check_count stored slices %0d, agreeing with the testbench's code %0d",
             slices_checked, slices_agree);
    if (slices_checked == 0 || slices_agree != slices_checked) begin
      fail("the testbench's table code does not match the stored words, so no entry can be forged");
      final_checks(1'b1);
      table_finish();
      return;
    end

    foreach (pixels[index]) begin
      int pixel = pixels[index];
      logic [63:0] saved[3];
      logic [63:0] forged;
      // Record check code bits P[120:113] sit at bits 38:31 of column 2
      bit [7:0] flip = 8'h1 << (index * 3);
      bit [40:0] slice;
      if (env_table.versions[pixel].size() == 0) begin
        fail($sformatf("pixel %0d has no good record in the table", pixel));
        continue;
      end
      foreach (macros[column]) ram_peek(macros[column], pixel, saved[column]);
      slice = saved[2][40:0] ^ (41'(flip) << 31);
      forged = table_word(slice, pixel);
      ram_poke(macros[2], pixel, forged);
      check_code_read(pixel, TbLgCorrupt, 0, 0, 1, $sformatf("check code flipped by 0x%02h", flip));

      // A single-bit error on top is corrected, the code is still wrong
      ram_flip(macros[0], pixel, 7);
      check_code_read(pixel, TbLgCorrupt, 1, 0, 1, "and data bit 7 of column 0");
      ram_poke(macros[0], pixel, saved[0]);
      ram_flip(macros[2], pixel, 31 + index * 3);
      check_code_read(pixel, TbLgCorrupt, 1, 0, 1, "and the flipped code bit once more");
      ram_poke(macros[2], pixel, forged);
      ram_flip(macros[2], pixel, 43);
      check_code_read(pixel, TbLgCorrupt, 1, 0, 1, "and check bit 2 of column 2");
      ram_poke(macros[2], pixel, forged);

      // Uncorrectable on top counts as uncorrectable only
      ram_flip(macros[1], pixel, 3);
      ram_flip(macros[1], pixel, 9);
      check_code_read(pixel, TbLgCorrupt, 0, 1, 0, "and bits 3 and 9 of column 1");
      ram_poke(macros[1], pixel, saved[1]);

      // Too old reads STALE, which comes before the check code
      max_age_write(pixel, 0);
      check_code_read(pixel, TbLgStale, 0, 0, 0, "and MAX_AGE 0");
      max_age_write(pixel, TbMaxAgeReset);

      // Restored: data again, nothing counted
      ram_poke(macros[2], pixel, saved[2]);
      begin
        tb_lg_words_t words;
        bit [31:0] baseline[string];
        int unsigned grown[string];
        read_counters(baseline);
        lg_read_entry(pixel, words);
        if (words != tb_lg_words(env_table.versions[pixel][$].record))
          fail($sformatf("pixel %0d restored: LG reads %s, not its record", pixel,
                         tb_lg_word_name(words[0])));
        expect_growth(baseline, grown, "restored entry");
      end
    end
    $display("FIGURE table_check_count TABLE_ERROR pulses %0d", table_error_pulses);

    lg_read_all();
    final_checks(1'b1);
    check_record_count();
    table_finish();
  endtask

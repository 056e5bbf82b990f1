// Top-level tests of reset, abort and disable in each phase

  // Counters of the ingress against the testbench once the lanes have been quiet a while
  task automatic compare_ingress_counters(string what);
    bit [31:0] data;
    string names[6] = '{"ACCEPTED", "REJ_PARITY", "REJ_PIXEL", "REJ_WINDOW", "REJ_PHASE", "REJ_FINE"};
    longint expected[6];
    expected[0] = sb.accepted;
    expected[1] = sb.rejects[RejParity];
    expected[2] = sb.rejects[RejPixel];
    expected[3] = sb.rejects[RejWindow];
    expected[4] = sb.rejects[RejPhase];
    expected[5] = sb.rejects[RejFine];
    foreach (names[index]) begin
      reg_read(names[index], data);
      if (data != 32'(expected[index]))
        fail($sformatf("%s: %s %0d, testbench %0d", what, names[index], data, expected[index]));
    end
  endtask

  // State after reset as the Interface specification (Reset) gives it
  task automatic check_reset_state(string what);
    bit [31:0] data;
    string zero_names[10] = '{"EVENT_STATUS", "IRQ_STATUS", "FRAMES", "RING_WPTR", "RING_SENT",
                              "DEADLINE_MISSES", "ECC_CORRECTED", "ERRLOG_KIND",
                              "SELFTEST_STATUS", "RING_ERR_CAUSE"};
    foreach (zero_names[index]) begin
      reg_read(zero_names[index], data);
      if (data != 0) fail($sformatf("%s: %s reads 0x%08h after reset", what, zero_names[index], data));
    end
    reg_read("CTRL", data);
    if (data != 0) fail($sformatf("%s: CTRL 0x%08h after reset", what, data));
    reg_read("STATUS", data);
    if (data[3:2] != PhaseIdle || data[4] || data[5])
      fail($sformatf("%s: STATUS 0x%08h after reset", what, data));
    if (tb_if.irq) fail($sformatf("%s: irq_o high after reset", what));
  endtask

  // An APB transfer on the pins whose setup phase is sampled at the next rising edge. The
  // caller holds the bus lock, so the host consumer cannot move it.
  task automatic exact_transfer(bit write, bit [ApbAddrBits-1:0] addr, bit [31:0] wdata,
                                output bit [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    tb_if.psel = 1'b1;
    tb_if.penable = 1'b0;
    tb_if.pwrite = write;
    tb_if.paddr = addr;
    tb_if.pwdata = write ? wdata : 32'($urandom);
    tb_if.pstrb = write ? 4'hF : 4'h0;
    tb_if.pprot = 3'($urandom);
    apb.last_setup_cycle = cycle + 1;
    @(negedge clk);
    tb_if.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (tb_if.pready) break;
      if (++waited > apb.timeout_cycles) begin
        fail($sformatf("APB: no PREADY within %0d cycles at 0x%04h", apb.timeout_cycles, addr));
        break;
      end
    end
    rdata = tb_if.prdata;
    slverr = tb_if.pslverr;
    @(negedge clk);
    apb.idle_bus();
  endtask

  // Reset alone in mid-traffic: markers keep coming and both lanes carry an event in every
  // cycle across the reset. In the first cycle after the internal reset an APB access has its
  // setup phase; kind selects a read, a write or a LOSS read. With cut_write the reset falls
  // in the access phase of a SEQ_LIMIT write, which must then complete once after it.
  task automatic reset_mid_traffic(string what, int kind, bit cut_write);
    bit [31:0] data;
    bit slverr;
    longint unsigned release_edge;
    longint unsigned setup_seen;
    stream_e saved_stream = spad.stream;
    $display("reset %s in phase %0d of frame %0d at cycle %0d", what, sb.frames.phase,
             sb.frames.frame, cycle);
    cover_counts.reset_in_phase[sb.frames.phase]++;
    spad.stream = StreamUniform;
    apb.lock.get();
    if (cut_write) begin
      longint unsigned setup_at;
      @(negedge clk);
      setup_at = cycle + 1;
      fork
        exact_transfer(1'b1, reg_addr("SEQ_LIMIT", 0), 32'd77, data, slverr);
        begin
          // The falling edge after the setup edge, inside the access phase
          @(negedge clk);
          tb_if.rst_n = 1'b0;
          repeat (4) @(negedge clk);
          sb.reset_state();
          sb.clear_totals();
          shadow_reset();
          tb_if.rst_n = 1'b1;
        end
      join
      apb.lock.put();
      if (apb.last_setup_cycle != setup_at)
        fail($sformatf("%s: write setup at edge %0d, expected %0d", what, apb.last_setup_cycle,
                       setup_at));
      if (slverr) fail($sformatf("%s: SEQ_LIMIT write cut by reset ended with PSLVERR", what));
      sb.shadow_update("SEQ_LIMIT", 77, 0);
      reg_read("SEQ_LIMIT", data);
      if (data != 77)
        fail($sformatf("%s: SEQ_LIMIT %0d after a write cut by reset, expected 77", what, data));
    end else begin
      @(negedge clk);
      tb_if.rst_n = 1'b0;
      repeat (4) @(negedge clk);
      sb.reset_state();
      sb.clear_totals();
      shadow_reset();
      tb_if.rst_n = 1'b1;
      release_edge = cycle;
      // The setup phase is sampled at the third rising edge after the release
      @(negedge clk);
      @(negedge clk);
      case (kind)
        0: begin
          exact_transfer(1'b0, reg_addr("COARSE_SHOTS", 0), 0, data, slverr);
          if (slverr || data != 400)
            fail($sformatf("%s: read in the first cycle after reset: COARSE_SHOTS %0d PSLVERR %0d",
                           what, data, slverr));
        end
        1: begin
          exact_transfer(1'b1, reg_addr("SEQ_LIMIT", 0), 32'd50, data, slverr);
          setup_seen = apb.last_setup_cycle;
          apb.lock.put();
          sb.shadow_update("SEQ_LIMIT", 50, 0);
          if (slverr) fail($sformatf("%s: write in the first cycle after reset ended with PSLVERR", what));
          reg_read("SEQ_LIMIT", data);
          if (data != 50) fail($sformatf("%s: SEQ_LIMIT %0d after a write in the first cycle", what, data));
        end
        default: begin
          exact_transfer(1'b0, reg_addr("LOSS", DirectedPixel), 0, data, slverr);
          if (slverr || data != 0)
            fail($sformatf("%s: LOSS read in the first cycle after reset: %0d PSLVERR %0d", what,
                           data, slverr));
        end
      endcase
      if (kind != 1) begin
        setup_seen = apb.last_setup_cycle;
        apb.lock.put();
      end
      if (setup_seen != release_edge + 3)
        fail($sformatf("%s: access setup at edge %0d, release at %0d", what, setup_seen,
                       release_edge));
    end
    // Counters are compared once the lanes are quiet; markers keep coming
    cycles(200);
    spad.stream = StreamOff;
    cycles(50);
    compare_ingress_counters(what);
    check_reset_state(what);
    spad.stream = saved_stream;
    wait_cleared();
    setup_block(64, 16, 24);
    if (kind == 1 || cut_write) reg_write("SEQ_LIMIT", 64);
    scene_targets(1.0, 0.6);
  endtask

  task automatic test_resets();
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();

    // Coarse phase of the first frame, nothing estimated yet
    wait_frame_index(0, 20);
    reset_mid_traffic("in the coarse phase", 0, 1'b0);
    start_frames();

    // Gap, with the peak search reading half 0
    wait_frame_index(0, 64 + 4);
    reset_mid_traffic("in the gap", 1, 1'b0);
    start_frames();

    // Fine phase
    wait_frame_index(0, 64 + 16 + 10);
    reset_mid_traffic("in the fine phase", 2, 1'b0);
    start_frames();

    // Coarse phase of frame 1, with the estimation of frame 0 running
    wait_frame_index(1, 30);
    reset_mid_traffic("during the estimation", 0, 1'b1);
    start_frames();

    // Tail estimation after a disable, markers still coming
    run_frames(1);
    stop_frames();
    run_frames(1);
    cycles(20000);
    reset_mid_traffic("during the tail estimation", 1, 1'b0);

    // Ordinary frames afterwards, every record exact
    sb.expect_no_cause = 1'b1;
    start_frames();
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    $display("FIGURE resets: records after the last reset %0d, timestamps checked %0d",
             sb.ring_records, sb.timestamps_checked);
  endtask

  // Aborts by a backward jump and by a forward jump beyond SEQ_LIMIT in the coarse phase, in
  // the gap with the search running and in the fine phase. After each abort the markers wait
  // until the block is idle, so the next frame starts at the first marker after the clears.
  localparam int BackwardJump = -7;

  task automatic abort_at(phase_e phase, int unsigned index, int delta);
    int unsigned aborts = sb.frames.aborts;
    int unsigned frame = sb.frames.frame + 1;
    bit [31:0] data;
    if (sb.frames.running && sb.frames.index < index) frame = sb.frames.frame;
    wait_frame_index(frame, index);
    markers.jump_delta = delta;
    markers.jump_pending = 1'b1;
    while (sb.frames.aborts == aborts) @(posedge clk);
    $display("abort of frame %0d in phase %0d by a jump of %0d at cycle %0d", frame, phase, delta,
             cycle);
    if (phase_e'(sb.frames.phase_of(index)) != phase) fail("abort placed in the wrong phase");
    drive_markers = 1'b0;
    wait_idle();
    reg_read("STATUS", data);
    if (data[3:2] != PhaseIdle) fail($sformatf("STATUS 0x%08h after the abort", data));
    drive_markers = 1'b1;
    check_status_phase();
  endtask

  task automatic test_abort_phases();
    bit [31:0] data;
    int unsigned counts[16];
    sb.allow_partial_scan = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcFrameAbort);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    for (int jump = 0; jump < 2; jump++) begin
      int delta = (jump == 0) ? BackwardJump : int'(sb.shadow.seq_limit) + 1;
      clear_status(32'hFFFF);
      pop_vectors(counts);
      abort_at(PhaseCoarse, 20, delta);
      expect_one_vector(RefSrcFrameAbort, "abort in the coarse phase");
      run_frames(1);
      clear_status(32'hFFFF);
      abort_at(PhaseGap, 64 + 3, delta);
      expect_one_vector(RefSrcFrameAbort, "abort in the gap");
      run_frames(1);
      clear_status(32'hFFFF);
      abort_at(PhaseFine, 64 + 16 + 8, delta);
      expect_one_vector(RefSrcFrameAbort, "abort in the fine phase");
      run_frames(1);
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    void'(sb.check_abort_records());
    reg_read("FRAMES", data);
    $display("FIGURE abort_phases aborts %0d, records with cause sequence %0d, FRAMES %0d (tracker %0d)",
             sb.frames.aborts, sb.sequence_checked, data, sb.frames.started);
    if (data != sb.frames.started)
      fail($sformatf("FRAMES %0d, the tracker started %0d frames", data, sb.frames.started));
    if (sb.frames.aborts != 6) fail($sformatf("%0d aborts, expected 6", sb.frames.aborts));
  endtask

  // Both halves of every bank hold zero data once the block is idle. The check bits depend on
  // the address, so only the data bits of each column are read.
  task automatic check_halves_clear(string what);
    int unsigned data_bits_per_slice = hist_slice_data_bits(Cfg);
    int unsigned rows = 1 << row_bits(Cfg);
    int unsigned dirty = 0;
    for (int bank = 0; bank < Banks; bank++)
      for (int column = 0; column < int'(hist_slices(Cfg)); column++)
        for (int row = 0; row < int'(rows); row++) begin
          logic [MacroWidth-1:0] word = g_hook.peek(bank, column, row);
          if ((word & ((MacroWidth'(1) << data_bits_per_slice) - 1)) != 0) dirty++;
        end
    if (dirty != 0) fail($sformatf("%s: %0d histogram slices hold data when idle", what, dirty));
  endtask

  // A maintenance read of one word, which must be zero with no flags
  task automatic check_word_zero(int bank, int row, string what);
    bit [31:0] data;
    bit [31:0] status;
    reg_write("MAINT_ADDR", (bank << 16) | row);
    reg_write("MAINT_CTRL", 32'h1);
    for (int tries = 0; tries < 100; tries++) begin
      reg_read("MAINT_STATUS", status);
      if (status[1] && !status[0]) break;
    end
    if (!status[1] || status[0] || status[14:4] != 0)
      fail($sformatf("%s: maintenance read of bank %0d row %0d: MAINT_STATUS 0x%08h", what, bank,
                     row, status));
    foreach (maint_data_names[index]) begin
      reg_read(maint_data_names[index], data);
      if (data != 0)
        fail($sformatf("%s: bank %0d row %0d %s 0x%08h after the self-test", what, bank, row,
                       maint_data_names[index], data));
    end
  endtask

  string maint_data_names[3] = '{"MAINT_DATA0", "MAINT_DATA1", "MAINT_DATA2"};

  task automatic run_self_test(string what);
    bit [31:0] status;
    bit [31:0] data;
    bit slverr;
    int unsigned counts[16];
    clear_status(32'hFFFF);
    pop_vectors(counts);
    reg_write("SELFTEST_CTRL", 32'h1);
    reg_read("SELFTEST_STATUS", status);
    if (status[0]) begin
      // While it runs, enabling is refused and the block is not idle
      apb.write(reg_addr("CTRL", 0), CtrlEnable, slverr);
      if (!slverr) fail($sformatf("%s: CTRL.ENABLE written during the self-test without PSLVERR", what));
      reg_read("CTRL", data);
      if (data[0]) begin
        fail($sformatf("%s: CTRL.ENABLE set during the self-test", what));
        reg_write("CTRL", 0);
      end
    end
    for (int tries = 0; tries < 400; tries++) begin
      reg_read("SELFTEST_STATUS", status);
      if (status[1]) break;
      cycles(16);
    end
    $display("FIGURE %s SELFTEST_STATUS 0x%08h", what, status);
    if (status != 32'h3F02)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected DONE and every pass bit (0x00003F02)",
                     what, status));
    expect_one_vector(RefSrcSelfTest, what);
    for (int row = 0; row < 3; row++) check_word_zero(0, row, what);
    for (int entry = 0; entry < 2; entry++) begin
      reg_read("LG", data, entry);
      if (data != LgWordEmpty)
        fail($sformatf("%s: last-good entry %0d word 0 reads 0x%08h, expected EMPTY", what, entry, data));
    end
  endtask

  // Disable in each phase: the running frame ends, its tail is estimated, the block goes idle
  // with both halves clear; then new calibration, the self-test and two frames checked with it
  task automatic disable_in(int unsigned index, string what);
    int unsigned frame = sb.frames.frame + 1;
    longint unsigned deadline;
    if (sb.frames.running && sb.frames.index < index) frame = sb.frames.frame;
    wait_frame_index(frame, index);
    stop_frames();
    // Markers stop after the frame's end marker, so the tail runs on its cycle count
    while (!sb.frames.was_done(frame)) @(negedge clk);
    drive_markers = 1'b0;
    deadline = sb.frames.end_cycle + bmb_ref_pkg::ref_tail_deadline(64, 16);
    wait_idle();
    $display("FIGURE disable_phases %s: frame %0d records %0d with cause 0 %0d, last one %0d cycles after the end marker (tail deadline %0d)",
             what, frame, sb.next_pixel.exists(frame) ? sb.next_pixel[frame] : 0,
             sb.cause_records.exists(frame) ? sb.cause_records[frame][0] : 0,
             sb.last_record_cycle.exists(frame) ? sb.last_record_cycle[frame] - sb.frames.end_cycle : 0,
             deadline - sb.frames.end_cycle);
    if (!sb.cause_records.exists(frame) || sb.cause_records[frame][0] != Cfg.Pixels)
      fail($sformatf("%s: the tail of frame %0d has %0d records with cause 0", what, frame,
                     sb.cause_records.exists(frame) ? sb.cause_records[frame][0] : 0));
    else if (sb.last_record_cycle[frame] > deadline)
      fail($sformatf("%s: last record of the tail after its deadline", what));
    check_halves_clear(what);

    // New calibration while idle, then the self-test
    reg_write("FINE_K", 8'd40 + 8'($urandom_range(16)));
    reg_write("PEAK_K", 8'd56 + 8'($urandom_range(16)));
    for (int entry = 0; entry < WalkEntries; entry++)
      reg_write("WALK", 16'($signed($urandom_range(200)) - 100), entry);
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++)
      reg_write("OFFSET", 16'($signed($urandom_range(600)) - 300), pixel);
    run_self_test(what);

    // The first frame after enable estimates nothing; its own records come with the second
    start_frames();
    run_frames(2);
  endtask

  task automatic test_disable_phases();
    bit slverr;
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcSelfTest);
    scene_targets(1.0, 0.6);
    start_frames();
    // The self-test is refused while enabled
    apb.write(reg_addr("SELFTEST_CTRL", 0), 32'h1, slverr);
    if (!slverr) fail("SELFTEST_CTRL.GO accepted with CTRL.ENABLE set");
    run_frames(1);
    disable_in(20, "coarse");
    disable_in(64 + 5, "gap");
    disable_in(64 + 16 + 6, "fine");
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    $display("FIGURE disable_phases records %0d checked %0d", sb.res_count, sb.res_checked);
    if (sb.res_checked != sb.res_count) fail("not every record was checked against the model");
  endtask

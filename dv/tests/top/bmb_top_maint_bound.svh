// Top-level tests of the maintenance bound under traffic and of the host request timeout

  // Cycles from the access phase of the GO write to DONE (Registers, Maintenance), and from
  // the accumulator taking a request to its response (Accumulator, Response time)
  localparam int unsigned MaintHostBound = 26;
  localparam int unsigned MaintAccumBound = 24;
  // The host measures from the GO setup edge to the setup edge of the read that sees DONE,
  // one cycle more for the access phase and up to one more because the polls are two
  // cycles apart
  localparam int unsigned MaintHostSlack = 2;
  localparam int unsigned HostRequestBound = 8192;
  localparam bit [31:0] MaintFlags = 32'h7770;

  // Accumulator side of every request, seen on the nets between u_regs and u_accum
  longint unsigned maint_taken_cycle;
  int unsigned maint_accum_worst;
  int unsigned maint_accum_answers;

  task automatic watch_maint_latency();
    bit open = 1'b0;
    forever begin
      @(negedge clk);
      if (u_dut.maint_rsp_valid && open) begin
        int unsigned latency = int'(cycle - maint_taken_cycle);
        open = 1'b0;
        maint_accum_answers++;
        if (latency > maint_accum_worst) maint_accum_worst = latency;
        if (latency > MaintAccumBound)
          fail($sformatf("maintenance answered %0d cycles after the accumulator took it, bound %0d",
                         latency, MaintAccumBound));
      end
      if (u_dut.maint_valid && u_dut.maint_ready) begin
        open = 1'b1;
        maint_taken_cycle = cycle;
      end
    end
  endtask

  // Accepted events per counter of one word, sampled every cycle, so a read can be bounded by
  // what had surely reached the bank before its GO and what had arrived by its DONE
  int unsigned history_half;
  int unsigned history_pixel;
  int unsigned history_word;
  int unsigned word_history[256][4];

  task automatic record_word_history();
    forever begin
      @(negedge clk);
      for (int counter = 0; counter < CountersPerWord; counter++)
        word_history[cycle % 256][counter] =
            sb.counter_hits[history_half][history_pixel][history_word * CountersPerWord + counter];
    end
  endtask

  // Clip count of a word whose counters received these events
  function automatic longint clip_of(int unsigned hits[4]);
    longint counter_max = (longint'(1) << Cfg.CounterBits) - 1;
    longint clip = 0;
    foreach (hits[counter]) if (hits[counter] > counter_max) clip += hits[counter] - counter_max;
    return clip;
  endfunction

  // GO with exact setup, then MAINT_STATUS polled back to back. The elapsed count runs from
  // the GO setup edge to the setup edge of the first read that sees DONE, so it can be up to
  // one read longer than the real latency.
  task automatic maint_timed(bit [31:0] ctrl, output int unsigned elapsed,
                             output bit [31:0] status, input string what);
    bit [31:0] data;
    bit slverr;
    longint unsigned go_setup;
    apb.lock.get();
    @(negedge clk);
    exact_transfer(1'b1, reg_addr("MAINT_CTRL", 0), ctrl | MaintGo, data, slverr);
    go_setup = apb.last_setup_cycle;
    if (slverr) begin
      apb.lock.put();
      fail($sformatf("%s: MAINT_CTRL GO refused at cycle %0d", what, go_setup));
      elapsed = 0;
      status = '0;
      return;
    end
    for (int poll = 0; poll < 2000; poll++) begin
      exact_transfer(1'b0, reg_addr("MAINT_STATUS", 0), 32'h0, status, slverr);
      if (!status[0] && status[1]) break;
    end
    apb.lock.put();
    elapsed = int'(apb.last_setup_cycle - go_setup);
    if (status[0] || !status[1])
      fail($sformatf("%s: no DONE within %0d cycles of GO, MAINT_STATUS 0x%08h", what, elapsed,
                     status));
  endtask

  int unsigned maint_host_worst;
  int unsigned maint_host_requests;

  task automatic check_host_latency(int unsigned elapsed, string what);
    maint_host_requests++;
    if (elapsed > maint_host_worst) maint_host_worst = elapsed;
    if (elapsed > MaintHostBound + MaintHostSlack)
      fail($sformatf("%s: DONE seen %0d cycles after the GO setup, bound %0d from its access phase plus %0d",
                     what, elapsed, MaintHostBound, MaintHostSlack));
  endtask

  // Data registers of a read, with DATA2 limited to its 16 bits
  task automatic maint_data(output bit [79:0] data);
    bit [31:0] word;
    reg_read("MAINT_DATA0", word);
    data[31:0] = word;
    reg_read("MAINT_DATA1", word);
    data[63:32] = word;
    reg_read("MAINT_DATA2", word);
    data[79:64] = word[15:0];
  endtask

  // A pattern written to a fine-half row of the streamed bank, read back, then zero written
  // and read back, so the fine phase starts from a clean word
  task automatic maint_write_cycle(int unsigned bank, int unsigned row, bit [79:0] pattern,
                                   string what);
    int unsigned elapsed;
    bit [31:0] status;
    bit [79:0] data;
    maint_load(bank, row, pattern, 24'h0);
    maint_timed(MaintWrite, elapsed, status, {what, ", write"});
    check_host_latency(elapsed, {what, ", write"});
    for (int round = 0; round < 2; round++) begin
      bit [79:0] expected = (round == 0) ? pattern : '0;
      if (round == 1) begin
        maint_load(bank, row, '0, 24'h0);
        maint_timed(MaintWrite, elapsed, status, {what, ", zero write"});
        check_host_latency(elapsed, {what, ", zero write"});
      end
      reg_write("MAINT_ADDR", (bank << 16) | row);
      maint_timed(32'h0, elapsed, status, {what, ", read"});
      check_host_latency(elapsed, {what, ", read"});
      maint_data(data);
      if ((status & (MaintFlags | MaintTimeout)) != 0 || data != expected)
        fail($sformatf("%s: read of bank %0d row %0d gave 0x%020h with MAINT_STATUS 0x%08h, expected 0x%020h and no flag",
                       what, bank, row, data, status, expected));
    end
  endtask

  // A read of a coarse word under the stream. Its counters and clip count must lie between
  // what the word had received 200 cycles before GO and what it had received by DONE.
  // With drops allowed the lower bound is zero.
  task automatic maint_read_live(int unsigned pixel, int unsigned word, bit lower_bound,
                                 string what);
    int unsigned elapsed;
    bit [31:0] status;
    bit [79:0] data;
    int unsigned low[4];
    int unsigned high[4];
    longint counter_max = (longint'(1) << Cfg.CounterBits) - 1;
    longint clip;
    int unsigned bank = bmb_ref_pkg::ref_bank(Cfg, pixel, word);
    int unsigned row = bmb_ref_pkg::ref_row(Cfg, 0, pixel, word);
    history_half = 0;
    history_pixel = pixel;
    history_word = word;
    cycles(260);
    reg_write("MAINT_ADDR", (bank << 16) | row);
    for (int counter = 0; counter < CountersPerWord; counter++)
      low[counter] = lower_bound ? word_history[(cycle - 200) % 256][counter] : 0;
    maint_timed(32'h0, elapsed, status, what);
    check_host_latency(elapsed, what);
    for (int counter = 0; counter < CountersPerWord; counter++)
      high[counter] = sb.counter_hits[0][pixel][word * CountersPerWord + counter];
    maint_data(data);
    clip = longint'(data >> (CountersPerWord * Cfg.CounterBits));
    $display("maintenance %s: pixel %0d word %0d bank %0d row %0d, %0d cycles, data 0x%020h, events %0d..%0d",
             what, pixel, word, bank, row, elapsed, data, low[0] + low[1] + low[2] + low[3],
             high[0] + high[1] + high[2] + high[3]);
    if ((status & (MaintFlags | MaintTimeout)) != 0)
      fail($sformatf("%s: MAINT_STATUS 0x%08h, no flag expected", what, status));
    for (int counter = 0; counter < CountersPerWord; counter++) begin
      longint value = longint'((data >> (counter * Cfg.CounterBits)) & counter_max);
      longint least = (low[counter] > counter_max) ? counter_max : low[counter];
      longint most = (high[counter] > counter_max) ? counter_max : high[counter];
      if (value < least || value > most)
        fail($sformatf("%s: counter %0d reads %0d, the word had %0d to %0d events", what,
                       counter, value, low[counter], high[counter]));
    end
    if (clip < (lower_bound ? clip_of(low) : 0) || clip > clip_of(high))
      fail($sformatf("%s: clip count %0d, the events give %0d to %0d", what, clip,
                     lower_bound ? clip_of(low) : 0, clip_of(high)));
  endtask

  // Host requests while both lanes carry an event in every cycle: first a stream into one
  // word, then a stream over every word of the same bank. Words of the coarse half are read
  // while they are being counted. Writes are refused while frames run, so two rows of the
  // fine half are written, read back and zeroed on the idle block before the frames.
  task automatic test_maint_stream();
    localparam int unsigned StreamPixel = 9;
    localparam int unsigned StreamTime = 4321;
    localparam bit [79:0] StreamPattern = 80'h6_C35A_0F1E_9B27_D48E;
    int unsigned bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int unsigned word = StreamTime / bin_ticks / CountersPerWord;
    int unsigned bank = bmb_ref_pkg::ref_bank(Cfg, StreamPixel, word);
    int unsigned fine_row = bmb_ref_pkg::ref_row(Cfg, 1, StreamPixel, word);
    bit [79:0] pattern = StreamPattern & maint_mask();
    sb.allow_drops = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    fork
      watch_maint_latency();
      record_word_history();
    join_none
    scene_targets(0.5, 0.6);
    spad.conflict_bank = bank;
    spad.build_conflict_list();
    spad.fixed_pixel = StreamPixel;
    spad.fixed_time = StreamTime;
    spad.stream = StreamOneBin;
    $display("maint_stream: bank %0d, stream word %0d of pixel %0d, fine row %0d", bank, word,
             StreamPixel, fine_row);
    maint_write_cycle(bank, fine_row, pattern, "idle, first fine row");
    maint_write_cycle(bank, fine_row ^ 1, pattern, "idle, second fine row");
    start_frames();

    // One word, both lanes, past saturation. This comes first, because the one-bank stream
    // drops events of the word and the reads are bounded from below by its accepted events.
    wait_frame_index(0, 3);
    for (int index = 0; index < 6; index++) begin
      maint_read_live(StreamPixel, word, 1'b1, $sformatf("one-word stream, read %0d", index));
      cycles(1500);
    end

    // Every word of the bank in turn
    wait_frame_index(0, 20);
    spad.stream = StreamBankConflict;
    wait_frame_index(0, 22);
    for (int index = 0; index < 4; index++) begin
      int unsigned entry = spad.conflict_list[$urandom_range(spad.conflict_list.size() - 1)];
      maint_read_live(entry / 256, entry % 256, 1'b0,
                      $sformatf("one-bank stream, coarse read %0d", index));
    end

    wait_frame_index(0, 40);
    spad.stream = StreamPhysics;
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b0);
    check_pixel_totals();
    check_record_count();
    $display("FIGURE maint_stream %0d host requests, worst GO to DONE %0d cycles (bound %0d), worst accumulator answer %0d cycles over %0d answers (bound %0d)",
             maint_host_requests, maint_host_worst, MaintHostBound, maint_accum_worst,
             maint_accum_answers, MaintAccumBound);
    if (maint_host_requests == 0 || maint_accum_answers == 0)
      fail("no maintenance request was answered under the stream");
  endtask

  // GO with exact setup on an idle block. BUSY reads 1 from two cycles after the GO setup, and
  // the final status from cycle 8,193 after that. The expiry is judged three cycles either
  // side, which leaves the exact edge to the unit's own test.
  task automatic timed_out_request(bit [31:0] ctrl, bit [31:0] final_status, string what);
    localparam int unsigned Margin = 3;
    bit [31:0] data;
    bit [31:0] watchdogs_before;
    bit slverr;
    longint unsigned setup;
    reg_read("WATCHDOGS", watchdogs_before);
    setup = cycle + 4;
    sync_before(setup);
    apb.transfer(1'b1, reg_addr("MAINT_CTRL", 0), ctrl | MaintGo, 4'hF, data, slverr, 1'b1);
    if (slverr) begin
      fail($sformatf("%s: GO refused on an idle block", what));
      return;
    end
    // A write request's access phase has one wait state for its idle check, so its BUSY and
    // its bound start a cycle later (Registers document, Maintenance)
    if (ctrl & MaintWrite) setup++;
    reg_read("MAINT_STATUS", data);
    if ((data & 32'hF) != MaintBusy)
      fail($sformatf("%s: MAINT_STATUS 0x%08h after GO, BUSY alone expected", what, data));
    read_exactly_at(setup + HostRequestBound - Margin, "MAINT_STATUS", data);
    if ((data & 32'hF) != MaintBusy)
      fail($sformatf("%s: MAINT_STATUS 0x%08h %0d cycles after GO, still BUSY expected", what,
                     data, HostRequestBound - Margin));
    read_exactly_at(setup + HostRequestBound + Margin, "MAINT_STATUS", data);
    $display("FIGURE maint_timeout %s: MAINT_STATUS 0x%08h %0d cycles after GO", what, data,
             HostRequestBound + Margin);
    if ((data & 32'hF) != final_status)
      fail($sformatf("%s: MAINT_STATUS 0x%08h %0d cycles after GO, expected 0x%01h in bits 3:0",
                     what, data, HostRequestBound + Margin, final_status));
    reg_read("WATCHDOGS", data);
    if (data != watchdogs_before)
      fail($sformatf("%s: WATCHDOGS %0d, %0d before the host request", what, data,
                     watchdogs_before));
    reg_read("EVENT_STATUS", data);
    if (!data[RefSrcWatchdog])
      fail($sformatf("%s: EVENT_STATUS 0x%04h without WATCHDOG", what, data[15:0]));
    expect_only_vectors('{RefSrcWatchdog}, what);
    clear_status(32'hFFFF);
  endtask

  // A read of a row that must answer normally and clear TIMEOUT
  task automatic read_after_timeout(int unsigned bank, int unsigned row, bit [79:0] expected,
                                    string what);
    bit [79:0] data;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit [31:0] status;
    maint_read(bank, row, data, check, status, syndrome, what);
    $display("maintenance %s: MAINT_STATUS 0x%08h data 0x%020h", what, status, data);
    if (status != MaintDone || data != expected)
      fail($sformatf("%s: MAINT_STATUS 0x%08h data 0x%020h, expected 0x%08h and 0x%020h", what,
                     status, data, MaintDone, expected));
  endtask

  // A host request whose answer is held back expires after 8,192 cycles of BUSY
  task automatic test_maint_timeout();
    localparam int unsigned TimeoutBank = 2;
    localparam int unsigned TimeoutRow = 100;
    bit [79:0] pattern = MaintPattern & maint_mask();
    bit [79:0] other = MaintPatternOther & maint_mask();
    bit [31:0] status;
    bit slverr;
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    clear_status(32'hFFFF);
    drain_vectors();

    // The answer is lost at the input of the register unit's maintenance logic, so the
    // accumulator answers as usual and is ready again at once. A force on the net between the
    // units would reach the accumulator's own output in Verilator and trip its response bound.
    maint_load(TimeoutBank, TimeoutRow, pattern, 24'h0);
    force u_dut.u_regs.u_maint.maint_rsp_valid_i = 1'b0;
    timed_out_request(MaintWrite, MaintDone | MaintTimeout, "answer lost");
    release u_dut.u_regs.u_maint.maint_rsp_valid_i;
    reg_read("MAINT_STATUS", status);
    if ((status & 32'hF) != (MaintDone | MaintTimeout))
      fail($sformatf("answer lost: MAINT_STATUS 0x%08h after the release, DONE and TIMEOUT expected",
                     status));
    // The write was taken before the timeout, so it is in the row
    read_after_timeout(TimeoutBank, TimeoutRow, pattern, "next GO after a lost answer");

    // The request stays open at the accumulator past the timeout. Holding maint_ready low
    // after the accumulator took the request stands for an accumulator that has not answered.
    // In Verilator the force can reach the accumulator itself, whose assertions would then
    // judge a port that no working block drives, so they are off until the release.
    maint_load(TimeoutBank, TimeoutRow + 1, other, 24'h0);
    force u_dut.u_regs.u_maint.maint_rsp_valid_i = 1'b0;
    fork
      begin
        while (!(u_dut.maint_valid && u_dut.maint_ready)) @(posedge clk);
        @(negedge clk);
        $assertoff;
        force u_dut.maint_ready = 1'b0;
      end
    join_none
    timed_out_request(MaintWrite, MaintDone | MaintTimeout | MaintPending, "request open");
    maint_refused("MAINT while PENDING");

    // A self-test started now waits for PENDING in step 0
    reg_write("SELFTEST_CTRL", 1);
    cycles(1000);
    reg_read("SELFTEST_STATUS", status);
    if ((status & 32'h3) != SelftestBusy)
      fail($sformatf("self-test started with PENDING set: SELFTEST_STATUS 0x%08h, BUSY expected",
                     status));
    reg_read("MAINT_STATUS", status);
    if ((status & 32'hF) != (MaintDone | MaintTimeout | MaintPending))
      fail($sformatf("request open: MAINT_STATUS 0x%08h 1,000 cycles into the self-test", status));
    release u_dut.maint_ready;
    release u_dut.u_regs.u_maint.maint_rsp_valid_i;
    @(negedge clk);
    if (!$test$plusargs("verilator+noassert")) $asserton;
    for (int poll = 0; poll < 8; poll++) begin
      reg_read("MAINT_STATUS", status);
      if (!status[3]) break;
    end
    if ((status & 32'hF) != (MaintDone | MaintTimeout))
      fail($sformatf("request open: MAINT_STATUS 0x%08h after the release, PENDING clear expected",
                     status));
    poll_selftest_done(status, "self-test after PENDING cleared");
    $display("FIGURE maint_timeout self-test started while PENDING: SELFTEST_STATUS 0x%08h", status);
    if (status != SelftestPassed)
      fail($sformatf("self-test started while PENDING: SELFTEST_STATUS 0x%08h, expected 0x%08h",
                     status, SelftestPassed));
    expect_only_vectors('{RefSrcSelfTest, RefSrcTableError}, "self-test started while PENDING");
    clear_status(32'hFFFF);
    read_after_timeout(TimeoutBank, TimeoutRow + 1, other, "next GO after PENDING");

    // Rows cleaned, then a self-test and frames as on a fresh block
    foreach (maint_names[index]) if (index >= 2) reg_write(maint_names[index], 0);
    for (int row = 0; row < 2; row++) begin
      reg_write("MAINT_ADDR", (TimeoutBank << 16) | (TimeoutRow + row));
      maint_go(MaintWrite, status, "clean");
    end
    apb.write(reg_addr("MAINT_CTRL", 0), 32'h0, slverr);
    if (slverr) fail("MAINT_CTRL write refused after PENDING cleared");
    selftest_passes("self-test after the maintenance timeouts");
    frames_after("the maintenance timeouts", 1'b0);
    final_checks(1'b1);
    check_record_count();
  endtask

  // Words of one bank whose counts are kept for every cycle, so host reads need no wait
  localparam int unsigned WatchedWords = 4;
  int unsigned watched_pixel[WatchedWords];
  int unsigned watched_word[WatchedWords];
  int unsigned watched_history[WatchedWords][256][4];

  task automatic record_watched_history();
    forever begin
      @(negedge clk);
      for (int slot = 0; slot < WatchedWords; slot++)
        for (int counter = 0; counter < CountersPerWord; counter++)
          watched_history[slot][cycle % 256][counter] =
              sb.counter_hits[0][watched_pixel[slot]][watched_word[slot] * CountersPerWord + counter];
    end
  endtask

  // A coarse word of the watched set read under the stream. Its counters and clip count
  // must lie between what the word had received 200 cycles before GO and what it had
  // received by DONE.
  task automatic maint_read_watched(int unsigned slot, string what);
    int unsigned elapsed;
    bit [31:0] status;
    bit [79:0] data;
    int unsigned low[4];
    int unsigned high[4];
    longint counter_max = (longint'(1) << Cfg.CounterBits) - 1;
    longint clip;
    int unsigned pixel = watched_pixel[slot];
    int unsigned word = watched_word[slot];
    reg_write("MAINT_ADDR", (bmb_ref_pkg::ref_bank(Cfg, pixel, word) << 16) |
                            bmb_ref_pkg::ref_row(Cfg, 0, pixel, word));
    for (int counter = 0; counter < CountersPerWord; counter++)
      low[counter] = watched_history[slot][(cycle - 200) % 256][counter];
    maint_timed(32'h0, elapsed, status, what);
    check_host_latency(elapsed, what);
    for (int counter = 0; counter < CountersPerWord; counter++)
      high[counter] = sb.counter_hits[0][pixel][word * CountersPerWord + counter];
    maint_data(data);
    clip = longint'(data >> (CountersPerWord * Cfg.CounterBits));
    if ((status & (MaintFlags | MaintTimeout)) != 0)
      fail($sformatf("%s: pixel %0d word %0d, MAINT_STATUS 0x%08h, no flag expected", what, pixel,
                     word, status));
    for (int counter = 0; counter < CountersPerWord; counter++) begin
      longint value = longint'((data >> (counter * Cfg.CounterBits)) & counter_max);
      longint least = (low[counter] > counter_max) ? counter_max : low[counter];
      longint most = (high[counter] > counter_max) ? counter_max : high[counter];
      if (value < least || value > most)
        fail($sformatf("%s: pixel %0d word %0d counter %0d reads %0d, the word had %0d to %0d events",
                       what, pixel, word, counter, value, low[counter], high[counter]));
    end
    if (clip < clip_of(low) || clip > clip_of(high))
      fail($sformatf("%s: pixel %0d word %0d clip count %0d, the events give %0d to %0d", what,
                     pixel, word, clip, clip_of(low), clip_of(high)));
  endtask

  // The uniform and the one-bin stream, each through a full 400-shot coarse phase at two
  // events every cycle as in the throughput test, with host reads of four words of the
  // one-bin word's bank following each other over APB through both coarse phases. Frame 1
  // runs the one-bin stream while frame 0 is estimated.
  task automatic test_maint_throughput();
    localparam int unsigned StreamPixel = 9;
    localparam int unsigned StreamTime = 4321;
    stream_e streams[$] = '{StreamUniform, StreamOneBin};
    int unsigned coarse = 400;
    int unsigned length;
    int unsigned first_marker;
    int unsigned bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int unsigned bank;
    int unsigned found = 1;
    int unsigned reads[int];
    void'($value$plusargs("COARSE=%d", coarse));
    sb.allow_drops = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(coarse, 20, 8);
    length = coarse + 20 + 8;
    spad.fixed_pixel = StreamPixel;
    spad.fixed_time = StreamTime;
    spad.stream = StreamOff;

    // The one-bin word and three more coarse words of its bank
    watched_pixel[0] = StreamPixel;
    watched_word[0] = StreamTime / bin_ticks / CountersPerWord;
    bank = bmb_ref_pkg::ref_bank(Cfg, StreamPixel, watched_word[0]);
    for (int pixel = int'(Cfg.Pixels) - 1; pixel >= 0 && found < WatchedWords; pixel -= 5) begin
      for (int word = 0; word < int'(Cfg.CoarseBins / CountersPerWord); word++) begin
        if (pixel != StreamPixel && bmb_ref_pkg::ref_bank(Cfg, pixel, word) == bank) begin
          watched_pixel[found] = pixel;
          watched_word[found] = word;
          found++;
          break;
        end
      end
    end
    if (found < WatchedWords) fail($sformatf("only %0d words found in bank %0d", found, bank));
    $display("maint_throughput: bank %0d, words %0d/%0d %0d/%0d %0d/%0d %0d/%0d (pixel/word)",
             bank, watched_pixel[0], watched_word[0], watched_pixel[1], watched_word[1],
             watched_pixel[2], watched_word[2], watched_pixel[3], watched_word[3]);
    fork
      watch_maint_latency();
      record_watched_history();
    join_none

    first_marker = markers.sent + 1;
    start_frames();
    foreach (streams[index]) plan_stream(first_marker + index * length, streams[index], 1);
    plan_stream(first_marker + streams.size() * length, StreamOff, 1);

    // Reads back to back from the first shot to the end of the last coarse shot
    foreach (streams[index]) begin
      reads[index] = 0;
      wait_frame_index(index, 0);
      while (sb.frames.running && sb.frames.frame == index && sb.frames.phase == PhaseCoarse &&
             !(sb.frames.index + 1 >= coarse && shot_cycle > markers.period - 150)) begin
        maint_read_watched(reads[index] % WatchedWords,
                           $sformatf("%s stream, read %0d", stream_name(streams[index]),
                                     reads[index]));
        reads[index]++;
      end
    end
    run_frames(streams.size() + 1 - sb.frames.done_frames.size());
    stop_frames();
    drain_block();
    final_checks(1'b0);
    check_record_count();

    foreach (streams[index]) begin
      longint dropped = sb.coarse_drops.exists(index) ? sb.coarse_drops[index] : 0;
      longint clipped = sb.coarse_clips.exists(index) ? sb.coarse_clips[index] : 0;
      $display("FIGURE maint_throughput stream %s coarse_events %0d dropped %0d clipped %0d host reads %0d",
               stream_name(streams[index]),
               sb.coarse_accepted.exists(index) ? sb.coarse_accepted[index] : 0, dropped, clipped,
               reads[index]);
      if (dropped != 0)
        fail($sformatf("stream %s dropped %0d events under back-to-back host reads (target 0)",
                       stream_name(streams[index]), dropped));
      if (!sb.coarse_accepted.exists(index) || reads[index] < coarse)
        fail($sformatf("stream %s: %0d host reads, the coarse phase was not covered",
                       stream_name(streams[index]), reads[index]));
    end
    $display("FIGURE maint_throughput %0d host reads, worst GO to DONE %0d cycles (bound %0d), worst accumulator answer %0d cycles over %0d answers (bound %0d)",
             maint_host_requests, maint_host_worst, MaintHostBound, maint_accum_worst,
             maint_accum_answers, MaintAccumBound);
  endtask

// Stopped scans: loss reports around the stop and the wind-down time

  // Every counter and the clip count of a word at their maximum
  task automatic preset_full_word(bit half, int pixel, int word);
    accum_sb::word_t value;
    foreach (value.count[c]) value.count[c] = (1 << CounterBits) - 1;
    value.clip = (1 << ClipBits) - 1;
    maint_write_word(tb_bank(pixel, word), tb_row(half, pixel, word), pack_word(value));
    sb.set(half, pixel, word, value);
  endtask

  // A stop in the middle of pixel 7 with word 5 of that pixel waiting at the output, a
  // double-bit and an address error among the dropped words, a stop with the last word of
  // pixel 2 waiting, a scan stopped at its first word, and a half emptied from the start
  // with one pixel at the largest loss a pixel can have
  task automatic test_stop_clip();
    int first_error = errors;
    int stop_word = 7 * Words + 5;
    int waiting_before = stops_with_word_waiting;
    int mid_cycles;
    int last_cycles;
    int first_cycles;
    int empty_cycles;
    longint pixel_max;
    preset_word(1, 2, 5, 100_000, 0);
    preset_word(1, 7, 1, 200_000, 0);
    preset_word(1, 7, 5, 250_000, 0);
    preset_word(1, 7, Words - 3, 300_000, 0);
    preset_word(1, 9, 4, 400_000, 0);
    preset_word(1, 9, 11, 1_500_000, 1);
    sb.scan_bad[accum_sb::key(1, 9, 11)] = 1;
    preset_word(1, 12, Words - 2, 2_500_000, 2);
    sb.scan_bad[accum_sb::key(1, 12, Words - 2)] = 1;
    preset_word(1, Pixels - 1, 0, 5, 0);
    preset_word(1, Pixels - 1, Words - 1, 4_000_000, 0);
    scan_hold_at_stop = 1;
    run_scan(1, 1, stop_word, mid_cycles);

    preset_word(1, 2, 3, 50_000, 0);
    preset_word(1, 2, Words - 1, 60_000, 0);
    preset_word(1, 3, 0, 70_000, 0);
    scan_hold_at_stop = 1;
    run_scan(1, 0, 3 * Words - 1, last_cycles);
    if (stops_with_word_waiting - waiting_before != 2) begin
      fail($sformatf("%0d of 2 stops found a word waiting at the output",
                     stops_with_word_waiting - waiting_before));
    end

    preset_word(1, 0, 0, 77, 0);
    preset_word(1, 3, 9, 1_234_567, 0);
    run_scan(1, 0, 0, first_cycles);

    for (int word = 0; word < Words; word++) preset_full_word(0, 4, word);
    preset_word(0, 5, 17, 3_000_000, 1);
    sb.scan_bad[accum_sb::key(0, 5, 17)] = 1;
    preset_word(0, Pixels - 1, 1, 1_000, 0);
    run_scan(0, 0, -1, empty_cycles, 1'b1);
    pixel_max = longint'(Words) * (4 * ((1 << CounterBits) - 1) + (1 << ClipBits) - 1);
    report("stopped scan", first_error, $sformatf(
           "stop at word %0d took %0d cycles, at the last word of pixel 2 %0d, at word 0 %0d, started stopped %0d (a loss report of %0d)",
           stop_word, mid_cycles, last_cycles, first_cycles, empty_cycles, pixel_max));
  endtask

  // A half emptied from the start in each of the 16 phases of the slot counter on an idle
  // port, with a few words in it
  task automatic test_empty_phases();
    int first_error = errors;
    int cycles;
    int shortest = WaitLimit;
    int longest = 0;
    for (int offset = 0; offset < SlotPeriod; offset++) begin
      preset_word(1, offset, offset, 1000 * offset, 0);
      preset_word(1, Pixels - 1 - offset, Words - 1 - offset, 7, 0);
      while (dut.slot_phase_q != '0) @(posedge clk);
      wait_cycles(offset);
      run_scan(1, 0, -1, cycles, 1'b1);
      if (cycles < shortest) shortest = cycles;
      if (cycles > longest) longest = cycles;
    end
    report("empty phases", first_error, $sformatf(
           "a half started stopped in each of the 16 phases: %0d to %0d cycles", shortest,
           longest));
  endtask

  // A report of the empty engine must match the next one expected for its pixel
  function automatic void check_empty_report(clip_rpt_t report);
    int pixel = int'(report.pixel);
    longint sum = empty_expect[pixel].pop_front();
    if (empty_expect[pixel].size() == 0) empty_expect.delete(pixel);
    if (report.count != ClipSumBits'(sum))
      fail($sformatf("empty engine: loss report of pixel %0d %0d, expected %0d", pixel,
                     report.count, sum));
  endfunction

  // Every pixel of a half gets one report with the counters and clip counts of its clean words
  function automatic void expect_empty(bit half);
    for (int pixel = 0; pixel < Pixels; pixel++) begin
      longint sum = 0;
      for (int word = 0; word < Words; word++) begin
        accum_sb::word_t value = sb.get(half, pixel, word);
        if (sb.is_scan_bad(half, pixel, word)) continue;
        foreach (value.count[c]) sum += value.count[c];
        sum += value.clip;
      end
      empty_expect[pixel].push_back(sum);
    end
  endfunction

  task automatic run_empty(logic [1:0] halves, output int cycles);
    for (int half = 0; half < 2; half++) if (halves[half]) expect_empty(1'(half));
    empty_checking = 1;
    clear_cmd <= '{start: 1'b1, empty: 1'b1, halves: halves};
    @(posedge clk);
    clear_cmd <= '0;
    cycles = 1;
    @(posedge clk);
    while (clear_busy) begin
      @(posedge clk);
      cycles++;
      if (cycles > WaitLimit * 8) begin
        $display("TB_ACCUM FAIL watchdog: empty did not finish");
        $fatal(1);
      end
    end
  endtask

  // The empty engine, as the sequencer uses it after an abort: on an idle port, while the
  // other half is scanned with backpressure, and both halves in one command. Every loss
  // report is checked against the increments pushed, and the emptied halves read back zero.
  task automatic test_empty_engine();
    int first_error = errors;
    int idle_cycles;
    int shared_cycles;
    int both_cycles;
    int scan_cycles;
    stream_half = 2;
    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    run_empty(2'b01, idle_cycles);
    wait_cycles(4);
    sb.clear_half(0, Pixels, Words);

    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    fork
      run_empty(2'b01, shared_cycles);
      run_scan(1, 1, -1, scan_cycles);
    join
    wait_cycles(4);
    sb.clear_half(0, Pixels, Words);

    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    run_empty(2'b11, both_cycles);
    wait_cycles(4);
    sb.clear_half(0, Pixels, Words);
    sb.clear_half(1, Pixels, Words);
    empty_checking = 0;
    if (empty_expect.size() != 0)
      fail($sformatf("empty engine: %0d pixels without their loss report", empty_expect.size()));
    empty_expect.delete();

    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("empty engine", first_error, $sformatf(
           "one half in %0d cycles on an idle port, %0d beside a scan with backpressure, both halves in %0d, loss reports exact",
           idle_cycles, shared_cycles, both_cycles));
  endtask

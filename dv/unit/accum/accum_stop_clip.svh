// Stopped scans: clip counts around the stop and the wind-down time

  // Clip counts before, at and after a stop in the middle of pixel 7, a double-bit word among
  // the dropped ones, then a scan stopped at its first word on an idle port
  task automatic test_stop_clip();
    int first_error = errors;
    int stop_word = 7 * Words + 5;
    int mid_cycles;
    int first_cycles;
    preset_word(1, 2, 5, 100_000, 0);
    preset_word(1, 7, 1, 200_000, 0);
    preset_word(1, 7, Words - 3, 300_000, 0);
    preset_word(1, 9, 4, 400_000, 0);
    preset_word(1, 9, 11, 1_500_000, 1);
    sb.scan_bad[accum_sb::key(1, 9, 11)] = 1;
    preset_word(1, Pixels - 1, 0, 5, 0);
    preset_word(1, Pixels - 1, Words - 1, 4_000_000, 0);
    run_scan(1, 1, stop_word, mid_cycles);

    preset_word(1, 0, 0, 77, 0);
    preset_word(1, 3, 9, 1_234_567, 0);
    run_scan(1, 0, 0, first_cycles);
    report("stopped scan", first_error, $sformatf(
           "stop at word %0d took %0d cycles, stop at word 0 %0d", stop_word, mid_cycles,
           first_cycles));
  endtask

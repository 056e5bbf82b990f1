// One target per pixel, stepped across a coarse bin in sub-tick steps

  localparam real StepPhotons = 0.8;
  localparam int unsigned StepCoarseShots = 64;
  localparam int unsigned StepGapShots = 16;
  localparam int unsigned StepFineShots = 24;

  // Step slot n of a run sits n steps into its coarse bin. Every third slot goes to the first
  // coarse bin and every third to the last, so both edge bins are crossed from end to end.
  function automatic real step_target(int unsigned slot, int unsigned slots);
    int unsigned bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int unsigned bin;
    case (slot % 3)
      0: bin = 0;
      1: bin = Cfg.CoarseBins - 1;
      default: bin = 1 + (slot / 3 * 7) % (Cfg.CoarseBins - 2);
    endcase
    return real'(bin * bin_ticks) + real'(slot) * real'(bin_ticks) / real'(slots);
  endfunction

  function automatic void step_frame_targets(int unsigned frame, int unsigned slots);
    spad.clear_targets();
    for (int unsigned pixel = 0; pixel < Cfg.Pixels; pixel++)
      spad.add_target(pixel, step_target(frame * Cfg.Pixels + pixel, slots), StepPhotons);
  endfunction

  task automatic test_step();
    int unsigned bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    // Enough frames for steps below one tick: two in the default and wide builds, five in the
    // small build
    int unsigned frames_to_run = (bin_ticks + Cfg.Pixels - 1) / Cfg.Pixels + 1;
    int unsigned slots;
    int unsigned shots = StepCoarseShots + StepGapShots + StepFineShots;
    string path = "step_cases.txt";
    void'($value$plusargs("CASES=%s", path));
    slots = frames_to_run * Cfg.Pixels;
    sb.case_file = $fopen(path, "w");
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(StepCoarseShots, StepGapShots, StepFineShots);
    // Eight ticks either side of the peak bin, so the centroid takes in the whole pulse
    reg_write("FINE_SPAN", 8 / fine_bin_ticks());
    for (int entry = 0; entry < WalkEntries; entry++) reg_write("WALK", 0, entry);
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) reg_write("OFFSET", 0, pixel);
    $fdisplay(sb.case_file, "P %0d %0d %0d %0d %0d%s %0d", Cfg.CounterBits, Cfg.FineBins,
              sb.shadow.fine_k, sb.shadow.fine_scale, sb.shadow.fine_span, walk_text(),
              fine_bin_ticks());
    $display("FIGURE step frames %0d steps per coarse bin %0d, step %.3f ticks", frames_to_run,
             slots, real'(bin_ticks) / real'(slots));

    // No dead time, so a pulse is not cut to its first photons and the truth check below
    // sees no pile-up shift
    spad.stream = StreamPhysics;
    spad.dead_ticks = 0;
    foreach (spad.ambient_per_tick[pixel]) spad.ambient_per_tick[pixel] = 0.2 / 16384.0;
    step_frame_targets(0, slots);
    start_frames();

    // The targets change after the last fine shot of a frame has drawn its photons
    for (int unsigned frame = 0; frame + 1 < frames_to_run; frame++) begin
      wait_frame_index(frame, shots - 1);
      step_frame_targets(frame + 1, slots);
    end
    wait_frame_index(frames_to_run - 1, 0);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    check_pixel_totals();
    $fclose(sb.case_file);
    sb.case_file = 0;
    check_step_records(frames_to_run, slots);
  endtask

  // Every record of the run holds a return within 4 ticks of its target, and over the targets
  // at least 8 ticks from either end of the range the mean error is within a quarter tick.
  // Targets nearer the ends lose the part of the pulse outside the range, so they are left
  // out of the mean only.
  task automatic check_step_records(int unsigned frames_to_run, int unsigned slots);
    real mm_per_tick = 18.73702863;
    real range_end = real'(1 << TimeBits);
    real error_sum = 0.0;
    real worst = 0.0;
    int unsigned inner = 0;
    int unsigned found = 0;
    bit seen[int];
    for (int beat = 0; beat < sb.ring_records; beat++) begin
      record_t full = axi.memory[32'h8000_0000 + AxiAddrBits'(beat * 16)];
      rec_body_t record = full.body;
      int unsigned slot = int'(record.frame) * Cfg.Pixels + int'(record.pixel);
      real target;
      real best = 1.0e9;
      if (record.frame >= frames_to_run || seen.exists(slot)) begin
        fail($sformatf("step: record of pixel %0d frame %0d unexpected or repeated",
                       record.pixel, record.frame));
        continue;
      end
      seen[slot] = 1'b1;
      found++;
      target = step_target(slot, slots);
      for (int index = 0; index < 2; index++) begin
        real error;
        if (!record.ret[index].valid) continue;
        error = real'(record.ret[index].range_mm) / mm_per_tick - target;
        if ((error < 0.0 ? -error : error) < (best < 0.0 ? -best : best)) best = error;
      end
      if (best > 4.0 || best < -4.0) begin
        fail($sformatf("step: pixel %0d frame %0d target %.3f ticks, nearest return %s",
                       record.pixel, record.frame, target,
                       (best > 1.0e8) ? "none" : $sformatf("%.3f ticks off", best)));
        continue;
      end
      if ((best < 0.0 ? -best : best) > worst) worst = (best < 0.0 ? -best : best);
      if (target >= 8.0 && target <= range_end - 8.0) begin
        error_sum += best;
        inner++;
      end
    end
    $display("FIGURE step records %0d of %0d, worst %.3f ticks from the target, mean error %.3f ticks over %0d inner targets",
             found, slots, worst, (inner > 0) ? error_sum / real'(inner) : 0.0, inner);
    if (found != slots) fail($sformatf("step: %0d records, expected %0d", found, slots));
    if (inner == 0 || error_sum / real'(inner) > 0.25 || error_sum / real'(inner) < -0.25)
      fail("step: mean error over the inner targets beyond a quarter tick");
  endtask

// Top-level tests, selected with +TEST=<name>

  // A scene of single targets on every fourth pixel over the whole range
  task automatic scene_targets(real ambient_per_shot, real photons);
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = ambient_per_shot / real'(1 << TimeBits);
      if (pixel % 4 == 1) spad.add_target(pixel, 200.0 + real'($urandom_range(15800)), photons);
    end
  endtask

  task automatic test_smoke();
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("WINDOW_TICKS", 16000);
    scene_targets(0.5, 0.6);
    // Bad parity, pixels beyond the build and times beyond the window on top of the scene
    spad.bad_parity_rate = 0.002;
    spad.bad_pixel_rate = (Cfg.Pixels < PixelsMax) ? 0.002 : 0.0;
    spad.bad_time_rate = 0.002;
    start_frames();
    run_frames(1);
    // One lost marker degrades frame 1 (its records say so, through the model)
    wait_shots(5);
    markers.lose_next = 1;
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    begin
      bit [31:0] lost;
      bit [31:0] degraded;
      reg_read("SHOTS_LOST", lost);
      reg_read("DEGRADED_FRAMES", degraded);
      $display("FIGURE shots lost %0d degraded frames %0d", lost, degraded);
      if (lost != 1 || degraded != 1)
        fail($sformatf("SHOTS_LOST %0d and DEGRADED_FRAMES %0d after one lost marker", lost, degraded));
    end
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
    check_record_count();
  endtask

  // Ring full with no host reading, threshold and overflow vectors, then an error response
  task automatic test_ring();
    bit [31:0] data;
    bit [31:0] events;
    bit [31:0] full_before;
    int unsigned produced;
    sb.allow_drops = 1'b1;
    host_consumes = 1'b0;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 8);
    reg_write("RING_CTRL", 0);
    reg_write("RING_SIZE", 4);
    reg_write("RING_LEVEL", 8);
    reg_write("RING_CTRL", RingCtrlEnable);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    reg_read("EVENT_STATUS", events);
    reg_read("RING_DROP_FULL", full_before);
    produced = sb.res_count;
    $display("FIGURE ring of 16: records %0d dropped_full %0d EVENT_STATUS 0x%04h", produced,
             full_before, events);
    if (full_before != produced - 16)
      fail($sformatf("ring of 16 without a reader: RING_DROP_FULL %0d for %0d records", full_before,
                     produced));
    if (!events[RefSrcRingOverflow] || !events[RefSrcRingThreshold])
      fail($sformatf("ring full: EVENT_STATUS 0x%04h lacks RING_OVERFLOW or RING_THRESHOLD", events));
    expect_vectors('{RefSrcRingThreshold, RefSrcRingOverflow});

    // The first burst of a fresh ring gets SLVERR: the ring halts and drops the rest
    clear_status(32'hFFFF);
    drain_vectors();
    reg_write("RING_CTRL", 0);
    reg_write("RING_SIZE", 8);
    axi.error_addr = 32'h8000_0000;
    axi.error_addr_valid = 1'b1;
    reg_write("RING_CTRL", RingCtrlEnable);
    host_consumes = 1'b1;
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    reg_read("STATUS", data);
    reg_read("EVENT_STATUS", events);
    $display("FIGURE ring error: STATUS 0x%08h EVENT_STATUS 0x%04h", data, events);
    if (!data[4]) fail("STATUS.RING_HALTED not set after SLVERR");
    if (!events[RefSrcRingError]) fail("RING_ERROR event missing after SLVERR");
    expect_one_vector(RefSrcRingError, "SLVERR");
    final_checks(1'b1);
  endtask

  // Pops the queue and expects these sources among the vectors, each with its class
  task automatic expect_vectors(int unsigned sources[$]);
    bit [31:0] data;
    bit seen[int unsigned];
    for (int tries = 0; tries < 20; tries++) begin
      reg_read("IRQ_VECTOR", data);
      if (!data[31]) break;
      if (data != bmb_ref_pkg::ref_irq_vector(data[3:0]))
        fail($sformatf("IRQ_VECTOR 0x%08h, the model gives 0x%08h for its source", data,
                       bmb_ref_pkg::ref_irq_vector(data[3:0])));
      seen[data[3:0]] = 1'b1;
    end
    foreach (sources[index])
      if (!seen.exists(sources[index])) fail($sformatf("no vector for source %0d", sources[index]));
  endtask

  // Sequence jumps abort a frame in its coarse phase, in its gap with the search running and
  // in its fine phase. Markers pause after each abort until the clears have surely finished
  // (a stopped scan winds down over the whole half and is followed by a clear, over 3,000
  // cycles), because the next frame starts at the first marker after them.
  task automatic abort_in(phase_e phase, int unsigned shots_in, int delta);
    int unsigned aborts = sb.frames.aborts;
    while (sb.frames.phase != phase) cycles(16);
    wait_shots(shots_in);
    markers.jump_delta = delta;
    markers.jump_pending = 1'b1;
    while (sb.frames.aborts == aborts) @(posedge clk);
    $display("abort in phase %0d by a jump of %0d at cycle %0d", phase, delta, cycle);
    drive_markers = 1'b0;
    cycles(12000);
    drive_markers = 1'b1;
    check_status_phase();
    wait_shots(2);
    check_status_phase();
  endtask

  // STATUS.PHASE and STATUS.FRAME against the frame tracker, away from marker edges
  task automatic check_status_phase();
    bit [31:0] status;
    while (shot_cycle < 100 || shot_cycle > 900) @(posedge clk);
    reg_read("STATUS", status);
    if (status[3:2] != sb.frames.phase || status[27:16] != 12'(sb.frames.frame))
      fail($sformatf("STATUS phase %0d frame %0d, expected phase %0d frame %0d at cycle %0d",
                     status[3:2], status[27:16], sb.frames.phase, sb.frames.frame, cycle));
  endtask

  task automatic test_abort();
    bit [31:0] events;
    sb.allow_partial_scan = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    abort_in(PhaseCoarse, 10, 0);
    abort_in(PhaseGap, 3, 1000);
    abort_in(PhaseFine, 5, 0);
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    reg_read("EVENT_STATUS", events);
    if (!events[RefSrcFrameAbort]) fail("FRAME_ABORT event missing");
    foreach (sb.frames.aborted_frames[index]) begin
      int frame = sb.frames.aborted_frames[index];
      longint records = sb.sequence_records.exists(frame) ? sb.sequence_records[frame] : 0;
      $display("FIGURE aborted frame %0d has %0d records with cause sequence", frame, records);
      if (records != Cfg.Pixels)
        fail($sformatf("aborted frame %0d: %0d records with cause sequence, expected %0d", frame,
                       records, Cfg.Pixels));
    end
    check_record_count();
  endtask

  // Engine watchdogs (Interface specification, Aborted frames and watchdogs). A limit of 4
  // cycles while the peak search runs gives up its pixels at the edges of the scan, and 300
  // cycles while the estimator runs gives up the pixels that take long to estimate. Every
  // pixel must still get one entry and one record, and every record that was not given up
  // must still match the model.
  int unsigned peak_skips = 0;
  int unsigned peak_discards = 0;

  // Which way the peak search gave up each pixel, seen inside the design for coverage only
  task automatic watch_peak_give_ups();
    forever begin
      @(negedge clk);
      if (u_dut.u_peak.give_up) begin
        if (u_dut.u_peak.in_pixel_q <= u_dut.u_peak.out_pixel_q) peak_skips++;
        else peak_discards++;
      end
    end
  endtask

  task automatic test_watchdog();
    bit [31:0] events;
    int unsigned peak_given_up = 0;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    reg_write("WATCHDOG", 300);
    fork
      watch_peak_give_ups();
    join_none
    start_frames();
    run_frames(1);
    for (int frame = 0; frame < 2; frame++) begin
      while (sb.frames.phase != PhaseCoarse || sb.frames.index < 60) cycles(16);
      reg_write("WATCHDOG", 4);
      while (sb.frames.phase != PhaseFine) cycles(16);
      reg_write("WATCHDOG", 300);
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    foreach (sb.ctx_store[key]) if (sb.ctx_store[key].cause == CauseWatchdog) peak_given_up++;
    reg_read("EVENT_STATUS", events);
    $display("FIGURE watchdog entries given up %0d, records with cause watchdog %0d, records checked %0d",
             peak_given_up, sb.res_cause[CauseWatchdog], sb.res_checked);
    $display("COVER watchdog peak pixels given up before their last word %0d, after it %0d",
             peak_skips, peak_discards);
    if (peak_given_up == 0) fail("the peak search gave up no pixel at a limit of 4 cycles");
    if (sb.res_cause[CauseWatchdog] <= longint'(peak_given_up))
      fail("the fine estimator gave up no pixel at a limit of 300 cycles");
    if (sb.res_checked == 0) fail("no record was checked against the model");
    if (!events[RefSrcWatchdog]) fail("WATCHDOG event missing");
    check_record_count();
  endtask

  // Wrap sweep marks on frame timestamps (Interface specification, Record age). With
  // TS_PRESCALE 3 a tick is four cycles, so a frame of 80 shots lives about 32,000 ticks from
  // its first marker to its last record, and a sweep every 131,072 cycles finds some frames
  // old, some young and some in the middle of their estimation. A record must carry the
  // stale mark exactly when a sweep since its frame started found the frame 16,384 ticks old
  // or more. The sweeps are taken from the timestamp itself, and the pulse is checked
  // against them.
  longint unsigned sweep_cycles[$];
  bit [TsBits-1:0] sweep_values[$];
  longint unsigned frame_start_cycle[int];
  int unsigned stale_records;
  int unsigned fresh_records;
  int unsigned stale_wrong;
  int unsigned sweep_wrong;

  task automatic watch_sweeps();
    bit [TsBits-1:0] previous = u_dut.u_seq.timestamp_o;
    int unsigned started = sb.frames.started;
    forever begin
      bit [TsBits-1:0] now;
      bit sweep;
      @(negedge clk);
      now = u_dut.u_seq.timestamp_o;
      sweep = (now != previous) && (now[14:0] == 0);
      previous = now;
      if (sweep != u_dut.u_seq.ts_sweep_o) sweep_wrong++;
      if (sweep) begin
        sweep_cycles.push_back(cycle);
        sweep_values.push_back(now);
      end
      if (sb.frames.started != started) begin
        started = sb.frames.started;
        frame_start_cycle[sb.frames.frame] = cycle;
      end
      if (u_dut.u_fine.res_valid_o && u_dut.u_fine.res_ready_i) begin
        res_t word = u_dut.u_fine.res_o;
        int frame = word.body.frame;
        bit expected = 1'b0;
        // Sweeps in the first cycles of a frame may precede the sequencer's own start, and
        // none of them can find the frame old
        foreach (sweep_cycles[index])
          if (frame_start_cycle.exists(frame) && sweep_cycles[index] > frame_start_cycle[frame] + 64 &&
              TsBits'(sweep_values[index] - word.body.timestamp) >= TsBits'(StaleTicks))
            expected = 1'b1;
        if (word.stale != expected) begin
          stale_wrong++;
          if (stale_wrong <= 5)
            $display("record frame %0d pixel %0d stale %0d, expected %0d at cycle %0d", frame,
                     word.body.pixel, word.stale, expected, cycle);
        end
        if (word.stale) stale_records++;
        else fresh_records++;
      end
    end
  endtask

  task automatic test_sweep();
    reset_block();
    wait_cleared();
    setup_block(40, 16, 24);
    reg_write("TS_PRESCALE", 3);
    scene_targets(1.0, 0.6);
    fork
      watch_sweeps();
    join_none
    start_frames();
    run_frames(4);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    $display("FIGURE sweep %0d sweeps, records stale %0d fresh %0d, wrong marks %0d, wrong pulses %0d",
             sweep_cycles.size(), stale_records, fresh_records, stale_wrong, sweep_wrong);
    if (sweep_wrong != 0) fail("ts_sweep_o differs from the timestamp crossing a multiple of 32,768");
    if (stale_wrong != 0) fail($sformatf("%0d records with the wrong stale mark", stale_wrong));
    if (sweep_cycles.size() < 2 || stale_records == 0 || fresh_records == 0)
      fail("the run did not produce both stale and fresh records");
    check_record_count();
  endtask

  // Three frames aborted in their coarse phase one after the other while the estimation of
  // the frame before them still runs, so their sequence records queue up behind it
  // (Interface specification, Aborted frames and watchdogs; Frame sequencer, Records of an
  // aborted frame). The pause after each abort covers the clear of half 0.
  int unsigned abort_queue_peak;

  task automatic watch_abort_queue();
    forever begin
      @(negedge clk);
      if (u_dut.u_seq.u_aborts.count_q > abort_queue_peak)
        abort_queue_peak = u_dut.u_seq.u_aborts.count_q;
    end
  endtask

  task automatic test_abort_close();
    int last_frame = -1;
    sb.allow_partial_scan = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    fork
      watch_abort_queue();
    join_none
    start_frames();
    run_frames(1);
    repeat (3) begin
      int unsigned aborts = sb.frames.aborts;
      while (!(sb.frames.running && sb.frames.phase == PhaseCoarse)) cycles(16);
      wait_shots(2);
      markers.jump_delta = 0;
      markers.jump_pending = 1'b1;
      while (sb.frames.aborts == aborts) @(posedge clk);
      $display("abort of frame %0d at cycle %0d", sb.frames.aborted_frames[$], cycle);
      drive_markers = 1'b0;
      cycles(3000);
      drive_markers = 1'b1;
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    $display("FIGURE abort_close %0d aborted frames, abort queue held up to %0d",
             sb.frames.aborted_frames.size(), abort_queue_peak);
    foreach (sb.frames.aborted_frames[index]) begin
      int frame = sb.frames.aborted_frames[index];
      longint records = sb.sequence_records.exists(frame) ? sb.sequence_records[frame] : 0;
      if (records != Cfg.Pixels)
        fail($sformatf("aborted frame %0d: %0d records with cause sequence, expected %0d", frame,
                       records, Cfg.Pixels));
    end
    // Records leave in the order in which their frames ended or were aborted
    for (int beat = 0; beat < sb.ring_records; beat++) begin
      record_t full = axi.memory[32'h8000_0000 + AxiAddrBits'(beat * 16)];
      if (int'(full.body.frame) < last_frame)
        fail($sformatf("ring record %0d of frame %0d after a record of frame %0d", beat,
                       full.body.frame, last_frame));
      last_frame = full.body.frame;
    end
    if (abort_queue_peak < 2) fail("the aborted frames never waited together");
    check_record_count();
  endtask

  // Bit flips in the histogram macros through their model hooks: a single-bit error during
  // accumulation and a double-bit error in the middle of the peak search
  task automatic flip_word_bits(int unsigned half, int unsigned pixel, int unsigned word,
                                int unsigned first_bit, int unsigned bits);
    int unsigned group_bits = word_bits(Cfg) - BankBits;
    int unsigned bank = (word & 7) ^ int'(bank_hash(PixelBits'(pixel), 3'(word >> BankBits)));
    int unsigned row = (half << (pixel_idx_bits(Cfg) + group_bits)) | (pixel << group_bits) |
                       (word >> BankBits);
    $display("flip %0d bit(s) from bit %0d: half %0d pixel %0d word %0d, bank %0d row %0d at cycle %0d",
             bits, first_bit, half, pixel, word, bank, row, cycle);
    for (int unsigned index = 0; index < bits; index++) begin
      case (bank)
        0: u_dut.u_accum.g_bank[0].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        1: u_dut.u_accum.g_bank[1].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        2: u_dut.u_accum.g_bank[2].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        3: u_dut.u_accum.g_bank[3].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        4: u_dut.u_accum.g_bank[4].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        5: u_dut.u_accum.g_bank[5].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        6: u_dut.u_accum.g_bank[6].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
        default: u_dut.u_accum.g_bank[7].u_bank.u_sram.g_col.u_macro[0].flip_bit(row, first_bit + index);
      endcase
    end
  endtask

  task automatic test_ecc();
    localparam int unsigned SinglePixel = 20;
    localparam int unsigned DoublePixel = 100;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] events;
    int unsigned double_frame;
    sb.check_trusted_loss = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);

    // Single-bit error in a coarse word while frame 1 accumulates
    wait_shots(5);
    flip_word_bits(0, SinglePixel, 60, 0, 1);

    // Double-bit error in a word of a late pixel once the peak search of frame 2 runs
    while (!(sb.frames.phase == PhaseGap && sb.frames.frame == 2)) cycles(16);
    double_frame = sb.frames.frame;
    cycles(2000);
    flip_word_bits(0, DoublePixel, 5, 0, 2);
    sb.spoil_word(0, DoublePixel, 5);
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    reg_read("EVENT_STATUS", events);
    $display("FIGURE ecc corrected %0d uncorrectable %0d flagged pixels %0d EVENT_STATUS 0x%04h",
             corrected, uncorrectable, sb.flagged_pixels, events);
    if (corrected == 0 || !events[RefSrcEccCorrected]) fail("single-bit error not reported as corrected");
    if (uncorrectable == 0 || !events[RefSrcEccUncorrectable])
      fail("double-bit error not reported as uncorrectable");
    if (!sb.ctx_store.exists(double_frame * PixelsMax + DoublePixel) ||
        sb.ctx_store[double_frame * PixelsMax + DoublePixel].cause != CauseEcc)
      fail($sformatf("pixel %0d of frame %0d: context cause is not ECC", DoublePixel, double_frame));
    check_ecc_record(double_frame, DoublePixel);
    check_record_count();
    check_error_log(double_frame, DoublePixel, 5);
  endtask

  // The log keeps the double-bit error, which replaced the corrected one, and its snapshot
  // shows it (Registers and interrupts, Error log)
  task automatic check_error_log(int unsigned frame, int unsigned pixel, int unsigned word);
    int unsigned group_bits = word_bits(Cfg) - BankBits;
    int unsigned bank = (word & 7) ^ int'(bank_hash(PixelBits'(pixel), 3'(word >> BankBits)));
    int unsigned row = (pixel << group_bits) | (word >> BankBits);
    bit [31:0] kind;
    bit [31:0] data;
    reg_read("ERRLOG_KIND", kind);
    $display("FIGURE error log kind 0x%08h", kind);
    if (kind != 32'(EccDouble)) fail($sformatf("ERRLOG_KIND 0x%08h, double-bit error of slice 0 in half 0 expected", kind));
    reg_read("ERRLOG_BANK", data);
    if (data != bank) fail($sformatf("ERRLOG_BANK %0d, expected %0d", data, bank));
    reg_read("ERRLOG_ROW", data);
    if (data != row) fail($sformatf("ERRLOG_ROW %0d, expected %0d", data, row));
    reg_read("ERRLOG_PIXEL", data);
    if (data != pixel) fail($sformatf("ERRLOG_PIXEL %0d, expected %0d", data, pixel));
    reg_read("ERRLOG_FRAME", data);
    if (data != frame) fail($sformatf("ERRLOG_FRAME %0d, expected %0d", data, frame));
    reg_read("ERRLOG_SYNDROME", data);
    if (data == 0 || data[31]) fail($sformatf("ERRLOG_SYNDROME 0x%08h for a double-bit error", data));
    reg_write("ERRLOG_KIND", 0);
    reg_read("ERRLOG_PIXEL", data);
    if (data != regs.reg_reset["ERRLOG_PIXEL"])
      fail($sformatf("ERRLOG_PIXEL 0x%08h after the log was cleared, NO-SNAPSHOT expected", data));
    reg_read("ERRLOG_KIND", kind);
    if (kind != 0) fail($sformatf("ERRLOG_KIND 0x%08h after the log was cleared", kind));
  endtask

  task automatic check_ecc_record(int frame, int pixel);
    bit found = 0;
    for (int beat = 0; beat < sb.ring_records; beat++) begin
      record_t full = axi.memory[32'h8000_0000 + AxiAddrBits'(beat * 16)];
      if (full.body.frame == frame && full.body.pixel == pixel) begin
        found = 1;
        if (full.body.status.cause != CauseEcc || full.body.ret != '0)
          fail($sformatf("pixel %0d of frame %0d: record cause %0d with returns after a double-bit error",
                         pixel, frame, full.body.status.cause));
      end
    end
    if (!found) fail($sformatf("no record of pixel %0d in frame %0d", pixel, frame));
  endtask

  // Every finished frame is estimated, the last one in the tail after disable. Records too
  // old at commit are dropped into RING_DROP_AGE, read by final_checks.
  task automatic check_record_count();
    int unsigned expected = (sb.frames.done_frames.size() + sb.frames.aborted_frames.size()) *
                            Cfg.Pixels;
    if (sb.ring_records + ring_dropped_age != expected)
      fail($sformatf({"ring holds %0d records and %0d were dropped for age, for %0d finished ",
                      "and %0d aborted frames, expected %0d"},
                     sb.ring_records, ring_dropped_age, sb.frames.done_frames.size(),
                     sb.frames.aborted_frames.size(), expected));
  endtask

  // One 400-shot coarse phase per stream at two events every cycle. Frame k runs stream k
  // from its first marker, so the previous frame's estimation runs under every stream.
  task automatic test_throughput();
    stream_e streams[$] = '{StreamUniform, StreamOneBin, StreamPixelBin, StreamPixelSweep,
                            StreamStride, StreamPeriodic, StreamSunlight, StreamRetro,
                            StreamBankConflict};
    int unsigned coarse = 400;
    int unsigned length;
    int unsigned first_marker;
    int unsigned conflict_frame;
    void'($value$plusargs("COARSE=%d", coarse));
    sb.allow_drops = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(coarse, 20, 8);
    length = coarse + 20 + 8;
    spad.fixed_pixel = 9;
    spad.fixed_time = 4321;
    spad.build_conflict_list();
    spad.stream = StreamOff;
    first_marker = markers.sent + 1;
    start_frames();
    foreach (streams[index]) begin
      int unsigned frame_marker = first_marker + index * length;
      plan_stream(frame_marker, streams[index], 1);
      if (streams[index] == StreamStride) begin
        for (int stride_value = 2; stride_value <= 64; stride_value++)
          plan_stream(frame_marker + (stride_value - 1) * (coarse / 64), StreamStride,
                      stride_value);
      end
    end
    plan_stream(first_marker + streams.size() * length, StreamOff, 1);
    conflict_frame = streams.size() - 1;
    run_frames(streams.size() + 1);
    stop_frames();
    drain_block();
    final_checks(1'b0);
    // A drop is a lost event. Increments a saturated counter cannot hold are clips, which
    // are counted in LOSS too but are not losses.
    foreach (streams[index]) begin
      longint dropped = sb.coarse_drops.exists(index) ? sb.coarse_drops[index] : 0;
      longint clipped = sb.coarse_clips.exists(index) ? sb.coarse_clips[index] : 0;
      string note = "";
      if (streams[index] == StreamBankConflict) note = " (specified limit, every drop counted)";
      $display("FIGURE throughput stream %s coarse_events %0d dropped %0d clipped %0d%s",
               stream_name(streams[index]),
               sb.coarse_accepted.exists(index) ? sb.coarse_accepted[index] : 0, dropped, clipped,
               note);
      if (streams[index] != StreamBankConflict && dropped != 0)
        fail($sformatf("stream %s dropped %0d events (target 0)", stream_name(streams[index]),
                       dropped));
      if (streams[index] == StreamRetro && clipped == 0)
        fail("retroreflector stream: its bin did not saturate");
    end
    // The estimation of the frame before the one-bank frame runs during its coarse phase
    begin
      longint missed = sb.deadline_records.exists(conflict_frame - 1) ?
                       sb.deadline_records[conflict_frame - 1] : 0;
      $display("FIGURE deadline records of frame %0d (estimated under the one-bank stream) %0d",
               conflict_frame - 1, missed);
      if (missed != 0) fail("estimation missed its deadline under the one-bank stream");
    end
  endtask

  task automatic plan_stream(int unsigned marker_number, stream_e stream, int unsigned stride_value);
    plan_marker.push_back(marker_number);
    plan_streams.push_back(stream);
    plan_strides.push_back(stride_value);
  endtask

  task automatic wait_shots(int unsigned count);
    repeat (count) begin
      @(posedge clk);
      while (shot_cycle != 0) @(posedge clk);
    end
  endtask

  task automatic test_turnaround();
    bit [31:0] turnaround;
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 8);
    scene_targets(2.0, 0.5);
    start_frames();
    run_frames(1);
    reg_read("TURNAROUND", turnaround);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    $display("FIGURE turnaround %0d cycles for %0d pixels (target 16384)", turnaround, Cfg.Pixels);
    if (turnaround > 16384 || turnaround == 0)
      fail($sformatf("TURNAROUND %0d outside 1 to 16384", turnaround));
  endtask

  // A fine window spans two coarse bins in every build
  function automatic int fine_window_ticks();
    return 2 * ((1 << TimeBits) / int'(Cfg.CoarseBins));
  endfunction

  function automatic int fine_bin_ticks();
    return fine_window_ticks() / int'(Cfg.FineBins);
  endfunction

  // Base of the fine window that the peak search centres on the coarse bin of a time
  function automatic int window_base_of(int unsigned time_tick);
    int bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int raw = int'(time_tick) / bin_ticks * bin_ticks + bin_ticks / 2 - fine_window_ticks() / 2;
    int top = (1 << TimeBits) - fine_window_ticks();
    return (raw < 0) ? 0 : (raw > top) ? top : raw;
  endfunction

  // First and last coarse bin, two targets in one coarse bin, saturated retroreflector
  task automatic test_corners();
    localparam int unsigned RetroPixel = 6;
    // The edge targets sit in the first and the last coarse bin of the range. The pairs are
    // spaced in fine bins from the start of their coarse bin, so they keep their meaning
    // against FINE_SPAN when a fine bin is wider than a tick.
    real first_tick = 20.0;
    real last_tick = real'((1 << TimeBits) - 12);
    real bin_width = real'(fine_bin_ticks());
    int bin_ticks = (1 << TimeBits) / int'(Cfg.CoarseBins);
    int close_start = 5000 / bin_ticks * bin_ticks;
    int merged_start = 7000 / bin_ticks * bin_ticks;
    bit [31:0] loss;
    // The retroreflector fills every free lane slot, so it meets the scene's events in its
    // bank and losses are allowed here; every one must be counted
    sb.allow_drops = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    spad.stream = StreamPhysics;
    spad.clear_targets();
    foreach (spad.ambient_per_tick[pixel]) spad.ambient_per_tick[pixel] = 0.3 / 16384.0;
    // A one-tick pulse in the middle of a tick puts every photon of a target into one fine
    // bin, so the pairs give exactly the spacing named. A wider pulse lets a stray count in
    // its tail become a peak of its own, and the case meant here is then not reached.
    spad.pulse_taps = '{1.0};
    spad.add_target(0, first_tick, 0.7);
    spad.add_target(1, last_tick, 0.7);
    spad.add_target(2, real'(close_start) + 8.5 * bin_width, 0.6);
    spad.add_target(2, real'(close_start) + 20.5 * bin_width, 0.5);
    spad.add_target(3, real'(merged_start) + 24.5 * bin_width, 0.6);
    spad.add_target(3, real'(merged_start) + 27.5 * bin_width, 0.5);
    spad.dead_ticks = 4;
    spad.fixed_pixel = RetroPixel;
    spad.fixed_time = 9000;
    spad.retro_fill = 1'b1;
    start_frames();
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b0);
    check_record_count();
    check_corner_records(RetroPixel, first_tick, last_tick);
    read_loss(RetroPixel, loss);
    $display("FIGURE retroreflector pixel LOSS %0d (all clipped increments)", loss);
    $display("FIGURE retroreflector pixel %0d-bit counters: clipped coarse %0d fine %0d dropped %0d",
             Cfg.CounterBits, sb.half_clips[0][RetroPixel], sb.half_clips[1][RetroPixel],
             sb.drops[RetroPixel]);
    if (loss == 0) fail("retroreflector bin did not saturate");
    if (sb.half_clips[0][RetroPixel] == 0 || sb.half_clips[1][RetroPixel] == 0)
      fail("retroreflector bin did not clip in both halves");
  endtask

  function automatic int unsigned mm_of(real tick);
    return int'(tick * 18.73702863);
  endfunction

  task automatic check_corner_records(int unsigned retro_pixel, real first_tick, real last_tick);
    rec_body_t record;
    int found = 0;
    for (int beat = 0; beat < sb.ring_records; beat++) begin
      bit [AxiAddrBits-1:0] addr = 32'h8000_0000 + AxiAddrBits'(beat * 16);
      record_t full = axi.memory[addr];
      record = full.body;
      if (record.frame != 1) continue;
      found++;
      case (record.pixel)
        0, 1: begin
          int unsigned expected = mm_of(record.pixel == 0 ? first_tick : last_tick);
          // The record itself is judged exactly against the reference model. Here we only
          // check that the physics put a return within 8 ticks of the target, because shot
          // noise and pile-up move the centroid and may flag the return merged.
          if (!record.ret[0].valid ||
              (record.ret[0].range_mm > expected + 150) || (record.ret[0].range_mm + 150 < expected))
            fail($sformatf("pixel %0d edge bin return valid %0d merged %0d range %0d mm, expected about %0d mm",
                           record.pixel, record.ret[0].valid, record.ret[0].merged,
                           record.ret[0].range_mm, expected));
        end
        2: if (!record.ret[0].valid || !record.ret[1].valid || record.ret[0].merged)
             fail($sformatf("pixel 2 targets 12 ticks apart: valid %0d/%0d merged %0d",
                            record.ret[0].valid, record.ret[1].valid, record.ret[0].merged));
        3: if (!record.ret[0].valid || !record.ret[0].merged || record.ret[1].valid)
             fail($sformatf("pixel 3 targets 3 ticks apart: valid %0d/%0d merged %0d",
                            record.ret[0].valid, record.ret[1].valid, record.ret[0].merged));
        default: ;
      endcase
      if (record.pixel == retro_pixel && !record.status.saturated)
        fail("retroreflector pixel record is not flagged saturated");
    end
    if (found != Cfg.Pixels) fail($sformatf("frame 1 has %0d records in the ring", found));
  endtask

  // Full-block frames dumped for the double-precision model
  task automatic test_model();
    int unsigned frames_to_run = 2;
    string path = "top_model_cases.txt";
    void'($value$plusargs("CASES=%s", path));
    void'($value$plusargs("FRAMES=%d", frames_to_run));
    sb.case_file = $fopen(path, "w");
    reset_block();
    wait_cleared();
    setup_block(64, 16, 32);
    write_calibration();
    $fdisplay(sb.case_file, "P %0d %0d %0d %0d %0d%s %0d", Cfg.CounterBits, Cfg.FineBins,
              sb.shadow.fine_k, sb.shadow.fine_scale, sb.shadow.fine_span, walk_text(),
              fine_bin_ticks());
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = real'($urandom_range(20, 200)) / 100.0 / 16384.0;
      spad.add_target(pixel, 300.0 + real'($urandom_range(15600)), 0.3 + urand_real());
    end
    sb.expect_no_cause = 1'b1;
    start_frames();
    run_frames(frames_to_run);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    $fclose(sb.case_file);
    sb.case_file = 0;
  endtask

  // Non-zero walk and offsets so the correction path is exercised
  task automatic write_calibration();
    for (int entry = 0; entry < WalkEntries; entry++)
      reg_write("WALK", 16'($signed(entry * 3 - 64)), entry);
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++)
      reg_write("OFFSET", 16'($signed(($urandom_range(512)) - 256)), pixel);
  endtask

  function automatic string walk_text();
    string text = "";
    for (int entry = 0; entry < WalkEntries; entry++) begin
      logic signed [15:0] value = sb.shadow.walk[entry];
      text = {text, $sformatf(" %0d", value)};
    end
    return text;
  endfunction

  // Reset in mid-traffic in each phase; an APB read and events in the first cycle after it
  task automatic reset_in(phase_e phase, bit lose_marker);
    bit [31:0] data;
    bit slverr;
    stream_e saved_stream;
    while (sb.frames.phase != phase) cycles(16);
    wait_shots(2);
    if (lose_marker) begin
      markers.lose_next = 1;
      wait_shots(2);
    end
    cover_counts.reset_in_phase[phase]++;
    $display("reset in phase %0d of frame %0d at cycle %0d", phase, sb.frames.frame, cycle);
    drive_markers = 1'b0;
    // Events on both lanes every cycle across the reset and its release
    saved_stream = spad.stream;
    spad.stream = StreamUniform;
    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (4) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    // One read waits through the release; its transfer is only taken once the block is out of
    // reset, so it must return the reset value
    fork
      begin
        @(negedge clk);
        tb_if.rst_n = 1'b1;
      end
      apb.transfer(1'b0, reg_addr("COARSE_SHOTS", 0), 32'h0, 4'h0, data, slverr, 1'b1);
    join
    if (slverr || data != 400)
      fail($sformatf("read held through the reset release: COARSE_SHOTS 0x%08h, PSLVERR %0d", data,
                     slverr));
    if (phase != PhaseIdle) begin
      // A second reset; this time the read's setup phase is the first cycle after the
      // internal reset ends (third rising edge after rst_ni rises)
      longint unsigned release_edge;
      @(negedge clk);
      tb_if.rst_n = 1'b0;
      repeat (4) @(negedge clk);
      sb.reset_state();
      sb.clear_totals();
      tb_if.rst_n = 1'b1;
      release_edge = cycle;
      read_at(release_edge + 3, "SEQ_LIMIT", data);
      if (data != 64)
        fail($sformatf("read in the first cycle after reset: SEQ_LIMIT 0x%08h", data));
    end
    spad.stream = saved_stream;
    wait_cleared();
  endtask

  task automatic test_reset();
    reset_block();
    wait_cleared();
    scene_targets(2.0, 0.6);
    // Traffic before any frame, then a reset with events on both lanes at release
    spad.stream = StreamUniform;
    cycles(3000);
    reset_in(PhaseIdle, 1'b0);
    setup_block(64, 16, 24);
    scene_targets(2.0, 0.6);
    start_frames();
    run_frames(1);
    reset_in(PhaseCoarse, 1'b0);
    setup_block(64, 16, 24);
    start_frames();
    reset_in(PhaseGap, 1'b0);
    setup_block(64, 16, 24);
    start_frames();
    reset_in(PhaseFine, 1'b1);
    // The block must run normally after the last reset
    setup_block(64, 16, 24);
    sb.expect_no_cause = 1'b1;
    start_frames();
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
  endtask

  // Every documented register at its reset value, PSLVERR cases, the interrupt queue
  task automatic test_registers();
    bit [31:0] data;
    reset_block();
    cycles(3);
    reg_read("STATUS", data);
    if (data[1:0] != 2'b00) fail($sformatf("STATUS 0x%08h right after reset, CLEARED and IDLE expected low", data));
    check_reset_values();
    wait_cleared();
    reg_read("STATUS", data);
    if (data != (StatusIdle | StatusCleared)) fail($sformatf("STATUS 0x%08h after the power-up clear", data));
    check_slverr();
    check_limits();
    check_new_registers();
    check_irq_queue();
  endtask

  // Reset values of the map. The last-good words need the table, which
  // test_registers_header reads, so they are left out here.
  task automatic check_reset_values();
    bit [31:0] data;
    string errlog_words[$] = '{"ERRLOG_BANK", "ERRLOG_ROW", "ERRLOG_SYNDROME", "ERRLOG_PIXEL",
                               "ERRLOG_FRAME"};
    foreach (regs.reg_reset[name]) begin
      if (name == "STATUS" || name == "ERRLOG_KIND") continue;
      reg_read(name, data);
      if (data != regs.reg_reset[name])
        fail($sformatf("%s reads 0x%08h after reset, specified 0x%08h", name, data,
                       regs.reg_reset[name]));
    end
    // A read of ERRLOG_KIND takes a snapshot of the empty log
    reg_read("ERRLOG_KIND", data);
    if (data != regs.reg_reset["ERRLOG_KIND"]) fail($sformatf("ERRLOG_KIND reads 0x%08h after reset", data));
    foreach (errlog_words[index]) begin
      reg_read(errlog_words[index], data);
      if (data != 0)
        fail($sformatf("%s reads 0x%08h from the snapshot of an empty log", errlog_words[index], data));
    end
    foreach (regs.reg_entries[name]) begin
      if (!regs.reg_table_reset.exists(name) || name.substr(0, 1) == "LG") continue;
      for (int entry = 0; entry < regs.reg_entries[name]; entry += (entry < 4 ? 1 : 29)) begin
        reg_read(name, data, entry);
        if (data != regs.reg_table_reset[name])
          fail($sformatf("%s[%0d] reads 0x%08h after reset, specified 0x%08h", name, entry, data,
                         regs.reg_table_reset[name]));
      end
    end
    // No reset value is specified for the context table, but its reads must succeed
    for (int entry = 0; entry < Cfg.Pixels; entry += 31) begin
      reg_read("CONTEXT", data, entry);
      reg_read("CONTEXT_HIGH", data, entry);
    end
  endtask

  task automatic expect_slverr(string what, bit write, bit [ApbAddrBits-1:0] addr,
                               bit [31:0] value, bit [3:0] strb = 4'hF);
    bit [31:0] data;
    bit slverr;
    apb.transfer(write, addr, value, strb, data, slverr);
    slverr_cases++;
    if (!slverr) fail($sformatf("no PSLVERR on %s (0x%04h)", what, addr));
  endtask

  task automatic expect_unchanged(string name, bit [31:0] value, int index = 0);
    bit [31:0] data;
    reg_read(name, data, index);
    if (data != value) fail($sformatf("%s reads 0x%08h after a refused write, 0x%08h before", name, data, value));
  endtask

  // A write that must be taken, and the value it must read back as
  task automatic expect_taken(string name, bit [31:0] value, bit [31:0] readback, int index = 0);
    bit [31:0] data;
    bit slverr;
    apb.transfer(1'b1, reg_addr(name, index), value, 4'hF, data, slverr);
    accepted_cases++;
    if (slverr) fail($sformatf("PSLVERR on a write of 0x%08h to %s[%0d]", value, name, index));
    else sb.shadow_update(name, value, index);
    reg_read(name, data, index);
    if (data != readback)
      fail($sformatf("%s[%0d] reads 0x%08h after a write of 0x%08h, expected 0x%08h", name, index,
                     data, value, readback));
  endtask

  int unsigned slverr_cases;
  int unsigned accepted_cases;

  task automatic expect_accepted(string name, bit [31:0] value);
    bit [31:0] data;
    bit slverr;
    apb.transfer(1'b1, reg_addr(name, 0), value, 4'hF, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on %s = %0d, which is in range", name, value));
    else sb.shadow_update(name, value, 0);
    expect_unchanged(name, value);
  endtask

  // Each shot count on both sides of its limits (at least 1, the frame below 65,536 shots),
  // with the other two at their reset values
  task automatic check_shot_limits();
    string names[3] = '{"COARSE_SHOTS", "GAP_SHOTS", "FINE_SHOTS"};
    int unsigned reset_values[3] = '{400, 20, 1200};
    int unsigned others;
    for (int index = 0; index < 3; index++) begin
      others = reset_values[0] + reset_values[1] + reset_values[2] - reset_values[index];
      expect_slverr($sformatf("%s making the frame 65,536 shots", names[index]), 1'b1,
                    reg_addr(names[index], 0), 65536 - others);
      expect_unchanged(names[index], reset_values[index]);
      expect_accepted(names[index], 65535 - others);
      expect_slverr($sformatf("%s 0", names[index]), 1'b1, reg_addr(names[index], 0), 0);
      expect_unchanged(names[index], 65535 - others);
      expect_accepted(names[index], 1);
      expect_accepted(names[index], reset_values[index]);
    end
  endtask

  task automatic check_slverr();
    bit [ApbAddrBits-1:0] holes[$] = '{16'h034, 16'h054, 16'h0B0, 16'h158, 16'h1F4, 16'h208,
                                       16'h220, 16'h0FFC, 16'h2C00, 16'h3400, 16'h3800,
                                       16'hFFFC};
    foreach (holes[index]) begin
      expect_slverr("read of an unmapped address", 1'b0, holes[index], 0);
      expect_slverr("write to an unmapped address", 1'b1, holes[index], 32'h1);
    end
    expect_slverr("LOSS index at the pixel count", 1'b0, reg_addr("LOSS", Cfg.Pixels), 0);
    // In a 128-pixel build the next WINDOW index is already OFFSET[0], and the next LG entry
    // is MAX_AGE[0]
    if (Cfg.Pixels < PixelsMax) begin
      expect_slverr("WINDOW index at the pixel count", 1'b0, reg_addr("WINDOW", Cfg.Pixels), 0);
      expect_slverr("LG index at the pixel count", 1'b0, reg_addr("LG", Cfg.Pixels), 0);
      expect_slverr("LG word 3 index at the pixel count", 1'b0, reg_addr("LG_WORD3", Cfg.Pixels), 0);
    end
    expect_slverr("OFFSET index at the pixel count", 1'b1, reg_addr("OFFSET", Cfg.Pixels), 1);
    expect_slverr("WALK index 64", 1'b1, reg_addr("WALK", WalkEntries), 1);
    expect_slverr("MAX_AGE write at the pixel count", 1'b1, reg_addr("MAX_AGE", Cfg.Pixels), 1);
    expect_slverr("MAX_AGE read at the pixel count", 1'b0, reg_addr("MAX_AGE", Cfg.Pixels), 0);
    expect_unchanged("MAX_AGE", 16383, Cfg.Pixels - 1);
    expect_slverr("CONTEXT index at the pixel count", 1'b0, reg_addr("CONTEXT", Cfg.Pixels), 0);
    expect_slverr("CONTEXT word 1 index at the pixel count", 1'b0,
                  reg_addr("CONTEXT_HIGH", Cfg.Pixels), 0);
    expect_slverr("write to ID", 1'b1, reg_addr("ID", 0), 0);
    expect_unchanged("ID", 32'h424D_5443);
    expect_slverr("write to RING_WPTR", 1'b1, reg_addr("RING_WPTR", 0), 5);
    expect_slverr("write to ACCEPTED", 1'b1, reg_addr("ACCEPTED", 0), 5);
    expect_slverr("write to LOSS", 1'b1, reg_addr("LOSS", 0), 5);
    expect_slverr("write to RING_DROP_AGE", 1'b1, reg_addr("RING_DROP_AGE", 0), 5);
    expect_slverr("write to RING_ERR_CAUSE", 1'b1, reg_addr("RING_ERR_CAUSE", 0), 1);
    expect_slverr("write to WATCHDOGS", 1'b1, reg_addr("WATCHDOGS", 0), 5);
    expect_slverr("write to SWEEP_MARKED", 1'b1, reg_addr("SWEEP_MARKED", 0), 5);
    expect_slverr("write to SELFTEST_STATUS", 1'b1, reg_addr("SELFTEST_STATUS", 0), 32'h3F03);
    expect_unchanged("SELFTEST_STATUS", 0);
    expect_slverr("write to LG word 0", 1'b1, reg_addr("LG", 0), 5);
    expect_slverr("write to LG word 3", 1'b1, reg_addr("LG_WORD3", Cfg.Pixels - 1), 5);
    expect_slverr("write to CONTEXT", 1'b1, reg_addr("CONTEXT", 0), 5);
    expect_slverr("write to CONTEXT word 1", 1'b1, reg_addr("CONTEXT_HIGH", 0), 5);
    expect_slverr("write with PSTRB 4'h7", 1'b1, reg_addr("SEQ_LIMIT", 0), 77, 4'h7);
    expect_unchanged("SEQ_LIMIT", 64);
    expect_slverr("MAX_AGE with PSTRB 4'h3", 1'b1, reg_addr("MAX_AGE", 2), 77, 4'h3);
    expect_unchanged("MAX_AGE", 16383, 2);
    expect_slverr("COARSE_SHOTS 0", 1'b1, reg_addr("COARSE_SHOTS", 0), 0);
    expect_slverr("FINE_SHOTS making the frame 65,536 shots", 1'b1, reg_addr("FINE_SHOTS", 0), 65536 - 420);
    expect_unchanged("FINE_SHOTS", 1200);
    check_shot_limits();
    expect_slverr("WINDOW_TICKS 16385", 1'b1, reg_addr("WINDOW_TICKS", 0), 16385);
    expect_slverr("FINE_SPAN 0", 1'b1, reg_addr("FINE_SPAN", 0), 0);
    expect_slverr("FINE_SPAN 9", 1'b1, reg_addr("FINE_SPAN", 0), 9);
    expect_unchanged("FINE_SPAN", 4);
    expect_slverr("RING_SIZE 3", 1'b1, reg_addr("RING_SIZE", 0), 3);
    expect_slverr("RING_SIZE 21", 1'b1, reg_addr("RING_SIZE", 0), 21);
    expect_slverr("RING_BASE not aligned to the ring", 1'b1, reg_addr("RING_BASE", 0), 32'h0000_0080);
    reg_write("RING_CTRL", RingCtrlEnable);
    expect_slverr("RING_BASE while the ring runs", 1'b1, reg_addr("RING_BASE", 0), 32'h0001_0000);
    expect_slverr("RING_SIZE while the ring runs", 1'b1, reg_addr("RING_SIZE", 0), 8);
    expect_unchanged("RING_SIZE", 4);
    reg_write("RING_CTRL", 0);
    // The self-test starts only while idle and disabled
    reg_write("CTRL", CtrlEnable);
    expect_slverr("SELFTEST_CTRL.GO while CTRL.ENABLE is set", 1'b1, reg_addr("SELFTEST_CTRL", 0), 1);
    expect_unchanged("SELFTEST_STATUS", 0);
    reg_write("CTRL", 0);
    // Idle-only registers during a frame
    reg_write("COARSE_SHOTS", 8);
    reg_write("GAP_SHOTS", 16);
    reg_write("FINE_SHOTS", 8);
    start_frames();
    wait_shots(3);
    expect_slverr("COARSE_SHOTS while a frame runs", 1'b1, reg_addr("COARSE_SHOTS", 0), 12);
    expect_slverr("OFFSET while a frame runs", 1'b1, reg_addr("OFFSET", 3), 12);
    expect_slverr("WALK while a frame runs", 1'b1, reg_addr("WALK", 3), 12);
    expect_slverr("PEAK_K while a frame runs", 1'b1, reg_addr("PEAK_K", 0), 12);
    expect_slverr("SELFTEST_CTRL.GO while a frame runs", 1'b1, reg_addr("SELFTEST_CTRL", 0), 1);
    expect_unchanged("COARSE_SHOTS", 8);
    expect_unchanged("OFFSET", 0, 3);
    expect_unchanged("SELFTEST_STATUS", 0);
    // MAX_AGE and the maintenance registers are not idle-only
    expect_taken("MAX_AGE", 100, 100, 3);
    expect_taken("MAINT_ADDR", 12, 12);
    expect_taken("MAINT_ADDR", 0, 0);
    stop_frames();
    drive_markers = 1'b1;
    wait_idle();
    drive_markers = 1'b0;
    reg_write("MAX_AGE", 16383, 3);
    $display("FIGURE registers PSLVERR cases checked %0d", slverr_cases);
  endtask

  // Both sides of every write limit: the value at the limit is taken, the one beyond it is
  // refused and leaves the register unchanged
  task automatic check_limits();
    string shots[3] = '{"COARSE_SHOTS", "GAP_SHOTS", "FINE_SHOTS"};
    int unsigned others[3] = '{20 + 1200, 400 + 1200, 400 + 20};
    int unsigned defaults[3] = '{400, 20, 1200};
    foreach (shots[index]) reg_write(shots[index], defaults[index]);
    foreach (shots[index]) begin
      expect_slverr({shots[index], " 0"}, 1'b1, reg_addr(shots[index], 0), 0);
      expect_unchanged(shots[index], defaults[index]);
      expect_taken(shots[index], 1, 1);
      expect_slverr($sformatf("%s making the frame 65,536 shots", shots[index]), 1'b1,
                    reg_addr(shots[index], 0), 65536 - others[index]);
      expect_unchanged(shots[index], 1);
      expect_taken(shots[index], 65535 - others[index], 65535 - others[index]);
      reg_write(shots[index], defaults[index]);
    end
    expect_slverr("WINDOW_TICKS 16385", 1'b1, reg_addr("WINDOW_TICKS", 0), 16385);
    expect_unchanged("WINDOW_TICKS", 16384);
    expect_taken("WINDOW_TICKS", 1, 1);
    expect_taken("WINDOW_TICKS", 16384, 16384);
    expect_slverr("FINE_SPAN 0", 1'b1, reg_addr("FINE_SPAN", 0), 0);
    expect_slverr("FINE_SPAN 9", 1'b1, reg_addr("FINE_SPAN", 0), 9);
    expect_unchanged("FINE_SPAN", 4);
    expect_taken("FINE_SPAN", 1, 1);
    expect_taken("FINE_SPAN", 8, 8);
    reg_write("FINE_SPAN", 4);
    expect_slverr("RING_SIZE 3", 1'b1, reg_addr("RING_SIZE", 0), 3);
    expect_slverr("RING_SIZE 21", 1'b1, reg_addr("RING_SIZE", 0), 21);
    expect_unchanged("RING_SIZE", 4);
    expect_taken("RING_SIZE", 20, 20);
    expect_taken("RING_SIZE", 4, 4);
    $display("FIGURE registers limits: %0d writes at a limit taken", accepted_cases);
  endtask

  // MAX_AGE, the table injection, the error log snapshot and the self-test status
  task automatic check_new_registers();
    bit [31:0] data;
    expect_taken("MAX_AGE", 32'h1234, 32'h1234, 5);
    expect_taken("MAX_AGE", 32'hFFFF_CABC, 32'h0000_0ABC, Cfg.Pixels - 1);
    expect_taken("MAX_AGE", 0, 0, 0);
    expect_unchanged("MAX_AGE", 16383, 1);
    reg_write("MAX_AGE", 16383, 5);
    reg_write("MAX_AGE", 16383, Cfg.Pixels - 1);
    reg_write("MAX_AGE", 16383, 0);
    expect_taken("LG_INJECT_FLIP", 32'hDEAD_BEEF, 32'hDEAD_BEEF);
    expect_taken("LG_INJECT_FLIP_HIGH", 32'h0123_4567, 32'h0123_4567);
    expect_taken("LG_INJECT_FOLD", 32'hFFFF_FFFF, 32'h7F);
    expect_taken("LG_INJECT_CTRL", 32'hFFFF_7F20, 32'h7F20);
    reg_write("LG_INJECT_CTRL", 0);
    reg_write("LG_INJECT_FLIP", 0);
    reg_write("LG_INJECT_FLIP_HIGH", 0);
    reg_write("LG_INJECT_FOLD", 0);
    // A write of GO 0 starts nothing, SELFTEST_CTRL reads 0
    expect_taken("SELFTEST_CTRL", 0, 0);
    expect_unchanged("SELFTEST_STATUS", 0);
    // Snapshot of the error log: valid after a read of ERRLOG_KIND, gone after a write to it
    reg_read("ERRLOG_KIND", data);
    reg_read("ERRLOG_ROW", data);
    if (data != 0) fail($sformatf("ERRLOG_ROW 0x%08h after a read of ERRLOG_KIND", data));
    reg_write("ERRLOG_KIND", 0);
    reg_read("ERRLOG_ROW", data);
    if (data != regs.reg_reset["ERRLOG_ROW"])
      fail($sformatf("ERRLOG_ROW 0x%08h after a write to ERRLOG_KIND, NO-SNAPSHOT expected", data));
    reg_read("ERRLOG_FRAME", data);
    if (data != regs.reg_reset["ERRLOG_FRAME"])
      fail($sformatf("ERRLOG_FRAME 0x%08h after a write to ERRLOG_KIND, NO-SNAPSHOT expected", data));
  endtask

  // The host self-test from start to finish, what it refuses while it runs and what it
  // leaves behind (Registers and interrupts, Self-test)
  localparam int unsigned SelftestPolls = 2000;
  // The largest specified wait of a word-0 read of the last-good table is 300 cycles
  localparam int unsigned LgReadWaitMax = 300;
  localparam bit [31:0] SelftestBusy = 32'h1;
  localparam bit [31:0] SelftestPassed = 32'h0000_3F02;

  task automatic run_selftest(output bit [31:0] status, output longint unsigned duration);
    bit [31:0] data;
    longint unsigned started;
    longint unsigned finished;
    fork
      begin
        @(posedge u_dut.u_regs.u_selftest.busy_o);
        started = cycle;
        @(negedge u_dut.u_regs.u_selftest.busy_o);
        finished = cycle;
      end
    join_none
    reg_write("SELFTEST_CTRL", 1);
    reg_read("SELFTEST_STATUS", data);
    if (data != SelftestBusy)
      fail($sformatf("SELFTEST_STATUS 0x%08h right after GO, BUSY alone expected", data));
    reg_read("STATUS", data);
    if (data[0] || !data[5])
      fail($sformatf("STATUS 0x%08h while the self-test runs, IDLE low and SELFTEST_BUSY high expected", data));
    expect_slverr("CTRL.ENABLE while the self-test runs", 1'b1, reg_addr("CTRL", 0), CtrlEnable);
    expect_unchanged("CTRL", 0);
    expect_slverr("COARSE_SHOTS while the self-test runs", 1'b1, reg_addr("COARSE_SHOTS", 0), 12);
    expect_slverr("MAINT_ADDR while the self-test runs", 1'b1, reg_addr("MAINT_ADDR", 0), 1);
    expect_slverr("MAINT_CTRL while the self-test runs", 1'b1, reg_addr("MAINT_CTRL", 0), 1);
    expect_slverr("SELFTEST_CTRL.GO while the self-test runs", 1'b1, reg_addr("SELFTEST_CTRL", 0), 1);
    reg_read("SELFTEST_STATUS", data);
    if (!data[0]) fail("the self-test ended before the refusals were checked");
    for (int poll = 0; poll < SelftestPolls && !data[1]; poll++) reg_read("SELFTEST_STATUS", data);
    status = data;
    duration = (finished > started) ? finished - started : 0;
    if (!data[1]) fail($sformatf("self-test not done after %0d polls (SELFTEST_STATUS 0x%08h)", SelftestPolls, data));
  endtask

  // A histogram word of bank 0 read back through the maintenance registers
  task automatic maint_read_row(int unsigned row);
    bit [31:0] data;
    reg_write("MAINT_ADDR", row);
    reg_write("MAINT_CTRL", 1);
    for (int poll = 0; poll < 100; poll++) begin
      reg_read("MAINT_STATUS", data);
      if (data[1]) break;
    end
    if (data[14:0] != 15'h0002)
      fail($sformatf("bank 0 row %0d after the self-test: MAINT_STATUS 0x%08h, DONE without flags expected", row, data));
    foreach (maint_words[index]) begin
      reg_read(maint_words[index], data);
      if (data != 0) fail($sformatf("bank 0 row %0d after the self-test: %s 0x%08h", row, maint_words[index], data));
    end
  endtask

  string maint_words[3] = '{"MAINT_DATA0", "MAINT_DATA1", "MAINT_DATA2"};

  task automatic test_selftest();
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] events;
    bit [31:0] baseline[string];
    longint unsigned duration;
    string counters[$] = '{"ECC_CORRECTED", "ECC_UNCORRECTABLE", "TABLE_CORRECTED",
                           "TABLE_UNCORRECTABLE", "TABLE_UPDATES"};

    apb.timeout_cycles = LgReadWaitMax + 16;
    reset_block();
    wait_cleared();
    clear_status(32'hFFFF);
    drain_vectors();
    foreach (counters[index]) reg_read(counters[index], baseline[counters[index]]);

    for (int run = 0; run < 2; run++) begin
      run_selftest(status, duration);
      $display("FIGURE self-test run %0d: SELFTEST_STATUS 0x%08h, busy for %0d cycles", run, status,
               duration);
      if (status != SelftestPassed)
        fail($sformatf("self-test run %0d: SELFTEST_STATUS 0x%08h, expected 0x%08h", run, status,
                       SelftestPassed));
      reg_read("STATUS", data);
      if (data[0] != 1'b1 || data[5] != 1'b0)
        fail($sformatf("STATUS 0x%08h after the self-test, IDLE high and SELFTEST_BUSY low expected", data));
      reg_read("EVENT_STATUS", events);
      $display("FIGURE self-test run %0d: EVENT_STATUS 0x%04h", run, events);
      if (!events[RefSrcSelfTest]) fail("SELF_TEST event missing after the self-test");
      if (!events[RefSrcTableError]) fail("TABLE_ERROR event missing after the corrupt table entry");
      expect_vectors('{RefSrcSelfTest, RefSrcTableError});
      clear_status(32'hFFFF);
      drain_vectors();
    end

    // Faults found through the maintenance port change no ECC counter and log nothing, the
    // corrupt table entry is counted once per run
    foreach (counters[index]) begin
      int unsigned added;
      // One corrupt entry read and two table writes per run
      int unsigned expected = (counters[index] == "TABLE_UNCORRECTABLE") ? 2 :
                              (counters[index] == "TABLE_UPDATES") ? 4 : 0;
      reg_read(counters[index], data);
      added = data - baseline[counters[index]];
      $display("FIGURE self-test twice: %s grew by %0d", counters[index], added);
      if (added != expected)
        fail($sformatf("%s grew by %0d over two self-tests, expected %0d", counters[index], added,
                       expected));
    end
    reg_read("ERRLOG_KIND", data);
    if (data != 0) fail($sformatf("ERRLOG_KIND 0x%08h after the self-test, empty expected", data));

    // What it leaves: zero histogram words and empty table entries
    for (int row = 0; row < 3; row++) maint_read_row(row);
    for (int pixel = 0; pixel < 2; pixel++) begin
      reg_read("LG", data, pixel);
      if (data != regs.reg_table_reset["LG"])
        fail($sformatf("LG[%0d] reads 0x%08h after the self-test, EMPTY expected", pixel, data));
    end

    // The block runs frames afterwards
    sb.expect_no_cause = 1'b1;
    setup_block(64, 16, 24);
    scene_targets(0.5, 0.6);
    start_frames();
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
  endtask

  // A bad-parity event on lane 0 at a chosen rising edge
  task automatic parity_event_at(longint unsigned edge_cycle);
    bad_event_cycle = edge_cycle;
    do @(negedge clk); while (cycle < edge_cycle);
  endtask

  task automatic clear_status(bit [31:0] bits);
    reg_write("EVENT_STATUS", bits);
  endtask

  task automatic check_irq_queue();
    bit [31:0] data;
    bit [31:0] status;
    longint unsigned irq_rise;
    longint unsigned irq_fall;
    longint unsigned setup_cycle;
    int unsigned event_latency;
    int unsigned pop_latency;
    spad.stream = StreamOff;
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcLaneParity);
    clear_status(32'hFFFF);
    drain_vectors();

    // Latency from a bad-parity event to irq_o, and from the IRQ_VECTOR setup phase to its fall
    parity_event_at(cycle + 4);
    wait_irq_edge(1'b1, irq_rise);
    event_latency = int'(irq_rise - bad_event_cycle);
    apb.transfer(1'b0, reg_addr("IRQ_VECTOR", 0), 0, 0, data, status[0]);
    setup_cycle = apb.last_setup_cycle;
    if (data != bmb_ref_pkg::ref_irq_vector(RefSrcLaneParity))
      fail($sformatf("IRQ_VECTOR 0x%08h, expected 0x%08h", data,
                     bmb_ref_pkg::ref_irq_vector(RefSrcLaneParity)));
    wait_irq_edge(1'b0, irq_fall);
    pop_latency = int'(irq_fall - setup_cycle);
    $display("FIGURE irq latency event-to-irq %0d cycles, setup-to-irq-fall %0d cycles", event_latency, pop_latency);

    // A storm costs one entry
    repeat (5) parity_event_at(cycle + 3);
    cycles(10);
    reg_read("IRQ_STATUS", status);
    if (status[4:0] != 0) fail($sformatf("storm on a set status bit queued %0d vectors", status[4:0]));

    // Fill the queue one event and one W1C clear at a time, then one more is lost
    for (int entry = 0; entry < IrqQueueDepth + 1; entry++) begin
      clear_status(32'h1 << RefSrcLaneParity);
      parity_event_at(cycle + 3);
      cycles(event_latency + 2);
    end
    reg_read("IRQ_STATUS", status);
    if (status[4:0] != IrqQueueDepth || !status[8])
      fail($sformatf("full queue: IRQ_STATUS 0x%08h, expected COUNT 16 and LOST", status));
    reg_write("IRQ_STATUS", IrqLost);
    reg_read("IRQ_STATUS", status);
    if (status[8]) fail("IRQ_STATUS.LOST not cleared by W1C");

    // Push and pop in one cycle on a full queue: the pop frees the slot, nothing is lost
    clear_status(32'h1 << RefSrcLaneParity);
    for (int shift = -3; shift <= 0; shift++) begin
      longint unsigned setup_at = cycle + 20;
      longint unsigned pop_cycle = setup_at + pop_latency;
      // The shift is widened signed first: in this unsigned sum a plain int would be zero-extended
      bad_event_cycle = pop_cycle - event_latency + longint'(shift);
      pop_at(setup_at, data);
      cycles(event_latency + 4);
      reg_read("IRQ_STATUS", status);
      if (shift == 0 && (status[4:0] != IrqQueueDepth || status[8]))
        fail($sformatf("push and pop in one cycle on a full queue: IRQ_STATUS 0x%08h", status));
      // Whatever the order, the vector is either queued or counted as lost
      if (status[4:0] != IrqQueueDepth && !(status[4:0] == IrqQueueDepth - 1 && status[8]))
        fail($sformatf("push %0d cycles from a pop on a full queue: vector neither queued nor LOST (IRQ_STATUS 0x%08h)",
                       shift, status));
      $display("FIGURE irq push %0d cycles from the pop on a full queue: IRQ_STATUS 0x%08h", shift,
               status);
      if (status[8]) reg_write("IRQ_STATUS", IrqLost);
      clear_status(32'h1 << RefSrcLaneParity);
      // Refill to 16
      reg_read("IRQ_STATUS", status);
      while (status[4:0] < IrqQueueDepth) begin
        parity_event_at(cycle + 3);
        cycles(event_latency + 2);
        clear_status(32'h1 << RefSrcLaneParity);
        reg_read("IRQ_STATUS", status);
      end
    end
    drain_vectors();
    reg_write("EVENT_ENABLE", 32'hFFFF);
  endtask

  task automatic drain_vectors();
    bit [31:0] data;
    for (int tries = 0; tries < 40; tries++) begin
      reg_read("IRQ_VECTOR", data);
      if (!data[31]) return;
    end
    fail("interrupt queue did not drain");
  endtask

  // irq_o is sampled at the falling edge, after the rising edge numbered cycle
  task automatic wait_irq_edge(bit level, output longint unsigned at);
    at = 0;
    for (int tries = 0; tries < 200; tries++) begin
      @(negedge clk);
      if (tb_if.irq == level) begin
        at = cycle;
        return;
      end
    end
    fail($sformatf("irq_o never went %0d", level));
  endtask

  // APB transfers whose setup phase is sampled at a chosen rising edge. The transfer drives
  // PSEL at its first falling edge, so we stop at the falling edge two rising edges before.
  task automatic sync_before(longint unsigned setup_at);
    @(negedge clk);
    if (cycle + 2 > setup_at) fail("APB transfer scheduled too late");
    while (cycle + 2 < setup_at) @(negedge clk);
  endtask

  task automatic pop_at(longint unsigned setup_at, output bit [31:0] data);
    read_at(setup_at, "IRQ_VECTOR", data);
  endtask

  task automatic read_at(longint unsigned setup_at, string name, output bit [31:0] data);
    bit slverr;
    sync_before(setup_at);
    apb.transfer(1'b0, reg_addr(name, 0), 0, 0, data, slverr, 1'b1);
  endtask

  task automatic write_at(longint unsigned setup_at, string name, bit [31:0] value);
    bit [31:0] data;
    bit slverr;
    sync_before(setup_at);
    apb.transfer(1'b1, reg_addr(name, 0), value, 4'hF, data, slverr, 1'b1);
  endtask

  // Tests by name, one entry a line; the build gives each entry a process of its own
  task automatic run_test(string name);
    case (name)
      "smoke": test_smoke();
      "throughput": test_throughput();
      "turnaround": test_turnaround();
      "corners": test_corners();
      "model": test_model();
      "registers": test_registers();
      "registers_header": test_registers_header();
      "selftest": test_selftest();
      "reset": test_reset();
      "ring": test_ring();
      "abort": test_abort();
      "watchdog": test_watchdog();
      "sweep": test_sweep();
      "abort_close": test_abort_close();
      "ecc": test_ecc();
      "two_bin": test_two_bin();
      "irq_clear": test_irq_clear();
      "marker_timeout": test_marker_timeout();
      "clip_fine": test_clip_fine();
      "reset_fine_lost_marker": test_reset_fine_lost_marker();
      "inject_single": test_inject_single();
      "inject_double": test_inject_double();
      "inject_address_0": test_inject_address(0);
      "inject_address_1": test_inject_address(1);
      "inject_address_2": test_inject_address(2);
      "inject_address_3": test_inject_address(3);
      "inject_address_4": test_inject_address(4);
      "inject_address_5": test_inject_address(5);
      "inject_address_6": test_inject_address(6);
      "inject_address_7": test_inject_address(7);
      "ecc_mid_search": test_ecc_mid_search();
      "resets": test_resets();
      "abort_phases": test_abort_phases();
      "disable_phases": test_disable_phases();
      "single_bank": test_single_bank();
      "ring_errors": test_ring_errors();
      "watchdogs": test_watchdogs();
      "table_inject": test_table_inject();
      "sweep_stale": test_sweep_stale();
      "age_long": test_age_long();
      "snapshot": test_snapshot();
      "selftest_table": test_selftest_table();
      "reset_first": test_reset_first();
      "ring_wrap": test_ring_wrap();
      "maint_host": test_maint_host();
      "peak_give_up": test_peak_give_up();
      "stale_aborted": test_stale_aborted();
      "abort_queue_full": test_abort_queue_full();
      "lost_markers": test_lost_markers();
      "marker_wrap": test_marker_wrap();
      "regrid": test_regrid();
      "host_inject": test_host_inject();
      "host_inject_arm": test_host_inject_arm();
      "host_inject_meet": test_host_inject_meet();
      "host_lg_inject": test_host_lg_inject();
      "selftest_timeout": test_selftest_timeout();
      "selftest_sweep": test_selftest_sweep();
      "table_check_count": test_table_check_count();
      "step": test_step();
      "maint_stream": test_maint_stream();
      "maint_timeout": test_maint_timeout();
      "awready_stall": test_awready_stall();
      "axi_wfirst": test_axi_wfirst();
      "maint_write_busy": test_maint_write_busy();
      "turnaround_late": test_turnaround_late();
      "awready_late": test_awready_late();
      "ring_rearm_disable": test_ring_rearm_disable();
      "sweep_queued": test_sweep_queued();
      "maint_throughput": test_maint_throughput();
      "ecc_pair": test_ecc_pair();
      "loss_cut": test_loss_cut();
      "marker_reset_edge": test_marker_reset_edge();
      "maint_row_high": test_maint_row_high();
      "peak_watchdog_one": test_peak_watchdog_one();
      "peak_give_up_ahead": test_peak_give_up_ahead();
      "marker_timeout_lower": test_marker_timeout_lower();
      "reset_edge_markers": test_reset_edge_markers();
      "fine_give_up": test_fine_give_up();
      "seq_empty_gap": test_seq_empty_gap();
      "marker_skip_last_coarse": test_marker_skip_last_coarse();
      "abort_after_give_up": test_abort_after_give_up();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

// Aborted frames whose record job meets the tail of an estimation with give-ups

  localparam int unsigned MeetGap = 15;
  localparam int unsigned MeetFine = 8;
  localparam int unsigned MeetPause = 12000;
  localparam real MeetAmbientLight = 1.0;
  int unsigned meet_coarse = 16;
  real meet_ambient_busy = 12.0;
  stream_e meet_stream = StreamBankConflict;

  // Per point: the estimated frame, the half 1 words seen at its end marker, whether its
  // last record left before the trigger gave up waiting, and its scan words still to come
  // at that record
  int meet_frames[$];
  longint unsigned meet_start_words[$];
  bit meet_ended[$];
  int meet_left_at_record[$];

  // Scan words of half 1 on the unit channel, and for each aborted frame the cycle of its
  // first record with cause sequence and the half 1 words seen by then
  longint unsigned meet_half1_words;
  longint unsigned meet_first_sequence[int];
  longint unsigned meet_words_at_sequence[int];

  task automatic watch_meet_channels();
    forever begin
      @(negedge clk);
      if (u_dut.u_tb_chan_mon.scan_valid && u_dut.u_tb_chan_mon.scan_ready &&
          u_dut.u_tb_chan_mon.scan.half) begin
        meet_half1_words++;
      end
      if (u_dut.u_tb_chan_mon.res_valid && u_dut.u_tb_chan_mon.res_ready &&
          u_dut.u_tb_chan_mon.res.status.cause == CauseSequence &&
          !meet_first_sequence.exists(int'(u_dut.u_tb_chan_mon.res.frame))) begin
        meet_first_sequence[int'(u_dut.u_tb_chan_mon.res.frame)] = cycle + 1;
        meet_words_at_sequence[int'(u_dut.u_tb_chan_mon.res.frame)] = meet_half1_words;
      end
    end
  endtask

  // A return in seven pixels of eight. While the estimation runs, the one-bank stream (or a
  // busy ambient or another stream) keeps the banks loaded, so its scan words arrive
  // slowly and with gaps.
  task automatic scene_meet(real ambient);
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = ambient / real'(1 << TimeBits);
      if (pixel % 8 != 7) spad.add_target(pixel, 300.0 + real'($urandom_range(15600)), 1.5);
    end
  endtask

  // Frame k is estimated with WATCHDOG at watchdog, and frame k + 1 is aborted delay cycles
  // after frame k's last record, by a marker timeout (by_jump clear) or by a backward jump
  // at the next marker. Markers then pause until the abort's clears are surely over.
  task automatic meet_point(int unsigned watchdog, bit by_jump, int unsigned delay);
    int unsigned frame = sb.frames.frame;
    int unsigned total = Cfg.Pixels * words_per_pixel(Cfg);
    longint unsigned start_cycle;
    longint unsigned start_words;
    longint unsigned last_record;
    longint unsigned left_at_record;
    longint unsigned abort_cycle;
    int unsigned aborts;
    bit [31:0] status;
    bit [31:0] events;
    string how;
    string trigger;
    bit ended;

    wait_frame_index(frame, meet_coarse + MeetGap);
    reg_write("WATCHDOG", watchdog);
    wait_frame_index(frame, meet_coarse + MeetGap + MeetFine - 1);
    if (meet_stream == StreamPhysics) scene_meet(meet_ambient_busy);
    wait_frame_index(frame + 1, 0);
    if (meet_stream != StreamPhysics) spad.stream = meet_stream;
    start_cycle = cycle;
    start_words = meet_half1_words;

    // The abort comes before the gap start of frame k + 1 in any case
    while (!(sb.next_pixel.exists(frame) && sb.next_pixel[frame] == int'(Cfg.Pixels)) &&
           sb.frames.index < meet_coarse - 2)
      @(negedge clk);
    ended = sb.next_pixel.exists(frame) && sb.next_pixel[frame] == int'(Cfg.Pixels);
    meet_frames.push_back(frame);
    meet_start_words.push_back(start_words);
    meet_ended.push_back(ended);
    last_record = cycle;
    if (by_jump) how = "jump";
    else how = "timeout";
    if (ended) trigger = "the last record";
    else trigger = "the trigger gave up waiting for the last record";
    left_at_record = total - (meet_half1_words - start_words);
    meet_left_at_record.push_back(left_at_record);
    $display("FIGURE abort_after_give_up WATCHDOG %0d, %s %0d cycles after %s (cycle %0d): frame %0d %0d cycles into its estimation, %0d records out, %0d given up, %0d of its scan words to come",
             watchdog, how, delay, trigger, last_record, frame, last_record - start_cycle,
             sb.frame_records.exists(frame) ? sb.frame_records[frame] : 0,
             sb.cause_records.exists(frame) ? sb.cause_records[frame][CauseWatchdog] : 0,
             left_at_record);
    cycles(delay);

    clear_status(32'h1 << RefSrcMarkerTimeout);
    aborts = sb.frames.aborts;
    if (by_jump) begin
      markers.jump_delta = 0;
      markers.jump_pending = 1'b1;
      while (sb.frames.aborts == aborts) @(posedge clk);
      drive_markers = 1'b0;
    end else begin
      // Turned on from 0, the timeout counts from the write, so a limit of 1 aborts at once.
      // The lanes and markers stop first, so no event or marker meets the abort.
      spad.stream = StreamOff;
      drive_markers = 1'b0;
      cycles(8);
      sb.frames.timeout_abort();
      reg_write("MARKER_TIMEOUT", 1);
      reg_write("MARKER_TIMEOUT", 0);
    end
    abort_cycle = cycle;
    reg_write("WATCHDOG", 1000000);
    scene_meet(MeetAmbientLight);
    reg_read("STATUS", status);
    if (status[3:2] != PhaseIdle)
      fail($sformatf("%s after the give-ups of frame %0d: STATUS 0x%08h, the frame still runs", how,
                     frame, status));
    if (!by_jump) begin
      reg_read("EVENT_STATUS", events);
      if (!events[RefSrcMarkerTimeout])
        fail($sformatf("timeout after the give-ups of frame %0d: EVENT_STATUS 0x%04h", frame,
                       events[15:0]));
    end
    cycles(MeetPause);
    reg_read("STATUS", status);
    $display("FIGURE abort_after_give_up frame %0d aborted %0d cycles after the trigger, STATUS 0x%08h at the end of the pause",
             frame + 1, abort_cycle - last_record, status);
    spad.stream = StreamPhysics;
    drive_markers = 1'b1;
    while (!sb.frames.running) @(negedge clk);
  endtask

  task automatic test_abort_after_give_up();
    int unsigned watchdogs[$] = '{8, 6, 10, 8};
    bit jumps[$] = '{0, 0, 0, 1};
    int unsigned delays[$] = '{0, 0, 100, 0};
    int unsigned hits = 0;
    longint given_up = 0;
    bit [31:0] expiries;
    int unsigned last_frame;
    int unsigned value;
    int unsigned total = Cfg.Pixels * words_per_pixel(Cfg);
    if ($value$plusargs("MEET_WATCHDOG=%d", value)) watchdogs = '{value};
    if ($value$plusargs("MEET_JUMP=%d", value)) jumps = '{value[0]};
    if ($value$plusargs("MEET_DELAY=%d", value)) delays = '{value};
    if ($value$plusargs("MEET_COARSE=%d", value)) meet_coarse = value;
    if ($value$plusargs("MEET_AMBIENT=%d", value)) meet_ambient_busy = real'(value);
    if ($value$plusargs("MEET_STREAM=%d", value)) meet_stream = stream_e'(value);
    spad.build_conflict_list();

    // The one-bank stream drops events, and drops inside an undelivered half cannot be told
    // from its counts, so the exact check is the host's view: accepted events equal
    // delivered counts plus LOSS
    sb.allow_drops = 1'b1;
    sb.allow_partial_scan = 1'b1;
    sb.check_deadline_records = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(meet_coarse, MeetGap, MeetFine);
    axi.aw_ready_pct = 100;
    axi.w_ready_pct = 100;
    axi.b_delay_max = 0;
    scene_meet(MeetAmbientLight);
    fork
      watch_meet_channels();
    join_none
    start_frames();
    foreach (watchdogs[point])
      meet_point(watchdogs[point], jumps[point % jumps.size()], delays[point % delays.size()]);

    // One clean frame afterwards, with a return in every fourth pixel so that its estimation
    // fits in the tail
    last_frame = sb.frames.frame;
    scene_targets(1.0, 0.6);
    wait_frame_index(last_frame, 2);
    stop_frames();
    while (!sb.frames.was_done(last_frame)) cycles(256);
    wait_idle(800);
    for (int tries = 0; tries < 200; tries++) begin
      cycles(256);
      if (axi.outstanding == 0 && axi.address_queue.size() == 0) break;
    end
    cycles(5000);
    final_checks(1'b0);
    check_pixel_totals();
    check_record_count();
    void'(sb.check_abort_records());

    // The meeting: scan words of the given-up pixels were still to come at the last record,
    // which the abort follows within a few hundred cycles. The aborted frame's records wait
    // until that scan has ended (Frame sequencer, Records of an aborted frame).
    foreach (meet_frames[point]) begin
      int frame = meet_frames[point];
      longint counts[8] = '{default: 0};
      longint left = -1;
      string met;
      if (sb.cause_records.exists(frame)) counts = sb.cause_records[frame];
      given_up += counts[CauseWatchdog];
      if (counts[CauseNone] + counts[CauseWatchdog] != Cfg.Pixels || counts[CauseWatchdog] == 0)
        fail($sformatf("frame %0d: %0d records with cause 0 and %0d with cause 4, expected %0d with at least one given up",
                       frame, counts[CauseNone], counts[CauseWatchdog], Cfg.Pixels));
      if (meet_words_at_sequence.exists(frame + 1))
        left = longint'(total) - longint'(meet_words_at_sequence[frame + 1] - meet_start_words[point]);
      met = "";
      if (meet_ended[point] && meet_left_at_record[point] > 0) begin
        hits++;
        met = $sformatf(", met with %0d words to come at the last record", meet_left_at_record[point]);
        if (left != 0)
          fail($sformatf("frame %0d: first sequence record with %0d scan words of frame %0d to come",
                         frame + 1, left, frame));
      end
      $display("FIGURE abort_after_give_up point %0d: frame %0d cause 4 %0d of %0d, first sequence record of frame %0d %0d cycles after frame %0d's end marker with %0d scan words of frame %0d to come%s",
               point, frame, counts[CauseWatchdog], counts[CauseNone] + counts[CauseWatchdog],
               frame + 1, meet_first_sequence.exists(frame + 1) ? meet_first_sequence[frame + 1] - sb.frames.start_cycle[frame + 1] : 0,
               frame, (left > 0) ? left : 0, frame, met);
    end
    begin
      longint counts[8] = '{default: 0};
      if (sb.cause_records.exists(last_frame)) counts = sb.cause_records[last_frame];
      if (counts[CauseNone] != Cfg.Pixels)
        fail($sformatf("clean frame %0d: %0d of %0d records with cause 0", last_frame,
                       counts[CauseNone], Cfg.Pixels));
    end
    if (sb.res_checked + sb.watchdog_records + sb.sequence_checked != sb.res_count)
      fail($sformatf("%0d of %0d records checked", sb.res_checked + sb.watchdog_records +
                     sb.sequence_checked, sb.res_count));
    reg_read("WATCHDOGS", expiries);
    $display("FIGURE abort_after_give_up: %0d of %0d aborts met a running scan of given-up words, %0d pixels given up, WATCHDOGS %0d, records %0d, against the model %0d",
             hits, watchdogs.size(), given_up, expiries, sb.res_count, sb.res_checked);
    if (longint'(expiries) < given_up)
      fail($sformatf("WATCHDOGS %0d for %0d pixels given up", expiries, given_up));
    if (hits == 0) fail("no abort came while the scan of given-up words still ran, the case is not reached");
  endtask

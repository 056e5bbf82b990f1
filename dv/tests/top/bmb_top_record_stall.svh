// Top-level tests of records held back by a stalled interconnect

  // No record dropped on the way to the ring, and every pixel of every listed frame there
  task automatic check_no_record_lost(int frames[$], string what);
    bit [31:0] full;
    bit [31:0] fifo;
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    $display("FIGURE %s: RING_DROP_FULL %0d RING_DROP_FIFO %0d, records %0d checked %0d in the ring %0d",
             what, full, fifo, sb.res_count, sb.res_checked, sb.ring_records);
    if (full != 0 || fifo != 0 || sb.ring_skipped != 0)
      fail($sformatf("%s: RING_DROP_FULL %0d RING_DROP_FIFO %0d, %0d records never reached the ring",
                     what, full, fifo, sb.ring_skipped));
    foreach (frames[index]) begin
      int missing = 0;
      for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++)
        if (!sb.ring_store.exists(frames[index] * PixelsMax + pixel)) missing++;
      if (missing != 0)
        fail($sformatf("%s: %0d pixels of frame %0d have no record in the ring", what, missing,
                       frames[index]));
    end
  endtask

  // AWREADY held low for 20,000 cycles while the fine estimator is a quarter through a frame.
  // The records wait in the result store and the estimator, none is dropped, and they reach
  // the ring after the stall, each equal to the model's record.
  task automatic test_awready_stall();
    localparam int unsigned StallCycles = 20000;
    int unsigned stall_frame;
    longint produced_before;
    longint produced_during;
    int unsigned ring_before;
    int unsigned bursts_before;
    int unsigned ring_after_stall;
    int unsigned frame_in_ring = 0;
    int frames[$];
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_every_pixel(1.0, 0.6);
    start_frames();
    run_frames(1);

    stall_frame = sb.frames.done_frames[$];
    while (!(sb.frame_records.exists(stall_frame) &&
             sb.frame_records[stall_frame] >= Cfg.Pixels / 4)) @(negedge clk);
    produced_before = sb.frame_records[stall_frame];
    ring_before = sb.ring_records;
    bursts_before = axi.ring_bursts;
    axi.aw_ready_pct = 0;
    $display("AWREADY low from cycle %0d, %0d records of frame %0d out", cycle, produced_before,
             stall_frame);
    cycles(StallCycles);
    produced_during = sb.frame_records[stall_frame] - produced_before;
    ring_after_stall = sb.ring_records;
    for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++)
      if (sb.ring_store.exists(int'(stall_frame) * PixelsMax + pixel)) frame_in_ring++;
    if (axi.ring_bursts != bursts_before)
      fail($sformatf("%0d bursts accepted while AWREADY was low", axi.ring_bursts - bursts_before));
    axi.aw_ready_pct = 70;

    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    foreach (sb.frames.done_frames[index]) frames.push_back(int'(sb.frames.done_frames[index]));
    check_no_record_lost(frames, "awready_stall");
    $display("FIGURE awready_stall frame %0d: %0d records out before the stall, %0d during its %0d cycles, ring %0d before, %0d at its end (%0d of the frame), %0d after",
             stall_frame, produced_before, produced_during, StallCycles, ring_before,
             ring_after_stall, frame_in_ring, sb.ring_records);
    if (sb.frame_records[stall_frame] != Cfg.Pixels)
      fail($sformatf("frame %0d: %0d records, expected %0d", stall_frame,
                     sb.frame_records[stall_frame], Cfg.Pixels));
    if (frame_in_ring >= Cfg.Pixels)
      fail("every record of the frame was in the ring before the stall ended, so the case is not reached");
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
  endtask

  // AWREADY held low from a quarter through frame N's estimation into the fine phase of
  // frame N + 2, past the run's processing deadline at the gap start of N + 2. Frame N keeps
  // the records that got into the result store before that deadline and drops the rest into
  // RING_DROP_FIFO, frame N + 1 is estimated with its deadline already due, so every pixel
  // gets a deadline record that waits and reaches the ring, and the frames after it are
  // complete and exact. Odd pixels have a MAX_AGE that the held records of frame N exceed by
  // the time AWREADY rises and that every other record meets.
  task automatic test_awready_late();
    localparam int unsigned AgedLimit = 60;
    localparam int unsigned Coarse = 64;
    localparam int unsigned Gap = 16;
    localparam int unsigned Fine = 24;
    localparam int unsigned ReleaseIndex = Coarse + Gap + 12;
    int unsigned stall_frame;
    int unsigned bursts_before;
    longint produced_before;
    int unsigned ring_before;
    longint ring_at_release;
    bit [31:0] full;
    bit [31:0] fifo;
    bit [31:0] aged;
    bit [31:0] misses;
    bit [31:0] events;
    int unsigned missing_even = 0;
    int unsigned missing_odd = 0;
    int first_missing_even = -1;
    int unsigned tail_holes = 0;
    longint missing_total = 0;
    int unsigned last_frame;
    table_env();
    reset_block();
    wait_cleared();
    for (int pixel = 1; pixel < int'(Cfg.Pixels); pixel += 2) max_age_write(pixel, AgedLimit);
    setup_block(Coarse, Gap, Fine);
    sb.check_deadline_records = 1'b1;
    scene_every_pixel(1.0, 0.6);
    start_frames();
    run_frames(1);

    // Stall from a quarter of frame N's records
    stall_frame = sb.frames.done_frames[$];
    while (!(sb.frame_records.exists(stall_frame) &&
             sb.frame_records[stall_frame] >= Cfg.Pixels / 4)) @(negedge clk);
    produced_before = sb.frame_records[stall_frame];
    ring_before = sb.ring_records;
    bursts_before = axi.ring_bursts;
    axi.aw_ready_pct = 0;
    $display("AWREADY low from cycle %0d, %0d records of frame %0d out, %0d in the ring", cycle,
             produced_before, stall_frame, ring_before);

    // The deadline of frame N at the gap start of N + 1 stops its scan, and the processing
    // deadline at the gap start of N + 2 starts N + 1 with its deadline due, which stops that
    // scan too. Both stopped readouts send what they discard to LOSS.
    wait_frame_index(stall_frame + 2, ReleaseIndex);
    if (axi.ring_bursts != bursts_before)
      fail($sformatf("%0d bursts accepted while AWREADY was low", axi.ring_bursts - bursts_before));
    ring_at_release = sb.ring_records;
    axi.aw_ready_pct = 70;
    $display("AWREADY high again at cycle %0d, frame %0d: %0d records of frame %0d and %0d of frame %0d out",
             cycle, sb.frames.frame, sb.frame_records.exists(stall_frame) ? sb.frame_records[stall_frame] : 0,
             stall_frame, sb.frame_records.exists(stall_frame + 1) ? sb.frame_records[stall_frame + 1] : 0,
             stall_frame + 1);

    run_frames(2);
    last_frame = sb.frames.frame;
    stop_frames();
    drain_block();
    final_checks(1'b1);

    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    table_counter(AddrRingDropAge, aged);
    reg_read("DEADLINE_MISSES", misses);
    reg_read("EVENT_STATUS", events);

    // One record per pixel of every finished frame out of the estimator, and each one either
    // in the ring or counted by a drop counter
    foreach (sb.frames.done_frames[index]) begin
      int frame = int'(sb.frames.done_frames[index]);
      longint produced = sb.frame_records.exists(frame) ? sb.frame_records[frame] : 0;
      int unsigned in_ring = 0;
      for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++)
        if (sb.ring_store.exists(frame * PixelsMax + pixel)) in_ring++;
      $display("FIGURE awready_late frame %0d: %0d records, %0d with cause 0, %0d with cause deadline, %0d in the ring",
               frame, produced,
               sb.cause_records.exists(frame) ? sb.cause_records[frame][CauseNone] : 0,
               sb.deadline_records.exists(frame) ? sb.deadline_records[frame] : 0, in_ring);
      if (produced != Cfg.Pixels)
        fail($sformatf("frame %0d: %0d records, expected %0d", frame, produced, Cfg.Pixels));
      missing_total += longint'(Cfg.Pixels) - in_ring;
      if (frame != int'(stall_frame) && in_ring != Cfg.Pixels)
        fail($sformatf("frame %0d: %0d of %0d records in the ring", frame, in_ring, Cfg.Pixels));
    end
    if (missing_total != longint'(full) + fifo + aged)
      fail($sformatf("%0d records missing from the ring, RING_DROP_FULL %0d + RING_DROP_FIFO %0d + RING_DROP_AGE %0d",
                     missing_total, full, fifo, aged));

    // Frame N: the records dropped at the record queue are the tail of the run, so among the
    // pixels without an age limit every one past the first missing is missing
    for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++) begin
      bit present = sb.ring_store.exists(int'(stall_frame) * PixelsMax + pixel);
      if (pixel % 2 == 1) begin
        if (!present) missing_odd++;
        continue;
      end
      if (!present) begin
        missing_even++;
        if (first_missing_even < 0) first_missing_even = pixel;
      end else if (first_missing_even >= 0) tail_holes++;
    end
    $display("FIGURE awready_late stall frame %0d: %0d records out before the stall, ring %0d before, %0d at the release, %0d after; missing even pixels %0d from pixel %0d, missing odd pixels %0d; RING_DROP_FULL %0d RING_DROP_FIFO %0d RING_DROP_AGE %0d DEADLINE_MISSES %0d EVENT_STATUS 0x%04h",
             stall_frame, produced_before, ring_before, ring_at_release, sb.ring_records,
             missing_even, first_missing_even, missing_odd, full, fifo, aged, misses, events[15:0]);
    if (tail_holes != 0)
      fail($sformatf("frame %0d: %0d even pixels in the ring after the first dropped one", stall_frame,
                     tail_holes));
    if (full != 0) fail($sformatf("RING_DROP_FULL %0d with the ring never full", full));
    if (fifo == 0) fail("RING_DROP_FIFO 0: the processing deadline dropped nothing, the case is not reached");
    if (aged == 0) fail("RING_DROP_AGE 0: no held record reached its age limit, the case is not reached");
    if (!events[RefSrcResultOverflow])
      fail($sformatf("EVENT_STATUS 0x%04h lacks RESULT_OVERFLOW after records were dropped at the queue",
                     events[15:0]));

    // Frame N + 1 was estimated with its deadline already due, and every later frame normally
    if (!sb.deadline_records.exists(stall_frame + 1) ||
        sb.deadline_records[stall_frame + 1] != Cfg.Pixels)
      fail($sformatf("frame %0d: %0d records with cause deadline, expected %0d", stall_frame + 1,
                     sb.deadline_records.exists(stall_frame + 1) ? sb.deadline_records[stall_frame + 1] : 0,
                     Cfg.Pixels));
    for (int frame = int'(stall_frame) + 2; frame <= int'(last_frame); frame++)
      if (sb.frames.was_done(frame) &&
          (!sb.cause_records.exists(frame) || sb.cause_records[frame][CauseNone] != Cfg.Pixels))
        fail($sformatf("frame %0d after the stall: not every record has cause 0", frame));
    if (sb.res_checked + sb.sequence_checked == 0)
      fail("no record was compared with the model");
    $display("FIGURE awready_late: %0d records compared with the model, %0d with cause deadline",
             sb.res_checked, sb.res_cause[CauseDeadline]);
    table_finish();
  endtask

  // Records of the held frame as they enter the result store
  int held_pixels[$];
  bit held_marks[$];
  bit [TsBits-1:0] held_stamps[$];
  longint unsigned held_cycles[$];

  task automatic watch_held_records(int frame);
    forever begin
      @(negedge clk);
      if (u_dut.res_valid && u_dut.res_ready && int'(u_dut.res.body.frame) == frame) begin
        held_pixels.push_back(int'(u_dut.res.body.pixel));
        held_marks.push_back(u_dut.res.stale);
        held_stamps.push_back(u_dut.res.body.timestamp);
        held_cycles.push_back(cycle + 1);
      end
    end
  endtask

  // Brings TIMESTAMP into [target - window, target] and holds it there with the longest
  // prescaler. Each write pair lets it run for three to six cycles at one tick a cycle,
  // because of the APB idle gaps, so the window is wider than that.
  task automatic park_timestamp(bit [TsBits-1:0] target, int unsigned window,
                                output bit [TsBits-1:0] parked);
    bit [31:0] data;
    for (int attempt = 0; attempt < 40; attempt++) begin
      bit [TsBits-1:0] distance;
      reg_write("TS_PRESCALE", 16'hFFFF);
      reg_read("TIMESTAMP", data);
      parked = data[TsBits-1:0];
      distance = target - parked;
      if (distance <= window) return;
      reg_write("TS_PRESCALE", 0);
      if (distance > 2 * window) cycles(int'(distance) - 2 * window);
    end
    fail($sformatf("TIMESTAMP %0d not brought to %0d", parked, target));
  endtask

  // Records held in the result store across a wrap sweep. AWREADY is low while the records
  // of the only frame leave the estimator, so all but the first burst wait in the record
  // queue. MAX_AGE is at most 16,383, so the commit point starts dropping them for age at
  // the same quarter wrap at which the sweep would mark them, one a cycle. We therefore
  // park the timestamp so that the frame starts Lead to Lead + ParkWindow ticks short of a
  // quarter wrap before the next sweep, and the queue still holds records when the sweep
  // marks it. None of them may be sent, and every record not sent counts in RING_DROP_AGE.
  task automatic test_sweep_queued();
    localparam int unsigned Lead = 4;
    localparam int unsigned ParkWindow = 8;
    localparam int unsigned QuietCycles = 3000;
    bit [TsBits-1:0] parked;
    bit [TsBits-1:0] frame_stamp;
    longint unsigned sweep_at;
    longint produced;
    longint unsigned quiet_since;
    int unsigned sweeps_before;
    int unsigned age_at_sweep;
    int unsigned queued = 0;
    int unsigned queued_sent = 0;
    int unsigned late_sent = 0;
    int unsigned marked_late = 0;
    int unsigned sent = 0;
    int drop_bound;
    int surely_marked;
    bit [31:0] full;
    bit [31:0] fifo;
    bit [31:0] aged;
    bit [31:0] marked;
    bit [31:0] sweeps;
    table_env();
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_every_pixel(1.0, 0.6);
    axi.aw_ready_pct = 0;

    // Frame 0 alone, started on the parked timestamp
    park_timestamp(TsBits'(TbStaleTicks - Lead), ParkWindow, parked);
    fork
      watch_held_records(0);
    join_none
    start_frames();
    while (!sb.frames.running) @(negedge clk);
    stop_frames();
    $display("timestamp parked at %0d, frame 0 started at cycle %0d", parked, cycle);

    // Wait until the estimator is held by the full record queue
    while (held_pixels.size() == 0) cycles(64);
    produced = 0;
    quiet_since = cycle;
    while (cycle - quiet_since < QuietCycles) begin
      cycles(100);
      if (held_pixels.size() != produced) begin
        produced = held_pixels.size();
        quiet_since = cycle;
      end
    end
    if (produced == 0 || produced >= Cfg.Pixels)
      fail($sformatf("%0d records taken with AWREADY low, the record queue never held the estimator",
                     produced));
    frame_stamp = held_stamps[0];
    foreach (held_stamps[index])
      if (held_stamps[index] != frame_stamp)
        fail($sformatf("record of pixel %0d has timestamp %0d, the first one %0d",
                       held_pixels[index], held_stamps[index], frame_stamp));

    // One tick per cycle up to the sweep and well past it
    sweeps_before = env_table.ts.sweep_cycle.size();
    reg_write("TS_PRESCALE", 0);
    while (env_table.ts.sweep_cycle.size() == sweeps_before) cycles(64);
    sweep_at = longint'(env_table.ts.sweep_cycle[sweeps_before]);
    age_at_sweep = int'(TsBits'(env_table.ts.sweep_tick[sweeps_before] - frame_stamp));
    while (held_pixels.size() < Cfg.Pixels && cycle < sweep_at + 40000) cycles(256);
    reg_write("TS_PRESCALE", 4499);
    cycles(500);
    if (axi.ring_bursts != 0) fail($sformatf("%0d bursts taken while AWREADY was low", axi.ring_bursts));
    axi.aw_ready_pct = 70;
    drain_block();
    final_checks(1'b1);
    check_record_count();

    // Taken before the sweep and unmarked: in the committed burst or in the queue
    foreach (held_pixels[index]) begin
      int id = env_table.key(0, held_pixels[index]);
      bit was_sent = env_table.produced_sent.exists(id) && env_table.produced_sent[id];
      sent += was_sent;
      if (held_cycles[index] + 8 < sweep_at && !held_marks[index]) begin
        queued++;
        queued_sent += was_sent;
      end else begin
        late_sent += was_sent;
        marked_late += held_marks[index];
      end
    end
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    table_counter(AddrRingDropAge, aged);
    table_counter(AddrSweepMarked, marked);
    table_counter(AddrSweeps, sweeps);
    lg_read_all();

    // The commit point drops at most one record a cycle from the quarter wrap to the mark
    drop_bound = int'(age_at_sweep) - int'(TbStaleTicks) + 3;
    surely_marked = int'(queued) - int'(queued_sent) - drop_bound;
    $display("FIGURE sweep_queued frame timestamp %0d, age at the sweep %0d, records %0d: %0d taken before the sweep (%0d sent, %0d held), %0d after (%0d marked by the estimator, %0d sent)",
             frame_stamp, age_at_sweep, held_pixels.size(), queued, queued_sent,
             queued - queued_sent, held_pixels.size() - queued, marked_late, late_sent);
    $display("FIGURE sweep_queued RING_DROP_AGE %0d RING_DROP_FULL %0d RING_DROP_FIFO %0d SWEEPS %0d (model %0d) SWEEP_MARKED %0d (table entries surely marked %0d, queued records at least %0d)",
             aged, full, fifo, sweeps, env_table.ts.sweep_cycle.size(), marked,
             env_table.marked_entries(), surely_marked);
    if (held_pixels.size() != Cfg.Pixels)
      fail($sformatf("frame 0 has %0d records, expected %0d", held_pixels.size(), Cfg.Pixels));
    if (age_at_sweep < TbStaleTicks || age_at_sweep > TbStaleTicks + Lead + ParkWindow)
      fail($sformatf("records %0d ticks old at the sweep, the case needs %0d to %0d", age_at_sweep,
                     TbStaleTicks, TbStaleTicks + Lead + ParkWindow));
    if (surely_marked <= 0)
      fail($sformatf("%0d records waited in the queue, the commit point may have dropped %0d of them before the sweep",
                     queued - queued_sent, drop_bound));
    if (queued_sent > 16 || late_sent != 0)
      fail($sformatf("%0d records sent that were taken before the sweep (one burst at most) and %0d after it",
                     queued_sent, late_sent));
    if (full != 0 || fifo != 0 || longint'(aged) != longint'(Cfg.Pixels) - sent)
      fail($sformatf("RING_DROP_AGE %0d RING_DROP_FULL %0d RING_DROP_FIFO %0d for %0d records not sent",
                     aged, full, fifo, Cfg.Pixels - sent));
    if (longint'(marked) < env_table.marked_entries() + longint'(surely_marked))
      fail($sformatf("SWEEP_MARKED %0d, at least %0d table entries and %0d queued records were marked",
                     marked, env_table.marked_entries(), surely_marked));
    if (sweeps != env_table.ts.sweep_cycle.size())
      fail($sformatf("SWEEPS %0d, the timestamp crossed %0d multiples of 32,768", sweeps,
                     env_table.ts.sweep_cycle.size()));
    table_finish();
  endtask

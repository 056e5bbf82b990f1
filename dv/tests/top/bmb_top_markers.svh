// Top-level tests of lost markers across frame boundaries, the sequence wrap and the re-grid

  // Reference sequencer beside the frame tracker

  bmb_ref_pkg::bmb_ref_seq seq_model;
  bit seq_model_ended[int];
  int unsigned seq_model_regrids;
  int unsigned seq_model_markers;
  // Shots the stimulus skipped, counted apart from both models
  int unsigned planned_lost;

  task automatic follow_markers();
    bmb_ref_pkg::ref_marker_t outcome;
    forever begin
      @(posedge clk);
      if (!tb_if.mk_valid || edges_since_release < 3) continue;
      outcome = seq_model.marker(tb_if.mk_seq, tb_if.mk_parity);
      // The tracker takes the same marker at this edge, so compare half a cycle later
      @(negedge clk);
      if (!outcome.good) continue;
      seq_model_markers++;
      if (outcome.regrid) seq_model_regrids++;
      if (outcome.ended) begin
        seq_model_ended[outcome.ended_frame] = outcome.ended_degraded;
        if (!sb.frames.degraded_of.exists(outcome.ended_frame) ||
            sb.frames.degraded_of[outcome.ended_frame] != outcome.ended_degraded)
          fail($sformatf("marker %0d ends frame %0d: the model has it degraded %0d, the tracker does not agree",
                         tb_if.mk_seq, outcome.ended_frame, outcome.ended_degraded));
      end
      if (outcome.running != sb.frames.running || outcome.phase != sb.frames.phase ||
          (outcome.running && (outcome.frame != sb.frames.frame ||
                               outcome.index != sb.frames.index ||
                               outcome.degraded != sb.frames.degraded)))
        fail($sformatf({"marker %0d: model frame %0d index %0d phase %0d degraded %0d, ",
                        "tracker frame %0d index %0d phase %0d degraded %0d"},
                       seq_model.last_seq, outcome.frame, outcome.index, outcome.phase,
                       outcome.degraded, sb.frames.frame, sb.frames.index, sb.frames.phase,
                       sb.frames.degraded));
    end
  endtask

  task automatic follow_start();
    seq_model = new;
    seq_model.coarse_shots = sb.shadow.coarse_shots;
    seq_model.gap_shots = sb.shadow.gap_shots;
    seq_model.fine_shots = sb.shadow.fine_shots;
    seq_model.seq_limit = sb.shadow.seq_limit;
    fork
      follow_markers();
    join_none
  endtask

  task automatic begin_frames();
    seq_model.enable = 1'b1;
    start_frames();
  endtask

  // Disable away from a marker, so the block and both models see it in the same shot
  task automatic end_frames();
    while (shot_cycle < 100 || shot_cycle > 900) @(posedge clk);
    stop_frames();
    seq_model.enable = 1'b0;
  endtask

  task automatic wait_frame_done(int unsigned frame);
    while (!sb.frames.was_done(frame)) cycles(256);
  endtask

  // Marker placement

  // Returns at the negative edge after the marker of this index, which must not have passed
  task automatic wait_marker_index(int unsigned frame, int unsigned index);
    forever begin
      if (sb.frames.running && sb.frames.frame == frame && sb.frames.index == index) return;
      if (sb.frames.started > frame + 1 ||
          (sb.frames.running && sb.frames.frame == frame && sb.frames.index > index)) begin
        fail($sformatf("frame %0d index %0d passed before the test reached it (frame %0d index %0d)",
                       frame, index, sb.frames.frame, sb.frames.index));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_next_marker();
    int unsigned sent = markers.sent;
    while (markers.sent == sent) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
  endtask

  // STATUS and the ingress counters in the shot that has just started. Physics events end
  // 922 cycles into a shot, so from cycle 1,000 on the counters have settled.
  task automatic check_shot(phase_e phase, int unsigned frame, string what);
    bit [31:0] data;
    if (sb.frames.phase != phase || sb.frames.frame != frame)
      fail($sformatf("%s: the tracker has phase %0d frame %0d, expected phase %0d frame %0d", what,
                     sb.frames.phase, sb.frames.frame, phase, frame));
    check_status_phase();
    while (shot_cycle < 1000) @(posedge clk);
    reg_read("ACCEPTED", data);
    if (data != 32'(sb.accepted))
      fail($sformatf("%s: ACCEPTED %0d, testbench %0d", what, data, sb.accepted));
    reg_read("REJ_PHASE", data);
    if (data != 32'(sb.rejects[RejPhase]))
      fail($sformatf("%s: REJ_PHASE %0d, testbench %0d", what, data, sb.rejects[RejPhase]));
    reg_read("REJ_FINE", data);
    if (data != 32'(sb.rejects[RejFine]))
      fail($sformatf("%s: REJ_FINE %0d, testbench %0d", what, data, sb.rejects[RejFine]));
    $display("%s: frame %0d index %0d phase %0d at cycle %0d, accepted %0d rejected for phase %0d fine %0d",
             what, sb.frames.frame, sb.frames.index, sb.frames.phase, cycle, sb.accepted,
             sb.rejects[RejPhase], sb.rejects[RejFine]);
  endtask

  task automatic check_at(int unsigned frame, int unsigned index, phase_e phase, string what);
    wait_marker_index(frame, index);
    check_shot(phase, frame, what);
  endtask

  // Loses the markers from this index of the frame on (index T is the next frame's first)
  task automatic lose_markers(int unsigned frame, int unsigned index, int unsigned count,
                              phase_e phase, int unsigned next_frame, string what);
    wait_marker_index(frame, index - 1);
    markers.lose_next = count;
    planned_lost += count;
    wait_next_marker();
    check_shot(phase, next_frame, what);
  endtask

  // One marker with bad parity, which the block ignores, so its shot counts as lost
  task automatic corrupt_marker(int unsigned frame, int unsigned index, phase_e phase,
                                string what);
    wait_marker_index(frame, index - 1);
    markers.corrupt_next = 1'b1;
    planned_lost++;
    wait_next_marker();
    wait_next_marker();
    check_shot(phase, frame, what);
  endtask

  // The next marker after the one at index from carries the sequence of index to. With rest
  // set the lanes stay quiet from here until the test turns the stream on again.
  task automatic skip_markers(int unsigned frame, int unsigned from, int unsigned to,
                              bit rest = 1'b0);
    wait_marker_index(frame, from);
    $display("frame %0d skips from index %0d to %0d at cycle %0d", frame, from, to, cycle);
    if (rest) spad.stream = StreamOff;
    markers.jump_delta = int'(to - from);
    markers.jump_pending = 1'b1;
    planned_lost += to - from - 1;
    wait_next_marker();
  endtask

  // A skip out of the coarse phase, placed once the previous frame's estimation has put out
  // its last record, so its half and its deadline play no part
  task automatic skip_after_records(int unsigned frame, int unsigned from, int unsigned to,
                                    bit rest = 1'b0);
    while (!(sb.next_pixel.exists(frame - 1) && sb.next_pixel[frame - 1] == int'(Cfg.Pixels)))
      @(negedge clk);
    if (sb.frames.running && sb.frames.frame == frame && sb.frames.index + 1 > from)
      from = sb.frames.index + 1;
    if (from >= sb.frames.coarse_shots)
      fail($sformatf("frame %0d: the records of frame %0d came after its coarse phase", frame,
                     frame - 1));
    skip_markers(frame, from, to, rest);
  endtask

  // Results

  // Records of one frame as the estimator put them out, with the degraded flag that both
  // models and the plan give, and the same flag on those that reached the ring. The cause of
  // every record is checked when it is not negative.
  task automatic check_frame_records(int unsigned frame, bit degraded, int unsigned count,
                                     int cause = -1);
    longint produced = sb.frame_records.exists(frame) ? sb.frame_records[frame] : 0;
    longint flagged = sb.degraded_records.exists(frame) ? sb.degraded_records[frame] : 0;
    longint with_cause = (cause >= 0 && sb.cause_records.exists(frame)) ?
                         sb.cause_records[frame][cause] : 0;
    int unsigned in_ring = 0;
    int unsigned wrong_in_ring = 0;
    for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++) begin
      int key = int'(frame) * PixelsMax + pixel;
      if (!sb.ring_store.exists(key)) continue;
      in_ring++;
      if (sb.ring_store[key].body.status.degraded != degraded) wrong_in_ring++;
    end
    $display("FIGURE frame %0d: %0d records, %0d degraded, %0d with cause deadline, %0d in the ring (expected %0d records, degraded %0d)",
             frame, produced, flagged,
             sb.deadline_records.exists(frame) ? sb.deadline_records[frame] : 0, in_ring, count,
             degraded);
    if (produced != count)
      fail($sformatf("frame %0d: %0d records, expected %0d", frame, produced, count));
    if (flagged != (degraded ? produced : 0) || wrong_in_ring != 0)
      fail($sformatf("frame %0d: %0d of %0d records degraded (%0d wrong in the ring), expected degraded %0d",
                     frame, flagged, produced, wrong_in_ring, degraded));
    if (cause >= 0 && with_cause != produced)
      fail($sformatf("frame %0d: %0d of %0d records with cause %0d", frame, with_cause, produced,
                     cause));
    if (!sb.frames.degraded_of.exists(frame) || sb.frames.degraded_of[frame] != degraded)
      fail($sformatf("frame %0d: the tracker does not have it degraded %0d", frame, degraded));
    if (!seq_model_ended.exists(frame) || seq_model_ended[frame] != degraded)
      fail($sformatf("frame %0d: the model does not have it ended degraded %0d", frame,
                     degraded));
  endtask

  task automatic expect_register(string name, longint expected, longint model);
    bit [31:0] data;
    reg_read(name, data);
    $display("FIGURE %s %0d (expected %0d, model %0d)", name, data, expected, model);
    if (longint'(data) != expected || model != expected)
      fail($sformatf("%s %0d, expected %0d, model %0d", name, data, expected, model));
  endtask

  task automatic check_marker_counters(int unsigned degraded_frames, int unsigned frames,
                                       int unsigned bad_parity);
    expect_register("SHOTS_LOST", planned_lost, seq_model.shots_lost);
    expect_register("DEGRADED_FRAMES", degraded_frames, seq_model.degraded_frames);
    expect_register("FRAMES", frames, seq_model.frames);
    expect_register("MARKER_PARITY", bad_parity, seq_model.marker_parity);
    if (sb.frames.started != frames)
      fail($sformatf("the tracker started %0d frames, expected %0d", sb.frames.started, frames));
  endtask

  // Lost markers at every phase boundary and across frame ends, one a frame or more
  task automatic test_lost_markers();
    bit degraded[11] = '{1, 1, 1, 0, 1, 1, 1, 0, 1, 1, 1};
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    follow_start();
    begin_frames();
    lose_markers(0, 63, 1, PhaseGap, 0, "last coarse shot lost");
    lose_markers(1, 80, 1, PhaseFine, 1, "first fine shot lost");
    lose_markers(2, 103, 1, PhaseCoarse, 3, "last fine shot lost");
    lose_markers(3, 104, 1, PhaseCoarse, 4, "first marker of frame 4 lost");
    lose_markers(4, 62, 3, PhaseGap, 4, "three lost across the gap start");
    lose_markers(5, 103, 2, PhaseCoarse, 6, "pair lost across the frame end");
    lose_markers(6, 79, 2, PhaseFine, 6, "pair lost across the fine start");
    check_at(7, 64, PhaseGap, "frame 7 gap start");
    lose_markers(8, 102, 3, PhaseCoarse, 9, "two old and one new lost");
    lose_markers(9, 103, 3, PhaseCoarse, 10, "one old and two new lost");
    corrupt_marker(10, 64, PhaseGap, "bad parity at the gap start");
    end_frames();
    wait_frame_done(10);
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
    foreach (degraded[frame]) check_frame_records(frame, degraded[frame], Cfg.Pixels, CauseNone);
    check_marker_counters(9, 11, 1);
  endtask

  // Frame boundaries beyond the 16-bit sequence wrap, and lost markers on it
  task automatic test_marker_wrap();
    bit degraded[6] = '{0, 1, 0, 0, 1, 1};
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    follow_start();

    // Frame 1 starts at 65,500: its gap, fine start and end are at 28, 44 and 68
    markers.seq = 16'(65536 - 140);
    begin_frames();
    lose_markers(1, 35, 2, PhaseCoarse, 1, "65535 and 0 lost in the coarse phase");
    check_at(1, 63, PhaseCoarse, "last coarse shot after the wrap");
    check_at(1, 64, PhaseGap, "gap start after the wrap");
    check_at(1, 79, PhaseGap, "last gap shot after the wrap");
    check_at(1, 80, PhaseFine, "fine start after the wrap");
    check_at(2, 0, PhaseCoarse, "frame 2 at sequence 68");
    end_frames();
    wait_frame_done(2);
    drain_block();

    // Frame 5 starts at sequence 0, with 65535 and 0 lost across its first marker. The first
    // marker after the pause is a jump, which starts a frame because none runs.
    drive_markers = 1'b0;
    markers.seq = 16'(65536 - 208);
    begin_frames();
    lose_markers(4, 103, 2, PhaseCoarse, 5, "65535 and 0 lost across the frame end");
    check_at(5, 63, PhaseCoarse, "last coarse shot of frame 5");
    check_at(5, 64, PhaseGap, "gap start of frame 5");
    end_frames();
    wait_frame_done(5);
    drain_block();

    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
    foreach (degraded[frame]) check_frame_records(frame, degraded[frame], Cfg.Pixels, CauseNone);
    check_marker_counters(3, 6, 0);
  endtask

  // Skips over the gap, out of the fine phase to index T + C and one short of it, and out of
  // the coarse phase into the next frame. A frame whose new grid starts with lost shots loses
  // one more marker inside it, because the split rule and the meaning of the degraded flag
  // read differently for shots lost before a re-grid.
  task automatic test_regrid();
    bit degraded[10] = '{0, 1, 1, 1, 1, 1, 1, 1, 1, 0};
    bit estimated[10] = '{1, 1, 1, 1, 1, 0, 1, 0, 1, 1};
    bit [31:0] misses;
    sb.allow_partial_scan = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("SEQ_LIMIT", 255);
    scene_targets(1.0, 0.6);
    follow_start();
    markers.seq = 16'(65192);
    begin_frames();

    // Frame 1 skips its gap: the search starts late and is cut at once
    skip_after_records(1, 60, 85);
    check_shot(PhaseFine, 1, "gap skipped");
    wait_marker_index(1, 100);

    // Frame 2 leaves its fine phase at index T + C, across the wrap: frame 3 starts there
    skip_markers(2, 90, 168);
    check_shot(PhaseCoarse, 3, "re-grid at index T + C");
    lose_markers(3, 10, 1, PhaseCoarse, 3, "one lost after the re-grid");
    check_at(3, 63, PhaseCoarse, "last coarse shot of the new grid");
    check_at(3, 64, PhaseGap, "gap start of the new grid");

    // One short of T + C keeps the grid: frame 4 starts in its last coarse shot, and its gap
    // start is the deadline of frame 3's estimation
    skip_markers(3, 90, 167);
    check_shot(PhaseCoarse, 4, "index T + C - 1");
    wait_marker_index(4, 64);
    check_shot(PhaseGap, 4, "gap after one coarse shot");
    wait_marker_index(4, 79);

    // Frame 5 leaves its coarse phase into frame 6, which takes no event until half 0 is
    // emptied (about 2,600 cycles), so the lanes rest for the first three shots
    skip_after_records(5, 40, 109, 1'b1);
    check_shot(PhaseCoarse, 6, "coarse phase left into the next frame");
    wait_shots(3);
    spad.stream = StreamPhysics;

    // Frame 7 leaves its coarse phase beyond index T + C: frame 8 starts there
    skip_after_records(7, 10, 178, 1'b1);
    check_shot(PhaseCoarse, 8, "coarse phase left beyond index T + C");
    wait_shots(3);
    spad.stream = StreamPhysics;
    lose_markers(8, 20, 1, PhaseCoarse, 8, "one lost after the re-grid");
    check_at(8, 64, PhaseGap, "gap start of the new grid");

    check_at(9, 1, PhaseCoarse, "frame 9");
    end_frames();
    wait_frame_done(9);
    drain_block();

    final_checks(1'b1);
    check_pixel_totals();
    foreach (degraded[frame]) begin
      int cause = (frame == 1) ? int'(CauseDeadline) : -1;
      check_frame_records(frame, degraded[frame], estimated[frame] ? Cfg.Pixels : 0, cause);
    end
    // No search for a frame that leaves its coarse phase, and only cut entries for the one
    // that skips its gap
    for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++) begin
      if (sb.ctx_store.exists(5 * PixelsMax + pixel) || sb.ctx_store.exists(7 * PixelsMax + pixel))
        fail($sformatf("pixel %0d has a context entry of frame 5 or 7", pixel));
      if (!sb.ctx_store.exists(1 * PixelsMax + pixel) ||
          sb.ctx_store[1 * PixelsMax + pixel].cause != CauseDeadline)
        fail($sformatf("pixel %0d of frame 1 has no context entry with cause deadline", pixel));
    end
    reg_read("DEADLINE_MISSES", misses);
    $display("FIGURE DEADLINE_MISSES %0d (expected 2), re-grids %0d (expected 2), records checked %0d of %0d",
             misses, seq_model_regrids, sb.res_checked, sb.res_count);
    if (misses != 2) fail($sformatf("DEADLINE_MISSES %0d, expected 2", misses));
    if (seq_model_regrids != 2) fail($sformatf("the model saw %0d re-grids, expected 2", seq_model_regrids));
    check_marker_counters(8, 10, 0);
    // Deadline records wait for the record queue like every other record
    begin
      int frames[$];
      foreach (estimated[frame]) if (estimated[frame]) frames.push_back(frame);
      check_no_record_lost(frames, "regrid");
    end
  endtask

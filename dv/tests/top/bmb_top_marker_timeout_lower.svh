// MARKER_TIMEOUT written during a marker pause, and the exact edge of a timeout

  localparam int unsigned PauseShot = 5;
  // A write that lowers the timeout below the pause aborts at once, and events are rejected
  // from the cycle before its access phase on (Frame sequencer, Abort)
  localparam int unsigned LowerRejectLead = 1;

  // One event on lane 0 at the rising edge of this cycle
  function automatic void pause_event_at(longint unsigned edge_cycle);
    directed_lanes[edge_cycle] = 2'b01;
  endfunction

  // Starts a frame, stops the markers after coarse shot PauseShot and, when written is
  // nonzero, writes it to MARKER_TIMEOUT write_after cycles after the last marker. Events
  // up to last_accepted must be accepted and events from first_rejected on rejected,
  // both counted from the last marker unless the write lowers the timeout below the pause.
  task automatic pause_markers(string what, int unsigned timeout, int unsigned written,
                               int unsigned write_after);
    longint unsigned last_marker;
    longint unsigned access;
    longint unsigned last_accepted;
    longint unsigned first_rejected;
    bit [31:0] data;
    bit [31:0] accepted;
    bit [31:0] rejected;

    reg_write("MARKER_TIMEOUT", timeout);
    drive_markers = 1'b1;
    while (!(sb.frames.running && sb.frames.phase == PhaseCoarse && sb.frames.index == PauseShot))
      @(negedge clk);
    last_marker = cycle;
    drive_markers = 1'b0;
    if (written == 0) begin
      last_accepted = last_marker + timeout - 1;
      first_rejected = last_marker + timeout + 1;
    end else if (written > write_after) begin
      last_accepted = last_marker + written - 1;
      first_rejected = last_marker + written + 1;
    end else begin
      first_rejected = last_marker + write_after - LowerRejectLead;
      last_accepted = first_rejected - 1;
    end
    directed_lanes.delete();
    pause_event_at(last_marker + 1);
    pause_event_at(last_accepted - 1);
    pause_event_at(last_accepted);
    pause_event_at(first_rejected);
    pause_event_at(first_rejected + 1);
    pause_event_at(first_rejected + 50);

    // The scoreboard rejects from the next rising edge on, which can fall inside the write
    fork
      if (written != 0) begin
        write_at(last_marker + write_after - 1, "MARKER_TIMEOUT", written);
        access = apb.last_setup_cycle + 1;
        sb.shadow_update("MARKER_TIMEOUT", written, 0);
        if (cycle != access || access != last_marker + write_after)
          fail($sformatf("%s: MARKER_TIMEOUT access phase at cycle %0d, PREADY seen at %0d, planned %0d",
                         what, access, cycle, last_marker + write_after));
      end
      begin
        while (cycle + 1 < first_rejected) @(negedge clk);
        sb.frames.timeout_abort();
      end
    join
    cycles(200);

    reg_read("ACCEPTED", accepted);
    reg_read("REJ_PHASE", rejected);
    reg_read("STATUS", data);
    $display("FIGURE marker_timeout_lower %s: last marker at cycle %0d, ACCEPTED %0d REJ_PHASE %0d (testbench %0d and %0d), STATUS 0x%08h",
             what, last_marker, accepted, rejected, sb.accepted, sb.rejects[RejPhase], data);
    if (accepted != 32'(sb.accepted) || rejected != 32'(sb.rejects[RejPhase]))
      fail($sformatf("%s: ACCEPTED %0d and REJ_PHASE %0d, expected %0d and %0d (events to cycle %0d accepted, from %0d rejected)",
                     what, accepted, rejected, sb.accepted, sb.rejects[RejPhase],
                     last_accepted - last_marker, first_rejected - last_marker));
    if (data[3:2] != PhaseIdle) begin
      // Nothing later can be judged while the frame runs, so the test ends here
      fail($sformatf("%s: STATUS 0x%08h %0d cycles after the last marker, the frame still runs",
                     what, data, cycle - last_marker));
      finish_test();
    end
    reg_read("EVENT_STATUS", data);
    if (!data[RefSrcMarkerTimeout])
      fail($sformatf("%s: EVENT_STATUS 0x%04h without MARKER_TIMEOUT", what, data[15:0]));
    clear_status(32'hFFFF);
    drain_vectors();
    // The next frame starts at the first marker after the clears of the aborted one
    cycles(4000);
  endtask

  task automatic test_marker_timeout_lower();
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    spad.stream = StreamOff;
    start_frames();
    drive_markers = 1'b0;
    pause_markers("9000 lowered to 4000 2631 cycles into the pause", 9000, 4000, 2631);
    pause_markers("1900 held through the pause", 1900, 0, 0);
    pause_markers("9000 lowered to 1900 2631 cycles into the pause", 9000, 1900, 2631);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    if (sb.frames.aborted_frames.size() != 3 || sb.frames.done_frames.size() != 0)
      fail($sformatf("%0d frames aborted and %0d finished, expected three aborted",
                     sb.frames.aborted_frames.size(), sb.frames.done_frames.size()));
  endtask

// A good marker at the edge that ends the internal reset (Interface specification, Reset)

  // rst_ni rises at a falling edge, so the internal reset ends on the second rising edge after
  // it. A marker sampled at that edge must be ignored, so the first marker after reset that
  // counts, two sequence numbers later, is normal and loses no shot.
  task automatic test_marker_reset_edge();
    longint unsigned release_edge;
    bit [SeqBits-1:0] edge_seq;
    bit [31:0] lost;
    bit [31:0] degraded;
    bit [31:0] events;
    cycles(10);
    spad.stream = StreamOff;
    drive_markers = 1'b0;
    markers.period = 1125;

    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (5) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    tb_if.rst_n = 1'b1;
    release_edge = cycle;

    // Marker driven at the falling edge after edge release + 1, so edge release + 2 samples
    // it. Each step waits a picosecond past the rising edge, after the edge's cycle count.
    @(posedge clk);
    #1;
    edge_seq = markers.seq;
    shot_cycle = 0;
    drive_markers = 1'b1;
    @(posedge clk);
    #1;
    drive_markers = 1'b0;
    $display("FIGURE marker_reset_edge: marker seq 0x%04h valid %0d at edge %0d, rst_ni rose after edge %0d",
             tb_if.mk_seq, tb_if.mk_valid, cycle, release_edge);
    if (!tb_if.mk_valid || tb_if.mk_seq != edge_seq || tb_if.mk_parity != ^edge_seq ||
        cycle != release_edge + 2)
      fail("no good marker at the edge that ends the internal reset, the case is not reached");
    markers.seq++;

    wait_cleared();
    setup_block(16, 16, 4);
    scene_targets(1.0, 0.6);
    while (shot_cycle != 16) @(negedge clk);
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    reg_read("SHOTS_LOST", lost);
    reg_read("DEGRADED_FRAMES", degraded);
    reg_read("EVENT_STATUS", events);
    $display("FIGURE marker_reset_edge: SHOTS_LOST %0d DEGRADED_FRAMES %0d EVENT_STATUS 0x%04h",
             lost, degraded, events[15:0]);
    if (lost != 0 || degraded != 0 || events[RefSrcSeqGap])
      fail($sformatf("SHOTS_LOST %0d DEGRADED_FRAMES %0d EVENT_STATUS 0x%04h: the marker in reset was taken",
                     lost, degraded, events[15:0]));
  endtask

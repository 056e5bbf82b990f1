// A 64-record ring that wraps under a fast host, then fills with the read pointer mid-ring

  localparam int unsigned WrapRingLog2 = 6;

  task automatic test_ring_wrap();
    int unsigned slots = 1 << WrapRingLog2;
    bit [31:0] wptr;
    bit [31:0] full;
    bit [31:0] fifo;
    bit [31:0] events;
    bit [RingPtrBits-1:0] rptr;
    bit [RingPtrBits-1:0] expected_wptr;
    longint unsigned stop_after;
    sb.expect_no_cause = 1'b1;
    // A host that reads every 150 to 300 cycles keeps the unread count near one burst
    host_poll_cycles = 150;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("RING_CTRL", 0);
    reg_write("RING_SIZE", WrapRingLog2);
    reg_write("RING_LEVEL", 0);
    reg_write("RING_CTRL", RingCtrlEnable);
    scene_targets(1.0, 0.6);
    start_frames();

    // Frames 0 and 1 give 256 records, so both pointers pass the ring end four times
    run_frames(3);
    reg_read("RING_WPTR", wptr);
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    $display("FIGURE ring_wrap fast host: records %0d RING_WPTR %0d RING_RPTR %0d dropped_full %0d dropped_fifo %0d",
             sb.res_count, wptr, sb.shadow.ring_rptr, full, fifo);
    if (full != 0 || fifo != 0)
      fail($sformatf("ring of %0d read by a fast host: RING_DROP_FULL %0d RING_DROP_FIFO %0d, expected 0",
                     slots, full, fifo));
    if (wptr < 2 * Cfg.Pixels || sb.shadow.ring_rptr < 2 * slots)
      fail($sformatf("pointers did not wrap: RING_WPTR %0d RING_RPTR %0d", wptr,
                     sb.shadow.ring_rptr));

    // The host stops in the middle of frame 2's records, then the ring fills
    stop_after = sb.res_count + 20 + $urandom_range(40);
    while (sb.res_count < stop_after) cycles(16);
    host_consumes = 1'b0;
    // A write already under way still lands
    cycles(1000);
    rptr = sb.shadow.ring_rptr;
    expected_wptr = rptr + RingPtrBits'(slots);
    $display("FIGURE ring_wrap host stopped at RING_RPTR %0d (slot %0d), %0d records out", rptr,
             rptr % slots, sb.res_count);
    run_frames(1);
    stop_frames();
    drain_block();

    reg_read("RING_WPTR", wptr);
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    reg_read("EVENT_STATUS", events);
    $display("FIGURE ring_wrap full ring: records %0d RING_WPTR %0d expected %0d dropped_full %0d dropped_fifo %0d",
             sb.res_count, wptr, expected_wptr, full, fifo);
    if (wptr != 32'(expected_wptr))
      fail($sformatf("full ring: RING_WPTR %0d, expected RING_RPTR %0d plus %0d slots", wptr, rptr,
                     slots));
    if (longint'(full) + longint'(fifo) != sb.res_count - longint'(expected_wptr))
      fail($sformatf("full ring: RING_DROP_FULL %0d + RING_DROP_FIFO %0d, expected %0d records not placed",
                     full, fifo, sb.res_count - longint'(expected_wptr)));
    if (!events[RefSrcRingOverflow]) fail("full ring: no RING_OVERFLOW event");
    final_checks(1'b1);
  endtask

  // ENABLE cleared again while the writer waits to re-arm. The bursts of the first ring wait
  // for their responses behind a held B channel while the ring is disabled, enabled and
  // disabled again, and then their OKAY responses come. Once ENABLE has risen, none of them
  // may move RING_WPTR (Result store, Disabling and enabling).
  task automatic test_ring_rearm_disable();
    bit [31:0] wptr;
    bit [31:0] status;
    int unsigned held;
    int unsigned tries;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);

    // Responses held from the next records on, until two closed bursts wait for theirs
    while (!(sb.frame_records.exists(sb.frames.done_frames[$]) &&
             sb.frame_records[sb.frames.done_frames[$]] >= 8)) @(negedge clk);
    axi.b_hold = 1'b1;
    host_paused = 1'b1;
    for (tries = 0; tries < 50000 && axi.response_queue.size() < 2; tries++) @(negedge clk);
    if (axi.response_queue.size() < 2) fail("no two bursts closed behind the held responses");

    reg_write("RING_CTRL", 0);
    cycles(64);
    reg_write("RING_CTRL", RingCtrlEnable);
    reg_read("RING_WPTR", wptr);
    if (wptr != 0) fail($sformatf("RING_WPTR %0d straight after the enable, expected 0", wptr));
    cycles(32);
    reg_write("RING_CTRL", 0);
    cycles(32);
    reg_read("STATUS", status);
    held = axi.response_queue.size();
    axi.b_hold = 1'b0;
    for (tries = 0; tries < 10000 && axi.outstanding != 0; tries++) @(negedge clk);
    if (axi.outstanding != 0) fail($sformatf("%0d bursts still without a response", axi.outstanding));
    cycles(64);
    reg_read("RING_WPTR", wptr);
    $display("FIGURE ring_rearm_disable: %0d bursts of the first ring answered after ENABLE rose and fell again, %0d records of earlier rings in memory, RING_WPTR %0d (expected 0), STATUS 0x%08h before the responses",
             held, sb.old_ring_records, wptr, status);
    if (held == 0) fail("no response of the first ring was left for the cut-short wait");
    if (wptr != 0)
      fail($sformatf("RING_WPTR %0d after responses of the first ring, which came after ENABLE rose; expected 0",
                     wptr));

    // A fresh enable works as usual
    reg_write("RING_CTRL", RingCtrlEnable);
    host_paused = 1'b0;
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    if (sb.ring_pointer == 0) fail("no record reached the ring after the last enable");
  endtask

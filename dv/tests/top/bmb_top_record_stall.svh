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

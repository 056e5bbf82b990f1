// Top-level test of LOSS read and cleared by the host while its counter is updated

  // Back-to-back reads of one pixel's LOSS for a number of cycles, so that some read clears
  // the counter in the cycle of a drop or a loss report of that pixel
  task automatic loss_read_burst(int pixel, int unsigned length, output int unsigned reads);
    bit [31:0] data;
    bit slverr;
    longint unsigned stop = cycle + length;
    reads = 0;
    while (cycle < stop) begin
      apb.transfer(1'b0, reg_addr("LOSS", pixel), 32'h0, 4'h0, data, slverr, 1'b1);
      if (slverr) fail($sformatf("PSLVERR on a read of LOSS[%0d]", pixel));
      reads++;
    end
  endtask

  task automatic read_every_loss();
    bit [31:0] data;
    for (int pixel = 0; pixel < int'(Cfg.Pixels); pixel++) read_loss(pixel, data);
  endtask

  // A short frame of the one-bank stream drops events of every pixel while LOSS[9] is read
  // back to back. Then six frames of the one-bin stream, each of which clips more than a
  // sixth of the counter's range into pixel 9, with every pixel's LOSS read once a frame and
  // LOSS[9] read back to back around the loss reports of both scans.
  task automatic test_loss_read();
    localparam int unsigned ReadPixel = 9;
    localparam int unsigned Frames = 6;
    localparam int unsigned Coarse = 64;
    localparam int unsigned Gap = 16;
    int unsigned Fine = 1216;
    localparam int unsigned BurstCycles = 1500;
    localparam longint LossLimit = (longint'(1) << LossBits) - 1;
    int unsigned reads;
    int unsigned burst_reads = 0;
    int unsigned first_frame;
    longint clips_before;
    longint frame_clips[Frames];
    longint clips_total = 0;
    longint drops_read_pixel;
    // A shorter fine phase is only for a trial run: its frames cannot saturate the counter,
    // so the test then fails
    void'($value$plusargs("LOSS_READ_FINE=%d", Fine));
    sb.allow_drops = 1'b1;
    sb.check_trusted_loss = 1'b1;
    reset_block();
    wait_cleared();

    // Drops of the pixel read
    setup_block(64, 16, 24);
    spad.build_conflict_list();
    spad.stream = StreamBankConflict;
    start_frames();
    wait_frame_index(0, 1);
    loss_read_burst(ReadPixel, 4 * markers.period, reads);
    burst_reads += reads;
    spad.stream = StreamOff;
    stop_frames();
    wait_frame_done(0);
    wait_idle();
    drops_read_pixel = sb.drops[ReadPixel];
    $display("FIGURE loss_read one-bank frame: %0d drops of pixel %0d, %0d reads of its LOSS back to back",
             drops_read_pixel, ReadPixel, reads);
    if (drops_read_pixel == 0) fail("the one-bank stream dropped no event of the pixel read");

    // One-bin frames. The ring stays enabled, so only the frame registers are written.
    reg_write("COARSE_SHOTS", Coarse);
    reg_write("GAP_SHOTS", Gap);
    reg_write("FINE_SHOTS", Fine);
    reg_write("FINE_SCALE", (Fine * fine_bin_ticks() * 65536) /
                            (Coarse * ((1 << TimeBits) / Cfg.CoarseBins)));
    spad.fixed_pixel = ReadPixel;
    spad.fixed_time = 4321;
    spad.stream = StreamOneBin;
    first_frame = sb.frames.started;
    start_frames();
    for (int index = 0; index < int'(Frames); index++) begin
      int unsigned frame = first_frame + index;
      clips_before = sb.half_clips[0][ReadPixel] + sb.half_clips[1][ReadPixel];
      // The peak scan's report of the pixel, a few cycles later in every frame
      wait_frame_index(frame, Coarse);
      cycles(index);
      loss_read_burst(ReadPixel, BurstCycles, reads);
      burst_reads += reads;
      wait_frame_index(frame, Coarse + Gap + Fine / 2);
      read_every_loss();
      if (index == Frames - 1) stop_frames();
      // The fine scan's report, at the start of the next frame or after the last one
      while (!sb.frames.was_done(frame)) @(negedge clk);
      if (index == Frames - 1) spad.stream = StreamOff;
      cycles(index);
      loss_read_burst(ReadPixel, BurstCycles, reads);
      burst_reads += reads;
      frame_clips[index] = sb.half_clips[0][ReadPixel] + sb.half_clips[1][ReadPixel] -
                           clips_before;
    end
    drain_block();
    final_checks(1'b0);
    check_pixel_totals();
    check_record_count();

    // Without the reads the counter would have saturated
    foreach (frame_clips[index]) begin
      clips_total += frame_clips[index];
      $display("FIGURE loss_read frame %0d: %0d increments of pixel %0d clipped", first_frame + index,
               frame_clips[index], ReadPixel);
    end
    $display("FIGURE loss_read pixel %0d: LOSS %0d over %0d reads (%0d back to back), %0d clipped in %0d one-bin frames, %0d dropped, %0d saturated reads, counter maximum %0d",
             ReadPixel, sb.loss_read_sum[ReadPixel], sb.loss_reads, burst_reads, clips_total,
             Frames, sb.drops[ReadPixel], sb.loss_saturated_reads, LossLimit);
    if (clips_total <= LossLimit)
      fail($sformatf("%0d clipped increments in %0d frames would not saturate LOSS (%0d)",
                     clips_total, Frames, LossLimit));
    if (sb.loss_read_sum[ReadPixel] !=
        sb.half_clips[0][ReadPixel] + sb.half_clips[1][ReadPixel] + sb.drops[ReadPixel])
      fail($sformatf("LOSS[%0d] %0d over every read, the model gives %0d clipped and %0d dropped",
                     ReadPixel, sb.loss_read_sum[ReadPixel],
                     sb.half_clips[0][ReadPixel] + sb.half_clips[1][ReadPixel],
                     sb.drops[ReadPixel]));
    if (sb.res_checked == 0) fail("no record checked against the model");
  endtask

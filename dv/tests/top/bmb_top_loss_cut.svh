// LOSS of a histogram readout cut short by its deadline (Interface specification, Events)

  // Frame 0: a target on every pixel gives each a window, so the estimation takes its full
  // time, and in the fine phase both lanes put every cycle into one fine bin of the last
  // pixel's window 0. Frame 1's coarse phase is shorter than frame 0's estimation, so its gap
  // start stops the readout of half 1 before it reaches the last pixel.
  task automatic test_loss_cut();
    localparam int unsigned Gap = 9;
    localparam int unsigned Fine = 4;
    bit small_build = Cfg.Pixels <= 32;
    int unsigned coarse = small_build ? 3 : 6;
    int unsigned period = small_build ? 500 : 1125;
    int unsigned pixel = Cfg.Pixels - 1;
    int unsigned length = coarse + Gap + Fine;
    int unsigned first_marker;
    int key;
    int unsigned base;
    longint fine_accepted;
    longint expected;
    longint counter_max = (longint'(1) << Cfg.CounterBits) - 1;
    bit [31:0] loss;
    bit [31:0] accepted;
    bit [31:0] dropped;

    reset_block();
    wait_cleared();
    setup_block(coarse, Gap, Fine, period);
    sb.allow_partial_scan = 1'b1;
    scene_every_pixel(1.0, 1.5);
    spad.targets[pixel].delete();
    spad.add_target(pixel, 4321.0, 3.0);
    first_marker = markers.sent + 1;
    start_frames();

    // The stream is placed from the window the search gave the pixel
    wait_frame_index(0, coarse);
    key = pixel;
    while (!sb.ctx_store.exists(key) && sb.frames.started == 1 && sb.frames.index < coarse + Gap)
      @(negedge clk);
    if (!sb.ctx_store.exists(key) || !sb.ctx_store[key].win_valid[0] ||
        sb.frames.index >= coarse + Gap - 1) begin
      fail($sformatf("pixel %0d has no window 0 in frame 0 by its last gap shot, the case is not reached", pixel));
      return;
    end
    base = int'(sb.ctx_store[key].base[0]);
    spad.fixed_pixel = pixel;
    spad.fixed_time = base + 64;
    plan_stream(first_marker + coarse + Gap, StreamOneBin, 1);
    plan_stream(first_marker + length, StreamOff, 1);

    // Frame 1's gap start stops frame 0's readout of half 1
    wait_frame_index(1, 0);
    fine_accepted = sb.pending[1][pixel];
    wait_frame_index(1, coarse);
    wait_frame_index(1, coarse + Gap - 1);
    $display("FIGURE loss_cut pixel %0d window base %0d, fine events accepted %0d, readout of half 1 stopped at pixel %0d",
             pixel, base, fine_accepted, sb.scan_next_pixel[1]);
    if (fine_accepted <= counter_max)
      fail($sformatf("only %0d events in one fine bin, the counter (%0d) does not saturate",
                     fine_accepted, counter_max));
    if (sb.pending[1][pixel] != fine_accepted || sb.scan_words[1][pixel] != 0) begin
      fail($sformatf("the readout reached pixel %0d before its deadline, the case is not reached",
                     pixel));
      return;
    end

    run_frames(1);
    stop_frames();
    drain_block();

    // Accepted equals delivered counts plus LOSS for every pixel, and the last pixel's LOSS is
    // its fine events of frame 0 with the clips and drops of its delivered halves
    drive_markers = 1'b0;
    cycles(50);
    reg_read("ACCEPTED", accepted);
    reg_read("DROPPED", dropped);
    if (accepted != 32'(sb.accepted))
      fail($sformatf("ACCEPTED %0d, testbench %0d", accepted, sb.accepted));
    expected = fine_accepted + sb.half_clips[0][pixel] + sb.half_clips[1][pixel] +
               sb.drops[pixel];
    read_loss(pixel, loss);
    $display("FIGURE loss_cut LOSS[%0d] %0d, expected %0d (fine events of the cut half %0d, delivered clips %0d, drops %0d); DROPPED %0d",
             pixel, loss, expected, fine_accepted, sb.half_clips[0][pixel] + sb.half_clips[1][pixel],
             sb.drops[pixel], dropped);
    if (longint'(loss) != expected)
      fail($sformatf("LOSS[%0d] %0d after the cut readout, expected %0d: %0d events of the discarded half plus %0d clipped and dropped in delivered halves",
                     pixel, loss, expected, fine_accepted,
                     sb.half_clips[0][pixel] + sb.half_clips[1][pixel] + sb.drops[pixel]));
    for (int index = 0; index < int'(Cfg.Pixels); index++) begin
      read_loss(index, loss);
      if (longint'(loss) + sb.counted[index] != sb.accepted_pixel[index])
        fail($sformatf("pixel %0d: accepted %0d, delivered counts %0d plus LOSS %0d", index,
                       sb.accepted_pixel[index], sb.counted[index], loss));
    end
    check_record_count();
  endtask

// Directed top-level tests: close targets, interrupt meeting, marker timeout, fine clipping,
// reset after a lost marker

  // Window bases of two maxima by the rule of the coarse peak search (Window bases), coded
  // here from the document so the check does not lean on the reference model
  function automatic void window_pair(int unsigned low_bin, int unsigned high_bin,
                                      output int base_low, output int base_high);
    int bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int width = fine_window_ticks();
    int top = (1 << TimeBits) - width;
    int raw_low = int'(low_bin) * bin_ticks + bin_ticks / 2 - width / 2;
    int raw_high = int'(high_bin) * bin_ticks + bin_ticks / 2 - width / 2;
    bit low_clamped = raw_low < 0;
    bit high_clamped = raw_high > top;
    base_low = low_clamped ? 0 : raw_low;
    base_high = high_clamped ? top : raw_high;
    if (base_high - base_low < width) begin
      if (low_clamped) base_high = base_low + width;
      else if (high_clamped) base_low = base_high - width;
    end
  endfunction

  // Two strong targets two coarse bins apart, in the middle of the range and at both ends
  task automatic test_two_bin();
    int unsigned pixels[3] = '{10, 20, 30};
    int unsigned peak_bins[3][2] = '{'{100, 102}, '{0, 2}, '{Cfg.CoarseBins - 3, Cfg.CoarseBins - 1}};
    int unsigned bin_ticks = (1 << TimeBits) / Cfg.CoarseBins;
    int unsigned frames_to_run = 2;
    int unsigned checked = 0;
    string path = "two_bin_cases.txt";
    void'($value$plusargs("CASES=%s", path));
    sb.case_file = $fopen(path, "w");
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 48);
    // A span of 4 keeps the three-tick pulse inside one centroid
    reg_write("FINE_SPAN", 4);
    $fdisplay(sb.case_file, "P %0d %0d %0d %0d %0d%s %0d", Cfg.CounterBits, Cfg.FineBins,
              sb.shadow.fine_k, sb.shadow.fine_scale, sb.shadow.fine_span, walk_text(),
              fine_bin_ticks());
    spad.stream = StreamPhysics;
    spad.clear_targets();
    spad.pulse_taps = '{1.0, 4.0, 1.0};
    foreach (spad.ambient_per_tick[pixel]) spad.ambient_per_tick[pixel] = 0.2 / 16384.0;
    foreach (pixels[index])
      for (int peak = 0; peak < 2; peak++)
        spad.add_target(pixels[index], real'(peak_bins[index][peak] * bin_ticks + bin_ticks / 2), 1.0);
    start_frames();
    run_frames(frames_to_run - 1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    check_pixel_totals();
    $fclose(sb.case_file);
    sb.case_file = 0;

    for (int frame = 0; frame < frames_to_run; frame++) begin
      foreach (pixels[index]) begin
        int base_low;
        int base_high;
        int key = frame * PixelsMax + pixels[index];
        window_pair(peak_bins[index][0], peak_bins[index][1], base_low, base_high);
        if (!sb.ctx_store.exists(key)) begin
          fail($sformatf("two_bin: no context for pixel %0d of frame %0d", pixels[index], frame));
          continue;
        end
        begin
          ctx_t entry = sb.ctx_store[key];
          int low = (entry.base[0] < entry.base[1]) ? entry.base[0] : entry.base[1];
          int high = (entry.base[0] < entry.base[1]) ? entry.base[1] : entry.base[0];
          $display("FIGURE two_bin frame %0d pixel %0d bins %0d and %0d: windows %0d and %0d (valid %b), expected %0d and %0d",
                   frame, pixels[index], peak_bins[index][0], peak_bins[index][1], low, high,
                   entry.win_valid, base_low, base_high);
          if (entry.win_valid != 2'b11 || low != base_low || high != base_high ||
              high - low < fine_window_ticks())
            fail($sformatf("two_bin: pixel %0d frame %0d windows %0d and %0d valid %b, expected %0d and %0d",
                           pixels[index], frame, low, high, entry.win_valid, base_low, base_high));
        end
        check_two_returns(frame, pixels[index], peak_bins[index], bin_ticks);
        checked++;
      end
    end
    if (checked != frames_to_run * 3) fail("two_bin: not every pixel was checked");
  endtask

  // The record holds two separate returns, each within four ticks of its target. The
  // double-precision model judges the ranges to 2 mm afterwards.
  task automatic check_two_returns(int frame, int unsigned pixel, int unsigned peak_bins[2],
                                   int unsigned bin_ticks);
    bit found = 0;
    for (int beat = 0; beat < sb.ring_records; beat++) begin
      record_t full = axi.memory[32'h8000_0000 + AxiAddrBits'(beat * 16)];
      rec_body_t record = full.body;
      if (record.frame != frame || record.pixel != pixel) continue;
      found = 1;
      if (!record.ret[0].valid || !record.ret[1].valid || record.ret[0].merged ||
          record.ret[1].merged) begin
        fail($sformatf("two_bin: pixel %0d frame %0d returns valid %0d/%0d merged %0d/%0d",
                       pixel, frame, record.ret[0].valid, record.ret[1].valid,
                       record.ret[0].merged, record.ret[1].merged));
        continue;
      end
      begin
        int unsigned near = (record.ret[0].range_mm < record.ret[1].range_mm) ?
                            record.ret[0].range_mm : record.ret[1].range_mm;
        int unsigned far = (record.ret[0].range_mm < record.ret[1].range_mm) ?
                           record.ret[1].range_mm : record.ret[0].range_mm;
        int unsigned expected_near = mm_of(real'(peak_bins[0] * bin_ticks + bin_ticks / 2));
        int unsigned expected_far = mm_of(real'(peak_bins[1] * bin_ticks + bin_ticks / 2));
        int unsigned tolerance = mm_of(4.0);
        $display("FIGURE two_bin frame %0d pixel %0d ranges %0d and %0d mm, targets at %0d and %0d mm",
                 frame, pixel, near, far, expected_near, expected_far);
        if (near + tolerance < expected_near || near > expected_near + tolerance ||
            far + tolerance < expected_far || far > expected_far + tolerance)
          fail($sformatf("two_bin: pixel %0d frame %0d ranges %0d and %0d mm, targets at %0d and %0d mm",
                         pixel, frame, near, far, expected_near, expected_far));
      end
    end
    if (!found) fail($sformatf("two_bin: no record of pixel %0d in frame %0d", pixel, frame));
  endtask

  // Accepted events equal delivered counts plus LOSS as the host read it, for every pixel.
  // Only the events of scans read with an error are left out.
  task automatic check_pixel_totals();
    bit [31:0] loss;
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      read_loss(pixel, loss);
      if (sb.accepted_pixel[pixel] !=
          sb.counted[pixel] + sb.loss_seen[pixel] + sb.excluded[pixel])
        fail($sformatf("pixel %0d: accepted %0d, counts %0d + LOSS %0d + in words read with an error %0d",
                       pixel, sb.accepted_pixel[pixel], sb.counted[pixel],
                       sb.loss_seen[pixel], sb.excluded[pixel]));
    end
  endtask

  // An event that meets the W1C clear of its own EVENT_STATUS bit. The bit is already set
  // by an earlier event, so only the meeting rule queues a vector: one cycle earlier the
  // event finds the bit set and the clear then wins, one cycle later the bit is clear.
  task automatic test_irq_clear();
    bit [31:0] data;
    bit [31:0] status;
    int unsigned set_latency = 0;
    reset_block();
    wait_cleared();
    spad.stream = StreamOff;
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcLaneParity);
    clear_status(32'hFFFF);
    drain_vectors();

    // Edges from the event until a read's setup phase sees the bit
    for (int unsigned offset = 1; offset < 16 && set_latency == 0; offset++) begin
      longint unsigned event_cycle = cycle + 30;
      bad_event_cycle = event_cycle;
      read_at(event_cycle + offset, "EVENT_STATUS", data);
      if (data[RefSrcLaneParity]) set_latency = offset;
      cycles(10);
      clear_status(32'hFFFF);
      drain_vectors();
    end
    $display("FIGURE irq_clear event to EVENT_STATUS read %0d cycles", set_latency);
    if (set_latency == 0) begin
      fail("EVENT_STATUS never showed the parity event");
      return;
    end

    // A write takes effect at the edge that ends its access phase, one after its setup
    // phase; the event sets the bit at the edge before the read that first sees it
    for (int shift = -1; shift <= 1; shift++) begin
      longint unsigned setup_at;
      bit expect_set = (shift >= 0);
      clear_status(32'hFFFF);
      parity_event_at(cycle + 3);
      cycles(10);
      drain_vectors();
      setup_at = cycle + 30;
      bad_event_cycle = setup_at + 2 - set_latency + shift;
      write_at(setup_at, "EVENT_STATUS", 32'h1 << RefSrcLaneParity);
      cycles(10);
      reg_read("EVENT_STATUS", status);
      reg_read("IRQ_VECTOR", data);
      $display("FIGURE irq_clear event %0d cycles from its W1C: EVENT_STATUS bit %0d vector 0x%08h",
               shift, status[RefSrcLaneParity], data);
      if (expect_set &&
          (!status[RefSrcLaneParity] || data != bmb_ref_pkg::ref_irq_vector(RefSrcLaneParity)))
        fail($sformatf("event %0d cycles from its own W1C clear: bit %0d vector 0x%08h, expected bit 1 and a vector",
                       shift, status[RefSrcLaneParity], data));
      if (!expect_set && (status[RefSrcLaneParity] || data[31]))
        fail($sformatf("event one cycle before its W1C clear: bit %0d vector 0x%08h, expected bit 0 and no vector",
                       status[RefSrcLaneParity], data));
    end
    clear_status(32'hFFFF);
    drain_vectors();
    reg_write("EVENT_ENABLE", 32'hFFFF);
  endtask

  // Markers stop at coarse shot 5 of the first frame. The frame must end at MARKER_TIMEOUT,
  // and once CTRL.ENABLE is cleared the block must go idle after the clear of half 0.
  task automatic test_marker_timeout();
    localparam int unsigned Timeout = 2000;
    localparam int unsigned StopShot = 5;
    // Events are held off around the expected edge so its exact cycle is not judged
    localparam int unsigned Guard = 16;
    // The drain waits four quiet cycles behind the ingress and accumulator pipelines, and
    // half 0 is then emptied in at most 2,600 cycles on an idle port (Frame sequencer, Abort)
    localparam int unsigned DrainCycles = 64;
    localparam int unsigned ClearCycles = 2600;
    longint unsigned last_marker;
    longint unsigned idle_at = 0;
    longint unsigned irq_at = 0;
    bit [31:0] data;
    bit [31:0] status;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("MARKER_TIMEOUT", Timeout);
    spad.stream = StreamUniform;
    start_frames();
    while (!(sb.frames.running && sb.frames.phase == PhaseCoarse && sb.frames.index == StopShot))
      @(negedge clk);
    last_marker = cycle;
    drive_markers = 1'b0;
    $display("markers stop after coarse shot %0d of frame %0d at cycle %0d", StopShot,
             sb.frames.frame, last_marker);

    fork
      begin
        while (!tb_if.irq) @(negedge clk);
        irq_at = cycle;
      end
    join_none
    read_at(last_marker + Timeout - 100, "EVENT_STATUS", data);
    if (data[RefSrcMarkerTimeout]) fail("MARKER_TIMEOUT raised 100 cycles before the timeout");
    while (cycle + 1 < last_marker + Timeout - Guard) @(negedge clk);
    spad.stream = StreamOff;
    while (cycle < last_marker + Timeout) @(negedge clk);
    sb.frames.timeout_abort();
    while (cycle + 1 < last_marker + Timeout + Guard) @(negedge clk);
    spad.stream = StreamUniform;

    stop_frames();
    for (int tries = 0; tries < 2000 && idle_at == 0; tries++) begin
      reg_read("STATUS", status);
      if (status[0]) idle_at = apb.last_setup_cycle;
    end
    begin
      longint unsigned bound = Timeout + DrainCycles + ClearCycles;
      $display("FIGURE marker_timeout STATUS.IDLE %0d cycles after the last marker (bound %0d)",
               idle_at - last_marker, bound);
      if (idle_at == 0) fail("STATUS.IDLE never set after the marker timeout");
      else if (idle_at - last_marker > bound)
        fail($sformatf("STATUS.IDLE %0d cycles after the last marker, bound %0d",
                       idle_at - last_marker, bound));
    end
    if (status[3:2] != PhaseIdle) fail($sformatf("STATUS 0x%08h after the timeout", status));
    $display("FIGURE marker_timeout irq_o rose %0d cycles after the last marker (MARKER_TIMEOUT %0d)",
             irq_at - last_marker, Timeout);
    // Only an early interrupt or none is judged; the event to irq_o latency is not specified
    if (irq_at == 0 || irq_at < last_marker + Timeout - Guard)
      fail($sformatf("irq_o rose at cycle %0d, the last marker was at %0d", irq_at, last_marker));
    if (!tb_if.irq) fail("irq_o low after the marker timeout");
    reg_read("EVENT_STATUS", data);
    $display("FIGURE marker_timeout EVENT_STATUS 0x%04h", data[15:0]);
    if (!data[RefSrcMarkerTimeout]) fail("EVENT_STATUS.MARKER_TIMEOUT not set");
    expect_vectors('{RefSrcMarkerTimeout});
    clear_status(32'hFFFF);

    // The block must run ordinary frames afterwards
    spad.stream = StreamPhysics;
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    // The timed-out frame is aborted, so each of its pixels gets one record with cause
    // sequence (Interface specification, Aborted frames and watchdogs)
    $display("FIGURE marker_timeout records with cause sequence for the timed-out frame %0d",
             sb.sequence_records.exists(0) ? sb.sequence_records[0] : 0);
    if (!sb.sequence_records.exists(0) || sb.sequence_records[0] != Cfg.Pixels)
      fail("the timed-out frame 0 does not have one record with cause sequence per pixel");
    if (sb.ring_records != longint'((sb.frames.done_frames.size() + 1) * Cfg.Pixels) ||
        sb.frames.done_frames.size() != 2 || sb.frames.aborted_frames.size() != 1)
      fail($sformatf("%0d records for %0d finished frames and the timed-out one", sb.ring_records,
                     sb.frames.done_frames.size()));
  endtask

  // Two events every cycle into one fine bin of one pixel through a whole fine phase. The
  // coarse phase gets the same stream, so the window is placed on that bin, and the bin is
  // the one past the middle of the window (bin 65 at tick 4321 in the default build).
  task automatic test_clip_fine();
    localparam int unsigned ClipPixel = 9;
    int unsigned clip_time = window_base_of(4321) + fine_window_ticks() / 2 + 1;
    int unsigned fine_shots = 1200;
    bit [31:0] loss;
    void'($value$plusargs("FINE_SHOTS=%d", fine_shots));
    reset_block();
    wait_cleared();
    setup_block(64, 16, fine_shots);
    spad.fixed_pixel = ClipPixel;
    spad.fixed_time = clip_time;
    spad.stream = StreamOneBin;
    start_frames();
    while (sb.frames.phase != PhaseFine) cycles(256);
    // Only this frame runs
    stop_frames();
    run_frames(1);
    spad.stream = StreamOff;
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    read_loss(ClipPixel, loss);
    $display("FIGURE clip_fine pixel %0d accepted %0d counts %0d LOSS %0d clipped coarse %0d fine %0d dropped %0d",
             ClipPixel, sb.accepted_pixel[ClipPixel], sb.counted[ClipPixel],
             sb.loss_seen[ClipPixel],
             sb.half_clips[0][ClipPixel], sb.half_clips[1][ClipPixel], sb.drops[ClipPixel]);
    if (sb.half_clips[1][ClipPixel] <= (longint'(1) << 20))
      fail($sformatf("fine phase clipped %0d increments, the test needs more than 2^20",
                     sb.half_clips[1][ClipPixel]));
  endtask

  // Reset in the fine phase, in the shot whose marker was lost. Events on both lanes in the
  // two edges of the internal reset and in the first cycle after it, and a read in that
  // cycle; then ordinary frames.
  task automatic test_reset_fine_lost_marker();
    bit [31:0] data;
    bit slverr;
    longint unsigned release_edge;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    while (sb.frames.phase != PhaseFine) cycles(16);
    wait_shots(2);
    // The next marker is lost, and reset comes two cycles after its slot
    markers.lose_next = 1;
    @(posedge clk);
    if (markers.lose_next != 0) fail("lost marker was not due at this edge");
    spad.stream = StreamUniform;
    repeat (2) @(negedge clk);
    cover_counts.reset_in_phase[PhaseFine]++;
    $display("reset in the fine phase of frame %0d, in the shot of a lost marker, at cycle %0d",
             sb.frames.frame, cycle);
    tb_if.rst_n = 1'b0;
    drive_markers = 1'b0;
    repeat (4) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    spad.stream = StreamOff;
    directed_lanes[cycle+2] = '1;
    directed_lanes[cycle+3] = '1;
    directed_lanes[cycle+4] = '1;
    @(negedge clk);
    tb_if.rst_n = 1'b1;
    release_edge = cycle;
    sync_before(release_edge + 3);
    apb.transfer(1'b0, reg_addr("COARSE_SHOTS", 0), 32'h0, 4'h0, data, slverr, 1'b1);
    $display("FIGURE reset_fine_lost_marker read in the first cycle after reset: COARSE_SHOTS %0d PSLVERR %0d",
             data, slverr);
    if (apb.last_setup_cycle != release_edge + 3)
      fail($sformatf("read setup phase at edge %0d, release at %0d", apb.last_setup_cycle,
                     release_edge));
    if (data != 400 || slverr)
      fail($sformatf("COARSE_SHOTS %0d PSLVERR %0d in the first cycle after reset, expected 400 and 0",
                     data, slverr));
    cycles(20);
    begin
      bit [31:0] rejected;
      bit [31:0] accepted;
      reg_read("REJ_PHASE", rejected);
      reg_read("ACCEPTED", accepted);
      $display("FIGURE reset_fine_lost_marker events at the three edges after release: REJ_PHASE %0d ACCEPTED %0d",
               rejected, accepted);
      if (rejected != Lanes || accepted != 0)
        fail($sformatf("events in reset and the first cycle after it: REJ_PHASE %0d ACCEPTED %0d, expected %0d and 0",
                       rejected, accepted, Lanes));
    end
    wait_cleared();

    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    sb.expect_no_cause = 1'b1;
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_pixel_totals();
    check_record_count();
    begin
      bit [31:0] lost;
      bit [31:0] degraded;
      reg_read("SHOTS_LOST", lost);
      reg_read("DEGRADED_FRAMES", degraded);
      $display("FIGURE reset_fine_lost_marker after reset: records %0d SHOTS_LOST %0d DEGRADED_FRAMES %0d",
               sb.ring_records, lost, degraded);
      if (lost != 0 || degraded != 0)
        fail($sformatf("SHOTS_LOST %0d and DEGRADED_FRAMES %0d after reset, expected 0", lost,
                       degraded));
      if (sb.ring_records == 0) fail("no records after reset");
    end
  endtask

// Sequences shared by the top-level tests

  task automatic fail(string text);
    failures++;
    $display("TB ERROR: %s", text);
  endtask

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Reset asserted at a falling edge, so rst_ni never moves with the clock
  task automatic reset_block(int unsigned hold = 5);
    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    tb_if.rst_n = 1'b1;
  endtask

  task automatic wait_status(bit [31:0] mask, bit [31:0] value, int unsigned limit,
                             string what);
    bit [31:0] data;
    for (int unsigned tries = 0; tries < limit; tries++) begin
      reg_read("STATUS", data);
      if ((data & mask) == value) return;
      cycles(64);
    end
    fail($sformatf("%s not reached (STATUS 0x%08h)", what, data));
  endtask

  task automatic wait_cleared();
    wait_status(StatusCleared, StatusCleared, 2000, "STATUS.CLEARED");
  endtask

  task automatic wait_idle(int unsigned limit = 40000);
    wait_status(StatusIdle, StatusIdle, limit, "STATUS.IDLE");
  endtask

  // Short frames, ring, calibration and thresholds for a test
  task automatic setup_block(int unsigned coarse_shots, int unsigned gap_shots,
                             int unsigned fine_shots, int unsigned shot_period = 1125);
    markers.period = shot_period;
    reg_write("COARSE_SHOTS", coarse_shots);
    reg_write("GAP_SHOTS", gap_shots);
    reg_write("FINE_SHOTS", fine_shots);
    reg_write("SEQ_LIMIT", 64);
    reg_write("PEAK_K", 8'd64);
    reg_write("TAPS", {8'd1, 8'd5, 8'd8, 8'd2});
    reg_write("FINE_K", 8'd48);
    // Background per fine bin over ambient per coarse bin: fine shots over coarse shots
    // times one fine bin over one coarse bin
    reg_write("FINE_SCALE", (fine_shots * fine_bin_ticks() * 65536) /
                            (coarse_shots * ((1 << TimeBits) / Cfg.CoarseBins)));
    reg_write("FINE_SPAN", 2);
    reg_write("RING_BASE", 32'h8000_0000);
    reg_write("RING_SIZE", 10);
    reg_write("RING_LEVEL", 256);
    reg_write("EVENT_ENABLE", 32'hFFFF);
    reg_write("RING_CTRL", RingCtrlEnable);
  endtask

  // Host side of the ring: checks RING_WPTR against the OKAY responses, then consumes
  task automatic host_consumer();
    bit [31:0] wptr;
    while (host_running) begin
      cycles(host_poll_cycles + $urandom_range(host_poll_cycles));
      if (!host_running) break;
      if (host_paused) continue;
      reg_read("RING_WPTR", wptr);
      if (wptr > axi.wptr_records)
        fail($sformatf("RING_WPTR %0d ahead of the %0d records with OKAY responses", wptr,
                       axi.wptr_records));
      if (host_consumes) reg_write("RING_RPTR", wptr);
    end
  endtask

  task automatic start_frames();
    if (!host_running) begin
      host_running = 1'b1;
      fork
        host_consumer();
      join_none
    end
    reg_write("CTRL", CtrlEnable);
    sb.frames.enable = 1'b1;
    drive_markers = 1'b1;
  endtask

  task automatic stop_frames();
    reg_write("CTRL", 32'h0);
    sb.frames.enable = 1'b0;
  endtask

  // Runs until the frame tracker has seen the given number of finished frames
  task automatic run_frames(int unsigned count);
    int unsigned target = sb.frames.done_frames.size() + count;
    while (sb.frames.done_frames.size() < target) cycles(256);
  endtask

  // Lets the last frame's tail run, then waits for the ring to settle
  task automatic drain_block();
    bit [31:0] sent;
    bit [31:0] wptr;
    wait_idle();
    for (int unsigned tries = 0; tries < 200; tries++) begin
      cycles(256);
      if (axi.outstanding == 0 && axi.address_queue.size() == 0) break;
    end
    cycles(5000);
  endtask

  // Invariant 1 over the whole run, ring pointer and ingress counters
  // Records dropped for their age at commit, as read by the last final_checks
  int unsigned ring_dropped_age;

  task automatic final_checks(bit zero_loss);
    bit [31:0] data;
    longint loss_total = 0;
    longint drop_total = 0;
    int unsigned trusted_loss_pixels = 0;
    int unsigned trusted_loss_exact = 0;
    longint excluded_total = 0;
    // Counters lag the ports by a few cycles, so the stimulus stops before they are read
    drive_markers = 1'b0;
    spad.stream = StreamOff;
    cycles(50);
    sb.settle_stopped();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      longint loss;
      read_loss(pixel, data);
      loss = longint'(data);
      loss_total += loss;
      drop_total += sb.drops[pixel];
      excluded_total += sb.excluded[pixel];
      if (loss != sb.clip_reported[pixel] + sb.drops[pixel])
        fail($sformatf("invariant 1: pixel %0d LOSS %0d, loss reports %0d + dropped %0d (accepted %0d, counted %0d)",
                       pixel, loss, sb.clip_reported[pixel], sb.drops[pixel],
                       sb.accepted_pixel[pixel], sb.counted[pixel]));
      // The host's view: delivered counts plus LOSS, leaving out only scans read with an
      // error
      if (sb.accepted_pixel[pixel] != sb.counted[pixel] + loss + sb.excluded[pixel])
        fail($sformatf("invariant 1: pixel %0d accepted %0d, delivered counts %0d + LOSS %0d + in words read with an error %0d",
                       pixel, sb.accepted_pixel[pixel], sb.counted[pixel], loss,
                       sb.excluded[pixel]));
      if (zero_loss && sb.drops[pixel] != 0)
        fail($sformatf("pixel %0d dropped %0d events", pixel, sb.drops[pixel]));
      if (sb.check_trusted_loss) begin
        trusted_loss_pixels++;
        if (loss != sb.trusted_clip[pixel] + sb.drops[pixel])
          fail($sformatf("trusted loss: pixel %0d LOSS %0d, its clean words clipped %0d and it dropped %0d",
                         pixel, loss, sb.trusted_clip[pixel], sb.drops[pixel]));
        else trusted_loss_exact++;
      end
    end
    if (sb.check_trusted_loss)
      $display("FIGURE trusted loss: LOSS exact for %0d of %0d pixels (%0d flagged pixel scans)",
               trusted_loss_exact, trusted_loss_pixels, sb.flagged_pixels);
    reg_read("ACCEPTED", data);
    if (data != 32'(sb.accepted)) fail($sformatf("ACCEPTED %0d, testbench %0d", data, sb.accepted));
    reg_read("REJ_PARITY", data);
    if (data != 32'(sb.rejects[RejParity])) fail($sformatf("REJ_PARITY %0d, testbench %0d", data, sb.rejects[RejParity]));
    reg_read("REJ_PIXEL", data);
    if (data != 32'(sb.rejects[RejPixel])) fail($sformatf("REJ_PIXEL %0d, testbench %0d", data, sb.rejects[RejPixel]));
    reg_read("REJ_WINDOW", data);
    if (data != 32'(sb.rejects[RejWindow])) fail($sformatf("REJ_WINDOW %0d, testbench %0d", data, sb.rejects[RejWindow]));
    reg_read("REJ_PHASE", data);
    if (data != 32'(sb.rejects[RejPhase])) fail($sformatf("REJ_PHASE %0d, testbench %0d", data, sb.rejects[RejPhase]));
    reg_read("REJ_FINE", data);
    if (data != 32'(sb.rejects[RejFine])) fail($sformatf("REJ_FINE %0d, testbench %0d", data, sb.rejects[RejFine]));
    reg_read("DROPPED", data);
    if (data != 32'(drop_total)) fail($sformatf("DROPPED %0d, testbench %0d", data, drop_total));
    host_running = 1'b0;
    reg_read("RING_WPTR", data);
    if (data != 32'(axi.wptr_records))
      fail($sformatf("RING_WPTR %0d, records with OKAY up to the first error %0d", data,
                     axi.wptr_records));
    reg_read("RING_SENT", data);
    if (data != 32'(axi.okay_records))
      fail($sformatf("RING_SENT %0d, records with OKAY %0d", data, axi.okay_records));
    begin
      bit [31:0] full;
      bit [31:0] fifo;
      bit [31:0] age;
      reg_read("RING_DROP_FULL", full);
      reg_read("RING_DROP_FIFO", fifo);
      reg_read("RING_DROP_AGE", age);
      ring_dropped_age = age;
      $display("FIGURE ring records %0d dropped_full %0d dropped_fifo %0d dropped_age %0d",
               sb.ring_records, full, fifo, age);
      if (longint'(full) + longint'(fifo) + longint'(age) != sb.ring_skipped + sb.res_queue.size())
        fail($sformatf("ring drop counters %0d + %0d + %0d, records produced but not in the ring %0d",
                       full, fifo, age, sb.ring_skipped + sb.res_queue.size()));
    end
    $display("FIGURE accepted %0d counted_plus_loss %0d loss %0d dropped %0d in_error_words %0d loss_reads %0d nonzero %0d stopped_reports %0d",
             sb.accepted, count_total() + loss_total, loss_total, drop_total, excluded_total,
             sb.loss_reads, sb.loss_reads_nonzero, sb.stopped_reports);
    reg_read("EVENT_STATUS", data);
    $display("COVER rejects parity %0d pixel %0d window %0d phase %0d fine %0d event_status 0x%04h",
             sb.rejects[RejParity], sb.rejects[RejPixel], sb.rejects[RejWindow],
             sb.rejects[RejPhase], sb.rejects[RejFine], data[15:0]);
  endtask

  function automatic longint count_total();
    longint total = 0;
    foreach (sb.counted[pixel]) total += sb.counted[pixel];
    return total;
  endfunction

  task automatic finish_test();
    int unsigned testbench = failures + host.errors;
    int unsigned total = testbench + sb.errors + axi.violations + apb.errors;
    $display("FIGURE cycles %0d scanned_pixels %0d ctx_checked %0d records %0d checked %0d ring %0d ring_skipped %0d",
             cycle, sb.scanned_pixels, sb.ctx_checked, sb.res_count, sb.res_checked,
             sb.ring_records, sb.ring_skipped);
    $display("COVER scan_stalls %0d res_stalls %0d aw_stalls %0d w_stalls %0d b_stalls %0d peak_outstanding %0d bursts_to_4k %0d bursts_to_ring_end %0d lane_merge %0d",
             cover_counts.scan_stalls, cover_counts.res_stalls, axi.stall_aw, axi.stall_w,
             axi.stall_b, axi.peak_outstanding, axi.bursts_at_4k_end, axi.bursts_at_ring_end,
             cover_counts.lane_merge_cycles);
    $display("COVER resets in idle %0d coarse %0d gap %0d fine %0d; scan words %0d; ctx entries %0d with a window %0d; events discarded at shot end %0d",
             cover_counts.reset_in_phase[PhaseIdle], cover_counts.reset_in_phase[PhaseCoarse],
             cover_counts.reset_in_phase[PhaseGap], cover_counts.reset_in_phase[PhaseFine],
             cover_counts.scan_words, cover_counts.ctx_entries, sb.ctx_windows, spad.overrun);
    $display("COVER events in the marker cycle at coarse start %0d gap start %0d fine start %0d frame end %0d",
             cover_counts.boundary_events[PhaseCoarse], cover_counts.boundary_events[PhaseGap],
             cover_counts.boundary_events[PhaseFine], cover_counts.boundary_events[PhaseIdle]);
    if (total == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s (%0d errors: testbench %0d, scoreboard %0d, AXI %0d, APB %0d)", test_name,
               total, testbench, sb.errors, axi.violations, apb.errors);
      $fatal(1, "test failed");
    end
    $finish;
  endtask

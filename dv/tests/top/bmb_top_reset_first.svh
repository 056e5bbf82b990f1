// Power-up from a random state and one reset in mid-traffic

  // Outputs watched through the whole test, sampled a quarter period after each rising edge
  bit reset_watch;
  int unsigned reset_watch_edges;
  int unsigned reset_watch_errors;

  // The delay is taken only while the watch is on, because it adds a time step to every cycle
  always @(posedge clk) begin
    if (reset_watch) #(HalfPeriod / 2);
    if (reset_watch) begin
      if (!tb_if.rst_n) begin
        reset_watch_edges++;
        if (tb_if.awvalid || tb_if.wvalid || tb_if.bready || tb_if.pready || tb_if.pslverr ||
            tb_if.irq) begin
          reset_watch_errors++;
          fail($sformatf("edge %0d with rst_ni low: AWVALID %0d WVALID %0d BREADY %0d PREADY %0d PSLVERR %0d irq_o %0d",
                         cycle, tb_if.awvalid, tb_if.wvalid, tb_if.bready, tb_if.pready,
                         tb_if.pslverr, tb_if.irq));
        end
      end
      // No source is raised in this test, and a burst needs a record behind it
      if (tb_if.irq) begin
        reset_watch_errors++;
        fail($sformatf("irq_o high at edge %0d, no interrupt source was raised", cycle));
      end
      if (tb_if.rst_n && (tb_if.awvalid || tb_if.wvalid) && sb.res_count == 0) begin
        reset_watch_errors++;
        fail($sformatf("AXI request at edge %0d before any record since reset", cycle));
      end
    end
  end

  // Ports right after a release: a read and an event in the first cycle, counters and STATUS
  task automatic after_release(longint unsigned release_edge);
    bit [31:0] data;
    bit slverr;
    longint unsigned cleared_at;
    string zero_after_reset[$] = '{"ACCEPTED", "DROPPED", "REJ_PARITY", "REJ_PIXEL", "REJ_WINDOW",
                                   "REJ_FINE", "MARKER_PARITY", "SHOTS_LOST", "FRAMES",
                                   "DEGRADED_FRAMES", "TURNAROUND", "DEADLINE_MISSES",
                                   "ECC_CORRECTED", "ECC_UNCORRECTABLE", "RING_WPTR",
                                   "RING_RPTR", "RING_SENT", "RING_DROP_FULL",
                                   "RING_DROP_FIFO", "IRQ_STATUS", "EVENT_STATUS", "IRQ_VECTOR"};

    // A read whose setup phase is the first cycle after reset takes two cycles
    sync_before(release_edge + 3);
    apb.transfer(1'b0, reg_addr("COARSE_SHOTS", 0), 32'h0, 4'h0, data, slverr, 1'b1);
    $display("FIGURE reset_first read in the first cycle after reset: setup at release + %0d, PREADY at release + %0d, COARSE_SHOTS %0d PSLVERR %0d",
             apb.last_setup_cycle - release_edge, cycle - release_edge, data, slverr);
    if (apb.last_setup_cycle != release_edge + 3)
      fail($sformatf("read setup phase at edge %0d, release at %0d", apb.last_setup_cycle,
                     release_edge));
    if (cycle != release_edge + 4)
      fail($sformatf("read in the first cycle after reset ended at release + %0d, expected + 4",
                     cycle - release_edge));
    if (data != 400 || slverr)
      fail($sformatf("COARSE_SHOTS %0d PSLVERR %0d in the first cycle after reset, expected 400 and 0",
                     data, slverr));

    // Nothing ran: idle phase, frame 0, power-up clear still going, every counter zero
    reg_read("STATUS", data);
    $display("FIGURE reset_first STATUS 0x%08h at release + %0d", data, cycle - release_edge);
    if (data != 0) fail($sformatf("STATUS 0x%08h right after reset, expected 0", data));
    foreach (zero_after_reset[index]) begin
      reg_read(zero_after_reset[index], data);
      if (data != 0)
        fail($sformatf("%s reads 0x%08h right after reset, expected 0", zero_after_reset[index],
                       data));
    end
    for (int pixel = 0; pixel < Cfg.Pixels; pixel += 1 + $urandom_range(6)) begin
      read_loss(pixel, data);
      if (data != 0) fail($sformatf("LOSS[%0d] reads %0d right after reset", pixel, data));
    end

    // Only the event pair in the first cycle counts, rejected as outside a phase
    reg_read("REJ_PHASE", data);
    $display("FIGURE reset_first events at the three edges after release: REJ_PHASE %0d", data);
    if (data != Lanes)
      fail($sformatf("events in reset and the first cycle after it: REJ_PHASE %0d, expected %0d",
                     data, Lanes));

    // The power-up clear of both halves takes 2,048 cycles after a drain of four
    read_at(release_edge + 1800, "STATUS", data);
    if (data[1:0] != 2'b00)
      fail($sformatf("STATUS 0x%08h 1,800 cycles after reset, the power-up clear must still run",
                     data));
    cleared_at = 0;
    while (cycle < release_edge + 2600) begin
      reg_read("STATUS", data);
      if (data[1]) begin
        cleared_at = cycle;
        break;
      end
      cycles(8);
    end
    $display("FIGURE reset_first STATUS.CLEARED seen at release + %0d", cleared_at - release_edge);
    if (cleared_at == 0 || cleared_at > release_edge + 2048 + 4 + 64)
      fail($sformatf("STATUS.CLEARED not set within 2,116 cycles of reset (STATUS 0x%08h)", data));
    // IDLE is registered after CLEARED, so the read that first sees CLEARED may miss it
    reg_read("STATUS", data);
    if (data != (StatusIdle | StatusCleared))
      fail($sformatf("STATUS 0x%08h after the power-up clear, expected IDLE and CLEARED", data));
  endtask

  // Reset released at a falling edge, with events on both lanes at the two edges that end the
  // internal reset and at the first edge after it
  task automatic release_reset(output longint unsigned release_edge);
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
  endtask

  // Two frames after a reset: the first estimates nothing, the second brings its records
  task automatic first_two_frames();
    int unsigned first_frame;
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    while (sb.frames.started == 0) @(posedge clk);
    first_frame = sb.frames.frame;
    if (first_frame != 0) fail($sformatf("first frame after reset numbered %0d", first_frame));
    // Checked every cycle, because the first frame's estimation starts with the second frame
    // and a burst may follow its first record within a few tens of cycles
    while (sb.frames.started < 2) begin
      if (sb.res_count != 0 || axi.okay_records != 0)
        fail($sformatf("%0d records, %0d acknowledged in the ring, during the first frame after reset",
                       sb.res_count, axi.okay_records));
      cycles(1);
    end

    // The second frame's coarse phase holds the first frame's estimation. Its last record
    // can still be on its way to the result store at the gap start.
    while (sb.frames.phase != PhaseGap) cycles(64);
    cycles(200);
    $display("FIGURE reset_first records by the gap of the second frame %0d, frames %0d", sb.res_count,
             sb.frames.started);
    if (sb.res_count != Cfg.Pixels || sb.next_pixel.size() != 1 || !sb.next_pixel.exists(0))
      fail($sformatf("%0d records by the gap of the second frame, expected %0d of frame 0",
                     sb.res_count, Cfg.Pixels));
  endtask

  task automatic test_reset_first();
    longint unsigned release_edge;
    int unsigned hold;
    sb.expect_no_cause = 1'b1;
    reset_watch = 1'b1;

    // Power-up: rst_ni has been low since before the first edge, events on both lanes
    spad.stream = StreamUniform;
    hold = 2 + $urandom_range(30);
    $display("FIGURE reset_first power-up reset held %0d cycles", hold);
    repeat (hold) @(negedge clk);
    release_reset(release_edge);
    after_release(release_edge);
    // Runs from further random states stop after the power-up clear
    if ($test$plusargs("POWER_UP_ONLY")) begin
      final_checks(1'b1);
      $display("FIGURE reset_first edges with rst_ni low checked %0d, errors %0d",
               reset_watch_edges, reset_watch_errors);
      return;
    end
    first_two_frames();

    // Once more in mid-traffic: the second frame's estimation runs, bursts are out. The host
    // pauses first, so no transfer of its own holds the bus at the release.
    host_paused = 1'b1;
    cycles(10);
    drive_markers = 1'b0;
    spad.stream = StreamUniform;
    hold = 1 + $urandom_range(30);
    $display("FIGURE reset_first reset in mid-traffic held %0d cycles at cycle %0d, %0d records out",
             hold, cycle, sb.res_count);
    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    release_reset(release_edge);
    after_release(release_edge);
    host_paused = 1'b0;
    first_two_frames();

    stop_frames();
    drain_block();
    final_checks(1'b1);
    $display("FIGURE reset_first edges with rst_ni low checked %0d, errors %0d", reset_watch_edges,
             reset_watch_errors);
    if (reset_watch_edges < 3) fail("fewer than three edges with rst_ni low were checked");
  endtask

// Top-level testbench of bmb_tcspc
`timescale 1ps / 1ps

module bmb_tb_top;
  import bmb_pkg::*;
  import bmb_tb_pkg::*;
  // Interrupt source codes of the model, for the tests' expected vectors and status bits. They
  // are imported by name, because a wildcard import would clash with bmb_tb_pkg (rej_e).
  import bmb_ref_pkg::RefSrcRingThreshold, bmb_ref_pkg::RefSrcRingOverflow,
         bmb_ref_pkg::RefSrcResultOverflow, bmb_ref_pkg::RefSrcLaneDrop,
         bmb_ref_pkg::RefSrcRingError, bmb_ref_pkg::RefSrcLaneParity,
         bmb_ref_pkg::RefSrcMarkerParity, bmb_ref_pkg::RefSrcSeqGap, bmb_ref_pkg::RefSrcFrameAbort,
         bmb_ref_pkg::RefSrcEccUncorrectable, bmb_ref_pkg::RefSrcDeadline,
         bmb_ref_pkg::RefSrcWatchdog, bmb_ref_pkg::RefSrcMarkerTimeout,
         bmb_ref_pkg::RefSrcEccCorrected, bmb_ref_pkg::RefSrcTableError,
         bmb_ref_pkg::RefSrcSelfTest;

  parameter int unsigned Build = 0;
  localparam bmb_cfg_t Cfg = build_cfg(Build);
  // 450 MHz
  localparam int unsigned HalfPeriod = 1111;

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  bmb_tb_if tb_if (.clk(clk));

  // A gate-level netlist has its build fixed by synthesis and no parameters left
`ifdef BMB_GATE_NETLIST
  bmb_tcspc u_dut (
`else
  bmb_tcspc #(
    .Cfg(Cfg)
  ) u_dut (
`endif
    .clk_i          (clk),
    .rst_ni         (tb_if.rst_n),
    .ev_valid_i     (tb_if.ev_valid),
    .ev_pixel_i     (tb_if.ev_pixel),
    .ev_time_i      (tb_if.ev_time),
    .ev_parity_i    (tb_if.ev_parity),
    .mk_valid_i     (tb_if.mk_valid),
    .mk_seq_i       (tb_if.mk_seq),
    .mk_parity_i    (tb_if.mk_parity),
    .m_axi_awid_o   (tb_if.awid),
    .m_axi_awaddr_o (tb_if.awaddr),
    .m_axi_awlen_o  (tb_if.awlen),
    .m_axi_awsize_o (tb_if.awsize),
    .m_axi_awburst_o(tb_if.awburst),
    .m_axi_awlock_o (tb_if.awlock),
    .m_axi_awcache_o(tb_if.awcache),
    .m_axi_awprot_o (tb_if.awprot),
    .m_axi_awqos_o  (tb_if.awqos),
    .m_axi_awvalid_o(tb_if.awvalid),
    .m_axi_awready_i(tb_if.awready),
    .m_axi_wdata_o  (tb_if.wdata),
    .m_axi_wstrb_o  (tb_if.wstrb),
    .m_axi_wlast_o  (tb_if.wlast),
    .m_axi_wvalid_o (tb_if.wvalid),
    .m_axi_wready_i (tb_if.wready),
    .m_axi_bid_i    (tb_if.bid),
    .m_axi_bresp_i  (tb_if.bresp),
    .m_axi_bvalid_i (tb_if.bvalid),
    .m_axi_bready_o (tb_if.bready),
    .psel_i         (tb_if.psel),
    .penable_i      (tb_if.penable),
    .pwrite_i       (tb_if.pwrite),
    .paddr_i        (tb_if.paddr),
    .pwdata_i       (tb_if.pwdata),
    .pstrb_i        (tb_if.pstrb),
    .pprot_i        (tb_if.pprot),
    .prdata_o       (tb_if.prdata),
    .pready_o       (tb_if.pready),
    .pslverr_o      (tb_if.pslverr),
    .irq_o          (tb_if.irq)
  );

  // Monitors on the unit channels and the macro hooks need the RTL's hierarchy
`ifndef BMB_GATE
  bind bmb_tcspc bmb_tb_chan_mon u_tb_chan_mon (
    .clk_i     (clk_i),
    .rst_n     (rst_n),
    .scan_valid(scan_valid),
    .scan      (scan),
    .scan_ready(scan_ready),
    .clip_valid(clip_valid),
    .clip      (clip),
    .ctx_valid (ctx_valid),
    .ctx       (ctx),
    .res_valid (res_valid),
    .res       (res.body),
    .res_ready (res_ready)
  );

  bind bmb_tcspc bmb_tb_table_mon u_tb_table_mon (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .res_valid(res_valid),
    .res      (res),
    .res_ready(res_ready),
    .awvalid  (m_axi_awvalid_o),
    .awready  (m_axi_awready_i),
    .awlen    (m_axi_awlen_o),
    .wvalid   (m_axi_wvalid_o),
    .wready   (m_axi_wready_i),
    .wdata    (m_axi_wdata_o)
  );

  bind fakeram7_128x64 bmb_tb_ram_hook u_tb_ram_hook ();

  bind bmb_tcspc bmb_tb_cover #(
    .Cfg(Cfg)
  ) u_tb_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rst_n     (rst_n),
    .clip_valid(clip_valid),
    .clip      (clip),
    .res_valid (res_valid),
    .res       (res),
    .res_ready (res_ready)
  );
`endif

  // Environment
  bmb_tb_spad    spad;
  bmb_tb_marker  markers;
  bmb_tb_apb     apb;
  bmb_tb_axi_mem axi;
  bmb_tb_sb      sb;
  bmb_tb_cover   cover_counts;
  bmb_tb_regmap  regs;
  bmb_tb_host    host;

  string test_name;
  int unsigned seed;
  longint unsigned cycle;
  longint unsigned watchdog_cycles = 4_000_000;
  int unsigned failures;
  bit drive_markers;
  int unsigned shot_cycle;
  int unsigned edges_since_release;
  longint unsigned bad_event_cycle;
  bit [Lanes-1:0] directed_lanes[longint unsigned];
  localparam int unsigned DirectedPixel = 3;
  localparam int unsigned DirectedTime = 100;
  bit host_running;
  bit host_consumes = 1'b1;
  bit host_paused;
  int unsigned host_poll_cycles = 2000;
  int unsigned plan_marker[$];
  stream_e plan_streams[$];
  int unsigned plan_strides[$];

  `include "bmb_tb_regs.svh"
  `include "bmb_tb_util.svh"

  // Marker and event lanes, driven at the falling edge
  always @(negedge clk) begin
    tb_event_t lane_event[Lanes];
    int unsigned count;
    bit [SeqBits-1:0] seq;
    bit parity;
    tb_if.mk_valid = 1'b0;
    tb_if.ev_valid = '0;
    if (spad != null) begin
      if (drive_markers && shot_cycle == 0) begin
        // Planned stream changes take effect with the marker, so they own whole shots
        while (plan_marker.size() > 0 && plan_marker[0] <= markers.sent + 1) begin
          void'(plan_marker.pop_front());
          spad.stream = plan_streams.pop_front();
          spad.stride = plan_strides.pop_front();
        end
        spad.end_shot();
        spad.start_shot();
        if (markers.emit(seq, parity)) begin
          tb_if.mk_valid = 1'b1;
          tb_if.mk_seq = seq;
          tb_if.mk_parity = parity;
        end
      end
      count = spad.next_cycle(shot_cycle, lane_event);
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane < count) begin
          tb_if.ev_valid[lane] = 1'b1;
          tb_if.ev_pixel[lane] = lane_event[lane].pixel;
          tb_if.ev_time[lane] = lane_event[lane].time_tick;
          tb_if.ev_parity[lane] = ^{lane_event[lane].pixel, lane_event[lane].time_tick} ^
                                  lane_event[lane].bad_parity;
        end else begin
          tb_if.ev_pixel[lane] = PixelBits'($urandom);
          tb_if.ev_time[lane] = TimeBits'($urandom);
          tb_if.ev_parity[lane] = 1'($urandom);
        end
      end
      // A directed bad-parity event for the interrupt tests
      if (bad_event_cycle != 0 && cycle + 1 == bad_event_cycle) begin
        tb_if.ev_valid[0] = 1'b1;
        tb_if.ev_pixel[0] = '0;
        tb_if.ev_time[0] = '0;
        tb_if.ev_parity[0] = 1'b1;
      end
      // Directed good events for the reset tests, on the lanes of the mask
      if (directed_lanes.exists(cycle + 1)) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          if (directed_lanes[cycle+1][lane]) begin
            tb_if.ev_valid[lane] = 1'b1;
            tb_if.ev_pixel[lane] = PixelBits'(DirectedPixel);
            tb_if.ev_time[lane] = TimeBits'(DirectedTime);
            tb_if.ev_parity[lane] = ^{PixelBits'(DirectedPixel), TimeBits'(DirectedTime)};
          end
        end
      end
      shot_cycle = (shot_cycle + 1 >= markers.period) ? 0 : shot_cycle + 1;
    end
  end

  // What the block sees at each rising edge: markers first, then the events of the cycle.
  // The internal reset ends on the second rising edge after rst_ni rises (Interface
  // specification, Clock and reset), so the third edge is the first one that counts.
  always @(posedge clk) begin
    phase_e phase_before;
    int unsigned aborts_before;
    int unsigned started_before;
    cycle++;
    tb_cycle = cycle;
    if (!tb_if.rst_n) edges_since_release = 0;
    else if (edges_since_release < 3) begin
      edges_since_release++;
      if (edges_since_release == 3 && sb != null) sb.ts_restart(cycle);
    end
    if (sb != null && edges_since_release >= 3) begin
      phase_before = sb.frames.phase;
      aborts_before = sb.frames.aborts;
      started_before = sb.frames.started;
      if (tb_if.mk_valid && tb_if.mk_parity == ^tb_if.mk_seq) sb.frames.marker(tb_if.mk_seq);
      // A half takes events again only after its last readout has ended
      if (sb.frames.started != started_before) sb.settle_half(0);
      if (sb.frames.phase == PhaseFine && phase_before != PhaseFine) sb.settle_half(1);
      if (sb.frames.phase == PhaseGap && phase_before != PhaseGap) sb.gap_started();
`ifdef BMB_GATE
      // No scan channel to watch, so the model scans each half as its phase ends
      if (sb.frames.aborts == aborts_before && sb.frames.phase != phase_before) begin
        if (phase_before == PhaseCoarse) sb.model_scan(0);
        if (phase_before == PhaseFine) sb.model_scan(1);
      end
`endif
      if (tb_if.mk_valid && sb.frames.phase != phase_before && tb_if.ev_valid != 0)
        cover_counts.boundary_events[sb.frames.phase]++;
      if (tb_if.ev_valid == 2'b11 && tb_if.ev_pixel[0] == tb_if.ev_pixel[1] &&
          tb_if.ev_time[0] == tb_if.ev_time[1])
        cover_counts.lane_merge_cycles++;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tb_if.ev_valid[lane]) begin
          tb_event_t item;
          item.pixel = tb_if.ev_pixel[lane];
          item.time_tick = tb_if.ev_time[lane];
          item.bad_parity = (^{tb_if.ev_pixel[lane], tb_if.ev_time[lane], tb_if.ev_parity[lane]});
          sb.presented(item);
        end
      end
    end
    if (axi != null) begin
      while (axi.okay_beats.size() > 0) sb.ring_beat(axi.okay_beats.pop_front());
    end
    if (cycle > watchdog_cycles) begin
      $display("TB ERROR: cycle watchdog expired after %0d cycles in test %s", cycle, test_name);
      $display("FAIL %s", test_name);
      $fatal(1, "watchdog");
    end
  end

  // Every completed LOSS read reaches the scoreboard, whichever task made it
  always @(posedge clk) begin
    bit [ApbAddrBits-1:0] offset;
    if (sb != null && regs != null && tb_if.rst_n && tb_if.psel && tb_if.penable &&
        tb_if.pready && !tb_if.pwrite && !tb_if.pslverr) begin
      offset = tb_if.paddr - reg_addr("LOSS", 0);
      if (offset < ApbAddrBits'(4 * Cfg.Pixels)) sb.loss_read(int'(offset >> 2), tb_if.prdata);
    end
  end

  task automatic power_up();
    @(posedge clk);
    @(negedge clk);
    // A run with assertions switched off keeps them off
    if (!$test$plusargs("verilator+noassert")) $asserton;
    tb_checks_on = 1'b1;
  endtask

  // Outputs while rst_ni is low (Interface specification, Clock and reset)
  always @(posedge clk) begin
    if (tb_checks_on && !tb_if.rst_n &&
        (tb_if.pready || tb_if.irq || tb_if.awvalid || tb_if.wvalid || tb_if.bready)) begin
      $display("TB ERROR: PREADY %0d irq %0d AWVALID %0d WVALID %0d BREADY %0d while rst_ni is low (cycle %0d)",
               tb_if.pready, tb_if.irq, tb_if.awvalid, tb_if.wvalid, tb_if.bready, cycle);
      failures++;
    end
  end

`ifdef BMB_GATE
  // Only the gate-level tests and what they call, taken from the test files by the build
  // (dv/tb/bmb_tb_gate_tests.py), because the other tests reach into the RTL
  `include "bmb_tb_gate_tests.svh"
`else
  `include "bmb_top_tests.svh"
  `include "bmb_top_directed.svh"
  `include "bmb_top_registers_header.svh"
  `include "bmb_top_table.svh"
  `include "bmb_top_reset_first.svh"
  `include "bmb_top_ring_wrap.svh"
  `include "bmb_top_integrity.svh"
  `include "bmb_top_recovery.svh"
  `include "bmb_top_rare_cases.svh"
  `include "bmb_top_markers.svh"
  `include "bmb_top_host_inject.svh"
  `include "bmb_top_selftest_bound.svh"
  `include "bmb_top_fine_step.svh"
  `include "bmb_top_maint_bound.svh"
  `include "bmb_top_record_stall.svh"
  `include "bmb_top_review_cases.svh"
  `include "bmb_top_ecc_pair_check.svh"
  `include "bmb_top_loss_cut.svh"
  `include "bmb_top_marker_reset_edge.svh"
  `include "bmb_top_maint_row_high.svh"
  `include "bmb_top_peak_watchdog_one.svh"
  `include "bmb_top_small_repairs.svh"
  `include "bmb_top_fine_give_up.svh"
  `include "bmb_top_marker_timeout_lower.svh"
  `include "bmb_top_selftest_sweep_check.svh"
  `include "bmb_top_seq_empty_gap.svh"
  `include "bmb_top_marker_skip_last_coarse.svh"
  `include "bmb_top_abort_after_give_up.svh"
`endif

  // One process per entry of run_test, written by the build (dv/tb/bmb_tb_test_processes.py)
  `include "bmb_tb_test_processes.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($urandom(seed));
    // Random initial state may start the internal reset low, so it has no falling edge and
    // the flops behind it are only reset by the first rising edge. Until that edge has
    // passed, the design's assertions and our own reset checks would sample random values.
    $assertoff;
    // A falling edge on rst_ni before the first clock, so every asynchronous reset fires
    // whatever the random initial state
    tb_if.rst_n = 1'b1;
    tb_if.awready = 1'b0;
    tb_if.wready = 1'b0;
    tb_if.bvalid = 1'b0;
    tb_if.bid = '0;
    tb_if.bresp = '0;
    tb_if.mk_valid = 1'b0;
    tb_if.mk_seq = '0;
    tb_if.mk_parity = 1'b0;
    tb_if.ev_valid = '0;
    tb_if.ev_pixel = '0;
    tb_if.ev_time = '0;
    tb_if.ev_parity = '0;
    spad = new(Cfg.Pixels, Cfg.CoarseBins);
    markers = new;
    apb = new(tb_if);
    apb.idle_bus();
    axi = new(tb_if);
    sb = new(Cfg);
    cover_counts = new;
    regs = new(Cfg);
    host = new(regs, apb, axi, sb);
    env_sb = sb;
    env_cover = cover_counts;
    $display("TEST %s build %0d (%0d pixels, %0d coarse bins, %0d fine bins, %0d-bit counters) seed %0d",
             test_name, Build, Cfg.Pixels, Cfg.CoarseBins, Cfg.FineBins, Cfg.CounterBits, seed);
    #(HalfPeriod / 4) tb_if.rst_n = 1'b0;
    fork
      axi.run();
      power_up();
    join_none
    run_test_process(test_name);
    finish_test();
  end
endmodule

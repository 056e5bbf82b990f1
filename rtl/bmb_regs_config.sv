// Configuration registers of the register unit, from CTRL to RING_LEVEL. The unit passes the
// word address and write data for the decode and range checks, and a write strobe in the
// access phase that completes the write. The registers leave as one ctrl_t, whose tables are
// filled in by the unit.
module bmb_regs_config
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic  [ApbAddrBits-1:0] addr_i,
    input  logic  [ApbDataBits-1:0] wdata_i,
    input  logic                    write_i,
    input  logic                    selftest_busy_i,
    output logic  [ApbDataBits-1:0] read_value_o,
    output logic                    mapped_o,
    output logic                    idle_only_o,
    output logic                    value_ok_o,
    output logic  [ IrqSources-1:0] event_enable_o,
    output ctrl_t                   ctrl_o
);

  typedef logic [ApbAddrBits-1:0] addr_t;
  typedef logic [ApbDataBits-1:0] data_t;

  localparam addr_t AddrCtrl = 16'h0008;
  localparam addr_t AddrCoarseShots = 16'h0010;
  localparam addr_t AddrGapShots = 16'h0014;
  localparam addr_t AddrFineShots = 16'h0018;
  localparam addr_t AddrWindowTicks = 16'h001C;
  localparam addr_t AddrSeqLimit = 16'h0020;
  localparam addr_t AddrMarkerTimeout = 16'h0024;
  localparam addr_t AddrTsPrescale = 16'h0028;
  localparam addr_t AddrWatchdog = 16'h0030;
  localparam addr_t AddrPeakK = 16'h0040;
  localparam addr_t AddrPulseTaps = 16'h0044;
  localparam addr_t AddrFineK = 16'h0048;
  localparam addr_t AddrFineScale = 16'h004C;
  localparam addr_t AddrFineSpan = 16'h0050;
  localparam addr_t AddrEventEnable = 16'h006C;
  localparam addr_t AddrRingBase = 16'h0080;
  localparam addr_t AddrRingSize = 16'h0084;
  localparam addr_t AddrRingCtrl = 16'h0088;
  localparam addr_t AddrRingRptr = 16'h0090;
  localparam addr_t AddrRingLevel = 16'h0094;

  // Limits
  localparam int unsigned ShotsLimit = 65536;
  localparam int unsigned WindowTicksMax = 16384;
  localparam int unsigned FineSpanMax = 8;
  localparam int unsigned RingSizeMin = 4;
  localparam int unsigned RingSizeMax = 20;
  localparam int unsigned RecordBytesLog2 = 4;
  localparam int unsigned SumBits = 18;

  // Reset values
  localparam logic [SeqBits-1:0] CoarseShotsReset = 16'd400;
  localparam logic [SeqBits-1:0] GapShotsReset = 16'd20;
  localparam logic [SeqBits-1:0] FineShotsReset = 16'd1200;
  localparam logic [TimeBits:0] WindowTicksReset = 15'd16384;
  localparam logic [SeqBits-1:0] SeqLimitReset = 16'd64;
  localparam logic [15:0] TsPrescaleReset = 16'd4499;
  localparam logic [23:0] WatchdogReset = 24'd1000000;
  localparam logic [7:0] PeakKReset = 8'h50;
  localparam logic [Taps-1:0][7:0] TapsReset = {8'd0, 8'd1, 8'd2, 8'd1};
  localparam logic [7:0] FineKReset = 8'h30;
  localparam logic [3:0] FineSpanReset = 4'd4;
  localparam logic [IrqSources-1:0] EventEnableReset = '1;
  localparam logic [4:0] RingSizeReset = 5'd4;

  // FINE_SCALE at reset scales the coarse ambient to one fine bin of this build at the reset
  // shot counts, floored to Q0.16
  function automatic longint unsigned fine_scale_reset(bmb_cfg_t cfg);
    return (64'(FineShotsReset) * 64'(cfg.FineBinTicks) << 16)
        / (64'(CoarseShotsReset) * 64'(coarse_bin_ticks(cfg)));
  endfunction

  localparam logic [15:0] FineScaleReset = 16'(fine_scale_reset(Cfg));

  logic                         enable_q;
  logic  [    SeqBits-1:0]      coarse_shots_q;
  logic  [    SeqBits-1:0]      gap_shots_q;
  logic  [    SeqBits-1:0]      fine_shots_q;
  logic  [     TimeBits:0]      window_ticks_q;
  logic  [    SeqBits-1:0]      seq_limit_q;
  logic  [           23:0]      marker_timeout_q;
  logic  [           15:0]      ts_prescale_q;
  logic  [           23:0]      watchdog_q;
  logic  [            7:0]      peak_k_q;
  logic  [       Taps-1:0][7:0] taps_q;
  logic  [            7:0]      fine_k_q;
  logic  [           15:0]      fine_scale_q;
  logic  [            3:0]      fine_span_q;
  logic  [ IrqSources-1:0]      event_enable_q;
  logic                         ring_enable_q;
  logic  [AxiAddrBits-1:0]      ring_base_q;
  logic  [            4:0]      ring_size_q;
  logic  [RingPtrBits-1:0]      ring_rptr_q;
  logic  [RingPtrBits-1:0]      ring_level_q;

  logic  [    SumBits-1:0]      coarse_sum;
  logic  [    SumBits-1:0]      gap_sum;
  logic  [    SumBits-1:0]      fine_sum;
  logic  [    SeqBits-1:0]      shots_value;
  logic  [            4:0]      size_value;
  data_t                        base_align_mask;
  data_t                        size_align_mask;

  assign shots_value = wdata_i[SeqBits-1:0];
  assign size_value = wdata_i[4:0];
  assign base_align_mask = (data_t'(1) << (RecordBytesLog2 + 32'(ring_size_q))) - 1'b1;
  assign size_align_mask = (data_t'(1) << (RecordBytesLog2 + 32'(size_value))) - 1'b1;

  // Each shot count gets its own sum with the written value in its place, so the address
  // decode only selects a finished compare
  assign coarse_sum = SumBits'(shots_value) + SumBits'(gap_shots_q) + SumBits'(fine_shots_q);
  assign gap_sum = SumBits'(coarse_shots_q) + SumBits'(shots_value) + SumBits'(fine_shots_q);
  assign fine_sum = SumBits'(coarse_shots_q) + SumBits'(gap_shots_q) + SumBits'(shots_value);

  // Decode and write checks
  always_comb begin
    read_value_o = '0;
    mapped_o     = 1'b1;
    idle_only_o  = 1'b0;
    value_ok_o   = 1'b1;
    unique case (addr_i)
      AddrCtrl: begin
        read_value_o = data_t'(enable_q);
        value_ok_o   = !(wdata_i[0] && selftest_busy_i);
      end
      AddrCoarseShots: begin
        read_value_o = data_t'(coarse_shots_q);
        idle_only_o  = 1'b1;
        value_ok_o   = (shots_value != '0) && (32'(coarse_sum) < ShotsLimit);
      end
      AddrGapShots: begin
        read_value_o = data_t'(gap_shots_q);
        idle_only_o  = 1'b1;
        value_ok_o   = (shots_value != '0) && (32'(gap_sum) < ShotsLimit);
      end
      AddrFineShots: begin
        read_value_o = data_t'(fine_shots_q);
        idle_only_o  = 1'b1;
        value_ok_o   = (shots_value != '0) && (32'(fine_sum) < ShotsLimit);
      end
      AddrWindowTicks: begin
        read_value_o = data_t'(window_ticks_q);
        idle_only_o  = 1'b1;
        value_ok_o   = 32'(wdata_i[TimeBits:0]) <= WindowTicksMax;
      end
      AddrSeqLimit: read_value_o = data_t'(seq_limit_q);
      AddrMarkerTimeout: read_value_o = data_t'(marker_timeout_q);
      AddrTsPrescale: read_value_o = data_t'(ts_prescale_q);
      AddrWatchdog: read_value_o = data_t'(watchdog_q);
      AddrPeakK: begin
        read_value_o = data_t'(peak_k_q);
        idle_only_o  = 1'b1;
      end
      AddrPulseTaps: begin
        read_value_o = data_t'(taps_q);
        idle_only_o  = 1'b1;
      end
      AddrFineK: begin
        read_value_o = data_t'(fine_k_q);
        idle_only_o  = 1'b1;
      end
      AddrFineScale: begin
        read_value_o = data_t'(fine_scale_q);
        idle_only_o  = 1'b1;
      end
      AddrFineSpan: begin
        read_value_o = data_t'(fine_span_q);
        idle_only_o  = 1'b1;
        value_ok_o   = (wdata_i[3:0] != '0) && (32'(wdata_i[3:0]) <= FineSpanMax);
      end
      AddrEventEnable: read_value_o = data_t'(event_enable_q);
      AddrRingBase: begin
        read_value_o = ring_base_q;
        value_ok_o   = !ring_enable_q && ((wdata_i & base_align_mask) == '0);
      end
      AddrRingSize: begin
        read_value_o = data_t'(ring_size_q);
        value_ok_o = !ring_enable_q && (32'(size_value) >= RingSizeMin)
            && (32'(size_value) <= RingSizeMax) && ((ring_base_q & size_align_mask) == '0);
      end
      AddrRingCtrl: read_value_o = data_t'(ring_enable_q);
      AddrRingRptr: read_value_o = data_t'(ring_rptr_q);
      AddrRingLevel: read_value_o = data_t'(ring_level_q);
      default: mapped_o = 1'b0;
    endcase
  end

  // Writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= 1'b0;
      coarse_shots_q   <= CoarseShotsReset;
      gap_shots_q      <= GapShotsReset;
      fine_shots_q     <= FineShotsReset;
      window_ticks_q   <= WindowTicksReset;
      seq_limit_q      <= SeqLimitReset;
      marker_timeout_q <= '0;
      ts_prescale_q    <= TsPrescaleReset;
      watchdog_q       <= WatchdogReset;
      peak_k_q         <= PeakKReset;
      taps_q           <= TapsReset;
      fine_k_q         <= FineKReset;
      fine_scale_q     <= FineScaleReset;
      fine_span_q      <= FineSpanReset;
      event_enable_q   <= EventEnableReset;
      ring_enable_q    <= 1'b0;
      ring_base_q      <= '0;
      ring_size_q      <= RingSizeReset;
      ring_rptr_q      <= '0;
      ring_level_q     <= '0;
    end else if (write_i) begin
      unique case (addr_i)
        AddrCtrl: enable_q <= wdata_i[0];
        AddrCoarseShots: coarse_shots_q <= wdata_i[SeqBits-1:0];
        AddrGapShots: gap_shots_q <= wdata_i[SeqBits-1:0];
        AddrFineShots: fine_shots_q <= wdata_i[SeqBits-1:0];
        AddrWindowTicks: window_ticks_q <= wdata_i[TimeBits:0];
        AddrSeqLimit: seq_limit_q <= wdata_i[SeqBits-1:0];
        AddrMarkerTimeout: marker_timeout_q <= wdata_i[23:0];
        AddrTsPrescale: ts_prescale_q <= wdata_i[15:0];
        AddrWatchdog: watchdog_q <= wdata_i[23:0];
        AddrPeakK: peak_k_q <= wdata_i[7:0];
        AddrPulseTaps: taps_q <= wdata_i;
        AddrFineK: fine_k_q <= wdata_i[7:0];
        AddrFineScale: fine_scale_q <= wdata_i[15:0];
        AddrFineSpan: fine_span_q <= wdata_i[3:0];
        AddrEventEnable: event_enable_q <= wdata_i[IrqSources-1:0];
        AddrRingBase: ring_base_q <= wdata_i;
        AddrRingSize: ring_size_q <= wdata_i[4:0];
        AddrRingCtrl: begin
          ring_enable_q <= wdata_i[0];
          if (wdata_i[0] && !ring_enable_q) begin
            ring_rptr_q <= '0;
          end
        end
        AddrRingRptr: ring_rptr_q <= wdata_i[RingPtrBits-1:0];
        AddrRingLevel: ring_level_q <= wdata_i[RingPtrBits-1:0];
        default: ;
      endcase
    end
  end

  // Runtime configuration
  always_comb begin
    ctrl_o                 = '0;
    ctrl_o.enable          = enable_q;
    ctrl_o.coarse_shots    = coarse_shots_q;
    ctrl_o.gap_shots       = gap_shots_q;
    ctrl_o.fine_shots      = fine_shots_q;
    ctrl_o.window_ticks    = window_ticks_q;
    ctrl_o.seq_limit       = seq_limit_q;
    ctrl_o.marker_timeout  = marker_timeout_q;
    ctrl_o.ts_prescale     = ts_prescale_q;
    ctrl_o.peak_k          = peak_k_q;
    ctrl_o.taps            = taps_q;
    ctrl_o.fine_k          = fine_k_q;
    ctrl_o.fine_scale      = fine_scale_q;
    ctrl_o.fine_span       = fine_span_q;
    ctrl_o.watchdog_cycles = watchdog_q;
    ctrl_o.ring_enable     = ring_enable_q;
    ctrl_o.ring_base       = ring_base_q;
    ctrl_o.ring_log2size   = ring_size_q;
    ctrl_o.ring_rptr       = ring_rptr_q;
    ctrl_o.ring_level      = ring_level_q;
    ctrl_o.max_age         = '0;
    ctrl_o.offset          = '0;
    ctrl_o.walk            = '0;
  end

  assign event_enable_o = event_enable_q;

  // Build checks
  if (fine_scale_reset(Cfg) > 64'hFFFF) begin : gen_bad_fine_scale
    $error("FINE_SCALE reset value %0d does not fit 16 bits", fine_scale_reset(Cfg));
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_enable_q |-> (ring_base_q & base_align_mask) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ring_size_q) >= RingSizeMin && 32'(ring_size_q) <= RingSizeMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(coarse_shots_q) + 32'(gap_shots_q) + 32'(fine_shots_q) < ShotsLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(window_ticks_q) <= WindowTicksMax && fine_span_q != '0
      && 32'(fine_span_q) <= FineSpanMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> mapped_o && value_ok_o);
`endif

endmodule

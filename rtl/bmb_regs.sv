// Register unit. An APB4 slave with zero wait states, except one for LOSS reads, holds the
// runtime configuration and gives windows onto the status and tables of the other units.
// Every transfer is decoded in its setup phase, so read data, PSLVERR and the write target
// come from flops in the access phase, and a write takes effect in the cycle after it. An
// access phase whose setup phase fell in reset gets one wait state in which it is decoded
// again. The error log, maintenance and injection registers sit in bmb_regs_maint, the
// interrupt queue in bmb_irq_queue.
module bmb_regs
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type win_entry_t = bmb_pkg::win_entry_t,
    parameter type maint_req_t = bmb_pkg::maint_req_t,
    parameter type maint_rsp_t = bmb_pkg::maint_rsp_t,
    parameter type ctx_t = bmb_pkg::ctx_t,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    // Byte address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [  ApbAddrBits-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  ApbDataBits-1:0] pwdata_i,
    input  logic          [ApbDataBits/8-1:0] pstrb_i,
    // Protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [              2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [  ApbDataBits-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output ctrl_t                             ctrl_o,
    input  ingress_stat_t                     ingress_stat_i,
    input  seq_stat_t                         seq_stat_i,
    input  accum_stat_t                       accum_stat_i,
    input  result_stat_t                      result_stat_i,
    output logic          [    PixelBits-1:0] win_pixel_o,
    input  win_entry_t                        win_i,
    output logic          [    PixelBits-1:0] loss_rd_pixel_o,
    input  logic          [     LossBits-1:0] loss_rd_count_i,
    output logic                              maint_valid_o,
    output maint_req_t                        maint_req_o,
    input  logic                              maint_ready_i,
    input  logic                              maint_rsp_valid_i,
    input  maint_rsp_t                        maint_rsp_i,
    output inject_t                           inject_o,
    input  logic                              inject_done_i,
    input  logic                              ecc_valid_i,
    input  ecc_evt_t                          ecc_i,
    output logic          [    PixelBits-1:0] ctx_rd_pixel_o,
    input  ctx_t                              ctx_rd_i,
    output logic                              lg_req_valid_o,
    output lg_req_t                           lg_req_o,
    input  logic                              lg_req_ready_i,
    input  logic                              lg_rsp_valid_i,
    input  lg_rsp_t                           lg_rsp_i,
    output lg_inject_t                        lg_inject_o,
    input  logic                              lg_inject_done_i,
    input  logic          [   IrqSources-1:0] irq_event_i,
    output logic                              irq_o
);

  typedef logic [ApbAddrBits-1:0] addr_t;
  typedef logic [ApbDataBits-1:0] data_t;

  // Register map
  localparam addr_t AddrId = 16'h0000;
  localparam addr_t AddrBuild = 16'h0004;
  localparam addr_t AddrCtrl = 16'h0008;
  localparam addr_t AddrStatus = 16'h000C;
  localparam addr_t AddrCoarseShots = 16'h0010;
  localparam addr_t AddrGapShots = 16'h0014;
  localparam addr_t AddrFineShots = 16'h0018;
  localparam addr_t AddrWindowTicks = 16'h001C;
  localparam addr_t AddrSeqLimit = 16'h0020;
  localparam addr_t AddrMarkerTimeout = 16'h0024;
  localparam addr_t AddrTsPrescale = 16'h0028;
  localparam addr_t AddrTimestamp = 16'h002C;
  localparam addr_t AddrWatchdog = 16'h0030;
  localparam addr_t AddrPeakK = 16'h0040;
  localparam addr_t AddrPulseTaps = 16'h0044;
  localparam addr_t AddrFineK = 16'h0048;
  localparam addr_t AddrFineScale = 16'h004C;
  localparam addr_t AddrFineSpan = 16'h0050;
  localparam addr_t AddrIrqVector = 16'h0060;
  localparam addr_t AddrIrqStatus = 16'h0064;
  localparam addr_t AddrEventStatus = 16'h0068;
  localparam addr_t AddrEventEnable = 16'h006C;
  localparam addr_t AddrRingBase = 16'h0080;
  localparam addr_t AddrRingSize = 16'h0084;
  localparam addr_t AddrRingCtrl = 16'h0088;
  localparam addr_t AddrRingWptr = 16'h008C;
  localparam addr_t AddrRingRptr = 16'h0090;
  localparam addr_t AddrRingLevel = 16'h0094;
  localparam addr_t AddrRingSent = 16'h0098;
  localparam addr_t AddrRingDropFull = 16'h009C;
  localparam addr_t AddrRingDropFifo = 16'h00A0;
  localparam addr_t AddrRejParity = 16'h0100;
  localparam addr_t AddrRejPixel = 16'h0104;
  localparam addr_t AddrRejWindow = 16'h0108;
  localparam addr_t AddrRejPhase = 16'h010C;
  localparam addr_t AddrRejFine = 16'h0110;
  localparam addr_t AddrAccepted = 16'h0114;
  localparam addr_t AddrDropped = 16'h0118;
  localparam addr_t AddrMarkerParity = 16'h011C;
  localparam addr_t AddrShotsLost = 16'h0120;
  localparam addr_t AddrFrames = 16'h0124;
  localparam addr_t AddrDegradedFrames = 16'h0128;
  localparam addr_t AddrTurnaround = 16'h012C;
  localparam addr_t AddrDeadlineMisses = 16'h0130;
  localparam addr_t AddrEccCorrected = 16'h0134;
  localparam addr_t AddrEccUncorrectable = 16'h0138;

  // Error log, maintenance and injection: 0x180 to 0x1FF
  localparam int unsigned MaintRegionLow = 7;
  localparam logic [ApbAddrBits-1:MaintRegionLow] MaintRegion = 9'h003;

  // Table windows, selected by address bits 15:10
  localparam int unsigned TableSelectLow = 10;
  localparam logic [5:0] TableRegisters = 6'h00;
  localparam logic [5:0] TableLoss = 6'h04;
  localparam logic [5:0] TableWindow = 6'h05;
  localparam logic [5:0] TableOffset = 6'h06;
  localparam logic [5:0] TableWalk = 6'h07;
  localparam int unsigned TableIndexBits = 8;
  localparam int unsigned OffsetIndexBits = $clog2(Cfg.Pixels);
  localparam int unsigned WalkIndexBits = $clog2(WalkEntries);
  localparam int unsigned TableWordBits = 16;

  // Fixed values and limits
  localparam data_t IdValue = 32'h424D_5443;
  localparam int unsigned ShotsLimit = 65536;
  localparam int unsigned WindowTicksMax = 16384;
  localparam int unsigned FineSpanMax = 8;
  localparam int unsigned RingSizeMin = 4;
  localparam int unsigned RingSizeMax = 20;
  localparam int unsigned RecordBytesLog2 = 4;
  localparam int unsigned QueueCountBits = 5;
  localparam int unsigned SumBits = 18;
  localparam int unsigned StatusHaltedBit = 4;
  localparam int unsigned StatusFrameLow = 16;
  localparam int unsigned IrqVectorValidBit = 31;
  localparam int unsigned IrqLostBit = 8;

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
  localparam logic [15:0] FineScaleReset = 16'd3072;
  localparam logic [3:0] FineSpanReset = 4'd4;
  localparam logic [IrqSources-1:0] EventEnableReset = '1;
  localparam logic [4:0] RingSizeReset = 5'd4;

  typedef enum logic [4:0] {
    WrNone,
    WrCtrl,
    WrCoarseShots,
    WrGapShots,
    WrFineShots,
    WrWindowTicks,
    WrSeqLimit,
    WrMarkerTimeout,
    WrTsPrescale,
    WrWatchdog,
    WrPeakK,
    WrPulseTaps,
    WrFineK,
    WrFineScale,
    WrFineSpan,
    WrIrqStatus,
    WrEventStatus,
    WrEventEnable,
    WrRingBase,
    WrRingSize,
    WrRingCtrl,
    WrRingRptr,
    WrRingLevel,
    WrOffset,
    WrWalk,
    WrMaint
  } target_e;

  // Configuration registers
  logic                               enable_q;
  logic     [       SeqBits-1:0]      coarse_shots_q;
  logic     [       SeqBits-1:0]      gap_shots_q;
  logic     [       SeqBits-1:0]      fine_shots_q;
  logic     [        TimeBits:0]      window_ticks_q;
  logic     [       SeqBits-1:0]      seq_limit_q;
  logic     [              23:0]      marker_timeout_q;
  logic     [              15:0]      ts_prescale_q;
  logic     [              23:0]      watchdog_q;
  logic     [               7:0]      peak_k_q;
  logic     [          Taps-1:0][7:0] taps_q;
  logic     [               7:0]      fine_k_q;
  logic     [              15:0]      fine_scale_q;
  logic     [               3:0]      fine_span_q;
  logic     [ TableWordBits-1:0]      offset_q         [ Cfg.Pixels];
  logic     [ TableWordBits-1:0]      walk_q           [WalkEntries];
  logic     [    IrqSources-1:0]      event_enable_q;
  logic                               ring_enable_q;
  logic     [   AxiAddrBits-1:0]      ring_base_q;
  logic     [               4:0]      ring_size_q;
  logic     [   RingPtrBits-1:0]      ring_rptr_q;
  logic     [   RingPtrBits-1:0]      ring_level_q;

  // Interrupts
  logic     [    IrqSources-1:0]      event_status;
  logic     [    IrqSources-1:0]      status_clear;
  logic                               head_valid;
  irq_vec_t                           head;
  logic     [QueueCountBits-1:0]      queue_count;
  logic                               lost;
  logic                               lost_clear;
  logic                               pop;

  // APB transfer state
  logic                               setup;
  logic                               access;
  logic                               decode;
  logic                               decoded_q;
  logic                               done;
  logic                               write_done;
  data_t                              prdata_q;
  logic                               error_q;
  logic                               idle_check_q;
  target_e                            target_q;
  logic     [TableIndexBits-1:0]      index_q;
  logic                               pop_q;
  logic                               loss_read_q;
  logic                               loss_wait_q;

  // Setup-phase decode
  addr_t                              addr;
  logic     [TableIndexBits-1:0]      index;
  data_t                              read_value;
  logic                               mapped;
  logic                               value_ok;
  logic                               idle_only;
  target_e                            target;
  logic     [       SumBits-1:0]      coarse_sum;
  logic     [       SumBits-1:0]      gap_sum;
  logic     [       SumBits-1:0]      fine_sum;
  logic                               coarse_fit;
  logic                               gap_fit;
  logic                               fine_fit;
  logic     [       SeqBits-1:0]      shots_value;
  data_t                              base_align_mask;
  data_t                              size_align_mask;
  logic     [               4:0]      size_value;
  data_t                              maint_read_value;
  logic                               maint_mapped;
  logic                               maint_writable;
  logic                               maint_idle_only;
  logic                               maint_value_ok;

  assign addr = {paddr_i[ApbAddrBits-1:2], 2'b00};
  assign index = paddr_i[TableSelectLow-1:2];
  assign shots_value = pwdata_i[SeqBits-1:0];
  assign size_value = pwdata_i[4:0];
  assign base_align_mask = (data_t'(1) << (RecordBytesLog2 + 32'(ring_size_q))) - 1'b1;
  assign size_align_mask = (data_t'(1) << (RecordBytesLog2 + 32'(size_value))) - 1'b1;

  // Read data and write target
  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    target     = WrNone;

    unique case (addr[ApbAddrBits-1:TableSelectLow])
      TableLoss: mapped = 32'(index) < Cfg.Pixels;

      TableWindow: begin
        mapped = 32'(index >> 1) < Cfg.Pixels;
        if (index[0]) begin
          read_value = data_t'({win_i.win_valid[1], win_i.base[1]});
        end else begin
          read_value = data_t'({win_i.tag, 1'b0, win_i.win_valid[0], win_i.base[0]});
        end
      end

      TableOffset: begin
        mapped = 32'(index) < Cfg.Pixels;
        read_value = data_t'(offset_q[index[OffsetIndexBits-1:0]]);
        target = WrOffset;
      end

      TableWalk: begin
        mapped = 32'(index) < WalkEntries;
        read_value = data_t'(walk_q[index[WalkIndexBits-1:0]]);
        target = WrWalk;
      end

      TableRegisters: begin
        if (addr[ApbAddrBits-1:MaintRegionLow] == MaintRegion) begin
          read_value = maint_read_value;
          mapped = maint_mapped;
          target = maint_writable ? WrMaint : WrNone;
        end else begin
          unique case (addr)
            AddrId: read_value = IdValue;
            AddrBuild: begin
              read_value = data_t'({
                5'(Cfg.CounterBits),
                4'($clog2(Cfg.FineBins)),
                4'($clog2(Cfg.CoarseBins)),
                8'(Cfg.Pixels)
              });
            end
            AddrCtrl: begin
              read_value = data_t'(enable_q);
              target = WrCtrl;
            end
            AddrStatus: begin
              read_value = data_t'({seq_stat_i.phase, seq_stat_i.cleared, seq_stat_i.idle});
              read_value[StatusHaltedBit] = result_stat_i.halted;
              read_value[StatusFrameLow+:FrameBits] = seq_stat_i.frame;
            end
            AddrCoarseShots: begin
              read_value = data_t'(coarse_shots_q);
              target = WrCoarseShots;
            end
            AddrGapShots: begin
              read_value = data_t'(gap_shots_q);
              target = WrGapShots;
            end
            AddrFineShots: begin
              read_value = data_t'(fine_shots_q);
              target = WrFineShots;
            end
            AddrWindowTicks: begin
              read_value = data_t'(window_ticks_q);
              target = WrWindowTicks;
            end
            AddrSeqLimit: begin
              read_value = data_t'(seq_limit_q);
              target = WrSeqLimit;
            end
            AddrMarkerTimeout: begin
              read_value = data_t'(marker_timeout_q);
              target = WrMarkerTimeout;
            end
            AddrTsPrescale: begin
              read_value = data_t'(ts_prescale_q);
              target = WrTsPrescale;
            end
            AddrTimestamp: read_value = data_t'(seq_stat_i.timestamp);
            AddrWatchdog: begin
              read_value = data_t'(watchdog_q);
              target = WrWatchdog;
            end
            AddrPeakK: begin
              read_value = data_t'(peak_k_q);
              target = WrPeakK;
            end
            AddrPulseTaps: begin
              read_value = data_t'(taps_q);
              target = WrPulseTaps;
            end
            AddrFineK: begin
              read_value = data_t'(fine_k_q);
              target = WrFineK;
            end
            AddrFineScale: begin
              read_value = data_t'(fine_scale_q);
              target = WrFineScale;
            end
            AddrFineSpan: begin
              read_value = data_t'(fine_span_q);
              target = WrFineSpan;
            end
            AddrIrqVector: begin
              if (head_valid) begin
                read_value = data_t'({head.cls, head.source});
                read_value[IrqVectorValidBit] = 1'b1;
              end
            end
            AddrIrqStatus: begin
              read_value = data_t'(queue_count);
              read_value[IrqLostBit] = lost;
              target = WrIrqStatus;
            end
            AddrEventStatus: begin
              read_value = data_t'(event_status);
              target = WrEventStatus;
            end
            AddrEventEnable: begin
              read_value = data_t'(event_enable_q);
              target = WrEventEnable;
            end
            AddrRingBase: begin
              read_value = ring_base_q;
              target = WrRingBase;
            end
            AddrRingSize: begin
              read_value = data_t'(ring_size_q);
              target = WrRingSize;
            end
            AddrRingCtrl: begin
              read_value = data_t'(ring_enable_q);
              target = WrRingCtrl;
            end
            AddrRingWptr: read_value = data_t'(result_stat_i.wptr);
            AddrRingRptr: begin
              read_value = data_t'(ring_rptr_q);
              target = WrRingRptr;
            end
            AddrRingLevel: begin
              read_value = data_t'(ring_level_q);
              target = WrRingLevel;
            end
            AddrRingSent: read_value = result_stat_i.sent;
            AddrRingDropFull: read_value = result_stat_i.dropped_full;
            AddrRingDropFifo: read_value = result_stat_i.dropped_fifo;
            AddrRejParity: read_value = ingress_stat_i.rej_parity;
            AddrRejPixel: read_value = ingress_stat_i.rej_pixel;
            AddrRejWindow: read_value = ingress_stat_i.rej_window;
            AddrRejPhase: read_value = ingress_stat_i.rej_phase;
            AddrRejFine: read_value = ingress_stat_i.rej_fine;
            AddrAccepted: read_value = ingress_stat_i.accepted;
            AddrDropped: read_value = ingress_stat_i.dropped;
            AddrMarkerParity: read_value = ingress_stat_i.marker_parity;
            AddrShotsLost: read_value = ingress_stat_i.shots_lost;
            AddrFrames: read_value = seq_stat_i.frames;
            AddrDegradedFrames: read_value = seq_stat_i.degraded_frames;
            AddrTurnaround: read_value = seq_stat_i.turnaround;
            AddrDeadlineMisses: read_value = seq_stat_i.deadline_misses;
            AddrEccCorrected: read_value = accum_stat_i.corrected;
            AddrEccUncorrectable: read_value = accum_stat_i.uncorrectable;
            default: mapped = 1'b0;
          endcase
        end
      end

      default: mapped = 1'b0;
    endcase

    if (!mapped) begin
      read_value = '0;
    end
  end

  // Write checks. Each shot count gets its own sum with the written value in its place, so
  // the address decode only selects a finished compare.
  assign coarse_sum = SumBits'(shots_value) + SumBits'(gap_shots_q) + SumBits'(fine_shots_q);
  assign gap_sum = SumBits'(coarse_shots_q) + SumBits'(shots_value) + SumBits'(fine_shots_q);
  assign fine_sum = SumBits'(coarse_shots_q) + SumBits'(gap_shots_q) + SumBits'(shots_value);
  assign coarse_fit = 32'(coarse_sum) < ShotsLimit;
  assign gap_fit = 32'(gap_sum) < ShotsLimit;
  assign fine_fit = 32'(fine_sum) < ShotsLimit;

  always_comb begin
    value_ok = 1'b1;
    unique case (target)
      WrCoarseShots: value_ok = (shots_value != '0) && coarse_fit;
      WrGapShots: value_ok = (shots_value != '0) && gap_fit;
      WrFineShots: value_ok = (shots_value != '0) && fine_fit;
      WrWindowTicks: value_ok = 32'(pwdata_i[TimeBits:0]) <= WindowTicksMax;
      WrFineSpan: value_ok = (pwdata_i[3:0] != '0) && (32'(pwdata_i[3:0]) <= FineSpanMax);
      WrRingBase: value_ok = !ring_enable_q && ((pwdata_i & base_align_mask) == '0);
      WrRingSize: begin
        value_ok = !ring_enable_q && (32'(size_value) >= RingSizeMin)
            && (32'(size_value) <= RingSizeMax) && ((ring_base_q & size_align_mask) == '0);
      end
      WrMaint: value_ok = maint_value_ok;
      default: ;
    endcase
  end

  assign idle_only = (target inside {WrCoarseShots, WrGapShots, WrFineShots, WrWindowTicks,
      WrPeakK, WrPulseTaps, WrFineK, WrFineScale, WrFineSpan, WrOffset, WrWalk})
      || ((target == WrMaint) && maint_idle_only);

  // APB transfer
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign done = access && pready_o;
  assign write_done = done && pwrite_i && !pslverr_o;

  // An access phase with no decoded setup phase behind it (its setup phase fell in reset, or
  // reset cut the transfer) is held for one wait state and decoded like a setup phase.
  assign decode = setup || (access && !decoded_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q    <= 1'b0;
      prdata_q     <= '0;
      error_q      <= 1'b0;
      idle_check_q <= 1'b0;
      target_q     <= WrNone;
      index_q      <= '0;
      pop_q        <= 1'b0;
      loss_read_q  <= 1'b0;
      loss_wait_q  <= 1'b0;
    end else begin
      if (decode) begin
        decoded_q <= 1'b1;
        prdata_q <= read_value;
        error_q <= !mapped || (pwrite_i && ((target == WrNone) || !value_ok || (pstrb_i != '1)));
        idle_check_q <= pwrite_i && idle_only;
        target_q <= (pwrite_i && mapped) ? target : WrNone;
        index_q <= index;
        pop_q <= !pwrite_i && (addr == AddrIrqVector) && head_valid;
        loss_read_q <= !pwrite_i && (addr[ApbAddrBits-1:TableSelectLow] == TableLoss);
        loss_wait_q <= 1'b0;
      end else if (done) begin
        decoded_q    <= 1'b0;
        error_q      <= 1'b0;
        idle_check_q <= 1'b0;
        target_q     <= WrNone;
        pop_q        <= 1'b0;
        loss_read_q  <= 1'b0;
        loss_wait_q  <= 1'b0;
      end else if (access && loss_read_q) begin
        // First access cycle of a LOSS read: the count of the pixel presented since setup
        prdata_q    <= data_t'(loss_rd_count_i);
        loss_wait_q <= 1'b1;
      end
    end
  end

  assign pready_o = decoded_q && !(loss_read_q && !loss_wait_q);
  assign pslverr_o = error_q || (idle_check_q && !seq_stat_i.idle);
  assign prdata_o = prdata_q;

  assign win_pixel_o = paddr_i[TableSelectLow-1:3];
  assign loss_rd_pixel_o = paddr_i[PixelBits+1:2];

  // Configuration writes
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
    end else if (write_done) begin
      unique case (target_q)
        WrCtrl: enable_q <= pwdata_i[0];
        WrCoarseShots: coarse_shots_q <= pwdata_i[SeqBits-1:0];
        WrGapShots: gap_shots_q <= pwdata_i[SeqBits-1:0];
        WrFineShots: fine_shots_q <= pwdata_i[SeqBits-1:0];
        WrWindowTicks: window_ticks_q <= pwdata_i[TimeBits:0];
        WrSeqLimit: seq_limit_q <= pwdata_i[SeqBits-1:0];
        WrMarkerTimeout: marker_timeout_q <= pwdata_i[23:0];
        WrTsPrescale: ts_prescale_q <= pwdata_i[15:0];
        WrWatchdog: watchdog_q <= pwdata_i[23:0];
        WrPeakK: peak_k_q <= pwdata_i[7:0];
        WrPulseTaps: taps_q <= pwdata_i;
        WrFineK: fine_k_q <= pwdata_i[7:0];
        WrFineScale: fine_scale_q <= pwdata_i[15:0];
        WrFineSpan: fine_span_q <= pwdata_i[3:0];
        WrEventEnable: event_enable_q <= pwdata_i[IrqSources-1:0];
        WrRingBase: ring_base_q <= pwdata_i;
        WrRingSize: ring_size_q <= pwdata_i[4:0];
        WrRingCtrl: begin
          ring_enable_q <= pwdata_i[0];
          if (pwdata_i[0] && !ring_enable_q) begin
            ring_rptr_q <= '0;
          end
        end
        WrRingRptr: ring_rptr_q <= pwdata_i[RingPtrBits-1:0];
        WrRingLevel: ring_level_q <= pwdata_i[RingPtrBits-1:0];
        default: ;
      endcase
    end
  end

  // Calibration tables
  for (genvar pixel = 0; pixel < Cfg.Pixels; pixel++) begin : gen_offset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[pixel] <= '0;
      end else if (write_done && (target_q == WrOffset) && (32'(index_q) == pixel)) begin
        offset_q[pixel] <= pwdata_i[TableWordBits-1:0];
      end
    end
  end

  for (genvar entry = 0; entry < WalkEntries; entry++) begin : gen_walk
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_q[entry] <= '0;
      end else if (write_done && (target_q == WrWalk) && (32'(index_q) == entry)) begin
        walk_q[entry] <= pwdata_i[TableWordBits-1:0];
      end
    end
  end

  // Error log, maintenance and injection
  bmb_regs_maint #(
      .maint_req_t(maint_req_t),
      .maint_rsp_t(maint_rsp_t)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (addr),
      .wdata_i          (pwdata_i),
      .write_i          (write_done && (target_q == WrMaint)),
      .read_value_o     (maint_read_value),
      .mapped_o         (maint_mapped),
      .writable_o       (maint_writable),
      .idle_only_o      (maint_idle_only),
      .value_ok_o       (maint_value_ok),
      .frame_i          (seq_stat_i.frame),
      .maint_valid_o    (maint_valid_o),
      .maint_req_o      (maint_req_o),
      .maint_ready_i    (maint_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i),
      .inject_o         (inject_o),
      .inject_done_i    (inject_done_i),
      .ecc_valid_i      (ecc_valid_i),
      .ecc_i            (ecc_i)
  );

  // Interrupts
  assign status_clear = (write_done && (target_q == WrEventStatus)) ? pwdata_i[IrqSources-1:0] : '0;
  assign lost_clear = write_done && (target_q == WrIrqStatus) && pwdata_i[IrqLostBit];
  assign pop = done && pop_q;

  bmb_irq_queue u_irq_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_event_i),
      .enable_i      (event_enable_q),
      .status_clear_i(status_clear),
      .status_o      (event_status),
      .pop_i         (pop),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .count_o       (queue_count),
      .lost_clear_i  (lost_clear),
      .lost_o        (lost),
      .irq_o         (irq_o)
  );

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
    for (int unsigned pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      ctrl_o.offset[pixel] = offset_q[pixel];
    end
    for (int unsigned entry = 0; entry < WalkEntries; entry++) begin
      ctrl_o.walk[entry] = walk_q[entry];
    end
    ctrl_o.ring_enable   = ring_enable_q;
    ctrl_o.ring_base     = ring_base_q;
    ctrl_o.ring_log2size = ring_size_q;
    ctrl_o.ring_rptr     = ring_rptr_q;
    ctrl_o.ring_level    = ring_level_q;
  end

  // Not built yet: context window, last-good table and its injection
  assign ctx_rd_pixel_o = '0;
  assign lg_req_valid_o = 1'b0;
  assign lg_req_o = '0;
  assign lg_inject_o = '0;

  // Assertions
`ifndef SYNTHESIS
  // Every access phase follows a setup phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(psel_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && !decoded_q |=> decoded_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && decoded_q && !pready_o |=> pready_o);
  // One completion per transfer, so a write takes effect once
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pready_o
  ) && !$isunknown(
      pslverr_o
  ) && !$isunknown(
      irq_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_enable_q |-> (ring_base_q & base_align_mask) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ring_size_q) >= RingSizeMin && 32'(ring_size_q) <= RingSizeMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(coarse_shots_q) + 32'(gap_shots_q) + 32'(fine_shots_q) < ShotsLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(window_ticks_q) <= WindowTicksMax && fine_span_q != '0
      && 32'(fine_span_q) <= FineSpanMax);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> prdata_o[IrqVectorValidBit]);
`endif

endmodule

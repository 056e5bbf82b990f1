// Read values of the identification, status, interrupt, ring and counter registers
module bmb_regs_status
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault
) (
    input  logic          [ApbAddrBits-1:0] addr_i,
    input  ingress_stat_t                   ingress_stat_i,
    // The register unit derives STATUS.IDLE from the sequencer's idle flag itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_stat_t                       seq_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  accum_stat_t                     accum_stat_i,
    input  result_stat_t                    result_stat_i,
    input  logic                            idle_i,
    input  logic                            selftest_busy_i,
    input  logic                            selftest_done_i,
    input  logic          [            5:0] selftest_pass_i,
    input  logic                            selftest_timeout_i,
    input  logic          [            4:0] selftest_step_i,
    input  logic                            selftest_pending_i,
    input  logic                            head_valid_i,
    input  irq_vec_t                        head_i,
    input  logic          [            4:0] queue_count_i,
    input  logic                            lost_i,
    input  logic          [ IrqSources-1:0] event_status_i,
    output logic          [ApbDataBits-1:0] read_value_o,
    output logic                            mapped_o
);

  typedef logic [ApbAddrBits-1:0] addr_t;
  typedef logic [ApbDataBits-1:0] data_t;

  // Register map
  localparam addr_t AddrId = 16'h0000;
  localparam addr_t AddrBuild = 16'h0004;
  localparam addr_t AddrStatus = 16'h000C;
  localparam addr_t AddrTimestamp = 16'h002C;
  localparam addr_t AddrIrqVector = 16'h0060;
  localparam addr_t AddrIrqStatus = 16'h0064;
  localparam addr_t AddrEventStatus = 16'h0068;
  localparam addr_t AddrRingWptr = 16'h008C;
  localparam addr_t AddrRingSent = 16'h0098;
  localparam addr_t AddrRingDropFull = 16'h009C;
  localparam addr_t AddrRingDropFifo = 16'h00A0;
  localparam addr_t AddrRingDropAge = 16'h00A4;
  localparam addr_t AddrRingErrAddr = 16'h00A8;
  localparam addr_t AddrRingErrCause = 16'h00AC;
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
  localparam addr_t AddrWatchdogs = 16'h013C;
  localparam addr_t AddrTableUpdates = 16'h0140;
  localparam addr_t AddrTableCorrected = 16'h0144;
  localparam addr_t AddrTableUncorrectable = 16'h0148;
  localparam addr_t AddrSweeps = 16'h014C;
  localparam addr_t AddrSweepMarked = 16'h0150;
  localparam addr_t AddrTableCheckErrors = 16'h0154;
  localparam addr_t AddrSelftestCtrl = 16'h0200;
  localparam addr_t AddrSelftestStatus = 16'h0204;

  // Fixed values and field positions
  localparam data_t IdValue = 32'h424D_5443;
  localparam int unsigned StatusHaltedBit = 4;
  localparam int unsigned StatusSelftestBit = 5;
  localparam int unsigned StatusRearmBit = 6;
  localparam int unsigned StatusFrameLow = 16;
  localparam int unsigned SelftestTimeoutBit = 2;
  localparam int unsigned SelftestPendingBit = 3;
  localparam int unsigned SelftestPassLow = 8;
  localparam int unsigned SelftestStepLow = 16;
  localparam int unsigned IrqVectorValidBit = 31;
  localparam int unsigned IrqLostBit = 8;

  always_comb begin
    read_value_o = '0;
    mapped_o     = 1'b1;

    unique case (addr_i)
      AddrId: read_value_o = IdValue;
      AddrBuild: begin
        read_value_o = data_t'({
          4'($clog2(Cfg.FineBinTicks)),
          3'b000,
          5'(Cfg.CounterBits),
          4'($clog2(Cfg.FineBins)),
          4'($clog2(Cfg.CoarseBins)),
          8'(Cfg.Pixels)
        });
      end
      AddrStatus: begin
        read_value_o = data_t'({seq_stat_i.phase, seq_stat_i.cleared, idle_i});
        read_value_o[StatusHaltedBit] = result_stat_i.halted;
        read_value_o[StatusSelftestBit] = selftest_busy_i;
        read_value_o[StatusRearmBit] = result_stat_i.ring_rearm;
        read_value_o[StatusFrameLow+:FrameBits] = seq_stat_i.frame;
      end
      AddrTimestamp: read_value_o = data_t'(seq_stat_i.timestamp);

      // Interrupts
      AddrIrqVector: begin
        if (head_valid_i) begin
          read_value_o = data_t'({head_i.cls, head_i.source});
          read_value_o[IrqVectorValidBit] = 1'b1;
        end
      end
      AddrIrqStatus: begin
        read_value_o = data_t'(queue_count_i);
        read_value_o[IrqLostBit] = lost_i;
      end
      AddrEventStatus: read_value_o = data_t'(event_status_i);

      // Ring
      AddrRingWptr: read_value_o = data_t'(result_stat_i.wptr);
      AddrRingSent: read_value_o = result_stat_i.sent;
      AddrRingDropFull: read_value_o = result_stat_i.dropped_full;
      AddrRingDropFifo: read_value_o = result_stat_i.dropped_fifo;
      AddrRingDropAge: read_value_o = result_stat_i.dropped_age;
      AddrRingErrAddr: read_value_o = result_stat_i.error_addr;
      AddrRingErrCause: read_value_o = data_t'(result_stat_i.error_cause);

      // Counters
      AddrRejParity: read_value_o = ingress_stat_i.rej_parity;
      AddrRejPixel: read_value_o = ingress_stat_i.rej_pixel;
      AddrRejWindow: read_value_o = ingress_stat_i.rej_window;
      AddrRejPhase: read_value_o = ingress_stat_i.rej_phase;
      AddrRejFine: read_value_o = ingress_stat_i.rej_fine;
      AddrAccepted: read_value_o = ingress_stat_i.accepted;
      AddrDropped: read_value_o = ingress_stat_i.dropped;
      AddrMarkerParity: read_value_o = ingress_stat_i.marker_parity;
      AddrShotsLost: read_value_o = ingress_stat_i.shots_lost;
      AddrFrames: read_value_o = seq_stat_i.frames;
      AddrDegradedFrames: read_value_o = seq_stat_i.degraded_frames;
      AddrTurnaround: read_value_o = seq_stat_i.turnaround;
      AddrDeadlineMisses: read_value_o = seq_stat_i.deadline_misses;
      AddrEccCorrected: read_value_o = accum_stat_i.corrected;
      AddrEccUncorrectable: read_value_o = accum_stat_i.uncorrectable;
      AddrWatchdogs: read_value_o = seq_stat_i.watchdogs;
      AddrTableUpdates: read_value_o = result_stat_i.table_updates;
      AddrTableCorrected: read_value_o = result_stat_i.table_corrected;
      AddrTableUncorrectable: read_value_o = result_stat_i.table_uncorrectable;
      AddrSweeps: read_value_o = result_stat_i.sweeps;
      AddrSweepMarked: read_value_o = result_stat_i.sweep_marked;
      AddrTableCheckErrors: read_value_o = result_stat_i.table_check_errors;

      // Self-test
      AddrSelftestCtrl: ;
      AddrSelftestStatus: begin
        read_value_o = data_t'({selftest_done_i, selftest_busy_i});
        read_value_o[SelftestTimeoutBit] = selftest_timeout_i;
        read_value_o[SelftestPendingBit] = selftest_pending_i;
        read_value_o[SelftestPassLow+:6] = selftest_pass_i;
        read_value_o[SelftestStepLow+:5] = selftest_step_i;
      end

      default: mapped_o = 1'b0;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  // BUILD holds the pixel count in eight bits, the counter width in five and the fine bin
  // width as a four-bit shift
  initial assert (Cfg.Pixels < 256 && Cfg.CounterBits < 32 && $clog2(Cfg.FineBinTicks) < 16);
`endif

endmodule

// Shared build configuration, channel structs and code tables of the TCSPC block
package bmb_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned Pixels;
    int unsigned CoarseBins;
    int unsigned FineBins;
    int unsigned CounterBits;
    int unsigned FineBinTicks;
  } bmb_cfg_t;

  localparam bmb_cfg_t CfgDefault = '{
      Pixels: 128, CoarseBins: 256, FineBins: 128, CounterBits: 12, FineBinTicks: 1
  };
  localparam bmb_cfg_t CfgSmall = '{
      Pixels: 32, CoarseBins: 128, FineBins: 64, CounterBits: 10, FineBinTicks: 4
  };
  localparam bmb_cfg_t CfgWide = '{
      Pixels: 128, CoarseBins: 256, FineBins: 128, CounterBits: 14, FineBinTicks: 1
  };

  function automatic bmb_cfg_t build_cfg(int unsigned build);
    case (build)
      1: return CfgSmall;
      2: return CfgWide;
      default: return CfgDefault;
    endcase
  endfunction

  // Fixed formats of the ports
  localparam int unsigned PixelBits = 7;
  localparam int unsigned TimeBits = 14;
  localparam int unsigned SeqBits = 16;
  localparam int unsigned TsBits = 16;
  localparam int unsigned TagBits = 2;
  localparam int unsigned FrameBits = 12;
  localparam int unsigned Lanes = 2;
  localparam int unsigned Banks = 8;
  localparam int unsigned BankBits = 3;
  localparam int unsigned CountersPerWord = 4;
  localparam int unsigned CountMaxBits = 16;
  localparam int unsigned ClipBits = 22;
  localparam int unsigned ClipSumBits = 29;
  localparam int unsigned LossBits = 24;
  localparam int unsigned PixelsMax = 128;
  localparam int unsigned WordMaxBits = 6;
  localparam int unsigned RowMaxBits = 11;
  localparam int unsigned AmbientBits = 24;
  localparam int unsigned RangeBits = 19;
  localparam int unsigned IntensityBits = 13;
  localparam int unsigned ConfBits = 6;
  localparam int unsigned WalkEntries = 64;
  localparam int unsigned Taps = 4;

  // SRAM macro geometry (ASAP7 fakeram7_2048x39 and fakeram7_128x64)
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned SmallMacroWidth = 64;
  localparam int unsigned SmallMacroDepth = 128;
  localparam int unsigned FlopArrayMaxBits = 4096;

  // AXI4 and APB4
  localparam int unsigned AxiAddrBits = 32;
  localparam int unsigned AxiDataBits = 128;
  localparam int unsigned AxiIdBits = 4;
  localparam int unsigned ApbAddrBits = 16;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned RingPtrBits = 21;
  localparam int unsigned BurstBeats = 16;

  // Derived sizes of a build
  function automatic int unsigned clog2(int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) begin
      result++;
    end
    return result;
  endfunction

  function automatic int unsigned pixel_idx_bits(bmb_cfg_t cfg);
    return clog2(cfg.Pixels);
  endfunction

  function automatic int unsigned words_per_pixel(bmb_cfg_t cfg);
    int unsigned coarse_words = cfg.CoarseBins / CountersPerWord;
    int unsigned fine_words = 2 * cfg.FineBins / CountersPerWord;
    return (coarse_words > fine_words) ? coarse_words : fine_words;
  endfunction

  function automatic int unsigned word_bits(bmb_cfg_t cfg);
    return clog2(words_per_pixel(cfg));
  endfunction

  function automatic int unsigned row_bits(bmb_cfg_t cfg);
    return 1 + pixel_idx_bits(cfg) + word_bits(cfg) - BankBits;
  endfunction

  function automatic int unsigned fold_bits(bmb_cfg_t cfg);
    return BankBits + row_bits(cfg);
  endfunction

  function automatic int unsigned data_bits(bmb_cfg_t cfg);
    return CountersPerWord * cfg.CounterBits + ClipBits;
  endfunction

  // Fine window geometry in ticks
  function automatic int unsigned coarse_bin_ticks(bmb_cfg_t cfg);
    return (1 << TimeBits) / cfg.CoarseBins;
  endfunction

  function automatic int unsigned fine_window_ticks(bmb_cfg_t cfg);
    return cfg.FineBins * cfg.FineBinTicks;
  endfunction

  // A fine window spans two coarse bins, and its bins are a power of two of ticks wide
  function automatic bit fine_geometry_ok(bmb_cfg_t cfg);
    return cfg.FineBinTicks != 0 && cfg.FineBinTicks == (1 << clog2(cfg.FineBinTicks))
        && fine_window_ticks(cfg) == 2 * coarse_bin_ticks(cfg);
  endfunction

  // Hsiao code capacity: odd-weight columns of weight three or more
  function automatic int unsigned hsiao_capacity(int unsigned check_bits);
    return (1 << (check_bits - 1)) - check_bits;
  endfunction

  function automatic int unsigned hsiao_check_bits(int unsigned covered_bits);
    int unsigned check_bits = 4;
    while (hsiao_capacity(check_bits) < covered_bits) begin
      check_bits++;
    end
    return check_bits;
  endfunction

  // Each macro column carries its own code, so a stuck address bit in one macro is caught
  function automatic int unsigned hist_slices(bmb_cfg_t cfg);
    int unsigned slices = 1;
    int unsigned slice_data;
    forever begin
      slice_data = (data_bits(cfg) + slices - 1) / slices;
      if (slice_data + hsiao_check_bits(slice_data + fold_bits(cfg)) <= MacroWidth) begin
        return slices;
      end
      slices++;
    end
  endfunction

  function automatic int unsigned hist_slice_data_bits(bmb_cfg_t cfg);
    return (data_bits(cfg) + hist_slices(cfg) - 1) / hist_slices(cfg);
  endfunction

  function automatic int unsigned hist_slice_check_bits(bmb_cfg_t cfg);
    return hsiao_check_bits(hist_slice_data_bits(cfg) + fold_bits(cfg));
  endfunction

  // The index-th Hsiao column of a code with check_bits rows. Columns of weight 3
  // come first, then 5 and so on, each weight in ascending numeric order.
  // Codes of up to 16 check bits; a 128-bit entry needs nine (hsiao_capacity(8) = 120).
  function automatic logic [15:0] hsiao_column_wide(int unsigned index, int unsigned check_bits);
    int unsigned found = 0;
    for (int unsigned weight = 3; weight <= check_bits; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_bits); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            return 16'(value);
          end
          found++;
        end
      end
    end
    return 16'h0000;
  endfunction

  // The same column for codes of at most eight check bits (the histogram slices)
  function automatic logic [7:0] hsiao_column(int unsigned index, int unsigned check_bits);
    return 8'(hsiao_column_wide(index, check_bits));
  endfunction

  // Bank hash: a 3-bit permutation keeps any aligned group of eight words on eight banks
  localparam logic [7:0][2:0] HashSbox = {3'd2, 3'd5, 3'd4, 3'd7, 3'd6, 3'd3, 3'd1, 3'd0};

  function automatic logic [BankBits-1:0] bank_hash(logic [PixelBits-1:0] pixel,
                                                    logic [2:0] word_group);
    logic [2:0] mixed;
    mixed = HashSbox[word_group ^ pixel[2:0]];
    return mixed ^ pixel[5:3] ^ {pixel[6], 1'b0, pixel[6]};
  endfunction

  // Phases and frame control
  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhaseCoarse = 2'd1,
    PhaseGap    = 2'd2,
    PhaseFine   = 2'd3
  } phase_e;

  typedef enum logic [2:0] {
    CauseNone     = 3'd0,
    CauseEcc      = 3'd1,
    CauseDeadline = 3'd2,
    CauseSequence = 3'd3,
    CauseWatchdog = 3'd4
  } cause_e;

  // Ingress to sequencer: one accepted shot marker
  typedef struct packed {
    logic [SeqBits-1:0] seq;
    logic [SeqBits-1:0] lost;
    logic jump;
  } shot_t;

  // Sequencer to ingress: what events in this cycle belong to
  typedef struct packed {
    phase_e phase;
    logic accept;
    logic [TagBits-1:0] tag;
  } phase_t;

  // Ingress to accumulator: one histogram increment
  typedef struct packed {
    logic half;
    logic [PixelBits-1:0] pixel;
    logic [WordMaxBits-1:0] word;
    logic [1:0] counter;
    logic [TagBits-1:0] tag;
  } inc_req_t;

  // Accumulator to ingress: a pixel's loss amount for one readout of a half, the clip counts
  // of its clean words plus the counters of clean words that a stopped readout discarded
  typedef struct packed {
    logic [PixelBits-1:0] pixel;
    logic [ClipSumBits-1:0] count;
  } clip_rpt_t;

  // Sequencer to accumulator
  typedef struct packed {
    logic start;
    logic half;
    logic stop;
  } scan_cmd_t;

  // With empty set the halves are read and their counters go to LOSS, without it (power-up)
  // they are only written to zero
  typedef struct packed {
    logic start;
    logic empty;
    logic [1:0] halves;
  } clear_cmd_t;

  // Accumulator scan output, one histogram word per transfer
  typedef struct packed {
    logic half;
    logic [PixelBits-1:0] pixel;
    logic [WordMaxBits-1:0] word;
    logic last;
    logic error;
    logic [CountersPerWord-1:0][CountMaxBits-1:0] count;
    logic [ClipBits-1:0] clip;
  } scan_word_t;

  // Peak search to ingress window table and fine estimator context table
  typedef struct packed {
    logic [PixelBits-1:0] pixel;
    logic [TagBits-1:0] tag;
    logic [1:0] win_valid;
    logic [1:0][TimeBits-1:0] base;
    logic [AmbientBits-1:0] ambient;
    cause_e cause;
    logic saturated;
  } ctx_t;

  // Window table entry as the fine estimator and the register window read it
  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic [1:0] win_valid;
    logic [1:0][TimeBits-1:0] base;
  } win_entry_t;

  // Frame the fine estimator is working on
  typedef struct packed {
    logic [FrameBits-1:0] frame;
    logic [TsBits-1:0] timestamp;
    logic degraded;
    logic aborted;
    logic stale;
  } frame_info_t;

  // One return of a record
  typedef struct packed {
    logic valid;
    logic merged;
    logic [RangeBits-1:0] range_mm;
    logic [IntensityBits-1:0] intensity;
    logic [ConfBits-1:0] confidence;
  } return_t;

  typedef struct packed {
    logic degraded;
    logic saturated;
    cause_e cause;
  } rec_status_t;

  // Record without its check code; the fine estimator produces it
  typedef struct packed {
    logic [PixelBits-1:0] pixel;
    logic [FrameBits-1:0] frame;
    logic [TsBits-1:0] timestamp;
    rec_status_t status;
    return_t [1:0] ret;
  } rec_body_t;

  localparam int unsigned CheckBits = 8;

  typedef struct packed {
    logic [CheckBits-1:0] check;
    rec_body_t body;
  } record_t;

  // Fine estimator to result store: a record body, the sweep's mark on its frame and whether
  // the run's processing deadline has passed, in which case the store may drop it
  typedef struct packed {
    logic late;
    logic stale;
    rec_body_t body;
  } res_t;

  // Ages and the wrap sweep
  localparam int unsigned MaxAgeBits = 14;
  localparam int unsigned StaleTicks = 16384;

  function automatic logic ts_aged(logic [TsBits-1:0] now, logic [TsBits-1:0] then);
    logic [TsBits-1:0] age;
    age = now - then;
    return age >= TsBits'(StaleTicks);
  endfunction

  // A held frame timestamp gets its stale mark in the sweep cycle, so a copy made in that
  // cycle carries it too
  function automatic frame_info_t frame_swept(frame_info_t info, logic sweep_now,
                                              logic [TsBits-1:0] now);
    frame_info_t result;
    result = info;
    result.stale = info.stale || (sweep_now && ts_aged(now, info.timestamp));
    return result;
  endfunction

  // Last-good table port of the register unit
  typedef enum logic [1:0] {
    LgRead       = 2'd0,
    LgWrite      = 2'd1,
    LgInvalidate = 2'd2
  } lg_op_e;

  typedef struct packed {
    lg_op_e op;
    logic [PixelBits-1:0] pixel;
    logic [1:0] word;
    record_t record;
  } lg_req_t;

  typedef struct packed {
    logic [ApbDataBits-1:0] data;
  } lg_rsp_t;

  // Readout words: bit 31 set marks an error word, which no data word has
  localparam logic [31:0] LgWordEmpty = 32'h8000_0001;
  localparam logic [31:0] LgWordStale = 32'h8000_0002;
  localparam logic [31:0] LgWordCorrupt = 32'h8000_0003;
  localparam logic [31:0] LgWordNoSnapshot = 32'h8000_0004;

  // Error injection on the next write of one last-good table entry
  localparam int unsigned LgFoldBits = PixelBits;

  typedef struct packed {
    logic arm;
    logic [PixelBits-1:0] pixel;
    logic [1:0] slice;
    logic [SmallMacroWidth-1:0] flip;
    logic [LgFoldBits-1:0] fold_flip;
  } lg_inject_t;

  // Record check code: CRC-8 with polynomial 0x2F, initial value 0xFF, final XOR 0xFF,
  // over the 120 body bits from bit 119 down to bit 0
  localparam logic [7:0] CrcPoly = 8'h2F;
  localparam int unsigned RecordCheckInputs = $bits(rec_body_t) + 1;

  // The CRC is affine in the body, so every check bit is the parity of the body under a mask.
  // Mask bit i is the register after body bit i alone has gone through, and the top bit,
  // taken against a constant 1, carries the initial value and the final XOR.
  function automatic logic [7:0][RecordCheckInputs-1:0] record_check_masks();
    logic [7:0][RecordCheckInputs-1:0] masks;
    logic [7:0] column = CrcPoly;
    logic [7:0] start = 8'hFF;

    for (int i = 0; i < $bits(rec_body_t); i++) begin
      for (int j = 0; j < 8; j++) begin
        masks[j][i] = column[j];
      end
      column = {column[6:0], 1'b0} ^ (column[7] ? CrcPoly : 8'h00);
      start  = {start[6:0], 1'b0} ^ (start[7] ? CrcPoly : 8'h00);
    end

    start = start ^ 8'hFF;
    for (int j = 0; j < 8; j++) begin
      masks[j][RecordCheckInputs-1] = start[j];
    end
    return masks;
  endfunction

  localparam logic [7:0][RecordCheckInputs-1:0] RecordCheckMasks = record_check_masks();

  function automatic logic [7:0] record_check(rec_body_t body);
    logic [7:0] check;
    for (int j = 0; j < 8; j++) begin
      check[j] = ^({1'b1, body} & RecordCheckMasks[j]);
    end
    return check;
  endfunction

  // ECC events of the accumulator
  typedef enum logic [1:0] {
    EccNone      = 2'd0,
    EccCorrected = 2'd1,
    EccDouble    = 2'd2,
    EccAddress   = 2'd3
  } ecc_kind_e;

  typedef struct packed {
    ecc_kind_e kind;
    logic [BankBits-1:0] bank;
    logic [RowMaxBits-1:0] row;
    logic [1:0] slice;
    logic [7:0] syndrome;
    logic half;
    logic [PixelBits-1:0] pixel;
  } ecc_evt_t;

  // Maintenance port of the accumulator
  localparam int unsigned MaintDataBits = 80;
  localparam int unsigned MaintSlicesMax = 3;

  typedef struct packed {
    logic write;
    logic raw;
    logic [BankBits-1:0] bank;
    logic [RowMaxBits-1:0] row;
    logic [MaintDataBits-1:0] data;
    logic [MaintSlicesMax-1:0][7:0] check;
  } maint_req_t;

  typedef struct packed {
    logic [MaintDataBits-1:0] data;
    logic [MaintSlicesMax-1:0][7:0] check;
    logic [MaintSlicesMax-1:0][7:0] syndrome;
    logic [MaintSlicesMax-1:0] corrected;
    logic [MaintSlicesMax-1:0] uncorrectable;
    logic [MaintSlicesMax-1:0] address;
  } maint_rsp_t;

  // Error injection on the next write to one bank and row
  typedef struct packed {
    logic arm;
    logic [BankBits-1:0] bank;
    logic [RowMaxBits-1:0] row;
    logic [1:0] slice;
    logic [MacroWidth-1:0] flip;
    logic [RowMaxBits+BankBits-1:0] fold_flip;
  } inject_t;

  // Interrupt sources and classes
  typedef enum logic [1:0] {
    ClassThreshold = 2'd0,
    ClassOverflow  = 2'd1,
    ClassError     = 2'd2,
    ClassSelfTest  = 2'd3
  } irq_class_e;

  localparam int unsigned IrqSources = 16;
  localparam int unsigned SrcRingThreshold = 0;
  localparam int unsigned SrcRingOverflow = 1;
  localparam int unsigned SrcResultOverflow = 2;
  localparam int unsigned SrcLaneDrop = 3;
  localparam int unsigned SrcRingError = 4;
  localparam int unsigned SrcLaneParity = 5;
  localparam int unsigned SrcMarkerParity = 6;
  localparam int unsigned SrcSeqGap = 7;
  localparam int unsigned SrcFrameAbort = 8;
  localparam int unsigned SrcEccUncorrectable = 9;
  localparam int unsigned SrcDeadline = 10;
  localparam int unsigned SrcWatchdog = 11;
  localparam int unsigned SrcMarkerTimeout = 12;
  localparam int unsigned SrcEccCorrected = 13;
  localparam int unsigned SrcTableError = 14;
  localparam int unsigned SrcSelfTest = 15;

  function automatic irq_class_e irq_class(int unsigned source);
    case (source)
      SrcRingThreshold: return ClassThreshold;
      SrcRingOverflow, SrcResultOverflow, SrcLaneDrop: return ClassOverflow;
      SrcSelfTest: return ClassSelfTest;
      default: return ClassError;
    endcase
  endfunction

  typedef struct packed {
    irq_class_e cls;
    logic [3:0] source;
  } irq_vec_t;

  // Runtime configuration exported by the register unit
  typedef struct packed {
    logic enable;
    logic [SeqBits-1:0] coarse_shots;
    logic [SeqBits-1:0] gap_shots;
    logic [SeqBits-1:0] fine_shots;
    logic [TimeBits:0] window_ticks;
    logic [SeqBits-1:0] seq_limit;
    logic [23:0] marker_timeout;
    logic [15:0] ts_prescale;
    logic [7:0] peak_k;
    logic [Taps-1:0][7:0] taps;
    logic [7:0] fine_k;
    logic [15:0] fine_scale;
    logic [3:0] fine_span;
    logic [23:0] watchdog_cycles;
    logic [PixelsMax-1:0][15:0] offset;
    logic [WalkEntries-1:0][15:0] walk;
    logic [PixelsMax-1:0][MaxAgeBits-1:0] max_age;
    logic ring_enable;
    logic [AxiAddrBits-1:0] ring_base;
    logic [4:0] ring_log2size;
    logic [RingPtrBits-1:0] ring_rptr;
    logic [RingPtrBits-1:0] ring_level;
  } ctrl_t;

  // Status gathered from the units
  typedef struct packed {
    logic [31:0] rej_parity;
    logic [31:0] rej_pixel;
    logic [31:0] rej_window;
    logic [31:0] rej_phase;
    logic [31:0] rej_fine;
    logic [31:0] accepted;
    logic [31:0] dropped;
    logic [31:0] marker_parity;
    logic [31:0] shots_lost;
  } ingress_stat_t;

  typedef struct packed {
    phase_e phase;
    logic idle;
    logic cleared;
    logic [FrameBits-1:0] frame;
    logic [TsBits-1:0] timestamp;
    logic [31:0] frames;
    logic [31:0] degraded_frames;
    logic [31:0] turnaround;
    logic [31:0] deadline_misses;
    logic [31:0] watchdogs;
  } seq_stat_t;

  typedef struct packed {
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
  } accum_stat_t;

  typedef struct packed {
    logic [RingPtrBits-1:0] wptr;
    logic [31:0] sent;
    logic [31:0] dropped_full;
    logic [31:0] dropped_fifo;
    logic [31:0] dropped_age;
    logic halted;
    logic [AxiAddrBits-1:0] error_addr;
    logic [1:0] error_cause;
    logic [31:0] table_updates;
    logic [31:0] table_corrected;
    logic [31:0] table_uncorrectable;
    logic [31:0] table_check_errors;
    logic [31:0] sweeps;
    logic [31:0] sweep_marked;
    logic ring_rearm;
  } result_stat_t;

endpackage

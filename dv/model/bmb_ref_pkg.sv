// Transaction-level reference model of the TCSPC block, written from the specification
package bmb_ref_pkg;
  import bmb_pkg::*;

  // The model takes whole structs and reads a few fields, and the testbench sets the class
  // members directly
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // Constants of the specification
  localparam int unsigned RangeTicks = 1 << TimeBits;
  localparam longint MmPerTickQ16 = 1227950;
  localparam int unsigned RangeShift = 24;
  localparam longint RangeRound = longint'(1) << (RangeShift - 1);
  localparam longint RangeMax = (longint'(1) << RangeBits) - 1;
  localparam longint IntensityMax = (longint'(1) << IntensityBits) - 1;
  localparam int ConfidenceMax = (1 << ConfBits) - 1;
  localparam int unsigned SpanMin = 1;
  localparam int unsigned SpanMax = 8;
  localparam int unsigned BinCentreQ8 = 128;
  localparam int unsigned ScaleShift = 16;
  localparam int unsigned FrameModulus = 1 << FrameBits;
  localparam int unsigned TagModulus = 1 << TagBits;
  localparam logic [7:0] RecordPoly = 8'h2F;
  localparam logic [7:0] RecordInit = 8'hFF;
  localparam logic [7:0] RecordXorOut = 8'hFF;
  localparam int unsigned RecordBytes = $bits(rec_body_t) / 8;

  // Products of the peak test reach 64 bits in the wide build
  typedef logic [127:0] wide_t;

  // Fine window geometry: a window spans two coarse bins in every build
  function automatic int unsigned ref_window_ticks(bmb_cfg_t cfg);
    return 2 * (RangeTicks / cfg.CoarseBins);
  endfunction

  function automatic int unsigned ref_fine_bin_ticks(bmb_cfg_t cfg);
    return ref_window_ticks(cfg) / cfg.FineBins;
  endfunction

  // Reset values that follow the build (Registers, Build values). FINE_SCALE is the
  // background scale at the reset counts of 400 coarse and 1,200 fine shots, floored to
  // Q0.16, and BUILD carries the fine bin width as a shift in bits 27:24.
  localparam int unsigned ResetCoarseShots = 400;
  localparam int unsigned ResetFineShots = 1200;

  function automatic int unsigned ref_log2(int unsigned value);
    int unsigned shift = 0;
    while ((1 << shift) < value) shift++;
    return shift;
  endfunction

  function automatic logic [31:0] ref_fine_scale_reset(bmb_cfg_t cfg);
    longint coarse_bin_ticks = longint'(RangeTicks / cfg.CoarseBins);
    return 32'((longint'(1) << ScaleShift) * ResetFineShots * ref_fine_bin_ticks(cfg) /
               (ResetCoarseShots * coarse_bin_ticks));
  endfunction

  function automatic logic [31:0] ref_build_value(bmb_cfg_t cfg);
    return 32'(cfg.Pixels) | (32'(ref_log2(cfg.CoarseBins)) << 8) |
           (32'(ref_log2(cfg.FineBins)) << 12) | (32'(cfg.CounterBits) << 16) |
           (32'(ref_log2(ref_fine_bin_ticks(cfg))) << 24);
  endfunction

  // Log index of the fine estimator, four steps per octave
  function automatic int ref_log_index(longint value);
    int lead = 0;
    if (value <= 0) return 0;
    while ((value >> (lead + 1)) != 0) lead++;
    return 4 * lead + int'(((value << 2) >> lead) & 3);
  endfunction

  // Coarse peak search
  function automatic longint peak_bin(longint hist[], int index, longint ambient);
    if (index < 0 || index >= hist.size()) return ambient;
    return hist[index];
  endfunction

  function automatic ctx_t ref_peak_raw(bmb_cfg_t cfg, int unsigned counts[], bit error,
                                        logic [Taps-1:0][7:0] taps, logic [7:0] peak_k,
                                        int unsigned pixel, logic [TagBits-1:0] tag);
    int bin_count = int'(cfg.CoarseBins);
    int bin_shift = int'(clog2(cfg.CoarseBins));
    longint count_max = (longint'(1) << cfg.CounterBits) - 1;
    longint coarse_width = longint'(RangeTicks) / longint'(bin_count);
    longint window_ticks = longint'(ref_window_ticks(cfg));
    longint base_top = longint'(RangeTicks) - window_ticks;
    longint hist[];
    longint filter[];
    longint total = 0;
    longint ambient_q8;
    longint ambient;
    longint tap_sum = 0;
    longint tap_squares = 0;
    int best[2] = '{-1, -1};
    bit pass[2] = '{1'b0, 1'b0};
    longint raw[2] = '{0, 0};
    longint base[2] = '{0, 0};
    bit clamp_low[2] = '{1'b0, 1'b0};
    bit clamp_high[2] = '{1'b0, 1'b0};
    bit saturated = 1'b0;
    ctx_t entry;

    if (counts.size() != bin_count)
      $error("ref_peak: %0d counts for %0d coarse bin_count", counts.size(), bin_count);

    // Counts, total and ambient
    hist = new[bin_count];
    for (int i = 0; i < bin_count; i++) begin
      hist[i] = (i < counts.size()) ? (longint'(counts[i]) & count_max) : 0;
      total += hist[i];
      if (hist[i] == count_max) saturated = 1'b1;
    end
    ambient_q8 = total << (8 - bin_shift);
    ambient = total >> bin_shift;

    for (int j = 0; j < Taps; j++) begin
      tap_sum += longint'(taps[j]);
      tap_squares += longint'(taps[j]) * longint'(taps[j]);
    end

    // Matched filter
    filter = new[bin_count];
    for (int i = 0; i < bin_count; i++) begin
      filter[i] = longint'(taps[0]) * peak_bin(hist, i - 1, ambient) + longint'(taps[1]) *
          peak_bin(hist, i, ambient) + longint'(taps[2]) * peak_bin(hist, i + 1, ambient) +
          longint'(taps[3]) * peak_bin(hist, i + 2, ambient);
    end

    // Two strongest local maxima, ties to the lower bin
    for (int i = 0; i < bin_count; i++) begin
      bit rising = (i == 0) || (filter[i] >= filter[i-1]);
      bit falling = (i == bin_count - 1) || (filter[i] > filter[i+1]);
      if (rising && falling) begin
        if (best[0] < 0 || filter[i] > filter[best[0]]) begin
          best[1] = best[0];
          best[0] = i;
        end else if (best[1] < 0 || filter[i] > filter[best[1]]) begin
          best[1] = i;
        end
      end
    end

    // Poisson threshold
    for (int k = 0; k < 2; k++) begin
      if (best[k] >= 0) begin
        longint excess = 256 * filter[best[k]] - ambient_q8 * tap_sum;
        wide_t excess_square = wide_t'(excess) * wide_t'(excess);
        wide_t limit = wide_t'(peak_k) * wide_t'(peak_k) * wide_t'(ambient_q8) *
                       wide_t'(tap_squares);
        pass[k] = (excess > 0) && (excess_square > limit) && !error;
      end
    end

    // Window bases
    for (int k = 0; k < 2; k++) begin
      if (pass[k]) begin
        raw[k]  = longint'(best[k]) * coarse_width + coarse_width / 2 - window_ticks / 2;
        base[k] = raw[k];
        if (raw[k] < 0) begin
          base[k] = 0;
          clamp_low[k] = 1'b1;
        end else if (raw[k] > base_top) begin
          base[k] = base_top;
          clamp_high[k] = 1'b1;
        end
      end
    end

    // Overlap: move the window that was not clamped
    if (pass[0] && pass[1]) begin
      int lower = (raw[0] < raw[1]) ? 0 : 1;
      int upper = 1 - lower;
      longint distance = base[upper] - base[lower];
      if (distance < 0) distance = -distance;
      if (distance < window_ticks) begin
        if (clamp_low[lower]) base[upper] = base[lower] + window_ticks;
        else if (clamp_high[upper]) base[lower] = base[upper] - window_ticks;
        else $error("ref_peak: windows at %0d and %0d overlap with no clamp", base[0], base[1]);
      end
    end

    entry = '0;
    entry.pixel = PixelBits'(pixel);
    entry.tag = tag;
    entry.win_valid = {pass[1], pass[0]};
    entry.base[0] = TimeBits'(base[0]);
    entry.base[1] = TimeBits'(base[1]);
    entry.ambient = AmbientBits'(ambient_q8);
    entry.cause = error ? CauseEcc : CauseNone;
    entry.saturated = saturated;
    return entry;
  endfunction

  // Register form used by the top-level scoreboard
  function automatic ctx_t ref_peak(bmb_cfg_t cfg, ctrl_t ctrl, int unsigned counts[], bit error,
                                    logic [PixelBits-1:0] pixel, logic [TagBits-1:0] tag = '0);
    return ref_peak_raw(cfg, counts, error, ctrl.taps, ctrl.peak_k, int'(pixel), tag);
  endfunction

  // Fine estimator

  // One return with its sort keys
  typedef struct {
    longint signal;
    int window;
    int peak;
    return_t ret;
  } ref_return_t;

  function automatic bit return_before(ref_return_t first, ref_return_t second);
    if (first.signal != second.signal) return first.signal > second.signal;
    if (first.window != second.window) return first.window < second.window;
    return first.peak < second.peak;
  endfunction

  function automatic bit fine_significant(longint count, longint background, longint k_square);
    longint excess = 256 * count - background;
    return (excess > 0) && (excess * excess > k_square * background);
  endfunction

  // Centroid, range, intensity and confidence of one return
  function automatic ref_return_t fine_return(
      longint hist[], int peak, int span, longint base, longint bin_ticks, longint background,
      logic signed [15:0] offset, logic signed [15:0] walk[WalkEntries], bit merged, int window);
    int bin_count = hist.size();
    int low = (peak - span < 0) ? 0 : peak - span;
    int high = (peak + span > bin_count - 1) ? bin_count - 1 : peak + span;
    longint signal = 0;
    longint moment = 0;
    longint centroid;
    longint position;
    longint intensity;
    int walk_index;
    longint corrected;
    longint range;
    longint under;
    int confidence;
    ref_return_t result;

    for (int i = low; i <= high; i++) begin
      longint net = 256 * hist[i] - background;
      if (net < 0) net = 0;
      signal += net;
      moment += longint'(i) * net - longint'(low) * net;
    end
    if (signal <= 0) $error("ref_fine: empty centroid at bin %0d", peak);
    centroid  = (signal > 0) ? (moment * 256) / signal : 0;
    position  = 256 * base + bin_ticks * (256 * longint'(low) + centroid) +
                bin_ticks * longint'(BinCentreQ8);

    intensity = signal >> 8;
    if (intensity > IntensityMax) intensity = IntensityMax;
    walk_index = ref_log_index(intensity);
    if (walk_index > WalkEntries - 1) walk_index = WalkEntries - 1;
    corrected = position + longint'(walk[walk_index]) + longint'(offset);

    if (corrected < 0) corrected = 0;
    range = (corrected * MmPerTickQ16 + RangeRound) >> RangeShift;
    if (range > RangeMax) range = RangeMax;

    under = (background * (longint'(high) - longint'(low) + 1)) >> 8;
    confidence = 2 * ref_log_index(intensity) - ref_log_index(intensity + under);
    if (confidence < 0) confidence = 0;
    if (confidence > ConfidenceMax) confidence = ConfidenceMax;

    result.signal = signal;
    result.window = window;
    result.peak = peak;
    result.ret = '0;
    result.ret.valid = 1'b1;
    result.ret.merged = merged;
    result.ret.range_mm = RangeBits'(range);
    result.ret.intensity = IntensityBits'(intensity);
    result.ret.confidence = ConfBits'(confidence);
    return result;
  endfunction

  function automatic rec_body_t ref_fine_raw(
      bmb_cfg_t cfg, ctx_t ctx, win_entry_t win, int unsigned counts[], bit error,
      logic [7:0] fine_k, logic [15:0] fine_scale, logic [3:0] fine_span,
      logic signed [15:0] offset, logic signed [15:0] walk[WalkEntries], frame_info_t frame);
    int bin_count = int'(cfg.FineBins);
    longint bin_ticks = longint'(ref_fine_bin_ticks(cfg));
    longint count_max = (longint'(1) << cfg.CounterBits) - 1;
    longint background = (longint'(ctx.ambient) * longint'(fine_scale)) >> ScaleShift;
    longint k_square = longint'(fine_k) * longint'(fine_k);
    int span = int'(fine_span);
    bit saturated = ctx.saturated;
    cause_e cause;
    ref_return_t found[$];
    rec_body_t body;

    if (span < SpanMin) span = SpanMin;
    if (span > SpanMax) span = SpanMax;
    if (counts.size() != 2 * bin_count)
      $error("ref_fine: %0d counts for two windows of %0d bins", counts.size(), bin_count);

    foreach (counts[i]) begin
      if ((longint'(counts[i]) & count_max) == count_max) saturated = 1'b1;
    end

    if (ctx.cause != CauseNone) cause = ctx.cause;
    else if (error) cause = CauseEcc;
    else cause = CauseNone;

    // Peaks of each valid window
    for (int window = 0; window < 2; window++) begin
      longint hist[] = new[bin_count];
      longint base = longint'(win.base[window]);
      int first = 0;
      int second = -1;
      int separation;
      bit merged;
      ref_return_t peak_return;
      if (!win.win_valid[window] || cause != CauseNone) continue;
      for (int i = 0; i < bin_count; i++) begin
        int index = window * bin_count + i;
        hist[i] = (index < counts.size()) ? (longint'(counts[index]) & count_max) : 0;
        if (hist[i] > hist[first]) first = i;
      end
      if (!fine_significant(hist[first], background, k_square)) continue;

      for (int i = 0; i < bin_count; i++) begin
        int distance = (i > first) ? i - first : first - i;
        bit left_ok = (i == 0) || (hist[i] >= hist[i-1]);
        bit right_ok = (i == bin_count - 1) || (hist[i] >= hist[i+1]);
        bit stronger = (second < 0) || (hist[i] > hist[second]);
        if (distance > span && left_ok && right_ok && stronger) begin
          if (fine_significant(hist[i], background, k_square)) second = i;
        end
      end

      separation = (second > first) ? second - first : first - second;
      merged = (second >= 0) && (separation <= 2 * span);
      peak_return = fine_return(hist, first, span, base, bin_ticks, background, offset, walk,
                                merged, window);
      found.push_back(peak_return);
      if (second >= 0 && !merged) begin
        peak_return = fine_return(hist, second, span, base, bin_ticks, background, offset, walk,
                                  1'b0, window);
        found.push_back(peak_return);
      end
    end

    // Strongest first
    for (int i = 1; i < found.size(); i++) begin
      for (int j = i; j > 0 && return_before(found[j], found[j-1]); j--) begin
        ref_return_t held = found[j];
        found[j]   = found[j-1];
        found[j-1] = held;
      end
    end

    body = '0;
    body.pixel = ctx.pixel;
    body.frame = frame.frame;
    body.timestamp = frame.timestamp;
    body.status.degraded = frame.degraded;
    body.status.saturated = saturated;
    body.status.cause = cause;
    for (int r = 0; r < 2 && r < found.size(); r++) body.ret[r] = found[r].ret;
    return body;
  endfunction

  // Register form used by the top-level scoreboard
  function automatic rec_body_t ref_fine(bmb_cfg_t cfg, ctrl_t ctrl, int unsigned counts[],
                                         bit error, ctx_t ctx, win_entry_t win, frame_info_t frame);
    logic signed [15:0] walk[WalkEntries];
    foreach (walk[j]) walk[j] = ctrl.walk[j];
    return ref_fine_raw(
        cfg,
        ctx,
        win,
        counts,
        error,
        ctrl.fine_k,
        ctrl.fine_scale,
        ctrl.fine_span,
        ctrl.offset[ctx.pixel],
        walk,
        frame
    );
  endfunction

  // Records without an estimation

  // A pixel given up by a watchdog or an aborted frame carries the frame's number, timestamp
  // and degraded flag, the cause, SATURATED clear and no returns
  function automatic rec_body_t ref_cause_record(int unsigned pixel, frame_info_t frame,
                                                 cause_e cause);
    rec_body_t body = '0;
    body.pixel = PixelBits'(pixel);
    body.frame = frame.frame;
    body.timestamp = frame.timestamp;
    body.status.degraded = frame.degraded;
    body.status.cause = cause;
    return body;
  endfunction

  // Context entry of a pixel the peak search gave up
  function automatic ctx_t ref_watchdog_ctx(int unsigned pixel, logic [TagBits-1:0] tag);
    ctx_t entry = '0;
    entry.pixel = PixelBits'(pixel);
    entry.tag = tag;
    entry.cause = CauseWatchdog;
    return entry;
  endfunction

  // Interrupt sources and classes (Interface, Interrupts). Expected vectors come from these
  // rather than from the design's codes in bmb_pkg, and the prefix keeps the two sets apart
  // under wildcard imports of both packages.
  localparam int unsigned RefSrcRingThreshold = 0;
  localparam int unsigned RefSrcRingOverflow = 1;
  localparam int unsigned RefSrcResultOverflow = 2;
  localparam int unsigned RefSrcLaneDrop = 3;
  localparam int unsigned RefSrcRingError = 4;
  localparam int unsigned RefSrcLaneParity = 5;
  localparam int unsigned RefSrcMarkerParity = 6;
  localparam int unsigned RefSrcSeqGap = 7;
  localparam int unsigned RefSrcFrameAbort = 8;
  localparam int unsigned RefSrcEccUncorrectable = 9;
  localparam int unsigned RefSrcDeadline = 10;
  localparam int unsigned RefSrcWatchdog = 11;
  localparam int unsigned RefSrcMarkerTimeout = 12;
  localparam int unsigned RefSrcEccCorrected = 13;
  localparam int unsigned RefSrcTableError = 14;
  localparam int unsigned RefSrcSelfTest = 15;

  typedef enum logic [1:0] {
    RefClassThreshold = 2'd0,
    RefClassOverflow  = 2'd1,
    RefClassError     = 2'd2,
    RefClassSelfTest  = 2'd3
  } ref_class_e;

  function automatic ref_class_e ref_source_class(int unsigned source);
    case (source)
      RefSrcRingThreshold: return RefClassThreshold;
      RefSrcRingOverflow, RefSrcResultOverflow, RefSrcLaneDrop: return RefClassOverflow;
      RefSrcSelfTest: return RefClassSelfTest;
      default: return RefClassError;
    endcase
  endfunction

  // Interrupt vector as IRQ_VECTOR returns it
  function automatic logic [31:0] ref_irq_vector(int unsigned source);
    return 32'h8000_0000 | (32'(ref_source_class(source)) << 4) | 32'(source & 15);
  endfunction

  // Tail of a disabled frame: the estimation must end this many cycles after its end marker
  function automatic longint ref_tail_deadline(int unsigned coarse_shots, int unsigned gap_shots);
    return longint'(coarse_shots + gap_shots) * 1125;
  endfunction

  // Histogram SRAM faults

  // ECC kind a flip of one physical bit of a macro column gives: bits above the slice's data
  // and check bits are written as zero and ignored on read
  function automatic ecc_kind_e ref_flip_kind(bmb_cfg_t cfg, int unsigned bit_index,
                                              int unsigned flips = 1);
    int unsigned used = hist_slice_data_bits(cfg) + hist_slice_check_bits(cfg);
    if (bit_index >= used) return EccNone;
    return (flips == 1) ? EccCorrected : EccDouble;
  endfunction

  // Syndrome classes of an SECDED code with the address folded in: a stored check bit gives
  // its own unit vector, a data bit or an address bit an odd weight of three or more, and
  // two flipped bits a non-zero even weight
  function automatic bit ref_syndrome_fits(bmb_cfg_t cfg, ecc_kind_e kind, int unsigned first_bit,
                                           logic [7:0] syndrome);
    int unsigned data = hist_slice_data_bits(cfg);
    int unsigned weight = $countones(syndrome);
    case (kind)
      EccCorrected:
        if (first_bit >= data) return syndrome == 8'(1 << (first_bit - data));
        else return weight >= 3 && weight[0];
      EccDouble: return weight != 0 && !weight[0];
      EccAddress: return weight >= 3 && weight[0];
      default: return syndrome == '0;
    endcase
  endfunction

  // Error log: the first ECC event since the last clear, where an uncorrectable event
  // replaces a corrected one and nothing replaces an uncorrectable one
  /* verilator lint_off DECLFILENAME */
  class bmb_ref_errlog;
    ecc_evt_t entry;
    logic [FrameBits-1:0] frame;

    function new();
      clear();
    endfunction

    function void clear();
      entry = '0;
      frame = '0;
    endfunction

    function void log(ecc_evt_t event_item, logic [FrameBits-1:0] event_frame);
      bit take = (entry.kind == EccNone) ||
                 (entry.kind == EccCorrected && event_item.kind inside {EccDouble, EccAddress});
      if (event_item.kind == EccNone || !take) return;
      entry = event_item;
      frame = event_frame;
    endfunction

    // Whether the logged event may be this one: replacement is by kind only
    function bit may_hold(ecc_kind_e kind);
      if (kind == EccNone) return 1'b0;
      if (entry.kind == EccNone) return 1'b1;
      return entry.kind == EccCorrected && kind != EccCorrected;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // Record check code, one message byte at a time
  function automatic logic [7:0] crc_byte(logic [7:0] value);
    logic [7:0] remainder = value;
    for (int step = 0; step < 8; step++) begin
      remainder = remainder[7] ? ((remainder << 1) ^ RecordPoly) : (remainder << 1);
    end
    return remainder;
  endfunction

  function automatic logic [7:0] ref_check(rec_body_t body);
    logic [$bits(rec_body_t)-1:0] message = body;
    logic [7:0] crc = RecordInit;
    for (int index = RecordBytes - 1; index >= 0; index--) begin
      crc = crc_byte(crc ^ message[index*8+:8]);
    end
    return crc ^ RecordXorOut;
  endfunction

  // Histogram word placement, with the package's bank_hash as the permutation
  function automatic int unsigned ref_bank(bmb_cfg_t cfg, int unsigned pixel, int unsigned word);
    logic [WordMaxBits-1:0] index = WordMaxBits'(word % words_per_pixel(cfg));
    logic [BankBits-1:0] bank = index[2:0] ^ bank_hash(PixelBits'(pixel), index[5:3]);
    return int'(bank);
  endfunction

  function automatic int unsigned ref_row(bmb_cfg_t cfg, int unsigned half, int unsigned pixel,
                                          int unsigned word);
    int unsigned group_bits = word_bits(cfg) - BankBits;
    int unsigned group = (word % words_per_pixel(cfg)) >> BankBits;
    return (((half & 1) << pixel_idx_bits(cfg) | (pixel % cfg.Pixels)) << group_bits) | group;
  endfunction

  // The word of an aligned group of eight that lands in a given bank
  function automatic int unsigned ref_word_in_bank(bmb_cfg_t cfg, int unsigned pixel,
                                                   int unsigned group, int unsigned bank);
    logic [2:0] low = BankBits'(bank) ^ bank_hash(PixelBits'(pixel), 3'(group));
    return ((group << BankBits) | int'(low)) % words_per_pixel(cfg);
  endfunction

  // Event checks
  typedef enum int {
    RejNone,
    RejParity,
    RejPixel,
    RejWindow,
    RejPhase,
    RejFine
  } rej_e;

  // Classes sit in the package so the testbench needs one file
  /* verilator lint_off DECLFILENAME */
  class bmb_ref_ingress;
    bmb_cfg_t cfg;
    int unsigned window_ticks = RangeTicks;
    phase_e phase = PhaseIdle;
    bit accept;
    logic [TagBits-1:0] tag;
    win_entry_t windows[PixelsMax];
    longint unsigned rejects[rej_e];
    longint unsigned accepted;

    function new(bmb_cfg_t build);
      cfg = build;
      reset();
    endfunction

    function void reset();
      window_ticks = RangeTicks;
      phase = PhaseIdle;
      accept = 1'b0;
      tag = '0;
      foreach (windows[pixel]) windows[pixel] = '0;
      rejects.delete();
      accepted = 0;
    endfunction

    function void set_phase(phase_t value);
      phase = value.phase;
      accept = value.accept;
      tag = value.tag;
    endfunction

    // A context from the peak search overwrites the pixel's entry
    function void write_window(ctx_t ctx);
      if (int'(ctx.pixel) < int'(cfg.Pixels))
        windows[ctx.pixel] = '{tag: ctx.tag, win_valid: ctx.win_valid, base: ctx.base};
    endfunction

    // Gap start clears the valid bits only
    function void clear_windows();
      foreach (windows[pixel]) windows[pixel].win_valid = '0;
    endfunction

    // Checks one event against an explicit window entry
    function rej_e check_entry(int pixel, int time_tick, bit parity, win_entry_t entry,
                               output int half, output int word, output int counter);
      logic [PixelBits-1:0] pixel_bits = PixelBits'(pixel);
      logic [TimeBits-1:0] time_bits = TimeBits'(time_tick);
      int coarse_shift = TimeBits - int'(clog2(cfg.CoarseBins));
      int fine_bins = int'(cfg.FineBins);
      int window_width = int'(ref_window_ticks(cfg));
      int bin_ticks = int'(ref_fine_bin_ticks(cfg));
      half = 0;
      word = 0;
      counter = 0;

      if ((^pixel_bits) ^ (^time_bits) ^ parity) return RejParity;
      if (pixel >= int'(cfg.Pixels)) return RejPixel;
      if (time_tick >= int'(window_ticks)) return RejWindow;
      if (!accept || !(phase inside {PhaseCoarse, PhaseFine})) return RejPhase;

      if (phase == PhaseCoarse) begin
        int bin = time_tick >> coarse_shift;
        word = bin >> 2;
        counter = bin & 3;
        return RejNone;
      end

      for (int k = 0; k < 2; k++) begin
        int base = int'(entry.base[k]);
        if (entry.win_valid[k] && entry.tag == tag && time_tick >= base &&
            time_tick < base + window_width) begin
          int bin = (time_tick - base) / bin_ticks;
          half = 1;
          word = k * (fine_bins / CountersPerWord) + (bin >> 2);
          counter = bin & 3;
          return RejNone;
        end
      end
      return RejFine;
    endfunction

    // Checks one event against the model's own window table and counts the outcome
    function rej_e check(int pixel, int time_tick, bit parity, output int half, output int word,
                         output int counter);
      win_entry_t entry = (pixel >= 0 && pixel < int'(cfg.Pixels)) ? windows[pixel] : '0;
      rej_e cause = check_entry(pixel, time_tick, parity, entry, half, word, counter);
      if (cause == RejNone) accepted++;
      else if (rejects.exists(cause)) rejects[cause]++;
      else rejects[cause] = 1;
      return cause;
    endfunction
  endclass

  // Frame sequencing by marker

  // Outcome of one marker. Phase, frame and index are those of the events in its cycle.
  typedef struct {
    bit good;
    bit jump;
    int unsigned lost;
    bit abort;
    int unsigned aborted_frame;
    bit ended;
    int unsigned ended_frame;
    bit ended_degraded;
    bit started;
    bit regrid;
    bit gap_start;
    bit fine_start;
    bit running;
    phase_e phase;
    int unsigned frame;
    int unsigned index;
    logic [TagBits-1:0] tag;
    bit degraded;
  } ref_marker_t;

  class bmb_ref_seq;
    // Registers, as written by the host
    int unsigned coarse_shots = 400;
    int unsigned gap_shots = 20;
    int unsigned fine_shots = 1200;
    int unsigned seq_limit = 64;
    bit enable;
    // The model has no clock, so the testbench tells it when the power-up and abort clears end
    bit ready = 1'b1;

    // Counts frozen at a start from idle
    int unsigned coarse;
    int unsigned gap;
    int unsigned fine;

    bit have_seq;
    logic [SeqBits-1:0] last_seq;
    bit running;
    logic [SeqBits-1:0] first_seq;
    int unsigned frame;
    int unsigned index;
    bit degraded;
    phase_e phase = PhaseIdle;
    bit started_once;

    longint unsigned marker_parity;
    longint unsigned shots_lost;
    longint unsigned seq_gaps;
    longint unsigned frames;
    longint unsigned degraded_frames;
    longint unsigned aborts;

    function new();
      reset();
    endfunction

    function void reset();
      have_seq = 1'b0;
      last_seq = '0;
      running = 1'b0;
      first_seq = '0;
      frame = 0;
      index = 0;
      degraded = 1'b0;
      phase = PhaseIdle;
      started_once = 1'b0;
      marker_parity = 0;
      shots_lost = 0;
      seq_gaps = 0;
      frames = 0;
      degraded_frames = 0;
      aborts = 0;
    endfunction

    function int unsigned frame_shots();
      return coarse + gap + fine;
    endfunction

    function phase_e phase_of(int unsigned shot);
      if (shot < coarse) return PhaseCoarse;
      if (shot < coarse + gap) return PhaseGap;
      return PhaseFine;
    endfunction

    function logic [TagBits-1:0] tag();
      return TagBits'(frame % TagModulus);
    endfunction

    local function void start(logic [SeqBits-1:0] seq, bit from_idle);
      if (from_idle) begin
        coarse = coarse_shots;
        gap = gap_shots;
        fine = fine_shots;
      end
      frame = started_once ? (frame + 1) % FrameModulus : 0;
      started_once = 1'b1;
      running = 1'b1;
      first_seq = seq;
      index = 0;
      degraded = 1'b0;
      frames++;
    endfunction

    // MARKER_TIMEOUT without a marker while a frame runs
    function bit timeout();
      if (!running) return 1'b0;
      running = 1'b0;
      phase   = PhaseIdle;
      aborts++;
      if (degraded) degraded_frames++;
      return 1'b1;
    endfunction

    function ref_marker_t marker(logic [SeqBits-1:0] seq, bit parity);
      ref_marker_t outcome;
      logic [SeqBits-1:0] delta;
      phase_e old_phase = phase;

      outcome.good = 1'b0;
      outcome.jump = 1'b0;
      outcome.lost = 0;
      outcome.abort = 1'b0;
      outcome.aborted_frame = 0;
      outcome.ended = 1'b0;
      outcome.ended_frame = 0;
      outcome.ended_degraded = 1'b0;
      outcome.started = 1'b0;
      outcome.regrid = 1'b0;
      outcome.gap_start = 1'b0;
      outcome.fine_start = 1'b0;
      outcome.phase = phase;
      outcome.running = running;
      outcome.frame = frame;
      outcome.index = index;
      outcome.tag = tag();
      outcome.degraded = degraded;

      if ((^seq) ^ parity) begin
        marker_parity++;
        return outcome;
      end
      outcome.good = 1'b1;

      // Delta to the last good marker
      delta = seq - last_seq;
      if (have_seq) begin
        if (delta == 0 || int'(delta) > int'(seq_limit)) begin
          if (delta != 1) outcome.jump = 1'b1;
        end else if (delta >= 2) begin
          outcome.lost = int'(delta) - 1;
        end
      end
      have_seq = 1'b1;
      last_seq = seq;
      if (outcome.lost != 0) begin
        shots_lost += longint'(outcome.lost);
        seq_gaps++;
      end

      if (running && outcome.jump) begin
        outcome.abort = 1'b1;
        outcome.aborted_frame = frame;
        aborts++;
        if (degraded) degraded_frames++;
        running = 1'b0;
        phase   = PhaseIdle;
      end else if (!running) begin
        if (enable && ready) start(seq, 1'b1);
        outcome.started = running;
      end else begin
        logic [SeqBits-1:0] distance = seq - first_seq;
        int unsigned shot = int'(distance);
        int unsigned total = frame_shots();
        if (shot >= total) begin
          // Lost shots are split at the frame boundary
          bit old_lost = (outcome.lost != 0) && (shot - outcome.lost < total);
          bit new_lost = (outcome.lost != 0) && (shot > total);
          outcome.ended = 1'b1;
          outcome.ended_frame = frame;
          outcome.ended_degraded = degraded || old_lost;
          if (outcome.ended_degraded) degraded_frames++;
          running = 1'b0;
          phase   = PhaseIdle;
          if (enable) begin
            if (shot >= total + coarse) begin
              start(seq, 1'b0);
              outcome.regrid = 1'b1;
            end else begin
              logic [SeqBits-1:0] next_first = first_seq + SeqBits'(total);
              start(next_first, 1'b0);
              index = shot - total;
            end
            degraded = new_lost;
            outcome.started = 1'b1;
          end
        end else begin
          index = shot;
          if (outcome.lost != 0) degraded = 1'b1;
        end
      end

      if (running) phase = phase_of(index);
      // A new frame always starts in its coarse phase
      outcome.gap_start = running && !outcome.started && old_phase == PhaseCoarse &&
                          phase != PhaseCoarse;
      outcome.fine_start = running && !outcome.started && old_phase != PhaseFine &&
                           phase == PhaseFine;
      outcome.running = running;
      outcome.phase = phase;
      outcome.frame = frame;
      outcome.index = index;
      outcome.tag = tag();
      outcome.degraded = degraded;
      return outcome;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

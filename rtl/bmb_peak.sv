// Coarse peak search. Each pixel's coarse words stream through a matched filter at one word
// per cycle, and the two strongest local maxima of the filter output are kept on the fly. At
// the pixel's last word a finishing pipeline adds the three edge outputs that need the ambient,
// applies the Poisson threshold on squares and writes one context entry with the window bases.
// A watchdog expiry gives up the pixel whose entry is next: it gets an entry with cause
// watchdog at once, the rest of its words are taken but not filtered, and a finish already on
// its way for it is dropped.
module bmb_peak
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type ctx_t = bmb_pkg::ctx_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the taps and the threshold are read from the register struct
    input  ctrl_t                    ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     start_i,
    input  logic       [TagBits-1:0] tag_i,
    input  logic                     deadline_i,
    input  logic                     watchdog_i,
    output logic                     busy_o,
    output logic                     progress_o,
    input  logic                     scan_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The half and clip fields belong to other consumers of the scan
    input  scan_word_t               scan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     scan_ready_o,
    output logic                     ctx_valid_o,
    output ctx_t                     ctx_o
);

  // Build sizes
  localparam int unsigned Bins = Cfg.CoarseBins;
  localparam int unsigned BinBits = clog2(Bins);
  localparam int unsigned Words = Bins / CountersPerWord;
  localparam int unsigned WordBits = clog2(Words);
  localparam int unsigned CountBits = Cfg.CounterBits;
  localparam int unsigned Pixels = Cfg.Pixels;
  localparam int unsigned PixelCountBits = PixelBits + 1;
  localparam logic [CountBits-1:0] CountMax = '1;

  // Arithmetic widths
  localparam int unsigned TapBits = 8;
  localparam int unsigned ThresholdBits = 8;
  localparam int unsigned TapSumBits = TapBits + 2;
  localparam int unsigned TapSquareSumBits = 2 * TapBits + 2;
  localparam int unsigned ProductBits = TapBits + CountBits;
  localparam int unsigned FilterBits = CountBits + TapSumBits;
  localparam int unsigned TotalBits = CountBits + BinBits;
  localparam int unsigned AmbShift = 8 - BinBits;
  localparam int unsigned AmbBits = CountBits + 8;
  localparam int unsigned ThresholdSquareBits = 2 * ThresholdBits;
  localparam int unsigned ScaleBits = ThresholdSquareBits + TapSquareSumBits;

  // The held pixel values must outlive the finishing steps of the pixel
  localparam int unsigned FinishCycles = 20;

  typedef struct packed {
    logic                  valid;
    logic [FilterBits-1:0] value;
    logic [BinBits-1:0]    bin;
  } cand_t;

  localparam cand_t NoCand = '0;

  function automatic logic [ProductBits-1:0] tap_product(logic [TapBits-1:0] tap,
                                                         logic [CountBits-1:0] count);
    return ProductBits'(tap) * ProductBits'(count);
  endfunction

  function automatic logic [TapSquareSumBits-1:0] tap_square(logic [TapBits-1:0] tap);
    return TapSquareSumBits'(tap) * TapSquareSumBits'(tap);
  endfunction

  // Frame control
  logic                                   ready_q;
  logic                                   active_q;
  logic                                   flush_q;
  logic                                   ctx_valid_q;
  logic [       TagBits-1:0]              tag_q;
  logic [          Taps-1:0][TapBits-1:0] taps_q;
  logic [ ThresholdBits-1:0]              threshold_q;
  logic [      WordBits-1:0]              in_word_q;
  logic [PixelCountBits-1:0]              in_pixel_q;
  logic [PixelCountBits-1:0]              out_pixel_q;
  logic                                   start;
  logic                                   kill;
  logic                                   flush_now;
  logic                                   take;
  logic                                   feed;
  logic                                   take_first;
  logic                                   take_last;
  logic                                   finish_done;

  assign scan_ready_o = ready_q;
  assign ctx_valid_o = ctx_valid_q;
  assign start = start_i && !busy_o;
  assign kill = deadline_i && active_q && !flush_q;
  assign flush_now = flush_q || kill;
  assign take         = scan_valid_i && ready_q && active_q && !flush_now
                        && (in_pixel_q < PixelCountBits'(Pixels));
  assign take_first = in_word_q == '0;
  assign take_last = in_word_q == WordBits'(Words - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      tag_q       <= '0;
      taps_q      <= '0;
      threshold_q <= '0;
    end else begin
      ready_q <= 1'b1;
      if (start) begin
        tag_q       <= tag_i;
        taps_q      <= ctrl_i.taps;
        threshold_q <= ctrl_i.peak_k;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_word_q  <= '0;
      in_pixel_q <= '0;
    end else if (start) begin
      in_word_q  <= '0;
      in_pixel_q <= '0;
    end else if (take) begin
      in_word_q <= take_last ? '0 : in_word_q + 1'b1;
      if (take_last) begin
        in_pixel_q <= in_pixel_q + 1'b1;
      end
    end
  end

  // Watchdog
  logic wd_hit;
  logic wd_q;
  logic emit_finish;
  logic give_up;
  logic skip_now;
  logic discard_q;
  logic discard;

  // A pixel given up before its last word was taken has its entry already, so every word of
  // it is dropped, also when the watchdog has run ahead of the scan. Only a pixel whose last
  // word was taken leaves a finish to drop, and at most one finish is on its way at a time.
  assign wd_hit = watchdog_i && active_q && !flush_now;
  assign discard = finish_done && discard_q;
  assign emit_finish = finish_done && !discard;
  assign give_up = active_q && !flush_now && !emit_finish && (wd_hit || wd_q);
  assign skip_now = (in_pixel_q < out_pixel_q) || (give_up && (in_pixel_q == out_pixel_q));
  assign feed = take && !skip_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_q      <= 1'b0;
      discard_q <= 1'b0;
    end else if (start || kill) begin
      wd_q      <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      wd_q <= (wd_q || wd_hit) && !give_up && active_q;
      discard_q <= (discard_q && !finish_done) || (give_up && (in_pixel_q > out_pixel_q));
    end
  end

  // A finish of a given-up last pixel can still be on its way when the last entry has gone out
  assign busy_o = active_q || ctx_valid_q || discard_q;

  // Per-frame sums of the taps
  logic [         TapSumBits-1:0] tap_sum_d;
  logic [   TapSquareSumBits-1:0] tap_square_sum_d;
  logic [         TapSumBits-1:0] tap_sum_q;
  logic [   TapSquareSumBits-1:0] tap_square_sum_q;
  logic [ThresholdSquareBits-1:0] threshold_square_q;
  logic [          ScaleBits-1:0] scale;

  always_comb begin
    tap_sum_d        = '0;
    tap_square_sum_d = '0;
    for (int j = 0; j < Taps; j++) begin
      tap_sum_d        = tap_sum_d + TapSumBits'(taps_q[j]);
      tap_square_sum_d = tap_square_sum_d + tap_square(taps_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_sum_q          <= '0;
      tap_square_sum_q   <= '0;
      threshold_square_q <= '0;
    end else begin
      tap_sum_q          <= tap_sum_d;
      tap_square_sum_q   <= tap_square_sum_d;
      threshold_square_q <= ThresholdSquareBits'(threshold_q) * ThresholdSquareBits'(threshold_q);
    end
  end

  bmb_peak_mul #(
      .AWidth(ThresholdSquareBits),
      .BWidth(TapSquareSumBits)
  ) u_scale_mul (
      .clk_i    (clk_i),
      .a_i      (threshold_square_q),
      .b_i      (tap_square_sum_q),
      .product_o(scale)
  );

  // Stage 0: seven-bin window, bins 4w-3 .. 4w+3
  logic [CountersPerWord-1:0][CountBits-1:0] word_counts;
  logic [                6:0][CountBits-1:0] window_q;
  logic [                2:0][CountBits-1:0] low_bins_q;
  logic [                2:0][CountBits-1:0] done_low_q;
  logic [                2:0][CountBits-1:0] done_high_q;
  logic                                      valid0_q;
  logic                                      first0_q;
  logic                                      second0_q;
  logic                                      last0_q;
  logic [       WordBits-1:0]                word0_q;
  logic                                      error0_q;
  logic                                      sat0_q;

  always_comb begin
    for (int c = 0; c < CountersPerWord; c++) begin
      word_counts[c] = scan_i.count[c][CountBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
    end else begin
      valid0_q <= feed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (feed) begin
      window_q[2:0] <= take_first ? '0 : window_q[6:4];
      window_q[6:3] <= word_counts;
      first0_q <= take_first;
      second0_q <= in_word_q == WordBits'(1);
      last0_q <= take_last;
      word0_q <= in_word_q;
      error0_q <= scan_i.error;
      sat0_q        <= (word_counts[0] == CountMax) || (word_counts[1] == CountMax)
                       || (word_counts[2] == CountMax) || (word_counts[3] == CountMax);
      if (take_first) begin
        low_bins_q <= word_counts[2:0];
      end
      if (take_last) begin
        done_low_q  <= low_bins_q;
        done_high_q <= word_counts[3:1];
      end
    end
  end

  // Stage 1: tap products of F[4w-2] .. F[4w+1]
  logic [          3:0][Taps-1:0][ProductBits-1:0] product_q;
  logic [CountBits+1:0]                            word_sum_q;
  logic                                            valid1_q;
  logic                                            first1_q;
  logic                                            second1_q;
  logic                                            last1_q;
  logic [ WordBits-1:0]                            word1_q;
  logic                                            error1_q;
  logic                                            sat1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < Taps; j++) begin
        product_q[k][j] <= tap_product(taps_q[j], window_q[k+j]);
      end
    end
    word_sum_q <= (CountBits + 2)'(window_q[3]) + (CountBits + 2)'(window_q[4])
                  + (CountBits + 2)'(window_q[5]) + (CountBits + 2)'(window_q[6]);
    first1_q <= first0_q;
    second1_q <= second0_q;
    last1_q <= last0_q;
    word1_q <= word0_q;
    error1_q <= error0_q;
    sat1_q <= sat0_q;
  end

  // Stage 2: filter outputs and pixel totals
  logic [           3:0][FilterBits-1:0] filter_d;
  logic [           3:0][FilterBits-1:0] filter_q;
  logic [ TotalBits-1:0]                 total_d;
  logic [ TotalBits-1:0]                 total_q;
  logic                                  error_d;
  logic                                  error_q;
  logic                                  sat_d;
  logic                                  sat_q;
  logic [FilterBits-1:0]                 filter_one_q;
  logic [FilterBits-1:0]                 filter_two_q;
  logic                                  valid2_q;
  logic                                  first2_q;
  logic                                  last2_q;
  logic [  WordBits-1:0]                 word2_q;

  // Held at the last word for the finishing steps
  logic [ TotalBits-1:0]                 done_total_q;
  logic                                  done_error_q;
  logic                                  done_sat_q;
  logic [FilterBits-1:0]                 done_one_q;
  logic [FilterBits-1:0]                 done_two_q;
  logic [FilterBits-1:0]                 done_fourth_last_q;
  logic [FilterBits-1:0]                 done_third_last_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      filter_d[k] = FilterBits'(product_q[k][0]) + FilterBits'(product_q[k][1])
                    + FilterBits'(product_q[k][2]) + FilterBits'(product_q[k][3]);
    end
    total_d = (first1_q ? '0 : total_q) + TotalBits'(word_sum_q);
    error_d = (!first1_q && error_q) || error1_q;
    sat_d   = (!first1_q && sat_q) || sat1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    filter_q <= filter_d;
    first2_q <= first1_q;
    last2_q  <= last1_q;
    word2_q  <= word1_q;
    if (valid1_q) begin
      total_q <= total_d;
      error_q <= error_d;
      sat_q   <= sat_d;
      if (first1_q) begin
        filter_one_q <= filter_d[3];
      end
      if (second1_q) begin
        filter_two_q <= filter_d[0];
      end
      if (last1_q) begin
        done_total_q       <= total_d;
        done_error_q       <= error_d;
        done_sat_q         <= sat_d;
        done_one_q         <= filter_one_q;
        done_two_q         <= filter_two_q;
        done_fourth_last_q <= filter_d[2];
        done_third_last_q  <= filter_d[3];
      end
    end
  end

  // Stage 3: local maxima among bins 4w-3 .. 4w
  logic  [        1:0][FilterBits-1:0] filter_prev_q;
  logic  [        5:0][FilterBits-1:0] outputs;
  logic  [        3:0]                 bin_decided;
  logic  [BinBits-1:0]                 bin_base;
  cand_t [        3:0]                 cand_q;
  logic                                valid3_q;
  logic                                first3_q;
  logic                                last3_q;

  // Bins 0 and 1 need F[0], which waits for the ambient
  always_comb begin
    outputs  = {filter_q, filter_prev_q};
    bin_base = BinBits'({word2_q, 2'b00}) - BinBits'(3);
    for (int k = 0; k < 4; k++) begin
      bin_decided[k] = (word2_q >= WordBits'(2)) || ((word2_q == WordBits'(1)) && (k >= 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      filter_prev_q <= filter_q[3:2];
    end
    for (int k = 0; k < 4; k++) begin
      cand_q[k].valid <= bin_decided[k] && (outputs[k+1] >= outputs[k])
                         && (outputs[k+1] > outputs[k+2]);
      cand_q[k].value <= outputs[k+1];
      cand_q[k].bin <= bin_base + BinBits'(k);
    end
    first3_q <= first2_q;
    last3_q  <= last2_q;
  end

  // Stage 4: order the word's maxima, at most one in each half because they are two bins apart
  cand_t [1:0] group_d;
  cand_t [1:0] group_q;
  logic        valid4_q;
  logic        first4_q;
  logic        last4_q;

  bmb_peak_merge #(
      .ValueBits(FilterBits),
      .BinBits  (BinBits)
  ) u_group_order (
      .x_i  ({NoCand, cand_q[0].valid ? cand_q[0] : cand_q[1]}),
      .y_i  ({NoCand, cand_q[2].valid ? cand_q[2] : cand_q[3]}),
      .top_o(group_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q  <= group_d;
    first4_q <= first3_q;
    last4_q  <= last3_q;
  end

  // Stage 5: running top two of the pixel
  cand_t [1:0] running_q;
  cand_t [1:0] running_d;
  cand_t [1:0] done_running_q;
  logic        finish_start_q;

  bmb_peak_merge #(
      .ValueBits(FilterBits),
      .BinBits  (BinBits)
  ) u_running_merge (
      .x_i  (first4_q ? {NoCand, NoCand} : running_q),
      .y_i  (group_q),
      .top_o(running_d)
  );

  always_ff @(posedge clk_i) begin
    if (valid4_q) begin
      running_q <= running_d;
      if (last4_q) begin
        done_running_q <= running_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_start_q <= 1'b0;
    end else begin
      finish_start_q <= valid4_q && last4_q && !kill;
    end
  end

  // Edge bins, threshold and window bases
  logic [1:0]               finish_valid;
  logic [1:0][TimeBits-1:0] finish_base;

  bmb_peak_finish #(
      .Cfg      (Cfg),
      .TapBits  (TapBits),
      .ScaleBits(ScaleBits)
  ) u_finish (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (finish_start_q),
      .kill_i       (kill),
      .taps_i       (taps_q),
      .tap_sum_i    (tap_sum_q),
      .scale_i      (scale),
      .total_i      (done_total_q),
      .low_bins_i   (done_low_q),
      .high_bins_i  (done_high_q),
      .low_filter_i ({done_two_q, done_one_q}),
      .high_filter_i({done_third_last_q, done_fourth_last_q}),
      .running_i    (done_running_q),
      .done_o       (finish_done),
      .win_valid_o  (finish_valid),
      .base_o       (finish_base)
  );

  // Context entry
  logic [AmbBits-1:0] ambient_q8;
  logic [        1:0] window_valid;
  ctx_t               entry;
  ctx_t               deadline_entry;
  ctx_t               watchdog_entry;
  ctx_t               ctx_q;

  assign ambient_q8 = AmbBits'(done_total_q) << AmbShift;

  always_comb begin
    window_valid         = done_error_q ? 2'b00 : finish_valid;

    entry                = '0;
    entry.pixel          = PixelBits'(out_pixel_q);
    entry.tag            = tag_q;
    entry.win_valid      = window_valid;
    entry.ambient        = AmbientBits'(ambient_q8);
    entry.cause          = done_error_q ? CauseEcc : CauseNone;
    entry.saturated      = done_sat_q;
    entry.base           = done_error_q ? '0 : finish_base;

    deadline_entry       = '0;
    deadline_entry.pixel = PixelBits'(out_pixel_q);
    deadline_entry.tag   = tag_q;
    deadline_entry.cause = CauseDeadline;

    watchdog_entry       = deadline_entry;
    watchdog_entry.cause = CauseWatchdog;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      flush_q     <= 1'b0;
      out_pixel_q <= '0;
      ctx_valid_q <= 1'b0;
      ctx_q       <= '0;
    end else if (start) begin
      active_q    <= 1'b1;
      flush_q     <= 1'b0;
      out_pixel_q <= '0;
      ctx_valid_q <= 1'b0;
    end else if (active_q && (flush_now || emit_finish || give_up)) begin
      ctx_valid_q <= 1'b1;
      if (flush_now) begin
        ctx_q <= deadline_entry;
      end else if (emit_finish) begin
        ctx_q <= entry;
      end else begin
        ctx_q <= watchdog_entry;
      end
      out_pixel_q <= out_pixel_q + 1'b1;
      if (out_pixel_q == PixelCountBits'(Pixels - 1)) begin
        active_q <= 1'b0;
        flush_q  <= 1'b0;
      end else begin
        flush_q <= flush_now;
      end
    end else begin
      ctx_valid_q <= 1'b0;
    end
  end

  assign ctx_o = ctx_q;

  // Build checks
  if ((1 << BinBits) != Bins || BinBits > 8) begin : gen_bins_check
    $error("coarse bins must be a power of two up to 256");
  end
  if (AmbBits > AmbientBits) begin : gen_ambient_check
    $error("ambient does not fit the context entry");
  end
  if (Words < FinishCycles) begin : gen_words_check
    $error("a pixel is shorter than its finishing steps");
  end

  assign progress_o = take || ctx_valid_q;

  // Assertions
`ifndef SYNTHESIS
  // The checks sample the reset to disable themselves, next to its asynchronous use in the flops
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  assert property (@(posedge clk_i) !rst_ni |-> !scan_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_o |-> busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_done |-> active_q || discard);

  // Scan order within a frame
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> (scan_i.word == WordMaxBits'(in_word_q)) && (scan_i.last == take_last)
                            && (scan_i.pixel == PixelBits'(in_pixel_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_valid_i && active_q && !flush_now |-> in_pixel_q < PixelCountBits'(Pixels));
  for (genvar c = 0; c < CountersPerWord; c++) begin : gen_count_check
    if (CountBits < CountMaxBits) begin : gen_upper
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       take |-> scan_i.count[c][CountMaxBits-1:CountBits] == '0);
    end
  end

  // Give-ups: no word of a pixel with an entry reaches the filter, one finish in flight at most
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take && (in_pixel_q < out_pixel_q) |=> !valid0_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q |-> in_pixel_q <= out_pixel_q + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   give_up && (in_pixel_q > out_pixel_q) |-> !discard_q);

  // Entry contents
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctx_valid_o && (ctx_o.cause != CauseNone) |-> ctx_o.win_valid == 2'b00);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

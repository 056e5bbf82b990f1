// Estimation engine of the fine estimator. It works on one buffered pixel at a time: it
// derives the background and the smallest significant count, searches each valid window for a
// second peak, and then takes the centroid, walk correction, range and confidence of every
// return. Finished returns are kept sorted in a list of two that is handed back with done_o.
module bmb_fine_engine
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Pixel start and its inputs, sampled with start_i
    input logic                                             start_i,
    input logic [AmbientBits-1:0]                           ambient_i,
    input logic [            1:0]                           win_valid_i,
    input logic [            1:0][            TimeBits-1:0] base_i,
    input logic [            1:0][$clog2(Cfg.FineBins)-1:0] peak_bin_i,
    input logic [            1:0][     Cfg.CounterBits-1:0] peak_count_i,
    input logic [           15:0]                           offset_i,
    input logic [            7:0]                           fine_k_i,
    input logic [           15:0]                           fine_scale_i,
    input logic [            3:0]                           fine_span_i,
    input logic [WalkEntries-1:0][                    15:0] walk_i,

    // Pixel buffer read, count valid in the cycle after rd_en_o
    output logic                            rd_en_o,
    output logic                            rd_window_o,
    output logic [$clog2(Cfg.FineBins)-1:0] rd_bin_o,
    input  logic [     Cfg.CounterBits-1:0] rd_count_i,

    // Result
    output logic          idle_o,
    output logic          done_o,
    output return_t [1:0] ret_o,
    input  logic          ack_i
);

  localparam int unsigned Bins = Cfg.FineBins;
  localparam int unsigned BinBits = $clog2(Bins);
  localparam int unsigned CountBits = Cfg.CounterBits;
  localparam int unsigned SearchBits = $clog2(CountBits);
  localparam int unsigned SpanMax = 8;
  localparam int unsigned SpanBits = 4;
  localparam int unsigned WidthBits = 5;
  localparam int unsigned FracBits = 8;
  localparam int unsigned ScaleBits = 16;
  localparam int unsigned KSquareBits = 16;
  localparam int unsigned RangeShift = 24;
  localparam int unsigned NetBits = CountBits + FracBits;
  localparam int unsigned SumBits = NetBits + 5;
  localparam int unsigned MomentBits = NetBits + 8;
  localparam int unsigned NumBits = MomentBits + FracBits;
  localparam int unsigned QuotientBits = 13;
  localparam int unsigned DiffBits = AmbientBits + 1;
  localparam int unsigned MulBits = 24;
  localparam int unsigned ProductBits = 2 * MulBits;
  localparam int unsigned ThresholdBits = 40;
  localparam int unsigned TimeQBits = 23;
  localparam int unsigned CorrectedBits = 25;
  localparam int unsigned LogInBits = 22;
  localparam int unsigned LogBits = 7;
  localparam int unsigned IntensityMax = (1 << IntensityBits) - 1;
  localparam int unsigned RangeMax = (1 << RangeBits) - 1;
  localparam int unsigned ConfMax = (1 << ConfBits) - 1;
  localparam int unsigned WalkIndexMax = WalkEntries - 1;
  localparam int unsigned WalkIndexBits = $clog2(WalkEntries);
  localparam logic [MulBits-1:0] MmPerTick = MulBits'(1227950);
  localparam int unsigned TickShift = $clog2(Cfg.FineBinTicks);
  localparam logic [TimeQBits-1:0] BinCentre = TimeQBits'(128 * Cfg.FineBinTicks);

  typedef enum logic [4:0] {
    StIdle,
    StMulWait,
    StSigStep,
    StWindow,
    StSecond,
    StPlan,
    StCentroid,
    StCentroidDrain,
    StDivide,
    StDivideWait,
    StTime,
    StWalk,
    StCorrect,
    StConfidence,
    StInsert,
    StNext,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    OpBackground,
    OpKSquare,
    OpThreshold,
    OpSquare,
    OpRange,
    OpBackgroundSum
  } mul_op_e;

  typedef struct packed {
    logic [SumBits-1:0] signal;
    logic               window;
    logic [BinBits-1:0] peak;
  } sort_key_t;

  typedef struct packed {
    logic                     valid;
    sort_key_t                key;
    logic                     merged;
    logic [RangeBits-1:0]     range_mm;
    logic [IntensityBits-1:0] intensity;
    logic [ConfBits-1:0]      confidence;
  } candidate_t;

  // Log index: four times the leading-one position plus the two bits below it
  function automatic logic [LogBits-1:0] log_index(logic [LogInBits-1:0] value);
    logic [LogInBits+1:0] padded;
    logic [  LogBits-1:0] result;
    padded = {value, 2'b00};
    result = '0;
    for (int unsigned i = 0; i < LogInBits; i++) begin
      if (value[i]) begin
        result = LogBits'(4 * i) + LogBits'({padded[i+1], padded[i]});
      end
    end
    return result;
  endfunction

  // Sort order of the returns: larger signal, then window 0, then the lower bin
  function automatic logic beats(sort_key_t challenger, logic holder_valid, sort_key_t holder);
    if (!holder_valid) begin
      return 1'b1;
    end
    if (challenger.signal != holder.signal) begin
      return challenger.signal > holder.signal;
    end
    if (challenger.window != holder.window) begin
      return !challenger.window;
    end
    return challenger.peak < holder.peak;
  endfunction

  state_e                                         state_q;
  mul_op_e                                        mul_op_q;

  // Pixel inputs
  logic        [              1:0]                win_valid_q;
  logic        [              1:0][ TimeBits-1:0] base_q;
  logic        [              1:0][  BinBits-1:0] peak_bin_q;
  logic        [              1:0][CountBits-1:0] peak_count_q;
  logic signed [             15:0]                offset_q;
  logic        [              7:0]                fine_k_q;
  logic        [     SpanBits-1:0]                span_q;

  // Background and significance threshold
  logic        [  AmbientBits-1:0]                background_q;
  logic        [ThresholdBits-1:0]                k2b_q;
  logic        [    CountBits-1:0]                search_q;
  logic        [   SearchBits-1:0]                search_bit_q;
  logic        [      CountBits:0]                fsig_q;

  // Second peak search
  logic                                           window_q;
  logic        [        BinBits:0]                step_q;
  logic        [    CountBits-1:0]                prev_q;
  logic        [    CountBits-1:0]                cur_q;
  logic                                           second_found_q;
  logic        [      BinBits-1:0]                second_bin_q;
  logic        [    CountBits-1:0]                second_count_q;
  logic                                           two_q;
  logic                                           on_second_q;

  // Current return
  logic        [      BinBits-1:0]                peak_q;
  logic                                           merged_q;
  logic        [      BinBits-1:0]                lo_q;
  logic        [      BinBits-1:0]                hi_q;
  logic        [      BinBits-1:0]                addr_q;
  logic                                           cent_pending_q;
  logic                                           net_valid_q;
  logic        [      NetBits-1:0]                net_q;
  logic        [      SumBits-1:0]                ssum_q;
  logic        [   MomentBits-1:0]                msum_q;
  logic        [ QuotientBits-1:0]                quotient_q;
  logic        [    TimeQBits-1:0]                time_q;
  logic        [IntensityBits-1:0]                intensity_q;
  logic        [      LogBits-1:0]                log_i_q;
  logic signed [             15:0]                walk_q;
  logic        [    RangeBits-1:0]                range_q;
  logic        [    LogInBits-1:0]                total_q;
  logic        [     ConfBits-1:0]                conf_q;
  candidate_t  [              1:0]                list_q;

  // Multiplier
  logic                                           mul_issue_q;
  logic        [      MulBits-1:0]                mul_a_q;
  logic        [      MulBits-1:0]                mul_b_q;
  logic                                           mul_valid;
  logic        [  ProductBits-1:0]                product;

  bmb_fine_mul #(
      .OperandBits(MulBits)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .valid_i  (mul_issue_q),
      .a_i      (mul_a_q),
      .b_i      (mul_b_q),
      .valid_o  (mul_valid),
      .product_o(product)
  );

  // Divider
  logic               div_start;
  logic               div_busy;
  logic               div_done;
  logic [NumBits-1:0] div_quotient;

  bmb_divider #(
      .NumBits(NumBits),
      .DenBits(SumBits)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .num_i     ({msum_q, FracBits'(0)}),
      .den_i     (ssum_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(div_quotient)
  );

  assign div_start = (state_q == StDivide) && !div_busy && !div_done;

  // Threshold search step
  logic        [CountBits-1:0] search_cand;
  logic signed [   DiffBits:0] search_diff;

  assign search_cand = search_q | (CountBits'(1) << search_bit_q);
  assign search_diff = $signed(
      (DiffBits + 1)'({search_cand, FracBits'(0)})
  ) - $signed(
      (DiffBits + 1)'(background_q)
  );

  // Second peak evaluation of bin step_q - 2, with rd_count_i as its upper neighbour
  logic [BinBits-1:0] eval_bin;
  logic [BinBits-1:0] eval_dist;
  logic               eval_active;
  logic               eval_local_max;
  logic               eval_take;

  assign eval_bin = BinBits'(step_q - 2);
  assign eval_active = (step_q >= 2);
  assign eval_dist = (eval_bin > peak_bin_q[window_q]) ? eval_bin - peak_bin_q[window_q]
                                                       : peak_bin_q[window_q] - eval_bin;
  assign eval_local_max = ((eval_bin == '0) || (cur_q >= prev_q))
                       && ((eval_bin == BinBits'(Bins - 1)) || (cur_q >= rd_count_i));
  assign eval_take = eval_active && (eval_dist > BinBits'(span_q)) && eval_local_max
                  && ({1'b0, cur_q} >= fsig_q)
                  && (!second_found_q || (cur_q > second_count_q));

  // Net count of the bin read in the previous cycle
  logic signed [DiffBits:0] net_diff;

  assign net_diff = $signed(
      (DiffBits + 1)'({rd_count_i, FracBits'(0)})
  ) - $signed(
      (DiffBits + 1)'(background_q)
  );

  // Window of a return at bin p
  function automatic logic [BinBits-1:0] span_lo(logic [BinBits-1:0] bin,
                                                 logic [SpanBits-1:0] span);
    return (bin >= BinBits'(span)) ? bin - BinBits'(span) : '0;
  endfunction

  function automatic logic [BinBits-1:0] span_hi(logic [BinBits-1:0] bin,
                                                 logic [SpanBits-1:0] span);
    logic [BinBits:0] sum;
    sum = {1'b0, bin} + (BinBits + 1)'(span);
    return (sum > (BinBits + 1)'(Bins - 1)) ? BinBits'(Bins - 1) : sum[BinBits-1:0];
  endfunction

  // Decision on the second peak
  logic [BinBits-1:0] second_dist;

  assign second_dist = (second_bin_q > peak_bin_q[window_q])
                     ? second_bin_q - peak_bin_q[window_q]
                     : peak_bin_q[window_q] - second_bin_q;

  // Corrected time and range
  logic signed [         CorrectedBits-1:0] corrected;
  logic        [               MulBits-1:0] corrected_pos;
  logic        [ProductBits-RangeShift-1:0] range_rounded;
  logic        [             RangeBits-1:0] range_clamped;
  logic        [             WidthBits-1:0] span_width;

  assign corrected = $signed({2'b00, time_q}) + CorrectedBits'(walk_q) + CorrectedBits'(offset_q);
  assign corrected_pos = corrected[CorrectedBits-1] ? '0 : MulBits'(corrected);
  assign range_rounded = product[ProductBits-1:RangeShift]
                       + (ProductBits - RangeShift)'(product[RangeShift-1]);
  assign range_clamped = (range_rounded > (ProductBits - RangeShift)'(RangeMax))
                       ? RangeBits'(RangeMax) : RangeBits'(range_rounded);
  assign span_width = WidthBits'(hi_q - lo_q) + WidthBits'(1);

  // Log index of the intensity picks the walk entry
  logic [LogBits-1:0] log_intensity;
  logic [WalkIndexBits-1:0] walk_index;

  assign log_intensity = log_index(LogInBits'(intensity_q));
  assign walk_index = (log_intensity > LogBits'(WalkIndexMax)) ? WalkIndexBits'(WalkIndexMax)
                                                               : WalkIndexBits'(log_intensity);

  // Confidence from the log indices of signal and signal plus background
  logic signed [LogBits+1:0] conf_diff;

  assign conf_diff = $signed({1'b0, log_i_q, 1'b0}) - $signed({2'b00, log_index(total_q)});

  // New return for the sorted list
  candidate_t candidate;

  always_comb begin
    candidate = '0;
    candidate.valid = 1'b1;
    candidate.key.signal = ssum_q;
    candidate.key.window = window_q;
    candidate.key.peak = peak_q;
    candidate.merged = merged_q;
    candidate.range_mm = range_q;
    candidate.intensity = intensity_q;
    candidate.confidence = conf_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      mul_op_q       <= OpBackground;
      win_valid_q    <= '0;
      base_q         <= '0;
      peak_bin_q     <= '0;
      peak_count_q   <= '0;
      offset_q       <= '0;
      fine_k_q       <= '0;
      span_q         <= SpanBits'(1);
      background_q   <= '0;
      k2b_q          <= '0;
      search_q       <= '0;
      search_bit_q   <= '0;
      fsig_q         <= '0;
      window_q       <= 1'b0;
      step_q         <= '0;
      prev_q         <= '0;
      cur_q          <= '0;
      second_found_q <= 1'b0;
      second_bin_q   <= '0;
      second_count_q <= '0;
      two_q          <= 1'b0;
      on_second_q    <= 1'b0;
      peak_q         <= '0;
      merged_q       <= 1'b0;
      lo_q           <= '0;
      hi_q           <= '0;
      addr_q         <= '0;
      cent_pending_q <= 1'b0;
      net_valid_q    <= 1'b0;
      net_q          <= '0;
      ssum_q         <= '0;
      msum_q         <= '0;
      quotient_q     <= '0;
      time_q         <= '0;
      intensity_q    <= '0;
      log_i_q        <= '0;
      walk_q         <= '0;
      range_q        <= '0;
      total_q        <= '0;
      conf_q         <= '0;
      list_q         <= '0;
      mul_issue_q    <= 1'b0;
      mul_a_q        <= '0;
      mul_b_q        <= '0;
    end else begin
      mul_issue_q    <= 1'b0;

      // Centroid sums run from hi down to lo, so the sum of the running partial sums is the
      // first moment about lo
      cent_pending_q <= (state_q == StCentroid);
      net_valid_q    <= cent_pending_q;
      net_q          <= net_diff[DiffBits] ? '0 : NetBits'(net_diff);
      if (net_valid_q) begin
        ssum_q <= ssum_q + SumBits'(net_q);
        msum_q <= msum_q + MomentBits'(ssum_q);
      end

      case (state_q)
        StIdle: begin
          if (start_i) begin
            win_valid_q  <= win_valid_i;
            base_q       <= base_i;
            peak_bin_q   <= peak_bin_i;
            peak_count_q <= peak_count_i;
            offset_q     <= offset_i;
            fine_k_q     <= fine_k_i;
            if (fine_span_i == '0) begin
              span_q <= SpanBits'(1);
            end else if (fine_span_i > SpanBits'(SpanMax)) begin
              span_q <= SpanBits'(SpanMax);
            end else begin
              span_q <= fine_span_i;
            end
            list_q <= '0;
            if (win_valid_i == '0) begin
              state_q <= StDone;
            end else begin
              mul_issue_q <= 1'b1;
              mul_a_q     <= MulBits'(ambient_i);
              mul_b_q     <= MulBits'(fine_scale_i);
              mul_op_q    <= OpBackground;
              state_q     <= StMulWait;
            end
          end
        end

        StMulWait: begin
          if (mul_valid) begin
            case (mul_op_q)
              OpBackground: begin
                background_q <= product[ScaleBits+:AmbientBits];
                mul_issue_q  <= 1'b1;
                mul_a_q      <= MulBits'(fine_k_q);
                mul_b_q      <= MulBits'(fine_k_q);
                mul_op_q     <= OpKSquare;
              end
              OpKSquare: begin
                mul_issue_q <= 1'b1;
                mul_a_q     <= MulBits'(product[KSquareBits-1:0]);
                mul_b_q     <= MulBits'(background_q);
                mul_op_q    <= OpThreshold;
              end
              OpThreshold: begin
                k2b_q        <= product[ThresholdBits-1:0];
                search_q     <= '0;
                search_bit_q <= SearchBits'(CountBits - 1);
                state_q      <= StSigStep;
              end
              OpSquare: begin
                if (product <= ProductBits'(k2b_q)) begin
                  search_q <= search_cand;
                end
                if (search_bit_q == '0) begin
                  fsig_q <= (product <= ProductBits'(k2b_q)) ? {1'b0, search_cand} + 1'b1
                                                             : {1'b0, search_q} + 1'b1;
                  window_q <= 1'b0;
                  state_q <= StWindow;
                end else begin
                  search_bit_q <= search_bit_q - 1'b1;
                  state_q      <= StSigStep;
                end
              end
              OpRange: begin
                range_q <= range_clamped;
                mul_issue_q <= 1'b1;
                mul_a_q <= MulBits'(background_q);
                mul_b_q <= MulBits'(span_width);
                mul_op_q <= OpBackgroundSum;
              end
              OpBackgroundSum: begin
                total_q <= LogInBits'(intensity_q) + LogInBits'(product[ProductBits-1:FracBits]);
                state_q <= StConfidence;
              end
              default: state_q <= StIdle;
            endcase
          end
        end

        // A candidate at or below the background is never significant, so it needs no square
        StSigStep: begin
          if (search_diff <= 0) begin
            search_q <= search_cand;
            if (search_bit_q == '0) begin
              fsig_q   <= {1'b0, search_cand} + 1'b1;
              window_q <= 1'b0;
              state_q  <= StWindow;
            end else begin
              search_bit_q <= search_bit_q - 1'b1;
            end
          end else begin
            mul_issue_q <= 1'b1;
            mul_a_q     <= MulBits'(search_diff);
            mul_b_q     <= MulBits'(search_diff);
            mul_op_q    <= OpSquare;
            state_q     <= StMulWait;
          end
        end

        StWindow: begin
          if (win_valid_q[window_q] && ({1'b0, peak_count_q[window_q]} >= fsig_q)) begin
            step_q         <= '0;
            second_found_q <= 1'b0;
            second_bin_q   <= '0;
            second_count_q <= '0;
            state_q        <= StSecond;
          end else begin
            state_q <= StNext;
          end
        end

        StSecond: begin
          prev_q <= cur_q;
          cur_q  <= rd_count_i;
          if (eval_take) begin
            second_found_q <= 1'b1;
            second_bin_q   <= eval_bin;
            second_count_q <= cur_q;
          end
          if (step_q == (BinBits + 1)'(Bins + 1)) begin
            state_q <= StPlan;
          end
          step_q <= step_q + 1'b1;
        end

        StPlan: begin
          two_q       <= second_found_q && (second_dist > BinBits'(2 * span_q));
          merged_q    <= second_found_q && (second_dist <= BinBits'(2 * span_q));
          on_second_q <= 1'b0;
          peak_q      <= peak_bin_q[window_q];
          lo_q        <= span_lo(peak_bin_q[window_q], span_q);
          hi_q        <= span_hi(peak_bin_q[window_q], span_q);
          addr_q      <= span_hi(peak_bin_q[window_q], span_q);
          ssum_q      <= '0;
          msum_q      <= '0;
          state_q     <= StCentroid;
        end

        StCentroid: begin
          if (addr_q == lo_q) begin
            state_q <= StCentroidDrain;
          end else begin
            addr_q <= addr_q - 1'b1;
          end
        end

        StCentroidDrain: begin
          if (!cent_pending_q && !net_valid_q) begin
            state_q <= StDivide;
          end
        end

        StDivide: begin
          if (div_start) begin
            state_q <= StDivideWait;
          end
        end

        StDivideWait: begin
          if (div_done) begin
            quotient_q <= div_quotient[QuotientBits-1:0];
            state_q    <= StTime;
          end
        end

        StTime: begin
          time_q <= {(TimeBits + 1)'(base_q[window_q]) + ((TimeBits + 1)'(lo_q) << TickShift),
                     FracBits'(0)}
                  + (TimeQBits'(quotient_q) << TickShift) + BinCentre;
          intensity_q <= (ssum_q[SumBits-1:FracBits] > (SumBits - FracBits)'(IntensityMax))
                       ? IntensityBits'(IntensityMax) : IntensityBits'(ssum_q[SumBits-1:FracBits]);
          state_q <= StWalk;
        end

        StWalk: begin
          log_i_q <= log_intensity;
          walk_q  <= walk_i[walk_index];
          state_q <= StCorrect;
        end

        StCorrect: begin
          mul_issue_q <= 1'b1;
          mul_a_q     <= corrected_pos;
          mul_b_q     <= MmPerTick;
          mul_op_q    <= OpRange;
          state_q     <= StMulWait;
        end

        StConfidence: begin
          if (conf_diff < 0) begin
            conf_q <= '0;
          end else if (conf_diff > $signed((LogBits + 2)'(ConfMax))) begin
            conf_q <= ConfBits'(ConfMax);
          end else begin
            conf_q <= ConfBits'(conf_diff);
          end
          state_q <= StInsert;
        end

        StInsert: begin
          if (beats(candidate.key, list_q[0].valid, list_q[0].key)) begin
            list_q[1] <= list_q[0];
            list_q[0] <= candidate;
          end else if (beats(candidate.key, list_q[1].valid, list_q[1].key)) begin
            list_q[1] <= candidate;
          end
          if (two_q && !on_second_q) begin
            on_second_q <= 1'b1;
            merged_q    <= 1'b0;
            peak_q      <= second_bin_q;
            lo_q        <= span_lo(second_bin_q, span_q);
            hi_q        <= span_hi(second_bin_q, span_q);
            addr_q      <= span_hi(second_bin_q, span_q);
            ssum_q      <= '0;
            msum_q      <= '0;
            state_q     <= StCentroid;
          end else begin
            state_q <= StNext;
          end
        end

        StNext: begin
          if (!window_q) begin
            window_q <= 1'b1;
            state_q  <= StWindow;
          end else begin
            state_q <= StDone;
          end
        end

        StDone: begin
          if (ack_i) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase

      // A flush also cancels the multiplier, or its products would reach the next pixel
      if (flush_i) begin
        state_q     <= StIdle;
        list_q      <= '0;
        mul_issue_q <= 1'b0;
      end
    end
  end

  // Buffer reads
  always_comb begin
    rd_en_o     = 1'b0;
    rd_window_o = window_q;
    rd_bin_o    = addr_q;
    if (state_q == StSecond) begin
      rd_en_o  = (step_q < (BinBits + 1)'(Bins));
      rd_bin_o = step_q[BinBits-1:0];
    end else if (state_q == StCentroid) begin
      rd_en_o = 1'b1;
    end
  end

  // Result
  assign idle_o = (state_q == StIdle);
  assign done_o = (state_q == StDone);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      ret_o[k] = '0;
      ret_o[k].valid = list_q[k].valid;
      ret_o[k].merged = list_q[k].merged;
      ret_o[k].range_mm = list_q[k].range_mm;
      ret_o[k].intensity = list_q[k].intensity;
      ret_o[k].confidence = list_q[k].confidence;
    end
  end

  // Build checks
  if (Cfg.FineBinTicks != (1 << TickShift)) begin : gen_ticks_check
    $error("Cfg.FineBinTicks must be a power of two");
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> done_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid |-> state_q == StMulWait);
  // A significant peak leaves a positive signal sum, and its centroid stays inside the span
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> ssum_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == StDivideWait) && div_done
                   |-> div_quotient[NumBits-1:QuotientBits] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !list_q[1].valid
                                                                     || list_q[0].valid);
`endif

endmodule

// Finishing steps of one pixel of the coarse peak search. The three edge filter outputs that
// need the ambient are formed on a shared tap slot, the edge bins are merged into the pixel's
// running top two, and both maxima go through the Poisson threshold on squares. A new pixel
// must not start before the previous one is done, which the caller guarantees with long pixels.
module bmb_peak_finish
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter int unsigned TapBits = 8,
    parameter int unsigned ScaleBits = 34,
    localparam int unsigned CountBits = Cfg.CounterBits,
    localparam int unsigned BinBits = clog2(Cfg.CoarseBins),
    localparam int unsigned TotalBits = CountBits + BinBits,
    localparam int unsigned TapSumBits = TapBits + 2,
    localparam int unsigned FilterBits = CountBits + TapSumBits
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic                                        kill_i,
    input  logic [      Taps-1:0][         TapBits-1:0] taps_i,
    input  logic [TapSumBits-1:0]                       tap_sum_i,
    input  logic [ ScaleBits-1:0]                       scale_i,
    input  logic [ TotalBits-1:0]                       total_i,
    input  logic [           2:0][       CountBits-1:0] low_bins_i,
    input  logic [           2:0][       CountBits-1:0] high_bins_i,
    input  logic [           1:0][      FilterBits-1:0] low_filter_i,
    input  logic [           1:0][      FilterBits-1:0] high_filter_i,
    input  logic [           1:0][FilterBits+BinBits:0] running_i,
    output logic                                        done_o,
    output logic [           1:0]                       win_valid_o,
    output logic [           1:0][        TimeBits-1:0] base_o
);

  localparam int unsigned Bins = Cfg.CoarseBins;
  localparam int unsigned ProductBits = TapBits + CountBits;
  localparam int unsigned AmbShift = 8 - BinBits;
  localparam int unsigned AmbBits = CountBits + 8;
  localparam int unsigned ExpectBits = AmbBits + TapSumBits;
  localparam int unsigned DiffBits = ExpectBits + 1;
  localparam int unsigned SquareBits = 2 * ExpectBits;
  localparam int unsigned LimitBits = ScaleBits + AmbBits;
  localparam int unsigned CompareBits = (SquareBits > LimitBits) ? SquareBits : LimitBits;

  // Window placement in ticks
  localparam int unsigned RangeTicks = 1 << TimeBits;
  localparam int unsigned BinTicks = RangeTicks / Bins;
  localparam int unsigned BinTickShift = clog2(BinTicks);
  localparam int unsigned WindowTicks = fine_window_ticks(Cfg);
  localparam int unsigned BaseMax = RangeTicks - WindowTicks;
  localparam int unsigned RawBits = TimeBits + 2;
  localparam int BaseOffset = int'(BinTicks / 2) - int'(WindowTicks / 2);

  // Steps
  localparam int unsigned StepEdgeFirst = 0;
  localparam int unsigned StepEdgeHigh = 1;
  localparam int unsigned StepEdgeLast = 2;
  localparam int unsigned EdgeLatency = 2;
  localparam int unsigned StepMaxima = StepEdgeLast + EdgeLatency;
  localparam int unsigned StepUpper = StepMaxima + 1;
  localparam int unsigned StepLower = StepUpper + 1;
  localparam int unsigned StepDiff = StepLower + 1;
  localparam int unsigned StepSquare0 = StepDiff + 1;
  localparam int unsigned StepSquare1 = StepSquare0 + 1;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned StepPass0 = StepSquare0 + MulLatency;
  localparam int unsigned StepPass1 = StepSquare1 + MulLatency;
  localparam int unsigned StepOut = StepPass1 + 1;
  localparam int unsigned Steps = StepOut + 1;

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

  logic [Steps-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (kill_i) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Steps-2:0], start_i};
    end
  end

  // Ambient of the finished pixel
  logic [CountBits-1:0] ambient_bin;
  logic [  AmbBits-1:0] ambient_q8;

  assign ambient_bin = CountBits'(total_i >> BinBits);
  assign ambient_q8  = AmbBits'(total_i) << AmbShift;

  // Edge outputs F[0], F[N-2] and F[N-1] on one shared slot
  logic [      Taps-1:0][  CountBits-1:0] edge_operands;
  logic [      Taps-1:0][ProductBits-1:0] edge_product_q;
  logic [FilterBits-1:0]                  edge_sum_q;
  logic [FilterBits-1:0]                  edge_first_q;
  logic [FilterBits-1:0]                  edge_second_last_q;
  logic [FilterBits-1:0]                  edge_last;

  always_comb begin
    if (step_q[StepEdgeFirst]) begin
      edge_operands = {low_bins_i, ambient_bin};
    end else if (step_q[StepEdgeHigh]) begin
      edge_operands = {ambient_bin, high_bins_i};
    end else begin
      edge_operands = {ambient_bin, ambient_bin, high_bins_i[2:1]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Taps; j++) begin
      edge_product_q[j] <= tap_product(taps_i[j], edge_operands[j]);
    end
    edge_sum_q <= FilterBits'(edge_product_q[0]) + FilterBits'(edge_product_q[1])
                  + FilterBits'(edge_product_q[2]) + FilterBits'(edge_product_q[3]);
    if (step_q[StepEdgeFirst+EdgeLatency]) begin
      edge_first_q <= edge_sum_q;
    end
    if (step_q[StepEdgeHigh+EdgeLatency]) begin
      edge_second_last_q <= edge_sum_q;
    end
  end

  assign edge_last = edge_sum_q;

  // Maxima at bins 0, 1 and N-3 .. N-1
  logic        max_first;
  logic        max_second;
  logic        max_third_last;
  logic        max_second_last;
  logic        max_last;
  cand_t       lower_d;
  cand_t       upper_low_d;
  cand_t       upper_high_d;
  cand_t       lower_q;
  cand_t [1:0] upper_d;
  cand_t [1:0] upper_q;

  always_comb begin
    max_first = edge_first_q > low_filter_i[0];
    max_second = (low_filter_i[0] >= edge_first_q) && (low_filter_i[0] > low_filter_i[1]);
    max_third_last  = (high_filter_i[1] >= high_filter_i[0])
                      && (high_filter_i[1] > edge_second_last_q);
    max_second_last = (edge_second_last_q >= high_filter_i[1]) && (edge_second_last_q > edge_last);
    max_last = edge_last >= edge_second_last_q;

    lower_d = NoCand;
    if (max_first) begin
      lower_d = '{valid: 1'b1, value: edge_first_q, bin: BinBits'(0)};
    end else if (max_second) begin
      lower_d = '{valid: 1'b1, value: low_filter_i[0], bin: BinBits'(1)};
    end

    upper_low_d = NoCand;
    if (max_third_last) begin
      upper_low_d = '{valid: 1'b1, value: high_filter_i[1], bin: BinBits'(Bins - 3)};
    end else if (max_second_last) begin
      upper_low_d = '{valid: 1'b1, value: edge_second_last_q, bin: BinBits'(Bins - 2)};
    end

    upper_high_d = '{valid: max_last, value: edge_last, bin: BinBits'(Bins - 1)};
  end

  bmb_peak_merge #(
      .ValueBits(FilterBits),
      .BinBits  (BinBits)
  ) u_upper_order (
      .x_i  ({NoCand, upper_low_d}),
      .y_i  ({NoCand, upper_high_d}),
      .top_o(upper_d)
  );

  always_ff @(posedge clk_i) begin
    if (step_q[StepMaxima]) begin
      lower_q <= lower_d;
      upper_q <= upper_d;
    end
  end

  // Final top two
  cand_t [1:0] middle_d;
  cand_t [1:0] middle_q;
  cand_t [1:0] top_d;
  cand_t [1:0] top_q;

  bmb_peak_merge #(
      .ValueBits(FilterBits),
      .BinBits  (BinBits)
  ) u_upper_merge (
      .x_i  (running_i),
      .y_i  (upper_q),
      .top_o(middle_d)
  );

  bmb_peak_merge #(
      .ValueBits(FilterBits),
      .BinBits  (BinBits)
  ) u_lower_merge (
      .x_i  (middle_q),
      .y_i  ({NoCand, lower_q}),
      .top_o(top_d)
  );

  always_ff @(posedge clk_i) begin
    if (step_q[StepUpper]) begin
      middle_q <= middle_d;
    end
    if (step_q[StepLower]) begin
      top_q <= top_d;
    end
  end

  // Threshold. The ambient products follow the held total and settle long before they are used.
  logic [ExpectBits-1:0] expected;
  logic [ LimitBits-1:0] limit;

  bmb_peak_mul #(
      .AWidth(AmbBits),
      .BWidth(TapSumBits)
  ) u_expect_mul (
      .clk_i    (clk_i),
      .a_i      (ambient_q8),
      .b_i      (tap_sum_i),
      .product_o(expected)
  );

  bmb_peak_mul #(
      .AWidth(ScaleBits),
      .BWidth(AmbBits)
  ) u_limit_mul (
      .clk_i    (clk_i),
      .a_i      (scale_i),
      .b_i      (ambient_q8),
      .product_o(limit)
  );

  logic [           1:0][DiffBits-1:0] diff_q;
  logic [           1:0]               positive;
  logic [ExpectBits-1:0]               magnitude;
  logic [SquareBits-1:0]               square;
  logic [           1:0]               pass_q;
  logic                                pass_d;

  always_ff @(posedge clk_i) begin
    if (step_q[StepDiff]) begin
      diff_q[0] <= DiffBits'({top_q[0].value, 8'h00}) - DiffBits'(expected);
      diff_q[1] <= DiffBits'({top_q[1].value, 8'h00}) - DiffBits'(expected);
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      positive[k] = !diff_q[k][DiffBits-1] && (diff_q[k] != '0);
    end
    magnitude = step_q[StepSquare1] ? diff_q[1][ExpectBits-1:0] : diff_q[0][ExpectBits-1:0];
  end

  bmb_peak_mul #(
      .AWidth(ExpectBits),
      .BWidth(ExpectBits)
  ) u_square_mul (
      .clk_i    (clk_i),
      .a_i      (magnitude),
      .b_i      (magnitude),
      .product_o(square)
  );

  assign pass_d = CompareBits'(square) > CompareBits'(limit);

  always_ff @(posedge clk_i) begin
    if (step_q[StepPass0]) begin
      pass_q[0] <= top_q[0].valid && positive[0] && pass_d;
    end
    if (step_q[StepPass1]) begin
      pass_q[1] <= top_q[1].valid && positive[1] && pass_d;
    end
  end

  // Window bases
  logic [         1:0][ BinBits-1:0] base_bin;
  logic [         1:0][ RawBits-1:0] raw_base;
  logic [         1:0]               clamp_low;
  logic [         1:0]               clamp_high;
  logic [         1:0][TimeBits-1:0] clamped_base;
  logic [         1:0][TimeBits-1:0] base_q;
  logic [         1:0]               clamp_low_q;
  logic [         1:0][TimeBits-1:0] abut_base_q;
  logic [         1:0][TimeBits-1:0] abut_base_d;
  logic                              window1_lower;
  logic [TimeBits-1:0]               base_gap;

  always_comb begin
    base_bin = {top_q[1].bin, top_q[0].bin};
    for (int k = 0; k < 2; k++) begin
      raw_base[k]   = (RawBits'(base_bin[k]) << BinTickShift) + RawBits'(BaseOffset);
      clamp_low[k]  = raw_base[k][RawBits-1];
      clamp_high[k] = !clamp_low[k] && (raw_base[k] > RawBits'(BaseMax));
      if (clamp_low[k]) begin
        clamped_base[k] = '0;
      end else if (clamp_high[k]) begin
        clamped_base[k] = TimeBits'(BaseMax);
      end else begin
        clamped_base[k] = raw_base[k][TimeBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[StepDiff]) begin
      base_q      <= clamped_base;
      clamp_low_q <= clamp_low;
    end
  end

  // Overlap only arises from clamping, so the window that was not clamped moves
  always_comb begin
    window1_lower = base_q[1] < base_q[0];
    base_gap      = window1_lower ? base_q[0] - base_q[1] : base_q[1] - base_q[0];
    abut_base_d   = base_q;
    if (base_gap < TimeBits'(WindowTicks)) begin
      if (|clamp_low_q) begin
        if (window1_lower) begin
          abut_base_d[0] = base_q[1] + TimeBits'(WindowTicks);
        end else begin
          abut_base_d[1] = base_q[0] + TimeBits'(WindowTicks);
        end
      end else begin
        if (window1_lower) begin
          abut_base_d[1] = base_q[0] - TimeBits'(WindowTicks);
        end else begin
          abut_base_d[0] = base_q[1] - TimeBits'(WindowTicks);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[StepSquare0]) begin
      abut_base_q <= abut_base_d;
    end
  end
  // Results of the pixel
  assign done_o      = step_q[StepOut];
  assign win_valid_o = pass_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      base_o[k] = '0;
      if (pass_q[k]) begin
        base_o[k] = (&pass_q) ? abut_base_q[k] : base_q[k];
      end
    end
  end

  // Build checks
  if ((1 << BinBits) != Bins || BinBits > 8) begin : gen_bins_check
    $error("coarse bins must be a power of two up to 256");
  end
  if (!fine_geometry_ok(Cfg)) begin : gen_window_check
    $error("a fine window must span exactly two coarse bins");
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks sample the reset to disable themselves, next to its asynchronous use in the flops
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(step_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> step_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o && win_valid_o[1] |-> win_valid_o[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o && (&win_valid_o)
                   |-> (base_o[0] >= base_o[1] + TimeBits'(WindowTicks))
                       || (base_o[1] >= base_o[0] + TimeBits'(WindowTicks)));
  for (genvar k = 0; k < 2; k++) begin : gen_base_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_o |-> base_o[k] <= TimeBits'(BaseMax));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

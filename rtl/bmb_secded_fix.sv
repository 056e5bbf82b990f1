// Hsiao SECDED correction from a syndrome. Zero: clean. A data column: that bit is flipped,
// corrected_o. A unit column (a check bit): corrected_o, data unchanged. A fold column: the
// word belongs to another address, address_o, data passed through. Anything else (even
// weight, or odd weight and no column): uncorrectable_o. At most one of the three is set.
module bmb_secded_fix
#(
  parameter int unsigned DataBits = 32,
  parameter int unsigned FoldBits = 8,
  localparam int unsigned CheckBits = bmb_pkg::hsiao_check_bits(DataBits + FoldBits)
) (
  input  logic [DataBits-1:0]  data_i,
  input  logic [CheckBits-1:0] syndrome_i,
  output logic [DataBits-1:0]  data_o,
  output logic                 corrected_o,
  output logic                 uncorrectable_o,
  output logic                 address_o
);

  localparam int unsigned Covered = DataBits + FoldBits;

  if (DataBits < 1 || FoldBits < 1 || CheckBits > 16) begin : g_bad_params
    // Both at least 1; the columns come as 16-bit values
    $error("bmb_secded_fix: DataBits %0d and FoldBits %0d out of range", DataBits, FoldBits);
  end

  // Columns of the covered bits, data then fold
  function automatic logic [Covered-1:0][CheckBits-1:0] matrix_columns();
    logic [Covered-1:0][CheckBits-1:0] columns;
    for (int unsigned i = 0; i < Covered; i++) begin
      columns[i] = CheckBits'(bmb_pkg::hsiao_column_wide(i, CheckBits));
    end
    return columns;
  endfunction

  localparam logic [Covered-1:0][CheckBits-1:0] Columns = matrix_columns();

  logic [DataBits-1:0] flip;
  logic [FoldBits-1:0] fold_hit;
  logic                check_hit;

  for (genvar i = 0; i < DataBits; i++) begin : g_data
    assign flip[i] = (syndrome_i == Columns[i]);
  end

  for (genvar j = 0; j < FoldBits; j++) begin : g_fold
    assign fold_hit[j] = (syndrome_i == Columns[DataBits+j]);
  end

  // A single set bit: x & (x - 1) clears the lowest one
  assign check_hit = |syndrome_i && !(|(syndrome_i & (syndrome_i - 1'b1)));

  assign data_o = data_i ^ flip;
  assign corrected_o = |flip || check_hit;
  assign address_o = |fold_hit;
  assign uncorrectable_o = |syndrome_i && !corrected_o && !address_o;

  // Assertions
`ifndef SYNTHESIS
  // Exactly one class for a nonzero syndrome, none for zero
  a_one_class: assert final ($onehot0({corrected_o, uncorrectable_o, address_o}));
  a_zero_clean: assert final ((syndrome_i == '0) == !(corrected_o || uncorrectable_o || address_o));
`endif

endmodule

// Hsiao SECDED encoder over data plus a folded address that is not stored.
// Column of data bit i is hsiao_column(i), of fold bit j hsiao_column(DataBits + j); check
// bit k has the unit column. The matrix is computed at elaboration from bmb_pkg.
module bmb_secded_enc
#(
  parameter int unsigned DataBits = 32,
  parameter int unsigned FoldBits = 8,
  localparam int unsigned CheckBits = bmb_pkg::hsiao_check_bits(DataBits + FoldBits)
) (
  input  logic [DataBits-1:0]  data_i,
  input  logic [FoldBits-1:0]  fold_i,
  output logic [CheckBits-1:0] check_o
);

  localparam int unsigned Covered = DataBits + FoldBits;

  if (DataBits < 1 || FoldBits < 1 || CheckBits > 16) begin : g_bad_params
    // Both at least 1; the columns come as 16-bit values
    $error("bmb_secded_enc: DataBits %0d and FoldBits %0d out of range", DataBits, FoldBits);
  end

  // Row k of the matrix: the covered bits (data then fold) whose column has bit k set
  function automatic logic [CheckBits-1:0][Covered-1:0] matrix_rows();
    logic [CheckBits-1:0][Covered-1:0] rows;
    logic [15:0] column;
    rows = '0;
    for (int unsigned i = 0; i < Covered; i++) begin
      column = bmb_pkg::hsiao_column_wide(i, CheckBits);
      for (int unsigned k = 0; k < CheckBits; k++) begin
        rows[k][i] = column[k];
      end
    end
    return rows;
  endfunction

  localparam logic [CheckBits-1:0][Covered-1:0] Rows = matrix_rows();

  for (genvar k = 0; k < CheckBits; k++) begin : g_check
    assign check_o[k] = ^({fold_i, data_i} & Rows[k]);
  end

endmodule

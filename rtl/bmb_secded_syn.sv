// Hsiao SECDED syndrome of a stored word: the check bits recomputed from the data read and
// the address folded in by the reader, XOR the check bits read. Combinational.
module bmb_secded_syn
#(
  parameter int unsigned DataBits = 32,
  parameter int unsigned FoldBits = 8,
  localparam int unsigned CheckBits = bmb_pkg::hsiao_check_bits(DataBits + FoldBits)
) (
  input  logic [DataBits-1:0]  data_i,
  input  logic [CheckBits-1:0] check_i,
  input  logic [FoldBits-1:0]  fold_i,
  output logic [CheckBits-1:0] syndrome_o
);

  logic [CheckBits-1:0] check;

  bmb_secded_enc #(
    .DataBits(DataBits),
    .FoldBits(FoldBits)
  ) u_enc (
    .data_i (data_i),
    .fold_i (fold_i),
    .check_o(check)
  );

  assign syndrome_o = check ^ check_i;

endmodule

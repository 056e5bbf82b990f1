// Top two of two ordered candidate pairs, element 0 first
module bmb_peak_merge #(
    parameter int unsigned ValueBits = 24,
    parameter int unsigned BinBits   = 8
) (
    input  logic [1:0][ValueBits+BinBits:0] x_i,
    input  logic [1:0][ValueBits+BinBits:0] y_i,
    output logic [1:0][ValueBits+BinBits:0] top_o
);

  typedef struct packed {
    logic                 valid;
    logic [ValueBits-1:0] value;
    logic [BinBits-1:0]   bin;
  } cand_t;

  // Larger output wins, equal outputs go to the lower bin
  function automatic logic better(cand_t a, cand_t b);
    return a.valid && (!b.valid || (a.value > b.value)
                       || ((a.value == b.value) && (a.bin < b.bin)));
  endfunction

  always_comb begin
    if (better(y_i[0], x_i[0])) begin
      top_o[0] = y_i[0];
      top_o[1] = better(y_i[1], x_i[0]) ? y_i[1] : x_i[0];
    end else begin
      top_o[0] = x_i[0];
      top_o[1] = better(y_i[0], x_i[1]) ? y_i[0] : x_i[1];
    end
  end

endmodule

// Unsigned multiplier in three register stages with 16-bit digits
module bmb_peak_mul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16
) (
    input  logic                     clk_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic [AWidth+BWidth-1:0] product_o
);

  localparam int unsigned DigitBits = 16;
  localparam int unsigned ADigits = (AWidth + DigitBits - 1) / DigitBits;
  localparam int unsigned BDigits = (BWidth + DigitBits - 1) / DigitBits;
  localparam int unsigned ProductBits = AWidth + BWidth;
  localparam int unsigned PartialBits = 2 * DigitBits;

  logic [ADigits*DigitBits-1:0] a_padded;
  logic [BDigits*DigitBits-1:0] b_padded;

  assign a_padded = (ADigits * DigitBits)'(a_i);
  assign b_padded = (BDigits * DigitBits)'(b_i);

  // Digit products
  logic [ADigits-1:0][BDigits-1:0][PartialBits-1:0] partial_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        partial_q[i][j] <= PartialBits'(a_padded[i*DigitBits+:DigitBits])
                           * PartialBits'(b_padded[j*DigitBits+:DigitBits]);
      end
    end
  end

  // Even and odd digit weights are summed apart, so the even terms do not overlap
  logic [ProductBits-1:0] even_d;
  logic [ProductBits-1:0] odd_d;
  logic [ProductBits-1:0] even_q;
  logic [ProductBits-1:0] odd_q;

  always_comb begin
    even_d = '0;
    odd_d  = '0;
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        if ((i + j) % 2 == 0) begin
          even_d = even_d + (ProductBits'(partial_q[i][j]) << (DigitBits * (i + j)));
        end else begin
          odd_d = odd_d + (ProductBits'(partial_q[i][j]) << (DigitBits * (i + j)));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    even_q    <= even_d;
    odd_q     <= odd_d;
    product_o <= even_q + odd_q;
  end

endmodule

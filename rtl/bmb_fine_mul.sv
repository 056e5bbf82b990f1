// Unsigned 24 by 24 multiplier of the fine estimator, two pipeline stages. A flush drops
// every product in flight.
module bmb_fine_mul #(
    parameter int unsigned OperandBits = 24
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     valid_i,
    input  logic [  OperandBits-1:0] a_i,
    input  logic [  OperandBits-1:0] b_i,
    output logic                     valid_o,
    output logic [2*OperandBits-1:0] product_o
);

  localparam int unsigned HalfBits = OperandBits / 2;
  localparam int unsigned PartBits = 2 * HalfBits;
  localparam int unsigned ProductBits = 2 * OperandBits;

  // Partial products of the operand halves
  logic [HalfBits-1:0] a_low;
  logic [HalfBits-1:0] a_high;
  logic [HalfBits-1:0] b_low;
  logic [HalfBits-1:0] b_high;

  assign a_low  = a_i[HalfBits-1:0];
  assign a_high = a_i[OperandBits-1:HalfBits];
  assign b_low  = b_i[HalfBits-1:0];
  assign b_high = b_i[OperandBits-1:HalfBits];

  logic [PartBits-1:0] part_ll_q;
  logic [PartBits-1:0] part_lh_q;
  logic [PartBits-1:0] part_hl_q;
  logic [PartBits-1:0] part_hh_q;
  logic                part_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_ll_q    <= '0;
      part_lh_q    <= '0;
      part_hl_q    <= '0;
      part_hh_q    <= '0;
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= valid_i && !flush_i;
      if (valid_i) begin
        part_ll_q <= PartBits'(a_low) * PartBits'(b_low);
        part_lh_q <= PartBits'(a_low) * PartBits'(b_high);
        part_hl_q <= PartBits'(a_high) * PartBits'(b_low);
        part_hh_q <= PartBits'(a_high) * PartBits'(b_high);
      end
    end
  end

  // Sum of the partial products
  logic [ProductBits-1:0] sum;

  assign sum = (ProductBits'(part_hh_q) << OperandBits)
             + (ProductBits'(part_lh_q) << HalfBits)
             + (ProductBits'(part_hl_q) << HalfBits)
             + ProductBits'(part_ll_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_o <= '0;
      valid_o   <= 1'b0;
    end else begin
      valid_o <= part_valid_q && !flush_i;
      if (part_valid_q) begin
        product_o <= sum;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial assert (OperandBits % 2 == 0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !valid_o);
`endif

endmodule

// Proof harness of bmb_skid
module bmb_skid_formal #(
  parameter int unsigned Width = 4
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [Width-1:0] in_data_i,
  input logic             out_ready_i
);

  typedef logic [Width-1:0] word_t;

  logic  in_ready;
  logic  out_valid;
  word_t out_data;

  bmb_skid #(
    .T(word_t)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Shadow of the order, oldest word at index 0
  logic       push, pop;
  word_t      shadow_q [3];
  logic [1:0] shadow_count_q;
  logic [1:0] held;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;
  assign held = 2'(out_valid) + 2'(!in_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      shadow_q[0] <= shadow_q[1];
      shadow_q[1] <= shadow_q[2];
    end
    if (push) begin
      shadow_q[shadow_count_q - 2'(pop)] <= in_data_i;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (shadow_count_q <= 2);
      assert (held == shadow_count_q);
      assert (out_valid == (shadow_count_q != '0));
      assert (!out_valid || out_data == shadow_q[0]);
    end
  end

  // Invariant for the induction step
  always_comb begin
    if (rst_ni) begin
      assert (in_ready || u_dut.skid_data_q == shadow_q[1]);
    end
  end

endmodule

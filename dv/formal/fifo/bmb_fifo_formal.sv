// Proof harness of bmb_fifo
module bmb_fifo_formal #(
  parameter int unsigned Depth = 3,
  parameter int unsigned Width = 4
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [Width-1:0] in_data_i,
  input logic             out_ready_i
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef logic [Width-1:0] word_t;

  logic                 in_ready;
  logic                 out_valid;
  word_t                out_data;
  logic [CountBits-1:0] count;
  word_t                entries [Depth];
  logic [PtrBits-1:0]   rd_ptr;
  logic [PtrBits-1:0]   wr_ptr;

  bmb_fifo #(
    .T    (word_t),
    .Depth(Depth)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count),
    .entries_o  (entries),
    .rd_ptr_o   (rd_ptr),
    .wr_ptr_o   (wr_ptr)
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
  logic  push, pop;
  word_t shadow_q [Depth + 1];
  logic [CountBits:0] shadow_count_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + (CountBits + 1)'(push) - (CountBits + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (pop) begin
        shadow_q[slot] <= shadow_q[slot + 1];
      end
    end
    if (push) begin
      shadow_q[shadow_count_q - (CountBits + 1)'(pop)] <= in_data_i;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      assert (shadow_count_q <= Depth);
      assert (count == shadow_count_q);
      assert (out_valid == (shadow_count_q != '0));
      assert (!out_valid || out_data == shadow_q[0]);
    end
  end

  // Invariants for the induction step
  logic [PtrBits:0] slot_ptr [Depth];

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      slot_ptr[slot] = rd_ptr + (PtrBits + 1)'(slot);
      if (slot_ptr[slot] >= Depth) begin
        slot_ptr[slot] -= (PtrBits + 1)'(Depth);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (rd_ptr < Depth);
      assert (wr_ptr < Depth);
      assert ((rd_ptr + count) % Depth == wr_ptr);
      for (int slot = 0; slot < Depth; slot++) begin
        assert (slot >= count || entries[slot_ptr[slot]] == shadow_q[slot]);
      end
    end
  end

endmodule

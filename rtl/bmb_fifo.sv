// Flop FIFO of any Depth >= 1 (a power of two or not). out_valid_o comes from the count,
// out_data_o from the head entry (no fall-through: a word is visible the cycle after its push).
// Full throughput: when full, in_ready_o follows out_ready_i, so a push is taken in the same
// cycle as a pop; this is the only path from out_ready_i to in_ready_o.
module bmb_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       in_valid_i,
  output logic                       in_ready_o,
  input  T                           in_data_i,
  output logic                       out_valid_o,
  input  logic                       out_ready_i,
  output T                           out_data_o,
  output logic [$clog2(Depth+1)-1:0] count_o,

  // Storage and pointers, for a wrapper that keeps its own flags per entry
  output T                           entries_o [Depth],
  output logic [PtrBits-1:0]         rd_ptr_o,
  output logic [PtrBits-1:0]         wr_ptr_o
);

  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam logic [PtrBits-1:0] LastPtr = PtrBits'(Depth - 1);
  localparam logic [CountBits-1:0] Full = CountBits'(Depth);

  if (Depth < 1) begin : g_bad_depth
    $error("bmb_fifo: Depth must be at least 1");
  end

  T                     mem_q [Depth];
  logic [PtrBits-1:0]   rd_ptr_q, wr_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push, pop, full;

  assign full = (count_q == Full);
  assign out_valid_o = (count_q != '0);
  assign in_ready_o = !full || out_ready_i;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign entries_o = mem_q;
  assign rd_ptr_o = rd_ptr_q;
  assign wr_ptr_o = wr_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // No overflow: a push when full is taken only together with a pop
  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni) push && full |-> pop);
  // No underflow
  a_no_underflow: assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);
  // A stalled head stays put
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));

  // Shadow of the order, oldest word at index 0
  T                   shadow_q [Depth + 1];
  logic [CountBits:0] shadow_count_q;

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
      shadow_q[CountBits'(shadow_count_q - (CountBits + 1)'(pop))] <= in_data_i;
    end
  end

  // Order kept, nothing lost or duplicated (dv/formal/fifo)
  a_shadow_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   32'(shadow_count_q) <= Depth);
  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            {1'b0, count_q} == shadow_count_q);
  a_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            out_valid_o == (shadow_count_q != '0));
  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            out_valid_o |-> out_data_o == shadow_q[0]);
`endif

endmodule

// Two-entry skid buffer: out_valid_o, out_data_o and in_ready_o all come from flops, so it
// cuts every combinational path between its sides, at full throughput. The second entry
// catches the word that arrives in the cycle the output stalls.
module bmb_skid #(
  parameter type T = logic
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  logic out_valid_q, skid_valid_q;
  T     out_data_q, skid_data_q;
  logic out_load;

  // The output register takes a new word when it is empty or being taken
  assign out_load = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && !skid_valid_q) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_load && !skid_valid_q) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

  // Assertions
`ifndef SYNTHESIS
  // A stalled output stays put
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  // The second entry is used only behind a full output register
  a_skid_behind_out: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      skid_valid_q |-> out_valid_q);
  // A word taken while the output stalls goes to the second entry
  a_stall_to_skid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_ready_o && !out_load |=> skid_valid_q);

  // Shadow of the order, oldest word at index 0
  logic       push, pop;
  T           shadow_q [3];
  logic [1:0] shadow_count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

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

  // Order kept, nothing lost or duplicated (dv/formal/skid)
  a_shadow_bound: assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_count_q <= 2);
  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            2'(out_valid_q) + 2'(skid_valid_q) == shadow_count_q);
  a_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            out_valid_o == (shadow_count_q != '0));
  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            out_valid_o |-> out_data_o == shadow_q[0]);
`endif

endmodule

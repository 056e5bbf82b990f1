// Clear engine: every bank walks the rows of the chosen halves on its own and writes a zero
// word under a valid code into each, whenever the bank's port has nothing more urgent.
module bmb_accum_clear
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    localparam int unsigned RowBits = row_bits(Cfg)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  clear_cmd_t                          cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                busy_o,
    output logic       [Banks-1:0]              req_o,
    output logic       [Banks-1:0][RowBits-1:0] row_o,
    input  logic       [Banks-1:0]              grant_i
);

  localparam int unsigned IndexBits = RowBits - 1;

  logic                            second_half_q;
  logic [Banks-1:0]                pending_q;
  logic [Banks-1:0]                half_q;
  logic [Banks-1:0][IndexBits-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_half_q <= 1'b0;
      pending_q <= '0;
      half_q <= '0;
      index_q <= '0;
    end else if (cmd_i.start) begin
      second_half_q <= cmd_i.halves[1];
      pending_q <= {Banks{|cmd_i.halves}};
      half_q <= {Banks{!cmd_i.halves[0]}};
      index_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (grant_i[bank]) begin
          if (index_q[bank] != '1) begin
            index_q[bank] <= index_q[bank] + 1'b1;
          end else if (!half_q[bank] && second_half_q) begin
            half_q[bank]  <= 1'b1;
            index_q[bank] <= '0;
          end else begin
            pending_q[bank] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      row_o[bank] = {half_q[bank], index_q[bank]};
    end
  end

  assign req_o  = pending_q;
  assign busy_o = |pending_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~req_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.start |-> !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({busy_o, req_o}));
`endif

endmodule

// Block timestamp and wrap sweep pulse
module bmb_seq_timestamp
  import bmb_pkg::*;
#(
    parameter int unsigned PrescaleBits = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [PrescaleBits-1:0] prescale_i,
    output logic [      TsBits-1:0] timestamp_o,
    output logic                    sweep_o
);

  localparam int unsigned SweepBits = 15;

  logic [PrescaleBits-1:0] prescale_q;
  logic [      TsBits-1:0] timestamp_q;
  logic [      TsBits-1:0] timestamp_next;
  logic                    sweep_q;

  assign timestamp_next = timestamp_q + 1'b1;

  // The sweep pulse comes with the first cycle of a timestamp on a multiple of 32,768
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      timestamp_q <= '0;
      sweep_q     <= 1'b0;
    end else if (prescale_q >= prescale_i) begin
      prescale_q  <= '0;
      timestamp_q <= timestamp_next;
      sweep_q     <= timestamp_next[SweepBits-1:0] == '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      sweep_q    <= 1'b0;
    end
  end

  assign timestamp_o = timestamp_q;
  assign sweep_o = sweep_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_o |-> timestamp_o[SweepBits-1:0] == '0 && $changed(
      timestamp_o
  ));
`endif

endmodule

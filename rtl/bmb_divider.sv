// Sequential restoring unsigned divider, one quotient bit per cycle: start_i loads num_i and
// den_i, busy_o is high for NumBits cycles, then done_o pulses for one cycle with quotient_o
// valid. quotient_o holds until the next start_i. A zero divisor gives all ones.
module bmb_divider #(
  parameter int unsigned NumBits = 16,
  parameter int unsigned DenBits = 16
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               start_i,
  input  logic [NumBits-1:0] num_i,
  input  logic [DenBits-1:0] den_i,
  output logic               busy_o,
  output logic               done_o,
  output logic [NumBits-1:0] quotient_o
);

  localparam int unsigned CountBits = $clog2(NumBits + 1);

  // quo_q starts as the dividend; each step shifts its top bit into the remainder and a
  // quotient bit in at the bottom, so after NumBits steps it holds the quotient
  logic [NumBits-1:0]   quo_q;
  logic [DenBits-1:0]   rem_q;
  logic [DenBits-1:0]   den_q;
  logic [CountBits-1:0] count_q;
  logic                 busy_q, done_q;

  logic [DenBits:0]   partial;
  logic [DenBits+1:0] diff;
  logic               fits;

  assign partial = {rem_q, quo_q[NumBits-1]};
  assign diff = {1'b0, partial} - {2'b00, den_q};
  assign fits = !diff[DenBits+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quo_q <= '0;
      rem_q <= '0;
      den_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        quo_q <= num_i;
        rem_q <= '0;
        den_q <= den_i;
        count_q <= CountBits'(NumBits);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        quo_q <= NumBits'({quo_q, fits});
        rem_q <= fits ? diff[DenBits-1:0] : partial[DenBits-1:0];
        count_q <= count_q - 1'b1;
        if (count_q == CountBits'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quo_q;

  // Assertions
`ifndef SYNTHESIS
  // A start is taken only while idle
  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  a_start_busy: assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_o);
  // done_o is one pulse as busy_o falls, never while busy
  a_done_at_end: assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(busy_o) |-> done_o);
  a_done_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 done_o |-> !busy_o && !$past(done_o));
  // The quotient holds from done until the next start
  a_quotient_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !$past(busy_o) && !$past(start_i) |-> $stable(quotient_o));
`endif

endmodule

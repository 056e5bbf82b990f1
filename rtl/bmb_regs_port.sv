// Last-good table port of the register unit, shared by host LG reads and the self-test. One
// request is open at a time and its owner keeps the port until the one response. A host read
// goes first and is offered to the result store in the cycle it arrives, so a snapshot word
// can be answered in the next cycle. A request the result store does not take at once is
// copied and held stable until it is taken. A self-test request abandoned by a timeout is
// kept until the result store is done with it, and its answer goes nowhere.
module bmb_regs_port
  import bmb_pkg::*;
#(
    parameter type lg_req_t = bmb_pkg::lg_req_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    host_valid_i,
    input  lg_req_t host_req_i,
    output logic    host_taken_o,
    output logic    host_answer_o,
    input  logic    selftest_valid_i,
    input  lg_req_t selftest_req_i,
    output logic    selftest_taken_o,
    output logic    selftest_answer_o,
    input  logic    selftest_abandon_i,
    output logic    selftest_open_o,
    output logic    lg_req_valid_o,
    output lg_req_t lg_req_o,
    input  logic    lg_req_ready_i,
    input  logic    lg_rsp_valid_i
);

  localparam logic OwnerHost = 1'b0;
  localparam logic OwnerSelftest = 1'b1;

  typedef enum logic [1:0] {
    PortFree,
    PortPresent,
    PortWait
  } port_state_e;

  port_state_e state_q;
  logic        owner_q;
  logic        orphan_q;
  logic        closing;
  lg_req_t     req_q;
  logic        host_now;
  logic        owner;
  logic        accepted;
  logic        answered;

  // A host request meets a free port: it is offered straight away
  assign host_now = (state_q == PortFree) && host_valid_i;
  assign owner = host_now ? OwnerHost : owner_q;
  assign accepted = lg_req_valid_o && lg_req_ready_i;
  assign answered = lg_rsp_valid_i && (accepted || (state_q == PortWait));

  // The result store holds lg_req_ready_i low up to and including the cycle of its answer,
  // so ready high while an abandoned request waits means its answer has gone by. We release
  // the port then rather than wait for an answer that may never come.
  assign closing = ((state_q == PortPresent) && lg_req_ready_i && lg_rsp_valid_i)
      || ((state_q == PortWait) && (lg_rsp_valid_i || (orphan_q && lg_req_ready_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= PortFree;
      owner_q  <= OwnerHost;
      orphan_q <= 1'b0;
      req_q    <= '0;
    end else begin
      if (closing) begin
        orphan_q <= 1'b0;
      end else if (selftest_abandon_i && (selftest_taken_o
          || ((state_q != PortFree) && (owner_q == OwnerSelftest)))) begin
        orphan_q <= 1'b1;
      end

      unique case (state_q)
        PortFree: begin
          if (host_now) begin
            owner_q <= OwnerHost;
            req_q   <= host_req_i;
            if (!lg_req_ready_i) begin
              state_q <= PortPresent;
            end else if (!lg_rsp_valid_i) begin
              state_q <= PortWait;
            end
          end else if (selftest_valid_i) begin
            owner_q <= OwnerSelftest;
            req_q   <= selftest_req_i;
            state_q <= PortPresent;
          end
        end
        PortPresent: begin
          if (lg_req_ready_i) begin
            state_q <= lg_rsp_valid_i ? PortFree : PortWait;
          end
        end
        PortWait: begin
          if (closing) begin
            state_q <= PortFree;
          end
        end
        default: state_q <= PortFree;
      endcase
    end
  end

  assign lg_req_valid_o = host_now || (state_q == PortPresent);
  assign lg_req_o = host_now ? host_req_i : req_q;

  assign host_taken_o = host_now;
  assign selftest_taken_o = (state_q == PortFree) && !host_valid_i && selftest_valid_i;
  assign host_answer_o = answered && (owner == OwnerHost);
  assign selftest_answer_o = answered && (owner == OwnerSelftest) && !orphan_q;
  assign selftest_open_o = orphan_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_req_valid_o && !lg_req_ready_i |=> lg_req_valid_o && $stable(
      lg_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_rsp_valid_i |-> state_q != PortFree || accepted);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_valid_i && !selftest_taken_o && !selftest_abandon_i |=> selftest_valid_i && $stable(
      selftest_req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_taken_o && selftest_taken_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      orphan_q |-> state_q != PortFree && owner_q == OwnerSelftest);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      orphan_q |-> !host_answer_o && !selftest_answer_o && !host_taken_o && !selftest_taken_o);
`endif

endmodule

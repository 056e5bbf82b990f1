// Host self-test. A GO write runs a fixed list of steps, one request at a time: histogram
// words of bank 0 are written with injected faults through the maintenance port and read back
// through the decoder, last-good entries 0 and 1 are written with a corrupt and a stale
// record and read back, and finally the histogram words are zeroed and the two entries
// emptied and checked. Each read is compared with its expected result, the pass bits are
// published together with DONE at the end, and a one-cycle event goes to the interrupt queue.
// From step 6 on we hold last-good entries 0 and 1, which keeps the wrap sweep off them.
// A step that gets no answer within its bound ends the run early with a timeout, and its
// request, if still open, keeps the port until the unit behind it is done with it.
module bmb_selftest
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type maint_req_t = bmb_pkg::maint_req_t,
    parameter type maint_rsp_t = bmb_pkg::maint_rsp_t,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic                    host_maint_busy_i,
    input  logic       [TsBits-1:0] timestamp_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic       [       5:0] pass_o,
    output logic                    timeout_o,
    output logic       [       4:0] step_o,
    output logic                    pending_o,
    output logic                    event_o,
    output logic                    maint_valid_o,
    output maint_req_t              maint_req_o,
    input  logic                    maint_ready_i,
    input  logic                    maint_rsp_valid_i,
    // Check bits and syndromes of the response are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_rsp_t              maint_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output inject_t                 inject_o,
    input  logic                    inject_done_i,
    output logic                    lg_req_valid_o,
    output lg_req_t                 lg_req_o,
    input  logic                    lg_req_ready_i,
    input  logic                    lg_rsp_valid_i,
    input  lg_rsp_t                 lg_rsp_i,
    output logic                    lg_abandon_o,
    input  logic                    lg_open_i,
    output lg_inject_t              lg_inject_o,
    input  logic                    lg_inject_done_i,
    output logic                    lg_hold_o
);

  localparam int unsigned Steps = 20;
  localparam int unsigned StepBits = $clog2(Steps);
  localparam int unsigned PassBits = 6;
  localparam int unsigned BoundBits = 13;
  localparam int unsigned Bound = 1 << BoundBits;
  localparam int unsigned FirstTableStep = 6;

  // Pass bits of SELFTEST_STATUS, from bit 8 on
  localparam int unsigned PassCorrected = 0;
  localparam int unsigned PassDouble = 1;
  localparam int unsigned PassAddress = 2;
  localparam int unsigned PassCorrupt = 3;
  localparam int unsigned PassStale = 4;
  localparam int unsigned PassCleared = 5;

  // Test data within the build's word width
  localparam int unsigned DataBits = data_bits(Cfg);
  localparam logic [MaintDataBits-1:0] DataMask = MaintDataBits'((81'(1) << DataBits) - 1);
  localparam logic [MaintDataBits-1:0] Pattern = 80'hA5C3_5A3C_96E1_0F87_4B2D & DataMask;

  // Faults: one and two flipped bits of slice 0, one flipped address bit
  localparam logic [MacroWidth-1:0] FlipSingle = 39'h1;
  localparam logic [MacroWidth-1:0] FlipDouble = 39'h3;
  localparam logic [RowMaxBits+BankBits-1:0] FoldFlip = 14'h1;
  localparam logic [SmallMacroWidth-1:0] TableFlipDouble = 64'h3;

  // A plausible good return for the table records
  localparam logic [RangeBits-1:0] RecordRange = 19'd12345;
  localparam logic [IntensityBits-1:0] RecordIntensity = 13'd321;
  localparam logic [ConfBits-1:0] RecordConfidence = 6'd24;
  localparam logic [TsBits-1:0] StaleAge = TsBits'(StaleTicks);

  typedef enum logic [2:0] {
    OpHistWrite,
    OpHistRead,
    OpLgWrite,
    OpLgRead,
    OpLgInvalidate
  } op_e;

  typedef enum logic [1:0] {
    FaultNone,
    FaultSingle,
    FaultDouble,
    FaultFold
  } fault_e;

  typedef enum logic [2:0] {
    ExpectNothing,
    ExpectClean,
    ExpectCorrected,
    ExpectDouble,
    ExpectAddress,
    ExpectCorrupt,
    ExpectStale,
    ExpectEmpty
  } expect_e;

  typedef struct packed {
    op_e op;
    logic [1:0] target;
    fault_e fault;
    logic zero;
    logic old;
    expect_e expected;
    logic [2:0] pass_bit;
  } step_t;

  typedef enum logic [2:0] {
    StIdle,
    StHost,
    StPrepare,
    StCheckCode,
    StIssue,
    StWait,
    StCheck,
    StDone
  } state_e;

  // Steps, each row: operation, row or pixel, fault, zero data, old record, expected, and
  // the pass bit of the check the step belongs to
  function automatic step_t step_of(logic [StepBits-1:0] index);
    step_t entry;
    entry = '{OpHistWrite, 2'd0, FaultNone, 1'b0, 1'b0, ExpectNothing, 3'd0};
    unique case (index)
      // Histogram faults
      5'd0: entry = '{OpHistWrite, 2'd0, FaultSingle, 1'b0, 1'b0, ExpectNothing, 3'(PassCorrected)};
      5'd1: entry = '{OpHistRead, 2'd0, FaultNone, 1'b0, 1'b0, ExpectCorrected, 3'(PassCorrected)};
      5'd2: entry = '{OpHistWrite, 2'd1, FaultDouble, 1'b0, 1'b0, ExpectNothing, 3'(PassDouble)};
      5'd3: entry = '{OpHistRead, 2'd1, FaultNone, 1'b0, 1'b0, ExpectDouble, 3'(PassDouble)};
      5'd4: entry = '{OpHistWrite, 2'd2, FaultFold, 1'b0, 1'b0, ExpectNothing, 3'(PassAddress)};
      5'd5: entry = '{OpHistRead, 2'd2, FaultNone, 1'b0, 1'b0, ExpectAddress, 3'(PassAddress)};
      // Table faults
      5'd6: entry = '{OpLgWrite, 2'd0, FaultDouble, 1'b0, 1'b0, ExpectNothing, 3'(PassCorrupt)};
      5'd7: entry = '{OpLgRead, 2'd0, FaultNone, 1'b0, 1'b0, ExpectCorrupt, 3'(PassCorrupt)};
      5'd8: entry = '{OpLgWrite, 2'd1, FaultNone, 1'b0, 1'b1, ExpectNothing, 3'(PassStale)};
      5'd9: entry = '{OpLgRead, 2'd1, FaultNone, 1'b0, 1'b0, ExpectStale, 3'(PassStale)};
      // Clean up and check
      5'd10: entry = '{OpHistWrite, 2'd0, FaultNone, 1'b1, 1'b0, ExpectNothing, 3'(PassCleared)};
      5'd11: entry = '{OpHistWrite, 2'd1, FaultNone, 1'b1, 1'b0, ExpectNothing, 3'(PassCleared)};
      5'd12: entry = '{OpHistWrite, 2'd2, FaultNone, 1'b1, 1'b0, ExpectNothing, 3'(PassCleared)};
      5'd13: entry = '{OpHistRead, 2'd0, FaultNone, 1'b1, 1'b0, ExpectClean, 3'(PassCleared)};
      5'd14: entry = '{OpHistRead, 2'd1, FaultNone, 1'b1, 1'b0, ExpectClean, 3'(PassCleared)};
      5'd15: entry = '{OpHistRead, 2'd2, FaultNone, 1'b1, 1'b0, ExpectClean, 3'(PassCleared)};
      5'd16: entry = '{OpLgInvalidate, 2'd0, FaultNone, 1'b0, 1'b0, ExpectNothing, 3'(PassCleared)};
      5'd17: entry = '{OpLgInvalidate, 2'd1, FaultNone, 1'b0, 1'b0, ExpectNothing, 3'(PassCleared)};
      5'd18: entry = '{OpLgRead, 2'd0, FaultNone, 1'b0, 1'b0, ExpectEmpty, 3'(PassCleared)};
      5'd19: entry = '{OpLgRead, 2'd1, FaultNone, 1'b0, 1'b0, ExpectEmpty, 3'(PassCleared)};
      default: ;
    endcase
    return entry;
  endfunction

  state_e                       state_q;
  logic    [      StepBits-1:0] step_q;
  step_t                        step;
  logic                         last_step;
  logic                         hist_op;
  logic    [      PassBits-1:0] ok_q;
  logic    [      PassBits-1:0] ran_q;
  logic    [      PassBits-1:0] pass_q;
  logic                         done_q;
  logic                         event_q;
  logic                         lg_hold_q;

  // Step bound and the request left open by a timeout
  logic    [     BoundBits-1:0] wait_q;
  logic                         waiting;
  logic                         complete;
  logic                         timeout;
  logic                         taken;
  logic                         timeout_q;
  logic                         maint_hold_q;
  logic                         pending;

  // Request and injection held for the current step
  logic                         inject_arm_q;
  fault_e                       inject_fault_q;
  logic    [               1:0] inject_row_q;
  logic                         lg_inject_arm_q;
  logic                         inject_seen_q;
  logic                         rsp_seen_q;
  record_t                      record_q;
  logic    [ MaintDataBits-1:0] rsp_data_q;
  logic    [MaintSlicesMax-1:0] rsp_corrected_q;
  logic    [MaintSlicesMax-1:0] rsp_uncorrectable_q;
  logic    [MaintSlicesMax-1:0] rsp_address_q;
  logic    [   ApbDataBits-1:0] lg_word_q;

  // Response check
  logic    [MaintSlicesMax-1:0] want_corrected;
  logic    [MaintSlicesMax-1:0] want_uncorrectable;
  logic    [MaintSlicesMax-1:0] want_address;
  logic    [ MaintDataBits-1:0] want_data;
  logic                         data_matters;
  logic    [   ApbDataBits-1:0] want_word;
  logic                         step_ok;

  logic                         port_ready;
  logic                         port_rsp;
  logic                         inject_wanted;
  logic                         inject_done;

  assign step          = step_of(step_q);
  assign last_step     = 32'(step_q) == Steps - 1;
  assign hist_op       = step.op inside {OpHistWrite, OpHistRead};

  assign port_ready    = hist_op ? maint_ready_i : lg_req_ready_i;
  assign port_rsp      = hist_op ? maint_rsp_valid_i : lg_rsp_valid_i;
  assign inject_wanted = step.fault != FaultNone;
  assign inject_done   = hist_op ? inject_done_i : lg_inject_done_i;

  // A step that has not completed in its last cycle is abandoned in that cycle
  assign waiting       = state_q inside {StHost, StPrepare, StCheckCode, StIssue, StWait};
  assign complete      = (state_q == StWait) && rsp_seen_q && (!inject_wanted || inject_seen_q);
  assign timeout       = waiting && (&wait_q) && !complete;
  assign taken         = (state_q == StWait) || ((state_q == StIssue) && port_ready);
  assign pending       = maint_hold_q || lg_open_i;

  // Expected results
  always_comb begin
    want_corrected     = '0;
    want_uncorrectable = '0;
    want_address       = '0;
    want_data          = step.zero ? '0 : Pattern;
    data_matters       = 1'b1;
    want_word          = '0;
    unique case (step.expected)
      ExpectCorrected: want_corrected[0] = 1'b1;
      ExpectDouble: begin
        want_uncorrectable[0] = 1'b1;
        data_matters          = 1'b0;
      end
      ExpectAddress: begin
        want_address[0] = 1'b1;
        data_matters    = 1'b0;
      end
      ExpectCorrupt:   want_word = LgWordCorrupt;
      ExpectStale:     want_word = LgWordStale;
      ExpectEmpty:     want_word = LgWordEmpty;
      default:         ;
    endcase
  end

  always_comb begin
    step_ok = 1'b1;
    if (step.op == OpHistRead) begin
      step_ok = (rsp_corrected_q == want_corrected)
          && (rsp_uncorrectable_q == want_uncorrectable) && (rsp_address_q == want_address)
          && (!data_matters || ((rsp_data_q & DataMask) == want_data));
    end else if (step.op == OpLgRead) begin
      step_ok = lg_word_q == want_word;
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= StIdle;
      step_q              <= '0;
      ok_q                <= '0;
      ran_q               <= '0;
      pass_q              <= '0;
      done_q              <= 1'b0;
      event_q             <= 1'b0;
      lg_hold_q           <= 1'b0;
      wait_q              <= '0;
      timeout_q           <= 1'b0;
      maint_hold_q        <= 1'b0;
      inject_arm_q        <= 1'b0;
      inject_fault_q      <= FaultNone;
      inject_row_q        <= '0;
      lg_inject_arm_q     <= 1'b0;
      inject_seen_q       <= 1'b0;
      rsp_seen_q          <= 1'b0;
      record_q            <= '0;
      rsp_data_q          <= '0;
      rsp_corrected_q     <= '0;
      rsp_uncorrectable_q <= '0;
      rsp_address_q       <= '0;
      lg_word_q           <= '0;
    end else begin
      event_q <= 1'b0;
      if (waiting) begin
        wait_q <= wait_q + 1'b1;
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            step_q    <= '0;
            ok_q      <= '1;
            ran_q     <= '0;
            pass_q    <= '0;
            done_q    <= 1'b0;
            timeout_q <= 1'b0;
            state_q   <= StHost;
          end
        end

        // A maintenance request of the host, or one left open by a timeout, may still be open
        StHost: begin
          if (!host_maint_busy_i && !pending) begin
            state_q <= StPrepare;
          end
        end

        StPrepare: begin
          if (32'(step_q) == FirstTableStep) begin
            lg_hold_q <= 1'b1;
          end
          ran_q[step.pass_bit] <= 1'b1;
          inject_seen_q <= 1'b0;
          rsp_seen_q <= 1'b0;
          inject_fault_q <= step.fault;
          inject_row_q <= step.target;
          inject_arm_q <= hist_op && inject_wanted;
          lg_inject_arm_q <= !hist_op && inject_wanted;
          record_q <= '0;
          record_q.body.pixel <= PixelBits'(step.target);
          record_q.body.timestamp <= step.old ? timestamp_i - StaleAge : timestamp_i;
          record_q.body.ret[0] <= '{
              valid: 1'b1,
              merged: 1'b0,
              range_mm: RecordRange,
              intensity: RecordIntensity,
              confidence: RecordConfidence
          };
          state_q <= StCheckCode;
        end

        StCheckCode: begin
          record_q.check <= record_check(record_q.body);
          state_q <= StIssue;
        end

        StIssue: begin
          if (port_ready) begin
            state_q <= StWait;
          end
        end

        StWait: begin
          if (complete) begin
            state_q <= StCheck;
          end
        end

        StCheck: begin
          wait_q          <= '0;
          inject_arm_q    <= 1'b0;
          lg_inject_arm_q <= 1'b0;
          if (!step_ok) begin
            ok_q[step.pass_bit] <= 1'b0;
          end
          if (last_step) begin
            state_q <= StDone;
          end else begin
            step_q  <= step_q + 1'b1;
            state_q <= StPrepare;
          end
        end

        StDone: begin
          lg_hold_q <= 1'b0;
          wait_q <= '0;
          pass_q <= ok_q & ran_q;
          done_q <= 1'b1;
          event_q <= 1'b1;
          state_q <= StIdle;
        end

        default: state_q <= StIdle;
      endcase

      // Timeout. A maintenance request the accumulator has taken keeps the port until the
      // accumulator is ready again, which it is in the cycle of its response. The table port
      // keeps an open table request itself. Both injections stay armed meanwhile, so a late
      // write gets the fault of its step.
      if (maint_hold_q && maint_ready_i) begin
        maint_hold_q <= 1'b0;
      end
      if (timeout) begin
        ok_q[step.pass_bit] <= 1'b0;
        timeout_q <= 1'b1;
        maint_hold_q <= hist_op && taken && !rsp_seen_q;
        state_q <= StDone;
      end
      if ((state_q inside {StIdle, StDone}) && !pending) begin
        inject_arm_q    <= 1'b0;
        lg_inject_arm_q <= 1'b0;
      end

      // Responses and injection reports of the current step. A table response may come in
      // the cycle its request is taken.
      if (taken && !timeout) begin
        if (port_rsp) begin
          rsp_seen_q <= 1'b1;
          if (hist_op) begin
            rsp_data_q          <= maint_rsp_i.data;
            rsp_corrected_q     <= maint_rsp_i.corrected;
            rsp_uncorrectable_q <= maint_rsp_i.uncorrectable;
            rsp_address_q       <= maint_rsp_i.address;
          end else begin
            lg_word_q <= lg_rsp_i.data;
          end
        end
      end
      if (state_q inside {StIssue, StWait} && inject_done && !timeout) begin
        inject_seen_q <= 1'b1;
      end
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = done_q;
  assign pass_o = pass_q;
  assign timeout_o = done_q && timeout_q;
  assign step_o = (done_q && timeout_q) ? step_q : '0;
  assign pending_o = pending;
  assign event_o = event_q;
  assign lg_abandon_o = timeout;
  assign lg_hold_o = lg_hold_q;

  // Maintenance requests and histogram injection
  assign maint_valid_o = (state_q == StIssue) && hist_op;

  always_comb begin
    maint_req_o       = '0;
    maint_req_o.write = step.op == OpHistWrite;
    maint_req_o.raw   = 1'b0;
    maint_req_o.bank  = '0;
    maint_req_o.row   = RowMaxBits'(step.target);
    maint_req_o.data  = step.zero ? '0 : Pattern;
  end

  always_comb begin
    inject_o       = '0;
    inject_o.arm   = inject_arm_q;
    inject_o.bank  = '0;
    inject_o.row   = RowMaxBits'(inject_row_q);
    inject_o.slice = '0;
    unique case (inject_fault_q)
      FaultSingle: inject_o.flip = FlipSingle;
      FaultDouble: inject_o.flip = FlipDouble;
      FaultFold: inject_o.fold_flip = FoldFlip;
      default: ;
    endcase
  end

  // Table requests and table injection
  assign lg_req_valid_o = (state_q == StIssue) && !hist_op;

  always_comb begin
    lg_req_o        = '0;
    lg_req_o.pixel  = PixelBits'(step.target);
    lg_req_o.word   = '0;
    lg_req_o.record = record_q;
    unique case (step.op)
      OpLgWrite: lg_req_o.op = LgWrite;
      OpLgInvalidate: lg_req_o.op = LgInvalidate;
      default: lg_req_o.op = LgRead;
    endcase
  end

  always_comb begin
    lg_inject_o       = '0;
    lg_inject_o.arm   = lg_inject_arm_q;
    lg_inject_o.pixel = PixelBits'(inject_row_q);
    lg_inject_o.slice = '0;
    lg_inject_o.flip  = TableFlipDouble;
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_valid_o && !maint_ready_i && !timeout |=> maint_valid_o && $stable(
      maint_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_req_valid_o && !lg_req_ready_i && !timeout |=> lg_req_valid_o && $stable(
      lg_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(maint_valid_o && lg_req_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inject_o.arm && lg_inject_o.arm));
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_o |-> done_o && !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(step_q) < Steps);

  // Bound, counted apart from the step counter
  int unsigned step_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_cycles_q <= 0;
    end else if ((state_q == StIdle) || (state_q == StCheck)) begin
      step_cycles_q <= 0;
    end else if (state_q != StDone) begin
      step_cycles_q <= step_cycles_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |-> step_cycles_q < Bound);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> wait_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting && step_cycles_q == Bound - 1 && !complete |-> timeout);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout |=> state_q == StDone && !maint_valid_o && !lg_req_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> done_o && !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_req_valid_o && (lg_req_o.op != LgRead) |-> lg_hold_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !lg_hold_o);

  // No answer is taken once its step has ended, and no request goes out while one is open
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_hold_q && maint_rsp_valid_i |=> !rsp_seen_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StIdle, StHost, StDone} |=> $stable(
      {rsp_seen_q, inject_seen_q, rsp_data_q, lg_word_q}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending |-> !maint_valid_o && !lg_req_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StPrepare |-> !pending && !host_maint_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout |=> $stable(
      {rsp_seen_q, inject_seen_q}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o && !pending |=> !inject_arm_q && !lg_inject_arm_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending |=> !pending || $stable(
      {inject_arm_q, lg_inject_arm_q}
  ));
`endif

endmodule

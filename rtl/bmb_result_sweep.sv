// Wrap sweep sequencer. On a sweep request it takes the timestamp, sends one mark pulse to the
// record queues and then walks the last-good table one pixel per cycle while it holds the
// table port. It keeps the port for a few cycles after the last pixel, so that the marks of
// the reads still in flight land before any write can reach the table.
module bmb_result_sweep
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter int unsigned TailCycles = 3,
    parameter int unsigned TsCopies = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [   TsBits-1:0] timestamp_i,
    output logic                 busy_o,
    output logic                 read_o,
    output logic [PixelBits-1:0] pixel_o,
    output logic [TsCopies-1:0][TsBits-1:0] ts_o,
    output logic                 mark_o,
    output logic [         31:0] sweeps_o
);

  localparam int unsigned LastPixel = Cfg.Pixels - 1;
  localparam int unsigned StepBits = PixelBits + 1;
  localparam int unsigned LastStep = LastPixel + TailCycles;

  logic                busy_q;
  logic [StepBits-1:0] step_q;
  logic                prepare_q;
  logic                mark_q;
  logic [        31:0] sweeps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      step_q    <= '0;
      prepare_q <= 1'b0;
      mark_q    <= 1'b0;
      sweeps_q  <= '0;
    end else begin
      prepare_q <= 1'b0;
      mark_q    <= prepare_q;

      if (start_i && !busy_q) begin
        busy_q    <= 1'b1;
        step_q    <= '0;
        prepare_q <= 1'b1;
        sweeps_q  <= sweeps_q + 1'b1;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepBits'(LastStep)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Sweep time, one copy per group of holders. Every copy feeds up to a dozen age compares,
  // and the keep on each process stops Yosys from merging the copies back into one net.
  for (genvar c = 0; c < TsCopies; c++) begin : g_ts
    logic [TsBits-1:0] ts_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ts_q <= '0;
      end else if (start_i && !busy_q) begin
        ts_q <= timestamp_i;
      end
    end

    assign ts_o[c] = ts_q;
  end

  assign busy_o   = busy_q;
  assign read_o   = busy_q && (step_q <= StepBits'(LastPixel));
  assign pixel_o  = PixelBits'(step_q);
  assign mark_o   = mark_q;
  assign sweeps_o = sweeps_q;

  // Assertions
`ifndef SYNTHESIS
  // Sweeps are 32,768 ticks apart, far longer than one walk
  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !start_i);
  a_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> 32'(step_q) <= LastStep);
  a_ts_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ts_o == {TsCopies{ts_o[0]}});
  a_mark_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_q |-> busy_q && step_q == 1);
`endif

endmodule

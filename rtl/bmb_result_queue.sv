// Record queue of the result store. A bmb_fifo holds the records and its pointers, and beside
// it every slot has a stale mark. A mark pulse from the wrap sweep marks, in one cycle, every
// waiting entry whose timestamp (the field at TsLsb) is StaleTicks or more older than the
// sweep's timestamp, and the head leaves with its mark, including a mark set in the cycle it
// leaves. The sweep's timestamp is steady from the cycle before the mark, so we register the
// age compare of every slot in that cycle, from the entry the slot will hold, and the mark
// pulse only gates flops.
module bmb_result_queue
  import bmb_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    parameter int unsigned TsLsb = 0,
    parameter int unsigned TsCopies = 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  T                     in_data_i,
    input  logic                 in_stale_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_data_o,
    output logic                 out_stale_o,
    input  logic                 mark_i,
    input  logic [TsCopies-1:0][TsBits-1:0] mark_ts_i,
    output logic [CountBits-1:0] marked_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  if (Depth < 1 || TsLsb + TsBits > $bits(T) || TsCopies < 1 || TsCopies > Depth)
  begin : g_bad_params
    $error("bmb_result_queue: Depth %0d, TsLsb %0d or TsCopies %0d out of range", Depth, TsLsb,
           TsCopies);
  end

  T                     entries    [Depth];
  logic [  PtrBits-1:0] rd_ptr;
  logic [  PtrBits-1:0] wr_ptr;
  logic [    Depth-1:0] occupied_q;
  logic [    Depth-1:0] stale_q;
  logic [    Depth-1:0] old_q;
  logic [    Depth-1:0] newly;
  logic [    Depth-1:0] newly_q;
  logic [CountBits-1:0] marked;
  logic                 push;
  logic                 pop;

  // Storage and pointers
  bmb_fifo #(
      .T    (T),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o),
      .entries_o  (entries),
      .rd_ptr_o   (rd_ptr),
      .wr_ptr_o   (wr_ptr)
  );

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign out_stale_o = stale_q[rd_ptr] || (mark_i && old_q[rd_ptr]);

  // Sweep marks. Slot i compares against copy i * TsCopies / Depth of the sweep time.
  for (genvar i = 0; i < Depth; i++) begin : g_mark
    localparam int unsigned Copy = i * TsCopies / Depth;

    logic old_in;
    logic old_kept;

    // Both compares come from flops, and the late push decision only picks one
    assign old_in   = ts_aged(mark_ts_i[Copy], in_data_i[TsLsb+:TsBits]);
    assign old_kept = ts_aged(mark_ts_i[Copy], entries[i][TsLsb+:TsBits]);
    assign newly[i] = mark_i && occupied_q[i] && !stale_q[i] && old_q[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        old_q[i] <= 1'b0;
      end else begin
        old_q[i] <= (push && (wr_ptr == PtrBits'(i))) ? old_in : old_kept;
      end
    end
  end

  always_comb begin
    marked = '0;
    for (int i = 0; i < Depth; i++) begin
      marked = marked + CountBits'(newly_q[i]);
    end
  end

  // Slot flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      stale_q    <= '0;
      newly_q    <= '0;
      marked_o   <= '0;
    end else begin
      // A pop and a push in one cycle may hit the same slot when the queue is full
      stale_q <= stale_q | newly;
      if (pop) begin
        occupied_q[rd_ptr] <= 1'b0;
      end
      if (push) begin
        occupied_q[wr_ptr] <= 1'b1;
        stale_q[wr_ptr]    <= in_stale_i;
      end

      // The count is a stage behind the marks, off the subtract path
      newly_q  <= newly;
      marked_o <= marked;
    end
  end

  // Assertions. Overflow, underflow and a stable head are checked inside u_fifo.
`ifndef SYNTHESIS
  a_mark_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_stale_o && !out_ready_i |=> out_stale_o);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(occupied_q) == 32'(count_o));
`endif

endmodule

// Request queue of one histogram bank. Up to two pushes per cycle are registered in a push
// stage and enter the queue in the next cycle, where a push whose row already waits behind
// the head adds its increments to that entry instead of taking a new one. The head entry is
// kept in a register, together with its row compares against the bank's pipeline stages
// for the next cycle, so the bank's hit logic starts from flops.
module bmb_accum_queue
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type entry_t = logic,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned MergeLimit = 5,
    parameter int unsigned IncMax = 7,
    parameter int unsigned Compares = 3,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned CountBits = clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pushes, two different rows at most
    input  logic   [          1:0] push_valid_i,
    input  entry_t [          1:0] push_i,
    output logic   [CountBits-1:0] fill_o,

    // Head
    output logic   head_valid_o,
    output entry_t head_o,
    input  logic   pop_i,

    // Rows the bank's stages hold in the next cycle, and their compares with the head
    input  logic [Compares-1:0][RowBits-1:0] compare_row_i,
    output logic [Compares-1:0]              head_match_o,

    output logic [1:0] busy_o
);

  localparam int unsigned PtrBits = clog2(QueueDepth);

  // Push stage
  logic   [1:0] stage_valid_q;
  entry_t [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (push_valid_i[lane]) begin
        stage_q[lane] <= push_i[lane];
      end
    end
  end

  // Queue
  entry_t                                  queue_q       [QueueDepth];
  logic   [QueueDepth-1:0]                 entry_valid_q;
  logic   [   PtrBits-1:0]                 read_ptr_q;
  logic   [   PtrBits-1:0]                 write_ptr_q;
  logic   [ CountBits-1:0]                 count_q;
  logic   [QueueDepth-1:0]                 mergeable;
  logic   [           1:0][QueueDepth-1:0] merge_hit;
  logic   [           1:0]                 fresh;
  entry_t [QueueDepth-1:0]                 merged;
  entry_t                                  fresh_first;
  entry_t                                  fresh_second;

  assign fill_o = count_q + CountBits'(stage_valid_q[0]) + CountBits'(stage_valid_q[1]);

  // Merge into a waiting entry of the same row. The head is left out because it may be
  // popped in this cycle, so at most one other entry per row has room and the hits are
  // one-hot. The two staged pushes are different rows.
  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      mergeable[entry] = entry_valid_q[entry] && (PtrBits'(entry) != read_ptr_q);
      for (int c = 0; c < CountersPerWord; c++) begin
        mergeable[entry] &= int'(queue_q[entry].inc[c]) <= int'(MergeLimit);
      end
      for (int lane = 0; lane < 2; lane++) begin
        merge_hit[lane][entry] = stage_valid_q[lane] && mergeable[entry]
            && (queue_q[entry].row == stage_q[lane].row);
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      fresh[lane] = stage_valid_q[lane] && !(|merge_hit[lane]);
    end
  end

  always_comb begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      merged[entry] = queue_q[entry];
      for (int c = 0; c < CountersPerWord; c++) begin
        if (merge_hit[0][entry]) begin
          merged[entry].inc[c] = queue_q[entry].inc[c] + stage_q[0].inc[c];
        end else if (merge_hit[1][entry]) begin
          merged[entry].inc[c] = queue_q[entry].inc[c] + stage_q[1].inc[c];
        end
      end
    end
  end

  // Pushes that found no entry take new ones in lane order
  assign fresh_first  = fresh[0] ? stage_q[0] : stage_q[1];
  assign fresh_second = stage_q[1];

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < QueueDepth; entry++) begin
      queue_q[entry] <= merged[entry];
    end
    if (|fresh) begin
      queue_q[write_ptr_q] <= fresh_first;
    end
    if (&fresh) begin
      queue_q[write_ptr_q+PtrBits'(1)] <= fresh_second;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        entry_valid_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= read_ptr_q + PtrBits'(1);
      end
      if (|fresh) begin
        entry_valid_q[write_ptr_q] <= 1'b1;
      end
      if (&fresh) begin
        entry_valid_q[write_ptr_q+PtrBits'(1)] <= 1'b1;
      end
      write_ptr_q <= write_ptr_q + PtrBits'(fresh[0]) + PtrBits'(fresh[1]);
      count_q <= count_q + CountBits'(fresh[0]) + CountBits'(fresh[1]) - CountBits'(pop_i);
    end
  end

  // Head register, loaded with the entry at the read pointer as it will be after this
  // cycle's pop, merges and pushes. An empty queue or one holding only the head has no entry
  // to merge into, so there the new head comes straight from the push stage and does not
  // wait for the merge compares.
  logic   [PtrBits-1:0] next_ptr;
  entry_t               stage_first;
  logic                 stage_any;
  entry_t               stay_entry;
  logic                 stay_valid;
  entry_t               next_entry;
  logic                 next_valid;
  entry_t               head_q;
  logic                 head_valid_q;

  assign next_ptr = read_ptr_q + PtrBits'(1);
  assign stage_first = stage_valid_q[0] ? stage_q[0] : stage_q[1];
  assign stage_any = |stage_valid_q;

  always_comb begin
    if (count_q == '0) begin
      stay_entry = stage_first;
      stay_valid = stage_any;
    end else begin
      stay_entry = queue_q[read_ptr_q];
      stay_valid = 1'b1;
    end

    if (count_q == CountBits'(1)) begin
      next_entry = stage_first;
      next_valid = stage_any;
    end else begin
      next_entry = merged[next_ptr];
      next_valid = entry_valid_q[next_ptr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= pop_i ? next_valid : stay_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= pop_i ? next_entry : stay_entry;
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  // Row compares of the next head, one per candidate, chosen by the pop
  logic [Compares-1:0] head_match_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Compares; index++) begin
      head_match_q[index] <= pop_i ? (next_entry.row == compare_row_i[index])
          : (stay_entry.row == compare_row_i[index]);
    end
  end

  assign head_match_o = head_match_q;

  // Outstanding pushes per half
  always_comb begin
    busy_o = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (entry_valid_q[entry]) begin
        busy_o[queue_q[entry].row[RowBits-1]] = 1'b1;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (stage_valid_q[lane]) begin
        busy_o[stage_q[lane].row[RowBits-1]] = 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Bookkeeping
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   CountBits'(push_valid_i[0]) + CountBits'(push_valid_i[1])
                   <= CountBits'(QueueDepth) - fill_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_o <= CountBits'(QueueDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_valid_i[1] |-> !(push_valid_i[0] && push_i[0].row == push_i[1].row));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_valid_q[1] |-> !(stage_valid_q[0] && stage_q[0].row == stage_q[1].row));
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountBits'($countones(
      entry_valid_q
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q);

  // The head register mirrors the entry at the read pointer, and its compares its row
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != 0) == head_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q == entry_valid_q[read_ptr_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid_q |-> head_q == queue_q[read_ptr_q]);
  logic [Compares-1:0][RowBits-1:0] compare_row_q;

  always_ff @(posedge clk_i) begin
    compare_row_q <= compare_row_i;
  end

  for (genvar index = 0; index < Compares; index++) begin : g_compare_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     head_valid_q |-> head_match_q[index] == (head_q.row == compare_row_q[index]));
  end

  // An empty queue, or one holding only the head, merges nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_q <= CountBits'(1) |-> merge_hit == '0);

  // Merges: one entry per push, never the head, and no counter of an entry past its limit
  for (genvar lane = 0; lane < 2; lane++) begin : g_push_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(merge_hit[lane]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_hit[lane][read_ptr_q]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) (merge_hit[0] & merge_hit[1]) == '0);

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_entry_check
    for (genvar c = 0; c < CountersPerWord; c++) begin : g_counter
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       merge_hit[0][entry] |->
                       int'(queue_q[entry].inc[c]) + int'(stage_q[0].inc[c])
                       <= int'(IncMax));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       merge_hit[1][entry] |->
                       int'(queue_q[entry].inc[c]) + int'(stage_q[1].inc[c])
                       <= int'(IncMax));
    end

    // Behind the head, a row has at most one entry with room
    for (genvar other = entry + 1; other < QueueDepth; other++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(mergeable[entry] && mergeable[other]
                         && queue_q[entry].row == queue_q[other].row));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {stage_valid_q, head_valid_q, fill_o, busy_o}
  ));
`endif

endmodule

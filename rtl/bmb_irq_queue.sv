// Interrupt queue. Each source has a sticky status bit, and an event whose bit was clear, or is
// being cleared in the same cycle, marks the source pending if it is enabled. Pending sources
// are offered to a 16-entry vector queue one per cycle, lowest source first, and irq_o is high
// while the queue holds a vector. A push and a pop in one cycle both happen, also on a full
// queue. A vector that finds no room, or that arrives while its source still has one waiting,
// is dropped and sets LOST.
module bmb_irq_queue
  import bmb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic     [IrqSources-1:0] event_i,
    input  logic     [IrqSources-1:0] enable_i,
    input  logic     [IrqSources-1:0] status_clear_i,
    output logic     [IrqSources-1:0] status_o,
    input  logic                      pop_i,
    output logic                      head_valid_o,
    output irq_vec_t                  head_o,
    output logic     [           4:0] count_o,
    input  logic                      lost_clear_i,
    output logic                      lost_o,
    output logic                      irq_o
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned IndexBits = $clog2(QueueDepth);
  localparam int unsigned CountBits = IndexBits + 1;
  localparam int unsigned SourceBits = $clog2(IrqSources);

  typedef logic [IrqSources-1:0] source_mask_t;

  source_mask_t status_q;
  source_mask_t pending_q;
  source_mask_t raise;
  source_mask_t pending_first;
  logic [SourceBits-1:0] pending_source;
  irq_vec_t pending_vector;

  irq_vec_t queue_q[QueueDepth];
  logic [IndexBits-1:0] head_q;
  logic [IndexBits-1:0] tail_q;
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] count_next;
  logic irq_q;
  logic full;
  logic pop;
  logic push_request;
  logic push;
  logic merged;
  logic lost_q;

  // Status and pending. The set wins over a clear in the same cycle, and the vector is still
  // queued, because dropping it would silence a storming source for good.
  assign raise = event_i & (~status_q | status_clear_i) & enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= '0;
      pending_q <= '0;
    end else begin
      status_q  <= (status_q & ~status_clear_i) | event_i;
      pending_q <= (pending_q & ~pending_first) | raise;
    end
  end

  // Lowest pending source
  assign pending_first = pending_q & (~pending_q + 1'b1);

  always_comb begin
    pending_source = '0;
    for (int unsigned index = 0; index < IrqSources; index++) begin
      if (pending_first[index]) begin
        pending_source = SourceBits'(index);
      end
    end
  end

  always_comb begin
    pending_vector = '{cls: ClassError, source: pending_source};
    for (int unsigned source = 0; source < IrqSources; source++) begin
      if (pending_first[source]) begin
        pending_vector.cls = irq_class(source);
      end
    end
  end

  // Vector queue
  assign full = count_q == CountBits'(QueueDepth);
  assign pop = pop_i && (count_q != '0);
  assign push_request = pending_q != '0;
  assign push = push_request && (!full || pop);
  assign count_next = count_q + CountBits'(push) - CountBits'(pop);

  // A second vector of a source that is still pending cannot be held
  assign merged = (raise & pending_q & ~pending_first) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      irq_q   <= 1'b0;
      lost_q  <= 1'b0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_next;
      irq_q   <= count_next != '0;

      if ((push_request && !push) || merged) begin
        lost_q <= 1'b1;
      end else if (lost_clear_i) begin
        lost_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= pending_vector;
    end
  end

  assign status_o     = status_q;
  assign head_valid_o = count_q != '0;
  assign head_o       = queue_q[head_q];
  assign count_o      = 5'(count_q);
  assign lost_o       = lost_q;
  assign irq_o        = irq_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= QueueDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pending_first));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_request && !push |-> full && !pop);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_q == (count_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |=> queue_q[$past(
      tail_q
  )] == $past(
      pending_vector
  ));

  // Shadow of the order, oldest vector at index 0. An offered vector enters when the queue
  // holds fewer than QueueDepth vectors or its head leaves in the same cycle.
  logic                 enter, full_drop, second;
  irq_vec_t             shadow_q [QueueDepth + 1];
  logic [CountBits-1:0] shadow_count_q;
  logic                 lost_shadow_q;

  assign enter     = push_request && (32'(shadow_count_q) < QueueDepth || pop);
  assign full_drop = push_request && !enter;
  assign second    = (event_i & (~status_q | status_clear_i) & enable_i & pending_q
                      & ~pending_first) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      lost_shadow_q  <= 1'b0;
    end else begin
      shadow_count_q <= shadow_count_q + CountBits'(enter) - CountBits'(pop);
      if (full_drop || second) begin
        lost_shadow_q <= 1'b1;
      end else if (lost_clear_i) begin
        lost_shadow_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (pop) begin
        shadow_q[slot] <= shadow_q[slot + 1];
      end
    end
    if (enter) begin
      shadow_q[shadow_count_q - CountBits'(pop)] <= pending_vector;
    end
  end

  // Order kept, none lost or duplicated while there is room, LOST on a full queue
  // (dv/formal/irq_queue)
  a_shadow_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   32'(shadow_count_q) <= QueueDepth);
  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == shadow_count_q);
  a_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            head_valid_o == (shadow_count_q != '0));
  a_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
                            head_valid_o |-> head_o == shadow_q[0]);
  a_irq: assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == head_valid_o);
  a_full_lost: assert property (@(posedge clk_i) disable iff (!rst_ni) full_drop |=> lost_o);
  a_lost: assert property (@(posedge clk_i) disable iff (!rst_ni) lost_o == lost_shadow_q);
`endif

endmodule

// Proof harness of the interrupt queue (bmb_irq_queue)
module bmb_irq_queue_formal
  import bmb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [IrqSources-1:0] event_i,
    input logic [IrqSources-1:0] enable_i,
    input logic [IrqSources-1:0] status_clear_i,
    input logic                  pop_i,
    input logic                  lost_clear_i
);

  localparam int unsigned Capacity = 16;

  logic [IrqSources-1:0] status;
  logic                  head_valid;
  irq_vec_t              head;
  logic [           4:0] count;
  logic                  lost;
  logic                  irq;

  bmb_irq_queue u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (event_i),
      .enable_i      (enable_i),
      .status_clear_i(status_clear_i),
      .status_o      (status),
      .pop_i         (pop_i),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .count_o       (count),
      .lost_clear_i  (lost_clear_i),
      .lost_o        (lost),
      .irq_o         (irq)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Offered vector and second vectors of a pending source
  logic                  offered;
  irq_vec_t              vector;
  logic [IrqSources-1:0] pending;
  logic [IrqSources-1:0] raise;
  logic [IrqSources-1:0] first_pending;
  logic                  second;

  assign offered       = u_dut.push_request;
  assign vector        = u_dut.pending_vector;
  assign pending       = u_dut.pending_q;
  assign raise         = event_i & (~status | status_clear_i) & enable_i;
  assign first_pending = pending & -pending;
  assign second        = (raise & pending & ~first_pending) != '0;

  // Shadow of the order, oldest vector at index 0. An offered vector enters when the queue
  // holds fewer than Capacity vectors or its head leaves in the same cycle.
  logic       pop, enter, full_drop;
  irq_vec_t   shadow_q [Capacity + 1];
  logic [4:0] shadow_count_q;
  logic       lost_q;

  assign pop       = pop_i && head_valid;
  assign enter     = offered && (shadow_count_q < Capacity || pop);
  assign full_drop = offered && !enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      lost_q <= 1'b0;
    end else begin
      shadow_count_q <= shadow_count_q + 5'(enter) - 5'(pop);
      if (full_drop || second) begin
        lost_q <= 1'b1;
      end else if (lost_clear_i) begin
        lost_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Capacity; slot++) begin
      if (pop) begin
        shadow_q[slot] <= shadow_q[slot + 1];
      end
    end
    if (enter) begin
      shadow_q[shadow_count_q - 5'(pop)] <= vector;
    end
  end

  // Properties
  logic full_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_drop_q <= 1'b0;
    end else begin
      full_drop_q <= full_drop;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (shadow_count_q <= Capacity);
      assert (count == shadow_count_q);
      assert (head_valid == (shadow_count_q != '0));
      assert (!head_valid || head == shadow_q[0]);
      assert (irq == head_valid);
      assert (!full_drop_q || lost);
      assert (lost == lost_q);
    end
  end

  // Invariants for the induction step
  logic [3:0] slot_index [Capacity];

  always_comb begin
    for (int slot = 0; slot < Capacity; slot++) begin
      slot_index[slot] = u_dut.head_q + 4'(slot);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.tail_q == u_dut.head_q + 4'(u_dut.count_q));
      for (int slot = 0; slot < Capacity; slot++) begin
        assert (slot >= shadow_count_q || u_dut.queue_q[slot_index[slot]] == shadow_q[slot]);
      end
    end
  end

endmodule

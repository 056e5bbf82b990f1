// Word lemmas that the bank proof assumes: the bank's own saturating add against the model,
// and two adds of the model in turn against one add of the sum
module bmb_bank_lemma_formal
  import bmb_pkg::*;
  import bmb_bank_model_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bank inputs, all free
    input logic [1:0]                           push_valid_i,
    input logic [1:0][RowBits-1:0]              push_row_i,
    input logic [1:0][CountersPerWord-1:0][1:0] push_inc_i,
    input logic                                 scan_slot_i,
    input logic                                 maint_slot_i,
    input logic                                 maint_guard_i,
    input logic                                 read_block_i,
    input logic [1:0]                           drain_i,
    input logic                                 scan_req_i,
    input logic                                 scan_write_i,
    input logic [RowBits-1:0]                   scan_row_i,
    input logic                                 clear_req_i,
    input logic [RowBits-1:0]                   clear_row_i,
    input logic                                 maint_req_i,
    input logic                                 maint_write_i,
    input logic [RowBits-1:0]                   maint_row_i,
    input logic [DataBits-1:0]                  maint_data_i,

    // Operands of the model lemmas
    input word_t                 word_i,
    input pend_t                 first_i,
    input pend_t                 second_i,
    input logic [ClipBits-1:0]   clip_i,
    input over_t                 first_over_i,
    input over_t                 second_over_i,
    input over_t                 joint_over_i,
    input word_t                 middle_i,
    input pend_t                 joint_i,
    input logic [TotalBits-1:0]  total_i
);

  localparam int unsigned QueueDepth = 4;

  bmb_accum_bank #(
      .Cfg       (Cfg),
      .Bank      (5),
      .QueueDepth(QueueDepth)
  ) u_bank (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .push_valid_i             (push_valid_i),
      .push_row_i               (push_row_i),
      .push_inc_i               (push_inc_i),
      .queue_count_o            (),
      .scan_slot_i              (scan_slot_i),
      .maint_slot_i             (maint_slot_i),
      .maint_guard_i            (maint_guard_i),
      .read_block_i             (read_block_i),
      .drain_i                  (drain_i),
      .busy_o                   (),
      .scan_req_i               (scan_req_i),
      .scan_write_i             (scan_write_i),
      .scan_row_i               (scan_row_i),
      .scan_tag_i               (1'b0),
      .scan_grant_o             (),
      .scan_ret_valid_o         (),
      .scan_ret_tag_o           (),
      .scan_ret_data_o          (),
      .scan_ret_error_o         (),
      .clear_req_i              (clear_req_i),
      .clear_row_i              (clear_row_i),
      .clear_grant_o            (),
      .maint_req_i              (maint_req_i),
      .maint_write_i            (maint_write_i),
      .maint_raw_i              (1'b0),
      .maint_row_i              (maint_row_i),
      .maint_data_i             (maint_data_i),
      .maint_check_i            ('0),
      .maint_grant_o            (),
      .maint_ret_valid_o        (),
      .maint_ret_data_o         (),
      .maint_ret_check_o        (),
      .maint_ret_syndrome_o     (),
      .maint_ret_corrected_o    (),
      .maint_ret_uncorrectable_o(),
      .maint_ret_address_o      (),
      .inject_enable_i          (1'b0),
      .inject_row_i             ('0),
      .inject_slice_i           ('0),
      .inject_flip_i            ('0),
      .inject_fold_flip_i       ('0),
      .inject_hit_o             (),
      .ecc_valid_o              (),
      .ecc_o                    (),
      .ecc_rmw_o                ()
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  pend_t added_delta;

  always_comb begin
    for (int c = 0; c < CountersPerWord; c++) begin
      added_delta[c] = PendBits'(u_bank.add_delta_in[c]);
    end
  end

  always_comb begin
    if (!init_q) begin
`ifdef TASK_ADD
      assert (u_bank.added == model_add(u_bank.add_word, added_delta));
`elsif TASK_NARROW
      if (pend_lane(first_i)) begin
        assert (lemma_narrow(word_i, first_i));
      end
`elsif TASK_TOTAL
      if (pend_lane(first_i)) begin
        assume (lemma_narrow(word_i, first_i));
        assert (lemma_total(word_i, first_i, total_i));
      end
`elsif TASK_STEP
      // The parts, from the model task
      if (pend_small(first_i) && pend_small(second_i)) begin
        assume (lemma_counters(word_i, first_i, second_i));
        assume (lemma_clip(word_i[ClipLsb+:ClipBits], overflow(word_i, first_i),
                           overflow(model_add(word_i, first_i), second_i),
                           overflow(word_i, pend_sum(first_i, second_i))));
        assert (lemma_step(word_i, first_i, second_i, middle_i, joint_i));
      end
      assert (lemma_zero(word_i, first_i));
`else
      if (pend_small(first_i) && pend_small(second_i)) begin
        assert (lemma_counters(word_i, first_i, second_i));
      end
      assert (lemma_clip(clip_i, first_over_i, second_over_i, joint_over_i));
`endif
    end
  end

endmodule

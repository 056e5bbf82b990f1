// Formal harness of one histogram bank at a small size, with one tracked row

// The invariants come in groups, checked in turn by the tasks of bank.sby and
// bank_word.sby. A task asserts its own group and assumes groups proved before it, which is
// sound because those are proved for every reachable state of the same harness.
`ifdef TASK_CONTROL
`define CONTROL_CHECK(expr) assert (expr)
`define ECC_CHECK(expr)
`define BASE_CHECK(expr)
`define STEP_CHECK(expr)
`define WORD_CHECK(expr)
`define TOTAL_CHECK(expr)
`define SCAN_CHECK(expr)
`elsif TASK_ECC
`define CONTROL_CHECK(expr) assume (expr)
`define ECC_CHECK(expr) assert (expr)
`define BASE_CHECK(expr)
`define STEP_CHECK(expr)
`define WORD_CHECK(expr)
`define TOTAL_CHECK(expr)
`define SCAN_CHECK(expr)
`elsif TASK_BASE
`define LEMMA_ADD
`define CONTROL_CHECK(expr) assume (expr)
`define ECC_CHECK(expr) assume (expr)
`define BASE_CHECK(expr) assert (expr)
`define STEP_CHECK(expr)
`define WORD_CHECK(expr)
`define TOTAL_CHECK(expr)
`define SCAN_CHECK(expr)
`elsif TASK_STEP
`define LEMMA_STEP
`define CONTROL_CHECK(expr)
`define ECC_CHECK(expr)
`define BASE_CHECK(expr) assume (expr)
`define STEP_CHECK(expr) assert (expr)
`define WORD_CHECK(expr)
`define TOTAL_CHECK(expr)
`define SCAN_CHECK(expr)
`elsif TASK_WORD
`define LEMMA_WORD
`define CONTROL_CHECK(expr)
`define ECC_CHECK(expr)
`define BASE_CHECK(expr) assume (expr)
`define STEP_CHECK(expr) assume (expr)
`define WORD_CHECK(expr) assert (expr)
`define TOTAL_CHECK(expr)
`define SCAN_CHECK(expr)
`elsif TASK_TOTAL
`define LEMMA_TOTAL
`define CONTROL_CHECK(expr)
`define ECC_CHECK(expr)
`define BASE_CHECK(expr)
`define STEP_CHECK(expr)
`define WORD_CHECK(expr)
`define TOTAL_CHECK(expr) assert (expr)
`define SCAN_CHECK(expr)
`else
`define LEMMA_SCAN
`define CONTROL_CHECK(expr) assume (expr)
`define ECC_CHECK(expr) assume (expr)
`define BASE_CHECK(expr) assume (expr)
`define STEP_CHECK(expr) assume (expr)
`define WORD_CHECK(expr) assume (expr)
`define TOTAL_CHECK(expr) assume (expr)
`define SCAN_CHECK(expr) assert (expr)
`endif

module bmb_bank_formal
  import bmb_pkg::*;
  import bmb_bank_model_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lanes after the lane merge
    input logic [1:0]                           push_valid_i,
    input logic [1:0][RowBits-1:0]              push_row_i,
    input logic [1:0][CountersPerWord-1:0][1:0] push_inc_i,

    // Sequencer: drain, and the halves it closes to increments and opens again
    input logic [1:0] drain_i,
    input logic [1:0] close_i,
    input logic [1:0] open_i,

    // Scan, clear and maintenance requests
    input logic                scan_active_i,
    input logic                scan_req_i,
    input logic                scan_write_i,
    input logic [RowBits-1:0]  scan_row_i,
    input logic                scan_tag_i,
    input logic                clear_req_i,
    input logic [RowBits-1:0]  clear_row_i,
    input logic                maint_req_i,
    input logic                maint_write_i,
    input logic [RowBits-1:0]  maint_row_i,
    input logic [DataBits-1:0] maint_data_i,

    // Row followed by the shadow
    input logic [RowBits-1:0] track_row_i
);

  localparam int unsigned Bank = 5;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned Slices = hist_slices(Cfg);
  localparam int unsigned SliceData = hist_slice_data_bits(Cfg);
  localparam int unsigned SliceCheck = hist_slice_check_bits(Cfg);
  localparam int unsigned FoldBits = fold_bits(Cfg);
  localparam int unsigned PhysBits = Slices * MacroWidth;
  localparam int unsigned CountBits = clog2(QueueDepth + 1);
  localparam int unsigned PtrBits = clog2(QueueDepth);
  localparam logic [3:0] BlockPhase = 4'd13;
  localparam logic [3:0] LaunchPhase = 4'd13;
  localparam logic [3:0] MaintPhase = 4'd8;
  localparam logic [3:0] MaintBlockPhase = 4'd5;
  localparam logic [3:0] MaintGuardPhase = 4'd4;
  localparam logic [1:0] KindRmw = 2'd0;
  localparam logic [1:0] KindScan = 2'd1;

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Port schedule of bmb_accum
  logic [3:0] phase_q;
  logic       scan_slot;
  logic       maint_slot;
  logic       maint_guard;
  logic       read_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 4'd1;
    end
  end

  assign scan_slot = phase_q == '0;
  assign maint_slot = phase_q == MaintPhase;
  assign maint_guard = (phase_q >= MaintGuardPhase) && (phase_q < MaintPhase);
  assign read_block = (scan_active_i && (phase_q == BlockPhase))
      || (maint_req_i && (phase_q == MaintBlockPhase));

  // Device
  logic [CountBits-1:0] queue_count;
  logic [1:0]           busy;
  logic                 scan_grant;
  logic                 scan_ret_valid;
  logic                 scan_ret_tag;
  logic [DataBits-1:0]  scan_ret_data;
  logic                 scan_ret_error;
  logic                 clear_grant;
  logic                 maint_grant;

  bmb_accum_bank #(
      .Cfg       (Cfg),
      .Bank      (Bank),
      .QueueDepth(QueueDepth)
  ) u_bank (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .push_valid_i             (push_valid_i),
      .push_row_i               (push_row_i),
      .push_inc_i               (push_inc_i),
      .queue_count_o            (queue_count),
      .scan_slot_i              (scan_slot),
      .maint_slot_i             (maint_slot),
      .maint_guard_i            (maint_guard),
      .read_block_i             (read_block),
      .drain_i                  (drain_i),
      .busy_o                   (busy),
      .scan_req_i               (scan_req_i),
      .scan_write_i             (scan_write_i),
      .scan_row_i               (scan_row_i),
      .scan_tag_i               (scan_tag_i),
      .scan_grant_o             (scan_grant),
      .scan_ret_valid_o         (scan_ret_valid),
      .scan_ret_tag_o           (scan_ret_tag),
      .scan_ret_data_o          (scan_ret_data),
      .scan_ret_error_o         (scan_ret_error),
      .clear_req_i              (clear_req_i),
      .clear_row_i              (clear_row_i),
      .clear_grant_o            (clear_grant),
      .maint_req_i              (maint_req_i),
      .maint_write_i            (maint_write_i),
      .maint_raw_i              (1'b0),
      .maint_row_i              (maint_row_i),
      .maint_data_i             (maint_data_i),
      .maint_check_i            ('0),
      .maint_grant_o            (maint_grant),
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

  // Halves closed to increments, and quiet once the bank reported them idle
  logic [1:0] closed_q;
  logic [1:0] quiet_q;
  logic [1:0] quiet;
  logic [1:0] reopen;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      quiet[half] = closed_q[half] && (quiet_q[half] || !busy[half]);
      reopen[half] = closed_q[half] && open_i[half]
          && !(scan_req_i && (scan_row_i[RowBits-1] == 1'(half)))
          && !(clear_req_i && (clear_row_i[RowBits-1] == 1'(half)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      quiet_q  <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        closed_q[half] <= closed_q[half] ? !reopen[half] : close_i[half];
        quiet_q[half]  <= quiet[half] && !reopen[half];
      end
    end
  end

  // Requests hold until granted
  logic                scan_active_q;
  logic                scan_held_q;
  logic                scan_write_q;
  logic [RowBits-1:0]  scan_row_q;
  logic                scan_tag_q;
  logic                maint_held_q;
  logic                maint_write_q;
  logic [RowBits-1:0]  maint_row_q;
  logic [DataBits-1:0] maint_data_q;
  logic [CountBits:0]  push_count;

  assign push_count = (CountBits + 1)'(push_valid_i[0]) + (CountBits + 1)'(push_valid_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_held_q  <= 1'b0;
      maint_held_q <= 1'b0;
    end else begin
      scan_active_q <= scan_active_i;
      scan_held_q  <= scan_req_i && !scan_grant;
      maint_held_q <= maint_req_i && !maint_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    scan_write_q  <= scan_write_i;
    scan_row_q    <= scan_row_i;
    scan_tag_q    <= scan_tag_i;
    maint_write_q <= maint_write_i;
    maint_row_q   <= maint_row_i;
    maint_data_q  <= maint_data_i;
  end

  // Interface contract of bmb_accum
  always_comb begin
    if (!init_q) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int c = 0; c < CountersPerWord; c++) begin
          assume (push_inc_i[lane][c] <= 2'd2);
        end
        if (push_valid_i[lane]) begin
          assume (!closed_q[push_row_i[lane][RowBits-1]]);
        end
      end
      if (&push_valid_i) begin
        assume (push_row_i[0] != push_row_i[1]);
      end
      assume (push_count <= (CountBits + 1)'(QueueDepth) - (CountBits + 1)'(queue_count));

      // A scan only starts where the read block will cover its first slot
      if (scan_active_i && !scan_active_q) begin
        assume ((phase_q != '0) && (phase_q <= LaunchPhase));
      end
      if (scan_req_i) begin
        assume (scan_active_i);
        assume (quiet[scan_row_i[RowBits-1]]);
      end
      if (scan_held_q) begin
        assume (scan_req_i && (scan_write_i == scan_write_q) && (scan_row_i == scan_row_q)
                && (scan_tag_i == scan_tag_q));
      end
      if (clear_req_i) begin
        assume (quiet[clear_row_i[RowBits-1]]);
      end
      if (maint_held_q) begin
        assume (maint_req_i && (maint_write_i == maint_write_q) && (maint_row_i == maint_row_q)
                && (maint_data_i == maint_data_q));
      end
    end
  end

  // Tracked row, chosen freely in the first cycle and then held. A register that only
  // holds itself would be removed by opt_dff and leave a value that may change every step.
  logic [RowBits-1:0] track_row;
  logic [RowBits-1:0] track_row_q;

  assign track_row = track_row_i;

  always_ff @(posedge clk_i) begin
    track_row_q <= track_row_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (track_row_i == track_row_q);
    end
  end

  // Shadow of the tracked row. It is known from the start and from every zeroing write, and
  // the count of pushed increments from every zeroing write. A maintenance write makes both
  // unknown until the next zeroing write.
  logic [DataBits-1:0]  shadow_q;
  logic                 known_q;
  logic                 counted_q;
  logic [TotalBits-1:0] pushed_q;
  logic [1:0]           push_track;
  pend_t                push_inc;
  logic                 zero_track;
  logic                 maint_track;

  always_comb begin
    push_inc = '0;
    for (int lane = 0; lane < 2; lane++) begin
      push_track[lane] = !init_q && push_valid_i[lane] && (push_row_i[lane] == track_row);
      if (push_track[lane]) begin
        for (int c = 0; c < CountersPerWord; c++) begin
          push_inc[c] = push_inc[c] + PendBits'(push_inc_i[lane][c]);
        end
      end
    end
  end

  assign zero_track = (clear_grant && (clear_row_i == track_row))
      || (scan_grant && scan_write_i && (scan_row_i == track_row));
  assign maint_track = maint_grant && maint_write_i && (maint_row_i == track_row);

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      known_q   <= 1'b1;
      counted_q <= 1'b0;
    end else if (zero_track) begin
      shadow_q  <= '0;
      known_q   <= 1'b1;
      counted_q <= 1'b1;
      pushed_q  <= '0;
    end else if (maint_track) begin
      known_q   <= 1'b0;
      counted_q <= 1'b0;
    end else if (|push_track) begin
      shadow_q <= model_add(shadow_q, push_inc);
      pushed_q <= pushed_add(pushed_q, push_inc);
    end
  end

  // Stored word of the tracked row and the code it should have
  logic [PhysBits-1:0]                 mem_track;
  logic [DataBits-1:0]                 mem_data;
  logic [  Slices-1:0][SliceCheck-1:0] mem_check;
  logic [  Slices-1:0][SliceCheck-1:0] mem_code;

  assign mem_track = u_bank.u_sram.g_flop.mem_q[track_row];

  for (genvar slice = 0; slice < Slices; slice++) begin : g_code
    assign mem_data[slice*SliceData+:SliceData] = mem_track[slice*MacroWidth+:SliceData];
    assign mem_check[slice] = mem_track[slice*MacroWidth+SliceData+:SliceCheck];

    bmb_secded_enc #(
        .DataBits(SliceData),
        .FoldBits(FoldBits)
    ) u_enc (
        .data_i (mem_data[slice*SliceData+:SliceData]),
        .fold_i ({BankBits'(Bank), track_row}),
        .check_o(mem_code[slice])
    );
  end

  // Increments of the tracked row on their way: push stage, queue and pipeline
  logic  read1_rmw;
  logic  syn_rmw;
  logic  read1_track;
  logic  syn_track;
  logic  fix_track;
  logic  hold_track;
  pend_t pending;

  assign read1_rmw = u_bank.read1_valid_q && (u_bank.read1_kind_q == KindRmw);
  assign syn_rmw = u_bank.syn_valid_q && (u_bank.syn_kind_q == KindRmw);
  assign read1_track = read1_rmw && (u_bank.read1_row_q == track_row);
  assign syn_track = syn_rmw && (u_bank.syn_row_q == track_row);
  assign fix_track = u_bank.fix_rmw && (u_bank.fix_row_q == track_row);
  assign hold_track = u_bank.hold_valid_q && (u_bank.hold_row_q == track_row);

  always_comb begin
    pending = '0;
    for (int c = 0; c < CountersPerWord; c++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_bank.u_queue.stage_valid_q[lane]
            && (u_bank.u_queue.stage_q[lane].row == track_row)) begin
          pending[c] = pending[c] + PendBits'(u_bank.u_queue.stage_q[lane].inc[c]);
        end
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (u_bank.u_queue.entry_valid_q[entry]
            && (u_bank.u_queue.queue_q[entry].row == track_row)) begin
          pending[c] = pending[c] + PendBits'(u_bank.u_queue.queue_q[entry].inc[c]);
        end
      end
      if (read1_track) begin
        pending[c] = pending[c] + PendBits'(u_bank.read1_delta_q[c]);
      end
      if (syn_track) begin
        pending[c] = pending[c] + PendBits'(u_bank.syn_delta_q[c]);
      end
      if (fix_track) begin
        pending[c] = pending[c] + PendBits'(u_bank.fix_delta_q[c]);
      end
    end
  end

  // Scan reads of the tracked row, three cycles from grant to return
  logic [2:0]                expect_valid_q;
  logic [2:0]                expect_known_q;
  logic [2:0]                expect_counted_q;
  logic [2:0][DataBits-1:0]  expect_word_q;
  logic [2:0][DataBits-1:0]  expect_stored_q;
  logic [2:0][TotalBits-1:0] expect_pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[1:0],
                         scan_grant && !scan_write_i && (scan_row_i == track_row)};
    end
  end

  always_ff @(posedge clk_i) begin
    expect_known_q   <= {expect_known_q[1:0], known_q};
    expect_counted_q <= {expect_counted_q[1:0], counted_q};
    expect_word_q    <= {expect_word_q[1:0], shadow_q};
    expect_stored_q  <= {expect_stored_q[1:0], mem_data};
    expect_pushed_q  <= {expect_pushed_q[1:0], pushed_q};
  end

  // Code of the word a tracked scan read took
  logic [Slices-1:0][SliceCheck-1:0] expect_code;

  for (genvar slice = 0; slice < Slices; slice++) begin : g_expect_code
    bmb_secded_enc #(
        .DataBits(SliceData),
        .FoldBits(FoldBits)
    ) u_enc (
        .data_i (expect_stored_q[0][slice*SliceData+:SliceData]),
        .fold_i ({BankBits'(Bank), track_row}),
        .check_o(expect_code[slice])
    );
  end

  // Waits for the port, and the read block three cycles before each slot
  logic [4:0] scan_wait_q;
  logic [4:0] maint_wait_q;
  logic [2:0] block_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_wait_q <= '0;
      maint_wait_q <= '0;
      block_history_q <= '0;
    end else begin
      block_history_q <= {block_history_q[1:0], read_block};
      scan_wait_q <= (scan_req_i && !scan_grant) ? scan_wait_q + 5'(!(&scan_wait_q)) : '0;
      maint_wait_q <= (maint_req_i && !maint_grant) ? maint_wait_q + 5'(!(&maint_wait_q)) : '0;
    end
  end

  // Word lemmas, proved on their own in bank_lemma. The stored word and the increments on
  // their way are split at the add of this cycle, so that each step of the shadow is one
  // instance of the lemmas.
  word_t stored;
  pend_t applied;
  pend_t remaining;
  pend_t arriving;
  pend_t joint;
  pend_t added_delta;
  pend_t pending_q;
  logic  track_apply;

  assign stored = hold_track ? u_bank.hold_word_q : mem_data;
  assign track_apply = fix_track || (hold_track && u_bank.absorb);

  always_comb begin
    for (int c = 0; c < CountersPerWord; c++) begin
      added_delta[c] = PendBits'(u_bank.add_delta_in[c]);
    end
    applied = track_apply ? added_delta : '0;
    remaining = pend_diff(pending_q, applied);
    arriving = pend_sum(remaining, push_inc);
    joint = pend_sum(pending_q, push_inc);
  end

  // The increments on their way, kept as a sum of their own. It is tied to the stages by an
  // invariant, so the shadow's step sees a plain add and not the queue's bookkeeping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= arriving;
    end
  end

  // The tracked row's word as the harness follows it. It takes the bank's own add, so that
  // tying it to the memory and the hold stage needs no arithmetic.
  word_t base_q;
  word_t base_next;

  always_comb begin
    if (zero_track) begin
      base_next = '0;
    end else if (maint_track) begin
      base_next = maint_data_i;
    end else if (track_apply) begin
      base_next = u_bank.added;
    end else begin
      base_next = base_q;
    end
  end

  // The word the shadow should equal in the next cycle, taken from this cycle's terms, so
  // that the step of the shadow compares registers and leaves the add of the next cycle to
  // an invariant of its own
  word_t target_q;

  always_ff @(posedge clk_i) begin
    base_q   <= base_next;
    target_q <= model_add(base_next, arriving);
  end

  // Each step of the shadow meets one step of the word in the add of the sum of both. The
  // add lemma is also stated on the harness's word, which equals the bank's operand there.
  // The model lemmas hold for any operands, so they are assumed in the reset cycle too. Each
  // task takes only the lemmas its step needs.
  always_comb begin
`ifdef LEMMA_ADD
    assume (lemma_zero(base_q, applied));
    if (!init_q) begin
      assume (u_bank.added == model_add(u_bank.add_word, added_delta));
      assume ((u_bank.add_word != base_q) || (added_delta != applied)
              || (u_bank.added == model_add(base_q, applied)));
    end
`endif
`ifdef LEMMA_STEP
    if (pend_small(pending_q) && pend_small(push_inc)) begin
      assume (lemma_step(base_q, pending_q, push_inc, target_q, joint));
    end
    if (pend_small(applied) && pend_small(arriving)) begin
      assume (lemma_step(base_q, applied, arriving, base_next, joint));
    end
`endif
`ifdef LEMMA_WORD
    // Equal operands give equal adds
    assume ((shadow_q != target_q)
            || (model_add(shadow_q, push_inc) == model_add(target_q, push_inc)));
    assume (lemma_zero(shadow_q, push_inc));
    assume (lemma_zero(base_next, arriving));
`endif
`ifdef LEMMA_SCAN
    assume (lemma_zero(base_q, pending_q));
`endif
`ifdef LEMMA_TOTAL
    if (pend_lane(push_inc)) begin
      assume (lemma_total(shadow_q, push_inc, pushed_q));
    end
`endif
  end

  // Properties
  always_comb begin
    if (!init_q) begin
      // Nothing lost or counted twice: the stored or held word plus the increments on their
      // way make up the shadow, and the shadow's counters and clip count add up to the
      // increments pushed
      `BASE_CHECK(base_q == stored);
      `BASE_CHECK(target_q == model_add(base_q, pending_q));
      `BASE_CHECK(zero_track || maint_track || (base_next == model_add(base_q, applied)));
      `BASE_CHECK(!zero_track || (arriving == '0));
      `BASE_CHECK(pend_small(pending_q) && pend_small(push_inc) && pend_small(applied)
                  && pend_small(arriving));
      `STEP_CHECK(zero_track || maint_track
                  || (model_add(target_q, push_inc) == model_add(base_next, arriving)));
      if (known_q) begin
        `WORD_CHECK(shadow_q == target_q);
      end
      if (counted_q && !clip_full(shadow_q)) begin
        `TOTAL_CHECK(word_total(shadow_q) == pushed_q);
      end

      // A scan read of the row returns the stored word without error, and that word holds
      // every earlier increment
      if (expect_valid_q[2]) begin
        `CONTROL_CHECK(scan_ret_valid);
        `ECC_CHECK(!scan_ret_error && (scan_ret_data == expect_stored_q[2]));
        if (expect_known_q[2]) begin
          `SCAN_CHECK(scan_ret_data == expect_word_q[2]);
        end
        if (expect_counted_q[2] && !clip_full(scan_ret_data)) begin
          `SCAN_CHECK(word_total(scan_ret_data) == expect_pushed_q[2]);
        end
      end

      // The scan wins its slot and waits less than 16 cycles
      if (scan_slot && scan_req_i) begin
        `CONTROL_CHECK(scan_grant);
      end
      if (scan_req_i && !scan_grant) begin
        `CONTROL_CHECK(scan_wait_q < 5'd15);
      end

      // Maintenance waiting through the guard wins its slot, and waits less than 19 cycles
      if (maint_slot && maint_req_i && (maint_wait_q >= 5'd4)) begin
        `CONTROL_CHECK(maint_grant);
      end
      if (maint_req_i && !maint_grant) begin
        `CONTROL_CHECK(maint_wait_q < 5'd19);
      end
    end
  end

  // The memory starts with any contents, the tracked row under a valid code, and the shadow
  // starts from them
  always_comb begin
    if (init_q) begin
      assume (mem_check == mem_code);
      assume (shadow_q == mem_data);
      assume (base_q == mem_data);
      assume (!scan_req_i && !clear_req_i && !maint_req_i && !scan_active_i);
    end
  end

  // Queue and pipeline
  always_comb begin
    if (!init_q) begin
      `CONTROL_CHECK(32'(u_bank.u_queue.count_q) + 32'($countones(u_bank.u_queue.stage_valid_q))
                     <= QueueDepth);
      `CONTROL_CHECK(u_bank.u_queue.count_q
                     == CountBits'($countones(u_bank.u_queue.entry_valid_q)));
      `CONTROL_CHECK(u_bank.u_queue.write_ptr_q
                     == u_bank.u_queue.read_ptr_q + PtrBits'(u_bank.u_queue.count_q));
      for (int entry = 0; entry < QueueDepth; entry++) begin
        `CONTROL_CHECK(u_bank.u_queue.entry_valid_q[entry]
                       == (CountBits'(PtrBits'(PtrBits'(entry) - u_bank.u_queue.read_ptr_q))
                           < u_bank.u_queue.count_q));
        for (int other = entry + 1; other < QueueDepth; other++) begin
          `CONTROL_CHECK(!(u_bank.u_queue.mergeable[entry] && u_bank.u_queue.mergeable[other]
                           && (u_bank.u_queue.queue_q[entry].row
                               == u_bank.u_queue.queue_q[other].row)));
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        for (int c = 0; c < CountersPerWord; c++) begin
          `CONTROL_CHECK(!u_bank.u_queue.stage_valid_q[lane]
                         || (u_bank.u_queue.stage_q[lane].inc[c] <= 3'd2));
        end
      end
      `CONTROL_CHECK(!(&u_bank.u_queue.stage_valid_q)
                     || (u_bank.u_queue.stage_q[0].row != u_bank.u_queue.stage_q[1].row));

      // Head register and its registered compares
      `CONTROL_CHECK(u_bank.u_queue.head_valid_q == (u_bank.u_queue.count_q != '0));
      if (u_bank.u_queue.head_valid_q) begin
        `CONTROL_CHECK(u_bank.u_queue.head_q
                       == u_bank.u_queue.queue_q[u_bank.u_queue.read_ptr_q]);
        `CONTROL_CHECK(u_bank.head_match[0] == (u_bank.head.row == u_bank.syn_row_q));
        `CONTROL_CHECK(u_bank.head_match[1] == (u_bank.head.row == u_bank.fix_row_q));
        `CONTROL_CHECK(u_bank.head_match[2] == (u_bank.head.row == u_bank.hold_row_q));
      end

      // Increments in the stages fit the delta field, and a word is in one stage at most
      for (int c = 0; c < CountersPerWord; c++) begin
        `CONTROL_CHECK(!read1_rmw || (u_bank.read1_delta_q[c] <= 5'd7));
        `CONTROL_CHECK(!syn_rmw || (u_bank.syn_delta_q[c] <= 5'd14));
        `CONTROL_CHECK(!u_bank.fix_rmw || (u_bank.fix_delta_q[c] <= 5'd21));
      end
      `CONTROL_CHECK(pend_small(pending));
      `CONTROL_CHECK(pending_q == pending);
      `CONTROL_CHECK(!(read1_rmw && syn_rmw && (u_bank.read1_row_q == u_bank.syn_row_q)));
      `CONTROL_CHECK(!(read1_rmw && u_bank.fix_rmw && (u_bank.read1_row_q == u_bank.fix_row_q)));
      `CONTROL_CHECK(!(syn_rmw && u_bank.fix_rmw && (u_bank.syn_row_q == u_bank.fix_row_q)));
      `CONTROL_CHECK(!(read1_rmw && u_bank.hold_valid_q
                       && (u_bank.read1_row_q == u_bank.hold_row_q)));
      `CONTROL_CHECK(!(syn_rmw && u_bank.hold_valid_q
                       && (u_bank.syn_row_q == u_bank.hold_row_q)));
      `CONTROL_CHECK(!(u_bank.fix_rmw && u_bank.hold_valid_q
                       && (u_bank.fix_row_q == u_bank.hold_row_q)));

      // A quiet half has nothing in the bank
      for (int half = 0; half < 2; half++) begin
        `CONTROL_CHECK(!quiet_q[half] || (closed_q[half] && !busy[half]));
      end

      // A tracked scan read is in its stage
      `CONTROL_CHECK(!expect_valid_q[0]
                     || (u_bank.read1_valid_q && (u_bank.read1_kind_q == KindScan)
                         && (u_bank.read1_row_q == track_row)));
      `CONTROL_CHECK(!expect_valid_q[1]
                     || (u_bank.syn_valid_q && (u_bank.syn_kind_q == KindScan)
                         && (u_bank.syn_row_q == track_row)));
      `CONTROL_CHECK(!expect_valid_q[2]
                     || (u_bank.fix_valid_q && (u_bank.fix_kind_q == KindScan)
                         && (u_bank.fix_row_q == track_row)));
      for (int stage = 0; stage < 3; stage++) begin
        `CONTROL_CHECK(!expect_valid_q[stage] || !expect_counted_q[stage]
                       || expect_known_q[stage]);
      end
      `CONTROL_CHECK(!counted_q || known_q);

      // Reads are blocked three cycles ahead of the scan slot once a scan runs, and no read
      // from the block reaches the later stages
      `CONTROL_CHECK(!(block_history_q[0] && read1_rmw));
      `CONTROL_CHECK(!(block_history_q[1] && syn_rmw));
      `CONTROL_CHECK(!(block_history_q[2] && u_bank.fix_rmw));
      if (scan_active_q) begin
        `CONTROL_CHECK((phase_q != 4'd14) || block_history_q[0]);
        `CONTROL_CHECK((phase_q != 4'd15) || block_history_q[1]);
        `CONTROL_CHECK((phase_q != 4'd0) || block_history_q[2]);
      end
      `CONTROL_CHECK(scan_wait_q <= 5'(phase_q - 4'd1));
      `CONTROL_CHECK(scan_held_q == (scan_wait_q != '0));

      // A maintenance request waiting since phase 4 keeps its row out of the stages and the
      // read of phase 5 out of its slot
      if (maint_req_i) begin
        for (int phase = 5; phase <= 8; phase++) begin
          if ((phase_q == 4'(phase)) && (32'(maint_wait_q) >= phase - 4)) begin
            `CONTROL_CHECK(!(read1_rmw && (u_bank.read1_row_q == maint_row_i)));
            if (phase >= 6) begin
              `CONTROL_CHECK(block_history_q[phase-6]);
              `CONTROL_CHECK(!(syn_rmw && (u_bank.syn_row_q == maint_row_i)));
            end
            if (phase >= 7) begin
              `CONTROL_CHECK(!(u_bank.fix_rmw && (u_bank.fix_row_q == maint_row_i)));
            end
          end
        end
      end
      `CONTROL_CHECK(32'(maint_wait_q) <= 32'(4'(phase_q - 4'd9)) + 4);
      `CONTROL_CHECK(maint_held_q == (maint_wait_q != '0));
    end
  end

  // Stored code and the words in flight
  always_comb begin
    if (!init_q) begin
      `ECC_CHECK(mem_check == mem_code);

      if (read1_track) begin
        `ECC_CHECK(u_bank.u_sram.g_flop.rdata_q == mem_track);
      end
      if (syn_track) begin
        for (int slice = 0; slice < Slices; slice++) begin
          `ECC_CHECK(u_bank.u_ecc.syn_data_q[slice] == mem_data[slice*SliceData+:SliceData]);
          `ECC_CHECK(u_bank.u_ecc.syn_syndrome_q[slice] == '0);
        end
      end
      if (fix_track) begin
        `ECC_CHECK(u_bank.u_ecc.fix_word_o == mem_data);
        `ECC_CHECK(u_bank.u_ecc.fix_uncorrectable_o == '0);
        `ECC_CHECK(u_bank.u_ecc.fix_address_o == '0);
        `ECC_CHECK(!u_bank.u_ecc.fix_untrusted_o);
      end

      if (expect_valid_q[0]) begin
        for (int slice = 0; slice < Slices; slice++) begin
          `ECC_CHECK(u_bank.u_sram.g_flop.rdata_q[slice*MacroWidth+:SliceData]
                     == expect_stored_q[0][slice*SliceData+:SliceData]);
          `ECC_CHECK(u_bank.u_sram.g_flop.rdata_q[slice*MacroWidth+SliceData+:SliceCheck]
                     == expect_code[slice]);
        end
      end
      if (expect_valid_q[1]) begin
        for (int slice = 0; slice < Slices; slice++) begin
          `ECC_CHECK(u_bank.u_ecc.syn_data_q[slice]
                     == expect_stored_q[1][slice*SliceData+:SliceData]);
          `ECC_CHECK(u_bank.u_ecc.syn_syndrome_q[slice] == '0);
        end
      end
    end
  end

  // Shadow of the words a tracked scan read took
  always_comb begin
    if (!init_q) begin
      for (int stage = 0; stage < 3; stage++) begin
        if (expect_valid_q[stage] && expect_known_q[stage]) begin
          `SCAN_CHECK(expect_word_q[stage] == expect_stored_q[stage]);
        end
        if (expect_valid_q[stage] && expect_counted_q[stage]
            && !clip_full(expect_word_q[stage])) begin
          `SCAN_CHECK(word_total(expect_word_q[stage]) == expect_pushed_q[stage]);
        end
      end
    end
  end

endmodule

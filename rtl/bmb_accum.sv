// Histogram accumulator of both halves in eight one-port SRAM banks. The lane stage merges
// two increments of one word and steers each request to the queue of its bank, where the
// bank's read-modify-write pipeline applies it. The scan and clear engines and the
// maintenance port borrow the bank ports at lower priority, except that the scan and
// maintenance each own one phase of a shared 16-cycle schedule. ECC events of all banks are
// logged, counted and turned into per-pixel error bits here.
module bmb_accum
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type inc_req_t = bmb_pkg::inc_req_t,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type maint_req_t = bmb_pkg::maint_req_t,
    parameter type maint_rsp_t = bmb_pkg::maint_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Increments from the ingress, whose tag is not needed here
    input  logic     [Lanes-1:0] inc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  inc_req_t [Lanes-1:0] inc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [Lanes-1:0] inc_ready_o,
    input  logic     [      1:0] drain_i,
    output logic     [      1:0] busy_o,

    // Scan
    input  scan_cmd_t  scan_cmd_i,
    output logic       scan_busy_o,
    output logic       scan_valid_o,
    output scan_word_t scan_o,
    input  logic       scan_ready_i,
    output logic       clip_valid_o,
    output clip_rpt_t  clip_o,

    // Clear
    input  clear_cmd_t clear_cmd_i,
    output logic       clear_busy_o,

    // Maintenance and injection
    input  logic       maint_valid_i,
    input  maint_req_t maint_req_i,
    output logic       maint_ready_o,
    output logic       maint_rsp_valid_o,
    output maint_rsp_t maint_rsp_o,
    input  inject_t    inject_i,
    output logic       inject_done_o,

    // ECC events and counters
    output logic        ecc_valid_o,
    output ecc_evt_t    ecc_o,
    output logic        ecc_corrected_o,
    output logic        ecc_uncorrectable_o,
    output accum_stat_t stat_o
);

  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned FoldBits = fold_bits(Cfg);
  localparam int unsigned DataBits = data_bits(Cfg);
  localparam int unsigned Slices = hist_slices(Cfg);
  localparam int unsigned SliceCheck = hist_slice_check_bits(Cfg);
  localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg);
  localparam int unsigned WordBits = word_bits(Cfg);
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned CountBits = clog2(QueueDepth + 1);
  localparam int unsigned IncBits = 2;
  localparam int unsigned EventCountBits = clog2(Banks + 1);

  // The scan owns phase 0 of each bank's port and maintenance owns MaintPhase. Reads are held
  // back ReadToWriteback cycles before either slot, so no eviction can claim it. The
  // maintenance row is also kept from being read during the MaintGuard cycles before its slot.
  localparam int unsigned SlotPeriod = 16;
  localparam int unsigned SlotBits = clog2(SlotPeriod);
  localparam int unsigned ReadToWriteback = 3;
  localparam int unsigned MaintPhase = 8;
  localparam int unsigned MaintGuard = 4;
  localparam logic [SlotBits-1:0] BlockPhase = SlotBits'(SlotPeriod - ReadToWriteback);
  localparam logic [SlotBits-1:0] MaintSlot = SlotBits'(MaintPhase);
  localparam logic [SlotBits-1:0] MaintBlockPhase = SlotBits'(MaintPhase - ReadToWriteback);
  localparam logic [SlotBits-1:0] MaintGuardPhase = SlotBits'(MaintPhase - MaintGuard);
  // Response of a maintenance read granted in its worst slot, counted from the taking edge
  localparam int unsigned MaintBound = 24;

  // Bank and row of each lane
  logic [Lanes-1:0][       BankBits-1:0]              lane_bank;
  logic [Lanes-1:0][        RowBits-1:0]              lane_row;
  logic                                               same_word;
  logic                                               same_bank;
  logic [Banks-1:0]                                   room_one;
  logic [Banks-1:0]                                   room_two;
  logic [Lanes-1:0]                                   take;
  logic [Lanes-1:0][CountersPerWord-1:0][IncBits-1:0] lane_inc;
  logic [Banks-1:0][      CountBits-1:0]              queue_count;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_bank[lane] = inc_i[lane].word[BankBits-1:0] ^ bank_hash(
        inc_i[lane].pixel, 3'(inc_i[lane].word[WordMaxBits-1:BankBits])
    );
    assign lane_row[lane] = {
      inc_i[lane].half, inc_i[lane].pixel[PixelIdxBits-1:0], inc_i[lane].word[WordBits-1:BankBits]
    };
  end

  assign same_word = (&inc_valid_i) && (inc_i[0].half == inc_i[1].half)
      && (inc_i[0].pixel == inc_i[1].pixel) && (inc_i[0].word == inc_i[1].word);
  assign same_bank = inc_valid_i[0] && (lane_bank[0] == lane_bank[1]);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      room_one[bank] = queue_count[bank] < CountBits'(QueueDepth);
      room_two[bank] = queue_count[bank] < CountBits'(QueueDepth - 1);
    end
  end

  // Lane 0 goes first into a bank with one free entry
  always_comb begin
    inc_ready_o[0] = room_one[lane_bank[0]];
    if (same_word) begin
      inc_ready_o[1] = inc_ready_o[0];
    end else if (same_bank) begin
      inc_ready_o[1] = room_two[lane_bank[1]];
    end else begin
      inc_ready_o[1] = room_one[lane_bank[1]];
    end
  end

  assign take = inc_valid_i & inc_ready_o;

  // Two lanes on one word become one request
  always_comb begin
    for (int c = 0; c < CountersPerWord; c++) begin
      lane_inc[0][c] = IncBits'(inc_i[0].counter == 2'(c))
          + IncBits'(same_word && (inc_i[1].counter == 2'(c)));
      lane_inc[1][c] = IncBits'(inc_i[1].counter == 2'(c));
    end
  end

  // Port schedule
  logic [SlotBits-1:0] slot_phase_q;
  logic                scan_active;
  logic                port_active;
  logic                scan_launch;
  logic                maint_guard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_phase_q <= '0;
    end else begin
      slot_phase_q <= slot_phase_q + 1'b1;
    end
  end

  // A scan may only start requesting where the read block already covers its next slot
  assign scan_launch = slot_phase_q < BlockPhase;
  assign maint_guard = (slot_phase_q >= MaintGuardPhase) && (slot_phase_q < MaintSlot);

  // Bank-side signals
  logic     [Banks-1:0][         1:0]                 bank_busy;
  logic     [Banks-1:0]                               scan_req;
  logic     [Banks-1:0]                               scan_write;
  logic     [Banks-1:0][ RowBits-1:0]                 scan_row;
  logic     [Banks-1:0]                               scan_tag;
  logic     [Banks-1:0]                               scan_grant;
  logic     [Banks-1:0]                               scan_ret_valid;
  logic     [Banks-1:0]                               scan_ret_tag;
  logic     [Banks-1:0][DataBits-1:0]                 scan_ret_data;
  logic     [Banks-1:0]                               scan_ret_error;
  logic     [Banks-1:0]                               clear_req;
  logic     [Banks-1:0][ RowBits-1:0]                 clear_row;
  logic     [Banks-1:0]                               clear_grant;
  logic     [Banks-1:0]                               maint_req;
  logic     [Banks-1:0]                               maint_grant;
  logic     [Banks-1:0]                               maint_ret_valid;
  logic     [Banks-1:0][DataBits-1:0]                 maint_ret_data;
  logic     [Banks-1:0][  Slices-1:0][SliceCheck-1:0] maint_ret_check;
  logic     [Banks-1:0][  Slices-1:0][SliceCheck-1:0] maint_ret_syndrome;
  logic     [Banks-1:0][  Slices-1:0]                 maint_ret_corrected;
  logic     [Banks-1:0][  Slices-1:0]                 maint_ret_uncorrectable;
  logic     [Banks-1:0][  Slices-1:0]                 maint_ret_address;
  logic     [Banks-1:0]                               inject_enable;
  logic     [Banks-1:0]                               inject_hit;
  logic     [Banks-1:0]                               bank_ecc_valid;
  ecc_evt_t [Banks-1:0]                               bank_ecc;
  logic     [Banks-1:0]                               bank_ecc_rmw;

  // Maintenance request in service
  typedef enum logic [1:0] {
    MaintIdle  = 2'd0,
    MaintIssue = 2'd1,
    MaintRead  = 2'd2
  } maint_state_e;

  maint_state_e                              maint_state_q;
  maint_req_t                                maint_q;
  logic         [Slices-1:0][SliceCheck-1:0] maint_check;
  logic                                      inject_used_q;
  logic                                      inject_row_ok;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      maint_check[slice] = maint_q.check[slice][SliceCheck-1:0];
    end
  end

  // The injection address must exist in this build
  assign inject_row_ok = 32'(inject_i.row) < (1 << RowBits);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [1:0]                                   push_valid;
    logic [1:0][        RowBits-1:0]              push_row;
    logic [1:0][CountersPerWord-1:0][IncBits-1:0] push_inc;
    logic                                         read_block;

    assign push_valid[0] = take[0] && (lane_bank[0] == BankBits'(bank));
    assign push_valid[1] = take[1] && !same_word && (lane_bank[1] == BankBits'(bank));
    assign push_row = lane_row;
    assign push_inc = lane_inc;
    assign maint_req[bank] = (maint_state_q == MaintIssue) && (maint_q.bank == BankBits'(bank));
    assign read_block = (port_active && (slot_phase_q == BlockPhase))
        || (maint_req[bank] && (slot_phase_q == MaintBlockPhase));
    assign inject_enable[bank] = inject_i.arm && !inject_used_q && !(|inject_hit) && inject_row_ok
        && (inject_i.bank == BankBits'(bank));

    bmb_accum_bank #(
        .Cfg       (Cfg),
        .Bank      (bank),
        .QueueDepth(QueueDepth)
    ) u_bank (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .push_valid_i             (push_valid),
        .push_row_i               (push_row),
        .push_inc_i               (push_inc),
        .queue_count_o            (queue_count[bank]),
        .scan_slot_i              (slot_phase_q == '0),
        .maint_slot_i             (slot_phase_q == MaintSlot),
        .maint_guard_i            (maint_guard),
        .read_block_i             (read_block),
        .drain_i                  (drain_i),
        .busy_o                   (bank_busy[bank]),
        .scan_req_i               (scan_req[bank]),
        .scan_write_i             (scan_write[bank]),
        .scan_row_i               (scan_row[bank]),
        .scan_tag_i               (scan_tag[bank]),
        .scan_grant_o             (scan_grant[bank]),
        .scan_ret_valid_o         (scan_ret_valid[bank]),
        .scan_ret_tag_o           (scan_ret_tag[bank]),
        .scan_ret_data_o          (scan_ret_data[bank]),
        .scan_ret_error_o         (scan_ret_error[bank]),
        .clear_req_i              (clear_req[bank]),
        .clear_row_i              (clear_row[bank]),
        .clear_grant_o            (clear_grant[bank]),
        .maint_req_i              (maint_req[bank]),
        .maint_write_i            (maint_q.write),
        .maint_raw_i              (maint_q.raw),
        .maint_row_i              (maint_q.row[RowBits-1:0]),
        .maint_data_i             (maint_q.data[DataBits-1:0]),
        .maint_check_i            (maint_check),
        .maint_grant_o            (maint_grant[bank]),
        .maint_ret_valid_o        (maint_ret_valid[bank]),
        .maint_ret_data_o         (maint_ret_data[bank]),
        .maint_ret_check_o        (maint_ret_check[bank]),
        .maint_ret_syndrome_o     (maint_ret_syndrome[bank]),
        .maint_ret_corrected_o    (maint_ret_corrected[bank]),
        .maint_ret_uncorrectable_o(maint_ret_uncorrectable[bank]),
        .maint_ret_address_o      (maint_ret_address[bank]),
        .inject_enable_i          (inject_enable[bank]),
        .inject_row_i             (inject_i.row[RowBits-1:0]),
        .inject_slice_i           (inject_i.slice),
        .inject_flip_i            (inject_i.flip),
        .inject_fold_flip_i       (inject_i.fold_flip[FoldBits-1:0]),
        .inject_hit_o             (inject_hit[bank]),
        .ecc_valid_o              (bank_ecc_valid[bank]),
        .ecc_o                    (bank_ecc[bank]),
        .ecc_rmw_o                (bank_ecc_rmw[bank])
    );
  end

  always_comb begin
    busy_o = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      busy_o = busy_o | bank_busy[bank];
    end
  end

  // Scan and clear engines
  logic [             1:0][Cfg.Pixels-1:0] error_q;
  logic                                    error_clear;
  logic                                    error_clear_half;
  logic [PixelIdxBits-1:0]                 error_clear_pixel;

  // Readout scan, empty engine and power-up clear. The scan ports of the banks are shared by
  // the readout scan and the empty engine.
  logic      [Banks-1:0]               readout_req;
  logic      [Banks-1:0]               readout_write;
  logic      [Banks-1:0][ RowBits-1:0] readout_row;
  logic      [Banks-1:0]               readout_tag;
  logic      [Banks-1:0]               readout_grant;
  logic      [Banks-1:0]               readout_ret_valid;
  logic                                readout_clip_valid;
  clip_rpt_t                           readout_clip;
  clear_cmd_t                          clear_zero_cmd;
  logic                                clear_zero_busy;
  logic                                empty_busy;

  bmb_accum_scan #(
      .Cfg        (Cfg),
      .scan_word_t(scan_word_t),
      .clip_rpt_t (clip_rpt_t),
      .SlotPeriod (SlotPeriod)
  ) u_scan (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_i              (scan_cmd_i),
      .busy_o             (scan_busy_o),
      .active_o           (scan_active),
      .launch_i           (scan_launch),
      .req_o              (readout_req),
      .write_o            (readout_write),
      .row_o              (readout_row),
      .tag_o              (readout_tag),
      .grant_i            (readout_grant),
      .ret_valid_i        (readout_ret_valid),
      .ret_tag_i          (scan_ret_tag),
      .ret_data_i         (scan_ret_data),
      .ret_error_i        (scan_ret_error),
      .error_bits_i       (error_q),
      .error_clear_o      (error_clear),
      .error_clear_half_o (error_clear_half),
      .error_clear_pixel_o(error_clear_pixel),
      .scan_valid_o       (scan_valid_o),
      .scan_o             (scan_o),
      .scan_ready_i       (scan_ready_i),
      .clip_valid_o       (readout_clip_valid),
      .clip_o             (readout_clip)
  );

  bmb_accum_empty #(
      .Cfg        (Cfg),
      .scan_word_t(scan_word_t),
      .clip_rpt_t (clip_rpt_t),
      .SlotPeriod (SlotPeriod)
  ) u_empty (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_i            (clear_cmd_i),
      .busy_o           (empty_busy),
      .launch_i         (scan_launch),
      .scan_active_i    (scan_active),
      .scan_req_i       (readout_req),
      .scan_write_i     (readout_write),
      .scan_row_i       (readout_row),
      .scan_tag_i       (readout_tag),
      .scan_grant_o     (readout_grant),
      .scan_ret_valid_o (readout_ret_valid),
      .scan_clip_valid_i(readout_clip_valid),
      .scan_clip_i      (readout_clip),
      .active_o         (port_active),
      .req_o            (scan_req),
      .write_o          (scan_write),
      .row_o            (scan_row),
      .tag_o            (scan_tag),
      .grant_i          (scan_grant),
      .ret_valid_i      (scan_ret_valid),
      .ret_tag_i        (scan_ret_tag),
      .ret_data_i       (scan_ret_data),
      .ret_error_i      (scan_ret_error),
      .clip_valid_o     (clip_valid_o),
      .clip_o           (clip_o)
  );

  always_comb begin
    clear_zero_cmd = clear_cmd_i;
    clear_zero_cmd.start = clear_cmd_i.start && !clear_cmd_i.empty;
  end

  bmb_accum_clear #(
      .Cfg(Cfg)
  ) u_clear (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cmd_i  (clear_zero_cmd),
      .busy_o (clear_zero_busy),
      .req_o  (clear_req),
      .row_o  (clear_row),
      .grant_i(clear_grant)
  );

  assign clear_busy_o = clear_zero_busy || empty_busy;

  // Maintenance, one request at a time
  maint_rsp_t maint_rsp_q;
  logic       maint_rsp_valid_q;
  logic       maint_granted;
  logic       maint_returned;

  assign maint_granted  = |maint_grant;
  assign maint_returned = |maint_ret_valid;
  assign maint_ready_o  = maint_state_q == MaintIdle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_state_q <= MaintIdle;
      maint_q <= '0;
      maint_rsp_valid_q <= 1'b0;
      maint_rsp_q <= '0;
    end else begin
      maint_rsp_valid_q <= 1'b0;
      case (maint_state_q)
        MaintIdle: begin
          if (maint_valid_i) begin
            maint_q <= maint_req_i;
            maint_state_q <= MaintIssue;
          end
        end
        MaintIssue: begin
          if (maint_granted) begin
            if (maint_q.write) begin
              maint_rsp_valid_q <= 1'b1;
              maint_rsp_q <= '0;
              maint_state_q <= MaintIdle;
            end else begin
              maint_state_q <= MaintRead;
            end
          end
        end
        MaintRead: begin
          if (maint_returned) begin
            maint_rsp_valid_q <= 1'b1;
            maint_rsp_q <= '0;
            maint_rsp_q.data <= MaintDataBits'(maint_ret_data[maint_q.bank]);
            for (int slice = 0; slice < Slices; slice++) begin
              maint_rsp_q.check[slice] <= 8'(maint_ret_check[maint_q.bank][slice]);
              maint_rsp_q.syndrome[slice] <= 8'(maint_ret_syndrome[maint_q.bank][slice]);
              maint_rsp_q.corrected[slice] <= maint_ret_corrected[maint_q.bank][slice];
              maint_rsp_q.uncorrectable[slice] <= maint_ret_uncorrectable[maint_q.bank][slice];
              maint_rsp_q.address[slice] <= maint_ret_address[maint_q.bank][slice];
            end
            maint_state_q <= MaintIdle;
          end
        end
        default: maint_state_q <= MaintIdle;
      endcase
    end
  end

  assign maint_rsp_valid_o = maint_rsp_valid_q;
  assign maint_rsp_o = maint_rsp_q;

  // Injection fires once per arm. The banks register their hits, so a hit still high
  // blocks the next write until inject_used_q is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_used_q <= 1'b0;
    end else if (!inject_i.arm) begin
      inject_used_q <= 1'b0;
    end else if (|inject_hit) begin
      inject_used_q <= 1'b1;
    end
  end

  assign inject_done_o = |inject_hit;

  // ECC log and counters
  logic        [         Banks-1:0] bank_corrected;
  logic        [         Banks-1:0] bank_uncorrectable;
  ecc_evt_t                         event_worst;
  logic        [EventCountBits-1:0] corrected_count;
  logic        [EventCountBits-1:0] uncorrectable_count;
  logic                             ecc_valid_q;
  ecc_evt_t                         ecc_q;
  logic                             ecc_corrected_q;
  logic                             ecc_uncorrectable_q;
  accum_stat_t                      stat_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_event_kind
    assign bank_corrected[bank] = bank_ecc_valid[bank] && (bank_ecc[bank].kind == EccCorrected);
    assign bank_uncorrectable[bank] = bank_ecc_valid[bank] && (bank_ecc[bank].kind != EccCorrected);
  end

  // Several banks can report in one cycle. We forward the event the log would keep had they
  // come one after the other, lowest bank first: the lowest uncorrectable one, else the lowest
  // corrected one. The two kind flags still show every kind of the cycle.
  always_comb begin
    event_worst = bank_ecc[0];
    corrected_count = '0;
    uncorrectable_count = '0;
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (bank_corrected[bank]) begin
        event_worst = bank_ecc[bank];
        corrected_count = corrected_count + 1'b1;
      end
    end
    for (int bank = Banks - 1; bank >= 0; bank--) begin
      if (bank_uncorrectable[bank]) begin
        event_worst = bank_ecc[bank];
        uncorrectable_count = uncorrectable_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_q <= 1'b0;
      ecc_q <= '0;
      ecc_corrected_q <= 1'b0;
      ecc_uncorrectable_q <= 1'b0;
      stat_q <= '0;
    end else begin
      ecc_valid_q <= |bank_ecc_valid;
      if (|bank_ecc_valid) begin
        ecc_q <= event_worst;
      end
      ecc_corrected_q <= |bank_corrected;
      ecc_uncorrectable_q <= |bank_uncorrectable;
      stat_q.corrected <= stat_q.corrected + 32'(corrected_count);
      stat_q.uncorrectable <= stat_q.uncorrectable + 32'(uncorrectable_count);
    end
  end

  assign ecc_valid_o = ecc_valid_q;
  assign ecc_o = ecc_q;
  assign ecc_corrected_o = ecc_corrected_q;
  assign ecc_uncorrectable_o = ecc_uncorrectable_q;
  assign stat_o = stat_q;

  // An uncorrectable word met while accumulating flags its pixel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (clear_cmd_i.start && clear_cmd_i.halves[half]) begin
          error_q[half] <= '0;
        end
      end
      if (error_clear) begin
        error_q[error_clear_half][error_clear_pixel] <= 1'b0;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_ecc_valid[bank] && bank_ecc_rmw[bank] && (bank_ecc[bank].kind != EccCorrected)
            && (32'(bank_ecc[bank].pixel) < Cfg.Pixels)) begin
          error_q[bank_ecc[bank].half][bank_ecc[bank].pixel[PixelIdxBits-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // A maintenance request is taken only while the port shows ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_valid_i && maint_state_q == MaintIdle |-> maint_ready_o);

  // An accepted pair on one word moves together
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_word |-> take[0] == take[1]);

  // Requests stay inside the build's pixels and words
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    logic pixel_ok;
    logic word_ok;

    assign pixel_ok = 32'(inc_i[lane].pixel) < Cfg.Pixels;
    assign word_ok  = 32'(inc_i[lane].word) < words_per_pixel(Cfg);

    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_i[lane] |-> pixel_ok);
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_i[lane] |-> word_ok);
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_i[lane] |-> !$isunknown(
        {inc_i[lane], inc_ready_o[lane]}
    ));
  end

  // Maintenance
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_valid_i && maint_ready_o |-> !$isunknown(
      maint_req_i.row[RowBits-1:0]
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(maint_grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_returned |->
                   maint_state_q == MaintRead);

  // Every maintenance request is answered within MaintBound cycles under any traffic
  logic [5:0] maint_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_age_q <= '0;
    end else if (maint_valid_i && maint_ready_o) begin
      maint_age_q <= 6'd1;
    end else if (maint_rsp_valid_o) begin
      maint_age_q <= '0;
    end else if (maint_age_q != '0 && !(&maint_age_q)) begin
      maint_age_q <= maint_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_age_q != '0 && !maint_rsp_valid_o |-> maint_age_q < 6'(MaintBound));

  // The event port shows one kind flag at least, and the logged event is of the worst kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ecc_valid_o == (ecc_corrected_o || ecc_uncorrectable_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ecc_valid_o |-> ((ecc_o.kind != EccCorrected) == ecc_uncorrectable_o));

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(inject_hit));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, maint_ready_o, ecc_valid_o, ecc_corrected_o, ecc_uncorrectable_o, inject_done_o}
  ));
`endif

endmodule

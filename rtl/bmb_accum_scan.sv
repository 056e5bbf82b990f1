// Scan of one histogram half. Each bank reads its word of a group of eight and writes it to
// zero behind the read, independently of the other banks. The corrected words land in a
// two-group buffer and leave one per cycle in word order, so a consumer that is always ready
// gets one word every cycle. After a stop the scan keeps reading and clearing but delivers
// nothing. It drops a whole group per cycle, and an adder tree turns the counters and clip
// counts of the clean words it drops into one loss report per pixel.
module bmb_accum_scan
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
    parameter int unsigned SlotPeriod = 16,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned DataBits = data_bits(Cfg),
    localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  scan_cmd_t cmd_i,
    output logic      busy_o,
    output logic      active_o,
    input  logic      launch_i,

    // Bank ports
    output logic [Banks-1:0]               req_o,
    output logic [Banks-1:0]               write_o,
    output logic [Banks-1:0][ RowBits-1:0] row_o,
    output logic [Banks-1:0]               tag_o,
    input  logic [Banks-1:0]               grant_i,
    input  logic [Banks-1:0]               ret_valid_i,
    input  logic [Banks-1:0]               ret_tag_i,
    input  logic [Banks-1:0][DataBits-1:0] ret_data_i,
    input  logic [Banks-1:0]               ret_error_i,

    // Pixel error bits
    input  logic [             1:0][Cfg.Pixels-1:0] error_bits_i,
    output logic                                    error_clear_o,
    output logic                                    error_clear_half_o,
    output logic [PixelIdxBits-1:0]                 error_clear_pixel_o,

    // Delivery
    output logic       scan_valid_o,
    output scan_word_t scan_o,
    input  logic       scan_ready_i,
    output logic       clip_valid_o,
    output clip_rpt_t  clip_o
);

  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned WordBits = word_bits(Cfg);
  localparam int unsigned GroupBits = WordBits - BankBits;
  localparam int unsigned IndexBits = PixelIdxBits + GroupBits;
  localparam logic [IndexBits:0] Groups = (IndexBits + 1)'(Cfg.Pixels << GroupBits);
  localparam int unsigned Slots = 2;
  localparam int unsigned ClipLsb = CountersPerWord * CounterBits;

  logic                                         active_q;
  logic                                         launch_wait_q;
  logic                                         half_q;
  logic                                         stopped_q;

  // Per-bank read and clear progress
  logic       [       Banks-1:0][  IndexBits:0] read_index_q;
  logic       [       Banks-1:0]                write_pending_q;
  logic       [       Banks-1:0][IndexBits-1:0] write_index_q;
  logic       [       Banks-1:0]                read_more;
  logic       [       Banks-1:0]                can_read;

  // Two-group buffer
  logic       [       Slots-1:0][    Banks-1:0] reserved_q;
  logic       [       Slots-1:0][    Banks-1:0] filled_q;
  logic       [       Slots-1:0][    Banks-1:0] buffer_error_q;
  logic       [    DataBits-1:0]                buffer_q         [Slots][Banks];

  // Delivery
  logic       [     IndexBits:0]                deliver_index_q;
  logic       [    BankBits-1:0]                deliver_word_q;
  logic                                         deliver_slot;
  logic       [PixelIdxBits-1:0]                deliver_pixel;
  logic       [   GroupBits-1:0]                deliver_group;
  logic       [    BankBits-1:0]                deliver_hash;
  logic       [    BankBits-1:0]                deliver_bank;
  logic                                         deliver_more;
  logic                                         word_ready;
  logic                                         advance;
  logic                                         group_done;
  logic                                         word_last;
  logic       [    DataBits-1:0]                word_data;
  logic                                         word_error;
  logic                                         out_word_error_q;
  logic       [    ClipBits-1:0]                out_trusted_clip;
  logic                                         pixel_error_q;
  logic                                         handshake;
  logic                                         group_drop;
  logic                                         slot_free;
  logic                                         pixel_end;
  logic                                         all_read;
  logic       [ ClipSumBits-1:0]                clip_sum_q;
  logic                                         out_valid_q;
  scan_word_t                                   out_q;
  scan_word_t                                   out_next;
  logic                                         clip_valid_q;
  clip_rpt_t                                    clip_q;
  logic                                         stop_take;

  // Bank requests, each zero write right after its read
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      read_more[bank] = read_index_q[bank] < Groups;
      can_read[bank] = read_more[bank] && !write_pending_q[bank]
          && !reserved_q[read_index_q[bank][0]][bank];
      req_o[bank] = active_q && (write_pending_q[bank] || can_read[bank]);
      write_o[bank] = write_pending_q[bank];
      row_o[bank] = {
        half_q, write_pending_q[bank] ? write_index_q[bank] : read_index_q[bank][IndexBits-1:0]
      };
      tag_o[bank] = read_index_q[bank][0];
    end
  end

  assign all_read = !(|read_more) && !(|write_pending_q);

  // Next word in pixel order
  assign deliver_slot = deliver_index_q[0];
  assign deliver_pixel = deliver_index_q[IndexBits-1:GroupBits];
  assign deliver_group = deliver_index_q[GroupBits-1:0];
  assign deliver_hash = bank_hash(PixelBits'(deliver_pixel), 3'(deliver_group));
  assign deliver_bank = deliver_word_q ^ deliver_hash;
  assign deliver_more = deliver_index_q < Groups;
  assign word_ready = active_q && deliver_more && filled_q[deliver_slot][deliver_bank];
  assign advance = word_ready && !stopped_q && !cmd_i.stop && (!out_valid_q || scan_ready_i);
  assign group_done = advance && (deliver_word_q == BankBits'(Banks - 1));
  assign word_last = (deliver_group == '1) && (deliver_word_q == BankBits'(Banks - 1));
  assign word_data = buffer_q[deliver_slot][deliver_bank];
  assign word_error = buffer_error_q[deliver_slot][deliver_bank];
  assign handshake = scan_valid_o && scan_ready_i;

  // Stopped delivery. The rest of the oldest group is dropped in one cycle once all its words
  // are in, so the buffer never holds the banks back.
  assign group_drop = stopped_q && active_q && deliver_more && (&filled_q[deliver_slot]);
  assign slot_free = group_done || group_drop;
  assign pixel_end = group_drop && (deliver_group == '1);

  always_comb begin
    out_next = '0;
    out_next.half = half_q;
    out_next.pixel = PixelBits'(deliver_pixel);
    out_next.word = WordMaxBits'({deliver_group, deliver_word_q});
    out_next.last = word_last;
    out_next.error = error_bits_i[half_q][deliver_pixel] || pixel_error_q || word_error;
    for (int c = 0; c < CountersPerWord; c++) begin
      out_next.count[c] = CountMaxBits'(word_data[c*CounterBits+:CounterBits]);
    end
    out_next.clip = word_data[ClipLsb+:ClipBits];
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (ret_valid_i[bank]) begin
        buffer_q[ret_tag_i[bank]][bank] <= ret_data_i[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      launch_wait_q <= 1'b0;
      half_q <= 1'b0;
      stopped_q <= 1'b0;
      read_index_q <= '0;
      write_pending_q <= '0;
      write_index_q <= '0;
      reserved_q <= '0;
      filled_q <= '0;
      buffer_error_q <= '0;
      deliver_index_q <= '0;
      deliver_word_q <= '0;
      pixel_error_q <= 1'b0;
    end else if (cmd_i.start && !busy_o) begin
      active_q <= launch_i;
      launch_wait_q <= !launch_i;
      half_q <= cmd_i.half;
      stopped_q <= cmd_i.stop;
      read_index_q <= '0;
      write_pending_q <= '0;
      reserved_q <= '0;
      filled_q <= '0;
      deliver_index_q <= '0;
      deliver_word_q <= '0;
      pixel_error_q <= 1'b0;
    end else begin
      if (stop_take) begin
        stopped_q <= 1'b1;
      end

      // A start too close to a scan slot waits for the next launch phase
      if (launch_wait_q && launch_i) begin
        active_q <= 1'b1;
        launch_wait_q <= 1'b0;
      end

      // Grants and returns
      for (int bank = 0; bank < Banks; bank++) begin
        if (grant_i[bank]) begin
          if (write_pending_q[bank]) begin
            write_pending_q[bank] <= 1'b0;
          end else begin
            reserved_q[read_index_q[bank][0]][bank] <= 1'b1;
            write_pending_q[bank] <= 1'b1;
            write_index_q[bank] <= read_index_q[bank][IndexBits-1:0];
            read_index_q[bank] <= read_index_q[bank] + 1'b1;
          end
        end
        if (ret_valid_i[bank]) begin
          filled_q[ret_tag_i[bank]][bank] <= 1'b1;
          buffer_error_q[ret_tag_i[bank]][bank] <= ret_error_i[bank];
        end
      end

      // Hand out or drop the group, then free its slot
      if (advance) begin
        deliver_word_q <= deliver_word_q + 1'b1;
        pixel_error_q  <= word_last ? 1'b0 : (pixel_error_q || word_error);
      end
      if (group_drop) begin
        deliver_word_q <= '0;
      end
      if (slot_free) begin
        reserved_q[deliver_slot] <= '0;
        filled_q[deliver_slot] <= '0;
        deliver_index_q <= deliver_index_q + 1'b1;
      end

      if (active_q && all_read && !deliver_more) begin
        active_q <= 1'b0;
      end
    end
  end

  // Output register. Delivery ends in the cycle of the stop, so a word offered then is not
  // taken and counts as dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_word_error_q <= 1'b0;
    end else begin
      if (cmd_i.stop || stopped_q) begin
        out_valid_q <= 1'b0;
      end else if (advance) begin
        out_valid_q <= 1'b1;
      end else if (scan_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (advance) begin
        out_q <= out_next;
        out_word_error_q <= word_error;
      end
    end
  end

  assign stop_take = cmd_i.stop && !stopped_q && (active_q || launch_wait_q || out_valid_q);

  // Clip sum of the delivered words. A word read with an uncorrectable or address error
  // leaves its clip count out.
  assign out_trusted_clip = out_word_error_q ? '0 : out_q.clip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_sum_q <= '0;
    end else if (cmd_i.start && !busy_o) begin
      clip_sum_q <= '0;
    end else if (handshake) begin
      clip_sum_q <= out_q.last ? '0 : clip_sum_q + ClipSumBits'(out_trusted_clip);
    end
  end

  // Loss input: a dropped group, or at the stop the word left in the output register. Only
  // clean words count, and of a group that was partly handed out only the words from
  // deliver_word_q on.
  localparam int unsigned PairBits = CounterBits + 1;
  localparam int unsigned WordSumBits = CounterBits + 2;
  localparam int unsigned QuadBits = CounterBits + 3;
  localparam int unsigned HalfGroupBits = CounterBits + 4;
  localparam int unsigned CountSumBits = CounterBits + 5;
  localparam int unsigned ClipTotalBits = ClipBits + 3;
  localparam int unsigned GroupSumBits =
      ((CountSumBits > ClipTotalBits) ? CountSumBits : ClipTotalBits) + 1;
  localparam int unsigned LossStages = 6;

  // A pixel's loss amount must fit the report
  localparam longint unsigned WordLossMax = longint'(CountersPerWord)
      * ((longint'(1) << CounterBits) - 1) + (longint'(1) << ClipBits) - 1;
  localparam longint unsigned PixelLossMax = longint'(words_per_pixel(Cfg)) * WordLossMax;

  if (PixelLossMax >= (longint'(1) << ClipSumBits)) begin : g_bad_loss_bits
    $error(
        "bmb_accum_scan: a pixel's loss of %0d does not fit %0d bits", PixelLossMax, ClipSumBits
    );
  end

  logic                                  loss_in_valid;
  logic [PixelIdxBits-1:0]               loss_in_pixel;
  logic                                  loss_in_last;
  logic [       Banks-1:0]               loss_keep;
  logic [       Banks-1:0][DataBits-1:0] loss_in_word;

  always_comb begin
    loss_in_valid = group_drop || (stop_take && out_valid_q);
    loss_in_pixel = group_drop ? deliver_pixel : out_q.pixel[PixelIdxBits-1:0];
    loss_in_last  = group_drop ? (deliver_group == '1) : out_q.last;
    for (int bank = 0; bank < Banks; bank++) begin
      if (group_drop) begin
        loss_keep[bank] = !buffer_error_q[deliver_slot][bank]
            && ((BankBits'(bank) ^ deliver_hash) >= deliver_word_q);
        loss_in_word[bank] = buffer_q[deliver_slot][bank];
      end else begin
        loss_keep[bank] = (bank == 0) && !out_word_error_q;
        loss_in_word[bank] = '0;
        for (int c = 0; c < CountersPerWord; c++) begin
          loss_in_word[bank][c*CounterBits+:CounterBits] = out_q.count[c][CounterBits-1:0];
        end
        loss_in_word[bank][ClipLsb+:ClipBits] = out_q.clip;
      end
      if (!loss_keep[bank]) begin
        loss_in_word[bank] = '0;
      end
    end
  end

  // Adder tree, one add level per stage
  logic [   LossStages-1:0]                                  stage_valid_q;
  logic [   LossStages-1:0][ PixelIdxBits-1:0]               stage_pixel_q;
  logic [   LossStages-1:0]                                  stage_last_q;
  logic [        Banks-1:0][              1:0][PairBits-1:0] pair_q;
  logic [      Banks/2-1:0][       ClipBits:0]               clip_pair_q;
  logic [        Banks-1:0][  WordSumBits-1:0]               word_sum_q;
  logic [      Banks/4-1:0][     ClipBits+1:0]               clip_quad_q;
  logic [      Banks/2-1:0][     QuadBits-1:0]               quad_q;
  logic [ClipTotalBits-1:0]                                  clip_total_q;
  logic [              1:0][HalfGroupBits-1:0]               half_group_q;
  logic [ClipTotalBits-1:0]                                  clip_late_q;
  logic [ CountSumBits-1:0]                                  count_sum_q;
  logic [ClipTotalBits-1:0]                                  clip_last_q;
  logic [ GroupSumBits-1:0]                                  group_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_pixel_q <= '0;
      stage_last_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LossStages-2:0], loss_in_valid};
      stage_pixel_q <= {stage_pixel_q[LossStages-2:0], loss_in_pixel};
      stage_last_q  <= {stage_last_q[LossStages-2:0], loss_in_last};
    end
  end

  always_ff @(posedge clk_i) begin
    // Counter pairs of every word, clip pairs of neighbouring banks
    if (loss_in_valid) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int pair = 0; pair < 2; pair++) begin
          pair_q[bank][pair] <= PairBits'(loss_in_word[bank][2*pair*CounterBits+:CounterBits])
              + PairBits'(loss_in_word[bank][(2*pair+1)*CounterBits+:CounterBits]);
        end
      end
      for (int pair = 0; pair < Banks / 2; pair++) begin
        clip_pair_q[pair] <= (ClipBits + 1)'(loss_in_word[2*pair][ClipLsb+:ClipBits])
            + (ClipBits + 1)'(loss_in_word[2*pair+1][ClipLsb+:ClipBits]);
      end
    end

    // Word sums
    if (stage_valid_q[0]) begin
      for (int bank = 0; bank < Banks; bank++) begin
        word_sum_q[bank] <= WordSumBits'(pair_q[bank][0]) + WordSumBits'(pair_q[bank][1]);
      end
      for (int quad = 0; quad < Banks / 4; quad++) begin
        clip_quad_q[quad] <= (ClipBits + 2)'(clip_pair_q[2*quad])
            + (ClipBits + 2)'(clip_pair_q[2*quad+1]);
      end
    end

    // Word pairs
    if (stage_valid_q[1]) begin
      for (int pair = 0; pair < Banks / 2; pair++) begin
        quad_q[pair] <= QuadBits'(word_sum_q[2*pair]) + QuadBits'(word_sum_q[2*pair+1]);
      end
      clip_total_q <= ClipTotalBits'(clip_quad_q[0]) + ClipTotalBits'(clip_quad_q[1]);
    end

    // Half groups
    if (stage_valid_q[2]) begin
      for (int half = 0; half < 2; half++) begin
        half_group_q[half] <= HalfGroupBits'(quad_q[2*half]) + HalfGroupBits'(quad_q[2*half+1]);
      end
      clip_late_q <= clip_total_q;
    end

    // Counters of the group
    if (stage_valid_q[3]) begin
      count_sum_q <= CountSumBits'(half_group_q[0]) + CountSumBits'(half_group_q[1]);
      clip_last_q <= clip_late_q;
    end

    // Counters plus clips
    if (stage_valid_q[4]) begin
      group_sum_q <= GroupSumBits'(count_sum_q) + GroupSumBits'(clip_last_q);
    end
  end

  // Pixel sum. It starts from the clip sum of the words handed out before the stop, so the
  // pixel in progress gets one report with both parts.
  logic [ClipSumBits-1:0] pixel_sum_q;
  logic [ClipSumBits-1:0] pixel_sum;
  logic                   loss_report;

  assign pixel_sum   = pixel_sum_q + ClipSumBits'(group_sum_q);
  assign loss_report = stage_valid_q[LossStages-1] && stage_last_q[LossStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_sum_q <= '0;
    end else if (cmd_i.start && !busy_o) begin
      pixel_sum_q <= '0;
    end else if (stop_take) begin
      pixel_sum_q <= clip_sum_q;
    end else if (stage_valid_q[LossStages-1]) begin
      pixel_sum_q <= stage_last_q[LossStages-1] ? '0 : pixel_sum;
    end
  end

  // Clip and loss reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_valid_q <= 1'b0;
      clip_q <= '0;
    end else begin
      clip_valid_q <= (handshake && out_q.last) || loss_report;
      if (handshake && out_q.last) begin
        clip_q.pixel <= out_q.pixel;
        clip_q.count <= clip_sum_q + ClipSumBits'(out_trusted_clip);
      end else if (loss_report) begin
        clip_q.pixel <= PixelBits'(stage_pixel_q[LossStages-1]);
        clip_q.count <= pixel_sum;
      end
    end
  end

  assign busy_o = active_q || launch_wait_q || out_valid_q || (|stage_valid_q);
  assign active_o = active_q;
  assign scan_valid_o = out_valid_q && !cmd_i.stop;
  assign scan_o = out_q;
  assign clip_valid_o = clip_valid_q;
  assign clip_o = clip_q;

  // A pixel's error bit goes when its last word is handed out or dropped
  assign error_clear_o = (advance && word_last) || pixel_end;
  assign error_clear_half_o = half_q;
  assign error_clear_pixel_o = deliver_pixel;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_i.start && busy_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~req_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(active_q) |-> $past(launch_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(active_q && launch_wait_q));
  // A word offered stays until it is taken, unless a stop ends delivery
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_valid_o && !scan_ready_i
                   |=> cmd_i.stop || (scan_valid_o && $stable(
      scan_o
  )));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    // A word returns only into a slot reserved for it and not yet filled
    assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i[bank] |->
                     reserved_q[ret_tag_i[bank]][bank] && !filled_q[ret_tag_i[bank]][bank]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance && group_drop));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(group_drop && stop_take));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {scan_valid_o, clip_valid_o, busy_o, req_o}
  ));

  // Nothing is handed out once the scan is stopped
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> !scan_valid_o);

  // A delivered last word and a loss report never meet
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(handshake && out_q.last && loss_report));

  // Every word of the half is handed out or dropped exactly once, and every pixel gets
  // exactly one report per scan
  localparam int unsigned WordCountBits = IndexBits + BankBits + 1;
  localparam logic [WordCountBits-1:0] HalfWords = WordCountBits'(Groups) << BankBits;

  logic [WordCountBits-1:0] words_done_q;
  logic [WordCountBits-1:0] words_now;
  logic [Cfg.Pixels-1:0] reported_q;
  logic [Cfg.Pixels-1:0] reported_now;

  always_comb begin
    words_now = words_done_q + WordCountBits'(handshake) + WordCountBits'(stop_take && out_valid_q);
    if (group_drop) begin
      words_now = words_now + WordCountBits'(Banks) - WordCountBits'(deliver_word_q);
    end
    reported_now = reported_q;
    if (clip_valid_o) begin
      reported_now[clip_o.pixel[PixelIdxBits-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_done_q <= '0;
      reported_q   <= '0;
    end else if (cmd_i.start && !busy_o) begin
      words_done_q <= '0;
      reported_q   <= '0;
    end else begin
      words_done_q <= words_now;
      reported_q   <= reported_now;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) words_done_q <= HalfWords);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clip_valid_o |-> !reported_q[clip_o.pixel[PixelIdxBits-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      busy_o
  ) |-> words_done_q == HalfWords && (&reported_now));

  // A stopped scan winds down within two slots per group, read and zero write, plus latency
  localparam int unsigned StopBound = int'(Groups) * 2 * SlotPeriod + 8 * SlotPeriod;
  localparam int unsigned StopAgeBits = clog2(StopBound + 1);

  logic [StopAgeBits-1:0] stop_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_age_q <= '0;
    end else if ((cmd_i.start && !busy_o && cmd_i.stop) || stop_take) begin
      stop_age_q <= StopAgeBits'(1);
    end else if (!busy_o) begin
      stop_age_q <= '0;
    end else if (stop_age_q != '0 && stop_age_q != StopAgeBits'(StopBound)) begin
      stop_age_q <= stop_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stop_age_q != '0 && busy_o |-> stop_age_q < StopAgeBits'(StopBound));
`endif

endmodule

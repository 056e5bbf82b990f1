// One histogram bank: the request queue, the read-modify-write pipeline and the arbiter of
// the bank's one SRAM port. A request for a word that is already in flight never reads the
// SRAM but merges into the stage that holds the word, so each word sits in at most one stage.
// The hold stage keeps the newest value of its word and writes it back only when a different
// word arrives, when its half is drained or when a maintenance access wants it. The scan and
// maintenance each win the port in a phase of their own. SECDED is in bmb_accum_ecc.
module bmb_accum_bank
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter int unsigned Bank = 0,
    parameter int unsigned QueueDepth = 16,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned FoldBits = fold_bits(Cfg),
    localparam int unsigned DataBits = data_bits(Cfg),
    localparam int unsigned Slices = hist_slices(Cfg),
    localparam int unsigned SliceCheck = hist_slice_check_bits(Cfg),
    localparam int unsigned CountBits = clog2(QueueDepth + 1),
    localparam int unsigned IncBits = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Increment requests, up to two per cycle
    input  logic [          1:0]                                   push_valid_i,
    input  logic [          1:0][        RowBits-1:0]              push_row_i,
    input  logic [          1:0][CountersPerWord-1:0][IncBits-1:0] push_inc_i,
    output logic [CountBits-1:0]                                   queue_count_o,

    // Port schedule and drain
    input  logic       scan_slot_i,
    input  logic       maint_slot_i,
    input  logic       maint_guard_i,
    input  logic       read_block_i,
    input  logic [1:0] drain_i,
    output logic [1:0] busy_o,

    // Scan engine
    input  logic                scan_req_i,
    input  logic                scan_write_i,
    input  logic [ RowBits-1:0] scan_row_i,
    input  logic                scan_tag_i,
    output logic                scan_grant_o,
    output logic                scan_ret_valid_o,
    output logic                scan_ret_tag_o,
    output logic [DataBits-1:0] scan_ret_data_o,
    output logic                scan_ret_error_o,

    // Clear engine
    input  logic               clear_req_i,
    input  logic [RowBits-1:0] clear_row_i,
    output logic               clear_grant_o,

    // Maintenance
    input  logic                                maint_req_i,
    input  logic                                maint_write_i,
    input  logic                                maint_raw_i,
    input  logic [ RowBits-1:0]                 maint_row_i,
    input  logic [DataBits-1:0]                 maint_data_i,
    input  logic [  Slices-1:0][SliceCheck-1:0] maint_check_i,
    output logic                                maint_grant_o,
    output logic                                maint_ret_valid_o,
    output logic [DataBits-1:0]                 maint_ret_data_o,
    output logic [  Slices-1:0][SliceCheck-1:0] maint_ret_check_o,
    output logic [  Slices-1:0][SliceCheck-1:0] maint_ret_syndrome_o,
    output logic [  Slices-1:0]                 maint_ret_corrected_o,
    output logic [  Slices-1:0]                 maint_ret_uncorrectable_o,
    output logic [  Slices-1:0]                 maint_ret_address_o,

    // Error injection on the next write to one row of this bank
    input  logic                  inject_enable_i,
    input  logic [   RowBits-1:0] inject_row_i,
    input  logic [           1:0] inject_slice_i,
    input  logic [MacroWidth-1:0] inject_flip_i,
    input  logic [  FoldBits-1:0] inject_fold_flip_i,
    output logic                  inject_hit_o,

    // ECC result of the word leaving the correct stage
    output logic     ecc_valid_o,
    output ecc_evt_t ecc_o,
    output logic     ecc_rmw_o
);

  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned PhysBits = Slices * MacroWidth;
  localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg);
  localparam int unsigned ClipLsb = CountersPerWord * CounterBits;
  // A queue entry takes more requests while each of its counters has room for one more push,
  // so no counter of an entry exceeds EntryIncMax
  localparam int unsigned EntryIncBits = 3;
  localparam int unsigned EntryIncMax = (1 << EntryIncBits) - 1;
  // A lane pair on one word adds one per lane to a counter
  localparam int unsigned PushIncMax = Lanes;
  localparam logic [EntryIncBits-1:0] MergeLimit = EntryIncBits'(EntryIncMax - PushIncMax);
  // A word collects at most one entry in each of its four stages
  localparam int unsigned StageEntries = 4;
  localparam int unsigned DeltaBits = clog2(StageEntries * EntryIncMax + 1);
  localparam int unsigned OverBits = DeltaBits + 2;
  localparam logic [CounterBits:0] CounterMax = {1'b0, {CounterBits{1'b1}}};
  localparam logic [ClipBits:0] ClipMax = {1'b0, {ClipBits{1'b1}}};
  localparam logic [BankBits-1:0] BankIndex = BankBits'(Bank);

  typedef enum logic [1:0] {
    KindRmw   = 2'd0,
    KindScan  = 2'd1,
    KindMaint = 2'd2
  } kind_e;

  typedef logic [CountersPerWord-1:0][DeltaBits-1:0] delta_t;

  typedef logic [CountersPerWord-1:0][EntryIncBits-1:0] entry_inc_t;

  typedef struct packed {
    logic [RowBits-1:0] row;
    entry_inc_t inc;
  } entry_t;

  function automatic entry_inc_t widen_push(logic [CountersPerWord-1:0][IncBits-1:0] inc);
    entry_inc_t wide;
    for (int c = 0; c < CountersPerWord; c++) begin
      wide[c] = EntryIncBits'(inc[c]);
    end
    return wide;
  endfunction

  function automatic delta_t widen(entry_inc_t inc);
    delta_t delta;
    for (int c = 0; c < CountersPerWord; c++) begin
      delta[c] = DeltaBits'(inc[c]);
    end
    return delta;
  endfunction

  function automatic delta_t add_delta(delta_t a, delta_t b);
    delta_t sum;
    for (int c = 0; c < CountersPerWord; c++) begin
      sum[c] = a[c] + b[c];
    end
    return sum;
  endfunction

  // Saturating add of four counters. What saturation throws away goes to the clip count.
  // A counter's overflow comes from its headroom (the inverted count) and the delta, not from
  // the carry of its sum, and the clip count takes the overflow through a carry select. This
  // keeps the late delta off long carry chains, because the hold stage needs the result in
  // the cycle its increment arrives.
  function automatic logic [DataBits-1:0] add_saturating(logic [DataBits-1:0] word, delta_t delta);
    logic [DataBits-1:0] result;
    logic [CounterBits-1:0] count;
    logic [CounterBits-1:0] headroom;
    logic saturate;
    delta_t excess;
    logic [OverBits-1:0] over;
    logic [ClipBits-1:0] clip;
    logic [OverBits:0] clip_low;
    logic [ClipBits-OverBits-1:0] clip_high;
    result = word;
    for (int c = 0; c < CountersPerWord; c++) begin
      count = word[c*CounterBits+:CounterBits];
      headroom = ~count;
      saturate = (headroom[CounterBits-1:DeltaBits] == '0) && (headroom[DeltaBits-1:0] < delta[c]);
      excess[c] = saturate ? delta[c] - headroom[DeltaBits-1:0] : '0;
      result[c*CounterBits+:CounterBits] = saturate ? CounterMax[CounterBits-1:0]
          : count + CounterBits'(delta[c]);
    end

    // Adder tree over the four excesses
    over = (OverBits'(excess[0]) + OverBits'(excess[1]))
        + (OverBits'(excess[2]) + OverBits'(excess[3]));

    // Clip count: low bits add, high bits increment on their carry
    clip = word[ClipLsb+:ClipBits];
    clip_low = {1'b0, clip[OverBits-1:0]} + (OverBits + 1)'(over);
    clip_high = clip[ClipBits-1:OverBits];
    if (!clip_low[OverBits]) begin
      result[ClipLsb+:ClipBits] = {clip_high, clip_low[OverBits-1:0]};
    end else if (&clip_high) begin
      result[ClipLsb+:ClipBits] = ClipMax[ClipBits-1:0];
    end else begin
      result[ClipLsb+:ClipBits] = {clip_high + 1'b1, clip_low[OverBits-1:0]};
    end
    return result;
  endfunction

  // Request queue
  entry_t                    head;
  logic                      head_valid;
  logic                      pop;
  entry_t [1:0]              push;
  logic   [2:0]              head_match;
  logic   [2:0][RowBits-1:0] next_row;
  logic   [1:0]              queue_busy;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      push[lane].row = push_row_i[lane];
      push[lane].inc = widen_push(push_inc_i[lane]);
    end
  end

  // Pipeline stages after the read
  logic                  read1_valid_q;
  kind_e                 read1_kind_q;
  logic   [ RowBits-1:0] read1_row_q;
  delta_t                read1_delta_q;
  logic                  read1_tag_q;

  logic                  syn_valid_q;
  kind_e                 syn_kind_q;
  logic   [ RowBits-1:0] syn_row_q;
  delta_t                syn_delta_q;
  logic                  syn_tag_q;

  logic                  fix_valid_q;
  kind_e                 fix_kind_q;
  logic   [ RowBits-1:0] fix_row_q;
  delta_t                fix_delta_q;
  logic                  fix_tag_q;

  logic                  hold_valid_q;
  logic   [ RowBits-1:0] hold_row_q;
  logic   [DataBits-1:0] hold_word_q;

  logic                  fix_rmw;

  assign fix_rmw = fix_valid_q && (fix_kind_q == KindRmw);

  // The queue compares its next head with the rows that the syndrome, correct and hold
  // stages take at this edge. The hold stage adds a head that matches it in the same cycle,
  // and its add must not wait for a row compare.
  assign next_row[0] = read1_row_q;
  assign next_row[1] = syn_row_q;
  assign next_row[2] = fix_rmw ? fix_row_q : hold_row_q;

  bmb_accum_queue #(
      .Cfg       (Cfg),
      .entry_t   (entry_t),
      .QueueDepth(QueueDepth),
      .MergeLimit(int'(MergeLimit)),
      .IncMax    (EntryIncMax),
      .Compares  (3)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_i       (push),
      .fill_o       (queue_count_o),
      .head_valid_o (head_valid),
      .head_o       (head),
      .pop_i        (pop),
      .compare_row_i(next_row),
      .head_match_o (head_match),
      .busy_o       (queue_busy)
  );

  // Where the head's word is in flight
  logic match_read1;
  logic match_syn;
  logic match_fix;
  logic match_hold;
  logic in_flight;

  assign match_read1 = head_valid && read1_valid_q && (read1_kind_q == KindRmw)
      && (read1_row_q == head.row);
  assign match_syn = head_valid && syn_valid_q && (syn_kind_q == KindRmw) && head_match[0];
  assign match_fix = head_valid && fix_rmw && head_match[1];
  assign match_hold = head_valid && hold_valid_q && head_match[2];
  assign in_flight = match_read1 || match_syn || match_fix || match_hold;

  // Port arbitration
  logic evict;
  logic flush_wanted;
  logic scan_first;
  logic maint_clear;
  logic maint_first;
  logic maint_row_block;
  logic flush;
  logic hold_writing;
  logic absorb;
  logic read_go;
  logic port_taken;
  logic clear_go;
  logic scan_go;
  logic maint_go;

  // Maintenance keeps off a word that the pipeline or the hold stage will write back
  assign maint_clear =
      !(read1_valid_q && (read1_kind_q == KindRmw) && (read1_row_q == maint_row_i))
      && !(syn_valid_q && (syn_kind_q == KindRmw) && (syn_row_q == maint_row_i))
      && !(fix_rmw && (fix_row_q == maint_row_i))
      && !(hold_valid_q && (hold_row_q == maint_row_i));

  // The maintenance row is not read in the four cycles before its slot. Together with the
  // read block three cycles ahead and the hold stage's write-back, this keeps the row out of
  // every stage when the slot comes.
  assign maint_row_block = maint_guard_i && maint_req_i && (head.row == maint_row_i);

  assign evict = fix_rmw && hold_valid_q;
  assign flush_wanted = hold_valid_q && (drain_i[hold_row_q[RowBits-1]]
      || (maint_req_i && (maint_row_i == hold_row_q)));
  assign scan_first = scan_slot_i && scan_req_i && !evict;
  assign maint_first = maint_slot_i && maint_req_i && maint_clear && !evict && !scan_first;
  assign flush = flush_wanted && !fix_rmw && !scan_first && !maint_first;
  assign hold_writing = evict || flush;
  assign absorb = match_hold && !hold_writing;
  assign read_go = head_valid && !in_flight && !evict && !scan_first && !maint_first && !flush
      && !read_block_i && !maint_row_block;
  assign pop = match_read1 || match_syn || match_fix || absorb || read_go;
  assign port_taken = evict || scan_first || maint_first || flush || read_go;

  assign clear_go = clear_req_i && !port_taken;
  assign scan_go = scan_first || (scan_req_i && !port_taken && !clear_req_i);
  assign maint_go = maint_first
      || (maint_req_i && maint_clear && !port_taken && !clear_req_i && !scan_req_i);

  assign scan_grant_o = scan_go;
  assign clear_grant_o = clear_go;
  assign maint_grant_o = maint_go;

  // SRAM port
  logic                sram_req;
  logic                sram_write;
  logic [ RowBits-1:0] sram_row;
  logic [DataBits-1:0] write_word;
  logic [PhysBits-1:0] sram_wdata;
  logic [PhysBits-1:0] sram_rdata;
  logic                write_raw;

  assign sram_req = port_taken || clear_go || scan_go || maint_go;
  assign sram_write = hold_writing || clear_go || (scan_go && scan_write_i)
      || (maint_go && maint_write_i);
  assign write_raw = maint_go && maint_raw_i;

  always_comb begin
    if (hold_writing) begin
      sram_row = hold_row_q;
    end else if (scan_go) begin
      sram_row = scan_row_i;
    end else if (read_go) begin
      sram_row = head.row;
    end else if (clear_go) begin
      sram_row = clear_row_i;
    end else begin
      sram_row = maint_row_i;
    end
  end

  // Clear and scan writes store zero counts under a valid code
  always_comb begin
    if (hold_writing) begin
      write_word = hold_word_q;
    end else if (maint_go) begin
      write_word = maint_data_i;
    end else begin
      write_word = '0;
    end
  end

  // The hit leaves the bank a cycle late, so no path runs from maint_row_i to a port
  logic inject_hit;
  logic inject_hit_q;

  assign inject_hit = inject_enable_i && sram_req && sram_write && (sram_row == inject_row_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_hit_q <= 1'b0;
    end else begin
      inject_hit_q <= inject_hit;
    end
  end

  assign inject_hit_o = inject_hit_q;

  bmb_sram_sp #(
      .Depth(1 << RowBits),
      .Width(PhysBits)
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_write),
      .addr_i (sram_row),
      .wdata_i(sram_wdata),
      .rdata_o(sram_rdata)
  );

  // Encoding, syndrome and correction
  logic      [  DataBits-1:0]                 fix_word;
  logic      [    Slices-1:0][SliceCheck-1:0] fix_check;
  logic      [    Slices-1:0][SliceCheck-1:0] fix_syndrome;
  logic      [    Slices-1:0]                 fix_corrected;
  logic      [    Slices-1:0]                 fix_uncorrectable;
  logic      [    Slices-1:0]                 fix_address;
  logic                                       fix_untrusted;
  ecc_kind_e                                  event_kind;
  logic      [           1:0]                 event_slice;
  logic      [SliceCheck-1:0]                 event_syndrome;

  bmb_accum_ecc #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) u_ecc (
      .clk_i              (clk_i),
      .write_row_i        (sram_row),
      .write_word_i       (write_word),
      .write_raw_i        (write_raw),
      .write_check_i      (maint_check_i),
      .write_data_o       (sram_wdata),
      .inject_hit_i       (inject_hit),
      .inject_slice_i     (inject_slice_i),
      .inject_flip_i      (inject_flip_i),
      .inject_fold_flip_i (inject_fold_flip_i),
      .read_row_i         (read1_row_q),
      .read_data_i        (sram_rdata),
      .fix_word_o         (fix_word),
      .fix_check_o        (fix_check),
      .fix_syndrome_o     (fix_syndrome),
      .fix_corrected_o    (fix_corrected),
      .fix_uncorrectable_o(fix_uncorrectable),
      .fix_address_o      (fix_address),
      .fix_untrusted_o    (fix_untrusted),
      .event_kind_o       (event_kind),
      .event_slice_o      (event_slice),
      .event_syndrome_o   (event_syndrome)
  );

  // Add with saturation and clip, into the hold stage. Note that fix_word comes straight from
  // a register of u_ecc, so every late input of this add is made in this module. A word read
  // with an uncorrectable or address error starts again from zero, because neither its
  // counters nor its clip count can be trusted.
  delta_t fix_delta_merged;
  logic [DataBits-1:0] fix_word_trusted;
  logic [DataBits-1:0] add_word;
  delta_t add_delta_in;
  logic [DataBits-1:0] added;

  assign fix_delta_merged = match_fix ? add_delta(fix_delta_q, widen(head.inc)) : fix_delta_q;
  assign fix_word_trusted = fix_untrusted ? '0 : fix_word;
  assign add_word = fix_rmw ? fix_word_trusted : hold_word_q;
  assign add_delta_in = fix_rmw ? fix_delta_merged : widen(head.inc);
  assign added = add_saturating(add_word, add_delta_in);

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_valid_q <= 1'b0;
      syn_valid_q   <= 1'b0;
      fix_valid_q   <= 1'b0;
      hold_valid_q  <= 1'b0;
    end else begin
      read1_valid_q <= sram_req && !sram_write;
      syn_valid_q   <= read1_valid_q;
      fix_valid_q   <= syn_valid_q;
      if (fix_rmw) begin
        hold_valid_q <= 1'b1;
      end else if (flush) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      read1_kind_q <= KindRmw;
    end else if (scan_go) begin
      read1_kind_q <= KindScan;
    end else begin
      read1_kind_q <= KindMaint;
    end
    read1_row_q <= sram_row;
    read1_delta_q <= read_go ? widen(head.inc) : '0;
    read1_tag_q <= scan_tag_i;

    syn_kind_q <= read1_kind_q;
    syn_row_q <= read1_row_q;
    syn_delta_q <= match_read1 ? add_delta(read1_delta_q, widen(head.inc)) : read1_delta_q;
    syn_tag_q <= read1_tag_q;

    fix_kind_q <= syn_kind_q;
    fix_row_q <= syn_row_q;
    fix_delta_q <= match_syn ? add_delta(syn_delta_q, widen(head.inc)) : syn_delta_q;
    fix_tag_q <= syn_tag_q;

    if (fix_rmw) begin
      hold_row_q  <= fix_row_q;
      hold_word_q <= added;
    end else if (absorb) begin
      hold_word_q <= added;
    end
  end

  // Scan and maintenance returns
  assign scan_ret_valid_o = fix_valid_q && (fix_kind_q == KindScan);
  assign scan_ret_tag_o = fix_tag_q;
  assign scan_ret_data_o = fix_word;
  assign scan_ret_error_o = |(fix_uncorrectable | fix_address);

  assign maint_ret_valid_o = fix_valid_q && (fix_kind_q == KindMaint);
  assign maint_ret_data_o = fix_word;
  assign maint_ret_check_o = fix_check;
  assign maint_ret_syndrome_o = fix_syndrome;
  assign maint_ret_corrected_o = fix_corrected;
  assign maint_ret_uncorrectable_o = fix_uncorrectable;
  assign maint_ret_address_o = fix_address;

  // ECC event
  always_comb begin
    ecc_o = '0;
    ecc_o.kind = event_kind;
    ecc_o.bank = BankIndex;
    ecc_o.row = RowMaxBits'(fix_row_q);
    ecc_o.slice = event_slice;
    ecc_o.syndrome = 8'(event_syndrome);
    ecc_o.half = fix_row_q[RowBits-1];
    ecc_o.pixel = PixelBits'(fix_row_q[RowBits-2-:PixelIdxBits]);
  end

  assign ecc_valid_o = fix_valid_q && (fix_kind_q != KindMaint) && (event_kind != EccNone);
  assign ecc_rmw_o   = fix_rmw;

  // Outstanding requests per half
  always_comb begin
    busy_o = queue_busy;
    if (read1_valid_q && (read1_kind_q == KindRmw)) begin
      busy_o[read1_row_q[RowBits-1]] = 1'b1;
    end
    if (syn_valid_q && (syn_kind_q == KindRmw)) begin
      busy_o[syn_row_q[RowBits-1]] = 1'b1;
    end
    if (fix_rmw) begin
      busy_o[fix_row_q[RowBits-1]] = 1'b1;
    end
    if (hold_valid_q) begin
      busy_o[hold_row_q[RowBits-1]] = 1'b1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < 2; lane++) begin : g_push_check
    for (genvar c = 0; c < CountersPerWord; c++) begin : g_counter
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       push_valid_i[lane] |-> int'(push_inc_i[lane][c]) <= int'(PushIncMax));
    end
  end

  // The registered compares of the head agree with the stage rows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid |-> head_match[0] == (head.row == syn_row_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid |-> head_match[1] == (head.row == fix_row_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid |-> head_match[2] == (head.row == hold_row_q));

  // Increments collected in the stages fit the delta field
  function automatic logic fits(delta_t a, entry_inc_t b);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < CountersPerWord; c++) begin
      ok &= int'(a[c]) + int'(b[c]) < (1 << DeltaBits);
    end
    return ok;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni) match_read1 |-> fits(
      read1_delta_q, head.inc
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) match_syn |-> fits(
      syn_delta_q, head.inc
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) match_fix |-> fits(
      fix_delta_q, head.inc
  ));

  // A word is in at most one stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {match_read1, match_syn, match_fix, match_hold}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(fix_rmw && hold_valid_q && (fix_row_q == hold_row_q)));

  // One user of the port per cycle, and the hold never loses its word
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hold_writing, read_go, clear_go, scan_go, maint_go}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict |-> !scan_first);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(absorb && fix_rmw));

  // The scan and the clear only touch a half that is drained
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_go && hold_valid_q |-> scan_row_i != hold_row_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_go && hold_valid_q |-> clear_row_i != hold_row_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {sram_req, sram_write, pop, busy_o}
  ));

  // Reference model of the word: saturating counters, overflow into the saturating clip
  typedef logic [CountersPerWord-1:0][7:0] amount_t;

  function automatic logic [DataBits-1:0] model_add_amount(logic [DataBits-1:0] word,
                                                          amount_t amount);
    logic [DataBits-1:0] result;
    longint clip;
    longint sum;
    result = word;
    clip = longint'(word[ClipLsb+:ClipBits]);
    for (int c = 0; c < CountersPerWord; c++) begin
      sum = longint'(word[c*CounterBits+:CounterBits]) + longint'(amount[c]);
      if (sum > longint'(CounterMax)) begin
        clip += sum - longint'(CounterMax);
        sum = longint'(CounterMax);
      end
      result[c*CounterBits+:CounterBits] = CounterBits'(sum);
    end
    if (clip > longint'(ClipMax)) begin
      clip = longint'(ClipMax);
    end
    result[ClipLsb+:ClipBits] = ClipBits'(clip);
    return result;
  endfunction

  function automatic logic [DataBits-1:0] model_add_delta(logic [DataBits-1:0] word,
                                                         delta_t delta);
    amount_t amount;
    for (int c = 0; c < CountersPerWord; c++) begin
      amount[c] = 8'(delta[c]);
    end
    return model_add_amount(word, amount);
  endfunction

  if (DeltaBits > 8) begin : gen_amount_check
    $error("a stage delta does not fit the model's 8-bit amount");
  end

  function automatic logic [DataBits-1:0] model_add(
      logic [DataBits-1:0] word, logic [CountersPerWord-1:0][IncBits-1:0] inc);
    return model_add_delta(word, widen(widen_push(inc)));
  endfunction

  function automatic longint word_total(logic [DataBits-1:0] word);
    longint total;
    total = longint'(word[ClipLsb+:ClipBits]);
    for (int c = 0; c < CountersPerWord; c++) begin
      total += longint'(word[c*CounterBits+:CounterBits]);
    end
    return total;
  endfunction

  // Tracked row, one per bank and seed. Its shadow starts at the first clear or scan write
  // of the row. A maintenance write, an injection or an ECC error met by an increment makes
  // the row's contents unknown until the next one.
  logic [RowBits-1:0] track_row;

  initial track_row = RowBits'($urandom);

  logic                                    track_push;
  logic [CountersPerWord-1:0][IncBits-1:0] track_inc;
  logic                                    track_zero;
  logic                                    track_lost;
  logic                                    track_known_q;
  logic [DataBits-1:0]                     track_shadow_q;
  longint                                  track_pushed_q;
  logic [2:0]                              track_scan_q;
  logic [2:0][DataBits-1:0]                track_expect_q;
  longint                                  track_expect_pushed_q[3];

  always_comb begin
    track_push = 1'b0;
    track_inc = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (push_valid_i[lane] && (push_row_i[lane] == track_row)) begin
        track_push = 1'b1;
        track_inc  = push_inc_i[lane];
      end
    end
  end

  assign track_zero = (clear_go && (clear_row_i == track_row))
      || (scan_go && scan_write_i && (scan_row_i == track_row));
  assign track_lost = (maint_go && maint_write_i && (maint_row_i == track_row))
      || (inject_hit && (sram_row == track_row))
      || (fix_rmw && (fix_row_q == track_row) && |(fix_uncorrectable | fix_address));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_known_q <= 1'b0;
      track_scan_q  <= '0;
    end else begin
      if (track_zero) begin
        track_known_q <= 1'b1;
      end else if (track_lost) begin
        track_known_q <= 1'b0;
      end
      track_scan_q <= {track_scan_q[1:0],
                       track_known_q && scan_go && !scan_write_i && (scan_row_i == track_row)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_zero) begin
      track_shadow_q <= '0;
      track_pushed_q <= 0;
    end else if (track_push) begin
      track_shadow_q <= model_add(track_shadow_q, track_inc);
      track_pushed_q <= track_pushed_q + longint'(track_inc[0]) + longint'(track_inc[1])
          + longint'(track_inc[2]) + longint'(track_inc[3]);
    end
    track_expect_q <= {track_expect_q[1:0], track_shadow_q};
    track_expect_pushed_q[0] <= track_pushed_q;
    track_expect_pushed_q[1] <= track_expect_pushed_q[0];
    track_expect_pushed_q[2] <= track_expect_pushed_q[1];
  end

  // A scan read of the tracked row sees every earlier increment, and its counters and clip
  // count add up to the increments pushed since the row was zeroed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   track_scan_q[2] && !scan_ret_error_o |->
                   scan_ret_valid_o && scan_ret_data_o == track_expect_q[2]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   track_scan_q[2] && !scan_ret_error_o
                   && scan_ret_data_o[ClipLsb+:ClipBits] != ClipMax[ClipBits-1:0] |->
                   word_total(scan_ret_data_o) == track_expect_pushed_q[2]);

  // Increments of the tracked row on their way (push stage, queue, read, syndrome and correct
  // stages) are exactly those pushed and not yet added into the word
  logic [CountersPerWord-1:0][7:0] track_waiting;
  logic [CountersPerWord-1:0][7:0] track_applied;
  logic [CountersPerWord-1:0][7:0] track_pending_q;

  always_comb begin
    for (int c = 0; c < CountersPerWord; c++) begin
      track_waiting[c] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (u_queue.stage_valid_q[lane] && (u_queue.stage_q[lane].row == track_row)) begin
          track_waiting[c] += 8'(u_queue.stage_q[lane].inc[c]);
        end
      end
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (u_queue.entry_valid_q[entry] && (u_queue.queue_q[entry].row == track_row)) begin
          track_waiting[c] += 8'(u_queue.queue_q[entry].inc[c]);
        end
      end
      if (read1_valid_q && (read1_kind_q == KindRmw) && (read1_row_q == track_row)) begin
        track_waiting[c] += 8'(read1_delta_q[c]);
      end
      if (syn_valid_q && (syn_kind_q == KindRmw) && (syn_row_q == track_row)) begin
        track_waiting[c] += 8'(syn_delta_q[c]);
      end
      if (fix_rmw && (fix_row_q == track_row)) begin
        track_waiting[c] += 8'(fix_delta_q[c]);
      end
      track_applied[c] = ((fix_rmw && (fix_row_q == track_row))
          || (absorb && (hold_row_q == track_row))) ? 8'(add_delta_in[c]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_pending_q <= '0;
    end else begin
      for (int c = 0; c < CountersPerWord; c++) begin
        track_pending_q[c] <= track_pending_q[c] - track_applied[c]
            + 8'(track_push ? track_inc[c] : '0);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) track_waiting == track_pending_q);

  // The stored or held word plus the increments on their way make up the shadow, and the
  // shadow's counters and clip count add up to the increments pushed. The stored word is
  // the last one the bank wrote to the row, so a fault hook in a macro does not change it.
  logic [DataBits-1:0] track_written_q;
  logic [DataBits-1:0] track_stored;

  always_ff @(posedge clk_i) begin
    if (sram_req && sram_write && (sram_row == track_row)) begin
      track_written_q <= write_word;
    end
  end

  assign track_stored = (hold_valid_q && (hold_row_q == track_row)) ? hold_word_q
      : track_written_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   track_known_q |->
                   track_shadow_q == model_add_amount(track_stored, track_pending_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   track_known_q
                   && track_shadow_q[ClipLsb+:ClipBits] != ClipMax[ClipBits-1:0] |->
                   word_total(track_shadow_q) == track_pushed_q);

  // The hold stage's add agrees with the word model
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fix_rmw || absorb |-> added == model_add_delta(add_word, add_delta_in));

  // Scan slot. The port schedule blocks reads three cycles before every slot in which the
  // scan may ask, so no eviction meets the slot and every scan access is granted within 16
  // cycles.
  logic [2:0] read_block_q;
  logic [4:0] scan_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_block_q <= '0;
      scan_wait_q  <= '0;
    end else begin
      read_block_q <= {read_block_q[1:0], read_block_i};
      if (scan_req_i && !scan_go) begin
        scan_wait_q <= scan_wait_q + 5'(!(&scan_wait_q));
      end else begin
        scan_wait_q <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_slot_i && scan_req_i |-> read_block_q[2]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_slot_i && scan_req_i |-> scan_grant_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_req_i && !scan_grant_o |-> scan_wait_q < 5'd15);

  // Maintenance slot. A request holds its row until it is granted, and one that was pending
  // through the whole guard before a slot wins that slot, so none waits 19 cycles.
  logic [3:0] maint_guard_q;
  logic [4:0] maint_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_guard_q <= '0;
      maint_wait_q  <= '0;
    end else begin
      maint_guard_q <= {maint_guard_q[2:0], maint_guard_i};
      if (maint_req_i && !maint_go) begin
        maint_wait_q <= maint_wait_q + 5'(!(&maint_wait_q));
      end else begin
        maint_wait_q <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_req_i && !maint_go |=> maint_req_i && $stable(maint_row_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_slot_i |-> maint_guard_q == 4'b1111 && !maint_guard_i && !scan_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_slot_i && maint_req_i && maint_wait_q >= 5'd4 |-> read_block_q[2]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_slot_i && maint_req_i && maint_wait_q >= 5'd4 |-> maint_grant_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   maint_req_i && !maint_grant_o |-> maint_wait_q < 5'd19);
`endif

endmodule

// Fine estimator: turns each pixel's two fine windows of half 1 into one record. Scan words
// fill one of two pixel buffers while bmb_fine_engine works on the other, and the arg-max,
// saturation and error flags of a pixel are gathered during the fill. Records leave in pixel
// order through a one-entry output register that waits for the result store, and after
// late_i they are offered as late, which the store takes at once. After a deadline the
// remaining pixels get deadline records and late scan words are dropped. An aborted frame
// reads no scan words and gets one sequence record per pixel, and a watchdog expiry gives up
// the pixel whose record is next, which then gets a watchdog record while the rest of its
// words are dropped.
module bmb_fine
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type ctx_t = bmb_pkg::ctx_t,
    parameter type win_entry_t = bmb_pkg::win_entry_t,
    parameter type rec_body_t = bmb_pkg::rec_body_t,
    parameter type res_t = bmb_pkg::res_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    // The channel structs carry fields for other units (tags, clip counts, other registers)
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl_i,

    // Context entries from the peak search
    input logic ctx_valid_i,
    input ctx_t ctx_i,

    // Window table read
    output logic       [PixelBits-1:0] win_pixel_o,
    input  win_entry_t                 win_i,

    // Frame control
    input  logic        start_i,
    input  frame_info_t frame_i,
    input  logic        deadline_i,
    input  logic        late_i,
    input  logic        watchdog_i,
    output logic        busy_o,
    output logic        progress_o,

    // Wrap sweep
    input logic [TsBits-1:0] timestamp_i,
    input logic              ts_sweep_i,

    // Context table window
    input  logic [PixelBits-1:0] ctx_rd_pixel_i,
    output ctx_t                 ctx_rd_o,

    // Fine words of half 1
    input  logic       scan_valid_i,
    input  scan_word_t scan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       scan_ready_o,

    // Records
    output logic res_valid_o,
    output res_t res_o,
    input  logic res_ready_i
);

  localparam int unsigned Pixels = Cfg.Pixels;
  localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg);
  localparam int unsigned PixelCountBits = PixelIdxBits + 1;
  localparam int unsigned Bins = Cfg.FineBins;
  localparam int unsigned BinBits = $clog2(Bins);
  localparam int unsigned CountBits = Cfg.CounterBits;
  localparam int unsigned WindowWords = Bins / CountersPerWord;
  localparam int unsigned FineWords = 2 * WindowWords;
  localparam int unsigned WordBits = $clog2(FineWords);
  localparam int unsigned WindowWordBits = WordBits - 1;
  localparam int unsigned BufferWidth = CountersPerWord * CountBits;
  localparam logic [CountBits-1:0] CountMax = '1;

  // Context table
  logic   [Pixels-1:0][AmbientBits-1:0] ctx_ambient_q;
  cause_e [Pixels-1:0]                  ctx_cause_q;
  logic   [Pixels-1:0]                  ctx_sat_q;
  logic   [Pixels-1:0][    TagBits-1:0] ctx_tag_q;
  logic   [Pixels-1:0][            1:0] ctx_win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_ambient_q <= '0;
      ctx_cause_q   <= {Pixels{CauseNone}};
      ctx_sat_q     <= '0;
      ctx_tag_q     <= '0;
      ctx_win_q     <= '0;
    end else if (ctx_valid_i) begin
      ctx_ambient_q[ctx_i.pixel[PixelIdxBits-1:0]] <= ctx_i.ambient;
      ctx_cause_q[ctx_i.pixel[PixelIdxBits-1:0]]   <= ctx_i.cause;
      ctx_sat_q[ctx_i.pixel[PixelIdxBits-1:0]]     <= ctx_i.saturated;
      ctx_tag_q[ctx_i.pixel[PixelIdxBits-1:0]]     <= ctx_i.tag;
      ctx_win_q[ctx_i.pixel[PixelIdxBits-1:0]]     <= ctx_i.win_valid;
    end
  end

  // Context window for the registers. The bases stay in the window table and read as zero.
  ctx_t                    ctx_rd_q;
  logic [PixelIdxBits-1:0] ctx_rd_idx;

  assign ctx_rd_idx = ctx_rd_pixel_i[PixelIdxBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_rd_q <= '0;
    end else begin
      ctx_rd_q       <= '0;
      ctx_rd_q.pixel <= ctx_rd_pixel_i;
      if ({1'b0, ctx_rd_pixel_i} < (PixelBits + 1)'(Pixels)) begin
        ctx_rd_q.tag       <= ctx_tag_q[ctx_rd_idx];
        ctx_rd_q.win_valid <= ctx_win_q[ctx_rd_idx];
        ctx_rd_q.ambient   <= ctx_ambient_q[ctx_rd_idx];
        ctx_rd_q.cause     <= ctx_cause_q[ctx_rd_idx];
        ctx_rd_q.saturated <= ctx_sat_q[ctx_rd_idx];
      end
    end
  end

  assign ctx_rd_o = ctx_rd_q;

  // Frame state. dead_q sends the remaining pixels with flush_cause_q and no estimation, and
  // late_q marks the rest of the frame's records as ones the result store may drop.
  logic        active_q;
  logic        dead_q;
  logic        late_q;
  logic        drop_q;
  cause_e      flush_cause_q;
  frame_info_t frame_q;
  frame_info_t frame_marked;
  logic        stale_start;
  logic        deadline;

  assign deadline = deadline_i && active_q && !dead_q;

  logic frame_aged;

  bmb_ts_age u_frame_age (
      .now_i (timestamp_i),
      .then_i(frame_q.timestamp),
      .aged_o(frame_aged)
  );

  always_comb begin
    frame_marked       = frame_q;
    frame_marked.stale = frame_q.stale || (ts_sweep_i && frame_aged);
  end

  assign stale_start = frame_i.stale || (ts_sweep_i && ts_aged(timestamp_i, frame_i.timestamp));

  // Watchdog: wd_q gives up the pixel whose record is next
  logic                                          wd_hit;
  logic                                          wd_q;
  logic                                          skip_now;
  logic                                          load_watchdog;
  logic                                          fill_on_engine;
  logic                                          fill_given_up;
  logic                                          fill_done;

  // Buffer state
  logic [               1:0]                     buf_full_q;
  logic [               1:0]                     buf_sat_q;
  logic [               1:0]                     buf_err_q;
  logic [               1:0][1:0][  BinBits-1:0] buf_peak_bin_q;
  logic [               1:0][1:0][CountBits-1:0] buf_peak_count_q;

  // Fill side
  logic                                          fill_buf_q;
  logic [PixelCountBits-1:0]                     fill_pixel_q;
  logic [      WordBits-1:0]                     fill_word_q;
  logic                                          accept;
  logic                                          take;
  logic                                          fill_last;

  assign scan_ready_o = drop_q || (active_q && !dead_q
                                   && (fill_pixel_q < PixelCountBits'(Pixels))
                                   && !buf_full_q[fill_buf_q]);
  assign accept = scan_valid_i && scan_ready_o;
  assign take = accept && !drop_q;
  assign fill_last = fill_word_q == WordBits'(FineWords - 1);

  // Staged word, written into its buffer in the next cycle
  logic                                      st_valid_q;
  logic                                      st_buf_q;
  logic [       WordBits-1:0]                st_word_q;
  logic [CountersPerWord-1:0][CountBits-1:0] st_count_q;
  logic                                      st_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_valid_q <= 1'b0;
      st_buf_q   <= 1'b0;
      st_word_q  <= '0;
      st_count_q <= '0;
      st_error_q <= 1'b0;
    end else begin
      st_valid_q <= take && !deadline && !start_i && !skip_now;
      if (take) begin
        st_buf_q   <= fill_buf_q;
        st_word_q  <= fill_word_q;
        st_error_q <= scan_i.error;
        for (int c = 0; c < CountersPerWord; c++) begin
          st_count_q[c] <= scan_i.count[c][CountBits-1:0];
        end
      end
    end
  end

  // Largest count of the staged word, lowest counter on ties
  logic [          1:0] best_low_idx;
  logic [          1:0] best_high_idx;
  logic [          1:0] best_idx;
  logic [CountBits-1:0] best_count;
  logic                 word_saturated;
  logic                 st_window;
  logic [  BinBits-1:0] st_bin;
  logic                 st_first;

  always_comb begin
    best_low_idx = (st_count_q[1] > st_count_q[0]) ? 2'd1 : 2'd0;
    best_high_idx = (st_count_q[3] > st_count_q[2]) ? 2'd3 : 2'd2;
    best_idx = (st_count_q[best_high_idx] > st_count_q[best_low_idx]) ? best_high_idx
                                                                       : best_low_idx;
    best_count = st_count_q[best_idx];
    word_saturated = 1'b0;
    for (int c = 0; c < CountersPerWord; c++) begin
      word_saturated |= (st_count_q[c] == CountMax);
    end
  end

  assign st_window = st_word_q[WordBits-1];
  assign st_bin = {st_word_q[WindowWordBits-1:0], best_idx};
  assign st_first = (st_word_q[WindowWordBits-1:0] == '0);

  // Engine side
  logic                         eng_buf_q;
  logic    [PixelCountBits-1:0] eng_pixel_q;
  logic                         eng_start;
  logic                         eng_flush;
  logic                         eng_idle;
  logic                         eng_done;
  logic                         eng_ack;
  return_t [               1:0] eng_ret;
  logic                         rd_en;
  logic                         rd_window;
  logic    [       BinBits-1:0] rd_bin;
  logic    [               1:0] rd_counter_q;
  logic    [     CountBits-1:0] rd_count;

  logic    [  PixelIdxBits-1:0] eng_idx;
  cause_e                       pixel_cause;
  logic    [               1:0] eng_win_valid;

  assign eng_idx = eng_pixel_q[PixelIdxBits-1:0];
  assign win_pixel_o = PixelBits'(eng_idx);

  always_comb begin
    if (ctx_cause_q[eng_idx] != CauseNone) begin
      pixel_cause = ctx_cause_q[eng_idx];
    end else if (buf_err_q[eng_buf_q]) begin
      pixel_cause = CauseEcc;
    end else begin
      pixel_cause = CauseNone;
    end
  end

  assign eng_win_valid = (pixel_cause == CauseNone) ? win_i.win_valid : 2'b00;
  assign eng_start = active_q && !dead_q && !wd_q && eng_idle && buf_full_q[eng_buf_q];
  assign eng_flush = deadline || start_i || wd_hit;

  bmb_fine_engine #(
      .Cfg(Cfg)
  ) u_engine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (eng_flush),
      .start_i     (eng_start),
      .ambient_i   (ctx_ambient_q[eng_idx]),
      .win_valid_i (eng_win_valid),
      .base_i      (win_i.base),
      .peak_bin_i  (buf_peak_bin_q[eng_buf_q]),
      .peak_count_i(buf_peak_count_q[eng_buf_q]),
      .offset_i    (ctrl_i.offset[eng_idx]),
      .fine_k_i    (ctrl_i.fine_k),
      .fine_scale_i(ctrl_i.fine_scale),
      .fine_span_i (ctrl_i.fine_span),
      .walk_i      (ctrl_i.walk),
      .rd_en_o     (rd_en),
      .rd_window_o (rd_window),
      .rd_bin_o    (rd_bin),
      .rd_count_i  (rd_count),
      .idle_o      (eng_idle),
      .done_o      (eng_done),
      .ret_o       (eng_ret),
      .ack_i       (eng_ack)
  );

  // Pixel buffers, one word of four counts per scan word
  logic [1:0][BufferWidth-1:0] buf_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic                write;
    logic                read;
    logic [WordBits-1:0] addr;

    assign write = st_valid_q && (st_buf_q == 1'(b));
    assign read  = rd_en && (eng_buf_q == 1'(b));
    assign addr  = write ? st_word_q : {rd_window, rd_bin[BinBits-1:2]};

    bmb_sram_sp #(
        .Depth(FineWords),
        .Width(BufferWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(st_count_q),
        .rdata_o(buf_rdata[b])
    );
  end

  logic [CountersPerWord-1:0][CountBits-1:0] rd_word;

  assign rd_word  = buf_rdata[eng_buf_q];
  assign rd_count = rd_word[rd_counter_q];

  // Output register
  logic                        res_valid_q;
  rec_body_t                   res_q;
  logic                        last_q;
  logic                        out_free;
  logic                        load_engine;
  logic                        load_deadline;
  rec_body_t                   record;

  assign out_free = !res_valid_q || res_ready_i;
  assign load_engine = active_q && !dead_q && !deadline && !wd_q && eng_done && out_free;
  assign load_deadline = active_q && dead_q && (eng_pixel_q < PixelCountBits'(Pixels)) && out_free;
  assign eng_ack = load_engine;

  // A word of the given-up pixel still being staged would mark its buffer full a cycle later,
  // so the watchdog record waits for it
  assign wd_hit = watchdog_i && active_q && !dead_q && (eng_pixel_q < PixelCountBits'(Pixels));
  assign fill_on_engine = fill_pixel_q == eng_pixel_q;
  assign load_watchdog = active_q && !dead_q && !deadline && wd_q && out_free
                       && (eng_pixel_q < PixelCountBits'(Pixels))
                       && !(st_valid_q && (st_buf_q == eng_buf_q));

  // Several pixels can be given up before the fill reaches them, so every word of a pixel
  // whose record is already loaded is dropped, not only the rest of the one being filled
  assign fill_given_up = fill_pixel_q < eng_pixel_q;
  assign skip_now = fill_given_up || (load_watchdog && fill_on_engine);

  // The last record can leave while given-up pixels' words still arrive, and those are then
  // dropped until the next start
  assign fill_done = (fill_pixel_q == PixelCountBits'(Pixels))
                   || (take && fill_last && (fill_pixel_q == PixelCountBits'(Pixels - 1)));

  always_comb begin
    record = '0;
    record.pixel = PixelBits'(eng_idx);
    record.frame = frame_q.frame;
    record.timestamp = frame_q.timestamp;
    record.status.degraded = frame_q.degraded;
    if (dead_q) begin
      record.status.cause = flush_cause_q;
    end else if (wd_q) begin
      record.status.cause = CauseWatchdog;
    end else begin
      record.status.cause = pixel_cause;
      record.status.saturated = ctx_sat_q[eng_idx] || buf_sat_q[eng_buf_q];
      if (pixel_cause == CauseNone) begin
        record.ret = eng_ret;
      end
    end
  end

  // Frame, fill and output control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      dead_q           <= 1'b0;
      late_q           <= 1'b0;
      drop_q           <= 1'b0;
      flush_cause_q    <= CauseDeadline;
      wd_q             <= 1'b0;
      frame_q          <= '0;
      fill_buf_q       <= 1'b0;
      fill_pixel_q     <= '0;
      fill_word_q      <= '0;
      buf_full_q       <= '0;
      buf_sat_q        <= '0;
      buf_err_q        <= '0;
      buf_peak_bin_q   <= '0;
      buf_peak_count_q <= '0;
      eng_buf_q        <= 1'b0;
      eng_pixel_q      <= '0;
      rd_counter_q     <= '0;
      res_valid_q      <= 1'b0;
      res_q            <= '0;
      last_q           <= 1'b0;
    end else begin
      if (rd_en) begin
        rd_counter_q <= rd_bin[1:0];
      end

      frame_q <= frame_marked;

      // Accepted words
      if (take) begin
        fill_word_q <= fill_word_q + 1'b1;
        if (fill_last) begin
          fill_buf_q   <= !fill_buf_q;
          fill_pixel_q <= fill_pixel_q + 1'b1;
        end
      end

      // Pixel statistics of the staged word
      if (st_valid_q) begin
        if (st_first || (best_count > buf_peak_count_q[st_buf_q][st_window])) begin
          buf_peak_bin_q[st_buf_q][st_window]   <= st_bin;
          buf_peak_count_q[st_buf_q][st_window] <= best_count;
        end
        if (st_word_q == '0) begin
          buf_sat_q[st_buf_q] <= word_saturated;
          buf_err_q[st_buf_q] <= st_error_q;
        end else begin
          buf_sat_q[st_buf_q] <= buf_sat_q[st_buf_q] || word_saturated;
          buf_err_q[st_buf_q] <= buf_err_q[st_buf_q] || st_error_q;
        end
        if (st_word_q == WordBits'(FineWords - 1)) begin
          buf_full_q[st_buf_q] <= 1'b1;
        end
      end

      // Records
      if (load_engine || load_deadline || load_watchdog) begin
        res_valid_q <= 1'b1;
        res_q       <= record;
        last_q      <= (eng_pixel_q == PixelCountBits'(Pixels - 1));
        eng_pixel_q <= eng_pixel_q + 1'b1;
      end else if (res_ready_i) begin
        res_valid_q <= 1'b0;
      end
      if (load_engine) begin
        buf_full_q[eng_buf_q] <= 1'b0;
        eng_buf_q             <= !eng_buf_q;
      end

      // Watchdog
      if (load_watchdog) begin
        buf_full_q[eng_buf_q] <= 1'b0;
        eng_buf_q             <= !eng_buf_q;
        wd_q                  <= wd_hit && (eng_pixel_q != PixelCountBits'(Pixels - 1));
      end else if (wd_hit) begin
        wd_q <= 1'b1;
      end else if (eng_pixel_q == PixelCountBits'(Pixels)) begin
        wd_q <= 1'b0;
      end
      if (res_valid_q && res_ready_i && last_q) begin
        active_q <= 1'b0;
        last_q   <= 1'b0;
        drop_q   <= drop_q || (!dead_q && !fill_done);
      end

      // Deadline: stop filling and estimating, the rest of the frame gets deadline records
      if (deadline) begin
        dead_q        <= 1'b1;
        drop_q        <= 1'b1;
        flush_cause_q <= CauseDeadline;
        wd_q          <= 1'b0;
        buf_full_q    <= '0;
      end
      if (late_i && active_q) begin
        late_q <= 1'b1;
      end

      // An aborted frame reads no scan words
      if (start_i) begin
        active_q      <= 1'b1;
        dead_q        <= frame_i.aborted;
        late_q        <= 1'b0;
        drop_q        <= 1'b0;
        flush_cause_q <= frame_i.aborted ? CauseSequence : CauseDeadline;
        wd_q          <= 1'b0;
        frame_q       <= frame_i;
        frame_q.stale <= stale_start;
        fill_buf_q    <= 1'b0;
        fill_pixel_q  <= '0;
        fill_word_q   <= '0;
        buf_full_q    <= '0;
        eng_buf_q     <= 1'b0;
        eng_pixel_q   <= '0;
        last_q        <= 1'b0;
      end
    end
  end

  // Every record in the output register belongs to frame_q, so it takes the frame's mark
  assign busy_o = active_q;
  assign progress_o = take || (res_valid_q && res_ready_i);
  assign res_valid_o = res_valid_q;
  assign res_o.body = res_q;
  assign res_o.stale = frame_marked.stale;
  assign res_o.late = late_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o.body
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i && res_o.stale |=> res_o.stale);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && !res_ready_i && res_o.late |=> res_o.late);
  // An aborted frame never reads the scan, and a given-up pixel is never estimated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q && frame_q.aborted |-> !scan_ready_o && dead_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_given_up |-> !st_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_watchdog |-> !buf_full_q[eng_buf_q]
                                                                          || !fill_on_engine);
  // The engine starts only on its own pixel's words
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_start |-> fill_pixel_q > eng_pixel_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctx_valid_i |-> {1'b0, ctx_i.pixel} < (PixelBits + 1)'(Pixels));
  // Words of half 1 come only while a frame is estimated, in pixel and word order
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_valid_i |-> active_q || drop_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take |-> scan_i.pixel == PixelBits'(fill_pixel_q)
                            && WordBits'(scan_i.word) == fill_word_q);
  // The engine only reads a full buffer and the fill only writes one that is not full
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_en |-> buf_full_q[eng_buf_q] && !(st_valid_q && st_buf_q == eng_buf_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_valid_q |-> !buf_full_q[st_buf_q]);
  // Records leave in pixel order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && res_ready_i && !last_q |=> !res_valid_o
                   || res_o.body.pixel == $past(
      res_o.body.pixel
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(busy_o) |-> $past(res_ready_i));
`endif

endmodule

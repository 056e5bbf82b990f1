// Unit testbench of bmb_accum on the macro models, checked against its own scoreboard

module tb_accum
  import bmb_pkg::*;
#(
    parameter int unsigned Build = 0
);

  localparam bmb_cfg_t Cfg = build_cfg(Build);
  localparam int Pixels = int'(Cfg.Pixels);
  localparam int Words = int'(words_per_pixel(Cfg));
  localparam int GroupBits = int'(word_bits(Cfg)) - 3;
  localparam int PixelIdx = int'(pixel_idx_bits(Cfg));
  localparam int RowBits = int'(row_bits(Cfg));
  localparam int FoldBits = int'(fold_bits(Cfg));
  localparam int DataBits = int'(data_bits(Cfg));
  localparam int Slices = int'(hist_slices(Cfg));
  localparam int SliceData = int'(hist_slice_data_bits(Cfg));
  localparam int SliceCheck = int'(hist_slice_check_bits(Cfg));
  localparam int CounterBits = int'(Cfg.CounterBits);
  localparam int RowsPerHalf = 1 << (RowBits - 1);
  localparam int SlotPeriod = 16;
  // Cycles from taking a maintenance request to its response, under any traffic
  localparam int MaintBound = 24;
  // Requests a lane of the ingress holds in front of the accumulator (skid buffer and FIFO)
  localparam int LaneDepth = 10;
  localparam int WaitLimit = 200_000;
  localparam longint WatchdogCycles = 4_000_000;

  `include "accum_sb.svh"

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Device under test
  logic        [Lanes-1:0] inc_valid = '0;
  inc_req_t    [Lanes-1:0] inc = '0;
  logic        [Lanes-1:0] inc_ready;
  logic        [      1:0] drain = '0;
  logic        [      1:0] busy;
  scan_cmd_t               scan_cmd = '0;
  logic                    scan_busy;
  logic                    scan_valid;
  scan_word_t              scan;
  logic                    scan_ready = 1'b1;
  logic                    clip_valid;
  clip_rpt_t               clip;
  clear_cmd_t              clear_cmd = '0;
  logic                    clear_busy;
  logic                    maint_valid = 1'b0;
  maint_req_t              maint_req = '0;
  logic                    maint_ready;
  logic                    maint_rsp_valid;
  maint_rsp_t              maint_rsp;
  inject_t                 inject = '0;
  logic                    inject_done;
  logic                    ecc_valid;
  ecc_evt_t                ecc;
  logic                    ecc_corrected;
  logic                    ecc_uncorrectable;
  accum_stat_t             stat;

  bmb_accum #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .inc_valid_i      (inc_valid),
      .inc_i            (inc),
      .inc_ready_o      (inc_ready),
      .drain_i          (drain),
      .busy_o           (busy),
      .scan_cmd_i       (scan_cmd),
      .scan_busy_o      (scan_busy),
      .scan_valid_o     (scan_valid),
      .scan_o           (scan),
      .scan_ready_i     (scan_ready),
      .clip_valid_o     (clip_valid),
      .clip_o           (clip),
      .clear_cmd_i      (clear_cmd),
      .clear_busy_o     (clear_busy),
      .maint_valid_i    (maint_valid),
      .maint_req_i      (maint_req),
      .maint_ready_o    (maint_ready),
      .maint_rsp_valid_o(maint_rsp_valid),
      .maint_rsp_o      (maint_rsp),
      .inject_i         (inject),
      .inject_done_o    (inject_done),
      .ecc_valid_o      (ecc_valid),
      .ecc_o            (ecc),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .stat_o           (stat)
  );

  // Checking
  accum_sb sb;
  int      errors = 0;
  longint  cycle = 0;

  // Maintenance takes and answers as the port shows them
  int         maint_takes = 0;
  int         maint_answers = 0;
  longint     maint_take_cycle = 0;
  longint     maint_answer_cycle = 0;
  maint_rsp_t maint_answer;

  // A mutation run needs only the verdict, so +stop_on_error ends the run at the first error
  bit stop_on_error = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, message);
    if (stop_on_error) begin
      $display("TB_ACCUM FAIL build %0d, stopped at the first error", Build);
      $fatal(1);
    end
  endfunction

  // Bank and row from the specification, with the hash table written out here
  localparam int HashTable[8] = '{0, 1, 3, 6, 7, 4, 5, 2};

  function automatic int tb_bank(int pixel, int word);
    int group = (word >> 3) & 7;
    int mixed = HashTable[group^(pixel&7)] ^ ((pixel >> 3) & 7) ^ (((pixel >> 6) & 1) * 5);
    return (word & 7) ^ mixed;
  endfunction

  function automatic int tb_row(bit half, int pixel, int word);
    return (int'(half) << (RowBits - 1)) | (pixel << GroupBits) | (word >> 3);
  endfunction

  function automatic void tb_word_at(int bank, int row, output bit half, output int pixel,
                                     output int word);
    int group = row & ((1 << GroupBits) - 1);
    half  = 1'(row >> (RowBits - 1));
    pixel = (row >> GroupBits) & ((1 << PixelIdx) - 1);
    word  = group * 8 + (bank ^ tb_bank(pixel, group * 8));
  endfunction

  // Hsiao columns: weight 3 first, then 5 and so on, ascending within a weight
  int hsiao_columns[SliceData+FoldBits];

  function automatic int tb_column(int index);
    int found = 0;
    for (int weight = 3; weight <= SliceCheck; weight += 2) begin
      for (int value = 0; value < (1 << SliceCheck); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return value;
          found++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int tb_check(logic [63:0] slice_data, int fold);
    int check = 0;
    for (int i = 0; i < SliceData; i++) if (slice_data[i]) check ^= hsiao_columns[i];
    for (int j = 0; j < FoldBits; j++) if (fold[j]) check ^= hsiao_columns[SliceData+j];
    return check;
  endfunction

  function automatic logic [MaintDataBits-1:0] pack_word(accum_sb::word_t value);
    logic [MaintDataBits-1:0] data = '0;
    for (int c = 0; c < CountersPerWord; c++) begin
      for (int i = 0; i < CounterBits; i++) data[c*CounterBits+i] = value.count[c][i];
    end
    for (int i = 0; i < ClipBits; i++) data[CountersPerWord*CounterBits+i] = value.clip[i];
    return data;
  endfunction

  function automatic logic [63:0] slice_of(logic [MaintDataBits-1:0] data, int slice);
    logic [63:0] bits = '0;
    for (int i = 0; i < SliceData; i++) begin
      if (slice * SliceData + i < DataBits) bits[i] = data[slice*SliceData+i];
    end
    return bits;
  endfunction

  // Fault hooks of the macro models, one agent per bank and column
  typedef enum int {
    FaultFlip,
    FaultStick,
    FaultRelease
  } fault_e;

  fault_e fault_op;
  int     fault_bank;
  int     fault_col;
  int     fault_row;
  int     fault_bit;
  int     fault_value;
  bit     fault_req = 0;
  bit     fault_ack = 0;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_fault
    for (genvar col = 0; col < Slices; col++) begin : g_col
      always @(negedge clk) begin
        if (fault_req && !fault_ack && fault_bank == bank && fault_col == col) begin
          case (fault_op)
            FaultFlip:
            dut.g_bank[bank].u_bank.u_sram.g_col.u_macro[col].flip_bit(fault_row, fault_bit);
            FaultStick:
            dut.g_bank[bank].u_bank.u_sram.g_col.u_macro[col].stick_addr(fault_bit, fault_value[0]);
            default: dut.g_bank[bank].u_bank.u_sram.g_col.u_macro[col].clear_faults();
          endcase
          fault_ack = 1;
        end
      end
    end
  end

  task automatic fault(fault_e op, int bank, int col, int row, int bit_index, int value);
    fault_op = op;
    fault_bank = bank;
    fault_col = col;
    fault_row = row;
    fault_bit = bit_index;
    fault_value = value;
    fault_req = 1;
    wait (fault_ack);
    fault_req = 0;
    fault_ack = 0;
    @(posedge clk);
  endtask

  // Port activity of each bank
  logic [Banks-1:0]              bank_read;
  logic [Banks-1:0][RowBits-1:0] bank_row;
  logic [Banks-1:0]              bank_scan_req;
  logic [Banks-1:0]              bank_scan_grant;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_probe
    assign bank_read[bank] = dut.g_bank[bank].u_bank.sram_req
        && !dut.g_bank[bank].u_bank.sram_write;
    assign bank_row[bank] = dut.g_bank[bank].u_bank.sram_row;
    assign bank_scan_req[bank] = dut.scan_req[bank];
    assign bank_scan_grant[bank] = dut.scan_grant[bank];
  end

  // Stimulus streams, two lanes per cycle
  typedef enum int {
    StreamOff,
    StreamRandom,
    StreamOneBin,
    StreamPixels,
    StreamStride,
    StreamSameWord,
    StreamBank,
    StreamRetro,
    StreamList
  } stream_e;

  stream_e  stream_mode = StreamOff;
  int       stream_pairs = 0;
  int       stream_half = 0;
  int       stream_pixel = 0;
  int       stream_word = 0;
  int       stream_counter = 0;
  int       stream_stride = 1;
  int       stream_step = 0;
  inc_req_t list_q                  [    $];
  int       bank_pixels             [    $];
  int       bank_words              [    $];
  int       hot_pixel = 0;
  int       hot_word = 0;
  int       hot_counter = 0;
  int       hot_bank = 0;
  int       hot_row = 0;

  // Lane queues of the ingress, modelled with their depth: an event that finds its lane
  // full is dropped there and never reaches the accumulator
  inc_req_t lane_queue              [Lanes] [$];

  // Stream statistics
  int       max_queue = 0;
  bit       ready_low = 0;
  longint   accepted = 0;
  longint   reads = 0;
  int       scan_wait               [Banks];
  int       max_scan_wait = 0;
  int       max_backlog = 0;
  longint   drops = 0;
  // Only the one-bank stream, which asks more of one port than it has, may drop
  bit       drops_allowed = 0;
  longint   unplanned_drops = 0;
  longint   reported_drops = 0;
  int       low_run                 [Lanes];
  int       max_low_run = 0;
  longint   hot_reads = 0;
  longint   merges = 0;
  int       max_hot_entries = 0;

  function automatic inc_req_t make_req(int half, int pixel, int word, int counter);
    inc_req_t request = '0;
    request.half = 1'(half);
    request.pixel = PixelBits'(pixel);
    request.word = WordMaxBits'(word);
    request.counter = 2'(counter);
    request.tag = 2'($urandom);
    return request;
  endfunction

  function automatic int pick_half();
    return (stream_half == 2) ? int'($urandom % 2) : stream_half;
  endfunction

  // Three events in four hit one bin of one pixel, the rest are spread over the half
  function automatic inc_req_t retro_event();
    if ($urandom % 4 != 0) return make_req(stream_half, hot_pixel, hot_word, hot_counter);
    return make_req(stream_half, $urandom % Pixels, $urandom % Words, $urandom % 4);
  endfunction

  function automatic void next_pair(output inc_req_t first, output inc_req_t second,
                                    output bit first_valid, output bit second_valid);
    int pixel;
    int word;
    int index;
    first_valid = 1;
    second_valid = 1;
    first = '0;
    second = '0;
    case (stream_mode)
      StreamRandom: begin
        first  = make_req(pick_half(), $urandom % Pixels, $urandom % Words, $urandom % 4);
        second = make_req(pick_half(), $urandom % Pixels, $urandom % Words, $urandom % 4);
      end
      StreamOneBin: begin
        first  = make_req(stream_half, stream_pixel, stream_word, stream_counter);
        second = first;
      end
      StreamPixels: begin
        first = make_req(stream_half, (2 * stream_step) % Pixels, stream_word, stream_counter);
        second = make_req(stream_half, (2 * stream_step + 1) % Pixels, stream_word, stream_counter);
      end
      StreamStride: begin
        first = make_req(stream_half, stream_pixel, (2 * stream_step * stream_stride) % Words,
                         $urandom % 4);
        second = make_req(stream_half, stream_pixel,
                          ((2 * stream_step + 1) * stream_stride) % Words, $urandom % 4);
      end
      StreamSameWord: begin
        pixel  = $urandom % Pixels;
        word   = $urandom % Words;
        first  = make_req(pick_half(), pixel, word, $urandom % 4);
        second = make_req(first.half, pixel, word, $urandom % 4);
      end
      StreamBank: begin
        index  = (2 * stream_step) % bank_pixels.size();
        first  = make_req(stream_half, bank_pixels[index], bank_words[index], $urandom % 4);
        index  = (index + 1) % bank_pixels.size();
        second = make_req(stream_half, bank_pixels[index], bank_words[index], $urandom % 4);
      end
      StreamRetro: begin
        first  = retro_event();
        second = retro_event();
      end
      StreamList: begin
        first = list_q.pop_front();
        second_valid = 0;
      end
      default: begin
        first_valid  = 0;
        second_valid = 0;
      end
    endcase
    stream_step++;
  endfunction

  // Requests merged into waiting queue entries, and the entries holding the hot word
  for (genvar bank = 0; bank < Banks; bank++) begin : g_merge_probe
    always @(posedge clk) begin
      int hot_entries;
      if (rst_n) begin
        merges += $countones(dut.g_bank[bank].u_bank.u_queue.merge_hit);
        if (stream_mode == StreamRetro && bank == hot_bank) begin
          hot_entries = 0;
          foreach (dut.g_bank[bank].u_bank.u_queue.entry_valid_q[entry]) begin
            if (dut.g_bank[bank].u_bank.u_queue.entry_valid_q[entry]
                && int'(dut.g_bank[bank].u_bank.u_queue.queue_q[entry].row) == hot_row)
              hot_entries++;
          end
          if (hot_entries > max_hot_entries) max_hot_entries = hot_entries;
        end
      end
    end
  end

  // Scan checking
  bit     scan_checking = 0;
  bit     scan_half = 0;
  int     scan_words = 0;
  bit     scan_bad_run = 0;
  longint scan_clip_sum = 0;
  bit     scan_backpressure = 0;
  bit     scan_stop_sent = 0;
  bit     scan_stopped = 0;
  // Hold scan_ready low once the stop is due, so that a word waits at the output
  bit     scan_hold_at_stop = 0;
  int     scan_stop_at = 0;
  int     stops_with_word_waiting = 0;
  int     clip_pixel_q          [$];
  longint clip_sum_q            [$];
  // Loss reports expected from the empty engine, per pixel in half order
  longint empty_expect          [int][$];
  bit     empty_checking = 0;

  function automatic void check_scan_word(scan_word_t word_out);
    int pixel = scan_words / Words;
    int word = scan_words % Words;
    accum_sb::word_t expected;
    bit bad;
    if (!scan_checking) begin
      fail("scan word outside a scan");
      return;
    end
    if (word_out.half != scan_half || word_out.pixel != PixelBits'(pixel)
        || word_out.word != WordMaxBits'(word) || word_out.last != (word == Words - 1)) begin
      fail($sformatf(
           "scan order: got half %0d pixel %0d word %0d last %0d, expected %0d/%0d/%0d",
           word_out.half,
           word_out.pixel,
           word_out.word,
           word_out.last,
           scan_half,
           pixel,
           word
           ));
    end
    expected = sb.get(scan_half, pixel, word);
    bad = sb.is_scan_bad(scan_half, pixel, word);
    scan_bad_run |= bad;
    if (word_out.error != (sb.error_bit[scan_half][pixel] || scan_bad_run)) begin
      fail($sformatf(
           "scan error flag %0d for half %0d pixel %0d word %0d",
           word_out.error,
           scan_half,
           pixel,
           word
           ));
    end
    if (bad && sb.scan_read.exists(accum_sb::key(scan_half, pixel, word))) begin
      expected = sb.scan_read[accum_sb::key(scan_half, pixel, word)];
    end
    if (!bad || sb.scan_read.exists(accum_sb::key(scan_half, pixel, word))) begin
      for (int c = 0; c < CountersPerWord; c++) begin
        if (word_out.count[c] != 16'(expected.count[c])) begin
          fail($sformatf(
               "half %0d pixel %0d word %0d counter %0d: got %0d, expected %0d",
               scan_half,
               pixel,
               word,
               c,
               word_out.count[c],
               expected.count[c]
               ));
        end
      end
      if (word_out.clip != ClipBits'(expected.clip)) begin
        fail($sformatf(
             "half %0d pixel %0d word %0d clip: got %0d, expected %0d",
             scan_half,
             pixel,
             word,
             word_out.clip,
             expected.clip
             ));
      end
    end
    if (!bad) scan_clip_sum += expected.clip;
    sb.zero(scan_half, pixel, word);
    scan_words++;
    if (word == Words - 1) begin
      clip_pixel_q.push_back(pixel);
      clip_sum_q.push_back(scan_clip_sum);
      sb.error_bit[scan_half][pixel] = 0;
      scan_bad_run = 0;
      scan_clip_sum = 0;
    end
  endfunction

  // At a stop, the pixel in progress is reported with the clip counts of its clean words handed
  // out so far plus counters and clip count of its clean words not handed out, and every
  // later pixel with counters and clip counts of all its clean words. Words the scan reads
  // with an uncorrectable or address error add nothing.
  function automatic void expect_loss_reports();
    int first_pixel = scan_words / Words;
    int first_word = scan_words % Words;
    for (int pixel = first_pixel; pixel < Pixels; pixel++) begin
      longint sum = (pixel == first_pixel) ? scan_clip_sum : 0;
      for (int word = (pixel == first_pixel) ? first_word : 0; word < Words; word++) begin
        accum_sb::word_t value = sb.get(scan_half, pixel, word);
        if (sb.is_scan_bad(scan_half, pixel, word)) continue;
        foreach (value.count[c]) sum += value.count[c];
        sum += value.clip;
      end
      clip_pixel_q.push_back(pixel);
      clip_sum_q.push_back(sum);
    end
    scan_clip_sum = 0;
  endfunction

  function automatic void check_clip(clip_rpt_t report);
    int pixel;
    longint sum;
    if (clip_pixel_q.size() == 0) begin
      fail($sformatf("unexpected clip report for pixel %0d", report.pixel));
      return;
    end
    pixel = clip_pixel_q.pop_front();
    sum   = clip_sum_q.pop_front();
    if (report.pixel != PixelBits'(pixel)) begin
      fail($sformatf("clip report for pixel %0d, expected %0d", report.pixel, pixel));
    end
    if (report.count != ClipSumBits'(sum)) begin
      fail($sformatf("clip report of pixel %0d: got %0d, expected %0d", pixel, report.count, sum));
    end
  endfunction

  // ECC events seen on the log port, with the kind flags of their cycle
  ecc_evt_t ecc_log[$];
  logic [1:0] ecc_flag_log[$];

  // An event of this kind, address and slice, with the half and pixel of its row
  function automatic bit logged(ecc_kind_e kind, int bank, int row, int slice);
    bit half = 1'(row >> (RowBits - 1));
    int pixel = (row >> GroupBits) & ((1 << PixelIdx) - 1);
    foreach (ecc_log[index]) begin
      if (ecc_log[index].kind == kind && ecc_log[index].bank == BankBits'(bank)
          && ecc_log[index].row == RowMaxBits'(row) && ecc_log[index].slice == 2'(slice)
          && ecc_log[index].half == half && ecc_log[index].pixel == PixelBits'(pixel))
        return 1;
    end
    return 0;
  endfunction

  // Driver and monitor
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("TB_ACCUM FAIL cycle watchdog expired at %0d cycles", cycle);
      $fatal(1);
    end
    if (rst_n) begin
      int occupancy[Lanes];
      inc_req_t offer[Lanes];
      bit offer_valid[Lanes];
      for (int lane = 0; lane < Lanes; lane++) begin
        occupancy[lane] = lane_queue[lane].size();
        if (inc_valid[lane]) begin
          if (inc_ready[lane]) begin
            sb.add(inc[lane].half, int'(inc[lane].pixel), int'(inc[lane].word),
                   int'(inc[lane].counter));
            accepted++;
            void'(lane_queue[lane].pop_front());
            low_run[lane] = 0;
          end else begin
            ready_low = 1;
            low_run[lane]++;
            if (low_run[lane] > max_low_run) max_low_run = low_run[lane];
          end
        end else begin
          low_run[lane] = 0;
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (int'(dut.queue_count[bank]) > max_queue) max_queue = int'(dut.queue_count[bank]);
        if (bank_read[bank]) reads++;
        if (stream_mode == StreamRetro && bank == hot_bank && bank_read[bank]
            && int'(bank_row[bank]) == hot_row)
          hot_reads++;
        if (bank_scan_req[bank] && !bank_scan_grant[bank]) begin
          scan_wait[bank]++;
          if (scan_wait[bank] > max_scan_wait) max_scan_wait = scan_wait[bank];
        end else begin
          scan_wait[bank] = 0;
        end
      end

      if (scan_valid && scan_stopped) fail("scan word delivered after stop");
      if (scan_valid && scan_ready) check_scan_word(scan);
      if (scan_cmd.stop && scan_checking && !scan_stopped) begin
        scan_stopped = 1;
        if (dut.u_scan.out_valid_q) stops_with_word_waiting++;
        expect_loss_reports();
      end
      if (clip_valid) begin
        if (empty_checking && empty_expect.exists(int'(clip.pixel))
            && !(clip_pixel_q.size() != 0 && clip_pixel_q[0] == int'(clip.pixel)
                 && clip_sum_q[0] == longint'(clip.count)))
          check_empty_report(clip);
        else check_clip(clip);
      end
      if (ecc_valid) begin
        ecc_log.push_back(ecc);
        ecc_flag_log.push_back({ecc_corrected, ecc_uncorrectable});
      end else if (ecc_corrected || ecc_uncorrectable) begin
        fail("ECC kind flag without an event on the log port");
      end
      if (maint_valid && maint_ready) begin
        maint_takes++;
        maint_take_cycle = cycle;
      end
      if (maint_rsp_valid) begin
        if (maint_answers >= maint_takes) fail("maintenance response without a request");
        maint_answers++;
        maint_answer_cycle = cycle;
        maint_answer = maint_rsp;
      end

      // New events join their lane queue, which had no room if it was full at the start of
      // the cycle, as in the ingress whose skid buffer ready is registered
      if (stream_mode != StreamOff && stream_pairs > 0) begin
        next_pair(offer[0], offer[1], offer_valid[0], offer_valid[1]);
        stream_pairs--;
        if (stream_mode == StreamList && list_q.size() == 0) stream_pairs = 0;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (offer_valid[lane]) begin
            if (occupancy[lane] >= LaneDepth) begin
              drops++;
              if (!drops_allowed) unplanned_drops++;
            end else begin
              lane_queue[lane].push_back(offer[lane]);
            end
          end
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_queue[lane].size() > max_backlog) max_backlog = lane_queue[lane].size();
        inc_valid[lane] <= lane_queue[lane].size() != 0;
        inc[lane] <= (lane_queue[lane].size() != 0) ? lane_queue[lane][0] : '0;
      end
      if (scan_hold_at_stop && scan_words >= scan_stop_at) scan_ready <= 1'b0;
      else scan_ready <= scan_backpressure ? ($urandom % 2 == 0) : 1'b1;
    end
  end

  // Sequences
  // Every word of one bank, over all pixels, for the one-bank stream
  function automatic void set_bank_words(int bank);
    bank_pixels.delete();
    bank_words.delete();
    for (int pixel = 0; pixel < Pixels; pixel++) begin
      for (int group = 0; group < Words / 8; group++) begin
        bank_pixels.push_back(pixel);
        bank_words.push_back(group * 8 + (bank ^ tb_bank(pixel, group * 8)));
      end
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_stream_done();
    int waited = 0;
    while (stream_pairs > 0 || lane_queue[0].size() != 0 || lane_queue[1].size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * WaitLimit) begin
        $display("TB_ACCUM FAIL watchdog: stream did not finish");
        $fatal(1);
      end
    end
    stream_mode = StreamOff;
    @(posedge clk);
  endtask

  task automatic reset_stats();
    max_queue = 0;
    ready_low = 0;
    reads = 0;
    max_scan_wait = 0;
    max_backlog = 0;
    drops = 0;
    max_low_run = 0;
    hot_reads = 0;
    merges = 0;
    max_hot_entries = 0;
  endtask

  task automatic run_stream(stream_e mode, int pairs);
    stream_step  = 0;
    stream_pairs = pairs;
    stream_mode  = mode;
    wait_stream_done();
  endtask

  task automatic drain_halves(logic [1:0] halves);
    int waited = 0;
    drain <= halves;
    wait_cycles(2);
    while ((busy & halves) != 0) begin
      @(posedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $display("TB_ACCUM FAIL watchdog: drain did not finish");
        $fatal(1);
      end
    end
    drain <= '0;
    @(posedge clk);
  endtask

  task automatic clear_halves(logic [1:0] halves, output int cycles);
    clear_cmd <= '{start: 1'b1, empty: 1'b0, halves: halves};
    @(posedge clk);
    clear_cmd <= '0;
    cycles = 1;
    @(posedge clk);
    while (clear_busy) begin
      @(posedge clk);
      cycles++;
      if (cycles > WaitLimit) begin
        $display("TB_ACCUM FAIL watchdog: clear did not finish");
        $fatal(1);
      end
    end
    for (int half = 0; half < 2; half++) begin
      if (halves[half]) sb.clear_half(1'(half), Pixels, Words);
    end
  endtask

  // Scan a half and check every word and report; stop_after >= 0 stops after that many words,
  // and start_stopped empties the half as after an abort
  task automatic run_scan(bit half, bit backpressure, int stop_after, output int cycles,
                          input bit start_stopped = 1'b0);
    scan_half = half;
    scan_words = 0;
    scan_bad_run = 0;
    scan_clip_sum = 0;
    scan_stopped = 0;
    scan_stop_sent = 0;
    scan_checking = 1;
    scan_backpressure = backpressure;
    scan_stop_at = stop_after;
    scan_cmd <= '{start: 1'b1, half: half, stop: start_stopped};
    scan_stop_sent = start_stopped;
    @(posedge clk);
    scan_cmd <= '0;
    cycles = 1;
    @(posedge clk);
    while (scan_busy) begin
      if (stop_after >= 0 && scan_words >= stop_after && !scan_stop_sent) begin
        scan_cmd <= '{start: 1'b0, half: 1'b0, stop: 1'b1};
        scan_stop_sent = 1;
      end else begin
        scan_cmd <= '0;
      end
      @(posedge clk);
      cycles++;
      if (cycles > WaitLimit * 4) begin
        $display("TB_ACCUM FAIL watchdog: scan did not finish");
        $fatal(1);
      end
    end
    scan_cmd <= '0;
    wait_cycles(4);
    scan_backpressure = 0;
    scan_hold_at_stop = 0;
    if (start_stopped && scan_words != 0) fail("a scan started stopped delivered words");
    if (stop_after < 0 && !start_stopped && scan_words != Pixels * Words) begin
      fail($sformatf("scan delivered %0d words, expected %0d", scan_words, Pixels * Words));
    end
    if (clip_pixel_q.size() != 0) fail($sformatf("%0d clip reports missing", clip_pixel_q.size()));
    clip_pixel_q.delete();
    clip_sum_q.delete();
    // Whatever a stopped scan did not deliver it still cleared
    if (stop_after >= 0 || start_stopped) sb.clear_half(half, Pixels, Words);
    scan_checking = 0;
    scan_stopped  = 0;
  endtask

  int max_maint_latency = 0;

  task automatic maint_access(bit write, bit raw, int bank, int row, logic [MaintDataBits-1:0] data,
                              logic [MaintSlicesMax-1:0][7:0] check, output maint_rsp_t rsp);
    int waited = 0;
    maint_valid <= 1'b1;
    maint_req <= '{
        write: write,
        raw: raw,
        bank: BankBits'(bank),
        row: RowMaxBits'(row),
        data: data,
        check: check
    };
    do begin
      @(posedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $display("TB_ACCUM FAIL watchdog: maintenance request not taken");
        $fatal(1);
      end
    end while (!maint_ready);
    maint_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $display("TB_ACCUM FAIL watchdog: maintenance response missing");
        $fatal(1);
      end
    end while (!maint_rsp_valid);
    rsp = maint_rsp;
    if (waited > max_maint_latency) max_maint_latency = waited;
    if (waited > MaintBound) begin
      fail($sformatf("maintenance response after %0d cycles, bound %0d", waited, MaintBound));
    end
  endtask

  task automatic maint_write_word(int bank, int row, logic [MaintDataBits-1:0] data);
    maint_rsp_t rsp;
    maint_access(1, 0, bank, row, data, '0, rsp);
  endtask

  function automatic void report(string name, int errors_before, string detail);
    if (unplanned_drops != reported_drops) begin
      fail($sformatf("%s: %0d events dropped", name, unplanned_drops - reported_drops));
      reported_drops = unplanned_drops;
    end
    $display("%-26s %s  %s", name, (errors == errors_before) ? "PASS" : "FAIL", detail);
  endfunction

  function automatic string yes_no(bit value);
    string text = value ? "yes" : "no";
    return text;
  endfunction

  function automatic string stream_note();
    string low = yes_no(ready_low);
    return $sformatf(
        "max queue %0d, ready low %s, backlog %0d, drops %0d", max_queue, low, max_backlog, drops
    );
  endfunction

  // Events lost at a full lane queue of the ingress
  function automatic void check_drops(string name);
    if (drops != 0) fail($sformatf("%s: %0d events dropped at a full lane queue", name, drops));
    reported_drops = unplanned_drops;
  endfunction

  // Tests
  task automatic test_clear_after_reset();
    int first_error = errors;
    int clear_cycles;
    int scan0;
    int scan1;
    accum_stat_t stat_before;
    clear_halves(2'b11, clear_cycles);
    if (clear_cycles > 2 * RowsPerHalf + 4) begin
      fail($sformatf(
           "clearing both halves took %0d cycles, limit %0d", clear_cycles, 2 * RowsPerHalf + 4));
    end
    stat_before = stat;
    run_scan(0, 0, -1, scan0);
    run_scan(1, 0, -1, scan1);
    if (stat != stat_before) fail("ECC events on freshly cleared halves");
    if (scan0 > Pixels * Words + 32) begin
      fail($sformatf("scan of %0d words took %0d cycles", Pixels * Words, scan0));
    end
    report("clear after reset", first_error, $sformatf(
           "clear %0d cycles, scan %0d and %0d cycles for %0d words",
           clear_cycles,
           scan0,
           scan1,
           Pixels * Words
           ));
  endtask

  task automatic test_random();
    int first_error = errors;
    int scan_cycles;
    reset_stats();
    stream_half = 2;
    run_stream(StreamRandom, 8000);
    drain_halves(2'b11);
    check_drops("random traffic");
    report("random traffic", first_error, stream_note());
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 1, -1, scan_cycles);
    report("random traffic scans", first_error, "half 1 with random scan_ready");
  endtask

  task automatic structured(string name, stream_e mode, int pairs, bit half);
    int first_error = errors;
    int scan_cycles;
    longint stream_reads;
    reset_stats();
    stream_half = half;
    run_stream(mode, pairs);
    drain_halves(2'b11);
    stream_reads = reads;
    if (ready_low) fail($sformatf("%s: a lane saw ready low", name));
    check_drops(name);
    run_scan(half, 0, -1, scan_cycles);
    report(name, first_error, $sformatf(
           "%s, %0d SRAM reads for %0d pairs", stream_note(), stream_reads, pairs));
  endtask

  task automatic test_one_bin();
    stream_pixel = Pixels - 3;
    stream_word = Words / 2 + 1;
    stream_counter = 2;
    structured("every event in one bin", StreamOneBin, 3000, 0);
  endtask

  task automatic test_strides();
    int first_error = errors;
    int scan_cycles;
    int worst = 0;
    string low_strides = "";
    stream_half = 1;
    for (int stride = 1; stride <= 64; stride++) begin
      reset_stats();
      stream_pixel  = stride % Pixels;
      stream_stride = stride;
      run_stream(StreamStride, 200);
      check_drops($sformatf("stride %0d", stride));
      if (max_queue > worst) worst = max_queue;
      if (ready_low) low_strides = {low_strides, $sformatf(" %0d", stride)};
    end
    drain_halves(2'b11);
    if (low_strides != "") fail($sformatf("ready low at strides%s", low_strides));
    run_scan(1, 0, -1, scan_cycles);
    report("word strides 1 to 64", first_error, $sformatf(
           "max queue %0d, ready low %s", worst, yes_no(low_strides != "")));
  endtask

  // Counters saturate and the clip count takes the rest; one word starts near clip saturation
  task automatic test_saturation();
    int first_error = errors;
    int scan_cycles;
    int max_count = (1 << CounterBits) - 1;
    accum_sb::word_t preset;
    int pixel = 1;
    int word = Words - 2;
    reset_stats();
    stream_half = 1;
    stream_pixel = 2;
    stream_word = 7;
    stream_counter = 3;
    run_stream(StreamOneBin, max_count / 2 + 700);

    // Same word, two counters
    stream_word = 8;
    stream_mode = StreamList;
    for (int event_index = 0; event_index < 2 * max_count + 300; event_index++) begin
      list_q.push_back(make_req(1, 2, 8, event_index % 2));
    end
    run_stream(StreamList, 1 << 30);

    // Clip count at its maximum
    foreach (preset.count[c]) preset.count[c] = max_count - c;
    preset.clip = (1 << ClipBits) - 3;
    maint_write_word(tb_bank(pixel, word), tb_row(1, pixel, word), pack_word(preset));
    sb.set(1, pixel, word, preset);
    for (int event_index = 0; event_index < 12; event_index++) begin
      list_q.push_back(make_req(1, pixel, word, event_index % 4));
    end
    run_stream(StreamList, 1 << 30);
    drain_halves(2'b11);
    if (sb.get(1, pixel, word).clip != (1 << ClipBits) - 1) fail("scoreboard clip not saturated");
    run_scan(1, 0, -1, scan_cycles);
    report("saturation and clip", first_error, $sformatf(
           "counter max %0d, clip max %0d", max_count, (1 << ClipBits) - 1));
  endtask

  // The retroreflector's bin, in half 0
  function automatic void set_hot_word();
    hot_pixel = Pixels / 3;
    hot_word = Words / 4 + 3;
    hot_counter = 1;
    hot_bank = tb_bank(hot_pixel, hot_word);
    hot_row = tb_row(0, hot_pixel, hot_word);
  endfunction

  // A saturating retroreflector: a whole coarse phase at two events per cycle, three in four
  // into one bin, alone and while the other half is scanned
  task automatic test_retroreflector();
    int first_error = errors;
    int scan_cycles;
    int phase_pairs = 450_000;
    string note;
    set_hot_word();
    reset_stats();
    stream_half = 0;
    run_stream(StreamRetro, phase_pairs);
    drain_halves(2'b11);
    check_drops("retroreflector");
    note = $sformatf(
        "%s, longest ready low %0d, %0d hot word reads, %0d merges, hot word in %0d entries",
        stream_note(),
        max_low_run,
        hot_reads,
        merges,
        max_hot_entries
    );
    run_scan(0, 0, -1, scan_cycles);
    report("retroreflector", first_error, note);

    // Refill half 1, then the same stream while half 1 is scanned at full speed
    first_error = errors;
    stream_half = 1;
    run_stream(StreamRandom, 4000);
    drain_halves(2'b11);
    reset_stats();
    stream_half  = 0;
    stream_step  = 0;
    stream_pairs = 1 << 30;
    stream_mode  = StreamRetro;
    run_scan(1, 0, -1, scan_cycles);
    stream_pairs = 0;
    wait_stream_done();
    drain_halves(2'b11);
    check_drops("retroreflector under a scan");
    note = $sformatf(
        "%s, longest ready low %0d, %0d hot word reads, %0d merges, hot word in %0d entries",
        stream_note(),
        max_low_run,
        hot_reads,
        merges,
        max_hot_entries
    );
    run_scan(0, 0, -1, scan_cycles);
    report("retroreflector, scan", first_error, note);
  endtask

  // A whole coarse phase of a stream into half 0 while half 1 is scanned once or all the time
  task automatic soak(string name, stream_e mode, bit scan_always);
    int first_error = errors;
    int scan_cycles;
    int scans = 0;
    string note;
    stream_half = 1;
    run_stream(StreamRandom, 4000);
    drain_halves(2'b11);
    reset_stats();
    stream_half  = 0;
    stream_step  = 0;
    stream_pairs = 450_000;
    stream_mode  = mode;
    do begin
      run_scan(1, 0, -1, scan_cycles);
      scans++;
    end while (scan_always && stream_pairs > 0);
    wait_stream_done();
    drain_halves(2'b11);
    check_drops(name);
    note = $sformatf("%0d scans, %s, longest ready low %0d", scans, stream_note(), max_low_run);
    run_scan(0, 0, -1, scan_cycles);
    report(name, first_error, note);
  endtask

  // The scan of one half under full traffic into the other
  task automatic test_scan_under_traffic();
    int first_error = errors;
    int scan_cycles;
    int hostile_cycles;
    int random_wait;
    string note;
    stream_half = 1;
    run_stream(StreamRandom, 4000);
    drain_halves(2'b11);

    // Random traffic into half 0, consumer always ready
    reset_stats();
    stream_half  = 0;
    stream_step  = 0;
    stream_pairs = 1 << 30;
    stream_mode  = StreamRandom;
    run_scan(1, 0, -1, scan_cycles);
    stream_pairs = 0;
    wait_stream_done();
    random_wait = max_scan_wait;
    check_drops("random traffic under a scan");
    note = $sformatf(
        "under random traffic: scan %0d cycles, max slot wait %0d, %s, longest ready low %0d",
        scan_cycles,
        random_wait,
        stream_note(),
        max_low_run
    );

    // Refill, then a stream that keeps bank 0 saturated, consumer with backpressure
    stream_half = 1;
    run_stream(StreamRandom, 4000);
    drain_halves(2'b10);
    reset_stats();
    set_bank_words(0);
    stream_half   = 0;
    stream_step   = 0;
    stream_pairs  = 1 << 30;
    stream_mode   = StreamBank;
    drops_allowed = 1;
    run_scan(1, 1, -1, hostile_cycles);
    stream_pairs = 0;
    wait_stream_done();
    drops_allowed = 0;
    if (max_scan_wait > SlotPeriod) begin
      fail($sformatf("scan waited %0d cycles for a bank slot", max_scan_wait));
    end
    if (random_wait > SlotPeriod) begin
      fail($sformatf("scan waited %0d cycles for a bank slot", random_wait));
    end
    drain_halves(2'b11);
    run_scan(0, 0, -1, scan_cycles);
    report("scan under traffic", first_error, $sformatf(
           "%s; one-bank stream: scan %0d cycles, max slot wait %0d, ready low %s, drops %0d",
           note,
           hostile_cycles,
           max_scan_wait,
           yes_no(
               ready_low
           ),
           drops
           ));
  endtask

  task automatic test_scan_stop();
    int first_error = errors;
    int scan_cycles;
    int empty_cycles;
    int delivered;
    stream_half = 0;
    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    run_scan(0, 1, 3 * Words + 5, scan_cycles);
    delivered = scan_words;
    run_scan(0, 0, -1, scan_cycles);

    // The same traffic emptied by a scan started stopped, as after an abort
    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    run_scan(0, 0, -1, empty_cycles, 1'b1);
    run_scan(0, 0, -1, scan_cycles);
    report("scan stop", first_error, $sformatf(
           "%0d words delivered before the stop, then a half emptied in %0d cycles, loss reports exact",
           delivered, empty_cycles));
  endtask

  task automatic test_clear_engine();
    int first_error = errors;
    int clear_cycles;
    int scan_cycles;
    stream_half = 2;
    run_stream(StreamRandom, 3000);
    drain_halves(2'b11);
    clear_halves(2'b01, clear_cycles);
    if (clear_cycles > RowsPerHalf + 4) begin
      fail($sformatf("clearing one half took %0d cycles", clear_cycles));
    end
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("clear engine", first_error, $sformatf("one half in %0d cycles", clear_cycles));
  endtask

  // Fill some pixels of a half so that every word holds counts
  task automatic fill_pixels(bit half, int pixels);
    for (int pixel = 0; pixel < pixels; pixel++) begin
      for (int word = 0; word < Words; word++) begin
        for (int count = 0; count < 1 + (word % 5); count++) begin
          list_q.push_back(make_req(half, pixel, word, (word + count) % 4));
        end
      end
    end
    run_stream(StreamList, 1 << 30);
    drain_halves(2'b11);
  endtask

  // One single-bit flip in every bit position of a stored word, each in its own word
  task automatic single_bit_round(bit half, bit through_rmw, output int expected);
    int positions = Slices * MacroWidth;
    int pixel;
    int word;
    expected = 0;
    fill_pixels(half, (positions + Words - 1) / Words);
    for (int position = 0; position < positions; position++) begin
      pixel = position / Words;
      word  = position % Words;
      fault(FaultFlip, tb_bank(pixel, word), position / MacroWidth, tb_row(half, pixel, word),
            position % MacroWidth, 0);
      if (position % MacroWidth < SliceData + SliceCheck) expected++;
    end
    if (through_rmw) begin
      for (int position = 0; position < positions; position++) begin
        list_q.push_back(make_req(half, position / Words, position % Words, position % 4));
      end
      run_stream(StreamList, 1 << 30);
      drain_halves(2'b11);
    end
  endtask

  task automatic test_single_bit();
    int first_error = errors;
    int expected;
    int scan_cycles;
    accum_stat_t start;
    accum_stat_t after_rmw;
    start = stat;
    single_bit_round(0, 1, expected);
    wait_cycles(4);
    after_rmw = stat;
    if (after_rmw.corrected - start.corrected != expected) begin
      fail($sformatf(
           "read-modify-write corrected %0d words, expected %0d",
           after_rmw.corrected - start.corrected,
           expected
           ));
    end
    run_scan(0, 0, -1, scan_cycles);
    if (stat.corrected != after_rmw.corrected) fail("corrected words were not written back");
    if (stat.uncorrectable != start.uncorrectable) fail("single flips counted as uncorrectable");
    report("single-bit, accumulation", first_error, $sformatf(
           "%0d bit positions, %0d corrected", Slices * MacroWidth, expected));

    first_error = errors;
    start = stat;
    single_bit_round(1, 0, expected);
    run_scan(1, 0, -1, scan_cycles);
    if (stat.corrected - start.corrected != expected) begin
      fail($sformatf(
           "scan corrected %0d words, expected %0d", stat.corrected - start.corrected, expected));
    end
    if (stat.uncorrectable != start.uncorrectable) fail("single flips counted as uncorrectable");
    report("single-bit, scan", first_error, $sformatf(
           "%0d bit positions, %0d corrected", Slices * MacroWidth, expected));
  endtask

  task automatic test_double_bit();
    int first_error = errors;
    int scan_cycles;
    accum_stat_t start;
    int rmw_pixel = 1;
    int rmw_word = 5;
    int scan_pixel = 2;
    int scan_word = 10;
    int last_slice = Slices - 1;
    bit found;
    fill_pixels(0, 3);
    start = stat;
    ecc_log.delete();

    // Met by an increment: the word starts again from zero and the pixel is flagged for the
    // whole scan
    fault(FaultFlip, tb_bank(rmw_pixel, rmw_word), 0, tb_row(0, rmw_pixel, rmw_word), 0, 0);
    fault(FaultFlip, tb_bank(rmw_pixel, rmw_word), 0, tb_row(0, rmw_pixel, rmw_word), 1, 0);
    sb.zero(0, rmw_pixel, rmw_word);
    list_q.push_back(make_req(0, rmw_pixel, rmw_word, 3));
    run_stream(StreamList, 1 << 30);
    drain_halves(2'b11);
    sb.error_bit[0][rmw_pixel] = 1;
    found = logged(EccDouble, tb_bank(rmw_pixel, rmw_word), tb_row(0, rmw_pixel, rmw_word), 0);
    if (!found) fail("double-bit error met by an increment was not logged");

    // Met only by the scan: flagged from that word on
    fault(FaultFlip, tb_bank(scan_pixel, scan_word), last_slice, tb_row(0, scan_pixel, scan_word),
          0, 0);
    fault(FaultFlip, tb_bank(scan_pixel, scan_word), last_slice, tb_row(0, scan_pixel, scan_word),
          2, 0);
    sb.scan_bad[accum_sb::key(0, scan_pixel, scan_word)] = 1;
    run_scan(0, 0, -1, scan_cycles);
    if (stat.uncorrectable - start.uncorrectable != 2) begin
      fail($sformatf(
           "%0d uncorrectable words counted, expected 2", stat.uncorrectable - start.uncorrectable
           ));
    end

    // Written back with a fresh code, so reported once; the error bits are gone
    start = stat;
    run_scan(0, 0, -1, scan_cycles);
    if (stat != start) fail("a double-bit error was reported twice");
    report("double-bit", first_error, "pixel flagged in the scan, reported once");
  endtask

  // A stuck address bit in one macro makes a word read from another row
  task automatic test_stuck_address();
    int first_error = errors;
    int combos = 0;
    int scan_cycles;
    int bank;
    int row;
    int other;
    int pixel;
    int word;
    bit half;
    bit found;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int address_bit = 0; address_bit < RowBits; address_bit++) begin
        bank  = (slice + address_bit) % Banks;
        row   = (((slice * RowBits + address_bit) * 37) % RowsPerHalf) & ~(1 << address_bit);
        other = row | (1 << address_bit);
        tb_word_at(bank, row, half, pixel, word);
        ecc_log.delete();
        fault(FaultStick, bank, slice, 0, address_bit, 1);
        list_q.push_back(make_req(half, pixel, word, 0));
        run_stream(StreamList, 1 << 30);
        drain_halves(2'b11);
        wait_cycles(4);
        fault(FaultRelease, bank, slice, 0, 0, 0);
        found = logged(EccAddress, bank, row, slice);
        if (!found) begin
          fail($sformatf(
               "stuck address bit %0d in bank %0d column %0d not reported", address_bit, bank, slice
               ));
        end

        // Put both rows back as clean zero words
        maint_write_word(bank, row, '0);
        maint_write_word(bank, other, '0);
        sb.zero(half, pixel, word);
        sb.error_bit[half][pixel] = 1;
        tb_word_at(bank, other, half, pixel, word);
        sb.zero(half, pixel, word);
        combos++;
      end
    end
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("stuck address bits", first_error, $sformatf(
           "%0d bits over %0d columns, address errors", combos, Slices));
  endtask

  task automatic test_maintenance();
    int first_error = errors;
    int bank = 3;
    int row = RowsPerHalf + 5;
    int fold = (bank << RowBits) | row;
    int scan_cycles;
    int pixel;
    int word;
    bit half;
    logic [MaintDataBits-1:0] data;
    logic [MaintDataBits-1:0] flipped;
    logic [MaintSlicesMax-1:0][7:0] check;
    maint_rsp_t rsp;
    accum_sb::word_t value;

    data = '0;
    for (int i = 0; i < DataBits; i++) data[i] = 1'($urandom);
    for (int slice = 0; slice < Slices; slice++) begin
      check[slice] = 8'(tb_check(slice_of(data, slice), fold));
    end

    // Normal write and read back
    maint_access(1, 0, bank, row, data, '0, rsp);
    maint_access(0, 0, bank, row, '0, '0, rsp);
    if (rsp.data != data) fail("maintenance read does not return the written data");
    for (int slice = 0; slice < Slices; slice++) begin
      if (rsp.check[slice] != check[slice]) begin
        fail($sformatf(
             "slice %0d stored check %0h, expected %0h", slice, rsp.check[slice], check[slice]));
      end
    end
    if (rsp.syndrome != '0 || rsp.corrected != '0 || rsp.uncorrectable != '0 || rsp.address != '0)
      fail("clean word read with flags");

    // Raw write with one check bit wrong
    maint_access(1, 1, bank, row, data, check ^ 24'h000004, rsp);
    maint_access(0, 0, bank, row, '0, '0, rsp);
    if (rsp.data != data || rsp.corrected != 3'b001 || rsp.syndrome[0] != 8'h04)
      fail("check-bit error not corrected");

    // Raw write with one data bit of the last slice wrong
    flipped = data;
    flipped[(Slices-1)*SliceData+3] = !flipped[(Slices-1)*SliceData+3];
    maint_access(1, 1, bank, row, flipped, check, rsp);
    maint_access(0, 0, bank, row, '0, '0, rsp);
    if (rsp.data != data || rsp.corrected[Slices-1] != 1'b1
        || rsp.syndrome[Slices-1] != 8'(hsiao_columns[3]))
      fail("data-bit error not corrected");

    // Two data bits wrong
    flipped = data ^ 80'h3;
    maint_access(1, 1, bank, row, flipped, check, rsp);
    maint_access(0, 0, bank, row, '0, '0, rsp);
    if (rsp.uncorrectable[0] != 1'b1 || rsp.corrected[0] || rsp.address[0])
      fail("double-bit error not flagged");

    // Code written for another address
    for (int slice = 0; slice < Slices; slice++) begin
      check[slice] = 8'(tb_check(slice_of(data, slice), fold ^ (1 << (slice + 1))));
    end
    maint_access(1, 1, bank, row, data, check, rsp);
    maint_access(0, 0, bank, row, '0, '0, rsp);
    if (rsp.address != MaintSlicesMax'((1 << Slices) - 1)) fail("address error not flagged");
    maint_write_word(bank, row, '0);

    // A read of a word held in the pipeline sees its newest value
    pixel = 4;
    word  = 9;
    for (int event_index = 0; event_index < 5; event_index++) begin
      list_q.push_back(make_req(0, pixel, word, event_index % 4));
    end
    run_stream(StreamList, 1 << 30);
    wait_cycles(8);
    maint_access(0, 0, tb_bank(pixel, word), tb_row(0, pixel, word), '0, '0, rsp);
    value = sb.get(0, pixel, word);
    if (rsp.data != pack_word(value)) fail("maintenance read missed the held value");
    drain_halves(2'b11);
    tb_word_at(bank, row, half, pixel, word);
    sb.zero(half, pixel, word);
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("maintenance", first_error, "normal and raw writes, reads with flags");
  endtask

  task automatic test_injection();
    int first_error = errors;
    int scan_cycles;
    int pixel = 6;
    int word = 20;
    int bank = tb_bank(pixel, word);
    int row = tb_row(1, pixel, word);
    int other_row = row ^ 1;
    int other_pixel;
    int other_word;
    bit other_half;
    int pulses;
    bit found;
    accum_stat_t start;

    // A data-bit flip on the write-back of an increment
    list_q.push_back(make_req(1, pixel, word, 1));
    run_stream(StreamList, 1 << 30);
    wait_cycles(8);
    inject <= '{
        arm: 1'b1,
        bank: BankBits'(bank),
        row: RowMaxBits'(row),
        slice: 2'(Slices - 1),
        flip: MacroWidth'(1) << 2,
        fold_flip: '0
    };
    drain <= 2'b11;
    pulses = 0;
    for (int wait_index = 0; wait_index < 40; wait_index++) begin
      @(posedge clk);
      if (inject_done) begin
        pulses++;
        inject <= '0;
      end
    end
    drain  <= '0;
    inject <= '0;
    if (pulses != 1) fail($sformatf("injection on a write-back pulsed %0d times", pulses));

    // A folded-address flip on a maintenance write
    inject <= '{
        arm: 1'b1,
        bank: BankBits'(bank),
        row: RowMaxBits'(other_row),
        slice: 2'd0,
        flip: '0,
        fold_flip: (RowMaxBits + BankBits)'(1) << 4
    };
    @(posedge clk);
    pulses = 0;
    fork
      maint_write_word(bank, other_row, '0);
      for (int wait_index = 0; wait_index < 40; wait_index++) begin
        @(posedge clk);
        if (inject_done) begin
          pulses++;
          inject <= '0;
        end
      end
    join
    inject <= '0;
    if (pulses != 1) fail($sformatf("injection on a maintenance write pulsed %0d times", pulses));
    tb_word_at(bank, other_row, other_half, other_pixel, other_word);
    sb.zero(other_half, other_pixel, other_word);
    sb.scan_bad[accum_sb::key(other_half, other_pixel, other_word)] = 1;

    // The scan corrects the first and flags the second
    start = stat;
    ecc_log.delete();
    run_scan(1, 0, -1, scan_cycles);
    if (stat.corrected - start.corrected != 1 || stat.uncorrectable - start.uncorrectable != 1)
    begin
      fail($sformatf(
           "scan counted %0d corrected and %0d uncorrectable, expected 1 and 1",
           stat.corrected - start.corrected,
           stat.uncorrectable - start.uncorrectable
           ));
    end
    found = logged(EccAddress, bank, other_row, 0);
    if (!found) fail("folded-address injection not reported as an address error");
    report("injection", first_error, "data flip corrected, folded-address flip reported");
  endtask


  // Maintenance under a full two-lane stream, first into other words of the same bank, then
  // into the very word that maintenance reads
  task automatic check_read_below(maint_rsp_t rsp, bit half, int pixel, int word,
                                  ref accum_sb::word_t previous);
    accum_sb::word_t model = sb.get(half, pixel, word);
    accum_sb::word_t seen;
    for (int c = 0; c < CountersPerWord; c++) begin
      seen.count[c] = int'(rsp.data[c*CounterBits+:CounterBits]);
    end
    seen.clip = int'(rsp.data[CountersPerWord*CounterBits+:ClipBits]);
    if (rsp.corrected != '0 || rsp.uncorrectable != '0 || rsp.address != '0)
      fail("maintenance read of a streamed word with ECC flags");
    for (int c = 0; c < CountersPerWord; c++) begin
      if (seen.count[c] > model.count[c] || seen.count[c] < previous.count[c]) begin
        fail($sformatf("maintenance read counter %0d: %0d, outside %0d to %0d", c,
                       seen.count[c], previous.count[c], model.count[c]));
      end
    end
    if (seen.clip > model.clip || seen.clip < previous.clip) begin
      fail($sformatf("maintenance read clip %0d, outside %0d to %0d", seen.clip, previous.clip,
                     model.clip));
    end
    previous = seen;
  endtask

  task automatic maint_side_traffic(int bank, int accesses, ref int writes, ref int reads);
    maint_rsp_t rsp;
    accum_sb::word_t value;
    bit half;
    int pixel;
    int word;
    int row;
    for (int access = 0; access < accesses; access++) begin
      row = RowsPerHalf + int'($urandom % RowsPerHalf);
      tb_word_at(bank, row, half, pixel, word);
      foreach (value.count[c]) value.count[c] = $urandom % (1 << CounterBits);
      value.clip = $urandom % (1 << ClipBits);
      maint_write_word(bank, row, pack_word(value));
      sb.set(half, pixel, word, value);
      writes++;
      maint_access(0, 0, bank, row, '0, '0, rsp);
      reads++;
      if (rsp.data != pack_word(value)) begin
        fail($sformatf("maintenance read of bank %0d row %0d under traffic", bank, row));
      end
    end
  endtask

  task automatic test_maint_under_traffic();
    int first_error = errors;
    int scan_cycles;
    int bank = 0;
    int writes = 0;
    int reads = 0;
    int bank_latency;
    bit bank_low;
    longint bank_drops;
    maint_rsp_t rsp;
    accum_sb::word_t previous;
    int pixel = Pixels / 2 + 1;
    int word = 2 * 8 + 5;
    int hot_bank_index = tb_bank(pixel, word);
    int hot_row_index = tb_row(0, pixel, word);

    // Bank 0 words of every pixel in half 0, two per cycle, with reads and writes of half 1
    // rows of the same bank
    reset_stats();
    max_maint_latency = 0;
    set_bank_words(bank);
    stream_half   = 0;
    stream_step   = 0;
    stream_pairs  = 1 << 30;
    stream_mode   = StreamBank;
    drops_allowed = 1;
    wait_cycles(200);
    maint_side_traffic(bank, 60, writes, reads);
    stream_pairs = 0;
    wait_stream_done();
    drops_allowed = 0;
    bank_latency = max_maint_latency;
    bank_low = ready_low;
    bank_drops = drops;
    if (!bank_low) fail("the one-bank stream never filled its queue");

    // Both lanes on one word, read by maintenance all the time
    reset_stats();
    max_maint_latency = 0;
    foreach (previous.count[c]) previous.count[c] = 0;
    previous.clip = 0;
    stream_pixel   = pixel;
    stream_word    = word;
    stream_counter = 1;
    stream_half    = 0;
    stream_step    = 0;
    stream_pairs   = 1 << 30;
    stream_mode    = StreamOneBin;
    wait_cycles(50);
    for (int access = 0; access < 150 || sb.get(0, pixel, word).clip < 100; access++) begin
      maint_access(0, 0, hot_bank_index, hot_row_index, '0, '0, rsp);
      reads++;
      check_read_below(rsp, 0, pixel, word, previous);
      if (access % 10 == 0) maint_side_traffic(hot_bank_index, 1, writes, reads);
    end
    stream_pairs = 0;
    wait_stream_done();
    check_drops("maintenance under a one-word stream");
    drain_halves(2'b11);
    maint_access(0, 0, hot_bank_index, hot_row_index, '0, '0, rsp);
    reads++;
    if (rsp.data != pack_word(sb.get(0, pixel, word))) fail("hot word read after the drain");
    if (sb.get(0, pixel, word).clip == 0) fail("the one-word stream did not saturate its counter");
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("maintenance under traffic", first_error, $sformatf(
           "%0d writes, %0d reads, longest response %0d (one bank, %0d drops), %0d (one word), bound %0d",
           writes,
           reads,
           bank_latency,
           bank_drops,
           max_maint_latency,
           MaintBound
           ));
  endtask

  // A word that holds a large clip count and an uncorrectable or address error contributes
  // nothing to its pixel's clip report
  task automatic inject_write(int bank, int row, logic [MacroWidth-1:0] flip,
                              logic [RowMaxBits+BankBits-1:0] fold_flip,
                              logic [MaintDataBits-1:0] data);
    int pulses = 0;
    inject <= '{arm: 1'b1, bank: BankBits'(bank), row: RowMaxBits'(row), slice: 2'd0,
                flip: flip, fold_flip: fold_flip};
    @(posedge clk);
    fork
      maint_write_word(bank, row, data);
      for (int wait_index = 0; wait_index < 60; wait_index++) begin
        @(posedge clk);
        if (inject_done) begin
          pulses++;
          inject <= '0;
        end
      end
    join
    inject <= '0;
    if (pulses != 1) fail($sformatf("injection into bank %0d row %0d pulsed %0d times", bank, row,
                                    pulses));
  endtask

  task automatic preset_word(bit half, int pixel, int word, int clip, int kind);
    accum_sb::word_t value;
    int bank = tb_bank(pixel, word);
    int row = tb_row(half, pixel, word);
    foreach (value.count[c]) value.count[c] = $urandom % (1 << CounterBits);
    value.clip = clip;
    case (kind)
      1: inject_write(bank, row, MacroWidth'(3), '0, pack_word(value));
      2: inject_write(bank, row, '0, (RowMaxBits + BankBits)'(1) << 3, pack_word(value));
      default: maint_write_word(bank, row, pack_word(value));
    endcase
    sb.set(half, pixel, word, value);
    if (kind != 0) begin
      if (kind == 1) value.count[0] ^= 3;
      sb.scan_read[accum_sb::key(half, pixel, word)] = value;
    end
  endtask

  `include "accum_stop_clip.svh"

  task automatic test_trusted_clip();
    int first_error = errors;
    int scan_cycles;
    int max_count = (1 << CounterBits) - 1;
    int rmw_pixel = 5;
    int scan_pixel = 7;
    accum_stat_t start;
    bit found;
    start = stat;
    ecc_log.delete();

    // Pixel 5: one clean word, a double-bit and an address error met by increments
    preset_word(1, rmw_pixel, 3, 1_000_000, 0);
    preset_word(1, rmw_pixel, 12, 2_000_000, 1);
    preset_word(1, rmw_pixel, 21, 3_000_000, 2);
    sb.zero(1, rmw_pixel, 12);
    sb.zero(1, rmw_pixel, 21);
    for (int event_index = 0; event_index < max_count + 37; event_index++) begin
      list_q.push_back(make_req(1, rmw_pixel, 12, 0));
    end
    for (int event_index = 0; event_index < 5; event_index++) begin
      list_q.push_back(make_req(1, rmw_pixel, 21, 2));
    end
    run_stream(StreamList, 1 << 30);
    drain_halves(2'b11);
    sb.error_bit[1][rmw_pixel] = 1;
    found = logged(EccDouble, tb_bank(rmw_pixel, 12), tb_row(1, rmw_pixel, 12), 0);
    if (!found) fail("double-bit error met by an increment was not logged");
    found = logged(EccAddress, tb_bank(rmw_pixel, 21), tb_row(1, rmw_pixel, 21), 0);
    if (!found) fail("address error met by an increment was not logged");
    if (sb.get(1, rmw_pixel, 12).clip != 37) fail("model of the restarted word");

    // Pixel 7: one clean word, a double-bit and an address error met only by the scan
    preset_word(1, scan_pixel, 9, 1_500_000, 1);
    preset_word(1, scan_pixel, 17, 2_500_000, 2);
    preset_word(1, scan_pixel, 26, 700_000, 0);
    sb.scan_bad[accum_sb::key(1, scan_pixel, 9)] = 1;
    sb.scan_bad[accum_sb::key(1, scan_pixel, 17)] = 1;
    ecc_log.delete();
    run_scan(1, 0, -1, scan_cycles);
    found = logged(EccDouble, tb_bank(scan_pixel, 9), tb_row(1, scan_pixel, 9), 0);
    if (!found) fail("double-bit error met by the scan was not logged");
    found = logged(EccAddress, tb_bank(scan_pixel, 17), tb_row(1, scan_pixel, 17), 0);
    if (!found) fail("address error met by the scan was not logged");
    if (stat.uncorrectable - start.uncorrectable != 4) begin
      fail($sformatf("%0d uncorrectable words counted, expected 4",
                     stat.uncorrectable - start.uncorrectable));
    end
    report("trusted clip counts", first_error, $sformatf(
           "clip reports %0d and %0d against presets of 6,000,000 and 4,700,000",
           1_000_000 + 37, 700_000));
  endtask

  // Scans started in every phase of the slot schedule, three rounds, each start under the
  // one-bank stream into half 0. The stream stops soon after the start, so the rest of the
  // stopped scan runs at full speed.
  task automatic test_scan_start_phases();
    int first_error = errors;
    int scan_cycles;
    int worst = 0;
    reset_stats();
    set_bank_words(0);
    stream_half   = 0;
    stream_step   = 0;
    stream_mode   = StreamBank;
    drops_allowed = 1;
    for (int round = 0; round < 3; round++) begin
      for (int offset = 0; offset < SlotPeriod; offset++) begin
        stream_pairs = 1 << 30;
        wait_cycles(60 + round);
        while (dut.slot_phase_q != '0) @(posedge clk);
        wait_cycles(offset);
        max_scan_wait = 0;
        fork
          run_scan(1, 0, 4 * Words, scan_cycles);
          begin
            wait_cycles(200);
            stream_pairs = 0;
          end
        join
        if (max_scan_wait > worst) worst = max_scan_wait;
        if (max_scan_wait >= SlotPeriod) begin
          fail($sformatf("scan started at offset %0d waited %0d cycles for a slot", offset,
                         max_scan_wait));
        end
      end
    end
    wait_stream_done();
    drops_allowed = 0;
    drain_halves(2'b11);
    run_scan(0, 0, -1, scan_cycles);
    report("scan start phases", first_error, $sformatf(
           "48 starts under the one-bank stream, 3 in each phase, max slot wait %0d", worst));
  endtask

  // Maintenance timing from the port: the bank sees a request in the cycle after it is taken,
  // a write is answered in the cycle after its grant and a read four cycles after it
  int slot_residue = -1;
  int window_requests = 0;
  int window_late = 0;

  task automatic maint_timed(bit write, bit raw, int bank, int row, logic [MaintDataBits-1:0] data,
                             logic [MaintSlicesMax-1:0][7:0] check, output maint_rsp_t rsp,
                             output longint taken, output longint granted);
    int takes = maint_takes;
    int answers = maint_answers;
    longint deadline = cycle + WaitLimit;
    maint_valid <= 1'b1;
    maint_req <= '{
        write: write,
        raw: raw,
        bank: BankBits'(bank),
        row: RowMaxBits'(row),
        data: data,
        check: check
    };
    wait (maint_takes != takes || cycle > deadline);
    maint_valid <= 1'b0;
    wait (maint_answers != answers || cycle > deadline);
    if (maint_answers == answers) begin
      $display("TB_ACCUM FAIL watchdog: maintenance request not answered");
      $fatal(1);
    end
    rsp = maint_answer;
    taken = maint_take_cycle;
    granted = maint_answer_cycle - (write ? 1 : 4);
    if (maint_answer_cycle - taken > MaintBound) begin
      fail($sformatf("maintenance response after %0d cycles, bound %0d",
                     maint_answer_cycle - taken, MaintBound));
    end
  endtask

  function automatic logic [MaintSlicesMax-1:0][7:0] word_code(int bank, int row,
                                                             logic [MaintDataBits-1:0] data);
    logic [MaintSlicesMax-1:0][7:0] code = '0;
    int fold = (bank << RowBits) | row;
    for (int slice = 0; slice < Slices; slice++) begin
      code[slice] = 8'(tb_check(slice_of(data, slice), fold));
    end
    return code;
  endfunction

  // A read of data stored under these check bits, with a flipped check bit at most per slice
  function automatic bit answer_is(maint_rsp_t rsp, int bank, int row,
                                   logic [MaintDataBits-1:0] data,
                                   logic [MaintSlicesMax-1:0][7:0] stored);
    logic [MaintSlicesMax-1:0][7:0] code = word_code(bank, row, data);
    logic [7:0] syndrome;
    if (rsp.data != data) return 0;
    for (int slice = 0; slice < MaintSlicesMax; slice++) begin
      syndrome = stored[slice] ^ code[slice];
      if (rsp.check[slice] != stored[slice] || rsp.syndrome[slice] != syndrome) return 0;
      if (rsp.corrected[slice] != (syndrome != 0) || rsp.uncorrectable[slice]
          || rsp.address[slice])
        return 0;
    end
    return 1;
  endfunction

  function automatic accum_sb::word_t random_word();
    accum_sb::word_t value;
    foreach (value.count[c]) value.count[c] = $urandom % (1 << CounterBits);
    value.count[0] |= 1;
    value.clip = $urandom % (1 << ClipBits);
    return value;
  endfunction

  function automatic longint next_slot(longint from);
    return from + longint'((slot_residue - int'(from % SlotPeriod) + SlotPeriod) % SlotPeriod);
  endfunction

  // A request first seen in phases 5 to 8 may miss that slot and wait for the next one. With
  // a clear writing every cycle the grant comes in the slot; behind a scan it may come earlier.
  function automatic void check_slot(string what, longint taken, longint granted, bit exact);
    longint seen = taken + 1;
    longint first;
    longint last;
    if (slot_residue < 0) begin
      if (!exact) begin
        fail($sformatf("%s: no maintenance slot found yet", what));
        return;
      end
      slot_residue = int'(granted % SlotPeriod);
    end
    first = next_slot(seen);
    last  = (first - seen < 4) ? first + SlotPeriod : first;
    if (exact && first - seen < 4) begin
      window_requests++;
      if (granted != first) window_late++;
    end
    if (exact && (granted % SlotPeriod != longint'(slot_residue) || granted < first
        || granted > last)) begin
      fail($sformatf("%s taken in cycle %0d granted in cycle %0d, slot expected at %0d or %0d",
                     what, taken, granted, first, last));
    end
    if (!exact && (granted < seen || granted > last)) begin
      fail($sformatf("%s taken in cycle %0d granted in cycle %0d, outside %0d to %0d", what,
                     taken, granted, seen, last));
    end
  endfunction

  function automatic void check_idle_grant(string what, longint taken, longint granted);
    if (granted != taken + 1) begin
      fail($sformatf("%s on an idle port taken in cycle %0d granted in cycle %0d", what, taken,
                     granted));
    end
  endfunction

  // Every bank, normal and raw writes and reads, each access kind taken in all 16 phases
  task automatic test_maint_idle();
    int first_error = errors;
    int scan_cycles;
    int accesses = 0;
    int missing = 0;
    logic [SlotPeriod-1:0] phases[Banks][3];
    logic [MaintDataBits-1:0] data;
    logic [MaintSlicesMax-1:0][7:0] code;
    accum_sb::word_t value;
    maint_rsp_t rsp;
    longint taken;
    longint granted;
    bit half;
    int pixel;
    int word;
    int row;
    int target;
    foreach (phases[bank, kind]) phases[bank][kind] = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int offset = 0; offset < SlotPeriod; offset++) begin
        row = int'($urandom % (2 * RowsPerHalf));
        tb_word_at(bank, row, half, pixel, word);
        for (int step = 0; step < 4; step++) begin
          target = (offset + 5 * step) % SlotPeriod;
          while ((cycle + 1) % SlotPeriod != longint'(target)) @(posedge clk);
          case (step)
            0, 2: begin
              value = random_word();
              data  = pack_word(value);
              code  = word_code(bank, row, data);
              maint_timed(1, step == 2, bank, row, data, (step == 2) ? code : '0, rsp, taken,
                          granted);
              sb.set(half, pixel, word, value);
              phases[bank][step/2][taken%SlotPeriod] = 1'b1;
              check_idle_grant((step == 2) ? "raw write" : "normal write", taken, granted);
            end
            default: begin
              maint_timed(0, 0, bank, row, '0, '0, rsp, taken, granted);
              phases[bank][2][taken%SlotPeriod] = 1'b1;
              check_idle_grant("read", taken, granted);
              if (!answer_is(rsp, bank, row, data, code)) begin
                fail($sformatf("idle read of bank %0d row %0d", bank, row));
              end
            end
          endcase
          accesses++;
        end
      end
    end
    foreach (phases[bank, kind]) missing += SlotPeriod - $countones(phases[bank][kind]);
    if (missing != 0) fail($sformatf("%0d bank, kind and phase combinations not taken", missing));
    run_scan(0, 0, -1, scan_cycles);
    run_scan(1, 0, -1, scan_cycles);
    report("maintenance, idle port", first_error, $sformatf(
           "%0d accesses over %0d banks in all %0d phases, writes answered 2 and reads 5 cycles after the take",
           accesses, Banks, SlotPeriod));
  endtask

  // Accesses sent to each bank while a clear runs, rows of the other half and of the half
  // being cleared
  typedef enum int {
    OtherWrite,
    OtherRead,
    OtherRaw,
    OtherReadBack,
    ClearedRead,
    ClearedWrite,
    ClearedReadBack,
    ClearedRaw
  } clear_access_e;

  int                             other_row     [Banks];
  logic [MaintDataBits-1:0]       other_data    [Banks];
  logic [MaintSlicesMax-1:0][7:0] other_stored  [Banks];
  int                             cleared_row   [Banks];
  logic [MaintDataBits-1:0]       cleared_data  [Banks];
  bit                             cleared_passed[Banks];
  bit                             cleared_written[Banks];
  int                             cleared_zero_reads = 0;
  int                             slot_longest = 0;

  // The clear's order of rows is not given, so until a row reads zero it may hold its last
  // value or zero
  function automatic void check_cleared_read(maint_rsp_t rsp, int bank);
    int row = cleared_row[bank];
    logic [MaintDataBits-1:0] zero = '0;
    if (answer_is(rsp, bank, row, cleared_data[bank], word_code(bank, row, cleared_data[bank])))
      return;
    if (!cleared_passed[bank] && answer_is(rsp, bank, row, zero, word_code(bank, row, zero))) begin
      cleared_passed[bank] = 1;
      cleared_data[bank] = '0;
      cleared_zero_reads++;
      return;
    end
    fail($sformatf("read of bank %0d row %0d in the half being cleared: data %0h", bank, row,
                   rsp.data));
  endfunction

  task automatic other_write(int bank, bit raw, output longint taken, output longint granted);
    accum_sb::word_t value = random_word();
    logic [MaintSlicesMax-1:0][7:0] stored;
    maint_rsp_t rsp;
    bit half;
    int pixel;
    int word;
    other_data[bank] = pack_word(value);
    stored = word_code(bank, other_row[bank], other_data[bank]);
    if (raw) stored[bank%Slices] ^= 8'(1 << (bank % SliceCheck));
    maint_timed(1, raw, bank, other_row[bank], other_data[bank], raw ? stored : '0, rsp, taken,
                granted);
    other_stored[bank] = stored;
    tb_word_at(bank, other_row[bank], half, pixel, word);
    sb.set(half, pixel, word, value);
  endtask

  task automatic other_read(int bank, output longint taken, output longint granted);
    maint_rsp_t rsp;
    maint_timed(0, 0, bank, other_row[bank], '0, '0, rsp, taken, granted);
    if (!answer_is(rsp, bank, other_row[bank], other_data[bank], other_stored[bank])) begin
      fail($sformatf("read of bank %0d row %0d outside the cleared half: data %0h", bank,
                     other_row[bank], rsp.data));
    end
  endtask

  task automatic clear_access(clear_access_e kind, int bank, bit exact);
    accum_sb::word_t value;
    logic [MaintDataBits-1:0] data;
    maint_rsp_t rsp;
    longint taken;
    longint granted;
    case (kind)
      OtherWrite: other_write(bank, 0, taken, granted);
      OtherRaw: other_write(bank, 1, taken, granted);
      OtherRead, OtherReadBack: other_read(bank, taken, granted);
      ClearedWrite, ClearedRaw: begin
        value = random_word();
        data  = pack_word(value);
        maint_timed(1, kind == ClearedRaw, bank, cleared_row[bank], data,
                    (kind == ClearedRaw) ? word_code(bank, cleared_row[bank], data) : '0, rsp,
                    taken, granted);
        cleared_data[bank] = data;
        cleared_written[bank] = 1;
      end
      default: begin
        maint_timed(0, 0, bank, cleared_row[bank], '0, '0, rsp, taken, granted);
        check_cleared_read(rsp, bank);
      end
    endcase
    check_slot(kind.name(), taken, granted, exact);
    if (int'(granted - taken) > slot_longest) slot_longest = int'(granted - taken);
  endtask

  // Rows of the other half keep their values; their flipped check bits are written back clean
  task automatic restore_other_rows();
    longint taken;
    longint granted;
    for (int bank = 0; bank < Banks; bank++) begin
      other_write(bank, 0, taken, granted);
      check_idle_grant("normal write", taken, granted);
    end
  endtask

  task automatic pick_other_rows(bit half);
    bit word_half;
    int pixel;
    int word;
    for (int bank = 0; bank < Banks; bank++) begin
      other_row[bank] = (int'(half) << (RowBits - 1)) | int'($urandom % RowsPerHalf);
      tb_word_at(bank, other_row[bank], word_half, pixel, word);
      other_data[bank]   = pack_word(sb.get(word_half, pixel, word));
      other_stored[bank] = word_code(bank, other_row[bank], other_data[bank]);
    end
  endtask

  // A clear of each half with maintenance requests to every bank. The clear writes in every
  // cycle, so each access waits for the maintenance slot and delays its bank's clear by one
  // cycle. Requests stop 32 cycles before the clear could end, so every one is granted while
  // its bank still clears.
  task automatic test_maint_clear();
    int first_error = errors;
    int scan_cycles;
    int clear_cycles;
    int expected;
    int rounds;
    int accesses;
    int most;
    int per_bank[Banks];
    int index;
    longint begin_cycle;
    longint taken;
    longint granted;
    maint_rsp_t rsp;
    accum_stat_t stat_before;
    clear_access_e kinds[$];
    int banks[$];
    bit word_half;
    int pixel;
    int word;
    string note = "";
    slot_longest = 0;
    cleared_zero_reads = 0;
    for (int half = 0; half < 2; half++) begin
      kinds.delete();
      banks.delete();
      for (int kind = int'(OtherWrite); kind <= int'(ClearedRaw); kind++) begin
        for (int bank = 0; bank < Banks; bank++) begin
          kinds.push_back(clear_access_e'(kind));
          banks.push_back(bank);
        end
      end
      pick_other_rows(1'(1 - half));
      rounds = 0;
      accesses = 0;
      index = 0;
      while (index < kinds.size()) begin
        fill_pixels(1'(half), Pixels);
        for (int bank = 0; bank < Banks; bank++) begin
          cleared_row[bank] = (half << (RowBits - 1)) | int'($urandom % RowsPerHalf);
          tb_word_at(bank, cleared_row[bank], word_half, pixel, word);
          cleared_data[bank] = pack_word(sb.get(word_half, pixel, word));
          cleared_passed[bank] = 0;
          cleared_written[bank] = 0;
          per_bank[bank] = 0;
        end
        stat_before = stat;
        fork
          clear_halves(2'(1 << half), clear_cycles);
          begin
            begin_cycle = cycle;
            wait_cycles(3);
            while (index < kinds.size()) begin
              wait_cycles(int'($urandom % SlotPeriod));
              if (cycle - begin_cycle > longint'(RowsPerHalf - 32)) break;
              clear_access(kinds[index], banks[index], 1);
              per_bank[banks[index]]++;
              index++;
              accesses++;
            end
          end
        join
        most = 0;
        foreach (per_bank[bank]) if (per_bank[bank] > most) most = per_bank[bank];
        expected = RowsPerHalf + 1 + most;
        if (clear_cycles != expected) begin
          fail($sformatf("clear of half %0d took %0d cycles, expected %0d with %0d slots taken",
                         half, clear_cycles, expected, most));
        end

        // Rows written during the clear hold their last value or zero, and are zeroed here
        for (int bank = 0; bank < Banks; bank++) begin
          maint_timed(0, 0, bank, cleared_row[bank], '0, '0, rsp, taken, granted);
          check_idle_grant("read", taken, granted);
          if (cleared_written[bank]) begin
            check_cleared_read(rsp, bank);
          end else if (!answer_is(rsp, bank, cleared_row[bank], '0,
                                  word_code(bank, cleared_row[bank], '0))) begin
            fail($sformatf("bank %0d row %0d not zero after the clear", bank, cleared_row[bank]));
          end
          maint_timed(1, 0, bank, cleared_row[bank], '0, '0, rsp, taken, granted);
          check_idle_grant("normal write", taken, granted);
        end
        if (stat != stat_before) fail("ECC events during a clear with maintenance");
        run_scan(1'(half), 0, -1, scan_cycles);
        rounds++;
      end
      restore_other_rows();
      run_scan(1'(1 - half), 0, -1, scan_cycles);
      note = {note, $sformatf("half %0d: %0d accesses in %0d clears; ", half, accesses, rounds)};
    end
    report("maintenance in a clear", first_error, $sformatf(
           "%slongest take to grant %0d, %0d of %0d first seen in phases 5 to 8 took the next slot, %0d cleared rows seen zero, clear %0d cycles plus one per slot",
           note, slot_longest, window_late, window_requests, cleared_zero_reads, RowsPerHalf + 1));
  endtask

  // Rows of the other half while a half is scanned: data exact, each grant no later than the
  // maintenance slot
  task automatic test_maint_scan();
    int first_error = errors;
    int scan_cycles;
    int accesses = 0;
    int step;
    int bank;
    clear_access_e kinds[4] = '{OtherWrite, OtherRead, OtherRaw, OtherReadBack};
    slot_longest = 0;
    for (int half = 0; half < 2; half++) begin
      stream_half = half;
      run_stream(StreamRandom, 3000);
      drain_halves(2'b11);
      pick_other_rows(1'(1 - half));
      step = 0;
      fork
        run_scan(1'(half), 0, -1, scan_cycles);
        begin
          wait_cycles(3);
          while (scan_busy) begin
            bank = step % Banks;
            clear_access(kinds[(step/Banks)%4], bank, 0);
            step++;
            accesses++;
            wait_cycles(int'($urandom % SlotPeriod));
          end
        end
      join
      restore_other_rows();
      run_scan(1'(1 - half), 0, -1, scan_cycles);
    end
    report("maintenance in a scan", first_error, $sformatf(
           "%0d accesses to rows of the other half, longest take to grant %0d", accesses,
           slot_longest));
  endtask

  initial begin
    int seed = 1;
    int clear_cycles;
    void'($value$plusargs("seed=%d", seed));
    stop_on_error = $test$plusargs("stop_on_error");
    void'($urandom(seed));
    sb = new(CounterBits);
    foreach (hsiao_columns[index]) hsiao_columns[index] = tb_column(index);
    $display("tb_accum build %0d, seed %0d: %0d pixels, %0d words, %0d-bit counters", Build, seed,
             Pixels, Words, CounterBits);
    $display("  %0d slices of %0d data and %0d check bits", Slices, SliceData, SliceCheck);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Whole coarse phases (make soak-accum)
    if ($test$plusargs("soak")) begin
      set_hot_word();
      clear_halves(2'b11, clear_cycles);
      soak("random phase, one scan", StreamRandom, 0);
      soak("random phase, scans", StreamRandom, 1);
      soak("retroreflector, scans", StreamRetro, 1);
    end else begin
      test_clear_after_reset();
      test_random();
      test_one_bin();
      stream_word = 9;
      stream_counter = 1;
      structured("every pixel in one bin", StreamPixels, 4000, 1);
      stream_pixel  = 3;
      stream_stride = 1;
      structured("one pixel over all bins", StreamStride, 4000, 0);
      test_strides();
      structured("same word on both lanes", StreamSameWord, 4000, 0);
      test_saturation();
      test_retroreflector();
      test_scan_under_traffic();
      test_scan_stop();
      test_clear_engine();
      test_single_bit();
      test_double_bit();
      test_stuck_address();
      test_maintenance();
      test_injection();
      test_maint_under_traffic();
      test_trusted_clip();
      test_scan_start_phases();
      test_maint_idle();
      test_maint_clear();
      test_maint_scan();
      test_stop_clip();
      test_event_pair();
      test_empty_phases();
      test_empty_engine();
    end
    finish_run();
  end

  // Two words of one scan group, a single-bit fault in one bank and a double-bit fault in
  // another, read by the scan in the same cycle. Both kind flags go up with one event, and the
  // event is the double-bit one whichever bank is lower.
  task automatic test_event_pair();
    int first_error = errors;
    int scan_cycles;
    int pixel = 6;
    int bank_pairs[2][2] = '{'{1, 6}, '{6, 1}};
    accum_stat_t start;
    foreach (bank_pairs[pair]) begin
      int single_bank = bank_pairs[pair][0];
      int double_bank = bank_pairs[pair][1];
      int single_word = -1;
      int double_word = -1;
      for (int word = 0; word < 8; word++) begin
        if (tb_bank(pixel, word) == single_bank) single_word = word;
        if (tb_bank(pixel, word) == double_bank) double_word = word;
      end
      fault(FaultFlip, single_bank, 0, tb_row(0, pixel, single_word), 4, 0);
      fault(FaultFlip, double_bank, 0, tb_row(0, pixel, double_word), 1, 0);
      fault(FaultFlip, double_bank, 0, tb_row(0, pixel, double_word), 7, 0);
      sb.scan_bad[accum_sb::key(0, pixel, double_word)] = 1;
      start = stat;
      ecc_log.delete();
      ecc_flag_log.delete();
      run_scan(0, 0, -1, scan_cycles);
      wait_cycles(4);
      if (stat.corrected - start.corrected != 1 || stat.uncorrectable - start.uncorrectable != 1) begin
        fail($sformatf("banks %0d and %0d: %0d corrected and %0d uncorrectable counted, expected 1 and 1",
                       single_bank, double_bank, stat.corrected - start.corrected,
                       stat.uncorrectable - start.uncorrectable));
      end
      if (ecc_log.size() != 1 || ecc_flag_log[0] != 2'b11) begin
        fail($sformatf("banks %0d and %0d: %0d events on the port, the first with flags %b, expected one with both",
                       single_bank, double_bank, ecc_log.size(),
                       ecc_flag_log.size() > 0 ? ecc_flag_log[0] : 2'b00));
      end else if (!logged(EccDouble, double_bank, tb_row(0, pixel, double_word), 0)) begin
        fail($sformatf("banks %0d and %0d: the port carries kind %0d of bank %0d, expected the double-bit event of bank %0d",
                       single_bank, double_bank, ecc_log[0].kind, ecc_log[0].bank, double_bank));
      end
    end
    report("ECC event pair", first_error, "one scan step, both kinds flagged, double-bit event logged");
  endtask

  task automatic finish_run();
    if (unplanned_drops != reported_drops) begin
      fail($sformatf(
           "%0d events dropped outside the one-bank stream", unplanned_drops - reported_drops));
    end
    if (errors == 0) begin
      $display("TB_ACCUM PASS build %0d, %0d cycles, %0d increments", Build, cycle, accepted);
      $finish;
    end else begin
      $display("TB_ACCUM FAIL build %0d, %0d errors", Build, errors);
      $fatal(1);
    end
  endtask

endmodule

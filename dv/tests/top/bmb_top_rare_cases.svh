// Top-level tests of maintenance by the host, a search given up mid-pixel and the abort queue

  // Shared helpers

  // A target on every pixel, so every pixel has a window and the estimation takes its full time
  task automatic scene_every_pixel(real ambient_per_shot, real photons);
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = ambient_per_shot / real'(1 << TimeBits);
      spad.add_target(pixel, 300.0 + real'($urandom_range(15600)), photons);
    end
  endtask

  // Records as they leave the fine estimator, in order
  int record_frames[$];
  int record_pixels[$];
  bit record_marks[$];
  longint unsigned record_cycles[$];

  task automatic watch_results();
    forever begin
      @(negedge clk);
      if (u_dut.res_valid && u_dut.res_ready) begin
        record_frames.push_back(int'(u_dut.res.body.frame));
        record_pixels.push_back(int'(u_dut.res.body.pixel));
        record_marks.push_back(u_dut.res.stale);
        record_cycles.push_back(cycle);
      end
    end
  endtask

  function automatic int records_of(int frame);
    int count = 0;
    foreach (record_frames[index]) if (record_frames[index] == frame) count++;
    return count;
  endfunction

  function automatic longint unsigned first_record_cycle(int frame);
    foreach (record_frames[index]) if (record_frames[index] == frame) return record_cycles[index];
    return 0;
  endfunction

  // Aborts the next frame that runs, by a repeated sequence number one shot into its coarse
  // phase, then holds the markers back while half 0 is drained and cleared
  task automatic abort_one_shot_in(int unsigned pause);
    int unsigned aborts = sb.frames.aborts;
    while (!(sb.frames.running && sb.frames.phase == PhaseCoarse)) @(negedge clk);
    wait_frame_index(sb.frames.frame, 1);
    markers.jump_delta = 0;
    markers.jump_pending = 1'b1;
    while (sb.frames.aborts == aborts) @(posedge clk);
    drive_markers = 1'b0;
    $display("abort of frame %0d at cycle %0d", sb.frames.aborted_frames[$], cycle);
    cycles(pause);
  endtask

  // Maintenance by the host

  localparam bit [31:0] MaintGo = 32'h1;
  localparam bit [31:0] MaintWrite = 32'h2;
  localparam bit [31:0] MaintRaw = 32'h4;
  localparam bit [31:0] MaintBusy = 32'h1;
  localparam bit [31:0] MaintDone = 32'h2;
  localparam int unsigned MaintBank = 3;
  localparam int unsigned MaintRow = 1200;
  localparam int unsigned PreloadPixel = 40;
  localparam int unsigned PreloadWord = 25;
  localparam int unsigned PreloadClip = 5;
  localparam bit [79:0] MaintPattern = 80'h3_9E4B_17C2_D85A_6F31;
  localparam bit [79:0] MaintPatternOther = 80'h0_5A61_C3F0_0E97_2B48;
  string maint_names[6] = '{"MAINT_CTRL", "MAINT_ADDR", "MAINT_DATA0", "MAINT_DATA1",
                            "MAINT_DATA2", "MAINT_CHECK"};

  function automatic bit [79:0] maint_mask();
    return (80'h1 << data_bits(Cfg)) - 1;
  endfunction

  // Logical data bit of bit j of slice s
  function automatic int unsigned slice_bit(int unsigned slice, int unsigned index);
    return slice * hist_slice_data_bits(Cfg) + index;
  endfunction

  task automatic maint_load(int unsigned bank, int unsigned row, bit [79:0] data,
                            bit [23:0] check);
    reg_write("MAINT_ADDR", (bank << 16) | row);
    reg_write("MAINT_DATA0", data[31:0]);
    reg_write("MAINT_DATA1", data[63:32]);
    reg_write("MAINT_DATA2", 32'(data[79:64]));
    reg_write("MAINT_CHECK", 32'(check));
  endtask

  // Starts a request and polls until its response has arrived
  task automatic maint_go(bit [31:0] ctrl, output bit [31:0] status, input string what);
    bit [31:0] data;
    reg_write("MAINT_CTRL", ctrl | MaintGo);
    reg_read("MAINT_CTRL", data);
    if (data != (ctrl & (MaintWrite | MaintRaw)))
      fail($sformatf("%s: MAINT_CTRL reads 0x%08h after a write of 0x%08h (GO reads 0)", what,
                     data, ctrl | MaintGo));
    for (int tries = 0; tries < 100; tries++) begin
      reg_read("MAINT_STATUS", status);
      if (!status[0] && status[1]) return;
    end
    fail($sformatf("%s: no response, MAINT_STATUS 0x%08h", what, status));
  endtask

  task automatic maint_read(int unsigned bank, int unsigned row, output bit [79:0] data,
                            output bit [23:0] check, output bit [31:0] status,
                            output bit [23:0] syndrome, input string what);
    bit [31:0] word;
    reg_write("MAINT_ADDR", (bank << 16) | row);
    maint_go(32'h0, status, what);
    reg_read("MAINT_DATA0", word);
    data[31:0] = word;
    reg_read("MAINT_DATA1", word);
    data[63:32] = word;
    reg_read("MAINT_DATA2", word);
    if (word[31:16] != 0) fail($sformatf("%s: MAINT_DATA2 0x%08h has bits above 15", what, word));
    data[79:64] = word[15:0];
    reg_read("MAINT_CHECK", word);
    if (word[31:24] != 0) fail($sformatf("%s: MAINT_CHECK 0x%08h has bits above 23", what, word));
    check = word[23:0];
    reg_read("MAINT_SYNDROME", word);
    if (word[31:24] != 0)
      fail($sformatf("%s: MAINT_SYNDROME 0x%08h has bits above 23", what, word));
    syndrome = word[23:0];
  endtask

  // A read whose status, data and syndrome are all given
  task automatic maint_expect(int unsigned bank, int unsigned row, bit [31:0] status_expected,
                              bit [79:0] data_expected, string what,
                              output bit [23:0] check, output bit [23:0] syndrome);
    bit [79:0] data;
    bit [31:0] status;
    maint_read(bank, row, data, check, status, syndrome, what);
    $display("maintenance %s: bank %0d row %0d MAINT_STATUS 0x%08h data 0x%020h check 0x%06h syndrome 0x%06h",
             what, bank, row, status, data, check, syndrome);
    if (status != status_expected)
      fail($sformatf("%s: MAINT_STATUS 0x%08h, expected 0x%08h", what, status, status_expected));
    if (data != data_expected)
      fail($sformatf("%s: data 0x%020h, expected 0x%020h", what, data, data_expected));
  endtask

  // Syndrome byte of one slice is a single-bit or an address column: odd weight of three or
  // more for a data or address bit, the unit vector for a check bit
  function automatic bit odd_column(bit [7:0] syndrome);
    return $countones(syndrome) >= 3 && $countones(syndrome) % 2 == 1;
  endfunction

  // Every maintenance register keeps its value through a refused write
  task automatic maint_refused(string what, int unsigned count = 6);
    bit [31:0] value_before;
    bit [31:0] value_after;
    bit slverr;
    foreach (maint_names[index]) begin
      if (index >= int'(count)) break;
      reg_read(maint_names[index], value_before);
      apb.write(reg_addr(maint_names[index], 0), 32'h0000_5A5A ^ value_before, slverr);
      reg_read(maint_names[index], value_after);
      if (!slverr) fail($sformatf("%s: write of %s without PSLVERR", what, maint_names[index]));
      if (value_after != value_before)
        fail($sformatf("%s: %s 0x%08h after a refused write, 0x%08h before", what,
                       maint_names[index], value_after, value_before));
    end
  endtask

  // The maintenance registers are not idle-only: each takes a write during a frame and then
  // gets its value back
  task automatic maint_accepted(string what);
    bit [31:0] masks[5] = '{32'h0007_07FF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF,
                            32'h00FF_FFFF};
    bit [31:0] value_before;
    bit [31:0] value_after;
    bit [31:0] written;
    bit slverr;
    for (int index = 1; index < 6; index++) begin
      reg_read(maint_names[index], value_before);
      written = (32'h0000_5A5A ^ value_before) & masks[index - 1];
      apb.write(reg_addr(maint_names[index], 0), written, slverr);
      reg_read(maint_names[index], value_after);
      if (slverr) fail($sformatf("%s: write of %s refused", what, maint_names[index]));
      if (value_after != written)
        fail($sformatf("%s: %s 0x%08h after a write of 0x%08h", what, maint_names[index],
                       value_after, written));
      apb.write(reg_addr(maint_names[index], 0), value_before, slverr);
    end
  endtask

  task automatic test_maint_host();
    int unsigned slices = hist_slices(Cfg);
    int unsigned slice_data = hist_slice_data_bits(Cfg);
    bit [79:0] mask = maint_mask();
    bit [79:0] pattern = MaintPattern & mask;
    bit [79:0] data;
    bit [79:0] preload;
    bit [23:0] check;
    bit [23:0] code;
    bit [23:0] syndrome;
    bit [23:0] row_syndrome;
    bit [23:0] bank_syndrome;
    bit [23:0] zero_code[3];
    bit [31:0] status;
    bit [31:0] word;
    bit slverr;
    int unsigned bank;
    int unsigned row;
    int unsigned counts[4] = '{60, 900, 450, 30};
    int unsigned expected_counts[];
    ctx_t expected;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);

    // Normal write: encoded with the address, response all zero, data registers as written
    maint_load(MaintBank, MaintRow, pattern, 24'h0);
    maint_go(MaintWrite, status, "normal write");
    reg_read("MAINT_SYNDROME", word);
    if (status != MaintDone || word != 0)
      fail($sformatf("normal write: MAINT_STATUS 0x%08h MAINT_SYNDROME 0x%08h, expected DONE only",
                     status, word));
    reg_read("MAINT_DATA0", word);
    if (word != pattern[31:0]) fail($sformatf("normal write: MAINT_DATA0 0x%08h changed", word));

    // The read loads the stored word over whatever the data registers hold
    maint_load(MaintBank, MaintRow, ~pattern, 24'hFFFFFF);
    maint_expect(MaintBank, MaintRow, MaintDone, pattern, "read after a normal write", code,
                 syndrome);
    if (syndrome != 0) fail($sformatf("read after a normal write: syndrome 0x%06h", syndrome));
    for (int slice = 0; slice < 3; slice++)
      if (slice >= int'(slices) && code[8*slice+:8] != 0)
        fail($sformatf("check bits 0x%06h in a slice beyond the build", code));

    // The stored check bits written back raw give the same word
    maint_load(MaintBank, MaintRow, pattern, code);
    maint_go(MaintWrite | MaintRaw, status, "raw write");
    maint_expect(MaintBank, MaintRow, MaintDone, pattern, "raw write of the stored code", check,
                 syndrome);
    if (check != code || syndrome != 0)
      fail($sformatf("raw write of the stored code: check 0x%06h syndrome 0x%06h, expected 0x%06h and 0",
                     check, syndrome, code));

    // One check bit flipped per slice: corrected, the syndrome is that bit's unit vector
    for (int slice = 0; slice < int'(slices); slice++) begin
      bit [23:0] flipped = code ^ (24'h1 << (8 * slice + slice + 1));
      maint_load(MaintBank, MaintRow, pattern, flipped);
      maint_go(MaintWrite | MaintRaw, status, "raw write");
      maint_expect(MaintBank, MaintRow, MaintDone | (32'h10 << slice), pattern,
                   $sformatf("check bit %0d of slice %0d flipped", slice + 1, slice), check,
                   syndrome);
      if (check != flipped || syndrome != (24'h1 << (8 * slice + slice + 1)))
        fail($sformatf("check bit flipped in slice %0d: stored check 0x%06h syndrome 0x%06h, expected 0x%06h and 0x%06h",
                       slice, check, syndrome, flipped, 24'h1 << (8 * slice + slice + 1)));
    end

    // One data bit flipped per slice: corrected data, an odd column of three or more
    for (int slice = 0; slice < int'(slices); slice++) begin
      int unsigned index = slice_bit(slice, 5 + 3 * slice);
      maint_load(MaintBank, MaintRow, pattern ^ (80'h1 << index), code);
      maint_go(MaintWrite | MaintRaw, status, "raw write");
      maint_expect(MaintBank, MaintRow, MaintDone | (32'h10 << slice), pattern,
                   $sformatf("data bit %0d flipped", index), check, syndrome);
      for (int other = 0; other < 3; other++)
        if ((other == slice) != (syndrome[8*other+:8] != 0) ||
            (other == slice && !odd_column(syndrome[8*other+:8])))
          fail($sformatf("data bit %0d flipped: syndrome 0x%06h", index, syndrome));
    end

    // Two data bits in slice 0: uncorrectable, an even non-zero syndrome
    maint_load(MaintBank, MaintRow, pattern ^ (80'h1 << 2) ^ (80'h1 << 11), code);
    maint_go(MaintWrite | MaintRaw, status, "raw write");
    maint_read(MaintBank, MaintRow, data, check, status, syndrome, "two data bits flipped");
    if (status != (MaintDone | 32'h100) || syndrome[7:0] == 0 ||
        $countones(syndrome[7:0]) % 2 != 0 || syndrome[23:8] != 0)
      fail($sformatf("two data bits flipped in slice 0: MAINT_STATUS 0x%08h syndrome 0x%06h, expected 0x%08h and an even syndrome",
                     status, syndrome, MaintDone | 32'h100));

    // The code of one row stored in a row or a bank one address bit away: address error in
    // every slice
    row = MaintRow ^ 16;
    maint_load(MaintBank, row, pattern, code);
    maint_go(MaintWrite | MaintRaw, status, "raw write");
    maint_read(MaintBank, row, data, check, status, syndrome, "row bit 4 away");
    if (status != (MaintDone | (((32'h1 << slices) - 1) << 12)))
      fail($sformatf("code of row %0d in row %0d: MAINT_STATUS 0x%08h, expected an address error in every slice",
                     MaintRow, row, status));
    row_syndrome = syndrome;
    bank = MaintBank ^ 1;
    maint_load(bank, MaintRow, pattern, code);
    maint_go(MaintWrite | MaintRaw, status, "raw write");
    maint_read(bank, MaintRow, data, check, status, syndrome, "bank bit 0 away");
    if (status != (MaintDone | (((32'h1 << slices) - 1) << 12)))
      fail($sformatf("code of bank %0d in bank %0d: MAINT_STATUS 0x%08h, expected an address error in every slice",
                     MaintBank, bank, status));
    bank_syndrome = syndrome;
    for (int slice = 0; slice < int'(slices); slice++)
      if (!odd_column(row_syndrome[8*slice+:8]) || !odd_column(bank_syndrome[8*slice+:8]))
        fail($sformatf("moved code: syndromes 0x%06h and 0x%06h, not address columns",
                       row_syndrome, bank_syndrome));

    // Zero written back normally into every word touched, so no frame meets a bad code
    foreach (maint_names[index]) if (index >= 2) reg_write(maint_names[index], 0);
    reg_write("MAINT_ADDR", (MaintBank << 16) | MaintRow);
    maint_go(MaintWrite, status, "clean");
    reg_write("MAINT_ADDR", (MaintBank << 16) | (MaintRow ^ 16));
    maint_go(MaintWrite, status, "clean");
    reg_write("MAINT_ADDR", (bank << 16) | MaintRow);
    maint_go(MaintWrite, status, "clean");
    maint_expect(MaintBank, MaintRow, MaintDone, '0, "cleaned word", zero_code[0], syndrome);
    maint_expect(MaintBank, MaintRow ^ 16, MaintDone, '0, "cleaned word", zero_code[1], syndrome);
    maint_expect(bank, MaintRow, MaintDone, '0, "cleaned word", zero_code[2], syndrome);

    // The code is linear in the data and the folded address, so a moved code shows the
    // difference of the two addresses' codes of a zero word
    if (row_syndrome != (zero_code[0] ^ zero_code[1]) || bank_syndrome != (zero_code[0] ^ zero_code[2]))
      fail($sformatf("moved code: syndromes 0x%06h and 0x%06h, the zero words' codes differ by 0x%06h and 0x%06h",
                     row_syndrome, bank_syndrome, zero_code[0] ^ zero_code[1],
                     zero_code[0] ^ zero_code[2]));

    // A write while a read is open is refused (BUSY is set from the cycle after GO)
    reg_write("MAINT_ADDR", (MaintBank << 16) | MaintRow);
    apb.lock.get();
    @(negedge clk);
    exact_transfer(1'b1, reg_addr("MAINT_CTRL", 0), MaintGo, word, slverr);
    exact_transfer(1'b1, reg_addr("MAINT_ADDR", 0), (MaintBank << 16) | 7, word, slverr);
    apb.lock.put();
    if (!slverr) fail("MAINT_ADDR written in the cycle after GO without PSLVERR");
    for (int tries = 0; tries < 100; tries++) begin
      reg_read("MAINT_STATUS", status);
      if (!status[0]) break;
    end
    reg_read("MAINT_ADDR", word);
    if (word != ((MaintBank << 16) | MaintRow))
      fail($sformatf("MAINT_ADDR 0x%08h after a write refused while BUSY", word));

    // A write left open when the self-test starts is finished first, and the self-test
    // refuses maintenance writes while it runs
    maint_load(5, 300, MaintPatternOther & mask, 24'h0);
    apb.lock.get();
    @(negedge clk);
    exact_transfer(1'b1, reg_addr("MAINT_CTRL", 0), MaintGo | MaintWrite, word, slverr);
    exact_transfer(1'b1, reg_addr("SELFTEST_CTRL", 0), 32'h1, word, slverr);
    apb.lock.put();
    if (slverr) fail("SELFTEST_CTRL.GO refused with a maintenance write open");
    reg_read("SELFTEST_STATUS", status);
    if (!status[0]) fail($sformatf("SELFTEST_STATUS 0x%08h straight after GO", status));
    else maint_refused("during the self-test", 3);
    for (int tries = 0; tries < 400; tries++) begin
      reg_read("SELFTEST_STATUS", status);
      if (status[1]) break;
      cycles(16);
    end
    if (status != 32'h3F02)
      fail($sformatf("self-test after a maintenance write: SELFTEST_STATUS 0x%08h, expected 0x00003F02",
                     status));
    maint_expect(5, 300, MaintDone, MaintPatternOther & mask, "write finished before the self-test",
                 check, syndrome);
    foreach (maint_names[index]) if (index >= 2) reg_write(maint_names[index], 0);
    reg_write("MAINT_ADDR", (5 << 16) | 300);
    maint_go(MaintWrite, status, "clean");
    for (int step = 0; step < 3; step++) check_word_zero(0, step, "after the self-test");

    // Counts left in a coarse word by the host are part of the next frame's histogram: the
    // search sees them and the scan hands the clip count to the pixel's loss counter
    preload = 0;
    for (int counter = 0; counter < CountersPerWord; counter++)
      preload |= 80'(counts[counter]) << (counter * Cfg.CounterBits);
    preload |= 80'(PreloadClip) << (CountersPerWord * Cfg.CounterBits);
    bank = bmb_ref_pkg::ref_bank(Cfg, PreloadPixel, PreloadWord);
    row = bmb_ref_pkg::ref_row(Cfg, 0, PreloadPixel, PreloadWord);
    maint_load(bank, row, preload, 24'h0);
    maint_go(MaintWrite, status, "preload");
    maint_expect(bank, row, MaintDone, preload, "preload", check, syndrome);
    expected_counts = new[Cfg.CoarseBins];
    foreach (expected_counts[bin]) expected_counts[bin] = 0;
    for (int counter = 0; counter < CountersPerWord; counter++)
      expected_counts[PreloadWord * CountersPerWord + counter] = counts[counter];
    expected = bmb_ref_pkg::ref_peak(Cfg, sb.shadow, expected_counts, 1'b0,
                                     PixelBits'(PreloadPixel));
    scene_targets(1.0, 0.6);
    spad.ambient_per_tick[PreloadPixel] = 0.0;
    spad.targets[PreloadPixel].delete();
    start_frames();
    wait_frame_index(0, 3);
    // The scoreboard counts the preload as accepted events of the coarse half, once the
    // frame's first marker has settled the half's earlier readouts
    sb.pending[0][PreloadPixel] += longint'(counts[0] + counts[1] + counts[2] + counts[3] +
                                           PreloadClip);
    sb.accepted_pixel[PreloadPixel] += longint'(counts[0] + counts[1] + counts[2] + counts[3] +
                                                PreloadClip);
    maint_accepted("during a frame");
    wait_frame_index(0, 64 + 16);
    begin
      int key = 0 * PixelsMax + PreloadPixel;
      bit [31:0] loss;
      for (int bin = 0; bin < int'(Cfg.CoarseBins); bin++)
        if (sb.coarse_hist[PreloadPixel][bin] != expected_counts[bin])
          fail($sformatf("preload: pixel %0d bin %0d scanned %0d, the host wrote %0d",
                         PreloadPixel, bin, sb.coarse_hist[PreloadPixel][bin],
                         expected_counts[bin]));
      if (!sb.ctx_store.exists(key)) fail("preload: no context for the preloaded pixel");
      else if (sb.ctx_store[key] != expected)
        fail($sformatf("preload: context %h, the model gives %h from the preloaded word",
                       sb.ctx_store[key], expected));
      read_loss(PreloadPixel, loss);
      $display("FIGURE maint_host preloaded pixel %0d: window valid %b base %0d, LOSS %0d",
               PreloadPixel, expected.win_valid, expected.base[0], loss);
      if (sb.loss_seen[PreloadPixel] != PreloadClip)
        fail($sformatf("preload: LOSS[%0d] %0d, the word's clip count was %0d",
                       PreloadPixel, sb.loss_seen[PreloadPixel], PreloadClip));
    end
    run_frames(1);
    stop_frames();
    drain_block();
    maint_expect(bank, row, MaintDone, '0, "preloaded word after its scan", check, syndrome);
    final_checks(1'b1);
    check_record_count();
    $display("FIGURE maint_host records %0d checked %0d", sb.res_count, sb.res_checked);
    if (sb.res_checked != sb.res_count || sb.res_count == 0)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
  endtask

  // The peak search given up halfway through a pixel's words

  localparam int unsigned GiveUpPixel = 50;
  localparam int unsigned GiveUpWord = 40;
  localparam int unsigned GiveUpLimit = 64;
  localparam int unsigned GiveUpStall = 100;
  int give_up_words_seen = -1;

  // The scan pauses after the given word of half 0, as it would behind a busy bank port. Valid
  // and ready are both held low, so the accumulator keeps the next word.
  task automatic stall_scan(int unsigned pixel, int unsigned word, int unsigned stall);
    forever begin
      @(negedge clk);
      if (u_dut.scan_valid && u_dut.scan_ready && !u_dut.scan.half &&
          u_dut.scan.pixel == PixelBits'(pixel) && u_dut.scan.word == WordMaxBits'(word))
        break;
    end
    @(negedge clk);
    force u_dut.scan_valid = 1'b0;
    force u_dut.scan_ready = 1'b0;
    $display("scan held after pixel %0d word %0d for %0d cycles from cycle %0d", pixel, word,
             stall, cycle);
    repeat (stall) @(negedge clk);
    release u_dut.scan_valid;
    release u_dut.scan_ready;
  endtask

  task automatic watch_give_up(int unsigned pixel);
    forever begin
      @(negedge clk);
      if (u_dut.ctx_valid && u_dut.ctx.pixel == PixelBits'(pixel) &&
          u_dut.ctx.cause == CauseWatchdog) begin
        give_up_words_seen = int'(sb.scan_words[0][pixel]);
        $display("context of pixel %0d given up at cycle %0d with %0d of its words taken", pixel,
                 cycle, give_up_words_seen);
      end
    end
  endtask

  task automatic test_peak_give_up();
    bit [31:0] value_before;
    bit [31:0] value_after;
    int unsigned counts[16];
    longint frame_causes[8];
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcWatchdog);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    wait_frame_index(1, 60);
    clear_status(32'hFFFF);
    pop_vectors(counts);
    fork
      watch_give_up(GiveUpPixel);
    join_none

    // The estimation of frame 0 ends by the gap start, so only the search sees the limit
    wait_frame_index(1, 64);
    reg_write("WATCHDOG", GiveUpLimit);
    reg_read("WATCHDOGS", value_before);
    stall_scan(GiveUpPixel, GiveUpWord, GiveUpStall);
    wait_frame_index(1, 64 + 16);
    reg_read("WATCHDOGS", value_after);
    reg_write("WATCHDOG", 1000000);
    expect_one_vector(RefSrcWatchdog, "search given up");

    // The given-up entry as the host sees it: no window, ambient 0, cause watchdog, tag 1
    begin
      bit [31:0] ambient;
      bit [31:0] context_word;
      bit [31:0] window;
      bit [31:0] window_high;
      reg_read("CONTEXT", ambient, GiveUpPixel);
      reg_read("CONTEXT_HIGH", context_word, GiveUpPixel);
      reg_read("WINDOW", window, GiveUpPixel);
      reg_read("WINDOW_HIGH", window_high, GiveUpPixel);
      $display("FIGURE peak_give_up pixel %0d CONTEXT 0x%08h 0x%08h WINDOW 0x%08h 0x%08h",
               GiveUpPixel, ambient, context_word, window, window_high);
      if (ambient != 0 || context_word != ((32'(CauseWatchdog) << 4) | (32'h1 << 2)))
        fail($sformatf("CONTEXT[%0d] 0x%08h 0x%08h, expected ambient 0, no window, tag 1 and cause watchdog",
                       GiveUpPixel, ambient, context_word));
      if (window[14] || window[17:16] != 2'd1 || window_high[14])
        fail($sformatf("WINDOW[%0d] 0x%08h 0x%08h, expected no valid window and tag 1",
                       GiveUpPixel, window, window_high));
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();

    foreach (frame_causes[cause])
      frame_causes[cause] = sb.cause_records.exists(1) ? sb.cause_records[1][cause] : 0;
    $display("FIGURE peak_give_up WATCHDOGS +%0d, contexts given up %0d with %0d of %0d words taken, frame 1 records cause 0 %0d cause 4 %0d, records checked %0d of %0d",
             value_after - value_before, sb.watchdog_ctx, give_up_words_seen, sb.words_per_pixel,
             frame_causes[CauseNone], frame_causes[CauseWatchdog], sb.res_checked, sb.res_count);
    if (value_after - value_before != 1)
      fail($sformatf("WATCHDOGS went up by %0d for one stall beyond the limit", value_after - value_before));
    if (sb.watchdog_ctx != 1 || give_up_words_seen != int'(GiveUpWord) + 1)
      fail($sformatf("%0d contexts given up, pixel %0d with %0d words taken, expected one with %0d",
                     sb.watchdog_ctx, GiveUpPixel, give_up_words_seen, GiveUpWord + 1));
    if (frame_causes[CauseWatchdog] != 1 || frame_causes[CauseNone] != Cfg.Pixels - 1)
      fail($sformatf("frame 1 has %0d records with cause watchdog and %0d with cause 0",
                     frame_causes[CauseWatchdog], frame_causes[CauseNone]));
    if (sb.fine_watchdogs != 0) fail("the estimator gave up a pixel");
    for (int frame = 0; frame < 3; frame++)
      if (frame != 1 && (!sb.cause_records.exists(frame) ||
                         sb.cause_records[frame][CauseNone] != Cfg.Pixels))
        fail($sformatf("frame %0d lacks %0d records with cause 0", frame, Cfg.Pixels));
    if (sb.res_checked != sb.res_count - 1)
      fail($sformatf("%0d of %0d records checked against the model, expected all but one",
                     sb.res_checked, sb.res_count));
  endtask

  // A stale mark on aborted frames waiting in the abort queue. With TS_PRESCALE 0, frame 2
  // starts so that the next sweep finds it 16,384 ticks old or more while frame 1 is still
  // being estimated, and frame 3, started after frame 2 was aborted, younger. Time is then
  // nearly stopped, so frame 3 is judged at commit against MAX_AGE alone.
  localparam int unsigned StaleAgeAtSweep = 18200;
  localparam int unsigned StaleSplitAge = 8000;

  task automatic test_stale_aborted();
    bit [31:0] data;
    bit [31:0] sweeps_before;
    bit [31:0] marked_before;
    bit [31:0] age_drops_before;
    bit [31:0] sweeps;
    bit [31:0] marked;
    bit [31:0] age_drops;
    int unsigned target;
    int unsigned length = 64 + 16 + 24;
    longint unsigned sweep_cycle;
    int unsigned stale_count[4];
    int unsigned ring_count[4];
    int unsigned frame2_ring = 0;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_every_pixel(1.0, 0.6);
    fork
      watch_sweeps();
      watch_results();
    join_none
    start_frames();
    run_frames(1);

    // Frame 1 holds before its end marker until the timestamp is where frame 2 must start
    wait_frame_index(1, length - 1);
    drive_markers = 1'b0;
    reg_write("TS_PRESCALE", 0);
    reg_read("TIMESTAMP", data);
    target = 32768 - StaleAgeAtSweep;
    cycles((target - data[14:0] + 32768) % 32768);
    reg_read("SWEEPS", sweeps_before);
    reg_read("SWEEP_MARKED", marked_before);
    drive_markers = 1'b1;
    while (!(sb.frames.running && sb.frames.frame == 2)) @(negedge clk);
    reg_read("TIMESTAMP", data);
    $display("frame 2 starts at timestamp %0d, cycle %0d", data[15:0], cycle);

    // Frames 2 and 3 aborted while frame 1 is estimated
    abort_one_shot_in(2500);
    drive_markers = 1'b1;
    abort_one_shot_in(0);
    reg_read("RING_DROP_AGE", age_drops_before);
    for (int pixel = 0; pixel < Cfg.Pixels; pixel += 2)
      reg_write("MAX_AGE", StaleSplitAge, pixel);
    reg_read("SWEEPS", data);
    if (data != sweeps_before) fail("a sweep passed before both frames were aborted");

    // The sweep, then time all but stopped
    while (sweep_cycles.size() == 0 || sweep_cycles[$] < sb.frames.start_cycle[2]) @(negedge clk);
    sweep_cycle = sweep_cycles[$];
    reg_write("TS_PRESCALE", 16'hFFFF);
    $display("sweep at timestamp %0d, cycle %0d: records of frame 1 so far %0d, of frame 2 %0d",
             sweep_values[$], sweep_cycle, records_of(1), records_of(2));
    if (records_of(2) != 0 && first_record_cycle(2) < sweep_cycle)
      fail("frame 2 left the abort queue before the sweep, so the case is not reached");
    if (records_of(1) == Cfg.Pixels)
      fail("frame 1 was estimated before the sweep, so the case is not reached");
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();

    // Marks at the estimator output, and what reached the ring
    foreach (stale_count[frame]) begin
      stale_count[frame] = 0;
      ring_count[frame] = 0;
    end
    foreach (record_frames[index])
      if (record_frames[index] < 4 && record_marks[index]) stale_count[record_frames[index]]++;
    foreach (sb.ring_store[key]) if (key / PixelsMax < 4) ring_count[key / PixelsMax]++;
    reg_read("SWEEPS", sweeps);
    reg_read("SWEEP_MARKED", marked);
    reg_read("RING_DROP_AGE", age_drops);
    $display("FIGURE stale_aborted frames 1 to 3: stale records %0d %0d %0d, in the ring %0d %0d %0d; SWEEPS +%0d SWEEP_MARKED +%0d RING_DROP_AGE +%0d after the aborts; mark errors %0d",
             stale_count[1], stale_count[2], stale_count[3], ring_count[1], ring_count[2],
             ring_count[3], sweeps - sweeps_before, marked - marked_before,
             age_drops - age_drops_before, stale_wrong);
    if (stale_wrong != 0)
      fail($sformatf("%0d records with the wrong stale mark", stale_wrong));
    if (records_of(2) != Cfg.Pixels || stale_count[2] != Cfg.Pixels || ring_count[2] != 0)
      fail($sformatf("frame 2: %0d records, %0d marked stale, %0d in the ring; expected %0d, %0d and 0",
                     records_of(2), stale_count[2], ring_count[2], Cfg.Pixels, Cfg.Pixels));
    if (records_of(3) != Cfg.Pixels || stale_count[3] != 0 || ring_count[3] != Cfg.Pixels / 2)
      fail($sformatf("frame 3: %0d records, %0d marked stale, %0d in the ring; expected %0d, 0 and %0d",
                     records_of(3), stale_count[3], ring_count[3], Cfg.Pixels, Cfg.Pixels / 2));
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      bit in_ring = sb.ring_store.exists(3 * PixelsMax + pixel);
      if (in_ring != pixel[0])
        fail($sformatf("frame 3 pixel %0d %s the ring with MAX_AGE %0d", pixel,
                       in_ring ? "reached" : "missed", pixel[0] ? 16383 : StaleSplitAge));
    end
    if (sweeps - sweeps_before != 1)
      fail($sformatf("SWEEPS went up by %0d, expected one sweep", sweeps - sweeps_before));
    if (marked - marked_before < Cfg.Pixels)
      fail($sformatf("SWEEP_MARKED went up by %0d, fewer than the %0d table entries",
                     marked - marked_before, Cfg.Pixels));

    // Every table entry was older than 16,384 ticks at the sweep, and no record written
    // after it was a fresh one with cause 0
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      reg_read("LG", data, pixel);
      if (data != LgWordStale)
        fail($sformatf("LG[%0d] word 0 reads 0x%08h, expected STALE", pixel, data));
    end
    for (int word = 1; word < 4; word++) begin
      reg_read($sformatf("LG_WORD%0d", word), data, Cfg.Pixels - 1);
      if (data != LgWordStale)
        fail($sformatf("LG[%0d] word %0d reads 0x%08h, expected STALE", Cfg.Pixels - 1, word, data));
    end
  endtask

  // Four aborted frames fill the abort queue while frame 0 is estimated. Markers that come
  // while it is full start no frame; the tracker is told so by clearing its enable.
  localparam int unsigned HeldMarkers = 3;

  task automatic test_abort_queue_full();
    bit [31:0] data;
    bit [31:0] frames_before;
    int unsigned counts[16];
    int order[$];
    string order_text = "";
    bit order_good;
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_every_pixel(1.0, 0.6);
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcFrameAbort);
    fork
      watch_results();
      watch_abort_queue();
    join_none
    start_frames();
    run_frames(1);
    // Each pause covers the drain and empty of half 0, about 2,600 cycles on an idle port
    // and longer beside the estimation's scan (Frame sequencer, Abort)
    for (int abort = 0; abort < 4; abort++) begin
      drive_markers = 1'b1;
      abort_one_shot_in(4000);
    end
    reg_read("FRAMES", frames_before);
    $display("queue full at cycle %0d: records of frame 0 so far %0d", cycle, records_of(0));

    // Markers while the queue is full, the first with a jump, which no running frame sees
    sb.frames.enable = 1'b0;
    drive_markers = 1'b1;
    wait_shots(1);
    markers.jump_delta = 1000;
    markers.jump_pending = 1'b1;
    repeat (HeldMarkers - 1) wait_shots(1);
    cycles(200);
    drive_markers = 1'b0;
    reg_read("STATUS", data);
    $display("FIGURE abort_queue_full after %0d markers with the queue full: STATUS 0x%08h, FRAMES %0d, queue held up to %0d, frame 0 records %0d",
             HeldMarkers, data, frames_before, abort_queue_peak, records_of(0));
    if (records_of(0) == Cfg.Pixels)
      fail("frame 0 was estimated before the held markers, so the case is not reached");
    if (data[0] || data[3:2] != PhaseIdle || data[27:16] != 12'd4)
      fail($sformatf("STATUS 0x%08h with the queue full, expected not idle, phase idle, frame 4",
                     data));
    reg_read("FRAMES", data);
    if (data != frames_before) fail($sformatf("FRAMES %0d after markers with the queue full, %0d before", data, frames_before));

    // Once the first queued frame has been sent, the next marker starts frame 5
    while (records_of(1) < Cfg.Pixels) cycles(64);
    cycles(64);
    sb.frames.enable = 1'b1;
    drive_markers = 1'b1;
    wait_frame_index(5, 2);
    stop_frames();
    while (!sb.frames.was_done(5)) cycles(256);
    drive_markers = 1'b0;
    drain_block();
    final_checks(1'b1);
    check_record_count();
    void'(sb.check_abort_records());
    expect_one_vector(RefSrcFrameAbort, "four aborts");

    // Frames leave in the order they ended or were aborted, each with all its records
    foreach (record_frames[index])
      if (order.size() == 0 || order[$] != record_frames[index]) order.push_back(record_frames[index]);
    order_good = order.size() == 6;
    foreach (order[index]) begin
      order_text = {order_text, $sformatf(" %0d", order[index])};
      if (order[index] != index) order_good = 1'b0;
    end
    reg_read("FRAMES", data);
    $display("FIGURE abort_queue_full record order%s, FRAMES %0d, records %0d checked %0d sequence %0d",
             order_text, data, sb.res_count, sb.res_checked, sb.sequence_checked);
    if (!order_good) fail($sformatf("frames left in the order%s, expected 0 to 5", order_text));
    for (int frame = 0; frame < 6; frame++)
      if (records_of(frame) != Cfg.Pixels)
        fail($sformatf("frame %0d has %0d records", frame, records_of(frame)));
    if (data != 6 || sb.frames.started != 6)
      fail($sformatf("FRAMES %0d, tracker %0d, expected 6", data, sb.frames.started));
    if (abort_queue_peak != 4) fail($sformatf("abort queue held up to %0d frames", abort_queue_peak));
    if (sb.res_checked != 2 * Cfg.Pixels || sb.sequence_checked != 4 * Cfg.Pixels)
      fail($sformatf("%0d records checked against the model and %0d sequence records, expected %0d and %0d",
                     sb.res_checked, sb.sequence_checked, 2 * Cfg.Pixels, 4 * Cfg.Pixels));
  endtask

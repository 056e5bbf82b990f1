// Two ECC events of one scan group in the same cycle (Registers and interrupts, Error log)

  // Two words of one group of pixel 69 (26 in the small build), placed in two banks that the
  // scan reads in the same cycle on an idle port
  localparam int unsigned PairPixel = (Cfg.Pixels > 32) ? 69 : 26;
  localparam int unsigned PairLowBank = (Cfg.Pixels > 32) ? 0 : 2;
  localparam int unsigned PairHighBank = (Cfg.Pixels > 32) ? 7 : 3;
  localparam int unsigned PairGroup = 0;

  function automatic int unsigned pair_word(int unsigned bank);
    return (PairGroup << BankBits) |
           int'(3'(bank) ^ bank_hash(PixelBits'(PairPixel), 3'(PairGroup)));
  endfunction

  // Column of a data bit of slice 0, as the stored check bits of two clean words give it
  task automatic pair_column(int unsigned bank, int unsigned row, int unsigned index,
                             output bit [7:0] column);
    bit [23:0] check_zero;
    bit [23:0] check_bit;
    hi_maint_write(bank, row, '0, "ecc_pair column");
    hi_clean_read(bank, row, '0, check_zero, "ecc_pair column, zero word");
    hi_maint_write(bank, row, 80'h1 << index, "ecc_pair column");
    hi_clean_read(bank, row, 80'h1 << index, check_bit, "ecc_pair column, one bit");
    column = check_zero[7:0] ^ check_bit[7:0];
  endtask

  // A zero word stored with the given flip of slice 0 through an armed maintenance write
  task automatic pair_store(int unsigned bank, int unsigned row, bit [MacroWidth-1:0] flip,
                            string what);
    bit [31:0] data;
    hi_arm(bank, row, 0, flip, '0);
    hi_maint_write(bank, row, '0, what);
    reg_read("INJECT_CTRL", data);
    if (data[0]) fail($sformatf("%s: INJECT_CTRL 0x%08h after the armed write", what, data));
  endtask

  // One frame whose search reads both words, then the counters, status, queue, log and record
  task automatic pair_case(bit single_low, bit [7:0] double_syndrome, string what);
    int unsigned row = hi_row_of(0, PairPixel, pair_word(PairLowBank));
    int unsigned double_bank = single_low ? PairHighBank : PairLowBank;
    int unsigned single_bank = single_low ? PairLowBank : PairHighBank;
    int unsigned frame = sb.frames.started % (1 << FrameBits);
    int unsigned counts[16];
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] events;
    tb_errlog_t entry;
    int key;

    hi_prepare();
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    pair_store(single_bank, row, MacroWidth'(1), {what, ", single-bit word"});
    pair_store(double_bank, row, MacroWidth'(3), {what, ", double-bit word"});

    hi_start_frames();
    run_frames(1);
    stop_frames();
    drain_block();

    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    read_errlog(entry);
    $display("FIGURE ecc_pair %s: frame %0d ECC_CORRECTED +%0d ECC_UNCORRECTABLE +%0d EVENT_STATUS 0x%04h vectors %0d corrected %0d uncorrectable; error log %s",
             what, frame, corrected - corrected_before, uncorrectable - uncorrectable_before,
             events[15:0], counts[RefSrcEccCorrected], counts[RefSrcEccUncorrectable],
             errlog_text(entry));
    if (corrected != corrected_before + 1 || uncorrectable != uncorrectable_before + 1)
      fail($sformatf("%s: ECC_CORRECTED +%0d ECC_UNCORRECTABLE +%0d, expected +1 each", what,
                     corrected - corrected_before, uncorrectable - uncorrectable_before));
    if (!events[RefSrcEccCorrected] || !events[RefSrcEccUncorrectable])
      fail($sformatf("%s: EVENT_STATUS 0x%04h, expected ECC_CORRECTED and ECC_UNCORRECTABLE both set",
                     what, events[15:0]));
    if (counts[RefSrcEccCorrected] != 1 || counts[RefSrcEccUncorrectable] != 1)
      fail($sformatf("%s: %0d ECC_CORRECTED and %0d ECC_UNCORRECTABLE vectors, expected one each",
                     what, counts[RefSrcEccCorrected], counts[RefSrcEccUncorrectable]));
    if (entry.kind != EccDouble || entry.bank != int'(double_bank) || entry.row != int'(row) ||
        entry.slice != 0 || entry.half != 0 || entry.pixel != int'(PairPixel) ||
        entry.frame != int'(frame) || entry.syndrome != double_syndrome)
      fail($sformatf("%s: error log %s, expected kind %0d bank %0d row %0d slice 0 half 0 pixel %0d syndrome 0x%02h frame %0d",
                     what, errlog_text(entry), EccDouble, double_bank, row, PairPixel,
                     double_syndrome, frame));
    key = int'(frame) * PixelsMax + int'(PairPixel);
    if (!sb.ctx_store.exists(key) || sb.ctx_store[key].cause != CauseEcc)
      fail($sformatf("%s: pixel %0d of frame %0d has no context with cause ECC", what, PairPixel,
                     frame));
    check_ecc_record(int'(frame), int'(PairPixel));
  endtask

  task automatic test_ecc_pair();
    int unsigned row = hi_row_of(0, PairPixel, pair_word(PairLowBank));
    bit [7:0] column[2];
    foreach (column[index]) column[index] = '0;
    for (int bank = 0; bank < 8; bank++) begin
      int unsigned word = (PairGroup << BankBits) | (bank & 7);
      int unsigned placed = bmb_ref_pkg::ref_bank(Cfg, PairPixel, word);
      if (bmb_ref_pkg::ref_row(Cfg, 0, PairPixel, word) != row)
        fail($sformatf("word %0d of pixel %0d is not in row %0d", word, PairPixel, row));
      if (placed == PairLowBank || placed == PairHighBank)
        $display("ecc_pair: pixel %0d word %0d is in bank %0d row %0d", PairPixel, word, placed,
                 row);
    end
    if (bmb_ref_pkg::ref_bank(Cfg, PairPixel, pair_word(PairLowBank)) != PairLowBank ||
        bmb_ref_pkg::ref_bank(Cfg, PairPixel, pair_word(PairHighBank)) != PairHighBank)
      fail("the reference placement puts the two words elsewhere");

    sb.allow_partial_scan = 1'b0;
    reset_block();
    wait_cleared();
    setup_block(8, 16, 4);
    spad.stream = StreamOff;

    // Syndrome of two flipped data bits of slice 0: the XOR of their columns
    pair_column(PairHighBank, row, 0, column[0]);
    pair_column(PairHighBank, row, 1, column[1]);
    $display("ecc_pair: slice 0 columns of data bits 0 and 1: 0x%02h 0x%02h", column[0],
             column[1]);

    pair_case(1'b1, column[0] ^ column[1], "single-bit low, double-bit high");
    pair_case(1'b0, column[0] ^ column[1], "double-bit low, single-bit high");
    final_checks(1'b1);
  endtask

// test-top-ecc_pair: two ECC events of one scan group in the same cycle (Interface,
// Interrupts; Registers and interrupts, Error log)

  typedef struct {
    int unsigned bank;
    int unsigned word;
    int unsigned row;
    bit [MacroWidth-1:0] flip;
    ecc_kind_e kind;
  } pair_word_t;

  // One word of group 0 of the pixel in half 0, written clean but for the armed flip of slice 0
  task automatic pair_place(int unsigned pixel, int unsigned bank, bit [MacroWidth-1:0] flip,
                            output pair_word_t item);
    bit [31:0] data;
    item.bank = bank;
    item.word = int'(3'(bank) ^ bank_hash(PixelBits'(pixel), 3'(0)));
    item.row = hi_row_of(0, pixel, item.word);
    item.flip = flip;
    item.kind = hi_expected_kind(flip, 0);
    if (hi_bank_of(pixel, item.word) != bank ||
        item.row != bmb_ref_pkg::ref_row(Cfg, 0, pixel, item.word))
      fail($sformatf("pixel %0d word %0d: bank %0d row %0d, the reference gives bank %0d row %0d",
                     pixel, item.word, hi_bank_of(pixel, item.word), item.row,
                     bmb_ref_pkg::ref_bank(Cfg, pixel, item.word),
                     bmb_ref_pkg::ref_row(Cfg, 0, pixel, item.word)));
    hi_arm(bank, item.row, 0, flip, 0);
    hi_maint_write(bank, item.row, '0, $sformatf("armed write of bank %0d", bank));
    reg_read("INJECT_CTRL", data);
    if (data != 0) fail($sformatf("INJECT_CTRL 0x%08h after the armed write of bank %0d", data, bank));
  endtask

  // Word A of the lower bank and word B of the higher one, faulted while idle, then one frame
  // whose peak search reads both in the same scan step
  task automatic pair_case(string name, int unsigned pixel, int unsigned bank_a,
                           int unsigned bank_b, bit [MacroWidth-1:0] flip_a,
                           bit [MacroWidth-1:0] flip_b);
    pair_word_t word_a;
    pair_word_t word_b;
    pair_word_t worst;
    tb_errlog_t entry;
    int unsigned counts[16];
    int unsigned frame;
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] events;
    int key;

    hi_prepare();
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    pair_place(pixel, bank_a, flip_a, word_a);
    pair_place(pixel, bank_b, flip_b, word_b);
    worst = (word_a.kind == EccCorrected) ? word_b : word_a;

    frame = sb.frames.started % (1 << FrameBits);
    hi_start_frames();
    wait_frame_index(frame, CampaignCoarse + CampaignGap + 1);

    read_errlog(entry);
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    $display("FIGURE ecc_pair %s: pixel %0d banks %0d and %0d, frame %0d: ECC_CORRECTED +%0d ECC_UNCORRECTABLE +%0d EVENT_STATUS 0x%04h vectors %0d/%0d (sources %0d/%0d), error log %s",
             name, pixel, bank_a, bank_b, frame, corrected - corrected_before,
             uncorrectable - uncorrectable_before, events[15:0], counts[SrcEccCorrected],
             counts[SrcEccUncorrectable], SrcEccCorrected, SrcEccUncorrectable,
             errlog_text(entry));

    if (corrected - corrected_before != 1 || uncorrectable - uncorrectable_before != 1)
      fail($sformatf("%s: ECC_CORRECTED +%0d ECC_UNCORRECTABLE +%0d, expected +1 and +1", name,
                     corrected - corrected_before, uncorrectable - uncorrectable_before));
    if (!events[SrcEccCorrected] || !events[SrcEccUncorrectable] ||
        counts[SrcEccCorrected] != 1 || counts[SrcEccUncorrectable] != 1)
      fail($sformatf("%s: EVENT_STATUS 0x%04h with %0d vectors of ECC_CORRECTED and %0d of ECC_UNCORRECTABLE, expected both bits and one vector each",
                     name, events[15:0], counts[SrcEccCorrected], counts[SrcEccUncorrectable]));

    // The uncorrectable event replaces the corrected one whichever comes first
    if (entry.kind != EccDouble || entry.bank != int'(worst.bank) ||
        entry.row != int'(worst.row) || entry.slice != 0 || entry.half != 0 ||
        entry.pixel != int'(pixel) || entry.frame != int'(frame) ||
        !bmb_ref_pkg::ref_syndrome_fits(Cfg, EccDouble, hi_first_flip(worst.flip), entry.syndrome))
      fail($sformatf("%s: error log %s, expected kind %0d bank %0d row %0d slice 0 half 0 pixel %0d frame %0d",
                     name, errlog_text(entry), EccDouble, worst.bank, worst.row, pixel, frame));

    key = int'(frame) * PixelsMax + int'(pixel);
    if (!sb.ctx_store.exists(key) || sb.ctx_store[key].cause != CauseEcc)
      fail($sformatf("%s: pixel %0d frame %0d has no context with cause ECC", name, pixel, frame));

    stop_frames();
    drain_block();
    if (!sb.ring_store.exists(key) || sb.ring_store[key].body.status.cause != CauseEcc)
      fail($sformatf("%s: pixel %0d frame %0d has no record with cause ECC", name, pixel, frame));
  endtask

  task automatic test_ecc_pair();
    // A pixel with two words of one group in the given banks, both written while idle
    int unsigned pixel = (Build == 1) ? 26 : 69;
    int unsigned bank_a = (Build == 1) ? 2 : 0;
    int unsigned bank_b = (Build == 1) ? 3 : 7;
    bit [MacroWidth-1:0] single = MacroWidth'(1) << 9;
    bit [MacroWidth-1:0] double = (MacroWidth'(1) << 2) | (MacroWidth'(1) << 13);
    sb.check_trusted_loss = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(CampaignCoarse, CampaignGap, CampaignFine);
    reg_write("EVENT_ENABLE", EccSources);

    // No photon reaches the pixel, so only the scan reads the two words
    scene_targets(1.0, 0.6);
    spad.targets[pixel].delete();
    spad.ambient_per_tick[pixel] = 0.0;

    pair_case("corrected in A, double in B", pixel, bank_a, bank_b, single, double);
    pair_case("double in A, corrected in B", pixel, bank_a, bank_b, double, single);

    final_checks(1'b1);
    check_record_count();
    if (hi_spoiled != 2) fail($sformatf("%0d altered writes seen for two double-bit faults", hi_spoiled));
  endtask

// Top-level tests of ECC injection armed by the host through the INJECT and LG_INJECT
// registers (Registers and interrupts, Injection; Accumulator, Injection and ECC; Result
// store, Error injection and Table counters and events)

  // ---------------------------------------------------------------------------------------
  // Histogram words and their code, from the Accumulator document
  // ---------------------------------------------------------------------------------------

  localparam bit [31:0] InjectArm = 32'h1;

  // Row {half, pixel, group} and bank w[2:0] ^ bank_hash(pixel, group) (Banks and rows)
  function automatic int unsigned hi_group_bits();
    return word_bits(Cfg) - BankBits;
  endfunction

  function automatic int unsigned hi_row_of(int unsigned half, int unsigned pixel,
                                            int unsigned word);
    return (half << (pixel_idx_bits(Cfg) + hi_group_bits())) | (pixel << hi_group_bits()) |
           (word >> BankBits);
  endfunction

  function automatic int unsigned hi_bank_of(int unsigned pixel, int unsigned word);
    return int'(3'(word) ^ bank_hash(PixelBits'(pixel), 3'(word >> BankBits)));
  endfunction

  // The word a bank and row hold: half and pixel from the row, the word from the hash
  function automatic void hi_owner(int unsigned bank, int unsigned row, output int unsigned half,
                                   output int unsigned pixel, output int unsigned word);
    int unsigned group = row & ((1 << hi_group_bits()) - 1);
    pixel = (row >> hi_group_bits()) & (Cfg.Pixels - 1);
    half = row >> (row_bits(Cfg) - 1);
    word = (group << BankBits) | int'(3'(bank) ^ bank_hash(PixelBits'(pixel), 3'(group)));
  endfunction

  // Macro column word of one slice: data at [0 +: data per slice], check bits above, the
  // rest zero (Word format)
  function automatic bit [MacroWidth-1:0] hi_physical(bit [79:0] data, bit [23:0] check,
                                                      int unsigned slice);
    int unsigned per_slice = hist_slice_data_bits(Cfg);
    bit [MacroWidth-1:0] word = '0;
    for (int index = 0; index < int'(per_slice); index++)
      word[index] = data[slice * per_slice + index];
    for (int index = 0; index < int'(hist_slice_check_bits(Cfg)); index++)
      word[per_slice + index] = check[8 * slice + index];
    return word;
  endfunction

  // Columns of the code, measured on the encoder through normal maintenance writes and the
  // stored check bits that a maintenance read returns. The Accumulator document names the
  // code (Hsiao, address folded in) but not the order of its columns, so the column of data
  // bit j is the difference of the stored codes of two words that differ in bit j only, and
  // the column of fold bit k the difference of the codes of a zero word at two addresses
  // that differ in bit k only.
  localparam int unsigned ColumnBank = 2;
  localparam int unsigned ColumnRow = 341;
  bit [7:0] hi_data_column[3][MacroWidth];
  bit hi_data_known[3][MacroWidth];
  bit [7:0] hi_fold_column[3][14];
  bit hi_fold_known[14];

  task automatic hi_maint_write(int unsigned bank, int unsigned row, bit [79:0] data,
                                string what);
    bit [31:0] status;
    maint_load(bank, row, data, 24'h0);
    maint_go(MaintWrite, status, what);
    if (status != MaintDone)
      fail($sformatf("%s: normal write of bank %0d row %0d ends with MAINT_STATUS 0x%08h",
                     what, bank, row, status));
  endtask

  // A read that must be clean: DONE alone, zero syndrome, the data given
  task automatic hi_clean_read(int unsigned bank, int unsigned row, bit [79:0] expected,
                               output bit [23:0] check, input string what);
    bit [79:0] data;
    bit [31:0] status;
    bit [23:0] syndrome;
    maint_read(bank, row, data, check, status, syndrome, what);
    if (status != MaintDone || syndrome != 0 || data != expected)
      fail($sformatf("%s: bank %0d row %0d MAINT_STATUS 0x%08h syndrome 0x%06h data 0x%020h, expected DONE, 0 and 0x%020h",
                     what, bank, row, status, syndrome, data, expected));
  endtask

  function automatic bit hi_odd_column(bit [7:0] column);
    return $countones(column) >= 3 && $countones(column) % 2 == 1;
  endfunction

  task automatic hi_measure_data_column(int unsigned slice, int unsigned index);
    bit [23:0] check_zero;
    bit [23:0] check_bit;
    bit [23:0] moved;
    bit [79:0] single = 80'h1 << (slice * hist_slice_data_bits(Cfg) + index);
    if (hi_data_known[slice][index]) return;
    hi_maint_write(ColumnBank, ColumnRow, '0, "code column");
    hi_clean_read(ColumnBank, ColumnRow, '0, check_zero, "code column, zero word");
    hi_maint_write(ColumnBank, ColumnRow, single, "code column");
    hi_clean_read(ColumnBank, ColumnRow, single, check_bit,
                  $sformatf("code column, data bit %0d of slice %0d", index, slice));
    hi_maint_write(ColumnBank, ColumnRow, '0, "code column");
    moved = check_zero ^ check_bit;
    hi_data_column[slice][index] = moved[8*slice+:8];
    hi_data_known[slice][index] = 1'b1;
    // Each slice has its own code, so one data bit moves that slice's check bits only, and a
    // Hsiao column has an odd weight of three or more
    if ((moved & ~(24'hFF << (8 * slice))) != 0 || !hi_odd_column(moved[8*slice+:8]))
      fail($sformatf("data bit %0d of slice %0d moves the stored check bits by 0x%06h", index,
                     slice, moved));
  endtask

  task automatic hi_measure_fold_column(int unsigned fold_bit);
    int unsigned rows = row_bits(Cfg);
    int unsigned bank = ColumnBank;
    int unsigned row = ColumnRow;
    bit [23:0] check_here;
    bit [23:0] check_there;
    bit [23:0] moved;
    if (hi_fold_known[fold_bit]) return;
    if (fold_bit < rows) row = ColumnRow ^ (1 << fold_bit);
    else bank = ColumnBank ^ (1 << (fold_bit - rows));
    hi_maint_write(ColumnBank, ColumnRow, '0, "fold column");
    hi_maint_write(bank, row, '0, "fold column");
    hi_clean_read(ColumnBank, ColumnRow, '0, check_here, "fold column");
    hi_clean_read(bank, row, '0, check_there, "fold column");
    moved = check_here ^ check_there;
    for (int slice = 0; slice < int'(hist_slices(Cfg)); slice++) begin
      hi_fold_column[slice][fold_bit] = moved[8*slice+:8];
      if (!hi_odd_column(moved[8*slice+:8]))
        fail($sformatf("fold bit %0d: zero words' codes differ by 0x%06h, not an odd column in slice %0d",
                       fold_bit, moved, slice));
    end
    hi_fold_known[fold_bit] = 1'b1;
  endtask

  // Syndrome of a read of a word written with this alteration: the XOR of the columns of the
  // flipped stored bits (a check bit's column is its unit vector, bits above the check bits
  // are not read) and of the flipped fold bits
  function automatic bit [7:0] hi_expected_syndrome(int unsigned slice, bit [MacroWidth-1:0] flip,
                                                    bit [13:0] fold);
    int unsigned per_slice = hist_slice_data_bits(Cfg);
    int unsigned checks = hist_slice_check_bits(Cfg);
    bit [7:0] syndrome = '0;
    for (int index = 0; index < MacroWidth; index++) begin
      if (!flip[index]) continue;
      if (index < int'(per_slice)) syndrome ^= hi_data_column[slice][index];
      else if (index < int'(per_slice + checks)) syndrome ^= 8'h1 << (index - per_slice);
    end
    for (int index = 0; index < 14; index++) if (fold[index]) syndrome ^= hi_fold_column[slice][index];
    return syndrome;
  endfunction

  // Kind of a read of such a word: one stored bit is corrected, two are uncorrectable, a
  // fold alone shows an address column (ECC, Maintenance port)
  function automatic ecc_kind_e hi_expected_kind(bit [MacroWidth-1:0] flip, bit [13:0] fold);
    int unsigned used = hist_slice_data_bits(Cfg) + hist_slice_check_bits(Cfg);
    int unsigned stored = 0;
    for (int index = 0; index < int'(used); index++) if (flip[index]) stored++;
    if (fold != 0) return (stored == 0 && $countones(fold) == 1) ? EccAddress : EccNone;
    if (stored == 1) return EccCorrected;
    if (stored == 2) return EccDouble;
    return EccNone;
  endfunction

  function automatic int hi_first_flip(bit [MacroWidth-1:0] flip);
    for (int index = 0; index < MacroWidth; index++) if (flip[index]) return index;
    return 0;
  endfunction

  // An uncorrectable alteration spoils its word from the write that stores it, so the
  // scoreboard leaves the word's clip count out of LOSS until an increment restarts it. The
  // altered write is taken as the first change of the armed column after the arm. A
  // self-test that writes the word first, as in test-top-host_inject_arm, marks it early,
  // which does no harm there because that test scans nothing.
  bit hi_spoil_on;
  int unsigned hi_spoil_bank;
  int unsigned hi_spoil_column;
  int unsigned hi_spoil_row;
  bit [MacroWidth-1:0] hi_spoil_before;
  int unsigned hi_spoiled;

  always @(negedge clk) begin
    if (hi_spoil_on &&
        g_hook.peek(hi_spoil_bank, hi_spoil_column, hi_spoil_row) != hi_spoil_before) begin
      int unsigned half;
      int unsigned pixel;
      int unsigned word;
      hi_owner(hi_spoil_bank, hi_spoil_row, half, pixel, word);
      sb.spoil_word(int'(half), int'(pixel), int'(word));
      hi_spoiled++;
      hi_spoil_on = 1'b0;
    end
  end

  task automatic hi_arm(int unsigned bank, int unsigned row, int unsigned slice,
                        bit [MacroWidth-1:0] flip, bit [13:0] fold);
    if (hi_expected_kind(flip, fold) inside {EccDouble, EccAddress}) begin
      hi_spoil_bank = bank;
      hi_spoil_column = slice;
      hi_spoil_row = row;
      hi_spoil_before = g_hook.peek(bank, slice, row);
      hi_spoil_on = 1'b1;
    end
    reg_write("INJECT_ADDR", (bank << 16) | row);
    reg_write("INJECT_FLIP", flip[31:0]);
    reg_write("INJECT_FLIP_HIGH", 32'(flip[MacroWidth-1:32]));
    reg_write("INJECT_FOLD", 32'(fold));
    reg_write("INJECT_CTRL", (slice << 4) | InjectArm);
  endtask

  // ---------------------------------------------------------------------------------------
  // test-top-host_inject: histogram banks through INJECT_*, armed while idle and in frames
  // ---------------------------------------------------------------------------------------

  typedef struct {
    string name;
    bit idle;
    int unsigned half;
    int unsigned pixel;
    int unsigned word;
    int unsigned bank;
    int unsigned row;
    int unsigned slice;
    bit [MacroWidth-1:0] flip;
    bit [13:0] fold;
    ecc_kind_e kind;
    bit [7:0] syndrome;
    real tick;
    int frame;
    int frame_late;
    longint unsigned armed;
    longint unsigned disarmed;
  } hi_case_t;

  hi_case_t hi_cases[$];
  bit [31:0] hi_corrected_total;
  bit [31:0] hi_uncorrectable_total;
  localparam real HostTargetPhotons = 3.0;

  function automatic hi_case_t hi_case(string name, bit idle, int unsigned half,
                                       int unsigned pixel, int unsigned word, int unsigned slice,
                                       bit [MacroWidth-1:0] flip, bit [13:0] fold);
    hi_case_t item;
    item.name = name;
    item.idle = idle;
    item.half = half;
    item.pixel = pixel;
    item.word = word;
    item.slice = slice;
    item.flip = flip;
    item.fold = fold;
    item.kind = hi_expected_kind(flip, fold);
    // A strong target in the middle of the coarse word, so the word is hit in almost every
    // shot and written back long before the gap
    item.tick = real'(word * CountersPerWord * ((1 << TimeBits) / Cfg.CoarseBins)) +
                real'(2 * ((1 << TimeBits) / Cfg.CoarseBins));
    item.frame = -1;
    item.frame_late = -1;
    return item;
  endfunction

  // Bank and row of a case, with the owner worked back from them as a cross-check against
  // the reference model's placement
  task automatic hi_place(inout hi_case_t item);
    int unsigned half;
    int unsigned pixel;
    int unsigned word;
    item.bank = hi_bank_of(item.pixel, item.word);
    item.row = hi_row_of(item.half, item.pixel, item.word);
    hi_owner(item.bank, item.row, half, pixel, word);
    if (half != item.half || pixel != item.pixel || word != item.word ||
        item.bank != bmb_ref_pkg::ref_bank(Cfg, item.pixel, item.word) ||
        item.row != bmb_ref_pkg::ref_row(Cfg, item.half, item.pixel, item.word))
      fail($sformatf("%s: bank %0d row %0d belongs to half %0d pixel %0d word %0d, the case is half %0d pixel %0d word %0d (reference bank %0d row %0d)",
                     item.name, item.bank, item.row, half, pixel, word, item.half, item.pixel,
                     item.word, bmb_ref_pkg::ref_bank(Cfg, item.pixel, item.word),
                     bmb_ref_pkg::ref_row(Cfg, item.half, item.pixel, item.word)));
    item.syndrome = hi_expected_syndrome(item.slice, item.flip, item.fold);
  endtask

  // The error log cleared, the ECC status bits cleared and the queue emptied
  task automatic hi_prepare();
    int unsigned counts[16];
    reg_write("ERRLOG_KIND", 0);
    clear_status(EccSources);
    pop_vectors(counts);
  endtask

  // Polls ARM until the unit's report clears it, or until the frame reaches an index
  task automatic hi_wait_disarm(string name, int unsigned frame, int unsigned limit,
                                output longint unsigned seen);
    bit [31:0] data;
    seen = 0;
    for (int tries = 0; tries < 4000; tries++) begin
      reg_read(name, data);
      if (!data[0]) begin
        seen = apb.last_setup_cycle;
        return;
      end
      if (sb.frames.started > frame + 1 ||
          (sb.frames.running && sb.frames.frame == frame && sb.frames.index >= limit))
        return;
      cycles(400);
    end
  endtask

  // The log, counters, status and vectors after one case. Frame may be either of two when
  // frame_late is set (a fault of half 1 found by the scan after its frame ended).
  task automatic hi_judge(inout hi_case_t item);
    tb_errlog_t entry;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] events;
    int unsigned counts[16];
    bit uncorrectable_kind = item.kind inside {EccDouble, EccAddress};
    int unsigned source = uncorrectable_kind ? RefSrcEccUncorrectable : RefSrcEccCorrected;
    int unsigned other = uncorrectable_kind ? RefSrcEccCorrected : RefSrcEccUncorrectable;
    bit frame_fits;
    read_errlog(entry);
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    if (uncorrectable_kind) hi_uncorrectable_total++;
    else hi_corrected_total++;
    $display("FIGURE host_inject %s: bank %0d row %0d (half %0d pixel %0d word %0d) slice %0d flip 0x%010h fold 0x%04h, armed at cycle %0d, ARM cleared by cycle %0d; error log %s; expected syndrome 0x%02h",
             item.name, item.bank, item.row, item.half, item.pixel, item.word, item.slice,
             item.flip, item.fold, item.armed, item.disarmed, errlog_text(entry), item.syndrome);
    frame_fits = entry.frame == item.frame || (item.frame_late >= 0 && entry.frame == item.frame_late);
    if (entry.kind != item.kind || entry.slice != int'(item.slice) || entry.half != int'(item.half) ||
        entry.bank != int'(item.bank) || entry.row != int'(item.row) ||
        entry.pixel != int'(item.pixel) || !frame_fits)
      fail($sformatf("%s: error log %s, expected kind %0d bank %0d row %0d slice %0d half %0d pixel %0d frame %0d%s",
                     item.name, errlog_text(entry), item.kind, item.bank, item.row, item.slice,
                     item.half, item.pixel, item.frame,
                     item.frame_late >= 0 ? $sformatf(" or %0d", item.frame_late) : ""));
    if (entry.syndrome != item.syndrome)
      fail($sformatf("%s: ERRLOG_SYNDROME 0x%02h, the code columns of the alteration give 0x%02h",
                     item.name, entry.syndrome, item.syndrome));
    if (!bmb_ref_pkg::ref_syndrome_fits(Cfg, item.kind, hi_first_flip(item.flip), entry.syndrome))
      fail($sformatf("%s: ERRLOG_SYNDROME 0x%02h is not a syndrome of kind %0d", item.name,
                     entry.syndrome, item.kind));
    // One event per injection: the word is written back many times after the altered write,
    // so a second altered write would show as a second count
    if (corrected != hi_corrected_total || uncorrectable != hi_uncorrectable_total)
      fail($sformatf("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d, expected %0d and %0d (one event per injection)",
                     item.name, corrected, uncorrectable, hi_corrected_total,
                     hi_uncorrectable_total));
    if (!events[source] || counts[source] != 1 || events[other] || counts[other] != 0)
      fail($sformatf("%s: EVENT_STATUS 0x%04h with %0d vectors of source %0d and %0d of source %0d, expected source %0d alone with one vector",
                     item.name, events[15:0], counts[source], source, counts[other], other, source));
    // A coarse word with an uncorrectable error leaves its pixel without a window
    if (item.half == 0) begin
      int key = item.frame * PixelsMax + int'(item.pixel);
      if (!sb.ctx_store.exists(key))
        fail($sformatf("%s: no context of pixel %0d in frame %0d", item.name, item.pixel, item.frame));
      else if (uncorrectable_kind &&
               (sb.ctx_store[key].cause != CauseEcc || sb.ctx_store[key].win_valid != 0))
        fail($sformatf("%s: pixel %0d frame %0d context cause %0d windows %b, expected cause ECC and none",
                       item.name, item.pixel, item.frame, sb.ctx_store[key].cause,
                       sb.ctx_store[key].win_valid));
      else if (!uncorrectable_kind && sb.ctx_store[key].cause != CauseNone)
        fail($sformatf("%s: pixel %0d frame %0d context cause %0d after a corrected error",
                       item.name, item.pixel, item.frame, sb.ctx_store[key].cause));
    end
  endtask

  // A fault of half 0: armed at coarse shot 6 (or before the frame while idle), the altered
  // write and its detection in the coarse phase or the gap scan of the same frame
  task automatic hi_run_coarse(inout hi_case_t item);
    int unsigned frame;
    bit [31:0] data;
    if (item.idle) begin
      frame = sb.frames.started % (1 << FrameBits);
    end else begin
      frame = sb.frames.frame + 1;
      if (sb.frames.running && sb.frames.index + 2 < 6) frame = sb.frames.frame;
      wait_frame_index(frame, 4);
      hi_prepare();
      wait_frame_index(frame, 6);
      hi_arm(item.bank, item.row, item.slice, item.flip, item.fold);
      item.armed = apb.last_setup_cycle;
    end
    item.frame = int'(frame);
    hi_wait_disarm("INJECT_CTRL", frame, CampaignCoarse + CampaignGap, item.disarmed);
    if (item.disarmed == 0)
      fail($sformatf("%s: ARM still set at the fine start of frame %0d; the word was not written",
                     item.name, frame));
    else if (!(sb.frames.frame == frame && sb.frames.phase inside {PhaseCoarse, PhaseGap}))
      fail($sformatf("%s: ARM cleared outside the coarse phase and gap of frame %0d", item.name,
                     frame));
    reg_read("INJECT_CTRL", data);
    if (data != (item.slice << 4))
      fail($sformatf("%s: INJECT_CTRL 0x%08h after the report, expected SLICE %0d and ARM 0",
                     item.name, data, item.slice));
    wait_frame_index(frame, CampaignCoarse + CampaignGap + 1);
    hi_judge(item);
  endtask

  // The word of the window that holds the most of a target's pulse
  function automatic int hi_fine_word(ctx_t entry, real tick);
    for (int window = 0; window < 2; window++) begin
      real best = -1.0;
      int best_word = -1;
      real mass[64];
      int base = int'(entry.base[window]);
      if (!entry.win_valid[window]) continue;
      if (tick - 8.0 < real'(base) || tick + 8.0 >= real'(base + fine_window_ticks())) continue;
      foreach (mass[index]) mass[index] = 0.0;
      for (int bin = 0; bin < int'(Cfg.FineBins); bin++) begin
        real distance = real'(base + bin * fine_bin_ticks()) + real'(fine_bin_ticks()) / 2.0 - tick;
        mass[bin / CountersPerWord] += $exp(-distance * distance / (2.0 * spad.sigma_ticks * spad.sigma_ticks));
      end
      for (int word = 0; word < int'(Cfg.FineBins / CountersPerWord); word++)
        if (mass[word] > best) begin
          best = mass[word];
          best_word = word;
        end
      return window * int'(Cfg.FineBins / CountersPerWord) + best_word;
    end
    return -1;
  endfunction

  // A fault of half 1, armed at fine shot 2 on the word of the pixel's window that holds its
  // target, so the altered write-back and the read that finds it fall in the fine phase
  task automatic hi_run_fine(inout hi_case_t item);
    int unsigned frame = sb.frames.frame;
    int key;
    int word;
    bit [31:0] count_armed;
    bit [31:0] count_now;
    bit seen_in_frame = 1'b0;
    bit [31:0] data;
    wait_frame_index(frame, CampaignCoarse + CampaignGap + 1);
    key = int'(frame) * PixelsMax + int'(item.pixel);
    if (!sb.ctx_store.exists(key)) begin
      fail($sformatf("%s: no context of pixel %0d in frame %0d", item.name, item.pixel, frame));
      return;
    end
    word = hi_fine_word(sb.ctx_store[key], item.tick);
    if (word < 0) begin
      fail($sformatf("%s: no window of pixel %0d frame %0d holds its target at tick %0.1f",
                     item.name, item.pixel, frame, item.tick));
      return;
    end
    item.word = word;
    hi_place(item);
    hi_prepare();
    reg_read("ECC_UNCORRECTABLE", count_armed);
    wait_frame_index(frame, CampaignCoarse + CampaignGap + 2);
    hi_arm(item.bank, item.row, item.slice, item.flip, item.fold);
    item.armed = apb.last_setup_cycle;
    item.frame = int'(frame);
    hi_wait_disarm("INJECT_CTRL", frame, CampaignCoarse + CampaignGap + CampaignFine,
                   item.disarmed);
    if (item.disarmed == 0 || sb.frames.frame != frame)
      fail($sformatf("%s: ARM not cleared within the fine phase of frame %0d", item.name, frame));
    reg_read("INJECT_CTRL", data);
    if (data[0]) fail($sformatf("%s: INJECT_CTRL 0x%08h after the fine phase", item.name, data));
    // Found by the next increment of the word in the fine phase, or by the scan that starts
    // with the next frame
    while (sb.frames.frame == frame) begin
      reg_read("ECC_UNCORRECTABLE", count_now);
      if (count_now != count_armed && sb.frames.frame == frame) begin
        seen_in_frame = 1'b1;
        break;
      end
      cycles(500);
    end
    if (!seen_in_frame) item.frame_late = int'(frame) + 1;
    // The scan of half 1 takes about 8,200 cycles from the frame start
    wait_frame_index(frame + 1, 10);
    hi_judge(item);
  endtask

  task automatic hi_arm_idle(inout hi_case_t item);
    bit [31:0] data;
    hi_prepare();
    hi_arm(item.bank, item.row, item.slice, item.flip, item.fold);
    item.armed = apb.last_setup_cycle;
    // Nothing writes the histogram while the block is idle, so the arm stays pending
    cycles(3000);
    reg_read("INJECT_CTRL", data);
    if (data != ((item.slice << 4) | InjectArm))
      fail($sformatf("%s: INJECT_CTRL 0x%08h while idle, expected SLICE %0d and ARM pending",
                     item.name, data, item.slice));
  endtask

  // Frames enabled just after a marker, so the enable reaches the block well before the
  // marker that starts the frame and the tracker agrees on that frame
  task automatic hi_start_frames();
    if (drive_markers) while (shot_cycle != 16) @(negedge clk);
    start_frames();
  endtask

  task automatic hi_restart_idle();
    stop_frames();
    drain_block();
  endtask

  task automatic test_host_inject();
    int unsigned per_slice = hist_slice_data_bits(Cfg);
    int unsigned rows = row_bits(Cfg);
    int unsigned first_frame;
    int unsigned last_frame;
    int flagged[int];
    int ecc_records = 0;
    bit [31:0] data;
    sb.check_trusted_loss = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(CampaignCoarse, CampaignGap, CampaignFine);
    reg_write("EVENT_ENABLE", EccSources);

    // The cases: a single-bit, a double-bit and a folded-address fault, each armed while
    // idle and while frames run, on different banks, rows and slices, and one uncorrectable
    // fault in a word of half 1
    hi_cases.push_back(hi_case("single data bit, armed idle", 1, 0, 10, 12, 1,
                               MacroWidth'(1) << 9, 0));
    hi_cases.push_back(hi_case("single check bit, armed in a frame", 0, 0, 26, 40, 0,
                               MacroWidth'(1) << (per_slice + 3), 0));
    hi_cases.push_back(hi_case("double, armed in a frame", 0, 0, 43, 21, 0,
                               (MacroWidth'(1) << 2) | (MacroWidth'(1) << 13), 0));
    hi_cases.push_back(hi_case("folded bank bit, armed in a frame", 0, 0, 75, 7,
                               hist_slices(Cfg) - 1, 0, 14'(1) << rows));
    hi_cases.push_back(hi_case("double in half 1, armed in a frame", 0, 1, 107, 45, 1,
                               (MacroWidth'(1) << 0) | (MacroWidth'(1) << 20), 0));
    hi_cases.push_back(hi_case("double data and check bit, armed idle", 1, 0, 58, 50,
                               hist_slices(Cfg) - 1,
                               (MacroWidth'(1) << 5) | (MacroWidth'(1) << (per_slice + 3)), 0));
    hi_cases.push_back(hi_case("folded row bit, armed idle", 1, 0, 90, 33, 0, 0, 14'(1) << 4));

    // Code columns of every flipped bit, measured while idle; every touched word ends zero
    foreach (hi_cases[index]) begin
      for (int bit_index = 0; bit_index < int'(per_slice); bit_index++)
        if (hi_cases[index].flip[bit_index]) hi_measure_data_column(hi_cases[index].slice, bit_index);
      for (int bit_index = 0; bit_index < 14; bit_index++)
        if (hi_cases[index].fold[bit_index]) hi_measure_fold_column(bit_index);
    end
    foreach (hi_cases[index]) begin
      hi_case_t item = hi_cases[index];
      hi_place(item);
      hi_cases[index] = item;
    end
    reg_read("ECC_CORRECTED", data);
    if (data != 0) fail($sformatf("ECC_CORRECTED %0d after maintenance reads alone", data));

    scene_targets(1.0, 0.6);
    foreach (hi_cases[index]) begin
      spad.targets[hi_cases[index].pixel].delete();
      spad.add_target(hi_cases[index].pixel, hi_cases[index].tick, HostTargetPhotons);
    end

    // Armed while idle before the first frame, then while frames run, then while idle
    // between frames
    first_frame = sb.frames.started % (1 << FrameBits);
    for (int index = 0; index < hi_cases.size(); index++) begin
      hi_case_t item = hi_cases[index];
      if (item.idle) begin
        if (index > 0) hi_restart_idle();
        hi_arm_idle(item);
        hi_start_frames();
      end
      if (item.half == 0) hi_run_coarse(item);
      else hi_run_fine(item);
      hi_cases[index] = item;
    end
    run_frames(1);
    last_frame = sb.frames.frame;
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();

    // No event after the last injection, and the error log holds nothing new
    reg_read("ECC_CORRECTED", data);
    if (data != hi_corrected_total) fail($sformatf("ECC_CORRECTED %0d at the end, %0d injected", data, hi_corrected_total));
    reg_read("ECC_UNCORRECTABLE", data);
    if (data != hi_uncorrectable_total)
      fail($sformatf("ECC_UNCORRECTABLE %0d at the end, %0d injected", data, hi_uncorrectable_total));
    // The log still holds the last case's event: nothing came after it
    reg_read("ERRLOG_KIND", data);
    if (data != ((hi_cases[$].half << 4) | (hi_cases[$].slice << 2) | int'(hi_cases[$].kind)))
      fail($sformatf("ERRLOG_KIND 0x%08h at the end, the last case logged kind %0d slice %0d half %0d",
                     data, hi_cases[$].kind, hi_cases[$].slice, hi_cases[$].half));

    // Records: the pixel of an uncorrectable fault has cause ECC with no returns in its frame,
    // every other record of every frame cause 0, and every record equal to the model
    foreach (hi_cases[index])
      if (hi_cases[index].kind inside {EccDouble, EccAddress})
        flagged[hi_cases[index].frame * PixelsMax + int'(hi_cases[index].pixel)] = 1;
    for (int frame = int'(first_frame); frame <= int'(last_frame); frame++) begin
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        int key = frame * PixelsMax + pixel;
        if (!sb.ring_store.exists(key)) begin
          fail($sformatf("no record of pixel %0d in frame %0d", pixel, frame));
          continue;
        end
        if (flagged.exists(key)) begin
          ecc_records++;
          if (sb.ring_store[key].body.status.cause != CauseEcc || sb.ring_store[key].body.ret != '0)
            fail($sformatf("pixel %0d frame %0d after an uncorrectable injection: record cause %0d returns %h",
                           pixel, frame, sb.ring_store[key].body.status.cause,
                           sb.ring_store[key].body.ret));
        end else if (sb.ring_store[key].body.status.cause != CauseNone) begin
          fail($sformatf("pixel %0d frame %0d: record cause %0d without an uncorrectable injection",
                         pixel, frame, sb.ring_store[key].body.status.cause));
        end
      end
    end
    $display("FIGURE host_inject %0d cases in frames %0d to %0d: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d, records with cause ECC %0d, pixels flagged by the scan %0d, records %0d checked against the model %0d",
             hi_cases.size(), first_frame, last_frame, hi_corrected_total, hi_uncorrectable_total,
             ecc_records, sb.flagged_pixels, sb.res_count, sb.res_checked);
    if (hi_spoiled != hi_uncorrectable_total)
      fail($sformatf("%0d altered writes seen for %0d uncorrectable injections", hi_spoiled,
                     hi_uncorrectable_total));
    if (ecc_records != int'(hi_uncorrectable_total) || sb.flagged_pixels != hi_uncorrectable_total)
      fail($sformatf("%0d records with cause ECC and %0d flagged pixels for %0d uncorrectable injections",
                     ecc_records, sb.flagged_pixels, hi_uncorrectable_total));
    if (sb.res_checked != sb.res_count)
      fail($sformatf("%0d of %0d records checked against the model", sb.res_checked, sb.res_count));
  endtask

  // ---------------------------------------------------------------------------------------
  // test-top-host_inject_arm: the ARM bit on the idle block, through maintenance writes
  // ---------------------------------------------------------------------------------------

  localparam int unsigned ArmBank = 5;
  localparam int unsigned ArmRow = 679;
  localparam bit [79:0] ArmPattern = 80'h6_1D3C_A5F0_9E2B_47C8;

  bit [79:0] arm_data;
  bit [23:0] arm_check;

  // Watch on one macro column word: the edge at which a write changed it
  bit arm_watch_on;
  int unsigned arm_watch_bank;
  int unsigned arm_watch_column;
  int unsigned arm_watch_row;
  bit [MacroWidth-1:0] arm_watch_before;
  longint unsigned arm_watch_edge;

  always @(negedge clk) begin
    if (arm_watch_on && arm_watch_edge == 0 &&
        g_hook.peek(arm_watch_bank, arm_watch_column, arm_watch_row) != arm_watch_before)
      arm_watch_edge = cycle;
  end

  // Every column of a word: the altered slice as the clean word XOR the alteration, the
  // others clean. A fold changes the altered slice's check bits by the fold's columns.
  task automatic arm_expect_stored(int unsigned bank, int unsigned row, bit [79:0] data,
                                   bit [23:0] check, int unsigned slice,
                                   bit [MacroWidth-1:0] flip, bit [13:0] fold, bit altered,
                                   string what);
    for (int column = 0; column < int'(hist_slices(Cfg)); column++) begin
      bit [MacroWidth-1:0] expected = hi_physical(data, check, column);
      bit [MacroWidth-1:0] stored = g_hook.peek(bank, column, row);
      if (altered && column == int'(slice)) begin
        bit [23:0] moved = '0;
        for (int index = 0; index < 14; index++)
          if (fold[index]) moved[8*column+:8] ^= hi_fold_column[column][index];
        expected = hi_physical(data, check ^ moved, column) ^ flip;
      end
      if (stored != expected)
        fail($sformatf("%s: bank %0d row %0d column %0d stores 0x%010h, expected 0x%010h (%s)",
                       what, bank, row, column, stored, expected,
                       (altered && column == int'(slice)) ? "altered" : "clean"));
    end
  endtask

  task automatic arm_read_ctrl(bit [31:0] expected, string what);
    bit [31:0] data;
    reg_read("INJECT_CTRL", data);
    if (data != expected)
      fail($sformatf("%s: INJECT_CTRL 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  // One alteration through a maintenance write: the arm pending until the write, the word
  // stored with the alteration, the read's flags and syndrome, then a clean second write
  task automatic arm_case(string what, int unsigned bank, int unsigned row, bit [79:0] data,
                          bit [23:0] check, int unsigned slice, bit [MacroWidth-1:0] flip,
                          bit [13:0] fold);
    bit [79:0] read_data;
    bit [23:0] read_check;
    bit [23:0] syndrome;
    bit [31:0] status;
    bit [31:0] expected_status = MaintDone;
    bit [23:0] expected_syndrome = '0;
    bit [23:0] expected_check = check;
    ecc_kind_e kind = hi_expected_kind(flip, fold);
    hi_arm(bank, row, slice, flip, fold);
    arm_read_ctrl((slice << 4) | InjectArm, {what, ", armed"});
    hi_maint_write(bank, row, data, what);
    arm_read_ctrl(slice << 4, {what, ", after the altered write"});
    arm_expect_stored(bank, row, data, check, slice, flip, fold, 1'b1, what);
    maint_read(bank, row, read_data, read_check, status, syndrome, what);
    expected_syndrome[8*slice+:8] = hi_expected_syndrome(slice, flip, fold);
    case (kind)
      EccCorrected: expected_status |= 32'h10 << slice;
      EccDouble: expected_status |= 32'h100 << slice;
      EccAddress: expected_status |= 32'h1000 << slice;
      default: ;
    endcase
    // Stored check bits as the macro holds them
    expected_check[8*slice+:8] = 8'(g_hook.peek(bank, slice, row) >> hist_slice_data_bits(Cfg)) &
                                 8'((1 << hist_slice_check_bits(Cfg)) - 1);
    $display("FIGURE host_inject_arm %s: slice %0d flip 0x%010h fold 0x%04h: MAINT_STATUS 0x%08h MAINT_SYNDROME 0x%06h (expected 0x%08h, 0x%06h)",
             what, slice, flip, fold, status, syndrome, expected_status, expected_syndrome);
    if (status != expected_status || syndrome != expected_syndrome || read_check != expected_check)
      fail($sformatf("%s: MAINT_STATUS 0x%08h MAINT_SYNDROME 0x%06h MAINT_CHECK 0x%06h, expected 0x%08h, 0x%06h and 0x%06h",
                     what, status, syndrome, read_check, expected_status, expected_syndrome,
                     expected_check));
    if (kind inside {EccNone, EccCorrected} && read_data != data)
      fail($sformatf("%s: read data 0x%020h, expected 0x%020h", what, read_data, data));
    if (kind != EccNone &&
        !bmb_ref_pkg::ref_syndrome_fits(Cfg, kind, hi_first_flip(flip), syndrome[8*slice+:8]))
      fail($sformatf("%s: syndrome 0x%02h is not one of kind %0d", what, syndrome[8*slice+:8], kind));
    // The second write to the same word is clean
    hi_maint_write(bank, row, data, {what, ", second write"});
    arm_expect_stored(bank, row, data, check, slice, flip, fold, 1'b0, {what, ", second write"});
    hi_clean_read(bank, row, data, read_check, {what, ", second write"});
  endtask

  // A timed maintenance write with the arm pending: GO set up at edge T, an ARM write set up
  // at T + write_at (before GO at T - 2 when write_at is negative, none when it is 0) and
  // reads of INJECT_CTRL set up at T + each of read_at
  task automatic arm_timed(int write_at, int read_at[$], output bit arm_seen[$],
                           output bit write_slverr, output longint unsigned sram_offset);
    bit [31:0] data;
    bit slverr;
    longint unsigned go_setup;
    bit [31:0] status;
    arm_seen.delete();
    write_slverr = 1'b0;
    // The GO below writes the maintenance registers' word: the arm word, clean
    maint_load(ArmBank, ArmRow, arm_data, 24'h0);
    arm_watch_bank = ArmBank;
    arm_watch_column = 0;
    arm_watch_row = ArmRow;
    arm_watch_before = g_hook.peek(ArmBank, 0, ArmRow);
    arm_watch_edge = 0;
    arm_watch_on = 1'b1;
    apb.lock.get();
    @(negedge clk);
    if (write_at < 0) begin
      exact_transfer(1'b1, reg_addr("INJECT_CTRL", 0), InjectArm, data, write_slverr);
      go_setup = cycle + 1;
    end else begin
      go_setup = cycle + 1;
    end
    exact_transfer(1'b1, reg_addr("MAINT_CTRL", 0), MaintGo | MaintWrite, data, slverr);
    if (slverr) fail("timed maintenance write refused");
    if (write_at > 0) begin
      arm_place(go_setup + longint'(write_at));
      exact_transfer(1'b1, reg_addr("INJECT_CTRL", 0), InjectArm, data, write_slverr);
    end
    foreach (read_at[index]) begin
      arm_place(go_setup + longint'(read_at[index]));
      exact_transfer(1'b0, reg_addr("INJECT_CTRL", 0), 0, data, slverr);
      arm_seen.push_back(data[0]);
    end
    apb.lock.put();
    for (int tries = 0; tries < 100; tries++) begin
      reg_read("MAINT_STATUS", status);
      if (!status[0] && status[1]) break;
    end
    cycles(8);
    arm_watch_on = 1'b0;
    sram_offset = (arm_watch_edge == 0) ? 0 : arm_watch_edge - go_setup;
  endtask

  // Waits at falling edges until the next transfer's setup phase is the given edge
  task automatic arm_place(longint unsigned setup_at);
    if (cycle + 1 > setup_at) begin
      fail($sformatf("timed transfer for edge %0d placed at %0d", setup_at, cycle + 1));
      return;
    end
    while (cycle + 1 < setup_at) @(negedge clk);
  endtask

  // After a timed experiment: the GO write was altered; ARM then decides the next write
  task automatic arm_settle(string what, bit expect_known, bit expect_arm, output bit arm_after);
    bit [31:0] data;
    arm_expect_stored(ArmBank, ArmRow, arm_data, arm_check, 0, MacroWidth'(1) << 3, 0, 1'b1,
                      {what, ", the maintenance write"});
    reg_read("INJECT_CTRL", data);
    arm_after = data[0];
    if (expect_known && arm_after != expect_arm)
      fail($sformatf("%s: INJECT_CTRL 0x%08h once the write is done, expected ARM %0d", what,
                     data, expect_arm));
    // ARM set means an injection is pending: the next write is altered and clears it. ARM
    // clear means none is: the next write is clean.
    hi_maint_write(ArmBank, ArmRow, arm_data, {what, ", next write"});
    arm_expect_stored(ArmBank, ArmRow, arm_data, arm_check, 0, MacroWidth'(1) << 3, 0,
                      arm_after, {what, ", next write"});
    arm_read_ctrl(32'h0, {what, ", after the next write"});
    if (arm_after) begin
      hi_maint_write(ArmBank, ArmRow, arm_data, {what, ", clean write"});
      arm_expect_stored(ArmBank, ArmRow, arm_data, arm_check, 0, MacroWidth'(1) << 3, 0, 1'b0,
                        {what, ", clean write"});
    end
  endtask

  task automatic arm_self_test_run(string what, output bit [31:0] status);
    int unsigned counts[16];
    for (int tries = 0; tries < 400; tries++) begin
      reg_read("SELFTEST_STATUS", status);
      if (status[1]) break;
      cycles(16);
    end
    $display("FIGURE host_inject_arm %s: SELFTEST_STATUS 0x%08h", what, status);
    if (status != 32'h3F02)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x00003F02", what, status));
    pop_vectors(counts);
    if (counts[RefSrcSelfTest] != 1)
      fail($sformatf("%s: %0d SELF_TEST vectors", what, counts[RefSrcSelfTest]));
    clear_status(32'hFFFF);
  endtask

  task automatic test_host_inject_arm();
    bit [31:0] data;
    bit [31:0] status;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit [79:0] read_data;
    bit slverr;
    bit seen[$];
    int reads[$];
    longint unsigned sram_offset;
    longint unsigned sram_first;
    int clear_offset;
    bit arm_after;
    int unsigned per_slice = hist_slice_data_bits(Cfg);
    int unsigned rows = row_bits(Cfg);
    bit [79:0] mask = maint_mask();
    string outcome_text = "";
    int unsigned counts[16];

    // Each part runs in a fork of its own, because Verilator writes a fork branch as a C++
    // function of its own. Inlined into one function, the test took GCC many minutes.
    sb.check_trusted_loss = 1'b1;
    fork
      begin
        reset_block();
        wait_cleared();
        reg_write("EVENT_ENABLE", 32'hFFFF);
        clear_status(32'hFFFF);
        pop_vectors(counts);

        // Fields of the injection registers, written while idle (writes are allowed at any time)
        expect_taken("INJECT_ADDR", 32'hFFFF_FFFF, 32'h0007_07FF);
        expect_taken("INJECT_FLIP", 32'hFFFF_FFFF, 32'hFFFF_FFFF);
        expect_taken("INJECT_FLIP_HIGH", 32'hFFFF_FFFF, 32'h0000_007F);
        expect_taken("INJECT_FOLD", 32'hFFFF_FFFF, 32'h0000_3FFF);
        expect_taken("INJECT_CTRL", 32'hFFFF_FFFE, 32'h0000_0030);
        reg_write("INJECT_CTRL", 0);

        // The word all cases use, written clean and its code read back
        arm_data = ArmPattern & mask;
        hi_maint_write(ArmBank, ArmRow, arm_data, "reference write");
        hi_clean_read(ArmBank, ArmRow, arm_data, arm_check, "reference write");
        arm_expect_stored(ArmBank, ArmRow, arm_data, arm_check, 0, 0, 0, 1'b0, "reference write");
        for (int index = 0; index < int'(per_slice); index += 1)
          if (index inside {3, 6, 7, 9, 19}) begin
            hi_measure_data_column(0, index);
            hi_measure_data_column(1, index);
          end
        hi_measure_fold_column(2);
        hi_measure_fold_column(rows + 1);
      end
    join

    fork
      begin
        // Writes to another row or bank leave the arm pending; the write to its own word is
        // altered once
        hi_arm(ArmBank, ArmRow, 1, MacroWidth'(1) << 9, 0);
        hi_maint_write(ArmBank, ArmRow ^ 1, '0, "another row");
        hi_maint_write(ArmBank ^ 4, ArmRow, '0, "another bank");
        hi_clean_read(ArmBank, ArmRow ^ 1, '0, check, "another row while armed");
        hi_clean_read(ArmBank ^ 4, ArmRow, '0, check, "another bank while armed");
        arm_read_ctrl(32'h10 | InjectArm, "after writes to other words");
        // One call in a loop, because every call of arm_case is inlined into the test with all
        // the tasks under it, about a megabyte of C++ each
        begin
          string case_names[6] = '{"single data bit", "single check bit", "double",
                                   "folded row bit", "folded bank bit", "bit above the check bits"};
          int unsigned case_slices[6] = '{1, 2, 0, 1, 0, 0};
          bit [MacroWidth-1:0] case_flips[6] = '{MacroWidth'(1) << 9,
                                                 MacroWidth'(1) << (per_slice + 4),
                                                 (MacroWidth'(1) << 7) | (MacroWidth'(1) << 19),
                                                 0, 0, MacroWidth'(1) << (MacroWidth - 6)};
          bit [13:0] case_folds[6] = '{0, 0, 0, 14'(1) << 2, 14'(1) << (rows + 1), 0};
          for (int index = 0; index < 6; index++)
            arm_case(case_names[index], ArmBank, ArmRow, arm_data, arm_check, case_slices[index],
                     case_flips[index], case_folds[index]);
        end
      end
    join

    fork
      begin
        // An ARM write while the arm is pending: taken, and still one altered write
        hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
        apb.write(reg_addr("INJECT_CTRL", 0), InjectArm, slverr);
        if (slverr) fail("ARM write while an arm is pending refused");
        fork
          begin
            arm_case("ARM written twice", ArmBank, ArmRow, arm_data, arm_check, 0, MacroWidth'(1) << 3, 0);
          end
        join

        // ARM written 0 while pending: nothing is altered
        hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
        reg_write("INJECT_CTRL", 0);
        arm_read_ctrl(0, "disarmed");
        hi_maint_write(ArmBank, ArmRow, arm_data, "write after a disarm");
        arm_expect_stored(ArmBank, ArmRow, arm_data, arm_check, 0, 0, 0, 1'b0, "write after a disarm");
      end
    join

    fork
      begin
        // When ARM falls after a maintenance write set up at edge T
        fork
          begin
            arm_calibrate(clear_offset, sram_first);
          end
        join
        if (clear_offset >= 5) begin
          // An ARM write set up at T - 2, with the arm already pending: one injection
          hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
          reads.delete();
          arm_timed(-2, reads, seen, slverr, sram_offset);
          if (slverr) fail("ARM write before GO refused");
          arm_settle("ARM write while pending, just before GO", 1'b1, 1'b0, arm_after);

          // Every ARM write between GO and two cycles after the clear, PSLVERR low. From the
          // write that meets the clear on, ARM must end set with the next write altered (the
          // exact cycles of the meeting are judged in test-top-host_inject_meet). Before it,
          // between the altered write and the clear, the specification does not say whether
          // the write re-arms, so only the rule that ARM set means a pending injection is
          // checked.
          for (int offset = 3; offset <= clear_offset + 1; offset++) begin
            bit decided = offset >= clear_offset - 2;
            hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
            reads.delete();
            arm_timed(offset, reads, seen, slverr, sram_offset);
            if (slverr) fail($sformatf("ARM write set up at T+%0d refused", offset));
            arm_settle($sformatf("ARM write set up at T+%0d", offset), decided, 1'b1, arm_after);
            outcome_text = {outcome_text, $sformatf(" T+%0d:%0d", offset, arm_after)};
          end
          $display("FIGURE host_inject_arm ARM after an ARM write set up at each edge (1 re-armed, 0 merged):%s",
                   outcome_text);
        end
      end
    join

    fork
      begin
        // The self-test drives the injection itself. An arm pending when it starts, on bank 0
        // row 2, which the self-test writes twice, is held back and applies afterwards.
        hi_arm(0, 2, 0, MacroWidth'(1) << 6, 0);
        reg_write("SELFTEST_CTRL", 32'h1);
        reg_read("SELFTEST_STATUS", status);
        if (!status[0]) fail($sformatf("SELFTEST_STATUS 0x%08h straight after GO", status));
        arm_self_test_run("self-test with an arm pending on bank 0 row 2", status);
        arm_read_ctrl(InjectArm, "after the self-test with an arm pending");
        for (int row = 0; row < 3; row++) check_word_zero(0, row, "self-test with an arm pending");
        hi_maint_write(0, 2, '0, "write after the self-test");
        arm_read_ctrl(32'h0, "after the write that took the held arm");
        maint_read(0, 2, read_data, check, status, syndrome, "held arm after the self-test");
        if (status != (MaintDone | 32'h10) || syndrome[7:0] != hi_data_column[0][6] ||
            syndrome[23:8] != 0)
          fail($sformatf("write after the self-test: MAINT_STATUS 0x%08h syndrome 0x%06h, expected 0x%08h and column 0x%02h",
                         status, syndrome, MaintDone | 32'h10, hi_data_column[0][6]));
        hi_maint_write(0, 2, '0, "clean");
        hi_clean_read(0, 2, '0, check, "clean after the held arm");
      end
    join

    fork
      begin
        // An arm written while the self-test runs, to bank 0 row 1 with a folded row bit: the
        // writes are taken, the self-test passes, the arm applies afterwards
        reg_write("SELFTEST_CTRL", 32'h1);
        hi_arm(0, 1, 0, 0, 14'(1) << 2);
        reg_read("SELFTEST_STATUS", status);
        if (!status[0]) fail($sformatf("SELFTEST_STATUS 0x%08h after the injection writes; they did not meet the self-test", status));
        arm_self_test_run("self-test with an arm written while it runs", status);
        arm_read_ctrl(InjectArm, "after the self-test with an arm written while it ran");
        for (int row = 0; row < 3; row++) check_word_zero(0, row, "self-test with an arm written while it ran");
        hi_maint_write(0, 1, '0, "write after the self-test");
        arm_read_ctrl(32'h0, "after the write that took the arm");
        maint_read(0, 1, read_data, check, status, syndrome, "arm written during the self-test");
        if (status != (MaintDone | 32'h1000) || syndrome[7:0] != hi_fold_column[0][2] ||
            syndrome[23:8] != 0)
          fail($sformatf("write after the self-test: MAINT_STATUS 0x%08h syndrome 0x%06h, expected 0x%08h and fold column 0x%02h",
                         status, syndrome, MaintDone | 32'h1000, hi_fold_column[0][2]));
        hi_maint_write(0, 1, '0, "clean");
        hi_clean_read(0, 1, '0, check, "clean after the arm");
      end
    join

    fork
      begin
        // Reset disarms: the power-up clear writes the armed word clean
        hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
        reset_block();
        wait_cleared();
        arm_read_ctrl(32'h0, "after reset");
        hi_clean_read(ArmBank, ArmRow, '0, check, "armed word after reset and the power-up clear");

        // Maintenance reads report in their response only (Accumulator, ECC)
        reg_read("ECC_CORRECTED", data);
        reg_read("ECC_UNCORRECTABLE", status);
        if (data != 0 || status != 0)
          fail($sformatf("ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d after maintenance reads alone", data, status));
        reg_read("ERRLOG_KIND", data);
        if (data != 0) fail($sformatf("ERRLOG_KIND 0x%08h after maintenance reads alone", data));
        final_checks(1'b1);
      end
    join
  endtask

  // When ARM falls after a maintenance write whose GO is set up at edge T: the first read
  // set up at T + c that sees it clear, one read per experiment. The ARM flag is 1 up to the
  // edge before T + c and 0 from there.
  task automatic arm_calibrate(output int clear_offset, output longint unsigned sram_first);
    localparam int CalibrateMax = 40;
    bit seen[$];
    int reads[$];
    bit slverr;
    bit ignored;
    longint unsigned sram_offset;
    clear_offset = -1;
    sram_first = 0;
    for (int offset = 3; offset <= CalibrateMax; offset++) begin
      hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
      reads.delete();
      reads.push_back(offset);
      arm_timed(0, reads, seen, slverr, sram_offset);
      if (sram_first == 0) sram_first = sram_offset;
      else if (sram_offset != sram_first)
        fail($sformatf("altered write at T+%0d, an earlier run had T+%0d", sram_offset, sram_first));
      if (!seen[0] && clear_offset < 0) clear_offset = offset;
      if (clear_offset >= 0 && seen[0])
        fail($sformatf("ARM reads 1 at T+%0d after it read 0 at T+%0d", offset, clear_offset));
      arm_settle($sformatf("calibration read at T+%0d", offset), 1'b1, 1'b0, ignored);
    end
    $display("FIGURE host_inject maintenance write with GO set up at edge T: altered word in the macro at edge T+%0d, first read with ARM clear set up at T+%0d",
             sram_first, clear_offset);
    if (clear_offset < 0) fail($sformatf("ARM never read 0 within %0d cycles of the write", CalibrateMax));
    else if (clear_offset < 5)
      fail($sformatf("ARM clear by T+%0d leaves no room for an ARM write after GO", clear_offset));
  endtask

  // ---------------------------------------------------------------------------------------
  // test-top-host_inject_meet: an ARM write that meets the clear of ARM
  // ---------------------------------------------------------------------------------------

  // A write set up at edge k takes effect at the edge that ends its access phase, so a read
  // set up at k + 2 sees it (Registers and interrupts, Bus behaviour). The report clears ARM
  // at the edge before T + c. The ARM write set up at T + c - 2 therefore has its access
  // phase in the cycle that clears ARM and would take effect at the same edge as the clear:
  // it meets the clear, as an event meets a W1C write of its status bit (test-top-irq_clear).
  // By Registers and interrupts (Injection) and the register map it takes effect one cycle
  // later: ARM reads 0 at T + c and 1 from T + c + 1, and the next write is altered.
  task automatic test_host_inject_meet();
    int clear_offset;
    longint unsigned sram_first;
    longint unsigned sram_offset;
    bit seen[$];
    int reads[$];
    bit slverr;
    bit arm_after;
    string matrix = "";

    sb.check_trusted_loss = 1'b1;
    // Each part runs in a fork of its own, as in test_host_inject_arm
    fork
      begin
        reset_block();
        wait_cleared();
        arm_data = ArmPattern & maint_mask();
        hi_maint_write(ArmBank, ArmRow, arm_data, "reference write");
        hi_clean_read(ArmBank, ArmRow, arm_data, arm_check, "reference write");
        arm_calibrate(clear_offset, sram_first);
      end
    join
    if (clear_offset < 5) return;

    fork
      begin
        // What a read at each of the three edges after an ARM write shows, for writes set up
        // from three edges before the meeting to one after it, one read per experiment
        for (int offset = clear_offset - 5; offset <= clear_offset - 1; offset++) begin
          if (offset < 3) continue;
          matrix = {matrix, $sformatf(" write T+%0d reads", offset)};
          for (int read = offset + 2; read <= offset + 4; read++) begin
            hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
            reads.delete();
            reads.push_back(read);
            arm_timed(offset, reads, seen, slverr, sram_offset);
            if (slverr) fail($sformatf("ARM write set up at T+%0d refused", offset));
            matrix = {matrix, $sformatf(" T+%0d:%0d", read, seen[0])};
            arm_settle($sformatf("ARM write set up at T+%0d, read at T+%0d", offset, read), 1'b0,
                       1'b0, arm_after);
          end
          matrix = {matrix, ";"};
        end
        $display("FIGURE host_inject_meet ARM as reads see it after an ARM write (clear first seen at T+%0d):%s",
                 clear_offset, matrix);
      end
    join

    fork
      begin
        // The meeting: reads at T + c and T + c + 2 in one experiment, at T + c + 1 in another
        hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
        reads.delete();
        reads.push_back(clear_offset);
        reads.push_back(clear_offset + 2);
        arm_timed(clear_offset - 2, reads, seen, slverr, sram_offset);
        if (slverr) fail("ARM write meeting the clear refused");
        $display("FIGURE host_inject_meet ARM write set up at T+%0d, meeting the clear: ARM %0d at T+%0d and %0d at T+%0d",
                 clear_offset - 2, seen[0], clear_offset, seen[1], clear_offset + 2);
        if (seen[0] != 1'b1 || seen[1] != 1'b1)
          fail($sformatf("ARM write meeting the clear: ARM reads %0d at T+%0d and %0d at T+%0d, expected 1 (the pending arm) at both",
                         seen[0], clear_offset, seen[1], clear_offset + 2));
        arm_settle("ARM write meeting the clear", 1'b1, 1'b1, arm_after);
        hi_arm(ArmBank, ArmRow, 0, MacroWidth'(1) << 3, 0);
        reads.delete();
        reads.push_back(clear_offset + 1);
        arm_timed(clear_offset - 2, reads, seen, slverr, sram_offset);
        $display("FIGURE host_inject_meet ARM write meeting the clear: ARM %0d at T+%0d", seen[0],
                 clear_offset + 1);
        if (seen[0] != 1'b1)
          fail($sformatf("ARM write meeting the clear: ARM reads %0d at T+%0d, expected 1",
                         seen[0], clear_offset + 1));
        arm_settle("ARM write meeting the clear", 1'b1, 1'b1, arm_after);
      end
    join
    final_checks(1'b1);
  endtask

  // ---------------------------------------------------------------------------------------
  // test-top-host_lg_inject: the last-good table through LG_INJECT_*
  // ---------------------------------------------------------------------------------------

  typedef struct {
    string name;
    int unsigned pixel;
    int unsigned slice;
    bit [63:0] flip;
    bit [6:0] fold;
    bit corrupt;
    bit corrected;
    int frame;
    longint unsigned armed;
  } lg_case_t;

  localparam bit [31:0] LgSources = (32'h1 << RefSrcEccCorrected) | (32'h1 << RefSrcTableError) |
                                    (32'h1 << RefSrcSelfTest);
  string lg_macros[$];
  lg_case_t lg_cases[$];
  longint lg_corrected_reads;
  longint lg_uncorrectable_reads;

  // Stored bits of a column: bits 40:0 hold the slice, 47:41 its check bits, 63:48 unused
  // (Result store, Last-good table). Stored payload bits of a slice alone.
  function automatic bit [40:0] lg_slice_of(bit [127:0] record, int unsigned slice);
    bit [120:0] payload = {record[127:120], record[112:0]};
    bit [40:0] bits = '0;
    for (int index = 0; index < 41; index++)
      if (41 * slice + index < 121) bits[index] = payload[41*slice+index];
    return bits;
  endfunction

  function automatic lg_case_t lg_case(string name, int unsigned pixel, int unsigned slice,
                                      bit [63:0] flip, bit [6:0] fold);
    lg_case_t item;
    int unsigned stored = $countones(flip[47:0]);
    item.name = name;
    item.pixel = pixel;
    item.slice = slice;
    item.flip = flip;
    item.fold = fold;
    item.corrupt = (fold != 0) || stored >= 2;
    item.corrected = (fold == 0) && stored == 1;
    item.frame = -1;
    return item;
  endfunction

  function automatic int lg_records_done(int frame);
    return sb.next_pixel.exists(frame) ? int'(sb.next_pixel[frame]) : 0;
  endfunction

  task automatic lg_arm(inout lg_case_t item);
    bit [31:0] data;
    int unsigned counts[16];
    clear_status(LgSources);
    pop_vectors(counts);
    reg_write("LG_INJECT_FLIP", item.flip[31:0]);
    reg_write("LG_INJECT_FLIP_HIGH", item.flip[63:32]);
    reg_write("LG_INJECT_FOLD", 32'(item.fold));
    reg_write("LG_INJECT_CTRL", (item.pixel << 8) | (item.slice << 4) | 1);
    item.armed = apb.last_setup_cycle;
    reg_read("LG_INJECT_CTRL", data);
    if (data != ((item.pixel << 8) | (item.slice << 4) | 1))
      fail($sformatf("%s: LG_INJECT_CTRL 0x%08h straight after arming pixel %0d", item.name,
                     data, item.pixel));
  endtask

  // Waits until the record of the pixel in the frame has left the estimator and surely
  // reached the table (the table model's update slack)
  task automatic lg_wait_record(int frame, int unsigned pixel, string what);
    for (int tries = 0; tries < 4000 && lg_records_done(frame) <= int'(pixel); tries++) cycles(64);
    if (lg_records_done(frame) <= int'(pixel))
      fail($sformatf("%s: no record of pixel %0d in frame %0d", what, pixel, frame));
    cycles(Cfg.Pixels + 48);
  endtask

  // The newest record of the pixel in the table model, which must belong to the frame
  function automatic bit [127:0] lg_record_of(int unsigned pixel, int frame, output bit found);
    found = 1'b0;
    if (env_table.versions[pixel].size() == 0) return '0;
    if (int'(env_table.versions[pixel][$].record[112:101]) != frame) return '0;
    found = 1'b1;
    return env_table.versions[pixel][$].record;
  endfunction

  task automatic lg_expect_stored(int unsigned pixel, bit [127:0] record, int unsigned slice,
                                  bit [63:0] flip, bit altered, string what);
    foreach (lg_macros[column]) begin
      logic [63:0] stored;
      bit [40:0] data = lg_slice_of(record, column);
      bit [63:0] mask = '0;
      ram_peek(lg_macros[column], int'(pixel), stored);
      if (altered && column == int'(slice)) begin
        data ^= flip[40:0];
        mask = flip;
      end
      if (stored[40:0] !== data || stored[63:48] !== mask[63:48])
        fail($sformatf("%s: column %0d of pixel %0d stores 0x%016h, expected data 0x%011h and 0x%04h above the check bits (%s)",
                       what, column, pixel, stored, data, mask[63:48],
                       (altered && column == int'(slice)) ? "altered" : "clean"));
    end
  endtask

  // Reads after the altered write: the entry twice, with its counters, status and vectors
  task automatic lg_judge(inout lg_case_t item, input int frame);
    bit found;
    bit [127:0] record = lg_record_of(item.pixel, frame, found);
    bit [31:0] data;
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected_after;
    bit [31:0] uncorrectable_after;
    bit [31:0] events;
    int unsigned counts[16];
    tb_lg_words_t words;
    tb_lg_words_t expected;
    item.frame = frame;
    if (!found) begin
      fail($sformatf("%s: the table model has no good record of pixel %0d from frame %0d",
                     item.name, item.pixel, frame));
      return;
    end
    reg_read("LG_INJECT_CTRL", data);
    if (data != ((item.pixel << 8) | (item.slice << 4)))
      fail($sformatf("%s: LG_INJECT_CTRL 0x%08h after the altered write, expected ARM 0",
                     item.name, data));
    lg_expect_stored(item.pixel, record, item.slice, item.flip, 1'b1, item.name);
    table_counter(AddrTableCorrected, corrected_before);
    table_counter(AddrTableUncorrectable, uncorrectable_before);
    if (item.corrupt) env_table.set_corrupt(item.pixel, 1'b1, longint'(cycle));
    lg_read_entry(item.pixel, words);
    lg_read(item.pixel, 0, data);
    expected = item.corrupt ? {4{TbLgCorrupt}} : tb_lg_words(record);
    if (words != expected || data != expected[0])
      fail($sformatf("%s: LG[%0d] reads %s %s %s %s then %s, expected %s",
                     item.name, item.pixel, tb_lg_word_name(words[0]), tb_lg_word_name(words[1]),
                     tb_lg_word_name(words[2]), tb_lg_word_name(words[3]), tb_lg_word_name(data),
                     item.corrupt ? "CORRUPT" : "the exact record"));
    table_counter(AddrTableCorrected, corrected_after);
    table_counter(AddrTableUncorrectable, uncorrectable_after);
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    $display("FIGURE host_lg_inject %s: pixel %0d slice %0d flip 0x%016h fold 0x%02h, record of frame %0d, armed at cycle %0d: word 0 %s, two word-0 reads TABLE_CORRECTED +%0d TABLE_UNCORRECTABLE +%0d, EVENT_STATUS 0x%04h",
             item.name, item.pixel, item.slice, item.flip, item.fold, frame, item.armed,
             tb_lg_word_name(words[0]), corrected_after - corrected_before,
             uncorrectable_after - uncorrectable_before, events[15:0]);
    if (corrected_after - corrected_before != 2 * int'(item.corrected) ||
        uncorrectable_after - uncorrectable_before != 2 * int'(item.corrupt))
      fail($sformatf("%s: two word-0 reads moved TABLE_CORRECTED by %0d and TABLE_UNCORRECTABLE by %0d, expected %0d and %0d",
                     item.name, corrected_after - corrected_before,
                     uncorrectable_after - uncorrectable_before, 2 * int'(item.corrected),
                     2 * int'(item.corrupt)));
    if (events[RefSrcEccCorrected] != item.corrected || counts[RefSrcEccCorrected] != int'(item.corrected) ||
        events[RefSrcTableError] != item.corrupt || counts[RefSrcTableError] != int'(item.corrupt))
      fail($sformatf("%s: EVENT_STATUS 0x%04h with %0d ECC_CORRECTED and %0d TABLE_ERROR vectors, expected %0d and %0d",
                     item.name, events[15:0], counts[RefSrcEccCorrected], counts[RefSrcTableError],
                     item.corrected, item.corrupt));
    lg_corrected_reads += 2 * longint'(item.corrected);
    lg_uncorrectable_reads += 2 * longint'(item.corrupt);
  endtask

  // The next write of the entry, a record of a later frame, is clean
  task automatic lg_judge_clean(lg_case_t item, int frame);
    bit found;
    bit [127:0] record = lg_record_of(item.pixel, frame, found);
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected_after;
    bit [31:0] uncorrectable_after;
    tb_lg_words_t words;
    if (!found) begin
      fail($sformatf("%s: the table model has no good record of pixel %0d from frame %0d",
                     item.name, item.pixel, frame));
      return;
    end
    env_table.set_corrupt(item.pixel, 1'b0, longint'(cycle));
    lg_expect_stored(item.pixel, record, item.slice, item.flip, 1'b0, {item.name, ", next write"});
    table_counter(AddrTableCorrected, corrected_before);
    table_counter(AddrTableUncorrectable, uncorrectable_before);
    lg_read_entry(item.pixel, words);
    table_counter(AddrTableCorrected, corrected_after);
    table_counter(AddrTableUncorrectable, uncorrectable_after);
    if (words != tb_lg_words(record) || corrected_after != corrected_before ||
        uncorrectable_after != uncorrectable_before)
      fail($sformatf("%s: the record of frame %0d reads %s with TABLE_CORRECTED +%0d TABLE_UNCORRECTABLE +%0d, expected the exact record and no count",
                     item.name, frame, tb_lg_word_name(words[0]), corrected_after - corrected_before,
                     uncorrectable_after - uncorrectable_before));
  endtask

  // Arms a case on a pixel ten or more ahead of the estimator in the given frame
  task automatic lg_arm_ahead(inout lg_case_t item, input int frame);
    int done = lg_records_done(frame);
    if (int'(item.pixel) < done + 8) begin
      item.pixel = done + 10;
      if (item.pixel >= Cfg.Pixels) begin
        fail($sformatf("%s: the estimator of frame %0d is at pixel %0d, too late to arm", item.name,
                       frame, done));
        item.pixel = Cfg.Pixels - 1;
      end
    end
    lg_arm(item);
    if (lg_records_done(frame) > int'(item.pixel))
      fail($sformatf("%s: pixel %0d's record of frame %0d left before the arm", item.name,
                     item.pixel, frame));
  endtask

  task automatic lg_self_test();
    env_table.selftest_started(longint'(cycle));
    reg_write("SELFTEST_CTRL", 32'h1);
  endtask

  task automatic lg_self_test_end(string what);
    bit [31:0] status;
    bit [31:0] uncorrectable_before;
    bit [31:0] uncorrectable_after;
    int unsigned counts[16];
    for (int tries = 0; tries < 2000; tries++) begin
      reg_read("SELFTEST_STATUS", status);
      if (status[1]) break;
      cycles(16);
    end
    $display("FIGURE host_lg_inject %s: SELFTEST_STATUS 0x%08h", what, status);
    if (status != 32'h3F02)
      fail($sformatf("%s: SELFTEST_STATUS 0x%08h, expected 0x00003F02", what, status));
    reg_read("EVENT_STATUS", status);
    pop_vectors(counts);
    if (counts[RefSrcSelfTest] != 1)
      fail($sformatf("%s: %0d SELF_TEST vectors", what, counts[RefSrcSelfTest]));
    clear_status(LgSources);
  endtask

  // One idle case: armed (or set up by the caller) with the block idle, then the first
  // frame's record of the pixel is the altered write and the next frame's the clean one
  task automatic lg_idle_frames(inout lg_case_t item);
    int frame = int'(sb.frames.started % (1 << FrameBits));
    hi_start_frames();
    wait_frame_index(frame + 1, 1);
    lg_wait_record(frame, item.pixel, item.name);
    lg_judge(item, frame);
    stop_frames();
    drain_block();
    lg_judge_clean(item, frame + 1);
  endtask

  task automatic test_host_lg_inject();
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] updates;
    bit slverr;
    int frame;
    int unsigned counts[16];
    lg_case_t item;
    table_env();
    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    reg_write("EVENT_ENABLE", LgSources);
    table_macros(lg_macros);
    if (lg_macros.size() != 3) begin
      fail($sformatf("%0d fakeram7_128x64 models under u_result, the table has three columns",
                     lg_macros.size()));
      return;
    end
    scene_targets(1.0, 0.6);
    start_frames();

    // Armed while frames run, each ahead of the estimator of the previous frame, one after
    // the other: one bit in a data bit, two bits, a folded pixel bit, a bit above the check
    // bits, and an ARM write while the arm is pending
    lg_cases.push_back(lg_case("single data bit, armed in a frame", 20, 0, 64'h1 << 5, 0));
    lg_cases.push_back(lg_case("double, armed in a frame", 50, 1, (64'h1 << 3) | (64'h1 << 33), 0));
    lg_cases.push_back(lg_case("folded pixel bit, armed in a frame", 80, 2, 0, 7'h04));
    lg_cases.push_back(lg_case("bit above the check bits, armed in a frame", 110, 1,
                               64'h1 << 52, 0));
    frame = 0;
    wait_frame_index(frame + 1, 1);
    for (int tries = 0; tries < 2000 && lg_records_done(frame) < 4; tries++) cycles(64);
    for (int index = 0; index < 4; index++) begin
      item = lg_cases[index];
      lg_arm_ahead(item, frame);
      lg_wait_record(frame, item.pixel, item.name);
      lg_judge(item, frame);
      lg_cases[index] = item;
    end
    // An ARM write while the arm is pending, in the next estimation: one altered write
    item = lg_case("ARM written twice, armed in a frame", 30, 2, 64'h1 << 44, 0);
    frame = 1;
    wait_frame_index(frame + 1, 1);
    for (int tries = 0; tries < 2000 && lg_records_done(frame) < 4; tries++) cycles(64);
    lg_arm_ahead(item, frame);
    apb.write(reg_addr("LG_INJECT_CTRL", 0), (item.pixel << 8) | (item.slice << 4) | 1, slverr);
    if (slverr) fail("LG_INJECT_CTRL ARM write while an arm is pending refused");
    lg_wait_record(frame, item.pixel, item.name);
    lg_judge(item, frame);
    lg_cases.push_back(item);
    // The next writes of the first four are the records of frame 1, clean
    lg_wait_record(frame, Cfg.Pixels - 1, "frame 1");
    for (int index = 0; index < 4; index++) lg_judge_clean(lg_cases[index], frame);
    wait_frame_index(frame + 2, 1);
    lg_wait_record(frame + 1, lg_cases[4].pixel, lg_cases[4].name);
    lg_judge_clean(lg_cases[4], frame + 1);
    stop_frames();
    drain_block();

    // Armed while idle: one check bit
    item = lg_case("single check bit, armed idle", 37, 1, 64'h1 << 44, 0);
    lg_arm(item);
    cycles(2000);
    reg_read("LG_INJECT_CTRL", data);
    if (!data[0]) fail($sformatf("%s: LG_INJECT_CTRL 0x%08h after 2,000 idle cycles", item.name, data));
    lg_idle_frames(item);
    lg_cases.push_back(item);

    // Armed while idle, held back through a self-test that writes entry 1 with an aged good
    // record (TABLE_STALE would fail if the double-bit flip reached it), applied afterwards
    item = lg_case("double, armed idle, held through a self-test", 1, 0,
                   (64'h1 << 3) | (64'h1 << 9), 0);
    lg_arm(item);
    lg_self_test();
    reg_read("SELFTEST_STATUS", status);
    if (!status[0]) fail($sformatf("SELFTEST_STATUS 0x%08h straight after GO", status));
    lg_self_test_end("self-test with a table arm pending on entry 1");
    reg_read("LG_INJECT_CTRL", data);
    if (data != ((item.pixel << 8) | (item.slice << 4) | 1))
      fail($sformatf("LG_INJECT_CTRL 0x%08h after the self-test, the arm on entry 1 must still be pending",
                     data));
    lg_read(1, 0, data);
    if (data != TbLgEmpty) fail($sformatf("LG[1] word 0 0x%08h after the self-test, expected EMPTY", data));
    lg_idle_frames(item);
    lg_cases.push_back(item);

    // Armed while idle: a folded pixel bit
    item = lg_case("folded pixel bit, armed idle", 90, 2, 0, 7'h40);
    lg_arm(item);
    lg_idle_frames(item);
    lg_cases.push_back(item);

    // Armed while a self-test runs, on entry 0 with bit 0 of slice 0, which the self-test
    // itself flips with bit 1 to make entry 0 CORRUPT (TABLE_CORRUPT would fail if the host's
    // flip reached that write)
    item = lg_case("single data bit, armed during a self-test", 0, 0, 64'h1, 0);
    clear_status(LgSources);
    pop_vectors(counts);
    lg_self_test();
    reg_write("LG_INJECT_FLIP", item.flip[31:0]);
    reg_write("LG_INJECT_FLIP_HIGH", item.flip[63:32]);
    reg_write("LG_INJECT_FOLD", 0);
    reg_write("LG_INJECT_CTRL", (item.pixel << 8) | (item.slice << 4) | 1);
    item.armed = apb.last_setup_cycle;
    reg_read("SELFTEST_STATUS", status);
    if (!status[0])
      fail($sformatf("SELFTEST_STATUS 0x%08h after the LG_INJECT writes; they did not meet the self-test",
                     status));
    lg_self_test_end("self-test with a table arm written while it runs");
    reg_read("LG_INJECT_CTRL", data);
    if (data != ((item.pixel << 8) | (item.slice << 4) | 1))
      fail($sformatf("LG_INJECT_CTRL 0x%08h after the self-test, the arm on entry 0 must still be pending",
                     data));
    lg_idle_frames(item);
    lg_cases.push_back(item);

    lg_read_all();
    final_checks(1'b1);
    check_record_count();
    table_counter(AddrTableCorrected, data);
    table_counter(AddrTableUncorrectable, status);
    table_counter(AddrTableUpdates, updates);
    $display("FIGURE host_lg_inject %0d cases: TABLE_CORRECTED %0d (expected %0d) TABLE_UNCORRECTABLE %0d (expected %0d with the two self-tests' corrupt entry 0) TABLE_UPDATES %0d",
             lg_cases.size(), data, lg_corrected_reads, status, lg_uncorrectable_reads + 2, updates);
    if (data != 32'(lg_corrected_reads) || status != 32'(lg_uncorrectable_reads + 2))
      fail("table counters at the end differ from the reads of the injected entries");
    table_finish();
  endtask

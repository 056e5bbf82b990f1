// Top-level tests of the ECC, ring errors, watchdogs and bank conflicts

  `include "bmb_top_macro_hooks.svh"

  typedef struct {
    int half;
    int pixel;
    int word;
    int bank;
    int column;
    int row;
    int first_bit;
    int second_bit;
    ecc_kind_e kind;
    int frame;
    longint unsigned cycle;
    int unsigned hits_at_flip;
    bit closed;
  } tb_fault_t;

  typedef struct {
    ecc_kind_e kind;
    int slice;
    int half;
    int bank;
    int row;
    bit [7:0] syndrome;
    int pixel;
    int frame;
  } tb_errlog_t;

  tb_fault_t faults[$];
  // Accesses to a word stop this long before a flip, so it is surely back in the SRAM and
  // not held in a pipeline or the hold stage, which would write over the flip
  localparam longint unsigned QuietCycles = 3000;
  localparam int unsigned CampaignCoarse = 64;
  localparam int unsigned CampaignGap = 16;
  localparam int unsigned CampaignFine = 24;
  localparam bit [31:0] EccSources = (32'h1 << RefSrcEccUncorrectable) | (32'h1 << RefSrcEccCorrected);

  task automatic read_errlog(output tb_errlog_t entry);
    bit [31:0] data;
    reg_read("ERRLOG_KIND", data);
    entry.kind = ecc_kind_e'(data[1:0]);
    entry.slice = int'(data[3:2]);
    entry.half = int'(data[4]);
    reg_read("ERRLOG_BANK", data);
    entry.bank = int'(data[2:0]);
    reg_read("ERRLOG_ROW", data);
    entry.row = int'(data[10:0]);
    reg_read("ERRLOG_SYNDROME", data);
    entry.syndrome = data[7:0];
    reg_read("ERRLOG_PIXEL", data);
    entry.pixel = int'(data[6:0]);
    reg_read("ERRLOG_FRAME", data);
    entry.frame = int'(data[11:0]);
  endtask

  function automatic string errlog_text(tb_errlog_t entry);
    return $sformatf("kind %0d bank %0d row %0d slice %0d half %0d pixel %0d syndrome 0x%02h frame %0d",
                     entry.kind, entry.bank, entry.row, entry.slice, entry.half, entry.pixel,
                     entry.syndrome, entry.frame);
  endfunction

  // Pops the whole queue and counts the vectors of each source
  task automatic pop_vectors(output int unsigned counts[16]);
    bit [31:0] data;
    foreach (counts[source]) counts[source] = 0;
    for (int tries = 0; tries < 20; tries++) begin
      reg_read("IRQ_VECTOR", data);
      if (!data[31]) return;
      if (data != bmb_ref_pkg::ref_irq_vector(data[3:0]))
        fail($sformatf("IRQ_VECTOR 0x%08h, the model gives 0x%08h for its source", data,
                       bmb_ref_pkg::ref_irq_vector(data[3:0])));
      counts[data[3:0]]++;
    end
    fail("interrupt queue did not drain");
  endtask

  // Exactly one vector of the source, and its status bit set
  task automatic expect_one_vector(int unsigned source, string what);
    int unsigned counts[16];
    bit [31:0] events;
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    if (!events[source] || counts[source] != 1)
      fail($sformatf("%s: EVENT_STATUS 0x%04h and %0d vectors of source %0d, expected the bit and one vector",
                     what, events[15:0], counts[source], source));
  endtask

  task automatic wait_frame_index(int unsigned frame, int unsigned index);
    while (!(sb.frames.running && sb.frames.frame == frame && sb.frames.index >= index)) begin
      if (sb.frames.started > frame + 1) begin
        fail($sformatf("frame %0d index %0d passed before the test reached it", frame, index));
        return;
      end
      @(negedge clk);
    end
  endtask

  // A word of the pixel that is surely in the SRAM: never hit since its last scan, or, in the
  // coarse half, quiet for QuietCycles. Both kinds are taken, so the pipeline and the scan
  // each meet faults.
  function automatic int pick_word(int half, int pixel);
    int quiet[$];
    int unused[$];
    for (int word = 0; word < int'(words_per_pixel(Cfg)); word++) begin
      if (sb.word_hits[half][pixel][word] == 0) unused.push_back(word);
      else if (half == 0 && cycle > sb.word_last_hit[half][pixel][word] + QuietCycles)
        quiet.push_back(word);
    end
    if (quiet.size() > 0 && (unused.size() == 0 || $urandom_range(1) == 1))
      return quiet[$urandom_range(quiet.size() - 1)];
    if (unused.size() > 0) return unused[$urandom_range(unused.size() - 1)];
    return -1;
  endfunction

  function automatic void place_fault(ref tb_fault_t fault);
    fault.bank = int'(bmb_ref_pkg::ref_bank(Cfg, fault.pixel, fault.word));
    fault.row = int'(bmb_ref_pkg::ref_row(Cfg, fault.half, fault.pixel, fault.word));
    fault.cycle = cycle;
    fault.hits_at_flip = sb.word_hits_total[fault.half][fault.pixel][fault.word];
    fault.closed = 1'b0;
    g_hook.flip(fault.bank, fault.column, fault.row, fault.first_bit);
    if (fault.second_bit >= 0) g_hook.flip(fault.bank, fault.column, fault.row, fault.second_bit);
    if (fault.kind inside {EccDouble, EccAddress}) sb.spoil_word(fault.half, fault.pixel, fault.word);
  endfunction

  // When a fault was found, as far as the testbench can tell: by the first increment of its
  // word after the flip or by the scan of its pixel. An increment within DetectMargin cycles
  // of the log clear may land on either side of it.
  localparam longint unsigned DetectMargin = 64;
  typedef enum int {FoundBefore, FoundEither, FoundAfter, NotFound} tb_found_e;

  function automatic tb_found_e fault_found(tb_fault_t fault, longint unsigned clear_cycle);
    longint unsigned scanned = sb.scan_done_cycle[fault.half][fault.pixel];
    longint unsigned last_hit = sb.word_last_hit[fault.half][fault.pixel][fault.word];
    int unsigned hits = sb.word_hits_total[fault.half][fault.pixel][fault.word] - fault.hits_at_flip;
    bit scan_seen = scanned > fault.cycle;
    if (fault.closed) return FoundBefore;
    if (hits > 0) begin
      if (last_hit + DetectMargin < clear_cycle) return FoundBefore;
      if (hits == 1 && last_hit > clear_cycle + DetectMargin && last_hit + DetectMargin < cycle)
        return FoundAfter;
      if (scan_seen && scanned < clear_cycle) return FoundBefore;
      return FoundEither;
    end
    if (!scan_seen) return NotFound;
    return (scanned < clear_cycle) ? FoundBefore : FoundAfter;
  endfunction

  function automatic bit fault_open_at(tb_fault_t fault, longint unsigned clear_cycle);
    return fault_found(fault, clear_cycle) != FoundBefore;
  endfunction

  // The logged event must be exactly one of the open faults, with a syndrome of its class
  task automatic check_log_against_faults(tb_errlog_t entry, longint unsigned clear_cycle,
                                          ecc_kind_e kind, string what);
    int hits = 0;
    if (entry.kind != kind) begin
      fail($sformatf("%s: error log %s, expected kind %0d", what, errlog_text(entry), kind));
      return;
    end
    foreach (faults[index]) begin
      tb_fault_t fault = faults[index];
      if (fault.kind != kind || !fault_open_at(fault, clear_cycle)) continue;
      if (fault.bank == entry.bank && fault.row == entry.row && fault.column == entry.slice &&
          fault.half == entry.half && fault.pixel == entry.pixel) begin
        hits++;
        if (!bmb_ref_pkg::ref_syndrome_fits(Cfg, kind, fault.first_bit, entry.syndrome))
          fail($sformatf("%s: error log %s, syndrome does not fit a flip of bit %0d%s", what,
                         errlog_text(entry), fault.first_bit,
                         fault.second_bit >= 0 ? $sformatf(" and %0d", fault.second_bit) : ""));
        if (entry.frame != fault.frame && entry.frame != fault.frame + 1)
          fail($sformatf("%s: error log %s for a fault placed in frame %0d", what,
                         errlog_text(entry), fault.frame));
      end
    end
    if (hits != 1)
      fail($sformatf("%s: error log %s matches %0d open faults", what, errlog_text(entry), hits));
  endtask

  // Every campaign also checks each pixel's LOSS against the clips of its words read clean
  task automatic campaign_setup(bit targets_everywhere, int unsigned coarse = CampaignCoarse,
                                int unsigned fine = CampaignFine);
    sb.check_trusted_loss = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(coarse, CampaignGap, fine);
    reg_write("EVENT_ENABLE", EccSources);
    if (targets_everywhere) begin
      spad.stream = StreamPhysics;
      spad.clear_targets();
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        spad.ambient_per_tick[pixel] = 1.0 / 16384.0;
        spad.add_target(pixel, 300.0 + real'($urandom_range(15600)), 0.6);
      end
    end else begin
      scene_targets(1.0, 0.6);
    end
    start_frames();
    run_frames(1);
  endtask

  // One campaign frame: the log is cleared, the faults are placed in one half, and the log of
  // the previous campaign frame is judged first
  longint unsigned log_clear_cycle;
  ecc_kind_e log_kind;
  bit log_armed;
  int unsigned log_checks;
  bit snapshot_checked;

  task automatic judge_log(string what);
    tb_errlog_t entry;
    bit [31:0] events;
    int unsigned counts[16];
    int unsigned source = (log_kind == EccCorrected) ? RefSrcEccCorrected : RefSrcEccUncorrectable;
    if (!log_armed) return;
    read_errlog(entry);
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    log_checks++;
    if (entry.kind == EccNone) begin
      // Nothing may have been found yet only when no open fault's half was scanned since
      foreach (faults[index])
        if (faults[index].kind == log_kind &&
            fault_found(faults[index], log_clear_cycle) == FoundAfter)
          fail($sformatf("%s: error log empty, but the fault in pixel %0d half %0d was met after its clear",
                         what, faults[index].pixel, faults[index].half));
      return;
    end
    check_log_against_faults(entry, log_clear_cycle, log_kind, what);
    if (!events[source] || counts[source] != 1)
      fail($sformatf("%s: EVENT_STATUS 0x%04h and %0d vectors of source %0d after a logged fault",
                     what, events[15:0], counts[source], source));
  endtask

  task automatic clear_log(ecc_kind_e kind);
    int unsigned counts[16];
    bit [31:0] data;
    reg_write("ERRLOG_KIND", 0);
    log_clear_cycle = apb.last_setup_cycle;
    // A fault found before this clear stays found. The hits and scans of a later fault on the
    // same word would otherwise make it look open again, which happens when a build has few
    // pixels and the campaign faults every pixel in every frame.
    foreach (faults[index])
      if (fault_found(faults[index], log_clear_cycle) == FoundBefore) faults[index].closed = 1'b1;
    if (!snapshot_checked) begin
      // Without a snapshot the other log registers read NO-SNAPSHOT
      snapshot_checked = 1'b1;
      reg_read("ERRLOG_ROW", data);
      if (data != LgWordNoSnapshot)
        fail($sformatf("ERRLOG_ROW reads 0x%08h after a write to ERRLOG_KIND, expected NO-SNAPSHOT",
                       data));
    end
    clear_status(EccSources);
    pop_vectors(counts);
    log_kind = kind;
    log_armed = 1'b1;
  endtask

  // Each campaign frame is a frame of its own, so every pixel has at most one fault a frame
  int last_campaign_frame = -1;

  task automatic campaign_frame(tb_fault_t plan[$], int half, ecc_kind_e kind, string what);
    int unsigned index = (half == 0) ? 40 : CampaignCoarse + CampaignGap + 12;
    int unsigned frame = sb.frames.frame + 1;
    if (sb.frames.running && sb.frames.index + 4 < index) frame = sb.frames.frame;
    if (int'(frame) <= last_campaign_frame) frame = last_campaign_frame + 1;
    last_campaign_frame = int'(frame);
    wait_frame_index(frame, index - 4);
    judge_log(what);
    clear_log(kind);
    wait_frame_index(frame, index);
    foreach (plan[entry]) begin
      tb_fault_t fault = plan[entry];
      fault.half = half;
      fault.frame = int'(frame);
      fault.word = pick_word(half, fault.pixel);
      if (fault.word < 0) begin
        fail($sformatf("%s: no quiet word in half %0d of pixel %0d", what, half, fault.pixel));
        continue;
      end
      place_fault(fault);
      faults.push_back(fault);
    end
  endtask

  task automatic campaign_finish(string what);
    run_frames(1);
    wait_frame_index(sb.frames.frame, 36);
    judge_log(what);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    if (log_armed) $display("FIGURE %s error log checks %0d", what, log_checks);
  endtask

  function automatic bit [31:0] faults_of_kind(ecc_kind_e kind);
    bit [31:0] count = 0;
    foreach (faults[index]) if (faults[index].kind == kind) count++;
    return count;
  endfunction

  function automatic int fault_frame(bit last);
    int frame = faults.size() > 0 ? faults[0].frame : 0;
    foreach (faults[index])
      if (last ? faults[index].frame > frame : faults[index].frame < frame) frame = faults[index].frame;
    return frame;
  endfunction

  // Every pixel of every campaign frame has one record; a faulted pixel has cause ECC and no
  // returns when its fault is uncorrectable, and every other pixel has cause 0
  task automatic check_campaign_records(int unsigned first_frame, int unsigned last_frame);
    int flagged[int];
    int ecc_records = 0;
    foreach (faults[index])
      if (faults[index].kind inside {EccDouble, EccAddress})
        flagged[faults[index].frame * PixelsMax + faults[index].pixel] = 1;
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
            fail($sformatf("pixel %0d of frame %0d has an uncorrectable fault, record cause %0d returns %h",
                           pixel, frame, sb.ring_store[key].body.status.cause,
                           sb.ring_store[key].body.ret));
        end else if (sb.ring_store[key].body.status.cause != CauseNone) begin
          fail($sformatf("pixel %0d of frame %0d has no uncorrectable fault, record cause %0d",
                         pixel, frame, sb.ring_store[key].body.status.cause));
        end
      end
    end
    $display("FIGURE campaign records with cause ECC %0d in frames %0d to %0d", ecc_records,
             first_frame, last_frame);
  endtask

  // Every bit position of every macro column: positions above the data and check bits are
  // ignored on read, every other one is corrected. The coarse half first, then the fine half.
  task automatic test_inject_single();
    int unsigned columns = hist_slices(Cfg);
    int unsigned used = hist_slice_data_bits(Cfg) + hist_slice_check_bits(Cfg);
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    tb_fault_t plan[$];
    tb_fault_t chunk[$];
    campaign_setup(1'b0);
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    // One flip per pixel and frame, so a build with fewer pixels than flips takes more frames
    for (int column = 0; column < int'(columns); column++) begin
      for (int position = 0; position < MacroWidth; position++) begin
        tb_fault_t fault;
        fault.pixel = (column * MacroWidth + position) % int'(Cfg.Pixels);
        fault.column = column;
        fault.first_bit = position;
        fault.second_bit = -1;
        fault.kind = bmb_ref_pkg::ref_flip_kind(Cfg, position);
        plan.push_back(fault);
      end
    end
    for (int half = 0; half < 2; half++)
      for (int first = 0; first < plan.size(); first += int'(Cfg.Pixels)) begin
        chunk.delete();
        for (int index = first; index < plan.size() && index < first + int'(Cfg.Pixels); index++)
          chunk.push_back(plan[index]);
        campaign_frame(chunk, half, EccCorrected, "inject_single");
      end
    campaign_finish("inject_single");
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    $display("FIGURE inject_single %0d flips over %0d columns and %0d positions (%0d used per column): ECC_CORRECTED %0d (expected %0d) ECC_UNCORRECTABLE %0d flagged pixels %0d",
             faults.size(), columns, MacroWidth, used, corrected - corrected_before,
             faults_of_kind(EccCorrected), uncorrectable - uncorrectable_before, sb.flagged_pixels);
    if (corrected - corrected_before != faults_of_kind(EccCorrected))
      fail($sformatf("ECC_CORRECTED rose by %0d for %0d single-bit errors in used positions",
                     corrected - corrected_before, faults_of_kind(EccCorrected)));
    if (uncorrectable != uncorrectable_before || sb.flagged_pixels != 0)
      fail($sformatf("single-bit errors gave %0d uncorrectable events and %0d flagged pixels",
                     uncorrectable - uncorrectable_before, sb.flagged_pixels));
    check_campaign_records(fault_frame(1'b0), fault_frame(1'b1));
  endtask

  // Every pair of used bit positions in every column, one pair per pixel and frame, the coarse
  // and the fine half in turn. A hundred pixels a frame carry a fault (every pixel in the small
  // build) and the rest stay clean.
  task automatic test_inject_double();
    int unsigned per_frame = (Cfg.Pixels < 100) ? Cfg.Pixels : 100;
    int unsigned columns = hist_slices(Cfg);
    int unsigned used = hist_slice_data_bits(Cfg) + hist_slice_check_bits(Cfg);
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    int unsigned frames_used = 0;
    tb_fault_t pairs[$];
    campaign_setup(1'b0);
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    for (int column = 0; column < int'(columns); column++)
      for (int first = 0; first < int'(used); first++)
        for (int second = first + 1; second < int'(used); second++) begin
          tb_fault_t fault;
          fault.column = column;
          fault.first_bit = first;
          fault.second_bit = second;
          fault.kind = EccDouble;
          pairs.push_back(fault);
        end
    pairs.shuffle();
    while (pairs.size() > 0) begin
      tb_fault_t plan[$];
      int unsigned offset = $urandom_range(Cfg.Pixels - 1);
      for (int pixel = 0; pixel < int'(per_frame) && pairs.size() > 0; pixel++) begin
        tb_fault_t fault = pairs.pop_front();
        fault.pixel = int'((offset + pixel) % Cfg.Pixels);
        plan.push_back(fault);
      end
      campaign_frame(plan, int'(frames_used % 2), EccDouble, "inject_double");
      frames_used++;
    end
    campaign_finish("inject_double");
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    $display("FIGURE inject_double %0d double-bit errors (%0d pairs of %0d used bits in %0d columns) in %0d frames: ECC_UNCORRECTABLE %0d ECC_CORRECTED %0d flagged pixels %0d",
             faults.size(), used * (used - 1) / 2, used, columns, frames_used,
             uncorrectable - uncorrectable_before, corrected - corrected_before, sb.flagged_pixels);
    if (uncorrectable - uncorrectable_before != faults.size())
      fail($sformatf("ECC_UNCORRECTABLE rose by %0d for %0d double-bit errors",
                     uncorrectable - uncorrectable_before, faults.size()));
    if (corrected != corrected_before)
      fail($sformatf("double-bit errors gave %0d corrected events", corrected - corrected_before));
    check_campaign_records(fault_frame(1'b0), fault_frame(1'b1));
  endtask

  // A stuck row-address bit behaves as a permanent fault for a few shots of a frame: reads and
  // writes of that macro go to the aliased row. Releasing the stuck bit would leave the rows it
  // hid with old data under a valid code, which no real macro does, so every hidden row is
  // given the contents the design last saw through the alias.
  task automatic stick_window(int bank, int column, int address_bit, bit value,
                              int unsigned frame, int unsigned start, int unsigned stop);
    wait_frame_index(frame, start);
    sb.watch_bank = bank;
    sb.watch_bit = address_bit;
    sb.watch_value = int'(value);
    sb.watch_hits = 0;
    g_hook.stick(bank, column, address_bit, value);
    wait_frame_index(frame, stop);
    @(negedge clk);
    g_hook.release_faults(bank, column);
    sb.watch_bank = -1;
    for (int row = 0; row < MacroDepth; row++) begin
      int alias_row = value ? (row | (1 << address_bit)) : (row & ~(1 << address_bit));
      if (alias_row != row) g_hook.poke(bank, column, row, g_hook.peek(bank, column, alias_row));
    end
  endtask

  // Shots of the address campaign's frames. A frame holds one stuck bit, which is over by shot
  // 25 or 7 shots into the fine phase, so the frames are shorter than the other campaigns'.
  // 40 coarse shots still leave the estimation of each frame time before the next gap.
  localparam int unsigned AddressCoarse = 40;
  localparam int unsigned AddressFine = 12;

  // Each row-address bit of one bank stuck at 0 and at 1, one per frame, the column turning
  // with the bit. The bit is stuck for four coarse shots, in which ambient light writes every
  // group of every pixel in half 0. The half bit stuck at 0 hides half 1 only, so it is stuck
  // for four fine shots instead, where every pixel writes its windows. After a half bit the
  // next window skips a frame: the rows it spoiled in the other half are read only by the next
  // frame's scans, and their errors must not take the log of a window in another column.
  task automatic test_inject_address(int bank);
    int unsigned row_width = row_bits(Cfg);
    int unsigned columns = hist_slices(Cfg);
    bit [31:0] corrected_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable_before;
    bit [31:0] uncorrectable;
    int unsigned windows = 0;
    int unsigned row_bit_seen = 0;
    longint accesses = 0;
    bit skip_frame = 1'b0;
    tb_errlog_t logged[$];
    int logged_frame[$];
    campaign_setup(1'b1, AddressCoarse, AddressFine);
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    for (int address_bit = 0; address_bit < int'(row_width); address_bit++) begin
      for (int value = 0; value < 2; value++) begin
        bit half_bit = (address_bit == int'(row_width) - 1);
        bit fine_window = half_bit && value == 0;
        int unsigned frame = sb.frames.frame + (skip_frame ? 2 : 1);
        int column = (bank + address_bit + value) % int'(columns);
        int unsigned start = fine_window ? AddressCoarse + CampaignGap + 2 : 20;
        bit [31:0] count_before;
        bit [31:0] count_after;
        tb_errlog_t entry;
        if (!skip_frame && sb.frames.running && sb.frames.index + 4 < start) frame = sb.frames.frame;
        skip_frame = half_bit;
        wait_frame_index(frame, start - 2);
        reg_write("ERRLOG_KIND", 0);
        clear_status(EccSources);
        drain_vectors();
        reg_read("ECC_UNCORRECTABLE", count_before);
        stick_window(bank, column, address_bit, 1'(value), frame, start, start + 4);
        accesses += sb.watch_hits;
        wait_frame_index(frame, start + 5);
        reg_read("ECC_UNCORRECTABLE", count_after);
        read_errlog(entry);
        windows++;
        if (sb.watch_hits == 0)
          fail($sformatf("bank %0d row bit %0d stuck at %0d: no event reached a row behind it",
                         bank, address_bit, value));
        if (count_after == count_before)
          fail($sformatf("bank %0d column %0d row bit %0d stuck at %0d: no uncorrectable event after %0d events behind it",
                         bank, column, address_bit, value, sb.watch_hits));
        if (entry.kind != EccAddress || entry.bank != bank || entry.slice != column ||
            entry.half != ((entry.row >> (row_width - 1)) & 1) ||
            entry.pixel != ((entry.row >> (row_width - pixel_idx_bits(Cfg) - 1)) & (Cfg.Pixels - 1)) ||
            !bmb_ref_pkg::ref_syndrome_fits(Cfg, EccAddress, 0, entry.syndrome))
          fail($sformatf("bank %0d column %0d row bit %0d stuck at %0d: error log %s", bank, column,
                         address_bit, value, errlog_text(entry)));
        if (((entry.row >> address_bit) & 1) != value) row_bit_seen++;
        expect_one_vector(RefSrcEccUncorrectable, $sformatf("row bit %0d stuck at %0d on bank %0d",
                                                         address_bit, value, bank));
        logged.push_back(entry);
        // Half 1 read in a coarse window is the previous frame's fine half, which its scan
        // hands to the estimation of that frame
        logged_frame.push_back((entry.half == 1 && !fine_window) ? int'(frame) - 1 : int'(frame));
      end
    end
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    // The logged pixel's record of that frame says ECC
    foreach (logged[index]) begin
      int key = logged_frame[index] * PixelsMax + logged[index].pixel;
      if (logged[index].kind == EccNone) continue;
      if (!sb.ring_store.exists(key) || sb.ring_store[key].body.status.cause != CauseEcc ||
          sb.ring_store[key].body.ret != '0)
        fail($sformatf("frame %0d: logged address error %s, the pixel's record is not cause ECC",
                       logged_frame[index], errlog_text(logged[index])));
    end
    $display("FIGURE inject_address bank %0d: %0d stuck row bits (%0d row bits, both values), %0d events behind them, ECC_UNCORRECTABLE %0d, ECC_CORRECTED %0d, flagged pixels %0d, logged row behind the stuck bit %0d of %0d",
             bank, windows, row_width, accesses, uncorrectable - uncorrectable_before,
             corrected - corrected_before, sb.flagged_pixels, row_bit_seen, windows);
    if (windows != 2 * row_width) fail($sformatf("%0d stuck bits placed", windows));
    if (corrected != corrected_before)
      fail($sformatf("stuck address bits gave %0d corrected events", corrected - corrected_before));
  endtask

  // A double-bit error placed a few pixels ahead of the scan while the peak search reads half
  // 0 in the gap, in three frames
  task automatic test_ecc_mid_search();
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    int targets[$];
    int target_frames[$];
    campaign_setup(1'b0);
    reg_read("ECC_CORRECTED", corrected_before);
    reg_read("ECC_UNCORRECTABLE", uncorrectable_before);
    for (int round = 0; round < 3; round++) begin
      int unsigned frame = sb.frames.frame + 1;
      int scan_at;
      int pixel;
      int best = 0;
      tb_fault_t fault;
      tb_errlog_t entry;
      wait_frame_index(frame, CampaignCoarse - 2);
      reg_write("ERRLOG_KIND", 0);
      clear_status(EccSources);
      drain_vectors();
      // Early, middle and late in the search
      wait_frame_index(frame, CampaignCoarse);
      while (int'(sb.scan_next_pixel[0]) < int'(Cfg.Pixels) * (10 + round * 40) / 128) @(negedge clk);
      scan_at = int'(sb.scan_next_pixel[0]);
      pixel = scan_at + 3;
      // The word with the most counts, so the search would see a peak there
      for (int word = 0; word < int'(words_per_pixel(Cfg)); word++)
        if (sb.word_hits[0][pixel][word] > sb.word_hits[0][pixel][best]) best = word;
      fault.half = 0;
      fault.pixel = pixel;
      fault.word = best;
      fault.column = round % int'(hist_slices(Cfg));
      fault.first_bit = 2 + round;
      fault.second_bit = 17 + round;
      fault.kind = EccDouble;
      fault.frame = int'(frame);
      place_fault(fault);
      faults.push_back(fault);
      $display("double-bit error in pixel %0d word %0d (%0d counts) with the scan at pixel %0d, frame %0d cycle %0d",
               pixel, best, sb.word_hits[0][pixel][best], scan_at, frame, cycle);
      wait_frame_index(frame, CampaignCoarse + CampaignGap + 1);
      if (!(sb.scan_done_cycle[0][pixel] > fault.cycle))
        fail($sformatf("pixel %0d was not scanned after its fault", pixel));
      if (!sb.ctx_store.exists(frame * PixelsMax + pixel))
        fail($sformatf("no context of pixel %0d in frame %0d", pixel, frame));
      else if (sb.ctx_store[frame * PixelsMax + pixel].cause != CauseEcc ||
               sb.ctx_store[frame * PixelsMax + pixel].win_valid != 0)
        fail($sformatf("pixel %0d frame %0d: context cause %0d windows %b after a double-bit error",
                       pixel, frame, sb.ctx_store[frame * PixelsMax + pixel].cause,
                       sb.ctx_store[frame * PixelsMax + pixel].win_valid));
      read_errlog(entry);
      if (entry.kind != EccDouble || entry.bank != fault.bank || entry.row != fault.row ||
          entry.slice != fault.column || entry.half != 0 || entry.pixel != pixel ||
          entry.frame != int'(frame) ||
          !bmb_ref_pkg::ref_syndrome_fits(Cfg, EccDouble, fault.first_bit, entry.syndrome))
        fail($sformatf("error log %s, expected kind 2 bank %0d row %0d slice %0d half 0 pixel %0d frame %0d",
                       errlog_text(entry), fault.bank, fault.row, fault.column, pixel, frame));
      expect_one_vector(RefSrcEccUncorrectable, "double-bit error in the search");
      targets.push_back(pixel);
      target_frames.push_back(int'(frame));
    end
    campaign_finish("ecc_mid_search");
    reg_read("ECC_CORRECTED", corrected);
    reg_read("ECC_UNCORRECTABLE", uncorrectable);
    $display("FIGURE ecc_mid_search ECC_UNCORRECTABLE %0d ECC_CORRECTED %0d flagged pixels %0d",
             uncorrectable - uncorrectable_before, corrected - corrected_before, sb.flagged_pixels);
    if (uncorrectable - uncorrectable_before != 3 || corrected != corrected_before)
      fail("ECC counters after three double-bit errors");
    check_campaign_records(fault_frame(1'b0), fault_frame(1'b1));
  endtask

  // Ring errors: SLVERR, DECERR and a response that does not come within WATCHDOG cycles. The
  // ring halts at the burst, drops every record until the host re-arms it, and the block
  // keeps running.
  localparam int unsigned RingWatchdog = 3000;

  task automatic check_ring_halt(bit [1:0] cause, string what);
    bit [31:0] data;
    reg_read("STATUS", data);
    if (!data[4]) fail($sformatf("%s: STATUS 0x%08h, RING_HALTED expected", what, data));
    reg_read("RING_ERR_ADDR", data);
    if (data != axi.halt_addr)
      fail($sformatf("%s: RING_ERR_ADDR 0x%08h, the burst was at 0x%08h", what, data, axi.halt_addr));
    reg_read("RING_ERR_CAUSE", data);
    if (data != 32'(cause)) fail($sformatf("%s: RING_ERR_CAUSE %0d, expected %0d", what, data, cause));
    reg_read("RING_WPTR", data);
    if (data != axi.wptr_records)
      fail($sformatf("%s: RING_WPTR %0d, %0d records had OKAY before the halt", what, data,
                     axi.wptr_records));
    expect_one_vector(RefSrcRingError, what);
  endtask

  // Drops while halted: a whole frame's records between two gap starts
  task automatic check_halted_frame(string what);
    bit [31:0] full_before;
    bit [31:0] full_after;
    longint produced_before;
    bit [31:0] status;
    int unsigned frame = sb.frames.frame + 1;
    wait_frame_index(frame, CampaignCoarse + 1);
    reg_read("RING_DROP_FULL", full_before);
    produced_before = sb.res_count;
    wait_frame_index(frame + 1, CampaignCoarse + 1);
    reg_read("RING_DROP_FULL", full_after);
    reg_read("STATUS", status);
    $display("FIGURE ring_errors %s: %0d records produced and %0d dropped while halted", what,
             sb.res_count - produced_before, full_after - full_before);
    if (longint'(full_after - full_before) != sb.res_count - produced_before ||
        sb.res_count == produced_before)
      fail($sformatf("%s: %0d records produced while halted, RING_DROP_FULL rose by %0d", what,
                     sb.res_count - produced_before, full_after - full_before));
    if (!status[4]) fail($sformatf("%s: ring no longer halted before the re-arm", what));
  endtask

  task automatic rearm_ring(string what);
    bit [31:0] data;
    reg_write("RING_CTRL", 0);
    reg_write("RING_CTRL", RingCtrlEnable);
    reg_read("RING_ERR_CAUSE", data);
    if (data != 0) fail($sformatf("%s: RING_ERR_CAUSE %0d after the re-arm", what, data));
    reg_read("RING_ERR_ADDR", data);
    if (data != 0) fail($sformatf("%s: RING_ERR_ADDR 0x%08h after the re-arm", what, data));
    reg_read("STATUS", data);
    if (data[4]) fail($sformatf("%s: STATUS 0x%08h, ring still halted after the re-arm", what, data));
  endtask

  // Records of the frame after the re-arm reach the ring
  task automatic check_records_after(int unsigned frame, string what);
    int found = 0;
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++)
      if (sb.ring_store.exists(frame * PixelsMax + pixel)) found++;
    $display("FIGURE ring_errors %s: frame %0d after the re-arm has %0d of %0d records in the ring",
             what, frame, found, Cfg.Pixels);
    if (found != Cfg.Pixels)
      fail($sformatf("%s: frame %0d has %0d records in the ring after the re-arm", what, frame, found));
  endtask

  task automatic ring_error_case(bit [1:0] resp, string what);
    int unsigned frame;
    int unsigned tries = 0;
    clear_status(32'hFFFF);
    drain_vectors();
    wait_frame_index(sb.frames.frame + 1, CampaignCoarse + 1);
    axi.error_resp = resp;
    axi.error_next = 1'b1;
    while (!axi.halted && tries++ < 4000) cycles(64);
    cycles(64);
    $display("%s on the burst at 0x%08h at cycle %0d", what, axi.halt_addr, cycle);
    check_ring_halt((resp == 2'b10) ? 2'd2 : 2'd3, what);
    check_halted_frame(what);
    rearm_ring(what);
    frame = sb.frames.frame;
    run_frames(2);
    check_records_after(frame, what);
  endtask

  // The response timeout runs from the burst's last W beat. AW is always ready here, so every
  // burst the writer has offered is accepted and the model knows which ones it forgets.
  task automatic ring_timeout_case();
    bit [31:0] status;
    longint unsigned halt_seen = 0;
    int unsigned frame;
    int unsigned aw_ready_pct = axi.aw_ready_pct;
    clear_status(32'hFFFF);
    drain_vectors();
    wait_frame_index(sb.frames.frame + 1, CampaignCoarse + 1);
    axi.aw_ready_pct = 100;
    axi.withhold_next = 1'b1;
    while (!axi.withheld_pending) cycles(16);
    for (int tries = 0; tries < 2000 && halt_seen == 0; tries++) begin
      cycles(8);
      reg_read("STATUS", status);
      if (status[4]) halt_seen = apb.last_setup_cycle;
    end
    $display("FIGURE ring_errors timeout: AW at cycle %0d, last W at %0d, halt seen by a read set up at %0d (WATCHDOG %0d)",
             axi.withheld_aw_cycle, axi.withheld_last_cycle, halt_seen, RingWatchdog);
    if (halt_seen == 0) begin
      // Without the halt the rest of the case has nothing to judge
      fail("response timeout: the ring never halted");
      axi.withhold_release = 1'b1;
      while (axi.withheld_pending) cycles(16);
      axi.withhold_release = 1'b0;
      axi.aw_ready_pct = aw_ready_pct;
      return;
    end
    // Halted from the last W beat + WATCHDOG + 1; the read may see it a few polls later
    if (halt_seen < axi.withheld_last_cycle + RingWatchdog)
      fail($sformatf("response timeout: halted %0d cycles after the last W beat, WATCHDOG is %0d",
                     halt_seen - axi.withheld_last_cycle, RingWatchdog));
    else if (halt_seen > axi.withheld_last_cycle + RingWatchdog + 48)
      fail($sformatf("response timeout: halt seen %0d cycles after the last W beat, WATCHDOG is %0d",
                     halt_seen - axi.withheld_last_cycle, RingWatchdog));
    axi.timed_out(axi.withheld_addr);
    check_ring_halt(2'd1, "response timeout");
    check_halted_frame("response timeout");

    // The re-arm waits for the withheld response, which then counts nowhere
    rearm_ring("response timeout");
    axi.withhold_release = 1'b1;
    while (axi.withheld_pending) cycles(16);
    axi.withhold_release = 1'b0;
    axi.aw_ready_pct = aw_ready_pct;
    $display("withheld response released at cycle %0d", cycle);
    frame = sb.frames.frame;
    run_frames(2);
    check_records_after(frame, "response timeout");
  endtask

  task automatic test_ring_errors();
    sb.expect_no_cause = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(CampaignCoarse, CampaignGap, CampaignFine);
    reg_write("WATCHDOG", RingWatchdog);
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcRingError);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    ring_error_case(2'b10, "SLVERR");
    ring_error_case(2'b11, "DECERR");
    ring_timeout_case();
    stop_frames();
    drain_block();
    // Records are dropped on purpose here, so the ring holds fewer than every frame's; the
    // drop counters account for the rest in final_checks
    final_checks(1'b1);
    $display("FIGURE ring_errors error responses %0d records in the ring %0d of a previous ring %0d of timed-out bursts %0d",
             axi.error_responses, sb.ring_records, sb.old_ring_records, axi.expired_records);
  endtask

  // Engine watchdogs below the estimator's computing time per pixel with a target. The AI
  // side answers fast enough for the ring watchdog, which shares the register.
  localparam int unsigned EngineWatchdog = 200;
  localparam int unsigned SearchWatchdog = 12;

  task automatic test_watchdogs();
    bit [31:0] expiries;
    bit [31:0] events;
    int unsigned counts[16];
    int unsigned small_from;
    int unsigned small_to;
    int unsigned exact_from;
    longint causes[8];
    longint search_before;
    longint search_given_up;
    reset_block();
    wait_cleared();
    setup_block(CampaignCoarse, CampaignGap, CampaignFine);
    axi.aw_ready_pct = 100;
    axi.w_ready_pct = 100;
    axi.b_delay_max = 8;
    reg_write("EVENT_ENABLE", 32'h1 << RefSrcWatchdog);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    // The watchdog is small from the gap of frame small_from to the start of frame
    // exact_from, whose own search and every later estimation run without it
    small_from = sb.frames.frame;
    wait_frame_index(small_from, CampaignCoarse + 2);
    clear_status(32'hFFFF);
    pop_vectors(counts);
    reg_write("WATCHDOG", EngineWatchdog);
    run_frames(2);
    // A gap shorter than the search's finishing steps between two pixels, so the search gives
    // pixels up too. Responses come within ten cycles of the last W beat, inside it.
    wait_frame_index(sb.frames.frame, CampaignCoarse - 1);
    search_before = sb.watchdog_ctx;
    reg_write("WATCHDOG", SearchWatchdog);
    wait_frame_index(sb.frames.frame, CampaignCoarse + CampaignGap + 1);
    reg_write("WATCHDOG", EngineWatchdog);
    search_given_up = sb.watchdog_ctx - search_before;
    run_frames(1);
    reg_write("WATCHDOG", 0);
    exact_from = sb.frames.frame;
    small_to = exact_from - 1;
    if (sb.frames.index >= CampaignCoarse) fail("WATCHDOG 0 written after the gap start");
    reg_read("EVENT_STATUS", events);
    pop_vectors(counts);
    run_frames(2);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();
    reg_read("WATCHDOGS", expiries);
    foreach (causes[cause]) causes[cause] = 0;
    for (int frame = int'(small_from); frame <= int'(small_to); frame++)
      if (sb.cause_records.exists(frame))
        for (int cause = 0; cause < 8; cause++) causes[cause] += sb.cause_records[frame][cause];
    $display("FIGURE watchdogs longest time from a pixel's last scan word to its context %0d, to its record %0d cycles",
             sb.peak_gap_max, sb.fine_gap_max);
    $display("FIGURE watchdogs %0d cycles, frames %0d to %0d: records cause 0 %0d cause 4 %0d others %0d; WATCHDOGS %0d; search contexts given up %0d, estimator records given up %0d",
             EngineWatchdog, small_from, small_to, causes[0], causes[4],
             causes[1] + causes[2] + causes[3] + causes[5] + causes[6] + causes[7], expiries,
             sb.watchdog_ctx, sb.fine_watchdogs);
    if (causes[1] + causes[2] + causes[3] + causes[5] + causes[6] + causes[7] != 0)
      fail("records other than cause 0 and 4 with the small watchdog");
    $display("FIGURE watchdogs %0d cycles through one peak search: %0d contexts given up",
             SearchWatchdog, search_given_up);
    if (causes[4] == 0) fail("no watchdog expired with WATCHDOG below the estimator's time per pixel");
    if (search_given_up == 0)
      fail($sformatf("no context given up with WATCHDOG %0d through a peak search", SearchWatchdog));
    // Every expiry counts, also one that an engine ignores or merges with a pixel it has
    // already given up (Frame sequencer, Watchdogs), so the count is a lower bound
    if (longint'(expiries) < sb.watchdog_ctx + sb.fine_watchdogs)
      fail($sformatf("WATCHDOGS %0d, the ctx and res channels show %0d pixels given up", expiries,
                     sb.watchdog_ctx + sb.fine_watchdogs));
    if (!events[RefSrcWatchdog] || counts[RefSrcWatchdog] != 1)
      fail($sformatf("EVENT_STATUS 0x%04h and %0d WATCHDOG vectors", events[15:0], counts[RefSrcWatchdog]));
    // With the watchdog off every record is exact again
    for (int frame = int'(exact_from); frame < int'(sb.frames.frame); frame++)
      if (!sb.cause_records.exists(frame) || sb.cause_records[frame][0] != Cfg.Pixels)
        fail($sformatf("frame %0d with WATCHDOG 0 has %0d records with cause 0", frame,
                       sb.cause_records.exists(frame) ? sb.cause_records[frame][0] : 0));
  endtask

  // The one-bank stream through a whole coarse phase while the previous frame is estimated
  task automatic test_single_bank();
    int unsigned first_marker;
    int unsigned length = CampaignCoarse + CampaignGap + CampaignFine;
    int unsigned conflict_frame;
    bit [31:0] misses;
    bit [31:0] irq_status;
    longint dropped;
    sb.allow_drops = 1'b1;
    reset_block();
    wait_cleared();
    setup_block(CampaignCoarse, CampaignGap, CampaignFine);
    scene_targets(1.0, 0.6);
    spad.build_conflict_list();
    first_marker = markers.sent + 1;
    // Frame 2 gets the stream in its coarse phase, while frame 1 is estimated
    plan_stream(first_marker + 2 * length, StreamBankConflict, 1);
    plan_stream(first_marker + 2 * length + CampaignCoarse, StreamPhysics, 1);
    conflict_frame = 2;
    start_frames();
    run_frames(4);
    stop_frames();
    drain_block();
    final_checks(1'b0);
    check_pixel_totals();
    check_record_count();
    reg_read("DEADLINE_MISSES", misses);
    dropped = sb.coarse_drops.exists(conflict_frame) ? sb.coarse_drops[conflict_frame] : 0;
    $display("FIGURE single_bank coarse events %0d dropped %0d (all counted), records of frame %0d with cause deadline %0d, DEADLINE_MISSES %0d",
             sb.coarse_accepted.exists(conflict_frame) ? sb.coarse_accepted[conflict_frame] : 0,
             dropped, conflict_frame - 1,
             sb.deadline_records.exists(conflict_frame - 1) ? sb.deadline_records[conflict_frame - 1] : 0,
             misses);
    if (dropped == 0) fail("the one-bank stream lost nothing, so the case is not reached");
    if (sb.deadline_records.size() != 0 || misses != 0)
      fail($sformatf("deadline records in %0d frames, DEADLINE_MISSES %0d", sb.deadline_records.size(),
                     misses));
    if (!sb.cause_records.exists(conflict_frame - 1) ||
        sb.cause_records[conflict_frame - 1][0] != Cfg.Pixels)
      fail($sformatf("frame %0d estimated under the one-bank stream lacks exact records",
                     conflict_frame - 1));

    // Nothing clears EVENT_STATUS after the reset, so each of the 16 sources queues at most one
    // vector and the queue cannot overflow before the LANE_DROP vector. LOST confirms it.
    expect_one_vector(RefSrcLaneDrop, "events dropped at full lane queues");
    reg_read("IRQ_STATUS", irq_status);
    if (irq_status[8])
      fail($sformatf("IRQ_STATUS 0x%08h, LOST set with at most one vector per source", irq_status));
  endtask

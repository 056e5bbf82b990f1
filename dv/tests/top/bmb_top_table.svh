// Last-good table, wrap sweep, record age and self-test

  localparam bit [ApbAddrBits-1:0] AddrTimestamp = 16'h02C;
  localparam bit [ApbAddrBits-1:0] AddrRingDropAge = 16'h0A4;
  localparam bit [ApbAddrBits-1:0] AddrTableUpdates = 16'h140;
  localparam bit [ApbAddrBits-1:0] AddrTableCorrected = 16'h144;
  localparam bit [ApbAddrBits-1:0] AddrTableUncorrectable = 16'h148;
  localparam bit [ApbAddrBits-1:0] AddrSweeps = 16'h14C;
  localparam bit [ApbAddrBits-1:0] AddrSweepMarked = 16'h150;
  localparam bit [ApbAddrBits-1:0] AddrErrlogKind = 16'h180;
  localparam bit [ApbAddrBits-1:0] AddrSelftestCtrl = 16'h200;
  localparam bit [ApbAddrBits-1:0] AddrSelftestStatus = 16'h204;
  localparam bit [ApbAddrBits-1:0] AddrLg = 16'h2000;
  localparam bit [ApbAddrBits-1:0] AddrMaxAge = 16'h2800;
  localparam int unsigned LgWaitMax = 300;
  localparam bit [31:0] SelftestDone = 32'h2;
  localparam bit [31:0] SelftestPassAll = 32'h3F00;
  localparam bit [31:0] StatusSelftestBusy = 32'h20;

  int unsigned lg_wait_worst;
  longint lg_word0_reads;
  // Words 1 to 3 take no wait state by the Interface specification, but a few cycles by the
  // Registers document; only the snapshot test holds the block to the former
  longint lg_later_waited;
  int unsigned lg_later_wait_worst;

  task automatic table_env();
    env_table = new(Cfg);
    env_age = new(Cfg, env_table);
  endtask

  function automatic bit [ApbAddrBits-1:0] lg_addr(int pixel, int word);
    return AddrLg + ApbAddrBits'(16 * pixel + 4 * word);
  endfunction

  // One word of LG[pixel], judged by the table model; word 0 may wait, the others may not
  task automatic lg_read(int pixel, int word, output bit [31:0] value);
    bit slverr;
    longint setup;
    longint done;
    int unsigned waits;
    apb.timeout_cycles = LgWaitMax + 16;
    apb.transfer(1'b0, lg_addr(pixel, word), 32'h0, 4'h0, value, slverr);
    apb.timeout_cycles = 64;
    setup = longint'(apb.last_setup_cycle);
    done = longint'(cycle);
    waits = int'(done - setup - 1);
    if (slverr) fail($sformatf("PSLVERR on a read of LG[%0d] word %0d", pixel, word));
    if (word == 0) begin
      lg_word0_reads++;
      if (waits > lg_wait_worst) lg_wait_worst = waits;
      if (waits > LgWaitMax)
        fail($sformatf("LG[%0d] word 0 held PREADY low for %0d cycles", pixel, waits));
    end else if (waits != 0) begin
      lg_later_waited++;
      if (waits > lg_later_wait_worst) lg_later_wait_worst = waits;
    end
    void'(env_table.read_word(pixel, word, value, setup, done));
  endtask

  task automatic lg_read_entry(int pixel, output tb_lg_words_t words);
    for (int word = 0; word < 4; word++) lg_read(pixel, word, words[word]);
  endtask

  task automatic lg_read_all();
    tb_lg_words_t words;
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) lg_read_entry(pixel, words);
  endtask

  task automatic table_counter(bit [ApbAddrBits-1:0] addr, output bit [31:0] value);
    apb.rd(addr, value);
  endtask

  task automatic max_age_write(int pixel, int unsigned ticks);
    apb.wr(AddrMaxAge + ApbAddrBits'(4 * pixel), ticks);
    env_table.max_age[pixel] = ticks;
  endtask

  // One frame and its tail fill every entry, then the model knows all updates are done
  task automatic fill_table(int unsigned coarse_shots, int unsigned gap_shots,
                            int unsigned fine_shots);
    setup_block(coarse_shots, gap_shots, fine_shots);
    scene_targets(1.0, 0.6);
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
  endtask

  // A reset whose release is followed by a read with its setup phase in the first cycle
  task automatic read_after_reset(bit [ApbAddrBits-1:0] addr, output bit [31:0] value,
                                  output longint setup);
    bit slverr;
    longint unsigned release_edge;
    @(negedge clk);
    tb_if.rst_n = 1'b0;
    repeat (4) @(negedge clk);
    sb.reset_state();
    sb.clear_totals();
    shadow_reset();
    tb_if.rst_n = 1'b1;
    release_edge = cycle;
    sync_before(release_edge + 3);
    apb.transfer(1'b0, addr, 32'h0, 4'h0, value, slverr, 1'b1);
    setup = longint'(apb.last_setup_cycle);
    if (setup != longint'(release_edge + 3))
      fail($sformatf("read of 0x%04h set up at edge %0d, first cycle after reset is %0d", addr,
                     setup, release_edge + 3));
    if (slverr) fail($sformatf("PSLVERR on a read of 0x%04h in the first cycle after reset", addr));
  endtask

  // The table's macros, in column order
  task automatic table_macros(output string macros[$]);
    macros.delete();
    foreach (bmb_tb_ram_pkg::paths[index]) begin
      string path = bmb_tb_ram_pkg::paths[index];
      for (int at = 0; at + 8 <= path.len(); at++) begin
        if (path.substr(at, at + 7) == "u_result") begin
          macros.push_back(path);
          break;
        end
      end
    end
    macros.sort();
  endtask

  task automatic ram_flip(string macro, int row, int bit_index);
    logic [63:0] word;
    bmb_tb_ram_pkg::access(macro, bmb_tb_ram_pkg::RamFlip, row, bit_index, '0, word);
  endtask

  task automatic ram_peek(string macro, int row, output logic [63:0] word);
    bmb_tb_ram_pkg::access(macro, bmb_tb_ram_pkg::RamPeek, row, 0, '0, word);
  endtask

  task automatic ram_poke(string macro, int row, logic [63:0] value);
    logic [63:0] word;
    bmb_tb_ram_pkg::access(macro, bmb_tb_ram_pkg::RamPoke, row, 0, value, word);
  endtask

  task automatic ram_stick(string macro, int bit_index, bit value);
    logic [63:0] word;
    bmb_tb_ram_pkg::access(macro, bmb_tb_ram_pkg::RamStick, 0, bit_index, 64'(value), word);
  endtask

  task automatic ram_release(string macro);
    logic [63:0] word;
    bmb_tb_ram_pkg::access(macro, bmb_tb_ram_pkg::RamRelease, 0, 0, '0, word);
  endtask

  // A read of the entry after a fault: exact record, CORRUPT, or worst of all a wrong record
  // that reads as good (counted apart from the model's own verdict)
  longint wrong_good;

  task automatic fault_read(int pixel, bit expect_corrupt, output bit [31:0] word0);
    tb_lg_words_t words;
    tb_lg_words_t exact;
    if (env_table.versions[pixel].size() == 0) begin
      fail($sformatf("pixel %0d has no good record in the table to put a fault into", pixel));
      word0 = '0;
      return;
    end
    env_table.set_corrupt(pixel, expect_corrupt, longint'(cycle));
    lg_read_entry(pixel, words);
    word0 = words[0];
    exact = tb_lg_words(env_table.versions[pixel][$].record);
    if (!words[0][31] && words != exact) wrong_good++;
    env_table.set_corrupt(pixel, 1'b0, longint'(cycle));
  endtask

  task automatic test_table_inject();
    localparam int StoredBits = 48;
    string macros[$];
    int unsigned single_pixels[4] = '{0, 5, 77, 127};
    int unsigned pair_pixel = 42;
    longint singles = 0;
    longint single_exact = 0;
    longint pairs = 0;
    longint pairs_corrupt = 0;
    longint stuck_reads = 0;
    longint stuck_corrupt = 0;
    longint expect_corrected = 0;
    longint expect_uncorrectable = 0;
    bit [31:0] corrected_before;
    bit [31:0] uncorrectable_before;
    bit [31:0] corrected_after;
    bit [31:0] uncorrectable_after;
    bit [31:0] events;
    table_env();
    reset_block();
    wait_cleared();
    fill_table(64, 16, 24);
    table_macros(macros);
    $display("FIGURE table_inject macro columns %0d", macros.size());
    foreach (macros[index]) $display("table macro column %0d: %s", index, macros[index]);
    if (macros.size() != 3) begin
      fail($sformatf("%0d fakeram7_128x64 models under u_result, the table has three columns",
                     macros.size()));
      final_checks(1'b1);
      table_finish();
      return;
    end
    lg_read_all();
    table_counter(AddrTableCorrected, corrected_before);
    table_counter(AddrTableUncorrectable, uncorrectable_before);

    // Every bit of a stored word alone. Bits 47:0 hold the slice and its check bits and a
    // flip is corrected, bits 63:48 are unused and a flip is never seen.
    foreach (macros[column]) begin
      foreach (single_pixels[index]) begin
        int pixel = single_pixels[index];
        for (int bit_index = 0; bit_index < 64; bit_index++) begin
          logic [63:0] saved;
          bit [31:0] word0;
          bit [31:0] corrected_then;
          bit [31:0] corrected_now;
          bit stored = bit_index < StoredBits;
          table_counter(AddrTableCorrected, corrected_then);
          ram_peek(macros[column], pixel, saved);
          ram_flip(macros[column], pixel, bit_index);
          fault_read(pixel, 1'b0, word0);
          ram_poke(macros[column], pixel, saved);
          table_counter(AddrTableCorrected, corrected_now);
          singles++;
          if (!word0[31]) single_exact++;
          if (corrected_now - corrected_then != 32'(stored))
            fail($sformatf("column %0d bit %0d of pixel %0d: TABLE_CORRECTED moved by %0d, expected %0d",
                           column, bit_index, pixel, corrected_now - corrected_then, stored));
          if (stored) expect_corrected++;
        end
      end
    end
    $display("FIGURE table_inject single-bit faults %0d read exact %0d (stored bits per column %0d of 64)",
             singles, single_exact, StoredBits);

    // Every pair of bits within one macro word
    foreach (macros[column]) begin
      for (int first = 0; first < 64; first++) begin
        for (int second = first + 1; second < 64; second++) begin
          logic [63:0] saved;
          bit [31:0] word0;
          int stored = int'(first < StoredBits) + int'(second < StoredBits);
          ram_peek(macros[column], pair_pixel, saved);
          ram_flip(macros[column], pair_pixel, first);
          ram_flip(macros[column], pair_pixel, second);
          fault_read(pair_pixel, stored == 2, word0);
          ram_poke(macros[column], pair_pixel, saved);
          pairs++;
          if (word0 == TbLgCorrupt) pairs_corrupt++;
          if (stored == 2) expect_uncorrectable++;
          if (stored == 1) expect_corrected++;
        end
      end
    end
    $display("FIGURE table_inject double-bit faults %0d read CORRUPT %0d", pairs, pairs_corrupt);

    // Each row address bit stuck at 0 and at 1, one macro column at a time
    foreach (macros[column]) begin
      for (int address_bit = 0; address_bit < 7; address_bit++) begin
        for (int value = 0; value < 2; value++) begin
          ram_stick(macros[column], address_bit, value[0]);
          for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
            bit [31:0] word0;
            bit moved = ((pixel >> address_bit) & 1) != value;
            fault_read(pixel, moved, word0);
            stuck_reads++;
            if (word0 == TbLgCorrupt) stuck_corrupt++;
            if (moved) expect_uncorrectable++;
          end
          ram_release(macros[column]);
        end
      end
    end
    $display("FIGURE table_inject stuck address bits %0d reads %0d read CORRUPT %0d",
             macros.size() * 14, stuck_reads, stuck_corrupt);

    table_counter(AddrTableCorrected, corrected_after);
    table_counter(AddrTableUncorrectable, uncorrectable_after);
    reg_read("EVENT_STATUS", events);
    $display("FIGURE table_inject TABLE_CORRECTED %0d (expected %0d) TABLE_UNCORRECTABLE %0d (expected %0d) wrong records read as good %0d",
             corrected_after - corrected_before, expect_corrected,
             uncorrectable_after - uncorrectable_before, expect_uncorrectable, wrong_good);
    if (corrected_after - corrected_before != expect_corrected)
      fail("TABLE_CORRECTED does not count every corrected read");
    if (uncorrectable_after - uncorrectable_before != expect_uncorrectable)
      fail("TABLE_UNCORRECTABLE does not count every uncorrectable read");
    if (!events[RefSrcTableError] || !events[RefSrcEccCorrected])
      fail($sformatf("EVENT_STATUS 0x%04h lacks TABLE_ERROR or ECC_CORRECTED", events[15:0]));
    if (wrong_good != 0) fail($sformatf("%0d wrong records read as good", wrong_good));
    lg_read_all();
    final_checks(1'b1);
    check_record_count();
    table_finish();
  endtask

  // Reads LG[pixel] word 0 to 3; returns word 0
  task automatic lg_probe(int pixel, output bit [31:0] word0);
    tb_lg_words_t words;
    lg_read_entry(pixel, words);
    word0 = words[0];
  endtask

  // Two entries through many sweeps: one never refreshed, one refreshed every frame
  task automatic test_sweep_stale();
    localparam int unsigned Frozen = 37;
    localparam int unsigned Fresh = 0;
    localparam int unsigned Other = 64;
    int unsigned selftests = 0;
    int unsigned sweep_reads = 0;
    int unsigned sweeps_start;
    int unsigned frozen_reads = 0;
    int unsigned frozen_stale = 0;
    int unsigned fresh_reads = 0;
    int unsigned fresh_stale = 0;
    bit frozen_marked = 1'b0;
    bit fresh_refreshed = 1'b0;
    int unsigned fresh_versions;
    int unsigned frozen_versions;
    string macros[$];
    bit [31:0] word0;
    bit [31:0] sweeps;
    bit [31:0] marked;
    table_env();
    reset_block();
    wait_cleared();
    fill_table(64, 16, 24);
    table_macros(macros);
    if (macros.size() < 2) fail("the table's macros are not reachable, so the stored bits cannot be flipped");
    lg_read_all();

    // Shortest prescaler with the block idle: every entry ages out and the sweep marks it.
    // One stored bit of the frozen entry is flipped before the first sweep, two more once it
    // is marked, and neither may bring its data back.
    reg_write("TS_PRESCALE", 0);
    sweeps_start = env_table.ts.sweep_cycle.size();
    if (macros.size() > 0) ram_flip(macros[0], Frozen, 3);
    while (env_table.ts.sweep_cycle.size() < sweeps_start + 5 ||
           env_table.ts.ticks % TbSweepTicks < 2000) begin
      longint to_sweep = TbSweepTicks - env_table.ts.ticks % TbSweepTicks;
      // Every other sweep meets a word-0 read set up within a few cycles of its pulse
      if (to_sweep < 1600 && to_sweep > 8 && (env_table.ts.ticks / TbSweepTicks) % 2 == 0) begin
        cycles(int'(to_sweep) - 5 + $urandom_range(4));
        sweep_reads++;
      end else begin
        cycles(300 + $urandom_range(1200));
      end
      lg_probe(Frozen, word0);
      frozen_reads++;
      if (word0 == TbLgStale) begin
        frozen_stale++;
        frozen_marked = 1'b1;
      end else if (frozen_marked) begin
        fail($sformatf("LG[%0d] reads %s after it read STALE", Frozen, tb_lg_word_name(word0)));
      end
      if (env_table.ts.sweep_cycle.size() == sweeps_start + 2 && macros.size() > 1 &&
          frozen_marked && !env_table.corrupt[Frozen]) begin
        ram_flip(macros[1], Frozen, 10);
        ram_flip(macros[1], Frozen, 20);
        env_table.set_corrupt(Frozen, 1'b1, longint'(cycle));
      end
      lg_probe(Other, word0);
      // The self-test writes entries 0 and 1, which competes with the sweep for the port
      if (frozen_reads % 5 == 0) begin
        bit [31:0] status;
        bit slverr;
        apb.rd(AddrSelftestStatus, status);
        if (!status[0]) begin
          apb.write(AddrSelftestCtrl, 32'h1, slverr);
          if (slverr) fail("SELFTEST_CTRL.GO refused while idle and disabled");
          else selftests++;
          env_table.selftest_started(longint'(cycle));
        end
      end
    end
    selftest_wait();
    $display("FIGURE sweep_stale prescaler 0: %0d sweeps, ticks %0d, frozen entry read %0d times, STALE %0d, reads at a sweep %0d, self-tests run %0d, worst word-0 wait %0d cycles",
             env_table.ts.sweep_cycle.size() - sweeps_start, env_table.ts.ticks, frozen_reads,
             frozen_stale, sweep_reads, selftests, lg_wait_worst);
    if (!frozen_marked) fail($sformatf("LG[%0d] never read STALE through five sweeps", Frozen));

    // Frames with the table updated every frame at a prescaler of 15 (a sweep every 524,288
    // cycles): the frozen entry gets records with cause ECC, the fresh one good records
    reg_write("TS_PRESCALE", 15);
    sweeps_start = env_table.ts.sweep_cycle.size();
    fresh_versions = env_table.versions[Fresh].size();
    frozen_versions = env_table.versions[Frozen].size();
    start_frames();
    fork
      begin
        while (drive_markers) begin
          int unsigned frame;
          while (sb.frames.phase != PhaseGap) cycles(16);
          frame = sb.frames.frame;
          flip_word_bits(0, Frozen, 5, 0, 2);
          while (sb.frames.phase == PhaseGap && sb.frames.frame == frame) cycles(16);
        end
      end
    join_none
    while (env_table.ts.sweep_cycle.size() < sweeps_start + 1 ||
           env_table.ts.ticks % TbSweepTicks < 8192) begin
      cycles(1000 + $urandom_range(2000));
      lg_probe(Frozen, word0);
      frozen_reads++;
      if (word0 != TbLgStale)
        fail($sformatf("LG[%0d] reads %s after it read STALE", Frozen, tb_lg_word_name(word0)));
      else frozen_stale++;
      // The fresh entry counts once its first record of these frames is surely written
      if (!fresh_refreshed && env_table.versions[Fresh].size() > fresh_versions) begin
        bmb_tb_lg_version version = env_table.versions[Fresh][fresh_versions];
        fresh_refreshed = env_table.surely_written(version, longint'(cycle));
      end
      lg_probe(Fresh, word0);
      if (fresh_refreshed) begin
        fresh_reads++;
        if (word0 == TbLgStale) fresh_stale++;
      end
    end
    stop_frames();
    drain_block();
    drive_markers = 1'b0;
    $display("FIGURE sweep_stale prescaler 15: %0d sweeps, fresh entry read %0d times, STALE %0d",
             env_table.ts.sweep_cycle.size() - sweeps_start, fresh_reads, fresh_stale);
    if (fresh_stale != 0) fail($sformatf("LG[%0d], refreshed every frame, read STALE %0d times", Fresh, fresh_stale));
    if (fresh_reads == 0) fail($sformatf("LG[%0d] was never refreshed", Fresh));
    if (env_table.versions[Frozen].size() != frozen_versions)
      fail($sformatf("pixel %0d got a good record, so its entry was not left unrefreshed", Frozen));
    table_counter(AddrSweeps, sweeps);
    table_counter(AddrSweepMarked, marked);
    $display("FIGURE sweep_stale SWEEPS %0d (model %0d) SWEEP_MARKED %0d (entries surely marked %0d) frozen reads %0d STALE %0d",
             sweeps, env_table.ts.sweep_cycle.size(), marked, env_table.marked_entries(),
             frozen_reads, frozen_stale);
    if (sweeps != env_table.ts.sweep_cycle.size())
      fail($sformatf("SWEEPS %0d, the timestamp crossed %0d multiples of 32,768", sweeps,
                     env_table.ts.sweep_cycle.size()));
    if (marked < env_table.marked_entries())
      fail("SWEEP_MARKED below the number of entries the sweeps must have marked");
    final_checks(1'b1);
    table_finish();
  endtask

  // Long frames, short prescalers and small age limits: records age out on the way
  task automatic test_age_long();
    bit [31:0] sent;
    bit [31:0] full;
    bit [31:0] fifo;
    bit [31:0] aged;
    bit [31:0] marked;
    bit [31:0] sweeps;
    bit [31:0] wptr;
    longint must_drop = 0;
    longint unsent = 0;
    table_env();
    reset_block();
    wait_cleared();
    reg_write("TS_PRESCALE", 15);
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++)
      max_age_write(pixel, 9000 + 40 * pixel + $urandom_range(200));
    setup_block(64, 16, 64);
    scene_targets(1.0, 0.6);
    start_frames();
    fork
      begin
        while (drive_markers) begin
          tb_lg_words_t words;
          cycles(1000 + $urandom_range(1000));
          if (drive_markers) lg_read_entry($urandom_range(Cfg.Pixels - 1), words);
        end
      end
    join_none
    run_frames(3);
    // A frame now lasts 40,500 ticks, so the sweep marks every frame before its records
    reg_write("TS_PRESCALE", 3);
    run_frames(3);
    stop_frames();
    drain_block();
    drive_markers = 1'b0;
    spad.stream = StreamOff;
    host_running = 1'b0;
    cycles(200);
    lg_read_all();

    // Every record is sent or dropped and counted
    reg_read("RING_WPTR", wptr);
    reg_read("RING_SENT", sent);
    reg_read("RING_DROP_FULL", full);
    reg_read("RING_DROP_FIFO", fifo);
    table_counter(AddrRingDropAge, aged);
    table_counter(AddrSweepMarked, marked);
    table_counter(AddrSweeps, sweeps);
    foreach (env_table.produced_cycle[id]) begin
      int pixel = id % PixelsMax;
      bit over_age = env_table.produced_now[id] - env_table.ts.slack() - env_table.produced_tick[id] >
                     longint'(env_table.max_age[pixel]);
      if (!env_table.produced_sent[id]) unsent++;
      if (env_table.produced_stale[id] || over_age) must_drop++;
    end
    $display("FIGURE age_long records %0d sent %0d RING_DROP_AGE %0d (at least %0d) RING_DROP_FULL %0d RING_DROP_FIFO %0d marked by the sweep in the estimator %0d",
             env_table.records_produced, sent, aged, must_drop, full, fifo, env_table.records_marked);
    $display("FIGURE age_long SWEEPS %0d (model %0d) SWEEP_MARKED %0d (entries surely marked %0d) beats checked %0d of %0d, table entries checked %0d, smallest age margin ring %0d table %0d ticks",
             sweeps, env_table.ts.sweep_cycle.size(), marked, env_table.marked_entries(),
             env_age.beats, axi.beats, env_age.entries, env_age.worst_ring_age_margin,
             env_age.worst_table_age_margin);
    if (wptr != 32'(axi.wptr_records))
      fail($sformatf("RING_WPTR %0d, records with OKAY %0d", wptr, axi.wptr_records));
    if (sent != 32'(axi.okay_records))
      fail($sformatf("RING_SENT %0d, records with OKAY %0d", sent, axi.okay_records));
    if (longint'(sent) + full + fifo + aged != env_table.records_produced)
      fail($sformatf("%0d records produced, %0d sent + %0d full + %0d queue + %0d age", env_table.records_produced,
                     sent, full, fifo, aged));
    if (longint'(aged) < must_drop)
      fail($sformatf("RING_DROP_AGE %0d, but %0d records were marked or over their age at the estimator",
                     aged, must_drop));
    if (longint'(full) + fifo + aged != unsent)
      fail($sformatf("drop counters %0d, records never sent %0d", full + fifo + aged, unsent));
    if (env_age.beats != axi.beats) fail("not every W beat went through the age check");
    if (env_table.records_marked == 0) fail("no frame was marked by the sweep; the case was not reached");
    if (sent == 0 || must_drop == 0) fail("the age limits let every record through or none");
    if (sweeps != env_table.ts.sweep_cycle.size())
      fail($sformatf("SWEEPS %0d, the timestamp crossed %0d multiples of 32,768", sweeps,
                     env_table.ts.sweep_cycle.size()));
    if (marked < env_table.marked_entries())
      fail("SWEEP_MARKED below the number of entries the sweeps must have marked");
    table_finish();
  endtask

  // Interleaved snapshots of two pixels, and reads in the first cycle after reset
  task automatic snapshot_pair(int pixel_a, int pixel_b);
    bit [31:0] value;
    tb_lg_words_t words;
    int unsigned versions_b;
    longint read_b;
    longint updated_b;
    int other = (pixel_a + 1) % Cfg.Pixels;
    if (other == pixel_b) other = (other + 1) % Cfg.Pixels;

    // Word 1 of A with the snapshot on another pixel
    lg_read(other, 0, value);
    lg_read(pixel_a, 1, value);
    if (value != TbLgNoSnapshot) fail($sformatf("LG[%0d] word 1 before its word 0 reads %s", pixel_a,
                                                tb_lg_word_name(value)));

    // Word 0 of A and of B just before B's next record
    while (!record_due(pixel_b)) cycles(4);
    versions_b = env_table.versions[pixel_b].size();
    lg_read(pixel_a, 0, value);
    lg_read(pixel_b, 0, value);
    read_b = longint'(cycle);

    // B's new record is written before its words 1 to 3 are read
    while (env_table.versions[pixel_b].size() == versions_b) cycles(8);
    updated_b = env_table.versions[pixel_b][versions_b].produced;
    while (!env_table.surely_written(env_table.versions[pixel_b][versions_b], longint'(cycle)))
      cycles(16);
    for (int word = 1; word < 4; word++) lg_read(pixel_a, word, value);
    for (int word = 1; word < 4; word++) lg_read(pixel_b, word, value);
    $display("FIGURE snapshot pixels %0d and %0d: B word 0 read at cycle %0d, B updated at %0d, words 1 to 3 read at %0d",
             pixel_a, pixel_b, read_b, updated_b, cycle);
    if (updated_b <= read_b) fail("B was updated before its word-0 read; the case was not reached");

    // A fresh word-0 read gives the new entry
    lg_read_entry(pixel_b, words);
    if (words != tb_lg_words(env_table.versions[pixel_b][versions_b].record))
      fail($sformatf("LG[%0d] after its update does not read the new record", pixel_b));
  endtask

  // The current estimation has reached the pixel three before this one, whose entry holds
  // a record that is surely written
  function automatic bit record_due(int pixel);
    bmb_tb_lg_version own;
    if (env_table.versions[pixel].size() == 0 || env_table.versions[pixel - 3].size() == 0)
      return 1'b0;
    own = env_table.versions[pixel][$];
    return env_table.surely_written(own, longint'(cycle)) &&
           env_table.versions[pixel - 3][$].produced > own.produced;
  endfunction

  task automatic test_snapshot();
    bit [31:0] value;
    bit [ApbAddrBits-1:0] errlog[6];
    longint setup;
    int unsigned first_cycle_reads = 0;
    int unsigned pairs[3][2] = '{'{20, 90}, '{100, 37}, '{64, 65}};
    table_env();
    foreach (errlog[index]) errlog[index] = AddrErrlogKind + ApbAddrBits'(4 * index);

    // Every LG word and every error log register in the first cycle after a reset
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      for (int word = 0; word < 4; word++) begin
        read_after_reset(lg_addr(pixel, word), value, setup);
        first_cycle_reads++;
        void'(env_table.read_word(pixel, word, value, setup, setup + 1));
      end
    end
    for (int index = 1; index < 6; index++) begin
      read_after_reset(errlog[index], value, setup);
      first_cycle_reads++;
      if (value != TbLgNoSnapshot)
        fail($sformatf("error log register 0x%04h reads %s in the first cycle after reset, expected NO-SNAPSHOT",
                       errlog[index], tb_lg_word_name(value)));
    end
    read_after_reset(errlog[0], value, setup);
    first_cycle_reads++;
    if (value != 0)
      fail($sformatf("ERRLOG_KIND reads 0x%08h in the first cycle after reset, expected 0 (empty)", value));
    $display("FIGURE snapshot reads in the first cycle after reset %0d", first_cycle_reads);

    // The error log snapshot: taken by a read of ERRLOG_KIND, dropped by a write to it
    apb.rd(errlog[0], value);
    for (int index = 1; index < 6; index++) begin
      apb.rd(errlog[index], value);
      $display("FIGURE snapshot error log register 0x%04h after a read of ERRLOG_KIND: 0x%08h",
               errlog[index], value);
      if (value == TbLgNoSnapshot)
        fail($sformatf("error log register 0x%04h reads NO-SNAPSHOT after a read of ERRLOG_KIND",
                       errlog[index]));
    end
    apb.wr(errlog[0], 0);
    apb.rd(errlog[1], value);
    if (value != TbLgNoSnapshot)
      fail($sformatf("ERRLOG_BANK reads %s after a write to ERRLOG_KIND, expected NO-SNAPSHOT",
                     tb_lg_word_name(value)));

    // After reset: words 1 to 3 NO-SNAPSHOT, then EMPTY once word 0 has been read
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++)
      for (int word = 1; word < 4; word++) lg_read(pixel, word, value);
    lg_read_all();

    reset_block();
    wait_cleared();
    setup_block(64, 16, 24);
    scene_targets(1.0, 0.6);
    start_frames();
    foreach (pairs[index]) begin
      // Entries hold a record before the pair is read
      while (env_table.versions[pairs[index][1]].size() == 0 ||
             env_table.versions[pairs[index][0]].size() == 0) cycles(256);
      snapshot_pair(pairs[index][0], pairs[index][1]);
    end
    stop_frames();
    drain_block();
    lg_read_all();
    final_checks(1'b1);
    if (lg_later_waited != 0)
      fail($sformatf("%0d reads of LG words 1 to 3 took wait states (worst %0d); the Interface specification (Last-good table) allows none",
                     lg_later_waited, lg_later_wait_worst));
    table_finish();
  endtask

  // Self-test: refusals, pass bits, event, and the table afterwards
  task automatic test_selftest_table();
    bit [31:0] value;
    bit [31:0] status;
    bit slverr;
    bit saw_busy = 1'b0;
    int unsigned polls = 0;
    bit [31:0] ecc_corrected[2];
    bit [31:0] ecc_uncorrectable[2];
    bit [31:0] table_uncorrectable[2];
    table_env();
    reset_block();
    wait_cleared();
    fill_table(64, 16, 24);
    drive_markers = 1'b0;

    // Refused while enabled, and while a frame or its tail runs
    reg_write("CTRL", CtrlEnable);
    apb.write(AddrSelftestCtrl, 32'h1, slverr);
    if (!slverr) fail("SELFTEST_CTRL.GO while CTRL.ENABLE is set was taken");
    reg_write("CTRL", 0);
    sb.frames.enable = 1'b0;
    start_frames();
    wait_shots(3);
    apb.write(AddrSelftestCtrl, 32'h1, slverr);
    if (!slverr) fail("SELFTEST_CTRL.GO during a frame was taken");
    stop_frames();
    reg_read("STATUS", status);
    apb.write(AddrSelftestCtrl, 32'h1, slverr);
    if (!status[0] && !slverr) fail("SELFTEST_CTRL.GO while STATUS.IDLE is low was taken");
    drain_block();
    drive_markers = 1'b0;
    lg_read_all();
    clear_status(32'hFFFF);
    drain_vectors();

    // The self-test itself; its faults are counted as any others
    reg_read("ECC_CORRECTED", ecc_corrected[0]);
    reg_read("ECC_UNCORRECTABLE", ecc_uncorrectable[0]);
    table_counter(AddrTableUncorrectable, table_uncorrectable[0]);
    apb.write(AddrSelftestCtrl, 32'h1, slverr);
    if (slverr) fail("SELFTEST_CTRL.GO refused while idle and disabled");
    apb.write(reg_addr("CTRL", 0), CtrlEnable, slverr);
    reg_read("STATUS", status);
    if (status[5]) saw_busy = 1'b1;
    if (!slverr) begin
      apb.read(AddrSelftestStatus, value, slverr);
      if (!value[1]) fail("a write of CTRL.ENABLE during the self-test was taken");
      else $display("self-test done before the CTRL write could meet it");
      apb.wr(reg_addr("CTRL", 0), 0);
    end
    do begin
      apb.read(AddrSelftestStatus, value, slverr);
      if (slverr) begin
        fail("PSLVERR on a read of SELFTEST_STATUS");
        break;
      end
      if (value[0]) saw_busy = 1'b1;
      polls++;
      cycles(32);
    end while (!value[1] && polls < 5000);
    reg_read("STATUS", status);
    $display("FIGURE selftest_table SELFTEST_STATUS 0x%08h after %0d polls, STATUS 0x%08h, busy seen %0d",
             value, polls, status, saw_busy);
    if (value != (SelftestDone | SelftestPassAll))
      fail($sformatf("SELFTEST_STATUS 0x%08h, expected DONE and every pass bit (0x%08h)", value,
                     SelftestDone | SelftestPassAll));
    if (!status[0] || status[5]) fail($sformatf("STATUS 0x%08h after the self-test", status));
    reg_read("ECC_CORRECTED", ecc_corrected[1]);
    reg_read("ECC_UNCORRECTABLE", ecc_uncorrectable[1]);
    table_counter(AddrTableUncorrectable, table_uncorrectable[1]);
    $display("FIGURE selftest_table counts: ECC_CORRECTED +%0d ECC_UNCORRECTABLE +%0d TABLE_UNCORRECTABLE +%0d",
             ecc_corrected[1] - ecc_corrected[0], ecc_uncorrectable[1] - ecc_uncorrectable[0],
             table_uncorrectable[1] - table_uncorrectable[0]);
    // Maintenance reads report in their response only, so the histogram faults are not
    // counted; the corrupt table entry is, as any table read (Registers, Self-test)
    if (ecc_corrected[1] != ecc_corrected[0] || ecc_uncorrectable[1] != ecc_uncorrectable[0] ||
        table_uncorrectable[1] - table_uncorrectable[0] != 1)
      fail("the self-test's faults are not counted as one uncorrectable table read alone");
    reg_read("EVENT_STATUS", value);
    if (value[15:0] != 16'hC000)
      fail($sformatf("EVENT_STATUS 0x%04h after the self-test, expected SELF_TEST and TABLE_ERROR alone",
                     value[15:0]));
    expect_vectors('{RefSrcSelfTest, RefSrcTableError});

    // Entries 0 and 1 EMPTY, the others as before
    env_table.selftest_started(longint'(cycle));
    lg_read_all();
    apb.write(reg_addr("CTRL", 0), CtrlEnable, slverr);
    if (slverr) fail("CTRL.ENABLE refused after the self-test");
    apb.wr(reg_addr("CTRL", 0), 0);
    final_checks(1'b1);
    table_finish();
  endtask

  task automatic selftest_wait();
    bit [31:0] status;
    bit slverr;
    for (int unsigned polls = 0; polls < 5000; polls++) begin
      apb.read(AddrSelftestStatus, status, slverr);
      if (slverr || !status[0]) return;
      cycles(32);
    end
    fail("SELFTEST_STATUS.BUSY stays set");
  endtask

  task automatic table_finish();
    $display("FIGURE table model: LG reads %0d (word 0 %0d, data %0d), worst word-0 wait %0d cycles, reads of words 1 to 3 with wait states %0d (worst %0d), model errors %0d",
             env_table.reads, lg_word0_reads, env_table.data_reads, lg_wait_worst,
             lg_later_waited, lg_later_wait_worst, env_table.errors);
    $display("FIGURE age check: W beats %0d table entries %0d violations %0d",
             env_age.beats, env_age.entries, env_age.violations);
    failures += int'(env_table.errors + env_age.violations);
  endtask

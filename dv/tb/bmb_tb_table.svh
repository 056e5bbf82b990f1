// Reference model of the timestamp, the last-good table, its readout and the wrap sweep

localparam bit [31:0] TbLgEmpty = 32'h8000_0001;
localparam bit [31:0] TbLgStale = 32'h8000_0002;
localparam bit [31:0] TbLgCorrupt = 32'h8000_0003;
localparam bit [31:0] TbLgNoSnapshot = 32'h8000_0004;
localparam longint TbSweepTicks = 32768;
localparam longint TbStaleTicks = 16384;
localparam int unsigned TbMaxAgeReset = 16383;

typedef bit [3:0][31:0] tb_lg_words_t;
typedef class bmb_tb_age_check;

// Readout words of a record: P = {check, record[112:0]}, 31 bits per word
function automatic tb_lg_words_t tb_lg_words(bit [127:0] record);
  bit [120:0] payload = {record[127:120], record[112:0]};
  tb_lg_words_t words;
  for (int word = 0; word < 4; word++) words[word] = 32'((payload >> (31 * word)) & 121'h7FFF_FFFF);
  return words;
endfunction

function automatic bit [127:0] tb_lg_record(int pixel, tb_lg_words_t words);
  bit [120:0] payload = '0;
  bit [127:0] record;
  for (int word = 0; word < 4; word++) payload |= 121'(words[word][30:0]) << (31 * word);
  record = {payload[120:113], 7'(pixel), payload[112:0]};
  return record;
endfunction

function automatic string tb_lg_word_name(bit [31:0] value);
  case (value)
    TbLgEmpty: return "EMPTY";
    TbLgStale: return "STALE";
    TbLgCorrupt: return "CORRUPT";
    TbLgNoSnapshot: return "NO-SNAPSHOT";
    default: return $sformatf("0x%08h", value);
  endcase
endfunction

// Timestamp as the specification defines it, kept unwrapped. The phase of the prescaler
// against the block's own counter is not specified to the cycle, so checks allow slack().
class bmb_tb_timestamp;
  localparam int unsigned History = 1024;
  longint ticks;
  int unsigned divider;
  int unsigned prescale = 4499;
  longint now;
  longint history[History];
  longint sweep_cycle[$];
  longint sweep_tick[$];

  function void reset();
    ticks = 0;
    divider = 0;
    prescale = 4499;
    foreach (history[index]) history[index] = 0;
  endfunction

  function void step(longint cycle, int unsigned new_prescale);
    now = cycle;
    prescale = new_prescale;
    if (divider >= prescale) begin
      divider = 0;
      ticks++;
      if (ticks % TbSweepTicks == 0) begin
        sweep_cycle.push_back(cycle);
        sweep_tick.push_back(ticks);
      end
    end else begin
      divider++;
    end
    history[cycle % History] = ticks;
  endfunction

  // Ticks at a recent cycle; older cycles give the oldest kept value
  function longint at(longint cycle);
    if (cycle > now) cycle = now;
    if (now - cycle >= History) cycle = now - History + 1;
    if (cycle < 0) return 0;
    return history[cycle % History];
  endfunction

  function int slack();
    return 2 + 4 / (prescale + 1);
  endfunction

  // Ticks the sweep spends on the table, at most 300 cycles
  function longint sweep_span();
    return 300 / (prescale + 1) + 1;
  endfunction
endclass

// One record that may have entered the table
class bmb_tb_lg_version;
  bit [127:0] record;
  longint produced;
  longint latest;
  longint frame_tick;
endclass

class bmb_tb_table;
  bmb_cfg_t cfg;
  bmb_tb_timestamp ts;

  // Cause-0 records of the estimator that were not marked, per pixel and in order
  bmb_tb_lg_version versions[PixelsMax][$];
  bit corrupt[PixelsMax];
  longint corrupt_since[PixelsMax];
  int unsigned max_age[PixelsMax];

  // Frame starts seen by the frame tracker, by 12-bit frame number
  int unsigned frames_seen;
  longint frame_tick[int];
  longint frame_cycle[int];

  // Every record of the estimator by frame and pixel, for the drop accounting
  longint produced_cycle[int];
  bit produced_stale[int];
  bit produced_sent[int];
  longint produced_tick[int];
  longint produced_now[int];
  longint records_produced;
  longint records_marked;

  // Snapshot as the model knows it: the outcomes still consistent with what was read
  bit snap_valid;
  int snap_pixel;
  tb_lg_words_t snap_outcomes[$];
  bit snap_seen[4];
  tb_lg_words_t snap_words;
  longint snap_setup;
  longint snap_done;

  // A good record goes from the input stage through the four-record update queue to the
  // table, behind the sweep, which holds the port for Cfg.Pixels + 3 cycles
  int unsigned update_slack;
  int unsigned sweep_cycles;

  longint reads;
  longint data_reads;
  longint errors;
  int unsigned max_errors_shown = 30;
  bmb_tb_age_check age_check;

  function new(bmb_cfg_t cfg);
    this.cfg = cfg;
    update_slack = cfg.Pixels + 40;
    sweep_cycles = cfg.Pixels + 8;
    ts = new;
    reset();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_errors_shown) $display("TB ERROR: table: %s (cycle %0d)", text, tb_cycle);
  endfunction

  function void reset();
    ts.reset();
    foreach (versions[pixel]) begin
      versions[pixel].delete();
      corrupt[pixel] = 1'b0;
      max_age[pixel] = TbMaxAgeReset;
    end
    frames_seen = 0;
    frame_tick.delete();
    frame_cycle.delete();
    produced_cycle.delete();
    produced_stale.delete();
    produced_sent.delete();
    produced_tick.delete();
    produced_now.delete();
    snap_valid = 1'b0;
    snap_outcomes.delete();
  endfunction

  function int key(int frame, int pixel);
    return frame * PixelsMax + pixel;
  endfunction

  // Frame tracker: a frame started at this cycle
  function void frame_started(int unsigned started, longint cycle);
    if (started < frames_seen) frames_seen = 0;
    while (frames_seen < started) begin
      int frame = int'(frames_seen % (1 << FrameBits));
      frame_tick[frame] = ts.at(cycle);
      frame_cycle[frame] = cycle;
      frames_seen++;
    end
  endfunction

  // Unwrapped tick of a record's frame timestamp, from the frame tracker and the record
  function bit unwrap(int frame, bit [TsBits-1:0] timestamp, output longint tick,
                      output int offset);
    tick = 0;
    offset = 0;
    if (!frame_tick.exists(frame)) return 1'b0;
    offset = int'($signed(16'(timestamp - 16'(frame_tick[frame]))));
    tick = frame_tick[frame] + offset;
    return 1'b1;
  endfunction

  // A record leaves the estimator
  function void record_produced(res_t res, longint cycle);
    record_t full;
    longint tick;
    int offset;
    int id = key(res.body.frame, res.body.pixel);
    full.body = res.body;
    full.check = tb_crc8(res.body);
    records_produced++;
    if (res.stale) records_marked++;
    produced_cycle[id] = cycle;
    produced_stale[id] = res.stale;
    produced_sent[id] = 1'b0;
    if (!unwrap(res.body.frame, res.body.timestamp, tick, offset)) begin
      fail($sformatf("record of pixel %0d carries frame %0d, which never started", res.body.pixel,
                     res.body.frame));
      tick = ts.at(cycle);
    end else if (offset > ts.slack() || -offset > ts.slack()) begin
      fail($sformatf("record of pixel %0d frame %0d: timestamp %0d, the timestamp at the frame's first marker is %0d",
                     res.body.pixel, res.body.frame, res.body.timestamp, 16'(frame_tick[res.body.frame])));
    end
    produced_tick[id] = tick;
    produced_now[id] = ts.at(cycle);
    if (res.body.status.cause == CauseNone && !res.stale) begin
      bmb_tb_lg_version version = new;
      version.record = full;
      version.produced = cycle;
      version.frame_tick = tick;
      version.latest = cycle + update_slack;
      versions[res.body.pixel].push_back(version);
    end
  endfunction

  // A record went out on W
  function void record_sent(record_t full);
    int id = key(full.body.frame, full.body.pixel);
    if (produced_sent.exists(id)) produced_sent[id] = 1'b1;
  endfunction

  // A sweep while the record waits for the table port may mark it in the update queue, and
  // then it never enters the table
  function bit may_be_dropped(bmb_tb_lg_version version);
    foreach (ts.sweep_cycle[index]) begin
      if (ts.sweep_cycle[index] + 2 >= version.produced && ts.sweep_cycle[index] <= version.latest &&
          ts.sweep_tick[index] - version.frame_tick + ts.slack() >= TbStaleTicks)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit surely_written(bmb_tb_lg_version version, longint cycle);
    return version.latest < cycle && !may_be_dropped(version);
  endfunction

  // The self-test empties entries 0 and 1 and leaves the snapshot on entry 1, reading EMPTY.
  // Its own reads may replace the snapshot between a host's word 0 and words 1 to 3.
  longint selftest_cycle[$];
  int unsigned selftest_cycles = 1200;

  function void selftest_started(longint cycle);
    for (int pixel = 0; pixel < 2; pixel++) begin
      versions[pixel].delete();
      corrupt[pixel] = 1'b0;
    end
    selftest_cycle.push_back(cycle);
  endfunction

  function bit selftest_between(longint first, longint last);
    foreach (selftest_cycle[index])
      if (selftest_cycle[index] <= last && selftest_cycle[index] + selftest_cycles >= first) return 1'b1;
    return 1'b0;
  endfunction

  function void set_corrupt(int pixel, bit value, longint cycle);
    corrupt[pixel] = value;
    corrupt_since[pixel] = cycle;
  endfunction

  // Versions the entry may hold during a read: the newest one surely written before the
  // read, or EMPTY when there is none, and every later one that may have been written
  function void candidates(int pixel, longint setup, longint done,
                           output bmb_tb_lg_version list[$], output bit may_be_empty);
    int base = -1;
    list.delete();
    foreach (versions[pixel][index]) begin
      if (surely_written(versions[pixel][index], setup)) base = index;
    end
    may_be_empty = (base < 0);
    foreach (versions[pixel][index]) begin
      if (index >= base && (index == base || versions[pixel][index].produced <= done))
        list.push_back(versions[pixel][index]);
    end
  endfunction

  // 1: the sweep surely marked this version before the read, 2: it may have
  function int marked(int pixel, bmb_tb_lg_version version, longint setup, longint done);
    int result = 0;
    foreach (ts.sweep_cycle[index]) begin
      longint start = ts.sweep_cycle[index];
      longint age_low = ts.sweep_tick[index] - version.frame_tick - ts.slack();
      longint age_high = ts.sweep_tick[index] - version.frame_tick + ts.slack();
      bit held_before = version.latest < start;
      bit may_hold = version.produced <= start + sweep_cycles;
      bit done_before = start + sweep_cycles + 4 < setup;
      if (start > done) continue;
      if (corrupt[pixel] && corrupt_since[pixel] <= start + sweep_cycles) begin
        if (held_before && corrupt_since[pixel] < start && done_before) return 1;
        result = 2;
      end
      if (!may_hold) continue;
      if (held_before && done_before && age_low >= TbStaleTicks) return 1;
      if (age_high >= TbStaleTicks) result = 2;
    end
    return result;
  endfunction

  // Every four-word outcome a read of the entry may give
  function void outcomes(int pixel, longint setup, longint done, output tb_lg_words_t list[$]);
    bmb_tb_lg_version options[$];
    bit may_be_empty;
    list.delete();
    candidates(pixel, setup, done, options, may_be_empty);
    if (may_be_empty) list.push_back({4{TbLgEmpty}});
    foreach (options[index]) begin
      bmb_tb_lg_version version = options[index];
      longint age_low = ts.at(setup) - ts.slack() - version.frame_tick;
      longint age_high = ts.at(done) + ts.slack() - version.frame_tick;
      int mark = marked(pixel, version, setup, done);
      bit stale_sure = (mark == 1) || age_low > longint'(max_age[pixel]);
      bit stale_maybe = (mark == 2) || age_high > longint'(max_age[pixel]);
      // An uncorrectable entry that is over its age but not marked reads STALE by the
      // Interface specification and CORRUPT by the Result store document, so both pass
      if (corrupt[pixel]) begin
        if (mark != 1) list.push_back({4{TbLgCorrupt}});
        if (stale_sure || stale_maybe) list.push_back({4{TbLgStale}});
        continue;
      end
      if (stale_sure || stale_maybe) list.push_back({4{TbLgStale}});
      if (!stale_sure) list.push_back(tb_lg_words(version.record));
    end
  endfunction

  function string outcome_text(tb_lg_words_t list[$], int word);
    string text = "";
    foreach (list[index]) text = {text, (index == 0) ? "" : " or ", tb_lg_word_name(list[index][word])};
    return (text == "") ? "nothing" : text;
  endfunction

  // One APB read of LG[pixel] word; returns 1 when the word is as the model allows
  function bit read_word(int pixel, int word, bit [31:0] value, longint setup, longint done);
    tb_lg_words_t matching[$];
    reads++;
    if (word == 0) begin
      tb_lg_words_t list[$];
      outcomes(pixel, setup, done, list);
      foreach (list[index]) if (list[index][0] == value) matching.push_back(list[index]);
      snap_valid = 1'b1;
      snap_pixel = pixel;
      snap_seen = '{1'b1, 1'b0, 1'b0, 1'b0};
      snap_words = '0;
      snap_words[0] = value;
      snap_setup = setup;
      snap_done = done;
      if (matching.size() == 0) begin
        fail($sformatf("LG[%0d] word 0 reads %s, expected %s", pixel, tb_lg_word_name(value),
                       outcome_text(list, 0)));
        snap_outcomes = list;
        return 1'b0;
      end
      snap_outcomes = matching;
      if (!value[31]) data_reads++;
      return 1'b1;
    end
    if (snap_valid && snap_pixel == pixel && value == TbLgNoSnapshot &&
        selftest_between(snap_done, done)) begin
      snap_valid = 1'b0;
      return 1'b1;
    end
    if (!snap_valid || snap_pixel != pixel) begin
      if (value != TbLgNoSnapshot && !(pixel == 1 && value == TbLgEmpty && selftest_between(setup - 2000, done))) begin
        fail($sformatf("LG[%0d] word %0d reads %s without a snapshot of this pixel, expected NO-SNAPSHOT",
                       pixel, word, tb_lg_word_name(value)));
        return 1'b0;
      end
      return 1'b1;
    end
    foreach (snap_outcomes[index]) if (snap_outcomes[index][word] == value) matching.push_back(snap_outcomes[index]);
    snap_seen[word] = 1'b1;
    snap_words[word] = value;
    if (matching.size() == 0) begin
      fail($sformatf("LG[%0d] word %0d reads %s from the snapshot, expected %s", pixel, word,
                     tb_lg_word_name(value), outcome_text(snap_outcomes, word)));
      return 1'b0;
    end
    snap_outcomes = matching;
    // A whole entry read out: the age check judges it at the word-0 read
    if (snap_seen[1] && snap_seen[2] && snap_seen[3] && !snap_words[0][31] && age_check != null)
      age_check.table_entry(pixel, tb_lg_record(pixel, snap_words), snap_setup);
    return 1'b1;
  endfunction

  // Reset: every entry EMPTY, the snapshot invalid
  function void block_reset();
    foreach (versions[pixel]) begin
      versions[pixel].delete();
      corrupt[pixel] = 1'b0;
      max_age[pixel] = TbMaxAgeReset;
    end
    snap_valid = 1'b0;
    snap_outcomes.delete();
  endfunction

  // Versions the sweep surely marked, each counted once
  function longint marked_entries();
    longint total = 0;
    foreach (versions[pixel]) begin
      foreach (versions[pixel][index]) begin
        bmb_tb_lg_version version = versions[pixel][index];
        bit superseded = index + 1 < versions[pixel].size();
        longint replaced_at = superseded ? versions[pixel][index + 1].produced : ts.now;
        foreach (ts.sweep_cycle[sweep]) begin
          if (version.latest < ts.sweep_cycle[sweep] && !may_be_dropped(version) &&
              ts.sweep_cycle[sweep] + sweep_cycles < replaced_at &&
              ts.sweep_tick[sweep] - version.frame_tick - ts.slack() >= TbStaleTicks) begin
            total++;
            break;
          end
        end
      end
    end
    return total;
  endfunction
endclass

// Frame tracking, acceptance, and the three invariants

typedef enum int {
  RejNone,
  RejParity,
  RejPixel,
  RejWindow,
  RejPhase,
  RejFine
} tb_reject_e;

// Check code computed here, apart from the package, so the ring check is independent
function automatic bit [7:0] tb_crc8(bit [119:0] message);
  bit [7:0] crc = 8'hFF;
  for (int index = 119; index >= 0; index--) begin
    bit feedback = crc[7] ^ message[index];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h2F;
  end
  return crc ^ 8'hFF;
endfunction

class bmb_tb_frames;
  // Frame counts as the host programmed them
  int unsigned coarse_shots = 400;
  int unsigned gap_shots = 20;
  int unsigned fine_shots = 1200;
  int unsigned seq_limit = 64;
  bit enable;

  bit have_prev;
  bit [SeqBits-1:0] prev_seq;
  bit running;
  bit [SeqBits-1:0] first_seq;
  int unsigned frame;
  int unsigned started;
  bit degraded;
  phase_e phase = PhaseIdle;
  int unsigned index;

  // Completed frames waiting for their records
  int unsigned done_frames[$];
  bit degraded_of[int];
  int unsigned aborted_frames[$];

  int unsigned gaps;
  int unsigned aborts;
  // Cycle of each frame's first marker, for its timestamp
  longint unsigned start_cycle[int];
  // Cycle of the end marker of the last frame, for the tail deadline after a disable
  longint unsigned end_cycle;

  function void reset_state();
    have_prev = 0;
    running = 0;
    started = 0;
    frame = 0;
    phase = PhaseIdle;
    enable = 0;
    done_frames.delete();
    degraded_of.delete();
    aborted_frames.delete();
    start_cycle.delete();
  endfunction

  function bit was_aborted(int unsigned number);
    foreach (aborted_frames[index]) if (aborted_frames[index] == number) return 1'b1;
    return 1'b0;
  endfunction

  function bit was_done(int unsigned number);
    foreach (done_frames[index]) if (done_frames[index] == number) return 1'b1;
    return 1'b0;
  endfunction

  // MARKER_TIMEOUT ends the running frame like a jump does
  function void timeout_abort();
    if (!running) return;
    aborted_frames.push_back(frame);
    degraded_of[frame] = degraded;
    aborts++;
    running = 0;
    phase = PhaseIdle;
  endfunction

  function int unsigned frame_length();
    return coarse_shots + gap_shots + fine_shots;
  endfunction

  function phase_e phase_of(int unsigned shot_index);
    if (shot_index < coarse_shots) return PhaseCoarse;
    if (shot_index < coarse_shots + gap_shots) return PhaseGap;
    return PhaseFine;
  endfunction

  function void start_frame(bit [SeqBits-1:0] seq);
    running = 1;
    first_seq = seq;
    frame = started % (1 << FrameBits);
    started++;
    degraded = 0;
    start_cycle[frame] = tb_cycle;
  endfunction

  // Applies one good marker; returns the phase that events of this cycle belong to
  function void marker(bit [SeqBits-1:0] seq);
    bit [SeqBits-1:0] step = seq - prev_seq;
    bit first = !have_prev;
    have_prev = 1;
    prev_seq = seq;

    // A step of 1 is normal whatever SEQ_LIMIT holds (Ingress, Shot markers)
    if (running && !first && (step == 0 || (step != 1 && int'(step) > seq_limit))) begin
      aborted_frames.push_back(frame);
      degraded_of[frame] = degraded;
      aborts++;
      running = 0;
      phase = PhaseIdle;
      return;
    end
    if (!running) begin
      if (enable) start_frame(seq);
    end else begin
      // Lost shots degrade the frame their index falls in (Frame sequencer, Lost markers)
      int unsigned lost_first = index + 1;
      index = int'(SeqBits'(seq - first_seq));
      if (!first && step >= 2) begin
        gaps++;
        if (lost_first < frame_length()) degraded = 1;
      end
      if (index >= frame_length()) begin
        bit new_degraded = !first && step >= 2 && index - 1 >= frame_length();
        done_frames.push_back(frame);
        degraded_of[frame] = degraded;
        end_cycle = tb_cycle;
        if (!enable) running = 0;
        else if (index >= frame_length() + coarse_shots) start_frame(seq);
        else start_frame(first_seq + SeqBits'(frame_length()));
        if (running) degraded = new_degraded;
      end
    end
    index = running ? int'(SeqBits'(seq - first_seq)) : 0;
    phase = running ? phase_of(index) : PhaseIdle;
  endfunction
endclass

class bmb_tb_sb;
  bmb_cfg_t cfg;
  int unsigned words_per_pixel;
  int unsigned window_ticks = 1 << TimeBits;
  bmb_tb_frames frames;
  ctrl_t shadow;

  // Acceptance
  longint rejects[6];
  longint accepted;
  longint pending[2][PixelsMax];
  longint accepted_pixel[PixelsMax];
  bmb_ref_pkg::bmb_ref_ingress ref_ingress;
  // Accepted events per histogram word since its pixel was last scanned, and the cycle of the
  // last one, for the fault tests
  int unsigned word_hits[2][PixelsMax][64];
  int unsigned word_hits_total[2][PixelsMax][64];
  longint unsigned word_last_hit[2][PixelsMax][64];
  longint unsigned scan_done_cycle[2][PixelsMax];
  int classified_word;
  int classified_counter;
  // Trusted loss: accepted events per counter since the last scan or restart of the word, and
  // the words a test spoiled with an uncorrectable fault that no increment has restarted yet
  int unsigned counter_hits[2][PixelsMax][256];
  bit spoiled[2][PixelsMax][64];
  bit check_trusted_loss;
  longint trusted_clip[PixelsMax];
  // Accepted events whose word lies behind a stuck row-address bit of one bank
  int watch_bank = -1;
  int watch_bit;
  int watch_value;
  longint watch_hits;

  // Scan assembly per half
  int unsigned scan_words[2][PixelsMax];
  int unsigned scan_counts[2][PixelsMax][];
  longint scan_sum[2][PixelsMax];
  longint scan_clip[2][PixelsMax];
  longint scan_clean_clip[2][PixelsMax];
  longint scan_model_clip[2][PixelsMax];
  bit scan_error[2][PixelsMax];
  int unsigned scan_next_pixel[2];
  bit coarse_fresh[PixelsMax];
  bit fine_fresh[PixelsMax];
  int unsigned coarse_hist[PixelsMax][];
  bit coarse_error[PixelsMax];
  int unsigned fine_hist[PixelsMax][];
  bit fine_error[PixelsMax];

  // Invariant 1
  longint counted[PixelsMax];
  longint clip_reported[PixelsMax];
  longint drops[PixelsMax];
  longint half_clips[2][PixelsMax];
  longint clip_expected[PixelsMax][$];
  // Accepted, not yet delivered rest of a flagged pixel's scan, beside its expected clip
  // report, so the report can take the pixel's flagged events out of the host invariant
  longint flagged_rest[PixelsMax][$];
  localparam longint NotFlagged = -(longint'(1) << 62);
  longint excluded[PixelsMax];
  // Readouts stopped or aborted before they delivered a pixel: events they took and loss
  // reports with no delivered pixel behind them, balanced at the end
  longint owed[PixelsMax];
  longint stopped_reported[PixelsMax];
  longint stopped_reports;
  longint partial_sum[2][PixelsMax];
  // LOSS as the host last read it
  longint loss_seen[PixelsMax];
  longint loss_reads;
  longint loss_reads_nonzero;
  longint scanned_pixels;
  longint flagged_pixels;
  longint coarse_drops[int];
  longint coarse_accepted[int];
  longint coarse_clips[int];
  longint deadline_records[int];
  // Records of each frame as the estimator put them out, and those with DEGRADED set
  longint frame_records[int];
  longint degraded_records[int];
  bit allow_drops;
  bit allow_partial_scan;
  // Records with cause deadline are compared with the model too
  bit check_deadline_records;
  longint sequence_records[int];

  // Invariant 2
  // Context entries by frame * PixelsMax + pixel
  ctx_t ctx_store[int];
  longint ctx_checked;
  longint ctx_windows;

  // Invariant 3 and the ring
  int unsigned next_pixel[int];
  bit [TsBits-1:0] frame_timestamp[int];
  rec_body_t res_queue[$];
  longint res_count;
  longint res_checked;
  longint res_cause[8];
  longint ring_records;
  longint ring_skipped;
  int unsigned ring_next_pixel[int];
  bit [RingPtrBits-1:0] ring_pointer;
  bit expect_no_cause;
  // Records by frame * PixelsMax + pixel as they reached memory, newest ring only
  record_t ring_store[int];
  longint old_ring_records;
  longint cause_records[int][8];
  longint watchdog_ctx;
  longint watchdog_records;
  // Watchdog records whose context was not already given up by the search
  longint fine_watchdogs;
  // Longest time from a pixel's last scan word to its context entry or record
  longint unsigned peak_gap_max;
  longint unsigned fine_gap_max;
  longint unsigned last_record_cycle[int];
  longint sequence_checked;
  // First ordinary cycle after the last reset; the timestamp counts from there
  longint unsigned ts_origin;
  bit check_timestamps = 1'b1;
  // Timestamp segments since reset, one per TS_PRESCALE value: the cycle a segment starts,
  // the ticks counted before it, and its period. The divider's phase at a change of the
  // prescaler is not modelled, so every change adds one tick of slack.
  longint unsigned ts_segment_cycle[$];
  longint unsigned ts_segment_ticks[$];
  longint unsigned ts_segment_period[$];

  function void ts_restart(longint unsigned now);
    ts_origin = now;
    ts_segment_cycle = {now};
    ts_segment_ticks = {0};
    ts_segment_period = {longint'(shadow.ts_prescale) + 1};
  endfunction

  function void ts_prescale_change(longint unsigned now, bit [15:0] prescale);
    int last = ts_segment_cycle.size() - 1;
    if (last < 0 || now < ts_segment_cycle[last]) return;
    ts_segment_ticks.push_back(ts_segment_ticks[last]
                               + (now - ts_segment_cycle[last]) / ts_segment_period[last]);
    ts_segment_cycle.push_back(now);
    ts_segment_period.push_back(longint'(prescale) + 1);
  endfunction
  longint timestamps_checked;
  string case_path;
  int case_file;

  int unsigned errors;
  int unsigned warnings;
  int unsigned max_errors_shown = 20;

  function new(bmb_cfg_t cfg);
    this.cfg = cfg;
    words_per_pixel = bmb_pkg::words_per_pixel(cfg);
    frames = new;
    ref_ingress = new(cfg);
    reset_state();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_errors_shown) $display("TB ERROR: %s", text);
  endfunction

  function void reset_state();
    frames.reset_state();
    foreach (pending[half, pixel]) pending[half][pixel] = 0;
    ref_ingress.reset();
    foreach (scan_words[half, pixel]) begin
      scan_words[half][pixel] = 0;
      scan_counts[half][pixel] = new[words_per_pixel * CountersPerWord];
      scan_sum[half][pixel] = 0;
      scan_clip[half][pixel] = 0;
      scan_clean_clip[half][pixel] = 0;
      scan_model_clip[half][pixel] = 0;
      scan_error[half][pixel] = 0;
      partial_sum[half][pixel] = 0;
    end
    scan_next_pixel = '{0, 0};
    foreach (word_hits[half, pixel, word]) begin
      word_hits[half][pixel][word] = 0;
      word_hits_total[half][pixel][word] = 0;
      word_last_hit[half][pixel][word] = 0;
      spoiled[half][pixel][word] = 0;
      for (int counter = 0; counter < CountersPerWord; counter++)
        counter_hits[half][pixel][word * CountersPerWord + counter] = 0;
    end
    foreach (scan_done_cycle[half, pixel]) scan_done_cycle[half][pixel] = 0;
    sequence_records.delete();
    foreach (coarse_fresh[pixel]) begin
      coarse_fresh[pixel] = 0;
      fine_fresh[pixel] = 0;
      clip_expected[pixel].delete();
      flagged_rest[pixel].delete();
    end
    ctx_store.delete();
    next_pixel.delete();
    ring_next_pixel.delete();
    frame_timestamp.delete();
    res_queue.delete();
    ring_pointer = '0;
    res_count = 0;
    res_checked = 0;
    ring_records = 0;
    ring_skipped = 0;
    ring_store.delete();
    cause_records.delete();
    frame_records.delete();
    degraded_records.delete();
    last_record_cycle.delete();
  endfunction

  // Counters restart with the block's own reset; the totals are per reset
  function void clear_totals();
    foreach (rejects[cause]) rejects[cause] = 0;
    accepted = 0;
    foreach (counted[pixel]) begin
      counted[pixel] = 0;
      clip_reported[pixel] = 0;
      drops[pixel] = 0;
      accepted_pixel[pixel] = 0;
      half_clips[0][pixel] = 0;
      half_clips[1][pixel] = 0;
      trusted_clip[pixel] = 0;
      excluded[pixel] = 0;
      owed[pixel] = 0;
      stopped_reported[pixel] = 0;
      loss_seen[pixel] = 0;
    end
    stopped_reports = 0;
    loss_reads = 0;
    loss_reads_nonzero = 0;
  endfunction

  // One completed APB read of LOSS[p]. Only reset clears the count, so it never falls.
  function void loss_read(int pixel, bit [31:0] value);
    loss_reads++;
    if (value != 0) loss_reads_nonzero++;
    if (longint'(value) < loss_seen[pixel])
      fail($sformatf("LOSS[%0d] read %0d after %0d, but only reset clears it", pixel, value,
                     loss_seen[pixel]));
    loss_seen[pixel] = longint'(value);
  endfunction

  // Acceptance of one presented event, decided by the reference model's ingress under the
  // phase this testbench tracks from the markers it sent
  function tb_reject_e classify(tb_event_t event_item, output int half);
    phase_t phase;
    int word;
    int counter;
    bit parity = ^{event_item.pixel, event_item.time_tick} ^ event_item.bad_parity;
    phase.phase = frames.phase;
    phase.accept = frames.phase inside {PhaseCoarse, PhaseFine};
    phase.tag = TagBits'(frames.frame);
    ref_ingress.set_phase(phase);
    ref_ingress.window_ticks = window_ticks;
    classify = tb_reject_e'(int'(ref_ingress.check(int'(event_item.pixel),
                                                   int'(event_item.time_tick), parity, half,
                                                   word, counter)));
    classified_word = word;
    classified_counter = counter;
  endfunction

  function void presented(tb_event_t event_item);
    int half;
    tb_reject_e cause = classify(event_item, half);
    rejects[cause]++;
    if (cause == RejNone) begin
      accepted++;
      pending[half][event_item.pixel]++;
      accepted_pixel[event_item.pixel]++;
      word_hits[half][event_item.pixel][classified_word % 64]++;
      word_hits_total[half][event_item.pixel][classified_word % 64]++;
      count_trusted(half, event_item.pixel, classified_word % 64, classified_counter);
      if (watch_bank >= 0 &&
          int'(bmb_ref_pkg::ref_bank(cfg, event_item.pixel, classified_word)) == watch_bank &&
          ((bmb_ref_pkg::ref_row(cfg, half, event_item.pixel, classified_word) >> watch_bit) & 1) !=
              watch_value)
        watch_hits++;
      word_last_hit[half][event_item.pixel][classified_word % 64] = tb_cycle;
    end
  endfunction

  // An increment that reads a spoiled word restarts it from zero, so the events before it
  // leave the word's counts and clip count
  function void count_trusted(int half, int pixel, int word, int counter);
    if (spoiled[half][pixel][word]) begin
      spoiled[half][pixel][word] = 1'b0;
      for (int index = 0; index < CountersPerWord; index++)
        counter_hits[half][pixel][word * CountersPerWord + index] = 0;
    end
    counter_hits[half][pixel][word * CountersPerWord + counter]++;
  endfunction

  // A test placed an uncorrectable fault in a word that is surely in the SRAM
  function void spoil_word(int half, int pixel, int word);
    spoiled[half][pixel][word] = 1'b1;
  endfunction

  // Clip count of a word read clean by the scan, from the events counted into it
  function longint model_clip(int half, int pixel, int word);
    longint counter_max = (longint'(1) << cfg.CounterBits) - 1;
    longint clip = 0;
    for (int counter = 0; counter < CountersPerWord; counter++) begin
      longint hits = counter_hits[half][pixel][word * CountersPerWord + counter];
      if (hits > counter_max) clip += hits - counter_max;
    end
    return clip;
  endfunction

  // A half is read and cleared before it takes events again, so whatever a readout did not
  // deliver, stopped by a deadline or an abort, went to LOSS through loss reports. Called
  // where the half starts to accumulate again and at the end, it moves those events into the
  // balance of stopped readouts, net of the counters the pixel in progress delivered.
  function void settle_half(int half);
    for (int pixel = 0; pixel < int'(cfg.Pixels); pixel++) begin
      if (pending[half][pixel] == 0 && scan_words[half][pixel] == 0 &&
          partial_sum[half][pixel] == 0)
        continue;
      owed[pixel] += pending[half][pixel] - scan_sum[half][pixel] - partial_sum[half][pixel];
      pending[half][pixel] = 0;
      partial_sum[half][pixel] = 0;
      scan_words[half][pixel] = 0;
      scan_sum[half][pixel] = 0;
      scan_clip[half][pixel] = 0;
      scan_clean_clip[half][pixel] = 0;
      scan_model_clip[half][pixel] = 0;
      scan_error[half][pixel] = 0;
      for (int index = 0; index < 256; index++) counter_hits[half][pixel][index] = 0;
      for (int word = 0; word < 64; word++) spoiled[half][pixel][word] = 1'b0;
    end
    scan_next_pixel[half] = 0;
  endfunction

  // Gap start: every window is invalidated
  function void gap_started();
    ref_ingress.clear_windows();
  endfunction

  // Stopped readouts against their loss reports, at the end of a run. Drops in a stopped
  // readout cannot be told from its discarded counts, so they count as drops only where the
  // test allows drops.
  function void settle_stopped();
    settle_half(0);
    settle_half(1);
    for (int pixel = 0; pixel < int'(cfg.Pixels); pixel++) begin
      longint rest = owed[pixel] - stopped_reported[pixel];
      if (rest < 0)
        fail($sformatf("invariant 1: pixel %0d has loss reports of %0d from stopped readouts, but only %0d events were left undelivered",
                       pixel, stopped_reported[pixel], owed[pixel]));
      else if (rest > 0 && !allow_drops)
        fail($sformatf("invariant 1: pixel %0d lost %0d of the %0d events its stopped readouts did not deliver (loss reports %0d)",
                       pixel, rest, owed[pixel], stopped_reported[pixel]));
      else drops[pixel] += rest;
      owed[pixel] = 0;
      stopped_reported[pixel] = 0;
    end
  endfunction

  // One word on the scan channel
  function void scan_word(scan_word_t word);
    int half = word.half;
    int pixel = word.pixel;
    int unsigned counter_max = (1 << cfg.CounterBits) - 1;
    if (pixel >= cfg.Pixels) begin
      fail($sformatf("scan: pixel %0d beyond the build", pixel));
      return;
    end
    if (int'(word.word) != scan_words[half][pixel]) begin
      if (!allow_partial_scan)
        fail($sformatf("scan: half %0d pixel %0d word %0d, expected word %0d", half, pixel,
                       word.word, scan_words[half][pixel]));
      partial_sum[half][pixel] += scan_sum[half][pixel];
      scan_words[half][pixel] = 0;
      scan_sum[half][pixel] = 0;
      scan_clip[half][pixel] = 0;
      scan_clean_clip[half][pixel] = 0;
      scan_model_clip[half][pixel] = 0;
      scan_error[half][pixel] = 0;
      // A word out of sequence is still delivered, so its counters count
      if (word.word != 0) begin
        for (int counter = 0; counter < CountersPerWord; counter++) begin
          counted[pixel] += word.count[counter] & counter_max;
          partial_sum[half][pixel] += word.count[counter] & counter_max;
        end
        return;
      end
    end
    if (scan_words[half][pixel] == 0 && pixel != scan_next_pixel[half] && !allow_partial_scan)
      fail($sformatf("scan: half %0d pixel %0d out of order, expected %0d", half, pixel,
                     scan_next_pixel[half]));
    for (int counter = 0; counter < CountersPerWord; counter++) begin
      int unsigned value = word.count[counter] & counter_max;
      scan_counts[half][pixel][word.word * CountersPerWord + counter] = value;
      scan_sum[half][pixel] += value;
      counted[pixel] += value;
    end
    scan_clip[half][pixel] += word.clip;
    // A word the scan reads with an uncorrectable error keeps its clip count out of the
    // pixel's clip sum
    if (!spoiled[half][pixel][word.word % 64]) begin
      longint expected_clip = model_clip(half, pixel, int'(word.word) % 64);
      scan_clean_clip[half][pixel] += word.clip;
      scan_model_clip[half][pixel] += expected_clip;
      if (check_trusted_loss && longint'(word.clip) != expected_clip)
        fail($sformatf("scan: half %0d pixel %0d word %0d read clean with clip count %0d, its events give %0d",
                       half, pixel, word.word, word.clip, expected_clip));
    end
    scan_error[half][pixel] |= word.error;
    scan_words[half][pixel]++;
    if (word.last != (scan_words[half][pixel] == words_per_pixel))
      fail($sformatf("scan: half %0d pixel %0d word %0d has last=%0d", half, pixel, word.word,
                     word.last));
    if (scan_words[half][pixel] == words_per_pixel) pixel_scanned(half, pixel);
  endfunction

  // Invariant 1 per pixel and half: accepted = counts + clipped + dropped
  function void pixel_scanned(int half, int pixel);
    longint lost = pending[half][pixel] - scan_sum[half][pixel] - scan_clip[half][pixel];
    scanned_pixels++;
    // A pixel flagged by an uncorrectable error carries no trusted counts
    if (scan_error[half][pixel]) flagged_pixels++;
    if (scan_error[half][pixel]) lost = 0;
    else if (lost < 0)
      fail($sformatf("invariant 1: half %0d pixel %0d holds %0d counts and %0d clipped, but only %0d events were accepted",
                     half, pixel, scan_sum[half][pixel], scan_clip[half][pixel],
                     pending[half][pixel]));
    else if (lost > 0 && !allow_drops)
      fail($sformatf("invariant 1: half %0d pixel %0d lost %0d of %0d accepted events", half,
                     pixel, lost, pending[half][pixel]));
    if (half == 0) begin
      if (!coarse_drops.exists(frames.frame)) begin
        coarse_drops[frames.frame] = 0;
        coarse_accepted[frames.frame] = 0;
        coarse_clips[frames.frame] = 0;
      end
      coarse_drops[frames.frame] += (lost > 0) ? lost : 0;
      coarse_clips[frames.frame] += scan_clip[half][pixel];
      coarse_accepted[frames.frame] += pending[half][pixel];
    end
    half_clips[half][pixel] += scan_clip[half][pixel];
    drops[pixel] += (lost > 0) ? lost : 0;
    clip_expected[pixel].push_back(scan_clean_clip[half][pixel]);
    flagged_rest[pixel].push_back(scan_error[half][pixel] ?
                                  pending[half][pixel] - scan_sum[half][pixel] : NotFlagged);
    trusted_clip[pixel] += scan_model_clip[half][pixel];
    pending[half][pixel] = 0;
    scan_done_cycle[half][pixel] = tb_cycle;
    for (int word = 0; word < 64; word++) begin
      word_hits[half][pixel][word] = 0;
      spoiled[half][pixel][word] = 1'b0;
    end
    for (int index = 0; index < 256; index++) counter_hits[half][pixel][index] = 0;
    if (half == 0) begin
      coarse_hist[pixel] = new[cfg.CoarseBins];
      for (int bin = 0; bin < cfg.CoarseBins; bin++) coarse_hist[pixel][bin] = scan_counts[0][pixel][bin];
      coarse_error[pixel] = scan_error[0][pixel];
      coarse_fresh[pixel] = 1;
    end else begin
      fine_hist[pixel] = new[2 * cfg.FineBins];
      for (int bin = 0; bin < 2 * cfg.FineBins; bin++) fine_hist[pixel][bin] = scan_counts[1][pixel][bin];
      fine_error[pixel] = scan_error[1][pixel];
      fine_fresh[pixel] = 1;
    end
    scan_words[half][pixel] = 0;
    scan_sum[half][pixel] = 0;
    scan_clip[half][pixel] = 0;
    scan_clean_clip[half][pixel] = 0;
    scan_model_clip[half][pixel] = 0;
    scan_error[half][pixel] = 0;
    scan_next_pixel[half] = (pixel + 1) % cfg.Pixels;
  endfunction

`ifdef BMB_GATE
  // A gate-level run has no scan channel, so each half is taken from the events the reference
  // ingress accepted into it, with counters that saturate as the design's do, and the peak
  // search of the model places the windows. An event the design loses without counting it
  // shows up only where it changes a record.
  function void model_scan(int half);
    int unsigned counter_max = (1 << cfg.CounterBits) - 1;
    for (int pixel = 0; pixel < int'(cfg.Pixels); pixel++) begin
      for (int bin = 0; bin < int'(words_per_pixel * CountersPerWord); bin++) begin
        int unsigned hits = counter_hits[half][pixel][bin];
        int unsigned count = (hits > counter_max) ? counter_max : hits;
        scan_counts[half][pixel][bin] = count;
        scan_sum[half][pixel] += count;
        counted[pixel] += count;
        scan_clip[half][pixel] += hits - count;
      end
      scan_clean_clip[half][pixel] = scan_clip[half][pixel];
      scan_model_clip[half][pixel] = scan_clip[half][pixel];
      clip_reported[pixel] += scan_clip[half][pixel];
      pixel_scanned(half, pixel);
      void'(clip_expected[pixel].pop_back());
      void'(flagged_rest[pixel].pop_back());
      if (half == 0) begin
        ctx_t entry = bmb_ref_pkg::ref_peak(cfg, shadow, coarse_hist[pixel], 1'b0,
                                            PixelBits'(pixel), TagBits'(frames.frame));
        ref_ingress.write_window(entry);
        ctx_store[frames.frame * PixelsMax + pixel] = entry;
        if (entry.win_valid != 0) ctx_windows++;
        coarse_fresh[pixel] = 0;
      end
    end
  endfunction
`endif

  function void clip_report(clip_rpt_t report);
    int pixel = report.pixel;
    longint expected;
    longint rest;
    if (pixel >= int'(cfg.Pixels)) begin
      fail($sformatf("loss report for pixel %0d beyond the build", pixel));
      return;
    end
    clip_reported[pixel] += report.count;
    // A stopped readout reports the pixels it did not deliver in full
    if (clip_expected[pixel].size() == 0) begin
      stopped_reported[pixel] += report.count;
      stopped_reports++;
      return;
    end
    expected = clip_expected[pixel].pop_front();
    rest = flagged_rest[pixel].pop_front();
    if (report.count != expected)
      fail($sformatf("clip report: pixel %0d count %0d, its words held %0d", pixel, report.count,
                     expected));
    // The events of a flagged scan that neither its counters nor its report hold were in a
    // word read with an error
    if (rest != NotFlagged) excluded[pixel] += rest - longint'(report.count);
  endfunction

  // Invariant 2: the window comes from this pixel's coarse histogram of this frame
  function void context_entry(ctx_t entry);
    int pixel = entry.pixel;
    ctx_t expected;
    if (pixel >= cfg.Pixels) begin
      fail($sformatf("ctx: pixel %0d beyond the build", pixel));
      return;
    end
    ref_ingress.write_window(entry);
    ctx_store[frames.frame * PixelsMax + pixel] = entry;
    if (scan_done_cycle[0][pixel] != 0 && tb_cycle - scan_done_cycle[0][pixel] > peak_gap_max)
      peak_gap_max = tb_cycle - scan_done_cycle[0][pixel];
    if (entry.win_valid != 0) ctx_windows++;
    if (entry.cause == CauseDeadline) return;
    // A search given up by its watchdog puts out no window (Interface specification,
    // Aborted frames and watchdogs)
    if (entry.cause == CauseWatchdog) begin
      ctx_t expected = bmb_ref_pkg::ref_watchdog_ctx(pixel, entry.tag);
      watchdog_ctx++;
      coarse_fresh[pixel] = 0;
      if (entry != expected || entry.tag != TagBits'(frames.frame))
        fail($sformatf("ctx: pixel %0d frame %0d given up by the watchdog %h, model %h", pixel,
                       frames.frame, entry, expected));
      return;
    end
    if (!coarse_fresh[pixel]) begin
      fail($sformatf("invariant 2: ctx of pixel %0d with no coarse histogram scanned this frame",
                     pixel));
      return;
    end
    coarse_fresh[pixel] = 0;
    expected = expected_ctx(pixel);
    if (expected.win_valid != entry.win_valid || expected.base != entry.base ||
        expected.ambient != entry.ambient || expected.cause != entry.cause ||
        expected.saturated != entry.saturated)
      fail($sformatf("invariant 2: pixel %0d frame %0d ctx valid %b base %0d/%0d ambient %0d cause %0d sat %0d, model valid %b base %0d/%0d ambient %0d cause %0d sat %0d",
                     pixel, frames.frame, entry.win_valid, entry.base[0], entry.base[1],
                     entry.ambient, entry.cause, entry.saturated, expected.win_valid,
                     expected.base[0], expected.base[1], expected.ambient, expected.cause,
                     expected.saturated));
    ctx_checked++;
  endfunction

  function ctx_t expected_ctx(int pixel);
    int unsigned counts[] = coarse_hist[pixel];
    return bmb_ref_pkg::ref_peak(cfg, shadow, counts, coarse_error[pixel], PixelBits'(pixel));
  endfunction

  // Invariant 3 on the estimator output, before the ring
  function void result(rec_body_t body);
    int frame = body.frame;
    int pixel = body.pixel;
    rec_body_t expected;
    res_count++;
    res_queue.push_back(body);
    res_cause[body.status.cause]++;
    if (body.status.cause == CauseSequence) begin
      if (!sequence_records.exists(frame)) sequence_records[frame] = 0;
      sequence_records[frame]++;
    end
    if (body.status.cause == CauseDeadline) begin
      if (!deadline_records.exists(frame)) deadline_records[frame] = 0;
      deadline_records[frame]++;
    end
    if (!frame_records.exists(frame)) begin
      frame_records[frame] = 0;
      degraded_records[frame] = 0;
    end
    frame_records[frame]++;
    if (body.status.degraded) degraded_records[frame]++;
    if (!next_pixel.exists(frame)) begin
      next_pixel[frame] = 0;
      frame_timestamp[frame] = body.timestamp;
    end
    if (pixel != next_pixel[frame])
      fail($sformatf("record: frame %0d pixel %0d out of order, expected %0d", frame, pixel,
                     next_pixel[frame]));
    next_pixel[frame] = pixel + 1;
    if (body.timestamp != frame_timestamp[frame])
      fail($sformatf("record: frame %0d pixel %0d timestamp %0d, pixel 0 had %0d", frame, pixel,
                     body.timestamp, frame_timestamp[frame]));
    if (expect_no_cause && body.status.cause != CauseNone)
      fail($sformatf("record: frame %0d pixel %0d has cause %0d", frame, pixel,
                     body.status.cause));
    last_record_cycle[frame] = tb_cycle;
    if (scan_done_cycle[1][pixel] != 0 && tb_cycle - scan_done_cycle[1][pixel] > fine_gap_max)
      fine_gap_max = tb_cycle - scan_done_cycle[1][pixel];
    begin
      int cause = int'(body.status.cause);
      longint counts[8];
      if (cause_records.exists(frame)) counts = cause_records[frame];
      else counts = '{default: 0};
      counts[cause] = counts[cause] + 1;
      cause_records[frame] = counts;
    end
    if (pixel == 0) check_frame_timestamp(frame, body.timestamp);
    if (body.status.cause == CauseSequence) begin
      sequence_record(body, frame, pixel);
      return;
    end
    if (frames.was_aborted(frame))
      fail($sformatf("record: frame %0d pixel %0d of an aborted frame has cause %0d", frame,
                     pixel, body.status.cause));
    if (ctx_store.exists(frame * PixelsMax + pixel) &&
        ctx_store[frame * PixelsMax + pixel].cause == CauseWatchdog &&
        body.status.cause != CauseWatchdog)
      fail($sformatf("record: frame %0d pixel %0d has cause %0d after a search watchdog", frame,
                     pixel, body.status.cause));
    if (body.status.cause == CauseWatchdog) begin
      watchdog_records++;
      if (!ctx_store.exists(frame * PixelsMax + pixel) ||
          ctx_store[frame * PixelsMax + pixel].cause != CauseWatchdog)
        fine_watchdogs++;
      fine_fresh[pixel] = 0;
      check_cause_record(body, frame, pixel);
      return;
    end
    if (body.status.cause == CauseDeadline) begin
      fine_fresh[pixel] = 0;
      if (check_deadline_records) check_cause_record(body, frame, pixel);
      return;
    end
    if (!fine_fresh[pixel] || !ctx_store.exists(frame * PixelsMax + pixel)) begin
      fail($sformatf("record: frame %0d pixel %0d without its fine histogram or context", frame,
                     pixel));
      return;
    end
    fine_fresh[pixel] = 0;
    expected = expected_body(body, frame, pixel);
    if (expected != body)
      fail($sformatf("invariant 3: frame %0d pixel %0d record %h, model %h", frame, pixel, body,
                     expected));
    if (case_file != 0) write_case(body, frame, pixel);
    res_checked++;
  endfunction

  function rec_body_t expected_body(rec_body_t body, int frame, int pixel);
    frame_info_t info;
    ctx_t entry = ctx_store[frame * PixelsMax + pixel];
    win_entry_t window = '{tag: entry.tag, win_valid: entry.win_valid, base: entry.base};
    int unsigned counts[] = fine_hist[pixel];
    info.frame = FrameBits'(frame);
    info.timestamp = body.timestamp;
    info.degraded = frame_degraded(frame);
    return bmb_ref_pkg::ref_fine(cfg, shadow, counts, fine_error[pixel], entry, window, info);
  endfunction

  function bit frame_degraded(int frame);
    return frames.degraded_of.exists(frame) ? frames.degraded_of[frame] : frames.degraded;
  endfunction

  // Records with cause sequence belong to aborted frames and follow every record of the
  // estimations that were under way (Interface specification, Aborted frames and watchdogs)
  function void sequence_record(rec_body_t body, int frame, int pixel);
    sequence_checked++;
    if (!frames.was_aborted(frame)) begin
      fail($sformatf("record: frame %0d pixel %0d has cause sequence, the frame was not aborted",
                     frame, pixel));
      return;
    end
    if (pixel == 0) begin
      foreach (frames.done_frames[index]) begin
        int done = frames.done_frames[index];
        if (frames.start_cycle.exists(done) && frames.start_cycle.exists(frame) &&
            frames.start_cycle[done] < frames.start_cycle[frame] && next_pixel.exists(done) &&
            next_pixel[done] != int'(cfg.Pixels))
          fail($sformatf("record: aborted frame %0d starts its records while frame %0d has %0d of %0d",
                         frame, done, next_pixel[done], cfg.Pixels));
      end
    end
    check_cause_record(body, frame, pixel);
  endfunction

  function void check_cause_record(rec_body_t body, int frame, int pixel);
    frame_info_t info = '0;
    rec_body_t expected;
    info.frame = FrameBits'(frame);
    info.timestamp = frame_timestamp.exists(frame) ? frame_timestamp[frame] : body.timestamp;
    info.degraded = frame_degraded(frame);
    expected = bmb_ref_pkg::ref_cause_record(pixel, info, cause_e'(body.status.cause));
    if (expected != body)
      fail($sformatf("record: frame %0d pixel %0d cause %0d record %h, model %h", frame, pixel,
                     body.status.cause, body, expected));
  endfunction

  // The timestamp counts cycles from the end of reset divided by TS_PRESCALE + 1. The
  // testbench places the frame's first marker within a few cycles of the block's own edge, so
  // a marker that falls within eight cycles of a tick may take either value.
  function void check_frame_timestamp(int frame, bit [TsBits-1:0] timestamp);
    longint unsigned start;
    int segment;
    longint unsigned period;
    longint unsigned ticks_low;
    longint unsigned ticks_high;
    bit [TsBits-1:0] offset;
    if (!check_timestamps || !frames.start_cycle.exists(frame)) return;
    start = frames.start_cycle[frame];
    segment = ts_segment_cycle.size() - 1;
    while (segment > 0 && ts_segment_cycle[segment] > start) segment--;
    if (segment < 0 || start < ts_segment_cycle[segment] + 8) return;
    period = ts_segment_period[segment];
    ticks_low = ts_segment_ticks[segment] + (start - ts_segment_cycle[segment] - 8) / period;
    ticks_high = ts_segment_ticks[segment] + (start - ts_segment_cycle[segment] + 8) / period
                 + longint'(segment);
    if (ticks_low >= longint'(segment)) ticks_low -= longint'(segment);
    else ticks_low = 0;
    offset = TsBits'(timestamp - TsBits'(ticks_low));
    timestamps_checked++;
    if (longint'(offset) > ticks_high - ticks_low)
      fail($sformatf("record: frame %0d timestamp %0d, its first marker came %0d cycles after reset (prescale %0d)",
                     frame, timestamp, start - ts_origin, shadow.ts_prescale));
  endfunction

  // Every aborted frame has exactly one record with cause sequence per pixel, and no other
  function int unsigned check_abort_records();
    int unsigned bad = 0;
    foreach (frames.aborted_frames[index]) begin
      int frame = frames.aborted_frames[index];
      longint count = cause_records.exists(frame) ? cause_records[frame][CauseSequence] : 0;
      longint others = 0;
      if (cause_records.exists(frame))
        for (int cause = 0; cause < 8; cause++)
          if (cause != CauseSequence) others += cause_records[frame][cause];
      $display("FIGURE aborted frame %0d: %0d records with cause sequence, %0d others", frame,
               count, others);
      if (count != cfg.Pixels || others != 0) begin
        fail($sformatf("aborted frame %0d: %0d records with cause sequence and %0d others, expected %0d and 0",
                       frame, count, others, cfg.Pixels));
        bad++;
      end
    end
    return bad;
  endfunction

  // Pixel line and record line in the fine estimator's case and record file formats
  function void write_case(rec_body_t body, int frame, int pixel);
    ctx_t entry = ctx_store[frame * PixelsMax + pixel];
    logic signed [15:0] offset = shadow.offset[pixel];
    string line;
    line = $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d", pixel, entry.ambient, entry.cause,
                     entry.saturated, entry.win_valid[0], entry.win_valid[1], entry.base[0],
                     entry.base[1], offset);
    foreach (fine_hist[pixel][bin]) line = {line, $sformatf(" %0d", fine_hist[pixel][bin])};
    $fdisplay(case_file, "%s", line);
    $fdisplay(case_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              body.pixel, body.frame, body.timestamp, body.status.degraded,
              body.status.saturated, body.status.cause, body.ret[0].valid, body.ret[0].merged,
              body.ret[0].range_mm, body.ret[0].intensity, body.ret[0].confidence,
              body.ret[1].valid, body.ret[1].merged, body.ret[1].range_mm,
              body.ret[1].intensity, body.ret[1].confidence);
  endfunction

  // Ring side of invariant 3: every beat with an OKAY response, in slot order
  function void ring_beat(tb_beat_t beat);
    record_t record = beat.data;
    int unsigned slots = 1 << shadow.ring_log2size;
    bit [AxiAddrBits-1:0] expected_addr =
        shadow.ring_base + AxiAddrBits'((int'(ring_pointer) % slots) * 16);
    int frame = record.body.frame;
    int pixel = record.body.pixel;
`ifdef BMB_GATE
    // Records reach the model only here, each in the order the ring has it
    result(record.body);
`endif
    ring_records++;
    ring_store[frame * PixelsMax + pixel] = record;
    // A burst of the ring before a re-enable has slots of that ring
    if (beat.old_ring) old_ring_records++;
    else begin
      if (beat.addr != expected_addr)
        fail($sformatf("ring: record %0d written at 0x%08h, slot address 0x%08h", ring_pointer,
                       beat.addr, expected_addr));
      ring_pointer++;
    end
    if (record.check != tb_crc8(record.body))
      fail($sformatf("ring: record at 0x%08h has check 0x%02h, body gives 0x%02h", beat.addr,
                     record.check, tb_crc8(record.body)));
    if (record.check != bmb_ref_pkg::ref_check(record.body))
      fail($sformatf("ring: record at 0x%08h check differs from the reference model",
                     beat.addr));
    if (ring_next_pixel.exists(frame) && pixel < ring_next_pixel[frame])
      fail($sformatf("ring: frame %0d pixel %0d repeated or out of order", frame, pixel));
    ring_next_pixel[frame] = pixel + 1;
    while (res_queue.size() > 0 && res_queue[0] != record.body) begin
      void'(res_queue.pop_front());
      ring_skipped++;
    end
    if (res_queue.size() == 0) fail($sformatf("ring: record at 0x%08h was never produced", beat.addr));
    else void'(res_queue.pop_front());
  endfunction

  // Shadow of the runtime configuration, kept from what the testbench wrote
  function void shadow_reset();
    shadow = '0;
    shadow.peak_k = 8'h50;
    shadow.taps = 32'h0001_0201;
    shadow.fine_k = 8'h30;
    shadow.fine_scale = 16'(bmb_ref_pkg::ref_fine_scale_reset(cfg));
    shadow.fine_span = 4;
    shadow.seq_limit = 64;
    shadow.ts_prescale = 4499;
    shadow.watchdog_cycles = 1000000;
    shadow.ring_log2size = 4;
    shadow.coarse_shots = 400;
    shadow.gap_shots = 20;
    shadow.fine_shots = 1200;
    shadow.window_ticks = 1 << TimeBits;
    window_ticks = 1 << TimeBits;
    frames.coarse_shots = 400;
    frames.gap_shots = 20;
    frames.fine_shots = 1200;
    frames.seq_limit = 64;
  endfunction

  function void shadow_update(string name, bit [31:0] value, int index);
    case (name)
      "COARSE_SHOTS": begin
        shadow.coarse_shots = value[15:0];
        frames.coarse_shots = value[15:0];
      end
      "GAP_SHOTS": begin
        shadow.gap_shots = value[15:0];
        frames.gap_shots = value[15:0];
      end
      "FINE_SHOTS": begin
        shadow.fine_shots = value[15:0];
        frames.fine_shots = value[15:0];
      end
      "SEQ_LIMIT": begin
        shadow.seq_limit = value[15:0];
        frames.seq_limit = value[15:0];
      end
      "PEAK_K": shadow.peak_k = value[7:0];
      "TAPS": shadow.taps = value;
      "WINDOW_TICKS": begin
        shadow.window_ticks = value[TimeBits:0];
        window_ticks = value[TimeBits:0];
      end
      "TS_PRESCALE": shadow.ts_prescale = value[15:0];
      "MARKER_TIMEOUT": shadow.marker_timeout = value[23:0];
      "FINE_K": shadow.fine_k = value[7:0];
      "FINE_SCALE": shadow.fine_scale = value[15:0];
      "FINE_SPAN": shadow.fine_span = value[3:0];
      "WALK": shadow.walk[index] = value[15:0];
      "OFFSET": shadow.offset[index] = value[15:0];
      "RING_BASE": shadow.ring_base = value;
      "RING_SIZE": shadow.ring_log2size = value[4:0];
      "RING_LEVEL": shadow.ring_level = value[RingPtrBits-1:0];
      "RING_RPTR": shadow.ring_rptr = value[RingPtrBits-1:0];
      "WATCHDOG": shadow.watchdog_cycles = value[23:0];
      default: ;
    endcase
  endfunction
endclass

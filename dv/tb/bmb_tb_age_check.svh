// Third invariant: no record leaves the block, on the ring or through the table, without a
// valid check code inside its age limit

class bmb_tb_age_check;
  bmb_cfg_t cfg;
  bmb_tb_table table_model;

  // Bursts offered on AW, with the ticks of the earliest cycle their records can have been
  // committed (32 cycles before the offer)
  longint offer_cycle[$];
  longint offer_tick[$];
  int unsigned offer_beats[$];
  longint pending_cycle;
  longint pending_tick;
  bit pending_valid;
  // W beats of the offered AW sent before its handshake
  int unsigned pending_beats;

  longint beats;
  longint entries;
  longint worst_ring_age_margin = -1;
  longint worst_table_age_margin = -1;
  longint violations;
  int unsigned max_shown = 20;

  function new(bmb_cfg_t cfg, bmb_tb_table table_model);
    this.cfg = cfg;
    this.table_model = table_model;
    table_model.age_check = this;
  endfunction

  function void violation(string text);
    violations++;
    if (violations <= max_shown)
      $display("TB ERROR: invariant 3: %s (cycle %0d)", text, tb_cycle);
  endfunction

  function void reset();
    offer_cycle.delete();
    offer_tick.delete();
    offer_beats.delete();
    pending_valid = 1'b0;
    pending_beats = 0;
  endfunction

  // AWVALID rises for a new burst (it stays high until AWREADY)
  function void aw_offered(longint cycle);
    pending_valid = 1'b1;
    pending_beats = 0;
    pending_cycle = cycle;
    pending_tick = table_model.ts.at(cycle - 32) - table_model.ts.slack();
  endfunction

  function void aw_taken(int unsigned beats_in_burst);
    if (!pending_valid) begin
      violation("AW handshake without an offer");
      return;
    end
    if (beats_in_burst > pending_beats) begin
      offer_cycle.push_back(pending_cycle);
      offer_tick.push_back(pending_tick);
      offer_beats.push_back(beats_in_burst - pending_beats);
    end
    pending_valid = 1'b0;
    pending_beats = 0;
  endfunction

  // One W beat. W never runs ahead of its AW's offer, but may come before the AW handshake
  // (Result store, Bursts).
  function void w_beat(bit [AxiDataBits-1:0] data);
    record_t full = data;
    longint cycle;
    longint tick;
    longint margin;
    beats++;
    if (offer_cycle.size() == 0 && pending_valid) begin
      cycle = pending_cycle;
      tick = pending_tick;
      pending_beats++;
    end else if (offer_cycle.size() == 0) begin
      violation($sformatf("W beat of pixel %0d ahead of its AW", full.body.pixel));
      cycle = tb_cycle;
      tick = table_model.ts.at(tb_cycle) - table_model.ts.slack();
    end else begin
      cycle = offer_cycle[0];
      tick = offer_tick[0];
      offer_beats[0]--;
      if (offer_beats[0] == 0) begin
        void'(offer_cycle.pop_front());
        void'(offer_tick.pop_front());
        void'(offer_beats.pop_front());
      end
    end
    margin = check_record("ring", full, tick);
    if (margin >= 0 && (worst_ring_age_margin < 0 || margin < worst_ring_age_margin))
      worst_ring_age_margin = margin;
    table_model.record_sent(full);
  endfunction

  // A whole LG entry read as data, judged at its word-0 read
  function void table_entry(int pixel, bit [127:0] record, longint setup);
    record_t full = record;
    longint tick = table_model.ts.at(setup) - table_model.ts.slack();
    longint margin;
    entries++;
    margin = check_record($sformatf("LG[%0d]", pixel), full, tick);
    if (margin >= 0 && (worst_table_age_margin < 0 || margin < worst_table_age_margin))
      worst_table_age_margin = margin;
  endfunction

  // Check code, known frame, age at the earliest possible commit or read, and no mark.
  // Returns the margin to MAX_AGE in ticks, or -1 after a violation.
  function longint check_record(string where, record_t full, longint tick_low);
    longint frame_tick;
    int offset;
    int id = table_model.key(full.body.frame, full.body.pixel);
    longint age;
    longint limit;
    if (full.check != tb_crc8(full.body)) begin
      violation($sformatf("%s: record of pixel %0d frame %0d has check 0x%02h, body gives 0x%02h",
                          where, full.body.pixel, full.body.frame, full.check, tb_crc8(full.body)));
      return -1;
    end
    if (int'(full.body.pixel) >= int'(cfg.Pixels)) begin
      violation($sformatf("%s: record of pixel %0d beyond the build", where, full.body.pixel));
      return -1;
    end
    if (!table_model.unwrap(full.body.frame, full.body.timestamp, frame_tick, offset)) begin
      violation($sformatf("%s: record of pixel %0d names frame %0d, which never started", where,
                          full.body.pixel, full.body.frame));
      return -1;
    end
    // The estimator's output time bounds the commit from below as well
    if (table_model.produced_cycle.exists(id)) begin
      longint produced_low = table_model.produced_now[id] - table_model.ts.slack();
      if (produced_low > tick_low) tick_low = produced_low;
      if (table_model.produced_stale[id]) begin
        violation($sformatf("%s: record of pixel %0d frame %0d left although its frame was marked stale",
                            where, full.body.pixel, full.body.frame));
        return -1;
      end
    end
    age = tick_low - frame_tick;
    limit = table_model.max_age[full.body.pixel];
    if (age > limit) begin
      violation($sformatf("%s: record of pixel %0d frame %0d is at least %0d ticks old, MAX_AGE %0d",
                          where, full.body.pixel, full.body.frame, age, limit));
      return -1;
    end
    return limit - age;
  endfunction
endclass

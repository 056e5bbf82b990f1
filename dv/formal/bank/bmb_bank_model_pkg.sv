// Word model of the bank proofs: saturating counters, overflow into a saturating clip count
package bmb_bank_model_pkg;
  import bmb_pkg::*;

  // Two pixels of eight words, so four rows per bank, and 6-bit counters
  function automatic bmb_cfg_t formal_cfg();
    bmb_cfg_t cfg;
    cfg = CfgSmall;
    cfg.Pixels = 2;
    cfg.CoarseBins = 32;
    cfg.FineBins = 16;
    cfg.CounterBits = 6;
    return cfg;
  endfunction

  localparam bmb_cfg_t Cfg = formal_cfg();
  localparam int unsigned RowBits = row_bits(Cfg);
  localparam int unsigned DataBits = data_bits(Cfg);
  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned ClipLsb = CountersPerWord * CounterBits;
  localparam int unsigned PendBits = 7;
  localparam int unsigned OverBits = PendBits + 3;
  localparam int unsigned TotalBits = ClipBits + 4;
  localparam int unsigned SumBits = PendBits + 4;
  localparam logic [PendBits:0] CounterMax = (PendBits + 1)'((1 << CounterBits) - 1);
  localparam logic [ClipBits-1:0] ClipMax = '1;
  // Largest increment per counter for which the lemmas are proved
  localparam logic [PendBits-1:0] IncLimit = PendBits'((1 << (PendBits - 1)) - 1);

  typedef logic [DataBits-1:0] word_t;
  typedef logic [CountersPerWord-1:0][PendBits-1:0] pend_t;
  typedef logic [OverBits-1:0] over_t;

  function automatic pend_t pend_sum(pend_t a, pend_t b);
    pend_t sum;
    for (int c = 0; c < CountersPerWord; c++) begin
      sum[c] = a[c] + b[c];
    end
    return sum;
  endfunction

  function automatic pend_t pend_diff(pend_t a, pend_t b);
    pend_t diff;
    for (int c = 0; c < CountersPerWord; c++) begin
      diff[c] = a[c] - b[c];
    end
    return diff;
  endfunction

  function automatic logic pend_small(pend_t a);
    logic fits;
    fits = 1'b1;
    for (int c = 0; c < CountersPerWord; c++) begin
      fits &= a[c] <= IncLimit;
    end
    return fits;
  endfunction

  // At most the increments of one lane, as the shadow takes them in a cycle
  function automatic logic pend_lane(pend_t a);
    logic fits;
    fits = 1'b1;
    for (int c = 0; c < CountersPerWord; c++) begin
      fits &= a[c] <= PendBits'(2);
    end
    return fits;
  endfunction

  // What saturation of the counters throws away
  function automatic over_t overflow(word_t word, pend_t inc);
    logic [PendBits:0] sum;
    over_t over;
    over = '0;
    for (int c = 0; c < CountersPerWord; c++) begin
      sum = (PendBits + 1)'(word[c*CounterBits+:CounterBits]) + (PendBits + 1)'(inc[c]);
      if (sum > CounterMax) begin
        over = over + OverBits'(sum - CounterMax);
      end
    end
    return over;
  endfunction

  function automatic logic [ClipBits-1:0] clip_add(logic [ClipBits-1:0] clip, over_t over);
    logic [ClipBits:0] sum;
    sum = (ClipBits + 1)'(clip) + (ClipBits + 1)'(over);
    return sum[ClipBits] ? ClipMax : sum[ClipBits-1:0];
  endfunction

  function automatic word_t model_add(word_t word, pend_t inc);
    word_t result;
    logic [PendBits:0] sum;
    for (int c = 0; c < CountersPerWord; c++) begin
      sum = (PendBits + 1)'(word[c*CounterBits+:CounterBits]) + (PendBits + 1)'(inc[c]);
      result[c*CounterBits+:CounterBits] = (sum > CounterMax) ? CounterMax[CounterBits-1:0]
          : sum[CounterBits-1:0];
    end
    result[ClipLsb+:ClipBits] = clip_add(word[ClipLsb+:ClipBits], overflow(word, inc));
    return result;
  endfunction

  // Sums of the four counters and of four increments, narrow, and the totals built on them
  function automatic logic [SumBits-1:0] counter_sum(word_t word);
    return SumBits'(word[0+:CounterBits]) + SumBits'(word[CounterBits+:CounterBits])
        + SumBits'(word[2*CounterBits+:CounterBits]) + SumBits'(word[3*CounterBits+:CounterBits]);
  endfunction

  function automatic logic [SumBits-1:0] inc_sum(pend_t inc);
    return SumBits'(inc[0]) + SumBits'(inc[1]) + SumBits'(inc[2]) + SumBits'(inc[3]);
  endfunction

  function automatic logic [TotalBits-1:0] word_total(word_t word);
    return TotalBits'(word[ClipLsb+:ClipBits]) + TotalBits'(counter_sum(word));
  endfunction

  function automatic logic [TotalBits-1:0] pushed_add(logic [TotalBits-1:0] total, pend_t inc);
    return total + TotalBits'(inc_sum(inc));
  endfunction

  function automatic logic clip_full(word_t word);
    return word[ClipLsb+:ClipBits] == ClipMax;
  endfunction


  // Two adds in turn equal one add of the sum. Split in two parts, the counters with their
  // overflow and the clip count, because a solver finds each part quickly and the whole
  // statement not at all.
  function automatic logic [OverBits:0] over_sum(over_t first, over_t second);
    return (OverBits + 1)'(first) + (OverBits + 1)'(second);
  endfunction

  function automatic logic lemma_counters(word_t word, pend_t first, pend_t second);
    word_t once;
    word_t twice;
    word_t joint;
    once = model_add(word, first);
    twice = model_add(once, second);
    joint = model_add(word, pend_sum(first, second));
    return (twice[ClipLsb-1:0] == joint[ClipLsb-1:0])
        && (over_sum(overflow(word, first), overflow(once, second))
            == (OverBits + 1)'(overflow(word, pend_sum(first, second))));
  endfunction

  function automatic logic lemma_clip(logic [ClipBits-1:0] clip, over_t first, over_t second,
                                      over_t joint);
    return (over_sum(first, second) != (OverBits + 1)'(joint))
        || (clip_add(clip_add(clip, first), second) == clip_add(clip, joint));
  endfunction

  // Two adds in turn equal one add of the sum, with the word after the first add and the sum
  // given as operands, so that an instance takes the terms of the harness as they are
  function automatic logic lemma_step(word_t word, pend_t first, pend_t second, word_t middle,
                                      pend_t joint);
    return (middle != model_add(word, first)) || (joint != pend_sum(first, second))
        || (model_add(middle, second) == model_add(word, joint));
  endfunction

  function automatic logic lemma_zero(word_t word, pend_t inc);
    return (inc != '0) || (model_add(word, inc) == word);
  endfunction

  // What the counters lose to saturation and what they gain add up to the increments
  function automatic logic lemma_narrow(word_t word, pend_t inc);
    return counter_sum(model_add(word, inc)) + SumBits'(overflow(word, inc))
        == counter_sum(word) + inc_sum(inc);
  endfunction

  // A full clip count stays full, and below it an add raises the total by the increments
  function automatic logic lemma_total(word_t word, pend_t inc, logic [TotalBits-1:0] total);
    word_t sum;
    sum = model_add(word, inc);
    return (!clip_full(word) || clip_full(sum))
        && ((word_total(word) != total) || clip_full(sum)
            || (word_total(sum) == pushed_add(total, inc)));
  endfunction

endpackage

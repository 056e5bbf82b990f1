// Expected histogram words of the accumulator testbench

class accum_sb;
  typedef struct {
    int unsigned count[CountersPerWord];
    int unsigned clip;
  } word_t;

  int unsigned counter_max;
  int unsigned clip_max;

  // Missing keys are zero words
  word_t words[int];
  // Words holding an uncorrectable error that only the scan will read
  bit scan_bad[int];
  // What the scan must deliver for some of those words, counters and clip as read
  word_t scan_read[int];
  bit error_bit[2][PixelsMax];

  function new(int unsigned counter_bits);
    counter_max = (1 << counter_bits) - 1;
    clip_max = (1 << ClipBits) - 1;
  endfunction

  static function int key(bit half, int pixel, int word);
    return (int'(half) << 13) | (pixel << 6) | word;
  endfunction

  function word_t get(bit half, int pixel, int word);
    word_t zero;
    foreach (zero.count[c]) zero.count[c] = 0;
    zero.clip = 0;
    if (words.exists(key(half, pixel, word))) return words[key(half, pixel, word)];
    return zero;
  endfunction

  function void set(bit half, int pixel, int word, word_t value);
    words[key(half, pixel, word)] = value;
  endfunction

  // One increment, saturating, with the lost part in the clip count
  function void add(bit half, int pixel, int word, int counter);
    word_t value = get(half, pixel, word);
    if (value.count[counter] < counter_max) begin
      value.count[counter]++;
    end else if (value.clip < clip_max) begin
      value.clip++;
    end
    set(half, pixel, word, value);
  endfunction

  function void zero(bit half, int pixel, int word);
    words.delete(key(half, pixel, word));
    scan_bad.delete(key(half, pixel, word));
    scan_read.delete(key(half, pixel, word));
  endfunction

  function void clear_half(bit half, int pixels, int words_per_pixel);
    for (int pixel = 0; pixel < pixels; pixel++) begin
      for (int word = 0; word < words_per_pixel; word++) begin
        zero(half, pixel, word);
      end
      error_bit[half][pixel] = 0;
    end
  endfunction

  function bit is_scan_bad(bit half, int pixel, int word);
    return scan_bad.exists(key(half, pixel, word));
  endfunction

  function int unsigned total(bit half, int pixels, int words_per_pixel);
    int unsigned sum = 0;
    for (int pixel = 0; pixel < pixels; pixel++) begin
      for (int word = 0; word < words_per_pixel; word++) begin
        word_t value = get(half, pixel, word);
        foreach (value.count[c]) sum += value.count[c];
      end
    end
    return sum;
  endfunction
endclass

// SPAD and TDC model, structured streams and shot markers

typedef struct {
  bit [PixelBits-1:0] pixel;
  bit [TimeBits-1:0]  time_tick;
  bit                 bad_parity;
} tb_event_t;

typedef enum int {
  StreamOff,
  StreamPhysics,
  StreamUniform,
  StreamOneBin,
  StreamPixelBin,
  StreamPixelSweep,
  StreamStride,
  StreamPeriodic,
  StreamSunlight,
  StreamRetro,
  StreamBankConflict
} stream_e;

function automatic string stream_name(stream_e stream);
  case (stream)
    StreamOff: return "off";
    StreamPhysics: return "physics";
    StreamUniform: return "uniform";
    StreamOneBin: return "one_bin";
    StreamPixelBin: return "every_pixel_one_bin";
    StreamPixelSweep: return "one_pixel_all_bins";
    StreamStride: return "stride";
    StreamPeriodic: return "periodic";
    StreamSunlight: return "sunlight";
    StreamRetro: return "retroreflector";
    StreamBankConflict: return "one_bank";
    default: return "unknown";
  endcase
endfunction

// Uniform real in [0, 1)
function automatic real urand_real();
  return real'($urandom) / 4294967296.0;
endfunction

function automatic real gauss();
  real u1 = 1.0 - urand_real();
  real u2 = urand_real();
  return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
endfunction

function automatic int unsigned poisson(real mean);
  real limit;
  real product;
  int unsigned count;
  if (mean <= 0.0) return 0;
  if (mean > 30.0) begin
    int value = int'(mean + $sqrt(mean) * gauss() + 0.5);
    return (value < 0) ? 0 : value;
  end
  limit = $exp(-mean);
  product = urand_real();
  count = 0;
  while (product > limit) begin
    count++;
    product *= urand_real();
  end
  return count;
endfunction

// Bank of a histogram word as the accumulator places it (Accumulator, bank hash)
function automatic int unsigned tb_bank_of(int unsigned pixel, int unsigned word);
  bit [2:0] low = 3'(word);
  bit [2:0] group = 3'(word >> 3);
  return int'(low ^ bank_hash(PixelBits'(pixel), group));
endfunction

class bmb_tb_target;
  real center_tick;
  real photons;
endclass

class bmb_tb_spad;
  stream_e stream = StreamOff;
  int unsigned pixels;
  int unsigned coarse_bins;
  int unsigned window_ticks = 1 << TimeBits;
  int unsigned shot_cycles = 1125;

  // Physics: ambient, targets, pulse shape, dead time
  real ambient_per_tick[PixelsMax];
  bmb_tb_target targets[PixelsMax][$];
  real sigma_ticks = 2.4;
  real pulse_taps[$];
  int unsigned dead_ticks = 80;
  real ticks_per_cycle = 2.222 / 0.125;

  // Structured streams
  int unsigned fixed_pixel = 5;
  int unsigned fixed_time = 1000;
  int unsigned stride = 1;
  real retro_share = 0.75;
  bit retro_fill;
  int unsigned step;
  int unsigned conflict_bank = 0;
  int unsigned conflict_list[$];

  // Faults
  real bad_parity_rate = 0.0;
  real bad_pixel_rate = 0.0;
  real bad_time_rate = 0.0;

  tb_event_t pending[$];
  int unsigned generated;
  int unsigned overrun;

  function new(int unsigned pixels, int unsigned coarse_bins);
    this.pixels = pixels;
    this.coarse_bins = coarse_bins;
    foreach (ambient_per_tick[pixel]) ambient_per_tick[pixel] = 0.0;
  endfunction

  function void clear_targets();
    foreach (targets[pixel]) targets[pixel].delete();
  endfunction

  function void add_target(int unsigned pixel, real center_tick, real photons);
    bmb_tb_target target = new;
    target.center_tick = center_tick;
    target.photons = photons;
    targets[pixel].push_back(target);
  endfunction

  function int unsigned bin_ticks();
    return (1 << TimeBits) / coarse_bins;
  endfunction

  function int unsigned coarse_words();
    return coarse_bins / CountersPerWord;
  endfunction

  // One return photon, Gaussian or drawn from the tap list at one-tick spacing
  function real pulse_sample(real center);
    real total = 0.0;
    real pick;
    if (pulse_taps.size() == 0) return center + sigma_ticks * gauss();
    foreach (pulse_taps[tap]) total += pulse_taps[tap];
    pick = urand_real() * total;
    foreach (pulse_taps[tap]) begin
      pick -= pulse_taps[tap];
      if (pick < 0.0) return center + real'(tap) - real'(pulse_taps.size()) / 2.0 + urand_real();
    end
    return center;
  endfunction

  // Photons of one shot through the dead time of each pixel, merged in time order
  function void start_shot();
    real shot_photons[$];
    int detections[$];
    pending.delete();
    step = 0;
    if (stream != StreamPhysics) return;
    for (int unsigned pixel = 0; pixel < pixels; pixel++) begin
      int unsigned count;
      real last_detection = -1.0e9;
      shot_photons.delete();
      count = poisson(ambient_per_tick[pixel] * real'(window_ticks));
      repeat (count) shot_photons.push_back(urand_real() * real'(window_ticks));
      foreach (targets[pixel][index]) begin
        count = poisson(targets[pixel][index].photons);
        repeat (count) shot_photons.push_back(pulse_sample(targets[pixel][index].center_tick));
      end
      shot_photons.sort();
      foreach (shot_photons[index]) begin
        real arrival = shot_photons[index];
        if (arrival < 0.0 || arrival >= real'(window_ticks)) continue;
        if (arrival - last_detection < real'(dead_ticks)) continue;
        last_detection = arrival;
        detections.push_back(int'($floor(arrival)) * 256 + int'(pixel));
      end
    end
    detections.sort();
    foreach (detections[index]) begin
      tb_event_t event_item;
      event_item.pixel = PixelBits'(detections[index] % 256);
      event_item.time_tick = TimeBits'(detections[index] / 256);
      event_item.bad_parity = 1'b0;
      pending.push_back(event_item);
    end
    generated += pending.size();
  endfunction

  function tb_event_t stream_event();
    tb_event_t event_item;
    int unsigned word;
    event_item.bad_parity = 1'b0;
    case (stream)
      StreamUniform: begin
        event_item.pixel = PixelBits'($urandom_range(pixels - 1));
        event_item.time_tick = TimeBits'($urandom_range(window_ticks - 1));
      end
      StreamOneBin: begin
        event_item.pixel = PixelBits'(fixed_pixel);
        event_item.time_tick = TimeBits'(fixed_time);
      end
      StreamPixelBin: begin
        event_item.pixel = PixelBits'(step % pixels);
        event_item.time_tick = TimeBits'(fixed_time);
      end
      StreamPixelSweep: begin
        event_item.pixel = PixelBits'(fixed_pixel);
        event_item.time_tick = TimeBits'((step % coarse_bins) * bin_ticks());
      end
      StreamStride: begin
        word = (step * stride) % coarse_words();
        event_item.pixel = PixelBits'(fixed_pixel);
        event_item.time_tick = TimeBits'((word * CountersPerWord + step % CountersPerWord) * bin_ticks());
      end
      StreamPeriodic: begin
        int unsigned pixel = step % pixels;
        int unsigned bin = (pixel * 37 + 11) % coarse_bins;
        event_item.pixel = PixelBits'(pixel);
        event_item.time_tick = TimeBits'(bin * bin_ticks() + $urandom_range(bin_ticks() - 1));
      end
      StreamSunlight: begin
        // First-photon bias: arrival times thin out exponentially over the window
        real arrival = -$ln(1.0 - urand_real()) * real'(window_ticks) / 3.0;
        if (arrival >= real'(window_ticks)) arrival = urand_real() * real'(window_ticks);
        event_item.pixel = PixelBits'($urandom_range(pixels - 1));
        event_item.time_tick = TimeBits'(int'($floor(arrival)));
      end
      StreamRetro: begin
        if (urand_real() < retro_share) begin
          event_item.pixel = PixelBits'(fixed_pixel);
          event_item.time_tick = TimeBits'(fixed_time);
        end else begin
          event_item.pixel = PixelBits'($urandom_range(pixels - 1));
          event_item.time_tick = TimeBits'($urandom_range(window_ticks - 1));
        end
      end
      StreamBankConflict: begin
        int unsigned entry = conflict_list[step % conflict_list.size()];
        event_item.pixel = PixelBits'(entry / 256);
        event_item.time_tick = TimeBits'((entry % 256) * CountersPerWord * bin_ticks());
      end
      default: begin
        event_item.pixel = '0;
        event_item.time_tick = '0;
      end
    endcase
    step++;
    if (window_ticks < (1 << TimeBits) && stream != StreamPhysics)
      event_item.time_tick = TimeBits'(event_item.time_tick % window_ticks);
    return event_item;
  endfunction

  // Words of many pixels that all map to one bank, in an order that never repeats a word
  // within 64 entries, so neither the lane merge nor the write-back hold can absorb them
  function void build_conflict_list();
    conflict_list.delete();
    for (int unsigned pixel = 0; pixel < pixels; pixel++) begin
      for (int unsigned word = 0; word < coarse_words(); word++) begin
        if (tb_bank_of(pixel, word) == conflict_bank) conflict_list.push_back(pixel * 256 + word);
      end
    end
  endfunction

  function void apply_faults(ref tb_event_t event_item);
    if (bad_parity_rate > 0.0 && urand_real() < bad_parity_rate) event_item.bad_parity = 1'b1;
    if (bad_pixel_rate > 0.0 && urand_real() < bad_pixel_rate)
      event_item.pixel = PixelBits'($urandom_range(PixelsMax - 1, pixels));
    if (bad_time_rate > 0.0 && window_ticks < (1 << TimeBits) && urand_real() < bad_time_rate)
      event_item.time_tick = TimeBits'($urandom_range((1 << TimeBits) - 1, window_ticks));
  endfunction

  // Events for one cycle of the shot; the physics stream holds each event until its time
  function int unsigned next_cycle(int unsigned cycle_in_shot, output tb_event_t lane_event[Lanes]);
    int unsigned count = 0;
    if (stream == StreamOff) return 0;
    if (stream == StreamPhysics) begin
      while (count < Lanes && pending.size() > 0 &&
             real'(pending[0].time_tick) <= real'(cycle_in_shot) * ticks_per_cycle) begin
        lane_event[count] = pending.pop_front();
        apply_faults(lane_event[count]);
        count++;
      end
      // A retroreflector on top of the scene takes every free lane slot
      while (retro_fill && count < Lanes) begin
        lane_event[count].pixel = PixelBits'(fixed_pixel);
        lane_event[count].time_tick = TimeBits'(fixed_time);
        lane_event[count].bad_parity = 1'b0;
        count++;
      end
      return count;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_event[lane] = stream_event();
      apply_faults(lane_event[lane]);
    end
    generated += Lanes;
    return Lanes;
  endfunction

  // Events of the shot still queued when its next marker comes are discarded here
  function void end_shot();
    overrun += pending.size();
    pending.delete();
  endfunction
endclass

class bmb_tb_marker;
  int unsigned period = 1125;
  bit [SeqBits-1:0] seq = 16'h1234;
  int unsigned lose_next;
  bit corrupt_next;
  bit jump_pending;
  int jump_delta;
  bit running;
  int unsigned sent;

  // Returns 1 when a marker goes out in this cycle
  function bit emit(output bit [SeqBits-1:0] out_seq, output bit out_parity);
    bit [SeqBits-1:0] value;
    // jump_delta is the difference to the previous marker's sequence (0 repeats it)
    if (jump_pending) begin
      seq = SeqBits'(int'(seq) - 1 + jump_delta);
      jump_pending = 1'b0;
    end
    value = seq;
    seq++;
    if (lose_next > 0) begin
      lose_next--;
      return 1'b0;
    end
    out_seq = value;
    out_parity = ^value;
    if (corrupt_next) begin
      out_parity = ~out_parity;
      corrupt_next = 1'b0;
    end
    sent++;
    return 1'b1;
  endfunction
endclass

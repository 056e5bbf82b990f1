// Unit testbench of bmb_fine: replays a case file frame by frame and writes the records
module tb_fine;
  import bmb_pkg::*;

  parameter int unsigned Build = 0;
  localparam bmb_cfg_t Cfg = build_cfg(Build);
  localparam int unsigned Pixels = Cfg.Pixels;
  localparam int unsigned Bins = Cfg.FineBins;
  localparam int unsigned WindowWords = Bins / CountersPerWord;
  localparam int unsigned FineWords = 2 * WindowWords;
  localparam int unsigned HeaderFields = 5 + WalkEntries + 1;
  localparam int unsigned PixelFields = 9;
  localparam int unsigned FrameBudget = 450000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned EccWord = 5;
  localparam int unsigned LateWords = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT
  ctrl_t                       ctrl;
  logic                        ctx_valid;
  ctx_t                        ctx;
  logic        [PixelBits-1:0] win_pixel;
  win_entry_t                  win;
  logic                        start;
  frame_info_t                 frame_info;
  logic                        deadline;
  logic                        late;
  logic                        watchdog;
  logic                        busy;
  logic                        progress;
  logic        [   TsBits-1:0] timestamp;
  logic                        ts_sweep;
  logic        [PixelBits-1:0] ctx_rd_pixel;
  logic                        scan_valid;
  scan_word_t                  scan;
  logic                        scan_ready;
  logic                        res_valid;
  res_t                        res_word;
  rec_body_t                   res;
  ctx_t                        ctx_rd;
  logic                        res_ready;

  bmb_fine #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctrl_i        (ctrl),
      .ctx_valid_i   (ctx_valid),
      .ctx_i         (ctx),
      .win_pixel_o   (win_pixel),
      .win_i         (win),
      .start_i       (start),
      .frame_i       (frame_info),
      .deadline_i    (deadline),
      .late_i        (late),
      .watchdog_i    (watchdog),
      .busy_o        (busy),
      .progress_o    (progress),
      .timestamp_i   (timestamp),
      .ts_sweep_i    (ts_sweep),
      .ctx_rd_pixel_i(ctx_rd_pixel),
      .ctx_rd_o      (ctx_rd),
      .scan_valid_i  (scan_valid),
      .scan_i        (scan),
      .scan_ready_o  (scan_ready),
      .res_valid_o   (res_valid),
      .res_o         (res_word),
      .res_ready_i   (res_ready)
  );

  assign res = res_word.body;

  // Stale mark of the running frame: set by a sweep at an age of 16,384 ticks or more, and
  // visible already in the sweep cycle
  logic        marked = 1'b0;
  logic        sweep_marks;
  logic [15:0] age;

  assign age = timestamp - frame_info.timestamp;
  assign sweep_marks = ts_sweep && (age >= 16'(StaleTicks));

  always @(posedge clk) begin
    if (start) begin
      marked <= 1'b0;
    end else if (sweep_marks) begin
      marked <= 1'b1;
    end
  end

  // Frame contents from the case file
  int         header   [HeaderFields];
  int         ambient  [      Pixels];
  int         cause    [      Pixels];
  int         saturated[      Pixels];
  int         win_valid[      Pixels] [     2];
  int         base     [      Pixels] [     2];
  int         offset   [      Pixels];
  int         counts   [      Pixels] [2*Bins];
  win_entry_t win_table[      Pixels];

  always_comb begin
    win = '0;
    if (int'(win_pixel) < Pixels) begin
      win = win_table[win_pixel];
    end
  end

  // Run controls
  typedef int int_queue_t[$];
  int cases_fd;
  int records_fd;
  int ecc_line = -1;
  int deadline_after = -1;
  int ready_percent = 70;
  int gap_percent = 20;
  int frame_index = 0;
  int records_seen;
  bit deadline_sent;
  // Set at the edge that takes the late pulse, after which every record is late
  bit late_taken;

  always @(posedge clk) begin
    if (start) begin
      late_taken <= 1'b0;
    end else if (late && busy) begin
      late_taken <= 1'b1;
    end
  end
  int cycle;
  int frame_start_cycle;
  int worst_frame_cycles = 0;
  int worst_scan_stall = 0;
  int scan_stall;
  int errors = 0;

  // Aborted frame ahead of the case frames, watchdog pulses and the wrap sweep in one frame
  localparam int unsigned AbortFrame = 4095;
  localparam int unsigned AbortTimestamp = 12345;
  bit abort_first;
  int watchdog_after[$];
  int watchdog_pixels[$];
  int watchdog_records;
  int sweep_after = -1;
  int sweep_cycle;
  bit sweep_sent;
  int stale_records;
  int quiet_cycles;
  int worst_quiet = 0;

  // Watchdog bursts and give-ups on a multiplier result, with the given-up pixels written to
  // given_up_fd as case lines
  int burst_after[$];
  int mul_after[$];
  int given_up_fd;
  int given_up[int];
  int scan_pixel;
  int loaded_pixel;
  int give_up_behind = 0;
  int burst_behind_most = 0;
  int give_up_mul = 0;
  int scan_after_end = 0;
  bit frame_running;
  bit planned_give_ups;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int_queue_t parse_list(string list);
    int_queue_t values;
    int start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        values.push_back(list.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
    return values;
  endfunction

  function automatic bit read_int(output int value);
    int code;
    code = $fscanf(cases_fd, "%d", value);
    return code == 1;
  endfunction

  function automatic bit read_frame();
    int value;
    for (int p = 0; p < Pixels; p++) begin
      if (!read_int(value)) begin
        return 1'b0;
      end
      if (value != p) begin
        $fatal(1, "case file: pixel %0d found where %0d was expected", value, p);
      end
      void'(read_int(ambient[p]));
      void'(read_int(cause[p]));
      void'(read_int(saturated[p]));
      void'(read_int(win_valid[p][0]));
      void'(read_int(win_valid[p][1]));
      void'(read_int(base[p][0]));
      void'(read_int(base[p][1]));
      if (!read_int(offset[p])) begin
        $fatal(1, "case file: pixel line %0d is cut short", p);
      end
      for (int i = 0; i < 2 * Bins; i++) begin
        if (!read_int(counts[p][i])) begin
          $fatal(1, "case file: pixel line %0d is cut short", p);
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic load_context();
    for (int p = 0; p < Pixels; p++) begin
      ctrl.offset[p] = 16'(offset[p]);
      win_table[p] = '0;
      win_table[p].win_valid = {1'(win_valid[p][1]), 1'(win_valid[p][0])};
      win_table[p].base[0] = TimeBits'(base[p][0]);
      win_table[p].base[1] = TimeBits'(base[p][1]);
      @(posedge clk);
      ctx_valid <= 1'b1;
      ctx <= '0;
      ctx.pixel <= PixelBits'(p);
      ctx.ambient <= AmbientBits'(ambient[p]);
      ctx.cause <= cause_e'(cause[p]);
      ctx.saturated <= 1'(saturated[p]);
      ctx.win_valid <= win_table[p].win_valid;
      ctx.base <= win_table[p].base;
    end
    @(posedge clk);
    ctx_valid <= 1'b0;
    check_context();
  endtask

  // The context window answers one cycle after the pixel is presented
  task automatic check_context();
    for (int p = 0; p < PixelsMax; p++) begin
      ctx_t expected = '0;
      expected.pixel = PixelBits'(p);
      if (p < Pixels) begin
        expected.win_valid = win_table[p].win_valid;
        expected.ambient = AmbientBits'(ambient[p]);
        expected.cause = cause_e'(cause[p]);
        expected.saturated = 1'(saturated[p]);
      end
      ctx_rd_pixel <= PixelBits'(p);
      @(posedge clk);
      @(posedge clk);
      if (ctx_rd !== expected) begin
        $error("context window of pixel %0d reads %h, expected %h", p, ctx_rd, expected);
        errors++;
      end
    end
  endtask

  task automatic drive_scan(int line_base);
    int late = 0;
    bit taken;
    for (int p = 0; p < Pixels; p++) begin
      scan_pixel = p;
      for (int w = 0; w < FineWords; w++) begin
        int window = w / WindowWords;
        int first_bin = 4 * (w % WindowWords);
        if (deadline_sent) begin
          if (late >= LateWords) begin
            scan_valid <= 1'b0;
            return;
          end
          late++;
        end
        while ($urandom_range(
            99
        ) < gap_percent) begin
          scan_valid <= 1'b0;
          @(posedge clk);
        end
        scan_valid <= 1'b1;
        scan <= '0;
        scan.half <= 1'b1;
        scan.pixel <= PixelBits'(p);
        scan.word <= WordMaxBits'(w);
        scan.last <= (w == FineWords - 1);
        scan.error <= (line_base + p == ecc_line) && (w == EccWord);
        scan.clip <= ClipBits'($urandom);
        for (int c = 0; c < CountersPerWord; c++) begin
          scan.count[c] <= CountMaxBits'(counts[p][window*Bins+first_bin+c]);
        end
        // Handshakes are sampled at the falling edge, where every input is settled
        scan_stall = 0;
        do begin
          @(negedge clk);
          taken = scan_ready;
          @(posedge clk);
          if (!taken) begin
            scan_stall++;
          end
        end while (!taken);
        if (scan_stall > worst_scan_stall) begin
          worst_scan_stall = scan_stall;
        end
      end
    end
    scan_pixel = Pixels;
    scan_valid <= 1'b0;
  endtask

  task automatic collect_records();
    int expected_pixel = 0;
    bit planned;
    while (expected_pixel < Pixels) begin
      @(negedge clk);
      if (res_valid && res_ready) begin
        if (res_word.late != late_taken) begin
          $error("frame %0d pixel %0d: late %0d at cycle %0d, expected %0d", frame_index,
                 res.pixel, res_word.late, cycle, late_taken);
          errors++;
        end
        if (res_word.stale != (marked || sweep_marks)) begin
          $error("frame %0d pixel %0d: stale %0d at cycle %0d, expected %0d", frame_index,
                 res.pixel, res_word.stale, cycle, marked || sweep_marks);
          errors++;
        end
        // A context cause of watchdog from the peak search is not a pulse of this frame
        if (res_word.stale) begin
          stale_records++;
        end
        planned = planned_give_ups && frame_index == 0
                && (int'(res.pixel) inside {watchdog_pixels});
        if (res.status.cause == CauseWatchdog
            && (cause[res.pixel] != int'(CauseWatchdog) || planned)) begin
          watchdog_records++;
          if (!(int'(res.pixel) inside {watchdog_pixels})) begin
            $error("frame %0d: watchdog record for pixel %0d, pulses came at pixels %p",
                   frame_index, res.pixel, watchdog_pixels);
            errors++;
          end
          if (res.status.saturated || res.ret != '0) begin
            $error("frame %0d: watchdog record of pixel %0d has flags or returns", frame_index,
                   res.pixel);
            errors++;
          end
        end
        if (int'(res.pixel) != expected_pixel) begin
          $error("frame %0d: record of pixel %0d where %0d was expected", frame_index, res.pixel,
                 expected_pixel);
          errors++;
        end
        $fdisplay(records_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                  res.pixel, res.frame, res.timestamp, res.status.degraded, res.status.saturated,
                  res.status.cause, res.ret[0].valid, res.ret[0].merged, res.ret[0].range_mm,
                  res.ret[0].intensity, res.ret[0].confidence, res.ret[1].valid, res.ret[1].merged,
                  res.ret[1].range_mm, res.ret[1].intensity, res.ret[1].confidence);
        expected_pixel++;
        records_seen++;
        if (expected_pixel == Pixels && scan_pixel < Pixels) begin
          scan_after_end++;
        end
      end
      @(posedge clk);
      res_ready <= ($urandom_range(99) < ready_percent);
    end
  endtask

  // Each pulse gives up the pixel whose record is next: the one not yet accepted, or the one
  // after it when that record already waits in the output register
  task automatic send_watchdogs();
    if (frame_index != 0) begin
      return;
    end
    foreach (watchdog_after[index]) begin
      wait (records_seen >= watchdog_after[index]);
      @(negedge clk);
      watchdog_pixels.push_back(records_seen + ((res_valid && !res_ready) ? 1 : 0));
      @(posedge clk);
      watchdog <= 1'b1;
      @(posedge clk);
      watchdog <= 1'b0;
    end
  endtask

  // Highest pixel whose record has been loaded into the output register in this frame
  always @(negedge clk) begin
    if (start) begin
      loaded_pixel <= -1;
    end else if (res_valid && int'(res.pixel) > loaded_pixel) begin
      loaded_pixel <= int'(res.pixel);
    end
  end

  // One pulse, sampled at the next rising edge. It gives up the lowest pixel whose record has
  // not been loaded after that edge, which is also the one waiting when it merges with an
  // earlier pulse. Returns that pixel, or Pixels when the pulse is ignored.
  task automatic pulse_watchdog(int line_base, output int pixel);
    int fill_pixel;
    watchdog <= 1'b1;
    fill_pixel = scan_pixel;
    @(negedge clk);
    watchdog <= 1'b0;
    pixel = loaded_pixel;
    if (res_valid && int'(res.pixel) > pixel) begin
      pixel = int'(res.pixel);
    end
    pixel++;
    if (pixel < Pixels) begin
      given_up[line_base+pixel] = 1;
      watchdog_pixels.push_back(pixel);
      if (fill_pixel < pixel) begin
        give_up_behind++;
      end
    end
  endtask

  // A burst gives up one pixel after the other, each pulse once the last given-up record is
  // loaded, until three of them came while the scan was still on an earlier pixel or the
  // frame's last pixel is given up
  localparam int unsigned BurstPulses = 10;
  localparam int unsigned BurstBehind = 3;

  task automatic send_burst(int line_base);
    int pixel;
    int behind_start = give_up_behind;
    for (int pulse = 0; pulse < BurstPulses; pulse++) begin
      pulse_watchdog(line_base, pixel);
      if (pixel >= Pixels || pixel == Pixels - 1) begin
        break;
      end
      while (loaded_pixel < pixel) begin
        @(negedge clk);
      end
      if (give_up_behind - behind_start >= BurstBehind) begin
        break;
      end
    end
    if (give_up_behind - behind_start > burst_behind_most) begin
      burst_behind_most = give_up_behind - behind_start;
    end
  endtask

  // Gives up the engine's pixel in a cycle in which a product leaves the multiplier while the
  // next pixel's buffer is full, so the next pixel starts two cycles later. The design's state
  // only times the pulse, and the records are checked as for any other give-up.
  task automatic send_mul_give_up(int line_base);
    int pixel;
    @(negedge clk);
    while (records_seen < Pixels - 2) begin
      if (dut.u_engine.mul_valid && dut.buf_full_q[!dut.eng_buf_q]
          && int'(dut.eng_pixel_q) < Pixels - 1) begin
        pulse_watchdog(line_base, pixel);
        give_up_mul++;
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic send_watchdog_plan(int line_base);
    int burst_index = 0;
    int mul_index = 0;
    if (frame_index != 0) begin
      return;
    end
    while (burst_index < burst_after.size() || mul_index < mul_after.size()) begin
      bit bursts_done = burst_index == burst_after.size();
      if (mul_index < mul_after.size()
          && (bursts_done || mul_after[mul_index] < burst_after[burst_index])) begin
        wait (records_seen >= mul_after[mul_index]);
        send_mul_give_up(line_base);
        mul_index++;
      end else begin
        wait (records_seen >= burst_after[burst_index]);
        @(negedge clk);
        send_burst(line_base);
        burst_index++;
      end
    end
  endtask

  // A sweep at an age of 16,383 ticks leaves the frame alone, one at 16,384 marks it
  task automatic send_sweeps();
    if (frame_index != 1 || sweep_after < 0) begin
      return;
    end
    wait (records_seen >= sweep_after);
    @(posedge clk);
    timestamp <= frame_info.timestamp + TsBits'(StaleTicks - 1);
    ts_sweep  <= 1'b1;
    @(posedge clk);
    ts_sweep <= 1'b0;
    repeat (5) @(posedge clk);
    timestamp <= frame_info.timestamp + TsBits'(StaleTicks);
    ts_sweep  <= 1'b1;
    sweep_cycle = records_seen;
    sweep_sent  = 1'b1;
    @(posedge clk);
    ts_sweep <= 1'b0;
  endtask

  // Sequence records of an aborted frame, checked here against the interface rules
  task automatic run_aborted_frame();
    int expected_pixel = 0;
    @(posedge clk);
    start <= 1'b1;
    frame_info <= '0;
    frame_info.frame <= FrameBits'(AbortFrame);
    frame_info.timestamp <= TsBits'(AbortTimestamp);
    frame_info.degraded <= 1'b1;
    frame_info.aborted <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    frame_info.aborted <= 1'b0;
    while (expected_pixel < Pixels) begin
      @(negedge clk);
      if (scan_ready) begin
        $error("aborted frame: scan_ready_o high");
        errors++;
      end
      if (res_valid && res_ready) begin
        if (int'(res.pixel) != expected_pixel || res.frame != FrameBits'(AbortFrame) ||
            res.timestamp != TsBits'(AbortTimestamp) || !res.status.degraded ||
            res.status.saturated || res.status.cause != CauseSequence || res.ret != '0 ||
            res_word.stale || res_word.late != late_taken) begin
          $error("aborted frame: record %h where pixel %0d with cause sequence was expected",
                 res_word, expected_pixel);
          errors++;
        end
        expected_pixel++;
      end
      @(posedge clk);
      res_ready <= ($urandom_range(99) < ready_percent);
      late <= (expected_pixel == Pixels / 2) && !late_taken;
    end
    res_ready <= 1'b0;
    late <= 1'b0;
    @(posedge clk);
    if (busy) begin
      $error("aborted frame: busy_o still high after the last record");
      errors++;
    end
    $display("tb_fine: aborted frame, %0d records with cause sequence", expected_pixel);
  endtask

  task automatic send_deadline();
    if (frame_index != 0 || deadline_after < 0) begin
      return;
    end
    wait (records_seen >= deadline_after);
    @(posedge clk);
    deadline <= 1'b1;
    deadline_sent = 1'b1;
    @(posedge clk);
    deadline <= 1'b0;
    // The records after the deadline stay plain until the late pulse
    wait (records_seen >= deadline_after + 20);
    @(posedge clk);
    late <= 1'b1;
    @(posedge clk);
    late <= 1'b0;
  endtask

  task automatic run_frame(int line_base);
    load_context();
    repeat (4) @(posedge clk);
    start <= 1'b1;
    frame_info.frame <= FrameBits'(frame_index);
    frame_info.timestamp <= TsBits'(frame_index * 40503);
    frame_info.degraded <= (frame_index % 5 == 3);
    @(posedge clk);
    start <= 1'b0;
    frame_start_cycle = cycle;
    records_seen = 0;
    deadline_sent = 1'b0;
    frame_running = 1'b1;
    fork
      drive_scan(line_base);
      collect_records();
      send_deadline();
      send_watchdogs();
      send_watchdog_plan(line_base);
      send_sweeps();
    join
    frame_running = 1'b0;
    res_ready <= 1'b0;
    @(posedge clk);
    if (busy) begin
      $error("frame %0d: busy_o still high after the last record", frame_index);
      errors++;
    end
    if (cycle - frame_start_cycle > worst_frame_cycles) begin
      worst_frame_cycles = cycle - frame_start_cycle;
    end
  endtask

  // Which way each given-up pixel went: words still arriving, or a full buffer released
  int give_up_filling = 0;
  int give_up_full = 0;

  always @(posedge clk) begin
    if (rst_n && dut.load_watchdog) begin
      if (dut.fill_on_engine) begin
        give_up_filling++;
      end else begin
        give_up_full++;
      end
    end
  end

  // Longest stretch of busy cycles without a progress pulse
  always @(posedge clk) begin
    if (!busy || progress) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles + 1 > worst_quiet) begin
        worst_quiet <= quiet_cycles + 1;
      end
    end
  end

  // Cycle watchdog, also for a scan that is still waiting after the last record
  always @(posedge clk) begin
    if (rst_n && (busy || frame_running) && (cycle - frame_start_cycle > WatchdogCycles)) begin
      $fatal(1, "watchdog: frame %0d not finished after %0d cycles", frame_index, WatchdogCycles);
    end
  end

  initial begin
    string cases_path;
    string records_path;
    string given_up_path;
    int value;
    int line_base = 0;

    if (!$value$plusargs(
            "cases=%s", cases_path
        ) || !$value$plusargs(
            "records=%s", records_path
        )) begin
      $fatal(1, {"usage: +cases=FILE +records=FILE [+ecc_line=N] [+deadline_after=N]",
                 " [+abort_first] [+watchdog_after=N,M] [+burst_after=N,...] [+mul_after=N,...]",
                 " [+given_up=FILE] [+sweep_after=N]"});
    end
    begin
      string list;
      int first;
      int second;
      if ($value$plusargs("watchdog_after=%s", list)) begin
        if ($sscanf(list, "%d,%d", first, second) == 2) begin
          watchdog_after = '{first, second};
        end else if ($sscanf(list, "%d", first) == 1) begin
          watchdog_after = '{first};
        end else begin
          $fatal(1, "+watchdog_after=%s is not one or two numbers", list);
        end
      end
    end
    begin
      string list;
      if ($value$plusargs("burst_after=%s", list)) begin
        burst_after = parse_list(list);
      end
      if ($value$plusargs("mul_after=%s", list)) begin
        mul_after = parse_list(list);
      end
    end
    planned_give_ups = burst_after.size() != 0 || mul_after.size() != 0;
    if (planned_give_ups && watchdog_after.size() != 0) begin
      $fatal(1, "+watchdog_after does not mix with +burst_after or +mul_after");
    end
    abort_first = $test$plusargs("abort_first");
    void'($value$plusargs("sweep_after=%d", sweep_after));
    void'($value$plusargs("ecc_line=%d", ecc_line));
    void'($value$plusargs("deadline_after=%d", deadline_after));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    cases_fd   = $fopen(cases_path, "r");
    records_fd = $fopen(records_path, "w");
    if (cases_fd == 0 || records_fd == 0) begin
      $fatal(1, "cannot open %s or %s", cases_path, records_path);
    end
    given_up_fd = 0;
    if ($value$plusargs("given_up=%s", given_up_path)) begin
      given_up_fd = $fopen(given_up_path, "w");
      if (given_up_fd == 0) begin
        $fatal(1, "cannot open %s", given_up_path);
      end
    end

    for (int i = 0; i < HeaderFields; i++) begin
      if (!read_int(header[i])) begin
        $fatal(1, "case file: header is cut short");
      end
    end
    if (header[0] != int'(Cfg.CounterBits) || header[1] != int'(Bins)
        || header[HeaderFields-1] != int'(Cfg.FineBinTicks)) begin
      $fatal(1, "case file: %0d-bit counters, %0d bins of %0d ticks, build %0d: %0d, %0d, %0d",
             header[0], header[1], header[HeaderFields-1], Build, Cfg.CounterBits, Bins,
             Cfg.FineBinTicks);
    end

    ctrl = '0;
    ctrl.fine_k = 8'(header[2]);
    ctrl.fine_scale = 16'(header[3]);
    ctrl.fine_span = 4'(header[4]);
    for (int i = 0; i < WalkEntries; i++) begin
      ctrl.walk[i] = 16'(header[5+i]);
    end
    ctx_valid = 1'b0;
    ctx = '0;
    start = 1'b0;
    frame_info = '0;
    deadline = 1'b0;
    late = 1'b0;
    watchdog = 1'b0;
    timestamp = '0;
    ts_sweep = 1'b0;
    ctx_rd_pixel = '0;
    quiet_cycles = 0;
    watchdog_records = 0;
    sweep_cycle = -1;
    sweep_sent = 1'b0;
    stale_records = 0;
    scan_valid = 1'b0;
    scan = '0;
    res_ready = 1'b0;
    cycle = 0;
    frame_start_cycle = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (abort_first) begin
      run_aborted_frame();
    end
    while (read_frame()) begin
      run_frame(line_base);
      line_base += Pixels;
      frame_index++;
    end

    $fclose(records_fd);
    $display(
        "tb_fine: build %0d, %0d frames, worst frame %0d cycles, longest scan stall %0d cycles",
        Build, frame_index, worst_frame_cycles, worst_scan_stall);
    $display("tb_fine: longest busy stretch without progress %0d cycles, %0d watchdog records",
             worst_quiet, watchdog_records);
    if (watchdog_after.size() != 0) begin
      $display("tb_fine: given up while its words arrived %0d, with a full buffer %0d",
               give_up_filling, give_up_full);
    end
    if (planned_give_ups) begin
      $display("tb_fine: %0d pixels given up, %0d while the scan was on an earlier pixel",
               given_up.size(), give_up_behind);
      $display("tb_fine: %0d on a multiplier result with the next buffer full, %0d frames ended %s",
               give_up_mul, scan_after_end, "with the scan on a given-up pixel");
      if (watchdog_records != given_up.size()) begin
        $error("%0d watchdog records for %0d given-up pixels", watchdog_records, given_up.size());
        errors++;
      end
      if ((burst_after.size() != 0 && burst_behind_most < 2)
          || give_up_mul != mul_after.size()) begin
        $error("the pulses did not reach the cases they were meant for");
        errors++;
      end
    end else if (watchdog_records != watchdog_after.size()) begin
      $error("%0d watchdog records for %0d pulses", watchdog_records, watchdog_after.size());
      errors++;
    end
    if (given_up_fd != 0) begin
      foreach (given_up[line]) begin
        $fdisplay(given_up_fd, "%0d", line);
      end
      $fclose(given_up_fd);
    end
    if (sweep_after >= 0) begin
      $display("tb_fine: sweep marked the second frame after %0d records, %0d stale records",
               sweep_cycle, stale_records);
      if (!sweep_sent || stale_records == 0) begin
        $error("the sweep never marked a record");
        errors++;
      end
    end else if (stale_records != 0) begin
      $error("%0d stale records without a sweep", stale_records);
      errors++;
    end
    if (frame_index == 0) begin
      $error("case file holds no pixel lines");
      errors++;
    end
    if (deadline_after < 0 && worst_frame_cycles > FrameBudget * Pixels / PixelsMax) begin
      $error("a frame took %0d cycles, over the budget of %0d", worst_frame_cycles,
             FrameBudget * Pixels / PixelsMax);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_fine: %0d errors", errors);
    end
    $display("tb_fine: done");
    $finish;
  end

endmodule

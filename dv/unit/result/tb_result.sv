// Unit testbench of bmb_result: last-good table readout, injection, sweep, record age at commit,
// sweep marks on waiting records, ring errors and the response watchdog. Expected values come
// from the model below, written from the interface and result store documents.

module tb_result
  import bmb_pkg::*;
#(
    parameter int unsigned Build = 0
);

  localparam bmb_cfg_t Cfg = build_cfg(Build);
  localparam int Pixels = int'(Cfg.Pixels);
  localparam int CycleLimit = 2_000_000;
  localparam int WrapWait = (1 << 25) + 100;
  localparam logic [31:0] RingBase = 32'h8000_0000;
  localparam int RingLog2 = 8;

  // Clock, reset and watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   cycle_limit = CycleLimit;

  always #1 clk = ~clk;

  // A mutation run needs only the verdict, so +stop_on_error ends the run at the first error
  bit   stop_on_error = 1'b0;

  initial stop_on_error = $test$plusargs("stop_on_error");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("FAIL: cycle watchdog at %0d cycles", cycle);
      $fatal(1);
    end
    if (stop_on_error && errors != 0) begin
      $display("FAIL: stopped at the first error, cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Device under test
  ctrl_t                            ctrl;
  logic         [       TsBits-1:0] timestamp = '0;
  logic                             ts_sweep = 1'b0;
  logic                             res_valid = 1'b0;
  res_t                             res = '0;
  logic                             res_ready;
  logic         [    AxiIdBits-1:0] awid;
  logic         [  AxiAddrBits-1:0] awaddr;
  logic         [              7:0] awlen;
  logic         [              2:0] awsize;
  logic         [              1:0] awburst;
  logic                             awlock;
  logic         [              3:0] awcache;
  logic         [              2:0] awprot;
  logic         [              3:0] awqos;
  logic                             awvalid;
  logic                             awready = 1'b1;
  logic         [  AxiDataBits-1:0] wdata;
  logic         [AxiDataBits/8-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready = 1'b1;
  logic         [              1:0] bresp = 2'b00;
  logic                             bvalid = 1'b0;
  logic                             bready;
  result_stat_t                     stat;
  logic                             evt_threshold;
  logic                             evt_ring_overflow;
  logic                             evt_result_overflow;
  logic                             evt_ring_error;
  logic                             lg_req_valid = 1'b0;
  lg_req_t                          lg_req = '0;
  logic                             lg_req_ready;
  logic                             lg_rsp_valid;
  lg_rsp_t                          lg_rsp;
  lg_inject_t                       lg_inject = '0;
  logic                             lg_inject_done;
  logic                             evt_table_error;
  logic                             evt_table_corrected;

  bmb_result #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .ctrl_i               (ctrl),
      .timestamp_i          (timestamp),
      .ts_sweep_i           (ts_sweep),
      .res_valid_i          (res_valid),
      .res_i                (res),
      .res_ready_o          (res_ready),
      .m_axi_awid_o         (awid),
      .m_axi_awaddr_o       (awaddr),
      .m_axi_awlen_o        (awlen),
      .m_axi_awsize_o       (awsize),
      .m_axi_awburst_o      (awburst),
      .m_axi_awlock_o       (awlock),
      .m_axi_awcache_o      (awcache),
      .m_axi_awprot_o       (awprot),
      .m_axi_awqos_o        (awqos),
      .m_axi_awvalid_o      (awvalid),
      .m_axi_awready_i      (awready),
      .m_axi_wdata_o        (wdata),
      .m_axi_wstrb_o        (wstrb),
      .m_axi_wlast_o        (wlast),
      .m_axi_wvalid_o       (wvalid),
      .m_axi_wready_i       (wready),
      .m_axi_bid_i          ('0),
      .m_axi_bresp_i        (bresp),
      .m_axi_bvalid_i       (bvalid),
      .m_axi_bready_o       (bready),
      .stat_o               (stat),
      .evt_threshold_o      (evt_threshold),
      .evt_ring_overflow_o  (evt_ring_overflow),
      .evt_result_overflow_o(evt_result_overflow),
      .evt_ring_error_o     (evt_ring_error),
      .lg_req_valid_i       (lg_req_valid),
      .lg_req_i             (lg_req),
      .lg_req_ready_o       (lg_req_ready),
      .lg_rsp_valid_o       (lg_rsp_valid),
      .lg_rsp_o             (lg_rsp),
      .lg_inject_i          (lg_inject),
      .lg_inject_done_o     (lg_inject_done),
      .lg_hold_i            (1'b0),
      .evt_table_error_o    (evt_table_error),
      .evt_table_corrected_o(evt_table_corrected)
  );

  // Reference model
  localparam logic [31:0] WordEmpty = 32'h8000_0001;
  localparam logic [31:0] WordStale = 32'h8000_0002;
  localparam logic [31:0] WordCorrupt = 32'h8000_0003;
  localparam logic [31:0] WordNoSnap = 32'h8000_0004;

  // CRC-8, polynomial 0x2F, init 0xFF, final XOR 0xFF, body bits 119 down to 0
  function automatic logic [7:0] crc8(logic [119:0] body);
    logic [7:0] crc = 8'hFF;
    for (int i = 119; i >= 0; i--) begin
      logic feedback = crc[7] ^ body[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h2F;
    end
    return crc ^ 8'hFF;
  endfunction

  function automatic logic [127:0] full_record(logic [119:0] body);
    return {crc8(body), body};
  endfunction

  // Readout word w of a record: P = {record[127:120], record[112:0]}
  function automatic logic [31:0] model_word(logic [127:0] rec, int w);
    logic [120:0] p = {rec[127:120], rec[112:0]};
    logic [123:0] padded = {3'b0, p};
    return {1'b0, padded[31*w+:31]};
  endfunction

  function automatic logic [119:0] make_body(int pixel, logic [15:0] stamp, int cause);
    logic [119:0] body;
    body = {$urandom, $urandom, $urandom, $urandom};
    body[119:113] = 7'(pixel);
    body[100:85] = stamp;
    body[82:80] = 3'(cause);
    return body;
  endfunction

  // Expected table: valid, stale flop and record
  bit model_valid[PixelsMax];
  bit model_stale[PixelsMax];
  logic [127:0] model_rec[PixelsMax];

  // Word 0 of a fresh read: EMPTY, STALE (mark or age above MAX_AGE), or data
  function automatic logic [31:0] model_word0(int pixel, int w);
    logic [15:0] age;
    if (!model_valid[pixel]) return WordEmpty;
    if (model_stale[pixel]) return WordStale;
    age = timestamp - model_rec[pixel][100:85];
    if (age > 16'(ctrl.max_age[pixel])) return WordStale;
    return model_word(model_rec[pixel], w);
  endfunction

  // Drivers, all on the falling edge
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic send(logic [119:0] body, logic stale = 1'b0);
    res_valid = 1'b1;
    res.body  = body;
    res.stale = stale;
    res.late  = 1'b0;
    while (!res_ready) @(negedge clk);
    @(negedge clk);
    res_valid = 1'b0;
    // Half rate, below the ring's own rate, so that no record meets a full queue
    @(negedge clk);
  endtask

  task automatic lg(lg_op_e op, int pixel, int word, logic [127:0] rec, output logic [31:0] data,
                    output int waited);
    int start = cycle;
    lg_req_valid = 1'b1;
    lg_req.op = op;
    lg_req.pixel = 7'(pixel);
    lg_req.word = 2'(word);
    lg_req.record = rec;
    // The handshake is at the next rising edge, and words 1 to 3 answer in its cycle. The short
    // delay lets the answer settle after the request changed.
    #0.1;
    while (!lg_req_ready) begin
      @(negedge clk);
      #0.1;
    end
    if (lg_rsp_valid) begin
      data   = lg_rsp.data;
      waited = cycle - start;
      @(negedge clk);
      lg_req_valid = 1'b0;
      if (op != LgRead || word == 0) begin
        $display("ERROR %s of word %0d answered in the request cycle", op.name(), word);
        errors++;
      end
      return;
    end
    @(negedge clk);
    lg_req_valid = 1'b0;
    if (op == LgRead && word != 0) begin
      $display("ERROR word %0d not answered in the request cycle", word);
      errors++;
    end
    while (!lg_rsp_valid) @(negedge clk);
    data   = lg_rsp.data;
    waited = cycle - start;
    @(negedge clk);
  endtask

  task automatic check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      $display("ERROR %s: seen 0x%08h expected 0x%08h (cycle %0d)", what, seen, expected, cycle);
      errors++;
    end
  endtask

  int max_read_wait = 0;

  // Read word 0 to 3 and compare with the model (fresh entries only)
  task automatic read_entry(int pixel, logic [31:0] expect_error = '0);
    logic [31:0] data;
    int waited;
    lg(LgRead, pixel, 0, '0, data, waited);
    if (waited > max_read_wait) max_read_wait = waited;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] expected;
      if (w != 0) lg(LgRead, pixel, w, '0, data, waited);
      if (expect_error != '0) expected = expect_error;
      else expected = model_word0(pixel, w);
      check($sformatf("pixel %0d word %0d", pixel, w), data, expected);
    end
  endtask

  // AXI slave: takes AW and W, answers B after b_delay cycles, with one planned error or a held
  // response
  typedef struct {
    logic [31:0] addr;
    int beats;
  } burst_t;

  burst_t aw_queue[$];
  burst_t b_queue[$];
  int b_due[$];
  logic [127:0] written_data[$];
  logic [31:0] written_addr[$];
  int b_delay = 2;
  int w_count = 0;
  logic [31:0] error_at = '1;
  logic [1:0] error_resp = 2'b10;
  bit b_hold = 1'b0;
  int b_accepted = 0;
  int aw_count = 0;
  int w_early = 0;
  bit aw_waits_for_w = 1'b0;
  bit w_waits_for_aw = 1'b0;
  int last_wlast_cycle = 0;

  // Sampled and driven on the falling edge, so each handshake is seen as it was at the rising edge
  always @(negedge clk) begin
    if (rst_n) begin
      // Slaves that wait on the other channel: AWREADY only while WVALID is high, and WREADY
      // only while an AW is offered or accepted and still has beats to come
      if (aw_waits_for_w) awready = wvalid;
      if (w_waits_for_aw) wready = awvalid || aw_queue.size() != 0;

      if (awvalid && awready) begin
        aw_count++;
        // A burst whose beats were all taken before its AW goes straight to the response
        if (w_early != 0) begin
          b_queue.push_back('{addr: awaddr, beats: int'(awlen) + 1});
          b_due.push_back(cycle + b_delay);
          w_early--;
        end else begin
          aw_queue.push_back('{addr: awaddr, beats: int'(awlen) + 1});
        end
        if (int'(awaddr[11:0]) + (int'(awlen) + 1) * 16 > 4096) begin
          $display("ERROR burst crosses 4 KB at 0x%08h", awaddr);
          errors++;
        end
      end
      // The burst on W is the oldest accepted one, or else the AW on offer
      if (wvalid && wready) begin
        if (aw_queue.size() == 0 && (!awvalid || awready || w_early != 0)) begin
          $display("ERROR W beat before its AW was offered");
          errors++;
        end else begin
          burst_t on_w;
          on_w = (aw_queue.size() != 0) ? aw_queue[0]
              : '{addr: awaddr, beats: int'(awlen) + 1};
          written_data.push_back(wdata);
          written_addr.push_back(on_w.addr + 32'(16 * w_count));
          w_count++;
          if (wlast != (w_count == on_w.beats)) begin
            $display("ERROR WLAST on beat %0d of %0d", w_count, on_w.beats);
            errors++;
          end
          if (wlast) begin
            last_wlast_cycle = cycle;
            if (aw_queue.size() != 0) begin
              b_queue.push_back(aw_queue.pop_front());
              b_due.push_back(cycle + b_delay);
            end else begin
              w_early++;
            end
            w_count = 0;
          end
        end
      end
      if (bvalid && bready) begin
        bvalid = 1'b0;
        b_accepted++;
      end else if (!bvalid && !b_hold && b_queue.size() != 0 && cycle >= b_due[0]) begin
        bvalid = 1'b1;
        bresp  = (b_queue[0].addr == error_at) ? error_resp : 2'b00;
        void'(b_queue.pop_front());
        void'(b_due.pop_front());
      end
    end
  end

  // Ring helpers
  int slot_next = 0;
  logic [127:0] ring_expect[$];

  task automatic ring_enable(bit on);
    ctrl.ring_enable = on;
    step(2);
  endtask

  // The host consumes everything
  always @(negedge clk) ctrl.ring_rptr = stat.wptr;

  task automatic wait_quiet(int cycles = 400);
    int quiet = 0;
    while (quiet < cycles) begin
      @(negedge clk);
      if (awvalid || wvalid || bvalid || b_queue.size() != 0) quiet = 0;
      else quiet++;
    end
  endtask

  // Every beat written since the last check, in order, against the expected records
  task automatic check_ring(string what);
    if (written_data.size() != ring_expect.size()) begin
      $display("ERROR %s: %0d records written, expected %0d", what, written_data.size(),
               ring_expect.size());
      errors++;
    end
    for (int i = 0; i < ring_expect.size() && i < written_data.size(); i++) begin
      logic [31:0] addr = RingBase + 32'(16 * ((slot_next + i) % (1 << RingLog2)));
      if (written_addr[i] != addr || written_data[i] !== ring_expect[i]) begin
        $display("ERROR %s: record %0d at 0x%08h is %h, expected %h at 0x%08h", what, i,
                 written_addr[i], written_data[i], ring_expect[i], addr);
        errors++;
      end
    end
    slot_next += ring_expect.size();
    ring_expect.delete();
    written_data.delete();
    written_addr.delete();
  endtask

  // Tests
  int stat_marked_before;
  int read_wait;

  task automatic test_reset_state();
    logic [31:0] data;
    int waited;
    for (int p = 0; p < Pixels; p += 7) begin
      lg(LgRead, p, 1 + p % 3, '0, data, waited);
      check("word 1-3 after reset", data, WordNoSnap);
      read_entry(p);
    end
    lg(LgRead, 3, 0, '0, data, waited);
    lg(LgRead, 4, 2, '0, data, waited);
    check("word 2 of another pixel", data, WordNoSnap);
  endtask

  task automatic test_updates();
    for (int n = 0; n < 3 * Pixels; n++) begin
      int p = $urandom_range(Pixels - 1);
      int cause = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : 0;
      bit stale = $urandom_range(7) == 0;
      logic [119:0] body = make_body(p, timestamp - 16'($urandom_range(100)), cause);
      send(body, stale);
      if (cause == 0 && !stale) begin
        model_valid[p] = 1'b1;
        model_stale[p] = 1'b0;
        model_rec[p]   = full_record(body);
      end
      // A record marked stale is never sent
      if (!stale) ring_expect.push_back(full_record(body));
    end
    step(20);
    for (int p = 0; p < Pixels; p++) read_entry(p);
  endtask

  task automatic test_snapshot();
    logic [31:0] data;
    int waited;
    int p = 1;
    int q = 2;
    lg(LgRead, p, 0, '0, data, waited);
    lg(LgRead, q, 0, '0, data, waited);
    lg(LgRead, p, 1, '0, data, waited);
    check("word 1 of pixel p after word 0 of q", data, WordNoSnap);
    lg(LgRead, q, 3, '0, data, waited);
    check("word 3 of q", data, model_valid[q] ? model_word(model_rec[q], 3) : WordEmpty);
  endtask

  task automatic test_age();
    int p = 5;
    logic [119:0] body = make_body(p, timestamp - 16'd200, 0);
    send(body);
    model_valid[p] = 1'b1;
    model_rec[p]   = full_record(body);
    ring_expect.push_back(full_record(body));
    step(10);
    ctrl.max_age[p] = 14'd200;
    step(2);
    read_entry(p);
    ctrl.max_age[p] = 14'd199;
    step(2);
    read_entry(p, WordStale);
    ctrl.max_age[p] = 14'd16383;
    step(2);
  endtask

  // Writes through LgWrite with an armed injection and reads back
  task automatic inject_and_read(int p, int slice, logic [63:0] flip, logic [6:0] fold_flip,
                                 logic [31:0] expect_error, bit expect_corrected);
    logic [31:0] data;
    int waited;
    int corrected_before = int'(stat.table_corrected);
    int uncorrectable_before = int'(stat.table_uncorrectable);
    logic [119:0] body = make_body(p, timestamp - 16'd3, 0);
    logic [127:0] rec = full_record(body);
    lg_inject.arm = 1'b1;
    lg_inject.pixel = 7'(p);
    lg_inject.slice = 2'(slice);
    lg_inject.flip = flip;
    lg_inject.fold_flip = fold_flip;
    // The pixel field of the written record is ignored
    lg(LgWrite, p, 0, {rec[127:120], 7'(p + 1), rec[112:0]}, data, waited);
    lg_inject.arm  = 1'b0;
    model_valid[p] = 1'b1;
    model_stale[p] = 1'b0;
    model_rec[p]   = rec;
    read_entry(p, expect_error);
    step(4);
    if (expect_corrected && int'(stat.table_corrected) != corrected_before + 1) begin
      $display("ERROR corrected count %0d, expected %0d", stat.table_corrected,
               corrected_before + 1);
      errors++;
    end
    if (expect_error == WordCorrupt && flip != '0 || fold_flip != '0) begin
      if (int'(stat.table_uncorrectable) != uncorrectable_before + 1) begin
        $display("ERROR uncorrectable count %0d, expected %0d", stat.table_uncorrectable,
                 uncorrectable_before + 1);
        errors++;
      end
    end
  endtask

  task automatic test_injection();
    logic [31:0] data;
    int waited;
    for (int n = 0; n < 40; n++) begin
      int p = $urandom_range(Pixels - 1);
      int slice = $urandom_range(2);
      int a = $urandom_range(47);
      int b = (a + $urandom_range(1, 47)) % 48;
      inject_and_read(p, slice, 64'(1) << a, '0, '0, 1'b1);
      inject_and_read(p, slice, (64'(1) << a) | (64'(1) << b), '0, WordCorrupt, 1'b0);
      inject_and_read(p, slice, '0, 7'(1) << $urandom_range(6), WordCorrupt, 1'b0);
    end
    // A wrong check code reads CORRUPT
    begin
      int p = 3;
      logic [119:0] body = make_body(p, timestamp, 0);
      logic [127:0] rec = full_record(body);
      rec[127:120] = rec[127:120] ^ 8'h10;
      lg(LgWrite, p, 0, rec, data, waited);
      read_entry(p, WordCorrupt);
      lg(LgInvalidate, p, 0, '0, data, waited);
      model_valid[p] = 1'b0;
      model_stale[p] = 1'b0;
      read_entry(p);
    end
    // Stuck address bit: pixel 1 reads the row of pixel 0
    begin
      logic [119:0] body0 = make_body(0, timestamp, 0);
      logic [119:0] body1 = make_body(1, timestamp, 0);
      lg(LgWrite, 0, 0, full_record(body0), data, waited);
      lg(LgWrite, 1, 0, full_record(body1), data, waited);
      model_valid[0] = 1'b1;
      model_rec[0]   = full_record(body0);
      model_valid[1] = 1'b1;
      model_rec[1]   = full_record(body1);
      dut.u_table.u_sram.g_col.u_macro[1].stick_addr(0, 1'b0);
      read_entry(0);
      read_entry(1, WordCorrupt);
      dut.u_table.u_sram.g_col.u_macro[1].clear_faults();
      read_entry(1);
    end
  endtask

  task automatic sweep_now();
    ts_sweep = 1'b1;
    step();
    ts_sweep = 1'b0;
  endtask

  task automatic test_sweep();
    logic [31:0] data;
    int waited;
    int sweeps_before = int'(stat.sweeps);
    int marked_before = int'(stat.sweep_marked);
    int expect_marks = 0;
    bit expect_stale[PixelsMax];
    // Ages around the limit at a sweep at 32,768
    timestamp = 16'd32000;
    for (int p = 0; p < Pixels; p++) begin
      int age_at_sweep = (p % 4 == 0) ? 16384 : (p % 4 == 1) ? 16383 : $urandom_range(30000);
      logic [119:0] body = make_body(p, 16'(32768 - age_at_sweep), 0);
      lg(LgWrite, p, 0, full_record(body), data, waited);
      model_valid[p] = 1'b1;
      model_stale[p] = 1'b0;
      model_rec[p] = full_record(body);
      expect_stale[p] = age_at_sweep >= 16384;
    end
    // One entry the sweep cannot correct, one it can
    lg_inject.arm = 1'b1;
    lg_inject.pixel = 7'(1);
    lg_inject.slice = 2'd2;
    lg_inject.flip = 64'h3;
    lg_inject.fold_flip = '0;
    lg(LgWrite, 1, 0, model_rec[1], data, waited);
    lg_inject.arm   = 1'b0;
    expect_stale[1] = 1'b1;
    foreach (expect_stale[p]) if (p < Pixels && expect_stale[p]) expect_marks++;
    timestamp = 16'd32768;
    ctrl.max_age = '1;
    sweep_now();
    // A read of word 0 during the sweep waits for it
    lg(LgRead, Pixels - 1, 0, '0, data, read_wait);
    if (read_wait > max_read_wait) max_read_wait = read_wait;
    step(10);
    if (int'(stat.sweeps) != sweeps_before + 1) begin
      $display("ERROR sweeps %0d", stat.sweeps);
      errors++;
    end
    if (int'(stat.sweep_marked) != marked_before + expect_marks) begin
      $display("ERROR sweep_marked %0d expected %0d", int'(stat.sweep_marked) - marked_before,
               expect_marks);
      errors++;
    end
    // Much later the ages have wrapped, and only the marks tell
    for (int p = 0; p < Pixels; p++) model_stale[p] = expect_stale[p];
    timestamp = 16'd32768 + 16'd49152 + 16'd10;
    for (int p = 0; p < Pixels; p++) read_entry(p);
    // An update clears the mark
    begin
      logic [119:0] body = make_body(0, timestamp, 0);
      send(body);
      ring_expect.push_back(full_record(body));
      model_rec[0]   = full_record(body);
      model_stale[0] = 1'b0;
      step(10);
      read_entry(0);
    end
  endtask

  // Records waiting at the ring are marked by the sweep and dropped at commit
  task automatic test_queue_marks();
    int dropped_before = int'(stat.dropped_age);
    int marked_before = int'(stat.sweep_marked);
    int sent_before = int'(stat.sent);
    awready   = 1'b0;
    timestamp = 16'd100;
    // The first record's burst closes on its timer and its AW stalls, so no burst can open
    for (int n = 0; n < 20; n++) begin
      logic [119:0] body = make_body(n % Pixels, 16'd100 - 16'(n % 2), 1);
      send(body);
      if (n == 0) begin
        ring_expect.push_back(full_record(body));
        step(40);
      end
    end
    step(5);
    timestamp = 16'd100 + 16'd16384;
    // The timestamp falls back at once, so a record that reaches the commit point in the mark
    // cycle without its mark would pass the age check
    sweep_now();
    timestamp = 16'd105;
    step(Pixels + 10);
    awready = 1'b1;
    wait_quiet();
    if (int'(stat.dropped_age) != dropped_before + 19) begin
      $display("ERROR dropped_age %0d expected 19", int'(stat.dropped_age) - dropped_before);
      errors++;
    end
    if (int'(stat.sweep_marked) < marked_before + 19) begin
      $display("ERROR sweep_marked %0d expected at least 19",
               int'(stat.sweep_marked) - marked_before);
      errors++;
    end
    if (int'(stat.sent) != sent_before + 1) begin
      $display("ERROR sent %0d expected 1", int'(stat.sent) - sent_before);
      errors++;
    end
  endtask

  // Behind a stalled AW the queue fills and the estimator is held with nothing dropped. The
  // held record then turns late, as at a deadline, and must be taken at once and dropped.
  task automatic test_backpressure();
    int fifo_before = int'(stat.dropped_fifo);
    int full_before = int'(stat.dropped_full);
    int sent_before = int'(stat.sent);
    int taken = 0;
    int held = 0;
    int overflow_pulses = 0;
    logic [119:0] body;
    awready   = 1'b0;
    timestamp = 16'd2000;
    ctrl.max_age = '1;
    res.stale = 1'b0;
    res.late  = 1'b0;

    // One record per cycle until the store has held one for 300 cycles. Ready is read half
    // way to the rising edge, after the inputs of this cycle have settled.
    body = make_body(0, timestamp, 2);
    res.body  = body;
    res_valid = 1'b1;
    while (held < 300) begin
      #0.5;
      if (res_ready) begin
        ring_expect.push_back(full_record(body));
        taken++;
        held = 0;
        @(negedge clk);
        body = make_body(taken % Pixels, timestamp, 2);
        res.body = body;
      end else begin
        held++;
        @(negedge clk);
      end
      if (taken > 200) begin
        $display("ERROR backpressure: the store took %0d records behind a stalled AW", taken);
        errors++;
        break;
      end
    end
    if (int'(stat.dropped_fifo) != fifo_before) begin
      $display("ERROR backpressure: %0d records dropped at the queue while the estimator could wait",
               int'(stat.dropped_fifo) - fifo_before);
      errors++;
    end

    // The held record turns late and goes in the same cycle
    res.late = 1'b1;
    #0.5;
    if (!res_ready) begin
      $display("ERROR backpressure: a late record was not taken at once");
      errors++;
    end
    @(negedge clk);
    res_valid = 1'b0;
    res.late  = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (evt_result_overflow) overflow_pulses++;
    end
    if (int'(stat.dropped_fifo) != fifo_before + 1 || overflow_pulses != 1) begin
      $display("ERROR backpressure: RING_DROP_FIFO +%0d and %0d RESULT_OVERFLOW pulses, expected 1 and 1",
               int'(stat.dropped_fifo) - fifo_before, overflow_pulses);
      errors++;
    end

    // Everything taken is written once the AW moves, and a late record with room is kept
    awready = 1'b1;
    wait_quiet();
    body = make_body(5 % Pixels, timestamp, 2);
    res.body  = body;
    res.late  = 1'b1;
    res_valid = 1'b1;
    @(negedge clk);
    res_valid = 1'b0;
    res.late  = 1'b0;
    ring_expect.push_back(full_record(body));
    wait_quiet();
    if (int'(stat.sent) != sent_before + taken + 1 || int'(stat.dropped_full) != full_before
        || int'(stat.dropped_fifo) != fifo_before + 1) begin
      $display("ERROR backpressure: sent %0d dropped_full %0d dropped_fifo %0d, expected %0d, 0, 1",
               int'(stat.sent) - sent_before, int'(stat.dropped_full) - full_before,
               int'(stat.dropped_fifo) - fifo_before, taken + 1);
      errors++;
    end
    $display("tb_result build %0d: %0d records taken behind a stalled AW before the estimator was held",
             Build, taken);
  endtask

  task automatic test_ring_age();
    int dropped_before = int'(stat.dropped_age);
    int drops = 0;
    timestamp = 16'd5000;
    ctrl.max_age = '1;
    for (int n = 0; n < 64; n++) begin
      int p = n % Pixels;
      // Directed ages on both sides of the limit, then random ones
      int age = (n < 4) ? 149 + n : $urandom_range(0, 300);
      logic [119:0] body = make_body(p, timestamp - 16'(age), 2);
      ctrl.max_age[p] = 14'd150;
      send(body);
      if (age > 150) drops++;
      else ring_expect.push_back(full_record(body));
    end
    wait_quiet();
    if (int'(stat.dropped_age) != dropped_before + drops) begin
      $display("ERROR dropped_age %0d expected %0d", int'(stat.dropped_age) - dropped_before,
               drops);
      errors++;
    end
    ctrl.max_age = '1;
  endtask

  task automatic test_errors();
    logic [31:0] addr;
    // SLVERR on the next burst
    addr = RingBase + 32'(16 * (slot_next % (1 << RingLog2)));
    slot_next += 4;
    error_at   = addr;
    error_resp = 2'b10;
    for (int n = 0; n < 4; n++) send(make_body(n, timestamp, 2));
    wait_quiet();
    if (!stat.halted || stat.error_cause != 2'd2 || stat.error_addr != addr) begin
      $display("ERROR after SLVERR: halted %0d cause %0d addr 0x%08h expected 0x%08h", stat.halted,
               stat.error_cause, stat.error_addr, addr);
      errors++;
    end
    error_at = '1;
    ring_enable(1'b0);
    ring_enable(1'b1);
    if (stat.halted || stat.error_cause != 0 || stat.error_addr != 0) begin
      $display("ERROR error log not cleared by enable");
      errors++;
    end
    slot_next = 0;
    written_data.delete();
    written_addr.delete();

    // Response watchdog: the response is held past WATCHDOG cycles
    ctrl.watchdog_cycles = 24'd50;
    b_hold = 1'b1;
    for (int n = 0; n < 3; n++) send(make_body(n, timestamp, 2));
    begin
      int start = cycle;
      while (!stat.halted && cycle - start < 500) step();
      // A response in cycle t + WATCHDOG is on time, so the halt shows from t + WATCHDOG + 1
      if (cycle - last_wlast_cycle != 50 + 1) begin
        $display("ERROR watchdog halt %0d cycles after the last W beat, expected %0d",
                 cycle - last_wlast_cycle, 50 + 1);
        errors++;
      end
      if (!stat.halted || stat.error_cause != 2'd1 || stat.error_addr != RingBase) begin
        $display("ERROR watchdog: halted %0d cause %0d addr 0x%08h", stat.halted, stat.error_cause,
                 stat.error_addr);
        errors++;
      end
    end
    // The re-arm waits for the late response, which then moves nothing
    ring_enable(1'b0);
    ring_enable(1'b1);
    step(5);
    written_data.delete();
    written_addr.delete();
    begin
      logic [119:0] body = make_body(7, timestamp, 2);
      int wptr_before = int'(stat.wptr);
      int sent_before = int'(stat.sent);
      send(body);
      step(60);
      b_hold = 1'b0;
      wait_quiet();
      if (int'(stat.wptr) != wptr_before + 1 || int'(stat.sent) != sent_before + 1) begin
        $display("ERROR after late response: wptr %0d sent %0d", stat.wptr,
                 int'(stat.sent) - sent_before);
        errors++;
      end
      // The late response came during the re-arm, so slot 0 holds the new record
      ring_expect.push_back(full_record(body));
      check_ring("after watchdog");
    end
    ctrl.watchdog_cycles = '0;
  endtask

  // A burst waits with the watchdog off for longer than a 25-bit cycle count holds, then
  // WATCHDOG is set below the wait, and the timeout must come at once
  task automatic test_watchdog_raised();
    int wlast_before = last_wlast_cycle;
    int wptr_before;
    int sent_before;
    logic [119:0] body = make_body(9, timestamp, 2);
    cycle_limit += WrapWait;
    b_hold = 1'b1;
    send(body);
    while (last_wlast_cycle == wlast_before) step();
    step(WrapWait - (cycle - last_wlast_cycle));
    if (stat.halted) begin
      $display("ERROR halted with the watchdog off");
      errors++;
    end
    ctrl.watchdog_cycles = 24'd1000;
    step();
    if (!stat.halted || stat.error_cause != 2'd1) begin
      $display(
          "ERROR no timeout in the cycle after WATCHDOG was raised, %0d cycles after the last W beat",
          cycle - 1 - last_wlast_cycle);
      errors++;
    end
    // The late response comes during the re-arm and moves nothing
    ring_enable(1'b0);
    ring_enable(1'b1);
    ctrl.watchdog_cycles = '0;
    wptr_before = int'(stat.wptr);
    sent_before = int'(stat.sent);
    b_hold = 1'b0;
    wait_quiet();
    if (int'(stat.wptr) != wptr_before || int'(stat.sent) != sent_before) begin
      $display("ERROR late response after the raised watchdog moved wptr %0d sent %0d", stat.wptr,
               int'(stat.sent) - sent_before);
      errors++;
    end
    written_data.delete();
    written_addr.delete();
  endtask

  // AXI4 slaves that wait for the other channel. Every record must reach the ring in order.
  task automatic test_channel_order();
    logic [119:0] body;
    for (int mode = 0; mode < 3; mode++) begin
      awready = 1'b1;
      wready = 1'b1;
      aw_waits_for_w = (mode != 1);
      w_waits_for_aw = (mode != 0);
      for (int n = 0; n < 40; n++) begin
        body = make_body(n % (Pixels - 1), timestamp, 2);
        send(body);
        ring_expect.push_back(full_record(body));
      end
      wait_quiet();
      check_ring($sformatf("slave mode %0d", mode));
    end
    aw_waits_for_w = 1'b0;
    w_waits_for_aw = 1'b0;
    awready = 1'b1;
    wready = 1'b1;
  endtask

  // Bursts of the first ring wait for their responses while ENABLE rises, falls during the
  // re-arm, rises and falls again. Their late OKAYs must move neither RING_WPTR of the new ring
  // nor RING_SENT. The next enable then starts the ring at slot 0.
  task automatic test_rearm_disable();
    int sent_before;
    int accepted_before;
    logic [119:0] body;
    b_hold = 1'b1;
    for (int n = 0; n < 3; n++) send(make_body(Pixels - 1, timestamp, 2));
    while (b_queue.size() != 3) step();
    sent_before = int'(stat.sent);

    ring_enable(1'b0);
    ring_enable(1'b1);
    ring_enable(1'b0);
    ring_enable(1'b1);
    step(10);
    ring_enable(1'b0);
    if (stat.wptr != 0) begin
      $display("ERROR wptr %0d after the enable, expected 0", stat.wptr);
      errors++;
    end

    accepted_before = b_accepted;
    b_hold = 1'b0;
    while (b_accepted < accepted_before + 3) begin
      if (stat.wptr != 0) begin
        $display("ERROR a response of the earlier ring moved wptr to %0d", stat.wptr);
        errors++;
        break;
      end
      step();
    end
    wait_quiet();
    if (stat.wptr != 0 || int'(stat.sent) != sent_before) begin
      $display("ERROR after the earlier ring's responses: wptr %0d, sent %0d, expected 0 and 0",
               stat.wptr, int'(stat.sent) - sent_before);
      errors++;
    end

    ring_enable(1'b1);
    written_data.delete();
    written_addr.delete();
    slot_next = 0;
    body = make_body(5, timestamp, 2);
    send(body);
    wait_quiet();
    if (stat.wptr != 1) begin
      $display("ERROR wptr %0d after the first record of the new ring", stat.wptr);
      errors++;
    end
    ring_expect.push_back(full_record(body));
    check_ring("after a disable during the re-arm");
  endtask

  // A response withheld for good keeps the writer re-arming through two enables, with the
  // record sent after the second waiting and RING_WPTR at 0. Once the response comes, that
  // record goes to slot 0.
  task automatic test_withheld_response();
    int sent_before;
    int aw_before;
    int dropped_before;
    logic [119:0] body;
    ctrl.watchdog_cycles = 24'd20;
    b_hold = 1'b1;
    send(make_body(Pixels - 1, timestamp, 2));
    while (!stat.halted) step();
    ctrl.watchdog_cycles = '0;
    sent_before = int'(stat.sent);
    dropped_before = int'(stat.dropped_full) + int'(stat.dropped_age);

    aw_before = aw_count;
    ring_enable(1'b0);
    ring_enable(1'b1);
    step(200);
    ring_enable(1'b0);
    ring_enable(1'b1);
    body = make_body(Pixels - 1, timestamp, 2);
    send(body);
    for (int n = 0; n < 300; n++) begin
      if (stat.wptr != 0 || aw_count != aw_before || stat.halted) begin
        $display("ERROR re-arm with a withheld response: wptr %0d, %0d bursts, halted %0d",
                 stat.wptr, aw_count - aw_before, stat.halted);
        errors++;
        break;
      end
      step();
    end

    written_data.delete();
    written_addr.delete();
    slot_next = 0;
    b_hold = 1'b0;
    wait_quiet();
    if (stat.wptr != 1 || int'(stat.sent) != sent_before + 1 || stat.halted
        || int'(stat.dropped_full) + int'(stat.dropped_age) != dropped_before) begin
      $display("ERROR after the withheld response: wptr %0d sent %0d halted %0d dropped %0d",
               stat.wptr, int'(stat.sent) - sent_before, stat.halted,
               int'(stat.dropped_full) + int'(stat.dropped_age) - dropped_before);
      errors++;
    end
    ring_expect.push_back(full_record(body));
    check_ring("after the withheld response");
  endtask

  // An SLVERR of the previous ring's burst that arrives during the re-arm halts nothing and
  // logs nothing. An SLVERR of the first burst of the new ring halts it with that burst's
  // AWADDR.
  task automatic test_rearm_errors();
    int sent_before;
    error_at   = RingBase + 32'(16 * (slot_next % (1 << RingLog2)));
    error_resp = 2'b10;
    b_hold     = 1'b1;
    send(make_body(Pixels - 1, timestamp, 2));
    while (b_queue.size() != 1) step();
    ring_enable(1'b0);
    ring_enable(1'b1);
    sent_before = int'(stat.sent);
    b_hold = 1'b0;
    wait_quiet();
    if (stat.halted || stat.error_cause != 0 || stat.error_addr != 0 || stat.wptr != 0
        || int'(stat.sent) != sent_before) begin
      $display("ERROR SLVERR of the previous ring: halted %0d cause %0d addr 0x%08h wptr %0d",
               stat.halted, stat.error_cause, stat.error_addr, stat.wptr);
      errors++;
    end

    written_data.delete();
    written_addr.delete();
    slot_next = 0;
    error_at  = RingBase;
    send(make_body(Pixels - 1, timestamp, 2));
    wait_quiet();
    if (!stat.halted || stat.error_cause != 2'd2 || stat.error_addr != RingBase
        || stat.wptr != 0) begin
      $display("ERROR SLVERR of the new ring's first burst: halted %0d cause %0d addr 0x%08h",
               stat.halted, stat.error_cause, stat.error_addr);
      errors++;
    end
    error_at = '1;
    ring_enable(1'b0);
    ring_enable(1'b1);
    written_data.delete();
    written_addr.delete();
    slot_next = 0;
  endtask


  always @(negedge clk)
    if ($test$plusargs("trace") && dut.u_table.s2_valid_q)
      $display(
          "%0d s2 src %0d pixel %0d live %b stale %b bad %b corr %b mark %b ts %h sweep_ts %h",
          cycle,
          dut.u_table.s2_src_q,
          dut.u_table.s2_pixel_q,
          dut.u_table.s2_live_q,
          dut.u_table.s2_stale_q,
          dut.u_table.s2_bad_q,
          dut.u_table.s2_corrected_q,
          dut.u_table.s2_mark,
          dut.u_table.s2_body.timestamp,
          dut.u_table.sweep_ts_i
      );

  initial begin
    ctrl = '0;
    ctrl.max_age = '1;
    ctrl.ring_base = RingBase;
    ctrl.ring_log2size = 5'(RingLog2);
    if (crc8('0) != 8'h05) begin
      $display("ERROR model CRC of a zero body is 0x%02h, not 0x05", crc8('0));
      errors++;
    end
    step(3);
    rst_n = 1'b1;
    step(3);
    timestamp = 16'd1000;
    ring_enable(1'b1);

    test_reset_state();
    test_updates();
    wait_quiet();
    check_ring("updates");
    test_snapshot();
    test_age();
    wait_quiet();
    check_ring("age");
    test_injection();
    test_sweep();
    wait_quiet();
    check_ring("sweep");
    test_queue_marks();
    check_ring("queue marks");
    test_ring_age();
    check_ring("ring age");
    test_backpressure();
    check_ring("backpressure");
    test_errors();
    test_watchdog_raised();
    test_rearm_disable();
    test_withheld_response();
    test_rearm_errors();
    test_channel_order();

    $display(
        "tb_result build %0d: longest word-0 read %0d cycles, %0d table writes, %0d corrected, %0d uncorrectable, %0d sweeps, %0d marked, %0d dropped for age",
        Build, max_read_wait, stat.table_updates, stat.table_corrected, stat.table_uncorrectable,
        stat.sweeps, stat.sweep_marked, stat.dropped_age);
    if (max_read_wait >= 300) begin
      $display("ERROR a word-0 read took %0d cycles", max_read_wait);
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

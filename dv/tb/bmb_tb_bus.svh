// APB4 host and AXI4 memory slave

class bmb_tb_apb;
  virtual bmb_tb_if vif;
  semaphore lock;
  int unsigned max_idle = 3;
  int unsigned errors;
  int unsigned accesses;
  int unsigned timeout_cycles = 64;
  longint unsigned last_setup_cycle;

  function new(virtual bmb_tb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Drives at the falling edge and samples PREADY at the rising edge
  task automatic transfer(bit write, bit [ApbAddrBits-1:0] addr, bit [31:0] wdata,
                          bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                          input bit no_gap = 0);
    int unsigned waited = 0;
    lock.get();
    if (!no_gap) repeat ($urandom_range(max_idle)) @(negedge vif.clk);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    last_setup_cycle = tb_cycle + 1;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      if (++waited > timeout_cycles) begin
        $display("TB ERROR: APB: no PREADY within %0d cycles at 0x%04h", timeout_cycles, addr);
        errors++;
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    accesses++;
    @(negedge vif.clk);
    idle_bus();
    lock.put();
  endtask

  task automatic write(bit [ApbAddrBits-1:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic read(bit [ApbAddrBits-1:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Accesses that must succeed
  task automatic wr(bit [ApbAddrBits-1:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      $display("TB ERROR: APB: PSLVERR on write of 0x%08h to 0x%04h", data, addr);
      errors++;
    end
  endtask

  task automatic rd(bit [ApbAddrBits-1:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      $display("TB ERROR: APB: PSLVERR on read of 0x%04h", addr);
      errors++;
    end
  endtask
endclass

class bmb_tb_burst;
  bit [AxiAddrBits-1:0] addr;
  int unsigned beats;
  int unsigned received;
  bit [AxiDataBits-1:0] data[$];
  int unsigned response_delay;
  bit [1:0] resp;
  int unsigned done_cycle;
  int unsigned aw_cycle;
  int unsigned ring;
  bit withheld;
  bit expired;
endclass

typedef struct {
  bit [AxiAddrBits-1:0] addr;
  bit [AxiDataBits-1:0] data;
  bit okay;
  bit old_ring;
} tb_beat_t;

class bmb_tb_axi_mem;
  virtual bmb_tb_if vif;

  // Backpressure and responses
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned b_delay_max = 20;
  // Every response waits while this is set
  bit b_hold;
  int unsigned outstanding_max = 4;
  // Slaves that tie one channel to the other, both allowed by AXI4. With aw_waits_for_w set,
  // AWREADY is high only in cycles in which W offers the data of that burst, or once all of
  // it has been taken, which a slave must allow. With w_waits_for_aw set, WREADY stays low
  // until the AW of the burst in progress on W has been offered.
  bit aw_waits_for_w;
  bit w_waits_for_aw;
  int unsigned error_every;
  bit [1:0] error_resp = 2'b10;
  bit [AxiAddrBits-1:0] error_addr;
  bit error_addr_valid;
  // The next burst to complete gets error_resp
  bit error_next;
  // A response withheld until the test releases it (a response that does not come)
  bit withhold_next;
  bit withhold_release;
  bit [AxiAddrBits-1:0] withheld_addr;
  int unsigned withheld_aw_cycle;
  int unsigned withheld_last_cycle;
  bit withheld_pending;
  // Bursts are tagged with the ring they were issued to; enabling the ring starts a new one
  int unsigned ring;
  int unsigned ring_bursts;
  // First error of the running ring
  bit [AxiAddrBits-1:0] halt_addr;
  bit [1:0] halt_cause;

  bit [AxiDataBits-1:0] memory[bit [AxiAddrBits-1:0]];
  bmb_tb_burst address_queue[$];
  bmb_tb_burst data_done[$];
  bmb_tb_burst response_queue[$];
  bit [AxiDataBits-1:0] early_beats[$];
  bit early_last[$];
  tb_beat_t okay_beats[$];

  int unsigned cycle;
  int unsigned outstanding;
  int unsigned bursts;
  int unsigned beats;
  int unsigned okay_records;
  int unsigned wptr_records;
  bit halted;
  int unsigned error_responses;
  int unsigned expired_records;
  int unsigned violations;
  int unsigned peak_outstanding;
  int unsigned stall_aw;
  int unsigned stall_w;
  int unsigned stall_b;
  int unsigned bursts_at_4k_end;
  int unsigned bursts_at_ring_end;
  int unsigned ring_bytes = 256;
  // Bursts offered and taken on AW, bursts finished and beats of the open burst on W
  int unsigned aw_offers;
  int unsigned aw_taken;
  int unsigned w_bursts;
  int unsigned w_beats_open;
  int unsigned aw_taken_without_w;
  int unsigned w_ahead_of_aw;
  int unsigned early_beat_total;

  // Previous cycle, for the valid-held and stable-payload rules
  bit prev_awvalid;
  bit prev_awready;
  bit [AxiAddrBits-1:0] prev_awaddr;
  bit [7:0] prev_awlen;
  bit prev_wvalid;
  bit prev_wready;
  bit [AxiDataBits-1:0] prev_wdata;
  bit prev_wlast;

  function new(virtual bmb_tb_if vif);
    this.vif = vif;
  endfunction

  // The response timeout halted the ring at this burst (the testbench saw the halt). The
  // burst keeps its place, and its late response counts nowhere (Result store, Response
  // watchdog).
  function void timed_out(bit [AxiAddrBits-1:0] addr);
    foreach (address_queue[index]) if (address_queue[index].addr == addr) address_queue[index].expired = 1'b1;
    foreach (response_queue[index]) if (response_queue[index].addr == addr) response_queue[index].expired = 1'b1;
    if (halted) return;
    halted = 1'b1;
    halt_addr = addr;
    halt_cause = 2'd1;
  endfunction

  // RING_CTRL.ENABLE from 0 to 1
  function void new_ring();
    ring++;
    ring_bursts = 0;
    wptr_records = 0;
    halted = 1'b0;
    halt_addr = '0;
    halt_cause = '0;
  endfunction

  // The data of the burst waiting on AW is on W now or has been taken already
  function bit aw_data_offered(bit wvalid);
    return w_bursts > aw_taken || (w_bursts == aw_taken && (wvalid || w_beats_open > 0));
  endfunction

  function void violation(string text);
    $display("TB ERROR: AXI: %s (cycle %0d)", text, cycle);
    violations++;
  endfunction

  function void reset_state();
    address_queue.delete();
    data_done.delete();
    response_queue.delete();
    early_beats.delete();
    early_last.delete();
    outstanding = 0;
    okay_records = 0;
    wptr_records = 0;
    halted = 0;
    halt_addr = '0;
    halt_cause = '0;
    withhold_next = 0;
    withhold_release = 0;
    withheld_pending = 0;
    aw_offers = 0;
    aw_taken = 0;
    w_bursts = 0;
    w_beats_open = 0;
    prev_awvalid = 0;
    prev_wvalid = 0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  function void check_address();
    int unsigned bytes = (int'(vif.awlen) + 1) * (AxiDataBits / 8);
    if (vif.awburst != 2'b01) violation($sformatf("AWBURST %0d is not INCR", vif.awburst));
    if (vif.awsize != 3'd4) violation($sformatf("AWSIZE %0d is not 16 bytes", vif.awsize));
    if (vif.awaddr[3:0] != 4'h0) violation($sformatf("AWADDR 0x%08h not beat aligned", vif.awaddr));
    if (int'(vif.awaddr[11:0]) + bytes > 4096)
      violation($sformatf("burst at 0x%08h of %0d beats crosses 4 KB", vif.awaddr, vif.awlen + 1));
    if (int'(vif.awlen) + 1 > BurstBeats) violation($sformatf("AWLEN %0d above 15", vif.awlen));
    if (vif.awid != '0) violation("AWID is not 0");
    if (int'(vif.awaddr[11:0]) + bytes == 4096) bursts_at_4k_end++;
    if (((int'(vif.awaddr) + bytes) & (ring_bytes - 1)) == 0) bursts_at_ring_end++;
  endfunction

  function void take_beat(bit [AxiDataBits-1:0] data, bit last);
    bmb_tb_burst burst = address_queue[0];
    burst.data.push_back(data);
    burst.received++;
    if (last != (burst.received == burst.beats))
      violation($sformatf("WLAST %0d on beat %0d of %0d", last, burst.received, burst.beats));
    if (burst.received == burst.beats) begin
      void'(address_queue.pop_front());
      burst.done_cycle = cycle;
      burst.response_delay = $urandom_range(b_delay_max);
      burst.resp = 2'b00;
      if (error_every != 0 && ($urandom % error_every) == 0) burst.resp = error_resp;
      if (error_next) begin
        burst.resp = error_resp;
        error_next = 1'b0;
      end
      if (error_addr_valid && burst.addr == error_addr) begin
        burst.resp = error_resp;
        error_addr_valid = 1'b0;
      end
      for (int unsigned beat = 0; beat < burst.beats; beat++)
        memory[burst.addr + AxiAddrBits'(beat * 16)] = burst.data[beat];
      if (burst.withheld) withheld_last_cycle = cycle;
      response_queue.push_back(burst);
    end
  endfunction

  // One loop per cycle: sample handshakes at the rising edge, drive at the falling edge
  task automatic run();
    bit b_taken;
    reset_state();
    forever begin
      @(posedge vif.clk);
      cycle++;
      // Outputs in reset are checked by the testbench top
      if (!vif.rst_n) begin
        reset_state();
        @(negedge vif.clk);
        continue;
      end

      // Valid held until ready, payload stable
      if (prev_awvalid && !prev_awready) begin
        if (!vif.awvalid) violation("AWVALID dropped before AWREADY");
        else if (vif.awaddr != prev_awaddr || vif.awlen != prev_awlen)
          violation("AW payload changed while waiting");
      end
      if (prev_wvalid && !prev_wready) begin
        if (!vif.wvalid) violation("WVALID dropped before WREADY");
        else if (vif.wdata != prev_wdata || vif.wlast != prev_wlast)
          violation("W payload changed while waiting");
      end
      // Channel counts, and a check that the tied slaves kept to their own rule
      if (vif.awvalid && !(prev_awvalid && !prev_awready)) aw_offers++;
      if (aw_waits_for_w && vif.awvalid && vif.awready && !aw_data_offered(vif.wvalid))
        aw_taken_without_w++;
      if (w_waits_for_aw && vif.wvalid && vif.wready && aw_offers <= w_bursts) w_ahead_of_aw++;
      if (vif.awvalid && vif.awready) aw_taken++;
      if (vif.wvalid && vif.wready) begin
        if (vif.wlast) begin
          w_bursts++;
          w_beats_open = 0;
        end else w_beats_open++;
      end
      if (vif.awvalid && !vif.awready) stall_aw++;
      if (vif.wvalid && !vif.wready) stall_w++;
      if (vif.bvalid && !vif.bready) stall_b++;
      prev_awvalid = vif.awvalid;
      prev_awready = vif.awready;
      prev_awaddr = vif.awaddr;
      prev_awlen = vif.awlen;
      prev_wvalid = vif.wvalid;
      prev_wready = vif.wready;
      prev_wdata = vif.wdata;
      prev_wlast = vif.wlast;

      // Address
      if (vif.awvalid && vif.awready) begin
        bmb_tb_burst burst = new;
        check_address();
        burst.addr = vif.awaddr;
        burst.beats = int'(vif.awlen) + 1;
        burst.aw_cycle = cycle;
        burst.ring = ring;
        ring_bursts++;
        if (withhold_next) begin
          burst.withheld = 1'b1;
          withhold_next = 1'b0;
          withheld_pending = 1'b1;
          withheld_addr = burst.addr;
          withheld_aw_cycle = cycle;
        end
        address_queue.push_back(burst);
        bursts++;
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
        if (outstanding > outstanding_max)
          violation($sformatf("%0d bursts outstanding", outstanding));
        while (early_beats.size() > 0 && address_queue.size() > 0)
          take_beat(early_beats.pop_front(), early_last.pop_front());
      end

      // Data, which may come ahead of its address
      if (vif.wvalid && vif.wready) begin
        beats++;
        if (vif.wstrb != '1) violation("WSTRB is not all ones");
        if (address_queue.size() > 0 && early_beats.size() == 0) take_beat(vif.wdata, vif.wlast);
        else begin
          early_beat_total++;
          early_beats.push_back(vif.wdata);
          early_last.push_back(vif.wlast);
        end
      end

      // Response
      b_taken = vif.bvalid && vif.bready;
      if (b_taken) begin
        bmb_tb_burst burst = response_queue.pop_front();
        outstanding--;
        for (int unsigned beat = 0; beat < burst.beats; beat++) begin
          tb_beat_t item;
          item.addr = burst.addr + AxiAddrBits'(beat * 16);
          item.data = burst.data[beat];
          item.okay = (burst.resp == 2'b00);
          item.old_ring = (burst.ring != ring);
          okay_beats.push_back(item);
        end
        if (burst.withheld) withheld_pending = 1'b0;
        // RING_WPTR stops at the first error response (Result store, Responses and errors).
        // The bursts of a ring before the last enable all answer within the re-arm wait, and
        // their responses move nothing, RING_SENT included.
        if (burst.expired) begin
          expired_records += burst.beats;
        end else if (burst.ring != ring) begin
          if (burst.resp != 2'b00) error_responses++;
        end else if (burst.resp == 2'b00) begin
          okay_records += burst.beats;
          if (!halted) wptr_records += burst.beats;
        end else begin
          error_responses++;
          if (!halted) begin
            halted = 1'b1;
            halt_addr = burst.addr;
            halt_cause = burst.resp;
          end
        end
      end

      @(negedge vif.clk);
      vif.awready = ($urandom_range(99) < aw_ready_pct) &&
                    (!aw_waits_for_w || aw_data_offered(vif.wvalid));
      vif.wready = ($urandom_range(99) < w_ready_pct) && (!w_waits_for_aw || aw_offers > w_bursts);
      if (!vif.bvalid || b_taken) begin
        vif.bvalid = 1'b0;
        if (response_queue.size() > 0 && !b_hold &&
            cycle >= response_queue[0].done_cycle + response_queue[0].response_delay &&
            (!response_queue[0].withheld || withhold_release)) begin
          vif.bvalid = 1'b1;
          vif.bid = '0;
          vif.bresp = response_queue[0].resp;
        end
      end
    end
  endtask
endclass

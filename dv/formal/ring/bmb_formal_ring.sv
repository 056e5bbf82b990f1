// Formal harness of the ring writer: AXI4 slave and register contract as assumptions
module bmb_formal_ring
  import bmb_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input ctrl_t                  ctrl_i,
    input logic [     TsBits-1:0] timestamp_i,
    input logic                   mark_i,
    input logic [     TsBits-1:0] mark_ts_i,
    input logic                   rec_valid_i,
    input logic [  PixelBits-1:0] rec_pixel_i,
    input logic [     TsBits-1:0] rec_timestamp_i,
    input logic                   rec_stale_i,
    input logic                   m_axi_awready_i,
    input logic                   m_axi_wready_i,
    input logic [  AxiIdBits-1:0] m_axi_bid_i,
    input logic [            1:0] m_axi_bresp_i,
    input logic                   m_axi_bvalid_i
);

  localparam bmb_cfg_t Cfg = '{Pixels: 4, CoarseBins: 128, FineBins: 64, CounterBits: 10,
                                  FineBinTicks: 4};

  // The slave takes at most this many bursts ahead of their responses
  localparam int unsigned Depth = 8;
  localparam int unsigned DepthBits = $clog2(Depth);
  localparam int unsigned IndexBits = 5;
  localparam int unsigned MaxOutstanding = 4;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;

  typedef logic [RingPtrBits-1:0] ring_ptr_t;
  typedef logic [IndexBits-1:0] index_t;

  // Only the fields the writer reads, so the staging buffer stays small
  typedef struct packed {
    logic [PixelBits-1:0] pixel;
    logic [TsBits-1:0]    timestamp;
  } formal_body_t;

  typedef struct packed {formal_body_t body;} formal_record_t;

  formal_record_t                   rec;
  logic                             rec_ready;
  logic           [AxiAddrBits-1:0] awaddr;
  logic           [            7:0] awlen;
  logic                             awvalid;
  logic           [AxiDataBits-1:0] wdata;
  logic                             wlast;
  logic                             wvalid;
  logic                             bready;
  ring_ptr_t                        wptr;
  logic           [           31:0] sent;

  assign rec.body.pixel     = rec_pixel_i;
  assign rec.body.timestamp = rec_timestamp_i;

  bmb_result_ring #(
      .Cfg          (Cfg),
      .ring_record_t(formal_record_t)
  ) u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .timestamp_i        (timestamp_i),
      .mark_i             (mark_i),
      .mark_ts_i          (mark_ts_i),
      .marked_o           (),
      .rec_valid_i        (rec_valid_i),
      .rec_i              (rec),
      .rec_stale_i        (rec_stale_i),
      .rec_ready_o        (rec_ready),
      .m_axi_awaddr_o     (awaddr),
      .m_axi_awlen_o      (awlen),
      .m_axi_awvalid_o    (awvalid),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_wdata_o      (wdata),
      .m_axi_wlast_o      (wlast),
      .m_axi_wvalid_o     (wvalid),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (bready),
      .wptr_o             (wptr),
      .sent_o             (sent),
      .dropped_full_o     (),
      .dropped_age_o      (),
      .halted_o           (),
      .rearm_o            (),
      .error_addr_o       (),
      .error_cause_o      (),
      .evt_threshold_o    (),
      .evt_ring_overflow_o(),
      .evt_ring_error_o   ()
  );

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = awvalid && m_axi_awready_i;
  assign w_fire  = wvalid && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && bready;

  // Ring as taken at arming. The arming cycle is the writer's own decision and is not seen on
  // a port, so it is read from inside.
  logic                   enable_q;
  logic                   rise;
  logic                   arm;
  logic                   armed_once_q;
  logic                   in_ring_q;
  logic [AxiAddrBits-1:0] base_q;
  ring_ptr_t              mask_q;
  ring_ptr_t              mask_new;
  ring_ptr_t              next_q;

  assign rise     = ctrl_i.ring_enable && !enable_q;
  assign arm      = u_ring.arm_now;
  assign mask_new = ~({RingPtrBits{1'b1}} << ctrl_i.ring_log2size);

  // Accepted bursts, in AW order: first slot, AWLEN, taken in the armed ring
  ring_ptr_t              slot_q     [Depth];
  logic      [       7:0] len_q      [Depth];
  logic      [ Depth-1:0] current_q;
  logic      [ Depth-1:0] current_next;
  index_t                 aw_count_q;
  index_t                 wlast_count_q;
  index_t                 b_count_q;
  index_t                 pending;
  index_t                 w_open;
  index_t                 w_done;
  logic      [       7:0] w_len;
  logic      [       7:0] beat_q;
  logic [DepthBits-1:0] aw_head;
  logic [DepthBits-1:0] w_head;
  logic [DepthBits-1:0] b_head;

  assign pending = aw_count_q - b_count_q;
  // W may run ahead of the AW handshake by the burst whose AW is on offer
  assign w_open  = aw_count_q + index_t'(awvalid) - wlast_count_q;
  assign w_done  = wlast_count_q - b_count_q;
  assign w_len   = (wlast_count_q == aw_count_q) ? awlen : len_q[w_head];
  assign aw_head = aw_count_q[DepthBits-1:0];
  assign w_head  = wlast_count_q[DepthBits-1:0];
  assign b_head  = b_count_q[DepthBits-1:0];

  always_comb begin
    current_next = rise ? '0 : current_q;
    if (aw_fire) begin
      current_next[aw_head] = in_ring_q && !rise;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      armed_once_q  <= 1'b0;
      in_ring_q     <= 1'b0;
      base_q        <= '0;
      mask_q        <= '0;
      next_q        <= '0;
      current_q     <= '0;
      aw_count_q    <= '0;
      wlast_count_q <= '0;
      b_count_q     <= '0;
      beat_q        <= '0;
    end else begin
      enable_q  <= ctrl_i.ring_enable;
      current_q <= current_next;

      if (rise) begin
        in_ring_q <= 1'b0;
      end else if (arm) begin
        in_ring_q    <= 1'b1;
        armed_once_q <= 1'b1;
        base_q       <= ctrl_i.ring_base;
        mask_q       <= mask_new;
      end

      if (arm) begin
        next_q <= '0;
      end else if (aw_fire) begin
        next_q <= next_q + RingPtrBits'(awlen) + 1'b1;
      end

      if (aw_fire) begin
        aw_count_q <= aw_count_q + 1'b1;
      end

      if (w_fire) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
        if (wlast) begin
          wlast_count_q <= wlast_count_q + 1'b1;
        end
      end

      if (b_fire) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      slot_q[aw_head] <= next_q;
      len_q[aw_head]  <= awlen;
    end
  end

  // Previous cycle, for the write pointer. The pointer is frozen once a response of the armed
  // ring has been taken without moving it, because every later slot lies behind that burst.
  logic       past_q;
  ring_ptr_t  wptr_last_q;
  logic       b_current_q;
  logic       b_okay_q;
  ring_ptr_t  b_slot_q;
  logic [7:0] b_len_q;
  logic       frozen_q;
  logic       risen_q;
  logic       b_earlier_q;
  logic [31:0] sent_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q          <= 1'b0;
      wptr_last_q     <= '0;
      b_current_q     <= 1'b0;
      b_okay_q        <= 1'b0;
      b_slot_q        <= '0;
      b_len_q         <= '0;
      frozen_q        <= 1'b0;
      risen_q         <= 1'b0;
      b_earlier_q     <= 1'b0;
      sent_last_q     <= '0;
    end else begin
      past_q          <= 1'b1;
      wptr_last_q     <= wptr;
      b_current_q     <= b_fire && current_q[b_head] && !rise;
      b_okay_q        <= m_axi_bresp_i == RespOkay;
      b_slot_q        <= slot_q[b_head];
      b_len_q         <= len_q[b_head];
      frozen_q        <= !rise && (frozen_q || (b_current_q && (wptr == wptr_last_q)));
      risen_q         <= risen_q || rise;
      sent_last_q     <= sent;
      b_earlier_q     <= b_fire && (risen_q || rise) && !in_ring_q && !current_q[b_head];
    end
  end

  // Environment
  logic                 start_q = 1'b1;
  logic                 b_wait_q;
  logic [          1:0] b_resp_q;
  logic [AxiIdBits-1:0] b_id_q;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_wait_q <= 1'b0;
      b_resp_q <= '0;
      b_id_q   <= '0;
    end else begin
      b_wait_q <= m_axi_bvalid_i && !bready;
      b_resp_q <= m_axi_bresp_i;
      b_id_q   <= m_axi_bid_i;
    end
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end

    // Register contract: size 4 to 20, base aligned to the ring, read pointer cleared on enable
    assume (ctrl_i.ring_log2size >= 5'd4 && ctrl_i.ring_log2size <= 5'd20);
    assume ((ctrl_i.ring_base & ~({AxiAddrBits{1'b1}} << (ctrl_i.ring_log2size + 3'd4))) == '0);
    if (rise) begin
      assume (ctrl_i.ring_rptr == '0);
    end

    // Slave: reset with the block, one ID, in order, a response only after AW and every W beat
    if (!rst_ni) begin
      assume (!m_axi_bvalid_i);
    end
    if (m_axi_bvalid_i) begin
      assume (m_axi_bid_i == '0);
      assume (m_axi_bresp_i != RespExOkay);
      assume (w_done != '0 && 32'(w_done) <= Depth && pending != '0);
    end
    if (b_wait_q) begin
      assume (m_axi_bvalid_i && m_axi_bresp_i == b_resp_q && m_axi_bid_i == b_id_q);
    end
    if (aw_fire) begin
      assume (32'(pending) < Depth);
    end
  end

  // Properties
  localparam int unsigned PageBeats = 256;

  always_comb begin
    if (rst_ni) begin
      // No burst crosses a 4 KB page or the ring's end, and bursts fill the ring in order
      if (awvalid) begin
        assert (armed_once_q);
        assert (awaddr[3:0] == '0);
        assert (awlen < 8'd16);
        assert (32'(awaddr[11:4]) + 32'(awlen) < PageBeats);
        assert ((awaddr & ~(AxiAddrBits'(mask_q) << 4)) == base_q);
        assert (32'(ring_ptr_t'(awaddr >> 4) & mask_q) + 32'(awlen) <= 32'(mask_q));
      end
      if (aw_fire) begin
        assert (awaddr == (base_q | (AxiAddrBits'(next_q & mask_q) << 4)));
      end
      if (arm) begin
        assert (!awvalid);
      end

      // W beats only while an offered AW still has beats, AWLEN + 1 of them, WLAST on the last
      // one only
      if (wvalid) begin
        assert (w_open != '0);
      end
      if (w_fire) begin
        assert (wlast == (beat_q == w_len));
      end

      // At most four bursts outstanding
      assert (32'(pending) + 32'(awvalid) <= MaxOutstanding);

      // The write pointer moves only over a burst answered OKAY, from that burst's first slot
      if (rise) begin
        assert (wptr == '0);
      end
      // A response of a burst from before the last enable moves neither the pointer nor the
      // sent count and halts nothing, also when ENABLE falls and rises again before the ring
      // is armed
      if (b_earlier_q) begin
        assert (wptr == wptr_last_q || rise);
        assert (sent == sent_last_q);
      end
      if (u_ring.previous_q) begin
        assert (!u_ring.halted_q);
      end
      if (past_q && !rise && (wptr != wptr_last_q)) begin
        assert (b_current_q && b_okay_q && !frozen_q);
        assert (wptr_last_q == b_slot_q);
        assert (wptr == b_slot_q + RingPtrBits'(b_len_q) + 1'b1);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (rst_ni) begin
      cover (past_q && !rise && (wptr != wptr_last_q));
      cover (aw_fire && (awlen == 8'd15));
      cover (32'(pending) + 32'(awvalid) == MaxOutstanding);
      cover (u_ring.timeout && u_ring.b_counted);
      cover (w_fire && (wlast_count_q == aw_count_q));
      cover (frozen_q);
      cover (b_earlier_q && b_okay_q && !ctrl_i.ring_enable && risen_q);
    end
  end

  // Invariants that close the induction: the writer's pointers against the slave's counts,
  // the slots of the pending bursts and the write pointer at the oldest burst of the ring
  always_comb begin
    if (rst_ni) begin
      assert (u_ring.aw_done_ptr_q == aw_count_q);
      assert (u_ring.wl_done_ptr_q == wlast_count_q);
      assert (u_ring.b_ptr_q == b_count_q);
      assert (index_t'(u_ring.aw_ptr_q - u_ring.aw_done_ptr_q) == index_t'(awvalid));
      assert (index_t'(u_ring.close_ptr_q - u_ring.aw_ptr_q) <= index_t'(1));
      assert (index_t'(u_ring.w_ptr_q - u_ring.wl_done_ptr_q) == index_t'(wvalid && wlast));
      assert (32'(pending) <= Depth);
      assert (w_open <= pending + index_t'(awvalid));
      if (wlast_count_q == aw_count_q + 1'b1) begin
        assert (awvalid);
      end
      assert (32'(index_t'(u_ring.close_ptr_q - u_ring.b_ptr_q)) <= MaxOutstanding);
      if (u_ring.open_len_q != '0) begin
        assert (u_ring.close_ptr_q == u_ring.aw_ptr_q);
        assert (32'(index_t'(u_ring.close_ptr_q - u_ring.b_ptr_q)) < MaxOutstanding);
        assert (32'(u_ring.open_len_q) <= 32'(u_ring.alloc_q[3:0]));
      end

      assert (u_ring.base_q == base_q);
      assert (u_ring.mask_q == mask_q);
      if (awvalid) begin
        assert (awlen == 8'(u_ring.desc_q[u_ring.aw_done_ptr_q]));
        assert (u_ring.aw_slot_q == next_q + RingPtrBits'(awlen) + 1'b1);
        assert (awaddr == (base_q | (AxiAddrBits'(next_q & mask_q) << 4)));
      end else begin
        assert (u_ring.aw_slot_q == next_q);
      end
      if (u_ring.close_ptr_q != u_ring.aw_ptr_q) begin
        assert (32'(u_ring.aw_slot_q[3:0]) + 32'(u_ring.desc_q[u_ring.aw_ptr_q]) <= 15);
        assert (u_ring.alloc_q == u_ring.aw_slot_q + RingPtrBits'(u_ring.desc_q[u_ring.aw_ptr_q])
                + 1'b1);
      end else begin
        assert (u_ring.alloc_q == u_ring.aw_slot_q + RingPtrBits'(u_ring.open_len_q));
      end

      if (armed_once_q) begin
        assert (mask_q[3:0] == 4'hF && !mask_q[RingPtrBits-1]);
        assert ((mask_q & (mask_q + 1'b1)) == '0);
        assert ((base_q & ((AxiAddrBits'(mask_q) << 4) | 'hF)) == '0);
      end else begin
        assert (!in_ring_q && !u_ring.armed_q && !awvalid && !wvalid);
        assert (u_ring.open_len_q == '0 && u_ring.close_ptr_q == u_ring.aw_ptr_q);
        assert (pending == '0);
        assert (next_q == '0 && mask_q == '0 && base_q == '0);
      end

      if (w_open == '0) begin
        assert (!wvalid && u_ring.w_beat_q == '0 && beat_q == '0);
      end else if (wvalid && wlast) begin
        assert (beat_q == w_len && u_ring.w_beat_q == '0);
      end else begin
        assert (8'(u_ring.w_beat_q) == beat_q + 8'(wvalid));
        assert (beat_q + 8'(wvalid) <= w_len);
      end

      if (u_ring.rearm_q) begin
        assert (u_ring.previous_q);
      end
      if (u_ring.previous_q) begin
        assert (!in_ring_q && u_ring.wptr_q == '0 && !u_ring.armed_q);
      end
      if (armed_once_q && !in_ring_q) begin
        assert (!u_ring.armed_q);
        if (!u_ring.previous_q) begin
          assert (u_ring.close_ptr_q == u_ring.b_ptr_q && u_ring.open_len_q == '0);
          assert (u_ring.wl_done_ptr_q == u_ring.close_ptr_q && !awvalid && !wvalid);
          assert (u_ring.wptr_q == '0);
        end
      end
      if (frozen_q) begin
        assert (in_ring_q && u_ring.halted_q);
      end
      if (in_ring_q && !u_ring.halted_q && (pending == '0)) begin
        assert (u_ring.wptr_q == next_q);
      end
    end
  end

  for (genvar k = 0; k < Depth; k++) begin : g_burst
    index_t               index;
    logic [DepthBits-1:0] entry;
    logic [DepthBits-1:0] after;

    assign index = b_count_q + index_t'(k);
    assign entry = index[DepthBits-1:0];
    assign after = entry + 1'b1;

    always_comb begin
      if (rst_ni && (k < 32'(pending))) begin
        assert (len_q[entry] == 8'(u_ring.desc_q[index]));
        if (current_q[entry]) begin
          assert (in_ring_q);
          if (k + 1 < 32'(pending)) begin
            assert (current_q[after]);
            assert (slot_q[after] == slot_q[entry] + RingPtrBits'(len_q[entry]) + 1'b1);
          end else begin
            assert (next_q == slot_q[entry] + RingPtrBits'(len_q[entry]) + 1'b1);
          end
        end
        assert (current_q[entry] == in_ring_q);
        if (in_ring_q && !u_ring.halted_q && (k == 0)) begin
          assert (u_ring.wptr_q == slot_q[entry]);
        end
      end
    end
  end

endmodule

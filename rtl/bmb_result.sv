// Result store. Every record body gets its check code and waits in a 32-record queue, from
// which the ring writer commits it into a burst or drops it. The estimator is held while the
// queue has no room, except for a late record (the frames cannot wait for it), which is taken
// at once and dropped when there is no room. A good record also goes to the last-good table
// through a short update queue. The wrap sweep marks old records in every queue and walks the
// table, and a marked record is never sent and never enters the table.
module bmb_result
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type rec_body_t = bmb_pkg::rec_body_t,
    parameter type res_t = bmb_pkg::res_t,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  ctrl_t                            ctrl_i,
    input  logic         [       TsBits-1:0] timestamp_i,
    input  logic                             ts_sweep_i,
    input  logic                             res_valid_i,
    input  res_t                             res_i,
    output logic                             res_ready_o,
    output logic         [    AxiIdBits-1:0] m_axi_awid_o,
    output logic         [  AxiAddrBits-1:0] m_axi_awaddr_o,
    output logic         [              7:0] m_axi_awlen_o,
    output logic         [              2:0] m_axi_awsize_o,
    output logic         [              1:0] m_axi_awburst_o,
    output logic                             m_axi_awlock_o,
    output logic         [              3:0] m_axi_awcache_o,
    output logic         [              2:0] m_axi_awprot_o,
    output logic         [              3:0] m_axi_awqos_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output logic         [  AxiDataBits-1:0] m_axi_wdata_o,
    output logic         [AxiDataBits/8-1:0] m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic         [    AxiIdBits-1:0] m_axi_bid_i,
    input  logic         [              1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    output result_stat_t                     stat_o,
    output logic                             evt_threshold_o,
    output logic                             evt_ring_overflow_o,
    output logic                             evt_result_overflow_o,
    output logic                             evt_ring_error_o,

    // Last-good table
    input  logic       lg_req_valid_i,
    input  lg_req_t    lg_req_i,
    output logic       lg_req_ready_o,
    output logic       lg_rsp_valid_o,
    output lg_rsp_t    lg_rsp_o,
    input  lg_inject_t lg_inject_i,
    output logic       lg_inject_done_o,
    input  logic       lg_hold_i,
    output logic       evt_table_error_o,
    output logic       evt_table_corrected_o
);

  localparam int unsigned RecordQueueDepth = 32;
  localparam int unsigned UpdateQueueDepth = 4;
  localparam int unsigned RecordCountBits = $clog2(RecordQueueDepth + 1);
  localparam int unsigned UpdateCountBits = $clog2(UpdateQueueDepth + 1);
  localparam int unsigned PayloadBits = 121;
  localparam int unsigned BodyRestBits = $bits(rec_body_t) - PixelBits;
  localparam int unsigned TsLsb = $bits(rec_status_t) + 2 * $bits(return_t);
  localparam int unsigned RecordBytesLog2 = 4;

  // Copies of the sweep time, each for up to a dozen age compares
  localparam int unsigned TsInput = 0;
  localparam int unsigned TsUpdate = 1;
  localparam int unsigned TsTable = 2;
  localparam int unsigned TsCommit = 3;
  localparam int unsigned TsRecord = 4;
  localparam int unsigned RecordTsCopies = RecordQueueDepth / 8;
  localparam int unsigned TsCopies = TsRecord + RecordTsCopies;

  localparam logic [2:0] AxiSizeRecord = 3'(RecordBytesLog2);
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0010;

  typedef struct packed {
    logic [CheckBits-1:0] check;
    rec_body_t body;
  } ring_record_t;

  typedef struct packed {
    logic [PixelBits-1:0]   pixel;
    logic [PayloadBits-1:0] payload;
  } update_t;

  // Input stage with the check code
  logic                               in_valid_q;
  ring_record_t                       in_record_q;
  logic                               in_stale_q;
  logic                               in_good_q;
  logic                               in_marked;
  logic                               in_stale;
  logic         [         TsBits-1:0] in_next_stamp;
  logic         [         TsBits-1:0] in_sweep_age;
  logic                               in_old_q;
  logic                               in_marked_q;
  logic                               in_drop_q;
  logic                               res_fire;
  logic                               room;
  logic                               upd_room;
  logic                               rec_room;

  // Queues
  logic                               rec_in_ready;
  logic         [RecordCountBits-1:0] rec_count;
  logic                               rec_out_valid;
  logic                               rec_out_ready;
  ring_record_t                       rec_out;
  logic                               rec_out_stale;
  logic         [RecordCountBits-1:0] rec_marked;
  logic                               fifo_drop;
  update_t                            upd_in;
  logic                               upd_push;
  logic                               upd_in_ready;
  logic                               upd_out_valid;
  logic                               upd_out_ready;
  update_t                            upd_out;
  logic                               upd_out_stale;
  logic         [UpdateCountBits-1:0] upd_count;
  logic                               upd_ready;

  // Sweep
  logic                               sweep_busy;
  logic                               sweep_read;
  logic         [      PixelBits-1:0] sweep_pixel;
  logic [TsCopies-1:0][TsBits-1:0]   sweep_ts;
  logic                               sweep_mark;
  logic         [               31:0] sweeps;
  logic                               table_mark;
  logic                               table_mark_q;
  logic                               cand_marked;
  logic         [               31:0] sweep_marked_q;

  // Counters and events
  logic         [               31:0] dropped_fifo_q;
  logic                               evt_result_overflow_q;

  // Both queues reserve a place for the record in the input stage, so a record is taken
  // only when both would fit. The pop of this cycle is not counted, to keep the queue count
  // off the ring writer's commit decision.
  assign upd_room = 32'(upd_count) + 32'(in_valid_q && in_good_q) < UpdateQueueDepth;
  assign rec_room = 32'(rec_count) + 32'(in_valid_q) < RecordQueueDepth;
  assign room = upd_room && rec_room;
  assign res_ready_o = room || res_i.late;
  assign res_fire = res_valid_i && res_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_stale_q  <= 1'b0;
      in_good_q   <= 1'b0;
      in_marked_q <= 1'b0;
      in_old_q    <= 1'b0;
      in_drop_q   <= 1'b0;
    end else begin
      in_old_q    <= in_sweep_age >= TsBits'(StaleTicks);
      in_valid_q  <= res_fire;
      in_drop_q   <= res_fire && !room;
      in_stale_q  <= res_i.stale;
      in_good_q   <= (res_i.body.status.cause == CauseNone) && !res_i.stale;
      in_marked_q <= in_marked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_fire) begin
      in_record_q.check <= record_check(bmb_pkg::rec_body_t'(res_i.body));
      in_record_q.body  <= res_i.body;
    end
  end

  // The age against the sweep time is registered a cycle ahead of the mark pulse
  assign in_next_stamp = res_fire ? res_i.body.timestamp : in_record_q.body.timestamp;
  assign in_sweep_age = sweep_ts[TsInput] - in_next_stamp;
  assign in_marked = sweep_mark && in_valid_q && !in_stale_q && in_old_q;
  assign in_stale = in_stale_q || in_marked;

  // Record queue
  bmb_result_queue #(
      .T       (ring_record_t),
      .Depth   (RecordQueueDepth),
      .TsLsb   (TsLsb),
      .TsCopies(RecordTsCopies)
  ) u_record_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_q && !in_drop_q),
      .in_ready_o (rec_in_ready),
      .in_data_i  (in_record_q),
      .in_stale_i (in_stale),
      .out_valid_o(rec_out_valid),
      .out_ready_i(rec_out_ready),
      .out_data_o (rec_out),
      .out_stale_o(rec_out_stale),
      .mark_i     (sweep_mark),
      .mark_ts_i  (sweep_ts[TsRecord+:RecordTsCopies]),
      .marked_o   (rec_marked),
      .count_o    (rec_count)
  );

  assign fifo_drop = in_valid_q && in_drop_q;

  // Update queue. Its marks are not counted, because each of its records is also in the
  // record queue or has already left it.
  assign upd_in.pixel = in_record_q.body.pixel;
  assign upd_in.payload = {in_record_q.check, in_record_q.body[BodyRestBits-1:0]};
  assign upd_push = in_valid_q && in_good_q && !in_marked && !in_drop_q;
  assign upd_out_ready = upd_ready || upd_out_stale;

  /* verilator lint_off PINCONNECTEMPTY */
  bmb_result_queue #(
      .T    (update_t),
      .Depth(UpdateQueueDepth),
      .TsLsb(TsLsb)
  ) u_update_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_push),
      .in_ready_o (upd_in_ready),
      .in_data_i  (upd_in),
      .in_stale_i (1'b0),
      .out_valid_o(upd_out_valid),
      .out_ready_i(upd_out_ready),
      .out_data_o (upd_out),
      .out_stale_o(upd_out_stale),
      .mark_i     (sweep_mark),
      .mark_ts_i  (sweep_ts[TsUpdate]),
      .marked_o   (),
      .count_o    (upd_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Wrap sweep
  bmb_result_sweep #(
      .Cfg     (Cfg),
      .TsCopies(TsCopies)
  ) u_sweep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (ts_sweep_i),
      .timestamp_i(timestamp_i),
      .busy_o     (sweep_busy),
      .read_o     (sweep_read),
      .pixel_o    (sweep_pixel),
      .ts_o       (sweep_ts),
      .mark_o     (sweep_mark),
      .sweeps_o   (sweeps)
  );

  // Last-good table
  bmb_result_table #(
      .Cfg     (Cfg),
      .lg_req_t(lg_req_t),
      .lg_rsp_t(lg_rsp_t)
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timestamp_i     (timestamp_i),
      .max_age_i       (ctrl_i.max_age),
      .upd_valid_i     (upd_out_valid && !upd_out_stale),
      .upd_pixel_i     (upd_out.pixel),
      .upd_payload_i   (upd_out.payload),
      .upd_ready_o     (upd_ready),
      .sweep_busy_i    (sweep_busy),
      .sweep_read_i    (sweep_read),
      .sweep_pixel_i   (sweep_pixel),
      .sweep_ts_i      (sweep_ts[TsTable]),
      .sweep_mark_o    (table_mark),
      .lg_req_valid_i  (lg_req_valid_i),
      .lg_req_i        (lg_req_i),
      .lg_req_ready_o  (lg_req_ready_o),
      .lg_rsp_valid_o  (lg_rsp_valid_o),
      .lg_rsp_o        (lg_rsp_o),
      .lg_inject_i     (lg_inject_i),
      .lg_inject_done_o(lg_inject_done_o),
      .lg_hold_i       (lg_hold_i),
      .writes_o        (stat_o.table_updates),
      .corrected_o     (stat_o.table_corrected),
      .uncorrectable_o (stat_o.table_uncorrectable),
      .check_errors_o  (stat_o.table_check_errors),
      .evt_corrected_o (evt_table_corrected_o),
      .evt_error_o     (evt_table_error_o)
  );

  // Ring writer
  bmb_result_ring #(
      .Cfg          (Cfg),
      .ring_record_t(ring_record_t)
  ) u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .timestamp_i        (timestamp_i),
      .mark_i             (sweep_mark),
      .mark_ts_i          (sweep_ts[TsCommit]),
      .marked_o           (cand_marked),
      .rec_valid_i        (rec_out_valid),
      .rec_i              (rec_out),
      .rec_stale_i        (rec_out_stale),
      .rec_ready_o        (rec_out_ready),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .wptr_o             (stat_o.wptr),
      .sent_o             (stat_o.sent),
      .dropped_full_o     (stat_o.dropped_full),
      .dropped_age_o      (stat_o.dropped_age),
      .halted_o           (stat_o.halted),
      .rearm_o            (stat_o.ring_rearm),
      .error_addr_o       (stat_o.error_addr),
      .error_cause_o      (stat_o.error_cause),
      .evt_threshold_o    (evt_threshold_o),
      .evt_ring_overflow_o(evt_ring_overflow_o),
      .evt_ring_error_o   (evt_ring_error_o)
  );

  // Counters and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_fifo_q        <= '0;
      evt_result_overflow_q <= 1'b0;
      sweep_marked_q        <= '0;
      table_mark_q          <= 1'b0;
    end else begin
      table_mark_q <= table_mark;
      if (fifo_drop) begin
        dropped_fifo_q <= dropped_fifo_q + 1'b1;
      end
      evt_result_overflow_q <= fifo_drop;
      sweep_marked_q <= sweep_marked_q + 32'(rec_marked) + 32'(in_marked_q) + 32'(cand_marked)
          + 32'(table_mark_q);
    end
  end

  // Outputs
  assign m_axi_awid_o          = '0;
  assign m_axi_awsize_o        = AxiSizeRecord;
  assign m_axi_awburst_o       = AxiBurstIncr;
  assign m_axi_awlock_o        = 1'b0;
  assign m_axi_awcache_o       = AxiCacheModifiable;
  assign m_axi_awprot_o        = '0;
  assign m_axi_awqos_o         = '0;
  assign m_axi_wstrb_o         = '1;

  assign stat_o.dropped_fifo   = dropped_fifo_q;
  assign stat_o.sweeps         = sweeps;
  assign stat_o.sweep_marked   = sweep_marked_q;
  assign evt_result_overflow_o = evt_result_overflow_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert ($bits(ring_record_t) == AxiDataBits);
    assert ($bits(update_t) == PixelBits + PayloadBits);
  end

  // A held record keeps its body, and its stale and late flags can only rise
  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && !res_ready_o |=> res_valid_i && $stable(res_i.body)
      && (res_i.stale || !$past(res_i.stale)) && (res_i.late || !$past(res_i.late)));
  a_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && !in_drop_q |-> rec_in_ready);
  a_drop_late_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop |-> $past(res_i.late));
  a_update_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_push |-> upd_in_ready);
  a_marked_not_to_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_out_valid && upd_out_stale |-> !upd_ready);
  // The update queue holds the estimator only while the sweep holds the table port and the
  // queue drains. A wait for the record queue depends on the interconnect and has no bound.
  logic [PixelBits:0] upd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_wait_q <= '0;
    end else if (upd_room) begin
      upd_wait_q <= '0;
    end else begin
      upd_wait_q <= upd_wait_q + 1'b1;
    end
  end

  a_update_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(upd_wait_q) <= Cfg.Pixels + 8);
`endif

endmodule

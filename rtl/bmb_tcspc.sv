// Bamberg-TCSPC top level: direct time-of-flight histogramming and ranging processor.
// Two TDC event lanes feed the ingress, which checks them and turns accepted events into
// increments for the eight-bank accumulator. The sequencer steps each frame through its
// coarse, gap and fine phases, the peak search places two fine windows per pixel from the
// coarse histogram, and the fine estimator turns the fine histograms into records that the
// result store writes to the host ring over AXI4.
module bmb_tcspc
  import bmb_pkg::*;
#(
  parameter bmb_cfg_t Cfg = CfgDefault,
  parameter type shot_t = bmb_pkg::shot_t,
  parameter type phase_t = bmb_pkg::phase_t,
  parameter type inc_req_t = bmb_pkg::inc_req_t,
  parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
  parameter type scan_word_t = bmb_pkg::scan_word_t,
  parameter type ctx_t = bmb_pkg::ctx_t,
  parameter type win_entry_t = bmb_pkg::win_entry_t,
  parameter type rec_body_t = bmb_pkg::rec_body_t,
  parameter type res_t = bmb_pkg::res_t,
  parameter type lg_req_t = bmb_pkg::lg_req_t,
  parameter type lg_rsp_t = bmb_pkg::lg_rsp_t,
  parameter type maint_req_t = bmb_pkg::maint_req_t,
  parameter type maint_rsp_t = bmb_pkg::maint_rsp_t
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // TDC event lanes
  input  logic [Lanes-1:0]                        ev_valid_i,
  input  logic [Lanes-1:0][PixelBits-1:0]         ev_pixel_i,
  input  logic [Lanes-1:0][TimeBits-1:0]          ev_time_i,
  input  logic [Lanes-1:0]                        ev_parity_i,

  // Shot markers
  input  logic                                    mk_valid_i,
  input  logic [SeqBits-1:0]                      mk_seq_i,
  input  logic                                    mk_parity_i,

  // AXI4 write master into the host ring
  output logic [AxiIdBits-1:0]                    m_axi_awid_o,
  output logic [AxiAddrBits-1:0]                  m_axi_awaddr_o,
  output logic [7:0]                              m_axi_awlen_o,
  output logic [2:0]                              m_axi_awsize_o,
  output logic [1:0]                              m_axi_awburst_o,
  output logic                                    m_axi_awlock_o,
  output logic [3:0]                              m_axi_awcache_o,
  output logic [2:0]                              m_axi_awprot_o,
  output logic [3:0]                              m_axi_awqos_o,
  output logic                                    m_axi_awvalid_o,
  input  logic                                    m_axi_awready_i,
  output logic [AxiDataBits-1:0]                  m_axi_wdata_o,
  output logic [AxiDataBits/8-1:0]                m_axi_wstrb_o,
  output logic                                    m_axi_wlast_o,
  output logic                                    m_axi_wvalid_o,
  input  logic                                    m_axi_wready_i,
  input  logic [AxiIdBits-1:0]                    m_axi_bid_i,
  input  logic [1:0]                              m_axi_bresp_i,
  input  logic                                    m_axi_bvalid_i,
  output logic                                    m_axi_bready_o,

  // APB4 register slave
  input  logic                                    psel_i,
  input  logic                                    penable_i,
  input  logic                                    pwrite_i,
  input  logic [ApbAddrBits-1:0]                  paddr_i,
  input  logic [ApbDataBits-1:0]                  pwdata_i,
  input  logic [ApbDataBits/8-1:0]                pstrb_i,
  input  logic [2:0]                              pprot_i,
  output logic [ApbDataBits-1:0]                  prdata_o,
  output logic                                    pready_o,
  output logic                                    pslverr_o,

  output logic                                    irq_o
);

  // Reset release
  logic rst_n;

  bmb_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Configuration and status
  ctrl_t         ctrl;
  ingress_stat_t ingress_stat;
  seq_stat_t     seq_stat;
  accum_stat_t   accum_stat;
  result_stat_t  result_stat;
  logic [IrqSources-1:0] irq_event;
  logic [TsBits-1:0] timestamp;
  logic              ts_sweep;

  // Ingress and sequencer
  logic       shot_valid;
  shot_t      shot;
  phase_t     phase;
  logic       win_clear;
  logic [1:0] ingress_busy;

  // Ingress and accumulator
  logic      [Lanes-1:0] inc_valid;
  inc_req_t  [Lanes-1:0] inc;
  logic      [Lanes-1:0] inc_ready;
  logic                  clip_valid;
  clip_rpt_t             clip;

  // Accumulator control
  logic       [1:0] drain;
  logic       [1:0] accum_busy;
  scan_cmd_t        scan_cmd;
  logic             scan_busy;
  clear_cmd_t       clear_cmd;
  logic             clear_busy;

  // Scan channel, routed by half
  logic       scan_valid;
  scan_word_t scan;
  logic       scan_ready;
  logic       peak_scan_ready;
  logic       fine_scan_ready;

  // Peak search
  logic                peak_start;
  logic [TagBits-1:0]  peak_tag;
  logic                peak_deadline;
  logic                peak_busy;
  logic                peak_watchdog;
  logic                peak_progress;
  logic                ctx_valid;
  ctx_t                ctx;

  // Fine estimator
  logic                   fine_start;
  frame_info_t            fine_frame;
  logic                   fine_deadline;
  logic                   fine_late;
  logic                   fine_busy;
  logic                   fine_watchdog;
  logic                   fine_progress;
  logic [PixelBits-1:0]   fine_win_pixel;
  win_entry_t             fine_win;
  logic                   res_valid;
  res_t                   res;
  logic                   res_ready;

  // Register windows onto the ingress tables
  logic [PixelBits-1:0] reg_win_pixel;
  win_entry_t           reg_win;
  logic [PixelBits-1:0] loss_rd_pixel;
  logic [LossBits-1:0]  loss_rd_count;
  logic [PixelBits-1:0] ctx_rd_pixel;
  ctx_t                 ctx_rd;

  // Last-good table port of the register unit
  logic       lg_req_valid;
  lg_req_t    lg_req;
  logic       lg_req_ready;
  logic       lg_rsp_valid;
  lg_rsp_t    lg_rsp;
  lg_inject_t lg_inject;
  logic       lg_inject_done;

  // Accumulator maintenance, injection and ECC events
  logic       maint_valid;
  maint_req_t maint_req;
  logic       maint_ready;
  logic       maint_rsp_valid;
  maint_rsp_t maint_rsp;
  inject_t    inject;
  logic       inject_done;
  logic       ecc_valid;
  ecc_evt_t   ecc;

  // Unit event pulses toward the interrupt queue
  logic evt_lane_parity;
  logic evt_marker_parity;
  logic evt_seq_gap;
  logic evt_lane_drop;
  logic evt_deadline;
  logic evt_marker_timeout;
  logic evt_frame_abort;
  logic evt_ring_threshold;
  logic evt_ring_overflow;
  logic evt_result_overflow;
  logic evt_ring_error;
  logic evt_watchdog;
  logic evt_table_error;
  logic evt_table_corrected;

  always_comb begin
    irq_event = '0;
    irq_event[SrcRingThreshold] = evt_ring_threshold;
    irq_event[SrcRingOverflow] = evt_ring_overflow;
    irq_event[SrcResultOverflow] = evt_result_overflow;
    irq_event[SrcLaneDrop] = evt_lane_drop;
    irq_event[SrcRingError] = evt_ring_error;
    irq_event[SrcLaneParity] = evt_lane_parity;
    irq_event[SrcMarkerParity] = evt_marker_parity;
    irq_event[SrcSeqGap] = evt_seq_gap;
    irq_event[SrcFrameAbort] = evt_frame_abort;
    irq_event[SrcEccUncorrectable] = ecc_valid && (ecc.kind inside {EccDouble, EccAddress});
    irq_event[SrcEccCorrected] = (ecc_valid && (ecc.kind == EccCorrected)) || evt_table_corrected;
    irq_event[SrcTableError] = evt_table_error;
    irq_event[SrcWatchdog] = evt_watchdog;
    irq_event[SrcDeadline] = evt_deadline;
    irq_event[SrcMarkerTimeout] = evt_marker_timeout;
  end

  // Scan words of half 0 feed the peak search, half 1 the fine estimator
  assign scan_ready = scan.half ? fine_scan_ready : peak_scan_ready;

  bmb_ingress #(
    .Cfg        (Cfg),
    .shot_t     (shot_t),
    .phase_t    (phase_t),
    .inc_req_t  (inc_req_t),
    .clip_rpt_t (clip_rpt_t),
    .ctx_t      (ctx_t),
    .win_entry_t(win_entry_t)
  ) u_ingress (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .ctrl_i            (ctrl),
    .ev_valid_i        (ev_valid_i),
    .ev_pixel_i        (ev_pixel_i),
    .ev_time_i         (ev_time_i),
    .ev_parity_i       (ev_parity_i),
    .mk_valid_i        (mk_valid_i),
    .mk_seq_i          (mk_seq_i),
    .mk_parity_i       (mk_parity_i),
    .shot_valid_o      (shot_valid),
    .shot_o            (shot),
    .phase_i           (phase),
    .win_clear_i       (win_clear),
    .ctx_valid_i       (ctx_valid),
    .ctx_i             (ctx),
    .inc_valid_o       (inc_valid),
    .inc_o             (inc),
    .inc_ready_i       (inc_ready),
    .clip_valid_i      (clip_valid),
    .clip_i            (clip),
    .busy_o            (ingress_busy),
    .fine_win_pixel_i  (fine_win_pixel),
    .fine_win_o        (fine_win),
    .reg_win_pixel_i   (reg_win_pixel),
    .reg_win_o         (reg_win),
    .loss_rd_pixel_i   (loss_rd_pixel),
    .loss_rd_count_o   (loss_rd_count),
    .stat_o            (ingress_stat),
    .evt_lane_parity_o (evt_lane_parity),
    .evt_marker_parity_o(evt_marker_parity),
    .evt_seq_gap_o     (evt_seq_gap),
    .evt_lane_drop_o   (evt_lane_drop)
  );

  bmb_accum #(
    .Cfg        (Cfg),
    .inc_req_t  (inc_req_t),
    .clip_rpt_t (clip_rpt_t),
    .scan_word_t(scan_word_t),
    .maint_req_t(maint_req_t),
    .maint_rsp_t(maint_rsp_t)
  ) u_accum (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .inc_valid_i    (inc_valid),
    .inc_i          (inc),
    .inc_ready_o    (inc_ready),
    .drain_i        (drain),
    .busy_o         (accum_busy),
    .scan_cmd_i     (scan_cmd),
    .scan_busy_o    (scan_busy),
    .scan_valid_o   (scan_valid),
    .scan_o         (scan),
    .scan_ready_i   (scan_ready),
    .clip_valid_o   (clip_valid),
    .clip_o         (clip),
    .clear_cmd_i    (clear_cmd),
    .clear_busy_o   (clear_busy),
    .maint_valid_i  (maint_valid),
    .maint_req_i    (maint_req),
    .maint_ready_o  (maint_ready),
    .maint_rsp_valid_o(maint_rsp_valid),
    .maint_rsp_o    (maint_rsp),
    .inject_i       (inject),
    .inject_done_o  (inject_done),
    .ecc_valid_o    (ecc_valid),
    .ecc_o          (ecc),
    .stat_o         (accum_stat)
  );

  bmb_peak #(
    .Cfg        (Cfg),
    .scan_word_t(scan_word_t),
    .ctx_t      (ctx_t)
  ) u_peak (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .start_i     (peak_start),
    .tag_i       (peak_tag),
    .deadline_i  (peak_deadline),
    .watchdog_i  (peak_watchdog),
    .busy_o      (peak_busy),
    .progress_o  (peak_progress),
    .scan_valid_i(scan_valid && !scan.half),
    .scan_i      (scan),
    .scan_ready_o(peak_scan_ready),
    .ctx_valid_o (ctx_valid),
    .ctx_o       (ctx)
  );

  bmb_fine #(
    .Cfg        (Cfg),
    .scan_word_t(scan_word_t),
    .ctx_t      (ctx_t),
    .win_entry_t(win_entry_t),
    .rec_body_t (rec_body_t),
    .res_t      (res_t)
  ) u_fine (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .ctx_valid_i (ctx_valid),
    .ctx_i       (ctx),
    .win_pixel_o (fine_win_pixel),
    .win_i       (fine_win),
    .start_i     (fine_start),
    .frame_i     (fine_frame),
    .deadline_i  (fine_deadline),
    .late_i      (fine_late),
    .watchdog_i  (fine_watchdog),
    .busy_o      (fine_busy),
    .progress_o  (fine_progress),
    .timestamp_i (timestamp),
    .ts_sweep_i  (ts_sweep),
    .ctx_rd_pixel_i(ctx_rd_pixel),
    .ctx_rd_o    (ctx_rd),
    .scan_valid_i(scan_valid && scan.half),
    .scan_i      (scan),
    .scan_ready_o(fine_scan_ready),
    .res_valid_o (res_valid),
    .res_o       (res),
    .res_ready_i (res_ready)
  );

  bmb_seq #(
    .Cfg    (Cfg),
    .shot_t (shot_t),
    .phase_t(phase_t)
  ) u_seq (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ctrl_i             (ctrl),
    .shot_valid_i       (shot_valid),
    .shot_i             (shot),
    .phase_o            (phase),
    .win_clear_o        (win_clear),
    .ingress_busy_i     (ingress_busy),
    .accum_busy_i       (accum_busy),
    .drain_o            (drain),
    .scan_cmd_o         (scan_cmd),
    .scan_busy_i        (scan_busy),
    .clear_cmd_o        (clear_cmd),
    .clear_busy_i       (clear_busy),
    .peak_start_o       (peak_start),
    .peak_tag_o         (peak_tag),
    .peak_deadline_o    (peak_deadline),
    .peak_busy_i        (peak_busy),
    .fine_start_o       (fine_start),
    .fine_frame_o       (fine_frame),
    .fine_deadline_o    (fine_deadline),
    .fine_late_o        (fine_late),
    .fine_busy_i        (fine_busy),
    .peak_progress_i    (peak_progress),
    .fine_progress_i    (fine_progress),
    .peak_watchdog_o    (peak_watchdog),
    .fine_watchdog_o    (fine_watchdog),
    .timestamp_o        (timestamp),
    .ts_sweep_o         (ts_sweep),
    .stat_o             (seq_stat),
    .evt_deadline_o     (evt_deadline),
    .evt_marker_timeout_o(evt_marker_timeout),
    .evt_frame_abort_o  (evt_frame_abort),
    .evt_watchdog_o     (evt_watchdog)
  );

  bmb_result #(
    .Cfg       (Cfg),
    .rec_body_t(rec_body_t),
    .res_t     (res_t),
    .lg_req_t  (lg_req_t),
    .lg_rsp_t  (lg_rsp_t)
  ) u_result (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .ctrl_i               (ctrl),
    .timestamp_i          (timestamp),
    .ts_sweep_i           (ts_sweep),
    .res_valid_i          (res_valid),
    .res_i                (res),
    .res_ready_o          (res_ready),
    .m_axi_awid_o         (m_axi_awid_o),
    .m_axi_awaddr_o       (m_axi_awaddr_o),
    .m_axi_awlen_o        (m_axi_awlen_o),
    .m_axi_awsize_o       (m_axi_awsize_o),
    .m_axi_awburst_o      (m_axi_awburst_o),
    .m_axi_awlock_o       (m_axi_awlock_o),
    .m_axi_awcache_o      (m_axi_awcache_o),
    .m_axi_awprot_o       (m_axi_awprot_o),
    .m_axi_awqos_o        (m_axi_awqos_o),
    .m_axi_awvalid_o      (m_axi_awvalid_o),
    .m_axi_awready_i      (m_axi_awready_i),
    .m_axi_wdata_o        (m_axi_wdata_o),
    .m_axi_wstrb_o        (m_axi_wstrb_o),
    .m_axi_wlast_o        (m_axi_wlast_o),
    .m_axi_wvalid_o       (m_axi_wvalid_o),
    .m_axi_wready_i       (m_axi_wready_i),
    .m_axi_bid_i          (m_axi_bid_i),
    .m_axi_bresp_i        (m_axi_bresp_i),
    .m_axi_bvalid_i       (m_axi_bvalid_i),
    .m_axi_bready_o       (m_axi_bready_o),
    .stat_o               (result_stat),
    .evt_threshold_o      (evt_ring_threshold),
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
    .evt_table_error_o    (evt_table_error),
    .evt_table_corrected_o(evt_table_corrected)
  );

  bmb_regs #(
    .Cfg        (Cfg),
    .win_entry_t(win_entry_t),
    .maint_req_t(maint_req_t),
    .maint_rsp_t(maint_rsp_t),
    .ctx_t      (ctx_t),
    .lg_req_t   (lg_req_t),
    .lg_rsp_t   (lg_rsp_t)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .ctrl_o           (ctrl),
    .ingress_stat_i   (ingress_stat),
    .seq_stat_i       (seq_stat),
    .accum_stat_i     (accum_stat),
    .result_stat_i    (result_stat),
    .win_pixel_o      (reg_win_pixel),
    .win_i            (reg_win),
    .loss_rd_pixel_o  (loss_rd_pixel),
    .loss_rd_count_i  (loss_rd_count),
    .maint_valid_o    (maint_valid),
    .maint_req_o      (maint_req),
    .maint_ready_i    (maint_ready),
    .maint_rsp_valid_i(maint_rsp_valid),
    .maint_rsp_i      (maint_rsp),
    .inject_o         (inject),
    .inject_done_i    (inject_done),
    .ecc_valid_i      (ecc_valid),
    .ecc_i            (ecc),
    .ctx_rd_pixel_o   (ctx_rd_pixel),
    .ctx_rd_i         (ctx_rd),
    .lg_req_valid_o   (lg_req_valid),
    .lg_req_o         (lg_req),
    .lg_req_ready_i   (lg_req_ready),
    .lg_rsp_valid_i   (lg_rsp_valid),
    .lg_rsp_i         (lg_rsp),
    .lg_inject_o      (lg_inject),
    .lg_inject_done_i (lg_inject_done),
    .irq_event_i      (irq_event),
    .irq_o            (irq_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // No port takes a transfer while the logic behind it is in reset
  assert property (@(posedge clk_i) !rst_n |-> !pready_o && !m_axi_bready_o && !m_axi_awvalid_o
                                               && !m_axi_wvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(irq_o));
  assert property (@(posedge clk_i) disable iff (!rst_n) scan_valid |-> !$isunknown(scan.half));
  assert property (@(posedge clk_i) disable iff (!rst_n) !(peak_start && fine_start));

  // A run with no estimation left (after its deadline, or an aborted frame) sends the rest of
  // its records at one per cycle once they are late, because the store takes them at once
  logic                 fine_dead_q;
  logic                 fine_marked_late_q;
  logic [PixelBits+1:0] fine_late_cycles_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fine_dead_q        <= 1'b0;
      fine_marked_late_q <= 1'b0;
      fine_late_cycles_q <= '0;
    end else if (fine_start) begin
      fine_dead_q        <= fine_frame.aborted;
      fine_marked_late_q <= 1'b0;
      fine_late_cycles_q <= '0;
    end else begin
      if (fine_busy && fine_deadline) begin
        fine_dead_q <= 1'b1;
      end
      if (fine_busy && fine_late) begin
        fine_marked_late_q <= 1'b1;
      end
      if (!fine_busy) begin
        fine_late_cycles_q <= '0;
      end else if (fine_dead_q && fine_marked_late_q) begin
        fine_late_cycles_q <= fine_late_cycles_q + 1'b1;
      end
    end
  end

  a_fine_late_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(fine_late_cycles_q) <= Cfg.Pixels + 2);
`endif

endmodule

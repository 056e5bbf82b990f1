// Ingress: checks the two event lanes and the shot markers and turns accepted events into
// histogram increments. Markers are registered at the port and decoded into shot_o one
// cycle later (stage 2). Events are registered at the port in the same way and meet phase_i
// in stage 3, the cycle after their marker was presented, so the sequencer's phase change
// for a new shot applies to the events that arrived with its marker.
module bmb_ingress
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type shot_t = bmb_pkg::shot_t,
    parameter type phase_t = bmb_pkg::phase_t,
    parameter type inc_req_t = bmb_pkg::inc_req_t,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
    parameter type ctx_t = bmb_pkg::ctx_t,
    parameter type win_entry_t = bmb_pkg::win_entry_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Only the window length and the sequence limit are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                        ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    Lanes-1:0]                ev_valid_i,
    input  logic          [    Lanes-1:0][PixelBits-1:0] ev_pixel_i,
    input  logic          [    Lanes-1:0][ TimeBits-1:0] ev_time_i,
    input  logic          [    Lanes-1:0]                ev_parity_i,
    input  logic                                         mk_valid_i,
    input  logic          [  SeqBits-1:0]                mk_seq_i,
    input  logic                                         mk_parity_i,
    output logic                                         shot_valid_o,
    output shot_t                                        shot_o,
    input  phase_t                                       phase_i,
    input  logic                                         win_clear_i,
    input  logic                                         ctx_valid_i,
    input  ctx_t                                         ctx_i,
    output logic          [    Lanes-1:0]                inc_valid_o,
    output inc_req_t      [    Lanes-1:0]                inc_o,
    input  logic          [    Lanes-1:0]                inc_ready_i,
    input  logic                                         clip_valid_i,
    input  clip_rpt_t                                    clip_i,
    output logic          [          1:0]                busy_o,
    input  logic          [PixelBits-1:0]                fine_win_pixel_i,
    output win_entry_t                                   fine_win_o,
    input  logic          [PixelBits-1:0]                reg_win_pixel_i,
    output win_entry_t                                   reg_win_o,
    input  logic          [PixelBits-1:0]                loss_rd_pixel_i,
    output logic          [ LossBits-1:0]                loss_rd_count_o,
    output ingress_stat_t                                stat_o,
    output logic                                         evt_lane_parity_o,
    output logic                                         evt_marker_parity_o,
    output logic                                         evt_seq_gap_o,
    output logic                                         evt_lane_drop_o
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned ReadPorts = Lanes + 2;
  localparam int unsigned PortFine = Lanes;
  localparam int unsigned PortReg = Lanes + 1;
  localparam int unsigned StatBits = 32;

  // Build checks
  if (Cfg.Pixels > PixelsMax || Cfg.Pixels != (1 << clog2(Cfg.Pixels))) begin : gen_bad_pixels
    $error("Cfg.Pixels must be a power of two up to %0d", PixelsMax);
  end
  if (Cfg.CoarseBins != (1 << clog2(
          Cfg.CoarseBins
      )) || clog2(
          Cfg.CoarseBins
      ) > TimeBits || clog2(
          Cfg.CoarseBins
      ) - 2 > WordMaxBits) begin : gen_bad_coarse
    $error("Cfg.CoarseBins must be a power of two that fits the time and word fields");
  end
  if (Cfg.FineBins != (1 << clog2(
          Cfg.FineBins
      )) || clog2(
          Cfg.FineBins
      ) >= TimeBits || clog2(
          Cfg.FineBins
      ) - 1 > WordMaxBits) begin : gen_bad_fine
    $error("Cfg.FineBins must be a power of two that fits the time and word fields");
  end
  if (!fine_geometry_ok(Cfg)) begin : gen_bad_fine_ticks
    $error("Cfg.FineBins x Cfg.FineBinTicks must be two coarse bins, in power-of-two bins");
  end

  // Marker port register (stage 1)
  logic               mk_valid;
  logic [SeqBits-1:0] mk_seq;
  logic               mk_parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mk_valid  <= 1'b0;
      mk_seq    <= '0;
      mk_parity <= 1'b0;
    end else begin
      mk_valid  <= mk_valid_i;
      mk_seq    <= mk_seq_i;
      mk_parity <= mk_parity_i;
    end
  end

  // Sequence check
  logic                seq_seen;
  logic  [SeqBits-1:0] last_seq;
  logic                mk_good;
  logic                mk_bad;
  logic  [SeqBits-1:0] seq_delta;
  logic  [SeqBits-1:0] seq_skipped;
  logic                seq_next;
  logic                seq_in_limit;
  logic                seq_gap;
  logic                seq_jump;
  shot_t               shot;

  assign mk_bad       = mk_valid && ^{mk_seq, mk_parity};
  assign mk_good      = mk_valid && !(^{mk_seq, mk_parity});

  // The skipped count is seq - last - 1, formed as seq + ~last beside the delta
  assign seq_delta    = mk_seq - last_seq;
  assign seq_skipped  = mk_seq + ~last_seq;
  assign seq_next     = seq_skipped == '0;
  assign seq_in_limit = seq_delta <= ctrl_i.seq_limit;
  assign seq_gap      = seq_seen && !seq_next && (seq_delta != '0) && seq_in_limit;
  assign seq_jump     = seq_seen && !seq_next && ((seq_delta == '0) || !seq_in_limit);

  always_comb begin
    shot = '0;
    shot.seq = mk_seq;
    shot.lost = seq_gap ? seq_skipped : '0;
    shot.jump = seq_jump;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_seen <= 1'b0;
      last_seq <= '0;
    end else if (mk_good) begin
      seq_seen <= 1'b1;
      last_seq <= mk_seq;
    end
  end

  // Shot register (stage 2)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shot_valid_o        <= 1'b0;
      shot_o              <= '0;
      evt_marker_parity_o <= 1'b0;
      evt_seq_gap_o       <= 1'b0;
    end else begin
      shot_valid_o        <= mk_good;
      shot_o              <= shot;
      evt_marker_parity_o <= mk_bad;
      evt_seq_gap_o       <= mk_good && seq_gap;
    end
  end

  // Window table
  logic       [ReadPorts-1:0][PixelBits-1:0] read_pixel;
  win_entry_t [ReadPorts-1:0]                read_entry;

  assign read_pixel[PortFine] = fine_win_pixel_i;
  assign read_pixel[PortReg]  = reg_win_pixel_i;
  assign fine_win_o           = read_entry[PortFine];
  assign reg_win_o            = read_entry[PortReg];

  bmb_window_table #(
      .Cfg        (Cfg),
      .ctx_t      (ctx_t),
      .win_entry_t(win_entry_t),
      .ReadPorts  (ReadPorts)
  ) u_window_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (win_clear_i),
      .write_i     (ctx_valid_i),
      .ctx_i       (ctx_i),
      .read_pixel_i(read_pixel),
      .read_entry_o(read_entry)
  );

  // Lanes
  logic [Lanes-1:0]                lane_rej_parity;
  logic [Lanes-1:0]                lane_rej_pixel;
  logic [Lanes-1:0]                lane_rej_window;
  logic [Lanes-1:0]                lane_rej_phase;
  logic [Lanes-1:0]                lane_rej_fine;
  logic [Lanes-1:0]                lane_accepted;
  logic [Lanes-1:0]                lane_dropped;
  logic [Lanes-1:0][PixelBits-1:0] lane_drop_pixel;
  logic [Lanes-1:0][          1:0] lane_busy;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    bmb_ingress_lane #(
        .Cfg        (Cfg),
        .phase_t    (phase_t),
        .inc_req_t  (inc_req_t),
        .win_entry_t(win_entry_t),
        .FifoDepth  (FifoDepth)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .window_ticks_i(ctrl_i.window_ticks),
        .ev_valid_i    (ev_valid_i[lane]),
        .ev_pixel_i    (ev_pixel_i[lane]),
        .ev_time_i     (ev_time_i[lane]),
        .ev_parity_i   (ev_parity_i[lane]),
        .win_pixel_o   (read_pixel[lane]),
        .win_i         (read_entry[lane]),
        .phase_i       (phase_i),
        .inc_valid_o   (inc_valid_o[lane]),
        .inc_o         (inc_o[lane]),
        .inc_ready_i   (inc_ready_i[lane]),
        .rej_parity_o  (lane_rej_parity[lane]),
        .rej_pixel_o   (lane_rej_pixel[lane]),
        .rej_window_o  (lane_rej_window[lane]),
        .rej_phase_o   (lane_rej_phase[lane]),
        .rej_fine_o    (lane_rej_fine[lane]),
        .accepted_o    (lane_accepted[lane]),
        .dropped_o     (lane_dropped[lane]),
        .drop_pixel_o  (lane_drop_pixel[lane]),
        .busy_o        (lane_busy[lane])
    );
  end

  always_comb begin
    busy_o = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      busy_o |= lane_busy[lane];
    end
  end

  assign evt_lane_parity_o = |lane_rej_parity;
  assign evt_lane_drop_o   = |lane_dropped;

  // Loss counters
  bmb_loss_counters #(
      .Cfg       (Cfg),
      .clip_rpt_t(clip_rpt_t)
  ) u_loss_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drop_valid_i(lane_dropped),
      .drop_pixel_i(lane_drop_pixel),
      .clip_valid_i(clip_valid_i),
      .clip_i      (clip_i),
      .read_pixel_i(loss_rd_pixel_i),
      .read_count_o(loss_rd_count_o)
  );

  // Status counters
  function automatic logic [StatBits-1:0] lane_sum(logic [Lanes-1:0] strobes);
    logic [StatBits-1:0] sum = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      sum += StatBits'(strobes[lane]);
    end
    return sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o.rej_parity    <= stat_o.rej_parity + lane_sum(lane_rej_parity);
      stat_o.rej_pixel     <= stat_o.rej_pixel + lane_sum(lane_rej_pixel);
      stat_o.rej_window    <= stat_o.rej_window + lane_sum(lane_rej_window);
      stat_o.rej_phase     <= stat_o.rej_phase + lane_sum(lane_rej_phase);
      stat_o.rej_fine      <= stat_o.rej_fine + lane_sum(lane_rej_fine);
      stat_o.accepted      <= stat_o.accepted + lane_sum(lane_accepted);
      stat_o.dropped       <= stat_o.dropped + lane_sum(lane_dropped);
      stat_o.marker_parity <= stat_o.marker_parity + StatBits'(evt_marker_parity_o);
      stat_o.shots_lost    <= stat_o.shots_lost + StatBits'(shot_valid_o ? shot_o.lost : '0);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ShotStage = 2;

  // A good marker at the ports is presented exactly ShotStage cycles later. Events meet
  // phase_i one stage after that, in the check stage of bmb_ingress_lane.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mk_valid_i && !(^{mk_seq_i, mk_parity_i}), ShotStage
  ) |-> shot_valid_o && (shot_o.seq == $past(
      mk_seq_i, ShotStage
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mk_valid_i && (^{mk_seq_i, mk_parity_i}), ShotStage
  ) |-> !shot_valid_o && evt_marker_parity_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) shot_valid_o && shot_o.jump |->
                   shot_o.lost == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_seq_gap_o == (shot_valid_o
                   && (shot_o.lost != '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) shot_valid_o && (shot_o.lost != '0)
                   |-> shot_o.lost < $past(
      ctrl_i.seq_limit
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      shot_valid_o
  ) && !$isunknown(
      inc_valid_o
  ) && !$isunknown(
      busy_o
  ));
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_channel_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_valid_o[lane] |->
                     busy_o[inc_o[lane].half]);
  end
`endif

endmodule

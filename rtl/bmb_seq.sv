// Frame sequencer. The marker decision (bmb_seq_frame) places each shot marker in its frame
// and says when a phase ends, and the half jobs (bmb_seq_jobs) drain each half and hand it to
// the scan (peak search or fine estimator) or to the clear engine. Here we keep the consumers'
// deadlines, including the tail deadline after the last frame, queue aborted frames for their
// sequence records and register every command to the neighbours.
module bmb_seq
  import bmb_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Frame control is the same in every build.
    parameter bmb_cfg_t Cfg = CfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type shot_t = bmb_pkg::shot_t,
    parameter type phase_t = bmb_pkg::phase_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Only the assertions' disable condition samples the reset on the clock, which is harmless.
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the enable, the frame counts, the marker timeout, the prescaler and the watchdog
    // limit are read here.
    input ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic shot_valid_i,
    input shot_t shot_i,
    output phase_t phase_o,
    output logic win_clear_o,
    input logic [1:0] ingress_busy_i,
    input logic [1:0] accum_busy_i,
    output logic [1:0] drain_o,
    output scan_cmd_t scan_cmd_o,
    input logic scan_busy_i,
    output clear_cmd_t clear_cmd_o,
    input logic clear_busy_i,
    output logic peak_start_o,
    output logic [TagBits-1:0] peak_tag_o,
    output logic peak_deadline_o,
    input logic peak_busy_i,
    output logic fine_start_o,
    output frame_info_t fine_frame_o,
    output logic fine_deadline_o,
    output logic fine_late_o,
    input logic fine_busy_i,
    input logic peak_progress_i,
    input logic fine_progress_i,
    output logic peak_watchdog_o,
    output logic fine_watchdog_o,
    output logic [TsBits-1:0] timestamp_o,
    output logic ts_sweep_o,
    output seq_stat_t stat_o,
    output logic evt_deadline_o,
    output logic evt_marker_timeout_o,
    output logic evt_frame_abort_o,
    output logic evt_watchdog_o
);

  localparam logic HalfCoarse = 1'b0;
  localparam logic HalfFine = 1'b1;
  localparam int unsigned CyclesPerShot = 1125;
  localparam int unsigned TailBits = SeqBits + clog2(CyclesPerShot);
  localparam int unsigned TimeoutBits = $bits(ctrl_i.marker_timeout);
  localparam int unsigned PrescaleBits = $bits(ctrl_i.ts_prescale);
  localparam int unsigned WatchdogBits = $bits(ctrl_i.watchdog_cycles);
  localparam int unsigned CountBits = 32;
  localparam int unsigned AbortDepth = 4;

  // An event checked against the old phase can sit between the ingress check and its busy
  // flag for one or two cycles, so a drain ends only after this many quiet cycles in a row.
  localparam int unsigned DrainQuietCycles = 4;

  // Timestamp and wrap sweep
  logic [TsBits-1:0] timestamp_q;
  logic sweep;

  bmb_seq_timestamp #(
      .PrescaleBits(PrescaleBits)
  ) u_timestamp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .prescale_i (ctrl_i.ts_prescale),
      .timestamp_o(timestamp_q),
      .sweep_o    (sweep)
  );

  // Frame state and marker decisions
  logic in_frame_q;
  phase_e phase_q;
  logic accept_q;
  logic [FrameBits-1:0] frame_q;
  logic [CountBits-1:0] frames_q;
  logic gap_q;
  logic fine_q;
  logic end_q;
  logic abort_q;
  logic timeout_q;
  phase_e event_phase_q;
  logic end_tail_q;
  frame_info_t end_frame;
  frame_info_t aborted_frame;
  logic decision_pending;
  logic [TailBits-1:0] tail_cycles_q;

  // Per-half jobs and engines
  logic [1:0] job_q;
  logic [1:0] job_clear_q;
  logic [1:0] job_set;
  logic fine_job_set;
  logic [1:0] drained;
  logic [1:0] half_free;
  frame_info_t job_frame;

  logic scan_run_q;
  logic scan_half_q;
  logic scan_done;
  logic clear_after_scan_q;
  logic clear_run_q;
  logic [1:0] clear_halves_q;
  logic cleared_q;
  logic peak_run_q;
  logic peak_done;
  logic peak_pending;
  logic fine_run_q;
  logic fine_pending;

  logic launch_peak;
  logic launch_fine;
  logic launch_abort;
  logic abort_valid;
  logic abort_full;
  logic abort_run_q;
  logic fine_job_first;
  frame_info_t abort_head;
  logic [1:0] launch_clear;

  // Deadlines and watchdogs
  logic peak_fire;
  logic peak_miss;
  logic fine_fire;
  logic fine_fired_q;
  logic fine_run_late;
  logic fine_miss;
  logic peak_watchdog;
  logic fine_watchdog;
  logic scan_stop;
  logic tail_run_q;
  logic [TailBits-1:0] tail_count_q;
  logic tail_expired;

  // A frame starts once the power-up clear is done, half 0 is free with no clear waiting and
  // the abort queue has room
  logic start_ready;

  assign start_ready = cleared_q && half_free[HalfCoarse] && !(|(job_q & job_clear_q))
                     && !clear_run_q && !abort_full;

  bmb_seq_frame #(
      .shot_t       (shot_t),
      .TailBits     (TailBits),
      .CyclesPerShot(CyclesPerShot),
      .TimeoutBits  (TimeoutBits),
      .CountBits    (CountBits)
  ) u_frame (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (ctrl_i.enable),
      .coarse_shots_i    (ctrl_i.coarse_shots),
      .gap_shots_i       (ctrl_i.gap_shots),
      .fine_shots_i      (ctrl_i.fine_shots),
      .marker_timeout_i  (ctrl_i.marker_timeout),
      .shot_valid_i      (shot_valid_i),
      .shot_i            (shot_i),
      .timestamp_i       (timestamp_q),
      .sweep_i           (sweep),
      .start_ready_i     (start_ready),
      .half_free_i       (half_free),
      .job_set_i         (job_set),
      .in_frame_o        (in_frame_q),
      .phase_o           (phase_q),
      .accept_o          (accept_q),
      .frame_o           (frame_q),
      .frames_o          (frames_q),
      .gap_o             (gap_q),
      .fine_o            (fine_q),
      .end_o             (end_q),
      .abort_o           (abort_q),
      .timeout_o         (timeout_q),
      .event_phase_o     (event_phase_q),
      .end_tail_o        (end_tail_q),
      .end_frame_o       (end_frame),
      .aborted_frame_o   (aborted_frame),
      .decision_pending_o(decision_pending),
      .tail_cycles_o     (tail_cycles_q)
  );

  // Drain, scan and clear of the halves
  bmb_seq_halves #(
      .DrainQuietCycles(DrainQuietCycles)
  ) u_halves (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_i             (job_q),
      .ingress_busy_i    (ingress_busy_i),
      .accum_busy_i      (accum_busy_i),
      .scan_launch_i     (launch_peak || launch_fine),
      .scan_half_i       (launch_fine),
      .scan_busy_i       (scan_busy_i),
      .scan_cut_coarse_i (abort_q && (event_phase_q != PhaseCoarse)),
      .clear_launch_i    (launch_clear),
      .clear_busy_i      (clear_busy_i),
      .drained_o         (drained),
      .free_o            (half_free),
      .scan_run_o        (scan_run_q),
      .scan_half_o       (scan_half_q),
      .scan_done_o       (scan_done),
      .clear_after_scan_o(clear_after_scan_q),
      .clear_run_o       (clear_run_q),
      .clear_halves_o    (clear_halves_q),
      .cleared_o         (cleared_q)
  );

  assign drain_o = job_q;

  // Jobs and launch
  bmb_seq_jobs u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .timestamp_i       (timestamp_q),
      .sweep_i           (sweep),
      .gap_i             (gap_q),
      .end_i             (end_q),
      .abort_i           (abort_q),
      .event_phase_i     (event_phase_q),
      .decision_pending_i(decision_pending),
      .end_frame_i       (end_frame),
      .drained_i         (drained),
      .scan_run_i        (scan_run_q),
      .scan_half_i       (scan_half_q),
      .scan_busy_i       (scan_busy_i),
      .scan_done_i       (scan_done),
      .clear_after_scan_i(clear_after_scan_q),
      .clear_run_i       (clear_run_q),
      .clear_busy_i      (clear_busy_i),
      .clear_halves_i    (clear_halves_q),
      .peak_run_i        (peak_run_q),
      .peak_busy_i       (peak_busy_i),
      .fine_run_i        (fine_run_q),
      .fine_busy_i       (fine_busy_i),
      .abort_valid_i     (abort_valid),
      .fine_job_first_i  (fine_job_first),
      .job_o             (job_q),
      .job_clear_o       (job_clear_q),
      .job_set_o         (job_set),
      .fine_job_set_o    (fine_job_set),
      .peak_pending_o    (peak_pending),
      .fine_pending_o    (fine_pending),
      .launch_peak_o     (launch_peak),
      .launch_fine_o     (launch_fine),
      .launch_abort_o    (launch_abort),
      .launch_clear_o    (launch_clear),
      .abort_run_o       (abort_run_q),
      .job_frame_o       (job_frame)
  );

  // Aborted frames waiting for their records
  bmb_seq_abort_queue #(
      .Depth(AbortDepth),
      .frame_info_t(frame_info_t)
  ) u_aborts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .timestamp_i(timestamp_q),
      .sweep_i    (sweep),
      .push_i     (abort_q),
      .frame_i    (aborted_frame),
      .pop_i      (launch_abort),
      .job_set_i  (fine_job_set),
      .job_first_o(fine_job_first),
      .valid_o    (abort_valid),
      .full_o     (abort_full),
      .head_o     (abort_head)
  );

  // Engine trackers with their deadlines and watchdogs
  /* verilator lint_off PINCONNECTEMPTY */
  bmb_seq_tracker #(
      .WatchdogBits(WatchdogBits)
  ) u_peak_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .launch_i         (launch_peak),
      .busy_i           (peak_busy_i),
      .pending_i        (peak_pending),
      .request_i        (fine_q && (gap_q || peak_pending || peak_run_q)),
      .cancel_i         (abort_q && (event_phase_q != PhaseCoarse) && peak_run_q),
      .exempt_i         (1'b0),
      .progress_i       (peak_progress_i),
      .watchdog_cycles_i(ctrl_i.watchdog_cycles),
      .run_o            (peak_run_q),
      .done_o           (peak_done),
      .fire_o           (peak_fire),
      .miss_o           (peak_miss),
      .late_o           (),
      .watchdog_o       (peak_watchdog)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Sequence records take no deadline, and the end of an estimation needs no pulse here. A
  // run that has had its deadline takes no second one while its records wait for the result
  // store, and a request meant for the job behind it turns the run late instead.
  /* verilator lint_off PINCONNECTEMPTY */
  bmb_seq_tracker #(
      .WatchdogBits(WatchdogBits)
  ) u_fine_tracker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .launch_i         (launch_fine || launch_abort),
      .busy_i           (fine_busy_i),
      .pending_i        (fine_pending),
      .request_i        ((gap_q || tail_expired) && (fine_pending || (fine_run_q && !abort_run_q))),
      .cancel_i         (1'b0),
      .exempt_i         (abort_run_q || fine_fired_q),
      .progress_i       (fine_progress_i),
      .watchdog_cycles_i(ctrl_i.watchdog_cycles),
      .run_o            (fine_run_q),
      .done_o           (),
      .fire_o           (fine_fire),
      .miss_o           (fine_miss),
      .late_o           (fine_run_late),
      .watchdog_o       (fine_watchdog)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_fired_q <= 1'b0;
    end else if (launch_fine || launch_abort) begin
      fine_fired_q <= 1'b0;
    end else if (fine_fire) begin
      fine_fired_q <= 1'b1;
    end
  end

  // Tail deadline. Markers may have stopped after the last frame, so the tail counts cycles
  // for the C + G shots that would have come before the next gap.
  assign tail_expired = tail_run_q && (tail_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_run_q   <= 1'b0;
      tail_count_q <= '0;
    end else if (fine_job_set && end_tail_q) begin
      tail_run_q   <= 1'b1;
      tail_count_q <= tail_cycles_q;
    end else if (tail_expired) begin
      tail_run_q <= 1'b0;
    end else if (tail_run_q) begin
      tail_count_q <= tail_count_q - 1'b1;
    end
  end

  assign scan_stop = scan_run_q && scan_busy_i
                   && ((peak_fire && (scan_half_q == HalfCoarse))
                    || (fine_fire && (scan_half_q == HalfFine)));

  // Status counters
  logic [CountBits-1:0] turnaround_q;
  logic [CountBits-1:0] degraded_frames_q;
  logic [CountBits-1:0] deadline_misses_q;
  logic [CountBits-1:0] watchdogs_q;
  logic idle_q;

  bmb_seq_stats #(
      .CountBits(CountBits)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .gap_start_i      (gap_q && job_set[HalfCoarse]),
      .peak_launch_i    (launch_peak),
      .peak_done_i      (peak_done),
      .abort_i          (abort_q),
      .degraded_end_i   (end_q && end_frame.degraded),
      .peak_miss_i      (peak_miss),
      .fine_miss_i      (fine_miss),
      .peak_watchdog_i  (peak_watchdog),
      .fine_watchdog_i  (fine_watchdog),
      .turnaround_o     (turnaround_q),
      .degraded_frames_o(degraded_frames_q),
      .deadline_misses_o(deadline_misses_q),
      .watchdogs_o      (watchdogs_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= cleared_q && !in_frame_q && !decision_pending && (job_q == '0) && !abort_valid
              && !scan_run_q && !clear_run_q && !peak_run_q && !fine_run_q && !scan_busy_i
              && !clear_busy_i && !peak_busy_i && !fine_busy_i;
    end
  end

  // Command and event registers
  scan_cmd_t scan_cmd_q;
  clear_cmd_t clear_cmd_q;
  logic peak_start_q;
  logic [TagBits-1:0] peak_tag_q;
  logic peak_deadline_q;
  logic fine_start_q;
  frame_info_t fine_frame_q;
  logic fine_deadline_q;
  logic fine_late_q;
  logic evt_deadline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_cmd_q <= '0;
      clear_cmd_q <= '0;
      peak_start_q <= 1'b0;
      peak_tag_q <= '0;
      peak_deadline_q <= 1'b0;
      fine_start_q <= 1'b0;
      fine_frame_q <= '0;
      fine_deadline_q <= 1'b0;
      fine_late_q <= 1'b0;
      evt_deadline_q <= 1'b0;
    end else begin
      scan_cmd_q.start <= launch_peak || launch_fine;
      scan_cmd_q.stop  <= scan_stop;
      if (launch_peak || launch_fine) begin
        scan_cmd_q.half <= launch_fine;
      end
      clear_cmd_q.start <= |launch_clear;
      if (|launch_clear) begin
        clear_cmd_q.empty  <= cleared_q;
        clear_cmd_q.halves <= launch_clear;
      end
      peak_start_q <= launch_peak;
      if (launch_peak) begin
        peak_tag_q <= frame_q[TagBits-1:0];
      end
      peak_deadline_q <= peak_fire;
      fine_start_q <= launch_fine || launch_abort;
      if (launch_fine) begin
        fine_frame_q <= job_frame;
      end else if (launch_abort) begin
        fine_frame_q <= abort_head;
      end
      fine_deadline_q <= fine_fire;
      // The run's records become droppable once the frames would otherwise wait for it
      fine_late_q <= fine_run_late || (fine_run_q && fine_busy_i && abort_full);
      evt_deadline_q  <= peak_miss || fine_miss;
    end
  end

  // Outputs
  always_comb begin
    phase_o = '0;
    phase_o.phase = phase_q;
    phase_o.accept = accept_q;
    phase_o.tag = frame_q[TagBits-1:0];
  end

  assign win_clear_o = gap_q;
  assign scan_cmd_o = scan_cmd_q;
  assign clear_cmd_o = clear_cmd_q;
  assign peak_start_o = peak_start_q;
  assign peak_tag_o = peak_tag_q;
  assign peak_deadline_o = peak_deadline_q;
  assign fine_start_o = fine_start_q;
  assign fine_frame_o = fine_frame_q;
  assign fine_deadline_o = fine_deadline_q;
  assign fine_late_o = fine_late_q;
  assign timestamp_o = timestamp_q;
  assign evt_deadline_o = evt_deadline_q;
  assign evt_marker_timeout_o = abort_q && timeout_q;
  assign evt_frame_abort_o = abort_q && !timeout_q;

  assign peak_watchdog_o = peak_watchdog;
  assign fine_watchdog_o = fine_watchdog;
  assign evt_watchdog_o = peak_watchdog || fine_watchdog;
  assign ts_sweep_o = sweep;

  always_comb begin
    stat_o = '0;
    stat_o.phase = phase_q;
    stat_o.idle = idle_q;
    stat_o.cleared = cleared_q;
    stat_o.frame = frame_q;
    stat_o.timestamp = timestamp_q;
    stat_o.frames = frames_q;
    stat_o.degraded_frames = degraded_frames_q;
    stat_o.turnaround = turnaround_q;
    stat_o.deadline_misses = deadline_misses_q;
    stat_o.watchdogs = watchdogs_q;
  end

  // Assertions
`ifndef SYNTHESIS
  // Neighbours raise busy in the cycle after a start
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_cmd_o.start |=> scan_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_cmd_o.start |=> clear_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_start_o |=> peak_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fine_start_o |=> fine_busy_i);

  // Every scan and clear under way is one that the trackers follow
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_busy_i |-> scan_run_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_busy_i |-> clear_run_q);

  // A scan never starts on a half that a clear or empty still holds, and the reverse
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_cmd_o.start |-> !(clear_run_q && clear_halves_q[scan_cmd_o.half]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_cmd_o.start |-> !(scan_run_q && clear_cmd_o.halves[scan_half_q]));

  // Sequence records start only after the scan of half 1 has ended
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fine_start_o && fine_frame_o.aborted |-> !(scan_run_q && (scan_half_q == HalfFine)));

  // One scan and one clear at a time, never on the same half
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_cmd_o.start |-> !scan_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_cmd_o.start |-> !clear_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_cmd_o.start |-> clear_cmd_o.halves != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(peak_start_o && fine_start_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_cmd_o.start |-> scan_cmd_o.half == fine_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (peak_start_o || (fine_start_o && !fine_frame_o.aborted)) |-> scan_cmd_o.start);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fine_start_o && fine_frame_o.aborted |-> !scan_cmd_o.start);

  // The fine frame stays put while it is estimated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fine_run_q && !launch_fine && !launch_abort |=> $stable(
      fine_frame_o
  ));

  // An abort always finds room, because a frame starts only with a free entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_q |-> !abort_full);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        phase_o,
        drain_o,
        scan_cmd_o,
        clear_cmd_o,
        peak_start_o,
        fine_start_o,
        peak_deadline_o,
        fine_deadline_o,
        fine_late_o
      }
  ));
`endif

endmodule

// Frame sequencer. Each shot marker is placed in the frame by its sequence number relative
// to the frame's first marker, and that index drives the phase, the half roles and the frame
// tag. When a phase ends, a job per half drains the half and then hands it to the scan (peak
// search or fine estimator) or to the clear engine. Late consumers are cut off at their
// deadline, and an abort drops the running frame and clears whatever it had written.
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
    // Only the enable, the frame counts, the marker timeout and the prescaler are read here.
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
  localparam int unsigned BoundBits = SeqBits + 1;
  localparam int unsigned CyclesPerShot = 1125;
  localparam int unsigned TailBits = SeqBits + clog2(CyclesPerShot);
  localparam int unsigned TimeoutBits = $bits(ctrl_i.marker_timeout);
  localparam int unsigned PrescaleBits = $bits(ctrl_i.ts_prescale);
  localparam int unsigned CountBits = 32;

  // An event checked against the old phase can sit between the ingress check and its busy
  // flag for one or two cycles, so a drain ends only after this many quiet cycles in a row.
  localparam int unsigned DrainQuietCycles = 4;
  localparam int unsigned QuietBits = clog2(DrainQuietCycles + 1);

  // Timestamp
  logic [PrescaleBits-1:0] prescale_q;
  logic [TsBits-1:0] timestamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q  <= '0;
      timestamp_q <= '0;
    end else if (prescale_q >= ctrl_i.ts_prescale) begin
      prescale_q  <= '0;
      timestamp_q <= timestamp_q + 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Frame state
  logic in_frame_q;
  logic in_frame_d;
  phase_e phase_q;
  phase_e phase_d;
  logic accept_q;
  logic accept_d;
  logic [SeqBits-1:0] first_q;
  logic [SeqBits-1:0] first_d;
  logic [SeqBits-1:0] first_next_q;
  logic [FrameBits-1:0] frame_q;
  logic [FrameBits-1:0] frame_d;
  logic [TsBits-1:0] frame_ts_q;
  logic [TsBits-1:0] frame_ts_d;
  logic degraded_q;
  logic degraded_d;
  logic [CountBits-1:0] frames_q;
  logic [CountBits-1:0] frames_d;

  // Marker decisions, acted on one cycle later
  logic mark_gap;
  logic mark_fine;
  logic mark_end;
  logic mark_abort;
  logic mark_timeout;
  logic gap_q;
  logic fine_q;
  logic end_q;
  logic abort_q;
  logic timeout_q;
  phase_e event_phase_q;
  logic end_tail_q;
  logic [SeqBits-1:0] end_index_q;
  logic [SeqBits-1:0] end_lost_q;
  frame_info_t end_frame_q;
  logic decision_pending;

  // Per-half jobs and engines
  logic [1:0] job_q;
  logic [1:0] job_clear_q;
  logic [1:0] job_set;
  logic [1:0] job_set_clear;
  logic [1:0] job_to_clear;
  logic [1:0] job_launched;
  logic [1:0][QuietBits-1:0] quiet_q;
  logic [1:0] drained;
  logic [1:0] half_free;
  logic fine_first_q;
  frame_info_t job_frame_q;

  logic scan_run_q;
  logic scan_seen_q;
  logic scan_half_q;
  logic scan_done;
  logic scan_idle;
  logic clear_after_scan_q;
  logic clear_run_q;
  logic clear_seen_q;
  logic [1:0] clear_halves_q;
  logic clear_done;
  logic peak_run_q;
  logic peak_seen_q;
  logic peak_done;
  logic peak_pending;
  logic fine_run_q;
  logic fine_seen_q;
  logic fine_done;
  logic fine_pending;

  logic launch_peak;
  logic launch_fine;
  logic [1:0] launch_clear;
  logic stage_idle;

  // Deadlines
  logic peak_request_q;
  logic peak_count_q;
  logic peak_fire;
  logic fine_request_q;
  logic fine_count_q;
  logic fine_fire;
  logic scan_stop;
  logic tail_run_q;
  logic [TailBits-1:0] tail_count_q;
  logic tail_expired;

  // Frame bounds
  logic [SeqBits-1:0] coarse_end_q;
  logic [SeqBits-1:0] gap_end_q;
  logic [SeqBits-1:0] frame_end_q;
  logic [BoundBits-1:0] next_coarse_end_q;
  logic [TailBits-1:0] tail_cycles_q;

  // The bounds follow the registers between frames and stay frozen inside one, so a count
  // written mid-frame never moves a boundary. They also hold while the frame-end decision
  // of the last marker is still being finished.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_end_q      <= '0;
      gap_end_q         <= '0;
      frame_end_q       <= '0;
      next_coarse_end_q <= '0;
      tail_cycles_q     <= '0;
    end else if (!in_frame_q && !end_q) begin
      coarse_end_q <= ctrl_i.coarse_shots;
      gap_end_q <= ctrl_i.coarse_shots + ctrl_i.gap_shots;
      frame_end_q <= ctrl_i.coarse_shots + ctrl_i.gap_shots + ctrl_i.fine_shots;
      next_coarse_end_q <= {1'b0, ctrl_i.coarse_shots} + {1'b0, ctrl_i.coarse_shots}
                         + {1'b0, ctrl_i.gap_shots} + {1'b0, ctrl_i.fine_shots};
      tail_cycles_q <= TailBits'(gap_end_q) * TailBits'(CyclesPerShot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_next_q <= '0;
    end else begin
      first_next_q <= first_q + frame_end_q;
    end
  end

  // Marker index
  logic [SeqBits-1:0] index;
  logic before_gap;
  logic before_fine;
  logic before_end;
  logic before_next_gap;
  logic on_frame_end;
  phase_e index_phase;
  phase_e advanced_phase;

  assign index = shot_i.seq - first_q;
  assign before_gap = index < coarse_end_q;
  assign before_fine = index < gap_end_q;
  assign before_end = index < frame_end_q;
  assign before_next_gap = {1'b0, index} < next_coarse_end_q;
  assign on_frame_end = index == frame_end_q;

  always_comb begin
    if (before_gap) begin
      index_phase = PhaseCoarse;
    end else if (before_fine) begin
      index_phase = PhaseGap;
    end else begin
      index_phase = PhaseFine;
    end
    advanced_phase = (index_phase > phase_q) ? index_phase : phase_q;
  end

  // Marker timeout
  logic [TimeoutBits-1:0] silence_q;
  logic timeout_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= '0;
    end else if (shot_valid_i || !in_frame_q) begin
      silence_q <= '0;
    end else if (silence_q != ctrl_i.marker_timeout) begin
      silence_q <= silence_q + 1'b1;
    end
  end

  assign timeout_hit = (ctrl_i.marker_timeout != '0) && (silence_q == ctrl_i.marker_timeout);

  // Frame start condition
  logic cleared_q;
  logic start_allowed;

  assign decision_pending = gap_q || fine_q || end_q || abort_q;
  assign start_allowed = cleared_q && ctrl_i.enable && !decision_pending && half_free[HalfCoarse]
                       && !(|(job_q & job_clear_q)) && !clear_run_q;

  // Marker decision
  always_comb begin
    in_frame_d = in_frame_q;
    phase_d = phase_q;
    first_d = first_q;
    frame_d = frame_q;
    frame_ts_d = frame_ts_q;
    degraded_d = degraded_q;
    frames_d = frames_q;
    mark_gap = 1'b0;
    mark_fine = 1'b0;
    mark_end = 1'b0;
    mark_abort = 1'b0;
    mark_timeout = 1'b0;

    if (in_frame_q) begin
      if (shot_valid_i) begin
        if (shot_i.jump) begin
          mark_abort = 1'b1;
          in_frame_d = 1'b0;
          phase_d = PhaseIdle;
        end else if (before_end) begin
          phase_d = advanced_phase;
          degraded_d = degraded_q || (shot_i.lost != '0);
          mark_gap = (phase_q == PhaseCoarse) && (advanced_phase != PhaseCoarse);
          mark_fine = (phase_q != PhaseFine) && (advanced_phase == PhaseFine);
        end else begin
          mark_end  = 1'b1;
          mark_fine = (phase_q == PhaseGap);
          if (ctrl_i.enable) begin
            // A marker that lands past the next frame's coarse phase cannot be placed on the
            // old grid any more, so the next frame starts at it.
            phase_d = PhaseCoarse;
            first_d = before_next_gap ? first_next_q : shot_i.seq;
            frame_d = frames_q[FrameBits-1:0];
            frames_d = frames_q + 1'b1;
            frame_ts_d = timestamp_q;
            degraded_d = !on_frame_end;
          end else begin
            in_frame_d = 1'b0;
            phase_d = PhaseIdle;
          end
        end
      end else if (timeout_hit) begin
        mark_abort = 1'b1;
        mark_timeout = 1'b1;
        in_frame_d = 1'b0;
        phase_d = PhaseIdle;
      end
    end else if (shot_valid_i && start_allowed) begin
      in_frame_d = 1'b1;
      phase_d = PhaseCoarse;
      first_d = shot_i.seq;
      frame_d = frames_q[FrameBits-1:0];
      frames_d = frames_q + 1'b1;
      frame_ts_d = timestamp_q;
      degraded_d = 1'b0;
    end
  end

  // Accept follows the phase and whether its half is free. The half-0 term also drops when
  // the frame ends straight out of its coarse phase, because that half is abandoned.
  logic abandon_coarse_now;

  assign abandon_coarse_now = mark_end && (phase_q == PhaseCoarse);

  always_comb begin
    accept_d = 1'b0;
    if (phase_d == PhaseCoarse) begin
      accept_d = half_free[HalfCoarse] && !job_set[HalfCoarse] && !abandon_coarse_now;
    end else if (phase_d == PhaseFine) begin
      accept_d = half_free[HalfFine] && !job_set[HalfFine];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      phase_q    <= PhaseIdle;
      accept_q   <= 1'b0;
      first_q    <= '0;
      frame_q    <= '0;
      frame_ts_q <= '0;
      degraded_q <= 1'b0;
      frames_q   <= '0;
    end else begin
      in_frame_q <= in_frame_d;
      phase_q    <= phase_d;
      accept_q   <= accept_d;
      first_q    <= first_d;
      frame_q    <= frame_d;
      frame_ts_q <= frame_ts_d;
      degraded_q <= degraded_d;
      frames_q   <= frames_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q         <= 1'b0;
      fine_q        <= 1'b0;
      end_q         <= 1'b0;
      abort_q       <= 1'b0;
      timeout_q     <= 1'b0;
      event_phase_q <= PhaseIdle;
      end_tail_q    <= 1'b0;
      end_index_q   <= '0;
      end_lost_q    <= '0;
      end_frame_q   <= '0;
    end else begin
      gap_q         <= mark_gap;
      fine_q        <= mark_fine;
      end_q         <= mark_end;
      abort_q       <= mark_abort;
      timeout_q     <= mark_timeout;
      event_phase_q <= phase_q;
      if (mark_end) begin
        end_tail_q  <= !ctrl_i.enable;
        end_index_q <= index;
        end_lost_q  <= shot_i.lost;
        end_frame_q <= '{frame: frame_q, timestamp: frame_ts_q, degraded: degraded_q, default: '0};
      end
    end
  end

  // Finished frame's degraded flag. Shots lost just ahead of the ending marker belong to the
  // finished frame only if they reach back before its end index.
  logic end_degraded;

  assign end_degraded = end_frame_q.degraded || (end_lost_q > (end_index_q - frame_end_q));

  // Job updates
  always_comb begin
    job_set = '0;
    job_set_clear = '0;
    job_to_clear = '0;

    // Gap start hands half 0 to the peak search
    if (gap_q && !job_q[HalfCoarse]) begin
      job_set[HalfCoarse] = 1'b1;
    end

    // Coarse data with no search ahead of it
    if ((end_q || abort_q) && (event_phase_q == PhaseCoarse) && !job_q[HalfCoarse]) begin
      job_set[HalfCoarse] = 1'b1;
      job_set_clear[HalfCoarse] = 1'b1;
    end
    if (abort_q && (event_phase_q != PhaseCoarse) && peak_pending) begin
      job_to_clear[HalfCoarse] = 1'b1;
    end
    if (scan_done && clear_after_scan_q) begin
      job_set[HalfCoarse] = 1'b1;
      job_set_clear[HalfCoarse] = 1'b1;
    end

    // Frame end hands half 1 to the fine estimator
    if (end_q && (event_phase_q == PhaseFine) && !job_q[HalfFine]) begin
      job_set[HalfFine] = 1'b1;
    end
    if (abort_q && (event_phase_q == PhaseFine) && !job_q[HalfFine]) begin
      job_set[HalfFine] = 1'b1;
      job_set_clear[HalfFine] = 1'b1;
    end
  end

  // Drain
  for (genvar half = 0; half < 2; half++) begin : g_drain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q[half] <= '0;
      end else if (!job_q[half] || ingress_busy_i[half] || accum_busy_i[half]) begin
        quiet_q[half] <= '0;
      end else if (!drained[half]) begin
        quiet_q[half] <= quiet_q[half] + 1'b1;
      end
    end

    assign drained[half] = quiet_q[half] == QuietBits'(DrainQuietCycles);
    assign half_free[half] = !job_q[half] && !(scan_run_q && (scan_half_q == 1'(half)))
                           && !(clear_run_q && clear_halves_q[half]);
  end

  assign drain_o = job_q;

  // Launch
  assign stage_idle = !decision_pending;
  assign scan_idle = !scan_run_q && !scan_busy_i;
  assign peak_pending = job_q[HalfCoarse] && !job_clear_q[HalfCoarse];
  assign fine_pending = job_q[HalfFine] && !job_clear_q[HalfFine];

  logic peak_ready;
  logic fine_ready;

  assign peak_ready = stage_idle && scan_idle && peak_pending && drained[HalfCoarse]
                    && !peak_run_q && !peak_busy_i && !clear_halves_q[HalfCoarse];
  assign fine_ready = stage_idle && scan_idle && fine_pending && drained[HalfFine]
                    && !fine_run_q && !fine_busy_i && !clear_halves_q[HalfFine];
  assign launch_peak = peak_ready && !(fine_ready && fine_first_q);
  assign launch_fine = fine_ready && !launch_peak;

  for (genvar half = 0; half < 2; half++) begin : g_clear_launch
    assign launch_clear[half] = stage_idle && !clear_run_q && !clear_busy_i && job_q[half]
                              && job_clear_q[half] && drained[half]
                              && !(scan_run_q && (scan_half_q == 1'(half)));
  end

  assign job_launched = launch_clear | {launch_fine, launch_peak};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Power-up clear of both halves
      job_q <= 2'b11;
      job_clear_q <= 2'b11;
      fine_first_q <= 1'b0;
      job_frame_q <= '0;
    end else begin
      job_q <= (job_q & ~job_launched) | job_set;
      job_clear_q <= (job_clear_q & ~job_set) | job_to_clear | (job_set & job_set_clear);
      if (job_set[HalfFine] && !job_set_clear[HalfFine]) begin
        fine_first_q <= !peak_pending;
        job_frame_q <= '{
            frame: end_frame_q.frame,
            timestamp: end_frame_q.timestamp,
            degraded: end_degraded,
            default: '0
        };
      end else if (job_set[HalfCoarse] && !job_set_clear[HalfCoarse]) begin
        fine_first_q <= fine_pending;
      end
    end
  end

  // Scan tracker
  assign scan_done = scan_run_q && scan_seen_q && !scan_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_run_q <= 1'b0;
      scan_seen_q <= 1'b0;
      scan_half_q <= 1'b0;
      clear_after_scan_q <= 1'b0;
    end else if (launch_peak || launch_fine) begin
      scan_run_q <= 1'b1;
      scan_seen_q <= 1'b0;
      scan_half_q <= launch_fine;
      clear_after_scan_q <= 1'b0;
    end else if (scan_run_q) begin
      if (scan_busy_i) begin
        scan_seen_q <= 1'b1;
      end
      if (scan_done) begin
        scan_run_q <= 1'b0;
        clear_after_scan_q <= 1'b0;
      end else if (abort_q && (event_phase_q != PhaseCoarse) && (scan_half_q == HalfCoarse)) begin
        // An aborted search's half gets a full clear once its scan has wound down
        clear_after_scan_q <= 1'b1;
      end
    end
  end

  // Clear tracker
  assign clear_done = clear_run_q && clear_seen_q && !clear_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_run_q <= 1'b0;
      clear_seen_q <= 1'b0;
      clear_halves_q <= '0;
      cleared_q <= 1'b0;
    end else if (|launch_clear) begin
      clear_run_q <= 1'b1;
      clear_seen_q <= 1'b0;
      clear_halves_q <= launch_clear;
    end else if (clear_run_q) begin
      if (clear_busy_i) begin
        clear_seen_q <= 1'b1;
      end
      if (clear_done) begin
        clear_run_q <= 1'b0;
        clear_halves_q <= '0;
        cleared_q <= 1'b1;
      end
    end
  end

  // Peak search tracker
  assign peak_done = peak_run_q && peak_seen_q && !peak_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_run_q  <= 1'b0;
      peak_seen_q <= 1'b0;
    end else if (launch_peak) begin
      peak_run_q  <= 1'b1;
      peak_seen_q <= 1'b0;
    end else if (peak_run_q) begin
      if (peak_busy_i) begin
        peak_seen_q <= 1'b1;
      end
      if (peak_done) begin
        peak_run_q <= 1'b0;
      end
    end
  end

  // Fine estimator tracker
  assign fine_done = fine_run_q && fine_seen_q && !fine_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_run_q  <= 1'b0;
      fine_seen_q <= 1'b0;
    end else if (launch_fine) begin
      fine_run_q  <= 1'b1;
      fine_seen_q <= 1'b0;
    end else if (fine_run_q) begin
      if (fine_busy_i) begin
        fine_seen_q <= 1'b1;
      end
      if (fine_done) begin
        fine_run_q <= 1'b0;
      end
    end
  end

  // Tail deadline. Markers may have stopped after the last frame, so the tail counts cycles
  // for the C + G shots that would have come before the next gap.
  assign tail_expired = tail_run_q && (tail_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_run_q   <= 1'b0;
      tail_count_q <= '0;
    end else if (job_set[HalfFine] && !job_set_clear[HalfFine] && end_tail_q) begin
      tail_run_q   <= 1'b1;
      tail_count_q <= tail_cycles_q;
    end else if (tail_expired) begin
      tail_run_q <= 1'b0;
    end else if (tail_run_q) begin
      tail_count_q <= tail_count_q - 1'b1;
    end
  end

  // Deadline requests wait for their engine to be running, because a job can still be
  // queued behind the scan when its deadline passes.
  assign peak_fire = peak_request_q && peak_run_q && peak_busy_i;
  assign fine_fire = fine_request_q && fine_run_q && fine_busy_i;
  assign scan_stop = scan_run_q && scan_busy_i
                   && ((peak_fire && (scan_half_q == HalfCoarse))
                    || (fine_fire && (scan_half_q == HalfFine)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_request_q <= 1'b0;
      peak_count_q   <= 1'b0;
    end else if (fine_q && (gap_q || peak_pending || peak_run_q)) begin
      peak_request_q <= 1'b1;
      peak_count_q   <= 1'b1;
    end else if (abort_q && (event_phase_q != PhaseCoarse) && peak_run_q) begin
      peak_request_q <= 1'b1;
      peak_count_q   <= peak_request_q && peak_count_q;
    end else if (peak_fire || (!peak_run_q && !peak_pending)) begin
      peak_request_q <= 1'b0;
      peak_count_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_request_q <= 1'b0;
      fine_count_q   <= 1'b0;
    end else if ((gap_q || tail_expired) && (fine_pending || fine_run_q)) begin
      fine_request_q <= 1'b1;
      fine_count_q   <= 1'b1;
    end else if (fine_fire || (!fine_run_q && !fine_pending)) begin
      fine_request_q <= 1'b0;
      fine_count_q   <= 1'b0;
    end
  end

  // Turnaround from the gap-start marker until the peak search of that gap goes idle
  logic turn_run_q;
  logic turn_launched_q;
  logic [CountBits-1:0] turn_count_q;
  logic [CountBits-1:0] turnaround_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_run_q <= 1'b0;
      turn_launched_q <= 1'b0;
      turn_count_q <= '0;
      turnaround_q <= '0;
    end else if (gap_q && job_set[HalfCoarse]) begin
      turn_run_q <= 1'b1;
      turn_launched_q <= 1'b0;
      turn_count_q <= CountBits'(1);
    end else if (turn_run_q) begin
      turn_count_q <= turn_count_q + 1'b1;
      if (launch_peak) begin
        turn_launched_q <= 1'b1;
      end
      if (abort_q) begin
        turn_run_q <= 1'b0;
      end else if (turn_launched_q && peak_done) begin
        turn_run_q   <= 1'b0;
        turnaround_q <= turn_count_q;
      end
    end
  end

  // Status counters
  logic [CountBits-1:0] degraded_frames_q;
  logic [CountBits-1:0] deadline_misses_q;
  logic idle_q;
  logic [1:0] misses;

  assign misses = {1'b0, peak_fire && peak_count_q} + {1'b0, fine_fire && fine_count_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degraded_frames_q <= '0;
      deadline_misses_q <= '0;
      idle_q <= 1'b0;
    end else begin
      if (end_q && end_degraded) begin
        degraded_frames_q <= degraded_frames_q + 1'b1;
      end
      deadline_misses_q <= deadline_misses_q + CountBits'(misses);
      idle_q <= cleared_q && !in_frame_q && stage_idle && (job_q == '0) && !scan_run_q
              && !clear_run_q && !peak_run_q && !fine_run_q && !scan_busy_i && !clear_busy_i
              && !peak_busy_i && !fine_busy_i;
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
      evt_deadline_q <= 1'b0;
    end else begin
      scan_cmd_q.start <= launch_peak || launch_fine;
      scan_cmd_q.stop  <= scan_stop;
      if (launch_peak || launch_fine) begin
        scan_cmd_q.half <= launch_fine;
      end
      clear_cmd_q.start <= |launch_clear;
      if (|launch_clear) begin
        clear_cmd_q.halves <= launch_clear;
      end
      peak_start_q <= launch_peak;
      if (launch_peak) begin
        peak_tag_q <= frame_q[TagBits-1:0];
      end
      peak_deadline_q <= peak_fire;
      fine_start_q <= launch_fine;
      if (launch_fine) begin
        fine_frame_q <= job_frame_q;
      end
      fine_deadline_q <= fine_fire;
      evt_deadline_q  <= (peak_fire && peak_count_q) || (fine_fire && fine_count_q);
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
  assign timestamp_o = timestamp_q;
  assign evt_deadline_o = evt_deadline_q;
  assign evt_marker_timeout_o = abort_q && timeout_q;
  assign evt_frame_abort_o = abort_q && !timeout_q;

  // Not built yet: watchdogs and the wrap sweep
  assign peak_watchdog_o = 1'b0;
  assign fine_watchdog_o = 1'b0;
  assign evt_watchdog_o = 1'b0;
  assign ts_sweep_o = 1'b0;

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
  end

  // Assertions
`ifndef SYNTHESIS
  // Neighbours raise busy in the cycle after a start
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_cmd_o.start |=> scan_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_cmd_o.start |=> clear_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_start_o |=> peak_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fine_start_o |=> fine_busy_i);

  // One scan and one clear at a time, never on the same half
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_cmd_o.start |-> !scan_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_cmd_o.start |-> !clear_busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_cmd_o.start |-> clear_cmd_o.halves != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_run_q && scan_run_q |-> !clear_halves_q[scan_half_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(peak_start_o && fine_start_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_cmd_o.start |-> scan_cmd_o.half == fine_start_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (peak_start_o || fine_start_o) |-> scan_cmd_o.start);

  // Events only go into a free half of the running phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_o.accept |-> phase_o.phase inside {PhaseCoarse, PhaseFine});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_o.accept && (phase_o.phase == PhaseCoarse) |-> half_free[HalfCoarse]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase_o.accept && (phase_o.phase == PhaseFine) |-> half_free[HalfFine]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (phase_o.phase == PhaseIdle) == !in_frame_q);

  // A pending job never meets a scan or clear of its own half at launch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_clear[HalfCoarse] |-> !(scan_run_q && (scan_half_q == HalfCoarse)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_clear[HalfFine] |-> !(scan_run_q && (scan_half_q == HalfFine)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_peak |-> !clear_halves_q[HalfCoarse]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_fine |-> !clear_halves_q[HalfFine]);

  // The fine frame stays put while it is estimated
  assert property (@(posedge clk_i) disable iff (!rst_ni) fine_run_q && !launch_fine |=> $stable(
      fine_frame_o
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        phase_o,
        drain_o,
        scan_cmd_o,
        clear_cmd_o,
        peak_start_o,
        fine_start_o,
        peak_deadline_o,
        fine_deadline_o
      }
  ));
`endif

endmodule

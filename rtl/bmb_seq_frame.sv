// Frame start and marker decision of the sequencer. Every marker is placed by its index from
// the frame's first sequence number, which sets the phase and decides whether it starts the
// gap, the fine phase, the next frame or an abort. The decisions are registered and acted on
// by the sequencer's jobs one cycle later, and the ended frame is held for its estimation.
module bmb_seq_frame
  import bmb_pkg::*;
#(
    parameter type shot_t = bmb_pkg::shot_t,
    parameter int unsigned TailBits = 27,
    parameter int unsigned CyclesPerShot = 1125,
    parameter int unsigned TimeoutBits = 24,
    parameter int unsigned CountBits = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  logic        [    SeqBits-1:0] coarse_shots_i,
    input  logic        [    SeqBits-1:0] gap_shots_i,
    input  logic        [    SeqBits-1:0] fine_shots_i,
    input  logic        [TimeoutBits-1:0] marker_timeout_i,
    input  logic                          shot_valid_i,
    input  shot_t                         shot_i,
    input  logic        [     TsBits-1:0] timestamp_i,
    input  logic                          sweep_i,
    input  logic                          start_ready_i,
    input  logic        [            1:0] half_free_i,
    input  logic        [            1:0] job_set_i,
    output logic                          in_frame_o,
    output phase_e                        phase_o,
    output logic                          accept_o,
    output logic        [  FrameBits-1:0] frame_o,
    output logic        [  CountBits-1:0] frames_o,
    output logic                          gap_o,
    output logic                          fine_o,
    output logic                          end_o,
    output logic                          abort_o,
    output logic                          timeout_o,
    output phase_e                        event_phase_o,
    output logic                          end_tail_o,
    output frame_info_t                   end_frame_o,
    output frame_info_t                   aborted_frame_o,
    output logic                          decision_pending_o,
    output logic        [   TailBits-1:0] tail_cycles_o
);

  localparam logic HalfCoarse = 1'b0;
  localparam logic HalfFine = 1'b1;

  // Frame state
  logic in_frame_q;
  logic in_frame_d;
  phase_e phase_q;
  phase_e phase_d;
  logic accept_q;
  logic accept_d;
  logic [SeqBits-1:0] first_q;
  logic [SeqBits-1:0] first_d;
  logic [FrameBits-1:0] frame_q;
  logic [FrameBits-1:0] frame_d;
  logic [TsBits-1:0] frame_ts_q;
  logic [TsBits-1:0] frame_ts_d;
  logic degraded_q;
  logic degraded_d;
  logic frame_stale_q;
  logic frame_stale_d;
  frame_info_t running_frame;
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

  // Frame bounds and marker index
  logic [SeqBits-1:0] index;
  logic [SeqBits-1:0] frame_end_q;
  logic [SeqBits-1:0] first_next_q;
  logic before_end;
  logic before_next_gap;
  logic on_frame_end;
  phase_e index_phase;
  phase_e advanced_phase;

  bmb_seq_bounds #(
      .TailBits     (TailBits),
      .CyclesPerShot(CyclesPerShot)
  ) u_bounds (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .freeze_i         (in_frame_q || end_q),
      .coarse_shots_i   (coarse_shots_i),
      .gap_shots_i      (gap_shots_i),
      .fine_shots_i     (fine_shots_i),
      .seq_i            (shot_i.seq),
      .first_i          (first_q),
      .index_o          (index),
      .index_phase_o    (index_phase),
      .before_end_o     (before_end),
      .before_next_gap_o(before_next_gap),
      .on_frame_end_o   (on_frame_end),
      .frame_end_o      (frame_end_q),
      .first_next_o     (first_next_q),
      .tail_cycles_o    (tail_cycles_o)
  );

  assign advanced_phase = (index_phase > phase_q) ? index_phase : phase_q;

  // Marker timeout
  logic [TimeoutBits-1:0] silence_q;
  logic timeout_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= '0;
    end else if (shot_valid_i || !in_frame_q || (marker_timeout_i == '0)) begin
      silence_q <= '0;
    end else if (silence_q < marker_timeout_i) begin
      silence_q <= silence_q + 1'b1;
    end
  end

  // A limit lowered below the count aborts at once
  assign timeout_hit = (marker_timeout_i != '0) && (silence_q >= marker_timeout_i);

  // Frame start condition
  logic start_allowed;

  assign decision_pending = gap_q || fine_q || end_q || abort_q;
  assign start_allowed = start_ready_i && enable_i && !decision_pending;

  assign running_frame = frame_swept(
      '{
          frame: frame_q,
          timestamp: frame_ts_q,
          degraded: degraded_q,
          aborted: 1'b0,
          stale: frame_stale_q
      },
      sweep_i,
      timestamp_i
  );

  always_comb begin
    aborted_frame_o = running_frame;
    aborted_frame_o.aborted = 1'b1;
  end

  // Marker decision
  always_comb begin
    in_frame_d = in_frame_q;
    phase_d = phase_q;
    first_d = first_q;
    frame_d = frame_q;
    frame_ts_d = frame_ts_q;
    degraded_d = degraded_q;
    frame_stale_d = running_frame.stale;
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
          if (enable_i) begin
            // A marker that lands past the next frame's coarse phase cannot be placed on the
            // old grid any more, so the next frame starts at it.
            phase_d = PhaseCoarse;
            first_d = before_next_gap ? first_next_q : shot_i.seq;
            frame_d = frames_q[FrameBits-1:0];
            frames_d = frames_q + 1'b1;
            frame_ts_d = timestamp_i;
            degraded_d = !on_frame_end;
            frame_stale_d = 1'b0;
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
      frame_ts_d = timestamp_i;
      degraded_d = 1'b0;
      frame_stale_d = 1'b0;
    end
  end

  // Accept follows the phase and whether its half is free. The half-0 term also drops when
  // the frame ends straight out of its coarse phase, because that half is abandoned.
  logic abandon_coarse_now;

  assign abandon_coarse_now = mark_end && (phase_q == PhaseCoarse);

  always_comb begin
    accept_d = 1'b0;
    if (phase_d == PhaseCoarse) begin
      accept_d = half_free_i[HalfCoarse] && !job_set_i[HalfCoarse] && !abandon_coarse_now;
    end else if (phase_d == PhaseFine) begin
      accept_d = half_free_i[HalfFine] && !job_set_i[HalfFine];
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
      frame_stale_q <= 1'b0;
      frames_q   <= '0;
    end else begin
      in_frame_q <= in_frame_d;
      phase_q    <= phase_d;
      accept_q   <= accept_d;
      first_q    <= first_d;
      frame_q    <= frame_d;
      frame_ts_q <= frame_ts_d;
      degraded_q <= degraded_d;
      frame_stale_q <= frame_stale_d;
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
        end_tail_q  <= !enable_i;
        end_index_q <= index;
        end_lost_q  <= shot_i.lost;
        end_frame_q <= running_frame;
      end else begin
        end_frame_q <= frame_swept(end_frame_q, sweep_i, timestamp_i);
      end
    end
  end

  // Finished frame's degraded flag. Shots lost just ahead of the ending marker belong to the
  // finished frame only if they reach back before its end index.
  always_comb begin
    end_frame_o = frame_swept(end_frame_q, sweep_i, timestamp_i);
    end_frame_o.degraded = end_frame_q.degraded || (end_lost_q > (end_index_q - frame_end_q));
  end

  assign in_frame_o = in_frame_q;
  assign phase_o = phase_q;
  assign accept_o = accept_q;
  assign frame_o = frame_q;
  assign frames_o = frames_q;
  assign gap_o = gap_q;
  assign fine_o = fine_q;
  assign end_o = end_q;
  assign abort_o = abort_q;
  assign timeout_o = timeout_q;
  assign event_phase_o = event_phase_q;
  assign end_tail_o = end_tail_q;
  assign decision_pending_o = decision_pending;

  // Assertions
`ifndef SYNTHESIS
  // Events only go into a free half of the running phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_q |-> phase_q inside {PhaseCoarse, PhaseFine});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_q && (phase_q == PhaseCoarse) |-> half_free_i[HalfCoarse]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_q && (phase_q == PhaseFine) |-> half_free_i[HalfFine]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (phase_q == PhaseIdle) == !in_frame_q);
`endif

endmodule

// Per-half jobs of the sequencer and the rules that launch them. When a phase ends, its half
// gets a job that waits until the half is drained and then starts the scan with its consumer,
// or the clear engine when nobody will read the half. One scan runs at a time with the older
// job first, and aborted frames take their turn at the fine estimator in the order the frames
// ended.
module bmb_seq_jobs
  import bmb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [TsBits-1:0] timestamp_i,
    input  logic                     sweep_i,
    input  logic                     gap_i,
    input  logic                     end_i,
    input  logic                     abort_i,
    input  phase_e                   event_phase_i,
    input  logic                     decision_pending_i,
    input  frame_info_t              end_frame_i,
    input  logic        [       1:0] drained_i,
    input  logic                     scan_run_i,
    input  logic                     scan_half_i,
    input  logic                     scan_busy_i,
    input  logic                     scan_done_i,
    input  logic                     clear_after_scan_i,
    input  logic                     clear_run_i,
    input  logic                     clear_busy_i,
    input  logic        [       1:0] clear_halves_i,
    input  logic                     peak_run_i,
    input  logic                     peak_busy_i,
    input  logic                     fine_run_i,
    input  logic                     fine_busy_i,
    input  logic                     abort_valid_i,
    input  logic                     fine_job_first_i,
    output logic        [       1:0] job_o,
    output logic        [       1:0] job_clear_o,
    output logic        [       1:0] job_set_o,
    output logic                     fine_job_set_o,
    output logic                     peak_pending_o,
    output logic                     fine_pending_o,
    output logic                     launch_peak_o,
    output logic                     launch_fine_o,
    output logic                     launch_abort_o,
    output logic        [       1:0] launch_clear_o,
    output logic                     abort_run_o,
    output frame_info_t              job_frame_o
);

  localparam logic HalfCoarse = 1'b0;
  localparam logic HalfFine = 1'b1;

  logic [1:0] job_q;
  logic [1:0] job_clear_q;
  logic [1:0] job_set;
  logic [1:0] job_set_clear;
  logic [1:0] job_to_clear;
  logic [1:0] job_launched;
  logic fine_first_q;
  frame_info_t job_frame_q;
  frame_info_t job_frame;

  logic stage_idle;
  logic scan_idle;
  logic peak_pending;
  logic fine_pending;
  logic launch_peak;
  logic launch_fine;
  logic launch_abort;
  logic [1:0] launch_clear;
  logic abort_run_q;

  assign job_frame = frame_swept(job_frame_q, sweep_i, timestamp_i);

  // Job updates
  always_comb begin
    job_set = '0;
    job_set_clear = '0;
    job_to_clear = '0;

    // Gap start hands half 0 to the peak search
    if (gap_i && !job_q[HalfCoarse]) begin
      job_set[HalfCoarse] = 1'b1;
    end

    // Coarse data with no search ahead of it
    if ((end_i || abort_i) && (event_phase_i == PhaseCoarse) && !job_q[HalfCoarse]) begin
      job_set[HalfCoarse] = 1'b1;
      job_set_clear[HalfCoarse] = 1'b1;
    end
    if (abort_i && (event_phase_i != PhaseCoarse) && peak_pending) begin
      job_to_clear[HalfCoarse] = 1'b1;
    end
    if (scan_done_i && clear_after_scan_i) begin
      job_set[HalfCoarse] = 1'b1;
      job_set_clear[HalfCoarse] = 1'b1;
    end

    // Frame end hands half 1 to the fine estimator
    if (end_i && (event_phase_i == PhaseFine) && !job_q[HalfFine]) begin
      job_set[HalfFine] = 1'b1;
    end
    if (abort_i && (event_phase_i == PhaseFine) && !job_q[HalfFine]) begin
      job_set[HalfFine] = 1'b1;
      job_set_clear[HalfFine] = 1'b1;
    end
  end

  // Launch
  assign stage_idle = !decision_pending_i;
  assign scan_idle = !scan_run_i && !scan_busy_i;
  assign peak_pending = job_q[HalfCoarse] && !job_clear_q[HalfCoarse];
  assign fine_pending = job_q[HalfFine] && !job_clear_q[HalfFine];

  logic peak_ready;
  logic fine_ready;

  assign peak_ready = stage_idle && scan_idle && peak_pending && drained_i[HalfCoarse]
                    && !peak_run_i && !peak_busy_i && !clear_halves_i[HalfCoarse];
  assign fine_ready = stage_idle && scan_idle && fine_pending && fine_job_first_i && drained_i[HalfFine]
                    && !fine_run_i && !fine_busy_i && !clear_halves_i[HalfFine];
  assign launch_peak = peak_ready && !(fine_ready && fine_first_q);
  assign launch_fine = fine_ready && !launch_peak;

  // Aborted frames wait behind the estimation under way and go in order with the fine jobs.
  // They also wait for the scan of half 1 to end. The estimator drops the late words of a
  // given-up run only until its next start, so starting earlier would stall that scan.
  logic fine_scan;

  assign fine_scan = scan_run_i && (scan_half_i == HalfFine);
  assign launch_abort = abort_valid_i && !fine_run_i && !fine_busy_i && !fine_scan && !launch_peak
                      && !launch_fine && !(fine_pending && fine_job_first_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_run_q <= 1'b0;
    end else if (launch_abort) begin
      abort_run_q <= 1'b1;
    end else if (launch_fine) begin
      abort_run_q <= 1'b0;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_clear_launch
    assign launch_clear[half] = stage_idle && !clear_run_i && !clear_busy_i && job_q[half]
                              && job_clear_q[half] && drained_i[half]
                              && !(scan_run_i && (scan_half_i == 1'(half)));
  end

  // Job state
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
      job_frame_q <= job_frame;
      if (job_set[HalfFine] && !job_set_clear[HalfFine]) begin
        fine_first_q <= !peak_pending;
        job_frame_q  <= end_frame_i;
      end else if (job_set[HalfCoarse] && !job_set_clear[HalfCoarse]) begin
        fine_first_q <= fine_pending;
      end
    end
  end

  assign job_o = job_q;
  assign job_clear_o = job_clear_q;
  assign job_set_o = job_set;
  assign fine_job_set_o = job_set[HalfFine] && !job_set_clear[HalfFine];
  assign peak_pending_o = peak_pending;
  assign fine_pending_o = fine_pending;
  assign launch_peak_o = launch_peak;
  assign launch_fine_o = launch_fine;
  assign launch_abort_o = launch_abort;
  assign launch_clear_o = launch_clear;
  assign abort_run_o = abort_run_q;
  assign job_frame_o = job_frame;

  // Assertions
`ifndef SYNTHESIS
  // A pending job never meets a scan or clear of its own half at launch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_clear[HalfCoarse] |-> !(scan_run_i && (scan_half_i == HalfCoarse)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_clear[HalfFine] |-> !(scan_run_i && (scan_half_i == HalfFine)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_peak |-> !clear_halves_i[HalfCoarse]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   launch_fine |-> !clear_halves_i[HalfFine]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_abort |-> !launch_fine);
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_abort |-> !fine_scan);
`endif

endmodule

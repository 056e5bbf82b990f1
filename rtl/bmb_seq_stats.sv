// Status counters of the sequencer and the turnaround of the last completed gap
module bmb_seq_stats #(
    parameter int unsigned CountBits = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 gap_start_i,
    input  logic                 peak_launch_i,
    input  logic                 peak_done_i,
    input  logic                 abort_i,
    input  logic                 degraded_end_i,
    input  logic                 peak_miss_i,
    input  logic                 fine_miss_i,
    input  logic                 peak_watchdog_i,
    input  logic                 fine_watchdog_i,
    output logic [CountBits-1:0] turnaround_o,
    output logic [CountBits-1:0] degraded_frames_o,
    output logic [CountBits-1:0] deadline_misses_o,
    output logic [CountBits-1:0] watchdogs_o
);

  // Turnaround from the gap-start marker until the peak search of that gap goes idle
  logic                 turn_run_q;
  logic                 turn_launched_q;
  logic [CountBits-1:0] turn_count_q;
  logic [CountBits-1:0] turnaround_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_run_q <= 1'b0;
      turn_launched_q <= 1'b0;
      turn_count_q <= '0;
      turnaround_q <= '0;
    end else if (gap_start_i) begin
      turn_run_q <= 1'b1;
      turn_launched_q <= 1'b0;
      turn_count_q <= CountBits'(1);
    end else if (turn_run_q) begin
      turn_count_q <= turn_count_q + 1'b1;
      if (peak_launch_i) begin
        turn_launched_q <= 1'b1;
      end
      if (abort_i) begin
        turn_run_q <= 1'b0;
      end else if (turn_launched_q && peak_done_i) begin
        turn_run_q   <= 1'b0;
        turnaround_q <= turn_count_q;
      end
    end
  end

  // Counters
  logic [CountBits-1:0] degraded_frames_q;
  logic [CountBits-1:0] deadline_misses_q;
  logic [CountBits-1:0] watchdogs_q;
  logic [          1:0] misses;
  logic [          1:0] expiries;

  assign misses   = {1'b0, peak_miss_i} + {1'b0, fine_miss_i};
  assign expiries = {1'b0, peak_watchdog_i} + {1'b0, fine_watchdog_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degraded_frames_q <= '0;
      deadline_misses_q <= '0;
      watchdogs_q <= '0;
    end else begin
      if (degraded_end_i) begin
        degraded_frames_q <= degraded_frames_q + 1'b1;
      end
      deadline_misses_q <= deadline_misses_q + CountBits'(misses);
      watchdogs_q <= watchdogs_q + CountBits'(expiries);
    end
  end

  assign turnaround_o = turnaround_q;
  assign degraded_frames_o = degraded_frames_q;
  assign deadline_misses_o = deadline_misses_q;
  assign watchdogs_o = watchdogs_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_launch_i |-> !peak_done_i);
`endif

endmodule

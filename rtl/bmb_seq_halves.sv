// Drain, scan and clear state of the two histogram halves for the sequencer. A half with a
// job counts quiet cycles of its ingress and accumulator, and the scan and clear engines are
// followed from their start until their busy flags have risen and fallen.
module bmb_seq_halves #(
    parameter int unsigned DrainQuietCycles = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] job_i,
    input  logic [1:0] ingress_busy_i,
    input  logic [1:0] accum_busy_i,
    input  logic       scan_launch_i,
    input  logic       scan_half_i,
    input  logic       scan_busy_i,
    input  logic       scan_cut_coarse_i,
    input  logic [1:0] clear_launch_i,
    input  logic       clear_busy_i,
    output logic [1:0] drained_o,
    output logic [1:0] free_o,
    output logic       scan_run_o,
    output logic       scan_half_o,
    output logic       scan_done_o,
    output logic       clear_after_scan_o,
    output logic       clear_run_o,
    output logic [1:0] clear_halves_o,
    output logic       cleared_o
);

  localparam int unsigned QuietBits = $clog2(DrainQuietCycles + 1);
  localparam logic HalfCoarse = 1'b0;

  logic                      scan_run_q;
  logic                      scan_seen_q;
  logic                      scan_half_q;
  logic                      clear_after_scan_q;
  logic                      clear_run_q;
  logic                      clear_seen_q;
  logic [1:0]                clear_halves_q;
  logic                      cleared_q;
  logic [1:0][QuietBits-1:0] quiet_q;

  // Drain
  for (genvar half = 0; half < 2; half++) begin : g_drain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q[half] <= '0;
      end else if (!job_i[half] || ingress_busy_i[half] || accum_busy_i[half]) begin
        quiet_q[half] <= '0;
      end else if (!drained_o[half]) begin
        quiet_q[half] <= quiet_q[half] + 1'b1;
      end
    end

    assign drained_o[half] = quiet_q[half] == QuietBits'(DrainQuietCycles);
    assign free_o[half] = !job_i[half] && !(scan_run_q && (scan_half_q == 1'(half)))
                        && !(clear_run_q && clear_halves_q[half]);
  end

  // Scan
  assign scan_done_o = scan_run_q && scan_seen_q && !scan_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_run_q <= 1'b0;
      scan_seen_q <= 1'b0;
      scan_half_q <= 1'b0;
      clear_after_scan_q <= 1'b0;
    end else if (scan_launch_i) begin
      scan_run_q <= 1'b1;
      scan_seen_q <= 1'b0;
      scan_half_q <= scan_half_i;
      clear_after_scan_q <= 1'b0;
    end else if (scan_run_q) begin
      if (scan_busy_i) begin
        scan_seen_q <= 1'b1;
      end
      if (scan_done_o) begin
        scan_run_q <= 1'b0;
        clear_after_scan_q <= 1'b0;
      end else if (scan_cut_coarse_i && (scan_half_q == HalfCoarse)) begin
        // An aborted search's half gets a full clear once its scan has wound down
        clear_after_scan_q <= 1'b1;
      end
    end
  end

  // Clear
  logic clear_done;

  assign clear_done = clear_run_q && clear_seen_q && !clear_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_run_q <= 1'b0;
      clear_seen_q <= 1'b0;
      clear_halves_q <= '0;
      cleared_q <= 1'b0;
    end else if (|clear_launch_i) begin
      clear_run_q <= 1'b1;
      clear_seen_q <= 1'b0;
      clear_halves_q <= clear_launch_i;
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

  assign scan_run_o = scan_run_q;
  assign scan_half_o = scan_half_q;
  assign clear_after_scan_o = clear_after_scan_q;
  assign clear_run_o = clear_run_q;
  assign clear_halves_o = clear_halves_q;
  assign cleared_o = cleared_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_launch_i |-> !scan_run_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|clear_launch_i) |-> !clear_run_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_run_q && scan_run_q |-> !clear_halves_q[scan_half_q]);
`endif

endmodule

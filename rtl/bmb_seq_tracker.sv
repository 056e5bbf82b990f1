// Tracks one engine (peak search or fine estimator) for the sequencer. It follows a started
// run until the engine's busy flag has risen and fallen, holds the deadline request of the
// job until the engine is running so that a queued job still gets its deadline, and runs the
// engine's watchdog. A deadline that cancels the run without counting as a miss (an abort)
// keeps a counted request counted only when one was already set. An exempt run is never cut,
// and late_o tells it that a request is waiting behind it.
module bmb_seq_tracker #(
    parameter int unsigned WatchdogBits = 24
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    launch_i,
    input  logic                    busy_i,
    input  logic                    pending_i,
    input  logic                    request_i,
    input  logic                    cancel_i,
    input  logic                    exempt_i,
    input  logic                    progress_i,
    input  logic [WatchdogBits-1:0] watchdog_cycles_i,
    output logic                    run_o,
    output logic                    done_o,
    output logic                    fire_o,
    output logic                    miss_o,
    output logic                    late_o,
    output logic                    watchdog_o
);

  // Run
  logic run_q;
  logic seen_q;

  assign done_o = run_q && seen_q && !busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      seen_q <= 1'b0;
    end else if (launch_i) begin
      run_q  <= 1'b1;
      seen_q <= 1'b0;
    end else if (run_q) begin
      if (busy_i) begin
        seen_q <= 1'b1;
      end
      if (done_o) begin
        run_q <= 1'b0;
      end
    end
  end

  // Deadline request, fired once the engine runs
  logic request_q;
  logic count_q;

  assign fire_o = request_q && run_q && busy_i && !exempt_i;
  assign miss_o = fire_o && count_q;
  assign late_o = request_q && run_q && busy_i && exempt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
      count_q   <= 1'b0;
    end else if (request_i) begin
      request_q <= 1'b1;
      count_q   <= 1'b1;
    end else if (cancel_i) begin
      request_q <= 1'b1;
      count_q   <= request_q && count_q;
    end else if (fire_o || (!run_q && !pending_i)) begin
      request_q <= 1'b0;
      count_q   <= 1'b0;
    end
  end

  // Watchdog: busy cycles since the last progress pulse
  logic [WatchdogBits-1:0] quiet_q;
  logic                    expire;
  logic                    watchdog_q;

  assign expire = busy_i && !progress_i && (watchdog_cycles_i != '0)
                && (quiet_q >= watchdog_cycles_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q    <= '0;
      watchdog_q <= 1'b0;
    end else begin
      watchdog_q <= expire;
      if (!busy_i || progress_i || expire) begin
        quiet_q <= '0;
      end else begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign run_o = run_q;
  assign watchdog_o = watchdog_q;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> !run_q && !busy_i);
  // The start pulse is registered in the sequencer, and busy follows it by one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_i |-> ##2 busy_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_o |-> run_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) watchdog_o |-> $past(busy_i));
`endif

endmodule

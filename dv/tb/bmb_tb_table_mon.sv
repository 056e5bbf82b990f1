// Observer of the records, the AXI write channels and the frame starts for the table model
// and the age check, bound into bmb_tcspc
module bmb_tb_table_mon
  import bmb_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_n,
  input logic                   res_valid,
  input res_t                   res,
  input logic                   res_ready,
  input logic                   awvalid,
  input logic                   awready,
  input logic [7:0]             awlen,
  input logic                   wvalid,
  input logic                   wready,
  input logic [AxiDataBits-1:0] wdata
);
  import bmb_tb_pkg::*;

  // Rising edges since time 0, the same count as the testbench top keeps
  longint unsigned edges;
  bit aw_waiting;

  always @(posedge clk_i) begin
    edges++;
    if (env_table != null) begin
      if (!rst_n) begin
        env_table.reset();
        if (env_age != null) env_age.reset();
        aw_waiting = 1'b0;
      end else begin
        env_table.ts.step(longint'(edges), int'(env_sb.shadow.ts_prescale));
        if (tb_checks_on) begin
          if (res_valid && res_ready) env_table.record_produced(res, longint'(edges));
          if (env_age != null) begin
            if (awvalid && !aw_waiting) env_age.aw_offered(longint'(edges));
            if (awvalid && awready) env_age.aw_taken(int'(awlen) + 1);
            if (wvalid && wready) env_age.w_beat(wdata);
          end
        end
        aw_waiting = awvalid && !awready;
      end
    end
  end

  // The frame tracker moves at the rising edge of a marker
  always @(negedge clk_i) begin
    if (env_table != null && env_sb != null && rst_n)
      env_table.frame_started(env_sb.frames.started, longint'(edges));
  end
endmodule

// Empty engine. A half that nobody will read (after an abort, say) is emptied by a second
// scan engine that starts stopped, so it reads and clears every word and reports the counters
// and clip counts of the clean ones as lost. It shares each bank's scan port with the readout
// scan, which has priority, and runs the halves of a command one after the other. Its loss
// reports share the accumulator's clip output, behind a one-report hold.
module bmb_accum_empty
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
    parameter int unsigned SlotPeriod = 16,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned DataBits = data_bits(Cfg),
    localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  clear_cmd_t cmd_i,
    output logic       busy_o,
    input  logic       launch_i,

    // Readout scan side
    input  logic                               scan_active_i,
    input  logic      [Banks-1:0]              scan_req_i,
    input  logic      [Banks-1:0]              scan_write_i,
    input  logic      [Banks-1:0][RowBits-1:0] scan_row_i,
    input  logic      [Banks-1:0]              scan_tag_i,
    output logic      [Banks-1:0]              scan_grant_o,
    output logic      [Banks-1:0]              scan_ret_valid_o,
    input  logic                               scan_clip_valid_i,
    input  clip_rpt_t                          scan_clip_i,

    // Bank scan ports
    output logic                           active_o,
    output logic [Banks-1:0]               req_o,
    output logic [Banks-1:0]               write_o,
    output logic [Banks-1:0][ RowBits-1:0] row_o,
    output logic [Banks-1:0]               tag_o,
    input  logic [Banks-1:0]               grant_i,
    input  logic [Banks-1:0]               ret_valid_i,
    input  logic [Banks-1:0]               ret_tag_i,
    input  logic [Banks-1:0][DataBits-1:0] ret_data_i,
    input  logic [Banks-1:0]               ret_error_i,

    // Clip and loss reports
    output logic      clip_valid_o,
    output clip_rpt_t clip_o
);

  // A bank returns a scan read three cycles after its grant
  localparam int unsigned ReturnDelay = 3;

  logic       [             1:0]                  pending_q;
  logic                                           start_q;
  logic                                           half_q;
  scan_cmd_t                                      empty_cmd;
  logic                                           empty_busy;
  logic                                           empty_active;

  logic       [       Banks-1:0]                  empty_req;
  logic       [       Banks-1:0]                  empty_write;
  logic       [       Banks-1:0][    RowBits-1:0] empty_row;
  logic       [       Banks-1:0]                  empty_tag;
  logic       [       Banks-1:0]                  empty_grant;
  logic       [       Banks-1:0]                  empty_ret_valid;
  logic       [       Banks-1:0]                  empty_pick;
  logic       [       Banks-1:0][ReturnDelay-1:0] owner_q;

  // The empty delivers no words and leaves the error bits to the clear at its start
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           unused_error_clear;
  logic                                           unused_error_half;
  logic       [PixelIdxBits-1:0]                  unused_error_pixel;
  logic                                           unused_scan_valid;
  scan_word_t                                     unused_scan;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                           empty_clip_valid;
  clip_rpt_t                                      empty_clip;
  logic                                           hold_valid_q;
  clip_rpt_t                                      hold_q;

  // Halves to empty, half 0 first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      start_q   <= 1'b0;
      half_q    <= 1'b0;
    end else if (cmd_i.start && cmd_i.empty) begin
      pending_q <= cmd_i.halves;
      start_q   <= 1'b0;
    end else begin
      start_q <= 1'b0;
      if ((pending_q != '0) && !start_q && !empty_busy) begin
        start_q <= 1'b1;
        half_q  <= !pending_q[0];
        if (pending_q[0]) begin
          pending_q[0] <= 1'b0;
        end else begin
          pending_q[1] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    empty_cmd = '0;
    empty_cmd.start = start_q;
    empty_cmd.half = half_q;
    empty_cmd.stop = 1'b1;
  end

  bmb_accum_scan #(
      .Cfg        (Cfg),
      .scan_word_t(scan_word_t),
      .clip_rpt_t (clip_rpt_t),
      .SlotPeriod (SlotPeriod)
  ) u_scan (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_i              (empty_cmd),
      .busy_o             (empty_busy),
      .active_o           (empty_active),
      .launch_i           (launch_i),
      .req_o              (empty_req),
      .write_o            (empty_write),
      .row_o              (empty_row),
      .tag_o              (empty_tag),
      .grant_i            (empty_grant),
      .ret_valid_i        (empty_ret_valid),
      .ret_tag_i          (ret_tag_i),
      .ret_data_i         (ret_data_i),
      .ret_error_i        (ret_error_i),
      .error_bits_i       ('0),
      .error_clear_o      (unused_error_clear),
      .error_clear_half_o (unused_error_half),
      .error_clear_pixel_o(unused_error_pixel),
      .scan_valid_o       (unused_scan_valid),
      .scan_o             (unused_scan),
      .scan_ready_i       (1'b0),
      .clip_valid_o       (empty_clip_valid),
      .clip_o             (empty_clip)
  );

  assign busy_o = (pending_q != '0) || start_q || empty_busy;

  // Port sharing. We note which engine each grant went to and route the return by it.
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      empty_pick[bank] = !scan_req_i[bank];
      req_o[bank] = scan_req_i[bank] || empty_req[bank];
      write_o[bank] = empty_pick[bank] ? empty_write[bank] : scan_write_i[bank];
      row_o[bank] = empty_pick[bank] ? empty_row[bank] : scan_row_i[bank];
      tag_o[bank] = empty_pick[bank] ? empty_tag[bank] : scan_tag_i[bank];
      scan_grant_o[bank] = grant_i[bank] && !empty_pick[bank];
      empty_grant[bank] = grant_i[bank] && empty_pick[bank];
      scan_ret_valid_o[bank] = ret_valid_i[bank] && !owner_q[bank][ReturnDelay-1];
      empty_ret_valid[bank] = ret_valid_i[bank] && owner_q[bank][ReturnDelay-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        owner_q[bank] <= {owner_q[bank][ReturnDelay-2:0], empty_grant[bank]};
      end
    end
  end

  assign active_o = scan_active_i || empty_active;

  // Reports. A report of the readout scan goes first and ours waits in the hold. Either
  // engine reports a pixel at most every eighth cycle, so the hold is always free in time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q <= '0;
    end else if (scan_clip_valid_i) begin
      if (empty_clip_valid) begin
        hold_valid_q <= 1'b1;
        hold_q <= empty_clip;
      end
    end else if (hold_valid_q) begin
      hold_valid_q <= empty_clip_valid;
      hold_q <= empty_clip;
    end
  end

  always_comb begin
    clip_valid_o = scan_clip_valid_i || hold_valid_q || empty_clip_valid;
    if (scan_clip_valid_i) begin
      clip_o = scan_clip_i;
    end else if (hold_valid_q) begin
      clip_o = hold_q;
    end else begin
      clip_o = empty_clip;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_i.start && cmd_i.empty |-> !busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(hold_valid_q && scan_clip_valid_i && empty_clip_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (scan_grant_o & ~scan_req_i) == '0);
  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    // Every return has its read, and a write of ours never returns
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     empty_grant[bank] && !empty_write[bank] |-> ##ReturnDelay ret_valid_i[bank]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     scan_grant_o[bank] && !scan_write_i[bank] |-> ##ReturnDelay ret_valid_i[bank]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, req_o, clip_valid_o}
  ));
`endif

endmodule

// Last-good table: each pixel's newest good record in a one-port SRAM, with a valid and a stale
// flop per entry. The record without its PIXEL field is cut into three slices, one per
// fakeram7_128x64 column, each with its own SECDED code over the slice and the pixel index.
// The port serves the wrap sweep first, then record updates, then the register unit's
// requests. A word-0 read runs through the same three-stage read pipeline as the sweep and
// leaves its result in a snapshot that words 1 to 3 read from.
module bmb_result_table
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t,
    parameter int unsigned HostWaitMax = 32,
    localparam int unsigned PayloadBits = 121
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [   TsBits-1:0]                 timestamp_i,
    input logic [PixelsMax-1:0][MaxAgeBits-1:0] max_age_i,

    // Record updates
    input  logic                   upd_valid_i,
    input  logic [  PixelBits-1:0] upd_pixel_i,
    input  logic [PayloadBits-1:0] upd_payload_i,
    output logic                   upd_ready_o,

    // Wrap sweep
    input  logic                 sweep_busy_i,
    input  logic                 sweep_read_i,
    input  logic [PixelBits-1:0] sweep_pixel_i,
    input  logic [   TsBits-1:0] sweep_ts_i,
    output logic                 sweep_mark_o,

    // Register unit
    input  logic       lg_req_valid_i,
    input  lg_req_t    lg_req_i,
    output logic       lg_req_ready_o,
    output logic       lg_rsp_valid_o,
    output lg_rsp_t    lg_rsp_o,
    input  lg_inject_t lg_inject_i,
    output logic       lg_inject_done_o,
    input  logic       lg_hold_i,

    // Counters and events
    output logic [31:0] writes_o,
    output logic [31:0] corrected_o,
    output logic [31:0] uncorrectable_o,
    output logic [31:0] check_errors_o,
    output logic        evt_corrected_o,
    output logic        evt_error_o
);

  localparam int unsigned Rows = Cfg.Pixels;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Slices = 3;
  localparam int unsigned SliceData = (PayloadBits + Slices - 1) / Slices;
  localparam int unsigned SliceCheck = hsiao_check_bits(SliceData + LgFoldBits);
  localparam int unsigned ColumnBits = SmallMacroWidth;
  localparam int unsigned WordBits = Slices * ColumnBits;
  localparam int unsigned PaddedBits = Slices * SliceData;
  localparam int unsigned WaitBits = $clog2(HostWaitMax + 1);
  localparam int unsigned HeldEntries = 2;

  // Field positions in P = {record[127:120], record[112:0]}
  localparam int unsigned BodyRestBits = $bits(rec_body_t) - PixelBits;

  typedef enum logic [1:0] {
    KindData    = 2'd0,
    KindEmpty   = 2'd1,
    KindStale   = 2'd2,
    KindCorrupt = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    SrcNone  = 2'd0,
    SrcSweep = 2'd1,
    SrcHost  = 2'd2
  } src_e;

  if (SliceData + SliceCheck > ColumnBits || Rows > SmallMacroDepth) begin : g_bad_geometry
    $error(
        "bmb_result_table: a slice of %0d + %0d bits or %0d rows does not fit",
        SliceData,
        SliceCheck,
        Rows
    );
  end

  function automatic rec_body_t body_of(logic [PixelBits-1:0] pixel, logic [BodyRestBits-1:0] rest);
    return rec_body_t'({pixel, rest});
  endfunction

  function automatic logic [31:0] kind_word(kind_e kind);
    return {1'b1, 29'b0, kind};
  endfunction

  function automatic logic [31:0] data_word(logic [PayloadBits-1:0] payload, logic [1:0] word);
    logic [4*31-1:0] padded;
    padded = (4 * 31)'(payload);
    return {1'b0, padded[31*word+:31]};
  endfunction

  // Entry flags
  logic      [       Rows-1:0] valid_q;
  logic      [       Rows-1:0] stale_q;

  // Host request
  logic                        host_busy_q;
  logic                        host_issued_q;
  lg_req_t                     host_q;
  logic      [   WaitBits-1:0] host_wait_q;
  logic                        host_snap_read;
  logic                        host_needs_port;
  logic                        host_urgent;
  logic                        host_done;

  // Port
  logic                        gnt_sweep;
  logic                        gnt_update;
  logic                        gnt_host;
  logic                        sweep_live;
  logic                        sweep_held;
  logic                        sram_req;
  logic                        sram_we;
  logic      [    RowBits-1:0] sram_addr;
  logic      [   WordBits-1:0] sram_wdata;
  logic      [   WordBits-1:0] sram_rdata;
  logic      [  PixelBits-1:0] port_pixel;
  logic                        port_read;
  logic                        port_write;
  logic                        port_invalidate;
  logic      [PayloadBits-1:0] wr_payload;
  logic      [ PaddedBits-1:0] wr_padded;
  logic                        inject_hit;
  logic                        inject_used_q;
  logic                        inject_done_q;

  // Read pipeline
  logic                        s1_valid_q;
  src_e                        s1_src_q;
  logic      [  PixelBits-1:0] s1_pixel_q;
  logic                        s1_live_q;
  logic                        s1_stale_q;
  logic      [ MaxAgeBits-1:0] s1_max_q;
  logic      [ PaddedBits-1:0] s1_fixed;
  logic      [     Slices-1:0] s1_corrected;
  logic      [     Slices-1:0] s1_uncorrectable;
  logic      [     Slices-1:0] s1_address;

  logic                        s2_valid_q;
  src_e                        s2_src_q;
  logic      [  PixelBits-1:0] s2_pixel_q;
  logic                        s2_live_q;
  logic                        s2_stale_q;
  logic      [ MaxAgeBits-1:0] s2_max_q;
  logic      [PayloadBits-1:0] s2_payload_q;
  logic                        s2_corrected_q;
  logic                        s2_bad_q;
  rec_body_t                   s2_body;
  logic      [     TsBits-1:0] s2_sweep_age;
  logic                        s2_mark;

  logic                        s3_valid_q;
  logic      [  PixelBits-1:0] s3_pixel_q;
  logic                        s3_live_q;
  logic                        s3_stale_q;
  logic                        s3_bad_q;
  logic                        s3_crc_ok_q;
  logic      [     TsBits-1:0] s3_age_q;
  logic      [ MaxAgeBits-1:0] s3_max_q;
  logic      [PayloadBits-1:0] s3_payload_q;
  kind_e                       s3_kind;

  // Snapshot
  logic                        snap_valid_q;
  logic      [  PixelBits-1:0] snap_pixel_q;
  kind_e                       snap_kind_q;
  logic      [PayloadBits-1:0] snap_payload_q;

  // Counters
  logic      [           31:0] writes_q;
  logic      [           31:0] corrected_q;
  logic      [           31:0] uncorrectable_q;
  logic      [           31:0] check_errors_q;
  logic                        bad_read;
  logic                        bad_read_q;
  logic                        check_error;
  logic                        check_error_q;
  logic                        evt_corrected_q;
  logic                        evt_error_q;

  // Host requests, one at a time
  assign lg_req_ready_o = !host_busy_q;
  // Words 1 to 3 are answered in the cycle they are taken, so they never make the unit busy
  // and the word of a held request is not needed
  logic unused_word;
  assign unused_word = ^host_q.word;

  assign host_snap_read = lg_req_valid_i && !host_busy_q && (lg_req_i.op == LgRead)
      && (lg_req_i.word != '0);
  assign host_needs_port = host_busy_q && !host_issued_q;
  assign host_urgent = host_wait_q == WaitBits'(HostWaitMax);

  // Arbitration: the sweep holds the port for its whole walk. It passes over the self-test's
  // entries while they are held, so that a sweep between a table write of the self-test and
  // its read-back can never mark the entry stale.
  assign sweep_live = valid_q[RowBits'(sweep_pixel_i)] && !stale_q[RowBits'(sweep_pixel_i)];
  assign sweep_held = lg_hold_i && (32'(sweep_pixel_i) < HeldEntries);
  assign gnt_sweep = sweep_read_i && sweep_live && !sweep_held;
  assign gnt_update = !sweep_busy_i && upd_valid_i && !(host_urgent && host_needs_port);
  assign gnt_host = !sweep_busy_i && host_needs_port && !gnt_update;
  assign upd_ready_o = gnt_update;

  assign port_pixel = gnt_sweep ? sweep_pixel_i : (gnt_update ? upd_pixel_i : host_q.pixel);
  assign port_write = gnt_update || (gnt_host && (host_q.op == LgWrite));
  assign port_read = gnt_sweep || (gnt_host && (host_q.op == LgRead));
  assign port_invalidate = gnt_host && (host_q.op == LgInvalidate);
  assign sram_req = port_read || port_write;
  assign sram_we = port_write;
  assign sram_addr = RowBits'(port_pixel);

  // Write data and injection
  assign wr_payload = gnt_update ? upd_payload_i : {host_q.record[$bits(
      record_t
  )-1-:CheckBits], host_q.record[BodyRestBits-1:0]};
  assign wr_padded = PaddedBits'(wr_payload);
  assign inject_hit = lg_inject_i.arm && !inject_used_q && port_write
      && (port_pixel == lg_inject_i.pixel);

  for (genvar s = 0; s < Slices; s++) begin : g_enc
    logic                  inject_here;
    logic [SliceCheck-1:0] check;

    assign inject_here = inject_hit && (lg_inject_i.slice == 2'(s));

    bmb_secded_enc #(
        .DataBits(SliceData),
        .FoldBits(LgFoldBits)
    ) u_enc (
        .data_i (wr_padded[s*SliceData+:SliceData]),
        .fold_i (port_pixel ^ (inject_here ? lg_inject_i.fold_flip : '0)),
        .check_o(check)
    );

    assign sram_wdata[s*ColumnBits+:ColumnBits] =
        ColumnBits'({check, wr_padded[s*SliceData+:SliceData]})
        ^ (inject_here ? lg_inject_i.flip : '0);
  end

  bmb_sram_sp #(
      .Depth(Rows),
      .Width(WordBits)
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .rdata_o(sram_rdata)
  );

  // Decode of the word read, in the cycle it arrives
  for (genvar s = 0; s < Slices; s++) begin : g_dec
    logic [ SliceData-1:0] data;
    logic [SliceCheck-1:0] check;
    logic [SliceCheck-1:0] syndrome;

    assign data  = sram_rdata[s*ColumnBits+:SliceData];
    assign check = sram_rdata[s*ColumnBits+SliceData+:SliceCheck];

    bmb_secded_syn #(
        .DataBits(SliceData),
        .FoldBits(LgFoldBits)
    ) u_syn (
        .data_i    (data),
        .check_i   (check),
        .fold_i    (s1_pixel_q),
        .syndrome_o(syndrome)
    );

    bmb_secded_fix #(
        .DataBits(SliceData),
        .FoldBits(LgFoldBits)
    ) u_fix (
        .data_i         (data),
        .syndrome_i     (syndrome),
        .data_o         (s1_fixed[s*SliceData+:SliceData]),
        .corrected_o    (s1_corrected[s]),
        .uncorrectable_o(s1_uncorrectable[s]),
        .address_o      (s1_address[s])
    );
  end

  // Padding of the columns and of the last slice
  for (genvar s = 0; s < Slices; s++) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^sram_rdata[s*ColumnBits+SliceData+SliceCheck+:ColumnBits-SliceData-SliceCheck];
  end

  if (PaddedBits > PayloadBits) begin : g_slice_pad
    logic unused_fixed;
    assign unused_fixed = ^s1_fixed[PaddedBits-1:PayloadBits];
  end

  // Host request state
  assign host_done = lg_rsp_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_busy_q   <= 1'b0;
      host_issued_q <= 1'b0;
      host_q        <= '0;
      host_wait_q   <= '0;
    end else begin
      if (lg_req_valid_i && lg_req_ready_o && !host_snap_read) begin
        host_busy_q   <= 1'b1;
        host_issued_q <= 1'b0;
        host_q        <= lg_req_i;
      end else if (host_done) begin
        host_busy_q   <= 1'b0;
        host_issued_q <= 1'b0;
      end else if (gnt_host) begin
        host_issued_q <= 1'b1;
      end

      if (!host_needs_port || gnt_host) begin
        host_wait_q <= '0;
      end else if (!host_urgent) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
    end
  end

  // Entry flags and injection
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      stale_q       <= '0;
      inject_used_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      if (s2_mark) begin
        stale_q[RowBits'(s2_pixel_q)] <= 1'b1;
      end
      if (port_write) begin
        valid_q[sram_addr] <= 1'b1;
        stale_q[sram_addr] <= 1'b0;
      end
      if (port_invalidate) begin
        valid_q[sram_addr] <= 1'b0;
        stale_q[sram_addr] <= 1'b0;
      end

      // The register unit clears ARM a cycle after the done pulse, so one armed injection
      // must not alter a second write in between
      if (inject_hit) begin
        inject_used_q <= 1'b1;
      end else if (!lg_inject_i.arm) begin
        inject_used_q <= 1'b0;
      end
      inject_done_q <= inject_hit;
    end
  end

  // Stage 1: the SRAM answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_src_q   <= SrcNone;
      s1_pixel_q <= '0;
      s1_live_q  <= 1'b0;
      s1_stale_q <= 1'b0;
      s1_max_q   <= '0;
    end else begin
      s1_valid_q <= port_read;
      s1_src_q   <= gnt_sweep ? SrcSweep : (port_read ? SrcHost : SrcNone);
      if (port_read) begin
        s1_pixel_q <= port_pixel;
        s1_live_q  <= valid_q[sram_addr];
        s1_stale_q <= stale_q[sram_addr];
        s1_max_q   <= max_age_i[port_pixel];
      end
    end
  end

  // Stage 2: corrected payload, counters and the sweep's mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_src_q       <= SrcNone;
      s2_pixel_q     <= '0;
      s2_live_q      <= 1'b0;
      s2_stale_q     <= 1'b0;
      s2_max_q       <= '0;
      s2_payload_q   <= '0;
      s2_corrected_q <= 1'b0;
      s2_bad_q       <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_src_q   <= s1_src_q;
      if (s1_valid_q) begin
        s2_pixel_q     <= s1_pixel_q;
        s2_live_q      <= s1_live_q;
        s2_stale_q     <= s1_stale_q;
        s2_max_q       <= s1_max_q;
        s2_payload_q   <= s1_fixed[PayloadBits-1:0];
        s2_corrected_q <= |s1_corrected;
        s2_bad_q       <= |{s1_uncorrectable, s1_address};
      end
    end
  end

  assign s2_body = body_of(s2_pixel_q, s2_payload_q[BodyRestBits-1:0]);
  assign s2_sweep_age = sweep_ts_i - s2_body.timestamp;
  assign s2_mark = s2_valid_q && (s2_src_q == SrcSweep) && s2_live_q && !s2_stale_q
      && (s2_bad_q || (s2_sweep_age >= TsBits'(StaleTicks)));
  assign sweep_mark_o = s2_mark;

  // Stage 3: the host's checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s3_pixel_q   <= '0;
      s3_live_q    <= 1'b0;
      s3_stale_q   <= 1'b0;
      s3_bad_q     <= 1'b0;
      s3_crc_ok_q  <= 1'b0;
      s3_age_q     <= '0;
      s3_max_q     <= '0;
      s3_payload_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && (s2_src_q == SrcHost);
      if (s2_valid_q && (s2_src_q == SrcHost)) begin
        s3_pixel_q   <= s2_pixel_q;
        s3_live_q    <= s2_live_q;
        s3_stale_q   <= s2_stale_q;
        s3_bad_q     <= s2_bad_q;
        s3_crc_ok_q  <= record_check(s2_body) == s2_payload_q[PayloadBits-1-:CheckBits];
        s3_age_q     <= timestamp_i - s2_body.timestamp;
        s3_max_q     <= s2_max_q;
        s3_payload_q <= s2_payload_q;
      end
    end
  end

  // The age of an entry with an uncorrectable code is unknown, so such an entry reads CORRUPT
  always_comb begin
    if (!s3_live_q) begin
      s3_kind = KindEmpty;
    end else if (s3_stale_q) begin
      s3_kind = KindStale;
    end else if (s3_bad_q) begin
      s3_kind = KindCorrupt;
    end else if (s3_age_q > TsBits'(s3_max_q)) begin
      s3_kind = KindStale;
    end else if (!s3_crc_ok_q) begin
      s3_kind = KindCorrupt;
    end else begin
      s3_kind = KindData;
    end
  end

  // Snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q   <= 1'b0;
      snap_pixel_q   <= '0;
      snap_kind_q    <= KindEmpty;
      snap_payload_q <= '0;
    end else if (s3_valid_q) begin
      snap_valid_q   <= 1'b1;
      snap_pixel_q   <= s3_pixel_q;
      snap_kind_q    <= s3_kind;
      snap_payload_q <= s3_payload_q;
    end
  end

  // Responses
  always_comb begin
    lg_rsp_valid_o = 1'b0;
    lg_rsp_o       = '0;
    if (s3_valid_q) begin
      lg_rsp_valid_o = 1'b1;
      lg_rsp_o.data  = (s3_kind == KindData) ? data_word(s3_payload_q, 2'd0) : kind_word(s3_kind);
    end else if (host_snap_read) begin
      lg_rsp_valid_o = 1'b1;
      if (!snap_valid_q || (snap_pixel_q != lg_req_i.pixel)) begin
        lg_rsp_o.data = LgWordNoSnapshot;
      end else if (snap_kind_q != KindData) begin
        lg_rsp_o.data = kind_word(snap_kind_q);
      end else begin
        lg_rsp_o.data = data_word(snap_payload_q, lg_req_i.word);
      end
    end else if (host_issued_q && (host_q.op != LgRead)) begin
      lg_rsp_valid_o = 1'b1;
    end
  end

  // Counters and events. A wrong check code is not a SECDED error, so it has its own counter,
  // but it raises the same event as an uncorrectable read.
  assign bad_read = s2_valid_q && s2_live_q && !s2_stale_q && s2_bad_q;
  assign check_error = s3_valid_q && (s3_kind == KindCorrupt) && !s3_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q        <= '0;
      corrected_q     <= '0;
      uncorrectable_q <= '0;
      check_errors_q  <= '0;
      bad_read_q      <= 1'b0;
      check_error_q   <= 1'b0;
      evt_corrected_q <= 1'b0;
      evt_error_q     <= 1'b0;
    end else begin
      if (port_write) begin
        writes_q <= writes_q + 1'b1;
      end
      evt_corrected_q <= s2_valid_q && s2_live_q && !s2_stale_q && s2_corrected_q && !s2_bad_q;
      bad_read_q      <= bad_read;
      check_error_q   <= check_error;
      evt_error_q     <= bad_read || check_error;
      if (evt_corrected_q) begin
        corrected_q <= corrected_q + 1'b1;
      end
      if (bad_read_q) begin
        uncorrectable_q <= uncorrectable_q + 1'b1;
      end
      if (check_error_q) begin
        check_errors_q <= check_errors_q + 1'b1;
      end
    end
  end

  assign writes_o         = writes_q;
  assign corrected_o      = corrected_q;
  assign uncorrectable_o  = uncorrectable_q;
  assign check_errors_o   = check_errors_q;
  assign evt_corrected_o  = evt_corrected_q;
  assign evt_error_o      = evt_error_q;
  assign lg_inject_done_o = inject_done_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ReadBound = 300;

  logic [8:0] read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
    end else if (!host_busy_q || host_done) begin
      read_wait_q <= '0;
    end else begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  // One grant per cycle, and the sweep never writes
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {gnt_sweep, gnt_update, gnt_host}
  ));
  a_sweep_skips_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      lg_hold_i, 2
  ) && s2_mark |-> 32'(s2_pixel_q) >= HeldEntries);
  a_sweep_reads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_busy_i |-> !sram_we);
  a_sweep_no_flag_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_busy_i |-> !port_write && !port_invalidate);

  // Request and response handshake
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_req_valid_i && !lg_req_ready_o |=> lg_req_valid_i && $stable(
      lg_req_i
  ));
  a_rsp_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lg_rsp_valid_o |-> host_busy_q || host_snap_read);
  a_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(read_wait_q) < ReadBound);

  // Snapshot rule: a word-1 to 3 answer carries data only from the snapshot of its pixel
  a_snapshot_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_snap_read && !lg_rsp_o.data[31] |-> snap_valid_q && snap_pixel_q == lg_req_i.pixel);
  a_stale_never_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_stale_q |-> lg_rsp_o.data == LgWordStale);
  a_empty_never_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_live_q |-> lg_rsp_o.data == LgWordEmpty);
  a_stage_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q || host_issued_q |-> !host_snap_read);
`endif

endmodule

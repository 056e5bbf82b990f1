// Scan of one histogram half. Each bank reads its word of a group of eight and writes it to
// zero behind the read, independently of the other banks. The corrected words land in a
// two-group buffer and leave one per cycle in word order, so a consumer that is always ready
// gets one word every cycle. After a stop the scan keeps reading and clearing but delivers
// nothing, and drops a whole group per cycle.
module bmb_accum_scan
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type scan_word_t = bmb_pkg::scan_word_t,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned DataBits = data_bits(Cfg),
    localparam int unsigned PixelIdxBits = pixel_idx_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  scan_cmd_t cmd_i,
    output logic      busy_o,
    output logic      active_o,
    input  logic      launch_i,

    // Bank ports
    output logic [Banks-1:0]               req_o,
    output logic [Banks-1:0]               write_o,
    output logic [Banks-1:0][ RowBits-1:0] row_o,
    output logic [Banks-1:0]               tag_o,
    input  logic [Banks-1:0]               grant_i,
    input  logic [Banks-1:0]               ret_valid_i,
    input  logic [Banks-1:0]               ret_tag_i,
    input  logic [Banks-1:0][DataBits-1:0] ret_data_i,
    input  logic [Banks-1:0]               ret_error_i,

    // Pixel error bits
    input  logic [             1:0][Cfg.Pixels-1:0] error_bits_i,
    output logic                                    error_clear_o,
    output logic                                    error_clear_half_o,
    output logic [PixelIdxBits-1:0]                 error_clear_pixel_o,

    // Delivery
    output logic       scan_valid_o,
    output scan_word_t scan_o,
    input  logic       scan_ready_i,
    output logic       clip_valid_o,
    output clip_rpt_t  clip_o
);

  localparam int unsigned CounterBits = Cfg.CounterBits;
  localparam int unsigned WordBits = word_bits(Cfg);
  localparam int unsigned GroupBits = WordBits - BankBits;
  localparam int unsigned IndexBits = PixelIdxBits + GroupBits;
  localparam logic [IndexBits:0] Groups = (IndexBits + 1)'(Cfg.Pixels << GroupBits);
  localparam int unsigned Slots = 2;
  localparam int unsigned ClipLsb = CountersPerWord * CounterBits;

  logic                                         active_q;
  logic                                         launch_wait_q;
  logic                                         half_q;
  logic                                         stopped_q;

  // Per-bank read and clear progress
  logic       [       Banks-1:0][  IndexBits:0] read_index_q;
  logic       [       Banks-1:0]                write_pending_q;
  logic       [       Banks-1:0][IndexBits-1:0] write_index_q;
  logic       [       Banks-1:0]                read_more;
  logic       [       Banks-1:0]                can_read;

  // Two-group buffer
  logic       [       Slots-1:0][    Banks-1:0] reserved_q;
  logic       [       Slots-1:0][    Banks-1:0] filled_q;
  logic       [       Slots-1:0][    Banks-1:0] buffer_error_q;
  logic       [    DataBits-1:0]                buffer_q        [Slots][Banks];

  // Delivery
  logic       [     IndexBits:0]                deliver_index_q;
  logic       [    BankBits-1:0]                deliver_word_q;
  logic                                         deliver_slot;
  logic       [PixelIdxBits-1:0]                deliver_pixel;
  logic       [   GroupBits-1:0]                deliver_group;
  logic       [    BankBits-1:0]                deliver_bank;
  logic                                         deliver_more;
  logic                                         word_ready;
  logic                                         advance;
  logic                                         group_done;
  logic                                         word_last;
  logic       [    DataBits-1:0]                word_data;
  logic                                         word_error;
  logic                                         out_word_error_q;
  logic       [    ClipBits-1:0]                out_trusted_clip;
  logic                                         pixel_error_q;
  logic                                         handshake;
  logic                                         group_drop;
  logic                                         slot_free;
  logic                                         pixel_end;
  logic                                         all_read;
  logic       [ ClipSumBits-1:0]                clip_sum_q;
  logic                                         out_valid_q;
  scan_word_t                                   out_q;
  scan_word_t                                   out_next;
  logic                                         clip_valid_q;
  clip_rpt_t                                    clip_q;

  // Bank requests, each zero write right after its read
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      read_more[bank] = read_index_q[bank] < Groups;
      can_read[bank] = read_more[bank] && !write_pending_q[bank]
          && !reserved_q[read_index_q[bank][0]][bank];
      req_o[bank] = active_q && (write_pending_q[bank] || can_read[bank]);
      write_o[bank] = write_pending_q[bank];
      row_o[bank] = {
        half_q, write_pending_q[bank] ? write_index_q[bank] : read_index_q[bank][IndexBits-1:0]
      };
      tag_o[bank] = read_index_q[bank][0];
    end
  end

  assign all_read = !(|read_more) && !(|write_pending_q);

  // Next word in pixel order
  assign deliver_slot = deliver_index_q[0];
  assign deliver_pixel = deliver_index_q[IndexBits-1:GroupBits];
  assign deliver_group = deliver_index_q[GroupBits-1:0];
  assign deliver_bank = deliver_word_q ^ bank_hash(PixelBits'(deliver_pixel), 3'(deliver_group));
  assign deliver_more = deliver_index_q < Groups;
  assign word_ready = active_q && deliver_more && filled_q[deliver_slot][deliver_bank];
  assign advance = word_ready && !stopped_q && (!out_valid_q || scan_ready_i);
  assign group_done = advance && (deliver_word_q == BankBits'(Banks - 1));
  assign word_last = (deliver_group == '1) && (deliver_word_q == BankBits'(Banks - 1));
  assign word_data = buffer_q[deliver_slot][deliver_bank];
  assign word_error = buffer_error_q[deliver_slot][deliver_bank];
  assign handshake = out_valid_q && scan_ready_i;

  // Stopped delivery. The rest of the oldest group is dropped in one cycle once all its words
  // are in, so the buffer never holds the banks back.
  assign group_drop = stopped_q && active_q && deliver_more && (&filled_q[deliver_slot]);
  assign slot_free = group_done || group_drop;
  assign pixel_end = group_drop && (deliver_group == '1);

  always_comb begin
    out_next = '0;
    out_next.half = half_q;
    out_next.pixel = PixelBits'(deliver_pixel);
    out_next.word = WordMaxBits'({deliver_group, deliver_word_q});
    out_next.last = word_last;
    out_next.error = error_bits_i[half_q][deliver_pixel] || pixel_error_q || word_error;
    for (int c = 0; c < CountersPerWord; c++) begin
      out_next.count[c] = CountMaxBits'(word_data[c*CounterBits+:CounterBits]);
    end
    out_next.clip = word_data[ClipLsb+:ClipBits];
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (ret_valid_i[bank]) begin
        buffer_q[ret_tag_i[bank]][bank] <= ret_data_i[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      launch_wait_q <= 1'b0;
      half_q <= 1'b0;
      stopped_q <= 1'b0;
      read_index_q <= '0;
      write_pending_q <= '0;
      write_index_q <= '0;
      reserved_q <= '0;
      filled_q <= '0;
      buffer_error_q <= '0;
      deliver_index_q <= '0;
      deliver_word_q <= '0;
      pixel_error_q <= 1'b0;
    end else if (cmd_i.start && !busy_o) begin
      active_q <= launch_i;
      launch_wait_q <= !launch_i;
      half_q <= cmd_i.half;
      stopped_q <= 1'b0;
      read_index_q <= '0;
      write_pending_q <= '0;
      reserved_q <= '0;
      filled_q <= '0;
      deliver_index_q <= '0;
      deliver_word_q <= '0;
      pixel_error_q <= 1'b0;
    end else begin
      if (cmd_i.stop && (active_q || launch_wait_q)) begin
        stopped_q <= 1'b1;
      end

      // A start too close to a scan slot waits for the next launch phase
      if (launch_wait_q && launch_i) begin
        active_q <= 1'b1;
        launch_wait_q <= 1'b0;
      end

      // Grants and returns
      for (int bank = 0; bank < Banks; bank++) begin
        if (grant_i[bank]) begin
          if (write_pending_q[bank]) begin
            write_pending_q[bank] <= 1'b0;
          end else begin
            reserved_q[read_index_q[bank][0]][bank] <= 1'b1;
            write_pending_q[bank] <= 1'b1;
            write_index_q[bank] <= read_index_q[bank][IndexBits-1:0];
            read_index_q[bank] <= read_index_q[bank] + 1'b1;
          end
        end
        if (ret_valid_i[bank]) begin
          filled_q[ret_tag_i[bank]][bank] <= 1'b1;
          buffer_error_q[ret_tag_i[bank]][bank] <= ret_error_i[bank];
        end
      end

      // Hand out or drop the group, then free its slot
      if (advance) begin
        deliver_word_q <= deliver_word_q + 1'b1;
        pixel_error_q  <= word_last ? 1'b0 : (pixel_error_q || word_error);
      end
      if (group_drop) begin
        deliver_word_q <= '0;
      end
      if (slot_free) begin
        reserved_q[deliver_slot] <= '0;
        filled_q[deliver_slot] <= '0;
        deliver_index_q <= deliver_index_q + 1'b1;
      end

      if (active_q && all_read && !deliver_more) begin
        active_q <= 1'b0;
      end
    end
  end

  // Output register and clip reports. A word read with an uncorrectable or address error
  // leaves its clip count out of the pixel's sum.
  assign out_trusted_clip = out_word_error_q ? '0 : out_q.clip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_word_error_q <= 1'b0;
      clip_sum_q <= '0;
      clip_valid_q <= 1'b0;
      clip_q <= '0;
    end else begin
      if (cmd_i.stop || stopped_q) begin
        out_valid_q <= 1'b0;
      end else if (advance) begin
        out_valid_q <= 1'b1;
      end else if (scan_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (advance) begin
        out_q <= out_next;
        out_word_error_q <= word_error;
      end

      if (cmd_i.start && !busy_o) begin
        clip_sum_q <= '0;
      end else if (handshake) begin
        clip_sum_q <= out_q.last ? '0 : clip_sum_q + ClipSumBits'(out_trusted_clip);
      end
      clip_valid_q <= handshake && out_q.last;
      if (handshake && out_q.last) begin
        clip_q.pixel <= out_q.pixel;
        clip_q.count <= clip_sum_q + ClipSumBits'(out_trusted_clip);
      end
    end
  end

  assign busy_o = active_q || launch_wait_q || out_valid_q;
  assign active_o = active_q;
  assign scan_valid_o = out_valid_q;
  assign scan_o = out_q;
  assign clip_valid_o = clip_valid_q;
  assign clip_o = clip_q;

  // A pixel's error bit goes when its last word is handed out or dropped
  assign error_clear_o = (advance && word_last) || pixel_end;
  assign error_clear_half_o = half_q;
  assign error_clear_pixel_o = deliver_pixel;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_i.start && busy_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~req_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(active_q) |-> $past(launch_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(active_q && launch_wait_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_valid_o && !scan_ready_i
                   && !cmd_i.stop |=> scan_valid_o && $stable(
      scan_o
  ));
  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    // A word returns only into a slot reserved for it and not yet filled
    assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i[bank] |->
                     reserved_q[ret_tag_i[bank]][bank] && !filled_q[ret_tag_i[bank]][bank]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(advance && group_drop));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {scan_valid_o, clip_valid_o, busy_o, req_o}
  ));
`endif

endmodule

// Per-pixel loss counters in flops. Every cycle we take one drop report per lane and one clip
// report, fold reports that name the same pixel into one update, and apply up to three
// updates to distinct pixels in a single read-modify-write stage. Counters saturate.
module bmb_loss_counters
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type clip_rpt_t = bmb_pkg::clip_rpt_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic      [    Lanes-1:0]                drop_valid_i,
    input  logic      [    Lanes-1:0][PixelBits-1:0] drop_pixel_i,
    input  logic                                     clip_valid_i,
    input  clip_rpt_t                                clip_i,
    input  logic      [PixelBits-1:0]                read_pixel_i,
    output logic      [ LossBits-1:0]                read_count_o
);

  localparam logic [PixelBits:0] PixelLimit = (PixelBits + 1)'(Cfg.Pixels);
  localparam int unsigned IndexBits = clog2(Cfg.Pixels);
  localparam int unsigned AmountBits = ClipSumBits + 1;
  localparam int unsigned Slots = 3;
  localparam int unsigned SlotClip = 0;
  localparam int unsigned SlotDrop0 = 1;
  localparam int unsigned SlotDrop1 = 2;
  localparam logic [LossBits-1:0] LossMax = '1;

  // Report register
  logic [      Lanes-1:0]                drop_valid;
  logic [      Lanes-1:0][PixelBits-1:0] drop_pixel;
  logic                                  clip_valid;
  logic [  PixelBits-1:0]                clip_pixel;
  logic [ClipSumBits-1:0]                clip_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid <= '0;
      drop_pixel <= '0;
      clip_valid <= 1'b0;
      clip_pixel <= '0;
      clip_count <= '0;
    end else begin
      drop_valid <= drop_valid_i;
      drop_pixel <= drop_pixel_i;
      clip_valid <= clip_valid_i && ({1'b0, clip_i.pixel} < PixelLimit);
      clip_pixel <= clip_i.pixel;
      clip_count <= clip_i.count;
    end
  end

  // Merge reports for one pixel
  logic                             clip_has_drop0;
  logic                             clip_has_drop1;
  logic                             drops_same;
  logic [Slots-1:0]                 merged_valid;
  logic [Slots-1:0][ PixelBits-1:0] merged_pixel;
  logic [Slots-1:0][AmountBits-1:0] merged_amount;

  assign clip_has_drop0 = clip_valid && drop_valid[0] && (clip_pixel == drop_pixel[0]);
  assign clip_has_drop1 = clip_valid && drop_valid[1] && (clip_pixel == drop_pixel[1]);
  assign drops_same = drop_valid[0] && drop_valid[1] && (drop_pixel[0] == drop_pixel[1]);

  always_comb begin
    merged_valid[SlotClip] = clip_valid;
    merged_pixel[SlotClip] = clip_pixel;
    merged_amount[SlotClip] = AmountBits'(clip_count) + AmountBits'(clip_has_drop0)
                            + AmountBits'(clip_has_drop1);

    merged_valid[SlotDrop0] = drop_valid[0] && !clip_has_drop0;
    merged_pixel[SlotDrop0] = drop_pixel[0];
    merged_amount[SlotDrop0] = AmountBits'(1) + AmountBits'(drops_same);

    merged_valid[SlotDrop1] = drop_valid[1] && !clip_has_drop1 && !drops_same;
    merged_pixel[SlotDrop1] = drop_pixel[1];
    merged_amount[SlotDrop1] = AmountBits'(1);
  end

  // Update register
  logic [Slots-1:0]                 slot_valid;
  logic [Slots-1:0][ PixelBits-1:0] slot_pixel;
  logic [Slots-1:0][AmountBits-1:0] slot_amount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid  <= '0;
      slot_pixel  <= '0;
      slot_amount <= '0;
    end else begin
      slot_valid  <= merged_valid;
      slot_pixel  <= merged_pixel;
      slot_amount <= merged_amount;
    end
  end

  // Read-modify-write
  logic [LossBits-1:0] count_q[Cfg.Pixels];
  logic [Slots-1:0][LossBits-1:0] slot_current;
  logic [Slots-1:0][LossBits:0] slot_sum;
  logic [Slots-1:0][LossBits-1:0] slot_next;

  // An amount at or above the counter range saturates without going through the adder
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_current[slot] = count_q[slot_pixel[slot][IndexBits-1:0]];
      slot_sum[slot] = {1'b0, slot_current[slot]} + {1'b0, slot_amount[slot][LossBits-1:0]};
      if ((slot_amount[slot][AmountBits-1:LossBits] != '0) || slot_sum[slot][LossBits]) begin
        slot_next[slot] = LossMax;
      end else begin
        slot_next[slot] = slot_sum[slot][LossBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        count_q[pixel] <= '0;
      end
    end else begin
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (slot_valid[slot] && (slot_pixel[slot] == PixelBits'(pixel))) begin
            count_q[pixel] <= slot_next[slot];
          end
        end
      end
    end
  end

  // Register read port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_o <= '0;
    end else if ({1'b0, read_pixel_i} < PixelLimit) begin
      read_count_o <= count_q[read_pixel_i[IndexBits-1:0]];
    end else begin
      read_count_o <= '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar first = 0; first < Slots; first++) begin : gen_slot_check
    for (genvar second = first + 1; second < Slots; second++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(slot_valid[first] && slot_valid[second]
                         && (slot_pixel[first] == slot_pixel[second])));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[first] |->
                     ({1'b0, slot_pixel[first]} < PixelLimit)
                     && (slot_next[first] >= slot_current[first]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      drop_valid_i
  ) && !$isunknown(
      clip_valid_i
  ));
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_drop_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) drop_valid_i[lane] |->
                     ({1'b0, drop_pixel_i[lane]} < PixelLimit));
  end
`endif

endmodule

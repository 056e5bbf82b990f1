// Flop tables of the register unit: the OFFSET and WALK calibration tables and the per-pixel
// MAX_AGE limits. Reads are selected by the setup-phase index, and a write lands in the cycle
// after its access phase, at the index the register unit kept from the setup phase.
module bmb_regs_tables
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // A small build uses fewer bits than the walk table
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  PixelBits-1:0]                 read_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [           15:0]                 offset_read_o,
    output logic [           15:0]                 walk_read_o,
    output logic [ MaxAgeBits-1:0]                 max_age_read_o,
    input  logic                                   offset_write_i,
    input  logic                                   walk_write_i,
    input  logic                                   max_age_write_i,
    input  logic [            7:0]                 write_index_i,
    input  logic [           15:0]                 wdata_i,
    output logic [  PixelsMax-1:0][          15:0] offset_o,
    output logic [WalkEntries-1:0][          15:0] walk_o,
    output logic [  PixelsMax-1:0][MaxAgeBits-1:0] max_age_o
);

  localparam int unsigned PixelIndexBits = $clog2(Cfg.Pixels);
  localparam int unsigned WalkIndexBits = $clog2(WalkEntries);
  localparam int unsigned TableWordBits = 16;
  localparam logic [MaxAgeBits-1:0] MaxAgeReset = '1;

  logic [TableWordBits-1:0] offset_q [ Cfg.Pixels];
  logic [TableWordBits-1:0] walk_q   [WalkEntries];
  logic [   MaxAgeBits-1:0] max_age_q[ Cfg.Pixels];

  // Reads
  assign offset_read_o  = offset_q[read_index_i[PixelIndexBits-1:0]];
  assign walk_read_o    = walk_q[read_index_i[WalkIndexBits-1:0]];
  assign max_age_read_o = max_age_q[read_index_i[PixelIndexBits-1:0]];

  // Writes
  for (genvar pixel = 0; pixel < Cfg.Pixels; pixel++) begin : gen_pixel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[pixel]  <= '0;
        max_age_q[pixel] <= MaxAgeReset;
      end else if (32'(write_index_i) == pixel) begin
        if (offset_write_i) begin
          offset_q[pixel] <= wdata_i;
        end
        if (max_age_write_i) begin
          max_age_q[pixel] <= wdata_i[MaxAgeBits-1:0];
        end
      end
    end
  end

  for (genvar entry = 0; entry < WalkEntries; entry++) begin : gen_walk
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_q[entry] <= '0;
      end else if (walk_write_i && (32'(write_index_i) == entry)) begin
        walk_q[entry] <= wdata_i;
      end
    end
  end

  // Exported tables, zero beyond the build's pixels
  always_comb begin
    offset_o  = '0;
    walk_o    = '0;
    max_age_o = '0;
    for (int unsigned pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      offset_o[pixel]  = offset_q[pixel];
      max_age_o[pixel] = max_age_q[pixel];
    end
    for (int unsigned entry = 0; entry < WalkEntries; entry++) begin
      walk_o[entry] = walk_q[entry];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {offset_write_i, walk_write_i, max_age_write_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (offset_write_i || max_age_write_i) |-> 32'(write_index_i) < Cfg.Pixels);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_write_i |-> 32'(write_index_i) < WalkEntries);
`endif

endmodule

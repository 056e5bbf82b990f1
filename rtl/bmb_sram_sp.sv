// Single-port RAM with one cycle of read latency: rdata_o is valid in the cycle after a read
// (req_i && !we_i) and undefined otherwise. No write mask.
// Up to FlopArrayMaxBits bits it is a flop array. Above that it is a row of ASAP7 macro
// columns: fakeram7_128x64 for Depth <= 128, fakeram7_2048x39 for Depth <= 2048. Column c
// holds bits [c*ColWidth +: ColWidth] of the word, so a word laid out as whole 39-bit slices
// has one slice per macro. The macros are g_col.u_macro[c] for testbench fault hooks.
module bmb_sram_sp
  import bmb_pkg::*;
#(
  parameter int unsigned Depth,
  parameter int unsigned Width
) (
  input  logic                     clk_i,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(Depth)-1:0] addr_i,
  input  logic [Width-1:0]         wdata_i,
  output logic [Width-1:0]         rdata_o
);

  localparam bit UseFlops = Depth * Width <= FlopArrayMaxBits;
  localparam bit UseSmall = Depth <= SmallMacroDepth;

  if (Depth > MacroDepth || Depth < 2 || Width < 1) begin : g_bad_geometry
    $error("bmb_sram_sp: Depth %0d must be 2 to %0d and Width %0d at least 1", Depth,
           MacroDepth, Width);
  end

  if (UseFlops) begin : g_flop
    logic [Width-1:0] mem_q [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if (UseSmall) begin : g_col
    localparam int unsigned ColWidth = SmallMacroWidth;
    localparam int unsigned ColAddrBits = clog2(SmallMacroDepth);
    localparam int unsigned Cols = (Width + ColWidth - 1) / ColWidth;

    logic [ColAddrBits-1:0]     macro_addr;
    logic [Cols*ColWidth-1:0]   macro_wdata;
    logic [Cols*ColWidth-1:0]   macro_rdata;

    assign macro_addr = ColAddrBits'(addr_i);
    assign macro_wdata = (Cols * ColWidth)'(wdata_i);
    assign rdata_o = macro_rdata[Width-1:0];

    // Instance c takes bits [c*ColWidth +: ColWidth] of the vectors
    fakeram7_128x64 u_macro [Cols-1:0] (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(macro_addr),
      .wd_in  (macro_wdata),
      .rd_out (macro_rdata)
    );

    if (Cols * ColWidth > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[Cols*ColWidth-1:Width];
    end

  end else begin : g_col
    localparam int unsigned ColWidth = MacroWidth;
    localparam int unsigned ColAddrBits = clog2(MacroDepth);
    localparam int unsigned Cols = (Width + ColWidth - 1) / ColWidth;

    logic [ColAddrBits-1:0]     macro_addr;
    logic [Cols*ColWidth-1:0]   macro_wdata;
    logic [Cols*ColWidth-1:0]   macro_rdata;

    assign macro_addr = ColAddrBits'(addr_i);
    assign macro_wdata = (Cols * ColWidth)'(wdata_i);
    assign rdata_o = macro_rdata[Width-1:0];

    // Instance c takes bits [c*ColWidth +: ColWidth] of the vectors
    fakeram7_2048x39 u_macro [Cols-1:0] (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(macro_addr),
      .wd_in  (macro_wdata),
      .rd_out (macro_rdata)
    );

    if (Cols * ColWidth > Width) begin : g_pad
      logic unused_rdata;
      assign unused_rdata = ^macro_rdata[Cols*ColWidth-1:Width];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_addr_in_range: assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth));
  a_req_known: assert property (@(posedge clk_i) !$isunknown(req_i));
  a_cmd_known: assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule

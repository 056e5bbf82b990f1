// Fine window table, one entry per pixel in flops with combinational read ports.
module bmb_window_table
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type ctx_t = bmb_pkg::ctx_t,
    parameter type win_entry_t = bmb_pkg::win_entry_t,
    parameter int unsigned ReadPorts = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      write_i,
    // Only the pixel, tag, valid bits and bases of a context are kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                                      ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ReadPorts-1:0][PixelBits-1:0] read_pixel_i,
    output win_entry_t [ReadPorts-1:0]                read_entry_o
);

  localparam logic [PixelBits:0] PixelLimit = (PixelBits + 1)'(Cfg.Pixels);
  localparam int unsigned IndexBits = clog2(Cfg.Pixels);

  win_entry_t table_q [Cfg.Pixels];
  win_entry_t written;

  always_comb begin
    written = '0;
    written.tag = ctx_i.tag;
    written.win_valid = ctx_i.win_valid;
    written.base = ctx_i.base;
  end

  // A context written in the cycle of a clear keeps its own valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        table_q[pixel] <= '0;
      end
    end else begin
      for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
        if (write_i && (ctx_i.pixel == PixelBits'(pixel))) begin
          table_q[pixel] <= written;
        end else if (clear_i) begin
          table_q[pixel].win_valid <= '0;
        end
      end
    end
  end

  // Read ports
  always_comb begin
    for (int port = 0; port < ReadPorts; port++) begin
      if ({1'b0, read_pixel_i[port]} < PixelLimit) begin
        read_entry_o[port] = table_q[read_pixel_i[port][IndexBits-1:0]];
      end else begin
        read_entry_o[port] = '0;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      write_i
  ) && !$isunknown(
      clear_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |->
                   ({1'b0, ctx_i.pixel} < PixelLimit));
  for (genvar pixel = 0; pixel < Cfg.Pixels; pixel++) begin : gen_clear_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     clear_i && !(write_i && (ctx_i.pixel == PixelBits'(pixel))) |=>
                     table_q[pixel].win_valid == '0);
  end
`endif

endmodule

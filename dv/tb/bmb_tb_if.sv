// Pin bundle of the top-level testbench
interface bmb_tb_if
  import bmb_pkg::*;
(
  input logic clk
);
  logic rst_n;

  // Event lanes and markers
  logic [Lanes-1:0]                ev_valid;
  logic [Lanes-1:0][PixelBits-1:0] ev_pixel;
  logic [Lanes-1:0][TimeBits-1:0]  ev_time;
  logic [Lanes-1:0]                ev_parity;
  logic                            mk_valid;
  logic [SeqBits-1:0]              mk_seq;
  logic                            mk_parity;

  // AXI4 write channels
  logic [AxiIdBits-1:0]     awid;
  logic [AxiAddrBits-1:0]   awaddr;
  logic [7:0]               awlen;
  logic [2:0]               awsize;
  logic [1:0]               awburst;
  logic                     awlock;
  logic [3:0]               awcache;
  logic [2:0]               awprot;
  logic [3:0]               awqos;
  logic                     awvalid;
  logic                     awready;
  logic [AxiDataBits-1:0]   wdata;
  logic [AxiDataBits/8-1:0] wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic [AxiIdBits-1:0]     bid;
  logic [1:0]               bresp;
  logic                     bvalid;
  logic                     bready;

  // APB4
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [ApbAddrBits-1:0]   paddr;
  logic [ApbDataBits-1:0]   pwdata;
  logic [ApbDataBits/8-1:0] pstrb;
  logic [2:0]               pprot;
  logic [ApbDataBits-1:0]   prdata;
  logic                     pready;
  logic                     pslverr;

  logic irq;
endinterface

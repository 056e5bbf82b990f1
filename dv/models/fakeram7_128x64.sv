// Behavioural model of the ASAP7 macro fakeram7_128x64 (128 words of 64 bits) for simulation
// only; the platform's own model ORs write data into the array and is not usable.
// Write on ce_in && we_in. A read (ce_in && !we_in) gives rd_out <= mem[addr] one cycle later;
// in every other cycle rd_out gets random garbage, so a user that relies on a held or
// write-through value is caught. Contents start random: never rely on power-up contents.
// Fault hooks for testbenches, by hierarchical reference:
//   flip_bit(row, bit_index)  flips one stored bit now
//   stick_addr(bit_index, v)  that address bit is stuck at v for reads and writes
//   clear_faults()            releases stuck address bits (flipped bits stay flipped)
//   peek(row), poke(row, v)   the physical row, past any stuck address bit
// Row and bit arguments are int for the testbench's convenience, hence the lint waivers.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module fakeram7_128x64 (
  output logic [63:0] rd_out,
  input  logic [6:0]  addr_in,
  input  logic        we_in,
  input  logic [63:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  localparam int Width = 64;
  localparam int Depth = 128;
  localparam int AddrBits = 7;

  `include "fakeram_model_body.svh"

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */

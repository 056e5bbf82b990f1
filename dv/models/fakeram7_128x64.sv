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

  logic [Width-1:0]    mem [Depth];
  logic [AddrBits-1:0] stuck_mask;
  logic [AddrBits-1:0] stuck_value;

  function automatic logic [Width-1:0] garbage();
    return Width'({$urandom(), $urandom()});
  endfunction

  function automatic logic [AddrBits-1:0] row_of(logic [AddrBits-1:0] addr);
    return (addr & ~stuck_mask) | (stuck_value & stuck_mask);
  endfunction

  initial begin
    stuck_mask = '0;
    stuck_value = '0;
    for (int row = 0; row < Depth; row++) begin
      mem[row] = garbage();
    end
  end

  // The array is written with blocking assignments, as the fault hooks write it; rd_out is
  // a flop. A write and a read never share a cycle on one port.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[row_of(addr_in)] = wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[row_of(addr_in)];
    end else begin
      rd_out <= garbage();
    end
  end

  function void flip_bit(int row, int bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction

  function void stick_addr(int bit_index, bit value);
    stuck_mask[bit_index] = 1'b1;
    stuck_value[bit_index] = value;
  endfunction

  function void clear_faults();
    stuck_mask = '0;
    stuck_value = '0;
  endfunction

  function logic [Width-1:0] peek(int row);
    return mem[row];
  endfunction

  function void poke(int row, logic [Width-1:0] value);
    mem[row] = value;
  endfunction

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */

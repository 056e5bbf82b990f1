// Body shared by the behavioural SRAM macro models. The including module declares its pins
// and the localparams Width, Depth and AddrBits first.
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


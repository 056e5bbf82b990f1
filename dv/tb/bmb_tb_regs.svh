// Register map as the testbench uses it

  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] RingCtrlEnable = 32'h1;
  localparam bit [31:0] StatusIdle = 32'h1;
  localparam bit [31:0] StatusCleared = 32'h2;
  localparam bit [31:0] IrqValid = 32'h8000_0000;
  localparam bit [31:0] IrqLost = 32'h100;
  localparam int unsigned IrqQueueDepth = 16;

  function automatic bit [ApbAddrBits-1:0] reg_addr(string name, int index);
    bit [ApbAddrBits-1:0] addr;
    if (!regs.lookup(name, index, addr)) begin
      $display("TB ERROR: register %s is not in the map", name);
      failures++;
    end
    return addr;
  endfunction

  task automatic reg_write(string name, bit [31:0] value, int index = 0);
    // Enabling the ring restarts its pointers (Registers and interrupts, Ring control)
    if (name == "RING_CTRL" && value[0] && !ring_enabled) begin
      axi.new_ring();
      sb.ring_pointer = 0;
    end
    if (name == "RING_CTRL") ring_enabled = value[0];
    if (name == "RING_SIZE") axi.ring_bytes = 16 << value[4:0];
    apb.wr(reg_addr(name, index), value);
    if (name == "TS_PRESCALE") sb.ts_prescale_change(tb_cycle, value[15:0]);
    sb.shadow_update(name, value, index);
  endtask

  task automatic reg_read(string name, output bit [31:0] value, input int index = 0);
    apb.rd(reg_addr(name, index), value);
  endtask

  task automatic read_loss(int pixel, output bit [31:0] value);
    reg_read("LOSS", value, pixel);
  endtask

  bit ring_enabled;

  function automatic void shadow_reset();
    ring_enabled = 1'b0;
    axi.ring_bytes = 16 << 4;
    sb.shadow_reset();
  endfunction

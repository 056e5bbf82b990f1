// Register map as the testbench uses it

  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] RingCtrlEnable = 32'h1;
  localparam bit [31:0] StatusIdle = 32'h1;
  localparam bit [31:0] StatusCleared = 32'h2;
  localparam bit [31:0] IrqLost = 32'h100;
  localparam int unsigned IrqQueueDepth = 16;

  function automatic bit [ApbAddrBits-1:0] reg_addr(string name, int index);
    return host.addr(name, index);
  endfunction

  task automatic reg_write(string name, bit [31:0] value, int index = 0);
    host.write(name, value, index);
  endtask

  task automatic reg_read(string name, output bit [31:0] value, input int index = 0);
    host.read(name, value, index);
  endtask

  task automatic read_loss(int pixel, output bit [31:0] value);
    reg_read("LOSS", value, pixel);
  endtask

  function automatic void shadow_reset();
    host.ring_enabled = 1'b0;
    axi.ring_bytes = 16 << 4;
    sb.shadow_reset();
  endfunction

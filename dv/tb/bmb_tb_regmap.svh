// Register map and reset values (Registers and interrupts, Register map)
class bmb_tb_regmap;
  int unsigned reg_map[string];
  int unsigned reg_stride[string];
  bit [31:0] reg_reset[string];
  int unsigned reg_entries[string];
  // Reset value of every entry of a table, where the map gives one
  bit [31:0] reg_table_reset[string];

  function new(bmb_cfg_t cfg);
    string counters[$] = '{"REJ_PARITY", "REJ_PIXEL", "REJ_WINDOW", "REJ_PHASE", "REJ_FINE",
                           "ACCEPTED", "DROPPED", "MARKER_PARITY", "SHOTS_LOST", "FRAMES",
                           "DEGRADED_FRAMES", "TURNAROUND", "DEADLINE_MISSES", "ECC_CORRECTED",
                           "ECC_UNCORRECTABLE", "WATCHDOGS", "TABLE_UPDATES", "TABLE_CORRECTED",
                           "TABLE_UNCORRECTABLE", "SWEEPS", "SWEEP_MARKED",
                           "TABLE_CHECK_ERRORS"};
    // Without a snapshot the error log and last-good words read NO-SNAPSHOT (Interface
    // specification, Last-good table)
    bit [31:0] no_snapshot = 32'h8000_0004;
    bit [31:0] lg_empty = 32'h8000_0001;
    add_reg("ID", 16'h000, 32'h424D_5443);
    add_reg("BUILD", 16'h004, bmb_ref_pkg::ref_build_value(cfg));
    add_reg("CTRL", 16'h008, 0);
    add_reg("STATUS", 16'h00C, 0);
    add_reg("COARSE_SHOTS", 16'h010, 400);
    add_reg("GAP_SHOTS", 16'h014, 20);
    add_reg("FINE_SHOTS", 16'h018, 1200);
    add_reg("WINDOW_TICKS", 16'h01C, 16384);
    add_reg("SEQ_LIMIT", 16'h020, 64);
    add_reg("MARKER_TIMEOUT", 16'h024, 0);
    add_reg("TS_PRESCALE", 16'h028, 4499);
    reg_map["TIMESTAMP"] = 16'h02C;
    add_reg("WATCHDOG", 16'h030, 1000000);
    add_reg("PEAK_K", 16'h040, 32'h50);
    add_reg("TAPS", 16'h044, 32'h0001_0201);
    add_reg("FINE_K", 16'h048, 32'h30);
    add_reg("FINE_SCALE", 16'h04C, bmb_ref_pkg::ref_fine_scale_reset(cfg));
    add_reg("FINE_SPAN", 16'h050, 4);
    add_reg("IRQ_VECTOR", 16'h060, 0);
    add_reg("IRQ_STATUS", 16'h064, 0);
    add_reg("EVENT_STATUS", 16'h068, 0);
    add_reg("EVENT_ENABLE", 16'h06C, 32'hFFFF);
    add_reg("RING_BASE", 16'h080, 0);
    add_reg("RING_SIZE", 16'h084, 4);
    add_reg("RING_CTRL", 16'h088, 0);
    add_reg("RING_WPTR", 16'h08C, 0);
    add_reg("RING_RPTR", 16'h090, 0);
    add_reg("RING_LEVEL", 16'h094, 0);
    add_reg("RING_SENT", 16'h098, 0);
    add_reg("RING_DROP_FULL", 16'h09C, 0);
    add_reg("RING_DROP_FIFO", 16'h0A0, 0);
    add_reg("RING_DROP_AGE", 16'h0A4, 0);
    add_reg("RING_ERR_ADDR", 16'h0A8, 0);
    add_reg("RING_ERR_CAUSE", 16'h0AC, 0);
    foreach (counters[index]) add_reg(counters[index], 16'h100 + index * 4, 0);
    add_reg("ERRLOG_KIND", 16'h180, 0);
    add_reg("ERRLOG_BANK", 16'h184, no_snapshot);
    add_reg("ERRLOG_ROW", 16'h188, no_snapshot);
    add_reg("ERRLOG_SYNDROME", 16'h18C, no_snapshot);
    add_reg("ERRLOG_PIXEL", 16'h190, no_snapshot);
    add_reg("ERRLOG_FRAME", 16'h194, no_snapshot);
    add_reg("MAINT_CTRL", 16'h1C0, 0);
    add_reg("MAINT_ADDR", 16'h1C4, 0);
    add_reg("MAINT_DATA0", 16'h1C8, 0);
    add_reg("MAINT_DATA1", 16'h1CC, 0);
    add_reg("MAINT_DATA2", 16'h1D0, 0);
    add_reg("MAINT_CHECK", 16'h1D4, 0);
    add_reg("MAINT_STATUS", 16'h1D8, 0);
    add_reg("MAINT_SYNDROME", 16'h1DC, 0);
    add_reg("INJECT_CTRL", 16'h1E0, 0);
    add_reg("INJECT_ADDR", 16'h1E4, 0);
    add_reg("INJECT_FLIP", 16'h1E8, 0);
    add_reg("INJECT_FLIP_HIGH", 16'h1EC, 0);
    add_reg("INJECT_FOLD", 16'h1F0, 0);
    add_reg("SELFTEST_CTRL", 16'h200, 0);
    add_reg("SELFTEST_STATUS", 16'h204, 0);
    add_reg("LG_INJECT_CTRL", 16'h210, 0);
    add_reg("LG_INJECT_FLIP", 16'h214, 0);
    add_reg("LG_INJECT_FLIP_HIGH", 16'h218, 0);
    add_reg("LG_INJECT_FOLD", 16'h21C, 0);
    add_table("LOSS", 16'h1000, 4, cfg.Pixels, 0);
    add_table("WINDOW", 16'h1400, 8, cfg.Pixels, 0);
    add_table("WINDOW_HIGH", 16'h1404, 8, cfg.Pixels, 0);
    add_table("OFFSET", 16'h1800, 4, cfg.Pixels, 0);
    add_table("WALK", 16'h1C00, 4, WalkEntries, 0);
    // Word 0 of an entry never written reads EMPTY. Words 1 to 3 read NO-SNAPSHOT until word 0
    // of the same pixel has been read, and EMPTY after it.
    add_table("LG", 16'h2000, 16, cfg.Pixels, lg_empty);
    add_table("LG_WORD1", 16'h2004, 16, cfg.Pixels, no_snapshot);
    add_table("LG_WORD2", 16'h2008, 16, cfg.Pixels, no_snapshot);
    add_table("LG_WORD3", 16'h200C, 16, cfg.Pixels, no_snapshot);
    add_table("MAX_AGE", 16'h2800, 4, cfg.Pixels, 16383);
    // The context table has no specified reset value (its entries are invalid after reset)
    add_table("CONTEXT", 16'h3000, 8, cfg.Pixels);
    add_table("CONTEXT_HIGH", 16'h3004, 8, cfg.Pixels);
  endfunction

  function void add_reg(string name, int unsigned addr, bit [31:0] reset_value);
    reg_map[name] = addr;
    reg_reset[name] = reset_value;
  endfunction

  function void add_table(string name, int unsigned addr, int unsigned stride,
                         int unsigned entries, longint reset_value = -1);
    reg_map[name] = addr;
    reg_stride[name] = stride;
    reg_entries[name] = entries;
    if (reset_value >= 0) reg_table_reset[name] = 32'(reset_value);
  endfunction

  function bit lookup(string name, int index, output bit [ApbAddrBits-1:0] addr);
    addr = '1;
    if (!reg_map.exists(name)) return 0;
    addr = ApbAddrBits'(reg_map[name] + index * (reg_stride.exists(name) ? reg_stride[name] : 0));
    return 1;
  endfunction

endclass

// Register accesses by name. Verilator inlines every task of the testbench top at each call,
// so the work of an access sits here in a class, which it compiles once, and the tasks of the
// top only call it.
class bmb_tb_host;
  bmb_tb_regmap regs;
  bmb_tb_apb apb;
  bmb_tb_axi_mem axi;
  bmb_tb_sb sb;
  bit ring_enabled;
  int unsigned errors;

  function new(bmb_tb_regmap regs, bmb_tb_apb apb, bmb_tb_axi_mem axi, bmb_tb_sb sb);
    this.regs = regs;
    this.apb = apb;
    this.axi = axi;
    this.sb = sb;
  endfunction

  function bit [ApbAddrBits-1:0] addr(string name, int index);
    bit [ApbAddrBits-1:0] value;
    if (!regs.lookup(name, index, value)) begin
      $display("TB ERROR: register %s is not in the map", name);
      errors++;
    end
    return value;
  endfunction

  task write(string name, bit [31:0] value, int index);
    // Enabling the ring restarts its pointers (Registers and interrupts, Ring control)
    if (name == "RING_CTRL" && value[0] && !ring_enabled) begin
      axi.new_ring();
      sb.ring_pointer = 0;
    end
    if (name == "RING_CTRL") ring_enabled = value[0];
    if (name == "RING_SIZE") axi.ring_bytes = 16 << value[4:0];
    apb.wr(addr(name, index), value);
    if (name == "TS_PRESCALE") sb.ts_prescale_change(tb_cycle, value[15:0]);
    sb.shadow_update(name, value, index);
  endtask

  task read(string name, output bit [31:0] value, input int index);
    apb.rd(addr(name, index), value);
  endtask
endclass

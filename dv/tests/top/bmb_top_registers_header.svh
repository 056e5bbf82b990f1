// Register addresses of the C header (sw/bmb_tcspc_regs.h), through dv/tb/bmb_tb_header.c

  import "DPI-C" function int bmb_header_count();
  import "DPI-C" function string bmb_header_name(input int index);
  import "DPI-C" function int bmb_header_addr(input int index);
  import "DPI-C" function int bmb_header_stride(input int index);

  int unsigned header_reads;
  int unsigned header_values;

  // One read at a header address: no PSLVERR, and the reset value where the map gives one
  task automatic header_read(string name, int unsigned addr, bit check_value,
                             bit [31:0] expected, bit no_wait = 0);
    bit [31:0] data;
    bit slverr;
    apb.read(ApbAddrBits'(addr), data, slverr);
    header_reads++;
    // The access phase of a transfer without wait states is the cycle after its setup phase
    if (no_wait && cycle != apb.last_setup_cycle + 1)
      fail($sformatf("%s at header address 0x%04h took %0d wait states", name, addr,
                     cycle - apb.last_setup_cycle - 1));
    if (slverr) fail($sformatf("PSLVERR on a read of %s at header address 0x%04h", name, addr));
    if (check_value) begin
      header_values++;
      if (data != expected)
        fail($sformatf("%s at header address 0x%04h reads 0x%08h after reset, specified 0x%08h",
                       name, addr, data, expected));
    end
  endtask

  task automatic test_registers_header();
    int unsigned header_addr[string];
    int unsigned header_stride[string];
    int unsigned count;
    int unsigned entries[$];
    string lg_words[3] = '{"LG_WORD1", "LG_WORD2", "LG_WORD3"};
    apb.timeout_cycles = LgReadWaitMax + 16;
    reset_block();
    wait_cleared();

    // The header and the testbench map name the same registers at the same addresses
    count = bmb_header_count();
    for (int index = 0; index < count; index++) begin
      string name = bmb_header_name(index);
      header_addr[name] = bmb_header_addr(index);
      header_stride[name] = bmb_header_stride(index);
      if (!regs.reg_map.exists(name)) begin
        fail($sformatf("header register %s is not in the testbench map", name));
      end else begin
        if (regs.reg_map[name] != header_addr[name])
          fail($sformatf("%s: header address 0x%04h, map address 0x%04h", name,
                         header_addr[name], regs.reg_map[name]));
        if ((regs.reg_stride.exists(name) ? regs.reg_stride[name] : 0) != header_stride[name])
          fail($sformatf("%s: header stride %0d, map stride %0d", name, header_stride[name],
                         regs.reg_stride.exists(name) ? regs.reg_stride[name] : 0));
      end
    end
    foreach (regs.reg_map[name])
      if (!header_addr.exists(name)) fail($sformatf("map register %s has no header address", name));
    $display("FIGURE registers_header %0d header entries, %0d map entries", count,
             regs.reg_map.size());

    // Single registers. ERRLOG_KIND comes last, because its read takes the log snapshot.
    foreach (header_addr[name]) begin
      if (header_stride[name] != 0 || name == "ERRLOG_KIND") continue;
      // STATUS is checked against the state after the power-up clear, TIMESTAMP runs
      if (name == "STATUS") header_read(name, header_addr[name], 1'b1, StatusIdle | StatusCleared);
      else if (regs.reg_reset.exists(name))
        header_read(name, header_addr[name], 1'b1, regs.reg_reset[name]);
      else header_read(name, header_addr[name], 1'b0, 0);
    end
    header_read("ERRLOG_KIND", header_addr["ERRLOG_KIND"], 1'b1, regs.reg_reset["ERRLOG_KIND"]);

    // Tables: first, second and last entry at the header's stride
    foreach (header_addr[name]) begin
      if (header_stride[name] == 0 || name.substr(0, 1) == "LG") continue;
      entries = '{0, 1, regs.reg_entries[name] - 1};
      foreach (entries[index])
        header_read($sformatf("%s[%0d]", name, entries[index]),
                    header_addr[name] + entries[index] * header_stride[name],
                    regs.reg_table_reset.exists(name),
                    regs.reg_table_reset.exists(name) ? regs.reg_table_reset[name] : 0);
    end

    // Last-good words 1 to 3 before and after word 0 of the same pixel
    entries = '{0, 1, Cfg.Pixels - 1};
    foreach (entries[index]) begin
      int unsigned pixel = entries[index];
      foreach (lg_words[word])
        header_read($sformatf("%s[%0d] before word 0", lg_words[word], pixel),
                    header_addr[lg_words[word]] + pixel * header_stride[lg_words[word]], 1'b1,
                    regs.reg_table_reset[lg_words[word]], 1'b1);
      header_read($sformatf("LG[%0d]", pixel), header_addr["LG"] + pixel * header_stride["LG"],
                  1'b1, regs.reg_table_reset["LG"]);
      foreach (lg_words[word])
        header_read($sformatf("%s[%0d] after word 0", lg_words[word], pixel),
                    header_addr[lg_words[word]] + pixel * header_stride[lg_words[word]], 1'b1,
                    regs.reg_table_reset["LG"], 1'b1);
    end
    $display("FIGURE registers_header %0d reads at header addresses, %0d reset values compared",
             header_reads, header_values);
  endtask

// A maintenance read with row bits above the build's row count (Accumulator, Maintenance port)

  // Only the low row bits are used, so ROW 0x164 of the small build reads row 0x64
  task automatic test_maint_row_high();
    localparam int unsigned Bank = 5;
    localparam int unsigned Row = 'h64;
    localparam int unsigned HighRow = 'h164;
    bit [79:0] pattern = 80'h3C5A_0F1E_2D4B_6978_8796;
    bit [79:0] data;
    bit [31:0] status;
    bit [23:0] check;
    bit [23:0] syndrome;
    bit [23:0] check_low;
    if (row_bits(Cfg) > 8) begin
      fail($sformatf("ROW 0x%03h is a row of its own with %0d row bits, the test needs the small build",
                     HighRow, row_bits(Cfg)));
      return;
    end
    pattern &= (80'h1 << (hist_slices(Cfg) * hist_slice_data_bits(Cfg))) - 1;
    reset_block();
    wait_cleared();

    hi_maint_write(Bank, Row, pattern, "maint_row_high");
    hi_clean_read(Bank, Row, pattern, check_low, "maint_row_high, row 0x064");
    maint_read(Bank, HighRow, data, check, status, syndrome, "maint_row_high, ROW 0x164");
    $display("FIGURE maint_row_high: ROW 0x%03h reads MAINT_STATUS 0x%08h data 0x%020h check 0x%06h syndrome 0x%06h; row 0x%03h holds 0x%020h check 0x%06h",
             HighRow, status, data, check, syndrome, Row, pattern, check_low);
    if (status != MaintDone || syndrome != 0 || data != pattern || check != check_low)
      fail($sformatf("ROW 0x%03h: MAINT_STATUS 0x%08h data 0x%020h check 0x%06h syndrome 0x%06h, expected DONE and row 0x%03h's word 0x%020h check 0x%06h",
                     HighRow, status, data, check, syndrome, Row, pattern, check_low));
    final_checks(1'b1);
  endtask

// SECDED of one histogram bank's SRAM port. The write word is encoded slice by slice with
// the physical address {bank, row} folded in, and an armed injection alters one slice of it.
// The read word passes through the syndrome and correct stages of the bank's pipeline, whose
// data registers sit here while the bank keeps their valid, kind, row and increments. The
// worst slice of the corrected word names its ECC event.
module bmb_accum_ecc
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter int unsigned Bank = 0,
    localparam int unsigned RowBits = row_bits(Cfg),
    localparam int unsigned FoldBits = fold_bits(Cfg),
    localparam int unsigned DataBits = data_bits(Cfg),
    localparam int unsigned Slices = hist_slices(Cfg),
    localparam int unsigned SliceCheck = hist_slice_check_bits(Cfg),
    localparam int unsigned PhysBits = Slices * MacroWidth
) (
    input logic clk_i,

    // Write
    input  logic [ RowBits-1:0]                 write_row_i,
    input  logic [DataBits-1:0]                 write_word_i,
    input  logic                                write_raw_i,
    input  logic [  Slices-1:0][SliceCheck-1:0] write_check_i,
    output logic [PhysBits-1:0]                 write_data_o,

    // Injection into the write of this cycle
    input logic                  inject_hit_i,
    input logic [           1:0] inject_slice_i,
    input logic [MacroWidth-1:0] inject_flip_i,
    input logic [  FoldBits-1:0] inject_fold_flip_i,

    // Macro output of the read issued last cycle
    input logic [ RowBits-1:0] read_row_i,
    // The bits of each macro column above the slice's check bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PhysBits-1:0] read_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Correct stage registers
    output logic [DataBits-1:0]                 fix_word_o,
    output logic [  Slices-1:0][SliceCheck-1:0] fix_check_o,
    output logic [  Slices-1:0][SliceCheck-1:0] fix_syndrome_o,
    output logic [  Slices-1:0]                 fix_corrected_o,
    output logic [  Slices-1:0]                 fix_uncorrectable_o,
    output logic [  Slices-1:0]                 fix_address_o,
    output logic                                fix_untrusted_o,

    // Event of the correct stage
    output ecc_kind_e                  event_kind_o,
    output logic      [           1:0] event_slice_o,
    output logic      [SliceCheck-1:0] event_syndrome_o
);

  localparam int unsigned SliceData = hist_slice_data_bits(Cfg);
  localparam int unsigned PadBits = Slices * SliceData;
  localparam logic [BankBits-1:0] BankIndex = BankBits'(Bank);

  // Encode
  logic [PadBits-1:0]                 write_padded;
  logic [ Slices-1:0][ SliceData-1:0] write_slice;
  logic [ Slices-1:0][  FoldBits-1:0] write_fold;
  logic [ Slices-1:0][SliceCheck-1:0] write_code;

  assign write_padded = PadBits'(write_word_i);

  for (genvar slice = 0; slice < Slices; slice++) begin : g_encode
    logic inject_here;
    logic [MacroWidth-1:0] column;

    assign inject_here = inject_hit_i && (inject_slice_i == 2'(slice));
    assign write_slice[slice] = write_padded[slice*SliceData+:SliceData];
    assign write_fold[slice] = {BankIndex, write_row_i}
        ^ (inject_here ? inject_fold_flip_i : FoldBits'(0));

    bmb_secded_enc #(
        .DataBits(SliceData),
        .FoldBits(FoldBits)
    ) u_enc (
        .data_i (write_slice[slice]),
        .fold_i (write_fold[slice]),
        .check_o(write_code[slice])
    );

    always_comb begin
      column = '0;
      column[SliceData-1:0] = write_slice[slice];
      column[SliceData+:SliceCheck] = write_raw_i ? write_check_i[slice] : write_code[slice];
      write_data_o[slice*MacroWidth+:MacroWidth] = column
          ^ (inject_here ? inject_flip_i : MacroWidth'(0));
    end
  end

  // Syndrome of the word read last cycle
  logic [Slices-1:0][ SliceData-1:0] read_slice;
  logic [Slices-1:0][SliceCheck-1:0] read_check;
  logic [Slices-1:0][SliceCheck-1:0] read_syndrome;

  for (genvar slice = 0; slice < Slices; slice++) begin : g_syndrome
    assign read_slice[slice] = read_data_i[slice*MacroWidth+:SliceData];
    assign read_check[slice] = read_data_i[slice*MacroWidth+SliceData+:SliceCheck];

    bmb_secded_syn #(
        .DataBits(SliceData),
        .FoldBits(FoldBits)
    ) u_syn (
        .data_i    (read_slice[slice]),
        .check_i   (read_check[slice]),
        .fold_i    ({BankIndex, read_row_i}),
        .syndrome_o(read_syndrome[slice])
    );
  end

  // Syndrome stage
  logic [Slices-1:0][ SliceData-1:0] syn_data_q;
  logic [Slices-1:0][SliceCheck-1:0] syn_check_q;
  logic [Slices-1:0][SliceCheck-1:0] syn_syndrome_q;

  always_ff @(posedge clk_i) begin
    syn_data_q <= read_slice;
    syn_check_q <= read_check;
    syn_syndrome_q <= read_syndrome;
  end

  // Correction
  logic [ Slices-1:0][SliceData-1:0] fixed_slice;
  logic [ Slices-1:0]                fixed_corrected;
  logic [ Slices-1:0]                fixed_uncorrectable;
  logic [ Slices-1:0]                fixed_address;
  // Padding above the logical word is dropped after correction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadBits-1:0]                fixed_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar slice = 0; slice < Slices; slice++) begin : g_fix
    bmb_secded_fix #(
        .DataBits(SliceData),
        .FoldBits(FoldBits)
    ) u_fix (
        .data_i         (syn_data_q[slice]),
        .syndrome_i     (syn_syndrome_q[slice]),
        .data_o         (fixed_slice[slice]),
        .corrected_o    (fixed_corrected[slice]),
        .uncorrectable_o(fixed_uncorrectable[slice]),
        .address_o      (fixed_address[slice])
    );
  end

  assign fixed_padded = fixed_slice;

  // Correct stage
  always_ff @(posedge clk_i) begin
    fix_word_o <= fixed_padded[DataBits-1:0];
    fix_check_o <= syn_check_q;
    fix_syndrome_o <= syn_syndrome_q;
    fix_corrected_o <= fixed_corrected;
    fix_uncorrectable_o <= fixed_uncorrectable;
    fix_address_o <= fixed_address;
    fix_untrusted_o <= |(fixed_uncorrectable | fixed_address);
  end

  // Worst kind over the slices, named by its lowest slice
  logic [Slices-1:0] event_flags;

  always_comb begin
    if (|fix_address_o) begin
      event_kind_o = EccAddress;
      event_flags  = fix_address_o;
    end else if (|fix_uncorrectable_o) begin
      event_kind_o = EccDouble;
      event_flags  = fix_uncorrectable_o;
    end else if (|fix_corrected_o) begin
      event_kind_o = EccCorrected;
      event_flags  = fix_corrected_o;
    end else begin
      event_kind_o = EccNone;
      event_flags  = '0;
    end
    event_slice_o = '0;
    event_syndrome_o = fix_syndrome_o[0];
    for (int slice = Slices - 1; slice >= 0; slice--) begin
      if (event_flags[slice]) begin
        event_slice_o = 2'(slice);
        event_syndrome_o = fix_syndrome_o[slice];
      end
    end
  end

endmodule

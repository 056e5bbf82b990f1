// Error log, maintenance and injection registers of the register unit (0x180 to 0x1FF and
// the table injection at 0x210), which passes word addresses with bits 1:0 cleared. The error
// log keeps the first ECC event since it was cleared, and an uncorrectable or address event
// replaces a logged corrected one. A read of ERRLOG_KIND copies the log into a snapshot that
// the other ERRLOG registers read. A maintenance request is held on maint_valid_o until
// accepted and is busy until its response or, after 8,192 cycles, its timeout, which leaves a
// taken request pending until the accumulator is ready again.
module bmb_regs_maint
  import bmb_pkg::*;
#(
    parameter type maint_req_t = bmb_pkg::maint_req_t,
    parameter type maint_rsp_t = bmb_pkg::maint_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [ApbAddrBits-1:0] addr_i,
    input  logic       [ApbDataBits-1:0] wdata_i,
    input  logic                         write_i,
    input  logic                         read_i,
    output logic       [ApbDataBits-1:0] read_value_o,
    output logic                         mapped_o,
    output logic                         writable_o,
    output logic                         value_ok_o,
    output logic                         idle_only_o,
    input  logic       [  FrameBits-1:0] frame_i,
    input  logic                         selftest_busy_i,
    output logic                         maint_busy_o,
    output logic                         maint_pending_o,
    output logic                         maint_timeout_event_o,
    output logic                         maint_valid_o,
    output maint_req_t                   maint_req_o,
    input  logic                         maint_ready_i,
    input  logic                         maint_rsp_valid_i,
    input  maint_rsp_t                   maint_rsp_i,
    output inject_t                      inject_o,
    input  logic                         inject_done_i,
    input  logic                         ecc_valid_i,
    input  ecc_evt_t                     ecc_i,
    output lg_inject_t                   lg_inject_o,
    input  logic                         lg_inject_done_i
);

  typedef logic [ApbAddrBits-1:0] addr_t;
  typedef logic [ApbDataBits-1:0] data_t;

  localparam addr_t AddrErrlogKind = 16'h0180;
  localparam addr_t AddrErrlogBank = 16'h0184;
  localparam addr_t AddrErrlogRow = 16'h0188;
  localparam addr_t AddrErrlogSyndrome = 16'h018C;
  localparam addr_t AddrErrlogPixel = 16'h0190;
  localparam addr_t AddrErrlogFrame = 16'h0194;
  localparam addr_t AddrMaintCtrl = 16'h01C0;
  localparam addr_t AddrMaintAddr = 16'h01C4;
  localparam addr_t AddrMaintData0 = 16'h01C8;
  localparam addr_t AddrMaintData1 = 16'h01CC;
  localparam addr_t AddrMaintData2 = 16'h01D0;
  localparam addr_t AddrMaintCheck = 16'h01D4;
  localparam addr_t AddrMaintStatus = 16'h01D8;
  localparam addr_t AddrMaintSyndrome = 16'h01DC;
  localparam addr_t AddrInjectCtrl = 16'h01E0;
  localparam addr_t AddrInjectAddr = 16'h01E4;
  localparam addr_t AddrInjectFlip = 16'h01E8;
  localparam addr_t AddrInjectFlipHigh = 16'h01EC;
  localparam addr_t AddrInjectFold = 16'h01F0;
  localparam addr_t AddrLgInjectCtrl = 16'h0210;
  localparam addr_t AddrLgInjectFlip = 16'h0214;
  localparam addr_t AddrLgInjectFlipHigh = 16'h0218;
  localparam addr_t AddrLgInjectFold = 16'h021C;

  localparam int unsigned MaintGoBit = 0;
  localparam int unsigned MaintWriteBit = 1;
  localparam int unsigned MaintRawBit = 2;
  localparam int unsigned AddrBankLow = 16;
  localparam int unsigned InjectSliceLow = 4;
  localparam int unsigned DataWordBits = 32;
  localparam int unsigned MaintHighBits = MaintDataBits - 2 * DataWordBits;
  localparam int unsigned FlipHighBits = MacroWidth - DataWordBits;
  localparam int unsigned FoldBits = RowMaxBits + BankBits;
  localparam int unsigned CheckWordBits = MaintSlicesMax * 8;
  localparam int unsigned LgInjectPixelLow = 8;
  localparam int unsigned BoundBits = 13;
  localparam int unsigned Bound = 1 << BoundBits;

  addr_t addr;

  // Error log
  typedef struct packed {
    ecc_evt_t event_info;
    logic [FrameBits-1:0] frame;
  } log_t;

  log_t                                 log_q;
  logic                                 log_clear;
  ecc_kind_e                            log_kind_base;
  logic                                 log_take;

  // Error log snapshot
  logic                                 snap_valid_q;
  logic      [       BankBits-1:0]      snap_bank_q;
  logic      [     RowMaxBits-1:0]      snap_row_q;
  logic      [                7:0]      snap_syndrome_q;
  logic      [      PixelBits-1:0]      snap_pixel_q;
  logic      [      FrameBits-1:0]      snap_frame_q;
  data_t                                snap_bank;
  data_t                                snap_row;
  data_t                                snap_syndrome;
  data_t                                snap_pixel;
  data_t                                snap_frame;

  // Maintenance
  logic                                 maint_valid_q;
  logic                                 maint_busy_q;
  logic                                 maint_read_q;
  logic                                 maint_done_q;
  logic                                 maint_write_q;
  logic                                 maint_raw_q;
  logic      [       BankBits-1:0]      maint_bank_q;
  logic      [     RowMaxBits-1:0]      maint_row_q;
  logic      [  MaintDataBits-1:0]      maint_data_q;
  logic      [ MaintSlicesMax-1:0][7:0] maint_check_q;
  logic      [ MaintSlicesMax-1:0][7:0] maint_syndrome_q;
  logic      [ MaintSlicesMax-1:0]      maint_corrected_q;
  logic      [ MaintSlicesMax-1:0]      maint_uncorrectable_q;
  logic      [ MaintSlicesMax-1:0]      maint_address_q;

  // Request bound
  logic      [      BoundBits-1:0]      maint_wait_q;
  logic                                 maint_timeout_q;
  logic                                 maint_pending_q;
  logic                                 maint_event_q;
  logic                                 maint_answer;
  logic                                 maint_expired;

  // Injection
  logic                                 inject_write;
  logic                                 inject_arm;
  logic                                 inject_armed;
  logic      [                1:0]      inject_slice_q;
  logic      [       BankBits-1:0]      inject_bank_q;
  logic      [     RowMaxBits-1:0]      inject_row_q;
  logic      [     MacroWidth-1:0]      inject_flip_q;
  logic      [       FoldBits-1:0]      inject_fold_q;

  // Table injection
  logic                                 lg_write;
  logic                                 lg_arm;
  logic                                 lg_armed;
  logic      [                1:0]      lg_slice_q;
  logic      [      PixelBits-1:0]      lg_pixel_q;
  logic      [SmallMacroWidth-1:0]      lg_flip_q;
  logic      [     LgFoldBits-1:0]      lg_fold_q;

  assign addr = addr_i;

  // Decode
  always_comb begin
    read_value_o = '0;
    mapped_o     = 1'b1;
    writable_o   = 1'b0;
    value_ok_o   = 1'b1;

    unique case (addr)
      AddrErrlogKind: begin
        read_value_o = data_t'({
          log_q.event_info.half, log_q.event_info.slice, log_q.event_info.kind
        });
        writable_o = 1'b1;
      end
      AddrErrlogBank: read_value_o = snap_bank;
      AddrErrlogRow: read_value_o = snap_row;
      AddrErrlogSyndrome: read_value_o = snap_syndrome;
      AddrErrlogPixel: read_value_o = snap_pixel;
      AddrErrlogFrame: read_value_o = snap_frame;

      AddrMaintCtrl: read_value_o = data_t'({maint_raw_q, maint_write_q, 1'b0});
      AddrMaintAddr: begin
        read_value_o = data_t'(maint_row_q);
        read_value_o[AddrBankLow+:BankBits] = maint_bank_q;
      end
      AddrMaintData0: read_value_o = maint_data_q[0+:DataWordBits];
      AddrMaintData1: read_value_o = maint_data_q[DataWordBits+:DataWordBits];
      AddrMaintData2: read_value_o = data_t'(maint_data_q[2*DataWordBits+:MaintHighBits]);
      AddrMaintCheck: read_value_o = data_t'(maint_check_q);
      AddrMaintStatus: begin
        read_value_o = data_t'({
          1'b0,
          maint_address_q,
          1'b0,
          maint_uncorrectable_q,
          1'b0,
          maint_corrected_q,
          maint_pending_q,
          maint_timeout_q,
          maint_done_q,
          maint_busy_q
        });
      end
      AddrMaintSyndrome: read_value_o = data_t'(maint_syndrome_q);

      AddrInjectCtrl: begin
        read_value_o = data_t'(inject_armed);
        read_value_o[InjectSliceLow+:2] = inject_slice_q;
        writable_o = 1'b1;
      end
      AddrInjectAddr: begin
        read_value_o = data_t'(inject_row_q);
        read_value_o[AddrBankLow+:BankBits] = inject_bank_q;
        writable_o = 1'b1;
      end
      AddrInjectFlip: begin
        read_value_o = inject_flip_q[0+:DataWordBits];
        writable_o   = 1'b1;
      end
      AddrInjectFlipHigh: begin
        read_value_o = data_t'(inject_flip_q[DataWordBits+:FlipHighBits]);
        writable_o   = 1'b1;
      end
      AddrInjectFold: begin
        read_value_o = data_t'(inject_fold_q);
        writable_o   = 1'b1;
      end

      AddrLgInjectCtrl: begin
        read_value_o = data_t'(lg_armed);
        read_value_o[InjectSliceLow+:2] = lg_slice_q;
        read_value_o[LgInjectPixelLow+:PixelBits] = lg_pixel_q;
        writable_o = 1'b1;
      end
      AddrLgInjectFlip: begin
        read_value_o = lg_flip_q[0+:DataWordBits];
        writable_o   = 1'b1;
      end
      AddrLgInjectFlipHigh: begin
        read_value_o = lg_flip_q[DataWordBits+:DataWordBits];
        writable_o   = 1'b1;
      end
      AddrLgInjectFold: begin
        read_value_o = data_t'(lg_fold_q);
        writable_o   = 1'b1;
      end

      default: mapped_o = 1'b0;
    endcase

    // Maintenance registers are never written while a request of the host or the self-test
    // is open
    if (addr inside {AddrMaintCtrl, AddrMaintAddr, AddrMaintData0, AddrMaintData1, AddrMaintData2,
        AddrMaintCheck}) begin
      writable_o = 1'b1;
      value_ok_o = !maint_busy_q && !maint_pending_q && !selftest_busy_i;
    end
  end

  // Every histogram row is live while frames run, so a host write request is idle-only
  assign idle_only_o = (addr == AddrMaintCtrl) && wdata_i[MaintGoBit] && wdata_i[MaintWriteBit];

  // Error log. A clear and an event in one cycle log the event.
  assign log_clear = write_i && (addr == AddrErrlogKind);
  assign log_kind_base = log_clear ? EccNone : log_q.event_info.kind;
  assign log_take = ecc_valid_i && (ecc_i.kind != EccNone)
      && ((log_kind_base == EccNone)
          || ((log_kind_base == EccCorrected) && (ecc_i.kind != EccCorrected)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else if (log_take) begin
      log_q <= '{event_info: ecc_i, frame: frame_i};
    end else if (log_clear) begin
      log_q <= '0;
    end
  end

  // Snapshot, taken by a read of ERRLOG_KIND with the values that read returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q    <= 1'b0;
      snap_bank_q     <= '0;
      snap_row_q      <= '0;
      snap_syndrome_q <= '0;
      snap_pixel_q    <= '0;
      snap_frame_q    <= '0;
    end else if (log_clear) begin
      snap_valid_q <= 1'b0;
    end else if (read_i && (addr == AddrErrlogKind)) begin
      snap_valid_q    <= 1'b1;
      snap_bank_q     <= log_q.event_info.bank;
      snap_row_q      <= log_q.event_info.row;
      snap_syndrome_q <= log_q.event_info.syndrome;
      snap_pixel_q    <= log_q.event_info.pixel;
      snap_frame_q    <= log_q.frame;
    end
  end

  assign snap_bank = snap_valid_q ? data_t'(snap_bank_q) : LgWordNoSnapshot;
  assign snap_row = snap_valid_q ? data_t'(snap_row_q) : LgWordNoSnapshot;
  assign snap_syndrome = snap_valid_q ? data_t'(snap_syndrome_q) : LgWordNoSnapshot;
  assign snap_pixel = snap_valid_q ? data_t'(snap_pixel_q) : LgWordNoSnapshot;
  assign snap_frame = snap_valid_q ? data_t'(snap_frame_q) : LgWordNoSnapshot;

  // Maintenance requests. A request ends with its one response or, in its 8,192nd busy
  // cycle, with a timeout, which takes precedence over a response in that same cycle.
  assign maint_answer = maint_rsp_valid_i && maint_busy_q && (!maint_valid_q || maint_ready_i);
  assign maint_expired = maint_busy_q && (&maint_wait_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_valid_q         <= 1'b0;
      maint_busy_q          <= 1'b0;
      maint_read_q          <= 1'b0;
      maint_done_q          <= 1'b0;
      maint_write_q         <= 1'b0;
      maint_raw_q           <= 1'b0;
      maint_bank_q          <= '0;
      maint_row_q           <= '0;
      maint_data_q          <= '0;
      maint_check_q         <= '0;
      maint_syndrome_q      <= '0;
      maint_corrected_q     <= '0;
      maint_uncorrectable_q <= '0;
      maint_address_q       <= '0;
      maint_wait_q          <= '0;
      maint_timeout_q       <= 1'b0;
      maint_pending_q       <= 1'b0;
      maint_event_q         <= 1'b0;
    end else begin
      maint_event_q <= 1'b0;
      if (maint_busy_q) begin
        maint_wait_q <= maint_wait_q + 1'b1;
      end

      if (write_i) begin
        unique case (addr)
          AddrMaintCtrl: begin
            maint_write_q <= wdata_i[MaintWriteBit];
            maint_raw_q   <= wdata_i[MaintRawBit];
            if (wdata_i[MaintGoBit]) begin
              maint_valid_q   <= 1'b1;
              maint_busy_q    <= 1'b1;
              maint_read_q    <= !wdata_i[MaintWriteBit];
              maint_done_q    <= 1'b0;
              maint_timeout_q <= 1'b0;
              maint_wait_q    <= '0;
            end
          end
          AddrMaintAddr: begin
            maint_row_q  <= wdata_i[RowMaxBits-1:0];
            maint_bank_q <= wdata_i[AddrBankLow+:BankBits];
          end
          AddrMaintData0: maint_data_q[0+:DataWordBits] <= wdata_i;
          AddrMaintData1: maint_data_q[DataWordBits+:DataWordBits] <= wdata_i;
          AddrMaintData2: maint_data_q[2*DataWordBits+:MaintHighBits] <= wdata_i[MaintHighBits-1:0];
          AddrMaintCheck: maint_check_q <= wdata_i[CheckWordBits-1:0];
          default: ;
        endcase
      end

      if (maint_valid_q && maint_ready_i) begin
        maint_valid_q <= 1'b0;
      end

      if (maint_expired) begin
        maint_valid_q   <= 1'b0;
        maint_busy_q    <= 1'b0;
        maint_done_q    <= 1'b1;
        maint_timeout_q <= 1'b1;
        maint_pending_q <= !maint_valid_q || maint_ready_i;
        maint_event_q   <= 1'b1;
      end else if (maint_answer) begin
        maint_busy_q          <= 1'b0;
        maint_done_q          <= 1'b1;
        maint_syndrome_q      <= maint_rsp_i.syndrome;
        maint_corrected_q     <= maint_rsp_i.corrected;
        maint_uncorrectable_q <= maint_rsp_i.uncorrectable;
        maint_address_q       <= maint_rsp_i.address;
        if (maint_read_q) begin
          maint_data_q  <= maint_rsp_i.data;
          maint_check_q <= maint_rsp_i.check;
        end
      end

      // The accumulator raises its ready in the cycle of its response, so a ready while the
      // abandoned request is pending means the accumulator is done with it
      if (maint_pending_q && maint_ready_i) begin
        maint_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    maint_req_o       = '0;
    maint_req_o.write = maint_write_q;
    maint_req_o.raw   = maint_raw_q;
    maint_req_o.bank  = maint_bank_q;
    maint_req_o.row   = maint_row_q;
    maint_req_o.data  = maint_data_q;
    maint_req_o.check = maint_check_q;
  end

  assign maint_valid_o = maint_valid_q;
  assign maint_busy_o = maint_busy_q;
  assign maint_pending_o = maint_pending_q;
  assign maint_timeout_event_o = maint_event_q;

  // Injection
  assign inject_write = write_i && (addr == AddrInjectCtrl);
  assign lg_write = write_i && (addr == AddrLgInjectCtrl);

  bmb_inject_arm u_inject_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(inject_write),
      .arm_i  (wdata_i[0]),
      .done_i (inject_done_i),
      .arm_o  (inject_arm),
      .armed_o(inject_armed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_slice_q <= '0;
      inject_bank_q  <= '0;
      inject_row_q   <= '0;
      inject_flip_q  <= '0;
      inject_fold_q  <= '0;
    end else if (write_i) begin
      unique case (addr)
        AddrInjectCtrl: inject_slice_q <= wdata_i[InjectSliceLow+:2];
        AddrInjectAddr: begin
          inject_row_q  <= wdata_i[RowMaxBits-1:0];
          inject_bank_q <= wdata_i[AddrBankLow+:BankBits];
        end
        AddrInjectFlip: inject_flip_q[0+:DataWordBits] <= wdata_i;
        AddrInjectFlipHigh: inject_flip_q[DataWordBits+:FlipHighBits] <= wdata_i[FlipHighBits-1:0];
        AddrInjectFold: inject_fold_q <= wdata_i[FoldBits-1:0];
        default: ;
      endcase
    end
  end

  assign inject_o = '{
          arm: inject_arm,
          bank: inject_bank_q,
          row: inject_row_q,
          slice: inject_slice_q,
          flip: inject_flip_q,
          fold_flip: inject_fold_q
      };

  // Table injection
  bmb_inject_arm u_lg_inject_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .write_i(lg_write),
      .arm_i  (wdata_i[0]),
      .done_i (lg_inject_done_i),
      .arm_o  (lg_arm),
      .armed_o(lg_armed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lg_slice_q <= '0;
      lg_pixel_q <= '0;
      lg_flip_q  <= '0;
      lg_fold_q  <= '0;
    end else if (write_i) begin
      unique case (addr)
        AddrLgInjectCtrl: begin
          lg_slice_q <= wdata_i[InjectSliceLow+:2];
          lg_pixel_q <= wdata_i[LgInjectPixelLow+:PixelBits];
        end
        AddrLgInjectFlip: lg_flip_q[0+:DataWordBits] <= wdata_i;
        AddrLgInjectFlipHigh: lg_flip_q[DataWordBits+:DataWordBits] <= wdata_i;
        AddrLgInjectFold: lg_fold_q <= wdata_i[LgFoldBits-1:0];
        default: ;
      endcase
    end
  end

  assign lg_inject_o = '{
          arm: lg_arm,
          pixel: lg_pixel_q,
          slice: lg_slice_q,
          flip: lg_flip_q,
          fold_flip: lg_fold_q
      };

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_valid_o && !maint_ready_i |=> maint_valid_o && $stable(
      maint_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_valid_o |-> maint_busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_done_i |=> !inject_o.arm);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lg_inject_done_i |=> !lg_inject_o.arm);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && read_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> mapped_o && writable_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_q.event_info.kind inside {EccDouble, EccAddress} && !log_clear |=> $stable(
      log_q.event_info.kind
  ));

  // Request bound, counted apart from the wait counter
  int unsigned busy_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles_q <= 0;
    end else if (!maint_busy_q) begin
      busy_cycles_q <= 0;
    end else begin
      busy_cycles_q <= busy_cycles_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_busy_q |-> busy_cycles_q < Bound);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_busy_q && busy_cycles_q == Bound - 1 |=> !maint_busy_q && maint_timeout_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_pending_q |-> !maint_busy_q && !maint_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_pending_q && maint_rsp_valid_i |=> $stable(
      {maint_data_q, maint_check_q, maint_syndrome_q, maint_corrected_q, maint_done_q}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_event_q |-> maint_timeout_q);
`endif

endmodule

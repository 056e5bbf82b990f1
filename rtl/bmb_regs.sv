// Register unit. An APB4 slave holds the runtime configuration and gives windows onto the
// status and tables of the other units. Every transfer is decoded in its setup phase, and
// PRDATA, PREADY and PSLVERR are flops, so nothing passes from a port to a port. Reads that
// need an answer from another unit (LOSS, CONTEXT, LG word 0) and writes to idle-only
// registers register their answer or check in the access phase and end a cycle later.
module bmb_regs
  import bmb_pkg::*;
#(
    parameter bmb_cfg_t Cfg = CfgDefault,
    parameter type win_entry_t = bmb_pkg::win_entry_t,
    parameter type maint_req_t = bmb_pkg::maint_req_t,
    parameter type maint_rsp_t = bmb_pkg::maint_rsp_t,
    parameter type ctx_t = bmb_pkg::ctx_t,
    parameter type lg_req_t = bmb_pkg::lg_req_t,
    parameter type lg_rsp_t = bmb_pkg::lg_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    // Byte address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [  ApbAddrBits-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  ApbDataBits-1:0] pwdata_i,
    input  logic          [ApbDataBits/8-1:0] pstrb_i,
    // Protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [              2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [  ApbDataBits-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output ctrl_t                             ctrl_o,
    input  ingress_stat_t                     ingress_stat_i,
    input  seq_stat_t                         seq_stat_i,
    input  accum_stat_t                       accum_stat_i,
    input  result_stat_t                      result_stat_i,
    output logic          [    PixelBits-1:0] win_pixel_o,
    input  win_entry_t                        win_i,
    output logic          [    PixelBits-1:0] loss_rd_pixel_o,
    input  logic          [     LossBits-1:0] loss_rd_count_i,
    output logic                              maint_valid_o,
    output maint_req_t                        maint_req_o,
    input  logic                              maint_ready_i,
    input  logic                              maint_rsp_valid_i,
    input  maint_rsp_t                        maint_rsp_i,
    output inject_t                           inject_o,
    input  logic                              inject_done_i,
    input  logic                              ecc_valid_i,
    input  ecc_evt_t                          ecc_i,
    output logic          [    PixelBits-1:0] ctx_rd_pixel_o,
    // The pixel and window bases of the context entry are not shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                              ctx_rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              lg_req_valid_o,
    output lg_req_t                           lg_req_o,
    input  logic                              lg_req_ready_i,
    input  logic                              lg_rsp_valid_i,
    input  lg_rsp_t                           lg_rsp_i,
    output lg_inject_t                        lg_inject_o,
    input  logic                              lg_inject_done_i,
    input  logic          [   IrqSources-1:0] irq_event_i,
    output logic                              irq_o
);

  typedef logic [ApbAddrBits-1:0] addr_t;
  typedef logic [ApbDataBits-1:0] data_t;

  // Registers with a write target or a read side effect
  localparam addr_t AddrIrqVector = 16'h0060;
  localparam addr_t AddrIrqStatus = 16'h0064;
  localparam addr_t AddrEventStatus = 16'h0068;
  localparam addr_t AddrSelftestCtrl = 16'h0200;

  // Table windows, selected by address bits 15:10
  localparam int unsigned TableSelectLow = 10;
  localparam logic [5:0] TableRegisters = 6'h00;
  localparam logic [5:0] TableLoss = 6'h04;
  localparam logic [5:0] TableWindow = 6'h05;
  localparam logic [5:0] TableOffset = 6'h06;
  localparam logic [5:0] TableWalk = 6'h07;
  localparam logic [5:0] TableLastGood = 6'h08;
  localparam logic [5:0] TableLastGoodHigh = 6'h09;
  localparam logic [5:0] TableMaxAge = 6'h0A;
  localparam logic [5:0] TableContext = 6'h0C;
  localparam int unsigned TableIndexBits = 8;
  localparam int unsigned LgPixelLow = 4;

  // Fixed values and limits
  localparam int unsigned QueueCountBits = 5;
  localparam int unsigned IrqVectorValidBit = 31;
  localparam int unsigned IrqLostBit = 8;

  typedef enum logic [4:0] {
    WrNone,
    WrIrqStatus,
    WrEventStatus,
    WrOffset,
    WrWalk,
    WrMaxAge,
    WrConfig,
    WrMaint,
    WrSelftest
  } target_e;

  // Configuration registers
  ctrl_t                                           config_ctrl;
  logic       [    IrqSources-1:0]                 event_enable;
  data_t                                           config_read_value;
  logic                                            config_mapped;
  logic                                            config_idle_only;
  logic                                            config_value_ok;

  // Flop tables
  logic       [     PixelsMax-1:0][          15:0] table_offset;
  logic       [   WalkEntries-1:0][          15:0] table_walk;
  logic       [     PixelsMax-1:0][MaxAgeBits-1:0] table_max_age;
  logic       [              15:0]                 offset_read;
  logic       [              15:0]                 walk_read;
  logic       [    MaxAgeBits-1:0]                 max_age_read;

  // Interrupts
  logic       [    IrqSources-1:0]                 irq_events;
  logic       [    IrqSources-1:0]                 event_status;
  logic       [    IrqSources-1:0]                 status_clear;
  logic                                            head_valid;
  irq_vec_t                                        head;
  logic       [QueueCountBits-1:0]                 queue_count;
  logic                                            lost;
  logic                                            lost_clear;
  logic                                            pop;

  // Self-test
  logic                                            idle;
  logic                                            selftest_start;
  logic                                            selftest_busy;
  logic                                            selftest_done;
  logic       [               5:0]                 selftest_pass;
  logic                                            selftest_event;
  logic                                            selftest_timeout;
  logic       [               4:0]                 selftest_step;
  logic                                            selftest_pending;
  logic                                            selftest_owns;
  logic                                            st_maint_valid;
  maint_req_t                                      st_maint_req;
  inject_t                                         st_inject;
  logic                                            st_lg_valid;
  lg_req_t                                         st_lg_req;
  lg_inject_t                                      st_lg_inject;

  // Host maintenance and injection
  logic                                            host_maint_valid;
  maint_req_t                                      host_maint_req;
  logic                                            host_maint_busy;
  logic                                            host_maint_pending;
  logic                                            host_maint_owns;
  logic                                            host_maint_timeout;
  inject_t                                         host_inject;
  lg_inject_t                                      host_lg_inject;

  // Table port, shared by LG reads and the self-test
  logic                                            apb_lg_valid;
  lg_req_t                                         apb_lg_req;
  logic                                            host_lg_taken;
  logic                                            host_lg_answer;
  logic                                            st_lg_taken;
  logic                                            st_lg_abandon;
  logic                                            st_lg_open;
  logic                                            st_lg_answer;

  // APB transfer state
  logic                                            setup;
  logic                                            access;
  logic                                            decode;
  logic                                            decoded_q;
  logic                                            done;
  logic                                            write_done;
  data_t                                           prdata_q;
  logic                                            pready_q;
  logic                                            error_q;
  logic                                            error;
  logic                                            idle_check;
  logic                                            idle_check_q;
  logic                                            slow_read;
  logic                                            lg_wait;
  target_e                                         target_q;
  logic       [TableIndexBits-1:0]                 index_q;
  logic                                            pop_q;
  logic                                            slow_read_q;
  logic                                            slow_wait_q;
  logic                                            ctx_read_q;
  logic                                            ctx_word_q;
  logic                                            lg_read_q;
  logic                                            lg_asked_q;
  logic                                            lg_done_q;

  // Setup-phase decode
  addr_t                                           addr;
  logic       [TableIndexBits-1:0]                 index;
  logic       [     PixelBits-1:0]                 lg_pixel;
  data_t                                           read_value;
  data_t                                           ctx_value;
  logic                                            mapped;
  logic                                            value_ok;
  logic                                            idle_only;
  target_e                                         target;
  logic                                            lg_read;
  logic                                            ctx_read;
  data_t                                           status_value;
  logic                                            status_mapped;
  data_t                                           maint_read_value;
  logic                                            maint_mapped;
  logic                                            maint_writable;
  logic                                            maint_value_ok;
  logic                                            maint_idle_only;

  assign addr = {paddr_i[ApbAddrBits-1:2], 2'b00};
  assign index = paddr_i[TableSelectLow-1:2];
  assign lg_pixel = paddr_i[LgPixelLow+:PixelBits];
  // The self-test holds STATUS.IDLE low, so idle-only writes are refused while it runs
  assign idle = seq_stat_i.idle && !selftest_busy;

  // Read data and write target
  always_comb begin
    read_value = '0;
    mapped     = 1'b1;
    target     = WrNone;
    lg_read    = 1'b0;
    ctx_read   = 1'b0;

    unique case (addr[ApbAddrBits-1:TableSelectLow])
      TableLoss: mapped = 32'(index) < Cfg.Pixels;

      TableWindow: begin
        mapped = 32'(index >> 1) < Cfg.Pixels;
        if (index[0]) begin
          read_value = data_t'({win_i.win_valid[1], win_i.base[1]});
        end else begin
          read_value = data_t'({win_i.tag, 1'b0, win_i.win_valid[0], win_i.base[0]});
        end
      end

      TableOffset: begin
        mapped = 32'(index) < Cfg.Pixels;
        read_value = data_t'(offset_read);
        target = WrOffset;
      end

      TableWalk: begin
        mapped = 32'(index) < WalkEntries;
        read_value = data_t'(walk_read);
        target = WrWalk;
      end

      TableLastGood, TableLastGoodHigh: begin
        mapped  = 32'(lg_pixel) < Cfg.Pixels;
        lg_read = 1'b1;
      end

      TableMaxAge: begin
        mapped = 32'(index) < Cfg.Pixels;
        read_value = data_t'(max_age_read);
        target = WrMaxAge;
      end

      TableContext: begin
        mapped   = 32'(index >> 1) < Cfg.Pixels;
        ctx_read = 1'b1;
      end

      TableRegisters: begin
        if (status_mapped) begin
          read_value = status_value;
          unique case (addr)
            AddrIrqStatus: target = WrIrqStatus;
            AddrEventStatus: target = WrEventStatus;
            AddrSelftestCtrl: target = WrSelftest;
            default: ;
          endcase
        end else if (config_mapped) begin
          read_value = config_read_value;
          target = WrConfig;
        end else begin
          read_value = maint_read_value;
          mapped = maint_mapped;
          target = maint_writable ? WrMaint : WrNone;
        end
      end

      default: mapped = 1'b0;
    endcase

    if (!mapped) begin
      read_value = '0;
      lg_read    = 1'b0;
      ctx_read   = 1'b0;
    end
  end

  // Write checks
  always_comb begin
    value_ok = 1'b1;
    unique case (target)
      WrConfig: value_ok = config_value_ok;
      WrMaint: value_ok = maint_value_ok && !(maint_idle_only && config_ctrl.enable);
      WrSelftest: value_ok = !(pwdata_i[0] && config_ctrl.enable);
      default: ;
    endcase
  end

  assign idle_only = (target inside {WrOffset, WrWalk, WrSelftest})
      || ((target == WrConfig) && config_idle_only) || ((target == WrMaint) && maint_idle_only);

  // APB transfer
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign done = access && pready_q;
  assign write_done = done && pwrite_i && !error_q;

  // An access phase with no decoded setup phase behind it (its setup phase fell in reset, or
  // reset cut the transfer) is held for one wait state and decoded like a setup phase.
  assign decode = setup || (access && !decoded_q);

  assign error = !mapped || (pwrite_i && ((target == WrNone) || !value_ok || (pstrb_i != '1)));
  assign idle_check = pwrite_i && idle_only;
  assign slow_read = !pwrite_i && mapped
      && ((addr[ApbAddrBits-1:TableSelectLow] == TableLoss) || ctx_read);
  assign lg_wait = !pwrite_i && lg_read && !host_lg_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q    <= 1'b0;
      prdata_q     <= '0;
      pready_q     <= 1'b0;
      error_q      <= 1'b0;
      idle_check_q <= 1'b0;
      target_q     <= WrNone;
      index_q      <= '0;
      pop_q        <= 1'b0;
      slow_read_q  <= 1'b0;
      slow_wait_q  <= 1'b0;
      ctx_read_q   <= 1'b0;
      ctx_word_q   <= 1'b0;
      lg_read_q    <= 1'b0;
      lg_asked_q   <= 1'b0;
      lg_done_q    <= 1'b0;
    end else begin
      if (decode) begin
        decoded_q <= 1'b1;
        prdata_q <= (lg_read && host_lg_answer) ? lg_rsp_i.data : read_value;
        pready_q <= !slow_read && !lg_wait && !idle_check;
        error_q <= error;
        idle_check_q <= idle_check;
        target_q <= (pwrite_i && mapped) ? target : WrNone;
        index_q <= index;
        pop_q <= !pwrite_i && (addr == AddrIrqVector) && head_valid;
        slow_read_q <= slow_read;
        slow_wait_q <= 1'b0;
        ctx_read_q <= ctx_read;
        ctx_word_q <= index[0];
        lg_read_q <= !pwrite_i && lg_read;
        lg_asked_q <= host_lg_taken;
        lg_done_q <= lg_read && host_lg_answer;
      end else if (done) begin
        decoded_q    <= 1'b0;
        pready_q     <= 1'b0;
        error_q      <= 1'b0;
        idle_check_q <= 1'b0;
        target_q     <= WrNone;
        pop_q        <= 1'b0;
        slow_read_q  <= 1'b0;
        slow_wait_q  <= 1'b0;
        ctx_read_q   <= 1'b0;
        lg_read_q    <= 1'b0;
        lg_asked_q   <= 1'b0;
        lg_done_q    <= 1'b0;
      end else if (access) begin
        // LOSS or CONTEXT: the entry presented since the setup phase
        if (slow_read_q && !slow_wait_q) begin
          prdata_q    <= ctx_read_q ? ctx_value : data_t'(loss_rd_count_i);
          pready_q    <= 1'b1;
          slow_wait_q <= 1'b1;
        end

        // A table answer in the access phase is registered, and the read ends a cycle later
        if (host_lg_taken) begin
          lg_asked_q <= 1'b1;
        end
        if (lg_read_q && !lg_done_q && host_lg_answer) begin
          prdata_q  <= lg_rsp_i.data;
          pready_q  <= 1'b1;
          lg_done_q <= 1'b1;
        end

        // STATUS.IDLE is sampled in the first access cycle of an idle-only write
        if (idle_check_q) begin
          error_q      <= error_q || !idle;
          pready_q     <= 1'b1;
          idle_check_q <= 1'b0;
        end
      end
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = error_q;
  assign prdata_o = prdata_q;

  assign win_pixel_o = paddr_i[TableSelectLow-1:3];
  assign loss_rd_pixel_o = paddr_i[PixelBits+1:2];
  assign ctx_rd_pixel_o = paddr_i[PixelBits+2:3];

  always_comb begin
    ctx_value = '0;
    if (ctx_word_q) begin
      ctx_value = data_t'({ctx_rd_i.saturated, ctx_rd_i.cause, ctx_rd_i.tag, ctx_rd_i.win_valid});
    end else begin
      ctx_value = data_t'(ctx_rd_i.ambient);
    end
  end

  // Table port, shared with the self-test
  assign apb_lg_valid = (decode && !pwrite_i && lg_read)
      || (access && decoded_q && lg_read_q && !lg_asked_q);

  always_comb begin
    apb_lg_req       = '0;
    apb_lg_req.op    = LgRead;
    apb_lg_req.pixel = lg_pixel;
    apb_lg_req.word  = paddr_i[3:2];
  end

  bmb_regs_port #(
      .lg_req_t(lg_req_t)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .host_valid_i      (apb_lg_valid),
      .host_req_i        (apb_lg_req),
      .host_taken_o      (host_lg_taken),
      .host_answer_o     (host_lg_answer),
      .selftest_valid_i  (st_lg_valid),
      .selftest_req_i    (st_lg_req),
      .selftest_taken_o  (st_lg_taken),
      .selftest_answer_o (st_lg_answer),
      .selftest_abandon_i(st_lg_abandon),
      .selftest_open_o   (st_lg_open),
      .lg_req_valid_o    (lg_req_valid_o),
      .lg_req_o          (lg_req_o),
      .lg_req_ready_i    (lg_req_ready_i),
      .lg_rsp_valid_i    (lg_rsp_valid_i)
  );

  // Status and counters
  bmb_regs_status #(
      .Cfg(Cfg)
  ) u_status (
      .addr_i            (addr),
      .ingress_stat_i    (ingress_stat_i),
      .seq_stat_i        (seq_stat_i),
      .accum_stat_i      (accum_stat_i),
      .result_stat_i     (result_stat_i),
      .idle_i            (idle),
      .selftest_busy_i   (selftest_busy),
      .selftest_done_i   (selftest_done),
      .selftest_pass_i   (selftest_pass),
      .selftest_timeout_i(selftest_timeout),
      .selftest_step_i   (selftest_step),
      .selftest_pending_i(selftest_pending),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .queue_count_i     (queue_count),
      .lost_i            (lost),
      .event_status_i    (event_status),
      .read_value_o      (status_value),
      .mapped_o          (status_mapped)
  );

  // Configuration registers
  bmb_regs_config #(
      .Cfg(Cfg)
  ) u_config (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .addr_i         (addr),
      .wdata_i        (pwdata_i),
      .write_i        (write_done && (target_q == WrConfig)),
      .selftest_busy_i(selftest_busy),
      .read_value_o   (config_read_value),
      .mapped_o       (config_mapped),
      .idle_only_o    (config_idle_only),
      .value_ok_o     (config_value_ok),
      .event_enable_o (event_enable),
      .ctrl_o         (config_ctrl)
  );

  // Calibration tables and maximum ages
  bmb_regs_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_index_i   (index[PixelBits-1:0]),
      .offset_read_o  (offset_read),
      .walk_read_o    (walk_read),
      .max_age_read_o (max_age_read),
      .offset_write_i (write_done && (target_q == WrOffset)),
      .walk_write_i   (write_done && (target_q == WrWalk)),
      .max_age_write_i(write_done && (target_q == WrMaxAge)),
      .write_index_i  (index_q),
      .wdata_i        (pwdata_i[15:0]),
      .offset_o       (table_offset),
      .walk_o         (table_walk),
      .max_age_o      (table_max_age)
  );

  // Error log, maintenance and injection
  bmb_regs_maint #(
      .maint_req_t(maint_req_t),
      .maint_rsp_t(maint_rsp_t)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (addr),
      .wdata_i          (pwdata_i),
      .write_i          (write_done && (target_q == WrMaint)),
      .read_i           (decode && !pwrite_i),
      .read_value_o     (maint_read_value),
      .mapped_o         (maint_mapped),
      .writable_o       (maint_writable),
      .value_ok_o       (maint_value_ok),
      .idle_only_o      (maint_idle_only),
      .frame_i          (seq_stat_i.frame),
      .selftest_busy_i  (selftest_owns),
      .maint_busy_o     (host_maint_busy),
      .maint_pending_o  (host_maint_pending),
      .maint_timeout_event_o(host_maint_timeout),
      .maint_valid_o    (host_maint_valid),
      .maint_req_o      (host_maint_req),
      .maint_ready_i    (maint_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i && host_maint_owns),
      .maint_rsp_i      (maint_rsp_i),
      .inject_o         (host_inject),
      .inject_done_i    (inject_done_i && !selftest_owns),
      .ecc_valid_i      (ecc_valid_i),
      .ecc_i            (ecc_i),
      .lg_inject_o      (host_lg_inject),
      .lg_inject_done_i (lg_inject_done_i && !selftest_owns)
  );

  // Self-test. It takes the maintenance port once a host request has finished and is no
  // longer pending, and the injection controls for as long as it runs or a request it
  // abandoned is still open.
  assign host_maint_owns = host_maint_busy || host_maint_pending;
  assign selftest_start = write_done && (target_q == WrSelftest) && pwdata_i[0];

  bmb_selftest #(
      .Cfg        (Cfg),
      .maint_req_t(maint_req_t),
      .maint_rsp_t(maint_rsp_t),
      .lg_req_t   (lg_req_t),
      .lg_rsp_t   (lg_rsp_t)
  ) u_selftest (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (selftest_start),
      .host_maint_busy_i(host_maint_owns),
      .timestamp_i      (seq_stat_i.timestamp),
      .busy_o           (selftest_busy),
      .done_o           (selftest_done),
      .pass_o           (selftest_pass),
      .timeout_o        (selftest_timeout),
      .step_o           (selftest_step),
      .pending_o        (selftest_pending),
      .event_o          (selftest_event),
      .maint_valid_o    (st_maint_valid),
      .maint_req_o      (st_maint_req),
      .maint_ready_i    (maint_ready_i && !host_maint_owns),
      .maint_rsp_valid_i(maint_rsp_valid_i && !host_maint_owns),
      .maint_rsp_i      (maint_rsp_i),
      .inject_o         (st_inject),
      .inject_done_i    (inject_done_i && selftest_busy),
      .lg_req_valid_o   (st_lg_valid),
      .lg_req_o         (st_lg_req),
      .lg_req_ready_i   (st_lg_taken),
      .lg_rsp_valid_i   (st_lg_answer),
      .lg_rsp_i         (lg_rsp_i),
      .lg_abandon_o     (st_lg_abandon),
      .lg_open_i        (st_lg_open),
      .lg_inject_o      (st_lg_inject),
      .lg_inject_done_i (lg_inject_done_i && selftest_busy)
  );

  assign maint_valid_o = host_maint_owns ? host_maint_valid : st_maint_valid;
  assign maint_req_o = host_maint_owns ? host_maint_req : st_maint_req;
  assign selftest_owns = selftest_busy || selftest_pending;
  assign inject_o = selftest_owns ? st_inject : host_inject;
  assign lg_inject_o = selftest_owns ? st_lg_inject : host_lg_inject;

  // Interrupts
  always_comb begin
    irq_events = irq_event_i;
    irq_events[SrcSelfTest] = irq_event_i[SrcSelfTest] || selftest_event;
    irq_events[SrcWatchdog] = irq_event_i[SrcWatchdog] || host_maint_timeout;
  end

  assign status_clear = (write_done && (target_q == WrEventStatus)) ? pwdata_i[IrqSources-1:0] : '0;
  assign lost_clear = write_done && (target_q == WrIrqStatus) && pwdata_i[IrqLostBit];
  assign pop = done && pop_q;

  bmb_irq_queue u_irq_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (irq_events),
      .enable_i      (event_enable),
      .status_clear_i(status_clear),
      .status_o      (event_status),
      .pop_i         (pop),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .count_o       (queue_count),
      .lost_clear_i  (lost_clear),
      .lost_o        (lost),
      .irq_o         (irq_o)
  );

  // Runtime configuration
  always_comb begin
    ctrl_o         = config_ctrl;
    ctrl_o.offset  = table_offset;
    ctrl_o.walk    = table_walk;
    ctrl_o.max_age = table_max_age;
  end

  // Assertions
`ifndef SYNTHESIS
  // Every access phase follows a setup phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(psel_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && !decoded_q |=> decoded_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && decoded_q && !pready_o && !lg_read_q |=> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> decoded_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_check_q |-> !pready_o);
  // One completion per transfer, so a write takes effect once
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pready_o
  ) && !$isunknown(
      pslverr_o
  ) && !$isunknown(
      irq_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> prdata_o[IrqVectorValidBit]);
  // The self-test never runs beside a frame or a host maintenance request
  assert property (@(posedge clk_i) disable iff (!rst_ni) selftest_busy |-> !config_ctrl.enable);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(host_maint_valid && st_maint_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) selftest_pending |-> !host_maint_owns);
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_maint_pending |-> !st_maint_valid);
  // A host write request starts only on an idle block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done && (target_q == WrMaint) && maint_idle_only |-> $past(idle));
`endif

endmodule

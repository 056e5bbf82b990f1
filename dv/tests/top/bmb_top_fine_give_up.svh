// Estimator watchdog give-ups in a row while the scan words of the first one still arrive

  localparam int unsigned GiveUpCoarse = 56;
  localparam int unsigned GiveUpGap = 9;
  localparam int unsigned GiveUpFine = 4;

  // A return in seven pixels of eight, over an ambient that keeps the banks busy, so the
  // scan words of the estimation arrive slowly while the next frame accumulates
  task automatic scene_most_returns();
    int unsigned ambient = 12;
    void'($value$plusargs("GIVE_UP_AMBIENT=%d", ambient));
    spad.stream = StreamPhysics;
    spad.clear_targets();
    for (int pixel = 0; pixel < Cfg.Pixels; pixel++) begin
      spad.ambient_per_tick[pixel] = real'(ambient) / real'(1 << TimeBits);
      if (pixel % 8 != 7) spad.add_target(pixel, 200.0 + real'($urandom_range(15800)), 1.5);
    end
  endtask

  task automatic give_up_run(int unsigned watchdog);
    bit [31:0] expiries;
    longint compared;
    reset_block();
    wait_cleared();
    setup_block(GiveUpCoarse, GiveUpGap, GiveUpFine);
    // The ring takes every beat at once
    axi.aw_ready_pct = 100;
    axi.w_ready_pct = 100;
    axi.b_delay_max = 0;
    sb.check_deadline_records = 1'b1;
    // Tallies of the scoreboard that a reset keeps
    foreach (sb.res_cause[cause]) sb.res_cause[cause] = 0;
    sb.watchdog_records = 0;
    sb.fine_watchdogs = 0;
    sb.watchdog_ctx = 0;
    reg_write("WATCHDOG", watchdog);
    scene_most_returns();
    start_frames();
    run_frames(1);
    stop_frames();
    drain_block();
    final_checks(1'b1);
    check_record_count();

    // Cause 0 against the model, cause 4 and deadline records against their fixed form
    reg_read("WATCHDOGS", expiries);
    compared = sb.res_checked + sb.watchdog_records + sb.res_cause[CauseDeadline];
    $display("FIGURE fine_give_up WATCHDOG %0d: records %0d, against the model %0d, cause 4 %0d (estimator %0d, search %0d), deadline %0d, WATCHDOGS %0d",
             watchdog, sb.res_count, sb.res_checked, sb.watchdog_records, sb.fine_watchdogs,
             sb.watchdog_ctx, sb.res_cause[CauseDeadline], expiries);
    if (sb.res_count != longint'(2 * Cfg.Pixels))
      fail($sformatf("WATCHDOG %0d: %0d records for two frames of %0d pixels", watchdog,
                     sb.res_count, Cfg.Pixels));
    if (compared != sb.res_count || sb.res_cause[CauseSequence] != 0)
      fail($sformatf("WATCHDOG %0d: %0d of %0d records checked", watchdog, compared, sb.res_count));
    if (sb.fine_watchdogs == 0)
      fail($sformatf("WATCHDOG %0d: the estimator gave up no pixel", watchdog));
    if (longint'(expiries) < sb.watchdog_ctx + sb.fine_watchdogs)
      fail($sformatf("WATCHDOG %0d: WATCHDOGS %0d, the ctx and res channels show %0d pixels given up",
                     watchdog, expiries, sb.watchdog_ctx + sb.fine_watchdogs));
  endtask

  task automatic test_fine_give_up();
    int unsigned second = 177;
    void'($value$plusargs("GIVE_UP_SECOND=%d", second));
    give_up_run(170);
    give_up_run(second);
  endtask

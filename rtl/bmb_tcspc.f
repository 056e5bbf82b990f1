bmb_pkg.sv
bmb_rst_sync.sv
bmb_sram_sp.sv
bmb_secded_enc.sv
bmb_secded_syn.sv
bmb_secded_fix.sv
bmb_fifo.sv
bmb_skid.sv
bmb_divider.sv
bmb_window_table.sv
bmb_loss_counters.sv
bmb_ingress_lane.sv
bmb_ingress.sv
bmb_accum_queue.sv
bmb_accum_ecc.sv
bmb_accum_bank.sv
bmb_accum_scan.sv
bmb_accum_clear.sv
bmb_accum_empty.sv
bmb_accum.sv
bmb_peak_mul.sv
bmb_peak_merge.sv
bmb_peak_finish.sv
bmb_peak.sv
bmb_fine_mul.sv
bmb_fine_engine.sv
bmb_ts_age.sv
bmb_fine.sv
bmb_seq_timestamp.sv
bmb_seq_tracker.sv
bmb_seq_bounds.sv
bmb_seq_stats.sv
bmb_seq_halves.sv
bmb_seq_abort_queue.sv
bmb_seq_frame.sv
bmb_seq_jobs.sv
bmb_seq.sv
bmb_result_queue.sv
bmb_result_sweep.sv
bmb_result_table.sv
bmb_result_ring.sv
bmb_result.sv
bmb_irq_queue.sv
bmb_inject_arm.sv
bmb_regs_config.sv
bmb_regs_tables.sv
bmb_regs_port.sv
bmb_regs_maint.sv
bmb_regs_status.sv
bmb_selftest.sv
bmb_regs.sv
bmb_tcspc.sv

# Timing constraints of bmb_tcspc and of each of its units laid out on its own. Times are
# in ps and loads in fF, the units of the ASAP7 cell libraries, which are read ahead of the
# SRAM macro libraries.

# Clock, 450 MHz
set clk_period 2222
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets are given as the share of the period spent outside the design. The block's
# ports leave 30% to the other side. Between two units the output delay of the sender and
# the input delay of the receiver must add up to at least the period, so a unit leaves half
# of it to the other side unless the table below says otherwise.
set design [current_design]
if {$design eq "bmb_tcspc"} {
  set default_share 30
} else {
  set default_share 50
}
set io_min [expr {0.05 * $clk_period}]
array set port_share {}

proc share {unit ports percent} {
  if {$unit eq $::design} {
    foreach port $ports {
      set ::port_share($port) $percent
    }
  }
}

# Exceptions of a unit laid out alone. A path that crosses a unit without a flop has only
# what its two port budgets leave, so its ports get budgets of their own, and so do the
# ports at the other ends of those crossings, which then get less time in their own unit.
# Every crossing still adds up to at least 100%. Each group below is one chain of units.

# Bank port arbitration, from the requests, slot marks and maintenance row to the grants.
# The inputs are flops of bmb_accum or compares of its slot counter, and drain_i is the job
# flop of bmb_seq. The grants go into the next-state logic of the scan, clear and
# maintenance engines of bmb_accum.
share bmb_accum_bank {
  scan_slot_i maint_slot_i maint_guard_i read_block_i drain_i
  scan_req_i clear_req_i maint_req_i maint_row_i
  scan_grant_o clear_grant_o maint_grant_o
} 25
share bmb_seq {drain_o} 75

# Result handshake. The stale flag of res_o compares the timestamp with the frame's, the
# result unit's ready takes the late flag of res_i, and the fine unit's progress pulse
# takes that ready. The timestamp, sweep and deadline are flops of bmb_seq, and the
# progress pulses only clear its watchdog counters. scan_valid_i comes from the scan
# engine's output flop, gated in bmb_accum by the stop flop of bmb_seq's scan command, and
# then through an AND with the half bit at the top.
share bmb_seq {timestamp_o ts_sweep_o peak_deadline_o} 85
share bmb_seq {peak_progress_i fine_progress_i} 80
share bmb_fine {timestamp_i ts_sweep_i} 15
share bmb_fine {res_o} 50
share bmb_result {res_i} 50
share bmb_result {res_ready_o} 35
share bmb_fine {res_ready_i scan_valid_i} 65
share bmb_fine {progress_o} 20
share bmb_peak {deadline_i} 15
share bmb_peak {scan_valid_i} 65
share bmb_peak {progress_o} 20

# Window table reads in bmb_ingress. The fine unit's pixel is its engine's pixel flop and
# the window goes into the engine's base flops. The register unit's pixels are bits of
# paddr_i, which keeps the block's budget of 30%, and the window goes through the read
# data mux into prdata_q. The loss and context reads end in flops of their units.
share bmb_fine {win_pixel_o} 80
share bmb_fine {win_i} 70
share bmb_ingress {fine_win_pixel_i} 20
share bmb_ingress {fine_win_o} 30
share bmb_regs {paddr_i psel_i penable_i pwrite_i} 30
share bmb_regs {win_pixel_o loss_rd_pixel_o ctx_rd_pixel_o} 60
share bmb_ingress {reg_win_pixel_i loss_rd_pixel_i} 40
share bmb_fine {ctx_rd_pixel_i} 40
share bmb_ingress {reg_win_o} 25
share bmb_regs {win_i} 75

# Host access to the result table. A request from the APB slave is passed on in the same
# cycle, and the table answers in the same cycle, into prdata_q and the port state of
# bmb_regs.
share bmb_regs {lg_req_valid_o lg_req_o} 40
share bmb_result {lg_req_valid_i lg_req_i} 60
share bmb_result {lg_rsp_valid_o lg_rsp_o} 15
share bmb_regs {lg_rsp_valid_i lg_rsp_i} 85

# Ring state in stat_o follows the ring enable of ctrl_i in the same cycle. bmb_regs
# takes it through the status read mux into prdata_q.
share bmb_result {stat_o} 30
share bmb_regs {result_stat_i} 70

# Delays of the synchronous ports
set rst_port [get_ports rst_ni]
set sync_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend sync_inputs $port
  }
}
set sync_outputs [all_outputs]

proc port_delay {direction port} {
  set name [regsub {\[\d+\]$} [get_full_name $port] {}]
  set percent $::default_share
  if {[info exists ::port_share($name)]} {
    set percent $::port_share($name)
  }
  set max [expr {$percent / 100.0 * $::clk_period}]
  if {$direction eq "input"} {
    set_input_delay -clock clk_i -max $max $port
    set_input_delay -clock clk_i -min $::io_min $port
  } else {
    set_output_delay -clock clk_i -max $max $port
    set_output_delay -clock clk_i -min [expr {-$::io_min}] $port
  }
}

# Inputs: TDC event lanes, shot markers, AXI4 write responses and the APB4 slave at the
# top, the neighbouring units' outputs in a unit. The minimum is the earliest change after
# the edge.
foreach port $sync_inputs {
  port_delay input $port
}

# Outputs: AXI4 write master, APB4 read data and response, interrupt at the top. The
# minimum is negative because it stands for the receiver's hold time of 5% of the period.
foreach port $sync_outputs {
  port_delay output $port
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $sync_inputs $rst_port]
set_load 4.0 $sync_outputs

# Reset

# At the top, rst_ni is asynchronous to clk_i and only reaches the two flops of
# bmb_rst_sync. It gets an input delay only so that every input counts as constrained. In
# a unit, rst_ni is the output of that synchronizer, so it is timed like any other input,
# and recovery and removal into the unit's flops are checked.
if {$design eq "bmb_tcspc"} {
  set_input_delay -clock clk_i 0 $rst_port
  set_false_path -from $rst_port
} else {
  set_input_delay -clock clk_i -max [expr {$default_share / 100.0 * $clk_period}] $rst_port
  set_input_delay -clock clk_i -min $io_min $rst_port
}

# Timing constraints of bmb_tcspc. Times are in ps and loads in fF, the units of the ASAP7
# cell libraries, which are read ahead of the SRAM macro libraries.
current_design bmb_tcspc

# Clock, 450 MHz
set clk_period 2222
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Every synchronous port gets 30% of the period outside the block at most and 5% at least
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

# Inputs: TDC event lanes, shot markers, AXI4 write responses and the APB4 slave. The
# minimum is the earliest change after the edge.
set sync_inputs [get_ports {ev_valid_i* ev_pixel_i* ev_time_i* ev_parity_i* mk_valid_i
                            mk_seq_i* mk_parity_i m_axi_awready_i m_axi_wready_i m_axi_bid_i*
                            m_axi_bresp_i* m_axi_bvalid_i psel_i penable_i pwrite_i paddr_i*
                            pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -clock clk_i -max $io_max $sync_inputs
set_input_delay -clock clk_i -min $io_min $sync_inputs

# Outputs: AXI4 write master, APB4 read data and response, interrupt. The minimum is
# negative because it stands for the receiver's hold time of 5% of the period.
set sync_outputs [get_ports {m_axi_aw*_o m_axi_w*_o m_axi_bready_o prdata_o* pready_o
                             pslverr_o irq_o}]
set_output_delay -clock clk_i -max $io_max $sync_outputs
set_output_delay -clock clk_i -min [expr {-$io_min}] $sync_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $sync_inputs [get_ports rst_ni]]
set_load 4.0 $sync_outputs

# Exceptions

# rst_ni is asynchronous to clk_i and only reaches the two flops of bmb_rst_sync. It gets
# an input delay only so that every input counts as constrained.
set_input_delay -clock clk_i 0 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# Recovery and removal checks on the asynchronous reset pins are left out before
# placement. The synchronized reset is one unbuffered net into every flop until placement
# builds its buffer tree, so any delay computed for it now is meaningless.
set_false_path -to [all_registers -async_pins]

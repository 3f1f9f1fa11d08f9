# vc_rail_seq timing constraints: sys_clk at 50 MHz, delays on every port.
current_design vc_rail_seq

set clk_period 20.0
set io_pct 0.2
set io_delay [expr $clk_period * $io_pct]

create_clock -name sys_clk -period $clk_period [get_ports sys_clk]

# The APB master, vestige_clamp's system-side outputs (sys_persist, sys_test_mode and the
# POWER_DOMAIN field behind rail_req) and the loads of every output are in sys_clk.
set_input_delay $io_delay -clock sys_clk \
  [get_ports {psel penable pwrite paddr* pwdata* sys_persist sys_test_mode rail_req*}]
set_output_delay $io_delay -clock sys_clk \
  [get_ports {prdata* pready pslverr irq rail_en* amp_mute conv_rst_n*}]

# Asynchronous inputs: POR enters the reset synchronizer's asynchronous reset, the others the
# first stage of a two-flop synchronizer. A delay against sys_clk keeps these paths timed
# (recovery and removal for POR) rather than excepted.
set_input_delay $io_delay -clock sys_clk [get_ports {por_n warm_rst_n hard_fault rail_pgood*}]

# vc_mbist timing constraints: TCK at 25 MHz, sys_clk at 50 MHz, delays on every port.
current_design vc_mbist

set tck_period 40.0
set sys_period 20.0
set io_pct 0.2

create_clock -name tck -period $tck_period [get_ports tck]
create_clock -name sys_clk -period $sys_period [get_ports sys_clk]

# The two clocks are unrelated. Every register path between them ends in the first stage of a
# synchronizer (request and acknowledge toggles, the TAP-reset level), is vc_bus_sync data held
# stable while its request crosses, or is the setup hold register, loaded at a start and kept
# until that start is acknowledged, so stable for the start toggle's crossing and more before
# the sys_clk side samples it (specification, Crossings).
set_clock_groups -name tck_sys_async -asynchronous \
  -group [get_clocks tck] -group [get_clocks sys_clk]

# Extension port (vestige_clamp, TCK domain). The state decodes change after the rising edge;
# ext_select changes at the falling edge in Update-IR and ext_tdi is the chip's TDI, which the
# tester launches at the falling edge. ext_tdo leaves a rising-edge flop and vestige_clamp
# samples it at the falling edge.
set_input_delay [expr $tck_period * $io_pct] -clock tck \
  [get_ports {ext_capture_dr ext_shift_dr ext_update_dr ext_run_test_idle ext_test_logic_reset}]
set_input_delay [expr $tck_period * $io_pct] -clock tck -clock_fall [get_ports {ext_select* ext_tdi}]
set_output_delay [expr $tck_period * $io_pct] -clock tck -clock_fall [get_ports {ext_tdo*}]

# Asynchronous resets: budgeted against both clocks so that recovery and removal are timed.
set_input_delay [expr $tck_period * $io_pct] -clock tck [get_ports {trst_n por_n}]
set_input_delay [expr $sys_period * $io_pct] -clock sys_clk -add_delay [get_ports {trst_n por_n}]

# System side and the SRAM's functional port, all in sys_clk.
set_input_delay [expr $sys_period * $io_pct] -clock sys_clk \
  [get_ports {core_start sram_men sram_wen sram_ren sram_addr* sram_din* sram_bm*}]
set_output_delay [expr $sys_period * $io_pct] -clock sys_clk \
  [get_ports {bist_active bist_done bist_pass sram_dout*}]

# vestige-clamp timing constraints: TCK at 25 MHz, sys_clk at 50 MHz, delays on every port.
current_design vestige_clamp

set tck_period 40.0
set sys_period 20.0
set io_pct 0.2

create_clock -name tck -period $tck_period [get_ports tck]
create_clock -name sys_clk -period $sys_period [get_ports sys_clk]

# The two clocks are unrelated. Every register path between them ends in the first stage of
# a vc_sync_2ff (levels, request and acknowledge toggles) or is vc_bus_sync data, held stable
# while its request crosses; the make pnr check bounds these paths to one sys_clk period.
# Ports used by both sides (pads, por_n) carry a delay against each clock.
set_clock_groups -name tck_sys_async -asynchronous \
  -group [get_clocks tck] -group [get_clocks sys_clk]

# Tester side (IEEE 1149.1): the tester launches TMS and TDI at the falling edge of TCK and
# the block samples them at the rising edge, so their delay is taken from the falling edge;
# TDO and its enable leave the block at the falling edge and are sampled at the rising one.
set_input_delay [expr $tck_period * $io_pct] -clock tck -clock_fall [get_ports {tms tdi}]
set_output_delay [expr $tck_period * $io_pct] -clock tck [get_ports {tdo tdo_oe}]

# Asynchronous resets: budgeted against both clocks so that recovery/removal is timed.
set_input_delay [expr $tck_period * $io_pct] -clock tck [get_ports {trst_n por_n}]
set_input_delay [expr $sys_period * $io_pct] -clock sys_clk -add_delay [get_ports por_n]

# Pads and core: the system logic runs on sys_clk; under test the same pins are driven
# from TCK flops, so pad-side ports carry delays against both clocks.
set pad_inputs [get_ports {pad_in* core_out* core_oe*}]
set pad_outputs [get_ports {pad_out* pad_oe* core_in*}]
set_input_delay [expr $sys_period * $io_pct] -clock sys_clk $pad_inputs
set_input_delay [expr $tck_period * $io_pct] -clock tck -add_delay $pad_inputs
set_output_delay [expr $sys_period * $io_pct] -clock sys_clk $pad_outputs
set_output_delay [expr $tck_period * $io_pct] -clock tck -add_delay $pad_outputs

# System-clock outputs.
set_output_delay [expr $sys_period * $io_pct] -clock sys_clk \
  [get_ports {ic_reset_n sys_persist sys_test_mode sys_fields*}]

# Extension port: companion blocks sit in the TCK domain. Their DRs shift at the rising edge
# and ext_tdo is sampled into TDO at the falling one: the half-period case is the one timed.
set_input_delay [expr $tck_period * $io_pct] -clock tck [get_ports {ext_tdo*}]
set_output_delay [expr $tck_period * $io_pct] -clock tck [get_ports {ext_select* ext_tdi}]
set_output_delay [expr $tck_period * $io_pct] -clock tck \
  [get_ports {ext_capture_dr ext_shift_dr ext_update_dr ext_run_test_idle ext_test_logic_reset}]

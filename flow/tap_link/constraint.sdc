# vc_tap_link timing constraints: TCK at 25 MHz, delays on every port.
current_design vc_tap_link

set tck_period 40.0
set io_pct 0.2
set io_delay [expr $tck_period * $io_pct]

create_clock -name tck -period $tck_period [get_ports tck]

# Every TAP of the chip launches TDO and every tester launches TMS and TDI at the falling edge
# of TCK; every TAP samples TMS and TDI, and the tester samples TDO, at the rising edge. So the
# paths through the chain muxes (TDO of one stage to TDI of the next, chip TMS to a TAP's TMS)
# are half-period paths from a falling-edge input delay to a rising-edge output delay.
set fall_inputs [get_ports {tms tdi ext_tdi vc_tdo vc_tdo_oe tap_tdo* tap_tdo_oe*}]
set_input_delay $io_delay -clock tck -clock_fall $fall_inputs
set_output_delay $io_delay -clock tck [get_ports {tdo tdo_oe tap_tms* tap_tdi*}]

# vestige_clamp's extension port: ext_select comes from its IR update stage (falling edge), the
# state decodes from its TAP state flops (rising edge). It samples ext_tdo at the falling edge.
set_input_delay $io_delay -clock tck -clock_fall [get_ports ext_select]
set_input_delay $io_delay -clock tck \
  [get_ports {ext_capture_dr ext_shift_dr ext_update_dr ext_run_test_idle ext_test_logic_reset}]
set_output_delay $io_delay -clock tck -clock_fall [get_ports ext_tdo]

# Asynchronous resets, budgeted against TCK so that recovery and removal are timed; the internal
# TAPs' TRST* leaves through a gate and is budgeted the same way at their end.
set_input_delay $io_delay -clock tck [get_ports {trst_n por_n}]
set_output_delay $io_delay -clock tck [get_ports tap_trst_n*]

# Chip-side enables are levels with no clock; they end in the first stage of a two-flop
# synchronizer. A delay against TCK keeps that path timed rather than excepted.
set_input_delay $io_delay -clock tck [get_ports tap_enable*]

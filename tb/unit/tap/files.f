tb/common/vc_ref_tap_pkg.sv
tb/unit/tap/tb_tap_bench.sv
tb/unit/tap/tb_tap.sv
tb/unit/tap/tb_tap_alt.sv

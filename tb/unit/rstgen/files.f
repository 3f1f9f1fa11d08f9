tb/common/vc_ref_tap_pkg.sv
tb/unit/rstgen/tb_rstgen_bench.sv
tb/unit/rstgen/tb_rstgen.sv
tb/unit/rstgen/tb_rstgen_c5.sv
tb/unit/rstgen/tb_rstgen_c1.sv

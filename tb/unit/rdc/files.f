tb/common/vc_ref_engine_pkg.sv
tb/unit/rdc/tb_rdc_bench.sv
tb/unit/rdc/tb_rdc.sv

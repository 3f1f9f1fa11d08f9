tb/mbist/models/vc_sram_model.sv
tb/mbist/sram_model/tb_sram_model_bench.sv
tb/mbist/sram_model/tb_sram_model.sv
tb/mbist/sram_model/tb_sram_model_w16.sv

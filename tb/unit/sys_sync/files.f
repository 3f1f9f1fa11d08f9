tb/unit/sys_sync/tb_bus_sync_model.sv
tb/unit/sys_sync/tb_sys_sync_bench.sv
tb/unit/sys_sync/tb_sys_sync.sv
tb/unit/sys_sync/tb_sys_sync_p2.sv

tb/openocd/vc_openocd_top.sv
tb/openocd/vc_rbb_server.cpp

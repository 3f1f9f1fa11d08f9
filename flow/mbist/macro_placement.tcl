# SRAM macro placement: the upper left of the core, with its pin edge (the bottom) towards the
# logic. Position and orientation are those the flow's macro placer chose in a free run, fixed
# here so that every run starts from the same floorplan.
place_macro -macro_name {u_sram.g_1024x32.u_macro} -location {40.26 263.46} -orientation MY

# Floorplan hook of the layout (POST_FLOORPLAN_TCL).

# The port delays refer to the virtual clock clk_io. Keep its latency on the
# arrival of clk at the registers in every later step; the setting is stored in
# the database, so the later steps keep it.
align_virtual_clocks -follow

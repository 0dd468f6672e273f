# Floorplan hook of the layout flow under laypnr
# Keep the virtual port clock's source latency at the clock arrival of the
# unit's own registers from here on. laypnr stores the setting in the design,
# so later stages keep it.
align_virtual_clocks -follow

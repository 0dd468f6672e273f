
# Synthesis only
# The reset net has no buffer tree before placement, so a recovery check on
# it reports one net of several nanoseconds and would pull the whole clock
# out of reach. Synthesis cuts the asynchronous reset pins. Layout reads the
# unit constraints alone and times recovery and removal once the tree exists.
set_false_path -to [all_registers -async_pins]

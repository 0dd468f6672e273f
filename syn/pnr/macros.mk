# SRAM macros of each unit that holds any
UNIT_MACROS_cbt_chien = fakeregfile_64x64
UNIT_MACROS_cbt_correct = fakeram7_256x34
UNIT_MACROS_cbt_combine = fakeram7_256x34
UNIT_MACROS_cbt_out_dma = fakeregfile_64x64 fakeregfile_128x64
UNIT_MACROS_cbt_deinterleave = fakeram_512x8
UNIT_MACROS_cbt_retention = fakeram7_256x34
UNIT_MACROS_cbt_rel_frontend = fakeram7_256x34
UNIT_MACROS_cbt_rel_sort = fakeregfile_128x64
UNIT_MACROS_cbt_reencode = fakeram7_256x34
UNIT_MACROS_cbt_soft_rows = fakeregfile_128x64
UNIT_MACROS_cbt_soft_table = fakeram7_256x34
UNIT_MACROS_cbt_soft_engine = fakeram7_256x34 fakeregfile_128x64
UNIT_MACROS_cbt_tp = fakeram7_256x34
UNIT_MACROS = $(UNIT_MACROS_$(UNIT))

# Macros of each unit whose pin edge gets the tracks above it closed before
# the detailed route (macro_pin_keepout.tcl)
UNIT_PIN_KEEPOUT_cbt_out_dma = fakeregfile_128x64
UNIT_PIN_KEEPOUT = $(UNIT_PIN_KEEPOUT_$(UNIT))

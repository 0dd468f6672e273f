# Parameters that cbt_top gives a unit, where they differ from its defaults
# Without them the unit would be laid out as the test-pattern decoder's copy,
# which keeps the defaults. The values follow ROOT_BANKS and CHIEN_HEADERS of
# cbt_pkg.
UNIT_PARAMETERS_cbt_chien = BANKS=8 HEADERS=6 GUARD=1
UNIT_PARAMETERS_cbt_kes = TAKE_AT_HANDOVER=1
UNIT_PARAMETERS = $(UNIT_PARAMETERS_$(UNIT))

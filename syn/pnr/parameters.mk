# Parameters that cbt_top gives a unit, where they differ from the unit's
# defaults, as UNIT_PARAMETERS_<unit> = NAME=VALUE ...
# None does at present: the Chien stage and the solver default to the hard
# path's values (ROOT_BANKS, CHIEN_HEADERS and the take at the hand-over),
# and the test-pattern decoder and the candidate rebuild set their own.
UNIT_PARAMETERS = $(UNIT_PARAMETERS_$(UNIT))

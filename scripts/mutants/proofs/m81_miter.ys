# Both copies mapped to gates here, with the undefined bits of the mapping and
# of the indexed part-selects set to zero, because the proof's own mapping
# leaves undefined constants that its model writer refuses. Registers are
# exposed for the miter's invariant.
prep -flatten -top dnb_rs_place
techmap
opt -fast
setundef -zero
expose -dff

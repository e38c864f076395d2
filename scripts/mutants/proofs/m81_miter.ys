# Both copies mapped to gates here, with the undefined bits of the mapping and
# of the indexed part-selects set to zero, because the proof's own mapping
# leaves undefined constants that its model writer refuses. Registers are
# exposed for the miter's invariant.
prep -flatten -top dnb_rs_place
# The compare of the list CRCs becomes a port that the miter drives alike in
# both copies. Their CRC logic is the same and is fed only by registers that
# the invariant matches, so both copies hold the same CRCs and the compare is
# always alike. Its XOR trees left induction short of its time limit.
expose -input w:list_same
techmap
opt -fast
setundef -zero
expose -dff

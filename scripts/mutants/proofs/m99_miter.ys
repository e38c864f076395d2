# Both copies at 4 banks of 4 rows. The registered rank product becomes a
# port that the miter drives alike in both copies. The divider, the rank and
# the product logic are the same in both and read neither last_pos_q nor
# pivot_pos_q, so both copies hold the same product, and any product covers
# it. The flag of the clamp is a port for the miter's covers.
chparam -set BANKS 4 -set ROWS 4 dnb_ue_rank
hierarchy -top dnb_ue_rank
proc
expose -input w:product_q
expose dnb_ue_rank/over

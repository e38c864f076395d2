# Both copies at 2 banks of 4 rows and 8-bit key halves, with their
# registers exposed as ports for the miter
chparam -set BANKS 2 -set ROWS 4 -set KEY_W 8 dnb_ms_sched
hierarchy -top dnb_ms_sched
proc
expose -dff dnb_ms_sched/frame_phase dnb_ms_sched/frame_wrapped dnb_ms_sched/init_state dnb_ms_sched/sweep_row dnb_ms_sched/scrub_slot dnb_ms_sched/ue_slot dnb_ms_sched/sc_slot dnb_ms_sched/hu_slot

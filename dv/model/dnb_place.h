/* =============================================================================
 * dnb_place.h : placement model of the update engine, DPI-C entry points
 * ============================================================================= */

#ifndef DNB_PLACE_H
#define DNB_PLACE_H

#include "svdpi.h"

/* The simulator may build the model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Sizes and codes
 * ----------------------------------------------------------------------------- */
#define DNB_PM_MAX_ROWS     1024
#define DNB_PM_ENTRY_WORDS  10      /* 320 bits of value or mask */

/* Row states */
#define DNB_PM_FREE         0
#define DNB_PM_PENDING      1
#define DNB_PM_VALID        2

/* Bank binding, as BANK_BIND */
#define DNB_PM_UNBOUND      0
#define DNB_PM_IPV4         1
#define DNB_PM_IPV6         2
#define DNB_PM_EGRESS       3

/* Outcome of one entry placement */
#define DNB_PM_PLACED       0
#define DNB_PM_NO_SLOT      1

/* -----------------------------------------------------------------------------
 * Geometry and binding
 * ----------------------------------------------------------------------------- */
/* Empties the array. chain_depth is CHAIN_DEPTH of the rules. */
void dnb_pm_init(int banks, int rows, int chain_depth);

/* Binds a bank, as a BANK_BIND write while the bank is empty */
void dnb_pm_bind(int bank, int binding);

/* -----------------------------------------------------------------------------
 * Commands
 * ----------------------------------------------------------------------------- */
/* Starts a command: clears BV, the command's move count M and the entries
 * moved. A re-encode calls it once before its first listed rule. */
void dnb_pm_command(void);

/* Starts the placement of a rule's entries under its new version. entries is
 * E of the rules (pairs for IPv6). The scale is fixed here. BV and M are
 * kept from the command. */
void dnb_pm_begin(int binding, int rule_id, int version, int priority, int entries);

/* Places one entry (value and mask of 320 bits, mask bit one is don't-care,
 * the high 160 bits zero unless IPv6). Returns DNB_PM_PLACED or
 * DNB_PM_NO_SLOT. After a NO_SLOT the caller ends the command with
 * dnb_pm_retire of the new version. */
int dnb_pm_place(const svBitVecVal *value, const svBitVecVal *mask);

/* Moves made since dnb_pm_begin, and since dnb_pm_command (M) */
int dnb_pm_moves(void);
int dnb_pm_command_moves(void);

/* Overlap searches, row writes and moves since dnb_pm_begin, failed chains
 * included */
int dnb_pm_slots(void);

/* Broadcasts on every row whose rule ID and version match */
void dnb_pm_commit(int rule_id, int version);
void dnb_pm_retire(int rule_id, int version);
void dnb_pm_swap(int rule_id, int new_version);

/* In-place rewrite of the phase bit (key bit 0) of every row of a rule and
 * version: pinned to phase (value phase, mask 0) or unpinned (mask 1) */
void dnb_pm_pin(int rule_id, int version, int phase);
void dnb_pm_unpin(int rule_id, int version);

/* -----------------------------------------------------------------------------
 * Layout
 * ----------------------------------------------------------------------------- */
/* State of a row (row = bank x rows + index), with its rule ID and version */
int dnb_pm_row(int row, int *rule_id, int *version);

/* Free positions of a binding (pairs for IPv6) */
int dnb_pm_free(int binding);

/* -----------------------------------------------------------------------------
 * Placement policies
 * ----------------------------------------------------------------------------- */
/* Target of a new entry */
#define DNB_PM_TARGET_RANK    0     /* rank position */
#define DNB_PM_TARGET_SHAPE   1     /* rank when both neighbours exist, else next to the one that does, else position 0 */
#define DNB_PM_TARGET_OPEN    2     /* as SHAPE, but the rank position when neither neighbour exists */
#define DNB_PM_TARGET_MIDDLE  3     /* earlier rules: middle of the window */
#define DNB_PM_TARGET_SKEW    5     /* rank scaled to the whole profile from the open side */
#define DNB_PM_TARGET_LEAN    6     /* as SHAPE, but the rank position without neighbours unless the profile is empty */
#define DNB_PM_TARGET_ENDS    7     /* rank position, but next to the other rules when ahead of or behind all of them */
#define DNB_PM_TARGET_LONE    8     /* as ENDS, but the rank position without other rules */
#define DNB_PM_TARGET_SOFT    4     /* as SHAPE, and without neighbours next to the entries of other rules around its rank */

/* Destination of a chain candidate */
#define DNB_PM_MOVE_RANK      0     /* rank position */
#define DNB_PM_MOVE_SHAPE     1     /* rank position, the far end of the profile without a bound */
#define DNB_PM_MOVE_FAR       2     /* farthest free position of the window */

/* Destination of a stacked candidate */
#define DNB_PM_UNWIND_FREED   0     /* the row that the move before it freed */
#define DNB_PM_UNWIND_FAR     1     /* farthest free position before its next overlapped row */

#define DNB_PM_ROUND_CENTRE   0     /* t = (2r + 1) x SCALE / 131,072 */
#define DNB_PM_ROUND_START    1     /* t = r x SCALE / 65,536 */
#define DNB_PM_SIDE_NEARER    0
#define DNB_PM_SIDE_DOWN      1

/* Entries that a chain may move */
#define DNB_PM_CHAIN_BOUND    0     /* the bound of each candidate, within the move budget */
#define DNB_PM_CHAIN_OVERLAP  1     /* earlier rules: only entries that the rule's searches found, once */

typedef struct {
    int target;
    int move;
    int unwind;
    int gather;             /* push while the window holds fewer free positions than entries left */
    int rounding;
    int sides;
    int single_chain;       /* NO_SLOT when the window is full after a chain */
    int chain;
    int move_again;         /* an entry may move more than once in a command */
} dnb_pm_policy_t;

/* -----------------------------------------------------------------------------
 * Sweep build
 * ----------------------------------------------------------------------------- */
/* Other placement policies, for the standalone sweep only. The DPI build
 * always follows the default policy. */
#ifdef DNB_PLACE_STANDALONE
#include <stdint.h>

typedef struct {
    int64_t searches;
    int64_t writes;
    int64_t moves;
    int64_t chains_found;
    int64_t chains_failed;
    int64_t candidates_found;
    int64_t candidates_failed;
    int64_t chain_longest;
    int64_t window_passes;     /* window still full after a chain */
    int64_t failed_end;        /* chain reached the end of the profile */
    int64_t failed_blocked;    /* bound may not be moved */
    int64_t failed_budget;     /* moves and candidates would pass the budget */
    int64_t failed_inner;      /* bound not beyond the inner limit */
    int64_t failed_depth;      /* CHAIN_DEPTH candidates */
    int64_t no_start;          /* neither chain could start */
    int64_t budget_stop;       /* a side not started for the budget */
    int64_t crossed;           /* full window with hi after lo */
} dnb_pm_tally_t;

/* A null policy restores the default */
void dnb_pm_policy(const dnb_pm_policy_t *chosen);
void dnb_pm_tally(dnb_pm_tally_t *out, int clear);

/* Search pass of a re-encode, which the engine does not make: one overlap
 * search of a new entry, after dnb_pm_begin of its rule, that sets BV and
 * places nothing. Returns 0. */
int dnb_pm_scan(const svBitVecVal *value, const svBitVecVal *mask);

/* Direct row write and read, the whole pair at an even row */
void dnb_pm_load(int row, int state, int rule_id, int version, int priority, const uint32_t *value,
                 const uint32_t *mask);
int  dnb_pm_entry(int row, uint32_t *value, uint32_t *mask, int *priority);
#endif

#ifdef __cplusplus
}
#endif

#endif

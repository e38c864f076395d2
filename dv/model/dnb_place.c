/* =============================================================================
 * dnb_place.c : placement model of the update engine
 * ============================================================================= */

#include <limits.h>
#include <stdint.h>
#include <string.h>

#include "dnb_place.h"

/* =============================================================================
 * State
 * ============================================================================= */
#define BANKS_MAX  8
#define NONE       (-1)

typedef struct {
    int      state;
    int      rule_id;
    int      version;
    int      priority;
    uint32_t value[DNB_PM_ENTRY_WORDS];
    uint32_t mask[DNB_PM_ENTRY_WORDS];
} row_t;

/* A pair keeps its whole entry in the even row, and the odd row mirrors
 * its state and tag. */
static row_t array_rows[DNB_PM_MAX_ROWS];
static int   bank_count;
static int   rows_per_bank;
static int   chain_depth;
static int   bank_binding[BANKS_MAX];

/* Profile of the command */
static int      profile_binding;
static int      profile_size;
static int      profile_words;
static int      position_row[DNB_PM_MAX_ROWS];

/* Command */
static int      command_rule;
static int      command_version;
static int      command_priority;
static int      command_written;
static int      command_entries;
static int      command_slots;
static int      rule_moves;
static int      command_moves;
static uint64_t command_scale;
static int      command_used;
static unsigned char overlap_rows[DNB_PM_MAX_ROWS];
static unsigned char moved_rows[DNB_PM_MAX_ROWS];

/* Budget vector BV by array row, so that it is kept when the listed rules
 * of a re-encode lie in different profiles. A MOVE carries the bit, so an
 * entry that the command has moved is counted once. */
static unsigned char budget_rows[DNB_PM_MAX_ROWS];

/* Last entry of any rule that precedes the entry being placed, and first
 * that follows it, from the precedence output of its search */
static int any_before;
static int any_after;

/* P and F of the entry being placed, by position */
static unsigned char in_precede[DNB_PM_MAX_ROWS];
static unsigned char in_follow[DNB_PM_MAX_ROWS];

/* Policy and tally */
static const dnb_pm_policy_t policy_default = {DNB_PM_TARGET_ENDS, DNB_PM_MOVE_FAR, DNB_PM_UNWIND_FREED, 0,
                                               DNB_PM_ROUND_CENTRE, DNB_PM_SIDE_NEARER, 0,
                                               DNB_PM_CHAIN_BOUND, 1};
static dnb_pm_policy_t policy = policy_default;
#ifdef DNB_PLACE_STANDALONE
static dnb_pm_tally_t  tally;
#define TALLY(field, amount) (tally.field += (amount))
#else
#define TALLY(field, amount) ((void)0)
#endif

/* =============================================================================
 * Geometry
 * ============================================================================= */
static int pair_row(int row)
{
    return row + rows_per_bank;
}

static void profile_map(int binding)
{
    int bank;
    int index;

    profile_binding = binding;
    profile_size = 0;
    profile_words = binding == DNB_PM_IPV6 ? DNB_PM_ENTRY_WORDS : DNB_PM_ENTRY_WORDS / 2;

    for (bank = 0; bank < bank_count; bank++) {
        if (bank_binding[bank] != binding) continue;
        if (binding == DNB_PM_IPV6) {
            if (bank % 2 != 0 || bank + 1 >= bank_count || bank_binding[bank + 1] != DNB_PM_IPV6)
                continue;
        }
        for (index = 0; index < rows_per_bank; index++) {
            int row = bank * rows_per_bank + index;
            position_row[profile_size++] = row;
        }
    }
}

static int position_free(int position)
{
    int row = position_row[position];
    if (array_rows[row].state != DNB_PM_FREE) return 0;
    if (profile_binding == DNB_PM_IPV6 && array_rows[pair_row(row)].state != DNB_PM_FREE) return 0;
    return 1;
}

static int used_positions(void)
{
    int position;
    int used = 0;
    for (position = 0; position < profile_size; position++)
        if (!position_free(position)) used++;
    return used;
}

/* =============================================================================
 * Entries
 * ============================================================================= */
static int entries_overlap(const uint32_t *value_a, const uint32_t *mask_a,
                           const uint32_t *value_b, const uint32_t *mask_b)
{
    int word;
    for (word = 0; word < profile_words; word++) {
        uint32_t care = ~mask_a[word] & ~mask_b[word];
        if ((value_a[word] ^ value_b[word]) & care) return 0;
    }
    return 1;
}

static int precedes(int priority_a, int rule_a, int priority_b, int rule_b)
{
    if (priority_a != priority_b) return priority_a < priority_b;
    return rule_a < rule_b;
}

static void row_write(int row, int state, int rule_id, int version, int priority,
                      const uint32_t *value, const uint32_t *mask)
{
    row_t *target = &array_rows[row];
    target->state = state;
    target->rule_id = rule_id;
    target->version = version;
    target->priority = priority;
    memcpy(target->value, value, sizeof(target->value));
    memcpy(target->mask, mask, sizeof(target->mask));

    if (profile_binding == DNB_PM_IPV6) {
        row_t *odd = &array_rows[pair_row(row)];
        odd->state = state;
        odd->rule_id = rule_id;
        odd->version = version;
        odd->priority = priority;
        memset(odd->value, 0, sizeof(odd->value));
        memset(odd->mask, 0, sizeof(odd->mask));
        memcpy(odd->value, value + DNB_PM_ENTRY_WORDS / 2, sizeof(uint32_t) * DNB_PM_ENTRY_WORDS / 2);
        memcpy(odd->mask, mask + DNB_PM_ENTRY_WORDS / 2, sizeof(uint32_t) * DNB_PM_ENTRY_WORDS / 2);
    }
}

static void row_free(int row)
{
    array_rows[row].state = DNB_PM_FREE;
    if (profile_binding == DNB_PM_IPV6) array_rows[pair_row(row)].state = DNB_PM_FREE;
}

/* =============================================================================
 * Overlap search
 * ============================================================================= */
typedef struct {
    int rank;
    int last_before;   /* last overlapped position before a given one */
    int first_after;   /* first overlapped position after it */
    int next_before;   /* the overlapped position before last_before */
    int next_after;    /* the overlapped position after first_after */
} search_t;

/* Kinds of overlap search */
#define SEARCH_CANDIDATE  0     /* sets nothing */
#define SEARCH_ENTRY      1     /* step 1, sets OV, BV, P and F */
#define SEARCH_SCAN       2     /* search pass of the sweep, sets BV alone */

/* Overlap search of one entry over the profile, leaving out the rows of
 * rule_id. around is the position whose neighbours are wanted. Only the
 * searches of the rule's own entries fill OV, BV, P and F. A candidate's
 * search adds nothing to them, because the budget must count only entries
 * that overlap the rule. */
static search_t overlap_search(const uint32_t *value, const uint32_t *mask, int priority,
                               int rule_id, int mark, int around)
{
    search_t result;
    int position;

    result.rank = 0;
    result.last_before = NONE;
    result.first_after = profile_size;
    result.next_before = NONE;
    result.next_after = profile_size;
    if (mark == SEARCH_ENTRY) {
        memset(in_precede, 0, sizeof(in_precede));
        memset(in_follow, 0, sizeof(in_follow));
        any_before = NONE;
        any_after = profile_size;
    }
    command_slots++;
    TALLY(searches, 1);

    for (position = 0; position < profile_size; position++) {
        const row_t *row = &array_rows[position_row[position]];
        int before;
        if (position_free(position) || row->rule_id == rule_id) continue;
        before = precedes(row->priority, row->rule_id, priority, rule_id);
        if (before) result.rank++;
        if (mark == SEARCH_ENTRY && before) any_before = position;
        if (mark == SEARCH_ENTRY && !before && any_after == profile_size) any_after = position;
        if (!entries_overlap(value, mask, row->value, row->mask)) continue;

        if (mark != SEARCH_CANDIDATE) budget_rows[position_row[position]] = 1;
        if (mark == SEARCH_ENTRY) {
            overlap_rows[position_row[position]] = 1;
            if (before) in_precede[position] = 1;
            else in_follow[position] = 1;
        }
        if (position < around) {
            result.next_before = result.last_before;
            result.last_before = position;
        }
        if (position > around) {
            if (result.first_after == profile_size) result.first_after = position;
            else if (result.next_after == profile_size) result.next_after = position;
        }
    }
    return result;
}

/* Under the bound rule any entry of another rule may move, once or again
 * as the policy says. The rule's own rows (PENDING entries, and the old
 * version of a MODIFY or a re-encode) never move. */
static int movable(int position)
{
    int row;
    if (position < 0 || position >= profile_size) return 0;
    row = position_row[position];
    if (position_free(position)) return 0;
    if (policy.chain == DNB_PM_CHAIN_OVERLAP) return overlap_rows[row] && !moved_rows[row];
    if (array_rows[row].rule_id == command_rule) return 0;
    return policy.move_again || !moved_rows[row];
}

static int budget(void)
{
    int row;
    int count = 0;
    for (row = 0; row < bank_count * rows_per_bank; row++) count += budget_rows[row];
    return count;
}

/* Whether a chain of candidates may hold one more */
static int within_budget(int candidates)
{
    if (policy.chain == DNB_PM_CHAIN_OVERLAP) return 1;
    return command_moves + candidates <= budget();
}

/* =============================================================================
 * Positions in a window
 * ============================================================================= */
static int rank_position(int rank)
{
    uint64_t target;
#ifdef DNB_PLACE_STANDALONE
    if (policy.rounding == DNB_PM_ROUND_START)
        target = ((uint64_t)rank * command_scale) >> 16;
    else
#endif
        target = ((2 * (uint64_t)rank + 1) * command_scale) >> 17;
    if (target > (uint64_t)(profile_size - 1)) target = (uint64_t)(profile_size - 1);
    return (int)target;
}

/* Free position strictly between low and high nearest target, the lower of
 * two at the same distance */
static int nearest_free(int low, int high, int target)
{
    int position;
    int best = NONE;
    int best_distance = INT_MAX;
    for (position = low + 1; position < high; position++) {
        int distance;
        if (!position_free(position)) continue;
        distance = position > target ? position - target : target - position;
        if (distance < best_distance) {
            best = position;
            best_distance = distance;
        }
    }
    return best;
}

static int first_free(int low, int high)
{
    int position;
    for (position = low + 1; position < high; position++)
        if (position_free(position)) return position;
    return NONE;
}

static int last_free(int low, int high)
{
    int position;
    for (position = high - 1; position > low; position--)
        if (position_free(position)) return position;
    return NONE;
}

static int free_count(int low, int high)
{
    int position;
    int count = 0;
    for (position = low + 1; position < high; position++) count += position_free(position);
    return count;
}

/* Earlier rules: the first free position at or after the middle of the
 * window, else the last free one, and the first free one of the profile for
 * an entry without neighbours */
static int middle_free(int low, int high)
{
    int start;
    int end;
    int middle;
    int found;
    if (low < 0 && high >= profile_size) return first_free(low, high);
    start = low + 1;
    end = high - 1;
    middle = (start + end + 1) / 2;
    found = first_free(middle - 1, high);
    if (found != NONE) return found;
    return last_free(low, middle);
}

/* New entry in the window (low, high) */
static int entry_destination(int low, int high, int rank)
{
    int open_low = low < 0;
    int open_high = high >= profile_size;

    switch (policy.target) {
    case DNB_PM_TARGET_MIDDLE:
        return middle_free(low, high);
    case DNB_PM_TARGET_ENDS:
    case DNB_PM_TARGET_LONE:
        if (any_before == NONE && any_after == profile_size) {
            if (policy.target == DNB_PM_TARGET_LONE) break;
            return first_free(low, high);
        }
        if (any_after == profile_size) {
            int found = first_free(any_before > low ? any_before : low, high);
            return found != NONE ? found : first_free(low, high);
        }
        if (any_before == NONE) {
            int found = last_free(low, any_after < high ? any_after : high);
            return found != NONE ? found : last_free(low, high);
        }
        break;
    case DNB_PM_TARGET_LEAN:
        if (open_low && open_high) {
            if (any_before == NONE && any_after == profile_size) return first_free(low, high);
            break;
        }
        if (open_high) return first_free(low, high);
        if (open_low) return last_free(low, high);
        break;
    case DNB_PM_TARGET_SKEW:
    case DNB_PM_TARGET_SOFT:
        if (policy.target == DNB_PM_TARGET_SKEW && open_high && !open_low)
            return nearest_free(low, high, rank < profile_size ? rank : profile_size - 1);
        if (policy.target == DNB_PM_TARGET_SKEW && open_low && !open_high) {
            int target = rank + profile_size - command_used - command_entries;
            if (target < 0) target = 0;
            if (target > profile_size - 1) target = profile_size - 1;
            return nearest_free(low, high, target);
        }
        if (open_low && open_high) {
            int found;
            if (any_before != NONE && any_after < profile_size) break;
            if (any_before != NONE) {
                found = first_free(any_before, high);
                return found != NONE ? found : first_free(low, high);
            }
            if (any_after < profile_size) {
                found = last_free(low, any_after);
                return found != NONE ? found : last_free(low, high);
            }
            return first_free(low, high);
        }
        if (open_high) return first_free(low, high);
        if (open_low) return last_free(low, high);
        break;
    case DNB_PM_TARGET_SHAPE:
    case DNB_PM_TARGET_OPEN:
        if (open_low && open_high) {
            if (policy.target == DNB_PM_TARGET_SHAPE) return first_free(low, high);
            break;
        }
        if (open_high) return first_free(low, high);
        if (open_low) return last_free(low, high);
        break;
    default:
        break;
    }
    return nearest_free(low, high, rank_position(rank));
}

/* Chain candidate in the window (low, high), bounded on its far side
 * unless the bound lies past the end of the profile */
static int candidate_destination(int low, int high, int rank, int down)
{
    int open_end = down ? high >= profile_size : low < 0;

    if (policy.target == DNB_PM_TARGET_MIDDLE) return down ? last_free(low, high) : first_free(low, high);
    switch (policy.move) {
    case DNB_PM_MOVE_FAR:
        return down ? last_free(low, high) : first_free(low, high);
    case DNB_PM_MOVE_SHAPE:
        if (open_end) return down ? last_free(low, high) : first_free(low, high);
        break;
    default:
        break;
    }
    return nearest_free(low, high, rank_position(rank));
}

/* =============================================================================
 * Moves and chains
 * ============================================================================= */
static void move_entry(int source, int destination)
{
    int source_row = position_row[source];
    int destination_row = position_row[destination];
    row_t entry = array_rows[source_row];

    row_write(destination_row, DNB_PM_VALID, entry.rule_id, entry.version, entry.priority,
              entry.value, entry.mask);
    row_free(source_row);
    overlap_rows[source_row] = 0;
    moved_rows[source_row] = 0;
    moved_rows[destination_row] = 1;
    budget_rows[destination_row] = budget_rows[source_row];
    budget_rows[source_row] = 0;
    if (in_precede[source]) {
        in_precede[source] = 0;
        in_precede[destination] = 1;
    }
    if (in_follow[source]) {
        in_follow[source] = 0;
        in_follow[destination] = 1;
    }
    rule_moves++;
    command_moves++;
    command_slots++;
    TALLY(moves, 1);
}

/* One chain from start, down (towards higher positions) or up. Returns 1
 * when it found room and moved its candidates. */
static int run_chain(int down, int start, int inner)
{
    int stack[DNB_PM_MAX_ROWS];
    int stack_next[DNB_PM_MAX_ROWS];
    int depth = 0;
    int candidate = start;
    int limit = inner;

    for (;;) {
        const row_t *row = &array_rows[position_row[candidate]];
        search_t found;
        int bound;
        int next;
        int destination;
        int can_push;
        int position;

        found = overlap_search(row->value, row->mask, row->priority, row->rule_id, SEARCH_CANDIDATE,
                               candidate);
        depth++;
        bound = down ? found.first_after : found.last_before;
        next = down ? found.next_after : found.next_before;

        if (down) destination = candidate_destination(limit, bound, found.rank, 1);
        else destination = candidate_destination(bound, limit, found.rank, 0);
        can_push = depth < chain_depth && movable(bound) && (down ? bound > limit : bound < limit) &&
                   within_budget(depth + 1);

        /* Gathering: while the free positions between the chain's inner
         * limit and the bound cannot take the entries left, the candidate is
         * pushed if the chain can grow, so that the unwinding opens them */
        if (destination != NONE && policy.gather && can_push) {
            int room = down ? free_count(inner, bound) : free_count(bound, inner);
            if (room < command_entries - command_written) destination = NONE;
        }

        if (destination != NONE) {
#ifdef DNB_PLACE_STANDALONE
            tally.chains_found++;
            tally.candidates_found += depth;
            if (depth > tally.chain_longest) tally.chain_longest = depth;
#endif
            move_entry(candidate, destination);
            position = candidate;
            while (depth > 1) {
                int stacked = stack[depth - 2];
                int target = position;
                if (policy.unwind == DNB_PM_UNWIND_FAR) {
                    int reach = stack_next[depth - 2];
                    if (down) target = last_free(stacked, destination < reach ? destination : reach);
                    else target = first_free(destination > reach ? destination : reach, stacked);
                }
                depth--;
                move_entry(stacked, target);
                destination = target;
                position = stacked;
            }
            return 1;
        }

        if (can_push) {
            stack[depth - 1] = candidate;
            stack_next[depth - 1] = next;
            candidate = bound;
            limit = bound;
            continue;
        }

        TALLY(chains_failed, 1);
        TALLY(candidates_failed, depth);
#ifdef DNB_PLACE_STANDALONE
        if (bound < 0 || bound >= profile_size) tally.failed_end++;
        else if (!movable(bound)) tally.failed_blocked++;
        else if (down ? bound <= limit : bound >= limit) tally.failed_inner++;
        else if (depth >= chain_depth) tally.failed_depth++;
        else tally.failed_budget++;
#endif
        return 0;
    }
}

/* =============================================================================
 * Geometry and binding
 * ============================================================================= */
void dnb_pm_init(int banks, int rows, int depth)
{
    memset(array_rows, 0, sizeof(array_rows));
    memset(bank_binding, 0, sizeof(bank_binding));
    bank_count = banks > BANKS_MAX ? BANKS_MAX : banks < 1 ? 1 : banks;
    rows_per_bank = rows;
    if (bank_count * rows_per_bank > DNB_PM_MAX_ROWS) rows_per_bank = DNB_PM_MAX_ROWS / bank_count;
    chain_depth = depth < 1 ? 1 : depth;
    command_rule = NONE;
    dnb_pm_command();
    profile_binding = DNB_PM_UNBOUND;
    profile_size = 0;
}

void dnb_pm_bind(int bank, int binding)
{
    if (bank >= 0 && bank < bank_count) bank_binding[bank] = binding;
}

/* =============================================================================
 * Commands
 * ============================================================================= */
void dnb_pm_command(void)
{
    command_moves = 0;
    memset(moved_rows, 0, sizeof(moved_rows));
    memset(budget_rows, 0, sizeof(budget_rows));
}

void dnb_pm_begin(int binding, int rule_id, int version, int priority, int entries)
{
    uint64_t shares;

    profile_map(binding);
    command_rule = rule_id;
    command_version = version;
    command_priority = priority;
    command_written = 0;
    command_entries = entries < 1 ? 1 : entries;
    command_slots = 0;
    rule_moves = 0;
    memset(overlap_rows, 0, sizeof(overlap_rows));

    command_used = used_positions();
    shares = (uint64_t)command_used + (uint64_t)(entries < 1 ? 1 : entries);
    command_scale = ((uint64_t)profile_size << 16) / shares;
}

int dnb_pm_place(const svBitVecVal *value, const svBitVecVal *mask)
{
    uint32_t entry_value[DNB_PM_ENTRY_WORDS];
    uint32_t entry_mask[DNB_PM_ENTRY_WORDS];
    search_t found;
    int word;
    int moved;

    for (word = 0; word < DNB_PM_ENTRY_WORDS; word++) {
        entry_value[word] = (uint32_t)value[word];
        entry_mask[word] = (uint32_t)mask[word];
    }
    if (profile_size == 0) return DNB_PM_NO_SLOT;

    found = overlap_search(entry_value, entry_mask, command_priority, command_rule, SEARCH_ENTRY, NONE);
    moved = 0;

    /* A chain that found room can still leave the window without a free
     * position when P and F interleave, so the window is looked at again
     * and chains tried again until one fails. Every pass makes a move, and
     * the moves stay within the budget (or each entry moves once under the
     * earlier rule), so the loop ends. */
    for (;;) {
        int high = NONE;
        int low = profile_size;
        int position;
        int destination;
        int down_first;
        int down_inner;
        int up_inner;
        int down_ready;
        int up_ready;
        int down_distance = INT_MAX;
        int up_distance = INT_MAX;
        int done;
        int over_budget;

        for (position = 0; position < profile_size; position++) {
            if (in_precede[position]) high = position;
            if (in_follow[position] && low == profile_size) low = position;
        }

        destination = entry_destination(high, low, found.rank + command_written);
        if (destination != NONE) {
            row_write(position_row[destination], DNB_PM_PENDING, command_rule, command_version,
                      command_priority, entry_value, entry_mask);
            budget_rows[position_row[destination]] = 0;
            command_written++;
            command_slots++;
            TALLY(writes, 1);
            return DNB_PM_PLACED;
        }
        if (moved) TALLY(window_passes, 1);
        else if (high > low) TALLY(crossed, 1);
#ifdef DNB_PLACE_STANDALONE
        if (moved && policy.single_chain) return DNB_PM_NO_SLOT;
#endif

        if (low < profile_size) {
            position = first_free(low, profile_size);
            if (position != NONE) down_distance = position - low;
        }
        if (high != NONE) {
            position = last_free(NONE, high);
            if (position != NONE) up_distance = high - position;
        }
        down_first = down_distance <= up_distance;
#ifdef DNB_PLACE_STANDALONE
        if (policy.sides == DNB_PM_SIDE_DOWN || policy.target == DNB_PM_TARGET_MIDDLE) down_first = 1;
#endif

        /* With hi after lo, each chain stops short of the free position
         * next to the far neighbour, which it leaves for the entry */
        down_inner = high;
        up_inner = low;
        if (high > low) {
            down_inner = first_free(high, profile_size);
            up_inner = last_free(NONE, low);
        } else if (low < profile_size) {
            down_inner = low;
            up_inner = high;
        } else {
            up_inner = high;
        }
        down_ready = low < profile_size && movable(low) && down_inner != NONE;
        up_ready = high != NONE && movable(high) && up_inner != NONE;
        over_budget = (down_ready || up_ready) && !within_budget(1);
        if (over_budget) {
            TALLY(budget_stop, 1);
            down_ready = 0;
            up_ready = 0;
        }

        done = 0;
        if (down_first) {
            if (down_ready) done = run_chain(1, low, down_inner);
            if (!done && up_ready) done = run_chain(0, high, up_inner);
        } else {
            if (up_ready) done = run_chain(0, high, up_inner);
            if (!done && down_ready) done = run_chain(1, low, down_inner);
        }
        if (!done) {
#ifdef DNB_PLACE_STANDALONE
            if (!down_ready && !up_ready && !over_budget) tally.no_start++;
#endif
            return DNB_PM_NO_SLOT;
        }
        moved = 1;
    }
}

int dnb_pm_moves(void)
{
    return rule_moves;
}

int dnb_pm_command_moves(void)
{
    return command_moves;
}

int dnb_pm_slots(void)
{
    return command_slots;
}

/* Broadcasts act on every row of the array, FREE rows excepted */
void dnb_pm_commit(int rule_id, int version)
{
    int row;
    for (row = 0; row < bank_count * rows_per_bank; row++) {
        row_t *target = &array_rows[row];
        if (target->state == DNB_PM_FREE) continue;
        if (target->rule_id == rule_id && target->version == version) target->state = DNB_PM_VALID;
    }
}

void dnb_pm_retire(int rule_id, int version)
{
    int row;
    for (row = 0; row < bank_count * rows_per_bank; row++) {
        row_t *target = &array_rows[row];
        if (target->state == DNB_PM_FREE) continue;
        if (target->rule_id == rule_id && target->version == version) target->state = DNB_PM_FREE;
    }
}

void dnb_pm_swap(int rule_id, int new_version)
{
    int row;
    for (row = 0; row < bank_count * rows_per_bank; row++) {
        row_t *target = &array_rows[row];
        if (target->state == DNB_PM_FREE || target->rule_id != rule_id) continue;
        target->state = target->version == new_version ? DNB_PM_VALID : DNB_PM_FREE;
    }
}

/* Only the even row of a pair holds key bit 0, and an odd row is never
 * rewritten here. */
static void phase_rewrite(int rule_id, int version, int pin, int phase)
{
    int bank;
    int index;
    for (bank = 0; bank < bank_count; bank++) {
        if (bank_binding[bank] == DNB_PM_IPV6 && bank % 2 != 0) continue;
        for (index = 0; index < rows_per_bank; index++) {
            row_t *target = &array_rows[bank * rows_per_bank + index];
            if (target->state == DNB_PM_FREE) continue;
            if (target->rule_id != rule_id || target->version != version) continue;
            if (pin) {
                target->value[0] = (target->value[0] & ~1u) | (uint32_t)(phase & 1);
                target->mask[0] &= ~1u;
            } else {
                target->value[0] &= ~1u;
                target->mask[0] |= 1u;
            }
        }
    }
}

void dnb_pm_pin(int rule_id, int version, int phase)
{
    phase_rewrite(rule_id, version, 1, phase);
}

void dnb_pm_unpin(int rule_id, int version)
{
    phase_rewrite(rule_id, version, 0, 0);
}

/* =============================================================================
 * Layout
 * ============================================================================= */
int dnb_pm_row(int row, int *rule_id, int *version)
{
    if (row < 0 || row >= bank_count * rows_per_bank) {
        *rule_id = NONE;
        *version = 0;
        return DNB_PM_FREE;
    }
    *rule_id = array_rows[row].rule_id;
    *version = array_rows[row].version;
    return array_rows[row].state;
}

int dnb_pm_free(int binding)
{
    int saved_binding = profile_binding;
    int saved_size = profile_size;
    int saved_words = profile_words;
    int saved_position[DNB_PM_MAX_ROWS];
    int count;

    /* The command's profile map is kept across the count */
    memcpy(saved_position, position_row, sizeof(saved_position));
    profile_map(binding);
    count = profile_size - used_positions();
    profile_binding = saved_binding;
    profile_size = saved_size;
    profile_words = saved_words;
    memcpy(position_row, saved_position, sizeof(saved_position));
    return count;
}

/* =============================================================================
 * Sweep build
 * ============================================================================= */
#ifdef DNB_PLACE_STANDALONE
void dnb_pm_policy(const dnb_pm_policy_t *chosen)
{
    policy = chosen ? *chosen : policy_default;
}

/* The model knows no row errors, so every search is clean and sets BV */
int dnb_pm_scan(const svBitVecVal *value, const svBitVecVal *mask)
{
    uint32_t entry_value[DNB_PM_ENTRY_WORDS];
    uint32_t entry_mask[DNB_PM_ENTRY_WORDS];
    int word;

    for (word = 0; word < DNB_PM_ENTRY_WORDS; word++) {
        entry_value[word] = (uint32_t)value[word];
        entry_mask[word] = (uint32_t)mask[word];
    }
    if (profile_size > 0)
        overlap_search(entry_value, entry_mask, command_priority, command_rule, SEARCH_SCAN, NONE);
    return DNB_PM_PLACED;
}

int dnb_pm_entry(int row, uint32_t *value, uint32_t *mask, int *priority)
{
    if (row < 0 || row >= bank_count * rows_per_bank) return DNB_PM_FREE;
    memcpy(value, array_rows[row].value, sizeof(array_rows[row].value));
    memcpy(mask, array_rows[row].mask, sizeof(array_rows[row].mask));
    *priority = array_rows[row].priority;
    return array_rows[row].state;
}

void dnb_pm_load(int row, int state, int rule_id, int version, int priority, const uint32_t *value,
                 const uint32_t *mask)
{
    row_t *target;
    if (row < 0 || row >= bank_count * rows_per_bank) return;
    target = &array_rows[row];
    target->state = state;
    target->rule_id = rule_id;
    target->version = version;
    target->priority = priority;
    memcpy(target->value, value, sizeof(target->value));
    memcpy(target->mask, mask, sizeof(target->mask));
}

void dnb_pm_tally(dnb_pm_tally_t *out, int clear)
{
    *out = tally;
    if (clear) memset(&tally, 0, sizeof(tally));
}
#endif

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
static int      row_position[DNB_PM_MAX_ROWS];

/* Command */
static int      command_rule;
static int      command_version;
static int      command_priority;
static int      command_written;
static int      command_moves;
static uint64_t command_scale;
static unsigned char overlap_rows[DNB_PM_MAX_ROWS];
static unsigned char moved_rows[DNB_PM_MAX_ROWS];

/* P and F of the entry being placed, by position */
static unsigned char in_precede[DNB_PM_MAX_ROWS];
static unsigned char in_follow[DNB_PM_MAX_ROWS];

/* Policy and tally */
#ifdef DNB_PLACE_STANDALONE
static dnb_pm_policy_t policy = {DNB_PM_RANK, DNB_PM_ROUND_CENTRE, DNB_PM_SIDE_NEARER};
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
    for (index = 0; index < DNB_PM_MAX_ROWS; index++) row_position[index] = NONE;

    for (bank = 0; bank < bank_count; bank++) {
        if (bank_binding[bank] != binding) continue;
        if (binding == DNB_PM_IPV6) {
            if (bank % 2 != 0 || bank + 1 >= bank_count || bank_binding[bank + 1] != DNB_PM_IPV6)
                continue;
        }
        for (index = 0; index < rows_per_bank; index++) {
            int row = bank * rows_per_bank + index;
            row_position[row] = profile_size;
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
} search_t;

/* Overlap search of one entry over the profile, leaving out the rows of
 * rule_id. Every reported row joins OV. With mark set, the reported rows
 * also fill P and F. around is the position whose neighbours are wanted. */
static search_t overlap_search(const uint32_t *value, const uint32_t *mask, int priority,
                               int rule_id, int mark, int around)
{
    search_t result;
    int position;

    result.rank = 0;
    result.last_before = NONE;
    result.first_after = profile_size;
    if (mark) {
        memset(in_precede, 0, sizeof(in_precede));
        memset(in_follow, 0, sizeof(in_follow));
    }
    TALLY(searches, 1);

    for (position = 0; position < profile_size; position++) {
        const row_t *row = &array_rows[position_row[position]];
        int before;
        if (position_free(position) || row->rule_id == rule_id) continue;
        before = precedes(row->priority, row->rule_id, priority, rule_id);
        if (before) result.rank++;
        if (!entries_overlap(value, mask, row->value, row->mask)) continue;

        overlap_rows[position_row[position]] = 1;
        if (mark) {
            if (before) in_precede[position] = 1;
            else in_follow[position] = 1;
        }
        if (position < around) result.last_before = position;
        if (position > around && result.first_after == profile_size) result.first_after = position;
    }
    return result;
}

static int movable(int position)
{
    int row;
    if (position < 0 || position >= profile_size) return 0;
    row = position_row[position];
    if (position_free(position)) return 0;
    return overlap_rows[row] && !moved_rows[row];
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

#ifdef DNB_PLACE_STANDALONE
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
#endif

static int entry_destination(int low, int high, int rank)
{
#ifdef DNB_PLACE_STANDALONE
    if (policy.placement == DNB_PM_MIDDLE) return middle_free(low, high);
#endif
    return nearest_free(low, high, rank_position(rank));
}

static int candidate_destination(int low, int high, int rank, int down)
{
#ifdef DNB_PLACE_STANDALONE
    if (policy.placement == DNB_PM_MIDDLE) return down ? last_free(low, high) : first_free(low, high);
#else
    (void)down;
#endif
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
    moved_rows[destination_row] = 1;
    if (in_precede[source]) {
        in_precede[source] = 0;
        in_precede[destination] = 1;
    }
    if (in_follow[source]) {
        in_follow[source] = 0;
        in_follow[destination] = 1;
    }
    command_moves++;
    TALLY(moves, 1);
}

/* One chain from start, down (towards higher positions) or up. Returns 1
 * when it found room and moved its candidates. */
static int run_chain(int down, int start, int inner)
{
    int stack[DNB_PM_MAX_ROWS];
    int depth = 0;
    int candidate = start;
    int limit = inner;

    for (;;) {
        const row_t *row = &array_rows[position_row[candidate]];
        search_t found;
        int bound;
        int destination;
        int position;

        found = overlap_search(row->value, row->mask, row->priority, row->rule_id, 0, candidate);
        depth++;
        bound = down ? found.first_after : found.last_before;

        if (down) destination = candidate_destination(limit, bound, found.rank, 1);
        else destination = candidate_destination(bound, limit, found.rank, 0);

        if (destination != NONE) {
#ifdef DNB_PLACE_STANDALONE
            tally.chains_found++;
            tally.candidates_found += depth;
            if (depth > tally.chain_longest) tally.chain_longest = depth;
#endif
            move_entry(candidate, destination);
            position = candidate;
            while (depth > 1) {
                int next = stack[--depth - 1];
                move_entry(next, position);
                position = next;
            }
            return 1;
        }

        if (depth < chain_depth && movable(bound) && (down ? bound > limit : bound < limit)) {
            stack[depth - 1] = candidate;
            candidate = bound;
            limit = bound;
            continue;
        }

        TALLY(chains_failed, 1);
        TALLY(candidates_failed, depth);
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
    bank_count = banks > BANKS_MAX ? BANKS_MAX : banks;
    rows_per_bank = rows;
    if (bank_count * rows_per_bank > DNB_PM_MAX_ROWS) rows_per_bank = DNB_PM_MAX_ROWS / bank_count;
    chain_depth = depth < 1 ? 1 : depth;
    command_rule = NONE;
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
void dnb_pm_begin(int binding, int rule_id, int version, int priority, int entries)
{
    uint64_t shares;

    profile_map(binding);
    command_rule = rule_id;
    command_version = version;
    command_priority = priority;
    command_written = 0;
    command_moves = 0;
    memset(overlap_rows, 0, sizeof(overlap_rows));
    memset(moved_rows, 0, sizeof(moved_rows));

    shares = (uint64_t)used_positions() + (uint64_t)(entries < 1 ? 1 : entries);
    command_scale = ((uint64_t)profile_size << 16) / shares;
}

int dnb_pm_place(const svBitVecVal *value, const svBitVecVal *mask)
{
    uint32_t entry_value[DNB_PM_ENTRY_WORDS];
    uint32_t entry_mask[DNB_PM_ENTRY_WORDS];
    search_t found;
    int word;

    for (word = 0; word < DNB_PM_ENTRY_WORDS; word++) {
        entry_value[word] = (uint32_t)value[word];
        entry_mask[word] = (uint32_t)mask[word];
    }
    if (profile_size == 0) return DNB_PM_NO_SLOT;

    found = overlap_search(entry_value, entry_mask, command_priority, command_rule, 1, NONE);

    /* A chain that found room can still leave the window without a free
     * position when P and F interleave, so the window is looked at again
     * and chains tried again until one fails. Every pass moves an entry
     * into MV, so the loop ends. */
    for (;;) {
        int high = NONE;
        int low = profile_size;
        int position;
        int destination;
        int down_first;
        int down_distance = INT_MAX;
        int up_distance = INT_MAX;
        int done;

        for (position = 0; position < profile_size; position++) {
            if (in_precede[position]) high = position;
            if (in_follow[position] && low == profile_size) low = position;
        }

        destination = entry_destination(high, low, found.rank + command_written);
        if (destination != NONE) {
            row_write(position_row[destination], DNB_PM_PENDING, command_rule, command_version,
                      command_priority, entry_value, entry_mask);
            command_written++;
            TALLY(writes, 1);
            return DNB_PM_PLACED;
        }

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
        if (policy.sides == DNB_PM_SIDE_DOWN || policy.placement == DNB_PM_MIDDLE) down_first = 1;
#endif

        done = 0;
        if (down_first) {
            if (low < profile_size && movable(low)) done = run_chain(1, low, low > high ? low : high);
            if (!done && high != NONE && movable(high)) done = run_chain(0, high, high < low ? high : low);
        } else {
            if (high != NONE && movable(high)) done = run_chain(0, high, high < low ? high : low);
            if (!done && low < profile_size && movable(low)) done = run_chain(1, low, low > high ? low : high);
        }
        if (!done) return DNB_PM_NO_SLOT;
        TALLY(window_passes, 1);
    }
}

int dnb_pm_moves(void)
{
    return command_moves;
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
    int saved_row[DNB_PM_MAX_ROWS];
    int count;

    /* The command's profile map is kept across the count */
    memcpy(saved_position, position_row, sizeof(saved_position));
    memcpy(saved_row, row_position, sizeof(saved_row));
    profile_map(binding);
    count = profile_size - used_positions();
    profile_binding = saved_binding;
    profile_size = saved_size;
    profile_words = saved_words;
    memcpy(position_row, saved_position, sizeof(saved_position));
    memcpy(row_position, saved_row, sizeof(saved_row));
    return count;
}

/* =============================================================================
 * Sweep build
 * ============================================================================= */
#ifdef DNB_PLACE_STANDALONE
void dnb_pm_policy(const dnb_pm_policy_t *chosen)
{
    policy = *chosen;
}

void dnb_pm_depth(int depth)
{
    chain_depth = depth < 1 ? 1 : depth;
}

void dnb_pm_tally(dnb_pm_tally_t *out, int clear)
{
    *out = tally;
    if (clear) memset(&tally, 0, sizeof(tally));
}
#endif

/* =============================================================================
 * dnb_place_sweep.c : placement policy sweep and model self-checks
 * ============================================================================= */

#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dnb_place.h"

/* =============================================================================
 * Key layout and sizes
 * ============================================================================= */
#define WORDS          DNB_PM_ENTRY_WORDS
#define RULE_IDS       2048    /* the fills use more IDs than the array has positions */
#define ID_SPACE       1024
#define MAX_ENTRIES    900
#define LAYER_SLOTS    64

#define PROFILE_IPV4   0
#define PROFILE_IPV6   1
#define PROFILE_EGRESS 2

/* IPv4 and egress keys */
#define K4_SRC_ADDR    1
#define K4_DST_ADDR    33
#define K4_SRC_PORT    65
#define K4_DST_PORT    81
#define K4_PROTO       97
#define K4_SRC_CODE0   105
#define K4_SRC_CODE1   112
#define K4_DST_CODE0   119
#define K4_DST_CODE1   126
#define K4_TCP_FLAGS   133
#define K4_FRAG        139
#define K4_PORT_ID     141
#define K4_VLAN_ID     145
#define K4_VLAN_PRI    157
#define KE_IP_VERSION  157

/* IPv6 key */
#define K6_SRC_ADDR    1
#define K6_DST_ADDR    129
#define K6_SRC_PORT    257
#define K6_DST_PORT    273
#define K6_NEXT_HDR    289
#define K6_SRC_CODE0   297
#define K6_DST_CODE0   304
#define K6_PORT_ID     311
#define K6_SYN         315
#define K6_ACK         316
#define K6_RST         317
#define K6_FRAG        318

/* TCP flag bits of the 6-bit field */
#define TCP_SYN        1
#define TCP_RST        2
#define TCP_ACK        4

/* Outcomes of a command */
#define CMD_OK         0
#define CMD_NO_SLOT    1
#define CMD_TABLE_FULL 2

/* Occupancy target of the traffic workload, 90% of 1,024 */
#define TRAFFIC_FREE   102

/* =============================================================================
 * Random numbers
 * ============================================================================= */
static uint64_t random_state;

static void random_seed(uint64_t seed)
{
    random_state = seed * 0x9e3779b97f4a7c15ull + 0x2545f4914f6cdd1dull;
}

static uint32_t random_word(void)
{
    uint64_t z;
    random_state += 0x9e3779b97f4a7c15ull;
    z = random_state;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return (uint32_t)((z ^ (z >> 31)) >> 32);
}

static int pick(int n)
{
    return (int)(random_word() % (uint32_t)n);
}

static int chance(int percent)
{
    return pick(100) < percent;
}

/* =============================================================================
 * Rules
 * ============================================================================= */
typedef struct {
    int      profile;
    int      priority;
    int      rule_id;
    int      version;
    uint32_t src_addr[4];
    int      src_len;
    uint32_t dst_addr[4];
    int      dst_len;
    int      port_lo[2];
    int      port_hi[2];
    int      layer[2];
    int      code[2];
    int      proto_value;
    int      proto_mask;
    int      flags_value;
    int      flags_mask;
    int      frag_value;
    int      frag_mask;
    int      port_value;
    int      port_mask;
    int      vlan_value;
    int      vlan_mask;
    int      pri_value;
    int      pri_mask;
    int      ipver_value;
    int      ipver_mask;
} rule_t;

typedef struct {
    uint32_t value[WORDS];
    uint32_t mask[WORDS];
} entry_t;

/* Pools of one stimulus object */
static uint32_t addr_pool[8][4];
static int      port_pool[8];
static int      proto_pool[4];

static void pools_draw(void)
{
    int i;
    int word;
    static const int ports[6] = {22, 53, 80, 443, 1024, 8080};
    for (i = 0; i < 8; i++)
        for (word = 0; word < 4; word++) addr_pool[i][word] = random_word();
    for (i = 0; i < 6; i++) port_pool[i] = ports[i];
    port_pool[6] = (int)(random_word() & 0xffff);
    port_pool[7] = (int)(random_word() & 0xffff);
    proto_pool[0] = 6;
    proto_pool[1] = 17;
    proto_pool[2] = 1;
    proto_pool[3] = (int)(random_word() & 0xff);
}

static rule_t rule_any(int profile, int priority, int rule_id, int version)
{
    rule_t r;
    memset(&r, 0, sizeof(r));
    r.profile = profile;
    r.priority = priority;
    r.rule_id = rule_id;
    r.version = version;
    r.port_lo[0] = r.port_lo[1] = 0;
    r.port_hi[0] = r.port_hi[1] = 0xffff;
    r.layer[0] = r.layer[1] = -1;
    r.proto_mask = 0xff;
    r.flags_mask = 0x3f;
    r.frag_mask = 0x3;
    r.port_mask = 0xf;
    r.vlan_mask = 0xfff;
    r.pri_mask = 0x7;
    r.ipver_mask = 1;
    return r;
}

static void random_range(int *lo, int *hi)
{
    int span;
    int base;
    switch (pick(6)) {
    case 0: span = 1 + pick(8); break;
    case 1: span = 1 + pick(64); break;
    case 2: span = 1 + pick(1024); break;
    case 3: span = 1 + pick(16384); break;
    case 4: span = 1 + pick(65535); break;
    default: span = 2 + pick(300); break;
    }
    base = pick(65536 - span + 1);
    *lo = base;
    *hi = base + span - 1;
    if (chance(10)) {
        *lo = 1024;
        *hi = 0xffff;
    }
}

static void random_port_field(int any_percent, int *lo, int *hi)
{
    int p = pick(100);
    if (p < any_percent) {
        *lo = 0;
        *hi = 0xffff;
    } else if (p < any_percent + (100 - any_percent) / 3) {
        *lo = port_pool[pick(8)];
        *hi = *lo;
    } else {
        random_range(lo, hi);
    }
}

static int random_prefix_length(int profile)
{
    static const int six[5] = {32, 48, 64, 96, 128};
    static const int four[4] = {8, 16, 24, 32};
    int choice = pick(6);
    if (profile == PROFILE_IPV6) return choice < 5 ? six[choice] : 1 + pick(128);
    return choice < 4 ? four[choice] : 1 + pick(32);
}

static void pool_address(int profile, uint32_t *addr)
{
    int index = pick(8);
    memcpy(addr, addr_pool[index], 4 * sizeof(uint32_t));
    if (profile != PROFILE_IPV6) addr[1] = addr[2] = addr[3] = 0;
}

static rule_t random_rule(int profile, int priority, int rule_id)
{
    rule_t r = rule_any(profile, priority, rule_id, (int)(random_word() & 1));
    if (chance(60)) {
        pool_address(profile, r.src_addr);
        r.src_len = random_prefix_length(profile);
    }
    if (chance(60)) {
        pool_address(profile, r.dst_addr);
        r.dst_len = random_prefix_length(profile);
    }
    random_port_field(45, &r.port_lo[0], &r.port_hi[0]);
    random_port_field(40, &r.port_lo[1], &r.port_hi[1]);
    if (chance(50)) {
        r.proto_value = proto_pool[pick(4)];
        r.proto_mask = chance(85) ? 0 : (int)(random_word() & 0xff);
    }
    if (chance(20)) {
        r.flags_value = (int)(random_word() & 0x3f);
        r.flags_mask = (int)((random_word() | random_word()) & 0x3f);
    }
    if (chance(10)) {
        r.frag_value = (int)(random_word() & 3);
        r.frag_mask = (int)(random_word() & 3);
    }
    if (chance(15)) {
        r.port_value = (int)(random_word() & 0xf);
        r.port_mask = chance(70) ? 0 : (int)(random_word() & 0xf);
    }
    if (chance(15)) {
        r.vlan_value = (int)(random_word() & 0xfff);
        r.vlan_mask = chance(60) ? 0 : 0xf;
    }
    if (chance(10)) {
        r.pri_value = (int)(random_word() & 7);
        r.pri_mask = 0;
    }
    if (profile == PROFILE_EGRESS && chance(30)) {
        r.ipver_value = (int)(random_word() & 1);
        r.ipver_mask = 0;
        if (r.ipver_value) {
            r.src_len = 0;
            r.dst_len = 0;
        }
    }
    return r;
}

/* Single-range rule of the traffic test */
static rule_t single_range_rule(int rule_id)
{
    rule_t r = random_rule(PROFILE_IPV4, pick(1000), rule_id);
    r.port_lo[0] = 0;
    r.port_hi[0] = 0xffff;
    do random_range(&r.port_lo[1], &r.port_hi[1]);
    while (r.port_lo[1] == 0 && r.port_hi[1] == 0xffff);
    return r;
}

/* =============================================================================
 * Prefixes and entries
 * ============================================================================= */
/* Minimal prefix cover of [lo, hi] on 16 bits, in ascending order */
static int range_prefixes(int lo, int hi, int *value, int *mask)
{
    int count = 0;
    long low = lo;
    while (low <= hi) {
        int size = 1;
        while (size < 65536 && (low & (2 * size - 1)) == 0 && low + 2 * size - 1 <= hi) size *= 2;
        value[count] = (int)low;
        mask[count] = size - 1;
        count++;
        low += size;
    }
    return count;
}

static int field_count(const rule_t *r, int field)
{
    int value[32];
    int mask[32];
    if (r->layer[field] >= 0) return 1;
    return range_prefixes(r->port_lo[field], r->port_hi[field], value, mask);
}

static int rule_expansion(const rule_t *r)
{
    return field_count(r, 0) * field_count(r, 1);
}

static void put_bits(uint32_t *vector, int lsb, int width, uint32_t bits)
{
    int i;
    for (i = 0; i < width; i++) {
        int bit = lsb + i;
        uint32_t one = 1u << (bit % 32);
        if ((bits >> i) & 1u) vector[bit / 32] |= one;
        else vector[bit / 32] &= ~one;
    }
}

/* Field with value and don't-care mask, the value cleared where don't-care */
static void put_field(entry_t *e, int lsb, int width, uint32_t value, uint32_t mask)
{
    put_bits(e->value, lsb, width, value & ~mask);
    put_bits(e->mask, lsb, width, mask);
}

static void put_address(entry_t *e, int lsb, int width, const uint32_t *addr, int length)
{
    int word;
    for (word = 0; word < width / 32; word++) {
        int low_bit = word * 32;
        uint32_t mask;
        int cared = length - (width - low_bit - 32);
        if (cared <= 0) mask = 0xffffffffu;
        else if (cared >= 32) mask = 0;
        else mask = (1u << (32 - cared)) - 1u;
        put_field(e, lsb + low_bit, 32, addr[word], mask);
    }
}

static entry_t build_entry(const rule_t *r, int sp_value, int sp_mask, int dp_value, int dp_mask)
{
    entry_t e;
    int i;
    memset(&e, 0, sizeof(e));
    if (r->profile == PROFILE_IPV6) {
        for (i = 0; i < WORDS; i++) e.mask[i] = 0xffffffffu;
        put_address(&e, K6_SRC_ADDR, 128, r->src_addr, r->src_len);
        put_address(&e, K6_DST_ADDR, 128, r->dst_addr, r->dst_len);
        if (r->layer[0] >= 0) put_field(&e, K6_SRC_CODE0, 7, (uint32_t)r->code[0], 0);
        else put_field(&e, K6_SRC_PORT, 16, (uint32_t)sp_value, (uint32_t)sp_mask);
        if (r->layer[1] >= 0) put_field(&e, K6_DST_CODE0, 7, (uint32_t)r->code[1], 0);
        else put_field(&e, K6_DST_PORT, 16, (uint32_t)dp_value, (uint32_t)dp_mask);
        put_field(&e, K6_NEXT_HDR, 8, (uint32_t)r->proto_value, (uint32_t)r->proto_mask);
        put_field(&e, K6_PORT_ID, 4, (uint32_t)r->port_value, (uint32_t)r->port_mask);
        put_field(&e, K6_SYN, 1, (uint32_t)(r->flags_value >> TCP_SYN), (uint32_t)(r->flags_mask >> TCP_SYN) & 1u);
        put_field(&e, K6_ACK, 1, (uint32_t)(r->flags_value >> TCP_ACK), (uint32_t)(r->flags_mask >> TCP_ACK) & 1u);
        put_field(&e, K6_RST, 1, (uint32_t)(r->flags_value >> TCP_RST), (uint32_t)(r->flags_mask >> TCP_RST) & 1u);
        put_field(&e, K6_FRAG, 2, (uint32_t)r->frag_value, (uint32_t)r->frag_mask);
        return e;
    }

    for (i = 0; i < WORDS / 2; i++) e.mask[i] = 0xffffffffu;
    put_address(&e, K4_SRC_ADDR, 32, r->src_addr, r->src_len);
    put_address(&e, K4_DST_ADDR, 32, r->dst_addr, r->dst_len);
    if (r->layer[0] >= 0) put_field(&e, r->layer[0] ? K4_SRC_CODE1 : K4_SRC_CODE0, 7, (uint32_t)r->code[0], 0);
    else put_field(&e, K4_SRC_PORT, 16, (uint32_t)sp_value, (uint32_t)sp_mask);
    if (r->layer[1] >= 0) put_field(&e, r->layer[1] ? K4_DST_CODE1 : K4_DST_CODE0, 7, (uint32_t)r->code[1], 0);
    else put_field(&e, K4_DST_PORT, 16, (uint32_t)dp_value, (uint32_t)dp_mask);
    put_field(&e, K4_PROTO, 8, (uint32_t)r->proto_value, (uint32_t)r->proto_mask);
    put_field(&e, K4_TCP_FLAGS, 6, (uint32_t)r->flags_value, (uint32_t)r->flags_mask);
    put_field(&e, K4_FRAG, 2, (uint32_t)r->frag_value, (uint32_t)r->frag_mask);
    put_field(&e, K4_PORT_ID, 4, (uint32_t)r->port_value, (uint32_t)r->port_mask);
    put_field(&e, K4_VLAN_ID, 12, (uint32_t)r->vlan_value, (uint32_t)r->vlan_mask);
    if (r->profile == PROFILE_IPV4) put_field(&e, K4_VLAN_PRI, 3, (uint32_t)r->pri_value, (uint32_t)r->pri_mask);
    else put_field(&e, KE_IP_VERSION, 1, (uint32_t)r->ipver_value, (uint32_t)r->ipver_mask);
    return e;
}

/* Every entry of a rule, source prefixes outer, destination inner */
static int rule_entries(const rule_t *r, entry_t *entries)
{
    int sv[32];
    int sm[32];
    int dv[32];
    int dm[32];
    int sn;
    int dn;
    int i;
    int j;
    int count = 0;
    if (r->layer[0] >= 0) {
        sn = 1;
        sv[0] = 0;
        sm[0] = 0xffff;
    } else {
        sn = range_prefixes(r->port_lo[0], r->port_hi[0], sv, sm);
    }
    if (r->layer[1] >= 0) {
        dn = 1;
        dv[0] = 0;
        dm[0] = 0xffff;
    } else {
        dn = range_prefixes(r->port_lo[1], r->port_hi[1], dv, dm);
    }
    for (i = 0; i < sn; i++)
        for (j = 0; j < dn; j++) entries[count++] = build_entry(r, sv[i], sm[i], dv[j], dm[j]);
    return count;
}

/* =============================================================================
 * Table and checks
 * ============================================================================= */
static int table_banks;
static int table_rows;
static int table_binding[8];
static int check_failures;

static rule_t live_rules[RULE_IDS];
static int    live[RULE_IDS];
static int    live_entries[RULE_IDS];

#define CHECK(condition, ...)                                         \
    do {                                                              \
        if (!(condition)) {                                           \
            check_failures++;                                         \
            if (check_failures <= 20) {                               \
                printf("CHECK FAILED: " __VA_ARGS__);                 \
                printf("\n");                                         \
            }                                                         \
        }                                                             \
    } while (0)

static int binding_of(int profile)
{
    return profile == PROFILE_IPV4 ? DNB_PM_IPV4 : profile == PROFILE_IPV6 ? DNB_PM_IPV6 : DNB_PM_EGRESS;
}

static void table_init(int banks, int rows, int depth, const int *binding)
{
    int bank;
    table_banks = banks;
    table_rows = rows;
    dnb_pm_init(banks, rows, depth);
    for (bank = 0; bank < banks; bank++) {
        table_binding[bank] = binding[bank];
        dnb_pm_bind(bank, binding[bank]);
    }
    memset(live, 0, sizeof(live));
}

/* Rows of the positions of a binding, found here from the bank map */
static int profile_rows(int binding, int *rows)
{
    int bank;
    int index;
    int count = 0;
    for (bank = 0; bank < table_banks; bank++) {
        if (table_binding[bank] != binding) continue;
        if (binding == DNB_PM_IPV6 &&
            (bank % 2 != 0 || bank + 1 >= table_banks || table_binding[bank + 1] != DNB_PM_IPV6))
            continue;
        for (index = 0; index < table_rows; index++) rows[count++] = bank * table_rows + index;
    }
    return count;
}

static int overlap(const uint32_t *value_a, const uint32_t *mask_a, const uint32_t *value_b,
                   const uint32_t *mask_b, int words)
{
    int word;
    for (word = 0; word < words; word++)
        if ((value_a[word] ^ value_b[word]) & ~mask_a[word] & ~mask_b[word]) return 0;
    return 1;
}

static int precedes(int priority_a, int rule_a, int priority_b, int rule_b)
{
    if (priority_a != priority_b) return priority_a < priority_b;
    return rule_a < rule_b;
}

/* Overlapping entries of other rules in position order, every row of a
 * live rule VALID and counted, no other row in use */
static void table_check(const char *where)
{
    static const int bindings[3] = {DNB_PM_IPV4, DNB_PM_IPV6, DNB_PM_EGRESS};
    static int rows[DNB_PM_MAX_ROWS];
    static uint32_t value[DNB_PM_MAX_ROWS][WORDS];
    static uint32_t mask[DNB_PM_MAX_ROWS][WORDS];
    static int priority[DNB_PM_MAX_ROWS];
    static int rule[DNB_PM_MAX_ROWS];
    int counted[RULE_IDS];
    int b;
    int id;
    int row;

    memset(counted, 0, sizeof(counted));
    for (row = 0; row < table_banks * table_rows; row++) {
        int rule_id;
        int version;
        int state = dnb_pm_row(row, &rule_id, &version);
        if (state == DNB_PM_FREE) continue;
        CHECK(state == DNB_PM_VALID, "%s: row %d PENDING outside a command", where, row);
        CHECK(rule_id >= 0 && rule_id < RULE_IDS && live[rule_id], "%s: row %d of rule %d, not live",
              where, row, rule_id);
        if (rule_id >= 0 && rule_id < RULE_IDS) {
            CHECK(version == live_rules[rule_id].version, "%s: row %d of rule %d version %d, live %d",
                  where, row, rule_id, version, live_rules[rule_id].version);
            counted[rule_id]++;
        }
    }
    for (id = 0; id < RULE_IDS; id++) {
        int rows_expected = live[id] ? live_entries[id] : 0;
        if (live[id] && live_rules[id].profile == PROFILE_IPV6) rows_expected *= 2;
        CHECK(counted[id] == rows_expected, "%s: rule %d holds %d rows, expected %d", where, id,
              counted[id], rows_expected);
    }

    for (b = 0; b < 3; b++) {
        int count = profile_rows(bindings[b], rows);
        int words = bindings[b] == DNB_PM_IPV6 ? WORDS : WORDS / 2;
        int used = 0;
        int i;
        int j;
        for (i = 0; i < count; i++) {
            int version;
            if (dnb_pm_entry(rows[i], value[used], mask[used], &priority[used]) == DNB_PM_FREE) continue;
            dnb_pm_row(rows[i], &rule[used], &version);
            used++;
        }
        for (i = 0; i < used; i++)
            for (j = i + 1; j < used; j++) {
                if (rule[i] == rule[j]) continue;
                if (!overlap(value[i], mask[i], value[j], mask[j], words)) continue;
                CHECK(precedes(priority[i], rule[i], priority[j], rule[j]),
                      "%s: rule %d (priority %d) sits before overlapping rule %d (priority %d)", where,
                      rule[i], priority[i], rule[j], priority[j]);
            }
    }
}

/* Entries of other rules that the rule overlaps */
static int overlapped_entries(const rule_t *r, const entry_t *entries, int count)
{
    static int rows[DNB_PM_MAX_ROWS];
    int binding = binding_of(r->profile);
    int total = profile_rows(binding, rows);
    int words = binding == DNB_PM_IPV6 ? WORDS : WORDS / 2;
    int overlapped = 0;
    int i;
    int k;
    for (i = 0; i < total; i++) {
        uint32_t value[WORDS];
        uint32_t mask[WORDS];
        int priority;
        int rule_id;
        int version;
        if (dnb_pm_entry(rows[i], value, mask, &priority) == DNB_PM_FREE) continue;
        dnb_pm_row(rows[i], &rule_id, &version);
        if (rule_id == r->rule_id) continue;
        for (k = 0; k < count; k++)
            if (overlap(value, mask, entries[k].value, entries[k].mask, words)) {
                overlapped++;
                break;
            }
    }
    return overlapped;
}

/* =============================================================================
 * Commands
 * ============================================================================= */
typedef struct {
    int64_t inserts;
    int64_t ok;
    int64_t no_slot;
    int64_t table_full;
    int64_t moves;
    int64_t slots;
    int64_t retires;
    int64_t chains;
    int64_t chain_candidates;
    int64_t chain_longest;
    int64_t window_passes;
    int64_t failed_end;
    int64_t failed_blocked;
    int64_t failed_inner;
    int64_t failed_depth;
    int64_t failed_budget;
    int64_t no_start;
    int64_t budget_stop;
    int64_t crossed;
    int64_t failed_slots;
} count_t;

static entry_t command_entries[MAX_ENTRIES];

/* Slots of a refused command, and the searches of failed chains in a
 * command that completed, are also counted as failed slots */
static void tally_into(count_t *count, int broadcasts, int refused)
{
    dnb_pm_tally_t t;
    dnb_pm_tally(&t, 1);
    count->slots += t.searches + t.writes + t.moves + broadcasts;
    count->failed_slots += refused ? t.searches + t.writes + t.moves + broadcasts : t.candidates_failed;
    count->chains += t.chains_found;
    count->chain_candidates += t.candidates_found;
    if (t.chain_longest > count->chain_longest) count->chain_longest = t.chain_longest;
    count->window_passes += t.window_passes;
    count->failed_end += t.failed_end;
    count->failed_blocked += t.failed_blocked;
    count->failed_inner += t.failed_inner;
    count->failed_depth += t.failed_depth;
    count->failed_budget += t.failed_budget;
    count->no_start += t.no_start;
    count->budget_stop += t.budget_stop;
    count->crossed += t.crossed;
}

static int position_free(int binding, int row)
{
    int rule_id;
    int version;
    if (dnb_pm_row(row, &rule_id, &version) != DNB_PM_FREE) return 0;
    if (binding == DNB_PM_IPV6 && dnb_pm_row(row + table_rows, &rule_id, &version) != DNB_PM_FREE) return 0;
    return 1;
}

/* Whether the window of an entry, found here from the rows, holds a free
 * position (guarantee 1 then asks for a placement without a move) */
static int window_has_free(const rule_t *r, const entry_t *e)
{
    static int rows[DNB_PM_MAX_ROWS];
    int binding = binding_of(r->profile);
    int total = profile_rows(binding, rows);
    int words = binding == DNB_PM_IPV6 ? WORDS : WORDS / 2;
    int high = -1;
    int low = total;
    int i;
    for (i = 0; i < total; i++) {
        uint32_t value[WORDS];
        uint32_t mask[WORDS];
        int priority;
        int rule_id;
        int version;
        if (position_free(binding, rows[i])) continue;
        dnb_pm_entry(rows[i], value, mask, &priority);
        dnb_pm_row(rows[i], &rule_id, &version);
        if (rule_id == r->rule_id || !overlap(value, mask, e->value, e->mask, words)) continue;
        if (precedes(priority, rule_id, r->priority, r->rule_id)) high = i;
        else if (low == total) low = i;
    }
    for (i = high + 1; i < low; i++)
        if (position_free(binding, rows[i])) return 1;
    return 0;
}

/* Places the entries of a rule under its version. phase below zero leaves
 * the phase bit as built, otherwise the entries are pinned to it.
 * overlapped gathers the entries that the command's rules overlapped when
 * they were searched, which bounds M. */
static int place_entries(const rule_t *r, const entry_t *entries, int count, int phase, int *overlapped)
{
    int i;
    int binding = binding_of(r->profile);

    *overlapped += overlapped_entries(r, entries, count);
    dnb_pm_begin(binding, r->rule_id, r->version, r->priority, count);
    for (i = 0; i < count; i++) {
        entry_t e = entries[i];
        if (phase >= 0) {
            put_bits(e.value, 0, 1, (uint32_t)phase);
            put_bits(e.mask, 0, 1, 0);
        }
        int room = window_has_free(r, &e);
        int moves_before = dnb_pm_moves();
        int placed = dnb_pm_place(e.value, e.mask) == DNB_PM_PLACED;
        CHECK(!room || (placed && dnb_pm_moves() == moves_before),
              "rule %d entry %d had a free position in its window but was %s", r->rule_id, i,
              placed ? "placed with moves" : "refused");
        if (!placed) {
            CHECK(dnb_pm_command_moves() <= *overlapped,
                  "rule %d: the command made %d moves over %d overlapped entries", r->rule_id,
                  dnb_pm_command_moves(), *overlapped);
            return CMD_NO_SLOT;
        }
    }
    CHECK(dnb_pm_command_moves() <= *overlapped, "rule %d: the command made %d moves over %d overlapped entries",
          r->rule_id, dnb_pm_command_moves(), *overlapped);
    return CMD_OK;
}

/* Search pass of a re-encode over the new entries of one listed rule,
 * pinned to phase like the placements that follow */
static void scan_entries(const rule_t *r, const entry_t *entries, int count, int phase, int *overlapped)
{
    int i;

    *overlapped += overlapped_entries(r, entries, count);
    dnb_pm_begin(binding_of(r->profile), r->rule_id, r->version, r->priority, count);
    for (i = 0; i < count; i++) {
        entry_t e = entries[i];
        put_bits(e.value, 0, 1, (uint32_t)phase);
        put_bits(e.mask, 0, 1, 0);
        dnb_pm_scan(e.value, e.mask);
    }
}

static int rule_insert(rule_t *r, count_t *count)
{
    int entries = rule_entries(r, command_entries);
    int outcome;
    int rows_left;
    int row;
    int overlapped = 0;

    count->inserts++;
    if (entries > dnb_pm_free(binding_of(r->profile))) {
        count->table_full++;
        return CMD_TABLE_FULL;
    }
    dnb_pm_command();
    outcome = place_entries(r, command_entries, entries, -1, &overlapped);
    count->moves += dnb_pm_moves();
    if (outcome == CMD_NO_SLOT) {
        dnb_pm_retire(r->rule_id, r->version);
        tally_into(count, 1, 1);
        count->no_slot++;
        rows_left = 0;
        for (row = 0; row < table_banks * table_rows; row++) {
            int rule_id;
            int version;
            if (dnb_pm_row(row, &rule_id, &version) != DNB_PM_FREE && rule_id == r->rule_id) rows_left++;
        }
        CHECK(rows_left == 0, "NO_SLOT of rule %d left %d rows", r->rule_id, rows_left);
        return CMD_NO_SLOT;
    }
    dnb_pm_commit(r->rule_id, r->version);
    tally_into(count, 1, 0);
    count->ok++;
    live_rules[r->rule_id] = *r;
    live[r->rule_id] = 1;
    live_entries[r->rule_id] = entries;
    return CMD_OK;
}

static void rule_delete(int rule_id, count_t *count)
{
    dnb_pm_retire(rule_id, live_rules[rule_id].version);
    live[rule_id] = 0;
    count->retires++;
    count->slots++;
}

static int free_rule_id(void)
{
    int id;
    int tries;
    for (tries = 0; tries < 4096; tries++) {
        id = pick(ID_SPACE);
        if (!live[id]) return id;
    }
    for (id = 0; id < ID_SPACE; id++)
        if (!live[id]) return id;
    return -1;
}

/* =============================================================================
 * Policies
 * ============================================================================= */
typedef struct {
    const char *name;
    int         target;
    int         move;
    int         unwind;
    int         gather;
    int         depth;
    int         chain;
    int         again;
} policy_t;

#define T_RANK   DNB_PM_TARGET_RANK
#define T_SHAPE  DNB_PM_TARGET_SHAPE
#define T_OPEN   DNB_PM_TARGET_OPEN
#define T_MIDDLE DNB_PM_TARGET_MIDDLE
#define M_RANK   DNB_PM_MOVE_RANK
#define M_SHAPE  DNB_PM_MOVE_SHAPE
#define M_FAR    DNB_PM_MOVE_FAR
#define U_FREED  DNB_PM_UNWIND_FREED
#define U_FAR    DNB_PM_UNWIND_FAR

#define T_SOFT   DNB_PM_TARGET_SOFT
#define T_SKEW   DNB_PM_TARGET_SKEW
#define T_LEAN   DNB_PM_TARGET_LEAN
#define T_ENDS   DNB_PM_TARGET_ENDS
#define T_LONE   DNB_PM_TARGET_LONE
#define C_OV     DNB_PM_CHAIN_OVERLAP
#define C_BOUND  DNB_PM_CHAIN_BOUND

static const policy_t policies[] = {
    {"A rules",          T_RANK,   M_RANK,  U_FREED, 0, 32, C_OV,    0},
    {"B shape",          T_SHAPE,  M_SHAPE, U_FREED, 0, 32, C_OV,    0},
    {"C far",            T_RANK,   M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"D shape far",      T_SHAPE,  M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"E1 C gather",      T_RANK,   M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E2 D gather",      T_SHAPE,  M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E3 soft far",      T_SOFT,   M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"E4 soft gather",   T_SOFT,   M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E5 soft shape",    T_SOFT,   M_SHAPE, U_FREED, 0, 32, C_OV,    0},
    {"E6 skew far",      T_SKEW,   M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"E7 skew shape",    T_SKEW,   M_SHAPE, U_FREED, 0, 32, C_OV,    0},
    {"E8 skew gather",   T_SKEW,   M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E7 depth 64",      T_SKEW,   M_SHAPE, U_FREED, 0, 64, C_OV,    0},
    {"E9 lean shape",    T_LEAN,   M_SHAPE, U_FREED, 0, 32, C_OV,    0},
    {"E10 lean far",     T_LEAN,   M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"E11 lean gather",  T_LEAN,   M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E12 ends shape",   T_ENDS,   M_SHAPE, U_FREED, 0, 32, C_OV,    0},
    {"E13 ends far",     T_ENDS,   M_FAR,   U_FREED, 0, 32, C_OV,    0},
    {"E14 ends gather",  T_ENDS,   M_FAR,   U_FAR,   1, 32, C_OV,    0},
    {"E13 depth 64",     T_ENDS,   M_FAR,   U_FREED, 0, 64, C_OV,    0},
    {"earlier, depth 8", T_MIDDLE, M_FAR,   U_FREED, 0, 8,  C_OV,    0},
    {"F1 bound once",    T_ENDS,   M_FAR,   U_FREED, 0, 32, C_BOUND, 0},
    {"F2 bound again",   T_ENDS,   M_FAR,   U_FREED, 0, 32, C_BOUND, 1},
    {"F3 again d64",     T_ENDS,   M_FAR,   U_FREED, 0, 64, C_BOUND, 1},
    {"N1 A bound",       T_RANK,   M_RANK,  U_FREED, 0, 32, C_BOUND, 1},
    {"N2 B bound",       T_SHAPE,  M_SHAPE, U_FREED, 0, 32, C_BOUND, 1},
    {"N3 C bound",       T_RANK,   M_FAR,   U_FREED, 0, 32, C_BOUND, 1},
    {"N4 D bound",       T_SHAPE,  M_FAR,   U_FREED, 0, 32, C_BOUND, 1},
    {"N5 E6 bound",      T_SKEW,   M_FAR,   U_FREED, 0, 32, C_BOUND, 1},
    {"N6 E7 bound",      T_SKEW,   M_SHAPE, U_FREED, 0, 32, C_BOUND, 1},
    {"N7 E12 bound",     T_ENDS,   M_SHAPE, U_FREED, 0, 32, C_BOUND, 1},
    {"N8 earlier bound", T_MIDDLE, M_FAR,   U_FREED, 0, 8,  C_BOUND, 1},
    {"N9 ends lone",     T_LONE,   M_FAR,   U_FREED, 0, 32, C_BOUND, 1},
};
#define POLICIES ((int)(sizeof(policies) / sizeof(policies[0])))

static const policy_t *active_policy;

static void policy_apply(const policy_t *p)
{
    dnb_pm_policy_t chosen;
    dnb_pm_tally_t clear;
    chosen.target = p->target;
    chosen.move = p->move;
    chosen.unwind = p->unwind;
    chosen.gather = p->gather;
    chosen.rounding = DNB_PM_ROUND_CENTRE;
    chosen.sides = DNB_PM_SIDE_NEARER;
    chosen.single_chain = 0;
    chosen.chain = p->chain;
    chosen.move_again = p->again;
    dnb_pm_policy(&chosen);
    dnb_pm_tally(&clear, 1);
    active_policy = p;
}

static void table_setup(int banks, int rows, const int *binding)
{
    table_init(banks, rows, active_policy->depth, binding);
}

/* =============================================================================
 * Workload: traffic
 * ============================================================================= */
typedef struct {
    count_t count;
    int     rounds;
    int     rounds_below;
    int     fill_refused;
} traffic_t;

static void traffic_run(int seed, int rounds, traffic_t *result)
{
    static const int binding[8] = {1, 1, 1, 1, 1, 1, 1, 1};
    count_t fill;
    int round;

    random_seed((uint64_t)seed);
    pools_draw();
    table_setup(8, 128, binding);
    memset(&fill, 0, sizeof(fill));

    /* Fill to 90%, in bulk and then one small rule at a time */
    while (dnb_pm_free(DNB_PM_IPV4) > TRAFFIC_FREE + 24) {
        rule_t r = single_range_rule(free_rule_id());
        if (rule_expansion(&r) > 12) continue;
        rule_insert(&r, &fill);
    }
    while (dnb_pm_free(DNB_PM_IPV4) > TRAFFIC_FREE) {
        rule_t r = single_range_rule(free_rule_id());
        if (rule_expansion(&r) > dnb_pm_free(DNB_PM_IPV4) - TRAFFIC_FREE + 4) continue;
        rule_insert(&r, &fill);
    }
    result->fill_refused += (int)(fill.no_slot + fill.table_full);
    table_check("traffic fill");

    /* Delete one live rule, then insert until back at 90% */
    for (round = 0; round < rounds; round++) {
        int ids[RULE_IDS];
        int count = 0;
        int id;
        int attempts = 0;
        for (id = 0; id < RULE_IDS; id++)
            if (live[id]) ids[count++] = id;
        if (count > 0) rule_delete(ids[pick(count)], &result->count);
        while (dnb_pm_free(DNB_PM_IPV4) > TRAFFIC_FREE && attempts < 200) {
            rule_t r = single_range_rule(free_rule_id());
            rule_insert(&r, &result->count);
            attempts++;
        }
        result->rounds++;
        if (dnb_pm_free(DNB_PM_IPV4) > TRAFFIC_FREE) result->rounds_below++;
        if (round % 25 == 24) table_check("traffic rounds");
    }
    table_check("traffic end");
}

/* =============================================================================
 * Workload: re-encode
 * ============================================================================= */
typedef struct {
    int count;
    int lo[LAYER_SLOTS];
    int hi[LAYER_SLOTS];
} layer_t;

/* Tables of both port fields, two layers each */
typedef struct {
    layer_t layer[2][2];
} tables_t;

/* Budget of a REENCODE */
#define BUDGET_RULE    0     /* cleared at every PLACE */
#define BUDGET_LIST    1     /* one budget, set in list order */
#define BUDGET_SCAN    2     /* one budget, set by a search pass first */
#define BUDGETS        3

static int reencode_budget = BUDGET_LIST;
static const char *budget_names[BUDGETS] = {"per rule", "list", "search"};

typedef struct {
    int     commands;
    int     ok;
    int     no_slot;
    int     table_full;
    int     places;
    int     places_failed;
    int     listed;
    int     failed_by_profile[3];
    int     sparse;             /* dense rounds that began below the least share */
    int     short_lists;        /* rounds without a list of the size asked that fits */
    int     below;              /* commands that began 2 points or more below the occupancy asked */
    int64_t used;               /* positions in use and in all at the start of each command */
    int64_t positions;
    count_t inserts;
    count_t place_count;
    int64_t moves;
} reencode_t;

static tables_t active_tables;
static int      phase;

/* Ascending upper bound, then descending lower bound */
static int range_compare(const void *a, const void *b)
{
    const int *x = (const int *)a;
    const int *y = (const int *)b;
    if (x[1] != y[1]) return x[1] < y[1] ? -1 : 1;
    if (x[0] != y[0]) return x[0] > y[0] ? -1 : 1;
    return 0;
}

/* Greedy maximum set of disjoint ranges for layer 0, then for layer 1 from
 * the ranges left, as the reference model layers them */
static void tables_layer(int field, int (*ranges)[2], int count, tables_t *tables)
{
    int taken[RULE_IDS * 2 + 64];
    int distinct = 0;
    int i;
    int l;
    qsort(ranges, (size_t)count, sizeof(ranges[0]), range_compare);
    for (i = 0; i < count; i++) {
        if (distinct > 0 && ranges[i][0] == ranges[distinct - 1][0] && ranges[i][1] == ranges[distinct - 1][1])
            continue;
        ranges[distinct][0] = ranges[i][0];
        ranges[distinct][1] = ranges[i][1];
        taken[distinct++] = 0;
    }
    for (l = 0; l < 2; l++) {
        layer_t *layer = &tables->layer[field][l];
        int last_hi = -1;
        layer->count = 0;
        for (i = 0; i < distinct && layer->count < LAYER_SLOTS; i++) {
            if (taken[i] || ranges[i][0] <= last_hi) continue;
            taken[i] = 1;
            layer->lo[layer->count] = ranges[i][0];
            layer->hi[layer->count] = ranges[i][1];
            layer->count++;
            last_hi = ranges[i][1];
        }
    }
}

static int tables_find(const tables_t *tables, int field, int lo, int hi, int max_layer, int *layer,
                       int *code)
{
    int l;
    int slot;
    for (l = 0; l <= max_layer; l++)
        for (slot = 0; slot < tables->layer[field][l].count; slot++)
            if (tables->layer[field][l].lo[slot] == lo && tables->layer[field][l].hi[slot] == hi) {
                *layer = l;
                *code = slot + 1;
                return 1;
            }
    return 0;
}

static int max_layer(int profile)
{
    return profile == PROFILE_IPV6 ? 0 : 1;
}

static void field_put(rule_t *r, int field, int lo, int hi, int layer, int code)
{
    r->port_lo[field] = lo;
    r->port_hi[field] = hi;
    r->layer[field] = layer;
    r->code[field] = code;
}

static rule_t reencode_rule(int profile, int rule_id, int entries_max, int coded_percent)
{
    rule_t r;
    int f;
    do {
        r = random_rule(profile, pick(64), rule_id);
        for (f = 0; f < 2; f++) {
            int choice = pick(100);
            field_put(&r, f, 0, 0xffff, -1, 0);
            if (choice < coded_percent) {
                int layer = pick(max_layer(profile) + 1);
                int slots = active_tables.layer[f][layer].count;
                if (slots > 0) {
                    int slot = pick(slots);
                    field_put(&r, f, active_tables.layer[f][layer].lo[slot],
                              active_tables.layer[f][layer].hi[slot], layer, slot + 1);
                }
            } else if (choice < coded_percent + 35) {
                int lo;
                int hi;
                do random_range(&lo, &hi);
                while (lo == 0 && hi == 0xffff);
                field_put(&r, f, lo, hi, -1, 0);
            }
        }
    } while (rule_expansion(&r) > entries_max);
    return r;
}

static rule_t reencode_recode(const tables_t *tables, const rule_t *r, int entries_max)
{
    rule_t next;
    int attempts = 0;
    int f;
    do {
        next = *r;
        for (f = 0; f < 2; f++) {
            int layer;
            int code;
            int found = tables_find(tables, f, r->port_lo[f], r->port_hi[f], max_layer(r->profile),
                                    &layer, &code);
            if (r->layer[f] >= 0) {
                if (found && !chance(25)) field_put(&next, f, r->port_lo[f], r->port_hi[f], layer, code);
                else field_put(&next, f, r->port_lo[f], r->port_hi[f], -1, 0);
            } else if (!(r->port_lo[f] == 0 && r->port_hi[f] == 0xffff)) {
                if (found && chance(40)) {
                    field_put(&next, f, r->port_lo[f], r->port_hi[f], layer, code);
                } else if (chance(20)) {
                    int lo;
                    int hi;
                    do random_range(&lo, &hi);
                    while (lo == 0 && hi == 0xffff);
                    field_put(&next, f, lo, hi, -1, 0);
                }
            }
        }
        attempts++;
    } while (rule_expansion(&next) > entries_max && attempts < 20);

    if (rule_expansion(&next) > entries_max) {
        next = *r;
        for (f = 0; f < 2; f++) {
            int layer;
            int code;
            if (r->layer[f] < 0) continue;
            if (tables_find(tables, f, r->port_lo[f], r->port_hi[f], max_layer(r->profile), &layer, &code))
                field_put(&next, f, r->port_lo[f], r->port_hi[f], layer, code);
            else field_put(&next, f, r->port_lo[f], r->port_hi[f], -1, 0);
        }
    }
    return next;
}

/* A coded field must be listed when its code or layer changes */
static int reencode_required(const tables_t *tables, const rule_t *r)
{
    int f;
    for (f = 0; f < 2; f++) {
        int layer;
        int code;
        if (r->layer[f] < 0) continue;
        if (!tables_find(tables, f, r->port_lo[f], r->port_hi[f], max_layer(r->profile), &layer, &code))
            return 1;
        if (layer != r->layer[f] || code != r->code[f]) return 1;
    }
    return 0;
}

typedef struct {
    tables_t tables;
    int      count;
    int      id[RULE_IDS];
    rule_t   next[RULE_IDS];
} plan_t;

static void reencode_plan(plan_t *plan, int entries_max)
{
    static int ranges[2][RULE_IDS * 2 + 64][2];
    int counts[2] = {0, 0};
    int extra = 6 + pick(10);
    int f;
    int i;
    int id;

    for (f = 0; f < 2; f++)
        for (i = 0; i < extra; i++) {
            random_range(&ranges[f][counts[f]][0], &ranges[f][counts[f]][1]);
            counts[f]++;
        }
    for (id = 0; id < RULE_IDS; id++) {
        if (!live[id]) continue;
        for (f = 0; f < 2; f++) {
            const rule_t *r = &live_rules[id];
            if (r->layer[f] >= 0 ||
                (r->layer[f] < 0 && !(r->port_lo[f] == 0 && r->port_hi[f] == 0xffff) && chance(40))) {
                ranges[f][counts[f]][0] = r->port_lo[f];
                ranges[f][counts[f]][1] = r->port_hi[f];
                counts[f]++;
            }
        }
    }
    for (f = 0; f < 2; f++) tables_layer(f, ranges[f], counts[f], &plan->tables);

    plan->count = 0;
    for (id = 0; id < RULE_IDS; id++) {
        if (!live[id]) continue;
        if (reencode_required(&plan->tables, &live_rules[id]) || chance(30)) plan->id[plan->count++] = id;
    }
    for (i = plan->count - 1; i > 0; i--) {
        int j = pick(i + 1);
        int swap = plan->id[i];
        plan->id[i] = plan->id[j];
        plan->id[j] = swap;
    }
    for (i = 0; i < plan->count; i++) {
        plan->next[i] = reencode_recode(&plan->tables, &live_rules[plan->id[i]], entries_max);
        plan->next[i].version = 1 - live_rules[plan->id[i]].version;
    }
}

static int plan_fits(const plan_t *plan)
{
    int sum[3] = {0, 0, 0};
    int p;
    int i;
    for (i = 0; i < plan->count; i++) sum[plan->next[i].profile] += rule_expansion(&plan->next[i]);
    for (p = 0; p < 3; p++)
        if (sum[p] > dnb_pm_free(binding_of(p))) return 0;
    return 1;
}

/* PLACE of every listed rule, then the flip and both passes, or the
 * rollback of a failed PLACE. The search pass runs before any listed rule
 * is pinned, so it sees the old entries of every listed rule with the
 * phase bit don't-care and no new entry. */
static int reencode_apply(const plan_t *plan, reencode_t *result)
{
    int placed = 0;
    int committed = 0;
    int overlapped = 0;
    int i;

    if (reencode_budget != BUDGET_RULE) dnb_pm_command();
    if (reencode_budget == BUDGET_SCAN)
        for (i = 0; i < plan->count; i++) {
            int entries = rule_entries(&plan->next[i], command_entries);
            scan_entries(&plan->next[i], command_entries, entries, 1 - phase, &overlapped);
        }

    for (i = 0; i < plan->count; i++) {
        const rule_t *old_rule = &live_rules[plan->id[i]];
        const rule_t *new_rule = &plan->next[i];
        int entries = rule_entries(new_rule, command_entries);
        int outcome;

        dnb_pm_pin(old_rule->rule_id, old_rule->version, phase);
        placed++;
        if (reencode_budget == BUDGET_RULE) {
            dnb_pm_command();
            overlapped = 0;
        }
        outcome = place_entries(new_rule, command_entries, entries, 1 - phase, &overlapped);
        result->places++;
        result->moves += dnb_pm_moves();
        if (outcome != CMD_OK) {
            int k;
            result->places_failed++;
            result->failed_by_profile[new_rule->profile]++;
            dnb_pm_retire(new_rule->rule_id, new_rule->version);
            for (k = 0; k < committed; k++) dnb_pm_retire(plan->next[k].rule_id, plan->next[k].version);
            for (k = 0; k < placed; k++) dnb_pm_unpin(live_rules[plan->id[k]].rule_id, live_rules[plan->id[k]].version);
            tally_into(&result->place_count, 0, 1);
            return CMD_NO_SLOT;
        }
        dnb_pm_commit(new_rule->rule_id, new_rule->version);
        committed++;
    }
    tally_into(&result->place_count, 0, 0);

    phase = 1 - phase;
    for (i = 0; i < plan->count; i++) dnb_pm_retire(plan->id[i], live_rules[plan->id[i]].version);
    for (i = 0; i < plan->count; i++) {
        dnb_pm_unpin(plan->id[i], plan->next[i].version);
        live_rules[plan->id[i]] = plan->next[i];
        live_entries[plan->id[i]] = rule_expansion(&plan->next[i]);
    }
    active_tables = plan->tables;
    return CMD_OK;
}

/* Seed, profiles of the re-encode loads and the active code tables */
static void reencode_start(uint64_t seed, int ranges[2][24][2])
{
    static const int binding[8] = {1, 1, 1, 1, 2, 2, 3, 3};
    int f;
    int n;

    random_seed(seed);
    pools_draw();
    table_setup(8, 128, binding);
    phase = 0;
    for (f = 0; f < 2; f++)
        for (n = 0; n < 24; n++) random_range(&ranges[f][n][0], &ranges[f][n][1]);
    for (f = 0; f < 2; f++) tables_layer(f, ranges[f], 24, &active_tables);
}

static void reencode_run(int seed, int rounds, int rules, reencode_t *result)
{
    static int ranges[2][24][2];
    static plan_t plan;
    int n;
    int round;

    reencode_start((uint64_t)seed + 100000, ranges);

    for (n = 0; n < rules; n++) {
        rule_t r = reencode_rule(n % 3, free_rule_id(), 8, 45);
        rule_insert(&r, &result->inserts);
    }
    table_check("reencode inserts");

    for (round = 0; round < rounds; round++) {
        int attempts = 0;
        int fits;
        do {
            reencode_plan(&plan, 8);
            fits = plan_fits(&plan);
            attempts++;
        } while (!fits && attempts < 5);

        result->commands++;
        if (!fits) {
            result->table_full++;
        } else {
            result->listed += plan.count;
            if (reencode_apply(&plan, result) == CMD_OK) result->ok++;
            else result->no_slot++;
        }
        table_check("reencode round");

        if (chance(60)) {
            rule_t r = reencode_rule(pick(3), free_rule_id(), 8, 0);
            rule_insert(&r, &result->inserts);
        }
    }
    table_check("reencode end");
}

/* Profiles of the dense re-encode load are filled to this share and back */
#define DENSE_PERCENT  88
#define DENSE_LEAST    85

static int profile_size_of(int profile)
{
    static int rows[DNB_PM_MAX_ROWS];
    return profile_rows(binding_of(profile), rows);
}

static void dense_fill(int percent, reencode_t *result)
{
    int profile;
    for (profile = 0; profile < 3; profile++) {
        int size = profile_size_of(profile);
        int attempts = 0;
        while (dnb_pm_free(binding_of(profile)) * 100 > size * (100 - percent) && attempts < 4000) {
            int room = dnb_pm_free(binding_of(profile)) - size * (100 - percent) / 100;
            rule_t r = reencode_rule(profile, free_rule_id(), 8, 20);
            attempts++;
            if (rule_expansion(&r) > room + 2) continue;
            rule_insert(&r, &result->inserts);
        }
    }
}

/* Listed rules keep the active tables, so that no coded rule has to be
 * listed, and are dropped from the end of the list until the new entries of
 * each profile fit its free positions */
static void dense_plan(plan_t *plan)
{
    int sum[3] = {0, 0, 0};
    int id;
    int i;
    int kept;

    plan->tables = active_tables;
    plan->count = 0;
    for (id = 0; id < ID_SPACE; id++)
        if (live[id] && chance(5)) plan->id[plan->count++] = id;
    for (i = plan->count - 1; i > 0; i--) {
        int j = pick(i + 1);
        int swap = plan->id[i];
        plan->id[i] = plan->id[j];
        plan->id[j] = swap;
    }
    kept = 0;
    for (i = 0; i < plan->count; i++) {
        rule_t next = reencode_recode(&plan->tables, &live_rules[plan->id[i]], 8);
        int profile = next.profile;
        int need = rule_expansion(&next);
        if (sum[profile] + need > dnb_pm_free(binding_of(profile))) continue;
        sum[profile] += need;
        next.version = 1 - live_rules[plan->id[i]].version;
        plan->id[kept] = plan->id[i];
        plan->next[kept] = next;
        kept++;
    }
    plan->count = kept;
}

static void dense_run(int seed, int rounds, reencode_t *result)
{
    static int ranges[2][24][2];
    static plan_t plan;
    int round;

    reencode_start((uint64_t)seed + 400000, ranges);

    dense_fill(DENSE_PERCENT, result);
    table_check("dense inserts");

    for (round = 0; round < rounds; round++) {
        int profile;
        int dense = 1;
        for (profile = 0; profile < 3; profile++) {
            int size = profile_size_of(profile);
            if ((size - dnb_pm_free(binding_of(profile))) * 100 < size * DENSE_LEAST) dense = 0;
        }
        if (!dense) result->sparse++;
        dense_plan(&plan);
        if (plan.count == 0) continue;
        result->commands++;
        result->listed += plan.count;
        if (reencode_apply(&plan, result) == CMD_OK) result->ok++;
        else result->no_slot++;
        table_check("dense round");
        dense_fill(DENSE_PERCENT, result);
    }
    table_check("dense end");
}

/* =============================================================================
 * Workload: completion rate
 * ============================================================================= */
#define OCCUPANCIES  4
#define LIST_SIZES   3

static const int occupancy_percent[OCCUPANCIES] = {70, 80, 85, 90};
static const int list_size[LIST_SIZES] = {4, 12, 36};

/* size live rules drawn at random, each kept only while the new entries
 * of its profile still fit the free positions. Returns 0 when fewer fit. */
static int sized_plan(plan_t *plan, int size)
{
    int sum[3] = {0, 0, 0};
    int ids[ID_SPACE];
    int count = 0;
    int id;
    int i;

    plan->tables = active_tables;
    for (id = 0; id < ID_SPACE; id++)
        if (live[id]) ids[count++] = id;
    for (i = count - 1; i > 0; i--) {
        int j = pick(i + 1);
        int swap = ids[i];
        ids[i] = ids[j];
        ids[j] = swap;
    }
    plan->count = 0;
    for (i = 0; i < count && plan->count < size; i++) {
        rule_t next = reencode_recode(&plan->tables, &live_rules[ids[i]], 8);
        int need = rule_expansion(&next);
        if (sum[next.profile] + need > dnb_pm_free(binding_of(next.profile))) continue;
        sum[next.profile] += need;
        next.version = 1 - live_rules[ids[i]].version;
        plan->id[plan->count] = ids[i];
        plan->next[plan->count] = next;
        plan->count++;
    }
    return plan->count == size;
}

static void completion_run(int seed, int rounds, int percent, int size, reencode_t *result)
{
    static int ranges[2][24][2];
    static plan_t plan;
    int round;

    reencode_start((uint64_t)seed + 500000, ranges);
    dense_fill(percent, result);
    table_check("completion inserts");

    for (round = 0; round < rounds; round++) {
        int profile;
        int low = 0;
        int used_all = 0;
        int size_all = 0;
        for (profile = 0; profile < 3; profile++) {
            int size_of = profile_size_of(profile);
            int used = size_of - dnb_pm_free(binding_of(profile));
            if (used * 100 < size_of * (percent - 2)) low = 1;
            used_all += used;
            size_all += size_of;
        }
        if (!sized_plan(&plan, size)) {
            result->short_lists++;
            continue;
        }
        result->below += low;
        result->used += used_all;
        result->positions += size_all;
        result->commands++;
        result->listed += plan.count;
        if (reencode_apply(&plan, result) == CMD_OK) result->ok++;
        else result->no_slot++;
        table_check("completion round");
        dense_fill(percent, result);
    }
    table_check("completion end");
}

/* =============================================================================
 * Workload: fill
 * ============================================================================= */
#define SET_RANDOM   0     /* generator rules as drawn */
#define SET_SINGLE   1     /* generator rules of one entry */
#define SET_SMALL    2     /* generator rules of at most 8 entries */
#define SET_ALL      3
#define SET_NONE     4
#define SETS         5
#define FILL_RULES   RULE_IDS

typedef struct {
    int runs;
    int filled;          /* every position used before the first refusal */
    int refused_full;    /* first refusal TABLE_FULL */
    int refused_slot;    /* first refusal NO_SLOT */
    int free_slot_most;  /* most free positions at a first NO_SLOT */
    int free_full_most;  /* most free positions at a first TABLE_FULL */
    int64_t moves;
    int64_t ok;
} fill_t;

static rule_t fill_rules[FILL_RULES];

static int rule_order(const void *a, const void *b)
{
    const rule_t *x = (const rule_t *)a;
    const rule_t *y = (const rule_t *)b;
    if (precedes(x->priority, x->rule_id, y->priority, y->rule_id)) return -1;
    if (precedes(y->priority, y->rule_id, x->priority, x->rule_id)) return 1;
    return 0;
}

static int fill_set(int set, int positions)
{
    static int ids[RULE_IDS];
    int count = 0;
    int total = 0;
    int i;
    for (i = 0; i < RULE_IDS; i++) ids[i] = i;
    for (i = RULE_IDS - 1; i > 0; i--) {
        int j = pick(i + 1);
        int swap = ids[i];
        ids[i] = ids[j];
        ids[j] = swap;
    }
    while (count < FILL_RULES && total < positions + 64) {
        rule_t r;
        if (set == SET_RANDOM) {
            r = random_rule(PROFILE_IPV4, pick(1000), ids[count]);
        } else if (set == SET_SINGLE || set == SET_SMALL) {
            do r = random_rule(PROFILE_IPV4, pick(1000), ids[count]);
            while (rule_expansion(&r) > (set == SET_SINGLE ? 1 : 8));
        } else {
            r = rule_any(PROFILE_IPV4, count, ids[count], 0);
            if (set == SET_NONE) {
                r.vlan_value = count & 0xfff;
                r.vlan_mask = 0;
                r.pri_value = count >> 12;
                r.pri_mask = 0;
            }
        }
        total += rule_expansion(&r);
        fill_rules[count++] = r;
    }
    return count;
}

static void fill_run(int seed, int banks, int set, int reverse, fill_t *result)
{
    static const int binding[8] = {1, 1, 1, 1, 1, 1, 1, 1};
    count_t count;
    int rules;
    int i;
    int positions = banks * 128;

    random_seed((uint64_t)seed + 200000);
    pools_draw();
    table_setup(banks, 128, binding);
    memset(&count, 0, sizeof(count));
    rules = fill_set(set, positions);
    qsort(fill_rules, (size_t)rules, sizeof(rule_t), rule_order);
    if (reverse)
        for (i = 0; i < rules / 2; i++) {
            rule_t swap = fill_rules[i];
            fill_rules[i] = fill_rules[rules - 1 - i];
            fill_rules[rules - 1 - i] = swap;
        }

    result->runs++;
    for (i = 0; i < rules; i++) {
        int free_before = dnb_pm_free(DNB_PM_IPV4);
        int outcome = rule_insert(&fill_rules[i], &count);
        if (outcome == CMD_OK) continue;
        if (free_before == 0) result->filled++;
        if (outcome == CMD_TABLE_FULL) {
            result->refused_full++;
            if (free_before > result->free_full_most) result->free_full_most = free_before;
        } else {
            result->refused_slot++;
            if (free_before > result->free_slot_most) result->free_slot_most = free_before;
        }
        break;
    }
    if (i == rules) result->filled += dnb_pm_free(DNB_PM_IPV4) == 0;
    result->moves += count.moves;
    result->ok += count.ok;
    table_check("fill");
}

/* =============================================================================
 * Workload: move limit
 * ============================================================================= */
typedef struct {
    int runs;
    int refused_before;
    int ok;
    int no_slot;
    int64_t moves;
    int moves_most;
    int64_t overlapped;
} limit_t;

static void limit_run(int seed, int all_overlap, limit_t *result)
{
    static const int binding[8] = {1, 0, 0, 0, 0, 0, 0, 0};
    count_t count;
    rule_t big;
    int i;
    int outcome;
    int moves_before;

    random_seed((uint64_t)seed + 300000);
    pools_draw();
    table_setup(8, 128, binding);
    memset(&count, 0, sizeof(count));
    for (i = 0; i < 90; i++) {
        rule_t r = rule_any(PROFILE_IPV4, 100 + pick(900), free_rule_id(), 0);
        if (!all_overlap && chance(50)) {
            r.port_lo[1] = pick(4096);
            r.port_hi[1] = r.port_lo[1];
        }
        rule_insert(&r, &count);
    }
    result->refused_before += (int)(count.no_slot + count.table_full);

    big = rule_any(PROFILE_IPV4, 0, free_rule_id(), 0);
    big.port_lo[0] = 1;
    big.port_hi[0] = 65534;
    moves_before = (int)count.moves;
    rule_entries(&big, command_entries);
    result->overlapped += overlapped_entries(&big, command_entries, rule_expansion(&big));
    outcome = rule_insert(&big, &count);
    result->runs++;
    if (outcome == CMD_OK) result->ok++;
    else result->no_slot++;
    result->moves += count.moves - moves_before;
    if (count.moves - moves_before > result->moves_most) result->moves_most = (int)(count.moves - moves_before);
    table_check("move limit");
}

/* =============================================================================
 * Self-checks
 * ============================================================================= */
static int self_failures;

#define SELF(condition, ...)                                          \
    do {                                                              \
        if (!(condition)) {                                           \
            self_failures++;                                          \
            printf("SELF-CHECK FAILED: " __VA_ARGS__);                \
            printf("\n");                                             \
        }                                                             \
    } while (0)

/* Entry over a few low key bits, care holding a one where it cares */
static entry_t small_entry(uint32_t value, uint32_t care, int pair)
{
    entry_t e;
    int i;
    memset(&e, 0, sizeof(e));
    for (i = 0; i < (pair ? WORDS : WORDS / 2); i++) e.mask[i] = 0xffffffffu;
    e.value[0] = value & care;
    e.mask[0] = ~care;
    return e;
}

static void small_load(int row, int rule_id, int priority, entry_t e)
{
    dnb_pm_load(row, DNB_PM_VALID, rule_id, 0, priority, e.value, e.mask);
}

/* Places the entries and leaves them PENDING, or retires them */
static int small_place(int binding, int rule_id, int version, int priority, const entry_t *e, int count)
{
    int i;
    dnb_pm_command();
    dnb_pm_begin(binding, rule_id, version, priority, count);
    for (i = 0; i < count; i++) {
        svBitVecVal value[WORDS];
        svBitVecVal mask[WORDS];
        memcpy(value, e[i].value, sizeof(value));
        memcpy(mask, e[i].mask, sizeof(mask));
        if (dnb_pm_place(value, mask) != DNB_PM_PLACED) {
            dnb_pm_retire(rule_id, version);
            return CMD_NO_SLOT;
        }
    }
    return CMD_OK;
}

static int row_rule(int row)
{
    int rule_id;
    int version;
    if (dnb_pm_row(row, &rule_id, &version) == DNB_PM_FREE) return -1;
    return rule_id;
}

static int row_state(int row)
{
    int rule_id;
    int version;
    return dnb_pm_row(row, &rule_id, &version);
}

static int rows_of(int rule_id, int rows)
{
    int row;
    int count = 0;
    for (row = 0; row < rows; row++) count += row_rule(row) == rule_id;
    return count;
}

/* q p f g in rows 3 to 6 of a 16-row bank. p and f care about nothing, q
 * about bit 2 = 1 and g about bit 3 = 1. */
static void layout_qpfg(void)
{
    static const int binding[1] = {DNB_PM_IPV4};
    table_init(1, 16, 32, binding);
    small_load(3, 1, 10, small_entry(0x4, 0x4, 0));
    small_load(4, 2, 20, small_entry(0, 0, 0));
    small_load(5, 3, 40, small_entry(0, 0, 0));
    small_load(6, 4, 50, small_entry(0x8, 0x8, 0));
}

/* The crossed window: f at 8 placed first, then a1, a2 and a3 at 4, 7 and
 * 10, each ahead of the one before in precedence and none overlapping
 * another. Bits 1 and 2 tell them apart. */
static void layout_crossed(void)
{
    static const int binding[1] = {DNB_PM_IPV4};
    table_init(1, 16, 32, binding);
    small_load(8, 4, 50, small_entry(0x2, 0x6, 0));
    small_load(4, 1, 30, small_entry(0x0, 0x6, 0));
    small_load(7, 2, 20, small_entry(0x4, 0x6, 0));
    small_load(10, 3, 10, small_entry(0x6, 0x6, 0));
}

/* Positions 0 to 4 hold entries that care about bits 5:4 = 11, which no
 * entry of X does, at priorities 1 to 5 */
static void layout_ahead(int binding, int pair)
{
    int i;
    for (i = 0; i < 5; i++) {
        small_load(i, 60 + i, 1 + i, small_entry(0x30, 0x30, pair));
        if (pair) small_load(i + 16, 60 + i, 1 + i, small_entry(0, 0, pair));
    }
    (void)binding;
}

/* Chains through the bound of each candidate under the move budget, with
 * the default policy */
static void bound_checks(void)
{
    static const policy_t once = {"once", T_ENDS, M_FAR, U_FREED, 0, 32, C_BOUND, 0};
    static const int one_bank[1] = {DNB_PM_IPV4};
    static const int pairs[2] = {DNB_PM_IPV6, DNB_PM_IPV6};
    entry_t e[2];
    int outcome;
    int i;

    dnb_pm_policy(NULL);

    /* The smallest case of the earlier rules is placed: B = 2, g moves to
     * the last free position and f to 6 */
    layout_qpfg();
    e[0] = small_entry(0, 0xc, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 2, "q p X f g gave %d with %d moves", outcome, dnb_pm_moves());
    SELF(row_rule(3) == 1 && row_rule(4) == 2 && row_rule(5) == 9 && row_rule(6) == 3 && row_rule(15) == 4 &&
         row_state(5) == DNB_PM_PENDING,
         "q p X f g layout: rows 3 to 6 and 15 hold %d %d %d %d %d", row_rule(3), row_rule(4), row_rule(5),
         row_rule(6), row_rule(15));

    /* Budget refusal: X overlaps only f, so B = 1 and the chain f, g of two
     * candidates is not grown */
    for (i = 0; i < 2; i++) {
        int pair = i == 1;
        table_init(pair ? 2 : 1, 16, 32, pair ? pairs : one_bank);
        layout_ahead(pair ? DNB_PM_IPV6 : DNB_PM_IPV4, pair);
        small_load(5, 3, 40, small_entry(0, 0, pair));
        small_load(6, 4, 50, small_entry(0x8, 0x8, pair));
        if (pair) {
            small_load(21, 3, 40, small_entry(0, 0, pair));
            small_load(22, 4, 50, small_entry(0, 0, pair));
        }
        e[0] = small_entry(0x4, 0x3c, pair);
        outcome = small_place(pair ? DNB_PM_IPV6 : DNB_PM_IPV4, 9, 0, 30, e, 1);
        SELF(outcome == CMD_NO_SLOT && dnb_pm_moves() == 0, "%s budget refusal gave %d with %d moves",
             pair ? "IPv6" : "IPv4", outcome, dnb_pm_moves());
        SELF(row_rule(5) == 3 && row_rule(6) == 4 && rows_of(9, pair ? 32 : 16) == 0 &&
             dnb_pm_free(pair ? DNB_PM_IPV6 : DNB_PM_IPV4) == 9,
             "%s budget refusal changed the layout", pair ? "IPv6" : "IPv4");
    }

    /* R22: x1 and x2 overlap e and f. x1 moves e from 1 to 0, and x2 finds
     * e again at 0, which BV counts once, so B = 2 and the chain f, g of x2
     * is refused after one move */
    table_init(1, 16, 32, one_bank);
    small_load(1, 1, 10, small_entry(0, 0, 0));
    small_load(2, 2, 20, small_entry(0x0, 0xc, 0));
    small_load(3, 3, 50, small_entry(0, 0, 0));
    small_load(4, 4, 60, small_entry(0xc, 0xc, 0));
    e[0] = small_entry(0x4, 0xc, 0);
    e[1] = small_entry(0x8, 0xc, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 2);
    SELF(outcome == CMD_NO_SLOT && dnb_pm_moves() == 1, "R22 case gave %d with %d moves", outcome,
         dnb_pm_moves());
    SELF(row_rule(0) == 1 && row_state(1) == DNB_PM_FREE && row_rule(3) == 3 && row_rule(4) == 4 &&
         rows_of(9, 16) == 0,
         "R22 layout: rows 0, 3 and 4 hold %d %d %d", row_rule(0), row_rule(3), row_rule(4));

    /* x1 overlaps e and h and moves e from 1 to 0. x2 overlaps only f,
     * and e keeps its bit at 0, so B = 3 and the chain f, g of x2 runs,
     * which makes three moves in all */
    table_init(1, 16, 32, one_bank);
    small_load(1, 1, 10, small_entry(0x4, 0xc, 0));
    small_load(2, 2, 20, small_entry(0xc, 0xc, 0));
    small_load(3, 3, 40, small_entry(0x4, 0xc, 0));
    small_load(4, 4, 45, small_entry(0xc, 0xc, 0));
    small_load(5, 5, 50, small_entry(0x8, 0xc, 0));
    small_load(6, 6, 60, small_entry(0x40, 0x40, 0));
    e[0] = small_entry(0x4, 0x4c, 0);
    e[1] = small_entry(0x8, 0x4c, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 2);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 3, "carried bit case gave %d with %d moves", outcome,
         dnb_pm_moves());
    SELF(row_rule(0) == 1 && row_rule(1) == 9 && row_rule(5) == 9 && row_rule(6) == 5 && row_rule(15) == 6,
         "carried bit layout: rows 0, 1, 5, 6 and 15 hold %d %d %d %d %d", row_rule(0), row_rule(1), row_rule(5),
         row_rule(6), row_rule(15));

    /* A chain from bank 0 into bank 2 through g, which X does not overlap,
     * past bank 1 of the egress profile whose entries overlap every entry
     * and never move */
    {
        static const int split[3] = {DNB_PM_IPV4, DNB_PM_EGRESS, DNB_PM_IPV4};
        table_init(3, 16, 32, split);
        for (i = 0; i < 15; i++) small_load(i, 60 + i, 1, small_entry(0x30, 0x30, 0));
        small_load(15, 3, 40, small_entry(0, 0, 0));
        for (i = 16; i < 32; i++) small_load(i, 100 + i, 45, small_entry(0, 0, 0));
        small_load(32, 4, 50, small_entry(0x8, 0x8, 0));
        small_load(47, 5, 70, small_entry(0x4, 0xc, 0));
        e[0] = small_entry(0x4, 0x3c, 0);
        outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
        SELF(outcome == CMD_OK && dnb_pm_moves() == 2, "chain across banks gave %d with %d moves", outcome,
             dnb_pm_moves());
        SELF(row_rule(15) == 9 && row_rule(32) == 3 && row_rule(46) == 4 && row_rule(47) == 5,
             "chain across banks: rows 15, 32, 46 and 47 hold %d %d %d %d", row_rule(15), row_rule(32),
             row_rule(46), row_rule(47));
        for (i = 16; i < 32; i++)
            SELF(row_rule(i) == 100 + i && row_state(i) == DNB_PM_VALID, "chain across banks moved egress row %d", i);
    }

    /* A second move of f: x1 moves f to 6, and x2 moves h to 14 and f
     * again to 7, three moves against B = 3. With one move per entry x2
     * is refused. */
    for (i = 0; i < 2; i++) {
        if (i == 1) policy_apply(&once);
        table_init(1, 16, 32, one_bank);
        layout_ahead(DNB_PM_IPV4, 0);
        small_load(5, 3, 40, small_entry(0, 0, 0));
        small_load(7, 4, 50, small_entry(0, 0, 0));
        small_load(15, 5, 60, small_entry(0, 0, 0));
        e[0] = small_entry(0x4, 0x3c, 0);
        e[1] = small_entry(0x8, 0x3c, 0);
        outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 2);
        if (i == 0)
            SELF(outcome == CMD_OK && dnb_pm_moves() == 3 && row_rule(5) == 9 && row_rule(6) == 9 &&
                 row_rule(7) == 3 && row_rule(14) == 4 && row_rule(15) == 5,
                 "second move gave %d with %d moves, rows 5 to 7 and 14 hold %d %d %d %d", outcome,
                 dnb_pm_moves(), row_rule(5), row_rule(6), row_rule(7), row_rule(14));
        else
            SELF(outcome == CMD_NO_SLOT && dnb_pm_moves() == 1 && row_rule(6) == 3 && rows_of(9, 16) == 0,
                 "one move per entry gave %d with %d moves", outcome, dnb_pm_moves());
    }
    dnb_pm_policy(NULL);
}

/* =============================================================================
 * Self-checks: re-encode budget
 * ============================================================================= */
typedef struct {
    int     binding;
    int     rule_id;
    int     priority;
    entry_t entry;      /* the new entry, pinned to phase 1 */
} listed_t;

typedef struct {
    int      state[64];
    int      rule_id[64];
    int      version[64];
    int      priority[64];
    uint32_t value[64][WORDS];
    uint32_t mask[64][WORDS];
} snapshot_t;

static void snapshot_take(snapshot_t *snap, int rows)
{
    int row;
    for (row = 0; row < rows; row++) {
        snap->state[row] = dnb_pm_entry(row, snap->value[row], snap->mask[row], &snap->priority[row]);
        dnb_pm_row(row, &snap->rule_id[row], &snap->version[row]);
    }
}

static int snapshot_same(const snapshot_t *before, int rows)
{
    static snapshot_t now;
    int row;
    snapshot_take(&now, rows);
    for (row = 0; row < rows; row++) {
        if (now.state[row] != before->state[row]) return 0;
        if (now.state[row] == DNB_PM_FREE) continue;
        if (now.rule_id[row] != before->rule_id[row] || now.version[row] != before->version[row] ||
            now.priority[row] != before->priority[row] ||
            memcmp(now.value[row], before->value[row], sizeof(now.value[row])) != 0 ||
            memcmp(now.mask[row], before->mask[row], sizeof(now.mask[row])) != 0)
            return 0;
    }
    return 1;
}

/* A REENCODE of listed rules with one new entry each, from version 0 to 1
 * with phase 0 active: the search pass, the pin and placement of each rule
 * in list order, then the rollback of a NO_SLOT or the two passes after
 * the flip. moves returns every move of the command. */
static int small_reencode(int budget, const listed_t *list, int count, int *moves)
{
    int placed;
    int i;

    *moves = 0;
    if (budget != BUDGET_RULE) dnb_pm_command();
    if (budget == BUDGET_SCAN)
        for (i = 0; i < count; i++) {
            dnb_pm_begin(list[i].binding, list[i].rule_id, 1, list[i].priority, 1);
            dnb_pm_scan(list[i].entry.value, list[i].entry.mask);
        }

    for (placed = 0; placed < count; placed++) {
        const listed_t *l = &list[placed];
        int outcome;
        dnb_pm_pin(l->rule_id, 0, 0);
        if (budget == BUDGET_RULE) dnb_pm_command();
        dnb_pm_begin(l->binding, l->rule_id, 1, l->priority, 1);
        outcome = dnb_pm_place(l->entry.value, l->entry.mask);
        *moves += dnb_pm_moves();
        if (outcome != DNB_PM_PLACED) {
            for (i = 0; i <= placed; i++) dnb_pm_retire(list[i].rule_id, 1);
            for (i = 0; i <= placed; i++) dnb_pm_unpin(list[i].rule_id, 0);
            return CMD_NO_SLOT;
        }
        dnb_pm_commit(l->rule_id, 1);
    }

    for (i = 0; i < count; i++) dnb_pm_retire(list[i].rule_id, 0);
    for (i = 0; i < count; i++) dnb_pm_unpin(list[i].rule_id, 1);
    return CMD_OK;
}

/* R26 of the Danube-ACL Design Review in bank 0: entries that X does not
 * overlap at 0 to 3, X's old entry at 4, f at 5, g overlapping f at 6 and
 * 7 onwards free. Bank 1 is an egress bank with h at row 19 and the old
 * entry of Y at row 24. */
static void layout_r26(int egress)
{
    static const int binding[2] = {DNB_PM_IPV4, DNB_PM_EGRESS};
    int i;
    table_init(egress ? 2 : 1, 16, 32, binding);
    for (i = 0; i < 4; i++) small_load(i, 60 + i, 1 + i, small_entry(0x30, 0x30, 0));
    small_load(4, 9, 30, small_entry(0x4, 0x3c, 0));
    small_load(5, 3, 40, small_entry(0, 0, 0));
    small_load(6, 4, 50, small_entry(0x8, 0x8, 0));
    if (egress) {
        small_load(19, 20, 10, small_entry(0, 0, 0));
        small_load(24, 11, 30, small_entry(0x4, 0x4, 0));
    }
}

static void reencode_checks(void)
{
    static snapshot_t before;
    listed_t x;
    listed_t y;
    listed_t list[2];
    int budget;
    int moves;
    int outcome;

    dnb_pm_policy(NULL);
    x.binding = DNB_PM_IPV4;
    x.rule_id = 9;
    x.priority = 30;
    x.entry = small_entry(0x5, 0x3d, 0);
    y.binding = DNB_PM_EGRESS;
    y.rule_id = 11;
    y.priority = 30;
    y.entry = small_entry(0x5, 0x5, 0);

    /* X alone: B = 1 under every budget, so NO_SLOT without a move and the
     * rows as they were, X's old entry unpinned again */
    for (budget = 0; budget < BUDGETS; budget++) {
        layout_r26(0);
        snapshot_take(&before, 16);
        outcome = small_reencode(budget, &x, 1, &moves);
        SELF(outcome == CMD_NO_SLOT && moves == 0, "R26, %s budget: X alone gave %d with %d moves",
             budget_names[budget], outcome, moves);
        SELF(snapshot_same(&before, 16), "R26, %s budget: the refusal of X left the rows changed",
             budget_names[budget]);
    }

    /* Y in the egress profile, then X. Y overlaps h and is placed at 20
     * without a move. One budget for the command gives X B = 2 across the
     * profiles, so g moves to 15 and f to 6, and X takes 5. */
    list[0] = y;
    list[1] = x;
    for (budget = 0; budget < BUDGETS; budget++) {
        layout_r26(1);
        snapshot_take(&before, 32);
        outcome = small_reencode(budget, list, 2, &moves);
        if (budget == BUDGET_RULE) {
            SELF(outcome == CMD_NO_SLOT && moves == 0 && snapshot_same(&before, 32),
                 "R26 after Y, per rule budget: gave %d with %d moves, or left the rows changed", outcome, moves);
            continue;
        }
        SELF(outcome == CMD_OK && moves == 2, "R26 after Y, %s budget: gave %d with %d moves",
             budget_names[budget], outcome, moves);
        SELF(row_rule(5) == 9 && row_rule(6) == 3 && row_rule(15) == 4 && row_state(4) == DNB_PM_FREE &&
             row_rule(20) == 11 && row_state(24) == DNB_PM_FREE && row_rule(19) == 20,
             "R26 after Y, %s budget: rows 4, 5, 6, 15, 20 and 24 hold %d %d %d %d %d %d", budget_names[budget],
             row_rule(4), row_rule(5), row_rule(6), row_rule(15), row_rule(20), row_rule(24));
    }

    /* X ahead of Y: only the search pass gives X the bit of h */
    list[0] = x;
    list[1] = y;
    for (budget = 0; budget < BUDGETS; budget++) {
        layout_r26(1);
        snapshot_take(&before, 32);
        outcome = small_reencode(budget, list, 2, &moves);
        if (budget == BUDGET_SCAN)
            SELF(outcome == CMD_OK && moves == 2 && row_rule(5) == 9 && row_rule(6) == 3 && row_rule(15) == 4,
                 "R26 ahead of Y, search pass: gave %d with %d moves", outcome, moves);
        else
            SELF(outcome == CMD_NO_SLOT && moves == 0 && snapshot_same(&before, 32),
                 "R26 ahead of Y, %s budget: gave %d with %d moves, or left the rows changed",
                 budget_names[budget], outcome, moves);
    }

    /* A listed rule A whose old entry is g: A is placed at 7 after f, which
     * sets the bits of 0 to 3 and f. X's chain then moves A's old entry,
     * VALID and pinned to phase 0, to 15 and f to 6. A budget per rule
     * refuses X. */
    for (budget = 0; budget < BUDGETS; budget++) {
        listed_t a;
        a.binding = DNB_PM_IPV4;
        a.rule_id = 4;
        a.priority = 50;
        a.entry = small_entry(0x9, 0x9, 0);
        list[0] = a;
        list[1] = x;
        layout_r26(0);
        snapshot_take(&before, 16);
        outcome = small_reencode(budget, list, 2, &moves);
        if (budget == BUDGET_RULE) {
            SELF(outcome == CMD_NO_SLOT && moves == 0 && snapshot_same(&before, 16),
                 "pinned entry, per rule budget: gave %d with %d moves, or left the rows changed", outcome, moves);
            continue;
        }
        SELF(outcome == CMD_OK && moves == 2 && row_rule(5) == 9 && row_rule(6) == 3 && row_rule(7) == 4 &&
             row_state(15) == DNB_PM_FREE && row_state(4) == DNB_PM_FREE,
             "pinned entry moved, %s budget: gave %d with %d moves, rows 4 to 7 and 15 hold %d %d %d %d %d",
             budget_names[budget], outcome, moves, row_rule(4), row_rule(5), row_rule(6), row_rule(7),
             row_rule(15));
    }
    dnb_pm_policy(NULL);
}

static void self_check(void)
{
    static const policy_t rules = {"rules", T_RANK, M_RANK, U_FREED, 0, 32, C_OV, 0};
    static const policy_t earlier = {"earlier", T_MIDDLE, M_FAR, U_FREED, 0, 8, C_OV, 0};
    static const int one_bank[1] = {DNB_PM_IPV4};
    entry_t e[3];
    int outcome;
    int i;

    policy_apply(&rules);

    /* Empty bank: one entry at PSIZE / 2, three disjoint ones at their shares */
    table_init(1, 128, 32, one_bank);
    e[0] = small_entry(0, 0, 0);
    outcome = small_place(DNB_PM_IPV4, 5, 0, 10, e, 1);
    SELF(outcome == CMD_OK && row_rule(64) == 5 && row_state(64) == DNB_PM_PENDING,
         "one entry into an empty bank is not PENDING at row 64");
    dnb_pm_commit(5, 0);
    SELF(row_state(64) == DNB_PM_VALID, "COMMIT left row 64 %d", row_state(64));
    table_init(1, 128, 32, one_bank);
    for (i = 0; i < 3; i++) e[i] = small_entry((uint32_t)i << 1, 0x6, 0);
    outcome = small_place(DNB_PM_IPV4, 6, 0, 10, e, 3);
    SELF(outcome == CMD_OK && row_rule(21) == 6 && row_rule(63) == 6 && row_rule(106) == 6,
         "three disjoint entries into an empty bank are not at rows 21, 63 and 106");

    /* Two free positions at the same distance from t: the lower one */
    table_init(1, 16, 32, one_bank);
    small_load(2, 50, 500, small_entry(0x20, 0x20, 0));
    small_load(8, 51, 500, small_entry(0x20, 0x20, 0));
    e[0] = small_entry(0, 0x20, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
    SELF(outcome == CMD_OK && row_rule(1) == 9, "tie between rows 1 and 3 not taken at row 1");

    /* Nearer side first: the up chain is one position nearer */
    table_init(1, 16, 32, one_bank);
    small_load(6, 1, 10, small_entry(0, 0x20, 0));
    small_load(7, 2, 20, small_entry(0, 0x20, 0));
    small_load(8, 3, 500, small_entry(0x20, 0x20, 0));
    e[0] = small_entry(0, 0x20, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 15, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 1 && row_rule(2) == 1 && row_rule(6) == 9 && row_rule(7) == 2,
         "nearer up chain: rows 2, 6 and 7 hold %d %d %d", row_rule(2), row_rule(6), row_rule(7));

    /* hi after lo: f at 8 and a1 a2 a3 at 4 7 10, X overlapping a3 and f
     * only. The down chain's inner limit is 11, the first free position
     * after hi, so f moves to 12 and leaves 11 to X. */
    layout_crossed();
    e[0] = small_entry(0x2, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 40, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 1, "crossed window gave %d with %d moves", outcome,
         dnb_pm_moves());
    SELF(row_rule(4) == 1 && row_rule(7) == 2 && row_rule(10) == 3 && row_rule(11) == 9 && row_rule(12) == 4 &&
         row_state(8) == DNB_PM_FREE && row_state(11) == DNB_PM_PENDING,
         "crossed window layout 8 to 12: %d %d %d %d %d", row_rule(8), row_rule(9), row_rule(10), row_rule(11),
         row_rule(12));

    /* The same with 11 to 15 taken: no free position after hi, so the down
     * chain does not start. The up chain stops at 6, the last free
     * position before lo, and a3 moves to its rank position 0. */
    layout_crossed();
    for (i = 11; i < 16; i++) small_load(i, 20 + i, 60, small_entry(0x10, 0x10, 0));
    e[0] = small_entry(0x2, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 40, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 1 && row_rule(0) == 3 && row_rule(5) == 9 && row_rule(8) == 4 &&
         row_state(10) == DNB_PM_FREE,
         "crossed window without room after hi: rows 0, 5, 8 and 10 hold %d %d %d %d", row_rule(0), row_rule(5),
         row_rule(8), row_rule(10));

    /* Minimal NO_SLOT: X overlaps p and f only, q and g block both chains */
    layout_qpfg();
    e[0] = small_entry(0, 0xc, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
    SELF(outcome == CMD_NO_SLOT && dnb_pm_moves() == 0, "minimal case gave %d with %d moves", outcome,
         dnb_pm_moves());
    SELF(row_rule(3) == 1 && row_rule(4) == 2 && row_rule(5) == 3 && row_rule(6) == 4 &&
         rows_of(9, 16) == 0 && dnb_pm_free(DNB_PM_IPV4) == 12,
         "minimal case changed the layout");

    /* Down chain: X overlaps g as well, so f and g move down */
    layout_qpfg();
    e[0] = small_entry(0, 0x4, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 2, "down chain gave %d with %d moves", outcome,
         dnb_pm_moves());
    SELF(row_rule(4) == 2 && row_rule(5) == 9 && row_rule(6) == 3 && row_rule(11) == 4,
         "down chain layout %d %d %d %d", row_rule(4), row_rule(5), row_rule(6), row_rule(11));
    SELF(row_state(5) == DNB_PM_PENDING && row_state(6) == DNB_PM_VALID &&
         row_state(11) == DNB_PM_VALID && row_state(7) == DNB_PM_FREE,
         "down chain row states");

    /* Both sides at the same distance: the down chain first */
    layout_qpfg();
    e[0] = small_entry(0, 0, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
    SELF(outcome == CMD_OK && row_rule(3) == 1 && row_rule(5) == 9 && row_rule(6) == 3 && row_rule(11) == 4,
         "tie of the sides: rows 3, 5, 6 and 11 hold %d %d %d %d", row_rule(3), row_rule(5), row_rule(6),
         row_rule(11));

    /* A chain of CHAIN_DEPTH candidates finds room, one more is refused */
    for (i = 4; i <= 5; i++) {
        int k;
        table_init(1, 16, i, one_bank);
        for (k = 0; k < 6; k++) small_load(k, 20 + k, 10 * k, small_entry(0, 0, 0));
        e[0] = small_entry(0, 0, 0);
        outcome = small_place(DNB_PM_IPV4, 9, 0, 5, e, 1);
        SELF(i == 5 ? outcome == CMD_OK && dnb_pm_moves() == 5 && row_rule(1) == 9
                    : outcome == CMD_NO_SLOT && dnb_pm_moves() == 0,
             "chain of 5 candidates at CHAIN_DEPTH %d gave %d with %d moves", i, outcome, dnb_pm_moves());
    }

    /* Up chain across banks 0 and 2, bank 1 belonging to the egress profile */
    {
        static const int split[3] = {DNB_PM_IPV4, DNB_PM_EGRESS, DNB_PM_IPV4};
        table_init(3, 16, 32, split);
        small_load(15, 1, 10, small_entry(0, 0x20, 0));
        small_load(32, 2, 20, small_entry(0, 0x20, 0));
        small_load(33, 3, 40, small_entry(0, 0x20, 0));
        for (i = 34; i < 48; i++) small_load(i, 100 + i, 500, small_entry(0x20, 0x20, 0));
        small_load(16, 200, 0, small_entry(0, 0, 0));
        e[0] = small_entry(0, 0x20, 0);
        outcome = small_place(DNB_PM_IPV4, 9, 0, 30, e, 1);
        SELF(outcome == CMD_OK && dnb_pm_moves() == 2, "up chain gave %d with %d moves", outcome,
             dnb_pm_moves());
        SELF(row_rule(0) == 1 && row_rule(15) == 2 && row_rule(32) == 9 && row_rule(33) == 3 &&
             row_rule(16) == 200 && rows_of(9, 48) == 1,
             "up chain layout %d %d %d %d", row_rule(0), row_rule(15), row_rule(32), row_rule(33));
    }

    /* IPv6 pairs: both rows written, the high half decides the overlap, and
     * a position with one row in use is not free */
    {
        static const int pairs[2] = {DNB_PM_IPV6, DNB_PM_IPV6};
        entry_t high_one;
        entry_t high_zero;
        entry_t any;
        table_init(2, 16, 32, pairs);
        high_one = small_entry(0, 0, 1);
        high_one.value[6] = 0x100;
        high_one.mask[6] = ~0x100u;
        high_zero = small_entry(0, 0, 1);
        high_zero.mask[6] = ~0x100u;
        any = small_entry(0, 0, 1);
        outcome = small_place(DNB_PM_IPV6, 1, 0, 10, &high_one, 1);
        dnb_pm_commit(1, 0);
        SELF(outcome == CMD_OK && row_rule(8) == 1 && row_rule(24) == 1 && row_state(24) == DNB_PM_VALID,
             "IPv6 entry not in rows 8 and 24");
        outcome = small_place(DNB_PM_IPV6, 2, 0, 5, &any, 1);
        dnb_pm_commit(2, 0);
        SELF(outcome == CMD_OK && row_rule(4) == 2 && row_rule(20) == 2, "IPv6 entry not in rows 4 and 20");
        outcome = small_place(DNB_PM_IPV6, 3, 0, 12, &high_zero, 1);
        dnb_pm_commit(3, 0);
        SELF(outcome == CMD_OK && row_rule(13) == 3 && row_rule(29) == 3,
             "IPv6 entry that differs in the high half not at rows 13 and 29 (%d)", rows_of(3, 32));
        small_load(18, 50, 0, any);
        SELF(dnb_pm_free(DNB_PM_IPV6) == 12, "IPv6 free positions %d, expected 12", dnb_pm_free(DNB_PM_IPV6));
    }

    /* Pinned to opposite phases, X overlaps nothing and is placed */
    layout_qpfg();
    dnb_pm_pin(2, 0, 0);
    dnb_pm_pin(3, 0, 0);
    {
        uint32_t value[WORDS];
        uint32_t mask[WORDS];
        int priority;
        dnb_pm_entry(4, value, mask, &priority);
        SELF((value[0] & 1) == 0 && (mask[0] & 1) == 0, "pin to phase 0");
        e[0] = small_entry(1, 0xd, 0);
        outcome = small_place(DNB_PM_IPV4, 9, 1, 30, e, 1);
        SELF(outcome == CMD_OK && dnb_pm_moves() == 0 && rows_of(9, 16) == 1,
             "entry pinned to the other phase not placed");
        dnb_pm_commit(9, 1);
        dnb_pm_unpin(9, 1);
        for (i = 0; i < 16; i++)
            if (row_rule(i) == 9) dnb_pm_entry(i, value, mask, &priority);
        SELF((value[0] & 1) == 0 && (mask[0] & 1) == 1, "unpin");
        dnb_pm_pin(9, 1, 1);
        for (i = 0; i < 16; i++)
            if (row_rule(i) == 9) dnb_pm_entry(i, value, mask, &priority);
        SELF((value[0] & 1) == 1 && (mask[0] & 1) == 0, "pin to phase 1");
    }

    /* MODIFY: the new version PENDING beside the old, then SWAP */
    table_init(1, 16, 32, one_bank);
    e[0] = small_entry(0, 0, 0);
    small_place(DNB_PM_IPV4, 7, 0, 10, e, 1);
    dnb_pm_commit(7, 0);
    e[0] = small_entry(0x2, 0x2, 0);
    e[1] = small_entry(0x0, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 7, 1, 10, e, 2);
    SELF(outcome == CMD_OK && rows_of(7, 16) == 3 && row_state(8) == DNB_PM_VALID, "MODIFY placement");
    dnb_pm_swap(7, 1);
    SELF(rows_of(7, 16) == 2 && row_state(8) == DNB_PM_FREE, "SWAP left %d rows", rows_of(7, 16));
    for (i = 0; i < 16; i++)
        if (row_rule(i) == 7) SELF(row_state(i) == DNB_PM_VALID, "SWAP left row %d not VALID", i);
    dnb_pm_retire(7, 1);
    SELF(dnb_pm_free(DNB_PM_IPV4) == 16, "RETIRE left rows in use");

    /* Default policy: mutually overlapping rules in precedence order take
     * positions 0 to 15 without a move */
    dnb_pm_policy(NULL);
    table_init(1, 16, 32, one_bank);
    e[0] = small_entry(0, 0, 0);
    for (i = 0; i < 16; i++) {
        outcome = small_place(DNB_PM_IPV4, 100 + i, 0, 10 + i, e, 1);
        dnb_pm_commit(100 + i, 0);
        SELF(outcome == CMD_OK && dnb_pm_moves() == 0 && row_rule(i) == 100 + i,
             "default, precedence order: rule %d gave %d with %d moves, not at %d", 100 + i, outcome,
             dnb_pm_moves(), i);
    }

    /* In reverse order the first rule moves once, to 15, and rule k takes
     * 16 - k */
    table_init(1, 16, 32, one_bank);
    {
        int moves = 0;
        for (i = 0; i < 16; i++) {
            outcome = small_place(DNB_PM_IPV4, 100 + i, 0, 50 - i, e, 1);
            dnb_pm_commit(100 + i, 0);
            moves += dnb_pm_moves();
            SELF(outcome == CMD_OK, "default, reverse order: rule %d refused", 100 + i);
        }
        SELF(moves == 1 && row_rule(15) == 100 && row_rule(0) == 115 && row_rule(14) == 101 && row_rule(7) == 108,
             "default, reverse order: %d moves, rows 0, 7, 14 and 15 hold %d %d %d %d", moves, row_rule(0),
             row_rule(7), row_rule(14), row_rule(15));
    }

    /* Ahead of or behind every other rule: next to the nearest of them, and
     * between rules at the rank position */
    table_init(1, 16, 32, one_bank);
    small_load(5, 1, 10, small_entry(0x2, 0x6, 0));
    e[0] = small_entry(0x4, 0x6, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(6) == 9, "default, behind every rule: not at 6");
    table_init(1, 16, 32, one_bank);
    small_load(5, 1, 30, small_entry(0x2, 0x6, 0));
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(4) == 9, "default, ahead of every rule: not at 4");
    table_init(1, 16, 32, one_bank);
    small_load(5, 1, 10, small_entry(0x2, 0x6, 0));
    small_load(9, 2, 30, small_entry(0x2, 0x6, 0));
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(7) == 9, "default, between rules: not at the rank position 7");

    /* hi at 1 and three rules ahead at 10 to 12 that X does not overlap: X
     * follows every rule and takes 13. With a rule behind it at 14 the
     * rank position 11 applies, and 9 is the lower of the two nearest. */
    table_init(1, 16, 32, one_bank);
    small_load(1, 1, 10, small_entry(0x2, 0x2, 0));
    for (i = 10; i < 13; i++) small_load(i, 20 + i, 5, small_entry(0x4, 0x6, 0));
    e[0] = small_entry(0x2, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(13) == 9, "default, only hi and behind every rule: not at 13");
    dnb_pm_retire(9, 0);
    small_load(14, 40, 40, small_entry(0x4, 0x6, 0));
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(9) == 9, "default, only hi with a rule behind: not at 9");

    /* lo at 14 and rules behind at 2 and 3: X is ahead of every rule and
     * takes 1 */
    table_init(1, 16, 32, one_bank);
    small_load(14, 1, 30, small_entry(0x2, 0x2, 0));
    small_load(2, 2, 40, small_entry(0x4, 0x6, 0));
    small_load(3, 3, 40, small_entry(0x4, 0x6, 0));
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && row_rule(1) == 9, "default, only lo and ahead of every rule: not at 1");

    /* A candidate moves to the farthest free position of its window: f at 5
     * goes to 11 before its bound g at 12, and X takes its rank position 6 */
    table_init(1, 16, 32, one_bank);
    small_load(4, 1, 10, small_entry(0, 0, 0));
    small_load(5, 2, 50, small_entry(0, 0, 0));
    small_load(12, 3, 60, small_entry(0, 0x2, 0));
    e[0] = small_entry(0x2, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 1 && row_rule(11) == 2 && row_rule(6) == 9,
         "default, farthest move: rows 6 and 11 hold %d %d", row_rule(6), row_rule(11));

    /* A candidate without a bound goes to the far end of the profile */
    table_init(1, 16, 32, one_bank);
    small_load(0, 1, 30, small_entry(0x2, 0x2, 0));
    e[0] = small_entry(0x2, 0x2, 0);
    outcome = small_place(DNB_PM_IPV4, 9, 0, 20, e, 1);
    SELF(outcome == CMD_OK && dnb_pm_moves() == 1 && row_rule(15) == 1 && row_rule(14) == 9,
         "default, candidate without a bound: rows 14 and 15 hold %d %d", row_rule(14), row_rule(15));
    policy_apply(&rules);

    bound_checks();
    reencode_checks();

    /* Earlier rules: the first free position when there is no neighbour */
    policy_apply(&earlier);
    table_init(1, 16, 8, one_bank);
    e[0] = small_entry(0, 0, 0);
    outcome = small_place(DNB_PM_IPV4, 5, 0, 10, e, 1);
    SELF(outcome == CMD_OK && row_rule(0) == 5, "earlier rules: first entry not at row 0");
    policy_apply(&rules);
}

/* =============================================================================
 * Main
 * ============================================================================= */
static double ratio(int64_t part, int64_t whole)
{
    return whole > 0 ? (double)part / (double)whole : 0.0;
}

/* Slots per completed command, or a dash without one */
static const char *per_ok(char *text, size_t size, int64_t slots, int ok)
{
    if (ok > 0) snprintf(text, size, "%.1f", ratio(slots, ok));
    else snprintf(text, size, "-");
    return text;
}

static const char *set_names[SETS] = {"random, as drawn", "random, one entry", "random, <= 8 entries",
                                      "all overlapping", "none overlapping"};

typedef struct {
    traffic_t  traffic;
    reencode_t reencode[BUDGETS];
    reencode_t dense[BUDGETS];
    fill_t     fill[SETS][2][2];    /* set, 1 or 8 banks, forward or reverse */
    limit_t    limit[2];            /* test rules, all overlapping */
} outcome_t;

static outcome_t  outcomes[POLICIES];
static reencode_t completion[BUDGETS][OCCUPANCIES][LIST_SIZES];

/* The chains and targets that the model follows by default */
static int default_policy(void)
{
    int p;
    for (p = 0; p < POLICIES; p++)
        if (strcmp(policies[p].name, "F2 bound again") == 0) return p;
    return -1;
}

static int fill_meets(const fill_t *f)
{
    return f->refused_slot == 0;
}

int main(int argc, char **argv)
{
    int traffic_seeds = 10;
    int traffic_rounds = 200;
    int reencode_seeds = 200;
    int dense_seeds = 30;
    int limit_seeds = 100;
    int fill_seeds = 10;
    int completion_seeds = 20;
    int only = -1;
    int chosen = default_policy();
    int budget_chosen = reencode_budget;
    int budget;
    int p;
    int seed;
    int i;

    for (i = 1; i < argc; i++) {
        if (strcmp(argv[i], "quick") == 0) {
            traffic_seeds = 2;
            traffic_rounds = 50;
            reencode_seeds = 20;
            dense_seeds = 10;
            limit_seeds = 10;
            fill_seeds = 2;
            completion_seeds = 4;
        } else if (strcmp(argv[i], "large") == 0) {
            traffic_seeds = 25;
            traffic_rounds = 200;
            reencode_seeds = 1000;
            dense_seeds = 300;
            limit_seeds = 500;
            fill_seeds = 20;
            completion_seeds = 100;
        } else if (strncmp(argv[i], "policy=", 7) == 0) {
            only = atoi(argv[i] + 7);
        }
    }

    self_check();
    printf("Self-checks: %s\n\n", self_failures ? "FAILED" : "passed");
    if (self_failures) return 1;
    if (chosen < 0) {
        printf("The default policy is missing from the sweep\n");
        return 1;
    }

    for (p = 0; p < POLICIES; p++) {
        outcome_t *o = &outcomes[p];
        int set;
        int size;
        int order;
        int all;
        if (only >= 0 && p != only) continue;
        memset(o, 0, sizeof(*o));
        policy_apply(&policies[p]);
        for (seed = 1; seed <= traffic_seeds; seed++) traffic_run(seed, traffic_rounds, &o->traffic);
        for (budget = 0; budget < BUDGETS; budget++) {
            reencode_budget = budget;
            for (seed = 1; seed <= reencode_seeds; seed++) reencode_run(seed, 5, 36, &o->reencode[budget]);
            for (seed = 1; seed <= dense_seeds; seed++) dense_run(seed, 5, &o->dense[budget]);
        }
        reencode_budget = budget_chosen;
        for (set = 0; set < SETS; set++)
            for (size = 0; size < 2; size++)
                for (order = 0; order < 2; order++) {
                    int seeds = set == SET_ALL || set == SET_NONE ? 1 : fill_seeds;
                    for (seed = 1; seed <= seeds; seed++)
                        fill_run(seed, size ? 8 : 1, set, order, &o->fill[set][size][order]);
                }
        for (all = 0; all < 2; all++)
            for (seed = 1; seed <= limit_seeds; seed++) limit_run(seed, all, &o->limit[all]);
    }

    if (only < 0 || only == chosen) {
        int occupancy;
        int size;
        policy_apply(&policies[chosen]);
        memset(completion, 0, sizeof(completion));
        for (budget = 0; budget < BUDGETS; budget++) {
            reencode_budget = budget;
            for (occupancy = 0; occupancy < OCCUPANCIES; occupancy++)
                for (size = 0; size < LIST_SIZES; size++)
                    for (seed = 1; seed <= completion_seeds; seed++)
                        completion_run(seed, 5, occupancy_percent[occupancy], list_size[size],
                                       &completion[budget][occupancy][size]);
        }
        reencode_budget = budget_chosen;
    }

    /* Traffic */
    printf("Traffic: IPv4 on 8 banks, 90%% occupancy, %d seeds x %d rounds of one DELETE and\n"
           "single-range INSERTs back to 90%%. Moves and slots per OK insert. Slots counts every slot\n"
           "of the rounds (the DELETE, refused INSERTs and the searches of failed chains included),\n"
           "against about 146, and Failed the part of them spent on refusals and failed chains.\n\n",
           traffic_seeds, traffic_rounds);
    printf("%-18s %8s %8s %8s %7s %6s %6s %7s %6s %6s %5s\n", "Policy", "Inserts", "OK", "NO_SLOT", "Rate",
           "Moves", "Chain", "Longest", "Slots", "Failed", "90%");
    for (p = 0; p < POLICIES; p++) {
        const traffic_t *t = &outcomes[p].traffic;
        if (only >= 0 && p != only) continue;
        printf("%-18s %8" PRId64 " %8" PRId64 " %8" PRId64 " %6.2f%% %6.2f %6.2f %7" PRId64 " %6.1f %6.1f %5s\n",
               policies[p].name, t->count.inserts, t->count.ok, t->count.no_slot,
               100.0 * ratio(t->count.no_slot, t->count.inserts), ratio(t->count.moves, t->count.ok),
               ratio(t->count.chain_candidates, t->count.chains), t->count.chain_longest,
               ratio(t->count.slots, t->count.ok), ratio(t->count.failed_slots, t->count.ok),
               t->rounds_below == 0 ? "held" : "NOT");
    }
    printf("\nFailed chains by cause (bound past the end, bound may not move, bound not beyond the\n"
           "inner limit, CHAIN_DEPTH, budget), decisions in which no chain could start or none for\n"
           "the budget, and windows full with hi after lo or again after a chain, in the traffic\n"
           "rounds and the PLACEs of both re-encode loads under the %s budget. Refused: NO_SLOT and\n"
           "TABLE_FULL of the fill.\n\n", budget_names[budget_chosen]);
    printf("%-18s %-8s %6s %8s %6s %6s %7s %8s %7s %8s %10s %8s\n", "Policy", "Load", "End", "Blocked", "Inner",
           "Depth", "Budget", "No start", "No B", "Crossed", "Full again", "Refused");
    for (p = 0; p < POLICIES; p++) {
        int load;
        if (only >= 0 && p != only) continue;
        for (load = 0; load < 3; load++) {
            static const char *loads[3] = {"traffic", "sparse", "dense"};
            const count_t *c = load == 0 ? &outcomes[p].traffic.count
                               : load == 1 ? &outcomes[p].reencode[budget_chosen].place_count
                                           : &outcomes[p].dense[budget_chosen].place_count;
            printf("%-18s %-8s %6" PRId64 " %8" PRId64 " %6" PRId64 " %6" PRId64 " %7" PRId64 " %8" PRId64 " %7" PRId64
                   " %8" PRId64 " %10" PRId64, load ? "" : policies[p].name, loads[load], c->failed_end,
                   c->failed_blocked, c->failed_inner, c->failed_depth, c->failed_budget, c->no_start,
                   c->budget_stop, c->crossed, c->window_passes);
            if (load == 0) printf(" %8d", outcomes[p].traffic.fill_refused);
            printf("\n");
        }
    }

    /* Re-encode */
    printf("\nRe-encode: 36 rules of the three profiles and 5 REENCODE rounds, %d seeds (sparse), and\n"
           "the profiles at %d%% or more with 5 rounds whose listed rules fit, %d seeds (dense), under\n"
           "a budget per listed rule, one budget set in list order, and one set by a search pass\n"
           "first. Slots: placement slots (searches, row writes and moves) of every command, refused\n"
           "ones included, per completed REENCODE. IPv4 to Egress: failed PLACEs by profile.\n\n",
           reencode_seeds, DENSE_LEAST, dense_seeds);
    printf("%-18s %-7s %-8s %8s %6s %8s %10s %7s %7s %7s %6s %6s %6s %9s\n", "Policy", "Load", "Budget",
           "Commands", "OK", "NO_SLOT", "TABLE_FULL", "PLACEs", "Moves", "Slots", "IPv4", "IPv6", "Egress",
           "INS fail");
    for (p = 0; p < POLICIES; p++) {
        int dense;
        if (only >= 0 && p != only) continue;
        for (dense = 0; dense < 2; dense++)
            for (budget = 0; budget < BUDGETS; budget++) {
                const reencode_t *r = dense ? &outcomes[p].dense[budget] : &outcomes[p].reencode[budget];
                char slots[16];
                printf("%-18s %-7s %-8s %8d %6d %8d %10d %7d %7" PRId64 " %7s %6d %6d %6d %4" PRId64 "/%" PRId64
                       "\n", dense || budget ? "" : policies[p].name, budget ? "" : dense ? "dense" : "sparse",
                       budget_names[budget], r->commands, r->ok, r->no_slot, r->table_full, r->places, r->moves,
                       per_ok(slots, sizeof(slots), r->place_count.slots, r->ok), r->failed_by_profile[0],
                       r->failed_by_profile[1],
                       r->failed_by_profile[2], r->inserts.no_slot, r->inserts.inserts);
                if (dense && r->sparse)
                    printf("%-18s   %d rounds began below %d%%\n", "", r->sparse, DENSE_LEAST);
            }
    }

    /* Completion rate */
    if (only < 0 || only == chosen) {
        int occupancy;
        int size;
        printf("\nCompletion: the profiles filled to each occupancy, then 5 REENCODE rounds of a list of\n"
               "4, 12 or 36 live rules drawn at random, each kept only while its profile's new entries\n"
               "fit, %d seeds, policy %s. Rate: OK of the commands issued. Slots: placement slots of\n"
               "every command per completed REENCODE. Moves: per command. Short: rounds without a list\n"
               "of the size that fits. Used: mean occupancy at the start of the commands.\n\n",
               completion_seeds, policies[chosen].name);
        printf("%-9s %-5s %-8s %8s %6s %8s %7s %7s %6s %6s %6s\n", "Occupancy", "List", "Budget", "Commands",
               "OK", "NO_SLOT", "Rate", "Slots", "Moves", "Short", "Used");
        for (occupancy = 0; occupancy < OCCUPANCIES; occupancy++)
            for (size = 0; size < LIST_SIZES; size++)
                for (budget = 0; budget < BUDGETS; budget++) {
                    const reencode_t *r = &completion[budget][occupancy][size];
                    char percent[8];
                    char listed[8];
                    char slots[16];
                    snprintf(percent, sizeof(percent), "%d%%", occupancy_percent[occupancy]);
                    snprintf(listed, sizeof(listed), "%d", list_size[size]);
                    printf("%-9s %-5s %-8s %8d %6d %8d %6.1f%% %7s %6.1f %6d %5.1f%%\n",
                           size || budget ? "" : percent, budget ? "" : listed, budget_names[budget],
                           r->commands, r->ok, r->no_slot, 100.0 * ratio(r->ok, r->commands),
                           per_ok(slots, sizeof(slots), r->place_count.slots, r->ok), ratio(r->moves, r->commands),
                           r->short_lists,
                           100.0 * ratio(r->used, r->positions));
                    if (r->below) printf("%-24s %d commands began 2 points or more below\n", "", r->below);
                }
    }

    /* Fill */
    printf("\nFill: rules in precedence order (forward) and in reverse order into an empty profile\n"
           "until the first refusal, %d seeds for generator rules. Each order gives the runs whose\n"
           "first refusal was TABLE_FULL and NO_SLOT, and the most free positions at a first NO_SLOT\n"
           "(N) and at a first TABLE_FULL (T).\n\n", fill_seeds);
    printf("%-18s %-22s %5s   %-24s   %-24s\n", "Policy", "Rules", "Banks", "Forward TF/NS  N free  T free",
           "Reverse TF/NS  N free  T free");
    for (p = 0; p < POLICIES; p++) {
        int set;
        int size;
        if (only >= 0 && p != only) continue;
        for (set = 0; set < SETS; set++)
            for (size = 0; size < 2; size++) {
                const fill_t *f = outcomes[p].fill[set][size];
                printf("%-18s %-22s %5d   %3d/%-3d %6d %7d     %3d/%-3d %6d %7d\n",
                       set == 0 && size == 0 ? policies[p].name : "", set_names[set], size ? 8 : 1,
                       f[0].refused_full, f[0].refused_slot, f[0].free_slot_most, f[0].free_full_most,
                       f[1].refused_full, f[1].refused_slot, f[1].free_slot_most, f[1].free_full_most);
            }
    }

    /* Move limit */
    printf("\nMove limit: 90 rules into one bank in random priority order, then a 30-entry rule\n"
           "ahead of all of them, %d seeds. Test rules: half with an exact destination port.\n\n",
           limit_seeds);
    printf("%-18s %-12s %5s %5s %8s %11s %10s %10s %8s\n", "Policy", "Rules", "Runs", "OK", "NO_SLOT",
           "Moves mean", "Moves most", "Overlapped", "Refused");
    for (p = 0; p < POLICIES; p++) {
        int all;
        if (only >= 0 && p != only) continue;
        for (all = 0; all < 2; all++) {
            const limit_t *l = &outcomes[p].limit[all];
            printf("%-18s %-12s %5d %5d %8d %11.1f %10d %10.1f %8d\n", all ? "" : policies[p].name,
                   all ? "all overlap" : "test", l->runs, l->ok, l->no_slot, ratio(l->moves, l->runs),
                   l->moves_most, ratio(l->overlapped, l->runs), l->refused_before);
        }
    }

    /* Summary */
    printf("\nSummary. G3: fill cells (rule set x 1 or 8 banks x order) whose first refusal was never\n"
           "NO_SLOT, of 20. RE: NO_SLOT of REENCODE commands under the %s budget. ML: 30-entry rule\n"
           "placed. TR: traffic.\n\n", budget_names[budget_chosen]);
    printf("%-18s %5s %12s %12s %10s %10s %8s %6s %6s\n", "Policy", "G3", "RE sparse", "RE dense", "ML test",
           "ML all", "TR rate", "Moves", "Slots");
    for (p = 0; p < POLICIES; p++) {
        const outcome_t *o = &outcomes[p];
        int cells = 0;
        int set;
        int size;
        int order;
        if (only >= 0 && p != only) continue;
        for (set = 0; set < SETS; set++)
            for (size = 0; size < 2; size++)
                for (order = 0; order < 2; order++) cells += fill_meets(&o->fill[set][size][order]);
        printf("%-18s %2d/20 %5d/%-6d %5d/%-6d %4d/%-5d %4d/%-5d %7.2f%% %6.2f %6.1f\n", policies[p].name, cells,
               o->reencode[budget_chosen].no_slot, o->reencode[budget_chosen].commands,
               o->dense[budget_chosen].no_slot, o->dense[budget_chosen].commands, o->limit[0].ok,
               o->limit[0].runs, o->limit[1].ok, o->limit[1].runs,
               100.0 * ratio(o->traffic.count.no_slot, o->traffic.count.inserts),
               ratio(o->traffic.count.moves, o->traffic.count.ok), ratio(o->traffic.count.slots, o->traffic.count.ok));
    }

    printf("\nInvariant checks: %s (%d failed)\n", check_failures ? "FAILED" : "passed", check_failures);
    return check_failures ? 1 : 0;
}

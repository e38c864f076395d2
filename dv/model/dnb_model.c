/* =============================================================================
 * dnb_model.c : Danube-ACL rule-level reference model
 * ============================================================================= */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "dnb_model.h"

/* =============================================================================
 * State
 * ============================================================================= */
typedef struct {
    int      used;
    int      profile;
    int      priority;
    int      rule_id;
    int      version;
    uint32_t addr[2][4];
    int      addr_len[2];
    int      port_lo[2];
    int      port_hi[2];
    int      value[DNB_FIELDS_VM];
    int      mask[DNB_FIELDS_VM];
    int      fault;
} dnb_rule_t;

static dnb_rule_t rules[DNB_MODEL_RULES];
static uint32_t   action_word[DNB_MODEL_ACT_WORDS];
static int        action_fault[DNB_MODEL_ACT_WORDS];
static int        code_fault[2][DNB_MODEL_LAYERS];
static int        profile_en;
static int        bank_bind;
static int        failsafe;
static uint32_t   miss_action[DNB_MODEL_PROFILES];

static const int field_width[DNB_FIELDS_VM] = {8, 6, 2, 4, 12, 3, 1};

/* Key bits that a profile's key carries for each value and mask field.
 * A rule cannot care about a bit that its key leaves out, so those bits are
 * treated as don't-care. */
static const int field_carried[DNB_MODEL_PROFILES][DNB_FIELDS_VM] = {
    /* IPv4   */ {0xff, 0x3f, 0x3, 0xf, 0xfff, 0x7, 0x0},
    /* IPv6   */ {0xff, 0x16, 0x3, 0xf, 0x000, 0x0, 0x0},
    /* egress */ {0xff, 0x3f, 0x3, 0xf, 0xfff, 0x0, 0x1},
};

static const int code_layers[DNB_MODEL_PROFILES] = {2, 1, 2};

/* Rules managed by commands, one table per command outcome. The table of
 * sequence number n is the one after the n-th completed command. */
typedef struct {
    int mode;
    int lo;
    int hi;
    int layer;
    int code;
} dnb_port_field_t;

typedef struct {
    int              in_use;
    int              profile;
    int              priority;
    int              version;
    uint32_t         action;
    uint32_t         value[DNB_MODEL_KEY_WORDS];
    uint32_t         mask[DNB_MODEL_KEY_WORDS];
    dnb_port_field_t port[2];
    int              entries;
} dnb_cmd_rule_t;

typedef struct {
    dnb_cmd_rule_t rule[DNB_MODEL_RULE_IDS];
} dnb_table_t;

typedef struct {
    int valid;
    int lo;
    int hi;
} dnb_code_entry_t;

static dnb_table_t      snapshot[DNB_MODEL_SNAPSHOTS];
static int              tip_seq;
static int              last_version[DNB_MODEL_RULE_IDS];
static dnb_code_entry_t code_bank[2][2][DNB_MODEL_LAYERS][DNB_MODEL_SLOTS];
static int              active_phase;
static int              idle_known;
static int              rt_fault[DNB_MODEL_RULE_IDS];
static int              code_entry_fault[2][DNB_MODEL_LAYERS][DNB_MODEL_SLOTS];

/* Re-encode buffer image in 32-bit words: four code tables of 64 slots,
 * then the list at word 256, eight words to an entry */
#define RE_TABLE_WORDS 256
#define RE_ENTRY_WORDS 8
#define RE_BUF_WORDS   (RE_TABLE_WORDS + DNB_MODEL_RULE_IDS * RE_ENTRY_WORDS)

static uint32_t re_buf[RE_BUF_WORDS];
/* The list as the second read of the buffer returns it, equal to re_buf
 * unless the test changed the buffer between the two reads */
static uint32_t re_buf_second[RE_BUF_WORDS];

#define MODE_ANY   0
#define MODE_RANGE 1
#define MODE_CODED 2
#define MODE_BAD   3

/* =============================================================================
 * Configuration
 * ============================================================================= */
void dnb_model_reset(void)
{
    int p;

    memset(rules, 0, sizeof(rules));
    memset(action_word, 0, sizeof(action_word));
    memset(action_fault, 0, sizeof(action_fault));
    memset(code_fault, 0, sizeof(code_fault));
    memset(code_entry_fault, 0, sizeof(code_entry_fault));
    profile_en = 0;
    bank_bind  = 0;
    failsafe   = 0x15;
    for (p = 0; p < DNB_MODEL_PROFILES; p++)
        miss_action[p] = 1;
    memset(snapshot, 0, sizeof(snapshot));
    memset(last_version, 0, sizeof(last_version));
    memset(code_bank, 0, sizeof(code_bank));
    memset(rt_fault, 0, sizeof(rt_fault));
    memset(re_buf, 0, sizeof(re_buf));
    active_phase = 0;
    idle_known   = 1;
    tip_seq = 0;
}

void dnb_model_config(int new_profile_en, int new_bank_bind, int new_failsafe)
{
    profile_en = new_profile_en & 0x7;
    bank_bind  = new_bank_bind & 0xffff;
    failsafe   = new_failsafe & 0x3f;
}

void dnb_model_miss_action(int profile, int action)
{
    if (profile >= 0 && profile < DNB_MODEL_PROFILES)
        miss_action[profile] = (uint32_t)action;
}

void dnb_model_action_write(int addr, int action)
{
    addr &= DNB_MODEL_ACT_WORDS - 1;
    action_word[addr]  = (uint32_t)action;
    action_fault[addr] = DNB_FAULT_NONE;
}

void dnb_model_action_fault(int addr, int fault)
{
    action_fault[addr & (DNB_MODEL_ACT_WORDS - 1)] = fault;
}

void dnb_model_code_fault(int field, int layer, int on)
{
    code_fault[field & 1][layer & 1] = on != 0;
}

/* =============================================================================
 * Rules
 * ============================================================================= */
int dnb_model_rule_add(int profile, int priority, int rule_id, int version)
{
    int h;
    int f;

    for (h = 0; h < DNB_MODEL_RULES; h++)
        if (!rules[h].used)
            break;
    if (h == DNB_MODEL_RULES)
        return -1;

    memset(&rules[h], 0, sizeof(rules[h]));
    rules[h].used     = 1;
    rules[h].profile  = profile;
    rules[h].priority = priority & 0xffff;
    rules[h].rule_id  = rule_id & 0x3ff;
    rules[h].version  = version & 1;
    rules[h].port_hi[0] = 0xffff;
    rules[h].port_hi[1] = 0xffff;
    for (f = 0; f < DNB_FIELDS_VM; f++)
        rules[h].mask[f] = (1 << field_width[f]) - 1;
    return h;
}

static int valid_handle(int handle)
{
    return handle >= 0 && handle < DNB_MODEL_RULES && rules[handle].used;
}

void dnb_model_rule_addr(int handle, int dst, const svBitVecVal *addr, int length)
{
    int w;

    if (!valid_handle(handle))
        return;
    for (w = 0; w < 4; w++)
        rules[handle].addr[dst & 1][w] = addr[w];
    rules[handle].addr_len[dst & 1] = length;
}

void dnb_model_rule_ports(int handle, int src_lo, int src_hi, int dst_lo, int dst_hi)
{
    if (!valid_handle(handle))
        return;
    rules[handle].port_lo[0] = src_lo & 0xffff;
    rules[handle].port_hi[0] = src_hi & 0xffff;
    rules[handle].port_lo[1] = dst_lo & 0xffff;
    rules[handle].port_hi[1] = dst_hi & 0xffff;
}

void dnb_model_rule_field(int handle, int field, int value, int mask)
{
    int all;

    if (!valid_handle(handle) || field < 0 || field >= DNB_FIELDS_VM)
        return;
    all = (1 << field_width[field]) - 1;
    rules[handle].value[field] = value & all;
    rules[handle].mask[field]  = mask & all;
}

void dnb_model_rule_fault(int handle, int fault)
{
    if (valid_handle(handle))
        rules[handle].fault = fault;
}

void dnb_model_rule_remove(int handle)
{
    if (valid_handle(handle))
        rules[handle].used = 0;
}

int dnb_model_rule_count(void)
{
    int h;
    int n = 0;

    for (h = 0; h < DNB_MODEL_RULES; h++)
        n += rules[h].used;
    return n;
}

/* =============================================================================
 * Matching
 * ============================================================================= */

/* Leading length bits of a width-bit address, word 0 holding bits 31:0 */
static int prefix_match(const uint32_t *key, const uint32_t *value, int length, int width)
{
    int bit;

    if (length > width)
        length = width;
    for (bit = width - 1; bit >= width - length; bit--) {
        uint32_t k = (key[bit / 32] >> (bit % 32)) & 1u;
        uint32_t v = (value[bit / 32] >> (bit % 32)) & 1u;
        if (k != v)
            return 0;
    }
    return 1;
}

typedef struct {
    int      profile;
    uint32_t addr[2][4];
    int      port[2];
    int      field[DNB_FIELDS_VM];
} dnb_packet_t;

static int rule_contains(const dnb_rule_t *r, const dnb_packet_t *pkt)
{
    int width = pkt->profile == DNB_MODEL_PROF_IPV6 ? 128 : 32;
    int i;

    for (i = 0; i < 2; i++) {
        if (!prefix_match(pkt->addr[i], r->addr[i], r->addr_len[i], width))
            return 0;
        if (pkt->port[i] < r->port_lo[i] || pkt->port[i] > r->port_hi[i])
            return 0;
    }
    for (i = 0; i < DNB_FIELDS_VM; i++) {
        int care = ~r->mask[i] & field_carried[pkt->profile][i];
        if (((pkt->field[i] ^ r->value[i]) & care) != 0)
            return 0;
    }
    return 1;
}

/* Priority 0 first, then the lower rule ID */
static int precedes(const dnb_rule_t *a, const dnb_rule_t *b)
{
    if (a->priority != b->priority)
        return a->priority < b->priority;
    return a->rule_id < b->rule_id;
}

static int profile_has_bank(int profile)
{
    int b;

    for (b = 0; b < DNB_MODEL_BANKS; b++)
        if (((bank_bind >> (2 * b)) & 3) == profile + 1)
            return 1;
    return 0;
}

static uint32_t failsafe_action(int profile)
{
    return (uint32_t)((failsafe >> (2 * profile)) & 3);
}

/* =============================================================================
 * Lookup
 * ============================================================================= */
static const dnb_cmd_rule_t *table_winner(const dnb_table_t *table, const dnb_packet_t *pkt,
                                          const uint32_t *key, int *winner_id);
static void packet_key(const dnb_packet_t *pkt, int ip_version, uint32_t *key);

static int lookup_core(const dnb_table_t *table, int ip_version, int direction,
                       const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                       int src_port, int dst_port, int protocol, int tcp_flags,
                       int frag_flags, int ingress_port, int egress_port,
                       int vlan_id, int vlan_pri,
                       int *profile, int *hit, int *rule_id, int *action,
                       int *error)
{
    dnb_packet_t pkt;
    const dnb_rule_t *best = NULL;
    const dnb_cmd_rule_t *managed;
    uint32_t key[DNB_MODEL_KEY_WORDS];
    int managed_id = -1;
    int best_handle = -1;
    int code_err = 0;
    int h;
    int w;
    int l;

    /* Profile and packet view */
    memset(&pkt, 0, sizeof(pkt));
    if (direction & 1)
        pkt.profile = DNB_MODEL_PROF_EGRESS;
    else
        pkt.profile = (ip_version & 1) ? DNB_MODEL_PROF_IPV6 : DNB_MODEL_PROF_IPV4;

    /* The egress key carries IPv4 addresses only, zero for IPv6 packets */
    for (w = 0; w < 4; w++) {
        int keep = pkt.profile == DNB_MODEL_PROF_IPV6 ||
                   (w == 0 && !(pkt.profile == DNB_MODEL_PROF_EGRESS && (ip_version & 1)));
        pkt.addr[0][w] = keep ? src_addr[w] : 0;
        pkt.addr[1][w] = keep ? dst_addr[w] : 0;
    }
    pkt.port[0] = src_port & 0xffff;
    pkt.port[1] = dst_port & 0xffff;
    pkt.field[DNB_FIELD_PROTOCOL]   = protocol & 0xff;
    pkt.field[DNB_FIELD_TCP_FLAGS]  = tcp_flags & 0x3f;
    pkt.field[DNB_FIELD_FRAG]       = frag_flags & 0x3;
    pkt.field[DNB_FIELD_PORT_ID]    = (pkt.profile == DNB_MODEL_PROF_EGRESS ? egress_port : ingress_port) & 0xf;
    pkt.field[DNB_FIELD_VLAN_ID]    = vlan_id & 0xfff;
    pkt.field[DNB_FIELD_VLAN_PRI]   = vlan_pri & 0x7;
    pkt.field[DNB_FIELD_IP_VERSION] = ip_version & 1;

    *profile = pkt.profile;
    *hit     = 0;
    *rule_id = 0;
    *action  = (int)miss_action[pkt.profile];
    *error   = 0;

    /* Disabled profile or no bank */
    if (!((profile_en >> pkt.profile) & 1) || !profile_has_bank(pkt.profile))
        return -1;

    /* Winner by precedence */
    for (h = 0; h < DNB_MODEL_RULES; h++) {
        const dnb_rule_t *r = &rules[h];
        if (!r->used || r->profile != pkt.profile)
            continue;
        if (!rule_contains(r, &pkt))
            continue;
        if (best == NULL || precedes(r, best)) {
            best = r;
            best_handle = h;
        }
    }

    /* Rules of the command table compete on the same precedence */
    packet_key(&pkt, ip_version, key);
    managed = table_winner(table, &pkt, key, &managed_id);
    if (managed != NULL &&
        (best == NULL || managed->priority < best->priority ||
         (managed->priority == best->priority && managed_id < best->rule_id))) {
        best = NULL;
        best_handle = -1;
    } else {
        managed = NULL;
    }

    if (best != NULL) {
        *hit     = 1;
        *rule_id = best->rule_id;
    } else if (managed != NULL) {
        *hit     = 1;
        *rule_id = managed_id;
    }

    /* Result selection, first matching line wins */
    for (l = 0; l < code_layers[pkt.profile]; l++)
        code_err |= code_fault[0][l] | code_fault[1][l];

    if (code_err) {
        *action = (int)failsafe_action(pkt.profile);
        *error  = 1;
    } else if (best != NULL && best->fault == DNB_FAULT_ROW) {
        *action = (int)failsafe_action(pkt.profile);
        *error  = 1;
    } else if (best != NULL) {
        int addr = (best->version << 10) | best->rule_id;
        if (action_fault[addr] == DNB_FAULT_DOUBLE) {
            *action = (int)failsafe_action(pkt.profile);
            *error  = 1;
        } else {
            *action = (int)action_word[addr];
        }
    } else if (managed != NULL) {
        *action = (int)managed->action;
    }
    return best_handle;
}

int dnb_model_lookup(int ip_version, int direction,
                     const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                     int src_port, int dst_port, int protocol, int tcp_flags,
                     int frag_flags, int ingress_port, int egress_port,
                     int vlan_id, int vlan_pri,
                     int *profile, int *hit, int *rule_id, int *action,
                     int *error)
{
    return lookup_core(&snapshot[tip_seq % DNB_MODEL_SNAPSHOTS], ip_version, direction,
                       src_addr, dst_addr, src_port, dst_port, protocol, tcp_flags,
                       frag_flags, ingress_port, egress_port, vlan_id, vlan_pri,
                       profile, hit, rule_id, action, error);
}

/* Lookup in the table after command seq, which must be one of the last
 * DNB_MODEL_SNAPSHOTS tables */
int dnb_model_lookup_seq(int seq, int ip_version, int direction,
                         const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                         int src_port, int dst_port, int protocol, int tcp_flags,
                         int frag_flags, int ingress_port, int egress_port,
                         int vlan_id, int vlan_pri,
                         int *profile, int *hit, int *rule_id, int *action,
                         int *error)
{
    if (seq < 0 || seq > tip_seq || tip_seq - seq >= DNB_MODEL_SNAPSHOTS)
        return -2;
    return lookup_core(&snapshot[seq % DNB_MODEL_SNAPSHOTS], ip_version, direction,
                       src_addr, dst_addr, src_port, dst_port, protocol, tcp_flags,
                       frag_flags, ingress_port, egress_port, vlan_id, vlan_pri,
                       profile, hit, rule_id, action, error);
}

/* =============================================================================
 * Range to prefix expansion
 * ============================================================================= */

/* Minimal prefix cover of [lo, hi] over width bits. Each step takes the
 * largest aligned block that starts at lo and stays inside the range. */
int dnb_range_prefixes(int lo, int hi, int width, int *value, int *mask)
{
    uint32_t top = width >= 32 ? 0xffffffffu : ((1u << width) - 1u);
    uint32_t low = (uint32_t)lo & top;
    uint32_t high = (uint32_t)hi & top;
    int n = 0;

    if (low > high)
        return 0;

    for (;;) {
        uint32_t size = 1;

        while (size <= top / 2 + 1 &&
               (low & (size * 2 - 1)) == 0 &&
               (uint64_t)low + size * 2 - 1 <= high)
            size *= 2;
        if (n < DNB_MODEL_MAX_PREFIX) {
            value[n] = (int)low;
            mask[n]  = (int)(size - 1);
        }
        n++;
        if ((uint64_t)low + size - 1 >= high)
            break;
        low += size;
    }
    return n;
}

/* Every point of the width-bit space lies in exactly one prefix if it lies in
 * [lo, hi], and in none otherwise. Returns the number of wrong points. */
int dnb_prefix_cover_check(int lo, int hi, int width, int count,
                           const int *value, const int *mask)
{
    uint32_t points = 1u << width;
    uint32_t x;
    int bad = 0;
    int i;

    for (x = 0; x < points; x++) {
        int covered = 0;
        int inside = (int)x >= lo && (int)x <= hi;
        for (i = 0; i < count; i++)
            if (((x ^ (uint32_t)value[i]) & ~(uint32_t)mask[i] & (points - 1)) == 0)
                covered++;
        if (covered != (inside ? 1 : 0))
            bad++;
    }
    return bad;
}

/* =============================================================================
 * MSIS layering
 * ============================================================================= */

/* Layering by maximum size independent sets, as described in "Layered
 * Interval Codes for TCAM-based Classification", section III-B (a). Each
 * layer is a maximum set of mutually disjoint intervals among those not yet
 * layered, found by taking intervals in order of their upper bound. Two
 * layers of at most 64 slots are available, so a layer is cut to its first
 * 64 members in ascending order and the rest stay for the next layer. Equal
 * ranges share one slot. Ranges left over get layer -1 and must be expanded
 * to prefixes. Slots are numbered in ascending order of the bounds. */
typedef struct {
    int lo;
    int hi;
    int layer;
    int slot;
} dnb_interval_t;

static int interval_by_hi(const void *a, const void *b)
{
    const dnb_interval_t *x = (const dnb_interval_t *)a;
    const dnb_interval_t *y = (const dnb_interval_t *)b;

    if (x->hi != y->hi)
        return x->hi < y->hi ? -1 : 1;
    if (x->lo != y->lo)
        return x->lo > y->lo ? -1 : 1;
    return 0;
}

int dnb_msis_layering(int count, const int *lo, const int *hi, int *layer, int *slot)
{
    dnb_interval_t set[DNB_MODEL_MAX_RANGES];
    int distinct = 0;
    int layers_used = 0;
    int i;
    int j;
    int l;

    if (count > DNB_MODEL_MAX_RANGES)
        count = DNB_MODEL_MAX_RANGES;

    /* Distinct intervals */
    for (i = 0; i < count; i++) {
        for (j = 0; j < distinct; j++)
            if (set[j].lo == lo[i] && set[j].hi == hi[i])
                break;
        if (j == distinct) {
            set[distinct].lo    = lo[i];
            set[distinct].hi    = hi[i];
            set[distinct].layer = -1;
            set[distinct].slot  = -1;
            distinct++;
        }
    }
    qsort(set, (size_t)distinct, sizeof(set[0]), interval_by_hi);

    /* Greedy maximum independent set per layer */
    for (l = 0; l < DNB_MODEL_LAYERS; l++) {
        int last_hi = -1;
        int taken = 0;
        for (i = 0; i < distinct && taken < DNB_MODEL_SLOTS; i++) {
            if (set[i].layer >= 0 || set[i].lo <= last_hi)
                continue;
            set[i].layer = l;
            set[i].slot  = taken++;
            last_hi = set[i].hi;
        }
        if (taken > 0)
            layers_used = l + 1;
    }

    /* Back to the caller's order */
    for (i = 0; i < count; i++) {
        layer[i] = -1;
        slot[i]  = -1;
        for (j = 0; j < distinct; j++) {
            if (set[j].lo == lo[i] && set[j].hi == hi[i]) {
                layer[i] = set[j].layer;
                slot[i]  = set[j].slot;
                break;
            }
        }
    }
    return layers_used;
}

/* =============================================================================
 * Rule commands
 * ============================================================================= */

/* Field positions of the key formats */
typedef struct {
    int width;
    int port[2];
    int code[2][DNB_MODEL_LAYERS];
} dnb_layout_t;

static const dnb_layout_t layout_v4 = {160, {65, 81}, {{105, 112}, {119, 126}}};
static const dnb_layout_t layout_v6 = {320, {257, 273}, {{297, -1}, {304, -1}}};

static const dnb_layout_t *layout_of(int profile)
{
    return profile == DNB_MODEL_PROF_IPV6 ? &layout_v6 : &layout_v4;
}

static uint32_t get_bits(const uint32_t *words, int pos, int width)
{
    uint32_t v = 0;
    int i;

    for (i = 0; i < width; i++)
        v |= ((words[(pos + i) / 32] >> ((pos + i) % 32)) & 1u) << i;
    return v;
}

static void put_bits(uint32_t *words, int pos, int width, uint32_t value)
{
    int i;

    for (i = 0; i < width; i++) {
        uint32_t bit = 1u << ((pos + i) % 32);
        if ((value >> i) & 1u)
            words[(pos + i) / 32] |= bit;
        else
            words[(pos + i) / 32] &= ~bit;
    }
}

/* Key bits that the block fills in, which the command's VALUE and MASK leave
 * zero: the phase bit, both port fields, every code field and, for the
 * 160-bit formats, bits 319:160 */
static void fill_bits(int profile, uint32_t *fill)
{
    const dnb_layout_t *l = layout_of(profile);
    int f;
    int layer;

    memset(fill, 0, DNB_MODEL_KEY_WORDS * sizeof(uint32_t));
    put_bits(fill, 0, 1, 1);
    for (f = 0; f < 2; f++) {
        put_bits(fill, l->port[f], 16, 0xffff);
        for (layer = 0; layer < DNB_MODEL_LAYERS; layer++)
            if (l->code[f][layer] >= 0)
                put_bits(fill, l->code[f][layer], 7, 0x7f);
    }
    if (l->width == 160)
        for (f = 5; f < DNB_MODEL_KEY_WORDS; f++)
            fill[f] = 0xffffffffu;
}

/* Key of a packet in its profile's format, phase, ports and codes zero */
static void packet_key(const dnb_packet_t *pkt, int ip_version, uint32_t *key)
{
    int w;

    memset(key, 0, DNB_MODEL_KEY_WORDS * sizeof(uint32_t));
    if (pkt->profile == DNB_MODEL_PROF_IPV6) {
        for (w = 0; w < 4; w++) {
            put_bits(key, 1 + 32 * w, 32, pkt->addr[0][w]);
            put_bits(key, 129 + 32 * w, 32, pkt->addr[1][w]);
        }
        put_bits(key, 289, 8, (uint32_t)pkt->field[DNB_FIELD_PROTOCOL]);
        put_bits(key, 311, 4, (uint32_t)pkt->field[DNB_FIELD_PORT_ID]);
        put_bits(key, 315, 1, (uint32_t)(pkt->field[DNB_FIELD_TCP_FLAGS] >> 1) & 1u);
        put_bits(key, 316, 1, (uint32_t)(pkt->field[DNB_FIELD_TCP_FLAGS] >> 4) & 1u);
        put_bits(key, 317, 1, (uint32_t)(pkt->field[DNB_FIELD_TCP_FLAGS] >> 2) & 1u);
        put_bits(key, 318, 2, (uint32_t)pkt->field[DNB_FIELD_FRAG]);
        return;
    }
    put_bits(key, 1, 32, pkt->addr[0][0]);
    put_bits(key, 33, 32, pkt->addr[1][0]);
    put_bits(key, 97, 8, (uint32_t)pkt->field[DNB_FIELD_PROTOCOL]);
    put_bits(key, 133, 6, (uint32_t)pkt->field[DNB_FIELD_TCP_FLAGS]);
    put_bits(key, 139, 2, (uint32_t)pkt->field[DNB_FIELD_FRAG]);
    put_bits(key, 141, 4, (uint32_t)pkt->field[DNB_FIELD_PORT_ID]);
    put_bits(key, 145, 12, (uint32_t)pkt->field[DNB_FIELD_VLAN_ID]);
    if (pkt->profile == DNB_MODEL_PROF_IPV4)
        put_bits(key, 157, 3, (uint32_t)pkt->field[DNB_FIELD_VLAN_PRI]);
    else
        put_bits(key, 157, 1, (uint32_t)ip_version & 1u);
}

/* A rule contains a packet when every key bit it cares about matches and each
 * RANGE or CODED port lies in [LO, HI]. The filled-in bits are zero in both
 * VALUE and MASK, so the key's zeros there match. */
static int cmd_rule_contains(const dnb_cmd_rule_t *r, const dnb_packet_t *pkt,
                             const uint32_t *key)
{
    int w;
    int f;

    for (w = 0; w < DNB_MODEL_KEY_WORDS; w++)
        if (((key[w] ^ r->value[w]) & ~r->mask[w]) != 0)
            return 0;
    for (f = 0; f < 2; f++)
        if (r->port[f].mode != MODE_ANY &&
            (pkt->port[f] < r->port[f].lo || pkt->port[f] > r->port[f].hi))
            return 0;
    return 1;
}

static const dnb_cmd_rule_t *table_winner(const dnb_table_t *table, const dnb_packet_t *pkt,
                                          const uint32_t *key, int *winner_id)
{
    const dnb_cmd_rule_t *best = NULL;
    uint32_t fill[DNB_MODEL_KEY_WORDS];
    uint32_t masked[DNB_MODEL_KEY_WORDS];
    int id;
    int w;

    /* Filled-in bits are compared as zero */
    fill_bits(pkt->profile, fill);
    for (w = 0; w < DNB_MODEL_KEY_WORDS; w++)
        masked[w] = key[w] & ~fill[w];

    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        const dnb_cmd_rule_t *r = &table->rule[id];
        if (!r->in_use || r->profile != pkt->profile)
            continue;
        if (!cmd_rule_contains(r, pkt, masked))
            continue;
        if (best == NULL || r->priority < best->priority) {
            best = r;
            *winner_id = id;
        }
    }
    return best;
}

/* -----------------------------------------------------------------------------
 * Code tables and free rows
 * ----------------------------------------------------------------------------- */

/* The testbench reports every entry of the active bank after a flip */
void dnb_model_code_entry(int field, int layer, int slot, int valid, int lo, int hi)
{
    dnb_code_entry_t *e = &code_bank[active_phase][field & 1][layer & 1][slot & (DNB_MODEL_SLOTS - 1)];

    e->valid = valid != 0;
    e->lo    = lo & 0xffff;
    e->hi    = hi & 0xffff;
}

static int field_count(const dnb_port_field_t *f)
{
    int value[DNB_MODEL_MAX_PREFIX];
    int mask[DNB_MODEL_MAX_PREFIX];

    if (f->mode != MODE_RANGE)
        return 1;
    return dnb_range_prefixes(f->lo, f->hi, 16, value, mask);
}

/* FREE rows of a profile's banks, or row pairs of its IPv6 bank pairs */
static int table_free_rows(const dnb_table_t *t, int profile)
{
    int capacity = 0;
    int used = 0;
    int b;
    int id;

    for (b = 0; b < DNB_MODEL_BANKS; b++) {
        int bind = (bank_bind >> (2 * b)) & 3;
        if (bind != profile + 1)
            continue;
        if (profile == DNB_MODEL_PROF_IPV6 &&
            ((b & 1) != 0 || ((bank_bind >> (2 * (b + 1))) & 3) != bind))
            continue;
        capacity += 128;
    }
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++)
        if (t->rule[id].in_use && t->rule[id].profile == profile)
            used += t->rule[id].entries;
    return capacity - used;
}

int dnb_model_free_rows(int profile)
{
    return table_free_rows(&snapshot[tip_seq % DNB_MODEL_SNAPSHOTS], profile);
}

/* -----------------------------------------------------------------------------
 * Checks of a command record
 * ----------------------------------------------------------------------------- */
static uint32_t rec_bits(const svBitVecVal *rec, int pos, int width)
{
    return get_bits((const uint32_t *)rec, pos, width);
}

static void read_field(const svBitVecVal *rec, int pos, dnb_port_field_t *f)
{
    f->lo    = (int)rec_bits(rec, pos, 16);
    f->hi    = (int)rec_bits(rec, pos + 16, 16);
    f->mode  = (int)rec_bits(rec, pos + 32, 2);
    f->layer = (int)rec_bits(rec, pos + 36, 1);
    f->code  = (int)rec_bits(rec, pos + 40, 7);
}

/* Mode, range order, layer and code of both port fields, the source field
 * first, as INSERT, MODIFY and REENCODE check them. Returns OK or MALFORMED. */
static int field_checks(const dnb_port_field_t field[2], int profile, int *reason)
{
    int f;
    for (f = 0; f < 2; f++)
        if (field[f].mode == MODE_BAD) {
            *reason = DNB_RSN_FIELD_MODE;
            return DNB_ST_MALFORMED;
        }
    for (f = 0; f < 2; f++)
        if (field[f].mode != MODE_ANY && field[f].lo > field[f].hi) {
            *reason = DNB_RSN_RANGE_ORDER;
            return DNB_ST_MALFORMED;
        }
    for (f = 0; f < 2; f++)
        if (field[f].mode == MODE_CODED && field[f].layer == 1 &&
            profile == DNB_MODEL_PROF_IPV6) {
            *reason = DNB_RSN_LAYER;
            return DNB_ST_MALFORMED;
        }
    for (f = 0; f < 2; f++)
        if (field[f].mode == MODE_CODED && (field[f].code == 0 || field[f].code > 64)) {
            *reason = DNB_RSN_CODE;
            return DNB_ST_MALFORMED;
        }
    return DNB_ST_OK;
}

/* Status of a record against a table, in the order of the specification's
 * checks. On OK the new rule is returned in out. */
static int cmd_check(const svBitVecVal *rec, const dnb_table_t *t, int *reason,
                     int *entries, dnb_cmd_rule_t *out)
{
    const uint32_t *words = (const uint32_t *)rec;
    int opcode  = (int)rec_bits(rec, 0, 4);
    int profile = (int)rec_bits(rec, 8, 2);
    int rule_id = (int)rec_bits(rec, 16, 10);
    dnb_port_field_t field[2];
    uint32_t fill[DNB_MODEL_KEY_WORDS];
    int f;
    int w;
    int count;

    *reason  = DNB_RSN_NONE;
    *entries = 0;

    /* Checks 1 and 2 on W0 */
    if (opcode < DNB_CMD_OP_INSERT || opcode > DNB_CMD_OP_MODIFY) {
        *reason = DNB_RSN_OPCODE;
        return DNB_ST_MALFORMED;
    }
    if ((words[0] & 0xfc00fcf0u) != 0) {
        *reason = DNB_RSN_RESERVED;
        return DNB_ST_MALFORMED;
    }

    if (opcode != DNB_CMD_OP_DELETE) {
        /* Check 3 */
        if (profile == 3) {
            *reason = DNB_RSN_PROFILE;
            return DNB_ST_MALFORMED;
        }

        /* Check 4, reserved bits of W1 to W15 */
        read_field(rec, 128, &field[0]);
        read_field(rec, 192, &field[1]);
        fill_bits(profile, fill);
        if (words[3] != 0 || (words[5] & 0xffff80ecu) != 0 || (words[7] & 0xffff80ecu) != 0 ||
            words[28] != 0 || words[29] != 0 || words[30] != 0 || words[31] != 0) {
            *reason = DNB_RSN_RESERVED;
            return DNB_ST_MALFORMED;
        }
        for (w = 0; w < DNB_MODEL_KEY_WORDS; w++) {
            if (((words[8 + w] | words[18 + w]) & fill[w]) != 0) {
                *reason = DNB_RSN_RESERVED;
                return DNB_ST_MALFORMED;
            }
        }

        /* Fields that a mode requires to be zero are taken as reserved */
        for (f = 0; f < 2; f++) {
            if ((field[f].mode == MODE_ANY &&
                 (field[f].lo | field[f].hi | field[f].layer | field[f].code) != 0) ||
                (field[f].mode == MODE_RANGE && (field[f].layer | field[f].code) != 0)) {
                *reason = DNB_RSN_RESERVED;
                return DNB_ST_MALFORMED;
            }
        }

        /* Checks 5 to 8 */
        if (field_checks(field, profile, reason) != DNB_ST_OK)
            return DNB_ST_MALFORMED;

        /* Check 9 */
        for (w = 0; w < DNB_MODEL_KEY_WORDS; w++)
            if ((words[8 + w] & words[18 + w]) != 0) {
                *reason = DNB_RSN_VALUE_MASK;
                return DNB_ST_MALFORMED;
            }

        /* Check 10 */
        for (f = 0; f < 2; f++) {
            const dnb_code_entry_t *e;
            if (field[f].mode != MODE_CODED)
                continue;
            e = &code_bank[active_phase][f][field[f].layer][field[f].code - 1];
            if (!e->valid || e->lo != field[f].lo || e->hi != field[f].hi) {
                *reason = DNB_RSN_CODE_TABLE;
                return DNB_ST_MALFORMED;
            }
        }
    }

    /* Check 11 */
    if (rt_fault[rule_id])
        return DNB_ST_UNCORRECTABLE;

    /* Checks 12 to 14 against the rule table */
    if (opcode == DNB_CMD_OP_INSERT && t->rule[rule_id].in_use)
        return DNB_ST_EXISTS;
    if (opcode != DNB_CMD_OP_INSERT && !t->rule[rule_id].in_use)
        return DNB_ST_NOT_FOUND;
    if (opcode == DNB_CMD_OP_MODIFY && t->rule[rule_id].profile != profile) {
        *reason = DNB_RSN_PROFILE_CHANGE;
        return DNB_ST_MALFORMED;
    }
    if (opcode == DNB_CMD_OP_DELETE)
        return DNB_ST_OK;

    /* Check 15 */
    count = field_count(&field[0]) * field_count(&field[1]);
    if (count > table_free_rows(t, profile))
        return DNB_ST_TABLE_FULL;

    *entries = count;
    if (out != NULL) {
        memset(out, 0, sizeof(*out));
        out->in_use   = 1;
        out->profile  = profile;
        out->priority = (int)rec_bits(rec, 32, 16);
        out->action   = words[2];
        for (w = 0; w < DNB_MODEL_KEY_WORDS; w++) {
            out->value[w] = words[8 + w];
            out->mask[w]  = words[18 + w];
        }
        out->port[0] = field[0];
        out->port[1] = field[1];
        out->entries = count;
    }
    return DNB_ST_OK;
}

/* Status that the record would get now, nothing changed */
int dnb_model_cmd_check(const svBitVecVal *record, int *reason, int *entries)
{
    if (rec_bits(record, 0, 4) == DNB_CMD_OP_REENCODE)
        return dnb_model_reencode_check(record, reason, entries);
    return cmd_check(record, &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS], reason, entries, NULL);
}

/* Applies the next completed command and returns the new sequence number.
 * status gets the model's own status. NO_SLOT cannot be foreseen by rule
 * semantics, so with no_slot set a command that would succeed leaves the
 * table as it was and its status is NO_SLOT. */
int dnb_model_cmd_apply(const svBitVecVal *record, int no_slot, int *status, int *reason,
                        int *entries)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    dnb_table_t *next = &snapshot[(tip_seq + 1) % DNB_MODEL_SNAPSHOTS];
    dnb_cmd_rule_t rule;
    int opcode  = (int)rec_bits(record, 0, 4);
    int rule_id = (int)rec_bits(record, 16, 10);

    if (opcode == DNB_CMD_OP_REENCODE)
        return dnb_model_reencode_apply(record, no_slot ? DNB_ST_NO_SLOT : DNB_ST_OK, status,
                                        reason, entries);
    *status = cmd_check(record, tip, reason, entries, &rule);
    if (next != tip)
        memcpy(next, tip, sizeof(*next));
    if (*status == DNB_ST_OK && no_slot && opcode != DNB_CMD_OP_DELETE) {
        *status = DNB_ST_NO_SLOT;
    } else if (*status == DNB_ST_OK) {
        if (opcode == DNB_CMD_OP_DELETE) {
            next->rule[rule_id].in_use = 0;
        } else {
            rule.version = opcode == DNB_CMD_OP_MODIFY ? !tip->rule[rule_id].version
                                                       : !last_version[rule_id];
            last_version[rule_id] = rule.version;
            next->rule[rule_id] = rule;
        }
    }
    tip_seq++;
    return tip_seq;
}

int dnb_model_seq(void)
{
    return tip_seq;
}

/* Live rule of an ID at the tip: returns 1 when in use */
int dnb_model_rule_state(int rule_id, int *profile, int *version, int *entries)
{
    const dnb_cmd_rule_t *r = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS].rule[rule_id & 0x3ff];

    *profile = r->profile;
    *version = r->version;
    *entries = r->entries;
    return r->in_use;
}

/* -----------------------------------------------------------------------------
 * Entries and ternary overlap
 * ----------------------------------------------------------------------------- */

/* Entries of a rule as the array holds them: VALUE and MASK, each port field
 * as a prefix of its range or don't-care, the code of a CODED field and every
 * other filled-in bit don't-care */
static int rule_entries(const dnb_cmd_rule_t *r, uint32_t (*value)[DNB_MODEL_KEY_WORDS],
                        uint32_t (*mask)[DNB_MODEL_KEY_WORDS])
{
    const dnb_layout_t *l = layout_of(r->profile);
    int pv[2][DNB_MODEL_MAX_PREFIX];
    int pm[2][DNB_MODEL_MAX_PREFIX];
    int count[2];
    uint32_t fill[DNB_MODEL_KEY_WORDS];
    int f;
    int i;
    int j;
    int n = 0;
    int w;

    fill_bits(r->profile, fill);
    for (f = 0; f < 2; f++) {
        if (r->port[f].mode == MODE_RANGE) {
            count[f] = dnb_range_prefixes(r->port[f].lo, r->port[f].hi, 16, pv[f], pm[f]);
        } else {
            count[f] = 1;
            pv[f][0] = 0;
            pm[f][0] = 0xffff;
        }
    }
    for (i = 0; i < count[0]; i++) {
        for (j = 0; j < count[1]; j++) {
            for (w = 0; w < DNB_MODEL_KEY_WORDS; w++) {
                value[n][w] = r->value[w] & ~fill[w];
                mask[n][w]  = r->mask[w] | fill[w];
            }
            if (l->width == 160)
                for (w = 5; w < DNB_MODEL_KEY_WORDS; w++) {
                    value[n][w] = 0;
                    mask[n][w]  = 0;
                }
            for (f = 0; f < 2; f++) {
                int k = f == 0 ? i : j;
                if (r->port[f].mode == MODE_CODED) {
                    put_bits(value[n], l->code[f][r->port[f].layer], 7,
                             (uint32_t)r->port[f].code);
                    put_bits(mask[n], l->code[f][r->port[f].layer], 7, 0);
                } else {
                    put_bits(value[n], l->port[f], 16, (uint32_t)(pv[f][k] & ~pm[f][k]));
                    put_bits(mask[n], l->port[f], 16, (uint32_t)pm[f][k]);
                }
            }
            n++;
        }
    }
    return n;
}

static int entries_overlap(const uint32_t *va, const uint32_t *ma, const uint32_t *vb,
                           const uint32_t *mb)
{
    int w;

    for (w = 0; w < DNB_MODEL_KEY_WORDS; w++)
        if (((va[w] ^ vb[w]) & ~ma[w] & ~mb[w]) != 0)
            return 0;
    return 1;
}

static uint32_t new_value[900][DNB_MODEL_KEY_WORDS];
static uint32_t new_mask[900][DNB_MODEL_KEY_WORDS];
static uint32_t old_value[900][DNB_MODEL_KEY_WORDS];
static uint32_t old_mask[900][DNB_MODEL_KEY_WORDS];

/* Entries in the table now, of the record's profile, that share a point
 * with at least one entry of the record's rule. Zero for a record that would
 * not be accepted. */
int dnb_model_cmd_overlaps(const svBitVecVal *record)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    dnb_cmd_rule_t rule;
    int reason;
    int entries;
    int fresh;
    int id;
    int total = 0;

    if (rec_bits(record, 0, 4) == DNB_CMD_OP_REENCODE)
        return dnb_model_reencode_overlaps(record);
    if (cmd_check(record, tip, &reason, &entries, &rule) != DNB_ST_OK || entries == 0)
        return 0;
    fresh = rule_entries(&rule, new_value, new_mask);
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        const dnb_cmd_rule_t *r = &tip->rule[id];
        int held;
        int i;
        int j;
        if (!r->in_use || r->profile != rule.profile)
            continue;
        held = rule_entries(r, old_value, old_mask);
        for (i = 0; i < held; i++)
            for (j = 0; j < fresh; j++)
                if (entries_overlap(old_value[i], old_mask[i], new_value[j], new_mask[j])) {
                    total++;
                    break;
                }
    }
    return total;
}

/* =============================================================================
 * Re-encode
 * ============================================================================= */

/* Outcome of the last re-encode check, kept for its apply */
typedef struct {
    int              count[4];
    int              list_len;
    int              listed[DNB_MODEL_RULE_IDS];
    dnb_port_field_t field[DNB_MODEL_RULE_IDS][2];
    int              entries[DNB_MODEL_RULE_IDS];
} dnb_re_plan_t;

static dnb_re_plan_t re_plan;

void dnb_model_re_buffer(int index, const svBitVecVal *word)
{
    if (index < 0 || 2 * index + 1 >= RE_BUF_WORDS)
        return;
    re_buf[2 * index]            = word[0];
    re_buf[2 * index + 1]        = word[1];
    re_buf_second[2 * index]     = word[0];
    re_buf_second[2 * index + 1] = word[1];
}

/* A buffer word that the second read returns in place of the one that
 * dnb_model_re_buffer gave for the first */
void dnb_model_re_buffer_second(int index, const svBitVecVal *word)
{
    if (index < 0 || 2 * index + 1 >= RE_BUF_WORDS)
        return;
    re_buf_second[2 * index]     = word[0];
    re_buf_second[2 * index + 1] = word[1];
}

void dnb_model_rule_table_fault(int rule_id, int on)
{
    rt_fault[rule_id & 0x3ff] = on != 0;
}

/* An entry of the active bank that is bad in the table and in its backing
 * copy, so that a re-encode check that reads it cannot go on */
void dnb_model_code_entry_fault(int field, int layer, int slot, int on)
{
    code_entry_fault[field & 1][layer & 1][slot & (DNB_MODEL_SLOTS - 1)] = on != 0;
}

int dnb_model_phase(void)
{
    return active_phase;
}

/* A direct PHASE_CTRL flip that the testbench saw succeed */
void dnb_model_code_flip(void)
{
    active_phase ^= 1;
}

/* Slot of table t (source layer 0, source layer 1, destination layer 0,
 * destination layer 1) as loaded from the buffer */
static void re_slot(const dnb_re_plan_t *plan, int t, int slot, dnb_code_entry_t *e)
{
    uint32_t word = re_buf[t * DNB_MODEL_SLOTS + slot];

    e->valid = slot < plan->count[t];
    e->lo    = e->valid ? (int)(word & 0xffff) : 0;
    e->hi    = e->valid ? (int)(word >> 16) : 0;
}

static void re_entry_field(int entry, int f, dnb_port_field_t *pf, uint32_t *lo_word,
                           uint32_t *hi_word)
{
    const uint32_t *e = &re_buf[RE_TABLE_WORDS + entry * RE_ENTRY_WORDS + 2 + 2 * f];

    *lo_word  = e[0];
    *hi_word  = e[1];
    pf->lo    = (int)(e[0] & 0xffff);
    pf->hi    = (int)(e[0] >> 16);
    pf->mode  = (int)(e[1] & 3);
    pf->layer = (int)((e[1] >> 4) & 1);
    pf->code  = (int)((e[1] >> 8) & 0x7f);
}

/* A live rule must be listed when a CODED field's code names another range,
 * or no valid slot, in the new tables */
static int re_must_list(const dnb_re_plan_t *plan, const dnb_cmd_rule_t *r)
{
    int f;

    for (f = 0; f < 2; f++) {
        const dnb_port_field_t *p = &r->port[f];
        dnb_code_entry_t e;
        if (p->mode != MODE_CODED)
            continue;
        re_slot(plan, 2 * f + p->layer, p->code - 1, &e);
        if (!e.valid || e.lo != p->lo || e.hi != p->hi)
            return 1;
    }
    return 0;
}

static int rule_is_coded(const dnb_cmd_rule_t *r)
{
    return r->port[0].mode == MODE_CODED || r->port[1].mode == MODE_CODED;
}

/* CRC-32 of IEEE 802.3 over the bytes of the first count list entries of an
 * image, in address order, without the final inversion */
static uint32_t re_list_crc(const uint32_t *image, int count)
{
    uint32_t crc = 0xffffffffu;
    int w;
    int b;
    int k;

    for (w = 0; w < count * RE_ENTRY_WORDS; w++) {
        uint32_t word = image[RE_TABLE_WORDS + w];
        for (b = 0; b < 4; b++) {
            crc ^= (word >> (8 * b)) & 0xffu;
            for (k = 0; k < 8; k++)
                crc = (crc >> 1) ^ ((crc & 1u) ? 0xedb88320u : 0u);
        }
    }
    return crc;
}

/* Step 4 against a plan that passed checks 1 to 11: each entry of the
 * second read must name a listed rule not named before in that read, and
 * the CRC of the list must equal that of the first read. Returns 1 when the
 * command ends with LIST_CHANGED. */
static int re_list_changed(const dnb_re_plan_t *plan)
{
    static int named[DNB_MODEL_RULE_IDS];
    int i;

    memset(named, 0, sizeof(named));
    for (i = 0; i < plan->list_len; i++) {
        int id = (int)(re_buf_second[RE_TABLE_WORDS + i * RE_ENTRY_WORDS] & 0x3ff);
        if (!plan->listed[id] || named[id])
            return 1;
        named[id] = 1;
    }
    return re_list_crc(re_buf, plan->list_len) != re_list_crc(re_buf_second, plan->list_len);
}

/* The plan with the fields of the second read, for the bound on the moves
 * of a command that ended with LIST_CHANGED */
static void re_plan_second(const dnb_re_plan_t *plan, dnb_re_plan_t *second)
{
    int i;
    int f;

    memcpy(second, plan, sizeof(*second));
    for (i = 0; i < plan->list_len; i++) {
        const uint32_t *e = &re_buf_second[RE_TABLE_WORDS + i * RE_ENTRY_WORDS];
        int id = (int)(e[0] & 0x3ff);
        dnb_port_field_t pf[2];
        if (!plan->listed[id])
            continue;
        for (f = 0; f < 2; f++) {
            pf[f].lo    = (int)(e[2 + 2 * f] & 0xffff);
            pf[f].hi    = (int)(e[2 + 2 * f] >> 16);
            pf[f].mode  = (int)(e[3 + 2 * f] & 3);
            pf[f].layer = (int)((e[3 + 2 * f] >> 4) & 1);
            pf[f].code  = (int)((e[3 + 2 * f] >> 8) & 0x7f);
            if (pf[f].mode == MODE_BAD || (pf[f].mode != MODE_ANY && pf[f].lo > pf[f].hi))
                pf[f].mode = MODE_ANY;
        }
        second->field[id][0] = pf[0];
        second->field[id][1] = pf[1];
    }
}

/* Status of a REENCODE record and the buffer image against a table, by the
 * checks of the specification in their order. loaded tells whether the new
 * tables reached the idle bank (every status after check 1). */
static int re_check(const svBitVecVal *rec, const dnb_table_t *t, dnb_re_plan_t *plan,
                    int *reason, int *entries, int *loaded)
{
    const uint32_t *words = (const uint32_t *)rec;
    int need[DNB_MODEL_PROFILES] = {0, 0, 0};
    int i;
    int f;
    int id;
    int p;

    *reason  = DNB_RSN_NONE;
    *entries = 0;
    *loaded  = 0;
    memset(plan, 0, sizeof(*plan));

    /* Check 1 */
    if ((words[0] & 0xfffffff0u) != 0 || (words[1] & 0x0000ffffu) != 0 ||
        (words[2] & 0x0000007fu) != 0 || (words[3] & 0xffffff00u) != 0 ||
        (words[4] & 0x80808080u) != 0 || (words[5] & 0xfffff800u) != 0) {
        *reason = DNB_RSN_RESERVED;
        return DNB_ST_MALFORMED;
    }
    for (i = 6; i < DNB_MODEL_CMD_WORDS; i++)
        if (words[i] != 0) {
            *reason = DNB_RSN_RESERVED;
            return DNB_ST_MALFORMED;
        }
    for (i = 0; i < 4; i++)
        plan->count[i] = (int)((words[4] >> (8 * i)) & 0x7f);
    plan->list_len = (int)(words[5] & 0x7ff);
    for (i = 0; i < 4; i++)
        if (plan->count[i] > DNB_MODEL_SLOTS) {
            *reason = DNB_RSN_SIZE;
            return DNB_ST_MALFORMED;
        }
    if (plan->list_len > DNB_MODEL_RULE_IDS) {
        *reason = DNB_RSN_SIZE;
        return DNB_ST_MALFORMED;
    }
    *loaded = 1;

    /* Check 2 */
    for (i = 0; i < 4; i++) {
        int j;
        for (j = 0; j < plan->count[i]; j++) {
            dnb_code_entry_t e;
            dnb_code_entry_t prev;
            re_slot(plan, i, j, &e);
            if (e.lo > e.hi) {
                *reason = DNB_RSN_TABLE_ORDER;
                return DNB_ST_MALFORMED;
            }
            if (j > 0) {
                re_slot(plan, i, j - 1, &prev);
                if (e.lo <= prev.hi) {
                    *reason = DNB_RSN_TABLE_ORDER;
                    return DNB_ST_MALFORMED;
                }
            }
        }
    }

    /* Checks 3 to 9 for each list entry */
    for (i = 0; i < plan->list_len; i++) {
        const uint32_t *e = &re_buf[RE_TABLE_WORDS + i * RE_ENTRY_WORDS];
        dnb_port_field_t pf[2];
        uint32_t lo_word[2];
        uint32_t hi_word[2];
        const dnb_cmd_rule_t *r;

        id = (int)(e[0] & 0x3ff);
        for (f = 0; f < 2; f++)
            re_entry_field(i, f, &pf[f], &lo_word[f], &hi_word[f]);

        /* Check 3, fields that a mode requires to be zero included */
        if ((e[0] & 0xfffffc00u) != 0 || e[1] != 0 || e[6] != 0 || e[7] != 0) {
            *reason = DNB_RSN_RESERVED;
            return DNB_ST_MALFORMED;
        }
        for (f = 0; f < 2; f++) {
            if ((hi_word[f] & 0xffff80ecu) != 0 ||
                (pf[f].mode == MODE_ANY && (pf[f].lo | pf[f].hi | pf[f].layer | pf[f].code) != 0) ||
                (pf[f].mode == MODE_RANGE && (pf[f].layer | pf[f].code) != 0)) {
                *reason = DNB_RSN_RESERVED;
                return DNB_ST_MALFORMED;
            }
        }

        /* Checks 4 to 6 */
        if (rt_fault[id])
            return DNB_ST_UNCORRECTABLE;
        r = &t->rule[id];
        if (!r->in_use) {
            *reason = DNB_RSN_LIST_UNKNOWN;
            return DNB_ST_MALFORMED;
        }
        if (plan->listed[id]) {
            *reason = DNB_RSN_LIST_REPEAT;
            return DNB_ST_MALFORMED;
        }

        /* Checks 7 to 9, those of INSERT in the same order */
        if (field_checks(pf, r->profile, reason) != DNB_ST_OK)
            return DNB_ST_MALFORMED;
        for (f = 0; f < 2; f++) {
            dnb_code_entry_t slot;
            if (pf[f].mode != MODE_CODED)
                continue;
            re_slot(plan, 2 * f + pf[f].layer, pf[f].code - 1, &slot);
            if (!slot.valid || slot.lo != pf[f].lo || slot.hi != pf[f].hi) {
                *reason = DNB_RSN_CODE_TABLE;
                return DNB_ST_MALFORMED;
            }
        }

        plan->listed[id]   = 1;
        plan->field[id][0] = pf[0];
        plan->field[id][1] = pf[1];
        plan->entries[id]  = field_count(&pf[0]) * field_count(&pf[1]);
    }

    /* Check 10, in rule ID order. A coded rule left out whose rule table
     * word is uncorrectable cannot be shown to be unchanged. */
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        const dnb_cmd_rule_t *r = &t->rule[id];
        if (!r->in_use || plan->listed[id] || !rule_is_coded(r))
            continue;
        if (rt_fault[id])
            return DNB_ST_UNCORRECTABLE;

        /* Each field is compared once its active and idle entries are read,
         * the source field first, so that an active entry bad in both copies
         * ends the command at its own read */
        for (f = 0; f < 2; f++) {
            const dnb_port_field_t *pf = &r->port[f];
            dnb_code_entry_t e;
            if (pf->mode != MODE_CODED)
                continue;
            if (code_entry_fault[f][pf->layer][pf->code - 1])
                return DNB_ST_UNCORRECTABLE;
            re_slot(plan, 2 * f + pf->layer, pf->code - 1, &e);
            if (!e.valid || e.lo != pf->lo || e.hi != pf->hi) {
                *reason = DNB_RSN_LIST_MISSING;
                return DNB_ST_MALFORMED;
            }
        }
    }

    /* Check 11 */
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++)
        if (plan->listed[id])
            need[t->rule[id].profile] += plan->entries[id];
    for (p = 0; p < DNB_MODEL_PROFILES; p++)
        if (need[p] > table_free_rows(t, p))
            return DNB_ST_TABLE_FULL;

    /* Check 15, the list of step 4 against the list of the checks */
    if (re_list_changed(plan)) {
        *reason = DNB_RSN_LIST_CHANGED;
        return DNB_ST_MALFORMED;
    }

    for (p = 0; p < DNB_MODEL_PROFILES; p++)
        *entries += need[p];
    return DNB_ST_OK;
}

int dnb_model_reencode_check(const svBitVecVal *record, int *reason, int *entries)
{
    int loaded;

    return re_check(record, &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS], &re_plan, reason,
                    entries, &loaded);
}

/* New tables into the idle bank */
static void re_load_idle(const dnb_re_plan_t *plan)
{
    int t;
    int j;

    for (t = 0; t < 4; t++)
        for (j = 0; j < DNB_MODEL_SLOTS; j++)
            re_slot(plan, t, j, &code_bank[active_phase ^ 1][t / 2][t % 2][j]);
    idle_known = 1;
}

/* Applies a completed REENCODE and returns the new sequence number. outcome
 * holds the status seen in the completion in bits 3:0 and, in bit 4
 * (DNB_RE_FLIPPED), whether STATUS.PHASE toggled. A command that the model
 * accepts may still end in NO_SLOT, BUS_ERROR or UNCORRECTABLE, which rule
 * semantics cannot foresee. Before the flip these leave the rules as they
 * were, and after it the command takes effect with status UNCORRECTABLE.
 * status gets the status that the model expects. */
int dnb_model_reencode_apply(const svBitVecVal *record, int outcome, int *status, int *reason,
                             int *entries)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    dnb_table_t *next = &snapshot[(tip_seq + 1) % DNB_MODEL_SNAPSHOTS];
    int seen    = outcome & 0xf;
    int flipped = (outcome & DNB_RE_FLIPPED) != 0;
    int loaded;
    int apply;
    int id;

    *status = re_check(record, tip, &re_plan, reason, entries, &loaded);
    if (next != tip)
        memcpy(next, tip, sizeof(*next));
    apply = 0;
    if (*status == DNB_ST_MALFORMED && *reason == DNB_RSN_LIST_CHANGED && !flipped &&
        (seen == DNB_ST_NO_SLOT || seen == DNB_ST_BUS_ERROR || seen == DNB_ST_UNCORRECTABLE)) {
        /* A PLACE or list read that failed before the change was found */
        *status  = seen;
        *reason  = DNB_RSN_NONE;
        *entries = 0;
    } else if (*status != DNB_ST_OK) {
        *entries = 0;
    } else if (flipped) {
        apply = 1;
        if (seen == DNB_ST_UNCORRECTABLE)
            *status = DNB_ST_UNCORRECTABLE;
    } else if (seen == DNB_ST_NO_SLOT || seen == DNB_ST_BUS_ERROR ||
               seen == DNB_ST_UNCORRECTABLE) {
        *status  = seen;
        *entries = 0;
    } else {
        apply = 1;
    }

    if (loaded)
        re_load_idle(&re_plan);
    if (loaded && seen == DNB_ST_BUS_ERROR && !apply)
        idle_known = 0;

    if (apply) {
        for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
            dnb_cmd_rule_t *r = &next->rule[id];
            if (!re_plan.listed[id])
                continue;
            r->port[0] = re_plan.field[id][0];
            r->port[1] = re_plan.field[id][1];
            r->entries = re_plan.entries[id];
            r->version = !r->version;
            last_version[id] = r->version;
        }
        active_phase ^= 1;
    }
    tip_seq++;
    return tip_seq;
}

/* Rule IDs that a buffer with the record's layer counts requires to be
 * listed, against the tip. Returns their number. */
int dnb_model_re_required(const svBitVecVal *record, int *rule_ids)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    dnb_re_plan_t plan;
    int n = 0;
    int id;
    int i;

    memset(&plan, 0, sizeof(plan));
    for (i = 0; i < 4; i++) {
        plan.count[i] = (int)rec_bits(record, 128 + 8 * i, 7);
        if (plan.count[i] > DNB_MODEL_SLOTS)
            plan.count[i] = DNB_MODEL_SLOTS;
    }
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        const dnb_cmd_rule_t *r = &tip->rule[id];
        if (r->in_use && re_must_list(&plan, r))
            rule_ids[n++] = id;
    }
    return n;
}

/* MSIS layering of one port field over the ranges of the CODED fields of
 * the live rules and the extra ranges given. table gets the slot words of
 * both layers (layer 0 in 63:0, layer 1 in 127:64) and counts the ranges
 * of each layer. Returns the number of ranges left without a layer. */
int dnb_model_re_layering(int field, int extra, const int *extra_lo, const int *extra_hi,
                          int *table, int *counts)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    int lo[DNB_MODEL_MAX_RANGES];
    int hi[DNB_MODEL_MAX_RANGES];
    int layer[DNB_MODEL_MAX_RANGES];
    int slot[DNB_MODEL_MAX_RANGES];
    int n = 0;
    int left = 0;
    int id;
    int i;

    field &= 1;
    for (id = 0; id < DNB_MODEL_RULE_IDS && n < DNB_MODEL_MAX_RANGES; id++) {
        const dnb_cmd_rule_t *r = &tip->rule[id];
        if (!r->in_use || r->port[field].mode != MODE_CODED)
            continue;
        lo[n] = r->port[field].lo;
        hi[n] = r->port[field].hi;
        n++;
    }
    for (i = 0; i < extra && n < DNB_MODEL_MAX_RANGES; i++) {
        lo[n] = extra_lo[i] & 0xffff;
        hi[n] = extra_hi[i] & 0xffff;
        n++;
    }
    dnb_msis_layering(n, lo, hi, layer, slot);

    memset(table, 0, 2 * DNB_MODEL_SLOTS * sizeof(int));
    counts[0] = 0;
    counts[1] = 0;
    for (i = 0; i < n; i++) {
        if (layer[i] < 0) {
            left++;
            continue;
        }
        table[layer[i] * DNB_MODEL_SLOTS + slot[i]] = (int)((uint32_t)lo[i] | ((uint32_t)hi[i] << 16));
        if (slot[i] + 1 > counts[layer[i]])
            counts[layer[i]] = slot[i] + 1;
    }
    return left;
}

/* Entries of other rules in the profile of a listed rule that share a
 * point with one of the new entries of the listed rules, each counted
 * once. The PLACEs pin the old entries of the listed rules one rule at a
 * time in list order, so a new entry can still meet the unpinned old
 * entries of the rules listed after it. Those are counted as well, in
 * whatever order they are listed, which makes the count an upper bound of
 * the moves of a REENCODE under its command budget. */
static int re_overlaps(const dnb_table_t *t, const dnb_re_plan_t *plan)
{
    static uint32_t fresh_value[DNB_MODEL_RULE_IDS][DNB_MODEL_KEY_WORDS];
    static uint32_t fresh_mask[DNB_MODEL_RULE_IDS][DNB_MODEL_KEY_WORDS];
    static int      fresh_owner[DNB_MODEL_RULE_IDS];
    int fresh = 0;
    int total = 0;
    int id;

    /* New entries of every listed rule, at most the free rows */
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        dnb_cmd_rule_t listed;
        int n;
        int i;
        if (!plan->listed[id])
            continue;
        listed = t->rule[id];
        listed.port[0] = plan->field[id][0];
        listed.port[1] = plan->field[id][1];
        n = rule_entries(&listed, new_value, new_mask);
        for (i = 0; i < n && fresh < DNB_MODEL_RULE_IDS; i++, fresh++) {
            memcpy(fresh_value[fresh], new_value[i], sizeof(fresh_value[0]));
            memcpy(fresh_mask[fresh], new_mask[i], sizeof(fresh_mask[0]));
            fresh_owner[fresh] = id;
        }
    }

    /* Entries of other rules, both versions of a listed rule */
    for (id = 0; id < DNB_MODEL_RULE_IDS; id++) {
        int version;
        if (!t->rule[id].in_use)
            continue;
        for (version = 0; version < (plan->listed[id] ? 2 : 1); version++) {
            dnb_cmd_rule_t other;
            int held;
            int i;
            int j;
            other = t->rule[id];
            if (version == 1) {
                other.port[0] = plan->field[id][0];
                other.port[1] = plan->field[id][1];
            }
            held = rule_entries(&other, old_value, old_mask);
            for (i = 0; i < held; i++) {
                for (j = 0; j < fresh; j++) {
                    if (fresh_owner[j] == id || t->rule[fresh_owner[j]].profile != other.profile)
                        continue;
                    if (entries_overlap(old_value[i], old_mask[i], fresh_value[j], fresh_mask[j])) {
                        total++;
                        break;
                    }
                }
            }
        }
    }
    return total;
}

int dnb_model_reencode_overlaps(const svBitVecVal *record)
{
    const dnb_table_t *tip = &snapshot[tip_seq % DNB_MODEL_SNAPSHOTS];
    dnb_re_plan_t *plan = (dnb_re_plan_t *)malloc(sizeof(dnb_re_plan_t));
    int reason;
    int entries;
    int loaded;
    int status;
    int total = 0;

    if (plan == NULL)
        return 0;
    status = re_check(record, tip, plan, &reason, &entries, &loaded);
    if (status == DNB_ST_OK) {
        total = re_overlaps(tip, plan);
    } else if (status == DNB_ST_MALFORMED && reason == DNB_RSN_LIST_CHANGED) {
        /* Entries placed before the change was found may come from either
         * read, so both bound the moves */
        dnb_re_plan_t *second = (dnb_re_plan_t *)malloc(sizeof(dnb_re_plan_t));
        total = re_overlaps(tip, plan);
        if (second != NULL) {
            re_plan_second(plan, second);
            total += re_overlaps(tip, second);
            free(second);
        }
    }
    free(plan);
    return total;
}

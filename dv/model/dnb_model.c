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
    profile_en = 0;
    bank_bind  = 0;
    failsafe   = 0x15;
    for (p = 0; p < DNB_MODEL_PROFILES; p++)
        miss_action[p] = 1;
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
int dnb_model_lookup(int ip_version, int direction,
                     const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                     int src_port, int dst_port, int protocol, int tcp_flags,
                     int frag_flags, int ingress_port, int egress_port,
                     int vlan_id, int vlan_pri,
                     int *profile, int *hit, int *rule_id, int *action,
                     int *error)
{
    dnb_packet_t pkt;
    const dnb_rule_t *best = NULL;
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

    if (best != NULL) {
        *hit     = 1;
        *rule_id = best->rule_id;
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
    }
    return best_handle;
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

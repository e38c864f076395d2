/* =============================================================================
 * dnb_model.h : Danube-ACL reference model, DPI-C entry points
 * ============================================================================= */

#ifndef DNB_MODEL_H
#define DNB_MODEL_H

#include "svdpi.h"

/* -----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------- */
#define DNB_MODEL_RULES      2048
#define DNB_MODEL_ACT_WORDS  2048
#define DNB_MODEL_PROFILES   3
#define DNB_MODEL_BANKS      8
#define DNB_MODEL_MAX_PREFIX 32
#define DNB_MODEL_MAX_RANGES 256
#define DNB_MODEL_SLOTS      64
#define DNB_MODEL_LAYERS     2

/* Profiles */
#define DNB_MODEL_PROF_IPV4   0
#define DNB_MODEL_PROF_IPV6   1
#define DNB_MODEL_PROF_EGRESS 2

/* Value and mask fields of a rule, mask bit one is don't-care */
#define DNB_FIELD_PROTOCOL   0
#define DNB_FIELD_TCP_FLAGS  1
#define DNB_FIELD_FRAG       2
#define DNB_FIELD_PORT_ID    3
#define DNB_FIELD_VLAN_ID    4
#define DNB_FIELD_VLAN_PRI   5
#define DNB_FIELD_IP_VERSION 6
#define DNB_FIELDS_VM        7

/* Rule commands */
#define DNB_MODEL_RULE_IDS   1024
#define DNB_MODEL_SNAPSHOTS  64
#define DNB_MODEL_CMD_WORDS  32
#define DNB_MODEL_KEY_WORDS  10

#define DNB_CMD_OP_INSERT    1
#define DNB_CMD_OP_DELETE    2
#define DNB_CMD_OP_MODIFY    3
#define DNB_CMD_OP_REENCODE  4

#define DNB_ST_OK            0
#define DNB_ST_MALFORMED     1
#define DNB_ST_TABLE_FULL    2
#define DNB_ST_NO_SLOT       3
#define DNB_ST_NOT_FOUND     4
#define DNB_ST_EXISTS        5
#define DNB_ST_UNCORRECTABLE 6
#define DNB_ST_BUS_ERROR     7

#define DNB_RSN_NONE         0
#define DNB_RSN_OPCODE       1
#define DNB_RSN_RESERVED     2
#define DNB_RSN_PROFILE      3
#define DNB_RSN_FIELD_MODE   4
#define DNB_RSN_RANGE_ORDER  5
#define DNB_RSN_LAYER        6
#define DNB_RSN_CODE         7
#define DNB_RSN_VALUE_MASK   8
#define DNB_RSN_CODE_TABLE   9
#define DNB_RSN_PROFILE_CHANGE 10
#define DNB_RSN_SIZE         11
#define DNB_RSN_TABLE_ORDER  12
#define DNB_RSN_LIST_UNKNOWN 13
#define DNB_RSN_LIST_REPEAT  14
#define DNB_RSN_LIST_MISSING 15
#define DNB_RSN_LIST_CHANGED 16

/* Re-encode outcome flag: STATUS.PHASE toggled */
#define DNB_RE_FLIPPED       0x10

/* Injected faults of a winning rule or an action word */
#define DNB_FAULT_NONE       0
#define DNB_FAULT_ROW        1
#define DNB_FAULT_SINGLE     2
#define DNB_FAULT_DOUBLE     3

/* The testbench simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Configuration
 * ----------------------------------------------------------------------------- */
void dnb_model_reset(void);
void dnb_model_config(int profile_en, int bank_bind, int failsafe);
void dnb_model_miss_action(int profile, int action);
void dnb_model_action_write(int addr, int action);
void dnb_model_action_fault(int addr, int fault);
void dnb_model_code_fault(int field, int layer, int on);

/* -----------------------------------------------------------------------------
 * Rules
 * ----------------------------------------------------------------------------- */
int  dnb_model_rule_add(int profile, int priority, int rule_id, int version);
void dnb_model_rule_addr(int handle, int dst, const svBitVecVal *addr, int length);
void dnb_model_rule_ports(int handle, int src_lo, int src_hi, int dst_lo, int dst_hi);
void dnb_model_rule_field(int handle, int field, int value, int mask);
void dnb_model_rule_fault(int handle, int fault);
void dnb_model_rule_remove(int handle);
int  dnb_model_rule_count(void);

/* -----------------------------------------------------------------------------
 * Lookup
 * ----------------------------------------------------------------------------- */
int dnb_model_lookup(int ip_version, int direction,
                     const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                     int src_port, int dst_port, int protocol, int tcp_flags,
                     int frag_flags, int ingress_port, int egress_port,
                     int vlan_id, int vlan_pri,
                     int *profile, int *hit, int *rule_id, int *action,
                     int *error);

/* -----------------------------------------------------------------------------
 * Rule commands
 * ----------------------------------------------------------------------------- */
void dnb_model_code_entry(int field, int layer, int slot, int valid, int lo, int hi);
int  dnb_model_cmd_check(const svBitVecVal *record, int *reason, int *entries);
int  dnb_model_cmd_apply(const svBitVecVal *record, int no_slot, int *status, int *reason,
                         int *entries);
int  dnb_model_cmd_overlaps(const svBitVecVal *record);
int  dnb_model_seq(void);
int  dnb_model_free_rows(int profile);
int  dnb_model_rule_state(int rule_id, int *profile, int *version, int *entries);
int  dnb_model_lookup_seq(int seq, int ip_version, int direction,
                          const svBitVecVal *src_addr, const svBitVecVal *dst_addr,
                          int src_port, int dst_port, int protocol, int tcp_flags,
                          int frag_flags, int ingress_port, int egress_port,
                          int vlan_id, int vlan_pri,
                          int *profile, int *hit, int *rule_id, int *action,
                          int *error);

/* -----------------------------------------------------------------------------
 * Re-encode
 * ----------------------------------------------------------------------------- */
void dnb_model_re_buffer(int index, const svBitVecVal *word);
void dnb_model_re_buffer_second(int index, const svBitVecVal *word);
void dnb_model_rule_table_fault(int rule_id, int on);
void dnb_model_code_entry_fault(int field, int layer, int slot, int on);
int  dnb_model_phase(void);
void dnb_model_code_flip(void);
int  dnb_model_reencode_check(const svBitVecVal *record, int *reason, int *entries);
int  dnb_model_reencode_apply(const svBitVecVal *record, int outcome, int *status, int *reason,
                              int *entries);
int  dnb_model_reencode_overlaps(const svBitVecVal *record);
int  dnb_model_re_required(const svBitVecVal *record, int *rule_ids);
int  dnb_model_re_layering(int field, int extra, const int *extra_lo, const int *extra_hi,
                           int *table, int *counts);

/* -----------------------------------------------------------------------------
 * Range helpers
 * ----------------------------------------------------------------------------- */
int dnb_range_prefixes(int lo, int hi, int width, int *value, int *mask);
int dnb_prefix_cover_check(int lo, int hi, int width, int count,
                           const int *value, const int *mask);
int dnb_msis_layering(int count, const int *lo, const int *hi,
                      int *layer, int *slot);

#ifdef __cplusplus
}
#endif

#endif

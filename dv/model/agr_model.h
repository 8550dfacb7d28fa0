#ifndef AGR_MODEL_H
#define AGR_MODEL_H

#include <stdint.h>

#if defined(AGR_MODEL_STANDALONE)
typedef uint32_t svBitVecVal;
#elif defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
#endif
#else
#include "svdpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* ports and channels as in agr_pkg */
#define AGR_PORT_XPLUS 0
#define AGR_PORT_XMINUS 1
#define AGR_PORT_YPLUS 2
#define AGR_PORT_YMINUS 3
#define AGR_PORT_ZPLUS 4
#define AGR_PORT_ZMINUS 5
#define AGR_PORT_NODE 6
#define AGR_PORT_SERVICE 7
#define AGR_NUM_TORUS_PORTS 6
#define AGR_MAX_NODES 4096
#define AGR_NUM_EPOCHS 4
#define AGR_NUM_EPOCH_NUMBERS 256
#define AGR_HEADER_EPOCH_MASK 3

/* agr_table_entry_t */
#define AGR_ENTRY_UP_PORT(e) ((e) & 7)
#define AGR_ENTRY_DOWN_PORT(e) (((e) >> 3) & 7)
#define AGR_ENTRY_DOWN_VALID(e) (((e) >> 6) & 1)
#define AGR_ENTRY_REACHABLE(e) (((e) >> 7) & 1)
#define AGR_ENTRY_DRAIN(e) (((e) >> 8) & 1)
#define AGR_ENTRY_PARITY(e) (((e) >> 9) & 1)

/* escape route decision */
#define AGR_ESC_FORWARD 0
#define AGR_ESC_DRAIN 1
#define AGR_ESC_DISCARD 2
#define AGR_ESC_PORT(r) ((r) & 7)
#define AGR_ESC_PHASE_DOWN(r) (((r) >> 3) & 1)
#define AGR_ESC_EPOCH(r) (((r) >> 4) & 3)
#define AGR_ESC_ACTION(r) (((r) >> 6) & 3)
#define AGR_ESC_REASON(r) (((r) >> 8) & 15)

/* agr_map_field_t, link part (down, pending, epoch) and origin part (the rest) */
#define AGR_MAP_DOWN (1u << 10)
#define AGR_MAP_PENDING (1u << 9)
#define AGR_MAP_ORIGIN (1u << 8)
#define AGR_MAP_EPOCH(f) ((f) & 0xff)
#define AGR_MAP_NOTICE_EPOCH_SHIFT 11
#define AGR_MAP_FAULT_SHIFT 19
#define AGR_MAP_LAST_SEQ_SHIFT 21
#define AGR_MAP_NOTICE_EPOCH(f) (((f) >> AGR_MAP_NOTICE_EPOCH_SHIFT) & 0xff)
#define AGR_MAP_FAULT(f) (((f) >> AGR_MAP_FAULT_SHIFT) & 3)
#define AGR_MAP_LAST_SEQ(f) (((f) >> AGR_MAP_LAST_SEQ_SHIFT) & 0xff)
#define AGR_MAP_OWED (1u << 29)
#define AGR_MAP_LINK_MASK 0x000006ffu
#define AGR_MAP_FIELD_MASK 0x3fffffffu

#define AGR_REASON_NONE 0
#define AGR_REASON_DRAIN_FLAG 1
#define AGR_REASON_NO_DOWN_PORT 2
#define AGR_REASON_FOREIGN_EPOCH 3
#define AGR_REASON_PORT_DOWN 4
#define AGR_REASON_UNREACHABLE 5
#define AGR_REASON_NO_TABLE 6

/* scoreboard results */
#define AGR_SB_OK 0
#define AGR_SB_UNKNOWN_ID 1
#define AGR_SB_DUPLICATE 2
#define AGR_SB_WRONG_NODE 3
#define AGR_SB_CORRUPT 4
#define AGR_SB_POISON_UNMATCHED 5
#define AGR_SB_ESCAPE_ORDER 6
#define AGR_SB_INTERLEAVE 7
#define AGR_SB_BAD_ARGUMENT 8

/* torus and links */
int agr_model_reset(int size_x, int size_y, int size_z);
int agr_model_node(int x, int y, int z);
int agr_model_neighbor(int node, int port);
int agr_model_link_set(int node, int port, int up);
int agr_model_live_ports(int node);
/* the link enters or leaves the tables only, and worms open on it stay open */
int agr_model_link_tables(int node, int port, int up);

/* table versions */
int agr_model_build(int epoch);
int agr_model_level(int epoch, int node);
int agr_model_parent(int epoch, int node);
int agr_model_up_dirs(int epoch, int node);
int agr_model_entry(int epoch, int node, int dst, int base_epoch);
int agr_model_entry_pair(int epoch, int node, int pair, int base_epoch);

/* table banks of one node */
int agr_model_node_begin(int node, int epoch);
int agr_model_node_finish(int node);
int agr_model_node_commit(int node, int epoch);
int agr_model_node_active(int node);
int agr_model_node_reset(int node);

/* route compute */
int agr_model_min_ports(int node, int dst, int live);
int agr_model_nonmin_ports(int node, int dst, int in_port, int misroute, int limit, int live);
int agr_model_escape_route(int node, int dst, int epoch, int phase_down, int live);

/* scoreboard */
long long agr_model_hash(long long hash, const svBitVecVal *flit, int head);
int agr_model_sb_expect(long long id, int src, int dst, int length, long long hash);
int agr_model_sb_deliver(long long id, int node, int length, long long hash);
int agr_model_sb_cut(int node, int port, int src, int dst);
int agr_model_sb_poison(long long id, int node);
int agr_model_sb_drain(long long id, int node);
/* a drained packet leaves again as a new one, so its escape path starts over */
int agr_model_sb_restart_path(long long id);
/* escape paths started again by agr_model_sb_restart_path, -1 for an unknown packet */
int agr_model_sb_restarts(long long id);
int agr_model_sb_lost(int node, int src, int dst);
int agr_model_sb_hop(long long id, int node, int port, int epoch, int phase_down);
int agr_model_sb_flit(int node, int port, int vc, int ftype, long long id);
/* a link left the up state at its sender: every worm open on it has ended */
int agr_model_sb_restart(int node, int port);
int agr_model_sb_errors(void);
int agr_model_sb_drained(void);
int agr_model_sb_final(void);
void agr_model_verbose(int level);

/* cuts and poisoned fragments by packet, drains by header */
int agr_model_sb_cut_packet(long long id, int node, int port);
int agr_model_sb_poison_packet(long long id, int node);
int agr_model_sb_drain_header(int node, int src, int dst);

/* link map: a notice's two writes by the merge rule, a software write of a whole field, and the
   commit sweep, which returns the fields it cleared. A notice without fields writes fault,
   sequence number and owed bit as zero, and an owed clear returns the ports still owed */
int agr_model_map_clear(void);
int agr_model_map_notice(int epoch, int origin, int port);
int agr_model_map_notice_fields(int epoch, int origin, int port, int fault, int last_seq, int owed);
int agr_model_map_owed_clear(int node, int clear);
int agr_model_map_write(int node, int port, int field);
int agr_model_map_commit(int epoch);
int agr_model_map_field(int node, int port);

/* tables of an epoch from the link map: a field counts as down unless it is pending with a later
   epoch. the signature and node count describe the same live masks */
int agr_model_build_map(int epoch, int node);
unsigned agr_model_map_signature(int epoch);
int agr_model_map_nodes(int epoch);

/* automatic protocol selection. A threshold of 0 is always reached. A choice packs the protocol in bits 1:0, the load class in bits
   3:2 and the severity in bits 5:4. The policy holds two bits per pair of load class c and
   severity s, at bit 2 * (3 * c + s). A load count below zero stands for no completed interval */
#define AGR_PROTOCOL_STATIC 0
#define AGR_PROTOCOL_UD_SEL 1
#define AGR_PROTOCOL_THROTTLE 2
#define AGR_PROTOCOL_FA_SEL 3
#define AGR_CHOICE(protocol, load_class, severity) \
  (((protocol) & 3) | (((load_class) & 3) << 2) | (((severity) & 3) << 4))
#define AGR_CHOICE_PROTOCOL(c) ((c) & 3)
#define AGR_CHOICE_LOAD_CLASS(c) (((c) >> 2) & 3)
#define AGR_CHOICE_SEVERITY(c) (((c) >> 4) & 3)
#define AGR_SELECT_POLICY_RESET 0x3efb5u
#define AGR_SELECT_LOAD_MEDIUM_RESET 256
#define AGR_SELECT_LOAD_HIGH_RESET 1024
#define AGR_SELECT_MODERATE_RESET 3
#define AGR_SELECT_SEVERE_RESET 5
#define AGR_SELECT_INTERVAL_RESET 10

int agr_model_load_class(int count, int medium, int high);
int agr_model_severity(int notices, int local_down, int pending_epochs, int moderate, int severe);
int agr_model_policy(int policy, int load_class, int severity);
int agr_model_select(int policy, int load_class, int severity);

/* one window at a node: the settings latched at its opening, the opening, and each later event.
   An event returns the new choice when the severity rose, and -1 otherwise */
int agr_model_window_latch(int node, int medium, int high, int moderate, int severe, int policy);
int agr_model_window_open(int node, int load_count, int notices, int local_down, int pending_epochs);
int agr_model_window_event(int node, int notices, int local_down, int pending_epochs);
int agr_model_window_choice(int node);
int agr_model_window_choices(int node);

/* drains at one node by the reason in the INFO field of its inputs' DRAIN entries: bit 4 the
   window's protocol, otherwise bit 3 the epoch rules, otherwise a dead escape port. The bench
   gives the protocol in force over each part of a window and every adaptive head it saw bid at
   a torus input, with the cycle the head left the front (-1 if it never did) and whether it went
   to the drain channel. Times are core cycles. A window drain is allowed from the first cycle of a
   static or ud-sel/fa-sel part, one early for a log time that is a cycle off, until
   AGR_DRAIN_LOG_DELAY cycles after it ends. A head
   present while static is in force, at least AGR_DRAIN_FRONT_CYCLES before that part ends, must
   be drained, and counts towards the least window drains of the node */
#define AGR_DRAIN_PORT_DOWN 0
#define AGR_DRAIN_EPOCH 1
#define AGR_DRAIN_WINDOW 2
#define AGR_DRAIN_REASONS 3
#define AGR_DRAIN_LOG_DELAY 8
#define AGR_DRAIN_FRONT_CYCLES 64
#define AGR_DRAIN_MAX_PARTS 64
#define AGR_DRAIN_OK 0
#define AGR_DRAIN_NOT_ALLOWED 1
#define AGR_DRAIN_HEAD_KEPT 2
#define AGR_DRAIN_TOO_FEW 3
#define AGR_DRAIN_BAD_ARGUMENT 4

int agr_model_drain_reason(int info);
int agr_model_drain_clear(int node);
int agr_model_drain_protocol(int node, long long from, long long to, int protocol);
int agr_model_drain_head(int node, long long bids, long long left, int drained);
int agr_model_drain_entry(int node, int info, long long time);
/* the least count of a reason, or the most with most set (-1 when the rules set no bound) */
int agr_model_drain_expected(int node, int reason, int most);
int agr_model_drain_count(int node, int reason);
int agr_model_drain_check(int node);

#ifdef __cplusplus
}
#endif

#endif

#include "agr_model.h"

#include <stdio.h>
#include <string.h>

static int passed;
static int failed;

static void check(int condition, const char *name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static void check_equal(long long seen, long long expected, const char *name) {
  if (seen == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: %lld, expected %lld (0x%llx, expected 0x%llx)\n", name, seen, expected, seen, expected);
  }
}

/*
 * the ternary 2-cube of "Performance Evaluation of Dynamic Network Reconfiguration using
 * Detour-UD Routing", sections 2.1 and 2.2, names a node by two digits "ab". they are read here as
 * x = a and y = b, so "ab" is node {z=0, y=b, x=a}. only this reading sends its up path from 22
 * to 00 through 02 when ties go to the lower port.
 */
static int paper(int digits) { return ((digits % 10) << 4) | (digits / 10); }

/* follows the entries of one version from src to dst, returns the hops taken or -1 */
static int walk(int epoch, int src, int dst, int *nodes, int max_nodes) {
  int node = src;
  int phase_down = 0;
  int hops = 0;
  nodes[0] = src;
  while (node != dst) {
    int entry = agr_model_entry(epoch, node, dst, -1);
    int port;
    if (entry < 0 || !AGR_ENTRY_REACHABLE(entry)) return -1;
    if (phase_down) {
      if (!AGR_ENTRY_DOWN_VALID(entry)) return -1;
      port = AGR_ENTRY_DOWN_PORT(entry);
    } else {
      port = AGR_ENTRY_UP_PORT(entry);
    }
    if (!((agr_model_up_dirs(epoch, node) >> port) & 1)) {
      phase_down = 1;
    } else if (phase_down) {
      return -1;
    }
    node = agr_model_neighbor(node, port);
    if (++hops >= max_nodes) return -1;
    nodes[hops] = node;
  }
  return hops;
}

static int walk_is(int epoch, int src, int dst, const int *expected, int count) {
  int nodes[64];
  int hops = walk(epoch, src, dst, nodes, 64);
  int i;
  if (hops != count - 1) return 0;
  for (i = 0; i < count; i++)
    if (nodes[i] != expected[i]) return 0;
  return 1;
}

static void test_ternary_cube(void) {
  int node;
  int n11_20_first[] = {paper(11), paper(10), paper(20)};
  int n11_20_second[] = {paper(11), paper(1), paper(0), paper(20)};
  int n22_00[] = {paper(22), paper(2), paper(0)};
  int entry;
  int result;

  agr_model_reset(3, 3, 1);
  agr_model_build(0);
  check_equal(agr_model_level(0, paper(0)), 0, "ternary fault-free root level");
  check_equal(agr_model_level(0, paper(10)), 1, "ternary fault-free level of 10");
  check_equal(agr_model_level(0, paper(11)), 2, "ternary fault-free level of 11");
  check_equal(agr_model_entry(0, paper(10), paper(20), -1) & (1 << 8), 0, "first table has no drain flags");

  /* channel 00-10 fails */
  agr_model_link_set(paper(0), AGR_PORT_XPLUS, 0);
  check_equal(agr_model_neighbor(paper(0), AGR_PORT_XPLUS), paper(10), "00 reaches 10 through X+");
  agr_model_build(1);
  check_equal(agr_model_level(1, paper(10)), 2, "first fault, level of 10");
  check_equal(agr_model_parent(1, paper(10)), paper(20), "first fault, parent of 10");
  check_equal(agr_model_up_dirs(1, paper(10)), 1 << AGR_PORT_XPLUS, "first fault, 10 has one up channel, to 20");
  check((agr_model_up_dirs(1, paper(11)) >> AGR_PORT_YMINUS) & 1, "first fault, 11 to 10 is up at equal level");
  check(walk_is(1, paper(11), paper(20), n11_20_first, 3), "first fault, path 11-10-20");
  check(walk_is(1, paper(22), paper(0), n22_00, 3), "first fault, path 22-02-00");

  /* channel 10-20 fails as well */
  agr_model_link_set(paper(10), AGR_PORT_XPLUS, 0);
  agr_model_build(2);
  check_equal(agr_model_level(2, paper(10)), 3, "second fault, level of 10");
  check_equal(agr_model_up_dirs(2, paper(10)), (1 << AGR_PORT_YPLUS) | (1 << AGR_PORT_YMINUS),
              "second fault, 10 has two up channels");
  check(walk_is(2, paper(11), paper(20), n11_20_second, 4), "second fault, path 11-01-00-20");
  check(walk_is(2, paper(22), paper(0), n22_00, 3), "second fault, path 22-02-00");

  entry = agr_model_entry(2, paper(10), paper(20), 1);
  check_equal(AGR_ENTRY_UP_PORT(entry), AGR_PORT_YPLUS, "second fault, 10 to 20 leaves towards 11");
  check_equal(AGR_ENTRY_DRAIN(entry), 1, "drain flag at 10 for destination 20");
  check_equal(AGR_ENTRY_DOWN_VALID(entry), 0, "second fault, 10 has no down path to 20");
  check_equal(AGR_ENTRY_PARITY(entry), 1, "parity of the drained entry");
  check_equal(entry, 0x382, "entry of 10 for 20, second fault");
  check_equal(AGR_ENTRY_DRAIN(agr_model_entry(2, paper(10), paper(20), -1)), 0, "no drain without a base");

  for (node = 0; node < 2; node++) {
    int at = node == 0 ? paper(22) : paper(2);
    int first = agr_model_entry(1, at, paper(0), 0);
    int second = agr_model_entry(2, at, paper(0), 1);
    check_equal(AGR_ENTRY_DRAIN(second), 0, "no drain on the common path 22-02-00");
    check_equal(second & 0xff, first & 0xff, "common path entries equal in both versions");
  }

  /* escape heads under the banks of nodes 10 and 02 */
  agr_model_node_begin(paper(10), 1);
  agr_model_node_finish(paper(10));
  check_equal(agr_model_node_commit(paper(10), 2), -1, "commit of a wrong epoch is refused");
  check_equal(agr_model_node_commit(paper(10), 1), 0, "commit of epoch 1");
  result = agr_model_escape_route(paper(10), paper(20), 1, 0, 0x3f & ~(1 << AGR_PORT_XMINUS));
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_FORWARD, "epoch 1 escape head at 10 goes on");
  check_equal(AGR_ESC_PORT(result), AGR_PORT_XPLUS, "epoch 1 escape head at 10 takes X+");
  check_equal(AGR_ESC_PHASE_DOWN(result), 0, "epoch 1 escape head at 10 stays up");

  agr_model_node_begin(paper(10), 2);
  result = agr_model_escape_route(paper(10), paper(20), 2, 0, -1);
  check_equal(AGR_ESC_REASON(result), AGR_REASON_FOREIGN_EPOCH, "a writing bank is never used");
  agr_model_node_finish(paper(10));
  result = agr_model_escape_route(paper(10), paper(20), 2, 0, -1);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_FORWARD, "epoch 2 head uses the ready bank");
  check_equal(AGR_ESC_PORT(result), AGR_PORT_YPLUS, "epoch 2 head at 10 takes Y+");
  agr_model_node_commit(paper(10), 2);
  check_equal(agr_model_node_begin(paper(10), 0), -1, "a skipped epoch is refused at begin");
  check_equal(agr_model_node_active(paper(10)), 2, "active epoch of 10");
  result = agr_model_escape_route(paper(10), paper(20), 1, 0, -1);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_DRAIN, "packet 11 to 20 is drained at 10 after commit");
  check_equal(AGR_ESC_REASON(result), AGR_REASON_DRAIN_FLAG, "drained by the drain flag");
  result = agr_model_escape_route(paper(10), paper(20), 0, 0, -1);
  check_equal(AGR_ESC_REASON(result), AGR_REASON_FOREIGN_EPOCH, "two epochs old is drained");

  agr_model_node_begin(paper(2), 1);
  agr_model_node_finish(paper(2));
  agr_model_node_commit(paper(2), 1);
  agr_model_node_begin(paper(2), 2);
  agr_model_node_finish(paper(2));
  agr_model_node_commit(paper(2), 2);
  check_equal(agr_model_node_active(paper(2)), 2, "active epoch of 02");
  result = agr_model_escape_route(paper(2), paper(0), 1, 0, -1);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_FORWARD, "packet 22 to 00 goes on at 02");
  check_equal(AGR_ESC_EPOCH(result), 2, "and is restamped with epoch 2");
  check_equal(AGR_ESC_PORT(result), AGR_PORT_YPLUS, "02 to 00 through Y+");
  result = agr_model_escape_route(paper(2), paper(0), 1, 0, 1 << AGR_PORT_XPLUS);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_DRAIN, "escape head whose port is down");
  check_equal(AGR_ESC_REASON(result), AGR_REASON_PORT_DOWN, "drained because its port is down");
  result = agr_model_escape_route(paper(2), paper(0), 1, 1, -1);
  check_equal(AGR_ESC_REASON(result), AGR_REASON_NO_DOWN_PORT, "old down-phase head with no down path");
  result = agr_model_escape_route(paper(1), paper(0), 0, 0, -1);
  check_equal(AGR_ESC_REASON(result), AGR_REASON_NO_TABLE, "no active table drains an escape head");
}

static int ring_distance(int a, int k) { return a < k - a ? a : k - a; }

/* live masks of the checks below, from the model's links unless a map test sets them */
static const int *check_masks;

static int live_ports(int node) { return check_masks ? check_masks[node] : agr_model_live_ports(node); }

/* independent check: forward search over (node, phase) from every first hop */
static int legal_distance(int epoch, int from, int phase_down, int dst) {
  int distance[4096][2];
  int queue[8192];
  int head = 0;
  int tail = 0;
  int i;
  for (i = 0; i < 4096; i++) distance[i][0] = distance[i][1] = -1;
  distance[from][phase_down] = 0;
  queue[tail++] = from * 2 + phase_down;
  while (head < tail) {
    int state = queue[head++];
    int node = state >> 1;
    int phase = state & 1;
    int port;
    if (node == dst) return distance[node][phase];
    for (port = 0; port < 6; port++) {
      int next;
      int up;
      if (!((live_ports(node) >> port) & 1)) continue;
      next = agr_model_neighbor(node, port);
      up = (agr_model_up_dirs(epoch, node) >> port) & 1;
      if (up && phase) continue;
      if (distance[next][!up] < 0) {
        distance[next][!up] = distance[node][phase] + 1;
        queue[tail++] = next * 2 + !up;
      }
    }
  }
  return -1;
}

static int tables_agree(int epoch, int *nodes, int count) {
  int s;
  int d;
  int bad = 0;
  for (s = 0; s < count; s++)
    for (d = 0; d < count; d++) {
      int src = nodes[s];
      int dst = nodes[d];
      int entry = agr_model_entry(epoch, src, dst, -1);
      int best = -1;
      int best_down = -1;
      int best_port = 0;
      int best_down_port = 0;
      int port;
      if (src == dst) {
        if (entry != 0xf6) bad++;
        continue;
      }
      if (agr_model_level(epoch, dst) < 0) {
        if (entry != 0) bad++;
        continue;
      }
      for (port = 0; port < 6; port++) {
        int next;
        int up;
        int length;
        if (!((live_ports(src) >> port) & 1)) continue;
        next = agr_model_neighbor(src, port);
        up = (agr_model_up_dirs(epoch, src) >> port) & 1;
        length = legal_distance(epoch, next, !up, dst);
        if (length >= 0 && (best < 0 || length < best)) {
          best = length;
          best_port = port;
        }
        if (!up && length >= 0 && (best_down < 0 || length < best_down)) {
          best_down = length;
          best_down_port = port;
        }
      }
      if (best < 0) {
        if (entry != 0) bad++;
        continue;
      }
      if (!AGR_ENTRY_REACHABLE(entry) || AGR_ENTRY_UP_PORT(entry) != best_port) bad++;
      if (AGR_ENTRY_DOWN_VALID(entry) != (best_down >= 0)) bad++;
      if (best_down >= 0 && AGR_ENTRY_DOWN_PORT(entry) != best_down_port) bad++;
    }
  return bad;
}

static void test_torus_4x4x2(void) {
  int nodes[32];
  int count = 0;
  int x;
  int y;
  int z;
  int level_errors = 0;
  int up_errors = 0;

  agr_model_reset(4, 4, 2);
  agr_model_build(0);
  for (z = 0; z < 2; z++)
    for (y = 0; y < 4; y++)
      for (x = 0; x < 4; x++) {
        int node = agr_model_node(x, y, z);
        int port;
        nodes[count++] = node;
        if (agr_model_level(0, node) != ring_distance(x, 4) + ring_distance(y, 4) + z) level_errors++;
        for (port = 0; port < 6; port++) {
          int other = agr_model_neighbor(node, port);
          int up = (agr_model_up_dirs(0, node) >> port) & 1;
          int other_up = (agr_model_up_dirs(0, other) >> (port ^ 1)) & 1;
          if (up != (agr_model_level(0, other) < agr_model_level(0, node)) || up == other_up) up_errors++;
        }
      }
  check_equal(level_errors, 0, "4x4x2 levels are the ring distances from node 0");
  check_equal(up_errors, 0, "4x4x2 every link is up one way and down the other");
  check_equal(agr_model_up_dirs(0, agr_model_node(1, 0, 0)), 1 << AGR_PORT_XMINUS, "4x4x2 up channels of 001");
  check_equal(agr_model_up_dirs(0, agr_model_node(2, 2, 1)), 0x3f, "4x4x2 node 122 at the diameter is all up");
  check_equal(agr_model_level(0, agr_model_node(2, 2, 1)), 5, "4x4x2 diameter is 5");
  check_equal(agr_model_parent(0, agr_model_node(1, 1, 0)), agr_model_node(1, 0, 0), "parent of 011 is 001");
  check_equal(agr_model_parent(0, agr_model_node(2, 2, 1)), agr_model_node(2, 2, 0), "parent of 122 is 022");
  check_equal(agr_model_up_dirs(0, agr_model_node(0, 0, 0)), 0, "the root has no up channel");
  check_equal(tables_agree(0, nodes, count), 0, "4x4x2 fault-free tables agree with a forward search");

  /* a link of node 0 down moves its far end one level away */
  agr_model_link_set(0, AGR_PORT_ZPLUS, 0);
  agr_model_build(1);
  check_equal(agr_model_level(1, agr_model_node(0, 0, 1)), 1, "Z- of node 0 still reaches 100");
  agr_model_link_set(0, AGR_PORT_ZMINUS, 0);
  agr_model_build(2);
  check_equal(agr_model_level(2, agr_model_node(0, 0, 1)), 3, "both Z links of node 0 down");
  check_equal(agr_model_parent(2, agr_model_node(0, 0, 1)), agr_model_node(1, 0, 1), "parent of 100 is 101");
  check_equal(tables_agree(2, nodes, count), 0, "4x4x2 tables with two links down agree with a forward search");

  /* node 0 cut off: the root moves to the lowest node that still has a link */
  agr_model_link_set(0, AGR_PORT_XPLUS, 0);
  agr_model_link_set(0, AGR_PORT_XMINUS, 0);
  agr_model_link_set(0, AGR_PORT_YPLUS, 0);
  agr_model_link_set(0, AGR_PORT_YMINUS, 0);
  agr_model_build(3);
  check_equal(agr_model_level(3, agr_model_node(1, 0, 0)), 0, "root moves to 001 when node 0 is cut off");
  check_equal(agr_model_level(3, 0), -1, "a cut-off node has no level");
  check_equal(agr_model_entry(3, agr_model_node(1, 0, 0), 0, -1), 0, "a cut-off node is unreachable");
  check_equal(tables_agree(3, nodes, count), 0, "4x4x2 tables with node 0 cut off agree with a forward search");
}

static void test_random_faults(void) {
  unsigned int seed = 12345;
  int nodes[32];
  int count;
  int trial;
  int bad = 0;

  for (trial = 0; trial < 8; trial++) {
    int cut;
    agr_model_reset(4, 4, 2);
    for (cut = 0; cut < 2 + trial; cut++) {
      seed = seed * 1103515245u + 12345u;
      agr_model_link_set(agr_model_node((seed >> 8) & 3, (seed >> 10) & 3, (seed >> 12) & 1), (seed >> 16) % 6, 0);
    }
    agr_model_build(trial & 3);
    for (count = 0; count < 32; count++) nodes[count] = agr_model_node(count & 3, (count >> 2) & 3, count >> 4);
    bad += tables_agree(trial & 3, nodes, count);
  }
  check_equal(bad, 0, "4x4x2 tables under random link faults agree with a forward search");
}

static void test_candidates(void) {
  int corner = agr_model_node(3, 0, 0);
  agr_model_reset(4, 4, 2);

  /* dateline: x = 3 to x = 0 is one hop through the wraparound link */
  check_equal(agr_model_min_ports(corner, 0, -1), 1 << AGR_PORT_XPLUS, "dateline minimal is X+");
  check_equal(agr_model_min_ports(0, corner, -1), 1 << AGR_PORT_XMINUS, "dateline back is X-");
  check_equal(agr_model_min_ports(0, agr_model_node(2, 0, 0), -1), 0x03, "half ring gives both X ports");
  check_equal(agr_model_min_ports(0, agr_model_node(2, 2, 1), -1), 0x3f, "half rings in every dimension");
  check_equal(agr_model_min_ports(0, agr_model_node(1, 3, 1), -1), 0x39, "X+, Y- and both Z");
  check_equal(agr_model_nonmin_ports(0, agr_model_node(2, 2, 1), AGR_PORT_NODE, 0, 7, -1), 0,
              "no non-minimal port when every port is minimal");
  check_equal(agr_model_min_ports(corner, corner, -1), 0, "no candidate at the destination");

  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_XMINUS, 1, 2, -1), 0x3c,
              "non-minimal below the limit, without the arrival port");
  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_XMINUS, 2, 2, -1), 0, "none at the misroute limit");
  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_NODE, 0, 0, -1), 0, "none with limit 0");
  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_NODE, 6, 7, -1), 0x3e, "injection excludes no port");

  /* misroute limit reached at the dateline with the wraparound link down */
  agr_model_link_set(corner, AGR_PORT_XPLUS, 0);
  check_equal(agr_model_live_ports(corner), 0x3e, "X+ of 003 is down");
  check_equal(agr_model_min_ports(corner, 0, -1), 0, "dateline minimal port removed when down");
  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_YPLUS, 1, 2, -1), 0x3a, "below the limit it may misroute");
  check_equal(agr_model_nonmin_ports(corner, 0, AGR_PORT_YPLUS, 2, 2, -1), 0, "at the limit it has no candidate");
  check_equal(agr_model_min_ports(corner, 0, 0x3f), 1, "an explicit live mask overrides the model's");

  /* a ring of two has both ports minimal, a ring of one none */
  agr_model_reset(2, 1, 1);
  check_equal(agr_model_min_ports(0, 1, -1), 0x03, "ring of two, both directions minimal");
  check_equal(agr_model_live_ports(0), 0x03, "ring of one has its ports disabled");
  check_equal(agr_model_neighbor(0, AGR_PORT_YPLUS), -1, "no neighbour in a dimension of size one");
}

static void test_entry_pair(void) {
  int pair;
  int even;
  int odd;
  agr_model_reset(3, 3, 1);
  agr_model_build(0);
  pair = paper(21) / 2;
  even = agr_model_entry(0, paper(0), 2 * pair, -1);
  odd = agr_model_entry(0, paper(0), 2 * pair + 1, -1);
  check_equal(agr_model_entry_pair(0, paper(0), pair, -1), even | (odd << 16), "entry pair layout");
  check_equal(agr_model_entry(0, paper(0), paper(0), -1), 0xf6, "own entry names the node port");
  check_equal(AGR_ENTRY_REACHABLE(even), 1, "entry for 21 is reachable");
  check_equal(odd, 0, "node 013 lies outside a 3x3x1 torus");
  check_equal(agr_model_entry(0, paper(0), agr_model_node(0, 0, 0) + 0x300, -1), 0, "outside the torus");
}

static void test_scoreboard(void) {
  svBitVecVal flit[8];
  long long hash;
  long long other;
  int errors;

  agr_model_verbose(0);
  agr_model_reset(3, 3, 1);
  agr_model_build(1);
  memset(flit, 0, sizeof flit);
  flit[3] = 0x1234;
  hash = agr_model_hash(0, flit, 1);
  flit[0] = 0xffff;
  check_equal(agr_model_hash(0, flit, 1), hash, "routing word is left out of the hash");
  check(agr_model_hash(0, flit, 0) != hash, "a body flit hashes every word");
  other = agr_model_hash(hash, flit, 0);

  check_equal(agr_model_sb_expect(1, paper(0), paper(22), 2, other), AGR_SB_OK, "expect");
  check_equal(agr_model_sb_expect(1, paper(0), paper(22), 2, other), AGR_SB_DUPLICATE, "expect twice");
  check_equal(agr_model_sb_deliver(1, paper(22), 2, other), AGR_SB_OK, "delivery");
  check_equal(agr_model_sb_deliver(1, paper(22), 2, other), AGR_SB_DUPLICATE, "second delivery");
  check_equal(agr_model_sb_deliver(7, paper(22), 2, other), AGR_SB_UNKNOWN_ID, "unknown packet");

  agr_model_sb_expect(2, paper(0), paper(11), 1, hash);
  check_equal(agr_model_sb_deliver(2, paper(10), 1, hash), AGR_SB_WRONG_NODE, "wrong node");
  agr_model_sb_expect(3, paper(0), paper(11), 1, hash);
  check_equal(agr_model_sb_deliver(3, paper(11), 1, hash + 1), AGR_SB_CORRUPT, "payload changed");

  agr_model_sb_expect(4, paper(1), paper(21), 3, hash);
  check_equal(agr_model_sb_poison(4, paper(21)), AGR_SB_POISON_UNMATCHED, "poison with no cut");
  agr_model_sb_cut(paper(11), AGR_PORT_YPLUS, paper(1), paper(21));
  check_equal(agr_model_sb_poison(4, paper(21)), AGR_SB_OK, "poison matched to a cut");
  check_equal(agr_model_sb_poison(4, paper(21)), AGR_SB_POISON_UNMATCHED, "a cut matches one fragment");
  check_equal(agr_model_sb_deliver(4, paper(21), 3, hash), AGR_SB_OK, "looped-back packet delivered whole");

  /* escape hops under epoch 1 of the ternary cube, all links up */
  agr_model_sb_expect(5, paper(21), paper(12), 1, hash);
  check_equal(agr_model_sb_hop(5, paper(21), AGR_PORT_XMINUS, 1, 0), AGR_SB_OK, "up hop 21 to 11");
  check_equal(agr_model_sb_hop(5, paper(11), AGR_PORT_XMINUS, 1, 0), AGR_SB_OK, "up hop 11 to 01");
  check_equal(agr_model_sb_hop(5, paper(1), AGR_PORT_YPLUS, 1, 1), AGR_SB_OK, "down hop 01 to 02");
  check_equal(agr_model_sb_hop(5, paper(2), AGR_PORT_XPLUS, 1, 0), AGR_SB_ESCAPE_ORDER, "phase bit wrong");
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 1, 0), AGR_SB_ESCAPE_ORDER, "up after down");
  agr_model_sb_drain(5, paper(12));
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 1, 0), AGR_SB_OK, "drain restarts the path");
  check_equal(agr_model_sb_drained(), 1, "drain count");
  check_equal(agr_model_sb_hop(5, paper(2), AGR_PORT_XPLUS, 1, 1), AGR_SB_OK, "down hop 02 to 12");
  agr_model_build(2);
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 2, 0), AGR_SB_ESCAPE_ORDER,
              "a restamped packet keeps its phase");

  /* a packet drained twice starts its path again at each reinjection */
  check_equal(agr_model_sb_restarts(5), 0, "no reinjection yet");
  check_equal(agr_model_sb_restart_path(5), AGR_SB_OK, "first reinjection");
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 1, 0), AGR_SB_OK, "up hop after the first");
  check_equal(agr_model_sb_hop(5, paper(2), AGR_PORT_XPLUS, 1, 1), AGR_SB_OK, "down hop after the first");
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 1, 0), AGR_SB_ESCAPE_ORDER,
              "up after down on the second path");
  check_equal(agr_model_sb_restart_path(5), AGR_SB_OK, "second reinjection");
  check_equal(agr_model_sb_hop(5, paper(12), AGR_PORT_XMINUS, 1, 0), AGR_SB_OK, "up hop after the second");
  check_equal(agr_model_sb_restarts(5), 2, "two reinjections");
  check_equal(agr_model_sb_restarts(99), -1, "unknown packet");
  agr_model_sb_deliver(5, paper(12), 1, hash);

  /* interleaving on one channel of one link */
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 1, 10), AGR_SB_OK, "head opens channel");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 3, 3, 11), AGR_SB_OK, "other channel is free");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 0, -1), AGR_SB_OK, "body with no id");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 0, 12), AGR_SB_INTERLEAVE, "body of another packet");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 2, 10), AGR_SB_OK, "tail closes channel");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 1, 13), AGR_SB_OK, "next head");
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 1, 14), AGR_SB_INTERLEAVE, "head while open");
  agr_model_link_set(paper(0), AGR_PORT_XPLUS, 0);
  check_equal(agr_model_sb_flit(paper(10), AGR_PORT_XMINUS, 2, 0, -1), AGR_SB_INTERLEAVE, "body after a cut");
  agr_model_link_set(paper(0), AGR_PORT_XPLUS, 1);
  check_equal(agr_model_sb_flit(paper(0), AGR_PORT_XPLUS, 2, 3, 15), AGR_SB_OK, "link down clears the channel");

  agr_model_sb_expect(6, paper(0), paper(20), 1, hash);
  agr_model_sb_expect(8, paper(0), paper(20), 1, hash);
  agr_model_sb_lost(paper(10), paper(0), paper(20));
  errors = agr_model_sb_errors();
  check_equal(agr_model_sb_final() - errors, 1, "one undelivered packet is not excused by a logged loss");
  agr_model_verbose(1);
}

/* epoch numbers are eight bits wide and headers carry the low two */
static void test_epoch_numbers(void) {
  int node = paper(11);
  int epoch;
  int refused = 0;
  int result;

  agr_model_reset(3, 3, 1);
  for (epoch = 0; epoch < 258; epoch++) {
    int number = epoch & 255;
    agr_model_build(number);
    refused += agr_model_node_begin(node, number) != 0;
    refused += agr_model_node_finish(node) != 0;
    refused += agr_model_node_commit(node, number) != 0;
  }
  check_equal(refused, 0, "258 epochs in order, across the wrap from 255 to 0");
  check_equal(agr_model_node_active(node), 1, "active epoch number after the wrap");
  check_equal(agr_model_up_dirs(1, node), agr_model_up_dirs(257 & 255, node), "version 1 after the wrap");
  check_equal(agr_model_up_dirs(253, node), -1, "version 253 has left its slot");
  check(agr_model_up_dirs(254, node) >= 0, "version 254 is still held");
  check_equal(agr_model_node_begin(node, 5), -1, "begin of an epoch number two ahead is refused");
  check_equal(agr_model_node_begin(node, 1 + 256), -1, "begin of a number past eight bits is refused");
  check_equal(agr_model_build(256), -1, "no version past eight bits");

  /* header epoch 1 is the active epoch, 0 is one behind and restamped to 1, 3 is foreign */
  result = agr_model_escape_route(node, paper(20), 1, 0, -1);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_FORWARD, "header epoch of the active number");
  result = agr_model_escape_route(node, paper(20), 0, 0, -1);
  check_equal(AGR_ESC_EPOCH(result), 1, "one behind is restamped with the low bits of 257");
  result = agr_model_escape_route(node, paper(20), 3, 0, -1);
  check_equal(AGR_ESC_REASON(result), AGR_REASON_FOREIGN_EPOCH, "two behind after the wrap");

  /* the ready bank of number 2 routes header epoch 2 */
  agr_model_build(2);
  agr_model_node_begin(node, 2);
  agr_model_node_finish(node);
  result = agr_model_escape_route(node, paper(20), 2, 0, -1);
  check_equal(AGR_ESC_ACTION(result), AGR_ESC_FORWARD, "ready bank of number 2");
  check_equal(AGR_ESC_EPOCH(result), 2, "and its header epoch");
}

/* cuts and poisoned fragments meet by packet, in either order */
static void test_packet_cuts(void) {
  long long hash = 0;
  int errors;
  agr_model_verbose(0);
  agr_model_reset(4, 4, 2);
  agr_model_sb_expect(21, 0x000, 0x002, 3, hash);
  agr_model_sb_expect(22, 0x000, 0x002, 3, hash);
  agr_model_sb_expect(23, 0x001, 0x003, 3, hash);
  check_equal(agr_model_sb_poison_packet(21, 0x001), AGR_SB_OK, "fragment before its cut is logged");
  check_equal(agr_model_sb_cut_packet(21, 0x001, AGR_PORT_XMINUS), AGR_SB_OK, "cut of packet 21");
  check_equal(agr_model_sb_poison_packet(21, 0x002), AGR_SB_OK, "second fragment of the same cut");
  check_equal(agr_model_sb_poison_packet(22, 0x002), AGR_SB_OK, "fragment of a packet never cut");
  check_equal(agr_model_sb_cut_packet(99, 0x001, 0), AGR_SB_UNKNOWN_ID, "cut of an unknown packet");
  agr_model_sb_deliver(21, 0x002, 3, hash);
  agr_model_sb_deliver(22, 0x002, 3, hash);
  agr_model_sb_deliver(23, 0x003, 3, hash);
  check_equal(agr_model_sb_drain_header(0x001, 0x000, 0x002), AGR_SB_OK, "drain of a known pair");
  check_equal(agr_model_sb_drained(), 1, "one drain counted");
  errors = agr_model_sb_errors();
  check_equal(agr_model_sb_final() - errors, 1, "same source and destination is not the same packet");
  check_equal(agr_model_sb_restart(0x001, AGR_PORT_XPLUS), AGR_SB_OK, "restart of a link");
  agr_model_verbose(1);
}

#define MAP_FIELD(down, pending, origin, epoch) \
  (int)(((down) ? AGR_MAP_DOWN : 0) | ((pending) ? AGR_MAP_PENDING : 0) | ((origin) ? AGR_MAP_ORIGIN : 0) | ((epoch) & 0xff))
#define MAP_NOTICE(epoch) ((int)(((epoch) & 0xff) << AGR_MAP_NOTICE_EPOCH_SHIFT))
#define MAP_LINK_ORIGIN(field) ((field) & (int)(AGR_MAP_LINK_MASK | AGR_MAP_ORIGIN))

/* notices of one fault set applied in every order of a small set give one map, apart from the
   origin part of a port that two notices name as origin, which keeps the last one written */
static int map_signature(void) {
  int node;
  int port;
  int hash = 0;
  for (node = 0; node < 0x200; node++)
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) hash = hash * 31 + MAP_LINK_ORIGIN(agr_model_map_field(node, port));
  return hash;
}

static void test_link_map(void) {
  static const int notices[4][3] = {{5, 0x000, AGR_PORT_XPLUS}, {5, 0x001, AGR_PORT_XMINUS}, {6, 0x001, AGR_PORT_XMINUS},
                                    {4, 0x000, AGR_PORT_XPLUS}};
  int order[24][4];
  int count = 0;
  int a, b, c, d;
  int first = 0;
  int same = 1;
  int i;

  agr_model_reset(4, 4, 2);

  /* far ends, with wraparound and across a ring of two */
  agr_model_map_notice(7, 0x000, AGR_PORT_XMINUS);
  check_equal(agr_model_map_field(0x000, AGR_PORT_XMINUS), MAP_FIELD(1, 1, 1, 7) | MAP_NOTICE(7), "map origin row");
  check_equal(agr_model_map_field(0x003, AGR_PORT_XPLUS), MAP_FIELD(1, 1, 0, 7), "map far end across x wrap");
  agr_model_map_notice(7, 0x133, AGR_PORT_ZPLUS);
  check_equal(agr_model_map_field(0x033, AGR_PORT_ZMINUS), MAP_FIELD(1, 1, 0, 7), "map far end across z ring of two");
  check_equal(agr_model_map_field(0x033, AGR_PORT_ZPLUS), 0, "map other z link untouched");
  check(agr_model_map_notice(7, 0x004, AGR_PORT_XPLUS) < 0, "map notice off the torus refused");

  /* merge rule */
  agr_model_map_clear();
  agr_model_map_notice(7, 0x000, AGR_PORT_XPLUS);
  agr_model_map_notice(7, 0x001, AGR_PORT_XMINUS);
  check_equal(agr_model_map_field(0x000, AGR_PORT_XPLUS), MAP_FIELD(1, 1, 1, 7) | MAP_NOTICE(7), "map same epoch sets origin");
  check_equal(agr_model_map_field(0x001, AGR_PORT_XMINUS), MAP_FIELD(1, 1, 1, 7) | MAP_NOTICE(7), "map both ends origin");
  agr_model_map_notice(8, 0x001, AGR_PORT_XMINUS);
  check_equal(agr_model_map_field(0x001, AGR_PORT_XMINUS), MAP_FIELD(1, 1, 1, 7) | MAP_NOTICE(8),
              "map newer epoch keeps the older in the link part");
  agr_model_map_notice(8, 0x021, AGR_PORT_XPLUS);
  agr_model_map_notice(9, 0x022, AGR_PORT_XMINUS);
  check_equal(agr_model_map_field(0x021, AGR_PORT_XPLUS), MAP_FIELD(1, 1, 1, 8) | MAP_NOTICE(8), "map newer epoch sets origin");
  check_equal(agr_model_map_field(0x022, AGR_PORT_XMINUS), MAP_FIELD(1, 1, 1, 8) | MAP_NOTICE(9), "map newer notice keeps its epoch");
  agr_model_map_notice(6, 0x010, AGR_PORT_YPLUS);
  agr_model_map_notice(5, 0x020, AGR_PORT_YMINUS);
  check_equal(agr_model_map_field(0x010, AGR_PORT_YPLUS), MAP_FIELD(1, 1, 1, 5) | MAP_NOTICE(6), "map older epoch keeps origin");
  check_equal(agr_model_map_field(0x020, AGR_PORT_YMINUS), MAP_FIELD(1, 1, 1, 5) | MAP_NOTICE(5), "map older epoch origin");
  agr_model_map_write(0x030, AGR_PORT_YPLUS, MAP_FIELD(1, 0, 0, 2));
  agr_model_map_notice(1, 0x030, AGR_PORT_YPLUS);
  check_equal(agr_model_map_field(0x030, AGR_PORT_YPLUS), MAP_FIELD(1, 0, 1, 2) | MAP_NOTICE(1),
              "map committed link part kept, origin part written");

  /* epochs compared modulo 256 */
  agr_model_map_notice(2, 0x100, AGR_PORT_XPLUS);
  agr_model_map_notice(254, 0x100, AGR_PORT_XPLUS);
  check_equal(agr_model_map_field(0x100, AGR_PORT_XPLUS), MAP_FIELD(1, 1, 1, 254) | MAP_NOTICE(254), "map older across wrap");

  /* origin part: fault kind, sequence number and owed bit, kept by the far end's write */
  agr_model_map_notice_fields(3, 0x011, AGR_PORT_ZPLUS, 2, 0x5a, 1);
  check_equal(agr_model_map_field(0x011, AGR_PORT_ZPLUS),
              MAP_FIELD(1, 1, 1, 3) | MAP_NOTICE(3) | (2 << AGR_MAP_FAULT_SHIFT) | (0x5a << AGR_MAP_LAST_SEQ_SHIFT) |
                  (int)AGR_MAP_OWED,
              "map origin part of a deferred notice");
  check_equal(agr_model_map_field(0x111, AGR_PORT_ZMINUS), MAP_FIELD(1, 1, 0, 3), "map far end without origin part");
  agr_model_map_notice_fields(2, 0x111, AGR_PORT_ZMINUS, 1, 0x07, 1);
  check_equal(AGR_MAP_LAST_SEQ(agr_model_map_field(0x011, AGR_PORT_ZPLUS)), 0x5a, "map far end keeps the origin part");
  check_equal(AGR_MAP_EPOCH(agr_model_map_field(0x011, AGR_PORT_ZPLUS)), 2, "map far end takes the older epoch");
  check_equal(AGR_MAP_NOTICE_EPOCH(agr_model_map_field(0x011, AGR_PORT_ZPLUS)), 3, "map origin keeps its own epoch");
  check_equal(AGR_MAP_FAULT(agr_model_map_field(0x111, AGR_PORT_ZMINUS)), 1, "map fault kind of the other end");
  check_equal(agr_model_map_owed_clear(0x011, 1 << AGR_PORT_ZMINUS), 1 << AGR_PORT_ZPLUS, "map owed clear of another port");
  check(agr_model_map_field(0x011, AGR_PORT_ZPLUS) & (int)AGR_MAP_OWED, "map owed bit outside the clear kept");
  check_equal(agr_model_map_owed_clear(0x011, 1 << AGR_PORT_ZPLUS), 0, "map owed clear of its port");
  check_equal(agr_model_map_field(0x011, AGR_PORT_ZPLUS),
              MAP_FIELD(1, 1, 1, 2) | MAP_NOTICE(3) | (2 << AGR_MAP_FAULT_SHIFT) | (0x5a << AGR_MAP_LAST_SEQ_SHIFT),
              "map owed clear leaves the rest");

  /* commit sweep: pending cleared at the committed epoch and older, kept when ahead, owed kept */
  check_equal(agr_model_map_commit(5), 7, "map sweep of epoch 5 clears seven fields");
  check_equal(agr_model_map_field(0x022, AGR_PORT_XMINUS), MAP_FIELD(1, 1, 1, 8) | MAP_NOTICE(9), "map sweep keeps epoch 8");
  check_equal(agr_model_map_field(0x000, AGR_PORT_XPLUS), MAP_FIELD(1, 1, 1, 7) | MAP_NOTICE(7), "map sweep keeps a newer epoch");
  check_equal(agr_model_map_field(0x010, AGR_PORT_YPLUS), MAP_FIELD(1, 0, 1, 5) | MAP_NOTICE(6), "map sweep clears its epoch");
  check_equal(agr_model_map_field(0x100, AGR_PORT_XPLUS), MAP_FIELD(1, 0, 1, 254) | MAP_NOTICE(254), "map sweep clears across wrap");
  check(agr_model_map_field(0x111, AGR_PORT_ZMINUS) & (int)AGR_MAP_OWED, "map sweep keeps the owed bit");
  check_equal(agr_model_map_commit(7), 2, "map sweep of epoch 7 clears two fields");
  check_equal(agr_model_map_commit(8), 2, "map sweep of epoch 8 clears two fields");
  check_equal(agr_model_map_field(0x000, AGR_PORT_XPLUS), MAP_FIELD(1, 0, 1, 7) | MAP_NOTICE(7), "map sweep of 7");
  agr_model_map_write(0x000, AGR_PORT_XPLUS, 0);
  check_equal(agr_model_map_field(0x000, AGR_PORT_XPLUS), 0, "map software write replaces");

  /* every order of four notices gives the same map */
  for (a = 0; a < 4; a++)
    for (b = 0; b < 4; b++)
      for (c = 0; c < 4; c++)
        for (d = 0; d < 4; d++) {
          if (a == b || a == c || a == d || b == c || b == d || c == d) continue;
          order[count][0] = a;
          order[count][1] = b;
          order[count][2] = c;
          order[count][3] = d;
          count++;
        }
  for (a = 0; a < count; a++) {
    int signature;
    agr_model_map_clear();
    for (i = 0; i < 4; i++) {
      const int *n = notices[order[a][i]];
      agr_model_map_notice(n[0], n[1], n[2]);
    }
    signature = map_signature();
    if (a == 0) first = signature;
    same &= signature == first;
  }
  check(count == 24 && same, "map independent of notice order");
  check_equal(MAP_LINK_ORIGIN(agr_model_map_field(0x000, AGR_PORT_XPLUS)), MAP_FIELD(1, 1, 1, 4), "map order result origin row");
  check_equal(MAP_LINK_ORIGIN(agr_model_map_field(0x001, AGR_PORT_XMINUS)), MAP_FIELD(1, 1, 1, 4), "map order result far row");
  agr_model_reset(4, 4, 2);
  check_equal(agr_model_map_field(0x001, AGR_PORT_XMINUS), 0, "map cleared by reset");

  /* a link leaving the tables only keeps its open worms */
  check_equal(agr_model_sb_expect(1, 0x000, 0x002, 2, 0), AGR_SB_OK, "tables-only link expect");
  check_equal(agr_model_sb_flit(0x000, AGR_PORT_XPLUS, 2, 1, 1), AGR_SB_OK, "tables-only link head");
  agr_model_link_tables(0x000, AGR_PORT_XPLUS, 0);
  check_equal(agr_model_live_ports(0x000) & (1 << AGR_PORT_XPLUS), 0, "tables-only link down");
  check_equal(agr_model_live_ports(0x001) & (1 << AGR_PORT_XMINUS), 0, "tables-only link down far end");
  check_equal(agr_model_sb_flit(0x000, AGR_PORT_XPLUS, 2, 2, 1), AGR_SB_OK, "tables-only link tail");
  agr_model_link_tables(0x000, AGR_PORT_XPLUS, 1);
  check(agr_model_live_ports(0x000) & (1 << AGR_PORT_XPLUS), "tables-only link up");
}

/* tables from the link map */

static int map_masks[4096];
static int map_nodes_list[4096];

static int torus_nodes(int *nodes) {
  int count = 0;
  int node;
  for (node = 0; node < 4096; node++)
    if (agr_model_node(node & 15, (node >> 4) & 15, node >> 8) == node) nodes[count++] = node;
  return count;
}

/* the rule of the tables, written again from the fields */
static void masks_from_map(int epoch) {
  int node;
  int port;
  for (node = 0; node < 4096; node++) {
    map_masks[node] = 0;
    if (agr_model_node(node & 15, (node >> 4) & 15, node >> 8) != node) continue;
    for (port = 0; port < 6; port++) {
      int field = agr_model_map_field(node, port);
      int lead = (AGR_MAP_EPOCH(field) - epoch) & 0xff;
      int down = (field & AGR_MAP_DOWN) && (!(field & AGR_MAP_PENDING) || lead == 0 || lead >= 128);
      if (agr_model_neighbor(node, port) >= 0 && !down) map_masks[node] |= 1 << port;
    }
  }
}

static int map_tables_agree(int epoch) {
  int count = torus_nodes(map_nodes_list);
  int bad;
  masks_from_map(epoch);
  check_masks = map_masks;
  bad = tables_agree(epoch, map_nodes_list, count);
  check_masks = NULL;
  return bad;
}

/* a committed fault on both ends of a link, as the manager writes it */
static void map_link_down(int node, int port, int epoch) {
  agr_model_map_write(node, port, AGR_MAP_DOWN | (epoch & 0xff));
  agr_model_map_write(agr_model_neighbor(node, port), port ^ 1, AGR_MAP_DOWN | (epoch & 0xff));
}

/* every neighbour announces its port towards the node */
static void map_node_down(int node, int epoch) {
  int port;
  for (port = 0; port < 6; port++)
    if (agr_model_neighbor(node, port) >= 0) agr_model_map_notice(epoch, agr_model_neighbor(node, port), port ^ 1);
}

/* the map's tables of a torus of up to 64 nodes equal those that agr_model_build makes from the
   same links, and the map is kept */
static int map_equals_links(int size_x, int size_y, int size_z, int epoch) {
  static int entries[64][64];
  static int dirs[64];
  static int fields[64][6];
  int nodes[64];
  int count;
  int s;
  int d;
  int port;
  int bad = 0;

  count = torus_nodes(nodes);
  if (count > 64) return 1;
  masks_from_map(epoch);
  for (s = 0; s < count; s++) {
    for (port = 0; port < 6; port++) fields[s][port] = agr_model_map_field(nodes[s], port);
    dirs[s] = map_masks[nodes[s]];
  }
  if (agr_model_build_map(epoch, 0) != 0) return 1;
  for (s = 0; s < count; s++)
    for (d = 0; d < count; d++) entries[s][d] = agr_model_entry(epoch, nodes[s], nodes[d], -1);

  agr_model_reset(size_x, size_y, size_z);
  for (s = 0; s < count; s++)
    for (port = 0; port < 6; port++)
      if (agr_model_neighbor(nodes[s], port) >= 0 && !((dirs[s] >> port) & 1)) agr_model_link_tables(nodes[s], port, 0);
  agr_model_build(epoch);
  for (s = 0; s < count; s++)
    for (d = 0; d < count; d++) bad += agr_model_entry(epoch, nodes[s], nodes[d], -1) != entries[s][d];

  for (s = 0; s < count; s++)
    for (port = 0; port < 6; port++) agr_model_map_write(nodes[s], port, fields[s][port]);
  agr_model_build_map(epoch, 0);
  return bad;
}

static void test_map_signature(void) {
  static const char text[] = "123456789";
  int node;
  int bit;

  /* a single node has no enabled port, six zero bits */
  agr_model_reset(1, 1, 1);
  check_equal(agr_model_map_signature(4), 0x13822fed, "map signature of one node");
  check_equal(agr_model_map_nodes(4), 1, "map one node reaches itself");
  check_equal(agr_model_build_map(4, 0), 0, "map build of one node");
  check_equal(agr_model_entry(4, 0, 0, -1), 0xf6, "map one node own entry");
  check_equal(agr_model_entry(4, 0, 1, -1), 0, "map one node entry outside the torus");
  check_equal(agr_model_up_dirs(4, 0), 0, "map one node has no up channel");

  /* twelve nodes with every port enabled carry the 72 bits of the crc check string, so the
     signature is the catalogue check value of this crc (crc-32/mpeg-2) */
  agr_model_reset(3, 2, 2);
  check_equal(agr_model_map_signature(0), 0xf6e7fb28, "map signature of the fault-free 3x2x2 torus");
  for (node = 0; node < 12; node++) {
    int id = agr_model_node(node % 3, (node / 3) % 2, node / 6);
    for (bit = 0; bit < 6; bit++) {
      int stream = node * 6 + bit;
      int value = (text[stream / 8] >> (7 - stream % 8)) & 1;
      agr_model_map_write(id, 5 - bit, value ? 0 : AGR_MAP_DOWN);
    }
  }
  check_equal(agr_model_map_signature(0), 0x0376e6e7, "map signature of the crc check string");
  check_equal(agr_model_map_signature(200), 0x0376e6e7, "map signature of committed fields at any epoch");
}

static void test_map_root(void) {
  int s;
  int bad = 0;

  /* node 0 alive with every link down: the root moves to node 1 */
  agr_model_reset(4, 4, 2);
  map_node_down(0x000, 6);
  check_equal(agr_model_build_map(6, 0x012), 0, "map build with node 0 isolated");
  check_equal(agr_model_map_nodes(6), 31, "map node 0 isolated, first pass reaches 31");
  check_equal(agr_model_level(6, 0x001), 0, "map root moves to 001");
  check_equal(agr_model_level(6, 0x000), -1, "map isolated node 0 has no level");
  check_equal(agr_model_up_dirs(6, 0x000), 0, "map isolated node 0 has no up channel");
  check_equal(agr_model_up_dirs(6, 0x001), 0, "map new root has no up channel");
  check_equal(agr_model_entry(6, 0x000, 0x000, -1), 0xf6, "map isolated node 0 own entry");
  for (s = 1; s < 32; s++) {
    int id = agr_model_node(s & 3, (s >> 2) & 3, s >> 4);
    bad += agr_model_entry(6, 0x000, id, -1) != 0;
    bad += agr_model_entry(6, id, 0x000, -1) != 0;
    bad += !AGR_ENTRY_REACHABLE(agr_model_entry(6, id, 0x133, -1));
  }
  check_equal(bad, 0, "map isolated node 0 reaches nothing, the others reach each other");
  check_equal(map_tables_agree(6), 0, "map node 0 isolated agrees with a forward search");
  check_equal(map_equals_links(4, 4, 2, 6), 0, "map node 0 isolated equals the link tables");

  /* nodes 0 and 1 down: the root moves to node 2 */
  map_node_down(0x001, 6);
  agr_model_build_map(6, 0);
  check_equal(agr_model_map_nodes(6), 30, "map nodes 0 and 1 down, first pass reaches 30");
  check_equal(agr_model_level(6, 0x002), 0, "map root moves to 002");
  check_equal(map_tables_agree(6), 0, "map nodes 0 and 1 down agree with a forward search");

  /* every link down: the root stays at node 0 and only own entries are reachable */
  agr_model_reset(2, 2, 1);
  map_node_down(0x000, 1);
  map_node_down(0x011, 1);
  check_equal(agr_model_map_signature(1), 0xb7647d00, "map every link of 2x2x1 down");
  agr_model_build_map(1, 0);
  check_equal(agr_model_map_nodes(1), 1, "map no live link, first pass reaches the root");
  check_equal(agr_model_level(1, 0x000), 0, "map no live link, root stays at node 0");
  check_equal(agr_model_entry(1, 0x010, 0x000, -1), 0, "map no live link, nothing reachable");
  check_equal(agr_model_entry(1, 0x010, 0x010, -1), 0xf6, "map no live link, own entry");
}

static void test_map_partition(void) {
  int y;
  int z;
  int bad = 0;
  int s;

  /* x = 0, 1 and x = 2, 3 split apart */
  agr_model_reset(4, 4, 2);
  for (z = 0; z < 2; z++)
    for (y = 0; y < 4; y++) {
      map_link_down(agr_model_node(1, y, z), AGR_PORT_XPLUS, 3);
      map_link_down(agr_model_node(3, y, z), AGR_PORT_XPLUS, 3);
    }
  agr_model_build_map(9, 0);
  check_equal(agr_model_map_nodes(9), 16, "map partition, first pass reaches half");
  for (s = 0; s < 32; s++) {
    int id = agr_model_node(s & 3, (s >> 2) & 3, s >> 4);
    int far = (s & 3) >= 2;
    int d;
    bad += (agr_model_level(9, id) < 0) != far;
    for (d = 0; d < 32; d++) {
      int dst = agr_model_node(d & 3, (d >> 2) & 3, d >> 4);
      int entry = agr_model_entry(9, id, dst, -1);
      if (id == dst) continue;
      bad += AGR_ENTRY_REACHABLE(entry) != (!far && (d & 3) < 2);
    }
  }
  check_equal(bad, 0, "map partition, only the root's half is reachable");
  check_equal(map_tables_agree(9), 0, "map partition agrees with a forward search");
  check_equal(map_equals_links(4, 4, 2, 9), 0, "map partition equals the link tables");
}

static void test_map_pending(void) {
  unsigned fault_free;
  int down_at_10;

  agr_model_reset(4, 4, 2);
  fault_free = agr_model_map_signature(10);
  agr_model_map_notice(10, 0x000, AGR_PORT_XPLUS);
  agr_model_map_notice(9, 0x021, AGR_PORT_YPLUS);
  agr_model_map_notice(11, 0x012, AGR_PORT_ZPLUS);
  map_link_down(0x133, AGR_PORT_XMINUS, 3);

  masks_from_map(10);
  down_at_10 = !((map_masks[0x000] >> AGR_PORT_XPLUS) & 1) && !((map_masks[0x001] >> AGR_PORT_XMINUS) & 1) &&
               !((map_masks[0x021] >> AGR_PORT_YPLUS) & 1) && ((map_masks[0x012] >> AGR_PORT_ZPLUS) & 1) &&
               ((map_masks[0x112] >> AGR_PORT_ZMINUS) & 1) && !((map_masks[0x132] >> AGR_PORT_XPLUS) & 1);
  check(down_at_10, "map pending of e and older and committed fields down, e + 1 live");
  check(agr_model_map_signature(10) != fault_free, "map signature sees the faults");
  agr_model_build_map(10, 0);
  check_equal(agr_model_map_nodes(10), 32, "map pending faults keep the torus whole");
  check_equal(map_tables_agree(10), 0, "map pending fields at e agree with a forward search");
  check_equal(map_equals_links(4, 4, 2, 10), 0, "map pending fields at e equal the link tables");
  agr_model_build_map(11, 0);
  check_equal(map_tables_agree(11), 0, "map pending fields at e + 1 agree with a forward search");
  check_equal(map_equals_links(4, 4, 2, 11), 0, "map pending fields at e + 1 equal the link tables");
  check(agr_model_map_signature(11) != agr_model_map_signature(10), "map signature of e + 1 sees its fault");

  /* the epoch of e + 1 alone, then committed */
  agr_model_reset(4, 4, 2);
  agr_model_map_notice(11, 0x012, AGR_PORT_ZPLUS);
  check_equal(agr_model_map_signature(10), fault_free, "map pending field of e + 1 ignored");
  agr_model_map_commit(11);
  check(agr_model_map_signature(10) != fault_free, "map committed field counts at any epoch");

  /* epochs compared modulo 256 */
  agr_model_reset(4, 4, 2);
  agr_model_map_notice(255, 0x000, AGR_PORT_XPLUS);
  check(agr_model_map_signature(0) != fault_free, "map pending 255 is older than 0");
  agr_model_reset(4, 4, 2);
  agr_model_map_notice(1, 0x000, AGR_PORT_XPLUS);
  check_equal(agr_model_map_signature(0), fault_free, "map pending 1 is ahead of 0");
  check_equal(agr_model_map_signature(130), fault_free, "map pending 1 is ahead of 130");
  check(agr_model_map_signature(129) != fault_free, "map pending 1 is behind 129");
}

static void test_map_sizes(void) {
  static const int sizes[][3] = {{2, 1, 1}, {1, 2, 1}, {2, 2, 2}, {1, 3, 2}, {2, 1, 3}, {3, 3, 1}, {1, 1, 4}, {4, 2, 1}};
  unsigned int seed = 777;
  int bad_forward = 0;
  int bad_links = 0;
  int i;
  int trial;

  /* a ring of two has two links between the same nodes */
  agr_model_reset(2, 1, 1);
  map_link_down(0x000, AGR_PORT_XPLUS, 1);
  agr_model_build_map(1, 0);
  check_equal(agr_model_entry(1, 0x000, 0x001, -1), 0xc0 | (AGR_PORT_XMINUS << 3) | AGR_PORT_XMINUS,
              "map ring of two, the other link");
  check_equal(agr_model_map_nodes(1), 2, "map ring of two, one link down");
  map_link_down(0x000, AGR_PORT_XMINUS, 1);
  agr_model_build_map(1, 0);
  check_equal(agr_model_entry(1, 0x000, 0x001, -1), 0, "map ring of two, both links down");
  check_equal(agr_model_map_nodes(1), 1, "map ring of two, root alone");

  for (i = 0; i < (int)(sizeof sizes / sizeof sizes[0]); i++)
    for (trial = 0; trial < 6; trial++) {
      int nodes[64];
      int count;
      int fault;
      agr_model_reset(sizes[i][0], sizes[i][1], sizes[i][2]);
      count = torus_nodes(nodes);
      for (fault = 0; fault < trial * count / 4; fault++) {
        int node;
        int port;
        seed = seed * 1103515245u + 12345u;
        node = nodes[(seed >> 8) % (unsigned)count];
        port = (seed >> 20) % 6;
        if (agr_model_neighbor(node, port) < 0) continue;
        if ((seed >> 28) & 1)
          agr_model_map_notice(4 + (int)((seed >> 29) & 3), node, port);
        else
          map_link_down(node, port, 2);
      }
      agr_model_build_map(5, 0);
      bad_forward += map_tables_agree(5);
      bad_links += map_equals_links(sizes[i][0], sizes[i][1], sizes[i][2], 5);
    }
  check_equal(bad_forward, 0, "map sizes 1 and 2 under random faults agree with a forward search");
  check_equal(bad_links, 0, "map sizes 1 and 2 under random faults equal the link tables");
}

static void test_map_random(void) {
  unsigned int seed = 4242;
  int trial;
  int bad_forward = 0;
  int bad_links = 0;

  for (trial = 0; trial < 12; trial++) {
    int fault;
    agr_model_reset(4, 4, 2);
    for (fault = 0; fault < trial * 3; fault++) {
      int node;
      int port;
      seed = seed * 1103515245u + 12345u;
      node = agr_model_node((seed >> 8) & 3, (seed >> 10) & 3, (seed >> 12) & 1);
      port = (seed >> 16) % 6;
      if (((seed >> 24) & 7) == 0)
        map_node_down(node, 7 + (int)((seed >> 27) & 1));
      else
        agr_model_map_notice(5 + (int)((seed >> 27) & 3), node, port);
    }
    agr_model_build_map(7, 0);
    bad_forward += map_tables_agree(7);
    bad_links += map_equals_links(4, 4, 2, 7);
  }
  check_equal(bad_forward, 0, "map 4x4x2 random faults agree with a forward search");
  check_equal(bad_links, 0, "map 4x4x2 random faults equal the link tables");
}

/* the reset policy, thresholds on both sides, and the choices of one window */
static void test_protocol_selection(void) {
  static const int reset_policy[3][3] = {
      {AGR_PROTOCOL_UD_SEL, AGR_PROTOCOL_UD_SEL, AGR_PROTOCOL_FA_SEL},
      {AGR_PROTOCOL_THROTTLE, AGR_PROTOCOL_FA_SEL, AGR_PROTOCOL_FA_SEL},
      {AGR_PROTOCOL_THROTTLE, AGR_PROTOCOL_FA_SEL, AGR_PROTOCOL_FA_SEL}};
  const int moderate = AGR_SELECT_MODERATE_RESET;
  const int severe = AGR_SELECT_SEVERE_RESET;
  int load_class;
  int severity;
  int choice;
  int never_static = 1;

  /* reset policy */
  for (load_class = 0; load_class < 3; load_class++)
    for (severity = 0; severity < 3; severity++) {
      int protocol = agr_model_policy(AGR_SELECT_POLICY_RESET, load_class, severity);
      check_equal(protocol, reset_policy[load_class][severity], "reset policy cell");
      never_static &= protocol != AGR_PROTOCOL_STATIC;
    }
  check(never_static, "reset policy never chooses static");
  check_equal(AGR_SELECT_POLICY_RESET, 0x3efb5, "reset policy word");
  check_equal(agr_model_policy(AGR_SELECT_POLICY_RESET, 3, 0), -1, "load class 3 has no cell");
  check_equal(agr_model_policy(AGR_SELECT_POLICY_RESET, 0, 3), -1, "severity 3 has no cell");

  /* every cell of a policy that names each cell's own index */
  for (load_class = 0; load_class < 3; load_class++)
    for (severity = 0; severity < 3; severity++) {
      int policy = 0;
      int cell = 3 * load_class + severity;
      policy |= (cell % 4) << (2 * cell);
      check_equal(agr_model_policy(policy, load_class, severity), cell % 4, "policy cell position");
      choice = agr_model_select(policy, load_class, severity);
      check_equal(choice, AGR_CHOICE(cell % 4, load_class, severity), "choice fields");
      check_equal(AGR_CHOICE_LOAD_CLASS(choice), load_class, "choice load class");
      check_equal(AGR_CHOICE_SEVERITY(choice), severity, "choice severity");
    }

  /* load class on and beside each threshold */
  check_equal(agr_model_load_class(99, 100, 300), 0, "below the medium threshold");
  check_equal(agr_model_load_class(100, 100, 300), 1, "on the medium threshold");
  check_equal(agr_model_load_class(299, 100, 300), 1, "below the high threshold");
  check_equal(agr_model_load_class(300, 100, 300), 2, "on the high threshold");
  check_equal(agr_model_load_class(0, 0, 300), 1, "medium threshold of zero");
  check_equal(agr_model_load_class(0, 0, 0), 2, "both thresholds zero");
  check_equal(agr_model_load_class(AGR_SELECT_LOAD_MEDIUM_RESET - 1, AGR_SELECT_LOAD_MEDIUM_RESET,
                                   AGR_SELECT_LOAD_HIGH_RESET), 0, "below the medium reset value");
  check_equal(agr_model_load_class(AGR_SELECT_LOAD_HIGH_RESET, AGR_SELECT_LOAD_MEDIUM_RESET,
                                   AGR_SELECT_LOAD_HIGH_RESET), 2, "on the high reset value");
  check_equal(agr_model_load_class(500, 300, 300), 2, "equal thresholds");
  check_equal(agr_model_load_class(250, 300, 200), 2, "medium above high");

  /* one link fault elsewhere, two link faults, a node fault */
  check_equal(agr_model_severity(2, 0, 1, moderate, severe), 0, "one link fault elsewhere");
  check_equal(agr_model_severity(4, 0, 1, moderate, severe), 1, "two link faults");
  check_equal(agr_model_severity(6, 0, 1, moderate, severe), 2, "node fault");
  check_equal(agr_model_severity(moderate - 1, 0, 1, moderate, severe), 0, "below moderate");
  check_equal(agr_model_severity(moderate, 0, 1, moderate, severe), 1, "on moderate");
  check_equal(agr_model_severity(severe - 1, 0, 1, moderate, severe), 1, "below severe");
  check_equal(agr_model_severity(severe, 0, 1, moderate, severe), 2, "on severe");
  check_equal(agr_model_severity(1, 1, 1, moderate, severe), 1, "local port down");
  check_equal(agr_model_severity(1, 0, 2, moderate, severe), 2, "second pending epoch");
  check_equal(agr_model_severity(1, 1, 2, moderate, severe), 2, "port down and second epoch");

  /* a window at load class 1 rises from 0 to 1 to 2, and its load class stays */
  agr_model_window_latch(7, 100, 300, moderate, severe, AGR_SELECT_POLICY_RESET);
  choice = agr_model_window_open(7, 150, 1, 0, 1);
  check_equal(choice, AGR_CHOICE(AGR_PROTOCOL_THROTTLE, 1, 0), "window opens in throttle");
  check_equal(agr_model_window_event(7, 2, 0, 1), -1, "second notice keeps the choice");
  choice = agr_model_window_event(7, 3, 0, 1);
  check_equal(choice, AGR_CHOICE(AGR_PROTOCOL_FA_SEL, 1, 1), "third notice rises to 1");
  check_equal(agr_model_window_event(7, 4, 1, 1), -1, "port down at severity 1 keeps it");
  choice = agr_model_window_event(7, 4, 1, 2);
  check_equal(choice, AGR_CHOICE(AGR_PROTOCOL_FA_SEL, 1, 2), "second epoch rises to 2");
  check_equal(agr_model_window_event(7, 0, 0, 1), -1, "severity never falls");
  check_equal(agr_model_window_choices(7), 3, "a window chooses at most three times");
  check_equal(agr_model_window_choice(7), choice, "choice in force");

  /* no interval completed since reset */
  agr_model_window_latch(10, 0, 0, moderate, severe, AGR_SELECT_POLICY_RESET);
  check_equal(agr_model_window_open(10, -1, 1, 0, 1), AGR_CHOICE(AGR_PROTOCOL_UD_SEL, 0, 0),
              "class 0 before the first interval");

  /* a window opened at severity 2 keeps its first choice */
  agr_model_window_latch(8, 10, 20, moderate, severe, AGR_SELECT_POLICY_RESET);
  choice = agr_model_window_open(8, 0, 6, 0, 1);
  check_equal(choice, AGR_CHOICE(AGR_PROTOCOL_FA_SEL, 0, 2), "node fault at low load");
  check_equal(agr_model_window_event(8, 7, 1, 2), -1, "nothing above severity 2");
  check_equal(agr_model_window_choices(8), 1, "one choice");

  /* settings latched for the next window apply only when it opens */
  agr_model_window_latch(9, 1, 2, moderate, severe, 0x15555);
  check_equal(agr_model_window_choice(9), -1, "no choice before the window opens");
  choice = agr_model_window_open(9, 1, 0, 1, 1);
  check_equal(choice, AGR_CHOICE(AGR_PROTOCOL_UD_SEL, 1, 1), "latched thresholds and policy");
}

/* drains at three nodes of one window: a throttle node that rises to fa-sel, a static node, and
   a ud-sel node */
static void test_node_drains(void) {
  const int window = 1 << 4;
  const int by_epoch = 1 << 3;

  check_equal(agr_model_drain_reason(window | by_epoch | 2), AGR_DRAIN_WINDOW, "window bit first");
  check_equal(agr_model_drain_reason(by_epoch), AGR_DRAIN_EPOCH, "epoch rule");
  check_equal(agr_model_drain_reason(3), AGR_DRAIN_PORT_DOWN, "escape port down");

  /* throttle from 1000, fa-sel from 1400 at a rise, closed at 2000 */
  agr_model_drain_clear(1);
  agr_model_drain_protocol(1, 1000, 1399, AGR_PROTOCOL_THROTTLE);
  agr_model_drain_protocol(1, 1400, 2000, AGR_PROTOCOL_FA_SEL);
  check_equal(agr_model_drain_expected(1, AGR_DRAIN_WINDOW, 1), -1, "fa-sel part sets no most");
  check_equal(agr_model_drain_entry(1, window | 2, 1200), AGR_DRAIN_NOT_ALLOWED,
              "time-out drain while throttled");
  check_equal(agr_model_drain_entry(1, window, 1401), AGR_DRAIN_OK, "time-out drain after the rise");
  check_equal(agr_model_drain_entry(1, window, 2000 + AGR_DRAIN_LOG_DELAY), AGR_DRAIN_OK,
              "entry logged just after the close");
  check_equal(agr_model_drain_entry(1, window, 2001 + AGR_DRAIN_LOG_DELAY), AGR_DRAIN_NOT_ALLOWED,
              "entry well after the close");
  check_equal(agr_model_drain_entry(1, by_epoch, 500), AGR_DRAIN_OK, "epoch drain outside a window");
  check_equal(agr_model_drain_entry(1, 0, 1200), AGR_DRAIN_OK, "port-down drain while throttled");
  check_equal(agr_model_drain_head(1, 1100, -1, 0), AGR_DRAIN_OK, "no head is owed outside static");
  check_equal(agr_model_drain_count(1, AGR_DRAIN_WINDOW), 4, "window entries counted");
  check_equal(agr_model_drain_count(1, AGR_DRAIN_EPOCH), 1, "epoch entries counted");
  check_equal(agr_model_drain_count(1, AGR_DRAIN_PORT_DOWN), 1, "port-down entries counted");
  check_equal(agr_model_drain_check(1), AGR_DRAIN_NOT_ALLOWED, "throttled drain flagged");

  /* static from 1000 to 1500: heads waiting at the opening, arriving later and near the close */
  agr_model_drain_clear(2);
  agr_model_drain_protocol(2, 1000, 1500, AGR_PROTOCOL_STATIC);
  check_equal(agr_model_drain_head(2, 900, 1000, 0), AGR_DRAIN_OK, "granted at the opening");
  check_equal(agr_model_drain_head(2, 900, 1003, 1), AGR_DRAIN_OK, "waiting head drained");
  check_equal(agr_model_drain_head(2, 1200, 1205, 1), AGR_DRAIN_OK, "later head drained");
  check_equal(agr_model_drain_head(2, 1500 - AGR_DRAIN_FRONT_CYCLES + 1, 1600, 0), AGR_DRAIN_OK,
              "head near the close may wait behind a worm");
  check_equal(agr_model_drain_expected(2, AGR_DRAIN_WINDOW, 0), 2, "two heads owed");
  agr_model_drain_entry(2, window, 1003);
  check_equal(agr_model_drain_check(2), AGR_DRAIN_TOO_FEW, "one entry for two heads");
  agr_model_drain_entry(2, window, 1206);
  agr_model_drain_entry(2, window, 1300);
  check_equal(agr_model_drain_check(2), AGR_DRAIN_OK, "entries cover the owed heads");
  check_equal(agr_model_drain_head(2, 950, 1100, 0), AGR_DRAIN_HEAD_KEPT, "waiting head sent on");
  check_equal(agr_model_drain_head(2, 950, -1, 0), AGR_DRAIN_HEAD_KEPT, "waiting head never drained");
  check_equal(agr_model_drain_check(2), AGR_DRAIN_HEAD_KEPT, "kept head flagged");

  /* a rise from ud-sel into static owes the heads waiting at the switch only */
  agr_model_drain_clear(3);
  agr_model_drain_protocol(3, 1000, 1199, AGR_PROTOCOL_UD_SEL);
  agr_model_drain_protocol(3, 1200, 1800, AGR_PROTOCOL_STATIC);
  check_equal(agr_model_drain_expected(3, AGR_DRAIN_WINDOW, 1), -1, "static part sets no most");
  check_equal(agr_model_drain_head(3, 1050, 1100, 0), AGR_DRAIN_OK, "sent on before the switch");
  check_equal(agr_model_drain_head(3, 1050, 1201, 1), AGR_DRAIN_OK, "waiting at the switch");
  check_equal(agr_model_drain_entry(3, window, 1150), AGR_DRAIN_NOT_ALLOWED, "drain before the switch");
  check_equal(agr_model_drain_entry(3, window, 1201), AGR_DRAIN_OK, "drain after the switch");
  check_equal(agr_model_drain_entry(3, window, 1200), AGR_DRAIN_OK, "drain a cycle early");
  check_equal(agr_model_drain_entry(3, window, 1199), AGR_DRAIN_NOT_ALLOWED, "drain in the ud-sel part");
  check_equal(agr_model_drain_expected(3, AGR_DRAIN_WINDOW, 0), 1, "one head owed");

  /* a ud-sel window allows no window drain at all */
  agr_model_drain_clear(4);
  agr_model_drain_protocol(4, 1000, 1500, AGR_PROTOCOL_UD_SEL);
  check_equal(agr_model_drain_expected(4, AGR_DRAIN_WINDOW, 1), 0, "ud-sel most is zero");
  check_equal(agr_model_drain_expected(4, AGR_DRAIN_EPOCH, 1), -1, "epoch drains unbounded");
  check_equal(agr_model_drain_check(4), AGR_DRAIN_OK, "quiet ud-sel window");
  check_equal(agr_model_drain_protocol(4, 10, 5, AGR_PROTOCOL_UD_SEL), AGR_DRAIN_BAD_ARGUMENT,
              "part ending before it begins");
}

int main(void) {
  test_epoch_numbers();
  test_packet_cuts();
  test_ternary_cube();
  test_torus_4x4x2();
  test_random_faults();
  test_candidates();
  test_entry_pair();
  test_scoreboard();
  test_link_map();
  test_map_signature();
  test_map_root();
  test_map_partition();
  test_map_pending();
  test_map_sizes();
  test_map_random();
  test_protocol_selection();
  test_node_drains();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}

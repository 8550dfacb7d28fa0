#include "agr_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define INFINITE_DISTANCE 0x7fffffff
#define NO_NODE (-1)
#define NUM_VCS 5
#define BANK_IDLE 0
#define BANK_WRITING 1
#define BANK_READY 2
#define OWN_ENTRY ((1 << 7) | (1 << 6) | (AGR_PORT_NODE << 3) | AGR_PORT_NODE)

struct version {
  int valid;
  int number;
  int root;
  unsigned char live[AGR_MAX_NODES];
  int level[AGR_MAX_NODES];
  int parent[AGR_MAX_NODES];
  unsigned char up_dirs[AGR_MAX_NODES];
  unsigned short *entry;
};

struct bank {
  int state;
  int epoch;
  int base_dirs;
};

struct node_tables {
  int active_valid;
  int active;
  struct bank bank[2];
};

struct packet {
  long long id;
  int used;
  int src;
  int dst;
  int length;
  long long hash;
  int delivered;
  int went_down;
  int paths;
};

struct header_record {
  int node;
  int port;
  int src;
  int dst;
  int used;
  long long id;
};

struct record_list {
  struct header_record *item;
  int count;
  int capacity;
};

struct channel_state {
  int open;
  long long id;
};

static int size[3] = {1, 1, 1};
static int node_count = 1;
static unsigned char live[AGR_MAX_NODES];
static short neighbors[AGR_MAX_NODES][AGR_NUM_TORUS_PORTS];
static unsigned char enabled_ports;
static struct version versions[AGR_NUM_EPOCHS];
static struct node_tables tables[AGR_MAX_NODES];
static int verbosity = 1;

static struct packet *packets;
static int packet_capacity;
static int packet_count;
static struct record_list cuts;
static struct record_list losses;
static struct channel_state channels[AGR_MAX_NODES][AGR_NUM_TORUS_PORTS][NUM_VCS];
static int error_count;
static int drain_count;
static struct record_list packet_cuts;
static struct record_list packet_poisons;
static unsigned int link_map[AGR_MAX_NODES][AGR_NUM_TORUS_PORTS];

static int *queue;
static int *distance_up;
static int *distance_down;

/* node identifiers and coordinates */

static int id_of_index(int index) {
  int x = index % size[0];
  int y = (index / size[0]) % size[1];
  int z = index / (size[0] * size[1]);
  return (z << 8) | (y << 4) | x;
}

static int index_of_id(int id) {
  int x = id & 15;
  int y = (id >> 4) & 15;
  int z = (id >> 8) & 15;
  if (queue == NULL || id < 0 || id >= AGR_MAX_NODES || x >= size[0] || y >= size[1] || z >= size[2]) return NO_NODE;
  return x + size[0] * (y + size[1] * z);
}

static int coordinate(int index, int dim) {
  if (dim == 0) return index % size[0];
  if (dim == 1) return (index / size[0]) % size[1];
  return index / (size[0] * size[1]);
}

static int opposite(int port) { return port ^ 1; }

static int neighbor_index(int index, int port) { return neighbors[index][port]; }

static int compute_neighbor(int index, int port) {
  int dim = port >> 1;
  int step = (port & 1) ? size[dim] - 1 : 1;
  int c[3];
  if (size[dim] == 1) return NO_NODE;
  c[0] = coordinate(index, 0);
  c[1] = coordinate(index, 1);
  c[2] = coordinate(index, 2);
  c[dim] = (c[dim] + step) % size[dim];
  return c[0] + size[0] * (c[1] + size[1] * c[2]);
}

static int live_mask(int index) { return live[index] & enabled_ports; }

static int parity_of(int entry) {
  int parity = 0;
  int bit;
  for (bit = 0; bit < 9; bit++) parity ^= (entry >> bit) & 1;
  return parity;
}

static void match_poisons(void);

static void report(const char *kind, long long id, const char *text) {
  error_count++;
  if (verbosity >= 1) printf("agr_model: error %s, packet %lld: %s\n", kind, id, text);
}

/* torus and links */

static void free_versions(void) {
  int epoch;
  for (epoch = 0; epoch < AGR_NUM_EPOCHS; epoch++) {
    free(versions[epoch].entry);
    versions[epoch].entry = NULL;
    versions[epoch].valid = 0;
  }
}

int agr_model_reset(int size_x, int size_y, int size_z) {
  int index;
  if (size_x < 1 || size_x > 16 || size_y < 1 || size_y > 16 || size_z < 1 || size_z > 16) return -1;
  size[0] = size_x;
  size[1] = size_y;
  size[2] = size_z;
  node_count = size_x * size_y * size_z;

  free_versions();
  memset(tables, 0, sizeof tables);
  enabled_ports = 0;
  for (index = 0; index < 3; index++)
    if (size[index] > 1) enabled_ports |= (unsigned char)(3 << (2 * index));
  for (index = 0; index < AGR_MAX_NODES; index++) {
    int port;
    live[index] = 0x3f;
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++)
      neighbors[index][port] = (short)(index < node_count ? compute_neighbor(index, port) : NO_NODE);
  }

  free(queue);
  free(distance_up);
  free(distance_down);
  queue = (int *)malloc(sizeof(int) * 2 * (size_t)node_count);
  distance_up = (int *)malloc(sizeof(int) * (size_t)node_count);
  distance_down = (int *)malloc(sizeof(int) * (size_t)node_count);

  free(packets);
  packets = NULL;
  packet_capacity = 0;
  packet_count = 0;
  free(cuts.item);
  free(losses.item);
  free(packet_cuts.item);
  free(packet_poisons.item);
  memset(&cuts, 0, sizeof cuts);
  memset(&losses, 0, sizeof losses);
  memset(&packet_cuts, 0, sizeof packet_cuts);
  memset(&packet_poisons, 0, sizeof packet_poisons);
  memset(channels, 0, sizeof channels);
  memset(link_map, 0, sizeof link_map);
  error_count = 0;
  drain_count = 0;
  if (verbosity >= 2) printf("agr_model: torus %dx%dx%d\n", size_x, size_y, size_z);
  return 0;
}

int agr_model_node(int x, int y, int z) {
  if (x < 0 || x >= size[0] || y < 0 || y >= size[1] || z < 0 || z >= size[2]) return -1;
  return (z << 8) | (y << 4) | x;
}

int agr_model_neighbor(int node, int port) {
  int index = index_of_id(node);
  int other;
  if (index == NO_NODE || port < 0 || port >= AGR_NUM_TORUS_PORTS) return -1;
  other = neighbor_index(index, port);
  return other == NO_NODE ? -1 : id_of_index(other);
}

int agr_model_link_tables(int node, int port, int up) {
  int index = index_of_id(node);
  int other;
  if (index == NO_NODE || port < 0 || port >= AGR_NUM_TORUS_PORTS) return -1;
  other = neighbor_index(index, port);
  if (other == NO_NODE) return -1;
  if (up) {
    live[index] |= (unsigned char)(1 << port);
    live[other] |= (unsigned char)(1 << opposite(port));
  } else {
    live[index] &= (unsigned char)~(1 << port);
    live[other] &= (unsigned char)~(1 << opposite(port));
  }
  return 0;
}

int agr_model_link_set(int node, int port, int up) {
  int index = index_of_id(node);
  int other;
  int vc;
  if (agr_model_link_tables(node, port, up) != 0) return -1;
  other = neighbor_index(index, port);
  for (vc = 0; vc < NUM_VCS; vc++) {
    channels[index][port][vc].open = 0;
    channels[other][opposite(port)][vc].open = 0;
  }
  if (verbosity >= 2) printf("agr_model: link %03x port %d %s\n", node, port, up ? "up" : "down");
  return 0;
}

int agr_model_live_ports(int node) {
  int index = index_of_id(node);
  return index == NO_NODE ? -1 : live_mask(index);
}

/* spanning tree and directions */

static int is_up(const struct version *v, int index, int other) {
  if (v->level[index] < 0 || v->level[other] < 0) return 0;
  if (v->level[other] != v->level[index]) return v->level[other] < v->level[index];
  return id_of_index(other) < id_of_index(index);
}

static void build_tree(struct version *v) {
  int head = 0;
  int tail = 0;
  int index;
  int port;

  v->root = 0;
  if (v->live[0] == 0)
    for (index = 0; index < node_count; index++)
      if (v->live[index]) {
        v->root = index;
        break;
      }

  for (index = 0; index < node_count; index++) {
    v->level[index] = -1;
    v->parent[index] = NO_NODE;
  }
  v->level[v->root] = 0;
  queue[tail++] = v->root;
  while (head < tail) {
    int current = queue[head++];
    int mask = v->live[current];
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
      int other;
      if (!((mask >> port) & 1)) continue;
      other = neighbor_index(current, port);
      if (v->level[other] < 0) {
        v->level[other] = v->level[current] + 1;
        queue[tail++] = other;
      }
    }
  }

  for (index = 0; index < node_count; index++) {
    int mask = v->live[index];
    v->up_dirs[index] = 0;
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
      int other;
      if (!((mask >> port) & 1)) continue;
      other = neighbor_index(index, port);
      if (is_up(v, index, other)) v->up_dirs[index] |= (unsigned char)(1 << port);
      if (v->level[index] > 0 && v->level[other] == v->level[index] - 1 &&
          (v->parent[index] == NO_NODE || id_of_index(other) < id_of_index(v->parent[index])))
        v->parent[index] = other;
    }
  }
}

/* up*-down* tables */

static void build_destination(struct version *v, int dst) {
  int head = 0;
  int tail = 0;
  int index;
  int port;

  for (index = 0; index < node_count; index++) {
    distance_up[index] = INFINITE_DISTANCE;
    distance_down[index] = INFINITE_DISTANCE;
    v->entry[(size_t)index * (size_t)node_count + (size_t)dst] = 0;
  }
  v->entry[(size_t)dst * (size_t)node_count + (size_t)dst] = OWN_ENTRY;
  if (v->level[dst] < 0) return;

  /* reverse search over (node, phase) states, phase 0 up and 1 down */
  distance_up[dst] = 0;
  distance_down[dst] = 0;
  queue[tail++] = dst * 2;
  queue[tail++] = dst * 2 + 1;
  while (head < tail) {
    int state = queue[head++];
    int current = state >> 1;
    int phase = state & 1;
    int here = phase ? distance_down[current] : distance_up[current];
    int mask = v->live[current];
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
      int from;
      int from_up;
      if (!((mask >> port) & 1)) continue;
      from = neighbor_index(current, port);
      from_up = (v->up_dirs[from] >> opposite(port)) & 1;
      if (phase == 0 && from_up && distance_up[from] == INFINITE_DISTANCE) {
        distance_up[from] = here + 1;
        queue[tail++] = from * 2;
      }
      if (phase == 1 && !from_up) {
        if (distance_down[from] == INFINITE_DISTANCE) {
          distance_down[from] = here + 1;
          queue[tail++] = from * 2 + 1;
        }
        if (distance_up[from] == INFINITE_DISTANCE) {
          distance_up[from] = here + 1;
          queue[tail++] = from * 2;
        }
      }
    }
  }

  for (index = 0; index < node_count; index++) {
    int mask = v->live[index];
    int best_up = INFINITE_DISTANCE;
    int best_down = INFINITE_DISTANCE;
    int entry = 0;
    if (index == dst || distance_up[index] == INFINITE_DISTANCE) continue;
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
      int other;
      int length;
      if (!((mask >> port) & 1)) continue;
      other = neighbor_index(index, port);
      if ((v->up_dirs[index] >> port) & 1) {
        length = distance_up[other];
      } else {
        length = distance_down[other];
        if (length < best_down) {
          best_down = length;
          entry = (entry & ~0x38) | (port << 3) | (1 << 6);
        }
      }
      if (length < best_up) {
        best_up = length;
        entry = (entry & ~0x7) | port;
      }
    }
    entry |= 1 << 7;
    v->entry[(size_t)index * (size_t)node_count + (size_t)dst] = (unsigned short)entry;
  }
}

/* one version from the live masks of every node, with the root rule and tie rules of the tables */
static int build_version(int epoch, const unsigned char *masks) {
  struct version *v;
  int dst;
  if (epoch < 0 || epoch >= AGR_NUM_EPOCH_NUMBERS) return -1;
  if (queue == NULL) return -1;
  v = &versions[epoch & AGR_HEADER_EPOCH_MASK];
  v->valid = 0;
  v->number = epoch;
  free(v->entry);
  v->entry = (unsigned short *)malloc(sizeof(unsigned short) * (size_t)node_count * (size_t)node_count);
  if (v->entry == NULL) return -1;
  memcpy(v->live, masks, (size_t)node_count);
  build_tree(v);
  for (dst = 0; dst < node_count; dst++) build_destination(v, dst);
  v->valid = 1;
  if (verbosity >= 2) printf("agr_model: built epoch %d, root %03x\n", epoch, id_of_index(v->root));
  return 0;
}

int agr_model_build(int epoch) {
  unsigned char masks[AGR_MAX_NODES];
  int index;
  for (index = 0; index < node_count; index++) masks[index] = (unsigned char)live_mask(index);
  return build_version(epoch, masks);
}

/* a version is kept in the slot of its header epoch until a newer number takes the slot */
static const struct version *version_of(int epoch) {
  const struct version *v;
  if (epoch < 0 || epoch >= AGR_NUM_EPOCH_NUMBERS) return NULL;
  v = &versions[epoch & AGR_HEADER_EPOCH_MASK];
  return v->valid && v->number == epoch ? v : NULL;
}

static const struct version *version_of_header(int header_epoch) {
  const struct version *v;
  if (header_epoch < 0 || header_epoch > AGR_HEADER_EPOCH_MASK) return NULL;
  v = &versions[header_epoch];
  return v->valid ? v : NULL;
}

int agr_model_level(int epoch, int node) {
  const struct version *v = version_of(epoch);
  int index = index_of_id(node);
  if (v == NULL || index == NO_NODE) return -1;
  return v->level[index];
}

int agr_model_parent(int epoch, int node) {
  const struct version *v = version_of(epoch);
  int index = index_of_id(node);
  if (v == NULL || index == NO_NODE || v->parent[index] == NO_NODE) return -1;
  return id_of_index(v->parent[index]);
}

int agr_model_up_dirs(int epoch, int node) {
  const struct version *v = version_of(epoch);
  int index = index_of_id(node);
  if (v == NULL || index == NO_NODE) return -1;
  return v->up_dirs[index];
}

/* the hardware ignores the reachable bit here, so an unreachable entry can carry a flag */
static int with_drain(int entry, int base_dirs, int new_dirs) {
  int port = AGR_ENTRY_UP_PORT(entry);
  entry &= 0xff;
  if (base_dirs >= 0 && port < AGR_NUM_TORUS_PORTS && !((base_dirs >> port) & 1) && ((new_dirs >> port) & 1))
    entry |= 1 << 8;
  return entry | (parity_of(entry) << 9);
}

static int raw_entry(const struct version *v, int index, int dst) {
  int dst_index = index_of_id(dst);
  if (dst_index == NO_NODE) return 0;
  return v->entry[(size_t)index * (size_t)node_count + (size_t)dst_index];
}

int agr_model_entry(int epoch, int node, int dst, int base_epoch) {
  const struct version *v = version_of(epoch);
  const struct version *base = version_of(base_epoch);
  int index = index_of_id(node);
  if (v == NULL || index == NO_NODE || dst < 0 || dst >= AGR_MAX_NODES) return -1;
  return with_drain(raw_entry(v, index, dst), base ? base->up_dirs[index] : -1, v->up_dirs[index]);
}

int agr_model_entry_pair(int epoch, int node, int pair, int base_epoch) {
  int even;
  int odd;
  if (pair < 0 || pair >= AGR_MAX_NODES / 2) return -1;
  even = agr_model_entry(epoch, node, 2 * pair, base_epoch);
  odd = agr_model_entry(epoch, node, 2 * pair + 1, base_epoch);
  if (even < 0 || odd < 0) return -1;
  return even | (odd << 16);
}

/* table banks of one node */

int agr_model_node_begin(int node, int epoch) {
  int index = index_of_id(node);
  struct node_tables *t;
  struct bank *b;
  const struct version *v = version_of(epoch);
  if (index == NO_NODE || v == NULL) return -1;
  t = &tables[index];
  if (t->active_valid && epoch != ((t->bank[t->active].epoch + 1) & (AGR_NUM_EPOCH_NUMBERS - 1))) return -1;
  b = &t->bank[1 - t->active];
  b->state = BANK_WRITING;
  b->epoch = epoch;
  b->base_dirs = -1;
  if (t->active_valid) {
    const struct version *active = version_of(t->bank[t->active].epoch);
    b->base_dirs = active ? active->up_dirs[index] : -1;
  }
  return 0;
}

int agr_model_node_finish(int node) {
  int index = index_of_id(node);
  struct bank *b;
  if (index == NO_NODE) return -1;
  b = &tables[index].bank[1 - tables[index].active];
  if (b->state != BANK_WRITING) return -1;
  b->state = BANK_READY;
  return 0;
}

int agr_model_node_commit(int node, int epoch) {
  int index = index_of_id(node);
  struct node_tables *t;
  struct bank *b;
  if (index == NO_NODE) return -1;
  t = &tables[index];
  b = &t->bank[1 - t->active];
  if (b->state != BANK_READY || b->epoch != epoch) return -1;
  t->bank[t->active].state = BANK_IDLE;
  t->active = 1 - t->active;
  t->active_valid = 1;
  return 0;
}

/* a reset of one router leaves both banks idle and no epoch active */
int agr_model_node_reset(int node) {
  int index = index_of_id(node);
  if (index == NO_NODE) return -1;
  memset(&tables[index], 0, sizeof tables[index]);
  return 0;
}

int agr_model_node_active(int node) {
  int index = index_of_id(node);
  if (index == NO_NODE) return -2;
  return tables[index].active_valid ? tables[index].bank[tables[index].active].epoch : -1;
}

/* route compute */

int agr_model_min_ports(int node, int dst, int live_ports) {
  int index = index_of_id(node);
  int dst_index = index_of_id(dst);
  int mask = 0;
  int dim;
  if (index == NO_NODE || dst_index == NO_NODE) return -1;
  if (live_ports < 0) live_ports = live_mask(index);
  for (dim = 0; dim < 3; dim++) {
    int k = size[dim];
    int distance = (coordinate(dst_index, dim) - coordinate(index, dim) + k) % k;
    if (distance == 0) continue;
    if (2 * distance <= k) mask |= 1 << (2 * dim);
    if (2 * distance >= k) mask |= 1 << (2 * dim + 1);
  }
  return mask & live_ports & 0x3f;
}

int agr_model_nonmin_ports(int node, int dst, int in_port, int misroute, int limit, int live_ports) {
  int index = index_of_id(node);
  int minimal = agr_model_min_ports(node, dst, 0x3f);
  int mask;
  if (index == NO_NODE || minimal < 0) return -1;
  if (node == dst || misroute >= limit) return 0;
  if (live_ports < 0) live_ports = live_mask(index);
  mask = live_ports & ~minimal & 0x3f;
  if (in_port >= 0 && in_port < AGR_NUM_TORUS_PORTS) mask &= ~(1 << in_port);
  return mask;
}

static int escape_result(int port, int phase_down, int epoch, int action, int reason) {
  return (port & 7) | (phase_down << 3) | ((epoch & 3) << 4) | (action << 6) | (reason << 8);
}

int agr_model_escape_route(int node, int dst, int epoch, int phase_down, int live_ports) {
  int index = index_of_id(node);
  const struct node_tables *t;
  const struct bank *active;
  const struct bank *other;
  const struct bank *use;
  const struct version *v;
  int entry;
  int port;
  int out_phase;

  if (index == NO_NODE || index_of_id(dst) == NO_NODE || epoch < 0 || epoch > 3) return -1;
  if (live_ports < 0) live_ports = live_mask(index);
  if (dst == node) return escape_result(AGR_PORT_NODE, phase_down, epoch, AGR_ESC_FORWARD, AGR_REASON_NONE);

  t = &tables[index];
  if (!t->active_valid) return escape_result(0, phase_down, epoch, AGR_ESC_DRAIN, AGR_REASON_NO_TABLE);
  active = &t->bank[t->active];
  other = &t->bank[1 - t->active];

  /* own epoch in the active or ready bank, else one older restamped under the active table */
  if (epoch == (active->epoch & AGR_HEADER_EPOCH_MASK)) {
    use = active;
  } else if (other->state == BANK_READY && (other->epoch & AGR_HEADER_EPOCH_MASK) == epoch) {
    use = other;
  } else if (epoch == ((active->epoch + 3) & AGR_HEADER_EPOCH_MASK)) {
    v = version_of(active->epoch);
    if (v == NULL) return -1;
    entry = with_drain(raw_entry(v, index, dst), active->base_dirs, v->up_dirs[index]);
    if (AGR_ENTRY_DRAIN(entry)) return escape_result(0, phase_down, epoch, AGR_ESC_DRAIN, AGR_REASON_DRAIN_FLAG);
    if (phase_down && !AGR_ENTRY_DOWN_VALID(entry))
      return escape_result(0, phase_down, epoch, AGR_ESC_DRAIN, AGR_REASON_NO_DOWN_PORT);
    use = active;
    epoch = active->epoch;
  } else {
    return escape_result(0, phase_down, epoch, AGR_ESC_DRAIN, AGR_REASON_FOREIGN_EPOCH);
  }

  v = version_of(use->epoch);
  if (v == NULL) return -1;
  entry = with_drain(raw_entry(v, index, dst), use->base_dirs, v->up_dirs[index]);
  if (!AGR_ENTRY_REACHABLE(entry)) return escape_result(0, phase_down, epoch, AGR_ESC_DISCARD, AGR_REASON_UNREACHABLE);
  if (phase_down) {
    if (!AGR_ENTRY_DOWN_VALID(entry)) return escape_result(0, 1, epoch, AGR_ESC_DRAIN, AGR_REASON_NO_DOWN_PORT);
    port = AGR_ENTRY_DOWN_PORT(entry);
    out_phase = 1;
  } else {
    port = AGR_ENTRY_UP_PORT(entry);
    out_phase = !((v->up_dirs[index] >> port) & 1);
  }
  if (!((live_ports >> port) & 1)) return escape_result(port, out_phase, epoch, AGR_ESC_DRAIN, AGR_REASON_PORT_DOWN);
  return escape_result(port, out_phase, epoch, AGR_ESC_FORWARD, AGR_REASON_NONE);
}

/* scoreboard */

long long agr_model_hash(long long hash, const svBitVecVal *flit, int head) {
  unsigned long long h = (unsigned long long)hash;
  int word;
  for (word = head ? 2 : 0; word < 8; word++) {
    h ^= (unsigned long long)flit[word] + 0x9e3779b97f4a7c15ULL;
    h *= 0x100000001b3ULL;
    h ^= h >> 29;
  }
  return (long long)h;
}

static unsigned long long slot_of(long long id) {
  unsigned long long h = (unsigned long long)id * 0x9e3779b97f4a7c15ULL;
  return h ^ (h >> 31);
}

static struct packet *find_packet(long long id) {
  unsigned long long slot;
  if (packet_capacity == 0) return NULL;
  for (slot = slot_of(id) & (unsigned long long)(packet_capacity - 1);;
       slot = (slot + 1) & (unsigned long long)(packet_capacity - 1)) {
    if (!packets[slot].used) return NULL;
    if (packets[slot].id == id) return &packets[slot];
  }
}

static void insert_packet(const struct packet *p);

static void grow_packets(void) {
  struct packet *old = packets;
  int old_capacity = packet_capacity;
  int slot;
  packet_capacity = packet_capacity ? packet_capacity * 2 : 1024;
  packets = (struct packet *)calloc((size_t)packet_capacity, sizeof(struct packet));
  packet_count = 0;
  for (slot = 0; slot < old_capacity; slot++)
    if (old[slot].used) insert_packet(&old[slot]);
  free(old);
}

static void insert_packet(const struct packet *p) {
  unsigned long long slot;
  if (2 * (packet_count + 1) > packet_capacity) grow_packets();
  slot = slot_of(p->id) & (unsigned long long)(packet_capacity - 1);
  while (packets[slot].used) slot = (slot + 1) & (unsigned long long)(packet_capacity - 1);
  packets[slot] = *p;
  packets[slot].used = 1;
  packet_count++;
}

static void add_record(struct record_list *list, int node, int port, int src, int dst) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? list->capacity * 2 : 64;
    list->item = (struct header_record *)realloc(list->item, sizeof(struct header_record) * (size_t)list->capacity);
  }
  list->item[list->count].node = node;
  list->item[list->count].port = port;
  list->item[list->count].src = src;
  list->item[list->count].dst = dst;
  list->item[list->count].used = 0;
  list->count++;
}

static int take_record(struct record_list *list, int src, int dst) {
  int i;
  for (i = 0; i < list->count; i++)
    if (!list->item[i].used && list->item[i].src == src && list->item[i].dst == dst) {
      list->item[i].used = 1;
      return 1;
    }
  return 0;
}

int agr_model_sb_expect(long long id, int src, int dst, int length, long long hash) {
  struct packet p;
  if (find_packet(id) != NULL) {
    report("duplicate id", id, "expected twice");
    return AGR_SB_DUPLICATE;
  }
  if (index_of_id(src) == NO_NODE || index_of_id(dst) == NO_NODE || length < 1 || length > 9) {
    report("bad argument", id, "source, destination or length out of range");
    return AGR_SB_BAD_ARGUMENT;
  }
  memset(&p, 0, sizeof p);
  p.id = id;
  p.src = src;
  p.dst = dst;
  p.length = length;
  p.hash = hash;
  insert_packet(&p);
  if (verbosity >= 2) printf("agr_model: expect %lld %03x -> %03x, %d flits\n", id, src, dst, length);
  return AGR_SB_OK;
}

int agr_model_sb_deliver(long long id, int node, int length, long long hash) {
  struct packet *p = find_packet(id);
  char text[96];
  if (p == NULL) {
    report("unknown id", id, "delivered but never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  p->delivered++;
  if (p->delivered > 1) {
    report("duplicate", id, "delivered more than once");
    return AGR_SB_DUPLICATE;
  }
  if (node != p->dst) {
    snprintf(text, sizeof text, "delivered at %03x, destination %03x", node, p->dst);
    report("wrong node", id, text);
    return AGR_SB_WRONG_NODE;
  }
  if (length != p->length || hash != p->hash) {
    snprintf(text, sizeof text, "length %d, expected %d, hash %s", length, p->length,
             hash == p->hash ? "equal" : "differs");
    report("corrupt", id, text);
    return AGR_SB_CORRUPT;
  }
  if (verbosity >= 2) printf("agr_model: deliver %lld at %03x\n", id, node);
  return AGR_SB_OK;
}

int agr_model_sb_cut(int node, int port, int src, int dst) {
  add_record(&cuts, node, port, src, dst);
  if (verbosity >= 2) printf("agr_model: cut at %03x port %d, %03x -> %03x\n", node, port, src, dst);
  return AGR_SB_OK;
}

int agr_model_sb_poison(long long id, int node) {
  struct packet *p = find_packet(id);
  char text[96];
  if (p == NULL) {
    report("unknown id", id, "poisoned fragment of a packet never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  if (!take_record(&cuts, p->src, p->dst)) {
    snprintf(text, sizeof text, "poisoned fragment at %03x with no logged cut", node);
    report("poison", id, text);
    return AGR_SB_POISON_UNMATCHED;
  }
  return AGR_SB_OK;
}

int agr_model_sb_drain(long long id, int node) {
  struct packet *p = find_packet(id);
  if (p == NULL) {
    report("unknown id", id, "drained but never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  p->went_down = 0;
  drain_count++;
  if (verbosity >= 2) printf("agr_model: drain %lld at %03x\n", id, node);
  return AGR_SB_OK;
}

int agr_model_sb_restart_path(long long id) {
  struct packet *p = find_packet(id);
  if (p == NULL) {
    report("unknown id", id, "reinjected but never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  p->went_down = 0;
  p->paths++;
  return AGR_SB_OK;
}

int agr_model_sb_restarts(long long id) {
  struct packet *p = find_packet(id);
  return p == NULL ? -1 : p->paths;
}

int agr_model_sb_lost(int node, int src, int dst) {
  add_record(&losses, node, 0, src, dst);
  return AGR_SB_OK;
}

int agr_model_sb_hop(long long id, int node, int port, int epoch, int phase_down) {
  struct packet *p = find_packet(id);
  const struct version *v = version_of_header(epoch);
  int index = index_of_id(node);
  int up;
  char text[128];
  if (p == NULL) {
    report("unknown id", id, "escape hop of a packet never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  if (v == NULL || index == NO_NODE || port < 0 || port >= AGR_NUM_TORUS_PORTS) {
    report("bad argument", id, "escape hop with no table for its epoch, or a bad node or port");
    return AGR_SB_BAD_ARGUMENT;
  }
  up = (v->up_dirs[index] >> port) & 1;
  if (up == (phase_down != 0)) {
    snprintf(text, sizeof text, "hop %03x port %d is %s under epoch %d but carries phase_down %d", node, port,
             up ? "up" : "down", epoch, phase_down);
    report("escape order", id, text);
    return AGR_SB_ESCAPE_ORDER;
  }
  if (up && p->went_down) {
    snprintf(text, sizeof text, "up hop %03x port %d after a down hop, epoch %d", node, port, epoch);
    report("escape order", id, text);
    return AGR_SB_ESCAPE_ORDER;
  }
  if (!up) p->went_down = 1;
  return AGR_SB_OK;
}

int agr_model_sb_flit(int node, int port, int vc, int ftype, long long id) {
  int index = index_of_id(node);
  struct channel_state *c;
  char text[96];
  if (index == NO_NODE || port < 0 || port >= AGR_NUM_TORUS_PORTS || vc < 0 || vc >= NUM_VCS) {
    report("bad argument", id, "flit on a bad node, port or channel");
    return AGR_SB_BAD_ARGUMENT;
  }
  c = &channels[index][port][vc];
  snprintf(text, sizeof text, "link %03x port %d channel %d, open packet %lld", node, port, vc, c->id);
  if (ftype & 1) {
    int open = c->open;
    c->open = !(ftype & 2);
    c->id = id;
    if (open) {
      report("interleave", id, text);
      return AGR_SB_INTERLEAVE;
    }
    return AGR_SB_OK;
  }
  if (!c->open) {
    report("interleave", id, "body or tail flit with no open packet on its channel");
    return AGR_SB_INTERLEAVE;
  }
  if (ftype & 2) c->open = 0;
  if (id >= 0 && c->id >= 0 && id != c->id) {
    report("interleave", id, text);
    return AGR_SB_INTERLEAVE;
  }
  return AGR_SB_OK;
}

int agr_model_sb_restart(int node, int port) {
  int index = index_of_id(node);
  int vc;
  if (index == NO_NODE || port < 0 || port >= AGR_NUM_TORUS_PORTS) return AGR_SB_BAD_ARGUMENT;
  for (vc = 0; vc < NUM_VCS; vc++) channels[index][port][vc].open = 0;
  return AGR_SB_OK;
}

int agr_model_sb_errors(void) { return error_count; }

int agr_model_sb_drained(void) { return drain_count; }

int agr_model_sb_final(void) {
  int slot;
  int delivered = 0;
  int excused = 0;
  match_poisons();
  for (slot = 0; slot < packet_capacity; slot++) {
    struct packet *p = &packets[slot];
    if (!p->used) continue;
    if (p->delivered) {
      delivered++;
    } else if (take_record(&losses, p->src, p->dst)) {
      excused++;
    } else {
      char text[64];
      snprintf(text, sizeof text, "never delivered, %03x -> %03x", p->src, p->dst);
      report("undelivered", p->id, text);
    }
  }
  if (verbosity >= 1)
    printf("agr_model: %d packets, %d delivered, %d lost with a logged reason, %d drains, %d errors\n",
           packet_count, delivered, excused, drain_count, error_count);
  return error_count;
}

void agr_model_verbose(int level) { verbosity = level; }

/* cuts and poisoned fragments are matched by packet at the end, in whichever order they came */
int agr_model_sb_cut_packet(long long id, int node, int port) {
  struct packet *p = find_packet(id);
  if (p == NULL) {
    report("unknown id", id, "cut of a packet never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  add_record(&packet_cuts, node, port, p->src, p->dst);
  packet_cuts.item[packet_cuts.count - 1].id = id;
  if (verbosity >= 2) printf("agr_model: cut of %lld at %03x port %d\n", id, node, port);
  return AGR_SB_OK;
}

int agr_model_sb_poison_packet(long long id, int node) {
  struct packet *p = find_packet(id);
  if (p == NULL) {
    report("unknown id", id, "poisoned fragment of a packet never expected");
    return AGR_SB_UNKNOWN_ID;
  }
  add_record(&packet_poisons, node, 0, p->src, p->dst);
  packet_poisons.item[packet_poisons.count - 1].id = id;
  return AGR_SB_OK;
}

int agr_model_sb_drain_header(int node, int src, int dst) {
  int slot;
  for (slot = 0; slot < packet_capacity; slot++)
    if (packets[slot].used && packets[slot].src == src && packets[slot].dst == dst) {
      drain_count++;
      if (verbosity >= 2) printf("agr_model: drain at %03x of %03x -> %03x\n", node, src, dst);
      return AGR_SB_OK;
    }
  report("unknown id", -1, "drain of a packet whose source and destination were never sent");
  return AGR_SB_UNKNOWN_ID;
}

static void match_poisons(void) {
  int i;
  int j;
  for (i = 0; i < packet_poisons.count; i++) {
    int found = 0;
    for (j = 0; j < packet_cuts.count && !found; j++) found = packet_cuts.item[j].id == packet_poisons.item[i].id;
    if (!found) {
      char text[96];
      snprintf(text, sizeof text, "poisoned fragment at %03x matches no logged cut", packet_poisons.item[i].node);
      report("poison", packet_poisons.item[i].id, text);
    }
  }
}

/* link map */

static int map_in_torus(int node) {
  return node >= 0 && node < AGR_MAX_NODES && (node & 15) < size[0] && ((node >> 4) & 15) < size[1] &&
         ((node >> 8) & 15) < size[2];
}

/* modulo 256, as the hardware compares epoch numbers */
static int epoch_ahead(int epoch, int than) {
  int difference = (epoch - than) & (AGR_NUM_EPOCH_NUMBERS - 1);
  return difference >= 1 && difference <= 127;
}

/* the far end across a port, wrapping around from the last coordinate even in a ring of one */
static int map_far_end(int node, int port) {
  int c[3];
  int dim = port >> 1;
  c[0] = node & 15;
  c[1] = (node >> 4) & 15;
  c[2] = (node >> 8) & 15;
  c[dim] = (c[dim] + ((port & 1) ? size[dim] - 1 : 1)) % size[dim];
  return (c[2] << 8) | (c[1] << 4) | c[0];
}

/* one controller write. The link part keeps the older epoch of a pending field, so the result does
   not depend on the order of the writes, and the origin's write replaces the origin part whole */
static void map_merge(int node, int port, int epoch, unsigned origin_part) {
  unsigned int *field = &link_map[node][port];
  if (!(*field & AGR_MAP_DOWN))
    *field = (*field & ~AGR_MAP_LINK_MASK) | AGR_MAP_DOWN | AGR_MAP_PENDING | ((unsigned)epoch & 0xffu);
  else if ((*field & AGR_MAP_PENDING) && epoch_ahead(AGR_MAP_EPOCH(*field), epoch))
    *field = (*field & ~0xffu) | ((unsigned)epoch & 0xffu);
  if (origin_part) *field = (*field & AGR_MAP_LINK_MASK) | origin_part;
}

int agr_model_map_clear(void) {
  memset(link_map, 0, sizeof link_map);
  return 0;
}

int agr_model_map_notice_fields(int epoch, int origin, int port, int fault, int last_seq, int owed) {
  unsigned origin_part;
  if (!map_in_torus(origin) || port < 0 || port >= AGR_NUM_TORUS_PORTS || epoch < 0) return -1;
  origin_part = AGR_MAP_ORIGIN | (((unsigned)epoch & 0xffu) << AGR_MAP_NOTICE_EPOCH_SHIFT) |
                (((unsigned)fault & 3u) << AGR_MAP_FAULT_SHIFT) |
                (((unsigned)last_seq & 0xffu) << AGR_MAP_LAST_SEQ_SHIFT) | (owed ? AGR_MAP_OWED : 0u);
  map_merge(origin, port, epoch, origin_part);
  map_merge(map_far_end(origin, port), opposite(port), epoch, 0);
  if (verbosity >= 2) printf("agr_model: map notice %03x port %d epoch %d\n", origin, port, epoch & 0xff);
  return 0;
}

int agr_model_map_notice(int epoch, int origin, int port) {
  return agr_model_map_notice_fields(epoch, origin, port, 0, 0, 0);
}

int agr_model_map_owed_clear(int node, int clear) {
  int port;
  int owed = 0;
  if (node < 0 || node >= AGR_MAX_NODES) return -1;
  for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
    if ((clear >> port) & 1) link_map[node][port] &= ~AGR_MAP_OWED;
    if (link_map[node][port] & AGR_MAP_OWED) owed |= 1 << port;
  }
  return owed;
}

int agr_model_map_write(int node, int port, int field) {
  if (node < 0 || node >= AGR_MAX_NODES || port < 0 || port >= AGR_NUM_TORUS_PORTS) return -1;
  link_map[node][port] = (unsigned)field & AGR_MAP_FIELD_MASK;
  return 0;
}

int agr_model_map_commit(int epoch) {
  int node;
  int port;
  int cleared = 0;
  for (node = 0; node < AGR_MAX_NODES; node++) {
    if (!map_in_torus(node)) continue;
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++) {
      unsigned int *field = &link_map[node][port];
      if ((*field & AGR_MAP_PENDING) && !epoch_ahead(AGR_MAP_EPOCH(*field), epoch)) {
        *field &= ~AGR_MAP_PENDING;
        cleared++;
      }
    }
  }
  return cleared;
}

int agr_model_map_field(int node, int port) {
  if (node < 0 || node >= AGR_MAX_NODES || port < 0 || port >= AGR_NUM_TORUS_PORTS) return -1;
  return (int)link_map[node][port];
}

/* tables from the link map */

/* a field is down for epoch e unless it is pending with an epoch ahead of e */
static int map_down_for(int field, int epoch) {
  if (!(field & AGR_MAP_DOWN)) return 0;
  return !(field & AGR_MAP_PENDING) || !epoch_ahead(AGR_MAP_EPOCH(field), epoch);
}

/* only the row's own field counts, both ends of a link are written by the controller and the
   manager */
static void map_live_masks(int epoch, unsigned char *masks) {
  int index;
  int port;
  for (index = 0; index < node_count; index++) {
    int id = id_of_index(index);
    masks[index] = 0;
    for (port = 0; port < AGR_NUM_TORUS_PORTS; port++)
      if (((enabled_ports >> port) & 1) && !map_down_for(link_map[id][port], epoch))
        masks[index] |= (unsigned char)(1 << port);
  }
}

int agr_model_build_map(int epoch, int node) {
  unsigned char masks[AGR_MAX_NODES];
  (void)node;
  if (queue == NULL || epoch < 0 || epoch >= AGR_NUM_EPOCH_NUMBERS) return -1;
  map_live_masks(epoch, masks);
  return build_version(epoch, masks);
}

/* crc-32 of the live masks in scan order, bit 5 of each first, msb-first without reflection */
unsigned agr_model_map_signature(int epoch) {
  unsigned char masks[AGR_MAX_NODES];
  uint32_t crc = 0xffffffffu;
  int index;
  int bit;
  map_live_masks(epoch & (AGR_NUM_EPOCH_NUMBERS - 1), masks);
  for (index = 0; index < node_count; index++)
    for (bit = AGR_NUM_TORUS_PORTS - 1; bit >= 0; bit--) {
      uint32_t in = (uint32_t)(masks[index] >> bit) & 1u;
      crc = (crc << 1) ^ ((((crc >> 31) & 1u) ^ in) ? 0x04c11db7u : 0u);
    }
  return crc;
}

int agr_model_map_nodes(int epoch) {
  static struct version scratch;
  int index;
  int reached = 0;
  if (queue == NULL || epoch < 0 || epoch >= AGR_NUM_EPOCH_NUMBERS) return -1;
  map_live_masks(epoch, scratch.live);
  build_tree(&scratch);
  for (index = 0; index < node_count; index++) reached += scratch.level[index] >= 0;
  return reached;
}

/* automatic protocol selection */

struct window_select {
  int medium;
  int high;
  int moderate;
  int severe;
  int policy;
  int open;
  int load_class;
  int severity;
  int choice;
  int choices;
};

static struct window_select selection[AGR_MAX_NODES];

int agr_model_load_class(int count, int medium, int high) {
  if (count >= high) return 2;
  if (count >= medium) return 1;
  return 0;
}

int agr_model_severity(int notices, int local_down, int pending_epochs, int moderate, int severe) {
  if (pending_epochs >= 2 || notices >= severe) return 2;
  if (local_down || notices >= moderate) return 1;
  return 0;
}

int agr_model_policy(int policy, int load_class, int severity) {
  if (load_class < 0 || load_class > 2 || severity < 0 || severity > 2) return -1;
  return (int)(((unsigned)policy >> (2 * (3 * load_class + severity))) & 3u);
}

int agr_model_select(int policy, int load_class, int severity) {
  int protocol = agr_model_policy(policy, load_class, severity);
  if (protocol < 0) return -1;
  return AGR_CHOICE(protocol, load_class, severity);
}

int agr_model_window_latch(int node, int medium, int high, int moderate, int severe, int policy) {
  struct window_select *w;
  if (node < 0 || node >= AGR_MAX_NODES) return -1;
  w = &selection[node];
  w->medium = medium;
  w->high = high;
  w->moderate = moderate;
  w->severe = severe;
  w->policy = policy;
  w->open = 0;
  return 0;
}

int agr_model_window_open(int node, int load_count, int notices, int local_down, int pending_epochs) {
  struct window_select *w;
  if (node < 0 || node >= AGR_MAX_NODES) return -1;
  w = &selection[node];
  w->open = 1;
  w->load_class = load_count < 0 ? 0 : agr_model_load_class(load_count, w->medium, w->high);
  w->severity = agr_model_severity(notices, local_down, pending_epochs, w->moderate, w->severe);
  w->choice = agr_model_select(w->policy, w->load_class, w->severity);
  w->choices = 1;
  return w->choice;
}

/* the load class stays as latched and severity never falls inside a window */
int agr_model_window_event(int node, int notices, int local_down, int pending_epochs) {
  struct window_select *w;
  int severity;
  if (node < 0 || node >= AGR_MAX_NODES || !selection[node].open) return -1;
  w = &selection[node];
  severity = agr_model_severity(notices, local_down, pending_epochs, w->moderate, w->severe);
  if (severity <= w->severity) return -1;
  w->severity = severity;
  w->choice = agr_model_select(w->policy, w->load_class, w->severity);
  w->choices++;
  return w->choice;
}

int agr_model_window_choice(int node) {
  if (node < 0 || node >= AGR_MAX_NODES || !selection[node].open) return -1;
  return selection[node].choice;
}

int agr_model_window_choices(int node) {
  if (node < 0 || node >= AGR_MAX_NODES || !selection[node].open) return 0;
  return selection[node].choices;
}

/* drains at one node by reason */

struct drain_part {
  long long from;
  long long to;
  int protocol;
};

struct drain_node {
  int parts;
  struct drain_part part[AGR_DRAIN_MAX_PARTS];
  int required;
  int count[AGR_DRAIN_REASONS];
  int refused;
  int kept;
};

static struct drain_node drains[AGR_MAX_NODES];

static int drains_by_window(int protocol) {
  return protocol == AGR_PROTOCOL_STATIC || protocol == AGR_PROTOCOL_FA_SEL;
}

int agr_model_drain_reason(int info) {
  if ((info >> 4) & 1) return AGR_DRAIN_WINDOW;
  if ((info >> 3) & 1) return AGR_DRAIN_EPOCH;
  return AGR_DRAIN_PORT_DOWN;
}

int agr_model_drain_clear(int node) {
  if (node < 0 || node >= AGR_MAX_NODES) return AGR_DRAIN_BAD_ARGUMENT;
  memset(&drains[node], 0, sizeof drains[node]);
  return AGR_DRAIN_OK;
}

int agr_model_drain_protocol(int node, long long from, long long to, int protocol) {
  struct drain_node *d;
  if (node < 0 || node >= AGR_MAX_NODES || to < from || protocol < 0 || protocol > 3)
    return AGR_DRAIN_BAD_ARGUMENT;
  d = &drains[node];
  if (d->parts == AGR_DRAIN_MAX_PARTS) return AGR_DRAIN_BAD_ARGUMENT;
  d->part[d->parts].from = from;
  d->part[d->parts].to = to;
  d->part[d->parts].protocol = protocol;
  d->parts++;
  return AGR_DRAIN_OK;
}

/* The static rule reaches a head from the cycle after the part begins, and a head that left the
   front before then kept its output channel. Near the part's end the head may still sit behind a
   worm that holds its channel, so only heads present well before the end are required. */
int agr_model_drain_head(int node, long long bids, long long left, int drained) {
  struct drain_node *d;
  int i;
  if (node < 0 || node >= AGR_MAX_NODES) return AGR_DRAIN_BAD_ARGUMENT;
  d = &drains[node];
  for (i = 0; i < d->parts; i++) {
    const struct drain_part *p = &d->part[i];
    long long first = bids > p->from + 1 ? bids : p->from + 1;
    if (p->protocol != AGR_PROTOCOL_STATIC || first > p->to - AGR_DRAIN_FRONT_CYCLES) continue;
    if (left >= 0 && left < first) continue;
    if (!drained) {
      d->kept++;
      return AGR_DRAIN_HEAD_KEPT;
    }
    d->required++;
    return AGR_DRAIN_OK;
  }
  return AGR_DRAIN_OK;
}

int agr_model_drain_entry(int node, int info, long long time) {
  struct drain_node *d;
  int reason = agr_model_drain_reason(info);
  int i;
  if (node < 0 || node >= AGR_MAX_NODES) return AGR_DRAIN_BAD_ARGUMENT;
  d = &drains[node];
  d->count[reason]++;
  if (reason != AGR_DRAIN_WINDOW) return AGR_DRAIN_OK;
  for (i = 0; i < d->parts; i++) {
    const struct drain_part *p = &d->part[i];
    if (drains_by_window(p->protocol) && time >= p->from && time <= p->to + AGR_DRAIN_LOG_DELAY)
      return AGR_DRAIN_OK;
  }
  d->refused++;
  return AGR_DRAIN_NOT_ALLOWED;
}

int agr_model_drain_expected(int node, int reason, int most) {
  const struct drain_node *d;
  int i;
  if (node < 0 || node >= AGR_MAX_NODES || reason < 0 || reason >= AGR_DRAIN_REASONS) return -1;
  d = &drains[node];
  if (reason != AGR_DRAIN_WINDOW) return most ? -1 : 0;
  if (!most) return d->required;
  for (i = 0; i < d->parts; i++)
    if (drains_by_window(d->part[i].protocol)) return -1;
  return 0;
}

int agr_model_drain_count(int node, int reason) {
  if (node < 0 || node >= AGR_MAX_NODES || reason < 0 || reason >= AGR_DRAIN_REASONS) return -1;
  return drains[node].count[reason];
}

int agr_model_drain_check(int node) {
  const struct drain_node *d;
  if (node < 0 || node >= AGR_MAX_NODES) return AGR_DRAIN_BAD_ARGUMENT;
  d = &drains[node];
  if (d->refused) return AGR_DRAIN_NOT_ALLOWED;
  if (d->kept) return AGR_DRAIN_HEAD_KEPT;
  if (d->count[AGR_DRAIN_WINDOW] < d->required) return AGR_DRAIN_TOO_FEW;
  return AGR_DRAIN_OK;
}

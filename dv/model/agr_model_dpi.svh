`ifndef AGR_MODEL_DPI_SVH
`define AGR_MODEL_DPI_SVH

// torus and links
import "DPI-C" function int agr_model_reset(
  input int size_x,
  input int size_y,
  input int size_z
);
import "DPI-C" function int agr_model_node(
  input int x,
  input int y,
  input int z
);
import "DPI-C" function int agr_model_neighbor(
  input int node,
  input int port
);
import "DPI-C" function int agr_model_link_set(
  input int node,
  input int port,
  input int up
);
import "DPI-C" function int agr_model_live_ports(input int node);
import "DPI-C" function int agr_model_link_tables(
  input int node,
  input int port,
  input int up
);

// table versions
import "DPI-C" function int agr_model_build(input int epoch);
import "DPI-C" function int agr_model_level(
  input int epoch,
  input int node
);
import "DPI-C" function int agr_model_parent(
  input int epoch,
  input int node
);
import "DPI-C" function int agr_model_up_dirs(
  input int epoch,
  input int node
);
import "DPI-C" function int agr_model_entry(
  input int epoch,
  input int node,
  input int dst,
  input int base_epoch
);
import "DPI-C" function int agr_model_entry_pair(
  input int epoch,
  input int node,
  input int pair,
  input int base_epoch
);

// table banks of one node
import "DPI-C" function int agr_model_node_begin(
  input int node,
  input int epoch
);
import "DPI-C" function int agr_model_node_finish(input int node);
import "DPI-C" function int agr_model_node_commit(
  input int node,
  input int epoch
);
import "DPI-C" function int agr_model_node_active(input int node);
import "DPI-C" function int agr_model_node_reset(input int node);

// route compute
import "DPI-C" function int agr_model_min_ports(
  input int node,
  input int dst,
  input int live
);
import "DPI-C" function int agr_model_nonmin_ports(
  input int node,
  input int dst,
  input int in_port,
  input int misroute,
  input int limit,
  input int live
);
import "DPI-C" function int agr_model_escape_route(
  input int node,
  input int dst,
  input int epoch,
  input int phase_down,
  input int live
);

// scoreboard
import "DPI-C" function longint agr_model_hash(
  input longint         hash,
  input bit     [255:0] flit,
  input int             head
);
import "DPI-C" function int agr_model_sb_expect(
  input longint id,
  input int     src,
  input int     dst,
  input int     length,
  input longint hash
);
import "DPI-C" function int agr_model_sb_deliver(
  input longint id,
  input int     node,
  input int     length,
  input longint hash
);
import "DPI-C" function int agr_model_sb_cut(
  input int node,
  input int port,
  input int src,
  input int dst
);
import "DPI-C" function int agr_model_sb_poison(
  input longint id,
  input int     node
);
import "DPI-C" function int agr_model_sb_drain(
  input longint id,
  input int     node
);
import "DPI-C" function int agr_model_sb_restart_path(input longint id);
import "DPI-C" function int agr_model_sb_restarts(input longint id);
import "DPI-C" function int agr_model_sb_lost(
  input int node,
  input int src,
  input int dst
);
import "DPI-C" function int agr_model_sb_hop(
  input longint id,
  input int     node,
  input int     port,
  input int     epoch,
  input int     phase_down
);
import "DPI-C" function int agr_model_sb_flit(
  input int     node,
  input int     port,
  input int     vc,
  input int     ftype,
  input longint id
);
import "DPI-C" function int agr_model_sb_restart(
  input int node,
  input int port
);
import "DPI-C" function int agr_model_sb_errors();
import "DPI-C" function int agr_model_sb_drained();
import "DPI-C" function int agr_model_sb_final();
import "DPI-C" function void agr_model_verbose(input int level);

// cuts and poisoned fragments by packet, drains by header
import "DPI-C" function int agr_model_sb_cut_packet(
  input longint id,
  input int     node,
  input int     port
);
import "DPI-C" function int agr_model_sb_poison_packet(
  input longint id,
  input int     node
);
import "DPI-C" function int agr_model_sb_drain_header(
  input int node,
  input int src,
  input int dst
);

// link map
import "DPI-C" function int agr_model_map_clear();
import "DPI-C" function int agr_model_map_notice(
  input int epoch,
  input int origin,
  input int port
);
import "DPI-C" function int agr_model_map_notice_fields(
  input int epoch,
  input int origin,
  input int port,
  input int fault,
  input int last_seq,
  input int owed
);
import "DPI-C" function int agr_model_map_owed_clear(
  input int node,
  input int clear
);
import "DPI-C" function int agr_model_map_write(
  input int node,
  input int port,
  input int field
);
import "DPI-C" function int agr_model_map_commit(input int epoch);
import "DPI-C" function int agr_model_map_field(
  input int node,
  input int port
);

// tables from the link map
import "DPI-C" function int agr_model_build_map(
  input int epoch,
  input int node
);
import "DPI-C" function int unsigned agr_model_map_signature(input int epoch);
import "DPI-C" function int agr_model_map_nodes(input int epoch);

// automatic protocol selection
import "DPI-C" function int agr_model_load_class(
  input int count,
  input int medium_flits,
  input int high_flits
);
import "DPI-C" function int agr_model_severity(
  input int notices,
  input int local_down,
  input int pending_epochs,
  input int moderate,
  input int severe
);
import "DPI-C" function int agr_model_policy(
  input int policy,
  input int load_class,
  input int severity
);
import "DPI-C" function int agr_model_select(
  input int policy,
  input int load_class,
  input int severity
);
import "DPI-C" function int agr_model_window_latch(
  input int node,
  input int medium_flits,
  input int high_flits,
  input int moderate,
  input int severe,
  input int policy
);
import "DPI-C" function int agr_model_window_open(
  input int node,
  input int load_count,
  input int notices,
  input int local_down,
  input int pending_epochs
);
import "DPI-C" function int agr_model_window_event(
  input int node,
  input int notices,
  input int local_down,
  input int pending_epochs
);
import "DPI-C" function int agr_model_window_choice(input int node);
import "DPI-C" function int agr_model_window_choices(input int node);

// drains at one node by reason
import "DPI-C" function int agr_model_drain_reason(input int info);
import "DPI-C" function int agr_model_drain_clear(input int node);
import "DPI-C" function int agr_model_drain_protocol(
  input int node,
  input longint from_cycle,
  input longint to_cycle,
  input int protocol
);
import "DPI-C" function int agr_model_drain_head(
  input int node,
  input longint bids,
  input longint left,
  input int drained
);
import "DPI-C" function int agr_model_drain_entry(
  input int node,
  input int info,
  input longint time_cycle
);
import "DPI-C" function int agr_model_drain_expected(
  input int node,
  input int reason,
  input int most
);
import "DPI-C" function int agr_model_drain_count(
  input int node,
  input int reason
);
import "DPI-C" function int agr_model_drain_check(input int node);

`endif

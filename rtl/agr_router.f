pkg/agr_pkg.sv
common/agr_ram_1p.sv
common/agr_ram_1r1w.sv
common/agr_reset_sync.sv
common/agr_event_queue.sv
alloc/agr_rr_arbiter.sv
alloc/agr_prio_arbiter.sv
link/agr_crc32.sv
link/agr_retry_store.sv
link/agr_link_tx.sv
link/agr_link_rx.sv
link/agr_link_recovery.sv
link/agr_link.sv
route/agr_route_compute.sv
deadlock/agr_deadlock_detector.sv
input/agr_input_buffer.sv
input/agr_input_depart.sv
input/agr_input_route.sv
input/agr_input_unit.sv
table/agr_table_mgr.sv
table/agr_table_queue.sv
table/agr_table_traverse.sv
table/agr_table_compute.sv
alloc/agr_vc_alloc.sv
alloc/agr_sw_alloc.sv
xbar/agr_xbar.sv
xbar/agr_output_unit.sv
alloc/agr_switch.sv
csr/agr_counters.sv
csr/agr_event_log.sv
csr/agr_csr_table.sv
csr/agr_csr_select.sv
csr/agr_csr.sv
inject/agr_inject_throttle.sv
inject/agr_inject_packets.sv
inject/agr_inject_reinject.sv
inject/agr_inject.sv
eject/agr_eject.sv
reconfig/agr_reconfig_record.sv
reconfig/agr_reconfig_send.sv
reconfig/agr_reconfig_events.sv
reconfig/agr_reconfig_map.sv
reconfig/agr_reconfig_defer.sv
reconfig/agr_reconfig_epoch.sv
reconfig/agr_reconfig.sv
reconfig/agr_proto_select.sv
drain/agr_drain_buffer.sv
drain/agr_drain_ring.sv
drain/agr_drain_reinject.sv
drain/agr_drain_log.sv
drain/agr_drain.sv
map/agr_link_map.sv
top/agr_router.sv

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --ignore-timing -DSYNTHESIS agr_pkg.sv agr_ram_1p.sv agr_ram_1r1w.sv agr_drain_buffer.sv agr_drain_ring.sv agr_drain_reinject.sv agr_drain_log.sv agr_drain.sv agr_drain_formal.sv --top agr_drain_formal -G RingSlots=0
prep -top agr_drain_formal
memory_map
opt -fast
add -assume env_ok -if rst_ni
add -assert ok_order -if rst_ni

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/common/agr_ram_1r1w.sv
../../rtl/drain/agr_drain_buffer.sv
../../rtl/drain/agr_drain_ring.sv
../../rtl/drain/agr_drain_reinject.sv
../../rtl/drain/agr_drain_log.sv
../../rtl/drain/agr_drain.sv
agr_drain_formal.sv

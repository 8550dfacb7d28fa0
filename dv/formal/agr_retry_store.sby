[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS agr_pkg.sv agr_ram_1p.sv agr_retry_store.sv agr_retry_store_formal.sv --top agr_retry_store_formal
prep -top agr_retry_store_formal
memory_map
opt -fast

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1p.sv
../../rtl/link/agr_retry_store.sv
agr_retry_store_formal.sv

[options]
mode bmc
depth 14

[engines]
abc bmc3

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

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS agr_rr_arbiter.sv agr_prio_arbiter.sv agr_arbiter_formal.sv --top agr_arbiter_formal
prep -top agr_arbiter_formal

[files]
../../rtl/alloc/agr_rr_arbiter.sv
../../rtl/alloc/agr_prio_arbiter.sv
agr_arbiter_formal.sv

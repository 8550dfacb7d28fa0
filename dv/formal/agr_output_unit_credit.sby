[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS agr_pkg.sv agr_output_unit.sv agr_output_unit_formal.sv --top agr_output_unit_formal
prep -top agr_output_unit_formal

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/xbar/agr_output_unit.sv
agr_output_unit_formal.sv

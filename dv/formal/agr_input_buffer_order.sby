[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DCHECK_ORDER agr_pkg.sv agr_ram_1r1w.sv agr_input_buffer.sv agr_input_buffer_formal.sv --top agr_input_buffer_formal
prep -top agr_input_buffer_formal
memory_map
opt -fast

[files]
../../rtl/pkg/agr_pkg.sv
../../rtl/common/agr_ram_1r1w.sv
../../rtl/input/agr_input_buffer.sv
agr_input_buffer_formal.sv

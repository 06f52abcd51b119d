[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_verilog -DSYNTHESIS -I. pk_csr_event.v
read_verilog -formal -I. csr_event_prop.sv
prep -top csr_event_prop
flatten
opt -fast

[files]
../../../rtl/units/pk_csr_event.v
../../../rtl/include/pk_defs.vh
csr_event_prop.sv

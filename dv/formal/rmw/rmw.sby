[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal pk_ram_1r1w.sv
read_verilog -DSYNTHESIS pk_rmw.v
read_verilog -formal rmw_prop.sv
prep -top rmw_prop
flatten
memory_map
opt -fast

[files]
../../../rtl/common/pk_rmw.v
pk_ram_1r1w.sv
rmw_prop.sv

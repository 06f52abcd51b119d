[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -DSYNTHESIS pk_mon_queue.v
read_verilog -formal mon_queue_prop.sv
prep -top mon_queue_prop
flatten
memory_map
opt -fast

[files]
../../../rtl/units/pk_mon_queue.v
mon_queue_prop.sv

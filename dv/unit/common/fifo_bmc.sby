[tasks]
control
bmc
cover

[options]
control: mode prove
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 12

[engines]
control: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -DSYNTHESIS -lib fakeregfile_128x64.v fakeregfile_64x64.v
read_verilog -DSYNTHESIS pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w.v
control: read_verilog -formal -DCONTROL_ONLY fifo_bmc.sv
~control: read_verilog -formal fifo_bmc.sv
prep -top fifo_bmc
# The tile row mux reads past its one row while the select is idle, so its
# undefined bits are made free inputs.
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/common/pk_fifo.v
../../../rtl/common/pk_ram_1r1w.v
../../../rtl/common/pk_ram_pick.vh
../../../rtl/common/pk_ram_tile_1r1w.v
../../../rtl/common/macros/fakeregfile_128x64.v
../../../rtl/common/macros/fakeregfile_64x64.v
fifo_bmc.sv

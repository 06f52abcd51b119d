[tasks]
flop
flop_odd
ram

[options]
mode prove

[engines]
abc pdr

[script]
# The RAM cells are read as black boxes for the flop form, which never uses them.
~ram: read_verilog -DSYNTHESIS -lib pk_ram_1r1w.v
~ram: read_verilog -DSYNTHESIS pk_fifo.v
~ram: read_verilog -formal fifo_prop.sv
flop: chparam -set DEPTH 4 -set WIDTH 4 fifo_prop
# Pointer wrap short of a power of two
flop_odd: chparam -set DEPTH 3 -set WIDTH 4 fifo_prop
# Smallest RAM form (32 words above 512 bits), with invariants on its state
ram: read_slang -DSYNTHESIS -DRAM_FORM -G DEPTH=32 -G WIDTH=17 --top fifo_prop fakeregfile_32x46.sv pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w.v fifo_prop.sv
prep -top fifo_prop
flatten
memory_map
opt -fast

[files]
../../../rtl/common/pk_fifo.v
../../../rtl/common/pk_ram_1r1w.v
../../../rtl/common/pk_ram_pick.vh
../../../rtl/common/pk_ram_tile_1r1w.v
../../../rtl/common/macros/fakeregfile_128x64.v
../../../rtl/common/macros/fakeregfile_64x64.v
../common/fakeregfile_32x46.sv
fifo_prop.sv

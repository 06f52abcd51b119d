[tasks]
flop
flop_odd
ram

[options]
mode prove
ram: depth 2

[engines]
~ram: abc pdr
# The invariants make the property inductive in one step, which k-induction
# shows at once while pdr would rebuild them latch by latch.
ram: smtbmc yices

[script]
# The RAM cells are read as black boxes for the flop form, which never uses them.
~ram: read_verilog -DSYNTHESIS -lib pk_ram_1r1w.v
~ram: read_verilog -DSYNTHESIS pk_fifo.v
~ram: read_verilog -formal fifo_prop.sv
flop: chparam -set DEPTH 4 -set WIDTH 4 fifo_prop
# Pointer wrap short of a power of two
flop_odd: chparam -set DEPTH 3 -set WIDTH 4 fifo_prop
# RAM form at 8 words, which it takes above 4,096 bits, with invariants on
# its state. The pointers wrap at a power of two, as in every RAM form.
ram: read_slang -DSYNTHESIS -DRAM_FORM -G DEPTH=8 -G WIDTH=513 --top fifo_prop fakeregfile_32x46.sv pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w.v fifo_prop.sv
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

[tasks]
flop flop_form
flop_odd flop_form
ram ram_form
ram_deep ram_form
ram_cover ram_form

[options]
~ram_cover: mode prove
ram_cover: mode cover
ram: depth 2
ram_deep: depth 2
ram_cover: depth 24

[engines]
~ram_form: abc pdr
# The invariants make the property inductive in one step, which k-induction
# shows at once while pdr would rebuild them latch by latch.
ram_form: smtbmc yices

[script]
# The RAM cells are read as black boxes for the flop form, which never uses them.
flop_form: read_verilog -DSYNTHESIS -lib pk_ram_1r1w.v
flop_form: read_verilog -DSYNTHESIS pk_fifo.v
flop_form: read_verilog -formal -DWORD_DATA fifo_prop.sv
flop: chparam -set DEPTH 4 -set WIDTH 4 fifo_prop
# Pointer wrap short of a power of two
flop_odd: chparam -set DEPTH 3 -set WIDTH 4 fifo_prop
# RAM form at 8 words, which it takes above 4,096 bits, with invariants on
# its state. The pointers wrap at a power of two, as in every RAM form.
ram: read_slang -DSYNTHESIS -DRAM_FORM -G DEPTH=8 -G WIDTH=513 --top fifo_prop fakeregfile_32x46.sv pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w_mask.v fifo_prop.sv
# RAM form at 32 words of 17 bits, the depth of one tile, with the whole
# marked word checked, and a cover of a word read out of the tile
ram_deep: read_slang -DSYNTHESIS -DRAM_FORM -DWORD_DATA -G DEPTH=32 -G WIDTH=17 --top fifo_prop fakeregfile_32x46.sv pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w_mask.v fifo_prop.sv
ram_cover: read_slang -DSYNTHESIS -DRAM_FORM -DWORD_DATA -G DEPTH=32 -G WIDTH=17 --top fifo_prop fakeregfile_32x46.sv pk_fifo.v pk_ram_1r1w.v pk_ram_tile_1r1w_mask.v fifo_prop.sv
prep -top fifo_prop
flatten
memory_map
opt -fast

[files]
../../../rtl/common/pk_fifo.v
../../../rtl/common/pk_ram_1r1w.v
../../../rtl/common/pk_ram_pick.vh
../../../rtl/common/pk_ram_tile_1r1w_mask.v
../../../rtl/common/macros/fakeregfile_128x64.v
../../../rtl/common/macros/fakeregfile_64x64.v
../common/fakeregfile_32x46.sv
fifo_prop.sv

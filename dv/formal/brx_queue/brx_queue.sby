[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. pk_brx_queue.v brx_queue_prop.sv --top brx_queue_prop
prep -top brx_queue_prop
flatten
memory_map
opt -fast
# The part selects by slot become shifts whose unused bits are undefined,
# so they are made free before the model is written.
techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/units/pk_brx_queue.v
../../../rtl/include/pk_defs.vh
brx_queue_prop.sv

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -DSYNTHESIS pk_sync_bit.v pk_hs_src.v pk_hs_dst.v
read_verilog -formal hs_prop.sv
prep -top hs_prop
flatten
opt -fast

[files]
../../../rtl/common/pk_sync_bit.v
../../../rtl/common/pk_hs_src.v
../../../rtl/common/pk_hs_dst.v
hs_prop.sv

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -I include --top mch_symout mch_fifo.v mch_eqdm_frame.v mch_eqdm_outq.v mch_symout.v mch_formal_symout_props.sv mch_formal_symout_props_bind.sv
prep -top mch_symout
flatten
delete -port o:*
wreduce
opt -full
memory_map
opt -full
splitcells
splitnets -driver
opt -full
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../build/formal/include_symq4
../../rtl/common/mch_fifo.v
../../rtl/eqdm/mch_eqdm_frame.v
../../rtl/eqdm/mch_eqdm_outq.v
../../rtl/eqdm/mch_symout.v
mch_formal_symout_props.sv
mch_formal_symout_props_bind.sv

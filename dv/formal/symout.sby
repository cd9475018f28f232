[tasks]
prove
drain from_any
drain_cover from_any
bmc

[options]
prove: mode prove
prove: depth 2
drain: mode bmc
drain: depth 10
drain_cover: mode cover
drain_cover: depth 10
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc bitwuzla
drain: smtbmc bitwuzla
drain_cover: smtbmc bitwuzla
bmc: smtbmc yices

[script]
~from_any: read_slang -I include --top mch_symout mch_fifo.v mch_eqdm_frame.v mch_eqdm_outq.v mch_symout.v mch_formal_symout_props.sv mch_formal_symout_props_bind.sv
from_any: read_slang -D MCH_FORMAL_DRAIN -I include --top mch_symout mch_fifo.v mch_eqdm_frame.v mch_eqdm_outq.v mch_symout.v mch_formal_symout_props.sv mch_formal_symout_props_bind.sv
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

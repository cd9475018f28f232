[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -I include --top mch_chest_outp mch_chest_outp.v mch_formal_outp_props.sv mch_formal_outp_props_bind.sv
prep -top mch_chest_outp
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
include ../../build/formal/include_ctx4
../../rtl/chest/mch_chest_outp.v
mch_formal_outp_props.sv
mch_formal_outp_props_bind.sv

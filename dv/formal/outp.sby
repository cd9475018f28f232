[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I include --top mch_chest_outp mch_ram_tp.v mch_track_lrcp.v mch_chest_release.v mch_chest_outp.v mch_formal_outp_props.sv mch_formal_outp_props_bind.sv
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
include ../../build/formal/include_ctx4_hq8
../../rtl/common/mch_ram_tp.v
../../rtl/track/mch_track_lrcp.v
../../rtl/chest/mch_chest_release.v
../../rtl/chest/mch_chest_outp.v
mch_formal_outp_props.sv
mch_formal_outp_props_bind.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -I include --top mch_chest_pass mch_chest_lane.v mch_chest_pass.v mch_formal_chest_snap_props.sv mch_formal_chest_snap_props_bind.sv
prep -top mch_chest_pass
flatten
cutpoint w:ctrl_q
delete -port o:*
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../rtl/include
../../rtl/chest/mch_chest_lane.v
../../rtl/chest/mch_chest_pass.v
mch_formal_chest_snap_props.sv
mch_formal_chest_snap_props_bind.sv

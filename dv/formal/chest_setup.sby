[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top mch_chest mch_formal_ram_stub.v mch_rec_client.v mch_trig_rom.v mch_chest_trig.v mch_chest_setup.v mch_chest_lane.v mch_chest_pass.v mch_chest_cordic.v mch_chest_noise.v mch_track_lrcp.v mch_chest_release.v mch_chest_outp.v mch_chest_store.v mch_chest.v mch_formal_chest_setup_props.sv mch_formal_chest_setup_props_bind.sv
prep -top mch_chest
flatten
cutpoint w:pass_done w:cordic_done w:noise_done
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
mch_formal_ram_stub.v
../../rtl/ctrl/mch_rec_client.v
../../rtl/common/mch_trig_rom.v
../../rtl/chest/mch_chest_trig.v
../../rtl/chest/mch_chest_setup.v
../../rtl/chest/mch_chest_lane.v
../../rtl/chest/mch_chest_pass.v
../../rtl/chest/mch_chest_cordic.v
../../rtl/chest/mch_chest_noise.v
../../rtl/track/mch_track_lrcp.v
../../rtl/chest/mch_chest_release.v
../../rtl/chest/mch_chest_outp.v
../../rtl/chest/mch_chest_store.v
../../rtl/chest/mch_chest.v
mch_formal_chest_setup_props.sv
mch_formal_chest_setup_props_bind.sv

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 30

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I include --top mch_dcor mch_formal_ram_stub.v mch_rec_client.v mch_acq_pairram.v mch_dcor_scorr.v mch_dcor_pos.v mch_dcor_edge.v mch_dcor_div.v mch_dcor.v mch_formal_dcor_arm_props.sv mch_formal_dcor_arm_props_bind.sv
bmc: read_slang -D MCH_FORMAL_NO_LEMMAS -I include --top mch_dcor mch_formal_ram_stub.v mch_rec_client.v mch_acq_pairram.v mch_dcor_scorr.v mch_dcor_pos.v mch_dcor_edge.v mch_dcor_div.v mch_dcor.v mch_formal_dcor_arm_props.sv mch_formal_dcor_arm_props_bind.sv
prep -top mch_dcor
cutpoint w:cfg_head w:pass_done w:prep_ready w:curve_idle w:have_peak w:peak w:left_found w:div_done
flatten
delete -port o:*
wreduce
opt -full
memory_map
opt -full
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../rtl/include
mch_formal_ram_stub.v
../../rtl/ctrl/mch_rec_client.v
../../rtl/cdet/mch_acq_pairram.v
../../rtl/dcor/mch_dcor_scorr.v
../../rtl/dcor/mch_dcor_pos.v
../../rtl/dcor/mch_dcor_edge.v
../../rtl/dcor/mch_dcor_div.v
../../rtl/dcor/mch_dcor.v
mch_formal_dcor_arm_props.sv
mch_formal_dcor_arm_props_bind.sv

[tasks]
prove plain
job
cover plain
bmc

[options]
prove: mode prove
prove: depth 4
job: mode prove
job: depth 4
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
plain: read_slang -I include --top mch_bbuf mch_formal_ram_stub.v mch_bbuf_seq.v mch_bbuf_steps.v mch_bbuf.v mch_formal_bbuf_read_props.sv mch_formal_bbuf_read_props_bind.sv
job: read_slang -D MCH_FORMAL_JOB_BOUND -I include --top mch_bbuf mch_formal_ram_stub.v mch_bbuf_seq.v mch_bbuf_steps.v mch_bbuf.v mch_formal_bbuf_read_props.sv mch_formal_bbuf_read_props_bind.sv
bmc: read_slang -D MCH_FORMAL_NO_LEMMAS -I include --top mch_bbuf mch_formal_ram_stub.v mch_bbuf_seq.v mch_bbuf_steps.v mch_bbuf.v mch_formal_bbuf_read_props.sv mch_formal_bbuf_read_props_bind.sv
prep -top mch_bbuf
flatten
delete -port o:*
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../rtl/include
mch_formal_ram_stub.v
../../rtl/bbuf/mch_bbuf_seq.v
../../rtl/bbuf/mch_bbuf_steps.v
../../rtl/bbuf/mch_bbuf.v
mch_formal_bbuf_read_props.sv
mch_formal_bbuf_read_props_bind.sv

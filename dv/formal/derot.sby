[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top mch_formal_derot_top mch_formal_ram_stub.v mch_bbuf_seq.v mch_bbuf_steps.v mch_bbuf.v mch_skid.v mch_derot_sin.v mch_derot_nco.v mch_derot.v mch_formal_derot_top.sv
prep -top mch_formal_derot_top
flatten
cutpoint w:u_derot.occ_q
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
include ../../rtl/include
mch_formal_ram_stub.v
../../rtl/bbuf/mch_bbuf_seq.v
../../rtl/bbuf/mch_bbuf_steps.v
../../rtl/bbuf/mch_bbuf.v
../../rtl/core/mch_skid.v
../../rtl/derot/mch_derot_sin.v
../../rtl/derot/mch_derot_nco.v
../../rtl/derot/mch_derot.v
mch_formal_derot_top.sv

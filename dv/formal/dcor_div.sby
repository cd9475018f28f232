[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --top mch_dcor_div mch_dcor_div.v mch_formal_dcor_div_props.sv mch_formal_dcor_div_props_bind.sv
prep -top mch_dcor_div
delete -port o:*
select -set coi t:$check %ci*
delete t:* @coi %d
opt -full
opt_clean

[files]
include ../../rtl/include
../../rtl/dcor/mch_dcor_div.v
mch_formal_dcor_div_props.sv
mch_formal_dcor_div_props_bind.sv

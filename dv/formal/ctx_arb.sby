[tasks]
any_write prove
spaced_write prove spaced
bmc spaced

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
any_write: depth 2
spaced_write: depth 12

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D MCH_FORMAL_WRITE_SPACING -I include --top mch_ctrl_ctx mch_formal_ram_stub.v mch_ctrl_ctx.v mch_formal_ctx_arb_props.sv mch_formal_ctx_arb_props_bind.sv
any_write: read_slang -D MCH_FORMAL_ARB_INVARIANTS -I include --top mch_ctrl_ctx mch_formal_ram_stub.v mch_ctrl_ctx.v mch_formal_ctx_arb_props.sv mch_formal_ctx_arb_props_bind.sv
spaced_write: read_slang -D MCH_FORMAL_ARB_INVARIANTS -D MCH_FORMAL_WRITE_SPACING -I include --top mch_ctrl_ctx mch_formal_ram_stub.v mch_ctrl_ctx.v mch_formal_ctx_arb_props.sv mch_formal_ctx_arb_props_bind.sv
prep -top mch_ctrl_ctx
delete -port o:*
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../build/formal/include_ctx4
mch_formal_ram_stub.v
../../rtl/ctrl/mch_ctrl_ctx.v
mch_formal_ctx_arb_props.sv
mch_formal_ctx_arb_props_bind.sv

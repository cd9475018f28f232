# M42: the mutant reads q_acc_q without bit 28, and that bit is never set. The accumulator holds at
# most 4 (3 * 2048)^2 + 6 * 2048^2 = 176,160,768 < 2^28, which dv/formal/chest_setup.sby proves for
# mch_chest_setup inside mch_chest. The mutant leaves the accumulator's own logic alone, so the
# bound holds on both sides. Both sides are read with bit 28 tied to zero, which by that proof
# changes no reachable behaviour, and the rest is an ordinary equivalence.

[gold]
read_verilog -sv -lib -I{gold}/rtl/include {gold}/rtl/common/mch_trig_rom.v {gold}/rtl/chest/mch_chest_trig.v
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/chest/mch_chest_setup.v
prep -top mch_chest_setup
cd mch_chest_setup
rename -wire -suffix _ff w:q_acc_q %ci1 t:$adff %i
add -wire q_acc_ff 29
connect -port q_acc_q_ff Q q_acc_ff
connect -set q_acc_q[27:0] q_acc_ff[27:0]
connect -set q_acc_q[28] 1'b0
cd
opt_clean
check -assert

[gate]
read_verilog -sv -lib -I{gate}/rtl/include {gate}/rtl/common/mch_trig_rom.v {gate}/rtl/chest/mch_chest_trig.v
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/chest/mch_chest_setup.v
prep -top mch_chest_setup
cd mch_chest_setup
rename -wire -suffix _ff w:q_acc_q %ci1 t:$adff %i
add -wire q_acc_ff 29
connect -port q_acc_q_ff Q q_acc_ff
connect -set q_acc_q[27:0] q_acc_ff[27:0]
connect -set q_acc_q[28] 1'b0
cd
opt_clean
check -assert

[strategy sat]
use sat
depth 10

# M41: when a count equals the running maximum, >= stores the same value that > keeps, so the result never changes

[gold]
read_verilog -sv -lib -I{gold}/rtl/include {gold}/rtl/common/mch_fifo.v {gold}/rtl/eqdm/mch_eqdm_frame.v {gold}/rtl/eqdm/mch_eqdm_delay.v {gold}/rtl/eqdm/mch_eqdm_recip.v {gold}/rtl/eqdm/mch_eqdm_gain.v {gold}/rtl/eqdm/mch_eqdm_pick.v {gold}/rtl/eqdm/mch_eqdm_axis.v {gold}/rtl/eqdm/mch_eqdm_outq.v {gold}/rtl/eqdm/mch_eqdm_seed.v
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/eqdm/mch_eqdm.v
prep -top mch_eqdm

[gate]
read_verilog -sv -lib -I{gate}/rtl/include {gate}/rtl/common/mch_fifo.v {gate}/rtl/eqdm/mch_eqdm_frame.v {gate}/rtl/eqdm/mch_eqdm_delay.v {gate}/rtl/eqdm/mch_eqdm_recip.v {gate}/rtl/eqdm/mch_eqdm_gain.v {gate}/rtl/eqdm/mch_eqdm_pick.v {gate}/rtl/eqdm/mch_eqdm_axis.v {gate}/rtl/eqdm/mch_eqdm_outq.v {gate}/rtl/eqdm/mch_eqdm_seed.v
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/eqdm/mch_eqdm.v
prep -top mch_eqdm

[strategy sat]
use sat
depth 10

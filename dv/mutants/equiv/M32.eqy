# M32: at exp_rest == OCTANT the mirrored address 1024 - 512 equals exp_rest, so >= picks the same word

[gold]
read_verilog -sv -lib -I{gold}/rtl/include {gold}/rtl/common/mch_trig_rom.v
read_verilog -sv -I{gold}/rtl/include {gold}/rtl/fft/mch_fft_twiddle.v
prep -top mch_fft_twiddle

[gate]
read_verilog -sv -lib -I{gate}/rtl/include {gate}/rtl/common/mch_trig_rom.v
read_verilog -sv -I{gate}/rtl/include {gate}/rtl/fft/mch_fft_twiddle.v
prep -top mch_fft_twiddle

# The mirror is kept inside the address cone, or the proof would take it as a free input.
[match mch_fft_twiddle]
gold-nomatch exp_mirror
gate-nomatch exp_mirror

[strategy sat]
use sat
depth 10

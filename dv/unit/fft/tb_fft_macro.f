+define+MCH_ASAP7_MACROS
+incdir+rtl/include
rtl/common/mch_ram_sp.v
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x32.v
rtl/fft/mch_fft_delay.v
rtl/fft/mch_fft_bf.v
rtl/common/mch_trig_rom.v
rtl/fft/mch_fft_twiddle.v
rtl/fft/mch_fft.v
dv/unit/fft/tb_fft.sv
dv/checkers/mch_fft_chk.sv
dv/checkers/mch_copy_chk.sv
dv/checkers/mch_fft_bind.sv

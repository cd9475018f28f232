+incdir+rtl/include
rtl/common/mch_ram_sp.v
rtl/common/mch_ram_tp.v
rtl/track/mch_track_lrcp.v
rtl/ctrl/mch_rec_client.v
rtl/ioff/mch_ioff.v
rtl/common/mch_trig_rom.v
rtl/chest/mch_chest_trig.v
rtl/chest/mch_chest_setup.v
rtl/chest/mch_chest_lane.v
rtl/chest/mch_chest_pass.v
rtl/chest/mch_chest_cordic.v
rtl/chest/mch_chest_noise.v
rtl/chest/mch_chest_release.v
rtl/chest/mch_chest_outp.v
rtl/chest/mch_chest_store.v
rtl/chest/mch_chest.v
dv/checkers/mch_ioff_chk.sv
dv/checkers/mch_ioff_bind.sv
dv/checkers/mch_chest_chk.sv
dv/checkers/mch_chest_bind.sv
dv/checkers/mch_chest_outp_chk.sv
dv/checkers/mch_chest_outp_bind.sv
dv/checkers/mch_chest_store_chk.sv
dv/checkers/mch_chest_store_bind.sv
dv/checkers/mch_chest_take_chk.sv
dv/checkers/mch_chest_take_bind.sv
dv/checkers/mch_formal_chest_pass_chk.sv
dv/checkers/mch_formal_chest_pass_bind.sv
dv/tb/mch_tb_rec_store.sv
dv/unit/chest/tb_chest.sv
dv/checkers/mch_rec_client_chk.sv
dv/checkers/mch_rec_client_bind.sv

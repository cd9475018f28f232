+incdir+rtl/include
rtl/common/mch_ram_sp.v
rtl/ctrl/mch_rec_client.v
rtl/cdet/mch_acq_msb.v
rtl/cdet/mch_acq_pairram.v
rtl/cdet/mch_cdet_recip.v
rtl/cdet/mch_cdet_comp.v
rtl/cdet/mch_cdet_corr.v
rtl/cdet/mch_cdet_norm.v
rtl/cdet/mch_cdet.v
rtl/dcor/mch_dcor_scorr.v
rtl/dcor/mch_dcor_div.v
rtl/dcor/mch_dcor_pos.v
rtl/dcor/mch_dcor_edge.v
rtl/dcor/mch_dcor.v
rtl/frac/mch_frac_cordic.v
rtl/frac/mch_frac.v
dv/tb/mch_tb_rec_store.sv
dv/unit/dcor/tb_dcor.sv
dv/checkers/mch_rec_client_chk.sv
dv/checkers/mch_rec_client_bind.sv
dv/checkers/mch_acq_pairram_chk.sv
dv/checkers/mch_acq_pairram_bind.sv
dv/checkers/mch_cdet_chk.sv
dv/checkers/mch_cdet_bind.sv
dv/checkers/mch_cdet_comp_chk.sv
dv/checkers/mch_cdet_comp_bind.sv
dv/checkers/mch_dcor_chk.sv
dv/checkers/mch_dcor_bind.sv
dv/checkers/mch_frac_chk.sv
dv/checkers/mch_frac_bind.sv
dv/checkers/mch_formal_dcor_bound_chk.sv
dv/checkers/mch_formal_dcor_bound_bind.sv
dv/checkers/mch_formal_dcor_div_chk.sv
dv/checkers/mch_formal_dcor_div_bind.sv
dv/checkers/mch_formal_dcor_arm_chk.sv
dv/checkers/mch_formal_dcor_arm_bind.sv

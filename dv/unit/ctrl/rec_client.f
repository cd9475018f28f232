+incdir+rtl/include
rtl/ctrl/mch_rec_client.v
dv/checkers/mch_rec_client_chk.sv
dv/checkers/mch_rec_client_bind.sv
dv/tb/mch_tb_rec_store.sv
dv/unit/ctrl/tb_rec_client.sv

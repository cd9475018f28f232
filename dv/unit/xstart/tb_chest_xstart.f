-f dv/unit/chest/tb_chest.f
dv/checkers/mch_reset_known_chk.sv
dv/checkers/mch_reset_known_bind.sv

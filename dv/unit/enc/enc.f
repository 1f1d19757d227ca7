--timescale 1ns/1ps
+incdir+rtl/include
-f rtl/enc/mnf_enc.f
-f rtl/sim_models.f
dv/checkers/mnf_enc_chk.sv
dv/c/mnf_dv.c
dv/c/mnf_bf_model.c
dv/unit/enc/tb_enc.sv

--timescale 1ns/1ps
-f rtl/mnf_top.f
-f rtl/sim_models.f
-f dv/models/nand/nand.f
+incdir+dv/tb
dv/tb/mnf_tb_if.sv
dv/tb/mnf_tb_pkg.sv
dv/tb/mnf_axi_mem.sv
dv/checkers/mnf_common_chk.sv
dv/checkers/mnf_common_prop_chk.sv
dv/checkers/mnf_bf_chk.sv
dv/checkers/mnf_bf_synd_chk.sv
dv/checkers/mnf_buf_chk.sv
dv/checkers/mnf_buf_prop_chk.sv
dv/checkers/mnf_enc_chk.sv
dv/checkers/mnf_ms_chk.sv
dv/checkers/mnf_ms_synd_chk.sv
dv/checkers/mnf_q_chk.sv
dv/checkers/mnf_q_prop_chk.sv
dv/checkers/mnf_rr_chk.sv
dv/checkers/mnf_sched_chk.sv
dv/checkers/mnf_sched_prop_chk.sv
dv/checkers/mnf_seq_chk.sv
dv/checkers/mnf_xor_chk.sv
dv/checkers/mnf_top_chk.sv
dv/checkers/mnf_wait_chk.sv
dv/checkers/mnf_top_cov.sv
dv/tb/tb_top.sv
dv/c/mnf_dv.c
dv/c/mnf_bf_model.c
dv/c/mnf_rec.c

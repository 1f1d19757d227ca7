+incdir+rtl/include
-f rtl/ms/mnf_ms.f
-f rtl/sim_models.f
dv/checkers/mnf_ms_chk.sv
dv/c/mnf_dv.c
dv/c/mnf_bf_model.c
dv/c/mnf_ms_model.c
dv/unit/ms/tb_ms.sv

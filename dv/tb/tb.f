--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/grm_tb_pkg.sv
dv/tb/grm_apb_bfm.sv
dv/tb/grm_codec_bfm.sv
dv/tb/grm_bc_bfm.sv
dv/tb/grm_tb_top.sv
dv/model/grm_bc_model.c
dv/model/grm_stat_model.c
dv/model/grm_inband_model.c

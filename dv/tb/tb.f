--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/grm_tb_pkg.sv
dv/tb/grm_apb_bfm.sv
dv/tb/grm_codec_bfm.sv
dv/tb/grm_bc_bfm.sv
dv/tb/grm_tb_top.sv
dv/tb/grm_perf_mon.sv
dv/tb/grm_perf_bind.sv

+define+GRM_NUM_PORTS=3
+define+GRM_NUM_VCS=2
+define+GRM_NUM_VNS=2
+define+GRM_BUF_WORDS=64
dv/formal/grm_fv_top.sv
dv/formal/grm_fv_xbar.sv
dv/formal/grm_fv_secded.sv

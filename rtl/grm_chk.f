rtl/chk/grm_rxp_chk.sv
rtl/chk/grm_rxp_bind.sv
rtl/chk/grm_cfg_chk.sv
rtl/chk/grm_cfg_bind.sv
rtl/chk/grm_ibuf_chk.sv
rtl/chk/grm_ibuf_bind.sv
rtl/chk/grm_stat_chk.sv
rtl/chk/grm_stat_bind.sv
rtl/chk/grm_conn_chk.sv
rtl/chk/grm_conn_bind.sv
rtl/chk/grm_xsch_chk.sv
rtl/chk/grm_xsch_bind.sv
rtl/chk/grm_hdr_chk.sv
rtl/chk/grm_hdr_bind.sv
rtl/chk/grm_txp_chk.sv
rtl/chk/grm_txp_bind.sv
rtl/chk/grm_tmo_chk.sv
rtl/chk/grm_tmo_bind.sv
rtl/chk/grm_bcst_chk.sv
rtl/chk/grm_bcst_bind.sv
rtl/chk/grm_xbar_chk.sv
rtl/chk/grm_xbar_bind.sv

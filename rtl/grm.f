rtl/grm_pkg.sv
rtl/grm_sched_pkg.sv
rtl/grm_rst_sync.sv
rtl/grm_copy_reg.sv
rtl/grm_ram_1p.sv
rtl/grm_ram_2p.sv
rtl/grm_secded_enc.sv
rtl/grm_secded_dec.sv
rtl/grm_cfg_scrub.sv
rtl/grm_cfg_tables.sv
rtl/grm_cfg_inband.sv
rtl/grm_cfg.sv
rtl/grm_rxp.sv
rtl/grm_ibuf_free.sv
rtl/grm_ibuf_descq.sv
rtl/grm_ibuf_lists.sv
rtl/grm_ibuf_space.sv
rtl/grm_ibuf.sv
rtl/grm_hdr.sv
rtl/grm_rr_arb.sv
rtl/grm_tmo_timer.sv
rtl/grm_tmo.sv
rtl/grm_conn_pkg.sv
rtl/grm_conn_req.sv
rtl/grm_conn_grant.sv
rtl/grm_conn_accept.sv
rtl/grm_conn_ovc.sv
rtl/grm_conn_rsv.sv
rtl/grm_conn.sv
rtl/grm_xsch_credit.sv
rtl/grm_xsch_req.sv
rtl/grm_xsch_iter.sv
rtl/grm_xsch.sv
rtl/grm_xbar.sv
rtl/grm_txp.sv
rtl/grm_bcst.sv
rtl/grm_stat.sv
rtl/grm_top.sv

// ============================================================================
// grm_stat_bind.sv : attaches grm_stat_chk to grm_stat
// ============================================================================

bind grm_stat grm_stat_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .COUNTER_W   (COUNTER_W),
    .ACC_W       (ACC_W)
) u_stat_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_stat_req  (cfg_stat_req),
    .cfg_stat_write(cfg_stat_write),
    .cfg_stat_addr (cfg_stat_addr),
    .cfg_stat_wdata(cfg_stat_wdata),
    .stat_cfg_ready(stat_cfg_ready),
    .stat_cfg_error(stat_cfg_error),
    .event_hit     (event_hit),
    .acc_take      (acc_take),
    .acc_q         (acc_q),
    .sweep_read    (sweep_read),
    .access_read   (access_read),
    .update_index  (update_index),
    .ram_re        (update_read && !clearing_q),
    .ram_we        (write_valid_s3),
    .ram_raddr     (update_index),
    .ram_waddr     (write_index_s3),
    .held_valid_s1 (held_valid_s1)
);

// ============================================================================
// grm_bcst_bind.sv : attaches grm_bcst_chk to grm_bcst
// ============================================================================

bind grm_bcst grm_bcst_chk u_bcst_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_msg_s1       (in_msg_s1),
    .entry_s1        (entry_s1),
    .src_onehot_s1   (src_onehot_s1),
    .admit_s1        (admit_s1),
    .repeat_s1       (repeat_s1),
    .codec_bcst_valid(codec_bcst_valid),
    .codec_bcst_msg  (codec_bcst_msg),
    .bcst_codec_ready(bcst_codec_ready),
    .bcst_codec_valid(bcst_codec_valid),
    .bcst_codec_msg  (bcst_codec_msg),
    .codec_bcst_ready(codec_bcst_ready),
    .port_up         (port_up),
    .cfg_bcst_send   (cfg_bcst_send),
    .pick_q          (pick_q),
    .take            (take),
    .in_valid_s1     (in_valid_s1),
    .in_port_s1      (in_port_s1),
    .chan_s1         (chan_s1),
    .accept_s1       (accept_s1),
    .babble_s1       (babble_s1),
    .seq_last_q      (seq_last_q),
    .babble_q        (babble_q),
    .deliver_s2      (deliver_s2[NUM_PORTS-1:1]),
    .full_drop_s2    (full_drop_s2[NUM_PORTS-1:1])
);

// ============================================================================
// grm_ibuf_bind.sv : attaches grm_ibuf_chk to grm_ibuf
// ============================================================================

bind grm_ibuf grm_ibuf_chk #(
    .SPILL_WAIT_W(SPILL_WAIT_W),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .NUM_COPIES  (NUM_COPIES)
) u_ibuf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .spill_issue   (u_lists.spill_issue),
    .spill_vc      (u_lists.spill_vc),
    .spilling      (ibuf_conn_spilling),
    .flush         (flush_q),
    .flush_copy    (flush_copy_q),
    .incoming_valid(incoming_valid),
    .fifo_count    (fifo_count_q),
    .fifo_push     (fifo_push),
    .fifo_pop      (fifo_pop),
    .bank_write    (bank_write),
    .bank_read     (bank_read),
    .bank_veto     (ibuf_xsch_bank_veto),
    .veto_seen     (veto_seen_q),
    .win           (ibuf_xsch_win),
    .queue_valid   (queue_valid),
    .read          (xsch_ibuf_rd_s6),
    .commit        (xsch_ibuf_commit_s7),
    .req_valid     (ibuf_hdr_req_valid),
    .ack           (hdr_ibuf_ack),
    .relookup      (conn_ibuf_relookup),
    .looked        (u_lists.looked_count),
    .claims        (u_lists.claim_count),
    .tail_pop      (u_lists.tail_pop),
    .port_up       (rxp_ibuf_port_up),
    .credit        (ibuf_rxp_credit),
    .credits_out   (u_space.credits_q),
    .words         (u_space.words_q),
    .occupied      (u_space.occupied_q),
    .held          (u_space.held_q),
    .connected     (conn_ibuf_connected),
    .free_words    (free_words),
    .spill_wait    (spill_wait_q),
    .spill_new     (spill_new),
    .spill_pick    (spill_pick)
);

// ============================================================================
// grm_conn_chk.sv : output VC ownership and allocator invariants
// ============================================================================

module grm_conn_chk
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
#(
    parameter int unsigned BLOCK_W     = 2,
    parameter int unsigned ROUTE_CNT_W = 4
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic       [NUM_LOOKUPS-1:0]                               res_doom,
    input lookup_res_t [NUM_LOOKUPS-1:0]                              hdr_conn_result,
    input logic       [COMMIT_CNT_W-1:0]                              cfg_conn_commit_cnt,
    input logic       [NUM_PORTS-1:0]                                 commit_now,
    input logic       [NUM_PORTS-1:0]                                 commit_q,
    input logic       [NUM_PORTS-1:0]                                 ibuf_conn_flush,
    input logic       [NUM_PORTS-1:0]                                 port_up,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                  xsch_conn_eep_full,
    input conn_done_t [NUM_PORTS-1:0]                                 xsch_conn_done_s7,
    input sink_close_t [NUM_PORTS-1:0]                                tmo_conn_close,
    input src_abort_t [NUM_PORTS-1:0]                                 tmo_conn_abort,
    input ovc_set_t                                                   release_set,
    input logic       [NUM_LOOKUPS-1:0]                               res_pass,
    input logic       [NUM_LOOKUPS-1:0]                               res_take,
    input logic       [NUM_LOOKUPS-1:0]                               res_redo,
    input ovc_set_t   [NUM_LOOKUPS-1:0]                               pass_set,
    input ovc_set_t   [NUM_PORTS-1:0]                                 acc_set,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                  conn_ibuf_relookup,
    input conn_t      [NUM_PORTS-1:0][  NUM_VCS-1:0]                  cur_q,
    input conn_pend_t [NUM_PORTS-1:0][  NUM_VCS-1:0]                  req_q,
    input ovc_state_t [NUM_PORTS-1:0][  NUM_VCS-1:0]                  owner_q,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                  held_q,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][    BLOCK_W-1:0] block_q,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                  ibuf_conn_spilling,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  NUM_PORTS-1:0] asking,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  NUM_PORTS-1:0] grant_s4,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]                  accept,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  NUM_PORTS-1:0] got,
    input logic       [NUM_PORTS-1:0][  NUM_PORTS-1:0]                acc_take,
    input logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  NUM_PORTS-1:0] want,
    input logic       [NUM_PORTS-1:0][ROUTE_CNT_W-1:0]                route_cnt_q
);

  // ==========================================================================
  // Claims on every output VC
  // ==========================================================================
  logic err_two_owners;
  logic err_owner_missing;
  logic err_owner_unclaimed;
  logic err_next_alone;
  logic err_shared_vn;
  logic err_rsv_holder;
  logic err_two_rsv;
  logic err_grant;
  logic err_grant_owner;
  logic err_mcast_part;
  logic err_gar_count;
  logic err_count_full;
  logic err_two_accepts;
  logic err_single_ports;
  logic err_eep_owner;
  logic err_commit_accept;
  logic err_commit_step;
  logic err_flush_take;
  logic err_flush_kept;
  logic err_flush_relookup;
  logic err_abort_at_end;
  logic err_second_owner;
  logic err_close_after_abort;

  // ==========================================================================
  // Owed EEPs, commit and flush
  // ==========================================================================
  // No acceptance or hand-over takes an output VC that owes too many EEPs,
  // no waiting request is accepted in the cycle a commit is seen, and a
  // flushed port takes no lookup result and keeps no request that is not
  // granted, nor a reservation, past a cycle of its flush.
  logic [   NUM_PORTS-1:0] flush_q;
  logic [COMMIT_CNT_W-1:0] commit_cnt_q;
  logic [   NUM_PORTS-1:0] commit_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= '0;
      commit_cnt_q  <= '0;
      commit_seen_q <= '0;
    end else begin
      flush_q       <= ibuf_conn_flush;
      commit_cnt_q  <= cfg_conn_commit_cnt;
      commit_seen_q <= {NUM_PORTS{cfg_conn_commit_cnt != commit_cnt_q}};
    end
  end

  // The allocator sees a commit by the lowest bit of the count, so the count
  // must step by at most one per cycle. Every port's copy of the comparison
  // and of its registered form must match the whole count.
  assign err_commit_step = (cfg_conn_commit_cnt != commit_cnt_q &&
                            cfg_conn_commit_cnt != commit_cnt_q + COMMIT_CNT_W'(1)) ||
                           commit_now != {NUM_PORTS{cfg_conn_commit_cnt != commit_cnt_q}} ||
                           commit_q != commit_seen_q;

  // Output VCs taken in this cycle, by an acceptance or a hand-over
  ovc_set_t taken;

  always_comb begin
    taken = '0;
    for (int p = 0; p < NUM_PORTS; p++) taken = taken | acc_set[p];
    for (int k = 0; k < NUM_LOOKUPS; k++) taken = taken | pass_set[k];
  end

  always_comb begin
    err_eep_owner = (taken & xsch_conn_eep_full) != '0;

    err_commit_accept  = 1'b0;
    err_flush_take     = 1'b0;
    err_flush_kept     = 1'b0;
    err_flush_relookup = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (commit_now[p] && accept[p] != '0) err_commit_accept = 1'b1;
      if (ibuf_conn_flush[p] && accept[p] != '0) err_flush_take = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (flush_q[p] && ((req_q[p][v].valid && !req_q[p][v].granted) || held_q[p][v])) begin
          err_flush_kept = 1'b1;
        end
        if (flush_q[p] && conn_ibuf_relookup[p][v]) begin
          err_flush_relookup = 1'b1;
        end
      end
    end
    for (int k = 0; k < NUM_LOOKUPS; k++) begin
      if (hdr_conn_result[k].valid && ibuf_conn_flush[hdr_conn_result[k].in_port] &&
          (res_pass[k] || res_take[k] || res_redo[k] || res_doom[k])) begin
        err_flush_take = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Abort in the cycle of a packet's end
  // ==========================================================================
  // The allocator does not mask an abort in the cycle of its VC's done, when
  // the connection still names the packet that has just ended. That is safe
  // only while every output VC of that connection is released by the tail in
  // the same cycle, so the abort cannot end the next packet's use of one.
  logic cover_abort_at_end;

  always_comb begin
    err_abort_at_end   = 1'b0;
    cover_abort_at_end = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      conn_t ended;

      ended = cur_q[p][tmo_conn_abort[p].vc];
      if (tmo_conn_abort[p].valid && xsch_conn_done_s7[p].valid &&
          xsch_conn_done_s7[p].vc == tmo_conn_abort[p].vc && ended.valid) begin
        cover_abort_at_end = 1'b1;
        if ((ovc_decode(ended.branches, ended.out_vc) & ~release_set) != '0) begin
          err_abort_at_end = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sink-stall close of an owed second word
  // ==========================================================================
  // The word's packet released the output VC before its close, so the close
  // leaves the owner in place, whether the owner holds the output VC by its
  // current or by its next connection. A release, an abort of the owner's
  // port or the output port going down in that cycle may still end it.
  ovc_set_t                                          second_kept;
  ovc_set_t                                          second_kept_q;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] second_owner_q;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        second_kept[q][w] = tmo_conn_close[q].valid && tmo_conn_close[q].second &&
                            tmo_conn_close[q].out_vc == VC_W'(w) && owner_q[q][w].valid &&
                            port_up[q] && !release_set[q][w] &&
                            !tmo_conn_abort[owner_q[q][w].port].valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_kept_q  <= '0;
      second_owner_q <= '0;
    end else begin
      second_kept_q <= second_kept;
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int w = 0; w < NUM_VCS; w++) second_owner_q[q][w] <= owner_q[q][w].port;
      end
    end
  end

  always_comb begin
    err_second_owner = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (second_kept_q[q][w] &&
            (!owner_q[q][w].valid || owner_q[q][w].port != second_owner_q[q][w])) begin
          err_second_owner = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sink-stall close in the cycle after an abort
  // ==========================================================================
  // A close lands two cycles after the run that raised it. When an abort
  // ended the use of its output VC in the cycle before, the run was formed
  // for that use, so the close must leave the owner register as it is. The
  // owner left there is a next connection that shared the output VC, or a
  // new owner. A release, an abort, a take or the port going down in the
  // close's own cycle may still change it.
  ovc_set_t                                 abort_hit;
  ovc_set_t                                 abort_hit_q;
  ovc_set_t                                 stale_close;
  ovc_set_t                                 stale_close_q;
  ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0] stale_owner_q;

  always_comb begin
    abort_hit = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      conn_t aborted;
      aborted = cur_q[p][tmo_conn_abort[p].vc];
      if (tmo_conn_abort[p].valid && aborted.valid) begin
        abort_hit = abort_hit | ovc_decode(aborted.branches, aborted.out_vc);
      end
    end

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        stale_close[q][w] = tmo_conn_close[q].valid && !tmo_conn_close[q].second &&
                            tmo_conn_close[q].out_vc == VC_W'(w) && abort_hit_q[q][w] &&
                            port_up[q] && !release_set[q][w] && !abort_hit[q][w] &&
                            !taken[q][w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_hit_q   <= '0;
      stale_close_q <= '0;
      stale_owner_q <= '0;
    end else begin
      abort_hit_q   <= abort_hit;
      stale_close_q <= stale_close;
      stale_owner_q <= owner_q;
    end
  end

  always_comb begin
    err_close_after_abort = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (stale_close_q[q][w] &&
            (owner_q[q][w].valid != stale_owner_q[q][w].valid ||
             owner_q[q][w].shared != stale_owner_q[q][w].shared ||
             (owner_q[q][w].valid && owner_q[q][w].port != stale_owner_q[q][w].port))) begin
          err_close_after_abort = 1'b1;
        end
      end
    end
  end

  // A next connection alone is taken up in the cycle the spill wait ends
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_alone;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] next_alone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_alone_q <= '0;
    end else begin
      next_alone_q <= next_alone;
    end
  end

  always_comb begin
    int unsigned cur_claims [NUM_PORTS][NUM_VCS];
    int unsigned next_claims[NUM_PORTS][NUM_VCS];
    logic        by_cur     [NUM_PORTS][NUM_VCS];
    logic        by_next    [NUM_PORTS][NUM_VCS];
    int unsigned vn_holders [NUM_VNS];
    ovc_set_t    port_seen;

    err_two_owners      = 1'b0;
    err_owner_missing   = 1'b0;
    err_owner_unclaimed = 1'b0;
    err_next_alone      = 1'b0;
    err_shared_vn       = 1'b0;
    err_rsv_holder      = 1'b0;
    err_two_rsv         = 1'b0;
    err_grant           = 1'b0;
    err_grant_owner     = 1'b0;
    err_mcast_part      = 1'b0;
    err_gar_count       = 1'b0;
    err_count_full      = 1'b0;
    err_two_accepts     = 1'b0;
    err_single_ports    = 1'b0;

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        cur_claims[q][w]  = 0;
        next_claims[q][w] = 0;
        by_cur[q][w]      = 1'b0;
        by_next[q][w]     = 1'b0;
        if (!$onehot0(grant_s4[q][w])) err_grant = 1'b1;

        // A registered grant names a free output VC or its lone fresh owner
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (grant_s4[q][w][p] && owner_q[q][w].valid &&
              (owner_q[q][w].shared || !owner_q[q][w].fresh ||
               owner_q[q][w].port != PORT_W'(p))) begin
            err_grant_owner = 1'b1;
          end
        end
      end
    end
    for (int n = 0; n < NUM_VNS; n++) vn_holders[n] = 0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      port_seen = '0;
      if (route_cnt_q[p] == '1) err_count_full = 1'b1;
      if (!$onehot0(accept[p])) err_two_accepts = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic next_valid;
        logic blocked;
        next_valid = req_q[p][v].valid && req_q[p][v].granted;
        blocked    = block_q[p][v] != '0 || ibuf_conn_spilling[p][v];
        next_alone[p][v] = next_valid && !cur_q[p][v].valid && !blocked;
        if (next_alone[p][v] && next_alone_q[p][v]) err_next_alone = 1'b1;
        if ((port_seen & ovc_decode(asking[p][v], req_q[p][v].out_vc)) != '0) begin
          err_shared_vn = 1'b1;
        end
        port_seen = port_seen | ovc_decode(asking[p][v], req_q[p][v].out_vc);

        // The allocator asks for the ports of a request that are up
        if (req_q[p][v].valid && !req_q[p][v].doomed && req_q[p][v].mode == MODE_SINGLE &&
            !$onehot(req_q[p][v].ports)) begin
          err_single_ports = 1'b1;
        end

        if (held_q[p][v]) begin
          vn_holders[req_q[p][v].vn]++;
          if (!req_q[p][v].valid || req_q[p][v].granted || req_q[p][v].doomed ||
              req_q[p][v].mode != MODE_MCAST) begin
            err_rsv_holder = 1'b1;
          end
        end

        if (accept[p][v] && req_q[p][v].mode == MODE_MCAST &&
            (got[p][v] != want[p][v] || acc_take[p] != want[p][v] || want[p][v] == '0)) begin
          err_mcast_part = 1'b1;
        end
        if (accept[p][v] && req_q[p][v].mode == MODE_GAR && !$onehot(acc_take[p])) begin
          err_gar_count = 1'b1;
        end

        for (int q = 0; q < NUM_PORTS; q++) begin
          int w;
          w = int'(cur_q[p][v].out_vc[q]);
          if (cur_q[p][v].valid && cur_q[p][v].branches[q]) begin
            cur_claims[q][w]++;
            if (!owner_q[q][w].valid || owner_q[q][w].port != PORT_W'(p)) begin
              err_owner_missing = 1'b1;
            end
            by_cur[q][w] = 1'b1;
          end
          w = int'(req_q[p][v].out_vc[q]);
          if (next_valid && req_q[p][v].branches[q]) begin
            next_claims[q][w]++;
            if (!owner_q[q][w].valid || owner_q[q][w].port != PORT_W'(p)) begin
              err_owner_missing = 1'b1;
            end
            by_next[q][w] = 1'b1;
          end
        end
      end
    end

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (cur_claims[q][w] > 1 || next_claims[q][w] > 1) err_two_owners = 1'b1;
        if (owner_q[q][w].valid) begin
          if (owner_q[q][w].shared ? !(by_cur[q][w] && by_next[q][w]) :
                                     !(by_cur[q][w] || by_next[q][w])) begin
            err_owner_unclaimed = 1'b1;
          end
        end
      end
    end
    for (int n = 0; n < NUM_VNS; n++) begin
      if (vn_holders[n] > 1) err_two_rsv = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !err_two_owners)
  else $error("output VC claimed by two connections");
  a_owner_known :
  assert property (@(posedge clk) disable iff (!rst_n) !err_owner_missing)
  else $error("connection uses an output VC it does not own");
  a_owner_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) !err_owner_unclaimed)
  else $error("output VC owned without a connection that uses it");
  a_next_waits :
  assert property (@(posedge clk) disable iff (!rst_n) !err_next_alone)
  else $error("next connection not taken up after the spill wait");
  a_one_vc_per_vn :
  assert property (@(posedge clk) disable iff (!rst_n) !err_shared_vn)
  else $error("two VCs of one port ask for the same output VC");
  a_rsv_holder :
  assert property (@(posedge clk) disable iff (!rst_n) !err_rsv_holder)
  else $error("reservation held by a VC with no waiting multicast");
  a_one_rsv_per_vn :
  assert property (@(posedge clk) disable iff (!rst_n) !err_two_rsv)
  else $error("two reservations in one VN");
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !err_grant)
  else $error("output VC granted to two input ports");
  a_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n) !err_grant_owner)
  else $error("grant held for an output VC owned by another connection");
  a_mcast_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !err_mcast_part)
  else $error("multicast accepted without all of its branches");
  a_gar_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !err_gar_count)
  else $error("group adaptive request took other than one port");
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !err_two_accepts)
  else $error("two VCs of one input port accepted in one cycle");
  a_single_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !err_single_ports)
  else $error("single-mode request with other than one port");
  a_eep_no_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !err_eep_owner)
  else $error("output VC given to a new owner while it owes too many EEPs");
  a_commit_step :
  assert property (@(posedge clk) disable iff (!rst_n) !err_commit_step)
  else $error("commit count stepped by more than one or its copies differ");
  a_commit_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !err_commit_accept)
  else $error("waiting request accepted in the cycle of a commit");
  a_flush_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) !err_flush_take)
  else $error("flushed port took a lookup result or an acceptance");
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !err_flush_kept)
  else $error("flushed port kept a waiting request or a reservation");
  a_flush_no_relookup :
  assert property (@(posedge clk) disable iff (!rst_n) !err_flush_relookup)
  else $error("flushed port asked for a lookup again");
  a_abort_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) !err_abort_at_end)
  else $error("abort in the done cycle ends an output VC that the tail does not release");
  a_second_keeps_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !err_second_owner)
  else $error("close of an owed second word ends the output VC's owner");
  a_close_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !err_close_after_abort)
  else $error("sink close in the cycle after an abort changed the output VC's owner");
  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) !err_count_full)
  else $error("statistics event count full");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic cover_gar_tie;
  logic cover_mcast_down_branch;

  always_comb begin
    cover_gar_tie           = 1'b0;
    cover_mcast_down_branch = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (accept[p][v] && req_q[p][v].mode == MODE_GAR && $countones(got[p][v]) > 1) begin
          cover_gar_tie = 1'b1;
        end
        if (accept[p][v] && req_q[p][v].mode == MODE_MCAST && want[p][v] != req_q[p][v].ports) begin
          cover_mcast_down_branch = 1'b1;
        end
      end
    end
  end

  c_gar_tie :
  cover property (@(posedge clk) disable iff (!rst_n) cover_gar_tie);
  c_mcast_down_branch :
  cover property (@(posedge clk) disable iff (!rst_n) cover_mcast_down_branch);
  c_abort_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) cover_abort_at_end);
  logic [NUM_LOOKUPS-1:0] cover_res_fail;

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_res_fail
    assign cover_res_fail[k] = hdr_conn_result[k].err != LKERR_NONE;
  end

  c_lookup_port_down :
  cover property (@(posedge clk) disable iff (!rst_n) (res_doom & ~cover_res_fail) != '0);

endmodule

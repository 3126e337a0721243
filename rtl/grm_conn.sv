// ============================================================================
// grm_conn.sv : output VC ownership and connection allocator
// ============================================================================

module grm_conn
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lookup_res_t [ NUM_LOOKUPS-1:0] hdr_conn_result,
    input logic        [COMMIT_CNT_W-1:0] cfg_conn_commit_cnt,
    input logic        [MCAST_WAIT_W-1:0] cfg_conn_mcast_wait,
    input logic        [   NUM_PORTS-1:0] port_up,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_relookup,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_spill,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] ibuf_conn_spilling,

    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_conn,
    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_next,
    input  release_t   [NUM_PORTS-1:0]              xsch_conn_release_s5,
    input  conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s5,

    input close_branch_t [NUM_PORTS-1:0] tmo_conn_close,
    input src_abort_t    [NUM_PORTS-1:0] tmo_conn_abort,

    output port_events_t [NUM_PORTS-1:0] conn_stat_events
);

  localparam int unsigned WAIT_MAX    = (1 << MCAST_WAIT_W) - 1;
  localparam int unsigned BLOCK_W     = 1;
  localparam int unsigned SPILL_CNT_W = 2;
  localparam int unsigned ROUTE_CNT_W = 4;

  // Input VCs whose port or VC number has bit b set
  function automatic logic [NUM_IN_VCS-1:0] in_port_bit_mask(int b);
    logic [NUM_IN_VCS-1:0] mask;
    for (int i = 0; i < NUM_IN_VCS; i++) mask[i] = 1'((i / NUM_VCS) >> b);
    return mask;
  endfunction

  function automatic logic [NUM_IN_VCS-1:0] in_vc_bit_mask(int b);
    logic [NUM_IN_VCS-1:0] mask;
    for (int i = 0; i < NUM_IN_VCS; i++) mask[i] = 1'((i % NUM_VCS) >> b);
    return mask;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  // Input VCs
  conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0]                   cur_q;
  conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0]                   cur_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   lost_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   lost_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   counted_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   counted_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][     BLOCK_W-1:0] block_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][     BLOCK_W-1:0] block_d;
  conn_pend_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   req_q;
  conn_pend_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   req_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][MCAST_WAIT_W-1:0] wait_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][MCAST_WAIT_W-1:0] wait_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] gar_prio_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] gar_prio_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   held_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   held_d;

  // Output VCs
  ovc_owner_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   owner_q;
  ovc_owner_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   owner_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] ovc_prio_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] ovc_prio_d;

  // Reservation pointers per VN
  logic       [  NUM_VNS-1:0][NUM_PORTS-1:0]                 vn_prio_q;
  logic       [  NUM_VNS-1:0][NUM_PORTS-1:0]                 vn_prio_d;

  logic       [COMMIT_CNT_W-1:0]                             commit_cnt_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   relookup_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   spill_d;

  // ==========================================================================
  // Lookup results per input VC
  // ==========================================================================
  logic                                     commit_event;
  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] result_valid;
  lookup_res_t [NUM_PORTS-1:0][NUM_VCS-1:0] result;

  // Requests still waiting at a commit were looked up with the old tables
  assign commit_event = cfg_conn_commit_cnt != commit_cnt_q;

  always_comb begin
    logic [NUM_LOOKUPS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] hit;
    for (int k = 0; k < NUM_LOOKUPS; k++) begin
      hit[k] = '0;
      hit[k][hdr_conn_result[k].in_port][hdr_conn_result[k].in_vc] = hdr_conn_result[k].valid;
    end
    result_valid = hit[0] | hit[1];
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        result[p][v] = hit[1][p][v] ? hdr_conn_result[1] : hdr_conn_result[0];
      end
    end
  end

  // ==========================================================================
  // Requests presented to the grant stage (s3)
  // ==========================================================================
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                pending;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                result_stale;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                result_busy;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                result_fail;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                result_take;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                act_valid;
  conn_pend_t [NUM_PORTS-1:0][NUM_VCS-1:0]                act;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] want;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                dead;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                live;
  ovc_set_t   [NUM_PORTS-1:0][NUM_VCS-1:0]                ask_s3;
  ovc_set_t   [NUM_PORTS-1:0][NUM_VCS-1:0]                rsv_s3;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        pending[p][v]      = req_q[p][v].valid && !req_q[p][v].granted && !req_q[p][v].doomed;
        result_stale[p][v] = result[p][v].commit_tag != cfg_conn_commit_cnt;
        result_busy[p][v]  = req_q[p][v].valid;
        result_fail[p][v]  = result[p][v].err != LKERR_NONE;
        result_take[p][v]  = result_valid[p][v] && !result_stale[p][v] &&
                             !result_busy[p][v] && !result_fail[p][v];

        if (pending[p][v]) begin
          act[p][v] = req_q[p][v];
        end else begin
          act[p][v]          = '0;
          act[p][v].valid    = 1'b1;
          act[p][v].mode     = result[p][v].mode;
          act[p][v].ports    = result[p][v].ports;
          act[p][v].out_vc   = result[p][v].out_vc;
          act[p][v].del_mask = result[p][v].del_mask;
          act[p][v].vn       = result[p][v].vn;
        end
        act_valid[p][v] = (pending[p][v] && !commit_event) || result_take[p][v];

        // A single branch to a down port is spilled, a multicast drops its
        // down branches and group adaptive routing skips down ports
        unique case (act[p][v].mode)
          MODE_SINGLE: begin
            want[p][v] = act[p][v].ports;
            dead[p][v] = act[p][v].ports == '0 || (act[p][v].ports & ~port_up) != '0;
          end
          MODE_MCAST, MODE_GAR: begin
            want[p][v] = act[p][v].ports & port_up;
            dead[p][v] = (act[p][v].ports & port_up) == '0;
          end
          default: begin
            want[p][v] = '0;
            dead[p][v] = 1'b1;
          end
        endcase
        live[p][v]   = act_valid[p][v] && !dead[p][v];
        ask_s3[p][v] = live[p][v] ? ovc_decode(want[p][v], act[p][v].out_vc) : '0;
        rsv_s3[p][v] = held_q[p][v] ? ask_s3[p][v] : '0;
      end
    end
  end

  // The same condition for a waiting request alone, taken from the register
  // and not through the result mux, for the shorter accept and award paths
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] pend_live;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic pend_dead;
        unique case (req_q[p][v].mode)
          MODE_SINGLE: pend_dead = req_q[p][v].ports == '0 || (req_q[p][v].ports & ~port_up) != '0;
          MODE_MCAST, MODE_GAR: pend_dead = (req_q[p][v].ports & port_up) == '0;
          default: pend_dead = 1'b1;
        endcase
        pend_live[p][v] = pending[p][v] && !commit_event && !pend_dead;
      end
    end
  end

  // ==========================================================================
  // Grant stage
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_s4;

  grm_conn_grant u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .conn_ask_s3  (ask_s3),
      .conn_rsv_s3  (rsv_s3),
      .ovc_owner    (owner_q),
      .ovc_prio     (ovc_prio_q),
      .conn_grant_s4(grant_s4)
  );

  // ==========================================================================
  // Acceptance (s4)
  // ==========================================================================
  // A grant counts only while its output VC is still free, or still held by
  // the asking input VC alone, because the grant stage did not see the
  // acceptances of the cycle before
  ovc_set_t                                             ovc_free;
  ovc_set_t [NUM_PORTS-1:0]                             owner_port_set;
  ovc_set_t [  NUM_VCS-1:0]                             owner_vc_set;
  ovc_set_t [NUM_PORTS-1:0]                             grant_set;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] got;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] gar_pick;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] take;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]                accept;
  ovc_set_t [NUM_PORTS-1:0][NUM_VCS-1:0]                take_set;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        ovc_free[q][w] = !owner_q[q][w].valid;
        for (int p = 0; p < NUM_PORTS; p++) begin
          grant_set[p][q][w]      = grant_s4[q][w][p];
          owner_port_set[p][q][w] = owner_q[q][w].valid && !owner_q[q][w].shared &&
                                    owner_q[q][w].port == PORT_W'(p);
        end
        for (int v = 0; v < NUM_VCS; v++) begin
          owner_vc_set[v][q][w] = owner_q[q][w].vc == VC_W'(v);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        got[p][v] = ovc_ports(ask_s3[p][v] & grant_set[p] &
                              (ovc_free | (owner_port_set[p] & owner_vc_set[v])));
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gar_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_gar
      grm_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .req (got[p][v]),
          .prio(gar_prio_q[p][v]),
          .gnt (gar_pick[p][v])
      );
    end
  end

  // Only a request that was pending in the cycle before can hold a grant
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic asked;
        asked = pend_live[p][v];
        unique case (act[p][v].mode)
          MODE_GAR: begin
            take[p][v]   = gar_pick[p][v];
            accept[p][v] = asked && got[p][v] != '0;
          end
          MODE_MCAST: begin
            take[p][v]   = want[p][v];
            accept[p][v] = asked && got[p][v] == want[p][v];
          end
          default: begin
            take[p][v]   = want[p][v];
            accept[p][v] = asked && got[p][v] != '0;
          end
        endcase
        take_set[p][v] = accept[p][v] ? ask_s3[p][v] & ovc_expand(take[p][v]) : '0;
      end
    end
  end

  // ==========================================================================
  // Reservations, one per VN
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  NUM_VNS-1:0] elig_vn;
  logic [NUM_PORTS-1:0][  NUM_VNS-1:0]              port_vn_ask;
  logic [  NUM_VNS-1:0]                             vn_busy;
  logic [  NUM_VNS-1:0][NUM_PORTS-1:0]              vn_ask;
  logic [  NUM_VNS-1:0][NUM_PORTS-1:0]              vn_gnt;
  logic [NUM_PORTS-1:0][  NUM_VNS-1:0]              port_vn_gnt;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                rsv_award;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0][  NUM_VNS-1:0] held_vn;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        eligible[p][v] = pend_live[p][v] && req_q[p][v].mode == MODE_MCAST &&
                         !held_q[p][v] && wait_q[p][v] >= cfg_conn_mcast_wait;
        elig_vn[p][v]  = eligible[p][v] ? NUM_VNS'(1) << req_q[p][v].vn : '0;
        held_vn[p][v]  = held_q[p][v] ? NUM_VNS'(1) << req_q[p][v].vn : '0;
      end
    end
  end

  // Wide ORs are written as reductions so that they form trees
  for (genvar n = 0; n < NUM_VNS; n++) begin : g_vn
    logic [NUM_IN_VCS-1:0] held_by_in;

    for (genvar i = 0; i < NUM_IN_VCS; i++) begin : g_held
      assign held_by_in[i] = held_vn[i/NUM_VCS][i%NUM_VCS][n];
    end
    assign vn_busy[n] = |held_by_in;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      logic [NUM_VCS-1:0] ask_by_vc;
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign ask_by_vc[v] = elig_vn[p][v][n];
      end
      assign port_vn_ask[p][n] = |ask_by_vc;
      assign vn_ask[n][p]      = port_vn_ask[p][n] && !vn_busy[n];
      assign port_vn_gnt[p][n] = vn_gnt[n][p];
    end

    grm_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .req (vn_ask[n]),
        .prio(vn_prio_q[n]),
        .gnt (vn_gnt[n])
    );

    assign vn_prio_d[n] = (vn_ask[n] != '0) ? port_prio_after(vn_gnt[n]) : vn_prio_q[n];
  end

  // The VN map keeps one VC per VN on a port, but a port's grant still goes
  // to its lowest VC alone, so a VN never holds two reservations
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_VNS-1:0] vn_seen;
      vn_seen = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        rsv_award[p][v] = (elig_vn[p][v] & port_vn_gnt[p] & ~vn_seen) != '0;
        vn_seen         = vn_seen | elig_vn[p][v];
      end
    end
  end

  // ==========================================================================
  // Output VC state
  // ==========================================================================
  ovc_set_t                              cur_set      [NUM_PORTS][NUM_VCS];
  ovc_set_t                              release_set;
  ovc_set_t                              close_set;
  ovc_set_t                              down_set;
  ovc_set_t                              abort_set;
  ovc_set_t                              end_set;
  ovc_set_t                              taken;
  ovc_set_t [   PORT_W-1:0]              new_port_bits;
  ovc_set_t [     VC_W-1:0]              new_vc_bits;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0] abort_hit;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      release_set[q] = xsch_conn_release_s5[q].valid ?
                       NUM_VCS'(1) << xsch_conn_release_s5[q].out_vc : '0;
      close_set[q]   = tmo_conn_close[q].valid ? NUM_VCS'(1) << tmo_conn_close[q].out_vc : '0;
      down_set[q]    = port_up[q] ? '0 : '1;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        cur_set[p][v]   = cur_q[p][v].valid ? ovc_decode(cur_q[p][v].branches, cur_q[p][v].out_vc) : '0;
        abort_hit[p][v] = tmo_conn_abort[p].valid && tmo_conn_abort[p].vc == VC_W'(v) &&
                          cur_q[p][v].valid;
      end
    end
  end

  // Acceptances and aborts gathered per output VC. The input VC index i
  // stands for port i / NUM_VCS and VC i % NUM_VCS.
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_gather_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_gather
      logic [NUM_IN_VCS-1:0] take_by_in;
      logic [NUM_IN_VCS-1:0] abort_by_in;

      for (genvar i = 0; i < NUM_IN_VCS; i++) begin : g_in
        assign take_by_in[i]  = take_set[i/NUM_VCS][i%NUM_VCS][q][w];
        assign abort_by_in[i] = abort_hit[i/NUM_VCS][i%NUM_VCS] &&
                                cur_set[i/NUM_VCS][i%NUM_VCS][q][w];
      end

      assign taken[q][w]     = |take_by_in;
      assign abort_set[q][w] = |abort_by_in;

      for (genvar b = 0; b < PORT_W; b++) begin : g_port_bit
        assign new_port_bits[b][q][w] = |(take_by_in & in_port_bit_mask(b));
      end
      for (genvar b = 0; b < VC_W; b++) begin : g_vc_bit
        assign new_vc_bits[b][q][w] = |(take_by_in & in_vc_bit_mask(b));
      end
    end
  end

  // A tail release, a sink-stall close or a source abort ends the current
  // use of an output VC, and a port going down ends every use
  assign end_set = release_set | close_set | abort_set;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        owner_d[q][w]    = owner_q[q][w];
        ovc_prio_d[q][w] = ovc_prio_q[q][w];
        if (taken[q][w]) begin
          owner_d[q][w].valid  = 1'b1;
          owner_d[q][w].shared = owner_q[q][w].valid && !end_set[q][w];
          for (int b = 0; b < PORT_W; b++) begin
            owner_d[q][w].port[b] = new_port_bits[b][q][w];
          end
          for (int b = 0; b < VC_W; b++) begin
            owner_d[q][w].vc[b] = new_vc_bits[b][q][w];
          end
          ovc_prio_d[q][w] = port_prio_after(grant_s4[q][w]);
        end else if (down_set[q][w]) begin
          owner_d[q][w] = '0;
        end else if (end_set[q][w]) begin
          if (owner_q[q][w].shared) begin
            owner_d[q][w].shared = 1'b0;
          end else begin
            owner_d[q][w] = '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Input VC state
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] spill_event;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] route_event;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic                 done;
        logic                 blocked;
        logic                 cur_open;
        logic                 cur_empty;
        logic [NUM_PORTS-1:0] cur_end;
        logic [NUM_PORTS-1:0] cur_cut;
        logic [NUM_PORTS-1:0] cur_left;
        logic                 cur_lost;
        logic                 cur_spill;
        logic                 next_valid;
        logic [NUM_PORTS-1:0] next_cut;
        logic                 promote;
        logic                 to_cur;
        logic                 fail;
        logic                 doom;
        logic                 drop;
        logic                 spill_now;
        conn_t                new_conn;
        conn_t                next_conn;

        done     = xsch_conn_done_s5[p].valid && xsch_conn_done_s5[p].vc == VC_W'(v);
        blocked  = block_q[p][v] != '0 || ibuf_conn_spilling[p][v];
        cur_open = cur_q[p][v].valid && !done;

        // Branches of the current packet that end or are cut
        cur_end  = ovc_ports(cur_set[p][v] & (release_set | close_set));
        cur_cut  = ovc_ports(cur_set[p][v] & (close_set | down_set)) |
                   (abort_hit[p][v] ? cur_q[p][v].branches : '0);
        cur_left = cur_q[p][v].branches & ~cur_end & ~cur_cut;
        cur_lost = lost_q[p][v] || cur_cut != '0;

        // A packet that lost every branch spills its remaining words
        cur_spill = cur_open && cur_lost && cur_left == '0;
        cur_empty = !cur_open && !blocked;

        next_valid = req_q[p][v].valid && req_q[p][v].granted;
        next_cut   = next_valid ? req_q[p][v].branches & ~port_up : '0;
        promote    = cur_empty && next_valid;
        to_cur     = cur_empty && accept[p][v];

        // Lookup failures and dead requests are spilled once the current
        // packet has ended, so the spill does not reach the current packet
        fail = result_valid[p][v] && !result_stale[p][v] && !result_busy[p][v] &&
               result_fail[p][v];
        drop = pending[p][v] && dead[p][v] && !commit_event;
        doom = fail || (result_take[p][v] && dead[p][v]) || drop;
        spill_now = cur_spill || (cur_empty && !next_valid &&
                                  (doom || (req_q[p][v].valid && req_q[p][v].doomed)));

        new_conn.valid    = 1'b1;
        new_conn.mcast    = act[p][v].mode == MODE_MCAST;
        new_conn.branches = take[p][v];
        new_conn.out_vc   = act[p][v].out_vc;
        new_conn.del_mask = act[p][v].del_mask;

        next_conn.valid    = 1'b1;
        next_conn.mcast    = req_q[p][v].mode == MODE_MCAST;
        next_conn.branches = req_q[p][v].branches & ~next_cut;
        next_conn.out_vc   = req_q[p][v].out_vc;
        next_conn.del_mask = req_q[p][v].del_mask;

        // Current connection
        cur_d[p][v]     = cur_q[p][v];
        lost_d[p][v]    = cur_lost;
        counted_d[p][v] = counted_q[p][v] || cur_cut != '0;
        if (cur_spill) begin
          cur_d[p][v]     = '0;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else if (promote) begin
          cur_d[p][v]     = next_conn;
          lost_d[p][v]    = req_q[p][v].lost || next_cut != '0;
          counted_d[p][v] = lost_d[p][v];
        end else if (to_cur) begin
          cur_d[p][v]     = new_conn;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else if (!cur_open) begin
          cur_d[p][v]     = '0;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else begin
          cur_d[p][v].branches = cur_left;
        end

        // Waiting, prepared or doomed next packet
        req_d[p][v] = req_q[p][v];
        if (promote) begin
          req_d[p][v] = '0;
        end else if (accept[p][v]) begin
          if (to_cur) begin
            req_d[p][v] = '0;
          end else begin
            req_d[p][v].granted  = 1'b1;
            req_d[p][v].branches = take[p][v];
          end
        end else if (spill_now && !cur_spill) begin
          req_d[p][v] = '0;
        end else if (doom) begin
          req_d[p][v]        = '0;
          req_d[p][v].valid  = 1'b1;
          req_d[p][v].doomed = 1'b1;
        end else if (result_take[p][v]) begin
          req_d[p][v] = act[p][v];
        end else if (pending[p][v] && commit_event) begin
          req_d[p][v] = '0;
        end else if (next_valid) begin
          req_d[p][v].branches = req_q[p][v].branches & ~next_cut;
          req_d[p][v].lost     = req_q[p][v].lost || next_cut != '0;
        end

        // Spill wait: the buffer shows the spill from the second cycle after
        // the request, and the rest of the packet must not be matched
        if (spill_now) begin
          block_d[p][v] = BLOCK_W'(1);
        end else if (block_q[p][v] != '0) begin
          block_d[p][v] = block_q[p][v] - BLOCK_W'(1);
        end else begin
          block_d[p][v] = '0;
        end

        // Multicast wait count and reservation
        if (result_take[p][v]) begin
          wait_d[p][v] = '0;
        end else if (pending[p][v] && req_q[p][v].mode == MODE_MCAST &&
                     wait_q[p][v] != MCAST_WAIT_W'(WAIT_MAX)) begin
          wait_d[p][v] = wait_q[p][v] + MCAST_WAIT_W'(1);
        end else begin
          wait_d[p][v] = wait_q[p][v];
        end

        held_d[p][v] = (held_q[p][v] || rsv_award[p][v]) && pend_live[p][v] &&
                       !accept[p][v] && (req_q[p][v].ports & ~port_up) == '0;

        gar_prio_d[p][v] = gar_prio_q[p][v];
        if (accept[p][v] && act[p][v].mode == MODE_GAR) begin
          gar_prio_d[p][v] = port_prio_after(gar_pick[p][v]);
        end

        relookup_d[p][v] = (result_valid[p][v] && (result_stale[p][v] || result_busy[p][v])) ||
                           (pending[p][v] && commit_event);
        spill_d[p][v]    = spill_now;

        // A packet counts once as spilled, at its lookup or at its first
        // lost branch
        route_event[p][v] = fail;
        spill_event[p][v] = doom || (cur_open && !counted_q[p][v] && cur_cut != '0) ||
                            (promote && (req_q[p][v].lost || next_cut != '0));
      end
    end
  end

  // ==========================================================================
  // Statistics events
  // ==========================================================================
  // Several VCs of a port can spill in one cycle, and both lookups can fail
  // on one port, so events wait in small counts and leave one per cycle
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SPILL_CNT_W-1:0] spill_cnt_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][SPILL_CNT_W-1:0] spill_cnt_d;
  logic [NUM_PORTS-1:0][    NUM_VCS-1:0]              spill_wait;
  logic [NUM_PORTS-1:0][    NUM_VCS-1:0]              spill_pick;
  logic [NUM_PORTS-1:0][    NUM_VCS-1:0]              spill_prio_q;
  logic [NUM_PORTS-1:0][    NUM_VCS-1:0]              spill_prio_d;
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0]              route_cnt_q;
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0]              route_cnt_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign spill_wait[p][v] = spill_cnt_q[p][v] != '0;
    end

    grm_rr_arb #(
        .N(NUM_VCS)
    ) u_arb (
        .req (spill_wait[p]),
        .prio(spill_prio_q[p]),
        .gnt (spill_pick[p])
    );

    always_comb begin
      logic [1:0] route_new;

      route_new = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        spill_cnt_d[p][v] = spill_cnt_q[p][v] + SPILL_CNT_W'(spill_event[p][v]) -
                            SPILL_CNT_W'(spill_pick[p][v]);
        route_new = route_new + 2'(route_event[p][v]);
      end
      route_cnt_d[p]  = route_cnt_q[p] + ROUTE_CNT_W'(route_new) -
                        ROUTE_CNT_W'(route_cnt_q[p] != '0);
      spill_prio_d[p] = (spill_wait[p] != '0) ? vc_prio_after(spill_pick[p]) : spill_prio_q[p];

      conn_stat_events[p]           = '0;
      conn_stat_events[p].spill     = spill_wait[p] != '0;
      conn_stat_events[p].err_route = route_cnt_q[p] != '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (spill_pick[p][v]) conn_stat_events[p].spill_vc = VC_W'(v);
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q              <= '0;
      lost_q             <= '0;
      counted_q          <= '0;
      block_q            <= '0;
      req_q              <= '0;
      wait_q             <= '0;
      gar_prio_q         <= '0;
      held_q             <= '0;
      owner_q            <= '0;
      ovc_prio_q         <= '0;
      vn_prio_q          <= '0;
      spill_cnt_q        <= '0;
      spill_prio_q       <= '0;
      route_cnt_q        <= '0;
      commit_cnt_q       <= '0;
      conn_ibuf_relookup <= '0;
      conn_ibuf_spill    <= '0;
    end else begin
      cur_q              <= cur_d;
      lost_q             <= lost_d;
      counted_q          <= counted_d;
      block_q            <= block_d;
      req_q              <= req_d;
      wait_q             <= wait_d;
      gar_prio_q         <= gar_prio_d;
      held_q             <= held_d;
      owner_q            <= owner_d;
      ovc_prio_q         <= ovc_prio_d;
      vn_prio_q          <= vn_prio_d;
      spill_cnt_q        <= spill_cnt_d;
      spill_prio_q       <= spill_prio_d;
      route_cnt_q        <= route_cnt_d;
      commit_cnt_q       <= cfg_conn_commit_cnt;
      conn_ibuf_relookup <= relookup_d;
      conn_ibuf_spill    <= spill_d;
    end
  end

  // ==========================================================================
  // Connections to the matcher
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_xsch_conn[p][v] = cur_q[p][v];
        conn_xsch_next[p][v] = '0;
        if (req_q[p][v].valid && req_q[p][v].granted) begin
          conn_xsch_next[p][v].valid    = 1'b1;
          conn_xsch_next[p][v].mcast    = req_q[p][v].mode == MODE_MCAST;
          conn_xsch_next[p][v].branches = req_q[p][v].branches;
          conn_xsch_next[p][v].out_vc   = req_q[p][v].out_vc;
          conn_xsch_next[p][v].del_mask = req_q[p][v].del_mask;
        end
      end
    end
  end

endmodule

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

    input vn_inv_entry_t [NUM_PORTS-1:0][NUM_VNS-1:0] cfg_conn_vn_inv,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_relookup,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_spill,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] ibuf_conn_spilling,

    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_conn,
    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_next,
    input  release_t   [NUM_PORTS-1:0]              xsch_conn_release_s5,
    input  conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s5,

    input close_branch_t [NUM_PORTS-1:0] tmo_conn_close,
    input src_abort_t    [NUM_PORTS-1:0] tmo_conn_abort,

    output logic         [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_cut,
    output port_events_t [NUM_PORTS-1:0]              conn_stat_events
);

  localparam int unsigned WAIT_MAX    = (1 << MCAST_WAIT_W) - 1;
  localparam int unsigned BLOCK_W     = 1;
  localparam int unsigned ROUTE_CNT_W = 4;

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

  // Input ports
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   acc_prio_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   acc_prio_d;

  // Output VCs
  ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   owner_q;
  ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   owner_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] ovc_prio_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] ovc_prio_d;

  logic       [COMMIT_CNT_W-1:0]                             commit_cnt_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   relookup_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   spill_d;

  // Requests still waiting at a commit were looked up with the old tables
  logic commit_event;

  assign commit_event = cfg_conn_commit_cnt != commit_cnt_q;

  // ==========================================================================
  // Lookup results
  // ==========================================================================
  // Each result is judged once and then steered to its input VC
  logic [NUM_LOOKUPS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] res_hit;
  logic [NUM_LOOKUPS-1:0]                             res_take;
  logic [NUM_LOOKUPS-1:0]                             res_live;
  logic [NUM_LOOKUPS-1:0]                             res_doom;
  logic [NUM_LOOKUPS-1:0]                             res_redo;
  logic [NUM_LOOKUPS-1:0][NUM_PORTS-1:0]              res_want;
  ovc_set_t [NUM_LOOKUPS-1:0]                         res_ask;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_req_vc
      assign req_valid[p][v] = req_q[p][v].valid;
    end
  end

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_result
    // verilator lint_off UNUSEDSIGNAL
    lookup_res_t res;
    // verilator lint_on UNUSEDSIGNAL
    logic        stale;
    logic        busy;
    logic        ok;
    logic        failed;
    logic        dead;

    assign res = hdr_conn_result[k];

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hit_port
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_hit_vc
        assign res_hit[k][p][v] = res.valid && res.in_port == PORT_W'(p) &&
                                  res.in_vc == VC_W'(v);
      end
    end

    assign stale  = res.commit_tag != cfg_conn_commit_cnt;
    assign busy   = (res_hit[k] & req_valid) != '0;
    assign ok     = res.valid && !stale && !busy;
    assign failed = res.err != LKERR_NONE;
    assign dead   = route_dead(res.mode, res.ports, port_up);

    assign res_want[k] = route_want(res.mode, res.ports, port_up);
    assign res_take[k] = ok && !failed;
    assign res_live[k] = ok && !failed && !dead;
    assign res_doom[k] = ok && (failed || dead);
    assign res_redo[k] = res.valid && (stale || busy);
    assign res_ask[k]  = res_live[k] ? ovc_decode(res_want[k], res.out_vc) : '0;
  end

  // ==========================================================================
  // Waiting requests (s3)
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pending;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_live;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_drop;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] want;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] asking;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic dead;
        dead            = route_dead(req_q[p][v].mode, req_q[p][v].ports, port_up);
        pending[p][v]   = req_q[p][v].valid && !req_q[p][v].granted && !req_q[p][v].doomed;
        pend_live[p][v] = pending[p][v] && !commit_event && !dead;
        pend_drop[p][v] = pending[p][v] && !commit_event && dead;
        want[p][v]      = route_want(req_q[p][v].mode, req_q[p][v].ports, port_up);
        asking[p][v]    = pend_live[p][v] ? want[p][v] : '0;
      end
    end
  end

  // Requests gathered per input port and output VC. The VN map gives a VN at
  // most one VC per port, so at most one VC of a port asks for an output VC.
  ovc_set_t [NUM_PORTS-1:0] port_ask;
  ovc_set_t [NUM_PORTS-1:0] port_rsv;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ask_port
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ask_out
      for (genvar w = 0; w < NUM_VCS; w++) begin : g_ask
        logic [NUM_VCS-1:0]     ask_by_vc;
        logic [NUM_LOOKUPS-1:0] ask_by_res;
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          assign ask_by_vc[v] = asking[p][v][q] && req_q[p][v].out_vc[q] == VC_W'(w);
        end
        for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_res
          assign ask_by_res[k] = res_ask[k][q][w] &&
                                 hdr_conn_result[k].in_port == PORT_W'(p);
        end
        assign port_ask[p][q][w] = |ask_by_vc || |ask_by_res;
        assign port_rsv[p][q][w] = |(ask_by_vc & held_q[p]);
      end
    end
  end

  // ==========================================================================
  // Grant stage
  // ==========================================================================
  ovc_set_t                                             hand_s3;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_s4;

  grm_conn_grant u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_ask_s3  (port_ask),
      .port_rsv_s3  (port_rsv),
      .ovc_state    (owner_q),
      .ovc_prio     (ovc_prio_q),
      .conn_hand_s3 (hand_s3),
      .conn_grant_s4(grant_s4)
  );

  // ==========================================================================
  // Hand-over at the lookup result
  // ==========================================================================
  // A result whose output VCs are all held by its own input VC, with no other
  // input asking, takes them in the cycle it arrives. The matcher can then
  // start the packet right after its predecessor's tail, which the grant and
  // accept stages would make a cycle late. Group adaptive results go through
  // both stages, because a free port may come first after their pointer.
  logic [NUM_LOOKUPS-1:0] res_pass;
  ovc_set_t [NUM_LOOKUPS-1:0] pass_set;

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_pass
    logic [NUM_PORTS-1:0] own;
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_own
      assign own[q] = hand_s3[q][hdr_conn_result[k].out_vc[q]];
    end
    assign res_pass[k] = res_live[k] && hdr_conn_result[k].mode != MODE_GAR &&
                         (res_want[k] & ~own) == '0;
    assign pass_set[k] = res_pass[k] ? res_ask[k] : '0;
  end

  // ==========================================================================
  // Acceptance (s4)
  // ==========================================================================
  // A grant counts only while its output VC is still free, or still held
  // alone by the asking port's VC, because the grant stage did not see the
  // acceptances of the cycle before
  ovc_set_t [NUM_PORTS-1:0]                             grant_ok;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] got;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]                ready;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        logic handable;
        handable = owner_q[q][w].valid && !owner_q[q][w].shared && owner_q[q][w].fresh;
        for (int p = 0; p < NUM_PORTS; p++) begin
          grant_ok[p][q][w] = grant_s4[q][w][p] &&
                              (!owner_q[q][w].valid ||
                               (handable && owner_q[q][w].port == PORT_W'(p)));
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          got[p][v][q] = asking[p][v][q] && grant_ok[p][q][req_q[p][v].out_vc[q]];
        end
        unique case (req_q[p][v].mode)
          MODE_MCAST: ready[p][v] = pend_live[p][v] && got[p][v] == want[p][v];
          default:    ready[p][v] = pend_live[p][v] && got[p][v] != '0;
        endcase
      end
    end
  end

  // One VC of a port accepts per cycle, a reservation holder first and the
  // others in turn
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                accept;
  logic [NUM_PORTS-1:0]                             acc_any;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]              acc_take;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]              acc_gar_pick;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][VC_W-1:0]    acc_out_vc;
  logic [NUM_PORTS-1:0]                             acc_gar;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_acc
    logic [NUM_VCS-1:0]   held_ready;
    logic [NUM_VCS-1:0]   held_pick;
    logic [NUM_VCS-1:0]   rr_pick;
    logic [NUM_PORTS-1:0] sel_got;
    logic [NUM_PORTS-1:0] sel_want;
    logic [NUM_PORTS-1:0] sel_prio;

    assign held_ready = ready[p] & held_q[p];
    assign held_pick  = held_ready & (~held_ready + NUM_VCS'(1));

    grm_rr_arb #(
        .N(NUM_VCS)
    ) u_arb (
        .req (ready[p]),
        .prio(acc_prio_q[p]),
        .gnt (rr_pick)
    );

    assign accept[p]  = (held_ready != '0) ? held_pick : rr_pick;
    assign acc_any[p] = ready[p] != '0;

    always_comb begin
      sel_got       = '0;
      sel_want      = '0;
      sel_prio      = '0;
      acc_out_vc[p] = '0;
      acc_gar[p]    = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        sel_got       = sel_got | ({NUM_PORTS{accept[p][v]}} & got[p][v]);
        sel_want      = sel_want | ({NUM_PORTS{accept[p][v]}} & want[p][v]);
        sel_prio      = sel_prio | ({NUM_PORTS{accept[p][v]}} & gar_prio_q[p][v]);
        acc_out_vc[p] = acc_out_vc[p] | ({NUM_PORTS * VC_W{accept[p][v]}} & req_q[p][v].out_vc);
        acc_gar[p]    = acc_gar[p] | (accept[p][v] && req_q[p][v].mode == MODE_GAR);
      end
    end

    grm_rr_arb #(
        .N(NUM_PORTS)
    ) u_gar (
        .req (sel_got),
        .prio(sel_prio),
        .gnt (acc_gar_pick[p])
    );

    assign acc_take[p]   = acc_gar[p] ? acc_gar_pick[p] : sel_want;
    assign acc_prio_d[p] = acc_any[p] ? vc_prio_after(accept[p]) : acc_prio_q[p];
  end

  // ==========================================================================
  // Reservations, one per VN
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][VN_W-1:0] req_vn;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           rsv_award;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           held_live;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        eligible[p][v] = pend_live[p][v] && req_q[p][v].mode == MODE_MCAST && !held_q[p][v] &&
                         (req_q[p][v].ports & ~port_up) == '0 &&
                         wait_q[p][v] >= cfg_conn_mcast_wait;
        req_vn[p][v]   = req_q[p][v].vn;
        held_live[p][v] = held_q[p][v] && !commit_event;
      end
    end
  end

  grm_conn_rsv u_rsv (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_conn_vn_inv(cfg_conn_vn_inv),
      .conn_eligible  (eligible),
      .conn_held      (held_live),
      .conn_vn        (req_vn),
      .rsv_award      (rsv_award)
  );

  // ==========================================================================
  // Output VC state
  // ==========================================================================
  ovc_set_t                 release_set;
  ovc_set_t                 close_set;
  ovc_set_t                 abort_set;
  ovc_set_t                 end_set;
  ovc_set_t [NUM_PORTS-1:0] take_by_port;
  ovc_set_t [NUM_PORTS-1:0] abort_by_port;
  ovc_set_t                 taken;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      release_set[q] = xsch_conn_release_s5[q].valid ? vc_onehot(xsch_conn_release_s5[q].out_vc) :
                       '0;
      close_set[q]   = tmo_conn_close[q].valid ? vc_onehot(tmo_conn_close[q].out_vc) : '0;
    end

    // An aborted input VC ends every branch of its current packet
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic                           aborted;
      logic [NUM_PORTS-1:0]           aborted_branches;
      logic [NUM_PORTS-1:0][VC_W-1:0] aborted_out_vc;
      aborted          = tmo_conn_abort[p].valid && cur_q[p][tmo_conn_abort[p].vc].valid;
      aborted_branches = cur_q[p][tmo_conn_abort[p].vc].branches;
      aborted_out_vc   = cur_q[p][tmo_conn_abort[p].vc].out_vc;
      abort_by_port[p] = aborted ? ovc_decode(aborted_branches, aborted_out_vc) : '0;
      take_by_port[p]  = acc_any[p] ? ovc_decode(acc_take[p], acc_out_vc[p]) : '0;
      for (int k = 0; k < NUM_LOOKUPS; k++) begin
        take_by_port[p] |= {NUM_PORTS * NUM_VCS{hdr_conn_result[k].in_port == PORT_W'(p)}} &
                           pass_set[k];
      end
    end

    abort_set = '0;
    taken     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      abort_set = abort_set | abort_by_port[p];
      taken     = taken | take_by_port[p];
    end
  end

  // A tail release, a sink-stall close or a source abort ends the current
  // use of an output VC, and a port going down ends every use
  assign end_set = release_set | close_set | abort_set;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        logic [NUM_PORTS-1:0] taker;
        for (int p = 0; p < NUM_PORTS; p++) taker[p] = take_by_port[p][q][w];

        owner_d[q][w]    = owner_q[q][w];
        ovc_prio_d[q][w] = ovc_prio_q[q][w];
        if (commit_event) owner_d[q][w].fresh = 1'b0;
        if (taken[q][w]) begin
          owner_d[q][w].valid  = 1'b1;
          owner_d[q][w].shared = owner_q[q][w].valid && !end_set[q][w];
          owner_d[q][w].fresh  = 1'b1;
          owner_d[q][w].port   = '0;
          for (int p = 0; p < NUM_PORTS; p++) begin
            owner_d[q][w].port |= {PORT_W{taker[p]}} & PORT_W'(p);
          end
          ovc_prio_d[q][w] = port_prio_after(taker);
        end else if (!port_up[q]) begin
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
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] cut_d;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] route_event;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        // verilator lint_off UNUSEDSIGNAL
        lookup_res_t          res;
        // verilator lint_on UNUSEDSIGNAL
        logic                 take_now;
        logic                 pass_now;
        logic [NUM_PORTS-1:0] pass_want;
        logic                 res_doomed;
        logic                 done;
        logic                 blocked;
        logic                 cur_open;
        logic                 cur_empty;
        logic [NUM_PORTS-1:0] cur_end;
        logic [NUM_PORTS-1:0] cur_cut;
        logic [NUM_PORTS-1:0] cur_left;
        logic                 cur_lost;
        logic                 cur_spill;
        logic                 abort_hit;
        logic                 next_valid;
        logic [NUM_PORTS-1:0] next_cut;
        logic                 promote;
        logic                 to_cur;
        logic                 doom;
        logic                 spill_now;
        conn_t                new_conn;
        conn_t                next_conn;

        res        = res_hit[1][p][v] ? hdr_conn_result[1] : hdr_conn_result[0];
        take_now   = (res_hit[0][p][v] && res_take[0]) || (res_hit[1][p][v] && res_take[1]);
        res_doomed = (res_hit[0][p][v] && res_doom[0]) || (res_hit[1][p][v] && res_doom[1]);
        pass_now   = (res_hit[0][p][v] && res_pass[0]) || (res_hit[1][p][v] && res_pass[1]);
        pass_want  = res_hit[1][p][v] ? res_want[1] : res_want[0];

        done      = xsch_conn_done_s5[p].valid && xsch_conn_done_s5[p].vc == VC_W'(v);
        blocked   = block_q[p][v] != '0 || ibuf_conn_spilling[p][v];
        cur_open  = cur_q[p][v].valid && !done;
        abort_hit = tmo_conn_abort[p].valid && tmo_conn_abort[p].vc == VC_W'(v) &&
                    cur_q[p][v].valid;

        // Branches of the current packet that end or are cut
        for (int q = 0; q < NUM_PORTS; q++) begin
          logic on_q;
          on_q       = cur_q[p][v].valid && cur_q[p][v].branches[q];
          cur_end[q] = on_q && (release_set[q][cur_q[p][v].out_vc[q]] ||
                                close_set[q][cur_q[p][v].out_vc[q]]);
          cur_cut[q] = on_q && (close_set[q][cur_q[p][v].out_vc[q]] || !port_up[q]);
        end
        cur_cut  = cur_cut | (abort_hit ? cur_q[p][v].branches : '0);
        cur_left = cur_q[p][v].branches & ~cur_end & ~cur_cut;
        cur_lost = lost_q[p][v] || cur_cut != '0;

        // A packet that lost every branch spills its remaining words
        cur_spill = cur_open && cur_lost && cur_left == '0;
        cur_empty = !cur_open && !blocked;

        next_valid = req_q[p][v].valid && req_q[p][v].granted;
        next_cut   = next_valid ? req_q[p][v].branches & ~port_up : '0;
        promote    = cur_empty && next_valid;
        to_cur     = cur_empty && (accept[p][v] || pass_now);

        // Lookup failures and dead requests are spilled once the current
        // packet has ended, so the spill does not reach the current packet
        doom      = res_doomed || pend_drop[p][v];
        spill_now = cur_spill || (cur_empty && !next_valid &&
                                  (doom || (req_q[p][v].valid && req_q[p][v].doomed)));

        new_conn.valid = 1'b1;
        if (pass_now) begin
          new_conn.mcast    = res.mode == MODE_MCAST;
          new_conn.branches = pass_want;
          new_conn.out_vc   = res.out_vc;
          new_conn.del_mask = res.del_mask;
        end else begin
          new_conn.mcast    = req_q[p][v].mode == MODE_MCAST;
          new_conn.branches = acc_take[p];
          new_conn.out_vc   = req_q[p][v].out_vc;
          new_conn.del_mask = req_q[p][v].del_mask;
        end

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
            req_d[p][v].branches = acc_take[p];
          end
        end else if (spill_now && !cur_spill) begin
          req_d[p][v] = '0;
        end else if (doom) begin
          req_d[p][v]        = '0;
          req_d[p][v].valid  = 1'b1;
          req_d[p][v].doomed = 1'b1;
        end else if (take_now) begin
          req_d[p][v]          = '0;
          req_d[p][v].valid    = 1'b1;
          req_d[p][v].mode     = res.mode;
          req_d[p][v].ports    = res.ports;
          req_d[p][v].out_vc   = res.out_vc;
          req_d[p][v].del_mask = res.del_mask;
          req_d[p][v].vn       = res.vn;
          if (to_cur) begin
            req_d[p][v] = '0;
          end else if (pass_now) begin
            req_d[p][v].granted  = 1'b1;
            req_d[p][v].branches = pass_want;
          end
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
        if (take_now) begin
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
        if (accept[p][v] && acc_gar[p]) begin
          gar_prio_d[p][v] = port_prio_after(acc_gar_pick[p]);
        end

        relookup_d[p][v] = (res_hit[0][p][v] && res_redo[0]) || (res_hit[1][p][v] && res_redo[1]) ||
                           (pending[p][v] && commit_event);
        spill_d[p][v]    = spill_now;

        // A result spilled for a failed lookup or a down port is a routing
        // error. The input buffer counts the spill, from its own discards and
        // from the first lost branch of the packet it has open.
        route_event[p][v] = res_doomed;
        cut_d[p][v]       = (cur_open && !counted_q[p][v] && cur_cut != '0) ||
                            (promote && (req_q[p][v].lost || next_cut != '0));
      end
    end
  end

  // ==========================================================================
  // Statistics events
  // ==========================================================================
  // Both lookups can fail on one port, so routing errors wait in a count
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0]              route_cnt_q;
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0]              route_cnt_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    always_comb begin
      logic [1:0] route_new;

      route_new = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        route_new = route_new + 2'(route_event[p][v]);
      end
      route_cnt_d[p]  = route_cnt_q[p] + ROUTE_CNT_W'(route_new) -
                        ROUTE_CNT_W'(route_cnt_q[p] != '0);

      conn_stat_events[p]           = '0;
      conn_stat_events[p].err_route = route_cnt_q[p] != '0;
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
      acc_prio_q         <= '0;
      owner_q            <= '0;
      ovc_prio_q         <= '0;
      route_cnt_q        <= '0;
      commit_cnt_q       <= '0;
      conn_ibuf_relookup <= '0;
      conn_ibuf_spill    <= '0;
      conn_ibuf_cut      <= '0;
    end else begin
      cur_q              <= cur_d;
      lost_q             <= lost_d;
      counted_q          <= counted_d;
      block_q            <= block_d;
      req_q              <= req_d;
      wait_q             <= wait_d;
      gar_prio_q         <= gar_prio_d;
      held_q             <= held_d;
      acc_prio_q         <= acc_prio_d;
      owner_q            <= owner_d;
      ovc_prio_q         <= ovc_prio_d;
      route_cnt_q        <= route_cnt_d;
      commit_cnt_q       <= cfg_conn_commit_cnt;
      conn_ibuf_relookup <= relookup_d;
      conn_ibuf_spill    <= spill_d;
      conn_ibuf_cut      <= cut_d;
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

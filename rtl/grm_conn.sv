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
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_waiting,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_connected,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_spill,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0] ibuf_conn_spilling,
    input  logic [NUM_PORTS-1:0]              ibuf_conn_flush,

    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_conn,
    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_next,
    input  release_t   [NUM_PORTS-1:0]              xsch_conn_release_s7,
    input  conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s7,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_eep_full,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_ovc_end,

    input sink_close_t   [NUM_PORTS-1:0] tmo_conn_close,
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
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   waited_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   waited_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   held_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   held_d;

  // Output VCs
  ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]                   owner_q;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][   NUM_PORTS-1:0] ovc_prio_q;

  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   relookup_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                   spill_d;

  // ==========================================================================
  // Commit and flush
  // ==========================================================================
  // Requests still waiting at a commit were looked up with the old tables.
  // In the cycle the new count is seen (commit_now) they ask for nothing and
  // are neither accepted, doomed nor reserved. They are cleared and looked
  // up again in the cycle after, from a registered copy of the comparison
  // (commit_q), which keeps the comparison off the wide request logic.
  //
  // The commit count steps by one per commit, so a new count is seen as a
  // change of its lowest bit. Each port keeps its own copy of that bit and
  // of commit_q, which drive only its own VCs and output VCs, and the copies
  // are kept apart in synthesis.
  //
  // A flush drops the port's waiting requests, lookup results and
  // reservations in every cycle it lasts, so nothing looked up before or
  // during it is granted. A granted next connection is kept and is closed
  // by the aborts of the flush once it is current.
  logic [NUM_PORTS-1:0] commit_bit_q;
  logic [NUM_PORTS-1:0] commit_now;
  logic [NUM_PORTS-1:0] commit_q;
  logic [NUM_PORTS-1:0] pend_stop;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_commit
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_bit_q[p] <= 1'b0;
        commit_q[p]     <= 1'b0;
      end else begin
        commit_bit_q[p] <= cfg_conn_commit_cnt[0];
        commit_q[p]     <= commit_now[p];
      end
    end

    assign commit_now[p] = cfg_conn_commit_cnt[0] != commit_bit_q[p];
    assign pend_stop[p]  = commit_q[p] || ibuf_conn_flush[p];
  end

  // ==========================================================================
  // Lookup results and waiting requests (s3)
  // ==========================================================================
  logic     [NUM_LOOKUPS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] res_hit;
  logic     [NUM_LOOKUPS-1:0]                             res_take;
  logic     [NUM_LOOKUPS-1:0]                             res_live;
  logic     [NUM_LOOKUPS-1:0]                             res_doom;
  logic     [NUM_LOOKUPS-1:0]                             res_redo;
  logic     [NUM_LOOKUPS-1:0][NUM_PORTS-1:0]              res_want;
  ovc_set_t [NUM_LOOKUPS-1:0]                             res_route;
  ovc_set_t [NUM_LOOKUPS-1:0]                             res_ask;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pending;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_open;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] up_ports;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_drop;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] want;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] asking;
  // verilator lint_on UNUSEDSIGNAL

  ovc_set_t [NUM_PORTS-1:0] port_ask;
  ovc_set_t [NUM_PORTS-1:0] port_rsv;

  grm_conn_req u_req (
      .hdr_conn_result    (hdr_conn_result),
      .cfg_conn_commit_cnt(cfg_conn_commit_cnt),
      .port_up            (port_up),
      .commit_now         (commit_now),
      .pend_stop          (pend_stop),
      .ibuf_conn_flush    (ibuf_conn_flush),
      .req_q              (req_q),
      .held_q             (held_q),
      .res_hit            (res_hit),
      .res_take           (res_take),
      .res_live           (res_live),
      .res_doom           (res_doom),
      .res_redo           (res_redo),
      .res_want           (res_want),
      .res_route          (res_route),
      .res_ask            (res_ask),
      .pending            (pending),
      .pend_open          (pend_open),
      .up_ports           (up_ports),
      .pend_drop          (pend_drop),
      .want               (want),
      .asking             (asking),
      .port_ask_s3        (port_ask),
      .port_rsv_s3        (port_rsv)
  );

  // ==========================================================================
  // Grant stage
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_s4;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                ovc_taken;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_take;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_keep;

  grm_conn_grant u_grant (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_ask_s3       (port_ask),
      .port_rsv_s3       (port_rsv),
      .ovc_state         (owner_q),
      .ovc_prio          (ovc_prio_q),
      .xsch_conn_eep_full(xsch_conn_eep_full),
      .ovc_taken         (ovc_taken),
      .ovc_open_take     (ovc_open_take),
      .ovc_open_keep     (ovc_open_keep),
      .conn_grant_s4     (grant_s4)
  );

  // ==========================================================================
  // Hand-over at the lookup result and acceptance (s4)
  // ==========================================================================
  logic     [NUM_LOOKUPS-1:0]                             res_pass;
  ovc_set_t [NUM_LOOKUPS-1:0]                             pass_set;
  // verilator lint_off UNUSEDSIGNAL
  logic     [  NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] got;
  logic     [  NUM_PORTS-1:0][NUM_PORTS-1:0]              acc_take;
  // verilator lint_on UNUSEDSIGNAL
  logic     [  NUM_PORTS-1:0][NUM_VCS-1:0]                accept;
  logic     [  NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] take_ports;
  ovc_set_t [  NUM_PORTS-1:0]                             acc_set;

  grm_conn_accept u_accept (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsch_conn_eep_full(xsch_conn_eep_full),
      .hdr_conn_result   (hdr_conn_result),
      .res_live          (res_live),
      .res_want          (res_want),
      .res_route         (res_route),
      .res_ask           (res_ask),
      .pend_open         (pend_open),
      .owner_q           (owner_q),
      .grant_s4          (grant_s4),
      .req_q             (req_q),
      .held_q            (held_q),
      .up_ports          (up_ports),
      .res_pass          (res_pass),
      .pass_set          (pass_set),
      .got               (got),
      .accept            (accept),
      .take_ports        (take_ports),
      .acc_take          (acc_take),
      .acc_set           (acc_set)
  );

  // ==========================================================================
  // Reservations, one per VN
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           eligible;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][VN_W-1:0] req_vn;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           rsv_award;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           held_live;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]           held_keep;

  // The MCAST_WAIT comparison is registered (waited_q), taken on the next
  // wait count, so the 80 comparators stay off the arbiters. A waiting
  // multicast names at least one port, so with all of its ports up it is
  // not dead, and the dead test stays off the arbiters too.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic kept;
        kept            = pend_open[p][v] && (req_q[p][v].ports & ~port_up) == '0;
        eligible[p][v]  = kept && req_q[p][v].mode == MODE_MCAST && !held_q[p][v] &&
                          waited_q[p][v];
        held_keep[p][v] = kept && held_q[p][v];
        req_vn[p][v]    = req_q[p][v].vn;
        held_live[p][v] = held_q[p][v] && !pend_stop[p];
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
  ovc_set_t release_set;
  ovc_set_t close_set;

  grm_conn_ovc u_ovc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit_now          (commit_now),
      .port_up             (port_up),
      .pass_set            (pass_set),
      .acc_set             (acc_set),
      .grant_s4            (grant_s4),
      .cur_q               (cur_q),
      .xsch_conn_release_s7(xsch_conn_release_s7),
      .xsch_conn_ovc_end   (xsch_conn_ovc_end),
      .tmo_conn_close      (tmo_conn_close),
      .tmo_conn_abort      (tmo_conn_abort),
      .release_set         (release_set),
      .close_set           (close_set),
      .owner_q             (owner_q),
      .ovc_prio_q          (ovc_prio_q),
      .ovc_taken           (ovc_taken),
      .ovc_open_take       (ovc_open_take),
      .ovc_open_keep       (ovc_open_keep)
  );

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
        logic                 take_live;
        logic                 take_open;
        logic                 req_load;
        logic                 req_keep;
        logic                 req_doom;
        logic                 req_drop;
        conn_t                new_conn;
        conn_t                next_conn;

        res        = res_hit[1][p][v] ? hdr_conn_result[1] : hdr_conn_result[0];
        take_now   = (res_hit[0][p][v] && res_take[0]) || (res_hit[1][p][v] && res_take[1]);
        res_doomed = (res_hit[0][p][v] && res_doom[0]) || (res_hit[1][p][v] && res_doom[1]);
        pass_now   = (res_hit[0][p][v] && res_pass[0]) || (res_hit[1][p][v] && res_pass[1]);
        pass_want  = res_hit[1][p][v] ? res_want[1] : res_want[0];

        done      = xsch_conn_done_s7[p].valid && xsch_conn_done_s7[p].vc == VC_W'(v);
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

        // Branches of the granted next packet that are cut. A close of an
        // output VC that the current packet does not hold ends the next
        // packet's use of it: the matcher times the next packet's words from
        // the cycle its current packet's tail is in flight, so such a close
        // can land while the next packet waits or in the cycle it is
        // promoted, and the branch is taken out of the connection here.
        next_valid = req_q[p][v].valid && req_q[p][v].granted;
        for (int q = 0; q < NUM_PORTS; q++) begin
          logic cur_holds;
          logic next_closed;
          cur_holds   = cur_q[p][v].valid && cur_q[p][v].branches[q] &&
                        cur_q[p][v].out_vc[q] == req_q[p][v].out_vc[q];
          next_closed = close_set[q][req_q[p][v].out_vc[q]] && !cur_holds;
          next_cut[q] = next_valid && req_q[p][v].branches[q] && (!port_up[q] || next_closed);
        end
        promote    = cur_empty && next_valid;
        to_cur     = cur_empty && (accept[p][v] || pass_now);

        // Lookup failures and dead requests are spilled once the current
        // packet has ended, so the spill does not reach the current packet.
        // A flush drops every request that is not granted, doomed ones too,
        // because their words are gone with the buffer.
        doom      = res_doomed || pend_drop[p][v];
        req_drop  = (pending[p][v] && commit_q[p]) ||
                    (req_q[p][v].valid && !req_q[p][v].granted && ibuf_conn_flush[p]);
        spill_now = cur_spill ||
                    (cur_empty && !next_valid &&
                     (doom || (req_q[p][v].valid && req_q[p][v].doomed && !ibuf_conn_flush[p])));

        new_conn.valid = 1'b1;
        if (pass_now) begin
          new_conn.mcast    = res.mode == MODE_MCAST;
          new_conn.branches = pass_want;
          new_conn.out_vc   = res.out_vc;
          new_conn.del_mask = res.del_mask;
        end else begin
          new_conn.mcast    = req_q[p][v].mode == MODE_MCAST;
          new_conn.branches = take_ports[p][v];
          new_conn.out_vc   = req_q[p][v].out_vc;
          new_conn.del_mask = req_q[p][v].del_mask;
        end

        next_conn.valid    = 1'b1;
        next_conn.mcast    = req_q[p][v].mode == MODE_MCAST;
        next_conn.branches = req_q[p][v].branches & ~next_cut;
        next_conn.out_vc   = req_q[p][v].out_vc;
        next_conn.del_mask = req_q[p][v].del_mask;

        // Current connection. A VC that takes a new connection has no open
        // and no granted packet, so the late to_cur selects last.
        cur_d[p][v]     = cur_q[p][v];
        lost_d[p][v]    = cur_lost;
        counted_d[p][v] = counted_q[p][v] || cur_cut != '0;
        if (to_cur) begin
          cur_d[p][v]     = new_conn;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else if (cur_spill) begin
          cur_d[p][v]     = '0;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else if (promote) begin
          cur_d[p][v]     = next_conn;
          lost_d[p][v]    = req_q[p][v].lost || next_cut != '0;
          counted_d[p][v] = lost_d[p][v];
        end else if (!cur_open) begin
          cur_d[p][v]     = '0;
          lost_d[p][v]    = 1'b0;
          counted_d[p][v] = 1'b0;
        end else begin
          cur_d[p][v].branches = cur_left;
        end

        // Waiting, prepared or doomed next packet. A result is taken only
        // by a VC without a request and an acceptance only by a VC with a
        // waiting one, so the wide fields are either loaded from the result,
        // kept or cleared, and the late terms select last.
        //
        // A VC that takes a result has no request, so it accepts nothing, and
        // the hand-over at the result decides only where the result goes.
        take_live = take_now && !doom;
        take_open = take_live && !cur_empty;
        req_load  = pass_now ? take_open : take_live;
        req_keep  = !take_live && (accept[p][v] ? !cur_empty :
                                   !(promote || (spill_now && !cur_spill) || doom || req_drop));
        req_doom  = doom && !(spill_now && !cur_spill);

        req_d[p][v].valid    = req_doom || (req_keep && req_q[p][v].valid) || req_load;
        req_d[p][v].granted  = (req_keep && (accept[p][v] || req_q[p][v].granted)) ||
                               (pass_now && take_open);
        req_d[p][v].doomed   = (req_keep && req_q[p][v].doomed) || req_doom;
        req_d[p][v].lost     = req_keep && (req_q[p][v].lost || next_cut != '0);
        req_d[p][v].mode     = req_load ? res.mode : req_keep ? req_q[p][v].mode : MODE_SINGLE;
        req_d[p][v].ports    = ({NUM_PORTS{req_load}} & res.ports) |
                               ({NUM_PORTS{req_keep}} & req_q[p][v].ports);
        req_d[p][v].out_vc   = ({NUM_PORTS * VC_W{req_load}} & res.out_vc) |
                               ({NUM_PORTS * VC_W{req_keep}} & req_q[p][v].out_vc);
        req_d[p][v].del_mask = ({NUM_PORTS{req_load}} & res.del_mask) |
                               ({NUM_PORTS{req_keep}} & req_q[p][v].del_mask);
        req_d[p][v].vn       = ({VN_W{req_load}} & res.vn) | ({VN_W{req_keep}} & req_q[p][v].vn);
        req_d[p][v].branches = ({NUM_PORTS{req_keep && accept[p][v]}} & take_ports[p][v]) |
                               ({NUM_PORTS{req_keep && !accept[p][v]}} &
                                req_q[p][v].branches & ~next_cut) |
                               ({NUM_PORTS{pass_now && take_open}} & pass_want);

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
        waited_d[p][v] = wait_d[p][v] >= cfg_conn_mcast_wait;

        held_d[p][v] = (held_keep[p][v] || rsv_award[p][v]) && !accept[p][v];

        relookup_d[p][v] = (res_hit[0][p][v] && res_redo[0]) || (res_hit[1][p][v] && res_redo[1]) ||
                           (pending[p][v] && commit_q[p] && !ibuf_conn_flush[p]);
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
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0] route_cnt_q;
  logic [NUM_PORTS-1:0][ROUTE_CNT_W-1:0] route_cnt_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    always_comb begin
      logic [1:0] route_new;

      route_new = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        route_new = route_new + 2'(route_event[p][v]);
      end
      route_cnt_d[p] = route_cnt_q[p] + ROUTE_CNT_W'(route_new) -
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
      waited_q           <= '0;
      held_q             <= '0;
      route_cnt_q        <= '0;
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
      waited_q           <= waited_d;
      held_q             <= held_d;
      route_cnt_q        <= route_cnt_d;
      conn_ibuf_relookup <= relookup_d;
      conn_ibuf_spill    <= spill_d;
      conn_ibuf_cut      <= cut_d;
    end
  end

  // ==========================================================================
  // Lookup results waiting for output VCs
  // ==========================================================================
  // A commit or a refused result hands such a request back to the buffer
  // for a new lookup, so the buffer looks up no later packet of the VC
  // meanwhile, and the results of one VC arrive in packet order.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_ibuf_waiting[p][v] = req_q[p][v].valid && !req_q[p][v].granted;
      end
    end
  end

  // ==========================================================================
  // Connected input VCs
  // ==========================================================================
  // The current connection belongs to the open packet, or with none open to
  // the oldest buffered packet, because the next one is promoted in the
  // cycle the tail is committed
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_ibuf_connected[p][v] = cur_q[p][v].valid;
      end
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

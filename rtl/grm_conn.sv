// ============================================================================
// grm_conn.sv : output VC ownership and connection allocator
// ============================================================================

module grm_conn
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lookup_res_t [ NUM_LOOKUPS-1:0] hdr_conn_result,
    input logic        [COMMIT_CNT_W-1:0] cfg_conn_commit_cnt,
    input logic        [MCAST_WAIT_W-1:0] cfg_conn_mcast_wait,
    input logic        [   NUM_PORTS-1:0] port_up,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_relookup,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] conn_ibuf_spill,

    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_conn,
    output conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_next,
    input  release_t   [NUM_PORTS-1:0]              xsch_conn_release_s5,
    input  conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s5,

    input close_branch_t [NUM_PORTS-1:0] tmo_conn_close
);

  localparam int unsigned WAIT_MAX = (1 << MCAST_WAIT_W) - 1;

  // ==========================================================================
  // State
  // ==========================================================================
  conn_t                          cur_q         [NUM_PORTS] [NUM_VCS];
  conn_t                          cur_d         [NUM_PORTS] [NUM_VCS];
  conn_req_t                      req_q         [NUM_PORTS] [NUM_VCS];
  conn_req_t                      req_d         [NUM_PORTS] [NUM_VCS];
  logic        [MCAST_WAIT_W-1:0] wait_q        [NUM_PORTS] [NUM_VCS];
  logic        [MCAST_WAIT_W-1:0] wait_d        [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] gar_prio_q    [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] gar_prio_d    [NUM_PORTS] [NUM_VCS];
  logic                           rsv_held_q    [NUM_PORTS] [NUM_VCS];
  logic                           rsv_held_d    [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] rsv_branches_q[NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] rsv_branches_d[NUM_PORTS] [NUM_VCS];

  ovc_owner_t                     owner_q       [NUM_PORTS] [NUM_VCS];
  ovc_owner_t                     owner_d       [NUM_PORTS] [NUM_VCS];
  ovc_rsv_t                       rsv_q         [NUM_PORTS] [NUM_VCS];
  ovc_rsv_t                       rsv_d         [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] ovc_prio_q    [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] ovc_prio_d    [NUM_PORTS] [NUM_VCS];
  logic        [   NUM_PORTS-1:0] rsv_prio_q;
  logic        [   NUM_PORTS-1:0] rsv_prio_d;

  logic        [COMMIT_CNT_W-1:0] commit_cnt_q;
  logic        [     NUM_VCS-1:0] relookup_d    [NUM_PORTS];
  logic        [     NUM_VCS-1:0] spill_d       [NUM_PORTS];
  logic                           spill_wait_q  [NUM_PORTS] [NUM_VCS];
  logic                           spill_wait_d  [NUM_PORTS] [NUM_VCS];

  // ==========================================================================
  // Lookup results
  // ==========================================================================
  logic                           commit_event;
  logic                           result_valid  [NUM_PORTS] [NUM_VCS];
  lookup_res_t                    result        [NUM_PORTS] [NUM_VCS];

  // Requests still waiting at a commit were looked up with the old tables
  assign commit_event = cfg_conn_commit_cnt != commit_cnt_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        result_valid[p][v] = 1'b0;
        result[p][v]       = '0;
        for (int k = 0; k < NUM_LOOKUPS; k++) begin
          if (hdr_conn_result[k].valid && hdr_conn_result[k].in_port == PORT_W'(p) &&
              hdr_conn_result[k].in_vc == VC_W'(v)) begin
            result_valid[p][v] = 1'b1;
            result[p][v]       = hdr_conn_result[k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Active requests
  // ==========================================================================
  logic                      pending     [NUM_PORTS][NUM_VCS];
  logic                      result_stale[NUM_PORTS][NUM_VCS];
  logic                      result_busy [NUM_PORTS][NUM_VCS];
  logic                      result_fail [NUM_PORTS][NUM_VCS];
  logic                      result_take [NUM_PORTS][NUM_VCS];
  logic                      act_valid   [NUM_PORTS][NUM_VCS];
  conn_req_t                 act         [NUM_PORTS][NUM_VCS];
  logic      [NUM_PORTS-1:0] want        [NUM_PORTS][NUM_VCS];
  logic                      dead        [NUM_PORTS][NUM_VCS];
  logic                      live        [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        pending[p][v] = req_q[p][v].valid && !req_q[p][v].granted;
        result_stale[p][v] = result[p][v].commit_tag != cfg_conn_commit_cnt;
        result_busy[p][v] = req_q[p][v].valid;
        result_fail[p][v] = result[p][v].err != LKERR_NONE;
        result_take[p][v]  = result_valid[p][v] && !result_stale[p][v] &&
                             !result_busy[p][v] && !result_fail[p][v];

        if (pending[p][v]) begin
          act[p][v] = req_q[p][v];
        end else begin
          act[p][v]          = '0;
          act[p][v].valid    = result_take[p][v];
          act[p][v].mode     = result[p][v].mode;
          act[p][v].ports    = result[p][v].ports;
          act[p][v].out_vc   = result[p][v].out_vc;
          act[p][v].del_mask = result[p][v].del_mask;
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
        live[p][v] = act_valid[p][v] && !dead[p][v];
      end
    end
  end

  // ==========================================================================
  // Requests per output VC
  // ==========================================================================
  // The VN map keeps one VC per VN on each port, so the input port names the
  // requester of an output VC
  logic [  NUM_VCS-1:0] ovc_req   [NUM_PORTS][NUM_VCS] [NUM_PORTS];
  logic [NUM_PORTS-1:0] port_req  [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] wants_same[NUM_PORTS][NUM_VCS];

  // The next packet of a VC asks for an output VC its current packet holds
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          wants_same[p][v][q] = live[p][v] && want[p][v][q] && cur_q[p][v].valid &&
                                cur_q[p][v].branches[q] &&
                                cur_q[p][v].out_vc[q] == act[p][v].out_vc[q];
        end
      end
    end
  end


  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_req_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_req
      always_comb begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          port_req[q][w][p] = 1'b0;
          for (int v = 0; v < NUM_VCS; v++) begin
            ovc_req[q][w][p][v] = live[p][v] && want[p][v][q] && act[p][v].out_vc[q] == VC_W'(w);
            port_req[q][w][p]   = port_req[q][w][p] || ovc_req[q][w][p][v];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output VC grants
  // ==========================================================================
  logic                 rsv_live     [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] rsv_port_mask[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] arb_req      [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] arb_gnt      [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] ovc_gnt      [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] owner_port   [NUM_PORTS][NUM_VCS];

  // A reservation lapses as soon as its holder lets go
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_rsv_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_rsv
      always_comb begin
        rsv_port_mask[q][w] = NUM_PORTS'(1) << rsv_q[q][w].port;
        rsv_live[q][w] = rsv_q[q][w].valid && int'(rsv_q[q][w].port) < NUM_PORTS &&
                         rsv_held_q[rsv_q[q][w].port][rsv_q[q][w].vc];
        arb_req[q][w] = rsv_live[q][w] ? port_req[q][w] & rsv_port_mask[q][w] : port_req[q][w];
      end
    end
  end

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ovc_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_ovc
      grm_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .req (arb_req[q][w]),
          .prio(ovc_prio_q[q][w]),
          .gnt (arb_gnt[q][w])
      );
    end
  end

  // An owned output VC goes straight to its owner's next packet only when no
  // other port asks for it
  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        owner_port[q][w] = NUM_PORTS'(1) << owner_q[q][w].port;
        if (!owner_q[q][w].valid) begin
          ovc_gnt[q][w] = arb_gnt[q][w];
        end else if (!owner_q[q][w].shared && int'(owner_q[q][w].port) < NUM_PORTS &&
                     wants_same[owner_q[q][w].port][owner_q[q][w].vc][q] &&
                     (port_req[q][w] & ~owner_port[q][w]) == '0) begin
          ovc_gnt[q][w] = owner_port[q][w];
        end else begin
          ovc_gnt[q][w] = '0;
        end
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  logic [NUM_PORTS-1:0] got     [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] gar_pick[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] take    [NUM_PORTS][NUM_VCS];
  logic                 accept  [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          got[p][v][q] = live[p][v] && want[p][v][q] && ovc_gnt[q][act[p][v].out_vc[q]][p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gar_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_gar
      grm_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .req (got[p][v] & want[p][v]),
          .prio(gar_prio_q[p][v]),
          .gnt (gar_pick[p][v])
      );
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        unique case (act[p][v].mode)
          MODE_GAR: begin
            take[p][v]   = gar_pick[p][v];
            accept[p][v] = live[p][v] && gar_pick[p][v] != '0;
          end
          MODE_MCAST: begin
            take[p][v]   = want[p][v];
            accept[p][v] = live[p][v] && (got[p][v] & want[p][v]) == want[p][v];
          end
          default: begin
            take[p][v]   = want[p][v];
            accept[p][v] = live[p][v] && (got[p][v] & want[p][v]) != '0;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Reservations
  // ==========================================================================
  logic [  NUM_VCS-1:0] rsv_ask      [NUM_PORTS];
  logic [  NUM_VCS-1:0] rsv_ask_first[NUM_PORTS];
  logic [NUM_PORTS-1:0] rsv_port_ask;
  logic [NUM_PORTS-1:0] rsv_port_gnt;
  logic [  NUM_VCS-1:0] rsv_award    [NUM_PORTS];

  // A multicast that has waited asks for a reservation on all its branches,
  // given only when none of them is reserved already
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ask
    always_comb begin
      logic lower;
      lower = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic clash;
        clash = 1'b0;
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (want[p][v][q] && rsv_live[q][act[p][v].out_vc[q]]) clash = 1'b1;
        end
        rsv_ask[p][v] = live[p][v] && pending[p][v] && act[p][v].mode == MODE_MCAST &&
                        !accept[p][v] && !rsv_held_q[p][v] && !clash &&
                        wait_q[p][v] >= cfg_conn_mcast_wait;
        rsv_ask_first[p][v] = rsv_ask[p][v] && !lower;
        lower = lower || rsv_ask[p][v];
      end
      rsv_port_ask[p] = lower;
    end
  end

  grm_rr_arb #(
      .N(NUM_PORTS)
  ) u_rsv_arb (
      .req (rsv_port_ask),
      .prio(rsv_prio_q),
      .gnt (rsv_port_gnt)
  );

  // At most one reservation is awarded per cycle
  logic                           award_valid;
  logic [   PORT_W-1:0]           award_port;
  logic [     VC_W-1:0]           award_vc;
  logic [NUM_PORTS-1:0]           award_want;
  logic [NUM_PORTS-1:0][VC_W-1:0] award_out_vc;

  always_comb begin
    award_valid  = 1'b0;
    award_port   = '0;
    award_vc     = '0;
    award_want   = '0;
    award_out_vc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsv_award[p] = rsv_port_gnt[p] ? rsv_ask_first[p] : '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (rsv_award[p][v]) begin
          award_valid = 1'b1;
          award_port  = award_port | PORT_W'(p);
          award_vc    = award_vc | VC_W'(v);
        end
        award_want   = award_want | (rsv_award[p][v] ? want[p][v] : '0);
        award_out_vc = award_out_vc | (rsv_award[p][v] ? act[p][v].out_vc : '0);
      end
    end
  end

  // ==========================================================================
  // Output VC state
  // ==========================================================================
  logic ovc_free[NUM_PORTS][NUM_VCS];

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ovc_state_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_ovc_state
      always_comb begin
        logic                 taken;
        logic [NUM_PORTS-1:0] taken_port;
        logic [   PORT_W-1:0] new_port;
        logic [     VC_W-1:0] new_vc;

        // Release at a tail and close by a timeout end the current use
        ovc_free[q][w] = (xsch_conn_release_s5[q].valid &&
                          xsch_conn_release_s5[q].out_vc == VC_W'(w)) ||
                         (tmo_conn_close[q].valid && tmo_conn_close[q].out_vc == VC_W'(w));

        taken = 1'b0;
        taken_port = '0;
        new_port = '0;
        new_vc = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (ovc_gnt[q][w][p] && ovc_req[q][w][p][v] && accept[p][v] && take[p][v][q]) begin
              taken         = 1'b1;
              taken_port[p] = 1'b1;
              new_port      = PORT_W'(p);
              new_vc        = VC_W'(v);
            end
          end
        end

        owner_d[q][w]    = owner_q[q][w];
        ovc_prio_d[q][w] = ovc_prio_q[q][w];
        if (taken) begin
          owner_d[q][w].valid  = 1'b1;
          owner_d[q][w].port   = new_port;
          owner_d[q][w].vc     = new_vc;
          owner_d[q][w].shared = owner_q[q][w].valid && !ovc_free[q][w];
          ovc_prio_d[q][w]     = port_prio_after(taken_port);
        end else if (ovc_free[q][w]) begin
          if (owner_q[q][w].shared) begin
            owner_d[q][w].shared = 1'b0;
          end else begin
            owner_d[q][w] = '0;
          end
        end

        // Reservation table
        rsv_d[q][w] = rsv_q[q][w];
        if (!rsv_live[q][w]) begin
          rsv_d[q][w].valid = 1'b0;
        end
        if (award_valid && award_want[q] && award_out_vc[q] == VC_W'(w)) begin
          rsv_d[q][w].valid = 1'b1;
          rsv_d[q][w].port  = award_port;
          rsv_d[q][w].vc    = award_vc;
        end
      end
    end
  end

  always_comb begin
    rsv_prio_d = rsv_prio_q;
    if (rsv_port_gnt != '0) begin
      rsv_prio_d = port_prio_after(rsv_port_gnt);
    end
  end

  // ==========================================================================
  // Input VC state
  // ==========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic                  done;
        logic                  to_cur;
        logic                  drop;
        logic  [NUM_PORTS-1:0] ended;
        conn_t                 new_conn;
        conn_t                 next_conn;

        done   = xsch_conn_done_s5[p].valid && xsch_conn_done_s5[p].vc == VC_W'(v);
        to_cur = accept[p][v] && (!cur_q[p][v].valid || done);
        drop   = pending[p][v] && (commit_event || dead[p][v]);

        for (int q = 0; q < NUM_PORTS; q++) begin
          ended[q] = ovc_free[q][cur_q[p][v].out_vc[q]] && cur_q[p][v].branches[q];
        end

        new_conn.valid    = 1'b1;
        new_conn.mcast    = act[p][v].mode == MODE_MCAST;
        new_conn.branches = take[p][v];
        new_conn.out_vc   = act[p][v].out_vc;
        new_conn.del_mask = act[p][v].del_mask;

        next_conn.valid    = 1'b1;
        next_conn.mcast    = req_q[p][v].mode == MODE_MCAST;
        next_conn.branches = req_q[p][v].branches;
        next_conn.out_vc   = req_q[p][v].out_vc;
        next_conn.del_mask = req_q[p][v].del_mask;

        // Current connection
        cur_d[p][v] = cur_q[p][v];
        if (done) begin
          if (req_q[p][v].valid && req_q[p][v].granted) begin
            cur_d[p][v] = next_conn;
          end else if (to_cur) begin
            cur_d[p][v] = new_conn;
          end else begin
            cur_d[p][v] = '0;
          end
        end else if (to_cur) begin
          cur_d[p][v] = new_conn;
        end else begin
          cur_d[p][v].branches = cur_q[p][v].branches & ~ended;
        end

        // Waiting or prepared next connection
        req_d[p][v] = req_q[p][v];
        if (accept[p][v] && !to_cur) begin
          req_d[p][v]          = act[p][v];
          req_d[p][v].valid    = 1'b1;
          req_d[p][v].granted  = 1'b1;
          req_d[p][v].branches = take[p][v];
        end else if (accept[p][v]) begin
          req_d[p][v] = '0;
        end else if (done && req_q[p][v].granted) begin
          req_d[p][v] = '0;
        end else if (result_take[p][v] && !dead[p][v]) begin
          req_d[p][v] = act[p][v];
        end else if (drop) begin
          req_d[p][v] = '0;
        end

        if (result_take[p][v]) begin
          wait_d[p][v] = '0;
        end else if (pending[p][v] && act[p][v].mode == MODE_MCAST &&
                     wait_q[p][v] != MCAST_WAIT_W'(WAIT_MAX)) begin
          wait_d[p][v] = wait_q[p][v] + MCAST_WAIT_W'(1);
        end else begin
          wait_d[p][v] = wait_q[p][v];
        end

        gar_prio_d[p][v] = gar_prio_q[p][v];
        if (accept[p][v] && act[p][v].mode == MODE_GAR) begin
          gar_prio_d[p][v] = port_prio_after(gar_pick[p][v]);
        end

        // Reservation of a waiting multicast
        rsv_held_d[p][v]     = rsv_held_q[p][v];
        rsv_branches_d[p][v] = rsv_branches_q[p][v];
        if (rsv_award[p][v]) begin
          rsv_held_d[p][v]     = 1'b1;
          rsv_branches_d[p][v] = want[p][v];
        end else if (accept[p][v] || drop || !pending[p][v] ||
                     (rsv_branches_q[p][v] & ~port_up) != '0) begin
          rsv_held_d[p][v] = 1'b0;
        end

        relookup_d[p][v] = (result_valid[p][v] && (result_stale[p][v] || result_busy[p][v])) ||
                           (pending[p][v] && commit_event);

        // The buffer spills from the oldest word of the VC, so the next
        // packet is spilled only once the current one has left
        spill_wait_d[p][v] = spill_wait_q[p][v] ||
                             (result_valid[p][v] && !result_stale[p][v] && !result_busy[p][v] &&
                              result_fail[p][v]) || (act_valid[p][v] && dead[p][v]);
        spill_d[p][v]      = spill_wait_d[p][v] && (!cur_q[p][v].valid || done);
        if (spill_d[p][v]) begin
          spill_wait_d[p][v] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          cur_q[p][v]          <= '0;
          req_q[p][v]          <= '0;
          wait_q[p][v]         <= '0;
          gar_prio_q[p][v]     <= '0;
          rsv_held_q[p][v]     <= 1'b0;
          rsv_branches_q[p][v] <= '0;
          spill_wait_q[p][v]   <= 1'b0;
          owner_q[p][v]        <= '0;
          rsv_q[p][v]          <= '0;
          ovc_prio_q[p][v]     <= '0;
        end
      end
      rsv_prio_q         <= '0;
      commit_cnt_q       <= '0;
      conn_ibuf_relookup <= '0;
      conn_ibuf_spill    <= '0;
    end else begin
      cur_q          <= cur_d;
      req_q          <= req_d;
      wait_q         <= wait_d;
      gar_prio_q     <= gar_prio_d;
      rsv_held_q     <= rsv_held_d;
      rsv_branches_q <= rsv_branches_d;
      spill_wait_q   <= spill_wait_d;
      owner_q        <= owner_d;
      rsv_q          <= rsv_d;
      ovc_prio_q     <= ovc_prio_d;
      rsv_prio_q     <= rsv_prio_d;
      commit_cnt_q   <= cfg_conn_commit_cnt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        conn_ibuf_relookup[p] <= relookup_d[p];
        conn_ibuf_spill[p]    <= spill_d[p];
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

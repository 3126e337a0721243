// ============================================================================
// grm_conn_ovc.sv : output VC ownership of the allocator
// ============================================================================

module grm_conn_ovc
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [  NUM_PORTS-1:0]              commit_now,
    input logic          [  NUM_PORTS-1:0]              port_up,
    input ovc_set_t      [NUM_LOOKUPS-1:0]              pass_set,
    input ovc_set_t      [  NUM_PORTS-1:0]              acc_set,
    input logic          [  NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_s4,
    input conn_t         [  NUM_PORTS-1:0][NUM_VCS-1:0] cur_q,
    input release_t      [  NUM_PORTS-1:0]              xsch_conn_release_s7,
    input logic          [  NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_ovc_end,
    input sink_close_t   [  NUM_PORTS-1:0]              tmo_conn_close,
    input src_abort_t    [  NUM_PORTS-1:0]              tmo_conn_abort,

    output ovc_set_t                                             release_set,
    output ovc_set_t                                             close_set,
    output ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]              owner_q,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_prio_q,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                ovc_taken,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_take,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_keep
);

  // ==========================================================================
  // Ends and takes per input port
  // ==========================================================================
  ovc_set_t   [NUM_PORTS-1:0]                             abort_by_port;
  ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]                owner_d;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_prio_d;

  // A close of an owed second word ends a packet that has released its
  // output VC already, so only a close of the owner's own word is taken. A
  // close of an owner's word is void, as in the matcher, when the matcher
  // saw that owner's use end in the cycle before: the close was raised by a
  // run formed before that end and names no branch that is still open.
  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      logic owner_closed;
      owner_closed   = tmo_conn_close[q].valid && !tmo_conn_close[q].second;
      release_set[q] = xsch_conn_release_s7[q].valid ? vc_onehot(xsch_conn_release_s7[q].out_vc) :
                       '0;
      close_set[q]   = owner_closed ? vc_onehot(tmo_conn_close[q].out_vc) & ~xsch_conn_ovc_end[q] :
                       '0;
    end

    // An aborted input VC ends every branch of its current packet. An abort
    // in the cycle of the VC's done is left unmasked, because the connection
    // then still names the packet that has just ended, and its tail releases
    // the same output VCs in that cycle.
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic                           aborted;
      logic [NUM_PORTS-1:0]           aborted_branches;
      logic [NUM_PORTS-1:0][VC_W-1:0] aborted_out_vc;
      aborted          = tmo_conn_abort[p].valid && cur_q[p][tmo_conn_abort[p].vc].valid;
      aborted_branches = cur_q[p][tmo_conn_abort[p].vc].branches;
      aborted_out_vc   = cur_q[p][tmo_conn_abort[p].vc].out_vc;
      abort_by_port[p] = aborted ? ovc_decode(aborted_branches, aborted_out_vc) : '0;
    end
  end

  // ==========================================================================
  // Next owner of every output VC
  // ==========================================================================
  // A tail release, a sink-stall close of the owner's word or a source
  // abort ends the current use of an output VC, and a port going down ends
  // every use.
  //
  // A hand-over at the lookup result takes an output VC that its port
  // already owns, and an acceptance takes one granted to its port, so the
  // new owner port and pointer come from registers and the late terms only
  // select them. No port accepts an output VC that is handed over in the
  // same cycle, because the owner's VC has no waiting request then.
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic [NUM_PORTS-1:0]   acc_taker;
      logic [NUM_LOOKUPS-1:0] pass_by_res;
      logic [NUM_PORTS-1:0]   aborter;
      logic                   passed;
      logic                   taken;
      logic                   ended;
      logic [PORT_W-1:0]      taker_port;
      logic [NUM_PORTS-1:0]   taker_prio;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
        assign acc_taker[p] = acc_set[p][q][w];
        assign aborter[p]   = abort_by_port[p][q][w];
      end
      for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_res
        assign pass_by_res[k] = pass_set[k][q][w];
      end

      assign passed     = pass_by_res != '0;
      assign taken      = acc_taker != '0 || passed;
      assign ended      = release_set[q][w] || close_set[q][w] || aborter != '0;
      assign taker_port = passed ? owner_q[q][w].port : port_encode(grant_s4[q][w]);
      assign taker_prio = passed ? port_above(port_onehot(owner_q[q][w].port)) :
                                   port_above(grant_s4[q][w]);

      // Owner after a take, and after the ends of a cycle without one
      ovc_state_t owner_take;
      ovc_state_t owner_keep;

      always_comb begin
        owner_take.valid  = 1'b1;
        owner_take.shared = owner_q[q][w].valid && !ended;
        owner_take.fresh  = 1'b1;
        owner_take.port   = taker_port;

        owner_keep = owner_q[q][w];
        if (commit_now[q]) owner_keep.fresh = 1'b0;
        if (!port_up[q]) begin
          owner_keep = '0;
        end else if (ended) begin
          if (owner_q[q][w].shared) begin
            owner_keep.shared = 1'b0;
          end else begin
            owner_keep = '0;
          end
        end
      end

      assign owner_d[q][w]    = taken ? owner_take : owner_keep;
      assign ovc_prio_d[q][w] = taken ? taker_prio : ovc_prio_q[q][w];

      // Ports that may take the output VC in the next cycle: any while it is
      // free, else its owner while no other connection shares it and it was
      // taken with the live tables. The grant register keeps only these, so
      // the acceptance does not test the owner after the take of the cycle
      // before. Both cases are built ahead of the late take, which selects
      // between them at the grant register.
      assign ovc_taken[q][w] = taken;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_open
        logic owner_is;
        logic grant_is;

        assign owner_is = owner_q[q][w].port == PORT_W'(p);
        assign grant_is = port_encode(grant_s4[q][w]) == PORT_W'(p);

        assign ovc_open_take[q][w][p] = passed ? !owner_take.shared && owner_is :
                                                 !owner_take.shared && grant_is;
        assign ovc_open_keep[q][w][p] = !owner_keep.valid ||
                                        (!owner_keep.shared && owner_keep.fresh &&
                                         owner_keep.port == PORT_W'(p));
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q    <= '0;
      ovc_prio_q <= '0;
    end else begin
      owner_q    <= owner_d;
      ovc_prio_q <= ovc_prio_d;
    end
  end

endmodule

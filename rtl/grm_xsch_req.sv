// ============================================================================
// grm_xsch_req.sv : matcher requests of one input port
// ============================================================================

module grm_xsch_req
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input  conn_t                      conn      [  NUM_VCS],
    input  win_entry_t                 word      [  NUM_VCS],
    input  logic       [NUM_PORTS-1:0] served    [  NUM_VCS],
    input  logic       [NUM_PORTS-1:0] dropped   [  NUM_VCS],
    input  logic       [  NUM_VCS-1:0] open,
    input  logic       [NUM_PORTS-1:0] port_up,
    input  logic       [  NUM_VCS-1:0] ovc_open  [NUM_PORTS],
    input  logic       [  NUM_VCS-1:0] credit_ge1[NUM_PORTS],
    input  logic       [NUM_BANKS-1:0] bank_veto,
    input  logic       [NUM_PORTS-1:0] out_block,
    output logic       [NUM_PORTS-1:0] req       [  NUM_VCS],
    output logic       [NUM_PORTS-1:0] starved   [  NUM_VCS]
);

  // A branch to a port that is down, or that went down during the packet,
  // still asks for its output so that its words are discarded in turn and
  // its tail releases the output VC.
  //
  // A connection whose packet has not started asks only for a head. The
  // buffer may still be spilling the packet before it, whose words would
  // otherwise leave on the new connection.
  logic [NUM_PORTS-1:0] dead[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic                 pending;
      logic                 held_head;
      logic [NUM_PORTS-1:0] owed;

      pending   = conn[v].valid && word[v].valid && (open[v] || word[v].desc.head);
      held_head = word[v].desc.head && !word[v].desc.tail;
      owed      = pending ? conn[v].branches & ~served[v] : '0;
      dead[v]   = dropped[v] | ~port_up;

      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [VC_W-1:0] out_vc;
        logic            free_word;
        logic            out_ok;

        out_vc     = conn[v].out_vc[j];
        free_word  = held_head && conn[v].del_mask[j];
        out_ok     = ovc_open[j][out_vc] && !out_block[j];

        starved[v][j] = owed[j] && !dead[v][j] && !free_word && ovc_open[j][out_vc] &&
                        !credit_ge1[j][out_vc];
        req[v][j] = owed[j] && !bank_veto[word[v].desc.addr[0]] &&
                    (dead[v][j] || (out_ok && (free_word || credit_ge1[j][out_vc])));
      end
    end
  end

endmodule

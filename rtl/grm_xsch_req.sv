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
    output logic       [  NUM_VCS-1:0] starved   [NUM_PORTS]
);

  // A branch to a port that is down, or that went down during the packet,
  // still asks for its output so that its words are discarded in turn and
  // its tail releases the output VC.
  //
  // A connection whose packet has not started asks only for a head. The
  // buffer may still be spilling the packet before it, whose words would
  // otherwise leave on the new connection.

  // ==========================================================================
  // Output VC terms, once per output VC
  // ==========================================================================
  logic [NUM_VCS-1:0] ovc_send[NUM_PORTS];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      ovc_send[j] = ovc_open[j] & credit_ge1[j];
    end
  end

  // ==========================================================================
  // Input VC terms, once per input VC
  // ==========================================================================
  logic [NUM_PORTS-1:0] owed     [NUM_VCS];
  logic [NUM_PORTS-1:0] owed_read[NUM_VCS];
  logic [NUM_PORTS-1:0] dead     [NUM_VCS];
  logic [NUM_PORTS-1:0] free_word[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic pending;
      logic held_head;
      pending      = conn[v].valid && word[v].valid && (open[v] || word[v].desc.head);
      held_head    = word[v].desc.head && !word[v].desc.tail;
      owed[v]      = pending ? conn[v].branches & ~served[v] : '0;
      owed_read[v] = bank_veto[word[v].desc.addr[0]] ? '0 : owed[v];
      dead[v]      = dropped[v] | ~port_up;
      free_word[v] = held_head ? conn[v].del_mask : '0;
    end
  end

  // ==========================================================================
  // Branch terms
  // ==========================================================================
  // Each branch looks up its output VC twice, open and able to send
  logic [NUM_PORTS-1:0] branch_open[NUM_VCS];
  logic [NUM_PORTS-1:0] branch_send[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        branch_open[v][j] = ovc_open[j][conn[v].out_vc[j]];
        branch_send[v][j] = ovc_send[j][conn[v].out_vc[j]];
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic [NUM_PORTS-1:0] ready;
      ready  = ~out_block & (branch_send[v] | (free_word[v] & branch_open[v]));
      req[v] = owed_read[v] & (dead[v] | ready);
    end
  end

  // ==========================================================================
  // Starved output VCs
  // ==========================================================================
  // Only the owner of an output VC names it, so the branches starved of
  // credit are gathered per output VC for the sink timers
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      starved[j] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic hungry;
        hungry = owed[v][j] && !dead[v][j] && !free_word[v][j] && branch_open[v][j] &&
                 !branch_send[v][j];
        if (hungry) begin
          starved[j] = starved[j] | (NUM_VCS'(1) << conn[v].out_vc[j]);
        end
      end
    end
  end

endmodule

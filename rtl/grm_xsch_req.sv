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
    input  logic       [  NUM_VCS-1:0] ovc_open  [NUM_PORTS],
    input  logic       [  NUM_VCS-1:0] credit_ge1[NUM_PORTS],
    input  logic       [  NUM_VCS-1:0] credit_ge2[NUM_PORTS],
    input  logic       [NUM_BANKS-1:0] bank_veto,
    input  logic       [NUM_PORTS-1:0] out_block,
    output logic       [NUM_PORTS-1:0] req       [  NUM_VCS]
);

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic bank_ok;
      bank_ok = !bank_veto[word[v].desc.addr[0]];
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic    [VC_W-1:0] out_vc;
        charge_t            charge;
        logic               credit_ok;

        out_vc = conn[v].out_vc[j];
        charge = word_charge(word[v].desc.head, word[v].desc.tail, word[v].desc.tail_past0,
                             conn[v].del_mask[j]);
        unique case (charge)
          charge_t'(0): credit_ok = 1'b1;
          charge_t'(1): credit_ok = credit_ge1[j][out_vc];
          default:      credit_ok = credit_ge2[j][out_vc];
        endcase

        req[v][j] = conn[v].valid && conn[v].branches[j] && word[v].valid && !served[v][j] &&
                    credit_ok && ovc_open[j][out_vc] && bank_ok && !out_block[j];
      end
    end
  end

endmodule

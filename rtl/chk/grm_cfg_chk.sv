// ============================================================================
// grm_cfg_chk.sv : APB, in-band engine and table invariants
// ============================================================================

module grm_cfg_chk
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  forward,

    // Register port claims and strobes, registered a cycle ahead
    input logic              apb_access_q,
    input logic              inband_turn,
    input logic              local_done,
    input logic              reg_write,
    input logic [31:0]       table_write_count,

    // VN tables
    input vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0] shadow_vn,
    input vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0] shadow_vn_inv,
    input vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_vn_table,
    input vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_vn_inv,
    input route_entry_t  [NUM_LOG_ADDRS-1:0]              cfg_route,

    // Other live tables and the scrubber
    input timeout_live_t   [   NUM_PORTS-1:0] live_timeout,
    input port_ctrl_live_t [   NUM_PORTS-1:0] live_port_ctrl,
    input bcast_live_t     [NUM_BC_CHANS-1:0] live_bcast,
    input logic                               commit,
    input logic            [COMMIT_CNT_W-1:0] commit_cnt,
    input logic            [COMMIT_CNT_W-1:0] cfg_hdr_commit_cnt,
    input logic            [COMMIT_CNT_W-1:0] cfg_conn_commit_cnt,
    input logic                               scrub_fix_valid,
    input logic                               scrub_fix_clear,

    // In-band engine and the shared register port
    input link_word_t                       txp_cfg_word,
    input logic                             inband_port_up,
    input logic       [   NUM_VCS-1:0][1:0] inband_out_credit,
    input logic       [   NUM_VCS-1:0]      inband_park_valid,
    input logic       [   NUM_VCS-1:0]      inband_credit_issue,
    input link_word_t                       cfg_rxp_word,
    input logic       [   NUM_VCS-1:0]      rxp_cfg_credit,
    input logic                             inband_cfg_req,
    input logic                             inband_cfg_write,
    input logic       [APB_ADDR_W-1:0]      inband_cfg_addr,
    input logic       [          31:0]      inband_cfg_wdata,
    input logic                             cfg_inband_ack,
    input logic                             inband_stat_q,
    input logic                             inband_decoded,
    input logic                             cfg_stat_req,
    input logic       [APB_ADDR_W-1:0]      cfg_stat_addr
);

  // The assertions sample the reset on the clock to disable themselves, and
  // the lint reports that against the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // APB protocol
  // ==========================================================================
  logic apb_setup;
  logic apb_wait;
  logic apb_done;

  assign apb_setup = psel && !penable;
  assign apb_wait  = psel && penable && !pready;
  assign apb_done  = psel && penable && pready;

  // A reset net that starts low has no edge in simulation, so the design is
  // reset only at the first clock and that edge is not checked
  logic clocked_q = 1'b0;

  always @(posedge clk) clocked_q <= 1'b1;

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n && clocked_q |-> !pready)
  else $error("PREADY high during reset");

  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_stable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else $error("APB control changed between setup and access");

  a_wait_holds :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else $error("APB access dropped or changed while waiting");

  a_done_ends_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !penable)
  else $error("PENABLE held after a completed access");

  a_pslverr_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> apb_done)
  else $error("PSLVERR outside the last cycle of an access");

  // A local access completes without a wait state once the cycle before it
  // has been decoded, which an access phase held through reset waits for
  logic psel_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) psel_seen_q <= 1'b0;
    else psel_seen_q <= psel;
  end

  a_no_wait_local :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && psel_seen_q && !forward |-> pready)
  else $error("wait state on a local register");

  // The claim of the path registered in the cycle before is the APB phase
  // itself, once a cycle after reset has been seen
  a_apb_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_access_q == (psel && penable) || (psel && penable && !psel_seen_q))
  else $error("registered APB claim differs from the access phase");

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_access_q && inband_turn))
  else $error("APB and in-band access own the register path together");

  // Every entry strobe belongs to a local write that completes in its cycle
  a_table_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   table_write_count <= 1 && (table_write_count == 0 || (local_done && reg_write)))
  else $error("table write strobe outside a completing local write");

  a_inband_decoded_held :
  assert property (@(posedge clk) disable iff (!rst_n) inband_decoded |-> inband_cfg_req)
  else $error("in-band request withdrawn before its answer");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {penable, pwrite, paddr, pready, pslverr}
  ))
  else $error("unknown APB control");

  // ==========================================================================
  // One VC per VN, and the inverse agrees with the table
  // ==========================================================================
  function automatic logic vn_tables_agree(vn_entry_t [NUM_PORTS-1:0][NUM_VCS-1:0] table_vn,
                                           vn_inv_entry_t [NUM_PORTS-1:0][NUM_VNS-1:0] table_inv);
    logic ok;
    ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int w = v + 1; w < NUM_VCS; w++) begin
          if (table_vn[p][v].valid && table_vn[p][w].valid &&
              table_vn[p][v].vn == table_vn[p][w].vn) begin
            ok = 1'b0;
          end
        end
        if (table_vn[p][v].valid &&
            !(table_inv[p][table_vn[p][v].vn].valid &&
              table_inv[p][table_vn[p][v].vn].vc == VC_W'(v))) begin
          ok = 1'b0;
        end
      end
      for (int n = 0; n < NUM_VNS; n++) begin
        if (table_inv[p][n].valid &&
            !(table_vn[p][table_inv[p][n].vc].valid &&
              table_vn[p][table_inv[p][n].vc].vn == VN_W'(n))) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  logic                    shadow_agree;
  logic                    live_agree;
  logic                    vn_parity_ok;
  logic [$clog2(1024)-1:0] live_bad_count;

  always_comb begin
    shadow_agree   = vn_tables_agree(shadow_vn, shadow_vn_inv);
    live_agree     = vn_tables_agree(cfg_vn_table, cfg_vn_inv);
    vn_parity_ok   = 1'b1;
    live_bad_count = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (^cfg_vn_table[p][v]) vn_parity_ok = 1'b0;
        live_bad_count += 10'(^cfg_vn_table[p][v]);
      end
      for (int n = 0; n < NUM_VNS; n++) begin
        if (^cfg_vn_inv[p][n]) vn_parity_ok = 1'b0;
        live_bad_count += 10'(^cfg_vn_inv[p][n]);
      end
      live_bad_count += 10'(^{live_timeout[p].src_parity, live_timeout[p].limits.src_stall});
      live_bad_count += 10'(^{live_timeout[p].sink_parity, live_timeout[p].limits.sink_stall});
      live_bad_count += 10'(^live_port_ctrl[p]);
    end
    for (int a = 0; a < NUM_LOG_ADDRS; a++) begin
      live_bad_count += 10'(^cfg_route[a]);
    end
    for (int c = 0; c < NUM_BC_CHANS; c++) begin
      live_bad_count += 10'(^live_bcast[c]);
    end
  end

  // A scrubber clear of an entry with an uncommitted write leaves the live
  // VN table and its inverse out of step until the next commit
  logic cleared_since_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_since_commit_q <= 1'b0;
    end else if (commit) begin
      cleared_since_commit_q <= 1'b0;
    end else if (scrub_fix_valid && scrub_fix_clear) begin
      cleared_since_commit_q <= 1'b1;
    end
  end

  a_shadow_vn_unique :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_agree)
  else $error("shadow VN table and inverse disagree or share a VN");

  a_live_vn_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vn_parity_ok && !cleared_since_commit_q |-> live_agree)
  else $error("live VN table and inverse disagree or share a VN");

  // Only an upset makes a live entry's parity bad, and the scrubber must
  // repair it within a few walks of the 1006 entries. The count restarts
  // whenever an entry is repaired.
  localparam int unsigned SCRUB_BOUND = 4 * 1006;

  logic        [$clog2(1024)-1:0] live_bad_count_q;
  int unsigned                    bad_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bad_count_q <= '0;
      bad_cycles_q     <= 0;
    end else begin
      live_bad_count_q <= live_bad_count;
      if (live_bad_count == '0 || live_bad_count < live_bad_count_q) begin
        bad_cycles_q <= 0;
      end else begin
        bad_cycles_q <= bad_cycles_q + 1;
      end
    end
  end

  a_scrub_repairs :
  assert property (@(posedge clk) disable iff (!rst_n) bad_cycles_q < SCRUB_BOUND)
  else $error("live table entry with bad parity left unrepaired");

  // ==========================================================================
  // Copies of the commit count
  // ==========================================================================
  a_commit_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_hdr_commit_cnt == commit_cnt && cfg_conn_commit_cnt == commit_cnt)
  else $error("commit count copies %0d and %0d differ from the count %0d",
              cfg_hdr_commit_cnt, cfg_conn_commit_cnt, commit_cnt);

  // ==========================================================================
  // In-band engine
  // ==========================================================================
  logic inband_arrive;

  assign inband_arrive = txp_cfg_word.valid && inband_port_up;

  a_inband_word_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inband_arrive |-> inband_out_credit[txp_cfg_word.vc] != '0)
  else $error("word on port 0 without an engine credit");

  a_inband_credit_window :
  assert property (@(posedge clk) disable iff (!rst_n) inband_credit_issue != '0 |-> inband_port_up)
  else $error("engine credit while port 0 is down");

  logic window_ok;

  always_comb begin
    window_ok = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (inband_out_credit[v] > 2'd2) window_ok = 1'b0;
    end
  end

  a_inband_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok)
  else $error("engine credit window overrun");

  a_inband_park_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(inband_arrive && inband_park_valid[txp_cfg_word.vc]))
  else $error("parked word overwritten");

  a_inband_reply_known :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rxp_word.valid |-> !$isunknown(
      cfg_rxp_word
  ))
  else $error("unknown reply word");

  a_inband_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inband_cfg_req && !cfg_inband_ack |=> inband_cfg_req && $stable(
      inband_cfg_addr
  ) && $stable(
      inband_cfg_write
  ) && $stable(
      inband_cfg_wdata
  ))
  else $error("in-band register request dropped or changed before its answer");

  a_inband_stat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inband_stat_q |-> cfg_stat_req && cfg_stat_addr == inband_cfg_addr)
  else $error("counter unit request of the engine not held");

  a_inband_stat_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inband_stat_q |-> !(psel && penable && pready && forward))
  else $error("APB access to the counter unit completed while the engine owns it");

  // The receive credits of port 0 reach the engine only while it is up
  a_inband_rx_credit_up :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_cfg_credit != '0 |-> inband_port_up)
  else $error("receive credit of port 0 while it is down");

  /* verilator lint_on SYNCASYNCNET */

endmodule

// ============================================================================
// grm_cfg_chk.sv : APB protocol and VN table invariants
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

    // VN tables
    input vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0] shadow_vn,
    input vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0] shadow_vn_inv,
    input vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_vn_table,
    input vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_vn_inv,
    input route_entry_t  [NUM_LOG_ADDRS-1:0]              cfg_route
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

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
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

  a_no_wait_local :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !forward |-> pready)
  else $error("wait state on a local register");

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

  logic shadow_agree;
  logic live_agree;
  logic live_parity_ok;

  always_comb begin
    shadow_agree   = vn_tables_agree(shadow_vn, shadow_vn_inv);
    live_agree     = vn_tables_agree(cfg_vn_table, cfg_vn_inv);
    live_parity_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (^cfg_vn_table[p][v]) live_parity_ok = 1'b0;
      end
      for (int n = 0; n < NUM_VNS; n++) begin
        if (^cfg_vn_inv[p][n]) live_parity_ok = 1'b0;
      end
    end
    for (int a = 0; a < NUM_LOG_ADDRS; a++) begin
      if (^cfg_route[a]) live_parity_ok = 1'b0;
    end
  end

  a_shadow_vn_unique :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_agree)
  else $error("shadow VN table and inverse disagree or share a VN");

  a_live_vn_unique :
  assert property (@(posedge clk) disable iff (!rst_n) live_agree)
  else $error("live VN table and inverse disagree or share a VN");

  a_live_parity :
  assert property (@(posedge clk) disable iff (!rst_n) live_parity_ok)
  else $error("live table entry with odd parity");

  /* verilator lint_on SYNCASYNCNET */

endmodule

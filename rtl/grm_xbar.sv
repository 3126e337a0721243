// ============================================================================
// grm_xbar.sv : output crossbar from read data to egress
// ============================================================================

module grm_xbar
  import grm_pkg::*;
(
    // The grant arrives with the read data of its word, so the crossbar
    // holds no state of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input  out_grant_t [NUM_PORTS-1:0] xsch_xbar_grant_s7,
    input  rd_data_t   [NUM_PORTS-1:0] ibuf_xbar_rd_s7,
    output tx_slot_t   [NUM_PORTS-1:0] xbar_txp_slot_s8
);

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_out
    word_t read_word;
    logic  read_fatal;
    logic  carries_word;

    // ========================================================================
    // Word mux
    // ========================================================================
    always_comb begin
      read_word  = '0;
      read_fatal = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (xsch_xbar_grant_s7[q].in_port == PORT_W'(p)) begin
          read_word  = ibuf_xbar_rd_s7[p].word;
          read_fatal = ibuf_xbar_rd_s7[p].ecc_fatal;
        end
      end
    end

    assign carries_word = xsch_xbar_grant_s7[q].valid && (xsch_xbar_grant_s7[q].kind == SLOT_WORD);

    always_comb begin
      xbar_txp_slot_s8[q].grant     = xsch_xbar_grant_s7[q];
      xbar_txp_slot_s8[q].word      = carries_word ? read_word : '0;
      xbar_txp_slot_s8[q].ecc_fatal = carries_word && read_fatal;
    end
  end

endmodule

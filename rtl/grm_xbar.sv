// ============================================================================
// grm_xbar.sv : output crossbar from read data to egress
// ============================================================================

module grm_xbar
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  out_grant_t [NUM_PORTS-1:0] xsch_xbar_grant_s5,
    input  rd_data_t   [NUM_PORTS-1:0] ibuf_xbar_rd_s7,
    output tx_slot_t   [NUM_PORTS-1:0] xbar_txp_slot_s8
);

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_out
    out_grant_t grant_s6;
    out_grant_t grant_s7;
    word_t      read_word;
    logic       read_fatal;
    logic       carries_word;

    // ========================================================================
    // Grant delay to meet the read data
    // ========================================================================
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_s6.valid <= 1'b0;
        grant_s7.valid <= 1'b0;
      end else begin
        grant_s6.valid <= xsch_xbar_grant_s5[q].valid;
        grant_s7.valid <= grant_s6.valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_s6.kind       <= SLOT_IDLE;
        grant_s6.in_port    <= '0;
        grant_s6.in_vc      <= '0;
        grant_s6.out_vc     <= '0;
        grant_s6.head       <= 1'b0;
        grant_s6.tail       <= 1'b0;
        grant_s6.tail_past0 <= 1'b0;
        grant_s6.del        <= 1'b0;
      end else if (xsch_xbar_grant_s5[q].valid) begin
        grant_s6.kind       <= xsch_xbar_grant_s5[q].kind;
        grant_s6.in_port    <= xsch_xbar_grant_s5[q].in_port;
        grant_s6.in_vc      <= xsch_xbar_grant_s5[q].in_vc;
        grant_s6.out_vc     <= xsch_xbar_grant_s5[q].out_vc;
        grant_s6.head       <= xsch_xbar_grant_s5[q].head;
        grant_s6.tail       <= xsch_xbar_grant_s5[q].tail;
        grant_s6.tail_past0 <= xsch_xbar_grant_s5[q].tail_past0;
        grant_s6.del        <= xsch_xbar_grant_s5[q].del;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_s7.kind       <= SLOT_IDLE;
        grant_s7.in_port    <= '0;
        grant_s7.in_vc      <= '0;
        grant_s7.out_vc     <= '0;
        grant_s7.head       <= 1'b0;
        grant_s7.tail       <= 1'b0;
        grant_s7.tail_past0 <= 1'b0;
        grant_s7.del        <= 1'b0;
      end else if (grant_s6.valid) begin
        grant_s7.kind       <= grant_s6.kind;
        grant_s7.in_port    <= grant_s6.in_port;
        grant_s7.in_vc      <= grant_s6.in_vc;
        grant_s7.out_vc     <= grant_s6.out_vc;
        grant_s7.head       <= grant_s6.head;
        grant_s7.tail       <= grant_s6.tail;
        grant_s7.tail_past0 <= grant_s6.tail_past0;
        grant_s7.del        <= grant_s6.del;
      end
    end

    // ========================================================================
    // Word mux
    // ========================================================================
    always_comb begin
      read_word  = '0;
      read_fatal = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (grant_s7.in_port == PORT_W'(p)) begin
          read_word  = ibuf_xbar_rd_s7[p].word;
          read_fatal = ibuf_xbar_rd_s7[p].ecc_fatal;
        end
      end
    end

    assign carries_word = grant_s7.valid && (grant_s7.kind == SLOT_WORD);

    always_comb begin
      xbar_txp_slot_s8[q].grant     = grant_s7;
      xbar_txp_slot_s8[q].word      = carries_word ? read_word : '0;
      xbar_txp_slot_s8[q].ecc_fatal = carries_word && read_fatal;
    end
  end

endmodule

// ============================================================================
// grm_rxp_chk.sv : assertions on the receive port
// ============================================================================

module grm_rxp_chk
  import grm_pkg::*;
#(
    parameter int unsigned PORT     = 0,
    parameter int unsigned CREDIT_W   = 8,
    parameter int unsigned NUM_COPIES = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  ibuf_rxp_flush,
    input logic      [NUM_VCS-1:0]               rxp_codec_credit,
    input logic                                  rxp_codec_port_ready,
    input logic                                  rxp_port_up,
    input logic      [NUM_COPIES-1:0]            port_up_copy,
    input logic                                  codec_rxp_link_up,
    input logic                                  codec_accept,
    input logic                                  in_valid_q,
    input rx_write_t                             rxp_ibuf_write,
    input logic      [NUM_VCS-1:0][CREDIT_W-1:0] outstanding_q,
    input logic      [NUM_VCS-1:0][CREDIT_W-1:0] pending_q,
    input logic                                  write_word,
    input logic                                  close_on_error,
    input logic                                  close_on_down
);

  localparam int unsigned VC_CREDIT_LIMIT = 16 + 112;

  // A written word holds data bytes, then one end marker if it is a tail,
  // then FILL
  function automatic logic well_formed(input word_t word, input logic tail, input logic tail_past0);
    logic       end_seen;
    logic [7:0] value;
    end_seen = 1'b0;
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      value = word.data[8*k+:8];
      if (!word.flag[k]) begin
        if (end_seen) return 1'b0;
      end else if (value == CTRL_EOP || value == CTRL_EEP) begin
        if (end_seen || !tail) return 1'b0;
        if (tail_past0 != (k != 0)) return 1'b0;
        end_seen = 1'b1;
      end else if (value == CTRL_FILL) begin
        if (!end_seen) return 1'b0;
      end else begin
        return 1'b0;
      end
    end
    return end_seen == tail;
  endfunction

  // Checks start one cycle after reset so that rst_n stays a pure async net.
  // The flag starts low because a reset net that starts low has no edge in
  // simulation, and the design behind it is reset only at the first clock.
  logic active_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Packet framing seen by ibuf
  // ==========================================================================
  logic [NUM_VCS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (rxp_ibuf_write.valid) begin
      open_q[rxp_ibuf_write.vc] <= !rxp_ibuf_write.tail;
    end
  end

  a_head_first :
  assert property (@(posedge clk) disable iff (!active_q)
    rxp_ibuf_write.valid |-> rxp_ibuf_write.head == !open_q[rxp_ibuf_write.vc])
  else
    $error("port %0d: head flag does not match the open packet on VC %0d", PORT, rxp_ibuf_write.vc);

  a_well_formed :
  assert property (@(posedge clk) disable iff (!active_q) rxp_ibuf_write.valid |-> well_formed(
      rxp_ibuf_write.ecc_word.word, rxp_ibuf_write.tail, rxp_ibuf_write.tail_past0
  ))
  else $error("port %0d: malformed word written", PORT);

  a_no_empty_packet :
  assert property (@(posedge clk) disable iff (!active_q)
    rxp_ibuf_write.valid && rxp_ibuf_write.head && rxp_ibuf_write.tail |->
        rxp_ibuf_write.tail_past0)
  else $error("port %0d: empty packet written", PORT);

  a_addr_byte :
  assert property (@(posedge clk) disable iff (!active_q)
    rxp_ibuf_write.valid && rxp_ibuf_write.head |->
        rxp_ibuf_write.addr_byte == rxp_ibuf_write.ecc_word.word.data[7:0])
  else $error("port %0d: address byte is not byte 0 of the head", PORT);

  a_check_parity :
  assert property (@(posedge clk) disable iff (!active_q)
    rxp_ibuf_write.valid |-> ^rxp_ibuf_write.ecc_word == 1'b0)
  else $error("port %0d: written word has odd parity", PORT);

  a_one_write :
  assert property (@(posedge clk) disable iff (!active_q) $onehot0(
      {write_word, close_on_error, close_on_down}
  ))
  else $error("port %0d: two writes in one cycle", PORT);

  // While down only EEP closes are written, after the word accepted in the
  // last cycle up
  a_down_close_only :
  assert property (@(posedge clk) disable iff (!active_q)
    rxp_ibuf_write.valid && !rxp_port_up && !in_valid_q |->
        !rxp_ibuf_write.head && rxp_ibuf_write.tail && !rxp_ibuf_write.tail_past0 &&
        rxp_ibuf_write.ecc_word.word.data[7:0] == CTRL_EEP)
  else $error("port %0d: word written while the port is down", PORT);

  a_closed_before_up :
  assert property (@(posedge clk) disable iff (!active_q) $rose(rxp_port_up) |-> open_q == '0)
  else $error("port %0d: port up with a packet still open", PORT);

  // ==========================================================================
  // Port state and credits
  // ==========================================================================
  a_accept_while_up :
  assert property (@(posedge clk) disable iff (!active_q)
    codec_accept |-> rxp_port_up && rxp_codec_port_ready && codec_rxp_link_up)
  else $error("port %0d: word accepted while the port is down", PORT);

  a_up_needs_ready :
  assert property (@(posedge clk) disable iff (!active_q) rxp_port_up |-> rxp_codec_port_ready)
  else $error("port %0d: port up without port ready", PORT);

  a_credit_while_up :
  assert property (@(posedge clk) disable iff (!active_q) rxp_codec_credit != '0 |-> rxp_port_up)
  else $error("port %0d: credit pulse while the port is down", PORT);

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    // An unsigned count that went below zero wraps past the limit
    a_outstanding_range :
    assert property (@(posedge clk) disable iff (!active_q)
      32'(outstanding_q[vc]) <= VC_CREDIT_LIMIT)
    else $error("port %0d: VC %0d outstanding credits %0d", PORT, vc, outstanding_q[vc]);

    a_pending_range :
    assert property (@(posedge clk) disable iff (!active_q) 32'(pending_q[vc]) <= VC_CREDIT_LIMIT)
    else $error("port %0d: VC %0d pending credits %0d", PORT, vc, pending_q[vc]);

    a_credits_cleared :
    assert property (@(posedge clk) disable iff (!active_q)
      !rxp_port_up |-> outstanding_q[vc] == '0 && pending_q[vc] == '0)
    else $error("port %0d: VC %0d holds credits while the port is down", PORT, vc);
  end

  // ==========================================================================
  // Copies of port_up
  // ==========================================================================
  a_copies_agree :
  assert property (@(posedge clk) disable iff (!active_q) port_up_copy == {NUM_COPIES{rxp_port_up}})
  else $error("port %0d: port_up copies %b differ from port_up %b", PORT, port_up_copy, rxp_port_up);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= ibuf_rxp_flush;
    end
  end

  c_flush_packet_open :
  cover property (@(posedge clk) disable iff (!rst_n) ibuf_rxp_flush && !flush_q && open_q != '0);

endmodule

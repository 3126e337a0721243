// ============================================================================
// grm_bcst_chk.sv : broadcast handshake, buffer and channel state checks
// ============================================================================

module grm_bcst_chk
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input bc_fields_t              in_msg_s1,
    input bcast_entry_t            entry_s1,
    input logic    [NUM_PORTS-1:0] src_onehot_s1,
    input logic                    admit_s1,
    input logic                    repeat_s1,

    // Pins
    input logic    [NUM_PORTS-1:1] codec_bcst_valid,
    input bc_msg_t [NUM_PORTS-1:1] codec_bcst_msg,
    input logic    [NUM_PORTS-1:1] bcst_codec_ready,
    input logic    [NUM_PORTS-1:1] bcst_codec_valid,
    input bc_msg_t [NUM_PORTS-1:1] bcst_codec_msg,
    input logic    [NUM_PORTS-1:1] codec_bcst_ready,
    input logic    [NUM_PORTS-1:1] port_up,
    input logic                    cfg_bcst_send,

    // Intake
    input logic [NUM_PORTS-1:0] pick_q,
    input logic [NUM_PORTS-1:0] take,

    // Forwarding rule and channel state
    input logic                         in_valid_s1,
    input logic [      PORT_W-1:0]      in_port_s1,
    input logic [   BC_CHAN_W-1:0]      chan_s1,
    input logic                         accept_s1,
    input logic                         babble_s1,
    input logic [NUM_BC_CHANS-1:0][7:0] seq_last_q,
    input logic [   NUM_PORTS-1:0]      babble_q,

    // Output buffers
    input logic [NUM_PORTS-1:1] deliver_s2,
    input logic [NUM_PORTS-1:1] full_drop_s2
);

  localparam int unsigned OBUF_DEPTH = 2;

  // A pin port waits for at most one pick of every other pin port, each of
  // which can be pushed back one cycle by a port 0 send
  localparam int unsigned SERVE_LIMIT = 2 * NUM_PORTS;

  // The assertions sample the reset on the clock to disable themselves, and
  // the lint reports that against the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Reset and intake
  // ==========================================================================
  // A reset net that starts low has no edge in simulation, so the design is
  // reset only at the first clock and that edge is not checked
  logic clocked_q = 1'b0;

  always @(posedge clk) clocked_q <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && clocked_q |->
                   bcst_codec_ready == '0 && bcst_codec_valid == '0)
  else $error("broadcast handshake driven in reset");

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_q))
  else $error("broadcast intake picked %b", pick_q);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take))
  else $error("broadcast intake took %b", take);

  a_send_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_bcst_send |=> !cfg_bcst_send)
  else $error("port 0 send in two consecutive cycles");

  a_port0_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) pick_q[0] |-> $past(cfg_bcst_send))
  else $error("port 0 picked without a send");

  // ==========================================================================
  // Pin handshakes
  // ==========================================================================
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_pin
    logic [$clog2(SERVE_LIMIT+2)-1:0] wait_q;

    a_ready_needs_up :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bcst_codec_ready[p] || bcst_codec_valid[p]) |-> port_up[p])
    else $error("broadcast handshake on port %0d while it is down", p);

    a_codec_holds_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
      codec_bcst_valid[p] && !bcst_codec_ready[p] && port_up[p] ##1 port_up[p] |->
        codec_bcst_valid[p] && $stable(
        codec_bcst_msg[p]
    ))
    else $error("codec on port %0d withdrew or changed an offered message", p);

    a_router_holds_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
      bcst_codec_valid[p] && !codec_bcst_ready[p] ##1 port_up[p] |->
        bcst_codec_valid[p] && $stable(
        bcst_codec_msg[p]
    ))
    else $error("port %0d withdrew or changed an offered message", p);

    // Every offer is served within the round-robin bound
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (codec_bcst_valid[p] && port_up[p] && !bcst_codec_ready[p]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_served_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= SERVE_LIMIT)
    else $error("port %0d waited %0d cycles for its message to be taken", p, wait_q);
  end

  // ==========================================================================
  // Output buffer occupancy
  // ==========================================================================
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_obuf
    logic [1:0] held_q;
    logic       pop;
    logic       write;

    assign pop   = bcst_codec_valid[p] && codec_bcst_ready[p];
    assign write = deliver_s2[p] && !full_drop_s2[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else if (!port_up[p]) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + 2'(write) - 2'(pop);
      end
    end

    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) <= OBUF_DEPTH)
    else $error("port %0d broadcast buffer holds %0d messages", p, held_q);

    a_valid_when_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      bcst_codec_valid[p] == (port_up[p] && held_q != '0))
    else $error("port %0d offers with %0d messages held", p, held_q);

    a_drop_only_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      full_drop_s2[p] |-> 32'(held_q) == OBUF_DEPTH && !pop)
    else $error("port %0d dropped a message with room in its buffer", p);
  end

  // ==========================================================================
  // Channel state and babbling flags
  // ==========================================================================
  a_accept_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (accept_s1 || babble_s1) |-> in_valid_s1)
  else $error("forwarding decision without a message");

  a_accept_or_babble :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_s1 && babble_s1))
  else $error("message both accepted and found babbling");

  for (genvar c = 0; c < NUM_BC_CHANS; c++) begin : g_chan
    a_seq_only_on_accept :
    assert property (@(posedge clk) disable iff (!rst_n) !$stable(
        seq_last_q[c]
    ) |-> $past(
        accept_s1 && chan_s1 == BC_CHAN_W'(c)
    ))
    else $error("channel %0d sequence changed without an accepted message", c);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_babble
    a_babble_on_detect :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        babble_q[p]
    ) |-> $past(
        babble_s1 && in_port_s1 == PORT_W'(p)
    ))
    else $error("port %0d flagged as babbling without a detection", p);

    // No clear, however it meets the detection, keeps the bit from setting
    a_babble_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
      babble_s1 && in_port_s1 == PORT_W'(p) |=> babble_q[p])
    else $error("port %0d babble detection lost to a clear", p);

    // A message sees the flag as it stood in its arrival cycle, before any
    // clear that completed in that cycle
    a_babble_at_arrival :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_s1 && in_port_s1 == PORT_W'(p) && $past(babble_q[p]) |-> !admit_s1)
    else $error("port %0d message admitted although its BABBLE flag was set on arrival", p);
  end

  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Each rule step that drops a message, the earlier steps passed
  logic step_chan_ok;
  logic step_enabled;
  logic step_in_mask;

  assign step_chan_ok = in_valid_s1 && in_msg_s1.chan[7:BC_CHAN_W] == '0;
  assign step_enabled = step_chan_ok && entry_s1.enable;
  assign step_in_mask = step_enabled && (entry_s1.port_mask & src_onehot_s1) != '0;

  c_drop_channel_range :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid_s1 && !step_chan_ok);
  c_drop_channel_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) step_chan_ok && !step_enabled);
  c_drop_source_mask :
  cover property (@(posedge clk) disable iff (!rst_n) step_enabled && !step_in_mask);
  c_drop_source_babbling :
  cover property (@(posedge clk) disable iff (!rst_n) step_in_mask && !admit_s1);
  c_drop_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) admit_s1 && repeat_s1);
  c_drop_rate :
  cover property (@(posedge clk) disable iff (!rst_n) babble_s1);
  c_drop_output_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_drop_s2 != '0);

endmodule

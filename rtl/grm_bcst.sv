// ============================================================================
// grm_bcst.sv : broadcast forwarding and time distribution
// ============================================================================

module grm_bcst
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Codec side, ports 1 and up
    input  logic    [NUM_PORTS-1:1] codec_bcst_valid,
    input  bc_msg_t [NUM_PORTS-1:1] codec_bcst_msg,
    output logic    [NUM_PORTS-1:1] bcst_codec_ready,
    output logic    [NUM_PORTS-1:1] bcst_codec_valid,
    output bc_msg_t [NUM_PORTS-1:1] bcst_codec_msg,
    input  logic    [NUM_PORTS-1:1] codec_bcst_ready,
    input  logic    [NUM_PORTS-1:1] port_up,

    // Configuration
    input bcast_entry_t [NUM_BC_CHANS-1:0] cfg_bcst_table,
    input logic         [   BC_CHAN_W-1:0] cfg_bcst_time_chan,
    input logic                            cfg_bcst_time_enable,
    input logic         [  BC_QUIET_W-1:0] cfg_bcst_quiet,
    input logic                            cfg_bcst_send,
    input bc_msg_t                         cfg_bcst_send_msg,
    input logic         [   NUM_PORTS-1:0] cfg_bcst_babble_clear,

    // Register read back
    output logic    [NUM_PORTS-1:0] bcst_cfg_babble,
    output bc_msg_t                 bcst_cfg_rx_msg,

    // Time output
    output logic [BC_PAYLOAD_W-1:0] bcst_time_value,
    output logic                    bcst_time_strobe,

    // Interrupt and counter events
    output logic                 bcst_stat_babble_event,
    output logic                 bcst_stat_time_event,
    output logic                 bcst_stat_rx_event,
    output logic [NUM_PORTS-1:0] bcst_stat_drop_event,
    output logic [NUM_PORTS-1:0] bcst_stat_full_event
);

  // The elapsed count per channel saturates above BC_QUIET x 64 at its
  // largest, so a saturated count reads as "no message for ever".
  localparam int unsigned UNIT_W = 6;
  localparam int unsigned ELAPSED_W = BC_QUIET_W + UNIT_W;
  localparam int unsigned UNITS_W = ELAPSED_W - UNIT_W;
  localparam int unsigned OBUF_DEPTH = 2;
  localparam int unsigned OBUF_CNT_W = 2;

  // ==========================================================================
  // Intake, one message per cycle
  // ==========================================================================
  // The port served in a cycle is chosen at the edge before, so ready is a
  // flop. Port 0 is chosen in the cycle of its BC_TX2 write and served from
  // the register copy in the next, ahead of the pins.
  logic    [NUM_PORTS-1:0] offer;
  bc_msg_t [NUM_PORTS-1:0] offer_msg;
  logic    [NUM_PORTS-1:0] pick_q;
  logic    [NUM_PORTS-1:0] pick_next;
  logic    [NUM_PORTS-1:0] take;
  logic    [NUM_PORTS-1:1] arb_req;
  logic    [NUM_PORTS-1:1] arb_gnt;
  logic    [NUM_PORTS-1:1] arb_prio_q;

  assign offer[0]     = 1'b1;
  assign offer_msg[0] = cfg_bcst_send_msg;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_offer
    assign offer[p]            = codec_bcst_valid[p] && port_up[p];
    assign offer_msg[p]        = codec_bcst_msg[p];
    assign bcst_codec_ready[p] = pick_q[p] && port_up[p];
  end

  assign take    = pick_q & offer;
  assign arb_req = offer[NUM_PORTS-1:1] & ~take[NUM_PORTS-1:1];

  grm_rr_arb #(
      .N(NUM_PORTS - 1)
  ) u_arb (
      .req (arb_req),
      .prio(arb_prio_q),
      .gnt (arb_gnt)
  );

  assign pick_next = cfg_bcst_send ? NUM_PORTS'(1) : {arb_gnt, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick_next;
    end
  end

  // Pointer moves past the granted port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_prio_q <= '1;
    end else if (!cfg_bcst_send && |arb_gnt) begin
      arb_prio_q <= ~(arb_gnt | (arb_gnt - 1'b1));
    end
  end

  // ==========================================================================
  // Stage 1 register
  // ==========================================================================
  // A message keeps the channel entry, BC_QUIET and TIME_CHAN in force in
  // its arrival cycle, so a commit or register write completing in that
  // cycle applies from the next message taken.
  logic                          in_valid_s1;
  logic         [    PORT_W-1:0] in_port_s1;
  bc_fields_t                    in_msg_s1;
  bcast_entry_t                  entry_s1;
  logic         [BC_QUIET_W-1:0] quiet_s1;
  logic                          time_s1;
  logic         [    PORT_W-1:0] take_port;
  bc_msg_t                       take_msg;
  bc_fields_t                    take_fields;
  logic         [ BC_CHAN_W-1:0] take_chan;

  assign take_fields = bc_fields_t'(take_msg);
  assign take_chan   = take_fields.chan[BC_CHAN_W-1:0];

  always_comb begin
    take_port = '0;
    take_msg  = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (take[p]) begin
        take_port = PORT_W'(p);
        take_msg  = offer_msg[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= |take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_port_s1 <= '0;
      in_msg_s1  <= '0;
      entry_s1   <= '0;
      quiet_s1   <= '0;
      time_s1    <= 1'b0;
    end else if (|take) begin
      in_port_s1 <= take_port;
      in_msg_s1  <= take_fields;
      entry_s1   <= cfg_bcst_table[take_chan];
      quiet_s1   <= cfg_bcst_quiet;
      time_s1    <= cfg_bcst_time_enable && (take_chan == cfg_bcst_time_chan);
    end
  end

  // ==========================================================================
  // Stage 1 forwarding rule
  // ==========================================================================
  logic [NUM_BC_CHANS-1:0]                seq_known_q;
  logic [NUM_BC_CHANS-1:0][          7:0] seq_last_q;
  logic [NUM_BC_CHANS-1:0][ELAPSED_W-1:0] elapsed_q;
  logic [   NUM_PORTS-1:0]                babble_q;

  logic [   BC_CHAN_W-1:0]                chan_s1;
  logic [   NUM_PORTS-1:0]                src_onehot_s1;
  logic [     UNITS_W-1:0]                units_s1;
  logic                                   quiet_over_s1;
  logic                                   seq_behind_s1;
  logic                                   admit_s1;
  logic                                   repeat_s1;
  logic                                   too_soon_s1;
  logic                                   babble_s1;
  logic                                   accept_s1;

  assign chan_s1 = in_msg_s1.chan[BC_CHAN_W-1:0];
  assign src_onehot_s1 = NUM_PORTS'(1) << in_port_s1;
  assign units_s1 = elapsed_q[chan_s1][ELAPSED_W-1:UNIT_W];

  // The last sequence is forgotten once BC_QUIET x 64 cycles have passed
  // without an accept. A saturated count is past every BC_QUIET value.
  assign quiet_over_s1 = (quiet_s1 != '0) && (units_s1 >= quiet_s1);

  // Channel range, enable, mask and babbling source. The message in stage 1
  // arrived in the last cycle, so it sees the BABBLE flags of its arrival
  // cycle: the bits that a write completing in that cycle cleared still
  // count, and the bits that the message before it set count too.
  logic [NUM_PORTS-1:0] babble_cleared_q;
  logic [NUM_PORTS-1:0] babble_seen_s1;

  assign babble_seen_s1 = babble_q | babble_cleared_q;

  assign admit_s1 = in_valid_s1 && (in_msg_s1.chan[7:BC_CHAN_W] == '0) && entry_s1.enable &&
                    |(entry_s1.port_mask & src_onehot_s1) && !(|(babble_seen_s1 & src_onehot_s1));

  // Equal or up to 127 behind the last sequence is an echo
  assign seq_behind_s1 = 8'(seq_last_q[chan_s1] - in_msg_s1.seq) >= 8'd128;
  assign repeat_s1 = seq_known_q[chan_s1] && !quiet_over_s1 && !seq_behind_s1;

  // Fewer than RATE x 64 cycles since the last accepted message
  assign too_soon_s1 = units_s1 < UNITS_W'(entry_s1.rate);

  assign babble_s1 = admit_s1 && !repeat_s1 && too_soon_s1;
  assign accept_s1 = admit_s1 && !repeat_s1 && !too_soon_s1;

  // ==========================================================================
  // Channel state
  // ==========================================================================
  for (genvar c = 0; c < NUM_BC_CHANS; c++) begin : g_chan
    logic chan_accept;

    assign chan_accept = accept_s1 && (chan_s1 == BC_CHAN_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_known_q[c] <= 1'b0;
      end else if (chan_accept) begin
        seq_known_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_last_q[c] <= '0;
      end else if (chan_accept) begin
        seq_last_q[c] <= in_msg_s1.seq;
      end
    end

    // One in the cycle after an accept, so the count is the arrival distance
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        elapsed_q[c] <= '1;
      end else if (chan_accept) begin
        elapsed_q[c] <= ELAPSED_W'(1);
      end else if (!(&elapsed_q[c])) begin
        elapsed_q[c] <= elapsed_q[c] + 1'b1;
      end
    end
  end

  // A detection wins over a clear in the same cycle
  logic [NUM_PORTS-1:0] babble_set;

  assign babble_set = babble_s1 ? src_onehot_s1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      babble_q <= '0;
    end else if (|babble_set || |cfg_bcst_babble_clear) begin
      babble_q <= (babble_q & ~cfg_bcst_babble_clear) | babble_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      babble_cleared_q <= '0;
    end else begin
      babble_cleared_q <= babble_q & cfg_bcst_babble_clear;
    end
  end

  assign bcst_cfg_babble = babble_q;

  // ==========================================================================
  // Stage 2 register
  // ==========================================================================
  logic                       out_valid_s2;
  logic                       out_time_s2;
  logic       [NUM_PORTS-1:0] out_dest_s2;
  bc_fields_t                 out_msg_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s2 <= 1'b0;
      out_time_s2  <= 1'b0;
    end else begin
      out_valid_s2 <= accept_s1;
      out_time_s2  <= accept_s1 && time_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dest_s2 <= '0;
      out_msg_s2  <= '0;
    end else if (accept_s1) begin
      out_dest_s2 <= entry_s1.port_mask & ~src_onehot_s1;
      out_msg_s2  <= in_msg_s1;
    end
  end

  // ==========================================================================
  // Output buffers, ports 1 and up
  // ==========================================================================
  logic [NUM_PORTS-1:0] deliver_s2;
  logic [NUM_PORTS-1:0] full_drop_s2;

  assign deliver_s2[0]   = out_valid_s2 && out_dest_s2[0];
  assign full_drop_s2[0] = 1'b0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_obuf
    bc_msg_t [OBUF_DEPTH-1:0] slot_q;
    logic    [OBUF_CNT_W-1:0] count_q;
    logic                     head_q;
    logic                     tail;
    logic                     pop;
    logic                     room;
    logic                     write;

    // A full buffer takes a message in the cycle its head leaves
    assign pop             = bcst_codec_valid[p] && codec_bcst_ready[p];
    assign room            = (count_q != OBUF_CNT_W'(OBUF_DEPTH)) || pop;
    assign deliver_s2[p]   = out_valid_s2 && out_dest_s2[p] && port_up[p];
    assign write           = deliver_s2[p] && room;
    assign full_drop_s2[p] = deliver_s2[p] && !room;
    assign tail            = head_q ^ count_q[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
        head_q  <= 1'b0;
      end else if (!port_up[p]) begin
        count_q <= '0;
        head_q  <= 1'b0;
      end else if (write || pop) begin
        count_q <= count_q + OBUF_CNT_W'(write) - OBUF_CNT_W'(pop);
        head_q  <= head_q ^ pop;
      end
    end

    for (genvar s = 0; s < OBUF_DEPTH; s++) begin : g_slot
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q[s] <= '0;
        end else if (write && (tail == 1'(s))) begin
          slot_q[s] <= bc_msg_t'(out_msg_s2);
        end
      end
    end

    assign bcst_codec_valid[p] = (count_q != '0) && port_up[p];
    assign bcst_codec_msg[p]   = bcst_codec_valid[p] ? slot_q[head_q] : '0;
  end

  // ==========================================================================
  // Port 0 and time
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcst_cfg_rx_msg <= '0;
    end else if (deliver_s2[0]) begin
      bcst_cfg_rx_msg <= bc_msg_t'(out_msg_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcst_time_value <= '0;
    end else if (out_time_s2) begin
      bcst_time_value <= out_msg_s2.payload;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // Dropped by the rule means refused at admission or found babbling, never a
  // repeat
  logic [NUM_PORTS-1:0] rule_drop_s1;

  assign rule_drop_s1 = (in_valid_s1 && (!admit_s1 || babble_s1)) ? src_onehot_s1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcst_time_strobe       <= 1'b0;
      bcst_stat_babble_event <= 1'b0;
      bcst_stat_rx_event     <= 1'b0;
      bcst_stat_drop_event   <= '0;
      bcst_stat_full_event   <= '0;
    end else begin
      bcst_time_strobe       <= out_time_s2;
      bcst_stat_babble_event <= babble_s1;
      bcst_stat_rx_event     <= deliver_s2[0];
      bcst_stat_drop_event   <= rule_drop_s1;
      bcst_stat_full_event   <= full_drop_s2;
    end
  end

  assign bcst_stat_time_event = bcst_time_strobe;

endmodule

// ============================================================================
// grm_fv_top.sv : tracked-packet harness of grm_top for proofs
// ============================================================================

module grm_fv_top
  import grm_pkg::*;
#(
    parameter int unsigned SINK_CREDITS  = 8,
    parameter int unsigned LATENCY_BOUND = 10,
    parameter int unsigned TAIL_OWED     = 2,
    parameter logic [2:0]  CHECKS        = 3'b111
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_PORTS-1:1]                 rx_valid,
    input logic [NUM_PORTS-1:1][VC_W-1:0]       rx_vc,
    input logic [NUM_PORTS-1:1][DATA_W-1:0]     rx_data,
    input logic [NUM_PORTS-1:1][BYTES_W-1:0]    rx_flag,
    input logic [NUM_PORTS-1:1][NUM_VCS-1:0]    tx_credit,
    input logic [PORT_W-1:0]                    track_port,
    input logic [VC_W-1:0]                      track_vc,
    input logic [PORT_W-1:0]                    track_dest,
    input logic                                 track_pick
);

  // ==========================================================================
  // Sizes and byte colours
  // ==========================================================================
  localparam int unsigned LINKS    = NUM_PORTS - 1;
  localparam int unsigned HELD_W   = 8;
  localparam int unsigned INDEX_W  = 6;
  localparam int unsigned POS_W    = 4;
  localparam int unsigned PEND_W   = 6;
  localparam int unsigned WAIT_W   = 7;
  localparam int unsigned MAX_BYTE = 2 ** INDEX_W - 1;
  localparam logic [7:0]  FIRST_BAD_ADDR = 8'd10;

  // Cargo bytes carry their origin in bits [7:6], and bytes of the tracked
  // packet their byte index in bits [5:0]. Cargo of a packet that must be
  // spilled at its lookup (a first byte of 10 or more) has bits [5:0] all
  // ones, and no other cargo does. The switch examines only the first byte
  // of a packet, so the colours restrict no behaviour of it.
  localparam logic [1:0] COLOUR_OTHER  = 2'b00;
  localparam logic [1:0] COLOUR_BEFORE = 2'b01;
  localparam logic [1:0] COLOUR_AFTER  = 2'b10;
  localparam logic [1:0] COLOUR_TRACK  = 2'b11;
  localparam logic [INDEX_W-1:0] SPILL_MARK = '1;

  // ==========================================================================
  // Switch
  // ==========================================================================
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]   rx_credit;
  logic [NUM_PORTS-1:1]                tx_valid;
  logic [NUM_PORTS-1:1][VC_W-1:0]      tx_vc;
  logic [NUM_PORTS-1:1][DATA_W-1:0]    tx_data;
  logic [NUM_PORTS-1:1][BYTES_W-1:0]   tx_flag;
  logic [NUM_PORTS-1:1]                port_ready;
  logic [NUM_PORTS-1:1]                bc_rx_ready;
  logic [NUM_PORTS-1:1]                bc_tx_valid;
  logic [NUM_PORTS-1:1][BC_MSG_W-1:0]  bc_tx_msg;
  logic [31:0]                         prdata;
  logic                                pready;
  logic                                pslverr;
  logic [63:0]                         time_value;
  logic                                time_strobe;
  logic                                irq;

  grm_top u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (rx_valid),
      .rx_vc      (rx_vc),
      .rx_data    (rx_data),
      .rx_flag    (rx_flag),
      .rx_credit  (rx_credit),
      .tx_valid   (tx_valid),
      .tx_vc      (tx_vc),
      .tx_data    (tx_data),
      .tx_flag    (tx_flag),
      .tx_credit  (tx_credit),
      .link_up    ('1),
      .port_ready (port_ready),
      .bc_rx_valid('0),
      .bc_rx_msg  ('0),
      .bc_rx_ready(bc_rx_ready),
      .bc_tx_valid(bc_tx_valid),
      .bc_tx_msg  (bc_tx_msg),
      .bc_tx_ready('1),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      ('0),
      .pwdata     ('0),
      .pstrb      ('0),
      .pprot      ('0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .time_value (time_value),
      .time_strobe(time_strobe),
      .irq        (irq)
  );

  // ==========================================================================
  // Word decode
  // ==========================================================================
  // Position of the end marker, BYTES_W for a word full of data
  function automatic logic [POS_W-1:0] end_pos(logic [BYTES_W-1:0] flag);
    end_pos = POS_W'(BYTES_W);
    for (int k = BYTES_W - 1; k >= 0; k--) begin
      if (flag[k]) end_pos = POS_W'(k);
    end
  endfunction

  // Data bytes, then EOP or EEP, then FILL
  function automatic logic word_ok(logic [DATA_W-1:0] data, logic [BYTES_W-1:0] flag);
    logic ended;
    word_ok = 1'b1;
    ended   = 1'b0;
    for (int k = 0; k < BYTES_W; k++) begin
      if (ended) begin
        if (!flag[k] || data[8*k+:8] != 8'(CTRL_FILL)) word_ok = 1'b0;
      end else if (flag[k]) begin
        if (data[8*k+:8] != 8'(CTRL_EOP) && data[8*k+:8] != 8'(CTRL_EEP)) word_ok = 1'b0;
        ended = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Start of the run
  // ==========================================================================
  // Reset is applied in the first cycle only; the checks start in the next
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  logic [PORT_W-1:0] track_port_q;
  logic [VC_W-1:0]   track_vc_q;
  logic [PORT_W-1:0] track_dest_q;

  always_ff @(posedge clk) begin
    track_port_q <= track_port;
    track_vc_q   <= track_vc;
    track_dest_q <= track_dest;
  end

  // ==========================================================================
  // Receive codecs
  // ==========================================================================
  logic [NUM_PORTS-1:1][NUM_VCS-1:0][HELD_W-1:0] rx_held_q;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]             rx_open_q;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0][PORT_W-1:0] rx_dest_q;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]             rx_dest_ok_q;

  logic [NUM_PORTS-1:1][POS_W-1:0]  rx_end;
  logic [NUM_PORTS-1:1]             rx_head;
  logic [NUM_PORTS-1:1]             rx_tail;
  logic [NUM_PORTS-1:1][PORT_W-1:0] rx_dest;
  logic [NUM_PORTS-1:1]             rx_dest_ok;
  logic [NUM_PORTS-1:1]             rx_tracked_vc;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_rx_decode
    assign rx_end[p]        = end_pos(rx_flag[p]);
    assign rx_head[p]       = rx_valid[p] && !rx_open_q[p][rx_vc[p]];
    assign rx_tail[p]       = rx_valid[p] && rx_end[p] != POS_W'(BYTES_W);
    assign rx_dest[p]       = rx_head[p] ? PORT_W'(rx_data[p][7:0]) : rx_dest_q[p][rx_vc[p]];
    assign rx_dest_ok[p]    = rx_head[p] ? (rx_data[p][7:0] >= 8'd1 && rx_data[p][7:0] < 8'(NUM_PORTS))
                                         : rx_dest_ok_q[p][rx_vc[p]];
    assign rx_tracked_vc[p] = track_port_q == PORT_W'(p) && rx_vc[p] == track_vc_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_held_q    <= '0;
      rx_open_q    <= '0;
      rx_dest_q    <= '0;
      rx_dest_ok_q <= '0;
    end else begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          rx_held_q[p][v] <= rx_held_q[p][v] + HELD_W'(rx_credit[p][v])
                             - HELD_W'(rx_valid[p] && rx_vc[p] == VC_W'(v));
        end
        if (rx_valid[p]) begin
          rx_open_q[p][rx_vc[p]]    <= !rx_tail[p];
          rx_dest_q[p][rx_vc[p]]    <= rx_dest[p];
          rx_dest_ok_q[p][rx_vc[p]] <= rx_dest_ok[p];
        end
      end
    end
  end

  // ==========================================================================
  // Tracked packet on input
  // ==========================================================================
  // The tracked packet is the first one of the tracked input VC, addressed to
  // the tracked port with at least one cargo byte, whose head arrives while
  // track_pick is high
  typedef enum logic [1:0] {
    TRACK_WAIT = 2'd0,
    TRACK_OPEN = 2'd1,
    TRACK_DONE = 2'd2
  } track_state_e;

  track_state_e         in_state_q;
  logic [INDEX_W:0]     in_bytes_q;
  logic                 in_eep_q;
  logic [WAIT_W-1:0]    in_words_q;
  logic                 in_pick;
  logic                 in_word;
  logic [PORT_W-1:0]    tp;
  logic [INDEX_W:0]     in_next_bytes;

  assign tp      = track_port_q;
  assign in_pick = in_state_q == TRACK_WAIT && track_pick && rx_head[tp] && rx_tracked_vc[tp]
                   && rx_data[tp][7:0] == 8'(track_dest_q) && rx_end[tp] >= POS_W'(2);
  assign in_word = in_pick || (in_state_q == TRACK_OPEN && rx_valid[tp] && rx_tracked_vc[tp]);
  assign in_next_bytes = (in_pick ? '0 : in_bytes_q) + (INDEX_W + 1)'(rx_end[tp]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q <= TRACK_WAIT;
      in_bytes_q <= '0;
      in_eep_q   <= 1'b0;
      in_words_q <= '0;
    end else if (in_word) begin
      in_state_q <= rx_tail[tp] ? TRACK_DONE : TRACK_OPEN;
      in_bytes_q <= in_next_bytes;
      in_eep_q   <= rx_tail[tp] && rx_data[tp][8*rx_end[tp]+:8] == 8'(CTRL_EEP);
      in_words_q <= in_pick ? WAIT_W'(1) : in_words_q + WAIT_W'(1);
    end
  end

  // Colour and index expected of cargo byte k of a receive word. The proofs
  // also fix the rest of an untracked byte, because the switch moves cargo
  // without looking at it and free bits only slow the solver.
  function automatic logic cargo_ok(logic [7:0] value, logic [1:0] colour, logic [INDEX_W:0] index,
                                    logic spilled);
    if (colour == COLOUR_TRACK) cargo_ok = value == {COLOUR_TRACK, index[INDEX_W-1:0]};
    else if (spilled) cargo_ok = value == {colour, SPILL_MARK};
`ifdef FORMAL
    else cargo_ok = value == {colour, INDEX_W'(0)};
`else
    else cargo_ok = value[7:6] == colour && value[5:0] != SPILL_MARK;
`endif
  endfunction

  // ==========================================================================
  // Codec and stimulus rules
  // ==========================================================================
  logic [NUM_PORTS-1:1] rx_legal;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_rx_rules
    logic [1:0] colour;
    logic       legal;

    always_comb begin
      if (!rx_tracked_vc[p]) colour = COLOUR_OTHER;
      else if (p == tp && in_word) colour = COLOUR_TRACK;
      else if (in_state_q == TRACK_WAIT) colour = COLOUR_BEFORE;
      else colour = COLOUR_AFTER;

      legal = word_ok(rx_data[p], rx_flag[p]);
      if (rx_head[p] && (rx_end[p] == '0 || (!rx_dest_ok[p] && rx_data[p][7:0] < FIRST_BAD_ADDR)))
        legal = 1'b0;
      for (int k = 0; k < BYTES_W; k++) begin
        if (POS_W'(k) < rx_end[p] && !(rx_head[p] && k == 0)) begin
          if (!cargo_ok(rx_data[p][8*k+:8], colour,
                        (p == tp && in_word) ? ((in_pick ? '0 : in_bytes_q) + (INDEX_W + 1)'(k)) : '0,
                        !rx_dest_ok[p]))
            legal = 1'b0;
        end
      end

      // The tracked packet ends by byte MAX_BYTE
      if (p == tp && in_word && rx_end[p] == POS_W'(BYTES_W)
          && in_next_bytes + (INDEX_W + 1)'(BYTES_W) > (INDEX_W + 1)'(MAX_BYTE + 1))
        legal = 1'b0;
    end

    assign rx_legal[p] = !rx_valid[p] || (legal && port_ready[p] && rx_held_q[p][rx_vc[p]] != '0);
  end

  // ==========================================================================
  // Transmit sinks
  // ==========================================================================
  logic [NUM_PORTS-1:1][NUM_VCS-1:0][HELD_W-1:0] tx_held_q;
  logic [NUM_PORTS-1:1]                          tx_sink_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_held_q <= '0;
    end else begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          tx_held_q[p][v] <= tx_held_q[p][v] + HELD_W'(tx_credit[p][v])
                             - HELD_W'(tx_valid[p] && tx_vc[p] == VC_W'(v));
        end
      end
    end
  end

  // A sink grants at most SINK_CREDITS words ahead and only while the port is up
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_tx_rules
    logic legal;
    always_comb begin
      legal = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (tx_credit[p][v] && (!port_ready[p] || tx_held_q[p][v] >= HELD_W'(SINK_CREDITS))) legal = 1'b0;
      end
    end
    assign tx_sink_legal[p] = legal;
  end

  // ==========================================================================
  // Packets owed per output VC
  // ==========================================================================
  // Every VC v is in VN v after reset, so a path-addressed packet from input
  // VC v leaves on VC v of the port its first byte names
  logic [NUM_PORTS-1:1][NUM_VCS-1:0][PEND_W-1:0] owed_q;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]             owed_in;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]             owed_out;

  always_comb begin
    owed_in  = '0;
    owed_out = '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (rx_tail[p] && rx_dest_ok[p]) owed_in[rx_dest[p]][rx_vc[p]] = 1'b1;
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (tx_valid[p] && tx_flag[p] != '0) owed_out[p][tx_vc[p]] = 1'b1;
    end
  end

  // Two inputs may end packets for one output VC in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int q = 1; q < NUM_PORTS; q++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic [PEND_W-1:0] arrived;
          arrived = '0;
          for (int p = 1; p < NUM_PORTS; p++) begin
            if (rx_tail[p] && rx_dest_ok[p] && rx_dest[p] == PORT_W'(q) && rx_vc[p] == VC_W'(v))
              arrived = arrived + PEND_W'(1);
          end
          owed_q[q][v] <= owed_q[q][v] + arrived - PEND_W'(owed_out[q][v]);
        end
      end
    end
  end

  // A packet spilled at its lookup leaves no mark on the pins, so the switch
  // counts as empty only while no such packet has arrived since reset
  logic spill_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_seen_q <= 1'b0;
    end else begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (rx_head[p] && !rx_dest_ok[p]) spill_seen_q <= 1'b1;
      end
    end
  end

  logic switch_drained;
  logic switch_empty;
  always_comb begin
    switch_drained = 1'b1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (owed_q[p][v] != '0 || rx_open_q[p][v]) switch_drained = 1'b0;
      end
    end
  end

  assign switch_empty = switch_drained && !spill_seen_q;

  // ==========================================================================
  // Transmit monitor
  // ==========================================================================
  logic [NUM_PORTS-1:1][NUM_VCS-1:0] tx_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q <= '0;
    end else begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (tx_valid[p]) tx_open_q[p][tx_vc[p]] <= tx_flag[p] == '0;
      end
    end
  end

  // Tracked packet on its output VC
  track_state_e      out_state_q;
  logic [INDEX_W:0]  out_index_q;
  logic [PORT_W-1:0] tq;
  logic              out_first;
  logic              out_cont;
  logic              out_word;
  logic              out_end;
  logic [INDEX_W:0]  out_base;
  logic              out_bytes_ok;

  assign tq        = track_dest_q;
  assign out_first = tx_valid[tq] && tx_vc[tq] == track_vc_q && !tx_open_q[tq][track_vc_q]
                     && !tx_flag[tq][0] && tx_data[tq][7:6] == COLOUR_TRACK;
  assign out_cont  = tx_valid[tq] && tx_vc[tq] == track_vc_q && out_state_q == TRACK_OPEN;
  assign out_word  = out_first || out_cont;
  assign out_end   = out_word && tx_flag[tq] != '0;
  assign out_base  = out_first ? (INDEX_W + 1)'(1) : out_index_q;

  // Every byte of a tracked word is the next byte received, or the end
  // marker at the packet's own length and with its own value
  always_comb begin
    logic ended;
    out_bytes_ok = 1'b1;
    ended        = 1'b0;
    for (int k = 0; k < BYTES_W; k++) begin
      logic [INDEX_W:0] index;
      index = out_base + (INDEX_W + 1)'(k);
      if (!ended && !tx_flag[tq][k]) begin
        if (tx_data[tq][8*k+:8] != {COLOUR_TRACK, index[INDEX_W-1:0]} || index >= in_bytes_q)
          out_bytes_ok = 1'b0;
      end else if (!ended) begin
        ended = 1'b1;
        if (in_state_q != TRACK_DONE || index != in_bytes_q
            || tx_data[tq][8*k+:8] != (in_eep_q ? 8'(CTRL_EEP) : 8'(CTRL_EOP)))
          out_bytes_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= TRACK_WAIT;
      out_index_q <= '0;
    end else if (out_word) begin
      out_state_q <= out_end ? TRACK_DONE : TRACK_OPEN;
      out_index_q <= out_base + (INDEX_W + 1)'(BYTES_W);
    end
  end

  // Colours seen on every transmit port
  logic [NUM_PORTS-1:1] tx_has_track;
  logic [NUM_PORTS-1:1] tx_has_before;
  logic [NUM_PORTS-1:1] tx_has_after;
  logic [NUM_PORTS-1:1] tx_has_spilled;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_tx_colours
    always_comb begin
      tx_has_track[p]  = 1'b0;
      tx_has_before[p] = 1'b0;
      tx_has_after[p]  = 1'b0;
      tx_has_spilled[p] = 1'b0;
      for (int k = 0; k < BYTES_W; k++) begin
        if (tx_valid[p] && !tx_flag[p][k]) begin
          if (tx_data[p][8*k+6+:2] == COLOUR_TRACK) tx_has_track[p] = 1'b1;
          if (tx_data[p][8*k+6+:2] == COLOUR_BEFORE) tx_has_before[p] = 1'b1;
          if (tx_data[p][8*k+6+:2] == COLOUR_AFTER) tx_has_after[p] = 1'b1;
          if (tx_data[p][8*k+6+:2] != COLOUR_TRACK && tx_data[p][8*k+:INDEX_W] == SPILL_MARK)
            tx_has_spilled[p] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Progress of the tracked head
  // ==========================================================================
  // The bound applies when the switch is empty as the tracked head arrives,
  // its words follow back to back, nothing else arrives and the sink keeps
  // its credits topped up, which is the unloaded case of the latency figure
  logic              quiet_q;
  logic [WAIT_W-1:0] age_q;
  logic              quiet_now;
  logic              sink_topped;
  logic              other_word;

  assign sink_topped = tx_credit[tq][track_vc_q] || tx_held_q[tq][track_vc_q] >= HELD_W'(SINK_CREDITS);

  always_comb begin
    other_word = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (rx_valid[p] && !(p == tp && in_word)) other_word = 1'b1;
    end
  end

  assign quiet_now = in_pick ? (switch_empty && !other_word && sink_topped)
                             : (quiet_q && !other_word && sink_topped
                                && !(in_state_q == TRACK_OPEN && !in_word));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
      age_q   <= '0;
    end else begin
      if (in_pick || (in_state_q != TRACK_WAIT && out_state_q != TRACK_DONE)) quiet_q <= quiet_now;
      if (in_pick) age_q <= WAIT_W'(1);
      else if (in_state_q != TRACK_WAIT && age_q != '1) age_q <= age_q + WAIT_W'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic check_on;
  assign check_on = started_q && rst_n;

  // Environment
  logic env_ok;
  assign env_ok = (&rx_legal) && (&tx_sink_legal);

  // Pins and credits
  logic [NUM_PORTS-1:1] p_word_format;
  logic [NUM_PORTS-1:1] p_tx_credit;
  logic [NUM_PORTS-1:1] p_rx_credit;
  logic [NUM_PORTS-1:1] p_owed;
  logic [NUM_PORTS-1:1] p_track_only_own;
  logic [NUM_PORTS-1:1] p_track_vc;
  logic [NUM_PORTS-1:1] p_order;
  logic [NUM_PORTS-1:1] p_spilled;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port_props
    assign p_word_format[p]    = !tx_valid[p] || word_ok(tx_data[p], tx_flag[p]);
    assign p_tx_credit[p]      = !tx_valid[p] || tx_held_q[p][tx_vc[p]] != '0;
    assign p_rx_credit[p]      = rx_credit[p] == '0 || port_ready[p];
    assign p_owed[p]           = !(tx_valid[p] && tx_flag[p] != '0) || owed_q[p][tx_vc[p]] != '0;
    assign p_track_only_own[p] = !tx_has_track[p] || (p == tq && out_word);
    assign p_track_vc[p]       = !(tx_has_track[p] || tx_has_before[p] || tx_has_after[p])
                                 || tx_vc[p] == track_vc_q;
    assign p_spilled[p]        = !tx_has_spilled[p];
    assign p_order[p]          = !(p == tq && tx_vc[p] == track_vc_q)
                                 || ((!tx_has_before[p] || (out_state_q == TRACK_WAIT && !out_word))
                                     && (!tx_has_after[p] || out_state_q == TRACK_DONE));
  end

  // Tracked packet
  logic p_track_whole;
  logic p_track_once;
  logic p_latency_head;
  logic p_latency_tail;

  assign p_track_whole  = !out_word || out_bytes_ok;
  assign p_track_once   = !out_first || out_state_q == TRACK_WAIT;
  assign p_latency_head = !(quiet_q && out_state_q == TRACK_WAIT && !out_word
                            && age_q >= WAIT_W'(LATENCY_BOUND));
  // The second output word of a deleted tail is owed and granted on its
  // own, through the whole matcher pipeline once the tail has committed, so
  // the end may leave up to TAIL_OWED cycles after the word stream's pace
  assign p_latency_tail = !(quiet_q && in_state_q == TRACK_DONE && out_state_q != TRACK_DONE && !out_end
                            && age_q >= WAIT_W'(LATENCY_BOUND + TAIL_OWED) + in_words_q);

`ifdef FORMAL
  always_comb begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
    if (started_q) begin
      assume (track_port == track_port_q);
      assume (track_vc == track_vc_q);
      assume (track_dest == track_dest_q);
    end
    assume (track_port >= PORT_W'(1) && track_port < PORT_W'(NUM_PORTS));
    assume (track_dest >= PORT_W'(1) && track_dest < PORT_W'(NUM_PORTS));
    if (check_on) assume (env_ok);

    // Words not marked valid carry nothing, which spares the solver free bits
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!rx_valid[p]) assume (rx_vc[p] == '0 && rx_data[p] == '0 && rx_flag[p] == '0);
    end
  end

  always_comb begin
    if (check_on && CHECKS[0]) begin
      a_word_format :    assert (&p_word_format);
      a_track_only_own : assert (&p_track_only_own);
      a_track_vc :       assert (&p_track_vc);
      a_order :          assert (&p_order);
      a_spilled :        assert (&p_spilled);
      a_track_whole :    assert (p_track_whole);
      a_track_once :     assert (p_track_once);
    end
    if (check_on && CHECKS[1]) begin
      a_tx_credit :      assert (&p_tx_credit);
      a_rx_credit :      assert (&p_rx_credit);
      a_owed :           assert (&p_owed);
    end
    if (check_on && CHECKS[2]) begin
      a_latency_head :   assert (p_latency_head);
      a_latency_tail :   assert (p_latency_tail);
    end
  end

  always_comb begin
    if (check_on) begin
      c_track_done :  cover (out_end && in_words_q >= WAIT_W'(2));
      c_quiet_done :  cover (out_end && quiet_q);
      c_order :       cover (out_first && owed_q[tq][track_vc_q] >= PEND_W'(2));
      c_contention :  cover (tx_valid[tq] && tx_vc[tq] == track_vc_q && !tx_has_track[tq]
                             && in_state_q == TRACK_OPEN && out_state_q == TRACK_WAIT);
    end
  end
`else
  // Simulation twins: the stimulus must keep the rules the proof assumes
  a_env :            assert property (@(posedge clk) disable iff (!check_on) env_ok);
  a_word_format :    assert property (@(posedge clk) disable iff (!check_on) &p_word_format);
  a_tx_credit :      assert property (@(posedge clk) disable iff (!check_on) &p_tx_credit);
  a_rx_credit :      assert property (@(posedge clk) disable iff (!check_on) &p_rx_credit);
  a_owed :           assert property (@(posedge clk) disable iff (!check_on) &p_owed);
  a_track_only_own : assert property (@(posedge clk) disable iff (!check_on) &p_track_only_own);
  a_track_vc :       assert property (@(posedge clk) disable iff (!check_on) &p_track_vc);
  a_order :          assert property (@(posedge clk) disable iff (!check_on) &p_order);
  a_spilled :        assert property (@(posedge clk) disable iff (!check_on) &p_spilled);
  a_track_whole :    assert property (@(posedge clk) disable iff (!check_on) out_word |-> out_bytes_ok);
  a_track_once :     assert property (@(posedge clk) disable iff (!check_on) out_first |-> out_state_q == TRACK_WAIT);
  a_latency_head :   assert property (@(posedge clk) disable iff (!check_on) p_latency_head);
  a_latency_tail :   assert property (@(posedge clk) disable iff (!check_on) p_latency_tail);
`endif

endmodule

// ============================================================================
// grm_rxp.sv : receive port, framing and credit checks
// ============================================================================

module grm_rxp
  import grm_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The port number is only read by the bound checker.
    parameter int unsigned PORT = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  link_word_t                 codec_rxp_word,
    input  logic                       codec_rxp_link_up,
    input  logic                       cfg_rxp_port_enable,
    input  logic                       ibuf_rxp_flush,
    input  logic         [NUM_VCS-1:0] ibuf_rxp_credit,
    output logic         [NUM_VCS-1:0] rxp_codec_credit,
    output logic                       rxp_codec_port_ready,
    output logic                       rxp_port_up,
    output logic                       rxp_txp_port_up,
    output logic                       rxp_txp_ready_next,
    output logic                       rxp_conn_port_up,
    output logic                       rxp_xsch_port_up,
    output logic                       rxp_cfg_port_up,
    output logic                       rxp_bcst_port_up,
    output rx_write_t                  rxp_ibuf_write,
    output port_events_t               rxp_stat_events
);

  // A VC holds at most its quota plus the share limit (16 + 112)
  localparam int unsigned CREDIT_W = 8;

  typedef logic [CREDIT_W-1:0] credit_cnt_t;

  localparam word_t EEP_WORD = '{flag: '1, data: DATA_W'(CTRL_EEP)};

  logic               port_ready_q;
  logic               port_up_q;
  logic               port_up_next;
  logic [NUM_VCS-1:0] open_q;
  logic [NUM_VCS-1:0] open_next;
  logic [NUM_VCS-1:0] discard_q;
  logic [NUM_VCS-1:0] discard_next;
  logic [NUM_VCS-1:0] credit_q;
  logic [NUM_VCS-1:0] recycle;

  // ==========================================================================
  // Port state
  // ==========================================================================
  // port_up stays low after a fall until every open packet has been closed,
  // so that a new packet can never follow an unclosed one on the same VC.
  logic               port_ready_next;

  assign port_ready_next = cfg_rxp_port_enable && !ibuf_rxp_flush;
  assign port_up_next    = port_ready_next && codec_rxp_link_up && (port_up_q || open_next == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q <= 1'b0;
      port_up_q    <= 1'b0;
    end else begin
      port_ready_q <= port_ready_next;
      port_up_q    <= port_up_next;
    end
  end

  assign rxp_codec_port_ready = port_ready_q;
  assign rxp_port_up          = port_up_q;

  // The transmit port registers tx_valid, so it needs port_ready a cycle early
  assign rxp_txp_ready_next   = port_ready_next;

  // Copies of port_up
  // The allocator, the matcher and the other units each take port_up from a
  // flop of their own, loaded exactly as port_up_q, so that no one flop
  // drives the loads of several units. Only port_up_next crosses the block.
  localparam int unsigned COPY_TXP   = 0;
  localparam int unsigned COPY_CONN  = 1;
  localparam int unsigned COPY_XSCH  = 2;
  localparam int unsigned COPY_CFG   = 3;
  localparam int unsigned COPY_BCST  = 4;
  localparam int unsigned NUM_COPIES = 5;

  logic [NUM_COPIES-1:0] port_up_copy;

  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    grm_copy_reg u_port_up (
        .clk        (clk),
        .rst_n      (rst_n),
        .copy_enable(1'b1),
        .copy_d     (port_up_next),
        .copy_q     (port_up_copy[c])
    );
  end

  assign rxp_txp_port_up  = port_up_copy[COPY_TXP];
  assign rxp_conn_port_up = port_up_copy[COPY_CONN];
  assign rxp_xsch_port_up = port_up_copy[COPY_XSCH];
  assign rxp_cfg_port_up  = port_up_copy[COPY_CFG];
  assign rxp_bcst_port_up = port_up_copy[COPY_BCST];

  // ==========================================================================
  // Credits to the codec
  // ==========================================================================
  credit_cnt_t [NUM_VCS-1:0] pending_q;
  credit_cnt_t [NUM_VCS-1:0] outstanding_q;
  logic        [NUM_VCS-1:0] credit_next;
  logic        [NUM_VCS-1:0] consume;
  logic                      codec_accept;
  logic                      codec_credit_ok;

  logic                      credit_keep;

  // A word dropped after taking a credit leaves its ibuf word unused, so its
  // credit goes back to the codec. Credits wait in pending_q and leave at one
  // per VC and cycle.
  //
  // ibuf forgets its issued credits at the end of a cycle with port_up low.
  // A credit is therefore passed on only while port_up is high in this cycle
  // and the next, or after a one-cycle fall a late ibuf credit could reach
  // the codec after ibuf had forgotten it.
  assign credit_keep = port_up_next && port_up_q;

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      credit_next[vc] = credit_keep && (pending_q[vc] != '0 || ibuf_rxp_credit[vc] || recycle[vc]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      credit_q  <= '0;
    end else begin
      credit_q <= credit_next;
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (!credit_keep) begin
          pending_q[vc] <= '0;
        end else begin
          pending_q[vc] <= pending_q[vc] + credit_cnt_t'(ibuf_rxp_credit[vc]) +
              credit_cnt_t'(recycle[vc]) - credit_cnt_t'(credit_next[vc]);
        end
      end
    end
  end

  assign rxp_codec_credit = credit_q;

  // A word is void in a cycle with link_up low. A credit pulsed in this
  // cycle is usable from the next one, so it is not counted yet.
  assign codec_accept    = codec_rxp_word.valid && port_up_q && codec_rxp_link_up;
  assign codec_credit_ok = outstanding_q[codec_rxp_word.vc] != '0;

  always_comb begin
    consume = '0;
    consume[codec_rxp_word.vc] = codec_accept && codec_credit_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (!port_up_next) begin
          outstanding_q[vc] <= '0;
        end else begin
          outstanding_q[vc] <= outstanding_q[vc] + credit_cnt_t'(credit_q[vc]) -
              credit_cnt_t'(consume[vc]);
        end
      end
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic             in_valid_q;
  logic             in_credit_ok_q;
  logic  [VC_W-1:0] in_vc_q;
  word_t            in_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= codec_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_credit_ok_q <= 1'b0;
      in_vc_q        <= '0;
      in_word_q      <= '0;
    end else if (codec_accept) begin
      in_credit_ok_q <= codec_credit_ok;
      in_vc_q        <= codec_rxp_word.vc;
      in_word_q      <= codec_rxp_word.word;
    end
  end

  // ==========================================================================
  // Framing check
  // ==========================================================================
  logic  [BYTES_W-1:0] byte_end;
  logic  [BYTES_W-1:0] byte_bad;
  logic  [BYTES_W-1:0] byte_stop;
  logic  [BYTES_W-1:0] stop_first;
  logic  [BYTES_W-1:0] stop_after;
  logic                framing_error;
  logic                has_end;
  logic                word_tail;
  logic                word_eep;
  word_t               checked_word;

  // A byte is bad if it is an unknown control, a FILL before the end marker,
  // or any data or end marker after it
  always_comb begin
    logic       end_seen;
    logic [7:0] value;
    end_seen = 1'b0;
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      value = in_word_q.data[8*k+:8];
      byte_end[k] = in_word_q.flag[k] && (value == CTRL_EOP || value == CTRL_EEP);
      if (!in_word_q.flag[k]) begin
        byte_bad[k] = end_seen;
      end else if (value == CTRL_FILL) begin
        byte_bad[k] = !end_seen;
      end else begin
        byte_bad[k] = !byte_end[k] || end_seen;
      end
      end_seen = end_seen || byte_end[k];
    end
  end

  // The word stops at its first end marker or first bad byte, whichever
  // comes first. On an error that byte becomes EEP and FILL follows.
  assign byte_stop     = byte_end | byte_bad;
  assign stop_first    = byte_stop & ~(byte_stop - 1'b1);
  assign stop_after    = ~((stop_first << 1) - 1'b1);
  assign framing_error = byte_bad != '0;
  assign has_end       = byte_end != '0;
  assign word_tail     = byte_stop != '0;

  always_comb begin
    checked_word = in_word_q;
    word_eep     = framing_error;
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      if (stop_first[k] && in_word_q.data[8*k+:8] == CTRL_EEP) begin
        word_eep = 1'b1;
      end
      if (framing_error && stop_first[k]) begin
        checked_word.flag[k]      = 1'b1;
        checked_word.data[8*k+:8] = CTRL_EEP;
      end else if (framing_error && stop_after[k]) begin
        checked_word.flag[k]      = 1'b1;
        checked_word.data[8*k+:8] = CTRL_FILL;
      end
    end
  end

  // ==========================================================================
  // Word decision
  // ==========================================================================
  logic            in_live;
  logic            credit_error;
  logic            discarding;
  logic            in_order;
  logic            word_head;
  logic            empty_packet;
  logic            write_word;
  logic            close_on_error;
  logic            close_on_down;
  logic [VC_W-1:0] close_vc;

  // A word accepted in the last cycle before the port fell is still
  // written, and the closes follow it
  assign in_live        = in_valid_q;
  assign credit_error   = in_live && !in_credit_ok_q;
  assign discarding     = in_live && in_credit_ok_q && discard_q[in_vc_q];
  assign in_order       = in_live && in_credit_ok_q && !discard_q[in_vc_q];
  assign word_head      = !open_q[in_vc_q];
  assign empty_packet   = in_order && word_head && stop_first[0];
  assign write_word     = in_order && !empty_packet;
  assign close_on_error = credit_error && open_q[in_vc_q];

  // Closes after a port fall go lowest VC first, one per cycle
  always_comb begin
    close_vc = '0;
    for (int k = NUM_VCS - 1; k >= 0; k--) begin
      if (open_q[k]) close_vc = VC_W'(k);
    end
  end

  assign close_on_down = !port_up_q && !in_valid_q && open_q != '0;

  always_comb begin
    recycle = '0;
    recycle[in_vc_q] = discarding || empty_packet;
  end

  // ==========================================================================
  // Per-VC packet state
  // ==========================================================================
  always_comb begin
    open_next    = open_q;
    discard_next = discard_q;
    if (close_on_down) begin
      open_next[close_vc] = 1'b0;
    end else if (credit_error) begin
      open_next[in_vc_q]    = 1'b0;
      discard_next[in_vc_q] = !has_end;
    end else if (discarding) begin
      discard_next[in_vc_q] = !has_end;
    end else if (in_order) begin
      discard_next[in_vc_q] = framing_error && !has_end;
      if (write_word) open_next[in_vc_q] = !word_tail;
    end

    // The codec starts afresh after a fall, so nothing is discarded
    if (!port_up_q) discard_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      discard_q <= '0;
    end else begin
      open_q    <= open_next;
      discard_q <= discard_next;
    end
  end

  // ==========================================================================
  // Write to ibuf
  // ==========================================================================
  word_t     write_data;
  ecc_word_t write_ecc;

  assign write_data = write_word ? checked_word : EEP_WORD;

  grm_secded_enc u_enc (
      .word    (write_data),
      .ecc_word(write_ecc)
  );

  always_comb begin
    rxp_ibuf_write            = '0;
    rxp_ibuf_write.valid      = write_word || close_on_error || close_on_down;
    rxp_ibuf_write.close      = close_on_error || close_on_down;
    rxp_ibuf_write.vc         = close_on_down ? close_vc : in_vc_q;
    rxp_ibuf_write.ecc_word   = write_ecc;
    rxp_ibuf_write.head       = write_word && word_head;
    rxp_ibuf_write.addr_byte  = write_data.data[7:0];
    rxp_ibuf_write.tail       = close_on_error || close_on_down || (write_word && word_tail);
    rxp_ibuf_write.tail_past0 = write_word && word_tail && !stop_first[0];
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  port_events_t events_next;

  always_comb begin
    events_next = '0;
    events_next.rx_packet = rxp_ibuf_write.valid && rxp_ibuf_write.tail;
    events_next.rx_eep = close_on_error || close_on_down || (write_word && word_tail && word_eep);
    events_next.rx_vc = events_next.rx_packet ? rxp_ibuf_write.vc : '0;
    events_next.err_framing = in_order && (framing_error || empty_packet);
    events_next.err_credit = credit_error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_stat_events <= '0;
    end else begin
      rxp_stat_events <= events_next;
    end
  end

endmodule

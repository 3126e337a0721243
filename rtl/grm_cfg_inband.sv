// ============================================================================
// grm_cfg_inband.sv : in-band command engine on port 0
// ============================================================================

module grm_cfg_inband
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port 0 transmit side, command packets from the router
    input  link_word_t               txp_cfg_word,
    output logic       [NUM_VCS-1:0] cfg_txp_credit,

    // Port 0 receive side, replies to the router
    output link_word_t               cfg_rxp_word,
    input  logic       [NUM_VCS-1:0] rxp_cfg_credit,
    output logic                     cfg_rxp_link_up,
    input  logic                     rxp_cfg_port_ready,
    input  logic                     rxp_cfg_port_up,

    // Register access, held until acknowledged
    output logic                  inband_cfg_req,
    output logic                  inband_cfg_write,
    output logic [APB_ADDR_W-1:0] inband_cfg_addr,
    output logic [          31:0] inband_cfg_wdata,
    input  logic                  cfg_inband_ack,
    input  logic                  cfg_inband_error,
    input  logic [          31:0] cfg_inband_rdata,

    // One pulse per refused command packet
    output logic inband_cfg_refused
);

  localparam int unsigned CMD_WORDS = 64;
  localparam int unsigned CMD_ADDR_W = $clog2(CMD_WORDS);
  localparam int unsigned CMD_COUNT_W = CMD_ADDR_W + 1;
  localparam int unsigned CMD_BYTES_W = CMD_ADDR_W + 3;
  localparam int unsigned MAX_PATH = 16;
  localparam int unsigned WINDOW = 2;
  localparam int unsigned OUT_CREDIT_W = 2;
  localparam int unsigned IN_CREDIT_W = 8;
  localparam int unsigned POS_W = $clog2(BYTES_W);

  localparam logic [7:0] OP_READ = 8'd1;
  localparam logic [7:0] OP_WRITE = 8'd2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RECEIVE,
    ST_CHECK,
    ST_EXEC_READ,
    ST_EXEC_TAKE,
    ST_EXEC_NEXT,
    ST_EXEC_ACCESS,
    ST_EXEC_WRITE,
    ST_EXEC_FETCH,
    ST_EXEC_FLUSH,
    ST_REPLY_READ,
    ST_REPLY_TAKE,
    ST_REPLY_FORM,
    ST_REPLY_SEND
  } state_e;

  // End marker of a word: the first flagged byte ends the packet
  typedef struct packed {
    logic             tail;
    logic [POS_W-1:0] pos;
    logic             good;
  } word_end_t;

  typedef struct packed {
    logic [7:0]  opcode;
    logic [7:0]  zero;
    logic [15:0] addr;
    logic [31:0] data;
  } command_t;

  function automatic word_end_t word_end(word_t word);
    word_end_t result;
    result = '0;
    for (int k = BYTES_W - 1; k >= 0; k--) begin
      if (word.flag[k]) begin
        result.tail = 1'b1;
        result.pos  = POS_W'(k);
        result.good = word.data[8*k+:8] == CTRL_EOP;
      end
    end
    return result;
  endfunction

  // Command bytes are little-endian on the wire
  function automatic command_t command_from_bytes(logic [DATA_W-1:0] bytes);
    command_t command;
    command.opcode = bytes[7:0];
    command.zero   = bytes[15:8];
    command.addr   = bytes[31:16];
    command.data   = bytes[63:32];
    return command;
  endfunction

  state_e                   state_q;
  state_e                   state_d;
  logic                     port_up;
  logic   [       VC_W-1:0] cur_vc_q;
  logic   [CMD_COUNT_W-1:0] word_count_q;

  // The router sees a codec whose link is up whenever the block is out of
  // reset. Its credits count only while the receive side of port 0 is up.
  assign port_up = rxp_cfg_port_ready && rxp_cfg_port_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rxp_link_up <= 1'b0;
    end else begin
      cfg_rxp_link_up <= 1'b1;
    end
  end

  // ==========================================================================
  // Arriving words
  // ==========================================================================
  logic      arrive;
  logic      arrive_packet;
  logic      arrive_park;
  word_end_t arrive_end;

  assign arrive        = txp_cfg_word.valid && port_up;
  assign arrive_packet = arrive && state_q == ST_RECEIVE && txp_cfg_word.vc == cur_vc_q;
  assign arrive_park   = arrive && !arrive_packet;
  assign arrive_end    = word_end(txp_cfg_word.word);

  // ==========================================================================
  // Parked first words, one per VC
  // ==========================================================================
  // Every VC that is not being received holds one credit or one parked
  // word, so the engine sees which VCs have a packet and picks among them.
  logic      [NUM_VCS-1:0] park_valid_q;
  word_t     [NUM_VCS-1:0] park_word_q;
  logic      [NUM_VCS-1:0] park_take;
  logic      [NUM_VCS-1:0] rr_prio_q;
  logic      [NUM_VCS-1:0] grant;
  logic                    grant_any;
  logic      [   VC_W-1:0] grant_vc;
  word_t                   grant_word;
  word_end_t               grant_end;

  grm_rr_arb #(
      .N(NUM_VCS)
  ) u_arb (
      .req (park_valid_q),
      .prio(rr_prio_q),
      .gnt (grant)
  );

  assign grant_any = state_q == ST_IDLE && port_up && park_valid_q != '0;
  assign park_take = grant_any ? grant : '0;

  always_comb begin
    grant_vc   = '0;
    grant_word = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (grant[v]) begin
        grant_vc   = VC_W'(v);
        grant_word = park_word_q[v];
      end
    end
  end

  assign grant_end = word_end(grant_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!port_up || park_take[v]) begin
          park_valid_q[v] <= 1'b0;
        end else if (arrive_park && txp_cfg_word.vc == VC_W'(v)) begin
          park_valid_q[v] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_word_q <= '0;
    end else if (arrive_park) begin
      park_word_q[txp_cfg_word.vc] <= txp_cfg_word.word;
    end
  end

  // Pointer past the VC served last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_prio_q <= '1;
    end else if (grant_any) begin
      rr_prio_q <= ~((grant << 1) - NUM_VCS'(1));
    end
  end

  // ==========================================================================
  // Credits to the router
  // ==========================================================================
  logic [    NUM_VCS-1:0][OUT_CREDIT_W-1:0] out_credit_q;
  logic [    NUM_VCS-1:0]                   credit_issue;
  logic [    NUM_VCS-1:0]                   credit_use;
  logic [CMD_COUNT_W-1:0]                   allowed;

  // The VC being received runs a window of two credits up to the 64-word
  // limit, and past it while an oversized packet drains. A tail leaves at
  // most one credit behind, which then serves as the VC's parking credit.
  always_comb begin
    allowed = word_count_q + CMD_COUNT_W'(out_credit_q[cur_vc_q]);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (state_q == ST_RECEIVE && cur_vc_q == VC_W'(v)) begin
        credit_issue[v] = out_credit_q[v] < OUT_CREDIT_W'(WINDOW) &&
                          (word_count_q == CMD_COUNT_W'(CMD_WORDS) ||
                           allowed < CMD_COUNT_W'(CMD_WORDS));
      end else begin
        credit_issue[v] = out_credit_q[v] == '0 && !park_valid_q[v];
      end
      credit_issue[v] = credit_issue[v] && port_up;
      credit_use[v]   = arrive && txp_cfg_word.vc == VC_W'(v);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q   <= '0;
      cfg_txp_credit <= '0;
    end else begin
      cfg_txp_credit <= credit_issue;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!port_up) begin
          out_credit_q[v] <= '0;
        end else if (credit_issue[v] != credit_use[v]) begin
          out_credit_q[v] <= credit_issue[v] ? out_credit_q[v] + 1'b1 : out_credit_q[v] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Command buffer
  // ==========================================================================
  logic                  ram_ce;
  logic                  ram_we;
  logic [CMD_ADDR_W-1:0] ram_addr;
  logic [    DATA_W-1:0] ram_wdata;
  logic [    DATA_W-1:0] ram_rdata;

  grm_ram_1p #(
      .WORDS(CMD_WORDS),
      .WIDTH(DATA_W)
  ) u_cmd_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Packet bounds
  // ==========================================================================
  logic [            7:0] path_len_q;
  logic [ CMD_ADDR_W-1:0] end_word_q;
  logic [      POS_W-1:0] end_pos_q;
  logic                   end_good_q;
  logic                   oversize_q;
  logic                   cancel_q;
  logic                   load_first;
  logic                   store_word;
  logic                   tail_now;
  logic [      POS_W-1:0] tail_pos;
  logic                   tail_good;

  logic [CMD_BYTES_W-1:0] packet_bytes;
  logic [CMD_BYTES_W-1:0] header_bytes;
  logic [CMD_BYTES_W-1:0] command_bytes;
  logic                   refuse;
  logic                   reply_empty;

  assign load_first = grant_any;
  assign store_word = arrive_packet && word_count_q != CMD_COUNT_W'(CMD_WORDS);
  assign tail_now = (load_first && grant_end.tail) || (arrive_packet && arrive_end.tail);
  assign tail_pos = load_first ? grant_end.pos : arrive_end.pos;
  assign tail_good = load_first ? grant_end.good : arrive_end.good;

  // The packet holds the path length, the path and whole commands
  assign packet_bytes = {end_word_q, end_pos_q};
  assign header_bytes = CMD_BYTES_W'(path_len_q) + 1'b1;
  assign command_bytes = packet_bytes - header_bytes;
  assign refuse = !end_good_q || oversize_q || packet_bytes == '0 ||
                  path_len_q > 8'(MAX_PATH) || packet_bytes < header_bytes ||
                  command_bytes[2:0] != '0;
  assign reply_empty = packet_bytes == CMD_BYTES_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_vc_q     <= '0;
      word_count_q <= '0;
      path_len_q   <= '0;
      oversize_q   <= 1'b0;
    end else if (load_first) begin
      cur_vc_q     <= grant_vc;
      word_count_q <= CMD_COUNT_W'(1);
      path_len_q   <= grant_word.data[7:0];
      oversize_q   <= 1'b0;
    end else if (arrive_packet) begin
      if (store_word) begin
        word_count_q <= word_count_q + 1'b1;
      end else begin
        oversize_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_word_q <= '0;
      end_pos_q  <= '0;
      end_good_q <= 1'b0;
    end else if (tail_now) begin
      end_word_q <= load_first ? '0 : word_count_q[CMD_ADDR_W-1:0];
      end_pos_q  <= tail_pos;
      end_good_q <= tail_good;
    end
  end

  // A reply still to be built when the port goes down is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q <= 1'b0;
    end else if (state_q == ST_IDLE) begin
      cancel_q <= 1'b0;
    end else if (!port_up) begin
      cancel_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inband_cfg_refused <= 1'b0;
    end else begin
      inband_cfg_refused <= state_q == ST_CHECK && refuse;
    end
  end

  // ==========================================================================
  // Command execution
  // ==========================================================================
  // The buffer is rewritten in place: command k becomes result k at the same
  // bytes, so the reply is the buffer shifted down by one byte. A command
  // starts at byte offset (N+1) mod 8 and spans two buffer words, which are
  // held in a 16-byte window. The command and its result are registered to
  // keep the byte shifts out of the register access path.
  localparam int unsigned WIN_W = 2 * DATA_W;

  logic     [     WIN_W-1:0] window_q;
  logic     [     WIN_W-1:0] window_next;
  logic     [     POS_W-1:0] offset_q;
  logic     [CMD_ADDR_W-1:0] word_ptr_q;
  logic     [CMD_ADDR_W-1:0] commands_q;
  command_t                  command_q;
  command_t                  command;
  logic                      command_legal;
  logic                      command_done;
  logic     [    DATA_W-1:0] result;
  logic     [    DATA_W-1:0] result_q;
  logic     [     WIN_W-1:0] result_mask;
  logic     [     WIN_W-1:0] window_result;

  assign window_next = {ram_rdata, window_q[DATA_W-1:0]};
  assign command = command_q;
  assign command_legal = (command.opcode == OP_READ || command.opcode == OP_WRITE) &&
                         command.zero == '0;
  assign command_done = !command_legal || cfg_inband_ack;

  assign inband_cfg_req = state_q == ST_EXEC_ACCESS && command_legal;
  assign inband_cfg_write = command.opcode == OP_WRITE;
  assign inband_cfg_addr = command.addr;
  assign inband_cfg_wdata = command.data;

  always_comb begin
    command_t reply;
    reply.opcode = command.opcode;
    reply.zero   = 8'(!command_legal || cfg_inband_error);
    reply.addr   = command.addr;
    reply.data   = '0;
    if (command_legal && command.opcode == OP_READ && !cfg_inband_error) begin
      reply.data = cfg_inband_rdata;
    end
    result = {reply.data, reply.addr, reply.zero, reply.opcode};
  end

  assign result_mask   = WIN_W'({DATA_W{1'b1}}) << {offset_q, 3'b000};
  assign window_result = (window_q & ~result_mask) | (WIN_W'(result_q) << {offset_q, 3'b000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= '0;
    end else if (state_q == ST_EXEC_NEXT) begin
      command_q <= command_from_bytes(DATA_W'(window_next >> {offset_q, 3'b000}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (state_q == ST_EXEC_ACCESS && command_done) begin
      result_q <= result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q   <= '0;
      word_ptr_q <= '0;
      commands_q <= '0;
    end else if (state_q == ST_CHECK) begin
      offset_q   <= header_bytes[POS_W-1:0];
      word_ptr_q <= header_bytes[CMD_BYTES_W-1:POS_W];
      commands_q <= command_bytes[CMD_BYTES_W-1:POS_W];
    end else if (state_q == ST_EXEC_WRITE) begin
      word_ptr_q <= word_ptr_q + 1'b1;
      commands_q <= commands_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      unique case (state_q)
        ST_EXEC_TAKE:  window_q[DATA_W-1:0] <= ram_rdata;
        ST_EXEC_NEXT:  window_q[WIN_W-1:DATA_W] <= ram_rdata;
        ST_EXEC_WRITE: window_q[DATA_W-1:0] <= window_result[WIN_W-1:DATA_W];
        default:       ;
      endcase
    end
  end

  // ==========================================================================
  // Reply
  // ==========================================================================
  logic  [ CMD_ADDR_W-1:0]                  reply_index_q;
  logic  [ CMD_ADDR_W-1:0]                  reply_last;
  logic  [      POS_W-1:0]                  reply_end_pos;
  logic  [CMD_BYTES_W-1:0]                  reply_bytes;
  logic  [     DATA_W-1:8]                  prev_q;
  word_t                                    reply_word_q;
  word_t                                    reply_word;
  logic  [    NUM_VCS-1:0][IN_CREDIT_W-1:0] in_credit_q;
  logic                                     reply_send;
  logic                                     reply_abort;

  // Reply byte j is buffer byte j+1, and the end marker lands at byte B-1
  assign reply_bytes   = packet_bytes - 1'b1;
  assign reply_last    = reply_bytes[CMD_BYTES_W-1:POS_W];
  assign reply_end_pos = reply_bytes[POS_W-1:0];

  always_comb begin
    reply_word.data = {ram_rdata[7:0], prev_q[DATA_W-1:8]};
    reply_word.flag = '0;
    if (reply_index_q == reply_last) begin
      for (int k = 0; k < BYTES_W; k++) begin
        if (POS_W'(k) == reply_end_pos) begin
          reply_word.flag[k]      = 1'b1;
          reply_word.data[8*k+:8] = CTRL_EOP;
        end else if (POS_W'(k) > reply_end_pos) begin
          reply_word.flag[k]      = 1'b1;
          reply_word.data[8*k+:8] = CTRL_FILL;
        end
      end
    end
  end

  assign reply_abort = !port_up || cancel_q;
  assign reply_send  = state_q == ST_REPLY_SEND && !reply_abort && in_credit_q[cur_vc_q] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reply_index_q <= '0;
      prev_q        <= '0;
      reply_word_q  <= '0;
    end else begin
      unique case (state_q)
        ST_CHECK:      reply_index_q <= '0;
        ST_REPLY_TAKE: prev_q <= ram_rdata[DATA_W-1:8];
        ST_REPLY_FORM: begin
          prev_q       <= ram_rdata[DATA_W-1:8];
          reply_word_q <= reply_word;
        end
        ST_REPLY_SEND: if (reply_send) reply_index_q <= reply_index_q + 1'b1;
        default:       ;
      endcase
    end
  end

  // Receive credits of port 0, counted as the codec of a link port would
  logic [NUM_VCS-1:0] credit_spent;

  always_comb begin
    credit_spent = '0;
    credit_spent[cur_vc_q] = reply_send;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_credit_q <= '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!port_up) begin
          in_credit_q[v] <= '0;
        end else if (rxp_cfg_credit[v] != credit_spent[v]) begin
          in_credit_q[v] <= rxp_cfg_credit[v] ? in_credit_q[v] + 1'b1 : in_credit_q[v] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rxp_word.valid <= 1'b0;
    end else begin
      cfg_rxp_word.valid <= reply_send;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rxp_word.vc   <= '0;
      cfg_rxp_word.word <= '0;
    end else if (reply_send) begin
      cfg_rxp_word.vc   <= cur_vc_q;
      cfg_rxp_word.word <= reply_word_q;
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE:        if (load_first) state_d = grant_end.tail ? ST_CHECK : ST_RECEIVE;
      ST_RECEIVE: begin
        if (!port_up) state_d = ST_IDLE;
        else if (arrive_packet && arrive_end.tail) state_d = ST_CHECK;
      end
      ST_CHECK: begin
        if (refuse || reply_empty) state_d = ST_IDLE;
        else if (command_bytes[CMD_BYTES_W-1:POS_W] == '0) state_d = ST_REPLY_READ;
        else state_d = ST_EXEC_READ;
      end
      ST_EXEC_READ:   state_d = ST_EXEC_TAKE;
      ST_EXEC_TAKE:   state_d = ST_EXEC_NEXT;
      ST_EXEC_NEXT:   state_d = ST_EXEC_ACCESS;
      ST_EXEC_ACCESS: if (command_done) state_d = ST_EXEC_WRITE;
      ST_EXEC_WRITE:  state_d = commands_q == CMD_ADDR_W'(1) ? ST_EXEC_FLUSH : ST_EXEC_FETCH;
      ST_EXEC_FETCH:  state_d = ST_EXEC_NEXT;
      ST_EXEC_FLUSH:  state_d = ST_REPLY_READ;
      ST_REPLY_READ:  state_d = reply_abort ? ST_IDLE : ST_REPLY_TAKE;
      ST_REPLY_TAKE:  state_d = reply_abort ? ST_IDLE : ST_REPLY_FORM;
      ST_REPLY_FORM:  state_d = reply_abort ? ST_IDLE : ST_REPLY_SEND;
      ST_REPLY_SEND: begin
        if (reply_abort) state_d = ST_IDLE;
        else if (reply_send) state_d = reply_index_q == reply_last ? ST_IDLE : ST_REPLY_FORM;
      end
      default:        state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Buffer port: one access per cycle, steered by the state
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = window_q[DATA_W-1:0];
    if (state_q == ST_EXEC_WRITE) ram_wdata = window_result[DATA_W-1:0];
    unique case (state_q)
      ST_IDLE: begin
        ram_ce    = load_first;
        ram_we    = 1'b1;
        ram_wdata = grant_word.data;
      end
      ST_RECEIVE: begin
        ram_ce    = store_word;
        ram_we    = 1'b1;
        ram_addr  = word_count_q[CMD_ADDR_W-1:0];
        ram_wdata = txp_cfg_word.word.data;
      end
      ST_EXEC_READ: begin
        ram_ce   = 1'b1;
        ram_addr = word_ptr_q;
      end
      ST_EXEC_TAKE, ST_EXEC_FETCH: begin
        ram_ce   = 1'b1;
        ram_addr = word_ptr_q + 1'b1;
      end
      ST_EXEC_WRITE, ST_EXEC_FLUSH: begin
        ram_ce   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = word_ptr_q;
      end
      ST_REPLY_READ: ram_ce = 1'b1;
      ST_REPLY_TAKE: begin
        ram_ce   = 1'b1;
        ram_addr = CMD_ADDR_W'(1);
      end
      ST_REPLY_SEND: begin
        ram_ce   = reply_send && reply_index_q != reply_last;
        ram_addr = reply_index_q + CMD_ADDR_W'(2);
      end
      default: ;
    endcase
  end

endmodule

// ============================================================================
// grm_stat.sv : statistics counters and interrupt registers
// ============================================================================

module grm_stat
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Events
    input port_events_t [NUM_PORTS-1:0] rxp_stat_events,
    input port_events_t [NUM_PORTS-1:0] ibuf_stat_events,
    input port_events_t [NUM_PORTS-1:0] txp_stat_events,
    input port_events_t [NUM_PORTS-1:0] conn_stat_events,
    input logic                         cfg_stat_error_event,
    input logic                         bcst_stat_babble_event,
    input logic                         bcst_stat_time_event,
    input logic                         bcst_stat_rx_event,
    input logic         [NUM_PORTS-1:0] bcst_stat_drop_event,
    input logic         [NUM_PORTS-1:0] bcst_stat_full_event,

    // Register access
    input  logic                  cfg_stat_req,
    input  logic                  cfg_stat_write,
    input  logic [APB_ADDR_W-1:0] cfg_stat_addr,
    input  logic [          31:0] cfg_stat_wdata,
    input  logic [           3:0] cfg_stat_strb,
    output logic                  stat_cfg_ready,
    output logic                  stat_cfg_error,
    output logic [          31:0] stat_cfg_rdata,

    output logic stat_irq
);

  // ==========================================================================
  // Counter map
  // ==========================================================================
  localparam int unsigned NUM_PORT_ERRORS = 6;
  localparam int unsigned COUNT_FRAMING = 0;
  localparam int unsigned COUNT_CREDIT = 1;
  localparam int unsigned COUNT_ECC_SINGLE = 2;
  localparam int unsigned COUNT_ECC_DOUBLE = 3;
  localparam int unsigned COUNT_ROUTE = 4;
  localparam int unsigned COUNT_INBAND = 5;

  localparam int unsigned BASE_RX_PACKET = 0;
  localparam int unsigned BASE_RX_EEP = NUM_IN_VCS;
  localparam int unsigned BASE_TX_PACKET = 2 * NUM_IN_VCS;
  localparam int unsigned BASE_TX_EEP = 3 * NUM_IN_VCS;
  localparam int unsigned BASE_SPILL = 4 * NUM_IN_VCS;
  localparam int unsigned BASE_PORT_ERROR = 5 * NUM_IN_VCS;
  localparam int unsigned NUM_BCAST_COUNTS = 2;
  localparam int unsigned BASE_BCAST = BASE_PORT_ERROR + NUM_PORT_ERRORS * NUM_PORTS;
  localparam int unsigned NUM_COUNTERS = BASE_BCAST + NUM_BCAST_COUNTS * NUM_PORTS;

  localparam int unsigned COUNTER_W = $clog2(NUM_COUNTERS);
  localparam int unsigned RAM_WORDS = 512;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_WORDS);
  localparam int unsigned WINDOW_INDEX_W = 10;

  // Every cycle flushes one accumulator into the RAM, and a counter read takes
  // at most one slot in four, so a counter waits at most 480 + 160 = 640
  // cycles between flushes and holds at most that many events. 10 bits hold
  // 1023, and a 9-bit accumulator would overflow under back-to-back reads.
  localparam int unsigned MAX_FLUSH_GAP = NUM_COUNTERS + (NUM_COUNTERS + 2) / 3;
  localparam int unsigned ACC_W = $clog2(MAX_FLUSH_GAP + 1);

  if (NUM_COUNTERS > RAM_WORDS) begin : g_size_check
    $error("grm_stat: %0d counters exceed the %0d-word RAM", NUM_COUNTERS, RAM_WORDS);
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================
  logic [NUM_COUNTERS-1:0] event_hit;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned ERROR_BASE = BASE_PORT_ERROR + NUM_PORT_ERRORS * p;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      localparam int unsigned IN_VC = NUM_VCS * p + v;

      assign event_hit[BASE_RX_PACKET+IN_VC] =
          rxp_stat_events[p].rx_packet && rxp_stat_events[p].rx_vc == VC_W'(v);
      assign event_hit[BASE_RX_EEP+IN_VC] =
          rxp_stat_events[p].rx_eep && rxp_stat_events[p].rx_vc == VC_W'(v);
      assign event_hit[BASE_TX_PACKET+IN_VC] =
          txp_stat_events[p].tx_packet && txp_stat_events[p].tx_vc == VC_W'(v);
      assign event_hit[BASE_TX_EEP+IN_VC] =
          txp_stat_events[p].tx_eep && txp_stat_events[p].tx_vc == VC_W'(v);
      assign event_hit[BASE_SPILL+IN_VC] =
          conn_stat_events[p].spill && conn_stat_events[p].spill_vc == VC_W'(v);
    end

    // The in-band error may arrive on any of the vectors, and one error per
    // cycle is counted however many of them carry it.
    logic inband_error;

    assign inband_error = rxp_stat_events[p].err_inband || ibuf_stat_events[p].err_inband ||
                          txp_stat_events[p].err_inband || conn_stat_events[p].err_inband;

    assign event_hit[ERROR_BASE+COUNT_FRAMING] = rxp_stat_events[p].err_framing;
    assign event_hit[ERROR_BASE+COUNT_CREDIT] = rxp_stat_events[p].err_credit;
    assign event_hit[ERROR_BASE+COUNT_ECC_SINGLE] = ibuf_stat_events[p].err_ecc_single;
    assign event_hit[ERROR_BASE+COUNT_ECC_DOUBLE] = ibuf_stat_events[p].err_ecc_double;
    assign event_hit[ERROR_BASE+COUNT_ROUTE] = conn_stat_events[p].err_route;
    assign event_hit[ERROR_BASE+COUNT_INBAND] = inband_error;

    // Broadcast drops by rule at the source port, and for a full buffer
    assign event_hit[BASE_BCAST+NUM_BCAST_COUNTS*p] = bcst_stat_drop_event[p];
    assign event_hit[BASE_BCAST+NUM_BCAST_COUNTS*p+1] = bcst_stat_full_event[p];
  end

  // Fields owned by other units
  logic unused_event_fields;

  always_comb begin
    unused_event_fields = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      unused_event_fields ^= ^{rxp_stat_events[p].tx_packet, rxp_stat_events[p].tx_eep,
                               rxp_stat_events[p].tx_vc, rxp_stat_events[p].spill,
                               rxp_stat_events[p].spill_vc, rxp_stat_events[p].err_ecc_single,
                               rxp_stat_events[p].err_ecc_double, rxp_stat_events[p].err_route,
                               rxp_stat_events[p].err_integrity};
      unused_event_fields ^= ^{ibuf_stat_events[p].rx_packet, ibuf_stat_events[p].rx_eep,
                               ibuf_stat_events[p].rx_vc, ibuf_stat_events[p].tx_packet,
                               ibuf_stat_events[p].tx_eep, ibuf_stat_events[p].tx_vc,
                               ibuf_stat_events[p].spill, ibuf_stat_events[p].spill_vc,
                               ibuf_stat_events[p].err_framing, ibuf_stat_events[p].err_credit,
                               ibuf_stat_events[p].err_route, ibuf_stat_events[p].err_integrity};
      unused_event_fields ^= ^{txp_stat_events[p].rx_packet, txp_stat_events[p].rx_eep,
                               txp_stat_events[p].rx_vc, txp_stat_events[p].spill,
                               txp_stat_events[p].spill_vc, txp_stat_events[p].err_framing,
                               txp_stat_events[p].err_credit, txp_stat_events[p].err_ecc_single,
                               txp_stat_events[p].err_ecc_double, txp_stat_events[p].err_route,
                               txp_stat_events[p].err_integrity};
      unused_event_fields ^= ^{conn_stat_events[p].rx_packet, conn_stat_events[p].rx_eep,
                               conn_stat_events[p].rx_vc, conn_stat_events[p].tx_packet,
                               conn_stat_events[p].tx_eep, conn_stat_events[p].tx_vc,
                               conn_stat_events[p].err_framing, conn_stat_events[p].err_credit,
                               conn_stat_events[p].err_ecc_single,
                               conn_stat_events[p].err_ecc_double,
                               conn_stat_events[p].err_integrity};
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_READ,
    ACCESS_PIPE,
    ACCESS_DONE
  } access_state_e;

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_COUNTER,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_MASK
  } access_target_e;

  access_state_e                       access_state_q;
  access_target_e                      access_target_q;
  logic                                access_write_q;
  logic           [  NUM_IRQ_BITS-1:0] access_wdata_q;
  logic                                access_lane0_q;
  logic           [     COUNTER_W-1:0] access_index_q;
  logic                                response_error_q;
  logic           [              31:0] response_data_q;

  logic           [WINDOW_INDEX_W-1:0] request_window_index;
  logic                                request_in_window;
  logic                                request_counter;
  access_target_e                      request_target;
  logic                                request_error;
  logic                                access_read;
  logic                                access_complete;
  logic                                clearing_q;

  logic           [  NUM_IRQ_BITS-1:0] irq_status_q;
  logic           [  NUM_IRQ_BITS-1:0] irq_mask_q;

  // Address decode
  assign request_window_index = cfg_stat_addr[WINDOW_INDEX_W+1:2];
  assign request_in_window    = cfg_stat_addr[APB_ADDR_W-1:12] == WIN_COUNTERS[APB_ADDR_W-1:12];
  assign request_counter      = request_in_window && 32'(request_window_index) < NUM_COUNTERS;

  always_comb begin
    request_target = TARGET_NONE;
    if (request_counter) begin
      request_target = TARGET_COUNTER;
    end else if (cfg_stat_addr[APB_ADDR_W-1:2] == REG_IRQ_STATUS[APB_ADDR_W-1:2]) begin
      request_target = TARGET_IRQ_STATUS;
    end else if (cfg_stat_addr[APB_ADDR_W-1:2] == REG_IRQ_MASK[APB_ADDR_W-1:2]) begin
      request_target = TARGET_IRQ_MASK;
    end
  end

  assign request_error = request_target == TARGET_NONE ||
                         (request_target == TARGET_COUNTER && cfg_stat_write);

  // Sequencing
  logic [31:0] update_sum;
  logic        update_access_s2;

  // The request arrives registered, so a counter read takes its RAM slot in
  // the cycle it is seen, unless the clearing sweep still holds the RAM.
  logic access_start;
  logic counter_start;

  assign access_start    = access_state_q == ACCESS_IDLE && cfg_stat_req;
  assign counter_start   = access_start && request_target == TARGET_COUNTER && !request_error;
  assign access_read     = (access_state_q == ACCESS_READ || counter_start) && !clearing_q;
  assign access_complete = access_state_q == ACCESS_DONE && cfg_stat_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q <= ACCESS_IDLE;
    end else begin
      unique case (access_state_q)
        ACCESS_IDLE: begin
          if (counter_start) begin
            access_state_q <= clearing_q ? ACCESS_READ : ACCESS_PIPE;
          end else if (access_start) begin
            access_state_q <= ACCESS_DONE;
          end
        end
        ACCESS_READ: begin
          if (access_read) begin
            access_state_q <= ACCESS_PIPE;
          end
        end
        ACCESS_PIPE: begin
          if (update_access_s2) begin
            access_state_q <= ACCESS_DONE;
          end
        end
        ACCESS_DONE: begin
          access_state_q <= ACCESS_IDLE;
        end
        default: begin
          access_state_q <= ACCESS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_target_q <= TARGET_NONE;
      access_write_q  <= 1'b0;
      access_wdata_q  <= '0;
      access_lane0_q  <= 1'b0;
      access_index_q  <= '0;
    end else if (access_start) begin
      access_target_q <= request_target;
      access_write_q  <= cfg_stat_write;
      access_wdata_q  <= cfg_stat_wdata[NUM_IRQ_BITS-1:0];
      access_lane0_q  <= cfg_stat_strb[0];
      access_index_q  <= COUNTER_W'(request_window_index);
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error_q <= 1'b0;
      response_data_q  <= '0;
    end else if (access_start) begin
      response_error_q <= request_error;
      response_data_q  <= '0;
      if (!cfg_stat_write && request_target == TARGET_IRQ_STATUS) begin
        response_data_q <= 32'(irq_status_q);
      end
      if (!cfg_stat_write && request_target == TARGET_IRQ_MASK) begin
        response_data_q <= 32'(irq_mask_q);
      end
    end else if (update_access_s2) begin
      response_data_q <= update_sum;
    end else if (access_state_q == ACCESS_DONE) begin
      response_error_q <= 1'b0;
    end
  end

  // A counter read returns every event up to the cycle before the request
  // is seen, which is three cycles before ready once the RAM is cleared.
  assign stat_cfg_ready = access_state_q == ACCESS_DONE;
  assign stat_cfg_error = response_error_q;
  assign stat_cfg_rdata = response_data_q;

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  logic [NUM_COUNTERS-1:0][ACC_W-1:0] acc_q;
  logic [NUM_COUNTERS-1:0]            acc_take;
  logic [   COUNTER_W-1:0]            sweep_index_q;
  logic                               sweep_read;
  logic                               update_read;
  logic [   COUNTER_W-1:0]            update_index;

  // A counter read takes the slot of the round robin, which waits a cycle.
  assign sweep_read   = !access_read;
  assign update_read  = sweep_read || access_read;
  assign update_index = !access_read ? sweep_index_q :
                        counter_start ? COUNTER_W'(request_window_index) : access_index_q;

  always_comb begin
    acc_take = '0;
    acc_take[update_index] = update_read;
  end

  // A flushed accumulator restarts with the event of the flush cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (acc_take[i]) begin
          acc_q[i] <= ACC_W'(event_hit[i]);
        end else if (event_hit[i]) begin
          acc_q[i] <= acc_q[i] + 1'b1;
        end
      end
    end
  end

  // Round robin and clearing sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
      clearing_q    <= 1'b1;
    end else if (sweep_read) begin
      if (32'(sweep_index_q) == NUM_COUNTERS - 1) begin
        sweep_index_q <= '0;
        clearing_q    <= 1'b0;
      end else begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================
  typedef struct packed {
    logic                 valid;
    logic                 counter_read;
    logic                 fresh;
    logic [COUNTER_W-1:0] index;
    logic [ACC_W-1:0]     increment;
  } update_op_t;

  update_op_t                 update_op_s1;
  update_op_t                 update_op_s2;
  logic                       held_valid_s1;
  logic       [         31:0] held_data_s1;
  logic                       forward_valid_s2;
  logic       [         31:0] forward_data_s2;
  logic       [         31:0] ram_data_s2;
  logic                       write_valid_s3;
  logic       [COUNTER_W-1:0] write_index_s3;
  logic       [         31:0] write_data_s3;
  logic       [         31:0] ram_rdata;
  logic       [         31:0] update_base;

  // Stage 1, RAM access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_op_s1  <= '0;
      held_valid_s1 <= 1'b0;
      held_data_s1  <= '0;
    end else begin
      update_op_s1.valid        <= update_read;
      update_op_s1.counter_read <= access_read;
      update_op_s1.fresh        <= clearing_q;
      update_op_s1.index        <= update_index;
      update_op_s1.increment    <= acc_q[update_index];
      held_valid_s1             <= write_valid_s3 && write_index_s3 == update_index;
      held_data_s1              <= write_data_s3;
    end
  end

  // Stage 2, RAM data registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_op_s2     <= '0;
      forward_valid_s2 <= 1'b0;
      forward_data_s2  <= '0;
      ram_data_s2      <= '0;
    end else begin
      update_op_s2 <= update_op_s1;
      ram_data_s2  <= ram_rdata;
      if (write_valid_s3 && write_index_s3 == update_op_s1.index) begin
        forward_valid_s2 <= 1'b1;
        forward_data_s2  <= write_data_s3;
      end else begin
        forward_valid_s2 <= held_valid_s1;
        forward_data_s2  <= held_data_s1;
      end
    end
  end

  // A counter read out of turn may find up to three updates of the same
  // counter still on their way to the RAM, so the newest one is used instead.
  always_comb begin
    if (write_valid_s3 && write_index_s3 == update_op_s2.index) begin
      update_base = write_data_s3;
    end else if (forward_valid_s2) begin
      update_base = forward_data_s2;
    end else if (update_op_s2.fresh) begin
      update_base = '0;
    end else begin
      update_base = ram_data_s2;
    end
  end

  assign update_sum       = update_base + 32'(update_op_s2.increment);
  assign update_access_s2 = update_op_s2.valid && update_op_s2.counter_read;

  // Stage 3, write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s3 <= 1'b0;
      write_index_s3 <= '0;
      write_data_s3  <= '0;
    end else begin
      write_valid_s3 <= update_op_s2.valid;
      write_index_s3 <= update_op_s2.index;
      write_data_s3  <= update_sum;
    end
  end

  // The RAM is not read during the clearing sweep, which writes every
  // counter from its accumulator alone.
  grm_ram_2p #(
      .WORDS(RAM_WORDS),
      .WIDTH(32)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid_s3),
      .waddr(RAM_ADDR_W'(write_index_s3)),
      .wdata(write_data_s3),
      .re   (update_read && !clearing_q),
      .raddr(RAM_ADDR_W'(update_index)),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [NUM_IRQ_BITS-1:0] irq_set;
  logic [NUM_IRQ_BITS-1:0] irq_clear;
  logic                    mask_write;

  always_comb begin
    irq_set             = '0;
    irq_set[IRQ_ERROR]  = cfg_stat_error_event;
    irq_set[IRQ_BABBLE] = bcst_stat_babble_event;
    irq_set[IRQ_TIME]   = bcst_stat_time_event;
    irq_set[IRQ_BC_RX]  = bcst_stat_rx_event;
    for (int p = 0; p < NUM_PORTS; p++) begin
      irq_set[IRQ_ECC] |= ibuf_stat_events[p].err_ecc_single || ibuf_stat_events[p].err_ecc_double;
      irq_set[IRQ_ROUTE] |= conn_stat_events[p].err_route;
      irq_set[IRQ_SPILL] |= conn_stat_events[p].spill;
    end
  end

  // Interrupt bits sit in byte lane 0
  assign irq_clear  = (access_complete && access_write_q && access_lane0_q &&
                       access_target_q == TARGET_IRQ_STATUS) ? access_wdata_q : '0;
  assign mask_write = access_complete && access_write_q && access_lane0_q &&
                      access_target_q == TARGET_IRQ_MASK;

  // An event in the cycle of a clearing write keeps its bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_set || |irq_clear) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask_q <= '0;
    end else if (mask_write) begin
      irq_mask_q <= access_wdata_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_irq <= 1'b0;
    end else begin
      stat_irq <= |(irq_status_q & irq_mask_q);
    end
  end

  // Address and data bits outside the decoded fields
  logic unused_access_bits;
  assign unused_access_bits = ^{cfg_stat_addr[1:0], cfg_stat_wdata[31:NUM_IRQ_BITS],
                                cfg_stat_strb[3:1]};

endmodule

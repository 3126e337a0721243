// ============================================================================
// grm_tmo.sv : source-stall and sink-stall timers
// ============================================================================

module grm_tmo
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input timeout_entry_t [NUM_PORTS-1:0] cfg_tmo_timeout,

    // Run conditions, per input VC and per output VC
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_second,

    // Input buffers being flushed after an integrity error
    input logic [NUM_PORTS-1:0] ibuf_tmo_flush,

    // Sink-stall closes per output port, source-stall aborts per input port
    output sink_close_t [NUM_PORTS-1:0] tmo_xsch_close,
    output sink_close_t [NUM_PORTS-1:0] tmo_conn_close,
    output src_abort_t  [NUM_PORTS-1:0] tmo_xsch_abort,
    output src_abort_t  [NUM_PORTS-1:0] tmo_conn_abort
);

  typedef logic [TIMEOUT_W-1:0] limit_t;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0] src_want;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_live;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_want;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] src_fire;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] src_served;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_fire;
  logic [NUM_PORTS-1:0][   VC_W-1:0] src_fire_vc;
  logic [NUM_PORTS-1:0][   VC_W-1:0] sink_fire_vc;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // ========================================================================
    // Port limits
    // ========================================================================
    // The threshold is the limit less one, because a timer counts the run
    // cycles before the current one
    limit_t src_threshold;
    limit_t sink_threshold;
    logic   src_enable;
    logic   sink_enable;

    assign src_enable     = cfg_tmo_timeout[p].src_stall != '0;
    assign sink_enable    = cfg_tmo_timeout[p].sink_stall != '0;
    assign src_threshold  = cfg_tmo_timeout[p].src_stall - limit_t'(1);
    assign sink_threshold = cfg_tmo_timeout[p].sink_stall - limit_t'(1);

    // ========================================================================
    // Timers
    // ========================================================================
    // A close of an owed second word leaves the output VC to its owner, whose
    // wait is timed from the start again. The run of the close's own cycle
    // was formed before the matcher dropped the word, so it is not counted.
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign sink_live[p][v] = xsch_tmo_sink_run[p][v] &&
                               !(tmo_xsch_close[p].valid && tmo_xsch_close[p].second &&
                                 tmo_xsch_close[p].out_vc == VC_W'(v));

      grm_tmo_timer u_src_timer (
          .clk      (clk),
          .rst_n    (rst_n),
          .run      (xsch_tmo_src_run[p][v]),
          .enable   (src_enable),
          .threshold(src_threshold),
          .served   (src_served[p][v]),
          .want     (src_want[p][v])
      );

      grm_tmo_timer u_sink_timer (
          .clk      (clk),
          .rst_n    (rst_n),
          .run      (sink_live[p][v]),
          .enable   (sink_enable),
          .threshold(sink_threshold),
          .served   (sink_fire[p][v]),
          .want     (sink_want[p][v])
      );
    end

    // ========================================================================
    // Round robin over the VCs of the port
    // ========================================================================
    logic [NUM_VCS-1:0] src_prio_q;
    logic [NUM_VCS-1:0] sink_prio_q;

    grm_rr_arb #(
        .N(NUM_VCS)
    ) u_src_arb (
        .req (src_want[p]),
        .prio(src_prio_q),
        .gnt (src_fire[p])
    );

    grm_rr_arb #(
        .N(NUM_VCS)
    ) u_sink_arb (
        .req (sink_want[p]),
        .prio(sink_prio_q),
        .gnt (sink_fire[p])
    );

    // A flush serves every source expiry of its port
    assign src_served[p] = ibuf_tmo_flush[p] ? src_want[p] : src_fire[p];

    always_comb begin
      src_fire_vc[p]  = '0;
      sink_fire_vc[p] = '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (src_fire[p][v]) src_fire_vc[p] = VC_W'(v);
        if (sink_fire[p][v]) sink_fire_vc[p] = VC_W'(v);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        src_prio_q  <= '0;
        sink_prio_q <= '0;
      end else begin
        if (src_want[p] != '0) src_prio_q <= ~((src_fire[p] << 1) - NUM_VCS'(1));
        if (sink_want[p] != '0) sink_prio_q <= ~((sink_fire[p] << 1) - NUM_VCS'(1));
      end
    end

    // ========================================================================
    // Aborts of a flushed port
    // ========================================================================
    // The flush emptied the buffer under every connection of the port, so
    // each VC in turn is aborted for as long as the flush asks. Its branches
    // close with an owed EEP, and the spill that follows ends inside the
    // flush. A VC is aborted again on the next turn, which also closes a
    // next connection taken up after the first abort.
    logic [VC_W-1:0] flush_vc_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_vc_q <= '0;
      end else if (ibuf_tmo_flush[p]) begin
        flush_vc_q <= flush_vc_q + VC_W'(1);
      end else begin
        flush_vc_q <= '0;
      end
    end

    // ========================================================================
    // Outputs
    // ========================================================================
    // The allocator takes the closes and aborts from a copy of the matcher's
    // flops. The copy sits in a module of its own so that synthesis does not
    // merge it back into one driver.
    sink_close_t close_d;
    src_abort_t  abort_d;

    always_comb begin
      close_d        = '0;
      abort_d        = '0;
      close_d.valid  = sink_want[p] != '0;
      close_d.second = (sink_fire[p] & xsch_tmo_sink_second[p]) != '0;
      close_d.out_vc = sink_fire_vc[p];
      abort_d.valid  = ibuf_tmo_flush[p] || src_want[p] != '0;
      abort_d.vc     = ibuf_tmo_flush[p] ? flush_vc_q : src_fire_vc[p];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tmo_xsch_close[p] <= '0;
        tmo_xsch_abort[p] <= '0;
      end else begin
        tmo_xsch_close[p] <= close_d;
        tmo_xsch_abort[p] <= abort_d;
      end
    end

    grm_copy_reg #(
        .WIDTH($bits(sink_close_t) + $bits(src_abort_t))
    ) u_conn_copy (
        .clk        (clk),
        .rst_n      (rst_n),
        .copy_enable(1'b1),
        .copy_d     ({close_d, abort_d}),
        .copy_q     ({tmo_conn_close[p], tmo_conn_abort[p]})
    );
  end

endmodule

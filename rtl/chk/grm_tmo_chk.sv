// ============================================================================
// grm_tmo_chk.sv : assertions on the stall timers
// ============================================================================

module grm_tmo_chk
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run,
    input logic        [NUM_PORTS-1:0]              ibuf_tmo_flush,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] src_want,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] sink_want,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] src_fire,
    input logic        [NUM_PORTS-1:0][NUM_VCS-1:0] sink_fire,
    input sink_close_t [NUM_PORTS-1:0]              tmo_xsch_close,
    input sink_close_t [NUM_PORTS-1:0]              tmo_conn_close,
    input src_abort_t  [NUM_PORTS-1:0]              tmo_xsch_abort,
    input src_abort_t  [NUM_PORTS-1:0]              tmo_conn_abort
);

  localparam int unsigned WAIT_W = $clog2(NUM_VCS + 1);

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
  // Both consumers see the same requests
  // ==========================================================================
  a_same_close :
  assert property (@(posedge clk) disable iff (!active_q) tmo_conn_close == tmo_xsch_close)
  else $error("close outputs to the allocator and the matcher differ");

  a_same_abort :
  assert property (@(posedge clk) disable iff (!active_q) tmo_conn_abort == tmo_xsch_abort)
  else $error("abort outputs to the allocator and the matcher differ");

  // ==========================================================================
  // Per timer
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] src_run_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_run_q;
  logic [NUM_PORTS-1:0]              flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_run_q  <= '0;
      sink_run_q <= '0;
      flush_q    <= '0;
    end else begin
      src_run_q  <= xsch_tmo_src_run;
      sink_run_q <= xsch_tmo_sink_run;
      flush_q    <= ibuf_tmo_flush;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_one_src_fire :
    assert property (@(posedge clk) disable iff (!active_q) $onehot0(
        src_fire[p]
    ) && (src_fire[p] & ~src_want[p]) == '0 && (src_want[p] == '0 || src_fire[p] != '0))
    else $error("port %0d: source arbiter grant does not match its requests", p);

    a_one_sink_fire :
    assert property (@(posedge clk) disable iff (!active_q) $onehot0(
        sink_fire[p]
    ) && (sink_fire[p] & ~sink_want[p]) == '0 && (sink_want[p] == '0 || sink_fire[p] != '0))
    else $error("port %0d: sink arbiter grant does not match its requests", p);

    // A flush aborts every VC of its port in turn, one per cycle
    logic [VC_W-1:0] flush_vc_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_vc_q <= '0;
      end else begin
        flush_vc_q <= flush_q[p] ? flush_vc_q + VC_W'(1) : '0;
      end
    end

    a_flush_abort :
    assert property (@(posedge clk) disable iff (!active_q)
      flush_q[p] |-> tmo_xsch_abort[p].valid && tmo_xsch_abort[p].vc == flush_vc_q)
    else $error("port %0d: flush abort missing or out of turn", p);

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic              close_now;
      logic              second_now;
      logic              abort_now;
      logic              closed_q;
      logic              aborted_q;
      logic [WAIT_W-1:0] src_wait_q;
      logic [WAIT_W-1:0] sink_wait_q;

      assign close_now = tmo_xsch_close[p].valid && tmo_xsch_close[p].out_vc == VC_W'(v);
      assign second_now = close_now && tmo_xsch_close[p].second;
      assign abort_now = tmo_xsch_abort[p].valid && tmo_xsch_abort[p].vc == VC_W'(v) &&
          !flush_q[p];

      // A timer fires at most once per run, and its expiry waits at most
      // one turn of the port's round robin. A close of an owed second word
      // starts the timer again for the output VC's owner.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          closed_q    <= 1'b0;
          aborted_q   <= 1'b0;
          src_wait_q  <= '0;
          sink_wait_q <= '0;
        end else begin
          closed_q    <= (closed_q || close_now) && !second_now && xsch_tmo_sink_run[p][v];
          aborted_q   <= (aborted_q || abort_now) && xsch_tmo_src_run[p][v];
          src_wait_q  <= src_want[p][v] ? src_wait_q + WAIT_W'(1) : '0;
          sink_wait_q <= sink_want[p][v] ? sink_wait_q + WAIT_W'(1) : '0;
        end
      end

      a_close_while_running :
      assert property (@(posedge clk) disable iff (!active_q) close_now |-> sink_run_q[p][v])
      else $error("port %0d: close of output VC %0d whose timer was not running", p, v);

      a_abort_while_running :
      assert property (@(posedge clk) disable iff (!active_q) abort_now |-> src_run_q[p][v])
      else $error("port %0d: abort of input VC %0d whose timer was not running", p, v);

      a_second_restart :
      assert property (@(posedge clk) disable iff (!active_q) second_now |-> !sink_want[p][v])
      else $error("port %0d: output VC %0d expired in the cycle of its second-word close", p, v);

      a_close_once :
      assert property (@(posedge clk) disable iff (!active_q) close_now |-> !closed_q)
      else $error("port %0d: output VC %0d closed twice in one run", p, v);

      a_abort_once :
      assert property (@(posedge clk) disable iff (!active_q) abort_now |-> !aborted_q)
      else $error("port %0d: input VC %0d aborted twice in one run", p, v);

      a_src_wait :
      assert property (@(posedge clk) disable iff (!active_q)
        src_want[p][v] |-> 32'(src_wait_q) < NUM_VCS)
      else $error("port %0d: source expiry of VC %0d waited a whole turn", p, v);

      a_sink_wait :
      assert property (@(posedge clk) disable iff (!active_q)
        sink_want[p][v] |-> 32'(sink_wait_q) < NUM_VCS)
      else $error("port %0d: sink expiry of VC %0d waited a whole turn", p, v);
    end
  end

endmodule

// ============================================================================
// grm_bc_bfm.sv : broadcast message model for one link port
// ============================================================================

package grm_bc_pkg;

  import grm_pkg::*;

  // ==========================================================================
  // Broadcast reference model
  // ==========================================================================
  import "DPI-C" function void bc_model_reset();
  import "DPI-C" function void bc_model_set_bcast(int chan, int value);
  import "DPI-C" function void bc_model_commit();
  import "DPI-C" function void bc_model_set_quiet(int quiet);
  import "DPI-C" function void bc_model_commit_at(longint cycle);
  import "DPI-C" function void bc_model_set_quiet_at(int quiet, longint cycle);
  import "DPI-C" function void bc_model_set_time_chan(int value);
  import "DPI-C" function void bc_model_set_up(int port, int up);
  import "DPI-C" function void bc_model_set_stalled(int port, int stalled);
  import "DPI-C" function void bc_model_clear_babble(int mask);
  import "DPI-C" function int bc_model_babble();
  import "DPI-C" function void bc_model_clear_babble_at(int mask, longint cycle);
  import "DPI-C" function int bc_model_drop_count(int port);
  import "DPI-C" function int bc_model_full_count(int port);
  import "DPI-C" function int bc_model_arrive(int port, longint unsigned low, int high,
                                              longint cycle);
  import "DPI-C" function int bc_model_check_output(int port, longint unsigned low, int high);
  import "DPI-C" function int bc_model_check_time(longint unsigned value);
  import "DPI-C" function int bc_model_pending(int port);
  import "DPI-C" function int bc_model_time_pending();
  import "DPI-C" function int bc_model_irq();
  import "DPI-C" function void bc_model_clear_irq(int mask);
  import "DPI-C" function longint unsigned bc_model_last_time();
  import "DPI-C" function longint unsigned bc_model_rx_low();
  import "DPI-C" function int bc_model_rx_high();
  import "DPI-C" function void bc_model_drop_expected();
  import "DPI-C" function string bc_model_message();

  // bc_model_arrive outcomes
  localparam int BC_ACCEPTED = 0;
  localparam int BC_DROPPED  = 1;
  localparam int BC_REPEAT   = 2;
  localparam int BC_BABBLE   = 3;

  typedef struct {
    bc_msg_t msg;
    longint  not_before;
  } bc_offer_t;

  typedef struct {
    int      port;
    bc_msg_t msg;
    longint  cycle;
  } bc_event_t;

  // ==========================================================================
  // Port control, one object per port shared with its BFM instance
  // ==========================================================================
  class grm_bc_ctl;
    int          port;

    // into the switch
    bc_offer_t   queue[$];
    bc_event_t   taken[$];

    // out of the switch
    int unsigned withhold_pct = 0;
    bit          stall = 1'b0;
    bc_event_t   received[$];

    function new(int p);
      port = p;
    endfunction

    function void send(bc_msg_t msg, longint not_before = 0);
      bc_offer_t offer;
      offer.msg        = msg;
      offer.not_before = not_before;
      queue.push_back(offer);
    endfunction
  endclass

  grm_bc_ctl bc_ctl_h[NUM_PORTS];

  function automatic grm_bc_ctl bc_ctl(int p);
    if (bc_ctl_h[p] == null) bc_ctl_h[p] = new(p);
    return bc_ctl_h[p];
  endfunction

  // Transfers of the cycle, in and out, handed to the model in port order
  bc_event_t arrivals[$];
  bc_event_t deliveries[$];
  int unsigned bc_errors_seen = 0;

  function automatic bc_msg_t bc_make(int chan, int seq, longint unsigned payload);
    return {payload, 8'(seq), 8'(chan)};
  endfunction

endpackage

module grm_bc_bfm
  import grm_pkg::*;
  import grm_tb_pkg::*;
  import grm_bc_pkg::*;
#(
  parameter int unsigned PORT = 1
) (
  input  logic    clk,
  input  logic    rst_n,
  input  logic    link_up,
  input  logic    port_ready,
  output logic    bc_rx_valid,
  output bc_msg_t bc_rx_msg,
  input  logic    bc_rx_ready,
  input  logic    bc_tx_valid,
  input  bc_msg_t bc_tx_msg,
  output logic    bc_tx_ready
);

  grm_bc_ctl     ctl;
  grm_scoreboard sb;

  bit            offering;
  bit            pending_valid;
  bc_msg_t       pending_msg;
  longint        down_cycles;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 977 + PORT);
    ctl = bc_ctl(PORT);
    sb  = scoreboard();

    offering      = 1'b0;
    pending_valid = 1'b0;
    down_cycles   = 0;
    bc_rx_valid   = 1'b0;
    bc_rx_msg     = '0;
    bc_tx_ready   = 1'b0;

    forever begin
      @(posedge clk);
      step();
    end
  end

  task automatic step();
    bit up;
    bc_event_t ev;

    up = (link_up === 1'b1) && (port_ready === 1'b1) && (rst_n === 1'b1);

    // message taken by the switch at this edge
    if (offering && bc_rx_ready === 1'b1 && up) begin
      ev.port  = PORT;
      ev.msg   = bc_rx_msg;
      ev.cycle = longint'(tb_cycle);
      ctl.taken.push_back(ev);
      arrivals.push_back(ev);
      void'(ctl.queue.pop_front());
      offering = 1'b0;
    end

    // message given by the switch at this edge
    if (bc_tx_valid === 1'b1) begin
      if (rst_n !== 1'b1) begin
        sb.error($sformatf("port %0d: bc_tx_valid in reset", PORT));
      end else if (!up && down_cycles > 1) begin
        sb.error($sformatf("port %0d: bc_tx_valid while the port is down", PORT));
      end else if (pending_valid && bc_tx_msg !== pending_msg) begin
        sb.error($sformatf("port %0d: offered broadcast changed from %h to %h before ready",
                           PORT, pending_msg, bc_tx_msg));
      end
      if (bc_tx_ready === 1'b1 && up) begin
        ev.port  = PORT;
        ev.msg   = bc_tx_msg;
        ev.cycle = longint'(tb_cycle);
        ctl.received.push_back(ev);
        deliveries.push_back(ev);
        pending_valid = 1'b0;
      end else begin
        pending_valid = up;
        pending_msg   = bc_tx_msg;
      end
    end else begin
      if (pending_valid && up)
        sb.error($sformatf("port %0d: offered broadcast %h withdrawn before ready", PORT,
                           pending_msg));
      pending_valid = 1'b0;
    end
    down_cycles = up ? 0 : down_cycles + 1;

    // ready for the next cycle, withheld at random
    bc_tx_ready <= up && !ctl.stall &&
                   !(ctl.withhold_pct != 0 && $urandom_range(99) < ctl.withhold_pct);

    // offer the next message, held until taken
    if (!offering && up && ctl.queue.size() != 0 &&
        longint'(tb_cycle) >= ctl.queue[0].not_before) begin
      offering = 1'b1;
      bc_rx_msg <= ctl.queue[0].msg;
    end
    if (!up) offering = 1'b0;
    bc_rx_valid <= offering;
  endtask

endmodule

// ============================================================================
// grm_tmo_timer.sv : one stall timer with its expiry flags
// ============================================================================

module grm_tmo_timer
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 run,
    input logic                 enable,
    input logic [TIMEOUT_W-1:0] threshold,

    // The expiry was taken by the port arbiter in this cycle
    input  logic served,
    output logic want
);

  typedef logic [TIMEOUT_W-1:0] count_t;

  // ==========================================================================
  // Count of run cycles before this one
  // ==========================================================================
  // The count wraps rather than holding, which saves a hold multiplexer per
  // bit, and over_q remembers the wrap so that a timer enabled after more
  // than 2^20 run cycles still expires at once.
  count_t count_q;
  logic   over_q;
  logic   ripe;

  assign ripe = over_q || (count_q >= threshold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      over_q  <= 1'b0;
    end else begin
      count_q <= run ? count_q + count_t'(1) : '0;
      over_q  <= run && (over_q || (&count_q));
    end
  end

  // ==========================================================================
  // Expiry
  // ==========================================================================
  // fired_q keeps the timer from expiring twice in one run. An expiry that
  // waits for the arbiter is dropped when the run ends.
  logic fired_q;
  logic pending_q;
  logic expire;

  assign expire = run && enable && ripe && !fired_q;
  assign want   = run && (pending_q || expire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_q   <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      fired_q   <= run && (fired_q || expire);
      pending_q <= want && !served;
    end
  end

endmodule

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
  // The count holds once it reaches the threshold, which is the limit less
  // one, so it never wraps and a raised limit picks up where it stopped.
  count_t count_q;
  logic   ripe;
  logic   count_en;

  assign ripe     = count_q >= threshold;
  assign count_en = run ? !ripe : (count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= run ? count_q + count_t'(1) : '0;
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

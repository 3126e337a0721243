// ============================================================================
// grm_ibuf_space.sv : buffer space accounting and receive credits
// ============================================================================

module grm_ibuf_space
  import grm_pkg::*;
#(
    parameter int unsigned NUM_FREES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               port_up,
    input logic [SHARE_W-1:0] share_limit,
    input logic [NUM_VCS-1:0] connected,

    // Word taken from rxp, word written to a bank, words freed
    input logic                           arrive_valid,
    input logic                           arrive_close,
    input logic [     VC_W-1:0]           arrive_vc,
    input logic                           alloc_valid,
    input logic [     VC_W-1:0]           alloc_vc,
    input logic [NUM_FREES-1:0]           free_valid,
    input logic [NUM_FREES-1:0][VC_W-1:0] free_vc,
    input logic [BUF_CNT_W-1:0]           free_words,

    output logic [NUM_VCS-1:0] credit,
    output logic               err_count
);

  localparam int unsigned QUOTA_WORDS = 16;
  localparam int unsigned RESERVE_WORDS = 1;
  localparam int unsigned MAX_SHARE = 112;
  localparam int POOL_SIZE = int'(BUF_WORDS) - int'(NUM_VCS * (QUOTA_WORDS + RESERVE_WORDS));
  localparam int unsigned POOL_WORDS = (POOL_SIZE > 0) ? unsigned'(POOL_SIZE) : 0;
  localparam int unsigned HELD_W = BUF_CNT_W + 1;
  localparam int unsigned POOL_W = BUF_CNT_W + VC_W + 1;

  typedef logic [BUF_CNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [POOL_W-1:0] pool_t;

  if (POOL_SIZE <= 0) begin : g_pool_check
    $error("grm_ibuf_space: no pool left beside the quotas and reserves");
  end

  // ==========================================================================
  // Held words per VC
  // ==========================================================================
  // A VC holds its outstanding credits and its words. The EEP word that
  // closes an open packet uses the VC's reserve word, takes no credit and
  // adds to what the VC holds, so the pool may run over by at most one
  // reserve word per VC. held_q is kept beside the two counters so that the
  // credit decision starts from a flop.
  count_t [NUM_VCS-1:0] credits_q;
  count_t [NUM_VCS-1:0] words_q;
  count_t [NUM_VCS-1:0] occupied_q;
  held_t  [NUM_VCS-1:0] held_q;
  held_t                share_limit_q;

  // Share limit of the current setting, clamped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_limit_q <= held_t'(QUOTA_WORDS);
    end else begin
      share_limit_q <= held_t'(QUOTA_WORDS)
                     + ((share_limit > SHARE_W'(MAX_SHARE)) ? held_t'(MAX_SHARE) : held_t'(share_limit));
    end
  end

  // ==========================================================================
  // Pool use
  // ==========================================================================
  // The pool sum is two stages behind held_q. Pool words taken in those two
  // cycles are added back through pool_taken, and the room flags are kept
  // for each count, so the pool is never granted past its size. Words freed
  // in those cycles come back to the pool two cycles later.
  localparam int unsigned TAKEN_MAX = 4;

  typedef logic [$clog2(TAKEN_MAX+1)-1:0] taken_t;

  held_t  [NUM_VCS-1:0] over_q;
  pool_t                pool_used;
  logic   [TAKEN_MAX:0] pool_room_q;
  logic   [        1:0] pool_step;
  logic   [        1:0] pool_step_q;
  logic   [        1:0] pool_step_s2_q;
  taken_t               pool_taken;
  logic                 pool_free;

  always_comb begin
    pool_used = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      pool_used = pool_used + pool_t'(over_q[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q         <= '0;
      pool_room_q    <= '0;
      pool_step_q    <= '0;
      pool_step_s2_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        over_q[v] <= (held_q[v] > held_t'(QUOTA_WORDS)) ? held_q[v] - held_t'(QUOTA_WORDS) : '0;
      end
      for (int unsigned taken = 0; taken <= TAKEN_MAX; taken++) begin
        pool_room_q[taken] <= pool_used < pool_t'(POOL_WORDS - taken);
      end
      pool_step_q    <= pool_step;
      pool_step_s2_q <= pool_step_q;
    end
  end

  assign pool_taken = taken_t'(pool_step_q[0]) + taken_t'(pool_step_q[1])
                    + taken_t'(pool_step_s2_q[0]) + taken_t'(pool_step_s2_q[1]);
  assign pool_free = pool_room_q[pool_taken];

  // ==========================================================================
  // Credit issue
  // ==========================================================================
  // Quota credits go to every VC in the same cycle. Pool credits go to one VC
  // per cycle, which is the port's word rate, so one check of the pool is
  // enough. Only a VC whose oldest packet holds its connection takes the
  // pool, because the words of a packet waiting for its output VCs would
  // keep the flowing VCs of the port from being credited. Credits already
  // issued stay with the VC when its connection ends.
  logic [NUM_VCS-1:0] quota_ok;
  logic [NUM_VCS-1:0] pool_ok;
  logic [NUM_VCS-1:0] pool_gnt;
  logic [NUM_VCS-1:0] pool_prio_q;
  logic [NUM_VCS-1:0] issue;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      quota_ok[v] = held_q[v] < held_t'(QUOTA_WORDS);
      pool_ok[v]  = !quota_ok[v] && connected[v] && pool_free && (held_q[v] < share_limit_q);
    end
  end

  grm_rr_arb #(
      .N(NUM_VCS)
  ) u_pool_arb (
      .req (pool_ok),
      .prio(pool_prio_q),
      .gnt (pool_gnt)
  );

  assign issue = (port_up && !clear) ? (quota_ok | pool_gnt) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit      <= '0;
      pool_prio_q <= '0;
    end else begin
      credit <= issue;
      if (|(issue & pool_gnt)) pool_prio_q <= ~((pool_gnt << 1) - NUM_VCS'(1));
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic   [NUM_VCS-1:0]      arrive;
  logic   [NUM_VCS-1:0]      credited;
  logic   [NUM_VCS-1:0]      alloc;
  logic   [NUM_VCS-1:0][1:0] freed;
  count_t [NUM_VCS-1:0]      credits_kept;
  count_t [NUM_VCS-1:0]      words_next;
  held_t  [NUM_VCS-1:0]      held_kept;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      arrive[v]   = arrive_valid && (arrive_vc == VC_W'(v));
      credited[v] = arrive[v] && !arrive_close && (credits_q[v] != '0);
      alloc[v]    = alloc_valid && (alloc_vc == VC_W'(v));
      freed[v]    = '0;
      for (int unsigned port = 0; port < NUM_FREES; port++) begin
        if (free_valid[port] && free_vc[port] == VC_W'(v)) freed[v] = freed[v] + 2'd1;
      end
    end
  end

  // The issue bit comes last and only picks the incremented value
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      credits_kept[v] = credits_q[v] - count_t'(credited[v]);
      words_next[v]   = words_q[v] + count_t'(arrive[v]) - count_t'(freed[v]);
      held_kept[v]    = held_q[v] + held_t'(arrive[v] && !credited[v]) - held_t'(freed[v]);
    end
  end

  // Pool words taken this cycle, by a pool credit or by a word without one
  assign pool_step[0] = |(issue & pool_gnt);
  assign pool_step[1] = |(arrive & ~credited);

  // Outstanding credits are dropped while the port is down, the words stay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q  <= '0;
      words_q    <= '0;
      occupied_q <= '0;
      held_q     <= '0;
    end else if (clear) begin
      credits_q  <= '0;
      words_q    <= '0;
      occupied_q <= '0;
      held_q     <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (!port_up) begin
          credits_q[v] <= '0;
          held_q[v]    <= held_t'(words_next[v]);
        end else if (issue[v]) begin
          credits_q[v] <= credits_kept[v] + count_t'(1);
          held_q[v]    <= held_kept[v] + held_t'(1);
        end else begin
          credits_q[v] <= credits_kept[v];
          held_q[v]    <= held_kept[v];
        end
        words_q[v]    <= words_next[v];
        occupied_q[v] <= occupied_q[v] + count_t'(alloc[v]) - count_t'(freed[v]);
      end
    end
  end

  // ==========================================================================
  // Integrity
  // ==========================================================================
  pool_t occupied_sum;

  always_comb begin
    occupied_sum = pool_t'(free_words);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      occupied_sum = occupied_sum + pool_t'(occupied_q[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count <= 1'b0;
    end else begin
      err_count <= !clear && (occupied_sum != pool_t'(BUF_WORDS));
    end
  end

endmodule

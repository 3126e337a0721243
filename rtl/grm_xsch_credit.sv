// ============================================================================
// grm_xsch_credit.sv : credit counters and owed words of one output port
// ============================================================================

module grm_xsch_credit
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               port_up,
    input logic [NUM_VCS-1:0] codec_credit,
    input logic [NUM_VCS-1:0] credit_return,

    // Commit of this cycle
    input logic            charge_valid,
    input logic [VC_W-1:0] charge_vc,
    input logic            second_valid,
    input logic [VC_W-1:0] second_vc,
    input logic            paid_valid,
    input logic            paid_second,
    input logic [VC_W-1:0] paid_vc,

    // Closes of this cycle: the owner's packet ended by a close or an abort,
    // and any sink close
    input logic [NUM_VCS-1:0] owner_closed,
    input logic [NUM_VCS-1:0] sink_close_vc,

    output logic [NUM_VCS-1:0] ovc_ge1,
    output logic [NUM_VCS-1:0] ovc_ge2,
    output logic [NUM_VCS-1:0] ovc_ge3,
    output logic [NUM_VCS-1:0] ovc_owed,
    output logic [NUM_VCS-1:0] second_starved,
    output logic [NUM_VCS-1:0] eep_full,
    output pay_t               pay
);

  credit_t  [NUM_VCS-1:0] credit_q;
  credit_t  [NUM_VCS-1:0] credit_d;
  logic     [NUM_VCS-1:0] ge1_q;
  logic     [NUM_VCS-1:0] ge2_q;
  logic     [NUM_VCS-1:0] ge3_q;
  eep_cnt_t [NUM_VCS-1:0] eep_count_q;
  eep_cnt_t [NUM_VCS-1:0] eep_count_d;
  logic     [NUM_VCS-1:0] second_owed_q;
  logic     [NUM_VCS-1:0] second_owed_d;
  logic     [NUM_VCS-1:0] eep_full_q;
  logic     [NUM_VCS-1:0] owed_q;
  logic     [NUM_VCS-1:0] first_pick_q;
  logic     [NUM_VCS-1:0] final_pick_q;

  // ==========================================================================
  // Flags for the requests
  // ==========================================================================
  // The thresholds and the owed flag are taken from the next counts, so the
  // requests compare nothing wider than the count of their own grants in
  // flight
  assign ovc_ge1        = ge1_q;
  assign ovc_ge2        = ge2_q;
  assign ovc_ge3        = ge3_q;
  assign ovc_owed       = owed_q;
  assign eep_full       = eep_full_q;
  assign second_starved = second_owed_q & ~ge1_q;

  // ==========================================================================
  // Owed word paid ahead of the inputs
  // ==========================================================================
  // A second word owed belongs to an older packet than any EEP owed on its
  // output VC, so it goes first. One payment per output VC is in flight at
  // a time, and it waits for a credit. The payments in flight are kept as
  // one-hot copies of their picks, which saves the decode of their VCs on
  // the way to the requests.
  logic [NUM_VCS-1:0] pay_ready;
  logic [NUM_VCS-1:0] pay_pick;

  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      logic flight;
      flight       = first_pick_q[w] || final_pick_q[w];
      pay_ready[w] = ovc_owed[w] && ge1_q[w] && !flight && port_up;
    end
    pay_pick = pay_ready & (~pay_ready + NUM_VCS'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pick_q <= '0;
      final_pick_q <= '0;
    end else begin
      first_pick_q <= pay_pick;
      final_pick_q <= first_pick_q;
    end
  end

  assign pay.valid  = pay_ready != '0;
  assign pay.killed = 1'b0;
  assign pay.out_vc = vc_of_onehot(pay_pick);
  assign pay.second = |(pay_pick & second_owed_q);

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Every packet that a close ends owes an EEP, which takes a credit when it
  // is paid. A sink close that meets a second word owed drops it and ends
  // that packet with its EEP, and the new owner of the output VC keeps it.
  // An abort of the new owner in the same cycle ends a second packet, which
  // owes its own EEP, so the count can rise by two.
  //
  // The count moves by at most two either way in a cycle. The moved counts
  // and the thresholds are prepared from the register, and the commit only
  // selects among them, to keep the adder off the end of the commit.
  logic [2:0] step  [NUM_VCS];
  logic [5:0] at_least[NUM_VCS];
  logic [2:0] ge_next [NUM_VCS];

  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      logic charging;
      logic paying;
      logic dropping;
      charging = charge_valid && charge_vc == VC_W'(w);
      paying   = paid_valid && paid_vc == VC_W'(w);
      dropping = sink_close_vc[w] && second_owed_q[w];

      for (int n = 0; n < 6; n++) at_least[w][n] = credit_q[w] >= credit_t'(n);
      step[w] = 3'd2 + 3'(codec_credit[w]) + 3'(credit_return[w]) - 3'(charging) - 3'(paying);
      unique case (step[w])
        3'd0:    credit_d[w] = credit_q[w] - credit_t'(2);
        3'd1:    credit_d[w] = credit_q[w] - credit_t'(1);
        3'd2:    credit_d[w] = credit_q[w];
        3'd3:    credit_d[w] = credit_q[w] + credit_t'(1);
        default: credit_d[w] = credit_q[w] + credit_t'(2);
      endcase
      for (int k = 1; k <= 3; k++) begin
        unique case (step[w])
          3'd0:    ge_next[w][k-1] = at_least[w][k+2];
          3'd1:    ge_next[w][k-1] = at_least[w][k+1];
          3'd2:    ge_next[w][k-1] = at_least[w][k];
          3'd3:    ge_next[w][k-1] = at_least[w][k-1];
          default: ge_next[w][k-1] = k <= 2 || at_least[w][k-2];
        endcase
      end

      eep_count_d[w] = eep_count_q[w] + eep_cnt_t'(owner_closed[w]) + eep_cnt_t'(dropping) -
                       eep_cnt_t'(paying && !paid_second);

      second_owed_d[w] = second_owed_q[w];
      if (second_valid && second_vc == VC_W'(w)) begin
        second_owed_d[w] = 1'b1;
      end
      if ((paying && paid_second) || dropping) begin
        second_owed_d[w] = 1'b0;
      end
    end

    if (!port_up) begin
      credit_d      = '0;
      eep_count_d   = '0;
      second_owed_d = '0;
      ge_next       = '{default: '0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= '0;
      ge1_q         <= '0;
      ge2_q         <= '0;
      ge3_q         <= '0;
      eep_count_q   <= '0;
      eep_full_q    <= '0;
      second_owed_q <= '0;
      owed_q        <= '0;
    end else begin
      credit_q      <= credit_d;
      eep_count_q   <= eep_count_d;
      second_owed_q <= second_owed_d;
      for (int w = 0; w < NUM_VCS; w++) begin
        ge1_q[w]      <= ge_next[w][0];
        ge2_q[w]      <= ge_next[w][1];
        ge3_q[w]      <= ge_next[w][2];
        eep_full_q[w] <= eep_count_d[w] >= EEP_FULL;
        owed_q[w]     <= second_owed_d[w] || eep_count_d[w] != '0;
      end
    end
  end

endmodule

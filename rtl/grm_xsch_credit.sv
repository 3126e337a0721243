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

    input logic                  charge_valid,
    input logic       [VC_W-1:0] charge_vc,
    input logic                  charge_second,
    input logic                  ahead_valid,
    input logic       [VC_W-1:0] ahead_vc,
    input logic [NUM_VCS-1:0] close_vc,
    input logic [NUM_VCS-1:0] sink_close_vc,
    input logic [NUM_VCS-1:0] owner_named,

    output logic [NUM_VCS-1:0] ovc_open,
    output logic [NUM_VCS-1:0] credit_ge1,
    output logic [NUM_VCS-1:0] ahead_ge1,
    output logic [NUM_VCS-1:0] second_owed,
    output logic               extra_valid,
    output slot_kind_e         extra_kind,
    output logic [   VC_W-1:0] extra_vc
);

  credit_t  [NUM_VCS-1:0] credit_q;
  credit_t  [NUM_VCS-1:0] credit_d;
  eep_cnt_t [NUM_VCS-1:0] eep_count_q;
  eep_cnt_t [NUM_VCS-1:0] eep_count_d;
  logic     [NUM_VCS-1:0] second_owed_q;
  logic     [NUM_VCS-1:0] second_owed_d;
  logic     [NUM_VCS-1:0] second_ready;
  logic     [NUM_VCS-1:0] eep_ready;
  logic     [NUM_VCS-1:0] extra_ready;
  logic     [NUM_VCS-1:0] extra_pick;

  // ==========================================================================
  // Flags for the request logic
  // ==========================================================================
  // The next match sees the credit left after the word this match granted
  // in its first iteration, which always charges one.
  //
  // The counters clear a cycle after port_up falls, so the flags are masked
  // with port_up. Otherwise an owed EEP or second word could take a slot in
  // the first cycle down on credits the port no longer has.
  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      credit_ge1[w]  = port_up && credit_q[w] >= credit_t'(1);
      ahead_ge1[w]   = port_up && (ahead_valid && ahead_vc == VC_W'(w) ?
                                   credit_q[w] >= credit_t'(2) :
                                   credit_q[w] >= credit_t'(1));
      ovc_open[w]    = eep_count_q[w] == '0 && !second_owed_q[w];
    end
  end

  assign second_owed = second_owed_q;

  // ==========================================================================
  // Owed second word or EEP, ahead of any word of the port
  // ==========================================================================
  // A second word owed belongs to an older packet than any EEP owed on its
  // output VC, so it goes first. A sink close drops the second word it meets,
  // whose bytes are discarded.
  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      second_ready[w] = second_owed_q[w] && credit_ge1[w] && !sink_close_vc[w];
      eep_ready[w]    = eep_count_q[w] != '0 && !second_owed_q[w] && credit_ge1[w];
      extra_ready[w]  = second_ready[w] || eep_ready[w];
    end
  end

  assign extra_pick  = extra_ready & (~extra_ready + NUM_VCS'(1));
  assign extra_valid = extra_ready != '0;

  always_comb begin
    extra_vc   = '0;
    extra_kind = SLOT_SECOND;
    for (int w = 0; w < NUM_VCS; w++) begin
      if (extra_pick[w]) begin
        extra_vc   = VC_W'(w);
        extra_kind = second_owed_q[w] ? SLOT_SECOND : SLOT_EEP;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Every close owes an EEP, which takes a credit when it is granted. A sink
  // close that drops a second word ends that packet with its EEP, and owes
  // one more when it also cuts the new owner of the output VC.
  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      logic charging;
      logic dropping;
      charging = charge_valid && charge_vc == VC_W'(w);
      dropping = sink_close_vc[w] && second_owed_q[w];

      credit_d[w] = credit_q[w] + credit_t'(codec_credit[w]) + credit_t'(credit_return[w]) -
                    credit_t'(charging) - credit_t'(extra_pick[w]);

      eep_count_d[w] = eep_count_q[w] + eep_cnt_t'(close_vc[w]) +
                       eep_cnt_t'(dropping && owner_named[w]) -
                       eep_cnt_t'(extra_pick[w] && !second_owed_q[w]);

      second_owed_d[w] = second_owed_q[w];
      if (charging && charge_second) begin
        second_owed_d[w] = 1'b1;
      end
      if ((extra_pick[w] && second_owed_q[w]) || dropping) begin
        second_owed_d[w] = 1'b0;
      end
    end

    if (!port_up) begin
      credit_d      = '0;
      eep_count_d   = '0;
      second_owed_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= '0;
      eep_count_q   <= '0;
      second_owed_q <= '0;
    end else begin
      credit_q      <= credit_d;
      eep_count_q   <= eep_count_d;
      second_owed_q <= second_owed_d;
    end
  end

endmodule

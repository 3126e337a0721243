// ============================================================================
// grm_xsch_credit.sv : credit counters and owed EEPs of one output port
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

    input logic                     charge_valid,
    input logic          [VC_W-1:0] charge_vc,
    input charge_t                  charge,
    input logic                     ahead_valid,
    input logic          [VC_W-1:0] ahead_vc,
    input charge_t                  ahead_charge,
    input close_branch_t            close,
    input logic                     eep_grant,

    output logic [NUM_VCS-1:0] ovc_open,
    output logic [NUM_VCS-1:0] credit_ge1,
    output logic [NUM_VCS-1:0] credit_ge2,
    output logic [NUM_VCS-1:0] ahead_ge1,
    output logic [NUM_VCS-1:0] ahead_ge2,
    output logic               eep_ready,
    output logic [   VC_W-1:0] eep_vc
);

  credit_t [NUM_VCS-1:0] credit_q;
  credit_t [NUM_VCS-1:0] credit_d;
  logic    [NUM_VCS-1:0] eep_owed_q;
  logic    [NUM_VCS-1:0] eep_owed_d;
  logic    [NUM_VCS-1:0] eep_ready_vc;
  logic    [NUM_VCS-1:0] eep_pick;

  // ==========================================================================
  // Flags for the request logic
  // ==========================================================================
  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      credit_t ahead_credit;
      ahead_credit = credit_q[w];
      if (ahead_valid && ahead_vc == VC_W'(w)) begin
        ahead_credit = credit_q[w] - credit_t'(ahead_charge);
      end
      credit_ge1[w]   = credit_q[w] >= credit_t'(1);
      credit_ge2[w]   = credit_q[w] >= credit_t'(2);
      ahead_ge1[w]    = ahead_credit >= credit_t'(1);
      ahead_ge2[w]    = ahead_credit >= credit_t'(2);
      ovc_open[w]     = !eep_owed_q[w];
      eep_ready_vc[w] = eep_owed_q[w] && credit_q[w] >= credit_t'(0);
    end
  end

  assign eep_pick  = eep_ready_vc & (~eep_ready_vc + NUM_VCS'(1));
  assign eep_ready = eep_ready_vc != '0;

  always_comb begin
    eep_vc = '0;
    for (int w = 0; w < NUM_VCS; w++) begin
      if (eep_pick[w]) begin
        eep_vc = VC_W'(w);
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A close takes the credit of its EEP at once, so the count may reach -1
  always_comb begin
    for (int w = 0; w < NUM_VCS; w++) begin
      logic closing;
      closing = close.valid && close.out_vc == VC_W'(w);

      credit_d[w] = credit_q[w] + credit_t'(codec_credit[w]) + credit_t'(credit_return[w]) -
                    credit_t'(closing);
      if (charge_valid && charge_vc == VC_W'(w)) begin
        credit_d[w] = credit_d[w] - credit_t'(charge);
      end

      eep_owed_d[w] = eep_owed_q[w];
      if (closing) begin
        eep_owed_d[w] = 1'b1;
      end else if (eep_grant && eep_pick[w]) begin
        eep_owed_d[w] = 1'b0;
      end

      if (!port_up) begin
        credit_d[w]   = '0;
        eep_owed_d[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q   <= '0;
      eep_owed_q <= '0;
    end else begin
      credit_q   <= credit_d;
      eep_owed_q <= eep_owed_d;
    end
  end

endmodule

// ============================================================================
// grm_sched_pkg.sv : connection and matcher types
// ============================================================================

package grm_sched_pkg;

  import grm_pkg::*;

  // --------------------------------------------------------------------------
  // Output VC credits
  // --------------------------------------------------------------------------
  localparam int unsigned CREDIT_W = 10;
  typedef logic [CREDIT_W-1:0] credit_t;

  // Owed EEPs per output VC: one for each packet closed on it, the owner,
  // any new owners closed before the first EEP has gone and a dropped
  // second word. New owners are held off from EEP_FULL on, and the uses
  // left at the last take (owner, shared next packet and second word) bring
  // the count to seven at most.
  localparam int unsigned EEP_CNT_W = 3;
  typedef logic [EEP_CNT_W-1:0] eep_cnt_t;
  localparam eep_cnt_t EEP_FULL = eep_cnt_t'((1 << EEP_CNT_W) - 3);

  localparam int unsigned CHARGE_W = 2;
  typedef logic [CHARGE_W-1:0] charge_t;

  // --------------------------------------------------------------------------
  // Sink-stall close of one output port
  // --------------------------------------------------------------------------
  // second: the output VC owed the second word of a deleted tail, so only
  // that tail's branch is closed and the owner keeps the output VC
  typedef struct packed {
    logic            valid;
    logic            second;
    logic [VC_W-1:0] out_vc;
  } sink_close_t;

  // --------------------------------------------------------------------------
  // Connection state
  // --------------------------------------------------------------------------
  // Lookup result waiting for output VCs, or granted and waiting for the
  // current packet of its input VC to finish
  typedef struct packed {
    logic                           valid;
    logic                           granted;
    route_mode_e                    mode;
    logic [NUM_PORTS-1:0]           ports;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del_mask;
    logic [NUM_PORTS-1:0]           branches;
  } conn_req_t;

  // shared: the owner's current and next connections both use the output VC
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [VC_W-1:0]   vc;
    logic              shared;
  } ovc_owner_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [VC_W-1:0]   vc;
  } ovc_rsv_t;

  // --------------------------------------------------------------------------
  // Match state
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [VC_W-1:0]      vc;
    logic [NUM_PORTS-1:0] outs;
  } in_match_t;

  // Request of one input VC in one match, kept for the grant that it wins.
  // owed is the branch set still owed with every grant in flight counted,
  // so a grant of outs is the word's last when it covers owed. chg and sec
  // mark the branches on which the word takes a credit and owes a second
  // output word. An early request is made while the VC may still win the
  // previous match's second iteration, and its grant reads addr_next when
  // that iteration granted the VC.
  typedef struct packed {
    logic [NUM_PORTS-1:0]           req;
    logic                           early;
    logic [BUF_ADDR_W-1:0]          addr;
    logic [BUF_ADDR_W-1:0]          addr_next;
    logic                           head;
    logic                           tail;
    logic                           tail_past0;
    logic [NUM_PORTS-1:0]           owed;
    logic [NUM_PORTS-1:0]           chg;
    logic [NUM_PORTS-1:0]           sec;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del;
  } req_rec_t;

  // Grant of one input port between iteration 1 and the commit. A pop
  // without outputs frees a word whose last owed branch was closed. A killed
  // grant commits nothing and is left out of the requests that follow.
  typedef struct packed {
    logic                 valid;
    logic                 killed;
    logic                 pop_only;
    logic [VC_W-1:0]      vc;
    logic [NUM_PORTS-1:0] outs;
    logic                 last;
  } in_grant_t;

  // Final grant of one input port, registered for the commit. early marks
  // the grant of an early request.
  typedef struct packed {
    in_grant_t                      grant;
    logic                           early;
    logic                           head;
    logic                           tail;
    logic                           tail_past0;
    logic [NUM_PORTS-1:0]           chg;
    logic [NUM_PORTS-1:0]           sec;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del;
  } fin_grant_t;

  // Owed word paid in one output slot
  typedef struct packed {
    logic            valid;
    logic            killed;
    logic            second;
    logic [VC_W-1:0] out_vc;
  } pay_t;

  // --------------------------------------------------------------------------
  // Credits taken by the first output word of one word on one branch. A
  // deleted tail past byte 0 owes a second output word, granted on its own.
  // --------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic charge_t word_charge(logic head, logic tail, logic tail_past0, logic del);
    if (del && head && !tail) return charge_t'(0);
    return charge_t'(1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic word_second(logic head, logic tail, logic tail_past0, logic del);
    return del && !head && tail && tail_past0;
  endfunction

  // --------------------------------------------------------------------------
  // Round-robin priority masks: requesters strictly above the one served
  // --------------------------------------------------------------------------
  function automatic logic [NUM_PORTS-1:0] port_prio_after(logic [NUM_PORTS-1:0] onehot);
    return ~(onehot | (onehot - NUM_PORTS'(1)));
  endfunction

  function automatic logic [NUM_VCS-1:0] vc_prio_after(logic [NUM_VCS-1:0] onehot);
    return ~(onehot | (onehot - NUM_VCS'(1)));
  endfunction

  // --------------------------------------------------------------------------
  // Round-robin picks: the lowest requester in the priority mask, else the
  // lowest requester. The masked copy sits below the plain one and a prefix
  // OR keeps the first set bit, so the depth grows with log2 of the width.
  // --------------------------------------------------------------------------
  function automatic logic [NUM_PORTS-1:0] port_pick(logic [NUM_PORTS-1:0] req,
                                                     logic [NUM_PORTS-1:0] prio);
    logic [2*NUM_PORTS-1:0] both;
    logic [2*NUM_PORTS-1:0] seen;
    logic [2*NUM_PORTS-1:0] first;
    both = {req, req & prio};
    seen = both;
    for (int step = 1; step < 2 * NUM_PORTS; step = step * 2) begin
      seen = seen | (seen << step);
    end
    first = both & ~(seen << 1);
    return first[NUM_PORTS-1:0] | first[2*NUM_PORTS-1:NUM_PORTS];
  endfunction

  function automatic logic [NUM_VCS-1:0] vc_pick(logic [NUM_VCS-1:0] req,
                                                 logic [NUM_VCS-1:0] prio);
    logic [2*NUM_VCS-1:0] both;
    logic [2*NUM_VCS-1:0] seen;
    logic [2*NUM_VCS-1:0] first;
    both = {req, req & prio};
    seen = both;
    for (int step = 1; step < 2 * NUM_VCS; step = step * 2) begin
      seen = seen | (seen << step);
    end
    first = both & ~(seen << 1);
    return first[NUM_VCS-1:0] | first[2*NUM_VCS-1:NUM_VCS];
  endfunction

endpackage

// ============================================================================
// grm_ibuf_descq.sv : window, lookup and spill state of one input VC
// ============================================================================

module grm_ibuf_descq
  import grm_pkg::*;
#(
    parameter int unsigned DEPTH = WIN_DEPTH + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // A chased descriptor is loaded before its check is known, and one that
    // fails the check is dropped from the count by the last multiplexer
    input logic  pop,
    input logic  load,
    input logic  drop,
    input desc_t push_desc,

    // Head written to the buffer in this cycle
    input logic       enq_head,
    input logic [7:0] enq_addr_byte,

    // Lookup and spill requests of this VC
    input  logic       hdr_ibuf_ack,
    input  logic       conn_ibuf_relookup,
    input  logic       conn_ibuf_waiting,
    input  logic       conn_ibuf_spill,
    output logic       req_valid,
    output logic [7:0] req_addr_byte,
    output logic       spilling,

    output win_entry_t [      WIN_DEPTH-1:0] win,
    output desc_t                            front,
    output logic       [          DEPTH-1:0] entry_valid,
    output logic       [$clog2(DEPTH+1)-1:0] count,

    // Packets claimed for lookup and looked up
    output logic [2:0] claims,
    output logic [2:0] looked
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CLAIMS = 7;
  localparam int unsigned CLAIM_W = $bits(claims);
  localparam int unsigned MAX_LOOKED = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [CLAIM_W-1:0] claim_t;

  if (DEPTH <= WIN_DEPTH) begin : g_depth_check
    $error("grm_ibuf_descq: the queue needs an entry behind the window");
  end

  // ==========================================================================
  // Queue, entry 0 oldest
  // ==========================================================================
  // The entry behind the window takes a chased descriptor that arrives in
  // a cycle without a pop, so the chase of a VC committed every cycle can
  // be issued before the pop that makes room for it.
  desc_t  [DEPTH-1:0] entry_q;
  count_t             count_q;
  count_t             count_d;
  count_t             kept;
  desc_t  [DEPTH-1:0] entry_d;

  assign kept    = count_q - count_t'(pop);
  assign count_d = drop ? kept : kept + count_t'(load);

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (count_t'(slot) >= kept) begin
        entry_d[slot] = push_desc;
      end else if (pop) begin
        entry_d[slot] = entry_q[(slot+1)%DEPTH];
      end else begin
        entry_d[slot] = entry_q[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Descriptor fields need no reset, count_q qualifies them
  always_ff @(posedge clk) begin
    if (!clear && (load || pop)) entry_q <= entry_d;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      entry_valid[slot] = count_q > count_t'(slot);
    end
    for (int unsigned slot = 0; slot < WIN_DEPTH; slot++) begin
      win[slot].valid = entry_valid[slot];
      win[slot].desc  = entry_q[slot];
    end
  end

  assign front = entry_q[0];
  assign count = count_q;

  // ==========================================================================
  // Packets claimed for lookup
  // ==========================================================================
  // Claims hold the VC's packets from the oldest one whose tail is still
  // buffered, in order. The first looked_q of them are looked up. A relookup
  // hands the newest looked-up claim back, and a tail that leaves retires
  // the oldest.
  //
  // A head written while a claim is free and no older head waits is claimed
  // with its address byte from the write path. Heads written while every
  // claim is taken wait, and the oldest of them takes the next free claim
  // blank. A blank is filled when its head is found in the queue, and the
  // heads written after it are claimed from the write path again. Without
  // the blanks, a backlog of more packets than claims would leave every
  // later head to the queue search, which finds it too late for its lookup.
  logic   [   CLAIMS-1:0][7:0] claim_q;
  logic   [   CLAIMS-1:0]      known_q;
  claim_t                      taken_q;
  claim_t                      looked_q;
  logic                        front_open_q;
  logic   [BUF_CNT_W-1:0]      unclaimed_q;
  logic                        head_left;
  logic                        tail_left;
  logic                        acked;
  logic                        relooked;
  claim_t                      taken_kept;
  claim_t                      taken_d;
  claim_t                      claims_d;
  claim_t                      looked_d;
  logic   [   CLAIMS-1:0][7:0] claim_kept;
  logic   [   CLAIMS-1:0]      known_kept;
  logic   [   CLAIMS-1:0][7:0] claim_d;
  logic   [   CLAIMS-1:0]      known_d;
  logic                        blank_valid;
  claim_t                      blank;
  logic                        fill;
  logic                        append;
  logic                        found;
  logic   [          7:0]      found_byte;

  assign head_left  = pop && entry_valid[0] && front.head;
  assign tail_left  = pop && entry_valid[0] && front.tail;
  assign acked      = req_valid && hdr_ibuf_ack;
  assign relooked   = conn_ibuf_relookup && (looked_q != '0);

  assign taken_kept = taken_q - claim_t'(tail_left);
  assign looked_d   = looked_q + claim_t'(acked) - claim_t'(relooked) - claim_t'(tail_left);

  // Oldest blank claim
  always_comb begin
    blank_valid = 1'b0;
    blank       = '0;
    for (int slot = CLAIMS - 1; slot >= 0; slot--) begin
      if (claim_t'(slot) < taken_q && !known_q[slot]) begin
        blank_valid = 1'b1;
        blank       = claim_t'(slot);
      end
    end
  end

  // Head of the oldest blank: the heads of the claims ahead of it that are
  // still buffered come first, so it is the head that follows that many
  always_comb begin
    claim_t seen;
    claim_t skip;
    skip       = blank - claim_t'(front_open_q);
    seen       = '0;
    found      = 1'b0;
    found_byte = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (entry_valid[slot] && entry_q[slot].head) begin
        if (!found && seen == skip) begin
          found      = 1'b1;
          found_byte = entry_q[slot].addr_byte;
        end
        seen = seen + claim_t'(seen != claim_t'(CLAIMS));
      end
    end
  end

  assign fill   = blank_valid && found;
  assign append = (taken_kept < claim_t'(CLAIMS)) && (enq_head || (unclaimed_q != '0));

  // Claims after the pop and the new claim, then the fill. A claim filled
  // in this cycle is requested from the next, which keeps the queue search
  // off the request path.
  always_comb begin
    for (int unsigned slot = 0; slot < CLAIMS; slot++) begin
      if (tail_left) begin
        claim_kept[slot] = claim_q[(slot+1)%CLAIMS];
        known_kept[slot] = (slot + 1 < CLAIMS) && known_q[(slot+1)%CLAIMS];
      end else begin
        claim_kept[slot] = claim_q[slot];
        known_kept[slot] = known_q[slot];
      end
      if (append && taken_kept == claim_t'(slot)) begin
        claim_kept[slot] = enq_addr_byte;
        known_kept[slot] = (unclaimed_q == '0);
      end
      claim_d[slot] = claim_kept[slot];
      known_d[slot] = known_kept[slot];
      if (fill && blank - claim_t'(tail_left) == claim_t'(slot)) begin
        claim_d[slot] = found_byte;
        known_d[slot] = 1'b1;
      end
    end
  end

  assign taken_d = taken_kept + claim_t'(append);

  // Claims with their bytes, from the oldest
  always_comb begin
    claims_d = claim_t'(CLAIMS);
    for (int slot = CLAIMS - 1; slot >= 0; slot--) begin
      if (claim_t'(slot) >= taken_d || !known_kept[slot]) claims_d = claim_t'(slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= '0;
      looked_q     <= '0;
      known_q      <= '0;
      front_open_q <= 1'b0;
      unclaimed_q  <= '0;
    end else if (clear) begin
      taken_q      <= '0;
      looked_q     <= '0;
      known_q      <= '0;
      front_open_q <= 1'b0;
      unclaimed_q  <= '0;
    end else begin
      taken_q      <= taken_d;
      looked_q     <= looked_d;
      known_q      <= known_d;
      front_open_q <= head_left ? !tail_left : (front_open_q && !tail_left);
      unclaimed_q  <= unclaimed_q + BUF_CNT_W'(enq_head) - BUF_CNT_W'(append);
    end
  end

  // Address bytes need no reset, known_q qualifies them
  always_ff @(posedge clk) begin
    if (!clear) claim_q <= claim_d;
  end

  // ==========================================================================
  // Lookup request
  // ==========================================================================
  // The request goes to the oldest claim not looked up while fewer than
  // MAX_LOOKED packets are looked up with their tails still buffered, and
  // is registered so that the lookup sees a flop.
  //
  // A result that the allocator refuses is asked for again by a relookup,
  // which reaches this queue two cycles after the acknowledge. No request
  // is raised in those two cycles, nor while the allocator holds a result
  // that a commit may still hand back, so the claim handed back is always
  // the one refused and results of one VC never pass each other.
  logic       req_valid_q;
  logic [7:0] req_addr_byte_q;
  logic [7:0] next_byte;
  logic       guard_q;

  always_comb begin
    next_byte = '0;
    for (int unsigned slot = 0; slot < CLAIMS; slot++) begin
      if (looked_d == claim_t'(slot)) next_byte = claim_kept[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q     <= 1'b0;
      req_addr_byte_q <= '0;
      guard_q         <= 1'b0;
    end else if (clear) begin
      req_valid_q <= 1'b0;
      guard_q     <= 1'b0;
    end else begin
      req_valid_q     <= (looked_d < claims_d) && (looked_d < claim_t'(MAX_LOOKED)) &&
                         !acked && !guard_q && !(conn_ibuf_waiting && looked_d != '0);
      req_addr_byte_q <= next_byte;
      guard_q         <= acked;
    end
  end

  assign req_valid     = req_valid_q;
  assign req_addr_byte = req_addr_byte_q;
  assign claims        = taken_q;
  assign looked        = looked_q;

  // ==========================================================================
  // Spill
  // ==========================================================================
  // A spill request names the packet after a tail popped in the same cycle,
  // so the request wins over the end of the current spill. The spill of the
  // next packet may come before the spilled tail and is kept until then.
  logic spilling_q;
  logic spill_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilling_q   <= 1'b0;
      spill_next_q <= 1'b0;
    end else if (clear) begin
      spilling_q   <= 1'b0;
      spill_next_q <= 1'b0;
    end else if (conn_ibuf_spill) begin
      spilling_q   <= 1'b1;
      spill_next_q <= spilling_q && !tail_left;
    end else if (tail_left) begin
      spilling_q   <= spill_next_q;
      spill_next_q <= 1'b0;
    end
  end

  assign spilling = spilling_q;

endmodule

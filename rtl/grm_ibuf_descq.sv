// ============================================================================
// grm_ibuf_descq.sv : descriptor prefetch queue of one input VC
// ============================================================================

module grm_ibuf_descq
  import grm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic  pop,
    input logic  push,
    input desc_t push_desc,

    // Lookup and spill requests of this VC
    input  logic       hdr_ibuf_ack,
    input  logic       conn_ibuf_relookup,
    input  logic       conn_ibuf_spill,
    output logic       req_valid,
    output logic [7:0] req_addr_byte,
    output logic       spilling,

    output win_entry_t             win0,
    output win_entry_t             win1,
    output logic       [DEPTH-1:0] entry_valid
);

  if (DEPTH < 3) begin : g_depth_check
    $error("grm_ibuf_descq: the window needs at least three entries");
  end

  // ==========================================================================
  // Queue, entry 0 oldest
  // ==========================================================================
  desc_t [DEPTH-1:0] entry_q;
  logic  [DEPTH-1:0] valid_q;
  desc_t [DEPTH-1:0] entry_d;
  logic  [DEPTH-1:0] valid_d;
  desc_t [DEPTH-1:0] shifted_entry;
  logic  [DEPTH-1:0] shifted_valid;
  logic              push_done;

  assign shifted_valid = pop ? {1'b0, valid_q[DEPTH-1:1]} : valid_q;
  assign shifted_entry = pop ? {entry_q[DEPTH-1], entry_q[DEPTH-1:1]} : entry_q;

  always_comb begin
    valid_d   = shifted_valid;
    entry_d   = shifted_entry;
    push_done = !push;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (!push_done && !shifted_valid[slot]) begin
        valid_d[slot] = 1'b1;
        entry_d[slot] = push_desc;
        push_done     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Descriptor fields need no reset, valid_q qualifies them
  always_ff @(posedge clk) begin
    if (!clear && (push || pop)) entry_q <= entry_d;
  end

  assign win0.valid  = valid_q[0];
  assign win0.desc   = entry_q[0];
  assign win1.valid  = valid_q[1];
  assign win1.desc   = entry_q[1];
  assign entry_valid = valid_q;

  // ==========================================================================
  // Lookup request
  // ==========================================================================
  // A head is looked up while no looked-up head waits in the queue, so the
  // lookup runs at most one packet ahead of the one in progress.
  logic       req_valid_q;
  logic       looked_up_q;
  logic [7:0] req_addr_byte_q;
  logic       head_popped;
  logic       lookup_free;
  logic       kept_head_found;
  logic [7:0] kept_head_byte;
  logic       head_found;
  logic [7:0] head_addr_byte;

  assign head_popped = pop && valid_q[0] && entry_q[0].head;
  assign lookup_free = !(req_valid_q || looked_up_q) || head_popped;

  // The pushed descriptor lands above every kept entry, so it is the first
  // head only when no kept entry is one. Taking it last keeps the link RAM
  // check behind push out of the slot search.
  always_comb begin
    kept_head_found = 1'b0;
    kept_head_byte  = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (shifted_valid[slot] && shifted_entry[slot].head) begin
        kept_head_found = 1'b1;
        kept_head_byte  = shifted_entry[slot].addr_byte;
      end
    end
  end

  assign head_found     = kept_head_found || (push && push_desc.head && !(&shifted_valid));
  assign head_addr_byte = kept_head_found ? kept_head_byte : push_desc.addr_byte;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q     <= 1'b0;
      looked_up_q     <= 1'b0;
      req_addr_byte_q <= '0;
    end else if (clear) begin
      req_valid_q <= 1'b0;
      looked_up_q <= 1'b0;
    end else if (lookup_free) begin
      req_valid_q <= head_found;
      looked_up_q <= 1'b0;
      if (head_found) req_addr_byte_q <= head_addr_byte;
    end else if (req_valid_q && hdr_ibuf_ack) begin
      req_valid_q <= 1'b0;
      looked_up_q <= 1'b1;
    end else if (looked_up_q && conn_ibuf_relookup) begin
      req_valid_q <= 1'b1;
      looked_up_q <= 1'b0;
    end
  end

  assign req_valid     = req_valid_q;
  assign req_addr_byte = req_addr_byte_q;

  // ==========================================================================
  // Spill
  // ==========================================================================
  // A spill request names the packet after a tail popped in the same cycle,
  // so the request wins over the end of the current spill. The next packet
  // is looked up once the spilled head has gone, so its own spill request
  // may come before the spilled tail and is kept until then.
  logic spilling_q;
  logic spill_next_q;
  logic tail_popped;

  assign tail_popped = pop && valid_q[0] && entry_q[0].tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilling_q   <= 1'b0;
      spill_next_q <= 1'b0;
    end else if (clear) begin
      spilling_q   <= 1'b0;
      spill_next_q <= 1'b0;
    end else if (conn_ibuf_spill) begin
      spilling_q   <= 1'b1;
      spill_next_q <= spilling_q && !tail_popped;
    end else if (tail_popped) begin
      spilling_q   <= spill_next_q;
      spill_next_q <= 1'b0;
    end
  end

  assign spilling = spilling_q;

endmodule

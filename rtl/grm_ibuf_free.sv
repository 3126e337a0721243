// ============================================================================
// grm_ibuf_free.sv : free bitmap and next free word of a bank
// ============================================================================

module grm_ibuf_free
  import grm_pkg::*;
#(
    parameter int unsigned NUM_FREES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Allocation of the candidate, frees of words of this bank
    input logic                                  alloc,
    input logic [NUM_FREES-1:0]                  free_valid,
    input logic [NUM_FREES-1:0][BANK_ADDR_W-1:0] free_addr,

    output logic                   cand_valid,
    output logic [BANK_ADDR_W-1:0] cand_addr,
    output logic [  BANK_ADDR_W:0] free_count,
    output logic [  BANK_ADDR_W:0] free_count_base,
    output logic [ BANK_WORDS-1:0] free_map,
    output logic                   err_double_free,
    output logic                   err_alloc_in_use
);

  localparam int unsigned LOW_W = BANK_ADDR_W / 2;
  localparam int unsigned HIGH_W = BANK_ADDR_W - LOW_W;
  localparam int unsigned GROUP_WORDS = 2 ** LOW_W;
  localparam int unsigned NUM_GROUPS = 2 ** HIGH_W;
  localparam int unsigned FREE_CNT_W = $clog2(NUM_FREES + 1);

  typedef logic [BANK_ADDR_W:0] count_t;

  if (BANK_ADDR_W < 2) begin : g_size_check
    $error("grm_ibuf_free: a bank needs at least 4 words");
  end

  function automatic logic [LOW_W-1:0] first_low(input logic [GROUP_WORDS-1:0] bits);
    first_low = '0;
    for (int index = GROUP_WORDS - 1; index >= 0; index--) begin
      if (bits[index]) first_low = LOW_W'(index);
    end
  endfunction

  function automatic logic [HIGH_W-1:0] first_high(input logic [NUM_GROUPS-1:0] bits);
    first_high = '0;
    for (int index = NUM_GROUPS - 1; index >= 0; index--) begin
      if (bits[index]) first_high = HIGH_W'(index);
    end
  endfunction

  // ==========================================================================
  // Bitmap
  // ==========================================================================
  logic                     fresh_valid_q;
  logic   [BANK_ADDR_W-1:0] fresh_addr_q;
  logic                     offer_valid;
  logic   [BANK_ADDR_W-1:0] offer_addr;
  logic   [ BANK_WORDS-1:0] free_map_q;
  logic   [ BANK_WORDS-1:0] free_map_d;
  logic   [ BANK_WORDS-1:0] freed;
  logic   [ BANK_WORDS-1:0] taken;
  logic   [ FREE_CNT_W-1:0] num_freed;
  logic                     cand_valid_q;
  logic   [BANK_ADDR_W-1:0] cand_addr_q;
  count_t                   free_count_q;
  count_t                   count_base;
  count_t                   count_taken;
  count_t                   free_count_next;

  always_comb begin
    freed     = '0;
    taken     = '0;
    num_freed = '0;
    for (int unsigned port = 0; port < NUM_FREES; port++) begin
      if (free_valid[port]) begin
        freed[free_addr[port]] = 1'b1;
        num_freed              = num_freed + FREE_CNT_W'(1);
      end
    end
    if (alloc) taken[offer_addr] = 1'b1;
    free_map_d = (free_map_q & ~taken) | freed;
  end

  // alloc follows the read launch late in the cycle, so it only selects
  assign count_base      = free_count_q + count_t'(num_freed);
  assign count_taken     = count_base - count_t'(1);
  assign free_count_next = alloc ? count_taken : count_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q   <= '1;
      free_count_q <= count_t'(BANK_WORDS);
    end else if (clear) begin
      free_map_q   <= '1;
      free_count_q <= count_t'(BANK_WORDS);
    end else begin
      free_map_q   <= free_map_d;
      free_count_q <= free_count_next;
    end
  end

  // ==========================================================================
  // Candidate search
  // ==========================================================================
  // A word freed at the last edge is offered at once while the search has
  // no candidate, so a free is usable one edge later. The bank veto relies
  // on that.
  logic                              fresh_found;
  logic [BANK_ADDR_W-1:0]            fresh_addr;
  logic [ BANK_WORDS-1:0]            search;
  logic [ NUM_GROUPS-1:0]            group_any;
  logic [ NUM_GROUPS-1:0][LOW_W-1:0] group_first;
  logic [     HIGH_W-1:0]            found_group;
  logic [BANK_ADDR_W-1:0]            found_addr;
  logic                              keep_offer;

  assign offer_valid = cand_valid_q || fresh_valid_q;
  assign offer_addr  = cand_valid_q ? cand_addr_q : fresh_addr_q;

  always_comb begin
    fresh_found = 1'b0;
    fresh_addr  = '0;
    for (int port = NUM_FREES - 1; port >= 0; port--) begin
      if (free_valid[port]) begin
        fresh_found = 1'b1;
        fresh_addr  = free_addr[port];
      end
    end
  end

  // The search skips the offered word, so its result is the word that
  // follows it once it is taken. An offered word that is not taken stays.
  always_comb begin
    search = free_map_q;
    if (offer_valid) search[offer_addr] = 1'b0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_any[group]   = |search[group*GROUP_WORDS+:GROUP_WORDS];
      group_first[group] = first_low(search[group*GROUP_WORDS+:GROUP_WORDS]);
    end
    found_group = first_high(group_any);
    found_addr  = {found_group, group_first[found_group]};
  end

  assign keep_offer = offer_valid && !alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q  <= 1'b0;
      cand_addr_q   <= '0;
      fresh_valid_q <= 1'b0;
      fresh_addr_q  <= '0;
    end else if (clear) begin
      cand_valid_q  <= 1'b0;
      cand_addr_q   <= '0;
      fresh_valid_q <= 1'b0;
      fresh_addr_q  <= '0;
    end else begin
      cand_valid_q  <= keep_offer || (|group_any);
      cand_addr_q   <= keep_offer ? offer_addr : found_addr;
      fresh_valid_q <= fresh_found;
      fresh_addr_q  <= fresh_addr;
    end
  end

  // ==========================================================================
  // Integrity
  // ==========================================================================
  logic double_free;
  logic alloc_in_use;

  always_comb begin
    double_free = 1'b0;
    for (int unsigned port = 0; port < NUM_FREES; port++) begin
      if (free_valid[port] && free_map_q[free_addr[port]]) double_free = 1'b1;
      for (int unsigned other = port + 1; other < NUM_FREES; other++) begin
        if (free_valid[port] && free_valid[other] && free_addr[port] == free_addr[other]) begin
          double_free = 1'b1;
        end
      end
    end
  end

  assign alloc_in_use = alloc && (!offer_valid || !free_map_q[offer_addr]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_double_free  <= 1'b0;
      err_alloc_in_use <= 1'b0;
    end else if (clear) begin
      err_double_free  <= 1'b0;
      err_alloc_in_use <= 1'b0;
    end else begin
      err_double_free  <= double_free;
      err_alloc_in_use <= alloc_in_use;
    end
  end

  assign cand_valid      = offer_valid;
  assign cand_addr       = offer_addr;
  assign free_count      = free_count_q;
  assign free_count_base = count_base;
  assign free_map        = free_map_q;

endmodule

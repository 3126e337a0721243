// ============================================================================
// grm_ibuf_chk.sv : input buffer FIFO, bank, window and space checks
// ============================================================================

module grm_ibuf_chk
  import grm_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 4,
    parameter int unsigned SPILL_WAIT_W = 3,
    parameter int unsigned QUEUE_DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic               spill_issue,
    input logic [   VC_W-1:0] spill_vc,
    input logic [NUM_VCS-1:0] spilling,
    input logic flush,

    // Write FIFO and banks
    input logic                        incoming_valid,
    input logic [$clog2(FIFO_DEPTH):0] fifo_count,
    input logic                        fifo_push,
    input logic                        fifo_pop,
    input logic [       NUM_BANKS-1:0] bank_write,
    input logic [       NUM_BANKS-1:0] bank_read,
    input logic [       NUM_BANKS-1:0] bank_veto,

    // Windows and grants
    input win_entry_t [NUM_VCS-1:0]                  win0,
    input win_entry_t [NUM_VCS-1:0]                  win1,
    input logic       [NUM_VCS-1:0][QUEUE_DEPTH-1:0] queue_valid,
    input rd_grant_t                                 grant,
    input logic       [NUM_VCS-1:0]                  req_valid,
    input logic       [NUM_VCS-1:0]                  ack,

    // Space
    input logic                                port_up,
    input logic [  NUM_VCS-1:0]                credit,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] credits_out,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] words,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] occupied,
    input logic [  NUM_VCS-1:0][  BUF_CNT_W:0] held,
    input logic [BUF_CNT_W-1:0]                free_words,

    // Spill counts
    input logic [NUM_VCS-1:0][SPILL_WAIT_W-1:0] spill_wait,
    input logic [NUM_VCS-1:0][SPILL_WAIT_W-1:0] spill_new,
    input logic [NUM_VCS-1:0]                   spill_pick
);

  localparam int unsigned QUOTA_WORDS = 16;
  localparam int unsigned MAX_SHARE = 112;
  localparam int unsigned MAX_HELD = QUOTA_WORDS + MAX_SHARE + 1;

  // The assertions sample the reset on the clock to disable themselves, and
  // the lint reports that against the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Write FIFO
  // ==========================================================================
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (32'(fifo_count) == FIFO_DEPTH) && !fifo_pop |-> !incoming_valid)
  else $error("word arrived at a full write FIFO");

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= FIFO_DEPTH)
  else $error("write FIFO count %0d", fifo_count);

  a_fifo_pop_needs_word :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fifo_pop |-> fifo_count != 0)
  else $error("write FIFO popped while empty");

  a_fifo_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    fifo_push && (32'(fifo_count) == FIFO_DEPTH) |-> fifo_pop)
  else $error("write FIFO written while full");

  // ==========================================================================
  // Banks
  // ==========================================================================
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_write))
  else $error("two bank writes at one edge");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_read))
  else $error("two bank reads at one edge");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_no_read_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[b] && bank_read[b]))
    else $error("bank %0d read and written at one edge", b);
  end

  a_veto_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    grant.valid |-> !bank_veto[grant.addr[0]])
  else $error("read granted from vetoed bank %0d", grant.addr[0]);

  // ==========================================================================
  // Windows, grants and lookups
  // ==========================================================================
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_window_order :
    assert property (@(posedge clk) disable iff (!rst_n) win1[v].valid |-> win0[v].valid)
    else $error("VC %0d: window entry 1 without entry 0", v);

    a_window_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      win0[v].valid && win1[v].valid |-> win0[v].desc.addr != win1[v].desc.addr)
    else $error("VC %0d: both window entries name word %0d", v, win0[v].desc.addr);

    a_flush_clears_window :
    assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> !win0[v].valid)
    else $error("VC %0d: window valid after a flush cycle", v);

    a_ack_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n || flush) ack[v] |-> req_valid[v])
    else $error("VC %0d: lookup acknowledged without a request", v);

    a_request_dropped_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n || flush) ack[v] |=> !req_valid[v])
    else $error("VC %0d: lookup request held after its acknowledge", v);

    a_credit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(credits_out[v]) + 32'(words[v]) <= MAX_HELD)
    else $error("VC %0d holds %0d credits and %0d words", v, credits_out[v], words[v]);

    a_held_matches_counters :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(held[v]) == 32'(credits_out[v]) + 32'(words[v]))
    else $error("VC %0d: held %0d, counters say %0d", v, held[v], credits_out[v] + words[v]);

    a_queue_packed :
    assert property (@(posedge clk) disable iff (!rst_n) (queue_valid[v] & (queue_valid[v] + 1)) == '0)
    else
      $error("VC %0d: descriptor queue valid bits %b not packed from entry 0", v, queue_valid[v]);

    a_words_cover_occupied :
    assert property (@(posedge clk) disable iff (!rst_n || flush) words[v] >= occupied[v])
    else $error("VC %0d: %0d words but %0d in the banks", v, words[v], occupied[v]);
  end

  a_grant_at_window :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    grant.valid |-> win0[grant.vc].valid && (win0[grant.vc].desc.addr == grant.addr))
  else $error("grant of word %0d on VC %0d is not window entry 0", grant.addr, grant.vc);

  // ==========================================================================
  // Space
  // ==========================================================================
  logic [31:0] credit_sum;
  logic [31:0] held_sum;
  logic [31:0] occupied_sum;
  logic [31:0] fifo_words;

  always_comb begin
    credit_sum   = '0;
    held_sum     = '0;
    occupied_sum = 32'(free_words);
    fifo_words   = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      credit_sum   = credit_sum + 32'(credits_out[v]);
      held_sum     = held_sum + 32'(credits_out[v]) + 32'(words[v]);
      occupied_sum = occupied_sum + 32'(occupied[v]);
      fifo_words   = fifo_words + 32'(words[v]) - 32'(occupied[v]);
    end
  end

  a_credit_needs_port_up :
  assert property (@(posedge clk) disable iff (!rst_n) |credit |-> $past(port_up))
  else $error("credit issued while the port was down");

  a_credits_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || flush) held_sum <= BUF_WORDS)
  else $error("credits and words %0d exceed the buffer", held_sum);

  a_free_covers_credits :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    32'(free_words) >= credit_sum + fifo_words)
  else $error("free words %0d below outstanding credits and waiting words", free_words);

  a_fifo_matches_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fifo_words == 32'(fifo_count))
  else $error("FIFO holds %0d words, counters say %0d", fifo_count, fifo_words);

  a_occupancy_sum :
  assert property (@(posedge clk) disable iff (!rst_n || flush) occupied_sum == BUF_WORDS)
  else $error("free words plus occupancy is %0d", occupied_sum);

  // ==========================================================================
  // Spill counts
  // ==========================================================================
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_spill
    a_spill_wait_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(spill_wait[v]) + 32'(spill_new[v]) - 32'(spill_pick[v]) < (32'd1 << SPILL_WAIT_W))
    else $error("spill counts of VC %0d wrap", v);

    a_spill_pick_has_count :
    assert property (@(posedge clk) disable iff (!rst_n) spill_pick[v] |-> spill_wait[v] != '0)
    else $error("spill count of VC %0d sent with none waiting", v);
  end

  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // A spill that keeps pace with its input: one word discarded, a cycle with
  // no word to discard, then the next word
  logic [NUM_VCS-1:0] spill_pop;
  logic [NUM_VCS-1:0] spill_pop_q;
  logic [NUM_VCS-1:0] spill_pop_qq;
  logic [NUM_VCS-1:0] spill_idle_q;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      spill_pop[v] = spill_issue && spill_vc == VC_W'(v);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_pop_q  <= '0;
      spill_pop_qq <= '0;
      spill_idle_q <= '0;
    end else begin
      spill_pop_q  <= spill_pop;
      spill_pop_qq <= spill_pop_q;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        spill_idle_q[v] <= spilling[v] && !win0[v].valid;
      end
    end
  end

  c_spill_every_other_cycle :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
    (spill_pop & ~spill_pop_q & spill_pop_qq & spill_idle_q) != '0);

endmodule

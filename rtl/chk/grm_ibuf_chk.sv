// ============================================================================
// grm_ibuf_chk.sv : input buffer FIFO, bank, window and space checks
// ============================================================================

module grm_ibuf_chk
  import grm_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH   = 4,
    parameter int unsigned SPILL_WAIT_W = 3,
    parameter int unsigned QUEUE_DEPTH  = WIN_DEPTH + 1,
    parameter int unsigned NUM_COPIES   = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  spill_issue,
    input logic [      VC_W-1:0] spill_vc,
    input logic [   NUM_VCS-1:0] spilling,
    input logic                  flush,
    input logic [NUM_COPIES-1:0] flush_copy,

    // Write FIFO and banks
    input logic                        incoming_valid,
    input logic [$clog2(FIFO_DEPTH):0] fifo_count,
    input logic                        fifo_push,
    input logic                        fifo_pop,
    input logic [       NUM_BANKS-1:0] bank_write,
    input logic [       NUM_BANKS-1:0] bank_read,
    input logic [       NUM_BANKS-1:0] bank_veto,
    input logic [       NUM_BANKS-1:0] veto_seen,

    // Windows, reads, commits and lookups
    input win_entry_t [NUM_VCS-1:0][  WIN_DEPTH-1:0] win,
    input logic       [NUM_VCS-1:0][QUEUE_DEPTH-1:0] queue_valid,
    input rd_launch_t                                read,
    input rd_commit_t                                commit,
    input logic       [NUM_VCS-1:0]                  req_valid,
    input logic       [NUM_VCS-1:0]                  ack,
    input logic       [NUM_VCS-1:0]                  relookup,
    input logic       [NUM_VCS-1:0][            2:0] looked,
    input logic       [NUM_VCS-1:0][            2:0] claims,
    input logic       [NUM_VCS-1:0]                  tail_pop,

    // Space
    input logic                                port_up,
    input logic [  NUM_VCS-1:0]                credit,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] credits_out,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] words,
    input logic [  NUM_VCS-1:0][BUF_CNT_W-1:0] occupied,
    input logic [  NUM_VCS-1:0][  BUF_CNT_W:0] held,
    input logic [  NUM_VCS-1:0]                connected,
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
  // Copies of the flush
  // ==========================================================================
  a_flush_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) flush_copy == {NUM_COPIES{flush}})
  else $error("flush copies %b differ from the flush %b", flush_copy, flush);

  // Credit decision inputs of the cycle before
  logic [NUM_VCS-1:0] past_quota_q;
  logic [NUM_VCS-1:0] past_connected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_quota_q     <= '0;
      past_connected_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        past_quota_q[v] <= 32'(held[v]) >= QUOTA_WORDS;
      end
      past_connected_q <= connected;
    end
  end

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

  // A read may land on a bank in the first cycle of its veto, never later
  a_veto_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    read.valid |-> !veto_seen[read.addr[0]])
  else $error("read launched from bank %0d vetoed since the cycle before", read.addr[0]);

  // ==========================================================================
  // Windows, reads, commits and lookups
  // ==========================================================================
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    for (genvar k = 1; k < WIN_DEPTH; k++) begin : g_entry
      a_window_order :
      assert property (@(posedge clk) disable iff (!rst_n) win[v][k].valid |-> win[v][k-1].valid)
      else $error("VC %0d: window entry %0d without entry %0d", v, k, k - 1);

      for (genvar j = 0; j < k; j++) begin : g_pair
        a_window_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
          win[v][j].valid && win[v][k].valid |-> win[v][j].desc.addr != win[v][k].desc.addr)
        else
          $error("VC %0d: window entries %0d and %0d name word %0d", v, j, k, win[v][k].desc.addr);
      end
    end

    a_flush_clears_window :
    assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> !win[v][0].valid)
    else $error("VC %0d: window valid after a flush cycle", v);

    a_ack_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n || flush) ack[v] |-> req_valid[v])
    else $error("VC %0d: lookup acknowledged without a request", v);

    a_lookups_ahead :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      req_valid[v] |-> looked[v] < 3'd2 && looked[v] < claims[v])
    else
      $error("VC %0d: lookup requested with %0d of %0d claims looked up", v, looked[v], claims[v]);

    a_relookup_of_lookup :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      relookup[v] |-> looked[v] != '0 || (req_valid[v] && ack[v]))
    else $error("VC %0d: relookup with no packet looked up", v);

    a_tail_was_looked_up :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      tail_pop[v] |-> looked[v] != '0 || (req_valid[v] && ack[v]))
    else $error("VC %0d: tail left before its packet was looked up", v);

    // A capture never comes with three claims held and no tail leaving
    a_claims_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      claims[v] == 3'd7 && !tail_pop[v] |=> claims[v] == 3'd7 || flush)
    else $error("VC %0d: a fourth packet claimed for lookup", v);

    a_credit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(credits_out[v]) + 32'(words[v]) <= MAX_HELD)
    else $error("VC %0d holds %0d credits and %0d words", v, credits_out[v], words[v]);

    a_held_matches_counters :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      32'(held[v]) == 32'(credits_out[v]) + 32'(words[v]))
    else $error("VC %0d: held %0d, counters say %0d", v, held[v], credits_out[v] + words[v]);

    // A credit past the quota comes from the pool
    a_pool_needs_connection :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      credit[v] && past_quota_q[v] |-> past_connected_q[v])
    else $error("VC %0d credited from the pool without a connection", v);

    a_queue_packed :
    assert property (@(posedge clk) disable iff (!rst_n) (queue_valid[v] & (queue_valid[v] + 1)) == '0)
    else
      $error("VC %0d: descriptor queue valid bits %b not packed from entry 0", v, queue_valid[v]);

    a_words_cover_occupied :
    assert property (@(posedge clk) disable iff (!rst_n || flush) words[v] >= occupied[v])
    else $error("VC %0d: %0d words but %0d in the banks", v, words[v], occupied[v]);
  end

  a_commit_not_spilling :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    commit.valid |-> !spilling[commit.vc])
  else $error("commit on VC %0d while it spills", commit.vc);

  a_commit_at_window :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    commit.valid |-> win[commit.vc][0].valid)
  else $error("commit on VC %0d with an empty window", commit.vc);

  // The matcher reads one of the first three entries, counting its grants
  // in flight
  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    read.valid |-> (win[read.vc][0].valid && win[read.vc][0].desc.addr == read.addr)
                || (win[read.vc][1].valid && win[read.vc][1].desc.addr == read.addr)
                || (win[read.vc][2].valid && win[read.vc][2].desc.addr == read.addr))
  else $error("read of word %0d on VC %0d is not in window entries 0 to 2", read.addr, read.vc);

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
        spill_idle_q[v] <= spilling[v] && !win[v][0].valid;
      end
    end
  end

  c_spill_every_other_cycle :
  cover property (@(posedge clk) disable iff (!rst_n || flush)
    (spill_pop & ~spill_pop_q & spill_pop_qq & spill_idle_q) != '0);

endmodule

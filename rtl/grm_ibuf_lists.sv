// ============================================================================
// grm_ibuf_lists.sv : per-VC word lists, link RAM and window fill
// ============================================================================

module grm_ibuf_lists
  import grm_pkg::*;
#(
    parameter int unsigned DEPTH     = WIN_DEPTH + 1,
    parameter int unsigned NUM_FREES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Word written to its bank. The address in enq_desc is the candidate of
    // enq_bank, which follows the read launch late in the cycle.
    input logic                                  enq_valid,
    input logic  [     VC_W-1:0]                 enq_vc,
    input desc_t                                 enq_desc,
    input logic  [NUM_BANKS-1:0][BUF_ADDR_W-1:0] enq_cand,
    input logic                                  enq_bank,

    // Commit of window entry 0
    input logic            commit_valid,
    input logic [VC_W-1:0] commit_vc,

    // Lookup and spill
    output logic [NUM_VCS-1:0]      req_valid,
    output logic [NUM_VCS-1:0][7:0] req_addr_byte,
    input  logic [NUM_VCS-1:0]      hdr_ibuf_ack,
    input  logic [NUM_VCS-1:0]      conn_ibuf_relookup,
    input  logic [NUM_VCS-1:0]      conn_ibuf_waiting,
    input  logic [NUM_VCS-1:0]      conn_ibuf_spill,
    output logic [NUM_VCS-1:0]      spilling,

    output win_entry_t [NUM_VCS-1:0][WIN_DEPTH-1:0] win,
    output logic       [NUM_VCS-1:0][    DEPTH-1:0] entry_valid,

    // Words of each VC outside its window after this cycle
    output logic [NUM_VCS-1:0] more_next,

    // Words returned to the free lists
    output logic [NUM_FREES-1:0]                 free_valid,
    output logic [NUM_FREES-1:0][BUF_ADDR_W-1:0] free_addr,
    output logic [NUM_FREES-1:0][      VC_W-1:0] free_vc,

    // Window pops: spilled words, and tails committed or spilled
    output logic [NUM_VCS-1:0] spill_pop,
    output logic [NUM_VCS-1:0] tail_pop,

    // Descriptor read from the link RAM in this cycle
    output logic                  chase_valid,
    output logic [BUF_ADDR_W-1:0] chase_addr,
    output logic                  err_link
);

  localparam int unsigned FREE_RETIRE = 0;
  localparam int unsigned FREE_SPILL = 1;
  localparam int unsigned FREE_DEFER = 2;

  localparam int unsigned LINK_W = 32;
  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned CHECK_W = 7;
  localparam int unsigned PAD_W = LINK_W - DESC_W - CHECK_W;
  localparam int unsigned CODE_W = BUF_ADDR_W + DESC_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (NUM_FREES != 3) begin : g_free_check
    $error("grm_ibuf_lists: three free ports are used");
  end

  // Columns of weight three give 35 distinct codes over 7 check bits
  if (CODE_W > 35 || DESC_W + CHECK_W > LINK_W) begin : g_link_check
    $error("grm_ibuf_lists: descriptor does not fit the link word");
  end

  typedef struct packed {
    logic [PAD_W-1:0]   pad;
    logic [CHECK_W-1:0] check;
    desc_t              desc;
  } link_entry_t;

  // ==========================================================================
  // Link entry check bits
  // ==========================================================================
  // The entry address is coded with the descriptor, so an entry written to
  // the wrong address fails its check as well.
  function automatic logic [CODE_W-1:0][CHECK_W-1:0] link_columns();
    int unsigned found;
    found        = 0;
    link_columns = '0;
    for (int unsigned value = 0; value < 2 ** CHECK_W; value++) begin
      if ($countones(value) == 3 && found < CODE_W) begin
        link_columns[found] = CHECK_W'(value);
        found++;
      end
    end
  endfunction

  localparam logic [CODE_W-1:0][CHECK_W-1:0] LINK_COLUMN = link_columns();

  function automatic logic [CHECK_W-1:0] link_check(input logic [BUF_ADDR_W-1:0] entry,
                                                    input desc_t desc);
    logic [CODE_W-1:0] code;
    code       = {entry, desc};
    link_check = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      if (code[index]) link_check = link_check ^ LINK_COLUMN[index];
    end
  endfunction

  // ==========================================================================
  // Per-VC state
  // ==========================================================================
  logic  [NUM_VCS-1:0][ BUF_CNT_W-1:0] backlog_q;
  logic  [NUM_VCS-1:0][ BUF_CNT_W-1:0] backlog_d;
  logic  [NUM_VCS-1:0][BUF_ADDR_W-1:0] tail_q;
  logic  [NUM_VCS-1:0][BUF_ADDR_W-1:0] last_q;
  logic  [NUM_VCS-1:0]                 defer_valid_q;
  logic  [NUM_VCS-1:0][BUF_ADDR_W-1:0] defer_addr_q;

  logic  [NUM_VCS-1:0]                 load;
  logic  [NUM_VCS-1:0]                 drop;
  desc_t [NUM_VCS-1:0]                 push_desc;
  logic  [NUM_VCS-1:0]                 pop;
  logic  [NUM_VCS-1:0]                 enq_head;
  desc_t [NUM_VCS-1:0]                 front;
  logic  [NUM_VCS-1:0][   COUNT_W-1:0] queued;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [NUM_VCS-1:0][           2:0] claim_count;
  logic  [NUM_VCS-1:0][           2:0] looked_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      enq_head[v] = enq_valid && !clear && enq_desc.head && (enq_vc == VC_W'(v));
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    grm_ibuf_descq #(
        .DEPTH(DEPTH)
    ) u_descq (
        .clk               (clk),
        .rst_n             (rst_n),
        .clear             (clear),
        .pop               (pop[v]),
        .load              (load[v]),
        .drop              (drop[v]),
        .push_desc         (push_desc[v]),
        .enq_head          (enq_head[v]),
        .enq_addr_byte     (enq_desc.addr_byte),
        .hdr_ibuf_ack      (hdr_ibuf_ack[v]),
        .conn_ibuf_relookup(conn_ibuf_relookup[v]),
        .conn_ibuf_waiting (conn_ibuf_waiting[v]),
        .conn_ibuf_spill   (conn_ibuf_spill[v]),
        .req_valid         (req_valid[v]),
        .req_addr_byte     (req_addr_byte[v]),
        .spilling          (spilling[v]),
        .win               (win[v]),
        .front             (front[v]),
        .entry_valid       (entry_valid[v]),
        .count             (queued[v]),
        .claims            (claim_count[v]),
        .looked            (looked_count[v])
    );
  end

  // ==========================================================================
  // Link RAM
  // ==========================================================================
  logic                         link_we;
  logic        [BUF_ADDR_W-1:0] link_waddr;
  link_entry_t                  link_wdata;
  logic                         link_re;
  logic        [BUF_ADDR_W-1:0] link_raddr;
  link_entry_t                  link_rdata;

  grm_ram_2p #(
      .WORDS(BUF_WORDS),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Chase arrival
  // ==========================================================================
  logic                         inflight_q;
  logic        [      VC_W-1:0] inflight_vc_q;
  logic        [BUF_ADDR_W-1:0] chase_raddr_q;
  logic                         bypass_hit_q;
  link_entry_t                  bypass_entry_q;
  link_entry_t                  arrive_entry;
  desc_t                        arrive_desc;
  logic        [   NUM_VCS-1:0] arrive;
  logic                         link_bad;

  assign arrive_entry = bypass_hit_q ? bypass_entry_q : link_rdata;
  assign arrive_desc = arrive_entry.desc;
  assign link_bad = (arrive_entry.check != link_check(
      chase_raddr_q, arrive_desc
  )) || (arrive_entry.pad != '0);

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      arrive[v] = inflight_q && (inflight_vc_q == VC_W'(v));
    end
  end

  assign chase_valid = inflight_q && !clear;
  assign chase_addr  = arrive_desc.addr;

  // ==========================================================================
  // Pops: commits and spill
  // ==========================================================================
  logic [NUM_VCS-1:0] commit_pop;
  logic [NUM_VCS-1:0] spill_req;
  logic [NUM_VCS-1:0] spill_gnt;
  logic [NUM_VCS-1:0] spill_prio_q;
  logic               spill_issue;
  logic [   VC_W-1:0] spill_vc;

  // No commit comes for a VC being spilled, so the two never pop one VC. A
  // commit on an empty window is dropped, and the checker reports it.
  logic               commit_ok;

  assign commit_ok = commit_valid && !clear && (queued[commit_vc] != '0);

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      commit_pop[v] = commit_ok && (commit_vc == VC_W'(v));
      spill_req[v]  = spilling[v] && (queued[v] != '0);
    end
  end

  grm_rr_arb #(
      .N(NUM_VCS)
  ) u_spill_arb (
      .req (spill_req),
      .prio(spill_prio_q),
      .gnt (spill_gnt)
  );

  assign spill_issue = (|spill_req) && !clear;
  assign spill_vc    = vc_of_onehot(spill_gnt);
  assign pop         = commit_pop | (spill_issue ? spill_gnt : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_prio_q <= '0;
    end else if (spill_issue) begin
      spill_prio_q <= ~((spill_gnt << 1) - NUM_VCS'(1));
    end
  end

  assign spill_pop = spill_issue ? spill_gnt : '0;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      tail_pop[v] = pop[v] && front[v].tail;
    end
  end

  // ==========================================================================
  // Enqueue
  // ==========================================================================
  // While a VC's whole list sits in its queue the descriptor goes straight
  // in; otherwise it is linked behind the VC's last word.
  logic [  NUM_VCS-1:0]              direct_ok;
  logic                              enq_direct;
  logic                              enq_link;
  logic [  CHECK_W-1:0]              enq_check_base;
  logic [NUM_BANKS-1:0][CHECK_W-1:0] enq_check_addr;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      direct_ok[v] = (backlog_q[v] == '0) && !arrive[v] && (queued[v] < COUNT_W'(DEPTH));
    end
  end

  assign enq_direct = enq_valid && !clear && direct_ok[enq_vc];
  assign enq_link   = enq_valid && !clear && !direct_ok[enq_vc];

  // The check bits are linear in the code, so the part of each candidate
  // address is formed ahead and the late bank choice only selects it
  always_comb begin
    desc_t no_addr;
    desc_t only_addr;
    no_addr        = enq_desc;
    no_addr.addr   = '0;
    enq_check_base = link_check(tail_q[enq_vc], no_addr);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      only_addr            = '0;
      only_addr.addr       = enq_cand[bank];
      enq_check_addr[bank] = link_check('0, only_addr);
    end
  end

  assign link_we          = enq_link;
  assign link_waddr       = tail_q[enq_vc];
  assign link_wdata.pad   = '0;
  assign link_wdata.check = enq_check_base ^ enq_check_addr[enq_bank];
  assign link_wdata.desc  = enq_desc;

  // A descriptor that fails its check never reaches the window; the flush
  // follows two cycles later.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      load[v]      = arrive[v] || (enq_direct && enq_vc == VC_W'(v));
      drop[v]      = arrive[v] && link_bad;
      push_desc[v] = arrive[v] ? arrive_desc : enq_desc;
    end
  end

  // ==========================================================================
  // Chase select
  // ==========================================================================
  // A chase is issued while its descriptor will find room without counting
  // the pops of this cycle, which keeps the commit out of the selection. A
  // VC committed every cycle then runs with three entries and a fourth
  // arriving. VCs short of three entries go first, as the matcher may ask
  // for entry 2.
  localparam int unsigned HUNGRY = 3;

  logic [NUM_VCS-1:0] chase_prio_q;
  logic [NUM_VCS-1:0] eligible;
  logic [NUM_VCS-1:0] favoured;
  logic [NUM_VCS-1:0] chase_req;
  logic [NUM_VCS-1:0] chase_gnt;
  logic               chase_issue;
  logic [   VC_W-1:0] chase_vc;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic [COUNT_W-1:0] filled;
      filled      = queued[v] + COUNT_W'(arrive[v]);
      eligible[v] = (backlog_q[v] != '0) && (filled < COUNT_W'(DEPTH));
      favoured[v] = eligible[v] && (filled < COUNT_W'(HUNGRY));
    end
  end

  assign chase_req   = (|favoured) ? favoured : eligible;
  assign chase_issue = (|eligible) && !clear;

  grm_rr_arb #(
      .N(NUM_VCS)
  ) u_chase_arb (
      .req (chase_req),
      .prio(chase_prio_q),
      .gnt (chase_gnt)
  );

  assign chase_vc = vc_of_onehot(chase_gnt);

  // Chasing the VC whose descriptor arrives now continues from that
  // descriptor, a path from the link RAM output back to its address.
  assign link_re    = chase_issue;
  assign link_raddr = arrive[chase_vc] ? arrive_desc.addr : last_q[chase_vc];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q     <= 1'b0;
      inflight_vc_q  <= '0;
      chase_raddr_q  <= '0;
      bypass_hit_q   <= 1'b0;
      bypass_entry_q <= '0;
      chase_prio_q   <= '0;
    end else if (clear) begin
      inflight_q   <= 1'b0;
      bypass_hit_q <= 1'b0;
    end else begin
      inflight_q   <= chase_issue;
      bypass_hit_q <= chase_issue && link_we && (link_waddr == link_raddr);
      if (chase_issue) begin
        inflight_vc_q  <= chase_vc;
        chase_raddr_q  <= link_raddr;
        bypass_entry_q <= link_wdata;
        chase_prio_q   <= ~((chase_gnt << 1) - NUM_VCS'(1));
      end
    end
  end

  // ==========================================================================
  // Words outside the window
  // ==========================================================================
  // A word chased in this cycle is outside the window whether or not it is
  // chased on, so the chase grant stays out of the flag. A descriptor that
  // fails its check is counted as well, as the flush follows.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic                 enq_here;
      logic [BUF_CNT_W-1:0] grown;
      enq_here = enq_valid && (enq_vc == VC_W'(v));
      grown = backlog_q[v] + BUF_CNT_W'(enq_link && enq_here);
      backlog_d[v] = (chase_issue && chase_gnt[v]) ? grown - BUF_CNT_W'(1) : grown;
      more_next[v] = !clear && ((queued[v] + COUNT_W'(load[v]) - COUNT_W'(pop[v])
                                 > COUNT_W'(WIN_DEPTH))
                             || (backlog_q[v] != '0) || (enq_here && !direct_ok[v]));
    end
  end

  // ==========================================================================
  // Frees
  // ==========================================================================
  // A word whose link entry has not been chased yet keeps that entry alive:
  // it is freed when the chase that read the entry delivers its descriptor,
  // because a reallocated word would overwrite it. The test is made from
  // flops for every VC ahead of the commit, which then only selects it.
  logic [   NUM_VCS-1:0] keep_link;
  logic [   NUM_VCS-1:0] front_kept;
  logic [BUF_ADDR_W-1:0] retire_addr;
  logic                  retire_defer;
  logic [BUF_ADDR_W-1:0] spill_addr;
  logic                  spill_defer;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      keep_link[v]  = (backlog_q[v] != '0) && !arrive[v];
      front_kept[v] = keep_link[v] && (front[v].addr == last_q[v]);
    end
  end

  assign retire_addr  = front[commit_vc].addr;
  assign retire_defer = front_kept[commit_vc];
  assign spill_addr   = front[spill_vc].addr;
  assign spill_defer  = front_kept[spill_vc];

  // Committed and spilled words are freed one cycle after they leave the
  // window, which keeps the space counters and the bank candidates off the
  // commit and spill selection
  logic                  retire_valid_q;
  logic [BUF_ADDR_W-1:0] retire_addr_q;
  logic [      VC_W-1:0] retire_vc_q;
  logic                  spill_free_q;
  logic [BUF_ADDR_W-1:0] spill_addr_q;
  logic [      VC_W-1:0] spill_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_addr_q  <= '0;
      retire_vc_q    <= '0;
      spill_free_q   <= 1'b0;
      spill_addr_q   <= '0;
      spill_vc_q     <= '0;
    end else begin
      retire_valid_q <= commit_ok && !retire_defer;
      spill_free_q   <= spill_issue && !spill_defer;
      if (commit_valid) begin
        retire_addr_q <= retire_addr;
        retire_vc_q   <= commit_vc;
      end
      if (spill_issue) begin
        spill_addr_q <= spill_addr;
        spill_vc_q   <= spill_vc;
      end
    end
  end

  always_comb begin
    free_valid[FREE_RETIRE] = retire_valid_q && !clear;
    free_addr[FREE_RETIRE]  = retire_addr_q;
    free_vc[FREE_RETIRE]    = retire_vc_q;
    free_valid[FREE_SPILL]  = spill_free_q && !clear;
    free_addr[FREE_SPILL]   = spill_addr_q;
    free_vc[FREE_SPILL]     = spill_vc_q;
    free_valid[FREE_DEFER]  = inflight_q && !clear && defer_valid_q[inflight_vc_q];
    free_addr[FREE_DEFER]   = defer_addr_q[inflight_vc_q];
    free_vc[FREE_DEFER]     = inflight_vc_q;
  end

  // ==========================================================================
  // List pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q     <= '0;
      tail_q        <= '0;
      last_q        <= '0;
      defer_valid_q <= '0;
      defer_addr_q  <= '0;
    end else if (clear) begin
      backlog_q     <= '0;
      defer_valid_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        backlog_q[v] <= backlog_d[v];

        if (enq_valid && enq_vc == VC_W'(v)) tail_q[v] <= enq_desc.addr;

        if (arrive[v]) begin
          last_q[v] <= arrive_desc.addr;
        end else if (enq_direct && enq_vc == VC_W'(v)) begin
          last_q[v] <= enq_desc.addr;
        end

        if (arrive[v]) defer_valid_q[v] <= 1'b0;
        if (commit_ok && retire_defer && commit_vc == VC_W'(v)) begin
          defer_valid_q[v] <= 1'b1;
          defer_addr_q[v]  <= retire_addr;
        end
        if (spill_issue && spill_defer && spill_vc == VC_W'(v)) begin
          defer_valid_q[v] <= 1'b1;
          defer_addr_q[v]  <= spill_addr;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_link <= 1'b0;
    end else begin
      err_link <= inflight_q && link_bad && !clear;
    end
  end

endmodule

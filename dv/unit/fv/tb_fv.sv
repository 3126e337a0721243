// ============================================================================
// tb_fv.sv : random stimulus for the tracked-packet harness
// ============================================================================

module tb_fv;
  import grm_pkg::*;

  localparam int unsigned EPISODES = 40;
  localparam int unsigned TRAFFIC_CYCLES = 800;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned SINK_CREDITS = 8;
  localparam int unsigned MAX_TRACK = 63;
  localparam int unsigned MAX_WORDS = 8;

  logic                              clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                              rst_n = 1'b1;
  logic [NUM_PORTS-1:1]              rx_valid;
  logic [NUM_PORTS-1:1][   VC_W-1:0] rx_vc;
  logic [NUM_PORTS-1:1][ DATA_W-1:0] rx_data;
  logic [NUM_PORTS-1:1][BYTES_W-1:0] rx_flag;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0] tx_credit;
  logic [   PORT_W-1:0]              track_port;
  logic [     VC_W-1:0]              track_vc;
  logic [   PORT_W-1:0]              track_dest;
  logic                              track_pick;

  grm_fv_top #(
      .SINK_CREDITS(SINK_CREDITS)
  ) u_fv (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_valid),
      .rx_vc     (rx_vc),
      .rx_data   (rx_data),
      .rx_flag   (rx_flag),
      .tx_credit (tx_credit),
      .track_port(track_port),
      .track_vc  (track_vc),
      .track_dest(track_dest),
      .track_pick(track_pick)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Crossbar and SECDED harnesses on random inputs
  // ==========================================================================
  out_grant_t [NUM_PORTS-1:0] xbar_grant;
  rd_data_t   [NUM_PORTS-1:0] xbar_read;
  word_t                      secded_word;
  logic       [          6:0] secded_first;
  logic       [          6:0] secded_second;
  logic       [          1:0] secded_flips;

  grm_fv_xbar u_fv_xbar (
      .clk     (clk),
      .rst_n   (rst_n),
      .grant_s7(xbar_grant),
      .rd_s7   (xbar_read)
  );

  grm_fv_secded u_fv_secded (
      .clk       (clk),
      .word      (secded_word),
      .first_bit (secded_first),
      .second_bit(secded_second),
      .flips     (secded_flips)
  );

  always @(negedge clk) begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      xbar_grant[q]         = {$urandom, $urandom};
      xbar_grant[q].in_port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
      xbar_read[q]          = {$urandom, $urandom, $urandom};
    end
    secded_word   = {$urandom, $urandom, $urandom};
    secded_first  = 7'($urandom_range(0, ECC_WORD_W - 1));
    secded_second = 7'($urandom_range(0, ECC_WORD_W - 2));
    if (secded_second >= secded_first) secded_second++;
    secded_flips = 2'($urandom_range(0, 2));
  end

  // ==========================================================================
  // Stimulus state
  // ==========================================================================
  typedef struct {
    logic [DATA_W-1:0]  data;
    logic [BYTES_W-1:0] flag;
  } word_s;

  int unsigned seed;
  int unsigned held_rx       [NUM_PORTS-1:1][NUM_VCS];
  int unsigned held_tx       [NUM_PORTS-1:1][NUM_VCS];
  word_s       words         [NUM_PORTS-1:1][NUM_VCS] [$];
  bit          picked;
  bit          allow_pick;
  bit          spills_on;
  bit          heads_on;
  bit          pick_now;
  bit          sink_full;
  int unsigned load;
  int unsigned sink_depth;
  int unsigned tracked;
  int unsigned tracked_quiet;

  // Words of a packet of the given bytes, byte 0 its address
  function automatic void make_packet(int p, int v, int unsigned bytes, logic [7:0] dest,
                                      logic [1:0] colour);
    logic [7:0] value  [$];
    logic       flag_of[$];
    value.push_back(dest);
    flag_of.push_back(1'b0);
    for (int unsigned i = 1; i < bytes; i++) begin
      if (colour == 2'b11) value.push_back({colour, 6'(i)});
      else if (dest >= 8'd10) value.push_back({colour, 6'h3f});
      else value.push_back({colour, 6'($urandom_range(0, 62))});
      flag_of.push_back(1'b0);
    end
    value.push_back(($urandom_range(0, 7) == 0) ? 8'(CTRL_EEP) : 8'(CTRL_EOP));
    flag_of.push_back(1'b1);
    while (value.size() % BYTES_W != 0) begin
      value.push_back(8'(CTRL_FILL));
      flag_of.push_back(1'b1);
    end
    for (int w = 0; w < value.size() / BYTES_W; w++) begin
      word_s word;
      for (int k = 0; k < BYTES_W; k++) begin
        word.data[8*k+:8] = value[w*BYTES_W+k];
        word.flag[k]      = flag_of[w*BYTES_W+k];
      end
      words[p][v].push_back(word);
    end
  endfunction

  // ==========================================================================
  // One cycle of stimulus, applied after the falling edge
  // ==========================================================================
  task automatic drive();
    rx_valid   = '0;
    rx_vc      = '0;
    rx_data    = '0;
    rx_flag    = '0;
    tx_credit  = '0;
    track_pick = 1'b0;

    for (int p = 1; p < NUM_PORTS; p++) begin
      int v;
      v = $urandom_range(0, NUM_VCS - 1);
      // The tracked VC alone sends in the quiet run of the tracked packet
      if (pick_now) v = int'(track_vc);
      if (u_fv.port_ready[p] && held_rx[p][v] > 0 && $urandom_range(
              0, 99
          ) < load && (words[p][v].size() != 0 || heads_on || (pick_now && p == int'(track_port)))
              && (!pick_now || p == int'(track_port))) begin
        bit tracked_vc;
        tracked_vc = p == int'(track_port) && v == int'(track_vc);

        if (words[p][v].size() == 0) begin
          int unsigned bytes;
          logic [7:0] dest;
          bytes = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, 40);
          dest = (spills_on && $urandom_range(0, 7) == 0) ? 8'($urandom_range(10, 255)) :
              8'($urandom_range(1, NUM_PORTS - 1));
          if (tracked_vc && !picked && allow_pick && (pick_now || $urandom_range(0, 9) == 0)) begin
            dest  = 8'(track_dest);
            bytes = $urandom_range(2, MAX_TRACK);
            make_packet(p, v, bytes, dest, 2'b11);
            track_pick = 1'b1;
            picked     = 1'b1;
          end else begin
            make_packet(p, v, bytes, dest, !tracked_vc ? 2'b00 : picked ? 2'b10 : 2'b01);
          end
        end

        rx_valid[p] = 1'b1;
        rx_vc[p]    = VC_W'(v);
        rx_data[p]  = words[p][v][0].data;
        rx_flag[p]  = words[p][v][0].flag;
        void'(words[p][v].pop_front());
        held_rx[p][v]--;
      end
    end

    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (u_fv.port_ready[p] && held_tx[p][v] < (sink_full ? SINK_CREDITS : sink_depth)
            && (sink_full || $urandom_range(
                0, 99
            ) < 30)) begin
          tx_credit[p][v] = 1'b1;
        end
      end
    end
  endtask

  // Pulses of this cycle may be used from the next
  task automatic observe();
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (u_fv.rx_credit[p][v]) held_rx[p][v]++;
        if (tx_credit[p][v]) held_tx[p][v]++;
        if (u_fv.tx_valid[p] && u_fv.tx_vc[p] == VC_W'(v)) held_tx[p][v]--;
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    observe();
  endtask

  // Nothing open on input and nothing owed on output
  function automatic bit drained();
    drained = u_fv.switch_drained && rx_valid == '0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (words[p][v].size() != 0) drained = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Episodes
  // ==========================================================================
  task automatic episode(int unsigned number);
    bit quiet_pick;
    int unsigned waited;

    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        held_rx[p][v] = 0;
        held_tx[p][v] = 0;
        words[p][v].delete();
      end
    end
    picked     = 1'b0;
    pick_now   = 1'b0;
    heads_on   = 1'b1;
    sink_full  = 1'b0;
    quiet_pick = number % 2 == 1;
    load       = $urandom_range(20, 100);
    sink_depth = $urandom_range(1, SINK_CREDITS);
    track_port = PORT_W'($urandom_range(1, NUM_PORTS - 1));
    track_vc   = VC_W'($urandom_range(0, NUM_VCS - 1));
    track_dest = PORT_W'($urandom_range(1, NUM_PORTS - 1));

    @(negedge clk);
    rst_n      = 1'b0;
    rx_valid   = '0;
    tx_credit  = '0;
    track_pick = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // Random traffic; the tracked packet is picked in it or after it
    allow_pick = !quiet_pick;
    spills_on = !quiet_pick;
    repeat (TRAFFIC_CYCLES) step();
    heads_on  = 1'b0;
    sink_full = 1'b1;
    waited    = 0;
    while (!drained() && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end

    // The tracked packet alone into an empty switch
    if (quiet_pick) begin
      allow_pick = 1'b1;
      pick_now   = 1'b1;
      load       = 100;
      while (!picked || words[int'(track_port)][int'(track_vc)].size() != 0) step();
      pick_now = 1'b0;
      waited   = 0;
      while (!drained() && waited < DRAIN_LIMIT) begin
        step();
        waited++;
      end
    end

    // Nothing lost: every packet owed was delivered
    if (!drained())
      $fatal(1, "tb_fv: episode %0d did not drain in %0d cycles", number, DRAIN_LIMIT);
    if (picked) begin
      if (u_fv.out_state_q != 2'd2) $fatal(1, "tb_fv: tracked packet not delivered");
      tracked++;
      if (u_fv.quiet_q) tracked_quiet++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n         = 1'b0;
    rx_valid      = '0;
    rx_vc         = '0;
    rx_data       = '0;
    rx_flag       = '0;
    tx_credit     = '0;
    track_port    = PORT_W'(1);
    track_vc      = '0;
    track_dest    = PORT_W'(1);
    track_pick    = 1'b0;
    tracked       = 0;
    tracked_quiet = 0;

    for (int unsigned n = 0; n < EPISODES; n++) episode(n);

    $display("tb_fv: %0d episodes, %0d tracked packets delivered, %0d of them in a quiet switch",
             EPISODES, tracked, tracked_quiet);
    if (tracked_quiet == 0 || tracked < EPISODES / 2) $fatal(1, "tb_fv: too few tracked packets");
    $display("TEST PASSED");
    $finish;
  end

endmodule

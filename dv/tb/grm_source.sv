// ============================================================================
// grm_source.sv : open-loop packet source of one link port
// ============================================================================

// Included in grm_tb_pkg.

// The source stands for the far end of the link and the codec's VC buffers.
// Words arrive at the line rate of the link on the source's own schedule,
// whatever the switch accepts, and wait in per-VC queues without a size
// limit. Every draw is made from the source's own generator at the cycle
// the packet starts, so the traffic of a port is a function of the seed,
// the port and the cycle count since the start alone.
class grm_source;
  int unsigned port;

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned addresses[$];
  int unsigned min_bytes = 16;
  int unsigned max_bytes = 2048;
  int unsigned load_pct  = 100;
  bit          vc_in_turn = 1'b0;

  // ==========================================================================
  // Schedule and generator
  // ==========================================================================
  bit              running = 1'b0;
  longint unsigned first_cycle;
  longint unsigned window_start;
  longint unsigned window_end;
  longint unsigned prng;
  longint          budget;
  int unsigned     serial;
  int unsigned     next_vc;
  grm_packet       filling;
  int unsigned     arrived;
  int unsigned     filling_vc;
  int unsigned     recent_tags[$];

  // ==========================================================================
  // Counts
  // ==========================================================================
  // made and sent count words over the whole run, the window counts only
  // those of the cycles from window_start up to window_end
  longint made        [NUM_VCS];
  longint sent        [NUM_VCS];
  longint peak        [NUM_VCS];
  longint made_window;
  longint sent_window;
  longint made_to     [256];
  longint received_window;
  longint received_vc [NUM_VCS];
  longint packets_made;
  longint unsigned signature;

  function new(int unsigned p);
    port = p;
    clear();
  endfunction

  function void clear();
    foreach (made[v]) begin
      made[v]        = 0;
      sent[v]        = 0;
      peak[v]        = 0;
      received_vc[v] = 0;
    end
    foreach (made_to[a]) made_to[a] = 0;
    made_window     = 0;
    sent_window     = 0;
    received_window = 0;
    packets_made    = 0;
    signature       = 64'hCBF2_9CE4_8422_2325;
    filling         = null;
    arrived         = 0;
    budget          = 0;
    serial          = 0;
    next_vc         = 0;
  endfunction

  // ==========================================================================
  // Generator
  // ==========================================================================
  // splitmix64 for the seed, xorshift64* for the draws
  function void seed_prng(int unsigned seed);
    longint unsigned z;
    z = 64'h9E37_79B9_7F4A_7C15 * (longint'(seed) * 64'd1000 + longint'(port) + 64'd1);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    prng = (z == 0) ? 64'h1 : z;
  endfunction

  function int unsigned draw(int unsigned count);
    longint unsigned high;
    prng = prng ^ (prng >> 12);
    prng = prng ^ (prng << 25);
    prng = prng ^ (prng >> 27);
    high = (prng * 64'h2545_F491_4F6C_DD1D) >> 32;
    return int'((high * longint'(count)) >> 32);
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================
  // Generation starts at the cycle after the call, runs warmup cycles and
  // then the window, and ends with the window.
  function void start(int unsigned seed, longint unsigned warmup, longint unsigned window);
    if (addresses.size() == 0) $fatal(1, "source %0d started with no address", port);
    clear();
    seed_prng(seed);
    first_cycle  = tb_cycle + 1;
    window_start = first_cycle + warmup;
    window_end   = window_start + window;
    running      = 1'b1;
  endfunction

  function bit in_window(longint unsigned cycle);
    return cycle >= window_start && cycle < window_end;
  endfunction

  // The word at index of a queued packet has arrived
  function bit word_ready(grm_packet pkt, int unsigned index);
    return pkt != filling || index < arrived;
  endfunction

  // FNV-1a over every packet made, compared between replays
  function void fold(longint unsigned value);
    signature = (signature ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  function longint backlog(int unsigned vc);
    return made[vc] - sent[vc];
  endfunction

  // ==========================================================================
  // Per-cycle step, called once a cycle by the codec model
  // ==========================================================================
  function void step(grm_port_ctl ctl, longint unsigned cycle);
    if (!running || cycle < first_cycle) return;

    // The packet under way arrives whole once the window is over, so that
    // every queued packet can be sent.
    if (cycle >= window_end) begin
      if (filling != null) begin
        made[filling_vc] += longint'(filling.words.size() - arrived);
        filling = null;
      end
      running = 1'b0;
      return;
    end

    budget += longint'(PACE_PER_CYCLE) * longint'(load_pct);
    forever begin
      int unsigned cost;
      if (filling == null) new_packet(ctl, cycle);
      cost = word_slots(filling.words[arrived]) * PACE_PER_SLOT;
      if (budget < longint'(cost) * 100) break;
      budget -= longint'(cost) * 100;
      arrived++;
      made[filling_vc]++;
      if (in_window(cycle)) begin
        made_window++;
        made_to[filling.bytes[0]]++;
      end
      if (arrived == filling.words.size()) filling = null;
    end
    for (int unsigned v = 0; v < NUM_VCS; v++)
      if (backlog(v) > peak[v]) peak[v] = backlog(v);
  endfunction

  // Address byte first, then a 24-bit tag of port and serial number
  function void new_packet(grm_port_ctl ctl, longint unsigned cycle);
    int unsigned address;
    int unsigned nbytes;
    int unsigned tag;
    filling_vc = vc_in_turn ? next_vc : draw(NUM_VCS);
    next_vc    = (next_vc + 1) % NUM_VCS;
    address    = addresses[draw(addresses.size())];
    nbytes     = min_bytes + draw(max_bytes - min_bytes + 1);
    tag        = (port << 20) | (serial & 32'hF_FFFF);
    serial++;
    filling    = make_packet(address, nbytes, tag);
    arrived    = 0;
    ctl.send(filling_vc, filling);
    packets_made++;
    fold(cycle - first_cycle);
    fold({32'd0, 8'(filling_vc), 8'(address), 16'(nbytes)});

    // Only recent packets stay named by their tag, to bound the memory of
    // long runs.
    recent_tags.push_back(tag);
    if (recent_tags.size() > 4096) sent_by_tag.delete(recent_tags.pop_front());
  endfunction

  // ==========================================================================
  // Codec events
  // ==========================================================================
  function void word_sent(int unsigned vc, longint unsigned cycle);
    sent[vc]++;
    if (in_window(cycle)) sent_window++;
  endfunction

  function void word_received(int unsigned vc, longint unsigned cycle);
    if (in_window(cycle)) begin
      received_window++;
      received_vc[vc]++;
    end
  endfunction
endclass

grm_source port_source_h[NUM_PORTS];

function automatic grm_source port_source(int p);
  if (port_source_h[p] == null) port_source_h[p] = new(p);
  return port_source_h[p];
endfunction

/* ============================================================================
 * grm_bc_model.c : broadcast forwarding and time reference model
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <stdint.h>
#include <limits.h>

/* Built as C++ by the simulator, so every entry point keeps C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define BC_PORTS      10
#define BC_CHANS      32
#define BC_BUFFER     2
#define BC_QUEUE      4096
#define BC_QUIET_UNIT 64
#define BC_CLEARS     16

#define BC_ACCEPTED 0
#define BC_DROPPED  1
#define BC_REPEAT   2
#define BC_BABBLE   3

#define IRQ_BABBLE 0x02
#define IRQ_TIME   0x20
#define IRQ_BC_RX  0x40

/* ============================================================================
 * State
 * ============================================================================ */
typedef struct {
  int enable;
  int rate;
  int mask;
} bcast_t;

typedef struct {
  uint64_t low;
  int high;
} msg_t;

typedef struct {
  msg_t item[BC_QUEUE];
  int head;
  int count;
} queue_t;

static bcast_t shadow[BC_CHANS];
static bcast_t live[BC_CHANS];
static int dirty[BC_CHANS];

static int has_last[BC_CHANS];
static int last_seq[BC_CHANS];
static long long last_cycle[BC_CHANS];

/* Changes that take effect from the arrival cycle after a given cycle */
static bcast_t pending_live[BC_CHANS];
static int commit_pending;
static long long commit_cycle;
static int quiet_pending;
static int pending_quiet;
static long long quiet_cycle;

static int babble;
static long long babble_cycle[BC_PORTS];
static int quiet;
static int time_enable;
static int time_chan;
static int up[BC_PORTS];
static int stalled[BC_PORTS];
static int irq;

static queue_t expected[BC_PORTS];
static uint64_t times[BC_QUEUE];
static int time_head, time_count;
static uint64_t last_time;
static msg_t rx_last;
static char message[512];

/* BABBLE writes seen on the pins, not yet in force */
static int clear_mask[BC_CLEARS];
static long long clear_cycle[BC_CLEARS];
static int clear_count;

/* Drops of the counters, by source port at steps 1 and 3 and by
 * destination port for a full buffer */
static long drops[BC_PORTS];
static long full_drops[BC_PORTS];

/* ============================================================================
 * Helpers
 * ============================================================================ */
static int port_ok(int port) { return port >= 0 && port < BC_PORTS; }

static int chan_of(msg_t m) { return (int)(m.low & 0xff); }

static int seq_of(msg_t m) { return (int)((m.low >> 8) & 0xff); }

/* Payload bytes 2 to 9, byte 2 least significant */
static uint64_t time_of(msg_t m) {
  return (m.low >> 16) | ((uint64_t)(m.high & 0xffff) << 48);
}

static void push(queue_t *q, msg_t m) {
  if (q->count == BC_QUEUE) {
    fprintf(stderr, "grm_bc_model: expected queue overflow\n");
    exit(1);
  }
  q->item[(q->head + q->count) % BC_QUEUE] = m;
  q->count++;
}

static void decode(bcast_t *b, int value) {
  b->enable = value & 1;
  b->rate = (value >> 8) & 0xff;
  b->mask = (value >> 16) & 0x3ff;
}

/* ============================================================================
 * Configuration
 * ============================================================================ */
void bc_model_reset(void) {
  int p;
  memset(shadow, 0, sizeof shadow);
  memset(live, 0, sizeof live);
  memset(dirty, 0, sizeof dirty);
  memset(has_last, 0, sizeof has_last);
  memset(last_seq, 0, sizeof last_seq);
  memset(last_cycle, 0, sizeof last_cycle);
  commit_pending = 0;
  quiet_pending = 0;
  babble = 0;
  memset(babble_cycle, 0, sizeof babble_cycle);
  clear_count = 0;
  memset(drops, 0, sizeof drops);
  memset(full_drops, 0, sizeof full_drops);
  quiet = 0;
  time_enable = 0;
  time_chan = 0;
  irq = 0;
  for (p = 0; p < BC_PORTS; p++) {
    up[p] = 1;
    stalled[p] = 0;
    expected[p].head = expected[p].count = 0;
  }
  time_head = time_count = 0;
  last_time = 0;
  rx_last.low = 0;
  rx_last.high = 0;
  message[0] = '\0';
}

void bc_model_set_bcast(int chan, int value) {
  if (chan < 0 || chan >= BC_CHANS) return;
  decode(&shadow[chan], value);
  dirty[chan] = 1;
}

void bc_model_commit(void) {
  int c;
  for (c = 0; c < BC_CHANS; c++)
    if (dirty[c]) live[c] = shadow[c];
  memset(dirty, 0, sizeof dirty);
}

/* A commit or BC_QUIET write that completes in cycle t applies to the
 * messages that arrive in cycle t+1 and later. */
void bc_model_commit_at(long long cycle) {
  int c;
  for (c = 0; c < BC_CHANS; c++) pending_live[c] = dirty[c] ? shadow[c] : live[c];
  memset(dirty, 0, sizeof dirty);
  commit_pending = 1;
  commit_cycle = cycle;
}

void bc_model_set_quiet(int value) { quiet = value & 0xffff; }

void bc_model_set_quiet_at(int value, long long cycle) {
  pending_quiet = value & 0xffff;
  quiet_pending = 1;
  quiet_cycle = cycle;
}

static void apply_pending(long long cycle) {
  if (commit_pending && cycle > commit_cycle) {
    memcpy(live, pending_live, sizeof live);
    commit_pending = 0;
  }
  if (quiet_pending && cycle > quiet_cycle) {
    quiet = pending_quiet;
    quiet_pending = 0;
  }
}

void bc_model_set_time_chan(int value) {
  time_chan = value & 0x1f;
  time_enable = (value >> 8) & 1;
}

void bc_model_set_up(int port, int value) {
  if (port_ok(port)) up[port] = value ? 1 : 0;
}

/* A stalled port takes nothing, so its buffer fills with the next two
 * messages and drops the rest. */
void bc_model_set_stalled(int port, int value) {
  if (port_ok(port)) stalled[port] = value ? 1 : 0;
}

void bc_model_clear_babble(int mask) { babble &= ~mask; }

/* A BABBLE write that completes in cycle w is in force from w+1. A message
 * that arrived in cycle t sets its bit in t+1, when its steps are applied,
 * so a write completing in t+1 meets the set in one cycle and the bit stays
 * set. Writes are applied to the arrivals after their cycle. */
void bc_model_clear_babble_at(int mask, long long cycle) {
  if (clear_count == BC_CLEARS) {
    fprintf(stderr, "grm_bc_model: too many BABBLE writes pending\n");
    exit(1);
  }
  clear_mask[clear_count] = mask & ((1 << BC_PORTS) - 1);
  clear_cycle[clear_count] = cycle;
  clear_count++;
}

static void apply_clears(long long arrival) {
  int i, p, kept = 0;
  for (i = 0; i < clear_count; i++) {
    if (clear_cycle[i] >= arrival) {
      clear_mask[kept] = clear_mask[i];
      clear_cycle[kept++] = clear_cycle[i];
      continue;
    }
    for (p = 0; p < BC_PORTS; p++)
      if ((clear_mask[i] & babble & (1 << p)) && babble_cycle[p] + 1 < clear_cycle[i])
        babble &= ~(1 << p);
  }
  clear_count = kept;
}

/* Read after every write seen so far has completed */
int bc_model_babble(void) {
  apply_clears(LLONG_MAX);
  return babble;
}

int bc_model_drop_count(int port) { return port_ok(port) ? (int)drops[port] : 0; }

int bc_model_full_count(int port) { return port_ok(port) ? (int)full_drops[port] : 0; }

int bc_model_irq(void) { return irq; }

void bc_model_clear_irq(int mask) { irq &= ~mask; }

/* ============================================================================
 * Forwarding rule
 * ============================================================================ */
int bc_model_arrive(int port, uint64_t low, int high, long long cycle) {
  msg_t m;
  const bcast_t *b;
  int c, q, behind;

  apply_pending(cycle);
  apply_clears(cycle);
  m.low = low;
  m.high = high & 0xffff;
  c = chan_of(m);
  if (!port_ok(port)) return BC_DROPPED;

  /* channel, enable, mask and babbling source */
  if (c >= BC_CHANS) {
    drops[port]++;
    return BC_DROPPED;
  }
  b = &live[c];
  if (!b->enable || !(b->mask & (1 << port)) || (babble & (1 << port))) {
    drops[port]++;
    return BC_DROPPED;
  }

  /* a quiet channel forgets its last sequence */
  if (has_last[c] && quiet != 0 && cycle - last_cycle[c] >= (long long)quiet * BC_QUIET_UNIT)
    has_last[c] = 0;

  /* repeat, 0 to 127 behind the last forwarded sequence */
  if (has_last[c]) {
    behind = (last_seq[c] - seq_of(m)) & 0xff;
    if (behind <= 127) return BC_REPEAT;
  }

  /* rate */
  if (b->rate != 0 && has_last[c] && cycle - last_cycle[c] < (long long)b->rate * BC_QUIET_UNIT) {
    babble |= 1 << port;
    babble_cycle[port] = cycle;
    drops[port]++;
    irq |= IRQ_BABBLE;
    return BC_BABBLE;
  }

  has_last[c] = 1;
  last_seq[c] = seq_of(m);
  last_cycle[c] = cycle;

  for (q = 0; q < BC_PORTS; q++) {
    if (q == port || !(b->mask & (1 << q)) || !up[q]) continue;
    if (q == 0) {
      rx_last = m;
      irq |= IRQ_BC_RX;
      continue;
    }
    if (stalled[q] && expected[q].count >= BC_BUFFER) {
      full_drops[q]++;
      continue;
    }
    push(&expected[q], m);
  }

  if (time_enable && c == time_chan) {
    if (time_count == BC_QUEUE) {
      fprintf(stderr, "grm_bc_model: time queue overflow\n");
      exit(1);
    }
    times[(time_head + time_count) % BC_QUEUE] = time_of(m);
    time_count++;
    last_time = time_of(m);
    irq |= IRQ_TIME;
  }
  return BC_ACCEPTED;
}

/* ============================================================================
 * Checks
 * ============================================================================ */
int bc_model_check_output(int port, uint64_t low, int high) {
  queue_t *q;
  msg_t want;
  message[0] = '\0';
  if (!port_ok(port)) return 1;
  q = &expected[port];
  if (q->count == 0) {
    snprintf(message, sizeof message,
             "port %d: message channel %d sequence %d not expected", port,
             (int)(low & 0xff), (int)((low >> 8) & 0xff));
    return 1;
  }
  want = q->item[q->head];
  q->head = (q->head + 1) % BC_QUEUE;
  q->count--;
  if (want.low != low || want.high != (high & 0xffff)) {
    snprintf(message, sizeof message,
             "port %d: got %04x%016llx, expected %04x%016llx", port, high & 0xffff,
             (unsigned long long)low, want.high, (unsigned long long)want.low);
    return 2;
  }
  return 0;
}

int bc_model_check_time(uint64_t value) {
  uint64_t want;
  message[0] = '\0';
  if (time_count == 0) {
    snprintf(message, sizeof message, "time strobe with %016llx not expected",
             (unsigned long long)value);
    return 1;
  }
  want = times[time_head];
  time_head = (time_head + 1) % BC_QUEUE;
  time_count--;
  if (want != value) {
    snprintf(message, sizeof message, "time value %016llx, expected %016llx",
             (unsigned long long)value, (unsigned long long)want);
    return 2;
  }
  return 0;
}

int bc_model_pending(int port) { return port_ok(port) ? expected[port].count : 0; }

int bc_model_time_pending(void) { return time_count; }

uint64_t bc_model_last_time(void) { return last_time; }

uint64_t bc_model_rx_low(void) { return rx_last.low; }

int bc_model_rx_high(void) { return rx_last.high; }

/* Forget what is owed, after a case that the test checks by hand */
void bc_model_drop_expected(void) {
  int p;
  for (p = 0; p < BC_PORTS; p++) expected[p].head = expected[p].count = 0;
  time_head = time_count = 0;
}

const char *bc_model_message(void) { return message; }

#ifdef __cplusplus
}
#endif

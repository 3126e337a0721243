/* ============================================================================
 * grm_model.c : transaction-level reference model of the switch
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "grm_model.h"

/* ============================================================================
 * Tables
 * ============================================================================ */
typedef struct {
  int valid;
  int vn;
} vn_entry_t;

typedef struct {
  int ports;
  int mode;
  int del_mask;
} route_entry_t;

typedef struct {
  vn_entry_t vn[GRM_PORTS][GRM_VCS];
  route_entry_t route[GRM_ADDRS];
  int enable[GRM_PORTS];
} tables_t;

static tables_t shadow;
static tables_t live;
static int vn_dirty[GRM_PORTS][GRM_VCS];
static int route_dirty[GRM_ADDRS];
static int enable_dirty[GRM_PORTS];
static int link_up[GRM_PORTS];
static int uncertain[GRM_PORTS];

/* ============================================================================
 * Expected deliveries
 * ============================================================================ */
enum { KIND_UNICAST, KIND_BRANCH, KIND_GROUP };

typedef struct {
  int in_port;
  int in_vc;
  unsigned seq;
  unsigned long stamp;
  int kind;
  unsigned cand;
  int out_vc[GRM_PORTS];
  unsigned del;
  unsigned optional;
  int complete;
  int done;
  int delivered_port;
  int spilled;
  int order;
  int len;
  int marker;
  unsigned char *bytes;
} expect_t;

typedef struct {
  expect_t **item;
  int head;
  int tail;
  int cap;
} expect_list_t;

static expect_list_t lists[GRM_PORTS][GRM_VCS];

/* Order of routing and of bare EEPs, for the claims below */
static unsigned long stamp_now;

/* ============================================================================
 * Bare EEPs
 * ============================================================================ */
/* A branch closed before any word of it has left delivers an EEP alone,
 * which names no packet. Such an EEP is held as a claim on its output VC
 * and given to a packet once the deliveries after it leave one choice. The
 * candidates of a claim are packets routed before it and waiting on its
 * output VC. A whole delivery of packet s of an input after the claim rules
 * out the input's packets after s, which would have been closed ahead of s. */
#define MAX_CLAIMS 256

typedef struct {
  int port;
  int vc;
  unsigned long stamp;
  int limited[GRM_PORTS][GRM_VCS];
  unsigned limit[GRM_PORTS][GRM_VCS];
} claim_t;

static claim_t claims[MAX_CLAIMS];
static int num_claims;

/* ============================================================================
 * Equal words
 * ============================================================================ */
/* A word equal to the branch of several packets, each of which may arrive
 * next on the output VC, names none of them. It is held as a token with
 * those packets as candidates and given to one once the deliveries after
 * it leave one choice, or at the end of the test. */
#define MAX_TOKENS      64
#define MAX_TOKEN_CANDS 16

typedef struct {
  int in_port;
  int in_vc;
  unsigned seq;
  int out;
} token_ref_t;

typedef struct {
  int port;
  int vc;
  int lost;
  int num;
  token_ref_t cand[MAX_TOKEN_CANDS];
} token_t;

static token_t tokens[MAX_TOKENS];
static int num_tokens;

/* ============================================================================
 * Input VC parser
 * ============================================================================ */
typedef struct {
  int open;
  int discard;
  int spill;
  int len;
  int cap;
  unsigned char *bytes;
  int num_exp;
  expect_t *exp[GRM_PORTS];
  unsigned seq;
  int cfg_vc;
  int order;
} input_t;

static input_t inputs[GRM_PORTS][GRM_VCS];

/* Packets received and sent per <port,VC>, as the statistics count them,
 * and end words that a codec voided because its link fell in that cycle */
static long packets[GRM_PACKETS_VOID_EEP + 1][GRM_PORTS][GRM_VCS];

static long counts[GRM_COUNT_EQUAL + 1];
static int matched_input = -1;
static char message[4096];

/* ============================================================================
 * Helpers
 * ============================================================================ */
static int popcount(unsigned x) {
  int n = 0;
  while (x) {
    n += (int)(x & 1u);
    x >>= 1;
  }
  return n;
}

static int port_ok(int port) { return port >= 0 && port < GRM_PORTS; }

static int vc_ok(int vc) { return vc >= 0 && vc < GRM_VCS; }

static int port_up(int port) { return live.enable[port] && link_up[port]; }

/* VC of a port that carries a VN in the given copy of the table, or -1 */
static int inverse_vc(const tables_t *t, int port, int vn) {
  int vc;
  for (vc = 0; vc < GRM_VCS; vc++)
    if (t->vn[port][vc].valid && t->vn[port][vc].vn == vn) return vc;
  return -1;
}

static void reset_tables(tables_t *t) {
  int p, v, a;
  for (p = 0; p < GRM_PORTS; p++) {
    for (v = 0; v < GRM_VCS; v++) {
      t->vn[p][v].valid = 1;
      t->vn[p][v].vn = v;
    }
    t->enable[p] = 1;
  }
  for (a = 0; a < GRM_ADDRS; a++) {
    t->route[a].ports = 0;
    t->route[a].mode = GRM_MODE_SINGLE;
    t->route[a].del_mask = 0;
  }
}

static void list_push(expect_list_t *list, expect_t *e) {
  if (list->tail == list->cap) {
    if (list->head > 0) {
      memmove(list->item, list->item + list->head,
              (size_t)(list->tail - list->head) * sizeof(expect_t *));
      list->tail -= list->head;
      list->head = 0;
    }
    if (list->tail == list->cap) {
      list->cap = list->cap ? 2 * list->cap : 64;
      list->item = (expect_t **)realloc(list->item, (size_t)list->cap * sizeof(expect_t *));
      if (!list->item) {
        fprintf(stderr, "grm_model: out of memory\n");
        exit(1);
      }
    }
  }
  list->item[list->tail++] = e;
}

static void free_expect(expect_t *e) {
  free(e->bytes);
  free(e);
}

/* Entries are freed only from the front, once delivered and complete, so an
 * entry still being filled by its input parser is never freed under it. */
static void list_trim(expect_list_t *list) {
  while (list->head < list->tail) {
    expect_t *e = list->item[list->head];
    if (!(e->done && e->complete)) break;
    free_expect(e);
    list->head++;
  }
  if (list->head == list->tail) list->head = list->tail = 0;
}

static void append_byte(input_t *in, unsigned char b) {
  if (in->len == in->cap) {
    in->cap = in->cap ? 2 * in->cap : 256;
    in->bytes = (unsigned char *)realloc(in->bytes, (size_t)in->cap);
    if (!in->bytes) {
      fprintf(stderr, "grm_model: out of memory\n");
      exit(1);
    }
  }
  in->bytes[in->len++] = b;
}

static const char *marker_name(int marker) {
  if (marker == GRM_CTRL_EOP) return "EOP";
  if (marker == GRM_CTRL_EEP) return "EEP";
  return "?";
}

/* ============================================================================
 * Configuration mirror
 * ============================================================================ */
void model_reset(void) {
  int p, v;
  reset_tables(&shadow);
  reset_tables(&live);
  memset(vn_dirty, 0, sizeof vn_dirty);
  memset(route_dirty, 0, sizeof route_dirty);
  memset(enable_dirty, 0, sizeof enable_dirty);
  memset(uncertain, 0, sizeof uncertain);
  for (p = 0; p < GRM_PORTS; p++) {
    link_up[p] = 1;
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      input_t *in = &inputs[p][v];
      int i;
      for (i = list->head; i < list->tail; i++) free_expect(list->item[i]);
      list->head = list->tail = 0;
      in->open = in->discard = in->spill = 0;
      in->len = 0;
      in->num_exp = 0;
      in->seq = 0;
      in->cfg_vc = -1;
      in->order = 0;
    }
  }
  memset(counts, 0, sizeof counts);
  memset(packets, 0, sizeof packets);
  num_claims = 0;
  num_tokens = 0;
  stamp_now = 0;
  matched_input = -1;
  message[0] = '\0';
  model_spill_reset();
}

int model_set_vn(int port, int vc, int vn, int valid) {
  int other;
  if (!port_ok(port) || !vc_ok(vc) || vn < 0 || vn >= GRM_VNS) return 0;
  if (valid) {
    other = inverse_vc(&shadow, port, vn);
    if (other >= 0 && other != vc) return 0;
  }
  shadow.vn[port][vc].valid = valid ? 1 : 0;
  shadow.vn[port][vc].vn = vn;
  vn_dirty[port][vc] = 1;
  return 1;
}

int model_set_route(int la, int ports, int mode, int del_mask) {
  const int all = (1 << GRM_PORTS) - 1;
  if (la < GRM_FIRST_LOG || la >= GRM_ADDRS) return 0;
  ports &= all;
  del_mask &= all;
  if (mode == GRM_MODE_RSVD) return 0;
  if (mode == GRM_MODE_SINGLE && ports != 0 && popcount((unsigned)ports) != 1) return 0;
  if (del_mask & ~ports) return 0;
  shadow.route[la].ports = ports;
  shadow.route[la].mode = mode;
  shadow.route[la].del_mask = del_mask;
  route_dirty[la] = 1;
  return 1;
}

int model_set_port_enable(int port, int enable) {
  if (!port_ok(port)) return 0;
  shadow.enable[port] = enable ? 1 : 0;
  enable_dirty[port] = 1;
  return 1;
}

void model_commit(void) {
  int p, v, a;
  for (p = 0; p < GRM_PORTS; p++) {
    for (v = 0; v < GRM_VCS; v++)
      if (vn_dirty[p][v]) live.vn[p][v] = shadow.vn[p][v];
    if (enable_dirty[p]) live.enable[p] = shadow.enable[p];
  }
  for (a = 0; a < GRM_ADDRS; a++)
    if (route_dirty[a]) live.route[a] = shadow.route[a];
  memset(vn_dirty, 0, sizeof vn_dirty);
  memset(route_dirty, 0, sizeof route_dirty);
  memset(enable_dirty, 0, sizeof enable_dirty);
  model_spill_commit();
}

void model_set_link(int port, int up) {
  if (port_ok(port)) link_up[port] = up ? 1 : 0;
}

/* Set around a link event of random traffic, while the switch and the model
 * may disagree on whether the port is up */
void model_set_uncertain(int port, int on) {
  if (port_ok(port)) uncertain[port] = on ? 1 : 0;
}

int model_vn_inv(int port, int vn) {
  int vc;
  if (!port_ok(port) || vn < 0 || vn >= GRM_VNS) return 0;
  vc = inverse_vc(&shadow, port, vn);
  return vc < 0 ? 0 : (0x100 | vc);
}

int model_port_enabled(int port) { return port_ok(port) ? live.enable[port] : 0; }

int model_out_vc(int in_port, int in_vc, int out_port) {
  const vn_entry_t *entry;
  if (!port_ok(in_port) || !vc_ok(in_vc) || !port_ok(out_port)) return -1;
  entry = &live.vn[in_port][in_vc];
  if (!entry->valid) return -1;
  return inverse_vc(&live, out_port, entry->vn);
}

/* ============================================================================
 * Routing, done when a packet's first word is accepted
 * ============================================================================ */
static expect_t *new_expect(int port, int vc, int kind, unsigned cand, const int *out_vc,
                            unsigned del) {
  expect_t *e = (expect_t *)calloc(1, sizeof(expect_t));
  if (!e) {
    fprintf(stderr, "grm_model: out of memory\n");
    exit(1);
  }
  e->in_port = port;
  e->in_vc = vc;
  e->seq = inputs[port][vc].seq;
  e->stamp = ++stamp_now;
  e->kind = kind;
  e->cand = cand;
  memcpy(e->out_vc, out_vc, sizeof e->out_vc);
  e->del = del;
  e->delivered_port = -1;
  e->order = inputs[port][vc].order;
  list_push(&lists[port][vc], e);
  return e;
}

/* Entries of one packet routed with the live tables, pushed on the input's
 * list. Returns the number of entries, or -1 when the packet is spilled. */
static int route_packet(int port, int vc, int addr, unsigned seq, expect_t **exp) {
  int out_vc[GRM_PORTS];
  unsigned ports, del, cand = 0;
  unsigned maybe = 0;
  int mode, vn, q, n = 0;

  if (!live.vn[port][vc].valid) return -1;
  vn = live.vn[port][vc].vn;

  if (addr < GRM_PORTS) {
    ports = 1u << addr;
    mode = GRM_MODE_SINGLE;
    del = ports;
  } else if (addr < GRM_FIRST_LOG) {
    return -1;
  } else {
    ports = (unsigned)live.route[addr].ports;
    mode = live.route[addr].mode;
    del = (unsigned)live.route[addr].del_mask;
    if (ports == 0 || mode == GRM_MODE_RSVD) return -1;
  }

  for (q = 0; q < GRM_PORTS; q++) out_vc[q] = inverse_vc(&live, q, vn);

  /* A port in a link transition counts as up, and its branch is optional */
  for (q = 0; q < GRM_PORTS; q++)
    if (uncertain[q] && (ports & (1u << q))) maybe |= 1u << q;

  switch (mode) {
    case GRM_MODE_SINGLE:
      for (q = 0; q < GRM_PORTS; q++)
        if (ports & (1u << q)) break;
      if ((!port_up(q) && !(maybe & (1u << q))) || out_vc[q] < 0) return -1;
      cand = 1u << q;
      break;
    case GRM_MODE_MCAST:
      for (q = 0; q < GRM_PORTS; q++) {
        if (!(ports & (1u << q)) || (!port_up(q) && !(maybe & (1u << q)))) continue;
        if (out_vc[q] < 0) return -1;
        cand |= 1u << q;
      }
      break;
    default:
      for (q = 0; q < GRM_PORTS; q++)
        if ((ports & (1u << q)) && (port_up(q) || (maybe & (1u << q))) && out_vc[q] >= 0)
          cand |= 1u << q;
      break;
  }
  if (cand == 0) return -1;
  maybe &= cand;

  if (mode == GRM_MODE_GROUP) {
    exp[n] = new_expect(port, vc, KIND_GROUP, cand, out_vc, del);
    if (maybe) exp[n]->optional = cand;
    exp[n++]->seq = seq;
    return n;
  }
  for (q = 0; q < GRM_PORTS; q++) {
    if (!(cand & (1u << q))) continue;
    if (q == GRM_CFG_PORT) {
      counts[GRM_COUNT_TO_CFG]++;
      inputs[port][vc].cfg_vc = out_vc[q];
      continue;
    }
    exp[n] = new_expect(port, vc, mode == GRM_MODE_MCAST ? KIND_BRANCH : KIND_UNICAST, 1u << q,
                        out_vc, del);
    exp[n]->optional = maybe & (1u << q);
    exp[n++]->seq = seq;
  }
  return n;
}

static void route_head(int port, int vc) {
  input_t *in = &inputs[port][vc];
  int n;
  counts[GRM_COUNT_ACCEPTED]++;
  in->cfg_vc = -1;
  n = route_packet(port, vc, in->bytes[0], in->seq, in->exp);
  in->spill = n < 0;
  in->num_exp = n < 0 ? 0 : n;
}

static void count_packet(int which, int port, int vc, int marker) {
  packets[which][port][vc]++;
  if (marker == GRM_CTRL_EEP) packets[which + 1][port][vc]++;
}

static void finish_packet(int port, int vc, int marker) {
  input_t *in = &inputs[port][vc];
  int i;
  count_packet(GRM_PACKETS_RX, port, vc, marker);
  if (in->cfg_vc >= 0) count_packet(GRM_PACKETS_TX, GRM_CFG_PORT, in->cfg_vc, marker);
  in->cfg_vc = -1;
  if (in->spill) {
    counts[GRM_COUNT_SPILLED]++;
    model_spill_lookup(port, vc);
  }
  for (i = 0; i < in->num_exp; i++) {
    expect_t *e = in->exp[i];
    e->bytes = (unsigned char *)malloc((size_t)in->len);
    if (!e->bytes) {
      fprintf(stderr, "grm_model: out of memory\n");
      exit(1);
    }
    memcpy(e->bytes, in->bytes, (size_t)in->len);
    e->len = in->len;
    e->marker = marker;
    e->complete = 1;
  }
  in->num_exp = 0;
  in->open = 0;
  in->spill = 0;
  in->len = 0;
  in->seq++;
  list_trim(&lists[port][vc]);
}

static void end_packet(int port, int vc, int first, int marker) {
  input_t *in = &inputs[port][vc];
  if (in->len == 0) {
    counts[GRM_COUNT_EMPTY]++;
    in->open = 0;
    return;
  }
  if (first) route_head(port, vc);
  finish_packet(port, vc, marker);
}

static int byte_of(uint64_t data, int k) { return (int)((data >> (8 * k)) & 0xff); }

static int is_end(int flag, int value) {
  return flag && (value == GRM_CTRL_EOP || value == GRM_CTRL_EEP);
}

/* ============================================================================
 * Input side
 * ============================================================================ */
void model_input_word(int port, int vc, uint64_t data, int flag) {
  input_t *in;
  int k, first, first_ctrl, good, end_value;

  if (!port_ok(port) || !vc_ok(vc)) return;
  in = &inputs[port][vc];

  if (in->discard) {
    for (k = 0; k < 8; k++)
      if (is_end((flag >> k) & 1, byte_of(data, k))) {
        in->discard = 0;
        break;
      }
    return;
  }

  first = !in->open;
  for (first_ctrl = 0; first_ctrl < 8; first_ctrl++)
    if ((flag >> first_ctrl) & 1) break;
  for (k = 0; k < first_ctrl; k++) append_byte(in, (unsigned char)byte_of(data, k));

  if (first_ctrl == 8) {
    if (first) route_head(port, vc);
    in->open = 1;
    return;
  }

  end_value = byte_of(data, first_ctrl);
  good = is_end(1, end_value);
  for (k = first_ctrl + 1; k < 8 && good; k++)
    if (!((flag >> k) & 1) || byte_of(data, k) != GRM_CTRL_FILL) good = 0;

  if (good) {
    if (first && in->len == 0) counts[GRM_COUNT_FRAMING]++;
    end_packet(port, vc, first, end_value);
    return;
  }

  /* The first byte that is not data becomes EEP. The rest of the packet is
   * discarded up to its end marker, which may be in this word, even at the
   * position just replaced. */
  counts[GRM_COUNT_FRAMING]++;
  end_packet(port, vc, first, GRM_CTRL_EEP);
  in->discard = 1;
  for (k = first_ctrl; k < 8; k++)
    if (is_end((flag >> k) & 1, byte_of(data, k))) {
      in->discard = 0;
      break;
    }
}

void model_input_packet(int port, int vc, const svOpenArrayHandle bytes, int len,
                        int end_marker) {
  int pos = 0;
  if (len < 0) return;
  do {
    uint64_t data = 0;
    int flag = 0, k;
    for (k = 0; k < 8; k++, pos++) {
      if (pos < len) {
        data |= (uint64_t)(*(const unsigned char *)svGetArrElemPtr1(bytes, pos)) << (8 * k);
      } else {
        flag |= 1 << k;
        if (pos == len) data |= (uint64_t)(end_marker & 0xff) << (8 * k);
      }
    }
    model_input_word(port, vc, data, flag);
  } while (pos <= len);
}

/* An open packet is ended with EEP after the words already accepted. */
void model_input_close(int port, int vc) {
  input_t *in;
  if (!port_ok(port) || !vc_ok(vc)) return;
  in = &inputs[port][vc];
  if (in->open) {
    finish_packet(port, vc, GRM_CTRL_EEP);
    counts[GRM_COUNT_CLOSED]++;
  }
  in->open = 0;
  in->discard = 0;
}

/* A word without credit is dropped. It ends an open packet with EEP, and the
 * VC discards up to the packet's end marker, which the dropped word may hold. */
void model_input_credit_error(int port, int vc, uint64_t data, int flag) {
  input_t *in;
  int k;
  if (!port_ok(port) || !vc_ok(vc)) return;
  in = &inputs[port][vc];
  counts[GRM_COUNT_CREDIT]++;
  if (in->open) finish_packet(port, vc, GRM_CTRL_EEP);
  in->open = 0;
  in->discard = 1;
  for (k = 0; k < 8; k++)
    if (is_end((flag >> k) & 1, byte_of(data, k))) {
      in->discard = 0;
      break;
    }
}

/* Packets that an input parses from here on keep their order only with
 * packets of the same key. Replies of the in-band engine use the command's
 * source as key, because commands of different input VCs may be executed
 * in either order. Key 0 is normal traffic. */
void model_set_order(int port, int vc, int key) {
  if (port_ok(port) && vc_ok(vc)) inputs[port][vc].order = key;
}

void model_input_port_down(int port) {
  int vc;
  for (vc = 0; vc < GRM_VCS; vc++) model_input_close(port, vc);
}

/* ============================================================================
 * Output side
 * ============================================================================ */
static int expected_len(const expect_t *e, int port) {
  return (e->del & (1u << port)) ? e->len - 1 : e->len;
}

static const unsigned char *expected_bytes(const expect_t *e, int port) {
  return (e->del & (1u << port)) ? e->bytes + 1 : e->bytes;
}

/* Length of the common prefix, or -1 when the packets are equal */
static int compare(const expect_t *e, int port, const svOpenArrayHandle bytes, int len,
                   int marker) {
  const unsigned char *want = expected_bytes(e, port);
  int want_len = expected_len(e, port);
  int i;
  for (i = 0; i < len && i < want_len; i++)
    if (*(const unsigned char *)svGetArrElemPtr1(bytes, i) != want[i]) return i;
  if (len != want_len || marker != e->marker) return i;
  return -1;
}

static int waits_on(const expect_t *e, int port, int vc) {
  return !e->done && (e->cand & (1u << port)) && e->out_vc[port] == vc;
}

/* Ports on which the entry must still arrive */
static unsigned owed_ports(const expect_t *e) { return e->done ? 0 : e->cand & ~e->optional; }

/* An entry that can only arrive on this port */
static int must_arrive(const expect_t *e, int port) { return owed_ports(e) == 1u << port; }

static void tokens_taken(const expect_t *e);

/* The entry may be freed here, so callers use it before. */
static void take(expect_t *e, int port) {
  tokens_taken(e);
  e->done = 1;
  e->delivered_port = port;
  counts[GRM_COUNT_MATCHED]++;
  matched_input = e->in_port * GRM_VCS + e->in_vc;
  list_trim(&lists[e->in_port][e->in_vc]);
}

/* ============================================================================
 * Claims of bare EEPs
 * ============================================================================ */
static char claim_message[512];

static int bare_candidate(const expect_t *e, int port, int vc) {
  int want_len, want_marker;
  if (!waits_on(e, port, vc)) return 0;
  if (e->complete) {
    want_len = expected_len(e, port);
    want_marker = e->marker;
  } else {
    const input_t *in = &inputs[e->in_port][e->in_vc];
    want_len = in->len - ((e->del & (1u << port)) && in->len > 0);
    want_marker = -1;
  }
  return model_spill_bare_ok(e->in_port, e->in_vc, port, want_len, want_marker);
}

static int claim_fits(const claim_t *c, const expect_t *e) {
  if (e->stamp >= c->stamp) return 0;
  if (c->limited[e->in_port][e->in_vc] && e->seq >= c->limit[e->in_port][e->in_vc]) return 0;
  return bare_candidate(e, c->port, c->vc);
}

/* Packets that the first k claims on the output VC, the k-th at index at,
 * can have closed. A packet needs one claim more than there are packets of
 * its input that must arrive there ahead of it. */
static int claim_candidates(int at, int k, expect_t **out) {
  const claim_t *c = &claims[at];
  int p, v, i, n = 0;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      int rank = 0;
      for (i = list->head; i < list->tail && rank < k; i++) {
        expect_t *e = list->item[i];
        int must;
        if (!waits_on(e, c->port, c->vc)) continue;
        must = must_arrive(e, c->port);
        if (claim_fits(c, e)) {
          if (out) out[n] = e;
          n++;
        } else if (must) {
          break;
        }
        if (must) rank++;
      }
    }
  return n;
}

static void claim_drop(int at) {
  memmove(&claims[at], &claims[at + 1], (size_t)(num_claims - at - 1) * sizeof(claim_t));
  num_claims--;
}

static void spill_once(const expect_t *e);

static void claim_cut(expect_t *e, int port) {
  spill_once(e);
  take(e, port);
}

/* When the first k claims on an output VC are left with exactly k
 * candidates, each of those was closed. Returns the number of claims
 * dropped because they were left with too few. */
static int claims_settle_vc(int port, int vc) {
  int dropped = 0, again = 1;
  while (again) {
    int at, k = 0;
    again = 0;
    for (at = 0; at < num_claims; at++) {
      expect_t **got;
      int n, j, left;
      if (claims[at].port != port || claims[at].vc != vc) continue;
      k++;
      n = claim_candidates(at, k, NULL);
      if (n > k) continue;
      if (n < k) {
        snprintf(claim_message, sizeof claim_message,
                 "an EEP alone on <%d,%d> is left with no packet that it can have closed", port,
                 vc);
        claim_drop(at);
        dropped++;
        again = 1;
        break;
      }
      got = (expect_t **)malloc((size_t)n * sizeof(expect_t *));
      if (!got) {
        fprintf(stderr, "grm_model: out of memory\n");
        exit(1);
      }
      claim_candidates(at, k, got);
      for (j = 0; j < n; j++) claim_cut(got[j], port);
      free(got);
      for (j = 0, left = k; j < num_claims && left > 0;) {
        if (claims[j].port == port && claims[j].vc == vc) {
          claim_drop(j);
          left--;
        } else {
          j++;
        }
      }
      again = 1;
      break;
    }
  }
  return dropped;
}

static int claims_settle(void) {
  int busy[GRM_PORTS][GRM_VCS];
  int at, p, v, dropped = 0;
  memset(busy, 0, sizeof busy);
  for (at = 0; at < num_claims; at++) busy[claims[at].port][claims[at].vc] = 1;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++)
      if (busy[p][v]) dropped += claims_settle_vc(p, v);
  return dropped;
}

static int tokens_settle(void);
static char token_message[512];
static char token_note[512];

static int claims_checked(void) {
  if (claims_settle() != 0) {
    snprintf(message, sizeof message, "%s", claim_message);
    return GRM_CHECK_UNEXPECTED;
  }
  if (tokens_settle() != 0) {
    snprintf(message, sizeof message, "%s", token_message);
    return GRM_CHECK_UNEXPECTED;
  }
  if (token_note[0]) {
    size_t used = strlen(message);
    snprintf(message + used, sizeof message - used, "%s", token_note);
  }
  return GRM_CHECK_OK;
}

/* A delivery of packet seq of an input rules out that input's later packets
 * for the claims made before it */
static void claims_see(const expect_t *e, int port, int vc) {
  int at;
  for (at = 0; at < num_claims; at++) {
    claim_t *c = &claims[at];
    if (c->port != port || c->vc != vc) continue;
    if (!c->limited[e->in_port][e->in_vc] || c->limit[e->in_port][e->in_vc] > e->seq) {
      c->limited[e->in_port][e->in_vc] = 1;
      c->limit[e->in_port][e->in_vc] = e->seq;
    }
  }
}

/* Packets of one input ahead of item upto that must arrive on the output VC
 * were closed if a packet behind them arrives. Each is given the earliest
 * unused claim it fits. Returns 1 when all fit, and with apply takes them. */
static int claims_cover(expect_list_t *list, int upto, int port, int vc, int apply) {
  int used[MAX_CLAIMS];
  expect_t *ahead[MAX_CLAIMS];
  int i, at, n = 0;
  memset(used, 0, sizeof used);
  for (i = list->head; i < upto; i++) {
    expect_t *e = list->item[i];
    if (!waits_on(e, port, vc) || !must_arrive(e, port)) continue;
    for (at = 0; at < num_claims; at++)
      if (!used[at] && claims[at].port == port && claims[at].vc == vc &&
          claim_fits(&claims[at], e))
        break;
    if (at == num_claims) return 0;
    used[at] = 1;
    ahead[n++] = e;
  }
  if (!apply) return 1;
  for (i = 0; i < n; i++) claim_cut(ahead[i], port);
  for (at = num_claims - 1; at >= 0; at--)
    if (used[at]) claim_drop(at);
  return 1;
}

/* A new claim needs at least as many candidates as claims on its VC */
static int claim_new(int port, int vc) {
  claim_t *c;
  int at, k = 0, n;
  if (num_claims == MAX_CLAIMS) return 0;
  c = &claims[num_claims];
  memset(c, 0, sizeof *c);
  c->port = port;
  c->vc = vc;
  c->stamp = ++stamp_now;
  for (at = 0; at <= num_claims; at++)
    if (claims[at].port == port && claims[at].vc == vc) k++;
  n = claim_candidates(num_claims, k, NULL);
  if (n < k) return 0;
  num_claims++;
  model_spill_bare_branch();
  count_packet(GRM_PACKETS_TX, port, vc, GRM_CTRL_EEP);
  snprintf(message, sizeof message, "EEP alone on <%d,%d>, held for one of %d packets", port, vc,
           n);
  return 1;
}

/* ============================================================================
 * Tokens of equal words
 * ============================================================================ */
static void token_drop(int at) {
  memmove(&tokens[at], &tokens[at + 1], (size_t)(num_tokens - at - 1) * sizeof(token_t));
  num_tokens--;
}

/* Entry of a candidate on the token's output VC, or NULL once it is freed */
static expect_t *token_entry(const token_t *t, const token_ref_t *r) {
  expect_list_t *list = &lists[r->in_port][r->in_vc];
  int i;
  for (i = list->head; i < list->tail; i++) {
    expect_t *e = list->item[i];
    if (e->seq == r->seq && (e->cand & (1u << t->port)) && e->out_vc[t->port] == t->vc) return e;
  }
  return NULL;
}

static expect_t *token_live(const token_t *t, const token_ref_t *r) {
  expect_t *e;
  if (r->out) return NULL;
  e = token_entry(t, r);
  return e && !e->done ? e : NULL;
}

/* A candidate delivered by another word is out. One flushed or looked up
 * elsewhere is out too, but it may have been the token's packet, so the
 * token is marked lost and may end with no candidate. */
static int token_refresh(token_t *t) {
  int j, n = 0;
  for (j = 0; j < t->num; j++) {
    token_ref_t *r = &t->cand[j];
    expect_t *e;
    if (r->out) continue;
    e = token_entry(t, r);
    if (!e || (e->done && e->delivered_port < 0)) t->lost = 1;
    if (!e || e->done) continue;
    t->cand[n++] = *r;
  }
  t->num = n;
  return n;
}

static void tokens_taken(const expect_t *e) {
  int at, j;
  for (at = 0; at < num_tokens; at++) {
    token_t *t = &tokens[at];
    if (!(e->cand & (1u << t->port))) continue;
    for (j = 0; j < t->num; j++)
      if (t->cand[j].in_port == e->in_port && t->cand[j].in_vc == e->in_vc &&
          t->cand[j].seq == e->seq)
        t->cand[j].out = 1;
  }
}

/* A delivery of packet seq of an input rules out that input's later packets
 * of the same order key for the tokens on the output VC */
static void tokens_see(const expect_t *e, int port, int vc) {
  int at, j;
  for (at = 0; at < num_tokens; at++) {
    token_t *t = &tokens[at];
    if (t->port != port || t->vc != vc) continue;
    for (j = 0; j < t->num; j++) {
      token_ref_t *r = &t->cand[j];
      expect_t *c;
      if (r->out || r->in_port != e->in_port || r->in_vc != e->in_vc || r->seq <= e->seq) continue;
      c = token_entry(t, r);
      if (c && c->order == e->order) r->out = 1;
    }
  }
}

static int token_new(int port, int vc, expect_t **cand, int n) {
  token_t *t;
  size_t used;
  int j;
  if (num_tokens == MAX_TOKENS || n > MAX_TOKEN_CANDS) return 0;
  t = &tokens[num_tokens++];
  memset(t, 0, sizeof *t);
  t->port = port;
  t->vc = vc;
  t->num = n;
  counts[GRM_COUNT_EQUAL]++;
  for (j = 0; j < n; j++) {
    t->cand[j].in_port = cand[j]->in_port;
    t->cand[j].in_vc = cand[j]->in_vc;
    t->cand[j].seq = cand[j]->seq;
  }
  count_packet(GRM_PACKETS_TX, port, vc, cand[0]->marker);
  used = (size_t)snprintf(message, sizeof message, "equal to %d packets, held for one of", n);
  for (j = 0; j < n && used < sizeof message; j++)
    used += (size_t)snprintf(message + used, sizeof message - used, "%s packet %u from <%d,%d>",
                             j ? "," : "", cand[j]->seq, cand[j]->in_port, cand[j]->in_vc);
  return 1;
}

/* A token given to its packet, noted for the match trace */
static void token_give(expect_t *e, int port) {
  size_t used = strlen(token_note);
  snprintf(token_note + used, sizeof token_note - used,
           "; an earlier equal word on <%d,%d> was packet %u from <%d,%d>", port,
           e->out_vc[port], e->seq, e->in_port, e->in_vc);
  take(e, port);
}

/* Whether every candidate of token a is one of token b */
static int candidates_within(const token_t *a, const token_t *b) {
  int i, j;
  if (a->port != b->port || a->vc != b->vc || a->num > b->num) return 0;
  for (i = 0; i < a->num; i++) {
    for (j = 0; j < b->num; j++)
      if (a->cand[i].in_port == b->cand[j].in_port && a->cand[i].in_vc == b->cand[j].in_vc &&
          a->cand[i].seq == b->cand[j].seq)
        break;
    if (j == b->num) return 0;
  }
  return 1;
}

/* When k tokens of one output VC have their candidates among the same k
 * packets, a token with one candidate included, each of those packets was
 * one of them. Returns the number of tokens left with too few candidates,
 * unless a candidate was lost. */
static int tokens_settle(void) {
  int failed = 0, again = 1;
  while (again) {
    int at, j;
    again = 0;
    for (at = 0; at < num_tokens; at++) token_refresh(&tokens[at]);
    for (at = 0; at < num_tokens && !again; at++) {
      token_t *t = &tokens[at];
      expect_t *got[MAX_TOKEN_CANDS];
      int group[MAX_TOKENS];
      int n = t->num, same = 0, port = t->port;
      if (n == 0) {
        if (!t->lost) {
          snprintf(token_message, sizeof token_message,
                   "a word on <%d,%d> equal to several packets is left with none of them", t->port,
                   t->vc);
          failed++;
        }
        token_drop(at);
        again = 1;
        break;
      }
      for (j = 0; j < num_tokens; j++)
        if (candidates_within(&tokens[j], t)) group[same++] = j;
      if (same < n) continue;
      if (same > n) {
        snprintf(token_message, sizeof token_message,
                 "%d words on <%d,%d> are equal to only %d packets", same, t->port, t->vc, n);
        failed++;
      }
      for (j = 0; j < n; j++) got[j] = token_live(t, &t->cand[j]);
      for (j = same - 1; j >= 0; j--) token_drop(group[j]);
      for (j = 0; j < n; j++)
        if (got[j]) token_give(got[j], port);
      again = 1;
    }
  }
  return failed;
}

/* Matching of tokens to live candidates by augmenting paths. The packets
 * that must still arrive are matched first, and a later augmenting path
 * never leaves a matched packet unmatched, so as many of those as possible
 * are accounted for. */
static expect_t *match_entry[MAX_TOKENS * MAX_TOKEN_CANDS];
static int match_owner[MAX_TOKENS * MAX_TOKEN_CANDS];
static int match_seen[MAX_TOKENS * MAX_TOKEN_CANDS];
static int match_owed[MAX_TOKENS * MAX_TOKEN_CANDS];
static int match_adj[MAX_TOKENS][MAX_TOKEN_CANDS];
static int match_deg[MAX_TOKENS];
static int match_count;
static int match_any;

static int match_augment(int at) {
  int k;
  for (k = 0; k < match_deg[at]; k++) {
    int r = match_adj[at][k];
    if (match_seen[r] || !(match_any || match_owed[r])) continue;
    match_seen[r] = 1;
    if (match_owner[r] < 0 || match_augment(match_owner[r])) {
      match_owner[r] = at;
      return 1;
    }
  }
  return 0;
}

/* Port -1 counts every owed candidate, otherwise those owed on that port.
 * With any, tokens left over then take other candidates. Returns the owed
 * candidates matched. */
static int tokens_match(int port, int any) {
  int matched[MAX_TOKENS];
  int at, j, k, size = 0;
  match_count = 0;
  for (at = 0; at < num_tokens; at++) {
    const token_t *t = &tokens[at];
    match_deg[at] = 0;
    matched[at] = 0;
    for (j = 0; j < t->num; j++) {
      expect_t *e = token_live(t, &t->cand[j]);
      unsigned owed;
      int counted;
      if (!e) continue;
      owed = owed_ports(e);
      counted = owed && (port < 0 || (owed & (1u << port)));
      if (!counted && !any) continue;
      for (k = 0; k < match_count && match_entry[k] != e; k++) continue;
      if (k == match_count) {
        match_entry[match_count] = e;
        match_owed[match_count] = counted;
        match_owner[match_count++] = -1;
      }
      match_adj[at][match_deg[at]++] = k;
    }
  }
  match_any = 0;
  for (at = 0; at < num_tokens; at++) {
    memset(match_seen, 0, (size_t)match_count * sizeof match_seen[0]);
    matched[at] = match_augment(at);
    size += matched[at];
  }
  if (!any) return size;
  match_any = 1;
  for (at = 0; at < num_tokens; at++) {
    if (matched[at]) continue;
    memset(match_seen, 0, (size_t)match_count * sizeof match_seen[0]);
    match_augment(at);
  }
  return size;
}

/* At the end every token is given to the packet it is matched with.
 * Returns the tokens matched with none although none was lost. */
static int tokens_finish(void) {
  expect_t *pick[MAX_TOKENS];
  int at, j, none = 0;
  tokens_settle();
  for (at = 0; at < num_tokens; at++) token_refresh(&tokens[at]);
  tokens_match(-1, 1);
  for (at = 0; at < num_tokens; at++) pick[at] = NULL;
  for (j = 0; j < match_count; j++)
    if (match_owner[j] >= 0) pick[match_owner[j]] = match_entry[j];
  for (at = 0; at < num_tokens; at++) {
    const token_t *t = &tokens[at];
    if (pick[at]) {
      printf("MODEL equal word on <%d,%d> given at the end to packet %u from <%d,%d>\n", t->port,
             t->vc, pick[at]->seq, pick[at]->in_port, pick[at]->in_vc);
      take(pick[at], t->port);
    } else if (!t->lost) {
      none++;
    }
  }
  num_tokens = 0;
  return none;
}

/* First token on the output VC, not marked in used, that holds the entry as
 * a live candidate, or -1 */
static int token_find(const expect_t *e, int port, int vc, const int *used) {
  int at, j;
  for (at = 0; at < num_tokens; at++) {
    const token_t *t = &tokens[at];
    if ((used && used[at]) || t->port != port || t->vc != vc) continue;
    for (j = 0; j < t->num; j++)
      if (token_live(t, &t->cand[j]) == e) return at;
  }
  return -1;
}

/* Entries of one input ahead of item upto that block it on the output VC
 * were each delivered as an equal word if every one is a candidate of a
 * token of its own. With apply the tokens are given to them. */
static int tokens_cover(expect_list_t *list, int upto, int port, int vc, int order, int apply) {
  int used[MAX_TOKENS];
  expect_t *ahead[MAX_TOKENS];
  int i, at, n = 0;
  memset(used, 0, sizeof used);
  for (i = list->head; i < upto; i++) {
    expect_t *e = list->item[i];
    if (!waits_on(e, port, vc) || e->order != order || e->kind == KIND_GROUP ||
        (e->optional & (1u << port)))
      continue;
    at = token_find(e, port, vc, used);
    if (at < 0 || n == MAX_TOKENS) return 0;
    used[at] = 1;
    ahead[n++] = e;
  }
  if (n == 0 || !apply) return n > 0;
  for (at = num_tokens - 1; at >= 0; at--)
    if (used[at]) token_drop(at);
  for (i = 0; i < n; i++) token_give(ahead[i], port);
  return 1;
}

/* A whole packet taken by the output VC */
static int deliver(expect_t *e, int port, int vc, int end_marker) {
  snprintf(message, sizeof message, "from <%d,%d> packet %u", e->in_port, e->in_vc, e->seq);
  count_packet(GRM_PACKETS_TX, port, vc, end_marker);
  claims_see(e, port, vc);
  tokens_see(e, port, vc);
  take(e, port);
  return claims_checked();
}

/* ============================================================================
 * Cut and dropped packets
 * ============================================================================ */
/* A packet counts once as spilled, however many of its branches lose words,
 * so the first loss marks every entry of the packet still listed */
static void spill_once(const expect_t *e) {
  expect_list_t *list = &lists[e->in_port][e->in_vc];
  int in_port = e->in_port, in_vc = e->in_vc, i;
  unsigned seq = e->seq;
  if (e->spilled) return;
  for (i = list->head; i < list->tail; i++)
    if (list->item[i]->seq == seq) list->item[i]->spilled = 1;
  model_spill_packet(in_port, in_vc);
}

/* Bytes a branch still expects: the whole packet, or the bytes accepted so
 * far of a packet still being received */
static const unsigned char *branch_want(const expect_t *e, int port, int *want_len,
                                        int *want_marker) {
  const input_t *in;
  int skip;
  if (e->complete) {
    *want_len = expected_len(e, port);
    *want_marker = e->marker;
    return expected_bytes(e, port);
  }
  in = &inputs[e->in_port][e->in_vc];
  skip = (e->del & (1u << port)) && in->len > 0;
  *want_len = in->len - skip;
  *want_marker = -1;
  return in->bytes + skip;
}

/* A closed branch delivers a prefix of its bytes and an EEP. Only the oldest
 * undelivered packet of each input for this output VC may be cut, and a packet
 * still being received is compared with the bytes accepted so far. */
static int cut_match(int port, int vc, const svOpenArrayHandle bytes, int len, int end_marker) {
  int p, v, i;
  if (len == 0) return claim_new(port, vc);
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      int behind = 0;
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        const unsigned char *want;
        int want_len, want_marker;
        if (!waits_on(e, port, vc)) continue;
        /* As in the order check, an entry that must arrive here hides the
         * later ones of its input, unless EEPs alone can have closed it */
        if (behind && !claims_cover(list, i, port, vc, 0)) break;
        want = branch_want(e, port, &want_len, &want_marker);
        if (model_spill_cut(p, v, port, want, want_len, want_marker, bytes, len, end_marker)) {
          if (behind) claims_cover(list, i, port, vc, 1);
          spill_once(e);
          count_packet(GRM_PACKETS_TX, port, vc, end_marker);
          snprintf(message, sizeof message, "from <%d,%d> packet %u, cut after %d bytes", p, v,
                   e->seq, len);
          claims_see(e, port, vc);
          take(e, port);
          return 1;
        }
        if (must_arrive(e, port)) behind = 1;
      }
    }
  return 0;
}

/* A link loss discards the part of a branch that the codec of the output
 * port had received, and the router discards the rest, so the packet counts
 * as spilled. When the rest was only the end word, on the pins in the cycle
 * the port fell and void at the codec, the router discarded nothing and the
 * packet is not spilled. The part is whole words of the oldest entry waiting
 * on the output VC whose bytes it begins. Returns 0 when no entry matches. */
int model_output_lost(int port, int vc, const svOpenArrayHandle bytes, int len, int end_void) {
  int p, v, i, k;
  if (!port_ok(port) || !vc_ok(vc) || len <= 0 || len % 8 != 0) return 0;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        const unsigned char *want;
        int want_len, want_marker;
        if (!waits_on(e, port, vc)) continue;
        want = branch_want(e, port, &want_len, &want_marker);
        for (k = 0; k < len && k < want_len; k++)
          if (*(const unsigned char *)svGetArrElemPtr1(bytes, k) != want[k]) break;
        if (k == len && len <= want_len) {
          if (!end_void) spill_once(e);
          return 1;
        }
        if (must_arrive(e, port)) break;
      }
    }
  return 0;
}

/* Packets of an input port still owed need not arrive, as after a flush */
void model_drop_input(int port) {
  int v, i;
  if (!port_ok(port)) return;
  for (v = 0; v < GRM_VCS; v++) {
    expect_list_t *list = &lists[port][v];
    for (i = list->head; i < list->tail; i++) {
      expect_t *e = list->item[i];
      if (e->done) continue;
      e->done = 1;
      counts[GRM_COUNT_FLUSHED]++;
    }
    list_trim(list);
  }
  claims_settle();
}

/* An entry that later entries of its input and order key on the output VC
 * must wait for. A group entry may still leave by another port and an
 * optional one may never come, so neither blocks. */
static int blocks(const expect_t *e, int port) {
  return e->kind != KIND_GROUP && !(e->optional & (1u << port));
}

#define MAX_KEYS     8
#define MAX_ELIGIBLE 64

static int tokens_on(int port, int vc) {
  int at, n = 0;
  for (at = 0; at < num_tokens; at++) n += tokens[at].port == port && tokens[at].vc == vc;
  return n;
}

/* Whether the entry may have left as an earlier equal word */
static int token_holds(const expect_t *e, int port, int vc) {
  return token_find(e, port, vc, NULL) >= 0;
}

int model_check_output(int port, int vc, const svOpenArrayHandle bytes, int len,
                       int end_marker) {
  expect_t *late = NULL, *late_blocker = NULL, *closest = NULL;
  expect_t *covered = NULL, *eligible[MAX_ELIGIBLE];
  expect_list_t *covered_list = NULL, *late_list = NULL, *eligible_list[MAX_ELIGIBLE];
  int p, v, i, closest_prefix = -1, pending = 0, covered_at = 0, late_at = 0;
  int num_eligible = 0, held = 0, eligible_at[MAX_ELIGIBLE], eligible_behind[MAX_ELIGIBLE];

  matched_input = -1;
  message[0] = '\0';
  token_note[0] = '\0';
  if (!port_ok(port) || !vc_ok(vc)) {
    snprintf(message, sizeof message, "output <%d,%d> is outside the switch", port, vc);
    return GRM_CHECK_UNEXPECTED;
  }

  /* Every entry that may take the word now, first of its input and key or
   * behind entries that may each have left as an earlier equal word */
  if (num_tokens > 0) held = tokens_on(port, vc);
  for (p = 0; p < GRM_PORTS; p++) {
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      expect_t *blocker[MAX_KEYS];
      int key[MAX_KEYS], stopped[MAX_KEYS], skipped[MAX_KEYS];
      int num_keys = 0;
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        int prefix, k;
        if (!waits_on(e, port, vc)) continue;
        pending++;
        for (k = 0; k < num_keys && key[k] != e->order; k++) continue;
        if (k == num_keys) {
          /* more keys than slots share the last one, which only adds order */
          if (num_keys == MAX_KEYS) {
            k = MAX_KEYS - 1;
          } else {
            key[k] = e->order;
            blocker[k] = NULL;
            stopped[k] = 0;
            skipped[k] = 0;
            num_keys++;
          }
        }
        if (stopped[k]) continue;
        prefix = e->complete ? compare(e, port, bytes, len, end_marker) : 0;
        if (prefix < 0 && !blocker[k]) {
          if (num_eligible < MAX_ELIGIBLE) {
            eligible[num_eligible] = e;
            eligible_list[num_eligible] = list;
            eligible_at[num_eligible] = i;
            eligible_behind[num_eligible++] = skipped[k] > 0;
          }
        } else if (prefix < 0) {
          /* Packets ahead of it that EEPs alone can have closed */
          if (!covered && claims_cover(list, i, port, vc, 0)) {
            covered = e;
            covered_list = list;
            covered_at = i;
          } else if (!late) {
            late = e;
            late_blocker = blocker[k];
            late_list = list;
            late_at = i;
          }
          stopped[k] = 1;
          continue;
        } else if (prefix > closest_prefix) {
          closest_prefix = prefix;
          closest = e;
        }
        /* an equal entry that blocks hides the later ones of its key */
        if (!blocker[k] && blocks(e, port)) {
          if (skipped[k] < held && token_holds(e, port, vc)) {
            skipped[k]++;
            continue;
          }
          blocker[k] = e;
          stopped[k] = prefix < 0;
        }
      }
    }
  }

  /* One that is behind packets held in tokens takes those tokens */
  if (num_eligible == 1) {
    expect_t *e = eligible[0];
    if (!eligible_behind[0] ||
        tokens_cover(eligible_list[0], eligible_at[0], port, vc, e->order, 1))
      return deliver(e, port, vc, end_marker);
    snprintf(message, sizeof message,
             "packet %u from <%d,%d> arrived on <%d,%d> ahead of earlier packets of the same "
             "input that equal words held for them cannot all have been",
             e->seq, e->in_port, e->in_vc, port, vc);
    take(e, port);
    return GRM_CHECK_ORDER;
  }
  if (num_eligible > 1) {
    if (token_new(port, vc, eligible, num_eligible)) return claims_checked();
    /* No room for a token, so one that must arrive here goes first */
    for (i = 0; i < num_eligible; i++)
      if (!eligible_behind[i] && must_arrive(eligible[i], port))
        return deliver(eligible[i], port, vc, end_marker);
    for (i = 0; i < num_eligible; i++)
      if (!eligible_behind[i]) return deliver(eligible[i], port, vc, end_marker);
    return deliver(eligible[0], port, vc, end_marker);
  }

  if (covered) {
    claims_cover(covered_list, covered_at, port, vc, 1);
    return deliver(covered, port, vc, end_marker);
  }

  /* Packets ahead of it that arrived as equal words held in tokens */
  if (late && tokens_cover(late_list, late_at, port, vc, late->order, 1))
    return deliver(late, port, vc, end_marker);

  if (late) {
    if (late_blocker->complete)
      snprintf(message, sizeof message,
               "packet %u from <%d,%d> arrived on <%d,%d> ahead of packet %u (%d bytes + %s, "
               "address %d) from the same input",
               late->seq, late->in_port, late->in_vc, port, vc, late_blocker->seq,
               late_blocker->len, marker_name(late_blocker->marker),
               late_blocker->len > 0 ? late_blocker->bytes[0] : -1);
    else
      snprintf(message, sizeof message,
               "packet %u from <%d,%d> arrived on <%d,%d> ahead of packet %u (still being "
               "received) from the same input",
               late->seq, late->in_port, late->in_vc, port, vc, late_blocker->seq);
    take(late, port);
    return GRM_CHECK_ORDER;
  }

  if (end_marker == GRM_CTRL_EEP && cut_match(port, vc, bytes, len, end_marker))
    return claims_checked();

  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        int w;
        if (e->done || !e->complete || !(e->cand & (1u << port))) continue;
        w = e->out_vc[port];
        if (w == vc || compare(e, port, bytes, len, end_marker) >= 0) continue;
        snprintf(message, sizeof message,
                 "packet %u from <%d,%d> arrived on <%d,%d>, expected on VC %d (%d bytes, %s)",
                 e->seq, e->in_port, e->in_vc, port, vc, w, len, marker_name(end_marker));
        return GRM_CHECK_WRONG_VC;
      }
    }

  if (closest) {
    int want_len = expected_len(closest, port);
    const unsigned char *want = expected_bytes(closest, port);
    int n = snprintf(message, sizeof message,
                     "%d bytes + %s on <%d,%d> match none of %d expected packets; closest is "
                     "packet %u from <%d,%d> (%d bytes + %s",
                     len, marker_name(end_marker), port, vc, pending, closest->seq,
                     closest->in_port, closest->in_vc, want_len,
                     closest->complete ? marker_name(closest->marker) : "incomplete");
    if (n > 0 && n < (int)sizeof message) {
      if (closest_prefix < len && closest_prefix < want_len)
        snprintf(message + n, sizeof message - (size_t)n,
                 "), first difference at byte %d: got 0x%02x, expected 0x%02x", closest_prefix,
                 *(const unsigned char *)svGetArrElemPtr1(bytes, closest_prefix),
                 want[closest_prefix]);
      else
        snprintf(message + n, sizeof message - (size_t)n, "), equal over the first %d bytes",
                 closest_prefix);
    }
    return GRM_CHECK_MISMATCH;
  }

  snprintf(message, sizeof message, "%d bytes + %s on <%d,%d>: nothing expected there", len,
           marker_name(end_marker), port, vc);
  return GRM_CHECK_UNEXPECTED;
}

const char *model_message(void) { return message; }

int model_matched_input(void) { return matched_input; }

void model_flush_output(int port) {
  int p, v, i, at;
  if (!port_ok(port)) return;
  for (at = num_claims - 1; at >= 0; at--)
    if (claims[at].port == port) claim_drop(at);
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        if (e->done || !(e->cand & (1u << port))) continue;
        e->cand &= ~(1u << port);
        if (e->cand == 0) {
          e->done = 1;
          counts[GRM_COUNT_FLUSHED]++;
        }
      }
      list_trim(list);
    }
  claims_settle();
}

/* A port that goes down in random traffic may or may not carry the packets
 * that were routed to it before, depending on whether their branch was
 * connected. Those branches become optional, and a group entry with the port
 * among its candidates becomes optional on every port. */
void model_loosen_output(int port) {
  int p, v, i;
  if (!port_ok(port)) return;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        expect_t *e = list->item[i];
        if (e->done || !(e->cand & (1u << port))) continue;
        e->optional |= e->kind == KIND_GROUP ? e->cand : 1u << port;
        if (!owed_ports(e)) counts[GRM_COUNT_FLUSHED]++;
      }
    }
  claims_settle();
}

/* The oldest packet of an input VC that has no branch delivered yet is
 * looked up again with the live tables, as after a commit that made its
 * lookup stale. Its new entries take the place of the old ones in the list.
 * Returns the number of new entries, 0 when it is now spilled, and -1 when
 * no such packet exists. */
int model_reroute(int port, int vc) {
  expect_list_t *list;
  input_t *in;
  expect_t *first = NULL, *fresh[GRM_PORTS];
  expect_t **kept;
  unsigned seq;
  int i, j, n, count;

  if (!port_ok(port) || !vc_ok(vc)) return -1;
  list = &lists[port][vc];
  in = &inputs[port][vc];
  for (i = list->head; i < list->tail; i++)
    if (!list->item[i]->done) {
      first = list->item[i];
      break;
    }
  if (!first) return -1;
  seq = first->seq;
  for (i = list->head; i < list->tail; i++)
    if (list->item[i]->seq == seq && list->item[i]->done) return -1;
  if (!first->complete && !(in->open && in->seq == seq)) return -1;

  /* new_expect may move the list, so the old entries are copied first */
  count = list->tail - list->head;
  kept = (expect_t **)malloc((size_t)(count + GRM_PORTS + 1) * sizeof(expect_t *));
  if (!kept) {
    fprintf(stderr, "grm_model: out of memory\n");
    exit(1);
  }
  memcpy(kept, list->item + list->head, (size_t)count * sizeof(expect_t *));

  n = route_packet(port, vc, first->complete ? first->bytes[0] : in->bytes[0], seq, fresh);
  if (n < 0) {
    n = 0;
    counts[GRM_COUNT_SPILLED]++;
  }
  for (j = 0; j < n; j++) {
    fresh[j]->stamp = first->stamp;
    fresh[j]->order = first->order;
    fresh[j]->complete = first->complete;
    if (first->complete) {
      fresh[j]->len = first->len;
      fresh[j]->marker = first->marker;
      fresh[j]->bytes = (unsigned char *)malloc((size_t)first->len);
      if (!fresh[j]->bytes) {
        fprintf(stderr, "grm_model: out of memory\n");
        exit(1);
      }
      memcpy(fresh[j]->bytes, first->bytes, (size_t)first->len);
    }
  }
  if (!first->complete) {
    in->num_exp = n;
    for (j = 0; j < n; j++) in->exp[j] = fresh[j];
  }

  /* old entries of the packet out, new ones in at its place */
  list->head = list->tail = 0;
  for (i = 0; i < count; i++) {
    expect_t *e = kept[i];
    if (e == first)
      for (j = 0; j < n; j++) list_push(list, fresh[j]);
    if (e->seq == seq && !e->done)
      free_expect(e);
    else
      list_push(list, e);
  }
  free(kept);
  list_trim(list);
  claims_settle();
  return n;
}

/* ============================================================================
 * Status
 * ============================================================================ */
int model_expect_count_port(int port) {
  int p, v, i, n = 0;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        const expect_t *e = list->item[i];
        unsigned owed = owed_ports(e);
        if (owed && (port < 0 || (owed & (1u << port)))) n++;
      }
    }
  /* packets that equal words held in tokens can be */
  if (num_tokens > 0) n -= tokens_match(port, 0);
  return n;
}

int model_expect_count(void) { return model_expect_count_port(-1); }

/* Packets of an input VC with a branch that was made optional and never
 * arrived. The switch may have spilled each of them or not. */
static int loose_packets(int port, int vc) {
  expect_list_t *list = &lists[port][vc];
  unsigned last = 0;
  int i, n = 0, any = 0;
  for (i = list->head; i < list->tail; i++) {
    const expect_t *e = list->item[i];
    if (e->done || !e->complete || !e->optional || owed_ports(e)) continue;
    if (any && e->seq == last) continue;
    last = e->seq;
    any = 1;
    n++;
  }
  return n;
}

void model_void_tail(int port, int vc, int marker) {
  if (port_ok(port) && vc_ok(vc)) count_packet(GRM_PACKETS_VOID, port, vc, marker);
}

int model_packet_count(int which, int port, int vc) {
  if (!port_ok(port) || !vc_ok(vc) || which < 0 || which > GRM_PACKETS_VOID_EEP) return -1;
  if (which == GRM_PACKETS_LOOSE) return loose_packets(port, vc);
  return (int)packets[which][port][vc];
}

int model_count(int which) {
  if (which == GRM_COUNT_OUTSTANDING) return model_expect_count();
  if (which < 0 || which > GRM_COUNT_EQUAL) return 0;
  return (int)counts[which];
}

/* At the end, the first claim of an output VC that is still open can only
 * be left with several candidates that never arrived, which a fall of the
 * port made optional. It is given to one that must arrive if there is one,
 * and otherwise to the oldest, until no claim has a candidate. */
static void claims_finish(void) {
  int again = 1;
  while (again) {
    int at;
    again = 0;
    claims_settle();
    for (at = 0; at < num_claims && !again; at++) {
      expect_t **got, *pick = NULL;
      int i, j, n, first = 1;
      for (i = 0; i < at; i++)
        if (claims[i].port == claims[at].port && claims[i].vc == claims[at].vc) first = 0;
      if (!first) continue;
      n = claim_candidates(at, 1, NULL);
      if (n == 0) continue;
      got = (expect_t **)malloc((size_t)n * sizeof(expect_t *));
      if (!got) {
        fprintf(stderr, "grm_model: out of memory\n");
        exit(1);
      }
      claim_candidates(at, 1, got);
      for (j = 0; j < n; j++) {
        int must = must_arrive(got[j], claims[at].port);
        int pick_must = pick && must_arrive(pick, claims[at].port);
        if (!pick || (must && !pick_must) || (must == pick_must && got[j]->stamp < pick->stamp))
          pick = got[j];
      }
      free(got);
      printf("MODEL EEP alone on <%d,%d> given at the end to packet %u from <%d,%d>\n",
             claims[at].port, claims[at].vc, pick->seq, pick->in_port, pick->in_vc);
      claim_cut(pick, claims[at].port);
      claim_drop(at);
      again = 1;
    }
  }
}

int model_unmatched_report(int limit) {
  int p, v, i, q, n, none;
  claims_finish();
  none = tokens_finish();
  n = 0;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VCS; v++) {
      expect_list_t *list = &lists[p][v];
      for (i = list->head; i < list->tail; i++) {
        const expect_t *e = list->item[i];
        char where[128];
        int pos = 0;
        if (!owed_ports(e)) continue;
        n++;
        if (n > limit) continue;
        for (q = 0; q < GRM_PORTS && pos < (int)sizeof where - 16; q++)
          if (e->cand & (1u << q))
            pos += snprintf(where + pos, sizeof where - (size_t)pos, "%s<%d,%d>",
                            pos ? " or " : "", q, e->out_vc[q]);
        where[pos] = '\0';
        printf("MODEL unmatched: packet %u from <%d,%d>, %d bytes + %s, to %s\n", e->seq,
               e->in_port, e->in_vc, e->len, e->complete ? marker_name(e->marker) : "incomplete",
               where);
      }
    }
  for (i = 0; i < num_claims; i++) {
    n++;
    if (n <= limit)
      printf("MODEL unmatched: EEP alone on <%d,%d> given to no packet\n", claims[i].port,
             claims[i].vc);
  }
  for (i = 0; i < none; i++) {
    n++;
    if (n <= limit) printf("MODEL unmatched: a word equal to several packets given to none\n");
  }
  fflush(stdout);
  return n;
}

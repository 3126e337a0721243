/* ============================================================================
 * grm_model_spill.c : timeouts, cut branches and spill counts
 * ============================================================================ */

#include <string.h>
#include "grm_model.h"

/* ============================================================================
 * State
 * ============================================================================ */
typedef struct {
  int src_stall;
  int sink_stall;
} timeout_t;

static timeout_t shadow_timeout[GRM_PORTS];
static timeout_t live_timeout[GRM_PORTS];
static int       timeout_dirty[GRM_PORTS];
static int       cut_allowed[GRM_PORTS];

static long      spills[GRM_PORTS][GRM_VCS];
static long      route_errors[GRM_PORTS];
static long      ecc_fatal[GRM_PORTS];
static int       ecc_cut[GRM_PORTS][GRM_VCS];
static long      cuts;

static int port_ok(int port) { return port >= 0 && port < GRM_PORTS; }

/* ============================================================================
 * Hooks of the core model
 * ============================================================================ */
void model_spill_reset(void) {
  memset(shadow_timeout, 0, sizeof shadow_timeout);
  memset(live_timeout, 0, sizeof live_timeout);
  memset(timeout_dirty, 0, sizeof timeout_dirty);
  memset(cut_allowed, 0, sizeof cut_allowed);
  memset(spills, 0, sizeof spills);
  memset(route_errors, 0, sizeof route_errors);
  memset(ecc_fatal, 0, sizeof ecc_fatal);
  memset(ecc_cut, 0, sizeof ecc_cut);
  cuts = 0;
}

void model_spill_commit(void) {
  int p;
  for (p = 0; p < GRM_PORTS; p++)
    if (timeout_dirty[p]) live_timeout[p] = shadow_timeout[p];
  memset(timeout_dirty, 0, sizeof timeout_dirty);
}

/* Every packet spilled at its lookup is also a routing error */
void model_spill_lookup(int port, int vc) {
  if (!port_ok(port) || vc < 0 || vc >= GRM_VCS) return;
  spills[port][vc]++;
  route_errors[port]++;
}

/* Whether a branch of the input VC's packet to out_port can have been closed:
 * by a live timer, a flush of the input port, or an uncorrectable word of the
 * input VC that replaced the rest with EEP */
static int cut_possible(int in_port, int in_vc, int out_port) {
  return live_timeout[in_port].src_stall || live_timeout[out_port].sink_stall ||
         cut_allowed[in_port] || ecc_cut[in_port][in_vc];
}

/* A packet that lost words on any branch, counted once by the core model,
 * which marks every branch of the packet */
void model_spill_packet(int in_port, int in_vc) {
  if (!port_ok(in_port) || in_vc < 0 || in_vc >= GRM_VCS) return;
  ecc_cut[in_port][in_vc] = 0;
  spills[in_port][in_vc]++;
}

/* A delivery of whole words of the branch's bytes followed by an EEP word is
 * a closed branch. It is accepted only where a live timer or a flush of the
 * input port can close the branch, or where an uncorrectable word of the input
 * VC replaced the rest with EEP. The EOP word alone may be the part lost. Cuts
 * count branches. */
int model_spill_cut(int in_port, int in_vc, int out_port,
                    const unsigned char *want, int want_len, int want_marker,
                    const svOpenArrayHandle bytes, int len, int end_marker) {
  int i;

  if (!port_ok(in_port) || !port_ok(out_port) || in_vc < 0 || in_vc >= GRM_VCS) return 0;
  if (end_marker != GRM_CTRL_EEP || len < 0 || len % 8 != 0 || len > want_len) return 0;
  if (len == want_len && want_marker == GRM_CTRL_EEP) return 0;
  if (!cut_possible(in_port, in_vc, out_port)) return 0;
  for (i = 0; i < len; i++)
    if (*(const unsigned char *)svGetArrElemPtr1(bytes, i) != want[i]) return 0;
  ecc_cut[in_port][in_vc] = 0;
  cuts++;
  return 1;
}

/* An EEP alone, which can close any packet that could be cut before its
 * first word on the branch. The packet is chosen later, so the branch is
 * counted now and the spill when it is chosen. */
int model_spill_bare_ok(int in_port, int in_vc, int out_port, int want_len, int want_marker) {
  if (!port_ok(in_port) || !port_ok(out_port) || in_vc < 0 || in_vc >= GRM_VCS) return 0;
  if (want_len == 0 && want_marker == GRM_CTRL_EEP) return 0;
  return cut_possible(in_port, in_vc, out_port);
}

void model_spill_bare_branch(void) { cuts++; }

/* ============================================================================
 * Configuration and status
 * ============================================================================ */
void model_set_timeout(int port, int src_stall, int sink_stall) {
  if (!port_ok(port)) return;
  shadow_timeout[port].src_stall = src_stall & 0xFFFFF;
  shadow_timeout[port].sink_stall = sink_stall & 0xFFFFF;
  timeout_dirty[port] = 1;
}

void model_allow_cut(int port, int allow) {
  if (port_ok(port)) cut_allowed[port] = allow ? 1 : 0;
}

/* A flush of the port is under way, so its port_ready may fall */
int model_flush_expected(int port) { return port_ok(port) ? cut_allowed[port] : 0; }

int model_spill_count(int port, int vc) {
  if (!port_ok(port) || vc < 0 || vc >= GRM_VCS) return 0;
  return (int)spills[port][vc];
}

int model_route_error_count(int port) { return port_ok(port) ? (int)route_errors[port] : 0; }

/* One read of a word with a double-bit error in input VC <port,vc>. The next
 * packet of that VC delivered cut is the one holding the word. */
void model_ecc_fatal(int port, int vc) {
  if (!port_ok(port) || vc < 0 || vc >= GRM_VCS) return;
  ecc_fatal[port]++;
  ecc_cut[port][vc] = 1;
}

int model_ecc_fatal_count(int port) { return port_ok(port) ? (int)ecc_fatal[port] : 0; }

int model_cut_count(void) { return (int)cuts; }

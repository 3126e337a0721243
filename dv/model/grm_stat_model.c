/* ============================================================================
 * grm_stat_model.c : statistics counter predictions
 * ============================================================================ */

#include <string.h>
#include "grm_model.h"

/* Built as C++ by the simulator, so every entry point keeps C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define ST_COUNTERS 460
#define ST_RX       0
#define ST_RX_EEP   80
#define ST_TX       160
#define ST_TX_EEP   240
#define ST_SPILL    320
#define ST_PORT     400

#define ST_FRAMING  0
#define ST_CREDIT   1
#define ST_ROUTING  4
#define ST_INBAND   5

static unsigned counters[ST_COUNTERS];

typedef struct {
  int ports;
  int mode;
} st_route_t;

static st_route_t routes[GRM_ADDRS];

/* ============================================================================
 * Counters
 * ============================================================================ */
void stat_model_reset(void) {
  memset(counters, 0, sizeof counters);
  memset(routes, 0, sizeof routes);
}

void stat_model_add(int index, int n) {
  if (index >= 0 && index < ST_COUNTERS) counters[index] += (unsigned)n;
}

int stat_model_get(int index) {
  return (index >= 0 && index < ST_COUNTERS) ? (int)counters[index] : 0;
}

/* Committed single-mode routes, as the test sets them */
void stat_model_set_route(int la, int ports, int mode) {
  if (la < GRM_FIRST_LOG || la >= GRM_ADDRS) return;
  routes[la].ports = ports & 0x3ff;
  routes[la].mode = mode;
}

static void spill(int port, int vc) {
  counters[ST_SPILL + 8 * port + vc]++;
  counters[ST_PORT + 6 * port + ST_ROUTING]++;
}

/* ============================================================================
 * One packet at an input VC
 * ============================================================================
 * len counts the bytes kept before the end marker, after any framing error
 * has cut the packet. Returns the output port, or -1 when the packet is
 * discarded or spilled. */
int stat_model_packet(int port, int vc, int address, int len, int marker, int framing) {
  int q = -1, out_vc, a;

  if (port < 0 || port >= GRM_PORTS || vc < 0 || vc >= GRM_VCS) return -1;
  if (framing) counters[ST_PORT + 6 * port + ST_FRAMING]++;
  if (len == 0) return -1;

  counters[ST_RX + 8 * port + vc]++;
  if (marker == GRM_CTRL_EEP) counters[ST_RX_EEP + 8 * port + vc]++;

  if (address < GRM_PORTS) {
    q = address;
  } else if (address >= GRM_FIRST_LOG && routes[address].mode == GRM_MODE_SINGLE) {
    for (a = 0; a < GRM_PORTS; a++)
      if (routes[address].ports == (1 << a)) q = a;
  }
  if (q < 0) {
    spill(port, vc);
    return -1;
  }

  out_vc = model_out_vc(port, vc, q);
  if (out_vc < 0) {
    spill(port, vc);
    return -1;
  }
  if (q == GRM_CFG_PORT) return q;

  counters[ST_TX + 8 * q + out_vc]++;
  if (marker == GRM_CTRL_EEP) counters[ST_TX_EEP + 8 * q + out_vc]++;
  return q;
}

#ifdef __cplusplus
}
#endif

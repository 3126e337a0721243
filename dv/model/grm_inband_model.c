/* ============================================================================
 * grm_inband_model.c : register image, in-band commands and replies
 * ============================================================================ */

#include <stdio.h>
#include <string.h>
#include "grm_model.h"

/* Built as C++ by the simulator, so every entry point keeps C linkage */
#ifdef __cplusplus
extern "C" {
#endif

void bc_model_set_bcast(int chan, int value);
void bc_model_commit(void);

#define IB_MAX_WORDS  64
#define IB_MAX_PATH   16
#define IB_MAX_REPLY  1024

#define IB_OP_READ    1
#define IB_OP_WRITE   2

#define IB_DONE       0
#define IB_REJECTED   1
#define IB_UNKNOWN    2

#define ERR_VN_MAP    0x01
#define ERR_ROUTE     0x02
#define ERR_ADDR      0x08
#define ERR_SCRUB     0x10
#define ERR_INBAND    0x40

/* ============================================================================
 * Register image
 * ============================================================================ */
typedef struct {
  unsigned port_ctrl[GRM_PORTS];
  unsigned timeout[2 * GRM_PORTS];
  unsigned bcast[32];
  unsigned vn_map[GRM_PORTS * GRM_VCS];
  unsigned route[GRM_ADDRS];
} image_t;

static image_t shadow;
static image_t written;
static image_t live;
static unsigned vn_inv_written[GRM_PORTS * GRM_VNS];
static unsigned live_vn_inv[GRM_PORTS * GRM_VNS];
static unsigned scrub_info;
static unsigned commit_cnt;
static unsigned mcast_wait;
static unsigned time_chan;
static unsigned bc_quiet;
static unsigned bc_tx[3];
static unsigned error_bits;
static unsigned error_addr;
static int dirty;

static unsigned char reply[IB_MAX_REPLY];
static int reply_len;
static char message[256];

static int popcount(unsigned x) {
  int n = 0;
  while (x) {
    n += (int)(x & 1u);
    x >>= 1;
  }
  return n;
}

static unsigned inverse(int p, int n);

void ib_model_reset(void) {
  int p, v;
  memset(&shadow, 0, sizeof shadow);
  for (p = 0; p < GRM_PORTS; p++) {
    shadow.port_ctrl[p] = 0x7001;
    for (v = 0; v < GRM_VCS; v++) shadow.vn_map[8 * p + v] = 0x100 | (unsigned)v;
  }
  memset(&written, 0, sizeof written);
  memset(vn_inv_written, 0, sizeof vn_inv_written);
  live = shadow;
  for (p = 0; p < GRM_PORTS; p++)
    for (v = 0; v < GRM_VNS; v++) live_vn_inv[GRM_VNS * p + v] = inverse(p, v);
  scrub_info = 0;
  commit_cnt = 0;
  mcast_wait = 64;
  time_chan = 0;
  bc_quiet = 0;
  memset(bc_tx, 0, sizeof bc_tx);
  error_bits = 0;
  error_addr = 0;
  dirty = 0;
  reply_len = 0;
}

/* VN_INV word of port p and VN n from the shadow VN_MAP */
static unsigned inverse(int p, int n) {
  int v;
  for (v = 0; v < GRM_VCS; v++) {
    unsigned e = shadow.vn_map[8 * p + v];
    if ((e & 0x100) && (int)(e & 0x3f) == n) return 0x100 | (unsigned)v;
  }
  return 0;
}

static int reject(unsigned addr, unsigned bit) {
  error_bits |= bit;
  error_addr = addr & 0xffff;
  return IB_REJECTED;
}

/* Written shadow entries to the live image */
static void commit_image(void) {
  unsigned *from = (unsigned *)&shadow, *mark = (unsigned *)&written, *to = (unsigned *)&live;
  size_t i;
  for (i = 0; i < sizeof(image_t) / sizeof(unsigned); i++)
    if (mark[i]) to[i] = from[i];
  for (i = 0; i < GRM_PORTS * GRM_VNS; i++)
    if (vn_inv_written[i]) live_vn_inv[i] = inverse((int)i / GRM_VNS, (int)i % GRM_VNS);
  memset(&written, 0, sizeof written);
  memset(vn_inv_written, 0, sizeof vn_inv_written);
}

/* ============================================================================
 * Accesses, as APB with every strobe
 * ============================================================================ */
int ib_model_write(int address, int value) {
  unsigned addr = (unsigned)address & 0xffff, data = (unsigned)value;
  unsigned i;

  if (addr & 3) return reject(addr, ERR_ADDR);

  switch (addr) {
    case 0x0004:
      if (data & 1) {
        commit_image();
        model_commit();
        bc_model_commit();
        commit_cnt = (commit_cnt + 1) & 0xffff;
        dirty = 0;
      }
      return IB_DONE;
    case 0x0010:
      error_bits &= ~(data & 0x7f);
      return IB_DONE;
    case 0x0020:
      mcast_wait = data & 0xffff;
      return IB_DONE;
    case 0x0024:
      time_chan = data & 0x11f;
      return IB_DONE;
    case 0x0038:
      bc_quiet = data & 0xffff;
      return IB_DONE;
    case 0x0040:
    case 0x0044:
      bc_tx[(addr - 0x40) / 4] = data;
      return IB_DONE;
    case 0x0000:
    case 0x0008:
    case 0x000C:
    case 0x0014:
    case 0x0028:
    case 0x002C:
    case 0x0030:
    case 0x0050:
    case 0x0054:
    case 0x0058:
      return reject(addr, ERR_ADDR);
    default:
      break;
  }

  if (addr >= 0x0080 && addr < 0x00A8) {
    i = (addr - 0x0080) / 4;
    if (((data >> 8) & 0x7f) > 112) return reject(addr, ERR_ROUTE);
    shadow.port_ctrl[i] = data & 0x7f01;
    written.port_ctrl[i] = 1;
    model_set_port_enable((int)i, (int)(data & 1));
    dirty = 1;
    return IB_DONE;
  }
  if (addr >= 0x0100 && addr < 0x0150) {
    shadow.timeout[(addr - 0x0100) / 4] = data & 0xfffff;
    written.timeout[(addr - 0x0100) / 4] = 1;
    dirty = 1;
    return IB_DONE;
  }
  if (addr >= 0x0200 && addr < 0x0280) {
    i = (addr - 0x0200) / 4;
    shadow.bcast[i] = data & 0x03ffff01;
    written.bcast[i] = 1;
    bc_model_set_bcast((int)i, (int)shadow.bcast[i]);
    dirty = 1;
    return IB_DONE;
  }
  if (addr >= 0x0400 && addr < 0x0540) {
    unsigned before[GRM_VNS];
    int p, v, n, valid, w;
    i = (addr - 0x0400) / 4;
    p = (int)i / GRM_VCS;
    v = (int)i % GRM_VCS;
    n = (int)(data & 0x3f);
    valid = (data >> 8) & 1;
    if (valid)
      for (w = 0; w < GRM_VCS; w++)
        if (w != v && (shadow.vn_map[8 * p + w] & 0x100) &&
            (int)(shadow.vn_map[8 * p + w] & 0x3f) == n)
          return reject(addr, ERR_VN_MAP);
    for (w = 0; w < GRM_VNS; w++) before[w] = inverse(p, w);
    shadow.vn_map[i] = data & 0x13f;
    written.vn_map[i] = 1;
    for (w = 0; w < GRM_VNS; w++)
      if (inverse(p, w) != before[w]) vn_inv_written[GRM_VNS * p + w] = 1;
    model_set_vn(p, v, n, valid);
    dirty = 1;
    return IB_DONE;
  }
  if (addr >= 0x0800 && addr < 0x0880) return reject(addr, ERR_ADDR);
  if (addr >= 0x0880 && addr < 0x0C00) {
    unsigned ports = data & 0x3ff, mode = (data >> 12) & 3, del = (data >> 16) & 0x3ff;
    i = (addr - 0x0800) / 4;
    if (mode == 3 || (mode == 0 && ports != 0 && popcount(ports) != 1) || (del & ~ports))
      return reject(addr, ERR_ROUTE);
    shadow.route[i] = data & 0x03ff33ff;
    written.route[i] = 1;
    model_set_route((int)i, (int)ports, (int)mode, (int)del);
    dirty = 1;
    return IB_DONE;
  }
  return reject(addr, ERR_ADDR);
}

/* IB_UNKNOWN marks a register whose value the image does not hold */
int ib_model_read(int address, int *value) {
  unsigned addr = (unsigned)address & 0xffff;
  *value = 0;

  if (addr & 3) return reject(addr, ERR_ADDR);
  switch (addr) {
    case 0x0000: *value = 0x47520100; return IB_DONE;
    case 0x0004: return IB_DONE;
    case 0x0008: *value = (int)commit_cnt; return IB_DONE;
    case 0x0010: *value = (int)error_bits; return IB_DONE;
    case 0x0014: *value = (int)error_addr; return IB_DONE;
    case 0x0020: *value = (int)mcast_wait; return IB_DONE;
    case 0x0024: *value = (int)time_chan; return IB_DONE;
    case 0x0030: *value = (int)scrub_info; return IB_DONE;
    case 0x0038: *value = (int)bc_quiet; return IB_DONE;
    case 0x0040:
    case 0x0044: *value = (int)bc_tx[(addr - 0x40) / 4]; return IB_DONE;
    default: break;
  }
  if (addr >= 0x0080 && addr < 0x00A8) {
    *value = (int)shadow.port_ctrl[(addr - 0x0080) / 4];
    return IB_DONE;
  }
  if (addr >= 0x0100 && addr < 0x0150) {
    *value = (int)shadow.timeout[(addr - 0x0100) / 4];
    return IB_DONE;
  }
  if (addr >= 0x0200 && addr < 0x0280) {
    *value = (int)shadow.bcast[(addr - 0x0200) / 4];
    return IB_DONE;
  }
  if (addr >= 0x0400 && addr < 0x0540) {
    *value = (int)shadow.vn_map[(addr - 0x0400) / 4];
    return IB_DONE;
  }
  if (addr >= 0x0800 && addr < 0x0880) return IB_DONE;
  if (addr >= 0x0880 && addr < 0x0C00) {
    *value = (int)shadow.route[(addr - 0x0800) / 4];
    return IB_DONE;
  }
  if (addr >= 0x1000 && addr < 0x1A00) {
    unsigned j = (addr - 0x1000) / 4;
    *value = (int)inverse((int)(j / GRM_VNS), (int)(j % GRM_VNS));
    return IB_DONE;
  }
  if (addr >= 0x2000 && addr < 0x2730) return IB_UNKNOWN;
  if (addr < 0x005C) return IB_UNKNOWN;
  return reject(addr, ERR_ADDR);
}

int ib_model_dirty(void) { return dirty; }

/* ============================================================================
 * Live tables and the scrubber
 * ============================================================================ */
/* Entry of a table register in the live image, in the register's format.
 * Returns 0 for a table address the image does not hold. */
static unsigned *live_entry(unsigned addr, unsigned **mark) {
  if (addr >= 0x0080 && addr < 0x00A8) {
    *mark = &written.port_ctrl[(addr - 0x0080) / 4];
    return &live.port_ctrl[(addr - 0x0080) / 4];
  }
  if (addr >= 0x0100 && addr < 0x0150) {
    *mark = &written.timeout[(addr - 0x0100) / 4];
    return &live.timeout[(addr - 0x0100) / 4];
  }
  if (addr >= 0x0200 && addr < 0x0280) {
    *mark = &written.bcast[(addr - 0x0200) / 4];
    return &live.bcast[(addr - 0x0200) / 4];
  }
  if (addr >= 0x0400 && addr < 0x0540) {
    *mark = &written.vn_map[(addr - 0x0400) / 4];
    return &live.vn_map[(addr - 0x0400) / 4];
  }
  if (addr >= 0x0880 && addr < 0x0C00) {
    *mark = &written.route[(addr - 0x0800) / 4];
    return &live.route[(addr - 0x0800) / 4];
  }
  if (addr >= 0x1000 && addr < 0x1A00) {
    *mark = &vn_inv_written[(addr - 0x1000) / 4];
    return &live_vn_inv[(addr - 0x1000) / 4];
  }
  return 0;
}

/* Returns -1 for an address outside the live tables */
int ib_model_live(int address) {
  unsigned addr = (unsigned)address & 0xffff, *mark, *entry;
  if (addr & 3) return -1;
  if (addr >= 0x0800 && addr < 0x0880) return 0;
  entry = live_entry(addr, &mark);
  return entry ? (int)*entry : -1;
}

/* The scrubber repairs the live entry of a register after an upset: restored
 * as it was committed, or cleared when its shadow entry holds a write not yet
 * committed. Returns the repair (0 restored, 1 cleared), or -1 for an address
 * outside the live tables. */
int ib_model_scrub(int address) {
  unsigned addr = (unsigned)address & 0xffff, *mark, *entry = live_entry(addr, &mark);
  unsigned cleared, count = scrub_info >> 24;
  if ((addr & 3) || !entry) return -1;
  cleared = *mark ? 1u : 0u;
  if (cleared) *entry = 0;
  if (count < 255) count++;
  scrub_info = count << 24 | cleared << 16 | addr;
  error_bits |= ERR_SCRUB;
  return (int)cleared;
}

int ib_model_error(void) { return (int)error_bits; }

/* ============================================================================
 * Command packet, as received by the engine (address byte deleted)
 * ============================================================================
 * Returns the reply length, -1 for a refused packet and -2 for a command
 * that the image cannot answer. */
int ib_model_command(const svOpenArrayHandle bytes, int len, int marker) {
  int n, k, commands, pos;
  unsigned char b[8 * IB_MAX_WORDS];

  reply_len = 0;
  message[0] = '\0';
  if (len < 1 || marker != GRM_CTRL_EOP || (len + 1 + 7) / 8 > IB_MAX_WORDS) {
    error_bits |= ERR_INBAND;
    return -1;
  }
  for (k = 0; k < len; k++) b[k] = *(const unsigned char *)svGetArrElemPtr1(bytes, k);
  n = b[0];
  if (n > IB_MAX_PATH || len < 1 + n || (len - 1 - n) % 8 != 0) {
    error_bits |= ERR_INBAND;
    return -1;
  }
  commands = (len - 1 - n) / 8;

  for (k = 0; k < n; k++) reply[reply_len++] = b[1 + k];
  for (k = 0; k < commands; k++) {
    const unsigned char *c = b + 1 + n + 8 * k;
    int op = c[0], addr = c[2] | (c[3] << 8), status, data = 0, i;
    int wdata = (int)((unsigned)c[4] | ((unsigned)c[5] << 8) | ((unsigned)c[6] << 16) |
                      ((unsigned)c[7] << 24));
    if (c[1] != 0 || (op != IB_OP_READ && op != IB_OP_WRITE)) {
      status = IB_REJECTED;
    } else if (op == IB_OP_WRITE) {
      status = ib_model_write(addr, wdata);
    } else {
      status = ib_model_read(addr, &data);
      if (status == IB_UNKNOWN) {
        snprintf(message, sizeof message, "read of 0x%04x cannot be predicted", addr);
        return -2;
      }
    }
    pos = reply_len;
    reply[pos + 0] = (unsigned char)op;
    reply[pos + 1] = (unsigned char)status;
    reply[pos + 2] = (unsigned char)(addr & 0xff);
    reply[pos + 3] = (unsigned char)(addr >> 8);
    for (i = 0; i < 4; i++) reply[pos + 4 + i] = (unsigned char)((unsigned)data >> (8 * i));
    reply_len += 8;
  }
  return reply_len;
}

int ib_model_reply_byte(int index) {
  return (index >= 0 && index < reply_len) ? reply[index] : -1;
}

const char *ib_model_message(void) { return message; }

#ifdef __cplusplus
}
#endif

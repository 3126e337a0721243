/* ============================================================================
 * grm_model.h : transaction-level reference model of the switch
 * ============================================================================ */

#ifndef GRM_MODEL_H
#define GRM_MODEL_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Sizes and codes
 * ============================================================================ */
#define GRM_PORTS       10
#define GRM_VCS         8
#define GRM_VNS         64
#define GRM_ADDRS       256
#define GRM_FIRST_LOG   32
#define GRM_CFG_PORT    0

#define GRM_CTRL_FILL   0x00
#define GRM_CTRL_EOP    0x01
#define GRM_CTRL_EEP    0x02

#define GRM_MODE_SINGLE 0
#define GRM_MODE_MCAST  1
#define GRM_MODE_GROUP  2
#define GRM_MODE_RSVD   3

/* model_check_output results */
#define GRM_CHECK_OK         0
#define GRM_CHECK_UNEXPECTED 1
#define GRM_CHECK_MISMATCH   2
#define GRM_CHECK_ORDER      3
#define GRM_CHECK_WRONG_VC   4

/* model_count selectors */
#define GRM_COUNT_ACCEPTED    0
#define GRM_COUNT_SPILLED     1
#define GRM_COUNT_FRAMING     2
#define GRM_COUNT_EMPTY       3
#define GRM_COUNT_TO_CFG      4
#define GRM_COUNT_FLUSHED     5
#define GRM_COUNT_MATCHED     6
#define GRM_COUNT_OUTSTANDING 7
#define GRM_COUNT_CLOSED      8
#define GRM_COUNT_CREDIT      9
#define GRM_COUNT_EQUAL       10

/* model_packet_count selectors */
#define GRM_PACKETS_RX     0
#define GRM_PACKETS_RX_EEP 1
#define GRM_PACKETS_TX     2
#define GRM_PACKETS_TX_EEP 3
#define GRM_PACKETS_LOOSE  4
#define GRM_PACKETS_VOID     5
#define GRM_PACKETS_VOID_EEP 6

/* ============================================================================
 * Configuration mirror
 * ============================================================================ */
void model_reset(void);
int  model_set_vn(int port, int vc, int vn, int valid);
int  model_set_route(int la, int ports, int mode, int del_mask);
int  model_set_port_enable(int port, int enable);
void model_commit(void);
void model_set_link(int port, int up);
void model_set_uncertain(int port, int on);
int  model_vn_inv(int port, int vn);
int  model_out_vc(int in_port, int in_vc, int out_port);
int  model_port_enabled(int port);

/* ============================================================================
 * Traffic
 * ============================================================================ */
void model_input_word(int port, int vc, uint64_t data, int flag);
void model_input_packet(int port, int vc, const svOpenArrayHandle bytes, int len,
                        int end_marker);
void model_input_credit_error(int port, int vc, uint64_t data, int flag);
void model_input_close(int port, int vc);
void model_input_port_down(int port);
void model_set_order(int port, int vc, int key);
int  model_check_output(int port, int vc, const svOpenArrayHandle bytes, int len,
                        int end_marker);
const char *model_message(void);
int  model_matched_input(void);
void model_flush_output(int port);
void model_loosen_output(int port);
int  model_reroute(int port, int vc);

/* ============================================================================
 * Status
 * ============================================================================ */
int model_expect_count(void);
int model_expect_count_port(int port);
int model_count(int which);
int model_unmatched_report(int limit);
int model_packet_count(int which, int port, int vc);
void model_void_tail(int port, int vc, int marker);

/* ============================================================================
 * Spilled and cut packets
 * ============================================================================ */
void model_set_timeout(int port, int src_stall, int sink_stall);
void model_allow_cut(int port, int allow);
int  model_flush_expected(int port);
void model_drop_input(int port);
int  model_output_lost(int port, int vc, const svOpenArrayHandle bytes, int len);
int  model_spill_count(int port, int vc);
int  model_route_error_count(int port);
void model_ecc_fatal(int port, int vc);
int  model_ecc_fatal_count(int port);
int  model_cut_count(void);

/* Called by the core model */
void model_spill_reset(void);
void model_spill_commit(void);
void model_spill_lookup(int port, int vc);
void model_spill_packet(int in_port, int in_vc);
int  model_spill_cut(int in_port, int in_vc, int out_port,
                     const unsigned char *want, int want_len, int want_marker,
                     const svOpenArrayHandle bytes, int len, int end_marker);
int  model_spill_bare_ok(int in_port, int in_vc, int out_port, int want_len, int want_marker);
void model_spill_bare_branch(void);

#ifdef __cplusplus
}
#endif

#endif

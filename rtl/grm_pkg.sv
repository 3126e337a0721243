// ============================================================================
// grm_pkg.sv : Grommet-RSW sizes, types and constants
// ============================================================================

// Build sizes, overridden with +define for formal and reduced builds
`ifndef GRM_NUM_PORTS
`define GRM_NUM_PORTS 10
`endif
`ifndef GRM_NUM_VCS
`define GRM_NUM_VCS 8
`endif
`ifndef GRM_NUM_VNS
`define GRM_NUM_VNS 64
`endif
`ifndef GRM_BUF_WORDS
`define GRM_BUF_WORDS 512
`endif

package grm_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_PORTS     = `GRM_NUM_PORTS;
  localparam int unsigned NUM_VCS       = `GRM_NUM_VCS;
  localparam int unsigned NUM_VNS       = `GRM_NUM_VNS;
  localparam int unsigned BUF_WORDS     = `GRM_BUF_WORDS;
  localparam int unsigned NUM_BANKS     = 2;
  localparam int unsigned BANK_WORDS    = BUF_WORDS / NUM_BANKS;
  localparam int unsigned NUM_IN_VCS    = NUM_PORTS * NUM_VCS;
  localparam int unsigned NUM_LOOKUPS   = 2;
  localparam int unsigned NUM_BC_CHANS  = 32;
  localparam int unsigned NUM_LOG_ADDRS = 256;
  localparam int unsigned FIRST_LOG_ADDR = 32;

  localparam int unsigned PORT_W      = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned VC_W        = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;
  localparam int unsigned VN_W        = (NUM_VNS > 1) ? $clog2(NUM_VNS) : 1;
  localparam int unsigned BUF_ADDR_W  = $clog2(BUF_WORDS);
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned BUF_CNT_W   = BUF_ADDR_W + 1;

  // Port 0 is the configuration port and has no pins
  localparam int unsigned CFG_PORT = 0;

  // Index of the set bit of a one-hot VC vector, 0 when none is set
  function automatic logic [VC_W-1:0] vc_of_onehot(logic [NUM_VCS-1:0] onehot);
    vc_of_onehot = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (onehot[v]) vc_of_onehot = VC_W'(v);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Word format
  // --------------------------------------------------------------------------
  localparam int unsigned DATA_W     = 64;
  localparam int unsigned BYTES_W    = DATA_W / 8;
  localparam int unsigned WORD_W     = DATA_W + BYTES_W;
  localparam int unsigned ECC_W      = 8;
  localparam int unsigned ECC_WORD_W = WORD_W + ECC_W;

  typedef enum logic [7:0] {
    CTRL_FILL = 8'h00,
    CTRL_EOP  = 8'h01,
    CTRL_EEP  = 8'h02
  } ctrl_e;

  // Byte k of the word is data[8k+7:8k] with flag[k]; byte 0 goes first
  typedef struct packed {
    logic [BYTES_W-1:0] flag;
    logic [DATA_W-1:0]  data;
  } word_t;

  typedef struct packed {
    logic [ECC_W-1:0] check;
    word_t            word;
  } ecc_word_t;

  // --------------------------------------------------------------------------
  // Codec side of ports 1 and up
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
    word_t           word;
  } link_word_t;

  localparam int unsigned BC_MSG_W = 80;
  typedef logic [BC_MSG_W-1:0] bc_msg_t;

  // Broadcast message fields, byte 0 (channel) in the low bits
  localparam int unsigned BC_CHAN_W    = $clog2(NUM_BC_CHANS);
  localparam int unsigned BC_PAYLOAD_W = 64;
  localparam int unsigned BC_QUIET_W   = 16;
  typedef struct packed {
    logic [BC_PAYLOAD_W-1:0] payload;
    logic [7:0]              seq;
    logic [7:0]              chan;
  } bc_fields_t;

  // --------------------------------------------------------------------------
  // Routing modes and lookup errors
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_SINGLE = 2'd0,
    MODE_MCAST  = 2'd1,
    MODE_GAR    = 2'd2,
    MODE_RSVD   = 2'd3
  } route_mode_e;

  // A destination port that is down is judged by the allocator when the
  // result arrives, so it has no lookup error of its own
  typedef enum logic [2:0] {
    LKERR_NONE     = 3'd0,
    LKERR_BAD_PATH = 3'd1,
    LKERR_BAD_ROUTE = 3'd2,
    LKERR_NO_VC    = 3'd3,
    LKERR_PARITY   = 3'd4,
    LKERR_UNMAPPED = 3'd5
  } lookup_err_e;

  // --------------------------------------------------------------------------
  // Configuration tables (live copies, each entry with even parity)
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            parity;
    logic            valid;
    logic [VN_W-1:0] vn;
  } vn_entry_t;

  typedef struct packed {
    logic            parity;
    logic            valid;
    logic [VC_W-1:0] vc;
  } vn_inv_entry_t;

  typedef struct packed {
    logic                 parity;
    logic [NUM_PORTS-1:0] del_mask;
    route_mode_e          mode;
    logic [NUM_PORTS-1:0] ports;
  } route_entry_t;

  localparam int unsigned TIMEOUT_W = 20;
  typedef struct packed {
    logic [TIMEOUT_W-1:0] sink_stall;
    logic [TIMEOUT_W-1:0] src_stall;
  } timeout_entry_t;

  localparam int unsigned SHARE_W = 7;
  typedef struct packed {
    logic [SHARE_W-1:0] share_limit;
    logic               enable;
  } port_ctrl_t;

  localparam int unsigned BC_RATE_W = 8;
  typedef struct packed {
    logic [BC_RATE_W-1:0] rate;
    logic [NUM_PORTS-1:0] port_mask;
    logic                 enable;
  } bcast_entry_t;

  // Live copies of the entries above that have no parity bit of their own.
  // A timeout entry holds two registers, each with its own parity.
  typedef struct packed {
    logic           sink_parity;
    logic           src_parity;
    timeout_entry_t limits;
  } timeout_live_t;

  typedef struct packed {
    logic       parity;
    port_ctrl_t ctrl;
  } port_ctrl_live_t;

  typedef struct packed {
    logic         parity;
    bcast_entry_t chan;
  } bcast_live_t;

  localparam int unsigned COMMIT_CNT_W = 16;
  localparam int unsigned MCAST_WAIT_W = 16;

  // --------------------------------------------------------------------------
  // Descriptor of a buffered word, kept in the link RAM and the prefetch
  // queue. tail_past0 marks an end marker past byte 0 of the tail word.
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [BUF_ADDR_W-1:0] addr;
    logic                  head;
    logic [7:0]            addr_byte;
    logic                  tail;
    logic                  tail_past0;
  } desc_t;

  // rxp to ibuf, one accepted word per cycle (stage 1). close marks an
  // EEP-only word that ends an open packet in the VC's reserve word.
  typedef struct packed {
    logic            valid;
    logic            close;
    logic [VC_W-1:0] vc;
    ecc_word_t       ecc_word;
    logic            head;
    logic [7:0]      addr_byte;
    logic            tail;
    logic            tail_past0;
  } rx_write_t;

  // ibuf to xsch, one of the oldest WIN_DEPTH uncommitted words of an input
  // VC, entry 0 oldest
  localparam int unsigned WIN_DEPTH = 4;

  typedef struct packed {
    logic  valid;
    desc_t desc;
  } win_entry_t;

  // --------------------------------------------------------------------------
  // Lookup request and result
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    in_port;
    logic [VC_W-1:0]      in_vc;
    logic [7:0]           addr_byte;
  } lookup_req_t;

  typedef struct packed {
    logic                            valid;
    logic [PORT_W-1:0]               in_port;
    logic [VC_W-1:0]                 in_vc;
    route_mode_e                     mode;
    logic [NUM_PORTS-1:0]            ports;
    logic [NUM_PORTS-1:0][VC_W-1:0]  out_vc;
    logic [NUM_PORTS-1:0]            del_mask;
    lookup_err_e                     err;
    logic [COMMIT_CNT_W-1:0]         commit_tag;
    logic [VN_W-1:0]                 vn;
  } lookup_res_t;

  // --------------------------------------------------------------------------
  // Connection of one input VC, as held by conn and used by xsch. branches
  // names the output ports; out_vc and del_mask are read at those ports.
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                            valid;
    logic                            mcast;
    logic [NUM_PORTS-1:0]            branches;
    logic [NUM_PORTS-1:0][VC_W-1:0]  out_vc;
    logic [NUM_PORTS-1:0]            del_mask;
  } conn_t;

  // --------------------------------------------------------------------------
  // Match results
  // --------------------------------------------------------------------------
  // xsch to ibuf, per input port, from iteration 2 (stage 6): the read
  // launched at the end of the cycle. addr comes from a register, and only
  // valid and the selection of addr depend on the final match.
  typedef struct packed {
    logic                  valid;
    logic [VC_W-1:0]       vc;
    logic [BUF_ADDR_W-1:0] addr;
  } rd_launch_t;

  // xsch to ibuf, per input port, registered commit (stage 7): window entry
  // 0 of VC vc has reached its last branch, so it is freed and the window
  // advances. A commit may come without a read of its own, for a word whose
  // last owed branch was closed.
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } rd_commit_t;

  // xsch to xbar, per output port, registered at the end of the commit
  // (stage 7) with cancelled grants removed. kind tells what the slot carries.
  typedef enum logic [1:0] {
    SLOT_WORD   = 2'd0,
    SLOT_SECOND = 2'd1,
    SLOT_EEP    = 2'd2,
    SLOT_IDLE   = 2'd3
  } slot_kind_e;

  typedef struct packed {
    logic              valid;
    slot_kind_e        kind;
    logic [PORT_W-1:0] in_port;
    logic [VC_W-1:0]   in_vc;
    logic [VC_W-1:0]   out_vc;
    logic              head;
    logic              tail;
    logic              tail_past0;
    logic              del;
  } out_grant_t;

  // xsch to conn, per output port, registered at the commit (stage 7): the
  // output VC was given its tail word and is free from the next cycle
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] out_vc;
  } release_t;

  // xsch to conn, per input port, registered at the commit (stage 7): the
  // input VC's tail reached its last branch, so conn makes the next
  // connection current at the end of the cycle in which it sees this
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } conn_done_t;

  // ibuf to xbar, per input port, read data of stage 7 (registered)
  typedef struct packed {
    logic  valid;
    word_t word;
    logic  ecc_corrected;
    logic  ecc_fatal;
  } rd_data_t;

  // xbar to txp, per output port, stage 8
  typedef struct packed {
    out_grant_t grant;
    word_t      word;
    logic       ecc_fatal;
  } tx_slot_t;

  // --------------------------------------------------------------------------
  // Timeout and spill requests (tmo to conn, xsch and ibuf)
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] out_vc;
  } close_branch_t;

  // tmo to conn and xsch, per input port: the source timer of this input VC
  // expired, so every branch closes with EEP and the rest of the packet spills
  typedef struct packed {
    logic            valid;
    logic [VC_W-1:0] vc;
  } src_abort_t;

  // --------------------------------------------------------------------------
  // Packet numbers for the spill count
  // --------------------------------------------------------------------------
  // Each input VC numbers its packets in the order their tails leave the
  // window. The input buffer keeps the marks of the open packet, the two
  // after it and the PKT_KEPT whose tails left last.
  localparam int unsigned PKT_SEQ_W = 3;
  localparam int unsigned PKT_SLOTS = 1 << PKT_SEQ_W;
  localparam int unsigned PKT_KEPT  = PKT_SLOTS - 3;

  typedef logic [PKT_SEQ_W-1:0] pkt_seq_t;

  // ibuf to txp, per input port. rd_seq is the packet of the word in
  // ibuf_xbar_rd_s7, and counted holds the marks of the kept packets with
  // this cycle's losses included, by VC and packet number.
  typedef struct packed {
    logic                                  flush;
    pkt_seq_t                              rd_seq;
    pkt_seq_t [NUM_VCS-1:0]                open_seq;
    logic     [NUM_VCS-1:0][PKT_SLOTS-1:0] counted;
  } pkt_seq_state_t;

  // Age of a packet with a second word held at an output
  typedef enum logic [1:0] {
    PKT_LIVE   = 2'd0,
    PKT_OLDEST = 2'd1,
    PKT_GONE   = 2'd2
  } pkt_age_e;

  // txp to ibuf, per output VC: a close or the port going down discarded the
  // second word of a deleted tail of a live or oldest packet, which is
  // marked by its number. Also, per output port, a word dropped with its
  // port, and a packet already forgotten at its input counted once.
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] in_port;
    logic [VC_W-1:0]   in_vc;
    pkt_seq_t          seq;
    pkt_age_e          age;
  } second_spill_t;

  // Registered state of one held second word, seen by every output. The
  // outputs that hold second words of one packet find each other by
  // packet number while the input keeps its mark, and by these bits after.
  typedef struct packed {
    logic              held;
    logic              lost;
    logic              left;
    logic              kept;
    logic [PORT_W-1:0] in_port;
    logic [VC_W-1:0]   in_vc;
    pkt_seq_t          seq;
  } second_peer_t;

  localparam int unsigned LATE_W = $clog2(NUM_PORTS + 1);

  // Reports of all outputs gathered per input port, by VC and packet number,
  // and the count of forgotten packets per VC
  typedef struct packed {
    logic [NUM_VCS-1:0][PKT_SLOTS-1:0] live;
    logic [NUM_VCS-1:0][PKT_SLOTS-1:0] oldest;
    logic [NUM_VCS-1:0][ LATE_W-1:0]   late;
  } second_hits_t;

  // --------------------------------------------------------------------------
  // Events counted by grm_stat, one vector per port and cycle
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            rx_packet;
    logic            rx_eep;
    logic [VC_W-1:0] rx_vc;
    logic            tx_packet;
    logic            tx_eep;
    logic [VC_W-1:0] tx_vc;
    logic            spill;
    logic [VC_W-1:0] spill_vc;
    logic            err_framing;
    logic            err_credit;
    logic            err_ecc_single;
    logic            err_ecc_double;
    logic            err_route;
    logic            err_inband;
    logic            err_integrity;
  } port_events_t;

  // --------------------------------------------------------------------------
  // APB register map, byte addresses
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 16;

  localparam logic [APB_ADDR_W-1:0] REG_ID          = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT      = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_CNT  = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR       = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_ERROR_ADDR  = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK    = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_MCAST_WAIT  = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_CHAN   = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO     = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI     = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INFO  = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_BABBLE      = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_BC_QUIET    = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_BC_TX0      = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_BC_TX1      = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_BC_TX2      = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_BC_RX0      = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_BC_RX1      = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_BC_RX2      = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] WIN_PORT_CTRL   = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] WIN_TIMEOUT     = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] WIN_BCAST       = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] WIN_VN_MAP      = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] WIN_ROUTE       = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] WIN_VN_INV      = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] WIN_COUNTERS    = 16'h2000;

  localparam logic [31:0] GRM_ID_VALUE = 32'h4752_0100;

  // ERROR register bits, write one to clear
  localparam int unsigned ERR_VN_MAP_REJECT = 0;
  localparam int unsigned ERR_ROUTE_REJECT  = 1;
  localparam int unsigned ERR_STROBE_REJECT = 2;
  localparam int unsigned ERR_ADDR_REJECT   = 3;
  localparam int unsigned ERR_SCRUB         = 4;
  localparam int unsigned ERR_INTEGRITY     = 5;
  localparam int unsigned ERR_INBAND        = 6;
  localparam int unsigned NUM_ERR_BITS      = 7;

  // IRQ_STATUS bits, write one to clear
  localparam int unsigned IRQ_ERROR     = 0;
  localparam int unsigned IRQ_BABBLE    = 1;
  localparam int unsigned IRQ_ECC       = 2;
  localparam int unsigned IRQ_ROUTE     = 3;
  localparam int unsigned IRQ_SPILL     = 4;
  localparam int unsigned IRQ_TIME      = 5;
  localparam int unsigned IRQ_BC_RX     = 6;
  localparam int unsigned NUM_IRQ_BITS  = 7;

endpackage

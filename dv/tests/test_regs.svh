// ============================================================================
// test_regs.svh : APB register map tests
// ============================================================================

// ============================================================================
// Register model
// ============================================================================
typedef enum int {
  REGS_UNMAPPED,
  REGS_RO,
  REGS_WO,
  REGS_RW,
  REGS_RW1C,
  REGS_TABLE,
  REGS_RESERVED
} regs_kind_e;

localparam int unsigned REGS_PORTS = 10;
localparam int unsigned REGS_VCS   = 8;
localparam int unsigned REGS_VNS   = 64;
localparam int unsigned REGS_WORDS = 16384;

localparam logic [15:0] REGS_ID         = 16'h0000;
localparam logic [15:0] REGS_COMMIT     = 16'h0004;
localparam logic [15:0] REGS_COMMIT_CNT = 16'h0008;
localparam logic [15:0] REGS_STATUS     = 16'h000C;
localparam logic [15:0] REGS_ERROR      = 16'h0010;
localparam logic [15:0] REGS_ERROR_ADDR = 16'h0014;
localparam logic [15:0] REGS_IRQ_STATUS = 16'h0018;
localparam logic [15:0] REGS_IRQ_MASK   = 16'h001C;
localparam logic [15:0] REGS_MCAST_WAIT = 16'h0020;
localparam logic [15:0] REGS_TIME_CHAN  = 16'h0024;
localparam logic [15:0] REGS_BABBLE     = 16'h0034;
localparam logic [15:0] REGS_BC_QUIET   = 16'h0038;
localparam logic [15:0] REGS_BC_TX0     = 16'h0040;
localparam logic [15:0] REGS_PORT_CTRL  = 16'h0080;
localparam logic [15:0] REGS_TIMEOUT    = 16'h0100;
localparam logic [15:0] REGS_BCAST      = 16'h0200;
localparam logic [15:0] REGS_VN_MAP     = 16'h0400;
localparam logic [15:0] REGS_ROUTE      = 16'h0800;
localparam logic [15:0] REGS_VN_INV     = 16'h1000;
localparam logic [15:0] REGS_COUNTERS   = 16'h2000;

localparam int unsigned REGS_ERR_VN_MAP = 0;
localparam int unsigned REGS_ERR_ROUTE  = 1;
localparam int unsigned REGS_ERR_STROBE = 2;
localparam int unsigned REGS_ERR_ADDR   = 3;

class grm_regs_model;

  virtual grm_apb_if vif;

  logic [31:0] store       [REGS_WORDS];
  logic [15:0] commit_cnt;
  bit          dirty;
  logic [6:0]  error;
  logic [15:0] error_addr;
  bit          irq_error;
  bit          irq_error_known;
  bit          vn_valid    [REGS_PORTS][REGS_VCS];
  logic [5:0]  vn          [REGS_PORTS][REGS_VCS];
  bit          inv_valid   [REGS_PORTS][REGS_VNS];
  logic [2:0]  inv_vc      [REGS_PORTS][REGS_VNS];

  // A BC_TX2 write sends a message from port 0. On a channel above 31 it is
  // dropped by rule and counted, on another channel the outcome depends on
  // the live BCAST table, which this model does not keep.
  int unsigned bc_drops;
  bit          bc_drops_known;

  // Counter reads wait four cycles, longer during the clearing walk after reset
  bit          check_counter_wait = 1'b1;

  int unsigned fail_total;
  int unsigned fail_count  [string];

  function new(virtual grm_apb_if vif);
    this.vif = vif;
  endfunction

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------
  function regs_kind_e decode(input logic [15:0] addr, output logic [31:0] mask);
    mask = 32'hFFFF_FFFF;
    if (addr[1:0] != 2'b00) return REGS_UNMAPPED;

    case (addr)
      16'h0000: return REGS_RO;
      16'h0004: begin
        mask = 32'h0000_0001;
        return REGS_WO;
      end
      16'h0008: begin
        mask = 32'h0000_FFFF;
        return REGS_RO;
      end
      16'h000C: begin
        mask = 32'h0001_03FF;
        return REGS_RO;
      end
      16'h0010, 16'h0018: begin
        mask = 32'h0000_007F;
        return REGS_RW1C;
      end
      16'h0014: begin
        mask = 32'h0000_FFFF;
        return REGS_RO;
      end
      16'h001C: begin
        mask = 32'h0000_007F;
        return REGS_RW;
      end
      16'h0020, 16'h0038: begin
        mask = 32'h0000_FFFF;
        return REGS_RW;
      end
      16'h0024: begin
        mask = 32'h0000_011F;
        return REGS_RW;
      end
      16'h0028, 16'h002C, 16'h0030, 16'h0050, 16'h0054: return REGS_RO;
      16'h0034: begin
        mask = 32'h0000_03FF;
        return REGS_RW1C;
      end
      16'h0040, 16'h0044: return REGS_RW;
      16'h0048: begin
        mask = 32'h0000_FFFF;
        return REGS_RW;
      end
      16'h0058: begin
        mask = 32'h0000_FFFF;
        return REGS_RO;
      end
      default: ;
    endcase

    if (addr >= 16'h0080 && addr < 16'h00A8) begin
      mask = 32'h0000_7F01;
      return REGS_TABLE;
    end
    if (addr >= 16'h0100 && addr < 16'h0150) begin
      mask = 32'h000F_FFFF;
      return REGS_TABLE;
    end
    if (addr >= 16'h0200 && addr < 16'h0280) begin
      mask = 32'h03FF_FF01;
      return REGS_TABLE;
    end
    if (addr >= 16'h0400 && addr < 16'h0540) begin
      mask = 32'h0000_013F;
      return REGS_TABLE;
    end
    if (addr >= 16'h0800 && addr < 16'h0880) return REGS_RESERVED;
    if (addr >= 16'h0880 && addr < 16'h0C00) begin
      mask = 32'h03FF_33FF;
      return REGS_TABLE;
    end
    if (addr >= 16'h1000 && addr < 16'h1A00) begin
      mask = 32'h0000_0107;
      return REGS_RO;
    end
    if (addr >= 16'h2000 && addr < 16'h2780) return REGS_RO;
    return REGS_UNMAPPED;
  endfunction

  function string group(input logic [15:0] addr);
    if (addr[1:0] != 2'b00) return "unaligned";
    case (addr)
      16'h0000: return "ID";
      16'h0004: return "COMMIT";
      16'h0008: return "COMMIT_CNT";
      16'h000C: return "STATUS";
      16'h0010: return "ERROR";
      16'h0014: return "ERROR_ADDR";
      16'h0018: return "IRQ_STATUS";
      16'h001C: return "IRQ_MASK";
      16'h0020: return "MCAST_WAIT";
      16'h0024: return "TIME_CHAN";
      16'h0028: return "TIME_LO";
      16'h002C: return "TIME_HI";
      16'h0030: return "SCRUB_INFO";
      16'h0034: return "BABBLE";
      16'h0038: return "BC_QUIET";
      16'h0040, 16'h0044, 16'h0048: return "BC_TX";
      16'h0050, 16'h0054, 16'h0058: return "BC_RX";
      default: ;
    endcase
    if (addr >= 16'h0080 && addr < 16'h00A8) return "PORT_CTRL";
    if (addr >= 16'h0100 && addr < 16'h0150) return "TIMEOUT";
    if (addr >= 16'h0200 && addr < 16'h0280) return "BCAST";
    if (addr >= 16'h0400 && addr < 16'h0540) return "VN_MAP";
    if (addr >= 16'h0800 && addr < 16'h0880) return "ROUTE[0..31]";
    if (addr >= 16'h0880 && addr < 16'h0C00) return "ROUTE";
    if (addr >= 16'h1000 && addr < 16'h1A00) return "VN_INV";
    if (addr >= 16'h2000 && addr < 16'h2780) return "counters";
    return "unmapped";
  endfunction

  // ----------------------------------------------------------------------------
  // Model state
  // ----------------------------------------------------------------------------
  function void reset_state();
    foreach (store[i]) store[i] = '0;
    store[REGS_MCAST_WAIT>>2] = 32'd64;
    for (int p = 0; p < REGS_PORTS; p++) begin
      store[(REGS_PORT_CTRL>>2)+p] = 32'h0000_7001;
      for (int v = 0; v < REGS_VCS; v++) begin
        vn_valid[p][v] = 1'b1;
        vn[p][v]       = 6'(v);
      end
      for (int n = 0; n < REGS_VNS; n++) begin
        inv_valid[p][n] = (n < REGS_VCS);
        inv_vc[p][n]    = (n < REGS_VCS) ? 3'(n) : 3'd0;
      end
    end
    commit_cnt      = '0;
    dirty           = 1'b0;
    error           = '0;
    error_addr      = '0;
    irq_error       = 1'b0;
    irq_error_known = 1'b1;
    bc_drops        = 0;
    bc_drops_known  = 1'b1;
  endfunction

  function void reject(input int unsigned error_bit, input logic [15:0] addr);
    error[error_bit] = 1'b1;
    error_addr       = addr;
    irq_error        = 1'b1;
    irq_error_known  = 1'b1;
  endfunction

  function void commit();
    commit_cnt++;
    dirty = 1'b0;
  endfunction

  function bit route_legal(input logic [31:0] value);
    logic [9:0] ports;
    logic [1:0] mode;
    logic [9:0] del;
    ports = value[9:0];
    mode  = value[13:12];
    del   = value[25:16];
    if (mode == 2'd3) return 1'b0;
    if (mode == 2'd0 && ports != '0 && !$onehot(ports)) return 1'b0;
    if ((del & ~ports) != '0) return 1'b0;
    return 1'b1;
  endfunction

  // Returns the expected PSLVERR
  function bit model_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] lanes;
    logic [31:0] value;
    int unsigned word;
    int unsigned index;
    int unsigned port;
    int unsigned vc;
    regs_kind_e  kind;

    kind  = decode(addr, mask);
    lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    word  = int'(addr >> 2);
    value = data & mask;

    case (kind)
      REGS_UNMAPPED, REGS_RO, REGS_RESERVED: begin
        reject(REGS_ERR_ADDR, addr);
        return 1'b1;
      end

      REGS_WO: begin
        if (strb[0] && data[0]) commit();
        return 1'b0;
      end

      REGS_RW: begin
        store[word] = (store[word] & ~(lanes & mask)) | (value & lanes);
        if (addr == 16'h0048) begin
          if (store[REGS_BC_TX0>>2][7:0] > 8'd31) bc_drops++;
          else bc_drops_known = 1'b0;
        end
        return 1'b0;
      end

      REGS_RW1C: begin
        if (addr == REGS_ERROR) begin
          error = error & ~7'(value & lanes);
        end else if (addr == REGS_IRQ_STATUS) begin
          if (value[0] && strb[0]) begin
            // An ERROR bit still set may set the bit again at once
            irq_error       = 1'b0;
            irq_error_known = (error == '0);
          end
        end else begin
          store[word] = store[word] & ~(value & lanes);
        end
        return 1'b0;
      end

      default: ;
    endcase

    // table windows
    if (strb != 4'hF) begin
      reject(REGS_ERR_STROBE, addr);
      return 1'b1;
    end

    if (addr >= REGS_PORT_CTRL && addr < 16'h00A8 && value[14:8] > 7'd112) begin
      reject(REGS_ERR_ROUTE, addr);
      return 1'b1;
    end

    if (addr >= REGS_ROUTE && !route_legal(value)) begin
      reject(REGS_ERR_ROUTE, addr);
      return 1'b1;
    end

    if (addr >= REGS_VN_MAP && addr < REGS_ROUTE) begin
      index = (word - (REGS_VN_MAP >> 2));
      port  = index / REGS_VCS;
      vc    = index % REGS_VCS;
      if (value[8]) begin
        for (int other = 0; other < REGS_VCS; other++) begin
          if (other != vc && vn_valid[port][other] && vn[port][other] == value[5:0]) begin
            reject(REGS_ERR_VN_MAP, addr);
            return 1'b1;
          end
        end
      end

      if (vn_valid[port][vc]) begin
        inv_valid[port][vn[port][vc]] = 1'b0;
        inv_vc[port][vn[port][vc]]    = 3'd0;
      end
      if (value[8]) begin
        inv_valid[port][value[5:0]] = 1'b1;
        inv_vc[port][value[5:0]]    = 3'(vc);
      end
      vn_valid[port][vc] = value[8];
      vn[port][vc]       = value[5:0];
    end

    store[word] = value;
    dirty       = 1'b1;
    return 1'b0;
  endfunction

  // Gives the expected read data, the bits to compare and the expected PSLVERR
  function void model_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [31:0] care, output bit err);
    logic [31:0] mask;
    int unsigned word;
    int unsigned index;
    regs_kind_e  kind;

    kind = decode(addr, mask);
    word = int'(addr >> 2);
    data = '0;
    care = 32'hFFFF_FFFF;
    err  = 1'b0;

    case (kind)
      REGS_UNMAPPED: begin
        reject(REGS_ERR_ADDR, addr);
        care = '0;
        err  = 1'b1;
      end

      REGS_RO: begin
        if (addr == REGS_ID) data = 32'h4752_0100;
        else if (addr == REGS_COMMIT_CNT) data = {16'h0, commit_cnt};
        else if (addr == REGS_ERROR_ADDR) data = {16'h0, error_addr};
        else if (addr == REGS_COUNTERS + 16'(4 * 460)) begin
          data = bc_drops;
          if (!bc_drops_known) care = '0;
        end
        else if (addr == REGS_STATUS) begin
          // port_up bits follow the link pins, which this test does not drive
          data = {15'h0, dirty, 16'h0};
          care = ~32'h0000_03FF;
        end else if (addr >= REGS_VN_INV && addr < 16'h1A00) begin
          index = word - (REGS_VN_INV >> 2);
          data  = {23'h0, inv_valid[index/REGS_VNS][index%REGS_VNS], 5'h0,
                   inv_vc[index/REGS_VNS][index%REGS_VNS]};
        end
      end

      REGS_RW1C: begin
        if (addr == REGS_ERROR) data = {25'h0, error};
        else if (addr == REGS_IRQ_STATUS) begin
          data = {31'h0, irq_error};
          if (!irq_error_known) care[0] = 1'b0;
        end else data = store[word];
      end

      REGS_RW: data = store[word];

      REGS_TABLE: begin
        if (addr >= REGS_VN_MAP && addr < REGS_ROUTE) begin
          index = word - (REGS_VN_MAP >> 2);
          data  = {23'h0, vn_valid[index/REGS_VCS][index%REGS_VCS], 2'h0,
                   vn[index/REGS_VCS][index%REGS_VCS]};
        end else data = store[word];
      end

      default: ;
    endcase
  endfunction

  // ============================================================================
  // Checked accesses
  // ============================================================================
  function void fail(input string area, input string message);
    fail_total++;
    if (!fail_count.exists(area)) fail_count[area] = 0;
    fail_count[area]++;
    if (fail_count[area] <= 4) $display("[%0t] MISMATCH %s: %s", $time, area, message);
    if (fail_count[area] == 4) $display("[%0t] further %s mismatches not shown", $time, area);
  endfunction

  task write(input logic [15:0] addr, input logic [31:0] data,
             input logic [3:0] strb = 4'hF);
    bit expected_err;
    bit err;

    expected_err = model_write(addr, data, strb);
    vif.write(addr, data, strb, err);
    if (vif.aborted) return;

    if (err !== expected_err) begin
      fail(group(addr), $sformatf("write 0x%04h data 0x%08h strb %b: PSLVERR %0d, expected %0d",
                                  addr, data, strb, err, expected_err));
    end
  endtask

  task read(input logic [15:0] addr);
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] care;
    bit          expected_err;
    bit          err;

    model_read(addr, expected, care, expected_err);
    vif.read(addr, data, err);
    if (vif.aborted) return;

    if (err !== expected_err) begin
      fail(group(addr), $sformatf("read 0x%04h: PSLVERR %0d, expected %0d", addr, err,
                                  expected_err));
      return;
    end

    if (!err && addr >= REGS_COUNTERS && check_counter_wait && vif.wait_cycles != 4)
      fail("counter wait", $sformatf("read 0x%04h: %0d wait states, expected 4", addr,
                                     vif.wait_cycles));

    // The model keeps its own value after a mismatch. Expected values never
    // come from the block, even at the cost of repeated reports.
    if (!err && ((data ^ expected) & care) != '0)
      fail(group(addr), $sformatf("read 0x%04h: 0x%08h, expected 0x%08h (compared bits 0x%08h)",
                                  addr, data, expected, care));
  endtask

  task check_error(input logic [6:0] expected_bits, input logic [15:0] expected_addr,
                   input string what);
    logic [31:0] data;
    bit          err;

    vif.read(REGS_ERROR, data, err);
    if (err || data !== {25'h0, expected_bits})
      fail("ERROR", $sformatf("%s: ERROR 0x%08h (PSLVERR %0d), expected 0x%02h", what, data,
                                   err, expected_bits));
    vif.read(REGS_ERROR_ADDR, data, err);
    if (err || data !== {16'h0, expected_addr})
      fail("ERROR_ADDR", $sformatf("%s: ERROR_ADDR 0x%08h (PSLVERR %0d), expected 0x%04h",
                                        what, data, err, expected_addr));
    error      = expected_bits;
    error_addr = expected_addr;
  endtask

  task clear_error();
    write(REGS_ERROR, 32'h0000_007F);
    read(REGS_ERROR);
  endtask

  task check_dirty(input bit expected, input string what);
    logic [31:0] data;
    bit          err;

    vif.read(REGS_STATUS, data, err);
    if (err || data[16] !== expected)
      fail("STATUS", $sformatf("%s: STATUS 0x%08h (PSLVERR %0d), dirty expected %0d", what,
                                    data, err, expected));
    dirty = expected;
  endtask

  task check_commit_cnt(input logic [15:0] expected, input string what);
    logic [31:0] data;
    bit          err;

    vif.read(REGS_COMMIT_CNT, data, err);
    if (err || data !== {16'h0, expected})
      fail("COMMIT_CNT", $sformatf("%s: COMMIT_CNT 0x%08h (PSLVERR %0d), expected 0x%04h",
                                        what, data, err, expected));
    commit_cnt = expected;
  endtask

  // ============================================================================
  // Stimulus values
  // ============================================================================
  function logic [31:0] route_value(input bit legal);
    logic [9:0]  ports;
    logic [1:0]  mode;
    logic [9:0]  del;
    logic [31:0] junk;

    junk = $urandom() & ~32'h03FF_33FF;
    if ($urandom_range(3) != 0) junk = '0;

    if (legal) begin
      mode  = 2'($urandom_range(2));
      ports = 10'($urandom());
      if (mode == 2'd0) ports = 10'(1 << $urandom_range(9));
      if ($urandom_range(9) == 0) ports = '0;
      del = 10'($urandom()) & ports;
    end else begin
      case ($urandom_range(2))
        0: begin
          mode  = 2'd3;
          ports = 10'($urandom());
          del   = 10'($urandom()) & ports;
        end
        1: begin
          mode  = 2'd0;
          ports = 10'($urandom()) | 10'b11;
          ports = ports & ~10'(1 << $urandom_range(9));
          ports = $onehot(ports) ? (ports | 10'h300) : ports;
          del   = 10'($urandom()) & ports;
        end
        default: begin
          mode  = 2'($urandom_range(2));
          ports = 10'($urandom()) & ~10'h200;
          if (mode == 2'd0) ports = 10'(1 << $urandom_range(8));
          del = (10'($urandom()) & ports) | 10'h200;
        end
      endcase
    end
    return junk | {6'h0, del, 2'h0, mode, 2'h0, ports};
  endfunction

  function logic [31:0] vn_value(input logic [5:0] vn, input bit valid);
    logic [31:0] junk;
    junk = ($urandom_range(3) == 0) ? ($urandom() & ~32'h0000_013F) : 32'h0;
    return junk | {23'h0, valid, 2'h0, vn};
  endfunction

  // A legal value for most table writes, anything for plain registers
  function logic [31:0] random_value(input logic [15:0] addr);
    logic [31:0] value;
    value = $urandom();
    if (addr >= REGS_PORT_CTRL && addr < 16'h00A8 && $urandom_range(3) != 0)
      value[14:8] = 7'($urandom_range(112));
    if (addr >= REGS_VN_MAP && addr < REGS_ROUTE)
      value = vn_value(6'($urandom()), $urandom_range(7) != 0);
    if (addr >= REGS_ROUTE && addr < 16'h0C00) value = route_value($urandom_range(3) != 0);
    return value;
  endfunction

  function logic [15:0] vn_map_addr(input int unsigned port, input int unsigned vc);
    return REGS_VN_MAP + 16'(4 * (port * REGS_VCS + vc));
  endfunction

  function logic [15:0] vn_inv_addr(input int unsigned port, input int unsigned vn);
    return REGS_VN_INV + 16'(4 * (port * REGS_VNS + vn));
  endfunction


  // Reads back the entry and the inverse entries of its port, all of them or
  // the old and new VN and a few others
  task vn_write(input int unsigned port, input int unsigned vc, input logic [5:0] vn,
                input bit valid, input bit whole = 1'b1);
    logic [15:0] addr;
    logic [5:0]  old_vn;

    addr   = vn_map_addr(port, vc);
    old_vn = this.vn[port][vc];
    write(addr, vn_value(vn, valid));
    read(addr);
    if (whole) begin
      for (int n = 0; n < REGS_VNS; n++) read(vn_inv_addr(port, n));
    end else begin
      read(vn_inv_addr(port, old_vn));
      read(vn_inv_addr(port, vn));
      repeat (4) read(vn_inv_addr(port, $urandom_range(REGS_VNS - 1)));
    end

    read(REGS_ERROR);
    read(REGS_ERROR_ADDR);
    if (error[REGS_ERR_VN_MAP]) begin
      write(REGS_ERROR, 32'h1 << REGS_ERR_VN_MAP);
      read(REGS_ERROR);
    end
  endtask

  task route_write(input int unsigned entry, input logic [31:0] value,
                   input logic [3:0] strb = 4'hF);
    logic [15:0] addr;

    addr = REGS_ROUTE + 16'(4 * entry);
    write(addr, value, strb);
    read(addr);
    read(REGS_ERROR);
    read(REGS_ERROR_ADDR);
    if (error != '0) begin
      write(REGS_ERROR, error);
      read(REGS_ERROR);
    end
  endtask

endclass

grm_regs_model regs;

// ============================================================================
// Test sequences
// ============================================================================
task automatic regs_start(input int unsigned gap_max);
  apb.gap_max = gap_max;
  tb_reset(8);
  regs.reset_state();
endtask

// ----------------------------------------------------------------------------
// regs_reset
// ----------------------------------------------------------------------------
task automatic regs_test_reset();
  logic [31:0] mask;
  logic [15:0] addr;
  logic [3:0]  strb;
  int unsigned count;

  regs_start(0);

  // reset value of every mapped word, a sample of the space above
  for (int a = 0; a < 16'h3000; a += 4) regs.read(16'(a));
  for (int a = 16'h3000; a < 65536; a += 16'h40) regs.read(16'(a + 4 * $urandom_range(15)));

  // unaligned addresses are not listed
  repeat (64) regs.read(16'($urandom_range(16'h2FFF)) | 16'($urandom_range(3, 1)));

  // ERROR bits set by their own rejections and cleared one at a time
  regs.clear_error();
  regs.write(regs.vn_map_addr(2, 1), regs.vn_value(6'd0, 1'b1));
  regs.check_error(4'b0001, regs.vn_map_addr(2, 1), "VN_MAP conflict");
  regs.write(REGS_ROUTE + 16'(4 * 40), 32'h0000_3001);
  regs.check_error(4'b0011, REGS_ROUTE + 16'(4 * 40), "ROUTE mode 3");
  regs.write(REGS_TIMEOUT, 32'h0000_1234, 4'b0011);
  regs.check_error(4'b0111, REGS_TIMEOUT, "TIMEOUT partial strobe");
  regs.read(16'h003C);
  regs.check_error(4'b1111, 16'h003C, "unmapped read");
  regs.write(REGS_ERROR, 32'h0000_0000);
  regs.read(REGS_ERROR);
  regs.write(REGS_ERROR, 32'h0000_00FF, 4'b1110);
  regs.read(REGS_ERROR);
  regs.write(REGS_ERROR, 32'h0000_0004);
  regs.read(REGS_ERROR);
  regs.write(REGS_ERROR, 32'h0000_0001, 4'b0001);
  regs.read(REGS_ERROR);
  regs.write(REGS_ERROR, 32'hFFFF_FF0A);
  regs.read(REGS_ERROR);
  regs.read(REGS_ERROR_ADDR);
  regs.read(REGS_IRQ_STATUS);

  // BABBLE has no flag to clear
  regs.write(REGS_BABBLE, 32'hFFFF_FFFF);
  regs.read(REGS_BABBLE);

  // COMMIT reads 0 after a write
  regs.write(REGS_COMMIT, 32'h0000_0001);
  regs.read(REGS_COMMIT);
  regs.read(REGS_COMMIT_CNT);

  // ROUTE[0..31] read 0 and reject legal values as unmapped
  for (int a = 0; a < 32; a++) begin
    addr = REGS_ROUTE + 16'(4 * a);
    regs.write(addr, regs.route_value(1'b1));
    regs.read(REGS_ERROR_ADDR);
    regs.read(addr);
  end
  regs.read(REGS_ERROR);

  // write and read back every register
  count = 0;
  for (int a = 0; a < 16'h3000; a += 4) begin
    addr = 16'(a);
    if (regs.decode(addr, mask) == REGS_UNMAPPED && $urandom_range(15) != 0) continue;
    strb = 4'hF;
    if ($urandom_range(7) == 0) strb = 4'($urandom());
    regs.write(addr, regs.random_value(addr), strb);
    regs.read(addr);
    if (++count % 16 == 0) begin
      regs.read(REGS_ERROR);
      regs.read(REGS_ERROR_ADDR);
      regs.read(REGS_COMMIT_CNT);
      regs.read(REGS_STATUS);
      regs.write(REGS_ERROR, $urandom(), 4'($urandom()));
      regs.read(REGS_ERROR);
    end
  end

  // read-only registers keep their value
  foreach (regs.store[i]) begin
    addr = 16'(i << 2);
    if (addr >= 16'h0080) break;
    if (regs.decode(addr, mask) == REGS_RO) begin
      regs.write(addr, ~32'h0);
      regs.read(REGS_ERROR_ADDR);
      regs.read(addr);
    end
  end

  // reset returns every register to its reset value
  tb_reset(3);
  regs.reset_state();
  for (int a = 0; a < 16'h3000; a += 4) regs.read(16'(a));
endtask

// ----------------------------------------------------------------------------
// regs_vnmap
// ----------------------------------------------------------------------------
task automatic regs_test_vnmap();
  int unsigned port;

  regs_start(2);

  // two VCs of one port in one VN
  regs.vn_write(3, 1, 6'd0, 1'b1);
  regs.vn_write(3, 7, 6'd6, 1'b1);
  regs.vn_write(3, 0, 6'd0, 1'b1);

  // move, unmap, remap
  regs.vn_write(3, 1, 6'd40, 1'b1);
  regs.vn_write(3, 0, 6'd1, 1'b1);
  regs.vn_write(3, 2, 6'd2, 1'b0);
  regs.vn_write(3, 3, 6'd2, 1'b1);
  regs.vn_write(3, 2, 6'd2, 1'b1);
  regs.vn_write(3, 2, 6'd63, 1'b1);
  regs.vn_write(3, 4, 6'd3, 1'b0);

  // one VN on several ports
  regs.vn_write(4, 5, 6'd40, 1'b1);
  regs.vn_write(9, 0, 6'd40, 1'b1);
  regs.vn_write(0, 7, 6'd40, 1'b1);

  // unmapped write naming a VN in use
  regs.vn_write(5, 6, 6'd1, 1'b0);

  // swap two VCs through a free VN
  regs.vn_write(6, 0, 6'd1, 1'b1);
  regs.vn_write(6, 1, 6'd0, 1'b1);
  regs.vn_write(6, 0, 6'd50, 1'b1);
  regs.vn_write(6, 1, 6'd0, 1'b1);
  regs.vn_write(6, 0, 6'd1, 1'b1);

  // random sequence, mostly on two ports and few VNs to meet conflicts
  for (int i = 1; i <= 300; i++) begin
    port = ($urandom_range(3) == 0) ? $urandom_range(REGS_PORTS - 1) : 1 + $urandom_range(1);
    regs.vn_write(port, $urandom_range(REGS_VCS - 1),
                  ($urandom_range(3) == 0) ? 6'($urandom()) : 6'($urandom_range(11)),
                  $urandom_range(7) != 0, 1'b0);
    if (i % 100 == 0)
      for (int j = 0; j < REGS_PORTS * REGS_VNS; j++) regs.read(REGS_VN_INV + 16'(4 * j));
  end

  // whole tables, before and after a commit
  for (int i = 0; i < REGS_PORTS * REGS_VCS; i++) regs.read(REGS_VN_MAP + 16'(4 * i));
  for (int i = 0; i < REGS_PORTS * REGS_VNS; i++) regs.read(REGS_VN_INV + 16'(4 * i));
  regs.read(REGS_STATUS);
  regs.write(REGS_COMMIT, 32'h1);
  regs.read(REGS_STATUS);
  regs.read(REGS_COMMIT_CNT);
  for (int i = 0; i < REGS_PORTS * REGS_VCS; i++) regs.read(REGS_VN_MAP + 16'(4 * i));
  for (int i = 0; i < REGS_PORTS * REGS_VNS; i++) regs.read(REGS_VN_INV + 16'(4 * i));
endtask

// ----------------------------------------------------------------------------
// regs_route
// ----------------------------------------------------------------------------
task automatic regs_test_route();
  logic [15:0] addr;
  logic [31:0] value;
  logic [15:0] windows [6];
  int unsigned entries [6];

  regs_start(1);

  // single mode
  for (int p = 0; p < REGS_PORTS; p++) regs.route_write(32 + p, 32'h1 << p);
  regs.route_write(60, 32'h0000_0000);
  regs.route_write(61, 32'h0000_0003);
  regs.route_write(62, 32'h0000_03FF);
  regs.route_write(63, 32'h0001_0001);
  regs.route_write(64, 32'h0002_0001);

  // mode 3
  regs.route_write(65, 32'h0000_3001);
  regs.route_write(66, 32'h0000_3000);
  regs.route_write(67, 32'h0000_33FF);

  // multicast and group adaptive
  regs.route_write(68, 32'h0306_1306);
  regs.route_write(69, 32'h0001_1306);
  regs.route_write(70, 32'h0000_1000);
  regs.route_write(71, 32'h0001_1000);
  regs.route_write(72, 32'h03FF_23FF);
  regs.route_write(73, 32'h0000_2000);
  regs.route_write(74, 32'h0200_21FF);

  // reserved bits are ignored
  regs.route_write(75, 32'hFC00_CC04);
  regs.route_write(255, 32'h0004_1204);

  // an illegal write leaves a legal entry
  regs.route_write(68, 32'h0000_3306);
  regs.route_write(68, 32'h0000_0306);

  // random entries
  for (int i = 0; i < 600; i++)
    regs.route_write(32 + $urandom_range(223), regs.route_value($urandom_range(1)));

  // PORT_CTRL share limit
  for (int p = 0; p < REGS_PORTS; p++) begin
    addr = REGS_PORT_CTRL + 16'(4 * p);
    for (int share = 0; share < 128; share++) begin
      if (share > 4 && share < 108 && share % 13 != p) continue;
      regs.write(addr, {17'h0, 7'(share), 7'($urandom()), 1'($urandom())});
      regs.read(addr);
      regs.read(REGS_ERROR);
      regs.read(REGS_ERROR_ADDR);
    end
    regs.write(addr, 32'h0000_7001);
    regs.write(REGS_ERROR, 32'h7F);
  end

  // partial strobe on every table window, checked in fixed priority
  windows = '{REGS_PORT_CTRL, REGS_TIMEOUT, REGS_TIMEOUT + 16'h4, REGS_BCAST, REGS_VN_MAP,
              16'h0880};
  entries = '{REGS_PORTS, REGS_PORTS, REGS_PORTS, 32, REGS_PORTS * REGS_VCS, 224};
  foreach (windows[w]) begin
    for (int strb = 0; strb < 15; strb++) begin
      case (strb % 3)
        0: addr = windows[w];
        1: addr = windows[w] + 16'(4 * (entries[w] - 1) * ((w == 1 || w == 2) ? 2 : 1));
        default:
        addr = windows[w] + 16'(4 * $urandom_range(entries[w] - 1) * ((w == 1 || w == 2) ? 2 : 1));
      endcase
      value = regs.random_value(addr);
      if (addr >= REGS_VN_MAP && addr < REGS_ROUTE) value = regs.vn_value(6'd40, 1'b1);
      if (strb == 7) value = (w == 0) ? 32'h0000_7F01 : regs.route_value(1'b0);
      regs.write(addr, value, 4'(strb));
      regs.read(REGS_ERROR_ADDR);
      regs.read(REGS_ERROR);
      regs.read(addr);
      regs.write(REGS_ERROR, 32'h1 << REGS_ERR_STROBE);
      regs.read(REGS_ERROR);
    end
  end

  // address check before strobe check
  regs.write(REGS_ROUTE + 16'h4, 32'h0000_0001, 4'b0001);
  regs.check_error(4'b1000, REGS_ROUTE + 16'h4, "ROUTE[1] with partial strobe");
  regs.write(REGS_VN_INV, 32'h0000_0001, 4'b0011);
  regs.check_error(4'b1000, REGS_VN_INV, "VN_INV with partial strobe");
  regs.clear_error();

  // plain registers honour the strobe
  regs.write(REGS_MCAST_WAIT, 32'h0000_BEEF, 4'b0010);
  regs.read(REGS_MCAST_WAIT);
  regs.write(REGS_BC_TX0, 32'h1234_5678, 4'b1001);
  regs.read(REGS_BC_TX0);
  regs.read(REGS_ERROR);

  // ERROR_ADDR keeps the last rejection over accepted accesses
  regs.write(REGS_ROUTE + 16'h0100, 32'h0000_3000);
  regs.write(REGS_ROUTE + 16'h0104, 32'h0000_0001);
  regs.read(REGS_ID);
  regs.check_error(4'b0010, REGS_ROUTE + 16'h0100, "accepted access after a rejection");
endtask

// ----------------------------------------------------------------------------
// regs_commit
// ----------------------------------------------------------------------------
task automatic regs_test_commit();
  logic [15:0] addr;
  logic [15:0] tables [6];
  logic [15:0] plain [5];
  logic [15:0] count;

  regs_start(0);
  regs.check_commit_cnt(16'd0, "after reset");
  regs.check_dirty(1'b0, "after reset");

  // COMMIT bit 0 and its byte lane
  regs.write(REGS_COMMIT, 32'h1);
  regs.check_commit_cnt(16'd1, "commit");
  regs.check_dirty(1'b0, "commit with nothing written");
  regs.write(REGS_COMMIT, 32'h0);
  regs.write(REGS_COMMIT, 32'hFFFF_FFFE);
  regs.write(REGS_COMMIT, 32'h1, 4'b1110);
  regs.check_commit_cnt(16'd1, "writes without bit 0");
  regs.write(REGS_COMMIT, 32'hFFFF_FFFF, 4'b0001);
  regs.check_commit_cnt(16'd2, "commit with one lane");

  // a write to any table sets the dirty bit, a commit clears it
  tables = '{
      REGS_PORT_CTRL + 16'h24,
      REGS_TIMEOUT + 16'h10,
      REGS_TIMEOUT + 16'h4C,
      REGS_BCAST + 16'h7C,
      regs.vn_map_addr(7, 7),
      REGS_ROUTE + 16'h3FC
  };
  foreach (tables[t]) begin
    count = regs.commit_cnt;
    regs.write(tables[t], (tables[t] == regs.vn_map_addr(7, 7)) ? 32'h0000_0107 :
               (tables[t] >= REGS_ROUTE) ? 32'h0000_0200 : 32'h0000_5A01);
    regs.check_dirty(1'b1, $sformatf("write to 0x%04h", tables[t]));
    regs.check_dirty(1'b1, "second read");
    regs.read(tables[t]);
    regs.write(REGS_COMMIT, 32'h1);
    regs.check_dirty(1'b0, $sformatf("commit after 0x%04h", tables[t]));
    regs.check_commit_cnt(count + 16'd1, "commit of one entry");
    regs.read(tables[t]);
  end

  // rejected table writes leave it clear
  regs.write(regs.vn_map_addr(1, 1), regs.vn_value(6'd0, 1'b1));
  regs.write(REGS_ROUTE + 16'h100, 32'h0000_3000);
  regs.write(REGS_ROUTE + 16'h104, 32'h0000_0003);
  regs.write(REGS_ROUTE + 16'h108, 32'h0002_0001);
  regs.write(REGS_PORT_CTRL, 32'h0000_7101);
  regs.write(REGS_BCAST, 32'h0000_0001, 4'b0111);
  regs.write(REGS_ROUTE, 32'h0000_0001);
  regs.write(REGS_VN_INV, 32'h0000_0001);
  regs.check_dirty(1'b0, "rejected table writes");
  regs.clear_error();

  // plain registers are not shadowed
  plain = '{REGS_MCAST_WAIT, REGS_TIME_CHAN, REGS_BC_QUIET, REGS_IRQ_MASK, REGS_BC_TX0};
  foreach (plain[r]) regs.write(plain[r], $urandom());
  regs.check_dirty(1'b0, "plain register writes");

  // several writes, one commit
  count = regs.commit_cnt;
  for (int i = 0; i < 20; i++) begin
    addr = REGS_BCAST + 16'(4 * $urandom_range(31));
    regs.write(addr, $urandom());
  end
  regs.check_dirty(1'b1, "twenty writes");
  regs.write(REGS_COMMIT, 32'h1);
  regs.check_commit_cnt(count + 16'd1, "one commit for twenty writes");
  regs.check_dirty(1'b0, "after the commit");

  // back-to-back write, commit, write
  regs.write(REGS_TIMEOUT + 16'h8, 32'h000A_BCDE);
  regs.write(REGS_COMMIT, 32'h1);
  regs.write(REGS_TIMEOUT + 16'hC, 32'h0000_0010);
  regs.check_dirty(1'b1, "write right after a commit");
  regs.write(REGS_COMMIT, 32'h1);
  regs.write(REGS_COMMIT, 32'h1);
  regs.check_dirty(1'b0, "two commits");
  regs.check_commit_cnt(count + 16'd4, "two commits");

  // random mix with idle gaps, shadow contents unchanged by commits
  apb.gap_max = 3;
  for (int i = 0; i < 400; i++) begin
    case ($urandom_range(5))
      0: regs.write(REGS_COMMIT, 32'($urandom_range(1)));
      1: regs.read(REGS_STATUS);
      2: regs.read(REGS_COMMIT_CNT);
      default: begin
        addr = 16'($urandom_range(16'h0BFC)) & 16'hFFFC;
        if ($urandom_range(1)) regs.write(addr, regs.random_value(addr));
        else regs.read(addr);
      end
    endcase
  end
  regs.clear_error();

  // 16-bit wrap
  apb.gap_max = 0;
  count = regs.commit_cnt;
  for (int i = 0; i < 65536; i++) regs.write(REGS_COMMIT, 32'h1);
  regs.check_commit_cnt(count, "65536 commits");
  regs.write(REGS_COMMIT, 32'h1);
  regs.check_commit_cnt(count + 16'd1, "one more");
endtask

// ----------------------------------------------------------------------------
// regs_reset_apb
// ----------------------------------------------------------------------------
bit regs_stop;
bit regs_traffic_done;

task automatic regs_traffic();
  logic [15:0] addr;

  while (!regs_stop) begin
    case ($urandom_range(3))
      0: addr = REGS_MCAST_WAIT;
      1: addr = REGS_ROUTE + 16'(4 * (32 + $urandom_range(223)));
      2: addr = regs.vn_map_addr($urandom_range(REGS_PORTS - 1), $urandom_range(REGS_VCS - 1));
      default: addr = REGS_COMMIT;
    endcase
    if ($urandom_range(1)) regs.write(addr, regs.random_value(addr));
    else regs.read(addr);
    if (apb.aborted) break;
    for (int gap = $urandom_range(2); gap > 0 && !regs_stop; gap--) @(posedge clk);
  end
  regs_traffic_done = 1'b1;
endtask

task automatic regs_watch_reset(input int unsigned offset);
  while (rst_n !== 1'b1) begin
    @(posedge clk);
    if (rst_n === 1'b0 && apb.pready !== 1'b0)
      regs.fail("reset", $sformatf("offset %0d: PREADY %b while rst_n is low", offset,
                                   apb.pready));
  end
endtask

// Returns as rst_n rises, so that the caller can start an access in the
// first cycle after release
task automatic regs_reset_now(input int unsigned length);
  fork
    tb_reset(length);
  join_none
  @(negedge rst_n);
  @(posedge rst_n);
  regs.reset_state();
endtask

task automatic regs_reset_case(input int unsigned offset, input int unsigned length,
                               input int unsigned delay, input int unsigned target);
  logic [15:0] addr;
  int unsigned transfers_before;

  regs_start(0);

  // values away from reset
  regs.write(REGS_MCAST_WAIT, 32'h0000_1357);
  regs.write(REGS_ROUTE + 16'h0100, 32'h0000_1306);
  regs.write(regs.vn_map_addr(2, 3), regs.vn_value(6'd33, 1'b1));
  regs.write(REGS_COMMIT, 32'h1);
  regs.write(REGS_ROUTE, 32'h1);

  // reset in mid-traffic
  regs_stop         = 1'b0;
  regs_traffic_done = 1'b0;
  fork
    regs_traffic();
  join_none
  repeat (offset) @(posedge clk);
  fork
    tb_reset(length);
  join_none
  @(negedge rst_n);
  regs_stop = 1'b1;
  transfers_before = apb.transfers;
  fork
    regs_watch_reset(offset);
  join_none
  @(posedge rst_n);
  if (!regs_traffic_done)
    regs.fail("reset", $sformatf("offset %0d: transfer still open at release", offset));
  wait (regs_traffic_done);
  if (apb.transfers != transfers_before)
    regs.fail("reset", $sformatf("offset %0d: %0d transfers completed in reset", offset,
                                 apb.transfers - transfers_before));
  regs.reset_state();

  // first access after release
  repeat (delay) @(posedge clk);
  case (target)
    0: addr = REGS_MCAST_WAIT;
    1: addr = REGS_ROUTE + 16'h0100;
    2: addr = regs.vn_map_addr(2, 3);
    3: addr = REGS_COMMIT_CNT;
    4: addr = REGS_ERROR;
    5: addr = REGS_COUNTERS + 16'h0100;
    default: addr = REGS_ID;
  endcase
  regs.check_counter_wait = 1'b0;
  regs.read(addr);
  regs.check_counter_wait = 1'b1;
  if (apb.aborted) regs.fail("reset", $sformatf("offset %0d: first access abandoned", offset));
  $display("[%0t] reset at offset %0d for %0d cycles, access %0d cycles after release, %0d waits",
           $time, offset, length, delay, apb.wait_cycles);
  regs.read(REGS_ERROR);

  // a write as the first access
  regs_reset_now(length);
  repeat (delay) @(posedge clk);
  regs.write(REGS_BC_QUIET, 32'h0000_0077);
  if (apb.aborted) regs.fail("reset", $sformatf("offset %0d: first write abandoned", offset));
  regs.read(REGS_BC_QUIET);
  regs.read(REGS_MCAST_WAIT);
  regs.read(REGS_ERROR);
endtask

task automatic regs_test_reset_apb();
  for (int i = 0; i < 24; i++)
    regs_reset_case(i < 12 ? i : $urandom_range(40), 1 + i % 4, (i < 16) ? 0 : i % 4, i % 7);
endtask

// ============================================================================
// Entry
// ============================================================================
task automatic run_reg_test(input string name, output bit handled);
  int unsigned seed;

  handled = 1'b1;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  regs = new(apb);

  // PORT_CTRL is written here without the packet model, so port_ready may fall
  ready_watch = 1'b0;

  case (name)
    "regs_reset":     regs_test_reset();
    "regs_vnmap":     regs_test_vnmap();
    "regs_route":     regs_test_route();
    "regs_commit":    regs_test_commit();
    "regs_reset_apb": regs_test_reset_apb();
    default: begin
      ready_watch = 1'b1;
      handled = 1'b0;
      return;
    end
  endcase

  if (regs.fail_total != 0) begin
    foreach (regs.fail_count[area]) $display("%s: %0d mismatches", area, regs.fail_count[area]);
    $fatal(1, "%s: %0d mismatches", name, regs.fail_total);
  end
endtask

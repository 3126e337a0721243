// ============================================================================
// grm_apb_bfm.sv : APB4 master model and protocol monitor
// ============================================================================

interface grm_apb_if (
  input logic clk
);

  // ==========================================================================
  // Bus signals
  // ==========================================================================
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // Driven by the testbench top with the block reset. The monitor and the
  // master tasks need it to tell a reset from a wait state.
  logic        rst_n;

  // ==========================================================================
  // Knobs and transfer status
  // ==========================================================================
  int unsigned gap_max       = 0;
  int unsigned ready_timeout = 1000;
  int unsigned transfers     = 0;
  bit          aborted       = 1'b0;
  int unsigned wait_cycles   = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ==========================================================================
  // Master tasks
  // ==========================================================================
  // Pins change on the falling edge with blocking assignments. Verilator does
  // not keep the order of two nonblocking writes to one pin from different
  // task calls in one time step, and this also keeps clear of the DUT sampling
  // edge. A transfer returns right after its completing edge, and the bus is
  // released at the next falling edge unless another transfer has taken it.
  bit hold = 1'b0;

  task automatic release_bus();
    @(negedge clk);
    if (!hold) begin
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
    end
  endtask

  task automatic idle(input int unsigned cycles = 1);
    hold = 1'b0;
    if (clk) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic transfer(input bit is_write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    // Kept out of line. Verilator copies a task that waits into every call
    // site otherwise, and a long test then takes gcc very long to compile.
    /*verilator no_inline_task*/
    int unsigned waits;

    // setup phase
    hold = 1'b1;
    if (clk) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = is_write ? wdata : 32'h0;
    pstrb   = is_write ? strb : 4'h0;
    pprot   = 3'b000;
    @(posedge clk);

    // A master on the same reset abandons its transfer
    aborted = (rst_n === 1'b0);

    // access phase
    waits = 0;
    if (!aborted) begin
      @(negedge clk);
      penable = 1'b1;
      forever begin
        @(posedge clk);
        if (pready === 1'b1) break;
        if (rst_n === 1'b0) begin
          aborted = 1'b1;
          break;
        end
        waits++;
        if (waits > ready_timeout)
          $fatal(1, "APB %s 0x%04h: no PREADY after %0d cycles", is_write ? "write" : "read",
                 addr, ready_timeout);
      end
    end
    wait_cycles = waits;
    rdata       = aborted ? 32'h0 : prdata;
    err         = aborted ? 1'b1 : pslverr;
    if (!aborted) transfers++;

    // release and idle gap
    hold = 1'b0;
    fork
      release_bus();
    join_none
    if (gap_max != 0) repeat ($urandom_range(gap_max)) @(posedge clk);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // ==========================================================================
  // Protocol monitor
  // ==========================================================================
  logic access;
  logic ready_seen;

  assign access = psel && penable;

  // PREADY may stay low after rst_n rises while the block finishes its own
  // reset, so idle cycles are checked only once PREADY has been seen high.
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) ready_seen <= 1'b0;
    else if (pready) ready_seen <= 1'b1;

  // slave side
  // The switch's reset net has no edge in simulation when it starts low, so
  // the switch is reset only at the first clock and that edge is not checked
  logic clocked_q = 1'b0;

  always @(posedge clk) clocked_q <= 1'b1;

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n && clocked_q |-> !pready)
  else $error("PREADY high while rst_n is low");

  // APB leaves PREADY free in the setup phase, and the block pulls it low
  // there for a forwarded counter or interrupt access, so only idle cycles
  // are checked.
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready_seen && !psel |-> pready)
  else $error("PREADY low while the bus is idle");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(pready))
  else $error("PREADY unknown in an access phase");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready && !pwrite
                   |-> !$isunknown(prdata))
  else $error("PRDATA unknown when sampled");

  a_slverr_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |-> !$isunknown(pslverr))
  else $error("PSLVERR unknown when sampled");

  // master side
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready
                   |=> access && $stable(paddr) && $stable(pwrite) && $stable(pwdata)
                       && $stable(pstrb) && $stable(pprot))
  else $error("transfer changed before PREADY");

endinterface

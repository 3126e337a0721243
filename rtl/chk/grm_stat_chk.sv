// ============================================================================
// grm_stat_chk.sv : statistics handshake and accumulator checks
// ============================================================================

module grm_stat_chk
  import grm_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 460,
    parameter int unsigned COUNTER_W    = 9,
    parameter int unsigned ACC_W        = 10
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic                  cfg_stat_req,
    input logic                  cfg_stat_write,
    input logic [APB_ADDR_W-1:0] cfg_stat_addr,
    input logic [          31:0] cfg_stat_wdata,
    input logic                  stat_cfg_ready,
    input logic                  stat_cfg_error,

    // Accumulators
    input logic [NUM_COUNTERS-1:0]            event_hit,
    input logic [NUM_COUNTERS-1:0]            acc_take,
    input logic [NUM_COUNTERS-1:0][ACC_W-1:0] acc_q,

    // Read-modify-write pipeline
    input logic                 sweep_read,
    input logic                 access_read,
    input logic [COUNTER_W-1:0] update_index,
    input logic                 ram_re,
    input logic                 ram_we,
    input logic [COUNTER_W-1:0] ram_raddr,
    input logic [COUNTER_W-1:0] ram_waddr,
    input logic                 held_valid_s1
);

  // The assertions sample the reset on the clock to disable themselves, and
  // the lint reports that against the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Request and ready
  // ==========================================================================
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_stat_req && !stat_cfg_ready |=> cfg_stat_req && $stable(
      cfg_stat_addr
  ) && $stable(
      cfg_stat_write
  ))
  else $error("request dropped or changed while waiting for ready");

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_stat_req && cfg_stat_write && !stat_cfg_ready |=> $stable(
      cfg_stat_wdata
  ))
  else $error("write data changed while waiting for ready");

  a_ready_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_ready |-> cfg_stat_req)
  else $error("ready without a request");

  a_ready_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_ready |=> !stat_cfg_ready)
  else $error("ready held for two cycles");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) stat_cfg_error |-> stat_cfg_ready)
  else $error("error outside the ready cycle");

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================
  // Pipeline depth after reset, so that $past sees no reset cycle
  logic [2:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settle_q[2]) begin
      settle_q <= {settle_q[1:0], 1'b1};
    end
  end

  a_one_update_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_read && access_read))
  else $error("sweep and counter read started in one cycle");

  a_update_index_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(update_index) < NUM_COUNTERS)
  else $error("update of counter %0d beyond the map", update_index);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(acc_take))
  else $error("two accumulators flushed in one cycle");

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q[2] |-> ram_we == $past(
      sweep_read || access_read, 3
  ))
  else $error("RAM write without its read-modify-write, or one lost");

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q[2] && ram_we |-> ram_waddr == $past(
      update_index, 3
  ))
  else $error("RAM write to counter %0d, read was of another", ram_waddr);

  a_conflict_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_re && ram_we && ram_raddr == ram_waddr |=> held_valid_s1)
  else $error("read of the counter being written without the held value");

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_acc
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_hit[i] && !acc_take[i] |-> acc_q[i] != '1)
    else $error("accumulator %0d wraps before its flush", i);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

// ============================================================================
// grm_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module grm_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last flop of the chain drives the asynchronous resets of the block.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule

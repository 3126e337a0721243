// ============================================================================
// grm_copy_reg.sv : one copy of a replicated status register
// ============================================================================

// Synthesis keeps every instance as a module of its own, because flops with
// the same input inside one module are merged into one. A keep attribute on
// the always block does not help, as it never reaches the flops.
module grm_copy_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             copy_enable,
    input  logic [WIDTH-1:0] copy_d,
    output logic [WIDTH-1:0] copy_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= '0;
    end else if (copy_enable) begin
      copy_q <= copy_d;
    end
  end

endmodule

// ============================================================================
// grm_copy_reg.sv : one flop of a replicated status bit
// ============================================================================

// Synthesis keeps every instance as a module of its own, because flops with
// the same input inside one module are merged into one. The flop is also
// kept, so that a flattened run does not merge the copies either.
module grm_copy_reg (
    input  logic clk,
    input  logic rst_n,
    input  logic copy_d,
    output logic copy_q
);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= copy_d;
    end
  end

endmodule

// ============================================================================
// grm_ram_1p.sv : single-port RAM model for proofs
// ============================================================================

// Same pins and timing as the wrapper's simulation model, written so that
// Yosys infers a memory and the solver sees an array instead of flops
module grm_ram_1p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 80
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce && we) mem[addr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (ce && !we) rdata <= mem[addr];
  end

endmodule

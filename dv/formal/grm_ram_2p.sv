// ============================================================================
// grm_ram_2p.sv : two-port RAM model for proofs
// ============================================================================

// Same pins and timing as the wrapper's simulation model. A read of the
// address written at the same edge returns a value the solver chooses,
// which stands for the X of the model.
module grm_ram_2p #(
    parameter int unsigned WORDS = 512,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(WORDS)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(WORDS)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[WORDS];
  (* anyseq *) logic [WIDTH-1:0] clash_data;

  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  always_ff @(posedge clk) begin
    if (re) rdata <= (we && waddr == raddr) ? clash_data : mem[raddr];
  end

endmodule

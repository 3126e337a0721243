// ============================================================================
// grm_ram_2p.sv : two-port synchronous RAM wrapper
// ============================================================================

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

`ifdef GRM_SRAM_MACROS

  // ==========================================================================
  // IHP macro, port A writes and port B reads
  // ==========================================================================
  if (WORDS == 512 && WIDTH == 32) begin : g_512x32
    logic [WIDTH-1:0] unused_a_dout;

    RM_IHPSG13_2P_512x32_c2_bm_bist u_ram (
        .A_CLK      (clk),
        .A_MEN      (we),
        .A_WEN      (we),
        .A_REN      (1'b0),
        .A_ADDR     (waddr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_a_dout),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (re),
        .B_WEN      (1'b0),
        .B_REN      (re),
        .B_ADDR     (raddr),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (rdata),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("grm_ram_2p: no macro for %0d x %0d", WORDS, WIDTH);
  end

`else

  // ==========================================================================
  // Simulation model
  // ==========================================================================
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // The macro has no conflict handling, so a read of the address written at
  // the same edge returns X here and the user must bypass the write data.
  always_ff @(posedge clk) begin
    if (re) begin
      if (we && waddr == raddr) begin
        rdata <= 'x;
      end else begin
        rdata <= mem[raddr];
      end
    end
  end

  // Error injection by tests through the hierarchy
  task automatic flip_bit(input int unsigned address, input int unsigned bit_index);
    if (address >= WORDS || bit_index >= WIDTH) begin
      $fatal(1, "flip_bit outside the array: word %0d bit %0d", address, bit_index);
    end
    mem[address][bit_index] = ~mem[address][bit_index];
  endtask

`endif

endmodule

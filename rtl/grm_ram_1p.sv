// ============================================================================
// grm_ram_1p.sv : single-port synchronous RAM wrapper
// ============================================================================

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

`ifdef GRM_SRAM_MACROS

  // ==========================================================================
  // IHP macros
  // ==========================================================================
  if (WORDS == 256 && WIDTH == 80) begin : g_256x80
    localparam int unsigned LOW_W = 64;
    localparam int unsigned HIGH_W = WIDTH - LOW_W;

    logic read_en;
    assign read_en = ce && !we;

    RM_IHPSG13_1P_256x64_c2_bm_bist u_low (
        .A_CLK      (clk),
        .A_MEN      (ce),
        .A_WEN      (we),
        .A_REN      (read_en),
        .A_ADDR     (addr),
        .A_DIN      (wdata[LOW_W-1:0]),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata[LOW_W-1:0]),
        .A_BM       ({LOW_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

    RM_IHPSG13_1P_256x16_c2_bm_bist u_high (
        .A_CLK      (clk),
        .A_MEN      (ce),
        .A_WEN      (we),
        .A_REN      (read_en),
        .A_ADDR     (addr),
        .A_DIN      (wdata[WIDTH-1:LOW_W]),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata[WIDTH-1:LOW_W]),
        .A_BM       ({HIGH_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (WORDS == 64 && WIDTH == 64) begin : g_64x64
    logic read_en;
    assign read_en = ce && !we;

    RM_IHPSG13_1P_64x64_c2_bm_bist u_ram (
        .A_CLK      (clk),
        .A_MEN      (ce),
        .A_WEN      (we),
        .A_REN      (read_en),
        .A_ADDR     (addr),
        .A_DIN      (wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("grm_ram_1p: no macro for %0d x %0d", WORDS, WIDTH);
  end

`else

  // ==========================================================================
  // Simulation model
  // ==========================================================================
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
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

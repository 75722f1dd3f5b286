// Single-port RAM wrapper

module stg_ram_1p #(
  parameter int unsigned Depth = 1024,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef STG_SRAM_MACRO

  if (Depth == 1024 && Width == 32) begin : g_macro_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       ({Width{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else if (Depth == 1024 && Width == 8) begin : g_macro_1024x8
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (en_i),
      .A_WEN      (en_i && we_i),
      .A_REN      (en_i && !we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       ({Width{1'b1}}),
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
    $error("stg_ram_1p: no macro for this size");
  end

`else

  logic [Width-1:0] mem [Depth];

  // Read after one clock, write without read-through
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

`endif

endmodule

// Two-port RAM wrapper

module stg_ram_2p #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             a_en_i,
  input  logic             a_we_i,
  input  logic [AddrW-1:0] a_addr_i,
  input  logic [Width-1:0] a_wdata_i,
  output logic [Width-1:0] a_rdata_o,
  input  logic             b_en_i,
  input  logic             b_we_i,
  input  logic [AddrW-1:0] b_addr_i,
  input  logic [Width-1:0] b_wdata_i,
  output logic [Width-1:0] b_rdata_o
);

`ifdef STG_SRAM_MACRO

  if (Depth == 64 && Width == 32) begin : g_macro_64x32
    RM_IHPSG13_2P_64x32_c2 u_macro (
      .A_CLK (clk_i),
      .A_MEN (a_en_i),
      .A_WEN (a_en_i && a_we_i),
      .A_REN (a_en_i && !a_we_i),
      .A_ADDR(a_addr_i),
      .A_DIN (a_wdata_i),
      .A_DLY (1'b1),
      .A_DOUT(a_rdata_o),
      .B_CLK (clk_i),
      .B_MEN (b_en_i),
      .B_WEN (b_en_i && b_we_i),
      .B_REN (b_en_i && !b_we_i),
      .B_ADDR(b_addr_i),
      .B_DIN (b_wdata_i),
      .B_DLY (1'b1),
      .B_DOUT(b_rdata_o)
    );
  end else if (Depth == 256 && Width == 32) begin : g_macro_256x32
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (a_en_i),
      .A_WEN      (a_en_i && a_we_i),
      .A_REN      (a_en_i && !a_we_i),
      .A_ADDR     (a_addr_i),
      .A_DIN      (a_wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (a_rdata_o),
      .A_BM       ({Width{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk_i),
      .B_MEN      (b_en_i),
      .B_WEN      (b_en_i && b_we_i),
      .B_REN      (b_en_i && !b_we_i),
      .B_ADDR     (b_addr_i),
      .B_DIN      (b_wdata_i),
      .B_DLY      (1'b1),
      .B_DOUT     (b_rdata_o),
      .B_BM       ({Width{1'b1}}),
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
    $error("stg_ram_2p: no macro for this size");
  end

`else

  `include "stg_assert.svh"

  logic [Width-1:0] mem [Depth];

  // Serve both ports, a write never reads through
  always_ff @(posedge clk_i) begin
    if (a_en_i) begin
      if (a_we_i) begin
        mem[a_addr_i] <= a_wdata_i;
      end else begin
        a_rdata_o <= mem[a_addr_i];
      end
    end
    if (b_en_i) begin
      if (b_we_i) begin
        mem[b_addr_i] <= b_wdata_i;
      end else begin
        b_rdata_o <= mem[b_addr_i];
      end
    end
  end

  // The macro has no collision handling, so users must keep the ports apart
  `STG_ASSERT_CLK(no_collision, clk_i, 1'b1,
                  !(a_en_i && b_en_i && (a_we_i || b_we_i) && a_addr_i == b_addr_i))

`endif

endmodule

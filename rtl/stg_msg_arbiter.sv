// Message RAM and word arbiter

module stg_msg_arbiter
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned RamWords = MsgRamWords
) (
    input  logic                             clk_i,
    input  logic                             rst_n_i,
    input  stg_ram_req_t                     req_i  [NumRamClients],
    output logic         [NumRamClients-1:0] gnt_o,
    output logic         [             31:0] rdata_o
);

  `include "stg_assert.svh"

  localparam int unsigned BankWords = RamWords / 2;
  localparam int unsigned BankAddrW = $clog2(BankWords);

  stg_ram_req_t        access;
  logic                bank_q;
  logic         [31:0] bank_rdata[2];

  // Grant the lowest client number that asks
  always_comb begin
    gnt_o  = '0;
    access = '0;
    for (int c = NumRamClients - 1; c >= 0; c--) begin
      if (req_i[c].req) begin
        gnt_o = '0;
        gnt_o[c] = 1'b1;
        access = req_i[c];
      end
    end
  end

  // Split the address space over two banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    stg_ram_1p #(
        .Depth(BankWords),
        .Width(32)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (access.req && access.addr[BankAddrW] == 1'(b)),
        .we_i   (access.write),
        .addr_i (access.addr[BankAddrW-1:0]),
        .wdata_i(access.wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bank_q <= 1'b0;
    end else if (access.req && !access.write) begin
      bank_q <= access.addr[BankAddrW];
    end
  end

  assign rdata_o = bank_rdata[bank_q];

  `STG_ASSERT(grant_onehot, $onehot0(gnt_o))
  `STG_ASSERT(
      grant_when_asked,
      (|gnt_o) == (req_i[RamFetch].req || req_i[RamHeader].req || req_i[RamHost].req || req_i[RamCommit].req))

endmodule

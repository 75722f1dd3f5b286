// Message RAM, word arbiter and SECDED pipeline

module stg_msg_arbiter
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned RamWords = MsgRamWords
) (
    input  logic                              clk_i,
    input  logic                              rst_n_i,
    input  stg_ram_req_t                      req_i        [NumRamClients],
    output logic          [NumRamClients-1:0] gnt_o,
    output stg_ram_rsp_t                      rsp_o,
    output logic          [NumRamClients-1:0] rsp_valid_o,
    input  stg_ecc_ctrl_t                     ecc_ctrl_i,
    output logic                              inject_done_o,
    output logic                              init_busy_o,
    output stg_ecc_evt_t                      ecc_evt_o
);

  `include "stg_assert.svh"

  localparam int unsigned BankWords = RamWords / 2;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned CheckMacroW = 8;

  stg_ram_req_t                      access;
  stg_ecc_client_e                   client;
  stg_ram_req_t                      init_req;
  stg_ram_req_t                      wb_req;
  stg_ram_req_t                      scrub_req;
  logic                              wb_gnt;
  logic                              scrub_gnt;
  logic                              read_room;
  logic            [  EccCheckW-1:0] check;
  logic            [   EccWordW-1:0] inject_flip;
  logic            [   EccWordW-1:0] codeword;
  logic            [           31:0] bank_rdata            [2];
  // The eighth bit of each check word is written 0 and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [CheckMacroW-1:0] bank_rcheck           [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              bank_q;
  stg_ram_read_t                     stage1_q;
  stg_ecc_client_e                   stage1_client_q;
  stg_ram_read_t                     stage2_q;
  stg_ecc_client_e                   stage2_client_q;
  logic            [           31:0] decoded_data;
  logic                              decoded_corrected;
  logic                              decoded_uncorrectable;
  stg_ram_rsp_t                      rsp_q;

  stg_msg_ecc #(
      .RamWords(RamWords)
  ) u_ecc (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .ecc_ctrl_i   (ecc_ctrl_i),
      .access_i     (access),
      .read_stage1_i(stage1_q),
      .read_stage2_i(stage2_q),
      .read_rsp_i   (rsp_q),
      .init_busy_o  (init_busy_o),
      .init_req_o   (init_req),
      .wb_req_o     (wb_req),
      .wb_gnt_i     (wb_gnt),
      .scrub_req_o  (scrub_req),
      .scrub_gnt_i  (scrub_gnt),
      .read_room_o  (read_room),
      .inject_flip_o(inject_flip),
      .inject_done_o(inject_done_o)
  );

  // Grant one source per clock: fetch, header read, write-back, host, commit, scrub
  // A read waits while the write-back queue could not take its word, and the write-back that
  // frees the room then goes first. The initialization takes every clock until it ends.
  function automatic logic eligible(input logic req, input logic write, input logic room);
    return req && (write || room);
  endfunction

  always_comb begin
    gnt_o     = '0;
    wb_gnt    = 1'b0;
    scrub_gnt = 1'b0;
    access    = '0;
    client    = ECC_SCRUB;
    if (init_busy_o) begin
      access = init_req;
    end else if (eligible(req_i[RamFetch].req, req_i[RamFetch].write, read_room)) begin
      gnt_o[RamFetch] = 1'b1;
      access          = req_i[RamFetch];
      client          = ECC_FETCH;
    end else if (eligible(req_i[RamHeader].req, req_i[RamHeader].write, read_room)) begin
      gnt_o[RamHeader] = 1'b1;
      access           = req_i[RamHeader];
      client           = ECC_HEADER;
    end else if (wb_req.req) begin
      wb_gnt = 1'b1;
      access = wb_req;
    end else if (eligible(req_i[RamHost].req, req_i[RamHost].write, read_room)) begin
      gnt_o[RamHost] = 1'b1;
      access         = req_i[RamHost];
      client         = ECC_HOST;
    end else if (eligible(req_i[RamCommit].req, req_i[RamCommit].write, read_room)) begin
      gnt_o[RamCommit] = 1'b1;
      access           = req_i[RamCommit];
      client           = ECC_COMMIT;
    end else if (scrub_req.req && read_room) begin
      scrub_gnt = 1'b1;
      access    = scrub_req;
    end
  end

  // Encode the written word, then flip the injected bits
  stg_msg_codec u_codec (
      .enc_data_i         (access.wdata),
      .enc_check_o        (check),
      .dec_data_i         (bank_rdata[bank_q]),
      .dec_check_i        (bank_rcheck[bank_q][EccCheckW-1:0]),
      .dec_data_o         (decoded_data),
      .dec_corrected_o    (decoded_corrected),
      .dec_uncorrectable_o(decoded_uncorrectable)
  );

  assign codeword = {check, access.wdata} ^ inject_flip;

  // Split the address space over two banks, check bits beside the data
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_en;

    assign bank_en = access.req && access.addr[BankAddrW] == 1'(b);

    stg_ram_1p #(
        .Depth(BankWords),
        .Width(32)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en),
        .we_i   (access.write),
        .addr_i (access.addr[BankAddrW-1:0]),
        .wdata_i(codeword[31:0]),
        .rdata_o(bank_rdata[b])
    );

    stg_ram_1p #(
        .Depth(BankWords),
        .Width(CheckMacroW)
    ) u_check (
        .clk_i  (clk_i),
        .en_i   (bank_en),
        .we_i   (access.write),
        .addr_i (access.addr[BankAddrW-1:0]),
        .wdata_i({1'b0, codeword[32+:EccCheckW]}),
        .rdata_o(bank_rcheck[b])
    );
  end

  // Follow each read from its grant to the decode register
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bank_q          <= 1'b0;
      stage1_q        <= '0;
      stage1_client_q <= ECC_SCRUB;
      stage2_q        <= '0;
      stage2_client_q <= ECC_SCRUB;
      rsp_q           <= '0;
    end else begin
      stage1_q.valid <= access.req && !access.write;
      if (access.req && !access.write) begin
        bank_q          <= access.addr[BankAddrW];
        stage1_q.addr   <= access.addr;
        stage1_client_q <= client;
      end
      stage2_q.valid <= stage1_q.valid;
      if (stage1_q.valid) begin
        stage2_q.addr       <= stage1_q.addr;
        stage2_client_q     <= stage1_client_q;
        rsp_q.data          <= decoded_data;
        rsp_q.corrected     <= decoded_corrected;
        rsp_q.uncorrectable <= decoded_uncorrectable;
      end
    end
  end

  // Answer the client two clocks after its grant
  assign rsp_o = rsp_q;

  always_comb begin
    rsp_valid_o            = '0;
    rsp_valid_o[RamFetch]  = stage2_q.valid && stage2_client_q == ECC_FETCH;
    rsp_valid_o[RamHeader] = stage2_q.valid && stage2_client_q == ECC_HEADER;
    rsp_valid_o[RamHost]   = stage2_q.valid && stage2_client_q == ECC_HOST;
    rsp_valid_o[RamCommit] = stage2_q.valid && stage2_client_q == ECC_COMMIT;
  end

  always_comb begin
    ecc_evt_o               = '0;
    ecc_evt_o.corrected     = stage2_q.valid && rsp_q.corrected;
    ecc_evt_o.uncorrectable = stage2_q.valid && rsp_q.uncorrectable;
    ecc_evt_o.addr          = stage2_q.addr;
    ecc_evt_o.client        = stage2_client_q;
  end

  // Check the grant and the fixed read latency
  logic [NumRamClients-1:0] asked;
  logic [NumRamClients-1:0] read_gnt;
  logic [NumRamClients-1:0] read_gnt_q;
  logic [NumRamClients-1:0] read_gnt_qq;

  always_comb begin
    for (int c = 0; c < NumRamClients; c++) begin
      asked[c]    = req_i[c].req;
      read_gnt[c] = gnt_o[c] && !req_i[c].write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_gnt_q  <= '0;
      read_gnt_qq <= '0;
    end else begin
      read_gnt_q  <= read_gnt;
      read_gnt_qq <= read_gnt_q;
    end
  end

  `STG_ASSERT(grant_onehot, $onehot0({gnt_o, wb_gnt, scrub_gnt, init_busy_o}))
  `STG_ASSERT(grant_asked, (gnt_o & ~asked) == '0)
  `STG_ASSERT(no_grant_during_init, !init_busy_o || (gnt_o == '0 && !wb_gnt && !scrub_gnt))
  `STG_ASSERT(
      port_never_idle_when_asked,
      init_busy_o || (|gnt_o) || wb_gnt || scrub_gnt || !(wb_req.req || (read_room && (req_i[RamFetch].req || req_i[RamHeader].req || req_i[RamHost].req || req_i[RamCommit].req || scrub_req.req))))
  `STG_ASSERT(response_two_clocks, rsp_valid_o == read_gnt_qq)
  `STG_ASSERT(one_outcome, !(ecc_evt_o.corrected && ecc_evt_o.uncorrectable))

endmodule

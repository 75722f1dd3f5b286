// Message RAM check code cover points

// Bound into every stg_ttcc of the top-level and cluster builds. The read outcomes come from the
// message handler's events. The two ecc_error status bits have no port at this level, so they
// are sampled from the host reads of IBF_STATUS and OBF_STATUS, and a configuration write after
// a refused data write is sampled from the host writes to IBF_CMD. A commit that skips a FIFO
// buffer is told from other commits by the buffer of its address, whose fifo bit is followed
// through the configuration writes of the host.
module stg_dv_cover_ecc
  import stg_pkg::*;
(
    input logic               clk_i,
    input logic               rst_n_i,
    input stg_mh_evt_t        mh_evt_i,
    input logic               s_axi_awvalid,
    input logic               s_axi_awready,
    input logic        [15:0] s_axi_awaddr,
    input logic               s_axi_wvalid,
    input logic               s_axi_wready,
    input logic        [31:0] s_axi_wdata,
    input logic               s_axi_bvalid,
    input logic               s_axi_bready,
    input logic        [ 1:0] s_axi_bresp,
    input logic               s_axi_arvalid,
    input logic               s_axi_arready,
    input logic        [15:0] s_axi_araddr,
    input logic               s_axi_rvalid,
    input logic               s_axi_rready,
    input logic        [31:0] s_axi_rdata
);

  localparam logic [15:0] IbfCfgAddr = 16'h1000;
  localparam logic [15:0] IbfCmdAddr = 16'h1008;
  localparam logic [15:0] IbfStatusAddr = 16'h100C;
  localparam logic [15:0] ObfStatusAddr = 16'h1214;

  // Outcome of one read, client in the upper bits
  typedef enum logic [3:0] {
    READ_FETCH_CORRECTED        = 4'd0,
    READ_FETCH_UNCORRECTABLE    = 4'd1,
    READ_HEADER_CORRECTED       = 4'd2,
    READ_HEADER_UNCORRECTABLE   = 4'd3,
    READ_HOST_CORRECTED         = 4'd4,
    READ_HOST_UNCORRECTABLE     = 4'd5,
    READ_COMMIT_CORRECTED       = 4'd6,
    READ_COMMIT_UNCORRECTABLE   = 4'd7,
    READ_SCRUB_CORRECTED        = 4'd8,
    READ_SCRUB_UNCORRECTABLE    = 4'd9,
    READ_OTHER                  = 4'd15
  } read_kind_e;

  typedef enum logic [1:0] {
    STATUS_IBF_ERROR  = 2'd0,
    STATUS_OBF_ERROR  = 2'd1,
    STATUS_CFG_REPAIR = 2'd2,
    STATUS_FIFO_SKIP  = 2'd3
  } status_kind_e;

  covergroup cg_ecc_read with function sample (read_kind_e kind);
    cp_read: coverpoint kind {
      bins fetch_corrected = {READ_FETCH_CORRECTED};
      bins fetch_uncorrectable = {READ_FETCH_UNCORRECTABLE};
      bins header_corrected = {READ_HEADER_CORRECTED};
      bins header_uncorrectable = {READ_HEADER_UNCORRECTABLE};
      bins host_corrected = {READ_HOST_CORRECTED};
      bins host_uncorrectable = {READ_HOST_UNCORRECTABLE};
      bins commit_corrected = {READ_COMMIT_CORRECTED};
      bins commit_uncorrectable = {READ_COMMIT_UNCORRECTABLE};
      bins scrub_corrected = {READ_SCRUB_CORRECTED};
      bins scrub_uncorrectable = {READ_SCRUB_UNCORRECTABLE};
    }
  endgroup

  covergroup cg_ecc_status with function sample (status_kind_e kind);
    cp_status: coverpoint kind {
      bins ibf_ecc_error = {STATUS_IBF_ERROR};
      bins obf_ecc_error = {STATUS_OBF_ERROR};
      bins cfg_repair = {STATUS_CFG_REPAIR};
      bins fifo_skip = {STATUS_FIFO_SKIP};
    }
  endgroup

  cg_ecc_read   read_cg = new();
  cg_ecc_status status_cg = new();

  logic [15:0] ar_addr_q;
  logic [15:0] aw_addr_q;
  logic [31:0] w_data_q;
  logic        ibf_error_seen_q;
  logic [31:0] ibf_cfg_q;
  logic [127:0] fifo_member_q;

  function automatic read_kind_e kind_of(stg_ecc_evt_t evt);
    logic [3:0] base;
    case (evt.client)
      ECC_FETCH: base = 4'd0;
      ECC_HEADER: base = 4'd2;
      ECC_HOST: base = 4'd4;
      ECC_COMMIT: base = 4'd6;
      ECC_SCRUB: base = 4'd8;
      default: return READ_OTHER;
    endcase
    return read_kind_e'(base + {3'b0, evt.uncorrectable});
  endfunction

  // Sample every read with an error, and the status reads and repairs of the host
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ar_addr_q <= '0;
      aw_addr_q <= '0;
      w_data_q <= '0;
      ibf_error_seen_q <= 1'b0;
      ibf_cfg_q <= '0;
      fifo_member_q <= '0;
    end else begin
      if (mh_evt_i.ecc.corrected || mh_evt_i.ecc.uncorrectable) read_cg.sample(kind_of(mh_evt_i.ecc));
      if (mh_evt_i.ecc.uncorrectable && mh_evt_i.ecc.client == ECC_COMMIT &&
          mh_evt_i.ecc.addr < 11'd512 && mh_evt_i.ecc.addr[1:0] == 2'd1 &&
          fifo_member_q[mh_evt_i.ecc.addr[8:2]])
        status_cg.sample(STATUS_FIFO_SKIP);
      if (s_axi_arvalid && s_axi_arready) ar_addr_q <= s_axi_araddr;
      if (s_axi_awvalid && s_axi_awready) aw_addr_q <= s_axi_awaddr;
      if (s_axi_wvalid && s_axi_wready) w_data_q <= s_axi_wdata;
      if (s_axi_rvalid && s_axi_rready && ar_addr_q == IbfStatusAddr && s_axi_rdata[16]) begin
        ibf_error_seen_q <= 1'b1;
        status_cg.sample(STATUS_IBF_ERROR);
      end
      if (s_axi_rvalid && s_axi_rready && ar_addr_q == ObfStatusAddr && s_axi_rdata[16])
        status_cg.sample(STATUS_OBF_ERROR);
      if (s_axi_bvalid && s_axi_bready && s_axi_bresp == 2'b00 && aw_addr_q == IbfCfgAddr)
        ibf_cfg_q <= w_data_q;
      if (s_axi_bvalid && s_axi_bready && s_axi_bresp == 2'b00 && aw_addr_q == IbfCmdAddr &&
          w_data_q[8]) begin
        fifo_member_q[w_data_q[6:0]] <= ibf_cfg_q[31] && ibf_cfg_q[24] && !ibf_cfg_q[22];
        if (ibf_error_seen_q) begin
          status_cg.sample(STATUS_CFG_REPAIR);
          ibf_error_seen_q <= 1'b0;
        end
      end
    end
  end

endmodule

bind stg_ttcc stg_dv_cover_ecc u_dv_cover_ecc (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n),
    .mh_evt_i     (mh_evt),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rdata  (s_axi_rdata)
);

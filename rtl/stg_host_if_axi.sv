// Host interface AXI4-Lite front end

module stg_host_if_axi
  import stg_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    // AXI4-Lite subordinate
    input  logic                 s_axi_awvalid,
    output logic                 s_axi_awready,
    input  logic          [15:0] s_axi_awaddr,
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    input  logic          [31:0] s_axi_wdata,
    input  logic          [ 3:0] s_axi_wstrb,
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    output logic          [ 1:0] s_axi_bresp,
    input  logic                 s_axi_arvalid,
    output logic                 s_axi_arready,
    input  logic          [15:0] s_axi_araddr,
    output logic                 s_axi_rvalid,
    input  logic                 s_axi_rready,
    output logic          [31:0] s_axi_rdata,
    output logic          [ 1:0] s_axi_rresp,
    // local register file
    output logic                 rd_capture_o,
    output logic          [15:0] rd_addr_o,
    input  logic          [31:0] rd_data_i,
    input  logic                 rd_err_i,
    output logic                 aw_capture_o,
    output logic          [15:0] aw_addr_o,
    output logic                 wr_valid_o,
    output logic          [31:0] wr_data_o,
    output logic          [ 3:0] wr_strb_o,
    input  logic                 wr_err_i,
    // message handler register bus
    output stg_rbus_req_t        rbus_req_o,
    input  stg_rbus_rsp_t        rbus_rsp_i,
    // guardian register bus
    output stg_rbus_req_t        gd_rbus_req_o,
    input  stg_rbus_rsp_t        gd_rbus_rsp_i
);

  `include "stg_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam logic [15:0] MhCtrlLast = 16'h04FF;
  localparam logic [15:0] MhBufLast = 16'h13FF;

  // Forward aligned accesses in the message handler and guardian windows
  function automatic logic is_guardian(input logic [15:0] addr);
    return addr >= RegGuardianBase && addr <= RegGuardianLast;
  endfunction

  function automatic logic is_forwarded(input logic [15:0] addr);
    return addr[1:0] == 2'b00 &&
        (addr >= RegMhBase && addr <= MhCtrlLast || addr >= RegIbfBase && addr <= MhBufLast ||
         is_guardian(addr));
  endfunction

  logic ready_enable_q;

  logic aw_full_q;
  logic aw_forward_q;
  logic [15:0] aw_addr_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic wr_issued_q;
  logic bvalid_q;
  logic [1:0] bresp_q;

  logic rd_busy_q;
  logic rd_local_q;
  logic rd_forward_q;
  logic [15:0] ar_addr_q;
  logic rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0] rresp_q;

  stg_rbus_req_t rbus_q;
  logic rbus_read_q;
  logic rbus_guardian;
  stg_rbus_rsp_t rbus_rsp;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic wr_ready;
  logic wr_local;
  logic wr_forward;
  logic rbus_idle;
  logic rbus_issue_read;
  logic rbus_issue_write;
  logic rbus_done;

  // Accept one write and one read at a time, never before reset is over
  assign s_axi_awready = ready_enable_q && !aw_full_q && !bvalid_q;
  assign s_axi_wready = ready_enable_q && !w_full_q && !bvalid_q;
  assign s_axi_arready = ready_enable_q && !rd_busy_q;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign b_fire = s_axi_bvalid && s_axi_bready;
  assign r_fire = s_axi_rvalid && s_axi_rready;

  // Execute a write once both halves are held
  assign wr_ready = aw_full_q && w_full_q && !wr_issued_q;
  assign wr_local = wr_ready && !aw_forward_q;
  assign wr_forward = wr_ready && aw_forward_q;

  // Arbitrate the register bus, a read first when both wait
  // Both requests reach this point one clock after their last handshake, so the read wins only
  // against a write accepted in the same cycle and then returns the old value.
  assign rbus_idle = !rbus_q.valid;
  assign rbus_issue_read = rbus_idle && rd_forward_q;
  assign rbus_issue_write = rbus_idle && !rd_forward_q && wr_forward;
  assign rbus_done = rbus_q.valid && rbus_rsp.valid;

  // Route the held request by its address, and take the answer from the same target
  assign rbus_guardian = is_guardian(rbus_q.addr);
  assign rbus_rsp = rbus_guardian ? gd_rbus_rsp_i : rbus_rsp_i;

  // Hand accesses to the register file
  assign rd_capture_o = ar_fire;
  assign rd_addr_o = s_axi_araddr;
  assign aw_capture_o = aw_fire;
  assign aw_addr_o = s_axi_awaddr;
  assign wr_valid_o = wr_local;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;

  // Enable ready one clock after reset
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ready_enable_q <= 1'b0;
    end else begin
      ready_enable_q <= 1'b1;
    end
  end

  // Run the write channel
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      aw_full_q <= 1'b0;
      aw_forward_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      wr_issued_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RespOkay;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
        aw_forward_q <= is_forwarded(s_axi_awaddr);
        aw_addr_q <= s_axi_awaddr;
      end
      if (w_fire) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axi_wdata;
        w_strb_q <= s_axi_wstrb;
      end
      if (rbus_issue_write) begin
        wr_issued_q <= 1'b1;
      end
      if (wr_local) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= wr_err_i ? RespSlvErr : RespOkay;
      end else if (rbus_done && !rbus_read_q) begin
        aw_full_q <= 1'b0;
        w_full_q <= 1'b0;
        wr_issued_q <= 1'b0;
        bvalid_q <= 1'b1;
        bresp_q <= rbus_rsp.err ? RespSlvErr : RespOkay;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // Run the read channel
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_busy_q <= 1'b0;
      rd_local_q <= 1'b0;
      rd_forward_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q <= 1'b0;
      rdata_q <= '0;
      rresp_q <= RespOkay;
    end else begin
      if (ar_fire) begin
        rd_busy_q <= 1'b1;
        rd_local_q <= !is_forwarded(s_axi_araddr);
        rd_forward_q <= is_forwarded(s_axi_araddr);
        ar_addr_q <= s_axi_araddr;
      end
      if (rbus_issue_read) begin
        rd_forward_q <= 1'b0;
      end
      if (rd_local_q) begin
        rd_local_q <= 1'b0;
        rvalid_q <= 1'b1;
        rdata_q <= rd_err_i ? '0 : rd_data_i;
        rresp_q <= rd_err_i ? RespSlvErr : RespOkay;
      end else if (rbus_done && rbus_read_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rbus_rsp.err ? '0 : rbus_rsp.rdata;
        rresp_q  <= rbus_rsp.err ? RespSlvErr : RespOkay;
      end else if (r_fire) begin
        rvalid_q  <= 1'b0;
        rd_busy_q <= 1'b0;
      end
    end
  end

  // Drive the register bus, request held until the response
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rbus_q <= '0;
      rbus_read_q <= 1'b0;
    end else begin
      if (rbus_issue_read) begin
        rbus_q.valid <= 1'b1;
        rbus_q.write <= 1'b0;
        rbus_q.addr  <= ar_addr_q;
        rbus_q.wdata <= '0;
        rbus_q.wstrb <= '0;
        rbus_read_q  <= 1'b1;
      end else if (rbus_issue_write) begin
        rbus_q.valid <= 1'b1;
        rbus_q.write <= 1'b1;
        rbus_q.addr  <= aw_addr_q;
        rbus_q.wdata <= w_data_q;
        rbus_q.wstrb <= w_strb_q;
        rbus_read_q  <= 1'b0;
      end else if (rbus_done) begin
        rbus_q.valid <= 1'b0;
      end
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp  = bresp_q;
  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rdata  = rdata_q;
  assign s_axi_rresp  = rresp_q;
  always_comb begin
    rbus_req_o          = rbus_q;
    rbus_req_o.valid    = rbus_q.valid && !rbus_guardian;
    gd_rbus_req_o       = rbus_q;
    gd_rbus_req_o.valid = rbus_q.valid && rbus_guardian;
  end

  // Check AXI response handshakes
  `STG_ASSERT(BValidHeld, s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid)
  `STG_ASSERT(BRespStable, s_axi_bvalid && !s_axi_bready |=> $stable(s_axi_bresp))
  `STG_ASSERT(RValidHeld, s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid)
  `STG_ASSERT(RDataStable, s_axi_rvalid && !s_axi_rready |=> $stable(s_axi_rdata) && $stable
                           (s_axi_rresp))

  // Check one write and one read outstanding
  `STG_ASSERT(OneWriteAddress, aw_full_q || bvalid_q |-> !s_axi_awready)
  `STG_ASSERT(OneWriteData, w_full_q || bvalid_q |-> !s_axi_wready)
  `STG_ASSERT(OneRead, rd_busy_q |-> !s_axi_arready)
  `STG_ASSERT(RespondsOnlyToAccess, $rose(s_axi_bvalid) |-> $past(aw_full_q && w_full_q))
  `STG_ASSERT(ReadRespondsOnlyToAccess, $rose(s_axi_rvalid) |-> $past(rd_busy_q))

  // Check the register bus handshake
  `STG_ASSERT(RbusHeld, rbus_req_o.valid && !rbus_rsp_i.valid |=> rbus_req_o.valid && $stable
                        (rbus_req_o))
  `STG_ASSERT(RbusRspOnlyToRequest, rbus_rsp_i.valid |-> rbus_req_o.valid)
  `STG_ASSERT(GdRbusHeld, gd_rbus_req_o.valid && !gd_rbus_rsp_i.valid |=> gd_rbus_req_o.valid &&
                          $stable(gd_rbus_req_o))
  `STG_ASSERT(GdRbusRspOnlyToRequest, gd_rbus_rsp_i.valid |-> gd_rbus_req_o.valid)
  `STG_ASSERT(RbusOneUser, !(rbus_issue_read && rbus_issue_write))

  // Check that no port is ready in reset, evaluated also while reset is low
  `STG_ASSERT_CLK(NoReadyInReset, clk_i, 1'b1,
                  !rst_n_i ##1 !rst_n_i |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)

endmodule

// AXI4-Lite host port

`timescale 1ns / 1ps

interface stg_dv_axi_if (
    input logic clk,
    input logic rst_n
);
  logic               awvalid;
  logic               awready;
  logic        [15:0] awaddr;
  logic        [ 2:0] awprot;
  logic               wvalid;
  logic               wready;
  logic        [31:0] wdata;
  logic        [ 3:0] wstrb;
  logic               bvalid;
  logic               bready;
  logic        [ 1:0] bresp;
  logic               arvalid;
  logic               arready;
  logic        [15:0] araddr;
  logic        [ 2:0] arprot;
  logic               rvalid;
  logic               rready;
  logic        [31:0] rdata;
  logic        [ 1:0] rresp;

  // Check the subordinate side of every handshake
  logic               bvalid_q;
  logic               bready_q;
  logic        [ 1:0] bresp_q;
  logic               rvalid_q;
  logic               rready_q;
  logic        [31:0] rdata_q;
  logic        [ 1:0] rresp_q;
  int unsigned        violations;

  initial violations = 0;

  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      violations++;
      $error("AXI: ready or valid high during reset");
    end
    if (rst_n && bvalid_q && !bready_q && (!bvalid || bresp !== bresp_q)) begin
      violations++;
      $error("AXI: bvalid dropped or bresp changed before bready");
    end
    if (rst_n && rvalid_q && !rready_q && (!rvalid || rdata !== rdata_q || rresp !== rresp_q)) begin
      violations++;
      $error("AXI: rvalid dropped or rdata changed before rready");
    end
    bvalid_q <= rst_n && bvalid;
    bready_q <= bready;
    bresp_q  <= bresp;
    rvalid_q <= rst_n && rvalid;
    rready_q <= rready;
    rdata_q  <= rdata;
    rresp_q  <= rresp;
  end
endinterface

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

  // The manager drives one packed word, so the simulator watches one member per interface
  stg_dv_pkg::axi_req_t req;

  assign awvalid = req.awvalid;
  assign awaddr  = req.awaddr;
  assign awprot  = req.awprot;
  assign wvalid  = req.wvalid;
  assign wdata   = req.wdata;
  assign wstrb   = req.wstrb;
  assign bready  = req.bready;
  assign arvalid = req.arvalid;
  assign araddr  = req.araddr;
  assign arprot  = req.arprot;
  assign rready  = req.rready;

  // Sample the subordinate's outputs as they stood at the rising edge
  clocking cb @(posedge clk);
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp;
  endclocking

  // Check the subordinate side of every handshake
  logic               bvalid_q;
  logic               bready_q;
  logic        [ 1:0] bresp_q;
  logic               rvalid_q;
  logic               rready_q;
  logic        [31:0] rdata_q;
  logic        [ 1:0] rresp_q;
  int unsigned        violations;

  int unsigned        reset_edges;

  initial begin
    violations  = 0;
    reset_edges = 0;
  end

  // Skip the first two edges in reset. Flops that start at random and lie behind the reset
  // synchronizer see no falling reset edge in simulation, so they reset only at the first clock.
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : (reset_edges < 3 ? reset_edges + 1 : reset_edges);
    if (!rst_n && reset_edges >= 2 && (awready || wready || arready || bvalid || rvalid)) begin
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

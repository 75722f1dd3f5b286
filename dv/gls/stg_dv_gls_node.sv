// Node of the gate-level testbench

// The synthesized netlist is renamed stg_ttcc_netlist so that it can sit beside the RTL, and
// STG_GLS_BUFFERS gives the RTL node the buffer count of the netlist.
`ifndef STG_GLS_BUFFERS
`define STG_GLS_BUFFERS stg_pkg::NumBuffers
`endif

module stg_dv_gls_node #(
    parameter bit Netlist = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  logic        bg_clk_i,
    input  logic        bg_rst_n_i,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic [ 1:0] irq_o,
    input  logic [ 1:0] rxd_i,
    output logic [ 1:0] txd_o,
    output logic [ 1:0] txen_n_o,
    output logic [ 1:0] bgen_n_o
);

  if (Netlist) begin : g_netlist
    stg_ttcc_netlist u_netlist (
        .clk_i        (clk_i),
        .rst_n_i      (rst_n_i),
        .bg_clk_i     (bg_clk_i),
        .bg_rst_n_i   (bg_rst_n_i),
        .s_axi_awvalid(s_axi_awvalid),
        .s_axi_awready(s_axi_awready),
        .s_axi_awaddr (s_axi_awaddr),
        .s_axi_awprot (s_axi_awprot),
        .s_axi_wvalid (s_axi_wvalid),
        .s_axi_wready (s_axi_wready),
        .s_axi_wdata  (s_axi_wdata),
        .s_axi_wstrb  (s_axi_wstrb),
        .s_axi_bvalid (s_axi_bvalid),
        .s_axi_bready (s_axi_bready),
        .s_axi_bresp  (s_axi_bresp),
        .s_axi_arvalid(s_axi_arvalid),
        .s_axi_arready(s_axi_arready),
        .s_axi_araddr (s_axi_araddr),
        .s_axi_arprot (s_axi_arprot),
        .s_axi_rvalid (s_axi_rvalid),
        .s_axi_rready (s_axi_rready),
        .s_axi_rdata  (s_axi_rdata),
        .s_axi_rresp  (s_axi_rresp),
        .irq_o        (irq_o),
        .rxd_i        (rxd_i),
        .txd_o        (txd_o),
        .txen_n_o     (txen_n_o),
        .bgen_n_o     (bgen_n_o)
    );
  end else begin : g_rtl
    stg_ttcc #(
        .MsgBuffers(`STG_GLS_BUFFERS)
    ) u_rtl (
        .clk_i        (clk_i),
        .rst_n_i      (rst_n_i),
        .bg_clk_i     (bg_clk_i),
        .bg_rst_n_i   (bg_rst_n_i),
        .s_axi_awvalid(s_axi_awvalid),
        .s_axi_awready(s_axi_awready),
        .s_axi_awaddr (s_axi_awaddr),
        .s_axi_awprot (s_axi_awprot),
        .s_axi_wvalid (s_axi_wvalid),
        .s_axi_wready (s_axi_wready),
        .s_axi_wdata  (s_axi_wdata),
        .s_axi_wstrb  (s_axi_wstrb),
        .s_axi_bvalid (s_axi_bvalid),
        .s_axi_bready (s_axi_bready),
        .s_axi_bresp  (s_axi_bresp),
        .s_axi_arvalid(s_axi_arvalid),
        .s_axi_arready(s_axi_arready),
        .s_axi_araddr (s_axi_araddr),
        .s_axi_arprot (s_axi_arprot),
        .s_axi_rvalid (s_axi_rvalid),
        .s_axi_rready (s_axi_rready),
        .s_axi_rdata  (s_axi_rdata),
        .s_axi_rresp  (s_axi_rresp),
        .irq_o        (irq_o),
        .rxd_i        (rxd_i),
        .txd_o        (txd_o),
        .txen_n_o     (txen_n_o),
        .bgen_n_o     (bgen_n_o)
    );
  end

endmodule

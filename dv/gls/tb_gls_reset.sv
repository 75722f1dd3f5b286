// Reset check of the synthesized netlist from unknown state

`timescale 1ns / 1ps

module tb_gls_reset;

  localparam real ClkPeriod = 12.5;
  localparam real BgClkPeriod = 12.47;
  localparam int ResetCycles = 16;
  localparam int SettleCycles = 8;

  // Check past the end of the message RAM initialization, one word a clock over both data macros,
  // because the scrub and the check bit decode only start to read the RAM after it
  localparam int RamInitCycles = 2048;
  localparam int CheckCycles = RamInitCycles + 400;

  logic        clk;
  logic        rst_n;
  logic        bg_clk;
  logic        bg_rst_n;
  logic        awready;
  logic        wready;
  logic        bvalid;
  logic [1:0]  bresp;
  logic        arready;
  logic        rvalid;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic [1:0]  irq;
  logic [1:0]  txd;
  logic [1:0]  txen_n;
  logic [1:0]  bgen_n;
  int          errors;
  int          checked;

  stg_ttcc u_dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .bg_clk_i     (bg_clk),
      .bg_rst_n_i   (bg_rst_n),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(awready),
      .s_axi_awaddr (16'h0000),
      .s_axi_awprot (3'b000),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (wready),
      .s_axi_wdata  (32'h0000_0000),
      .s_axi_wstrb  (4'h0),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (1'b1),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(arready),
      .s_axi_araddr (16'h0000),
      .s_axi_arprot (3'b000),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (1'b1),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .irq_o        (irq),
      .rxd_i        (2'b11),
      .txd_o        (txd),
      .txen_n_o     (txen_n),
      .bgen_n_o     (bgen_n)
  );

  // Run the two oscillators
  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2.0) clk = ~clk;
  end

  initial begin
    bg_clk = 1'b0;
    #3.1;
    forever #(BgClkPeriod / 2.0) bg_clk = ~bg_clk;
  end

  // Check that every control output is 0 or 1
  task automatic check_outputs(input string when);
    logic [15:0] control;
    control = {txd, txen_n, bgen_n, irq, awready, wready, bvalid, arready, rvalid};
    checked++;
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) begin
        $display("%t ERROR %s: txd %b txen_n %b bgen_n %b irq %b awready %b wready %b bvalid %b arready %b rvalid %b",
                 $realtime, when, txd, txen_n, bgen_n, irq, awready, wready, bvalid, arready,
                 rvalid);
      end
    end
  endtask

  initial begin
    errors  = 0;
    checked = 0;

    // Hold both resets from time zero, with every register unknown
    // +no_reset leaves them released, which must fail the check.
    rst_n    = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    bg_rst_n = rst_n;
    $display("%t reset asserted, %0d cycles", $realtime, ResetCycles);
    repeat (ResetCycles) @(posedge clk);

    // Outputs must already be known while the resets are held
    @(negedge clk);
    check_outputs("in reset");

    // Release the resets apart, as two oscillators would
    rst_n = 1'b1;
    repeat (3) @(posedge bg_clk);
    bg_rst_n = 1'b1;
    $display("%t resets released", $realtime);

    // Let the reset synchronizers settle, then check every cycle
    repeat (SettleCycles) @(posedge clk);
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs("after reset");
      if (cycle % 500 == 499) begin
        $display("%t %0d cycles after reset checked, %0d errors", $realtime, cycle + 1, errors);
      end
    end

    if (errors == 0) begin
      $display("PASS gls_reset: %0d samples of every control output known", checked);
    end else begin
      $display("FAIL gls_reset: %0d of %0d samples with an unknown control output", errors,
               checked);
    end
    $finish;
  end

endmodule

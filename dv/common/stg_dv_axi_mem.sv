// AXI4-Lite memory for the testbench self-test

`timescale 1ns / 1ps

module stg_dv_axi_mem #(
    parameter longint unsigned Salt = 5
) (
          stg_dv_axi_if bus,
    input int           seed_i
);
  import stg_dv_pkg::*;

  logic [31:0] memory[1024];
  longint unsigned rng;
  bit aw_taken;
  bit w_taken;
  logic [15:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  logic [15:0] ar_addr;
  bit ar_taken;

  function automatic bit coin();
    return rand_next(rng) % 3 != 0;
  endfunction

  // Answer SLVERR above 0x0FFF and for unaligned addresses
  function automatic bit bad(logic [15:0] addr);
    return addr >= 16'h1000 || addr[1:0] != 2'b00;
  endfunction

  initial begin
    rng = rand_seed(longint'(seed_i), Salt);
    foreach (memory[i]) memory[i] = 32'h0;
  end

  always @(posedge bus.clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      bus.awready <= 1'b0;
      bus.wready <= 1'b0;
      bus.bvalid <= 1'b0;
      bus.bresp <= 2'b00;
      bus.arready <= 1'b0;
      bus.rvalid <= 1'b0;
      bus.rdata <= '0;
      bus.rresp <= 2'b00;
      aw_taken <= 1'b0;
      w_taken <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      // Write address and data, in either order
      if (bus.awvalid && bus.awready) begin
        aw_taken <= 1'b1;
        aw_addr  <= bus.awaddr;
      end
      if (bus.wvalid && bus.wready) begin
        w_taken <= 1'b1;
        w_data  <= bus.wdata;
        w_strb  <= bus.wstrb;
      end
      bus.awready <= !aw_taken && !(bus.awvalid && bus.awready) && !bus.bvalid && coin();
      bus.wready  <= !w_taken && !(bus.wvalid && bus.wready) && !bus.bvalid && coin();

      // Write response
      if (aw_taken && w_taken && !bus.bvalid) begin
        bus.bvalid <= 1'b1;
        bus.bresp  <= bad(aw_addr) ? RespSlverr : RespOkay;
        if (!bad(aw_addr))
          for (int i = 0; i < 4; i++)
          if (w_strb[i]) memory[aw_addr[11:2]][8*i+:8] <= w_data[8*i+:8];
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
      end else if (bus.bvalid && bus.bready) begin
        bus.bvalid <= 1'b0;
      end

      // Read
      if (bus.arvalid && bus.arready) begin
        ar_taken <= 1'b1;
        ar_addr  <= bus.araddr;
      end
      bus.arready <= !ar_taken && !(bus.arvalid && bus.arready) && !bus.rvalid && coin();
      if (ar_taken && !bus.rvalid) begin
        bus.rvalid <= 1'b1;
        bus.rresp  <= bad(ar_addr) ? RespSlverr : RespOkay;
        bus.rdata  <= bad(ar_addr) ? 32'h0 : memory[ar_addr[11:2]];
        ar_taken   <= 1'b0;
      end else if (bus.rvalid && bus.rready) begin
        bus.rvalid <= 1'b0;
      end
    end
  end
endmodule

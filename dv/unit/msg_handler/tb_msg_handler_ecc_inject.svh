// Error injection through the host interface

    localparam logic [15:0] HostEccCount = 16'h0048;
    localparam logic [15:0] HostEccCorrRec = 16'h004C;
    localparam logic [15:0] HostEccUncorrRec = 16'h0050;
    localparam logic [15:0] HostEccInject = 16'h0054;
    localparam logic [15:0] HostIrqStatus = 16'h0200;
    localparam logic [1:0] AxiOkay = 2'b00;
    localparam int RewriteSweepLast = 47;

    // Drive the AXI port of the host interface to idle, with the unit's injection from the testbench
    function void host_idle();
      vif.host_ecc    = 1'b0;
      vif.axi_awvalid = 1'b0;
      vif.axi_awaddr  = '0;
      vif.axi_wvalid  = 1'b0;
      vif.axi_wdata   = '0;
      vif.axi_wstrb   = '0;
      vif.axi_bready  = 1'b0;
      vif.axi_arvalid = 1'b0;
      vif.axi_araddr  = '0;
      vif.axi_rready  = 1'b0;
    endfunction

    // ECC_INJECT value, bit_b below 0 for a single flip
    function logic [31:0] inject_value(input bit armed, input int addr, input int bit_a,
                                       input int bit_b = -1);
      return {armed, bit_b >= 0, 6'(bit_b < 0 ? 0 : bit_b), 2'b00, 6'(bit_a), 5'b00000, 11'(addr)};
    endfunction

    // ECC_CORR_REC and ECC_UNCORR_REC value of one recorded read
    function logic [31:0] record_value(input int addr, input int client);
      return {1'b1, 16'd0, 3'(client), 1'b0, 11'(addr)};
    endfunction

    // One AXI write with address and data together, and the clock of its last handshake
    task host_write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                    output longint handshake);
      longint start;
      bit got;
      @(negedge vif.clk);
      start = vif.cycle;
      vif.axi_awaddr  = addr;
      vif.axi_awvalid = 1'b1;
      vif.axi_wdata   = data;
      vif.axi_wstrb   = 4'hF;
      vif.axi_wvalid  = 1'b1;
      vif.axi_bready  = 1'b1;

      // Look just before each rising edge for the handshakes
      while (vif.axi_awvalid || vif.axi_wvalid) begin
        bit aw_taken;
        bit w_taken;
        #1;
        aw_taken = vif.axi_awvalid && vif.axi_awready;
        w_taken  = vif.axi_wvalid && vif.axi_wready;
        @(negedge vif.clk);
        if (aw_taken) vif.axi_awvalid = 1'b0;
        if (w_taken) vif.axi_wvalid = 1'b0;
        if (aw_taken || w_taken) handshake = vif.cycle;
        if (vif.cycle - start > 64) fail($sformatf("AXI write of 0x%04x never accepted", addr));
      end

      // Take the B response
      do begin
        #1;
        got  = vif.axi_bvalid;
        resp = vif.axi_bresp;
        @(negedge vif.clk);
        if (vif.cycle - start > 128) fail($sformatf("no B response for 0x%04x", addr));
      end while (!got);
      vif.axi_bready = 1'b0;
    endtask

    task host_read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      longint start;
      bit got;
      @(negedge vif.clk);
      start = vif.cycle;
      vif.axi_araddr  = addr;
      vif.axi_arvalid = 1'b1;
      vif.axi_rready  = 1'b1;
      while (vif.axi_arvalid) begin
        bit taken;
        #1;
        taken = vif.axi_arready;
        @(negedge vif.clk);
        if (taken) vif.axi_arvalid = 1'b0;
        if (vif.cycle - start > 64) fail($sformatf("AXI read of 0x%04x never accepted", addr));
      end
      do begin
        #1;
        got  = vif.axi_rvalid;
        data = vif.axi_rdata;
        resp = vif.axi_rresp;
        @(negedge vif.clk);
        if (vif.cycle - start > 128) fail($sformatf("no R response for 0x%04x", addr));
      end while (!got);
      vif.axi_rready = 1'b0;
    endtask

    task host_write_ok(input logic [15:0] addr, input logic [31:0] data);
      logic [1:0] resp;
      longint handshake;
      host_write(addr, data, resp, handshake);
      if (resp != AxiOkay) fail($sformatf("AXI write of 0x%04x answered %b", addr, resp));
    endtask

    task expect_host(input logic [15:0] addr, input logic [31:0] expected, input string what);
      logic [31:0] data;
      logic [1:0] resp;
      host_read(addr, data, resp);
      if (resp != AxiOkay) fail($sformatf("%s: AXI read of 0x%04x answered %b", what, addr, resp));
      if (data !== expected) begin
        fail($sformatf("%s: register 0x%04x reads %08x, expected %08x", what, addr, data, expected));
      end
    endtask

    // Clear both counts and both IRQ_STATUS bits, which clears the records
    task clear_ecc_status();
      logic [31:0] value;
      logic [1:0] resp;
      host_write_ok(HostEccCount, '0);
      host_write_ok(HostIrqStatus, 32'h0060_0000);
      expect_host(HostEccCount, '0, "counts after the clear");
      host_read(HostEccCorrRec, value, resp);
      if (resp != AxiOkay || value[31]) fail($sformatf("corrected record %08x after the clear", value));
      host_read(HostEccUncorrRec, value, resp);
      if (resp != AxiOkay || value[31])
        fail($sformatf("uncorrectable record %08x after the clear", value));
    endtask

    // Clocks in which the injection for A was applied and in which the injection for B stood armed
    task watch_inject(input int addr_b, ref bit stop, output longint applied,
                      output longint rewritten);
      applied   = -1;
      rewritten = -1;
      while (!stop) begin
        @(negedge vif.clk);
        if (vif.inject_done && applied < 0) applied = vif.cycle;
        if (vif.host_ecc_ctrl.inject_armed && int'(vif.host_ecc_ctrl.inject_addr) == addr_b &&
            rewritten < 0) begin
          rewritten = vif.cycle;
        end
      end
    endtask

    // ECC_INJECT rewritten for B around the grant of a write to A that takes A's injection
    task test_ecc_inject_rewrite();
      int buffer_a = 10;
      int buffer_b = 11;
      int addr_a = 4 * buffer_a + 1;
      int addr_b = 4 * buffer_b + 1;
      int bit_a = 5;
      int bit_b = 9;
      int hits = 0;
      string hit_offsets = "";
      logic [31:0] cfg_off = make_cfg(0, 0, 0, 0, 0, 0, 1, 0, 0, 30);
      configure_start();
      @(negedge vif.clk);
      vif.host_ecc = 1'b1;
      bus_gap_max = 0;

      for (int offset = 0; offset <= RewriteSweepLast; offset++) begin
        logic [31:0] ptr_a = make_ptr(DataBase + offset, offset % 64);
        logic [31:0] ptr_b = make_ptr(DataBase + 100 + offset, (offset + 7) % 64);
        logic [31:0] header[4];
        logic [31:0] data[64];
        logic [31:0] status;
        longint applied;
        longint rewritten;
        bit stop = 1'b0;
        bit accepted;
        bit a_flipped;
        string outcome;
        int mark;

        // Arm for A, write A through IBF_CMD and rewrite ECC_INJECT for B after offset clocks
        host_write_ok(HostEccInject, inject_value(1'b1, addr_a, bit_a));
        expect_host(HostEccInject, inject_value(1'b1, addr_a, bit_a), "armed for A");
        fork
          begin
            fork
              host_input(buffer_a, 1'b1, 1'b0, 1'b0, cfg_off, ptr_a, accepted);
              begin
                repeat (offset) @(negedge vif.clk);
                host_write_ok(HostEccInject, inject_value(1'b1, addr_b, bit_b));
              end
            join
            wait_input_idle();
            repeat (4) @(negedge vif.clk);
            stop = 1'b1;
          end
          watch_inject(addr_b, stop, applied, rewritten);
        join
        if (!accepted) fail("input command for A refused");
        if (applied >= 0 && applied == rewritten) begin
          hits++;
          hit_offsets = $sformatf("%s %0d", hit_offsets, offset);
        end
        outcome = applied >= 0 && applied == rewritten ? ", the same clock" : "";
        $display("[%0d] offset %0d: A's injection applied in clock %0d, B armed from clock %0d%s",
                 vif.cycle, offset, applied, rewritten, outcome);

        // B stays armed whatever the order
        expect_host(HostEccInject, inject_value(1'b1, addr_b, bit_b),
                    $sformatf("offset %0d, after the write to A", offset));

        // A holds its word, flipped once at most
        clear_ecc_status();
        mark = ecc_events.size();
        ecc_output(buffer_a, 1'b1, 1'b0, 0, header, data, status);
        if (header[1] != ptr_a) fail($sformatf("offset %0d: A reads %08x", offset, header[1]));
        a_flipped = ecc_events.size() > mark;
        if (a_flipped) begin
          expect_events($sformatf("offset %0d, read of A", offset), mark, EccCorrected, addr_a,
                        ClientHost);
        end

        // The next write to B takes the flip, and its read is corrected and recorded
        host_input(buffer_b, 1'b1, 1'b0, 1'b0, cfg_off, ptr_b, accepted);
        if (!accepted) fail("input command for B refused");
        wait_input_idle();
        repeat (4) @(negedge vif.clk);
        expect_host(HostEccInject, inject_value(1'b0, addr_b, bit_b),
                    $sformatf("offset %0d, after the write to B", offset));
        clear_ecc_status();
        mark = ecc_events.size();
        ecc_output(buffer_b, 1'b1, 1'b0, 0, header, data, status);
        if (header[1] != ptr_b) fail($sformatf("offset %0d: B reads %08x", offset, header[1]));
        expect_events($sformatf("offset %0d, read of B", offset), mark, EccCorrected, addr_b,
                      ClientHost);
        expect_host(HostEccCount, 32'd1, $sformatf("offset %0d, counts after the read of B", offset));
        expect_host(HostEccCorrRec, record_value(addr_b, ClientHost),
                    $sformatf("offset %0d, record of the read of B", offset));
        outcome = a_flipped ? "flipped" : "not flipped";
        $display("[%0d] offset %0d: A %s, B armed and then flipped by its own write", vif.cycle,
                 offset, outcome);
      end
      bus_gap_max = 3;
      if (hits == 0) fail("no offset placed the rewrite in the clock of the injection into A");
      $display("[%0d] rewrite in the clock of the injection into A at offsets%s", vif.cycle,
               hit_offsets);
    endtask

    // ECC_INJECT written during the initialization waits for the first granted write
    task test_ecc_inject_init();
      int buffer = 100;
      int target = 4 * buffer + 1;
      int arm_at[3] = '{0, 300, 1200};
      logic [31:0] cfg_off = make_cfg(0, 0, 0, 0, 0, 0, 1, 0, 0, 40);
      configure_start();
      @(negedge vif.clk);
      vif.host_ecc = 1'b1;
      bus_gap_max = 0;

      // The initialization writes word target about target clocks after the reset, so the last
      // arming time comes after it
      foreach (arm_at[k]) begin
        for (int during = 0; during < 2; during++) begin
          logic [31:0] ptr = make_ptr(DataBase + 8 * k + during, 20 + k);
          logic [31:0] header[4];
          logic [31:0] data[64];
          logic [31:0] status;
          logic [1:0] resp;
          longint released;
          longint handshake;
          bit accepted;
          int mark;
          string when = during ? "during the initialization" : "after it";
          string what = $sformatf("armed %0d clocks after the reset, transfer %s", arm_at[k], when);
          $display("[%0d] %s", vif.cycle, what);

          // Reset, arm a double flip during the initialization
          reset_unit(3);
          released = vif.cycle;
          repeat (arm_at[k]) @(negedge vif.clk);
          host_write(HostEccInject, inject_value(1'b1, target, 1, 2), resp, handshake);
          if (resp != AxiOkay) fail({what, ": ECC_INJECT write refused"});
          if (!vif.init_busy) fail({what, ": the initialization ended before the arming write"});
          $display("[%0d] ECC_INJECT written %0d clocks after the reset", vif.cycle,
                   handshake - released);

          // Issue the transfer at once, or read the word clean after the initialization
          if (during) begin
            host_input(buffer, 1'b1, 1'b0, 1'b0, cfg_off, ptr, accepted);
            if (!accepted) fail({what, ": input command refused"});
            if (!vif.init_busy) fail({what, ": the initialization ended before the command"});
          end
          while (vif.init_busy) @(negedge vif.clk);
          if (during) begin
            wait_input_idle();
            repeat (4) @(negedge vif.clk);
          end else begin
            expect_host(HostEccInject, inject_value(1'b1, target, 1, 2),
                        {what, ", after the initialization"});
            mark = ecc_events.size();
            ecc_output(buffer, 1'b1, 1'b0, 0, header, data, status);
            expect_events({what, ", word read after the initialization"}, mark, EccClean, 0, 0, 0,
                          0);
            foreach (header[w]) begin
              if (header[w] != 0) fail($sformatf("%s: header word %0d %08x", what, w, header[w]));
            end
            if (status[16]) fail({what, ": OBF_STATUS[16] after the initialization"});
            expect_host(HostEccCount, '0, {what, ", counts after the initialization"});
            host_input(buffer, 1'b1, 1'b0, 1'b0, cfg_off, ptr, accepted);
            if (!accepted) fail({what, ": input command refused"});
            wait_input_idle();
            repeat (4) @(negedge vif.clk);
          end

          // The transfer took the flip
          expect_host(HostEccInject, inject_value(1'b0, target, 1, 2), {what, ", after the write"});
          mark = ecc_events.size();
          ecc_output(buffer, 1'b1, 1'b0, 0, header, data, status);
          expect_events({what, ", read of the word"}, mark, EccUncorrectable, target, ClientHost);
          if (!status[16]) fail({what, ": OBF_STATUS[16] clear after reading the flipped word"});
          if (header[0] != cfg_off || header[1] != flip_data(ptr, 1, 2)) begin
            fail($sformatf("%s: header %08x %08x, expected %08x %08x", what, header[0], header[1],
                           cfg_off, flip_data(ptr, 1, 2)));
          end
          expect_host(HostEccCount, 32'h0001_0000, {what, ", counts after the read"});
          expect_host(HostEccUncorrRec, record_value(target, ClientHost),
                      {what, ", record of the read"});
        end
      end
      bus_gap_max = 3;
    endtask

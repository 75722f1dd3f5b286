// AXI4-Lite host CPU model

`timescale 1ns / 1ps

package stg_dv_host_pkg;
  import stg_dv_pkg::*;

  // Response of a transfer lost to the node's reset (the DECERR code, which the port never answers)
  localparam logic [1:0] RespLost = 2'b11;

  class stg_dv_host;
    virtual stg_dv_axi_if vif;
    string name;
    longint unsigned rng;
    int unsigned delay_max;
    int unsigned timeout;
    bit write_busy;
    bit read_busy;
    int unsigned writes;
    int unsigned reads;
    int unsigned slverrs;
    int unsigned lost;
    int unsigned lost_unexpected;
    bit stop_on_unexpected_loss;
    bit verbose;

    function new(string name, virtual stg_dv_axi_if vif, longint unsigned seed);
      this.name = name;
      this.vif = vif;
      rng = rand_seed(seed, 77);
      delay_max = 3;
      timeout = 20000;
      stop_on_unexpected_loss = 1'b1;
    endfunction

    function automatic int unsigned random_below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(rand_next(rng) % limit);
    endfunction

    function automatic int unsigned random_delay();
      // Use zero delay half of the time so back-to-back handshakes are exercised
      if (delay_max == 0 || rand_next(rng) % 2 == 0) return 0;
      return random_below(delay_max + 1);
    endfunction

    task automatic reset_signals();
      vif.req.awvalid <= 1'b0;
      vif.req.awaddr  <= '0;
      vif.req.awprot  <= '0;
      vif.req.wvalid  <= 1'b0;
      vif.req.wdata   <= '0;
      vif.req.wstrb   <= '0;
      vif.req.bready  <= 1'b0;
      vif.req.arvalid <= 1'b0;
      vif.req.araddr  <= '0;
      vif.req.arprot  <= '0;
      vif.req.rready  <= 1'b0;
      write_busy = 1'b0;
      read_busy  = 1'b0;
    endtask

    task automatic clocks(int n);
      repeat (n) @(vif.cb);
    endtask

    task automatic timed_out(string what);
      $display("TEST FAILED: %s: AXI %s timed out after %0d clocks", name, what, timeout);
      $fatal(1, "AXI time-out");
    endtask

    // Count a transfer that the node's reset cut
    // A caller that did not allow the loss stops the test, unless the self-test counts it instead.
    task automatic lose(string what, logic [15:0] addr, bit may_lose);
      lost++;
      if (may_lose) begin
        $display("%t %s: %s %04h lost to the node's reset", $realtime, name, what, addr);
      end else begin
        lost_unexpected++;
        $display("%t %s: ERROR %s %04h lost to the node's reset where no loss was expected",
                 $realtime, name, what, addr);
        if (stop_on_unexpected_loss) begin
          $display("TEST FAILED: %s: %s %04h lost to the node's reset", name, what, addr);
          $fatal(1, "AXI transfer lost to a reset");
        end
      end
    endtask

    // Abandon a transfer when the node's reset cuts it, and return it with cut set. The port
    // drops its ready and valid in reset, so the transfer would otherwise never end. A transfer
    // that finds the node in reset at its first clock edge is lost there without being issued.
    // The reset is not looked at before that edge, because the port sees a release written by
    // the caller only after the caller yields.
    task automatic write_raw(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit may_lose, output logic [1:0] resp,
                             output bit cut);
      int unsigned count;
      bit ready_q;
      while (write_busy) @(vif.cb);
      write_busy = 1'b1;
      resp = RespLost;

      // Issue the address and data unless the node is in reset
      @(vif.cb);
      cut = !vif.rst_n;
      if (!cut) begin
        fork
          begin
            repeat (random_delay()) begin
              @(vif.cb);
              if (!vif.rst_n) cut = 1'b1;
              if (cut) break;
            end
            if (!cut) begin
              vif.req.awvalid <= 1'b1;
              vif.req.awaddr  <= addr;
              vif.req.awprot  <= 3'(random_below(8));
              count = 0;
              do begin
                @(vif.cb);
                if (!vif.rst_n) cut = 1'b1;
                if (cut) break;
                if (++count > timeout) timed_out("write address");
              end while (!vif.cb.awready);
              vif.req.awvalid <= 1'b0;
            end
          end
          begin
            repeat (random_delay()) begin
              @(vif.cb);
              if (!vif.rst_n) cut = 1'b1;
              if (cut) break;
            end
            if (!cut) begin
              vif.req.wvalid <= 1'b1;
              vif.req.wdata  <= data;
              vif.req.wstrb  <= strb;
              count = 0;
              do begin
                @(vif.cb);
                if (!vif.rst_n) cut = 1'b1;
                if (cut) break;
                if (++count > timeout) timed_out("write data");
              end while (!vif.cb.wready);
              vif.req.wvalid <= 1'b0;
            end
          end
        join
      end

      // Accept the response with random backpressure
      if (!cut) begin
        ready_q = 1'b0;
        count   = 0;
        forever begin
          if (ready_q && vif.cb.bvalid) break;
          ready_q = (random_delay() == 0);
          vif.req.bready <= ready_q;
          @(vif.cb);
          if (!vif.rst_n) begin
            cut = 1'b1;
            break;
          end
          if (++count > timeout) timed_out("write response");
        end
        if (!cut) resp = vif.cb.bresp;
      end

      // Drop the write channels with the same kind of assignment that raised them
      vif.req.awvalid <= 1'b0;
      vif.req.wvalid  <= 1'b0;
      vif.req.bready  <= 1'b0;
      if (cut) begin
        lose("write", addr, may_lose);
        write_busy = 1'b0;
        return;
      end
      writes++;
      if (resp != RespOkay) slverrs++;
      if (verbose) $display("%t %s: write %04h = %08h resp %0d", $realtime, name, addr, data, resp);
      write_busy = 1'b0;
    endtask

    task automatic read_raw(input logic [15:0] addr, input bit may_lose, output logic [31:0] data,
                            output logic [1:0] resp, output bit cut);
      int unsigned count;
      bit ready_q;
      while (read_busy) @(vif.cb);
      read_busy = 1'b1;
      data = '0;
      resp = RespLost;

      // Issue the address unless the node is in reset
      @(vif.cb);
      cut = !vif.rst_n;
      repeat (random_delay()) begin
        if (cut) break;
        @(vif.cb);
        cut = !vif.rst_n;
      end
      if (!cut) begin
        vif.req.arvalid <= 1'b1;
        vif.req.araddr  <= addr;
        vif.req.arprot  <= 3'(random_below(8));
        count = 0;
        do begin
          @(vif.cb);
          if (!vif.rst_n) begin
            cut = 1'b1;
            break;
          end
          if (++count > timeout) timed_out("read address");
        end while (!vif.cb.arready);
        vif.req.arvalid <= 1'b0;
      end

      // Accept the data with random backpressure
      if (!cut) begin
        ready_q = 1'b0;
        count   = 0;
        forever begin
          if (ready_q && vif.cb.rvalid) break;
          ready_q = (random_delay() == 0);
          vif.req.rready <= ready_q;
          @(vif.cb);
          if (!vif.rst_n) begin
            cut = 1'b1;
            break;
          end
          if (++count > timeout) timed_out("read data");
        end
      end
      vif.req.arvalid <= 1'b0;
      vif.req.rready  <= 1'b0;
      if (cut) begin
        lose("read", addr, may_lose);
        read_busy = 1'b0;
        return;
      end
      data = vif.cb.rdata;
      resp = vif.cb.rresp;
      reads++;
      if (resp != RespOkay) slverrs++;
      if (verbose) $display("%t %s: read %04h = %08h resp %0d", $realtime, name, addr, data, resp);
      read_busy = 1'b0;
    endtask

    // Plain transfers return a lost one as RespLost, a code that the port never answers
    task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF, input bit may_lose = 1'b0);
      bit cut;
      write_raw(addr, data, strb, may_lose, resp, cut);
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        input bit may_lose = 1'b0);
      bit cut;
      read_raw(addr, may_lose, data, resp, cut);
    endtask

    // Accesses that must succeed
    // A loss that the caller allows returns quietly, and the caller compares the lost count
    task automatic write_ok(input logic [15:0] addr, input logic [31:0] data,
                            input bit may_lose = 1'b0);
      logic [1:0] resp;
      bit cut;
      write_raw(addr, data, 4'hF, may_lose, resp, cut);
      if (cut) return;
      if (resp != RespOkay) begin
        $display("TEST FAILED: %s: write %04h = %08h answered SLVERR", name, addr, data);
        $fatal(1, "unexpected SLVERR");
      end
    endtask

    task automatic read_ok(input logic [15:0] addr, output logic [31:0] data,
                           input bit may_lose = 1'b0);
      logic [1:0] resp;
      bit cut;
      read_raw(addr, may_lose, data, resp, cut);
      if (cut) return;
      if (resp != RespOkay) begin
        $display("TEST FAILED: %s: read %04h answered SLVERR", name, addr);
        $fatal(1, "unexpected SLVERR");
      end
    endtask

    // Write a register and read it back
    task automatic write_check(input logic [15:0] addr, input logic [31:0] data, ref int errors);
      logic [31:0] value;
      write_ok(addr, data);
      read_ok(addr, value);
      if (value !== data) begin
        $display("%t %s: ERROR register %04h reads %08h after writing %08h", $realtime, name, addr,
                 value, data);
        errors++;
      end
    endtask

    // Wait up to 200 us for the message RAM initialization before READY, which the
    // configuration check refuses while it runs
    task automatic poc_command(poc_cmd_e cmd);
      logic [31:0] value;
      realtime start;
      if (cmd == CmdReady) begin
        start = $realtime;
        do begin
          read_ok(RegEccStatus, value);
        end while (value[0] && $realtime - start < 200_000.0);
      end
      write_ok(RegPocCmd, 32'(cmd));
    endtask

    task automatic poc_state(output poc_state_e state, output bit running, input bit may_lose = 1'b0);
      logic [31:0] value;
      read_ok(RegPocStatus, value, may_lose);
      state   = poc_state_e'(int'(value[3:0]));
      running = value[8];
    endtask

    task automatic wait_poc_state(poc_state_e want, int unsigned max_us, output bit reached);
      poc_state_e state;
      bit running;
      realtime start;
      start   = $realtime;
      reached = 1'b0;
      while ($realtime - start < max_us * 1000.0) begin
        poc_state(state, running);
        if (state == want) begin
          reached = 1'b1;
          return;
        end
        #(2000.0);
      end
    endtask

    // Position in the cycle as the host sees it
    task automatic cycle_position(output int cycle, output int macrotick, output int segment,
                                  input bit may_lose = 1'b0);
      logic [31:0] value;
      read_ok(RegCycleStatus, value, may_lose);
      macrotick = int'(value[13:0]);
      cycle = int'(value[21:16]);
      segment = int'(value[25:24]);
    endtask

    // Poll until the cycle count changes, returning the new count
    task automatic wait_cycle_start(int poll_ns, int max_us, output int cycle, output bit ok);
      int first;
      int macrotick;
      int segment;
      realtime start;
      start = $realtime;
      cycle_position(first, macrotick, segment);
      ok = 1'b0;
      while ($realtime - start < max_us * 1000.0) begin
        #(poll_ns * 1.0);
        cycle_position(cycle, macrotick, segment);
        if (cycle != first) begin
          ok = 1'b1;
          return;
        end
      end
    endtask

    // Load the protocol configuration registers and read them back
    task automatic configure(node_cfg_t cfg, ref int errors);
      logic [31:0] value;
      read_ok(RegId, value);
      if (value !== IdValue) begin
        $display("%t %s: ERROR ID reads %08h, expected %08h", $realtime, name, value, IdValue);
        errors++;
      end
      write_check(RegNodeCfg, node_cfg_word(cfg), errors);
      write_check(RegLineCfg, line_cfg_word(cfg), errors);
      write_check(RegCycleCfg, cycle_cfg_word(cfg), errors);
      write_check(RegStaticCfg, static_cfg_word(cfg), errors);
      write_check(RegDynCfg, dyn_cfg_word(cfg), errors);
      write_check(RegSegCfg, seg_cfg_word(cfg), errors);
      write_check(RegSyncLimits, sync_limits_word(cfg), errors);
      write_check(RegSyncCfg, 32'(cfg.rate_damp & 'hf), errors);
      write_check(RegStartupCfg, startup_cfg_word(cfg), errors);
      write_check(RegPocCfg, poc_cfg_word(cfg), errors);
      write_check(RegMaCfg, 32'(cfg.shadow_delay & 'hff), errors);
      write_check(RegFifoFilter, fifo_filter_word(cfg), errors);
      write_check(RegFifoCfg, fifo_cfg_word(cfg), errors);
    endtask

    // Program the guardian for the node's schedule and arm it
    // Owner slots open on the node's channels. The limits follow the node's own timeouts, with
    // 80 ticks per macrotick, a babble limit of one static slot and a stuck limit of one cycle.
    task automatic configure_guardian(node_cfg_t cfg, int owner_slots[$], int shadow_slots[$],
                                      int margin, int tolerance, int rate_bound, int stuck_limit,
                                      int babble_limit, bit dynamic_permit, bit symbol_permit,
                                      ref int errors);
      logic [31:0] table_word[128];
      logic [31:0] segment_word;
      logic [3:0] owner_code;
      logic [3:0] shadow_code;
      logic [1:0] resp;
      int slot;

      // Build the slot table, owner codes first
      owner_code = ((cfg.channels & 1) != 0 ? 4'h1 : 4'h0) |
          ((cfg.channels & 2) != 0 ? 4'h4 : 4'h0);
      shadow_code = ((cfg.channels & 1) != 0 ? 4'h2 : 4'h0) |
          ((cfg.channels & 2) != 0 ? 4'h8 : 4'h0);
      foreach (table_word[w]) table_word[w] = '0;
      foreach (owner_slots[i]) begin
        slot = owner_slots[i] - 1;
        table_word[slot/8] |= 32'(owner_code) << (4 * (slot % 8));
      end
      foreach (shadow_slots[i]) begin
        slot = shadow_slots[i] - 1;
        table_word[slot/8] &= ~(32'hf << (4 * (slot % 8)));
        table_word[slot/8] |= 32'(shadow_code) << (4 * (slot % 8));
      end

      // Write the schedule and limits
      segment_word = 32'((cfg.minislots * cfg.minislot_len) & 'h3fff) |
          (32'(cfg.symbol_window & 'hff) << 16);
      if (dynamic_permit) segment_word |= 32'(cfg.channels & 3) << 24;
      if (symbol_permit) segment_word |= 32'(cfg.channels & 3) << 26;
      write_check(GdLineCfg, 32'(cfg.rate & 3) | (32'(cfg.tss_len & 'hf) << 4) | (32'd80 << 8),
                  errors);
      write_check(GdCycleCfg, cycle_cfg_word(cfg), errors);
      write_check(GdStaticCfg, 32'(cfg.slot_len & 'h7ff) | (32'(cfg.action_point & 'h3f) << 16) |
                  (32'(cfg.shadow_delay & 'hff) << 24), errors);
      write_check(GdSegCfg, segment_word, errors);
      write_check(GdWindowCfg, 32'(margin & 'h1fff) | (32'(cfg.key_slot & 'h3ff) << 16), errors);
      write_check(GdListenCfg, 32'(cfg.listen_timeout & 'hffff) | (32'(stuck_limit & 'hffff) << 16),
                  errors);
      write_check(GdLimitCfg, 32'(babble_limit & 'hffff) | (32'(tolerance & 'hffff) << 16),
                  errors);
      write_check(GdRateCfg, 32'(rate_bound & 'hffff), errors);
      for (int w = 0; w <= (cfg.static_slots - 1) / 8; w++) begin
        write_check(GdSlotTable + 16'(4 * w), table_word[w], errors);
      end

      // Arm and check that the guardian left UNARMED
      write(GdCtrl, 32'h1, resp);
      if (resp != RespOkay) begin
        $display("%t %s: ERROR arming the guardian answered SLVERR", $realtime, name);
        errors++;
      end
    endtask

    // Wait until the shadow half of a host buffer is free
    task automatic wait_not_busy(logic [15:0] status_reg, int max_us, output bit ok);
      logic [31:0] value;
      realtime start;
      start = $realtime;
      ok = 1'b0;
      do begin
        read_ok(status_reg, value);
        if (!value[0]) begin
          ok = 1'b1;
          return;
        end
      end while ($realtime - start < max_us * 1000.0);
    endtask

    // Input transfer of configuration, data or both, optionally setting transmit pending
    task automatic input_transfer(buffer_t b, logic [31:0] data[$], bit write_cfg, bit write_data,
                                  bit set_pending, output bit ok);
      logic [ 1:0] resp;
      logic [31:0] cmd;
      wait_not_busy(RegIbfStatus, 200, ok);
      if (!ok) return;
      if (write_cfg) begin
        write_ok(RegIbfCfg, buf_cfg_word(b));
        write_ok(RegIbfPtr, buf_ptr_word(b));
      end
      if (write_data) foreach (data[i]) write_ok(RegIbfData + 16'(4 * i), data[i]);
      cmd = 32'(b.number & 'h7f) | (32'(write_cfg) << 8) | (32'(write_data) << 9) |
          (32'(set_pending) << 10);

      // Retry a command refused because the shadow half is still busy
      for (int attempt = 0; attempt < 1000; attempt++) begin
        write(RegIbfCmd, cmd, resp);
        if (resp == RespOkay) break;
        clocks(8);
      end
      ok = (resp == RespOkay);
    endtask

    // Output transfer of header words and data, then read the host half
    task automatic output_transfer(int number, int words, output logic [31:0] header[4],
                                   output logic [31:0] data[$], output bit ok);
      logic [ 1:0] resp;
      logic [31:0] value;
      wait_not_busy(RegObfStatus, 200, ok);
      if (!ok) return;
      for (int attempt = 0; attempt < 1000; attempt++) begin
        write(RegObfCmd, 32'(number & 'h7f) | (32'(1) << 8) | (32'(1) << 9), resp);
        if (resp == RespOkay) break;
        clocks(8);
      end
      if (resp != RespOkay) begin
        ok = 1'b0;
        return;
      end
      wait_not_busy(RegObfStatus, 200, ok);
      if (!ok) return;
      read_ok(RegObfStatus, value);
      if (int'(value[14:8]) != number) begin
        $display("%t %s: ERROR OBF_STATUS names buffer %0d after reading buffer %0d", $realtime,
                 name, value[14:8], number);
        ok = 1'b0;
      end
      for (int i = 0; i < 4; i++) read_ok(RegObfCfg + 16'(4 * i), header[i]);
      data = {};
      for (int i = 0; i < words; i++) begin
        read_ok(RegObfData + 16'(4 * i), value);
        data.push_back(value);
      end
    endtask
  endclass

endpackage

// Message RAM protection tests

    typedef enum int {
      EccClean,
      EccCorrected,
      EccUncorrectable
    } ecc_kind_e;

    typedef struct {
      longint cycle;
      bit     corrected;
      bit     uncorrectable;
      int     addr;
      int     client;
    } ecc_event_t;

    localparam int ClientFetch = 0;
    localparam int ClientHeader = 1;
    localparam int ClientHost = 2;
    localparam int ClientCommit = 3;
    localparam int ClientScrub = 4;
    localparam int Scratch = 127;
    localparam longint ScrubIntervalLimit = 3900;

    ecc_event_t ecc_events         [  $];
    bit         ecc_allowed;
    int         injections_armed;
    int         injections_applied;
    bit         fifo_skip          [128];
    event       ecc_seen;

    // Data of a word with code word bits a and b flipped, b < 0 for none
    function logic [31:0] flip_data(input logic [31:0] data, input int a, input int b = -1);
      logic [31:0] result = data;
      if (a < 32) result[a] = !result[a];
      if (b >= 0 && b < 32) result[b] = !result[b];
      return result;
    endfunction

    // Whether a FIFO buffer is usable, and how many are
    function int fifo_usable();
      int count = 0;
      foreach (ring[i]) if (!fifo_skip[ring[i]]) count++;
      return count;
    endfunction

    // Record every check outcome and play the host interface's part of the injection
    task ecc_monitor();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || ignore_events) continue;
        // The host interface plays this part itself while it drives the injection
        if (vif.inject_done && !vif.host_ecc) begin
          if (!vif.ecc_ctrl.inject_armed) fail("injection applied while none was armed");
          vif.ecc_ctrl.inject_armed <= 1'b0;
          injections_applied++;
        end
        if (vif.evt.ecc.corrected || vif.evt.ecc.uncorrectable) begin
          ecc_event_t e;
          e.cycle = vif.cycle;
          e.corrected = vif.evt.ecc.corrected;
          e.uncorrectable = vif.evt.ecc.uncorrectable;
          e.addr = int'(vif.evt.ecc.addr);
          e.client = int'(vif.evt.ecc.client);
          if (!ecc_allowed) begin
            fail($sformatf(
                 "check event at word %0d by client %0d with no error planted", e.addr, e.client));
          end
          if (e.corrected && e.uncorrectable) fail("event both corrected and uncorrectable");
          ecc_events.push_back(e);
          ->ecc_seen;
        end
      end
    endtask

    // Arm an injection at one word, with bit b as well when it is not negative
    task arm(input int addr, input int bit_a, input int bit_b = -1);
      if (vif.ecc_ctrl.inject_armed) fail("an injection is still armed");
      @(negedge vif.clk);
      vif.ecc_ctrl.inject_addr   <= 11'(addr);
      vif.ecc_ctrl.inject_bit_a  <= 6'(bit_a);
      vif.ecc_ctrl.inject_bit_b  <= 6'(bit_b < 0 ? 0 : bit_b);
      vif.ecc_ctrl.inject_double <= bit_b >= 0;
      vif.ecc_ctrl.inject_armed  <= 1'b1;
      injections_armed++;
      @(negedge vif.clk);
    endtask

    task wait_applied(input string what);
      longint start = vif.cycle;
      while (vif.ecc_ctrl.inject_armed) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 20000) fail({what, ": injection never applied"});
      end
      if (injections_applied != injections_armed) begin
        fail($sformatf(
             "%s: %0d injections applied, %0d armed", what, injections_applied, injections_armed));
      end
    endtask

    // Plant an error in an unused data section word through the disabled scratch buffer
    task plant_word(input int addr, input int bit_a, input int bit_b, output logic [31:0] good);
      bit accepted;
      arm(addr, bit_a, bit_b);
      host_input(Scratch, 1'b1, 1'b1, 1'b0, make_cfg(0, 0, 0, 0, 0, 0, 0, 0, 0, 0), make_ptr(addr, 2
                 ), accepted);
      if (!accepted) fail($sformatf("planting word %0d refused", addr));
      wait_input_idle();
      wait_applied($sformatf("word %0d", addr));
      good = m_ram[addr][31:0];
    endtask

    // Plant an error in header word 0 or 1 of a buffer through its configuration write
    task plant_header(input int b, input int word, input logic [31:0] cfg, input logic [31:0] ptr,
                      input int bit_a, input int bit_b = -1, input bit write_data = 1'b0,
                      input bit set_pending = 1'b0);
      bit accepted;
      arm(4 * b + word, bit_a, bit_b);
      host_input(b, 1'b1, write_data, set_pending, cfg, ptr, accepted);
      if (!accepted) fail($sformatf("configuration of buffer %0d refused", b));
      wait_input_idle();
      wait_applied($sformatf("buffer %0d word %0d", b, word));
    endtask

    // Plant an error in a data word of a buffer through a data write of the whole buffer
    task plant_data(input int b, input int index, input int bit_a, input int bit_b = -1);
      bit accepted;
      arm(ptr_of(b) + index, bit_a, bit_b);
      host_input(b, 1'b0, 1'b1, 1'b0, '0, '0, accepted);
      if (!accepted) fail($sformatf("data write of buffer %0d refused", b));
      wait_input_idle();
      wait_applied($sformatf("buffer %0d data word %0d", b, index));
    endtask

    // Check the events since mark: count of one kind at one word by one client, nothing else
    function void expect_events(input string what, input int mark, input ecc_kind_e kind,
                                input int addr = 0, input int client = 0, input int least = 1,
                                input int most = 1);
      int count = 0;
      for (int i = mark; i < ecc_events.size(); i++) begin
        ecc_event_t e = ecc_events[i];
        if (kind == EccClean || e.corrected != (kind == EccCorrected) || e.addr != addr ||
            e.client != client) begin
          fail($sformatf(
               "%s: %s event at word %0d by client %0d, expected %s at word %0d by client %0d",
               what,
               e.corrected ? "corrected" : "uncorrectable",
               e.addr,
               e.client,
               kind.name(),
               addr,
               client
               ));
        end
        count++;
      end
      if (count < least || count > most) begin
        fail($sformatf(
             "%s: %0d %s events at word %0d, expected %0d to %0d",
             what,
             count,
             kind.name(),
             addr,
             least,
             most
             ));
      end
      $display("[%0d] %s: %0d %s events, as expected", vif.cycle, what, count, kind.name());
    endfunction

    // Read a buffer through the output buffer with no model check
    task ecc_output(input int b, input bit read_header, input bit read_data, input int words,
                    output logic [31:0] header[4], output logic [31:0] data[64],
                    output logic [31:0] status);
      OutputCmd cmd;
      issue_output(b, read_header, read_data, 1'b0, cmd);
      if (cmd == null) fail($sformatf("output of buffer %0d refused", b));
      wait_output_done(cmd);
      repeat (4) @(negedge vif.clk);
      read_output(words, header, data, status);
      if (status[0] || int'(status[14:8]) != b)
        fail($sformatf("OBF_STATUS 0x%08x after an output of buffer %0d", status, b));
    endtask

    // Data words of a buffer against the model, with flipped data bits at one index
    function void expect_data(input string what, input int b, input logic [31:0] data[64],
                              input int index = -1, input int bit_a = 0, input int bit_b = -1);
      for (int i = 0; i < words_of(length_of(b)); i++) begin
        logic [31:0] expected = m_ram[ptr_of(b)+i][31:0];
        if (i == index) expected = flip_data(expected, bit_a, bit_b);
        if (!m_ram[ptr_of(b)+i][32]) fail($sformatf("%s: model word %0d unknown", what, i));
        if (data[i] !== expected)
          fail($sformatf("%s: data word %0d %08x, expected %08x", what, i, data[i], expected));
      end
    endfunction

    task ecc_match(input int slot, input int cyc, output stg_match_rsp_t rsp);
      longint start = vif.cycle;
      vif.match_req.valid   <= 1'b1;
      vif.match_req.slot_id <= 11'(slot);
      vif.match_req.cycle   <= 6'(cyc);
      while (!vif.match_ready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.match_req.valid <= 1'b0;
      while (!vif.match_rsp.valid) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 20000) fail("no match response");
      end
      rsp = vif.match_rsp;
      @(negedge vif.clk);
    endtask

    // One encoder fetch, timed from request to response
    task ecc_fetch(input int ch, input int b, input int index, output logic [31:0] data,
                   output bit uncorrectable, output int latency);
      longint start;
      @(negedge vif.clk);
      vif.fetch_req[ch].valid  <= 1'b1;
      vif.fetch_req[ch].buffer <= 7'(b);
      vif.fetch_req[ch].word   <= 6'(index);
      start = vif.cycle;
      do begin
        @(negedge vif.clk);
        if (vif.cycle - start > 1000) fail("no fetch response");
      end while (!vif.fetch_rsp[ch].valid);
      latency = int'(vif.cycle - start);
      data = vif.fetch_rsp[ch].data;
      uncorrectable = vif.fetch_rsp[ch].uncorrectable;
      @(negedge vif.clk);
      vif.fetch_req[ch].valid <= 1'b0;
    endtask

    function TxDesc desc_of(input stg_tx_desc_t d);
      TxDesc t = new();
      t.hit = d.hit;
      t.buffer = int'(d.buffer);
      t.pending = d.pending;
      t.length = int'(d.length);
      return t;
    endfunction

    // Write the transient buffer of a channel with a frame's payload
    task write_tbuf(input int ch, input int length, output logic [31:0] words[64]);
      serial++;
      for (int i = 0; i < 64; i++) words[i] = '0;
      for (int i = 0; i < words_of(length); i++) begin
        words[i] = {4'hE, 1'(ch), 3'd0, 18'(serial), 6'(i)};
        @(negedge vif.clk);
        vif.tbuf_wr[ch].valid <= 1'b1;
        vif.tbuf_wr[ch].addr  <= 6'(i);
        vif.tbuf_wr[ch].data  <= words[i];
      end
      @(negedge vif.clk);
      vif.tbuf_wr[ch].valid <= 1'b0;
    endtask

    // Slot result of kind 0 delivered, 1 null frame, 2 no frame
    function stg_slot_result_t make_result(input int slot, input int cyc, input int kind,
                                           input int ch, input int length);
      stg_slot_result_t r = '0;
      r.slot_id = 11'(slot);
      r.cycle   = 6'(cyc);
      if (kind != 2) begin
        r.channel = 1'(ch);
        r.header.slot_id = 11'(slot);
        r.header.cycle = 6'(cyc);
        r.header.length = 7'(length);
        r.header.node_id = 6'(serial);
        r.header.sync = 1'b1;
        r.header.null_frame = kind == 1;
        r.delivered = kind == 0;
        if (ch == 0) r.status_a.valid_frame = 1'b1;
        else r.status_b.valid_frame = 1'b1;
      end
      r.status_a.activity = 1'b1;
      r.status_b.activity = r.status_b.valid_frame;
      return r;
    endfunction

    // Hand over a slot result and wait until the commit has ended
    task hand_over(input stg_slot_result_t r);
      longint start = vif.cycle;
      vif.slot_result <= r;
      vif.slot_result_valid <= 1'b1;
      while (!vif.slot_result_ready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.slot_result_valid <= 1'b0;
      do begin
        @(negedge vif.clk);
        if (vif.cycle - start > 5000) fail("commit never ended");
      end while (!vif.slot_result_ready);
    endtask

    function logic [31:0] peek_word(input int addr);
      return addr < RamWords / 2 ? dut.u_arbiter.g_bank[0].u_ram.mem[addr] :
          dut.u_arbiter.g_bank[1].u_ram.mem[addr-RamWords/2];
    endfunction

    task read_flags(output logic [31:0] flags[8]);
      for (int r = 0; r < 4; r++) begin
        read_ok(RegNewData0 + 16'(4 * r), flags[r]);
        read_ok(RegTxPending0 + 16'(4 * r), flags[4+r]);
      end
    endtask

    task configure_start();
      ecc_allowed = 1'b1;
      foreach (fifo_skip[b]) fifo_skip[b] = 1'b0;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      while (vif.init_busy) @(negedge vif.clk);
    endtask

    // Encoder fetch: the word on time, corrected or flagged
    task test_ecc_fetch();
      TxDesc desc[2];
      stg_match_rsp_t rsp;
      int clean_latency[2][8];
      int p;
      int mark;
      int cases[5][2] = '{'{-1, -1}, '{7, -1}, '{36, -1}, '{3, 20}, '{30, 38}};
      configure_start();
      config_buffer(5, make_cfg(1, 1, 0, 1, 1, 1, 1, 0, 0, 3), 16, 1'b1, 1'b1);
      vif.poc.state <= POC_NORMAL_ACTIVE;
      p = ptr_of(5);

      // A clean frame first, then single errors in a data bit and a check bit, and double errors
      // in data and check bits
      foreach (cases[k]) begin
        int index = k + 1;
        int bit_a = cases[k][0];
        int bit_b = cases[k][1];
        bit clean = bit_a < 0;
        bit double = bit_b >= 0;
        if (clean) begin
          $display("[%0d] fetch a clean frame", vif.cycle);
        end else begin
          $display("[%0d] fetch, %s error, bits %0d %0d in word %0d", vif.cycle,
                   double ? "double" : "single", bit_a, bit_b, index);
          plant_data(5, index, bit_a, bit_b);
        end
        for (int pass = 0; pass < 2; pass++) begin
          mark = ecc_events.size();
          ecc_match(3, pass, rsp);
          desc[0] = desc_of(rsp.tx_a);
          desc[1] = desc_of(rsp.tx_b);
          if (!desc[0].hit || desc[0].buffer != 5 || !desc[1].hit || desc[1].buffer != 5)
            fail("slot 3 must match buffer 5 on both channels");
          for (int ch = 0; ch < 2; ch++) begin
            for (int i = 0; i < 8; i++) begin
              logic [31:0] data;
              logic [31:0] expected = m_ram[p+i][31:0];
              bit uncorrectable;
              int latency;
              ecc_fetch(ch, 5, i, data, uncorrectable, latency);
              if (clean && pass == 0) clean_latency[ch][i] = latency;
              if (i == index && double) expected = flip_data(expected, bit_a, bit_b);
              if (data !== expected) begin
                fail($sformatf("channel %0d word %0d: %08x, expected %08x", ch, i, data, expected));
              end
              if (uncorrectable != (i == index && double))
                fail($sformatf("channel %0d word %0d: uncorrectable %0d", ch, i, uncorrectable));
              if (latency != clean_latency[ch][i]) begin
                fail($sformatf(
                     "channel %0d word %0d answered after %0d cycles, in a clean frame after %0d",
                     ch,
                     i,
                     latency,
                     clean_latency[ch][i]
                     ));
              end
            end
          end
          for (int ch = 0; ch < 2; ch++) release_frame(ch, desc[ch], 1'b1);
          repeat (10) @(negedge vif.clk);

          // A corrected word was written back, so only the first pass finds it
          if (double) begin
            expect_events("double error fetched twice", mark, EccUncorrectable, p + index,
                          ClientFetch, 2, 2);
          end else if (pass == 0 && !clean) begin
            expect_events("single error fetched", mark, EccCorrected, p + index, ClientFetch, 1, 1);
          end else begin
            expect_events("clean frame", mark, EccClean, 0, 0, 0, 0);
          end
        end
      end
      $display("[%0d] fetches answered after %0d to %0d cycles, as in a clean frame", vif.cycle,
               clean_latency[0].min()[0], clean_latency[0].max()[0]);
      quiet_check("after fetches");
    endtask

    // Transmit header read: a double error in word 1 answers no match and releases the lock
    task test_ecc_header();
      TxDesc desc[2];
      stg_match_rsp_t rsp;
      logic [31:0] cfg6 = make_cfg(1, 0, 0, 1, 1, 1, 1, 0, 0, 4);
      logic [31:0] cfg9 = make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 4);
      logic [31:0] ptr6;
      int mark;
      bit accepted;
      configure_start();
      config_buffer(6, cfg6, 10, 1'b1, 1'b1);
      config_buffer(9, cfg9, 6, 1'b1, 1'b1);
      ptr6 = m_ptr[6];
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Single error in the pointer field: matched, fetched from the right words
      $display("[%0d] single error in word 1", vif.cycle);
      plant_header(6, 1, cfg6, ptr6, 13, -1, 1'b1, 1'b1);
      for (int pass = 0; pass < 2; pass++) begin
        mark = ecc_events.size();
        match_slot(4, pass, desc);
        if (!desc[0].hit || desc[0].buffer != 6 || !desc[1].hit || desc[1].buffer != 6)
          fail("slot 4 must match buffer 6");
        for (int ch = 0; ch < 2; ch++) fetch_frame(ch, desc[ch], 1'b1);
        for (int ch = 0; ch < 2; ch++) release_frame(ch, desc[ch], 1'b1);
        repeat (10) @(negedge vif.clk);
        if (pass == 0) begin
          expect_events("single error in word 1 read by the match", mark, EccCorrected, 4 * 6 + 1,
                        ClientHeader, 1, 2);
        end else begin
          expect_events("match after the write-back", mark, EccClean, 0, 0, 0, 0);
        end
      end

      // Double error in the length field: no buffer on either channel, lock released
      $display("[%0d] double error in word 1", vif.cycle);
      plant_header(6, 1, cfg6, ptr6, 2, 15, 1'b1, 1'b1);
      for (int pass = 0; pass < 2; pass++) begin
        mark = ecc_events.size();
        ecc_match(4, pass, rsp);
        if (rsp.tx_a.hit || rsp.tx_b.hit) begin
          fail($sformatf(
               "slot 4 with a bad word 1 in buffer 6: hit A %0d buffer %0d, B %0d",
               rsp.tx_a.hit,
               rsp.tx_a.buffer,
               rsp.tx_b.hit
               ));
        end
        repeat (10) @(negedge vif.clk);
        expect_events("double error in word 1 read by the match", mark, EccUncorrectable, 4 * 6 + 1,
                      ClientHeader, 1, 2);
      end

      // A configuration write needs the lock, and repairs the buffer
      $display("[%0d] rewrite buffer 6 with no release from media access", vif.cycle);
      mark = ecc_events.size();
      host_input(6, 1'b1, 1'b1, 1'b1, cfg6, ptr6, accepted);
      if (!accepted) fail("rewrite of buffer 6 refused");
      begin
        longint start = vif.cycle;
        wait_input_idle();
        $display("[%0d] rewrite ended after %0d cycles", vif.cycle, vif.cycle - start);
      end
      match_slot(4, 2, desc);
      if (!desc[0].hit || desc[0].buffer != 6 || !desc[0].pending) fail("slot 4 after the rewrite");
      for (int ch = 0; ch < 2; ch++) fetch_frame(ch, desc[ch], 1'b1);
      for (int ch = 0; ch < 2; ch++) release_frame(ch, desc[ch], 1'b1);
      repeat (10) @(negedge vif.clk);
      expect_events("rewrite and frame after the repair", mark, EccClean, 0, 0, 0, 0);
      quiet_check("after header reads");
    endtask

    // Output transfer: corrected data, or data as read and OBF_STATUS[16]
    task test_ecc_output();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] cfg12 = make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 30);
      logic [31:0] ptr12;
      int p;
      int mark;
      configure_start();
      config_buffer(12, cfg12, 20, 1'b1, 1'b0);
      config_buffer(13, make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 31), 8, 1'b1, 1'b0);
      ptr12 = m_ptr[12];
      p = ptr_of(12);
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Single error in data bit 30 of word 3, read twice
      $display("[%0d] single error in a data word", vif.cycle);
      plant_data(12, 3, 30);
      for (int pass = 0; pass < 2; pass++) begin
        mark = ecc_events.size();
        ecc_output(12, 1'b1, 1'b1, 10, header, data, status);
        expect_data("single error", 12, data);
        if (status[16]) fail("OBF_STATUS[16] set after a corrected word");
        if (pass == 0) expect_events("single error read", mark, EccCorrected, p + 3, ClientHost);
        else expect_events("second read after the write-back", mark, EccClean, 0, 0, 0, 0);
      end

      // Double error in word 7, read twice, never written back
      $display("[%0d] double error in a data word", vif.cycle);
      plant_data(12, 7, 0, 31);
      for (int pass = 0; pass < 2; pass++) begin
        mark = ecc_events.size();
        ecc_output(12, 1'b0, 1'b1, 10, header, data, status);
        expect_data("double error", 12, data, 7, 0, 31);
        if (!status[16]) fail("OBF_STATUS[16] clear after an uncorrectable word");
        expect_events("double error read", mark, EccUncorrectable, p + 7, ClientHost);
      end

      // A clean transfer clears the flag
      mark = ecc_events.size();
      ecc_output(13, 1'b1, 1'b1, 4, header, data, status);
      expect_data("clean buffer", 13, data);
      if (status[16]) fail("OBF_STATUS[16] still set after a clean transfer");
      expect_events("clean transfer", mark, EccClean, 0, 0, 0, 0);

      // Header word 0, single then double error
      $display("[%0d] errors in the configuration word", vif.cycle);
      plant_header(12, 0, cfg12, ptr12, 5);
      mark = ecc_events.size();
      ecc_output(12, 1'b1, 1'b0, 0, header, data, status);
      if (header[0] != cfg12 || header[1] != ptr12 || status[16])
        fail($sformatf(
             "header %08x %08x status %08x after a single error", header[0], header[1], status));
      expect_events("single error in word 0", mark, EccCorrected, 4 * 12, ClientHost);
      plant_header(12, 0, cfg12, ptr12, 9, 33);
      mark = ecc_events.size();
      ecc_output(12, 1'b1, 1'b0, 0, header, data, status);
      if (header[0] != flip_data(cfg12, 9, 33) || header[1] != ptr12 || !status[16])
        fail($sformatf(
             "header %08x %08x status %08x after a double error", header[0], header[1], status));
      expect_events("double error in word 0", mark, EccUncorrectable, 4 * 12, ClientHost);
    endtask

    // Input transfer of data alone: a double error in word 1 writes nothing
    task test_ecc_input();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] cfg20 = make_cfg(1, 0, 0, 0, 1, 0, 1, 0, 0, 7);
      logic [31:0] ptr20;
      logic [31:0] ram_before[RamWords];
      logic [31:0] ram_after[RamWords];
      logic [31:0] flags[8];
      mword_t model_ram[RamWords];
      int mark;
      bit accepted;
      configure_start();
      config_buffer(20, cfg20, 8, 1'b1, 1'b0);
      ptr20 = m_ptr[20];
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Single error in the length field: the data land whole
      $display("[%0d] single error in word 1", vif.cycle);
      plant_header(20, 1, cfg20, ptr20, 4);
      mark = ecc_events.size();
      host_input(20, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
      wait_input_idle();
      repeat (4) @(negedge vif.clk);
      expect_events("single error in word 1", mark, EccCorrected, 4 * 20 + 1, ClientHost);
      read_ok(RegIbfStatus, status);
      if (status[16]) fail("IBF_STATUS[16] set after a corrected word 1");
      mark = ecc_events.size();
      host_output(20, 1'b1, 1'b1, 1'b0);
      expect_events("read back", mark, EccClean, 0, 0, 0, 0);
      quiet_check("after a corrected input");

      // Double error: no data word, no pending bit
      $display("[%0d] double error in word 1", vif.cycle);
      plant_header(20, 1, cfg20, ptr20, 12, 34);
      wait_input_idle();
      repeat (4) @(negedge vif.clk);
      peek_ram(ram_before);
      model_ram = m_ram;
      mark = ecc_events.size();
      host_input(20, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
      if (!accepted) fail("data transfer refused");
      wait_input_idle();
      repeat (10) @(negedge vif.clk);
      expect_events("double error in word 1", mark, EccUncorrectable, 4 * 20 + 1, ClientHost);
      read_ok(RegIbfStatus, status);
      if (!status[16]) fail("IBF_STATUS[16] clear after a transfer that met a bad word 1");
      peek_ram(ram_after);
      for (int i = 0; i < RamWords; i++) begin
        if (ram_after[i] !== ram_before[i])
          fail($sformatf("word %0d changed from %08x to %08x", i, ram_before[i], ram_after[i]));
      end
      read_flags(flags);
      if (flags[4][20]) fail("pending bit of buffer 20 set by a transfer that wrote nothing");

      // The transfer wrote nothing, so the model keeps the earlier content
      m_ram = model_ram;
      m_pending[20] = 1'b0;
      void'(versions[20].pop_back());
      versions[20][$].t_end = -1;

      // A configuration write repairs it and clears the flag
      $display("[%0d] repair", vif.cycle);
      mark = ecc_events.size();
      host_input(20, 1'b1, 1'b0, 1'b0, cfg20, ptr20, accepted);
      wait_input_idle();
      read_ok(RegIbfStatus, status);
      if (status[16]) fail("IBF_STATUS[16] still set after a clean transfer");
      host_input(20, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
      wait_input_idle();
      host_output(20, 1'b1, 1'b1, 1'b0);
      repeat (4) @(negedge vif.clk);
      expect_events("repair, data write and read back", mark, EccClean, 0, 0, 0, 0);
      quiet_check("after the repair");
    endtask

    // A configuration write reads nothing, so it repairs bad words 0 and 1
    task test_ecc_config();
      TxDesc desc[2];
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] cfg = make_cfg(1, 0, 0, 0, 1, 0, 1, 0, 0, 8);
      logic [31:0] ptr;
      int mark;
      bit accepted;
      configure_start();
      config_buffer(33, cfg, 12, 1'b1, 1'b0);
      ptr = m_ptr[33];
      vif.poc.state <= POC_NORMAL_ACTIVE;
      for (int k = 0; k < 4; k++) begin
        int word = k % 2;
        bit double = k >= 2;
        $display("[%0d] %s error in word %0d", vif.cycle, double ? "double" : "single", word);
        plant_header(33, word, cfg, ptr, 20 + word, double ? 35 : -1);

        // Read a double error first, a single one would be written back
        if (double) begin
          mark = ecc_events.size();
          ecc_output(33, 1'b1, 1'b0, 0, header, data, status);
          if (!status[16]) fail("OBF_STATUS[16] clear after a bad header word");
          expect_events("bad header word read", mark, EccUncorrectable, 4 * 33 + word,
                        ClientHost);
        end

        // Rewrite configuration and data, with the pending bit
        mark = ecc_events.size();
        host_input(33, 1'b1, 1'b1, 1'b1, cfg, ptr, accepted);
        if (!accepted) fail("rewrite refused");
        wait_input_idle();
        repeat (4) @(negedge vif.clk);
        expect_events("configuration write over a bad word", mark, EccClean, 0, 0, 0, 0);
        read_ok(RegIbfStatus, status);
        if (status[16]) fail("IBF_STATUS[16] set by a configuration write");
        ecc_output(33, 1'b1, 1'b1, 6, header, data, status);
        if (header[0] != cfg || header[1] != ptr || status[16])
          fail($sformatf(
               "header %08x %08x status %08x after the rewrite", header[0], header[1], status));
        expect_data("rewritten buffer", 33, data);
        match_slot(8, k, desc);
        if (!desc[0].hit || desc[0].buffer != 33 || !desc[0].pending)
          fail("slot 8 after the rewrite");
        fetch_frame(0, desc[0], 1'b1);
        release_frame(0, desc[0], 1'b1);
        repeat (10) @(negedge vif.clk);
        expect_events("rewritten buffer read and sent", mark, EccClean, 0, 0, 0, 0);
      end
      quiet_check("after the rewrites");
    endtask

    // Receive commit: a bad word 1 of the target drops the frame and writes nothing
    task test_ecc_commit();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] words[64];
      logic [31:0] status;
      logic [31:0] flags_before[8];
      logic [31:0] flags_after[8];
      logic [31:0] ram_before[RamWords];
      logic [31:0] ram_after[RamWords];
      logic [31:0] cfg12 = make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 30);
      logic [31:0] ptr12;
      stg_slot_result_t r;
      int mark;
      int rx_before;
      configure_start();
      config_buffer(12, cfg12, 20, 1'b0, 1'b0);
      config_buffer(14, make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 30), 20, 1'b0, 1'b0);
      config_buffer(40, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 20, 1'b0, 1'b0);
      ptr12 = m_ptr[12];
      filter_word = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Single error in word 1: the frame lands whole
      $display("[%0d] single error in word 1", vif.cycle);
      plant_header(12, 1, cfg12, ptr12, 17);
      mark = ecc_events.size();
      rx_before = seen_rx_done;
      write_tbuf(0, 16, words);
      r = make_result(30, 1, 0, 0, 16);
      hand_over(r);
      repeat (4) @(negedge vif.clk);
      expect_events("single error in word 1", mark, EccCorrected, 4 * 12 + 1, ClientCommit);
      if (seen_rx_done != rx_before + 1) fail("no rx_done for a commit with a corrected word 1");
      mark = ecc_events.size();
      ecc_output(12, 1'b1, 1'b1, 8, header, data, status);
      for (int i = 0; i < 8; i++) begin
        if (data[i] != words[i])
          fail($sformatf("data word %0d %08x, expected %08x", i, data[i], words[i]));
      end
      if (header[1] != ptr12 || header[2] != model_rx_header(
              r.header
          ) || header[3][29:0] != 30'(model_status(
              r, 12
          )) || !header[3][31]) begin
        fail($sformatf("header %08x %08x %08x after the commit", header[1], header[2], header[3]));
      end
      expect_events("read back", mark, EccClean, 0, 0, 0, 0);

      // Double error in word 1: delivered, null and empty slots all leave every word alone
      for (int kind = 0; kind < 3; kind++) begin
        $display("[%0d] double error in word 1, slot result kind %0d", vif.cycle, kind);
        plant_header(12, 1, cfg12, ptr12, 6, 32 + kind);
        write_tbuf(0, 16, words);
        repeat (4) @(negedge vif.clk);
        peek_ram(ram_before);
        read_flags(flags_before);
        mark = ecc_events.size();
        rx_before = seen_rx_done;
        r = make_result(30, 2 + kind, kind, 0, 16);
        hand_over(r);
        repeat (10) @(negedge vif.clk);
        expect_events("commit into a bad buffer", mark, EccUncorrectable, 4 * 12 + 1, ClientCommit);
        if (seen_rx_done != rx_before) fail("rx_done from a dropped commit");
        peek_ram(ram_after);
        for (int i = 0; i < RamWords; i++) begin
          if (ram_after[i] !== ram_before[i])
            fail($sformatf("word %0d changed from %08x to %08x", i, ram_before[i], ram_after[i]));
        end
        read_flags(flags_after);
        if (flags_after != flags_before) fail("NEW_DATA or TX_PENDING changed by a dropped commit");
      end

      // Rewritten, the buffer takes frames again
      mark = ecc_events.size();
      begin
        bit accepted;
        host_input(12, 1'b1, 1'b0, 1'b0, cfg12, ptr12, accepted);
        wait_input_idle();
      end
      write_tbuf(0, 16, words);
      r = make_result(30, 9, 0, 0, 16);
      hand_over(r);
      ecc_output(12, 1'b1, 1'b1, 8, header, data, status);
      if (data[7] != words[7] || header[2] != model_rx_header(r.header))
        fail("frame after the rewrite");
      expect_events("frame after the rewrite", mark, EccClean, 0, 0, 0, 0);
    endtask

    // FIFO: a buffer with a bad word 1 is skipped and never popped
    task test_ecc_fifo();
      logic [31:0] status;
      logic [31:0] fifo_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      longint duration;
      int mark;
      int addr41 = 4 * 41 + 1;
      configure_start();
      config_buffer(40, fifo_cfg, 16, 1'b0, 1'b0);
      arm(addr41, 8, 9);
      config_buffer(41, fifo_cfg, 16, 1'b0, 1'b0);
      wait_applied("buffer 41 word 1");
      arm(4 * 42 + 1, 1);
      config_buffer(42, fifo_cfg, 16, 1'b0, 1'b0);
      wait_applied("buffer 42 word 1");
      config_buffer(43, fifo_cfg, 16, 1'b0, 1'b0);
      filter_word   = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      fifo_skip[41] = 1'b1;
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // First round: 40, skip 41, 42 with a corrected word 1, 43, then full
      $display("[%0d] fill", vif.cycle);
      mark = ecc_events.size();
      slot_end(200, 0, 0, 0, 16, duration);
      expect_events("frame into buffer 40", mark, EccClean, 0, 0, 0, 0);
      mark = ecc_events.size();
      slot_end(201, 0, 0, 1, 16, duration);
      repeat (4) @(negedge vif.clk);
      begin
        int skipped = 0;
        int corrected = 0;
        for (int i = mark; i < ecc_events.size(); i++) begin
          ecc_event_t e = ecc_events[i];
          if (e.uncorrectable && e.addr == addr41 && e.client == ClientCommit) skipped++;
          else if (e.corrected && e.addr == 4 * 42 + 1 && e.client == ClientCommit) corrected++;
          else fail($sformatf("event at word %0d by client %0d", e.addr, e.client));
        end
        if (skipped != 1 || corrected != 1)
          fail($sformatf("%0d reads of bad buffer 41, %0d corrected in 42", skipped, corrected));
      end
      mark = ecc_events.size();
      slot_end(202, 0, 0, 0, 16, duration);
      slot_end(203, 0, 0, 0, 16, duration);
      if (pushes != 3 || overflows != 1)
        fail($sformatf("%0d pushes and %0d overflows with 3 usable buffers", pushes, overflows));
      quiet_check("after the fill");

      // Pops never return 41, and the ring keeps skipping it
      $display("[%0d] rounds of pops and frames", vif.cycle);
      for (int round = 0; round < 6; round++) begin
        host_pop();
        read_ok(RegObfStatus, status);
        if (status[16]) fail("OBF_STATUS[16] after a clean pop");
        slot_end(210 + round, round, 0, round % 2, 4 + round, duration);
        if (round % 2 == 1) begin
          host_pop();
          read_ok(RegObfStatus, status);
          if (status[16]) fail("OBF_STATUS[16] after a clean pop");
        end
      end
      while (fifo_q.size() > 0) host_pop();
      host_pop();
      quiet_check("after the rounds");
      begin
        int tries = 0;
        for (int i = mark; i < ecc_events.size(); i++) begin
          ecc_event_t e = ecc_events[i];
          if (!e.uncorrectable || e.addr != addr41 || e.client != ClientCommit)
            fail($sformatf("event at word %0d by client %0d", e.addr, e.client));
          tries++;
        end
        if (tries == 0) fail("buffer 41 never tried again");
        $display("[%0d] %0d frames stored, %0d overflows, buffer 41 tried %0d times", vif.cycle,
                 pushes, overflows, tries);
      end

      // A double error in a stored frame shows in OBF_STATUS[16] of its pop
      $display("[%0d] double error in a FIFO frame", vif.cycle);
      begin
        int b;
        int p;
        FifoFrame f;
        for (int k = 0; k < ring.size(); k++) begin
          b = ring[(ring_write+k)%ring.size()];
          if (!fifo_skip[b]) break;
        end
        p = ptr_of(b);
        arm(p + 5, 14, 27);
        slot_end(220, 0, 0, 0, 16, duration);
        wait_applied("FIFO frame word 5");
        repeat (4) @(negedge vif.clk);
        if (fifo_q.size() != 1) fail("frame with a bad word not stored in the FIFO");
        f = fifo_q[$];
        if (f.buffer != b) fail("FIFO frame in an unexpected buffer");
        f.data[5] = flip_data(f.data[5], 14, 27);
        mark = ecc_events.size();
        host_pop();
        read_ok(RegObfStatus, status);
        if (!status[16]) fail("OBF_STATUS[16] clear after a pop of a bad word");
        expect_events("pop of a bad word", mark, EccUncorrectable, p + 5, ClientHost);
      end
    endtask

    // Two or four corrected words read on consecutive grants are all written back
    task test_ecc_writeback();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] good;
      int placements[4][2] = '{'{0, 2}, '{9, 2}, '{18, 2}, '{5, 4}};
      logic [31:0] on = make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 30);
      logic [31:0] off = make_cfg(0, 0, 0, 0, 0, 0, 1, 0, 0, 30);
      int p = DataBase + 100;
      bit accepted;
      configure_start();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      foreach (placements[k]) begin
        int first = placements[k][0];
        int run = placements[k][1];
        int mark;
        $display("[%0d] %0d single errors from data word %0d", vif.cycle, run, first);

        // Plant with the buffer disabled, then enable it without writing data
        host_input(30, 1'b1, 1'b1, 1'b0, off, make_ptr(p, 40), accepted);
        wait_input_idle();
        for (int j = 0; j < run; j++) plant_word(p + first + j, (7 * j + k) % 32, -1, good);
        host_input(30, 1'b1, 1'b0, 1'b0, on, make_ptr(p, 40), accepted);
        if (!accepted) fail("enabling buffer 30 refused");
        wait_input_idle();

        // Every corrected word is reported once, the first two on consecutive clocks
        mark = ecc_events.size();
        ecc_output(30, 1'b0, 1'b1, 20, header, data, status);
        expect_data("corrected words", 30, data);
        if (ecc_events.size() - mark != run)
          fail($sformatf("%0d events for %0d corrected words", ecc_events.size() - mark, run));
        for (int j = 0; j < run; j++) begin
          ecc_event_t e = ecc_events[mark+j];
          if (!e.corrected || e.addr != p + first + j || e.client != ClientHost)
            fail($sformatf("event %0d: word %0d client %0d", j, e.addr, e.client));
          if (j == 1 && e.cycle != ecc_events[mark].cycle + 1)
            fail("corrected words not read on consecutive grants, the case is not reached");
        end

        // The second read finds every word clean
        repeat (20) @(negedge vif.clk);
        mark = ecc_events.size();
        ecc_output(30, 1'b0, 1'b1, 20, header, data, status);
        expect_data("after the write-backs", 30, data);
        expect_events("second read", mark, EccClean, 0, 0, 0, 0);
      end
    endtask

    // Wait for the scrub to read one word, and return the clock of its event
    task wait_scrub(input int addr, input ecc_kind_e kind, input longint limit,
                    output longint seen);
      int mark = ecc_events.size();
      longint start = vif.cycle;
      forever begin
        while (mark < ecc_events.size()) begin
          ecc_event_t e = ecc_events[mark++];
          if (e.client == ClientScrub && e.addr == addr && e.corrected == (kind == EccCorrected))
          begin
            seen = e.cycle;
            return;
          end
        end
        fork
          begin
            fork
              @(ecc_seen);
              repeat (64) @(negedge vif.clk);
            join_any
            disable fork;
          end
        join
        if (vif.cycle - start > limit)
          fail($sformatf("scrub never reported word %0d within %0d cycles", addr, limit));
      end
    endtask

    // A client write between a scrub read and its write-back wins
    task race_scrub(input string writer, input int b, input int sentinel, input int interval,
                    input int offset_first, input int offset_last);
      int p = ptr_of(b);
      int counts[4];
      counts = '{0, 0, 0, 0};
      for (int offset = offset_first; offset <= offset_last; offset++) begin
        logic [31:0] bad;
        logic [31:0] timeline[$];
        logic [31:0] words[64];
        logic [31:0] expected;
        logic [31:0] header[4];
        logic [31:0] data[64];
        logic [31:0] status;
        longint seen;
        int mark;
        bit accepted;
        bit read_bad = 0;
        bit stop = 0;

        // Plant behind the scrub, then wait until it is back at the sentinel
        if (writer == "commit") write_tbuf(0, 8, words);
        forever begin
          mark = ecc_events.size();
          plant_data(b, 0, 4 + offset % 20);
          bad = peek_word(p);
          wait_scrub(sentinel, EccUncorrectable, 2048 * (interval + 8), seen);
          read_bad = 0;
          for (int i = mark; i < ecc_events.size(); i++) if (ecc_events[i].addr == p) read_bad = 1;
          if (!read_bad) break;
        end
        mark = ecc_events.size();
        repeat (offset) @(negedge vif.clk);

        // Write the word while recording what the RAM holds there
        timeline.push_back(bad);
        fork
          begin
            if (writer == "input") begin
              host_input(b, 1'b0, 1'b1, 1'b0, '0, '0, accepted);
              wait_input_idle();
            end else begin
              hand_over(make_result(9, offset % 64, 0, 0, 8));
            end
            repeat (12) @(negedge vif.clk);
            stop = 1;
          end
          while (!stop) begin
            @(negedge vif.clk);
            if (peek_word(p) !== timeline[$]) timeline.push_back(peek_word(p));
          end
        join
        expected = writer == "input" ? m_ram[p][31:0] : words[0];
        if (timeline[$] !== expected) begin
          foreach (timeline[i]) $display("  value %0d: %08x", i, timeline[i]);
          fail($sformatf(
               "%s at offset %0d: word %0d holds %08x, the write stored %08x",
               writer,
               offset,
               p,
               timeline[$],
               expected
               ));
        end

        // Sort by order: 0 write first, 1 write-back first, 2 write between read and write-back
        read_bad = 0;
        for (int i = mark; i < ecc_events.size(); i++) begin
          ecc_event_t e = ecc_events[i];
          if (e.uncorrectable && e.client == ClientScrub) continue;
          if (e.addr != p || !e.corrected || e.client != ClientScrub)
            fail($sformatf("event at word %0d by client %0d", e.addr, e.client));
          read_bad = 1;
        end
        if (!read_bad) counts[0]++;
        else if (timeline.size() == 3 && timeline[1] == flip_data(bad, 4 + offset % 20))
          counts[1]++;
        else if (timeline.size() == 2) counts[2]++;
        else counts[3]++;
        if (counts[3] != 0) begin
          foreach (timeline[i]) $display("  value %0d: %08x", i, timeline[i]);
          fail($sformatf("%s at offset %0d: unexpected sequence of stored values", writer, offset));
        end

        // Read back through the port, clean
        mark = ecc_events.size();
        ecc_output(b, 1'b0, 1'b1, 4, header, data, status);
        if (data[0] !== expected)
          fail($sformatf("%s at offset %0d: read back %08x", writer, offset, data[0]));
        for (int i = mark; i < ecc_events.size(); i++) begin
          if (!ecc_events[i].uncorrectable || ecc_events[i].client != ClientScrub)
            fail("event at the read back");
        end
      end
      $display(
          "[%0d] %s: write before the scrub read %0d, write-back first %0d, write between read and write-back %0d",
          vif.cycle, writer, counts[0], counts[1], counts[2]);
      if (counts[2] == 0) fail({writer, ": no offset put the write between read and write-back"});
    endtask

    task test_ecc_drop();
      logic [31:0] good;
      int interval = 4;
      int ahead = 24;
      configure_start();
      next_pointer = DataBase + 200;
      config_buffer(20, make_cfg(1, 0, 0, 0, 1, 0, 1, 0, 0, 5), 8, 1'b1, 1'b0);
      next_pointer = DataBase + 600;
      config_buffer(21, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 9), 8, 1'b1, 1'b0);
      vif.poc.state <= POC_NORMAL_ACTIVE;
      bus_gap_max = 0;

      // Double errors ahead of each buffer tell where the scrub is
      plant_word(ptr_of(20) - ahead, 1, 2, good);
      plant_word(ptr_of(21) - ahead, 1, 2, good);
      @(negedge vif.clk);
      vif.ecc_ctrl.scrub_interval <= 12'(interval);
      $display("[%0d] scrub every %0d cycles, sentinels %0d words ahead", vif.cycle, interval,
               ahead);
      race_scrub("input", 20, ptr_of(20) - ahead, interval, 40, 100);
      race_scrub("commit", 21, ptr_of(21) - ahead, interval, 50, 110);
    endtask

    // The scrub sweep at the largest interval finds a single error and repairs it
    task test_ecc_scrub();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] good_single;
      logic [31:0] good_double;
      longint seen;
      longint switched;
      int single_addr = 1800;
      int double_addr = 800;
      int mark;
      bit accepted;
      configure_start();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      plant_word(single_addr, 30, 5, good_single);
      plant_word(double_addr, 32, 38, good_double);

      // Find where the scrub is with a fast sweep
      $display("[%0d] fast sweep", vif.cycle);
      @(negedge vif.clk);
      vif.ecc_ctrl.scrub_interval <= 12'd1;
      wait_scrub(single_addr, EccUncorrectable, 3 * RamWords, seen);

      // Slow down right behind the sentinel, and turn it into a single error
      @(negedge vif.clk);
      vif.ecc_ctrl.scrub_interval <= 12'(ScrubIntervalLimit);
      switched = vif.cycle;
      plant_word(single_addr, 9, -1, good_single);
      mark = ecc_events.size();
      $display("[%0d] sweep at %0d cycles", vif.cycle, ScrubIntervalLimit);
      wait_scrub(single_addr, EccCorrected, RamWords * (ScrubIntervalLimit + 1), seen);
      $display("[%0d] single error found %0d cycles after the switch, bound %0d", vif.cycle,
               seen - switched, RamWords * ScrubIntervalLimit);
      if (seen - switched > RamWords * ScrubIntervalLimit + 16)
        fail("sweep slower than 2,048 intervals");
      if (seen - switched < (RamWords - 8) * ScrubIntervalLimit)
        fail("sweep faster than its interval");
      begin
        int doubles = 0;
        for (int i = mark; i < ecc_events.size(); i++) begin
          ecc_event_t e = ecc_events[i];
          if (e.client != ClientScrub) fail("event of a client other than the scrub");
          if (e.addr == double_addr && e.uncorrectable) doubles++;
          else if (e.addr != single_addr || !e.corrected)
            fail($sformatf("scrub event at word %0d", e.addr));
        end
        if (doubles != 1) fail($sformatf("double error reported %0d times in one sweep", doubles));
      end

      // Read both words through enabled buffers: the single was written back, the double not
      @(negedge vif.clk);
      vif.ecc_ctrl.scrub_interval <= 12'd0;
      repeat (10) @(negedge vif.clk);
      mark = ecc_events.size();
      host_input(50, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 60), make_ptr(
                 single_addr, 2), accepted);
      wait_input_idle();
      host_input(51, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 61), make_ptr(
                 double_addr, 2), accepted);
      wait_input_idle();
      ecc_output(50, 1'b0, 1'b1, 1, header, data, status);
      if (data[0] != good_single || status[16]) fail("word found by the scrub not repaired");
      expect_events("word written back by the scrub", mark, EccClean, 0, 0, 0, 0);
      ecc_output(51, 1'b0, 1'b1, 1, header, data, status);
      if (data[0] != good_double || !status[16]) fail("double error changed by the scrub");
      expect_events("double error after the sweep", mark, EccUncorrectable, double_addr,
                    ClientHost);
    endtask

    // Every single bit of the code word is corrected, every pair detected
    task test_ecc_bits();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      int p;
      configure_start();
      config_buffer(60, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 12), 8, 1'b1, 1'b0);
      p = ptr_of(60);
      vif.poc.state <= POC_NORMAL_ACTIVE;
      for (int k = 0; k < 2 * 39; k++) begin
        int bit_a = k % 39;
        int bit_b = k < 39 ? -1 : (bit_a + $urandom_range(1, 38)) % 39;
        int index = k % 4;
        int mark;
        plant_data(60, index, bit_a, bit_b);
        mark = ecc_events.size();
        ecc_output(60, 1'b0, 1'b1, 4, header, data, status);
        if (bit_b < 0) begin
          expect_data($sformatf("bit %0d", bit_a), 60, data);
          expect_events($sformatf("bit %0d", bit_a), mark, EccCorrected, p + index, ClientHost);
        end else begin
          expect_data($sformatf("bits %0d and %0d", bit_a, bit_b), 60, data, index, bit_a, bit_b);
          expect_events($sformatf("bits %0d and %0d", bit_a, bit_b), mark, EccUncorrectable,
                        p + index, ClientHost);
          if (!status[16]) fail("OBF_STATUS[16] clear");
        end
      end
    endtask

    // Initialization after reset, a reset in the middle of it, and transfers that wait for it
    task reset_unit(input int hold);
      ignore_events = 1'b1;
      idle_inputs();
      vif.ecc_ctrl.inject_armed <= 1'b0;
      vif.rst_n <= 1'b0;
      repeat (hold) @(negedge vif.clk);
      if (!vif.init_busy) fail("init_busy low in reset");
      vif.rst_n <= 1'b1;
      reset_model();
      ignore_events = 1'b0;
    endtask

    // Clocks out of reset with init_busy high, and the clock it fell
    task count_busy(output longint busy, output longint ended);
      busy = 0;
      forever begin
        @(negedge vif.clk);
        if (!vif.init_busy) break;
        busy++;
        if (busy > 3 * RamWords) fail("initialization never ended");
      end
      ended = vif.cycle;
    endtask

    task test_ecc_init();
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      logic [31:0] cfg127 = make_cfg(0, 1, 0, 1, 1, 1, 1, 2, 9, 77);
      logic [31:0] ptr127 = make_ptr(RamWords - 8, 16);
      OutputCmd cmd;
      longint busy;
      longint ended;
      bit accepted;
      configure_start();

      // Fill every header and data word with something other than 0
      $display("[%0d] fill the message RAM", vif.cycle);
      for (int b = 0; b < 24; b++) begin
        host_input(b, 1'b1, 1'b1, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 100 + b), make_ptr(
                   DataBase + 64 * b, 127), accepted);
        wait_input_idle();
      end
      for (int b = 24; b < 128; b++) begin
        host_input(b, 1'b1, 1'b0, 1'b0, make_cfg(0, 1, 0, 1, 1, 1, 1, 3, 5, b), make_ptr(2000, 100),
                   accepted);
        wait_input_idle();
      end

      // Reset, and again halfway through the initialization
      $display("[%0d] reset", vif.cycle);
      reset_unit(3);
      for (int k = 0; k < RamWords / 2; k++) begin
        @(negedge vif.clk);
        if (!vif.init_busy) fail($sformatf("init_busy fell %0d cycles after reset", k));
      end
      $display("[%0d] reset during the initialization", vif.cycle);
      reset_unit(2);

      // Transfers issued during the initialization wait for it
      fork
        count_busy(busy, ended);
        begin
          repeat (5) @(negedge vif.clk);
          host_input(Scratch, 1'b1, 1'b1, 1'b0, cfg127, ptr127, accepted);
          if (!accepted) fail("input command refused during the initialization");
          issue_output(120, 1'b1, 1'b0, 1'b0, cmd);
          if (cmd == null) fail("output command refused during the initialization");
        end
      join
      $display("[%0d] init_busy high for %0d cycles after reset", vif.cycle, busy);
      if (busy < RamWords - 2 || busy > RamWords + 4)
        fail($sformatf("initialization took %0d cycles, expected 2,048", busy));
      wait_input_idle();
      wait_output_done(cmd);
      $display("[%0d] input done %0d and output done %0d cycles after the initialization",
               vif.cycle, input_cmd.done_cycle - ended, cmd.done_cycle - ended);
      if (input_cmd.done_cycle < ended || cmd.done_cycle < ended)
        fail("a transfer ended before the initialization");
      read_output(0, header, data, status);
      foreach (header[w]) if (header[w] != 0) fail("header of buffer 120 after the initialization");

      // Every header word reads 0, but for the buffer written after the initialization
      $display("[%0d] read every header", vif.cycle);
      for (int b = 0; b < 128; b++) begin
        logic [31:0] expected[4] = '{0, 0, 0, 0};
        if (b == Scratch) expected = '{cfg127, ptr127, 0, 0};
        ecc_output(b, 1'b1, 1'b0, 0, header, data, status);
        if (header[0] != expected[0] || header[1] != expected[1] || header[2] != 0 || header[3] != 0)
          fail(
              $sformatf(
              "buffer %0d header %08x %08x %08x %08x", b, header[0], header[1], header[2], header[3]
              ));
      end

      // Every data word reads 0, but for the words written after the initialization
      $display("[%0d] read every data word", vif.cycle);
      for (int b = 0; b < 24; b++) begin
        host_input(b, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 100 + b), make_ptr(
                   DataBase + 64 * b, 127), accepted);
        if (!accepted) fail("configuration refused");
        wait_input_idle();
        ecc_output(b, 1'b0, 1'b1, 64, header, data, status);
        for (int i = 0; i < 64; i++) begin
          int addr = DataBase + 64 * b + i;
          logic [31:0] expected = addr >= RamWords - 8 ? m_ram[addr][31:0] : '0;
          if (data[i] !== expected)
            fail($sformatf("word %0d reads %08x, expected %08x", addr, data[i], expected));
        end
      end
      expect_events("initialization", 0, EccClean, 0, 0, 0, 0);
    endtask

    // Check bits of a data word, from the code table of the specification
    function logic [6:0] code_check(input logic [31:0] data);
      logic [31:0] rows[7] = '{
          32'h00001FFF,
          32'h007FE00F,
          32'h1F81E0F0,
          32'h638E2311,
          32'hACB24D22,
          32'hD5549644,
          32'hFA691888
      };
      for (int i = 0; i < 7; i++) code_check[i] = ^(data & rows[i]);
    endfunction

    function logic [6:0] peek_check(input int addr);
      return addr < RamWords / 2 ? dut.u_arbiter.g_bank[0].u_check.mem[addr][6:0] :
          dut.u_arbiter.g_bank[1].u_check.mem[addr-RamWords/2][6:0];
    endfunction

    // Fetch the words of a buffer on one channel, each request raised in the clock after the
    // answer to the one before, which is as fast as the fetch handshake allows
    task burst_fetch(input int ch, input int b, input int words, output int latency_max);
      stg_fetch_req_t request = '{valid: 1'b1, buffer: 7'(b), word: 6'd0};
      latency_max = 0;
      vif.fetch_req[ch] <= request;
      for (int i = 0; i < words; i++) begin
        logic [31:0] expected = m_ram[ptr_of(b)+i][31:0];
        longint start = vif.cycle;
        do begin
          @(negedge vif.clk);
          if (vif.cycle - start > 1000) fail("no fetch response");
        end while (!vif.fetch_rsp[ch].valid);
        if (vif.cycle - start > latency_max) latency_max = int'(vif.cycle - start);
        if (vif.fetch_rsp[ch].data !== expected || vif.fetch_rsp[ch].uncorrectable) begin
          fail($sformatf(
               "channel %0d word %0d: %08x uncorrectable %0d, expected %08x",
               ch,
               i,
               vif.fetch_rsp[ch].data,
               vif.fetch_rsp[ch].uncorrectable,
               expected
               ));
        end
        words_fetched++;

        // Hold the request through the answer clock, then raise the next one
        @(negedge vif.clk);
        request.word  = 6'(i + 1);
        request.valid = i + 1 < words;
        vif.fetch_req[ch] <= request;
      end
    endtask

    // Fetch one frame on both channels while the next slot's match starts delay clocks in
    // The clocks without room and those in which a read waited for it are counted from the
    // arbiter, only to show that the traffic reaches the case.
    task wb_traffic(input int delay, output int latency[2], output int full, output int held);
      TxDesc frame[2];
      TxDesc next[2];
      bit stop = 0;
      full = 0;
      held = 0;
      match_slot(3, delay % 64, frame);
      if (!frame[0].hit || frame[0].buffer != 5 || !frame[1].hit || frame[1].buffer != 5)
        fail("slot 3 must match buffer 5 on both channels");
      fork
        begin
          fork
            burst_fetch(0, 5, words_of(length_of(5)), latency[0]);
            burst_fetch(1, 5, words_of(length_of(5)), latency[1]);
            begin
              repeat (delay) @(negedge vif.clk);
              match_slot(4, delay % 64, next);
            end
          join
          stop = 1;
        end
        while (!stop) begin
          bit asked = 0;
          @(posedge vif.clk);
          for (int c = 0; c < stg_msg_pkg::NumRamClients; c++)
            asked |= dut.u_arbiter.req_i[c].req && !dut.u_arbiter.req_i[c].write;
          if (!dut.u_arbiter.read_room) full++;
          if (!dut.u_arbiter.read_room && asked) held++;
        end
      join
      @(negedge vif.clk);
      if (!next[0].hit || next[0].buffer != 6 || !next[1].hit || next[1].buffer != 9)
        fail("slot 4 must match buffer 6 on channel A and buffer 9 on channel B");

      // Release the frame as sent and the next slot's buffers as not sent
      for (int ch = 0; ch < 2; ch++) release_frame(ch, frame[ch], 1'b1);
      for (int ch = 0; ch < 2; ch++) release_frame(ch, next[ch], 1'b0);
      repeat (20) @(negedge vif.clk);
    endtask

    // Full write-back queue: both channels fetch corrected words back to back while the match
    // of the next slot reads corrected headers
    task test_ecc_wb_full();
      logic [31:0] cfg5 = make_cfg(1, 0, 0, 1, 1, 1, 1, 0, 0, 3);
      logic [31:0] cfg6 = make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 4);
      logic [31:0] cfg9 = make_cfg(1, 0, 0, 1, 1, 1, 0, 0, 0, 4);
      logic [31:0] ptr5;
      int clean_latency[2];
      int latency[2];
      int full;
      int held;
      int reached = 0;
      int p;
      int headers[2];
      configure_start();
      config_buffer(5, cfg5, 32, 1'b1, 1'b1);
      config_buffer(6, cfg6, 4, 1'b1, 1'b1);
      config_buffer(9, cfg9, 6, 1'b1, 1'b1);
      ptr5 = m_ptr[5];
      p = ptr_of(5);
      headers = '{4 * 6 + 1, 4 * 9 + 1};
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Time the fetches of a clean frame
      begin
        int mark = ecc_events.size();
        wb_traffic(0, clean_latency, full, held);
        expect_events("clean traffic", mark, EccClean, 0, 0, 0, 0);
        $display("[%0d] clean frame: fetches answered within %0d and %0d cycles", vif.cycle,
                 clean_latency[0], clean_latency[1]);
      end

      // Sweep the match start across the fetch pattern
      for (int delay = 0; delay < 12; delay++) begin
        int mark;
        int fetch_events[16];
        int header_events[2];
        bit accepted;

        // Plant single errors in every data word and in word 1 of both next buffers
        host_input(5, 1'b1, 1'b0, 1'b0, cfg5 & ~(32'h1 << CfgEnable), ptr5, accepted);
        if (!accepted) fail("disabling buffer 5 refused");
        wait_input_idle();
        for (int i = 0; i < 16; i++) begin
          logic [31:0] good;
          plant_word(p + i, (7 * i + 3 * delay) % 39, -1, good);
        end
        host_input(5, 1'b1, 1'b0, 1'b1, cfg5, ptr5, accepted);
        if (!accepted) fail("enabling buffer 5 refused");
        wait_input_idle();
        plant_header(6, 1, cfg6, m_ptr[6], (5 * delay + 11) % 39, -1, 1'b0, 1'b1);
        plant_header(9, 1, cfg9, m_ptr[9], (5 * delay + 30) % 39, -1, 1'b0, 1'b1);

        // Every word is delivered corrected, on time, and reported by its reader
        mark = ecc_events.size();
        wb_traffic(delay, latency, full, held);
        for (int ch = 0; ch < 2; ch++) begin
          if (latency[ch] > clean_latency[ch] + 2) begin
            fail($sformatf(
                 "delay %0d: channel %0d fetch answered after %0d cycles, clean within %0d",
                 delay,
                 ch,
                 latency[ch],
                 clean_latency[ch]
                 ));
          end
        end
        fetch_events = '{default: 0};
        header_events = '{0, 0};
        for (int k = mark; k < ecc_events.size(); k++) begin
          ecc_event_t e = ecc_events[k];
          if (!e.corrected) fail($sformatf("uncorrectable event at word %0d", e.addr));
          if (e.client == ClientFetch && e.addr >= p && e.addr < p + 16) begin
            fetch_events[e.addr-p]++;
          end else if (e.client == ClientHeader && e.addr == headers[0]) begin
            header_events[0]++;
          end else if (e.client == ClientHeader && e.addr == headers[1]) begin
            header_events[1]++;
          end else begin
            fail($sformatf("corrected event at word %0d by client %0d", e.addr, e.client));
          end
        end
        foreach (fetch_events[i]) begin
          if (fetch_events[i] < 1 || fetch_events[i] > 2)
            fail($sformatf("delay %0d: %0d events for data word %0d", delay, fetch_events[i], i));
        end
        if (header_events[0] != 1 || header_events[1] != 1) begin
          fail($sformatf(
               "delay %0d: %0d and %0d events for word 1 of buffers 6 and 9",
               delay,
               header_events[0],
               header_events[1]
               ));
        end

        // Every planted word holds its good code word, so no write-back was lost
        for (int k = 0; k < 18; k++) begin
          int addr = k < 16 ? p + k : headers[k-16];
          logic [31:0] good = k < 16 ? m_ram[addr][31:0] : m_ptr[k == 16 ? 6 : 9];
          if (peek_word(addr) !== good || peek_check(addr) !== code_check(good)) begin
            fail($sformatf(
                 "delay %0d: word %0d stores %08x check %02x, expected %08x check %02x",
                 delay,
                 addr,
                 peek_word(addr),
                 peek_check(addr),
                 good,
                 code_check(good)
                 ));
          end
        end
        $display("[%0d] delay %0d: %0d corrected reads, %0d clocks without room, %0d reads held",
                 vif.cycle, delay, ecc_events.size() - mark, full, held);
        if (full > 0 && held > 0) reached++;

        // A second frame and match read every word clean
        mark = ecc_events.size();
        wb_traffic(delay, latency, full, held);
        expect_events($sformatf("delay %0d, second read", delay), mark, EccClean, 0, 0, 0, 0);
      end
      if (reached == 0) fail("no delay filled the write-back queue, the case is not reached");
      $display("[%0d] %0d of 12 delays filled the queue and held a read", vif.cycle, reached);
      quiet_check("after the full queue");
    endtask

    // Count the clocks in which a match answers channel A with no buffer as its other lock goes
    task watch_missed_release(ref int together, ref bit stop);
      while (!stop) begin
        @(posedge vif.clk);
        if (vif.match_rsp.valid && !vif.match_rsp.tx_a.hit && vif.tx_release[0].valid) together++;
      end
    endtask

    // A lock dropped by an uncorrectable word 1 in the clock that releases the channel's other lock
    task test_ecc_header_release();
      logic [31:0] cfg6 = make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 4);
      logic [31:0] cfg9 = make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 5);
      stg_match_rsp_t rsp;
      int together = 0;
      bit stop = 0;
      configure_start();
      config_buffer(6, cfg6, 8, 1'b1, 1'b1);
      config_buffer(9, cfg9, 8, 1'b1, 1'b1);
      config_buffer(10, make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 6), 40, 1'b1, 1'b1);
      config_buffer(11, make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 7), 8, 1'b1, 1'b1);
      plant_header(9, 1, cfg9, m_ptr[9], 4, 22, 1'b0, 1'b1);
      vif.poc.state <= POC_NORMAL_ACTIVE;
      fork
        watch_missed_release(together, stop);
      join_none

      // Sweep the release of buffer 6 across the answer for the bad buffer 9
      for (int offset = 0; offset < 24; offset++) begin
        TxDesc held[2];
        TxDesc next[2];
        TxDesc after[2];
        int mark;
        int cyc = offset % 64;
        match_slot(4, cyc, held);
        if (!held[0].hit || held[0].buffer != 6) fail("slot 4 must match buffer 6 on channel A");
        mark = ecc_events.size();
        fork
          ecc_match(5, cyc, rsp);
          begin
            repeat (offset) @(negedge vif.clk);
            release_frame(0, held[0], 1'b0);
          end
        join
        if (rsp.tx_a.hit || rsp.tx_b.hit)
          fail($sformatf("offset %0d: slot 5 with a bad word 1 answered with a buffer", offset));
        repeat (4) @(negedge vif.clk);
        expect_events($sformatf("offset %0d, bad word 1 of buffer 9", offset), mark,
                      EccUncorrectable, 4 * 9 + 1, ClientHeader, 1, 1);

        // Two locks on channel A again, the first fetched while the second is held
        match_slot(6, cyc, next);
        match_slot(7, cyc, after);
        if (!next[0].hit || next[0].buffer != 10 || !after[0].hit || after[0].buffer != 11)
          fail($sformatf("offset %0d: slots 6 and 7 must match buffers 10 and 11", offset));
        fetch_frame(0, next[0], 1'b1);
        release_frame(0, next[0], 1'b1);
        fetch_frame(0, after[0], 1'b1);
        release_frame(0, after[0], 1'b1);
      end
      stop = 1;
      @(negedge vif.clk);
      if (together == 0) begin
        fail("no release fell in the clock of the answer, the case is not reached");
      end
      $display("[%0d] %0d offsets put the release in the clock of the answer", vif.cycle, together);
      quiet_check("after the sweep");
    endtask

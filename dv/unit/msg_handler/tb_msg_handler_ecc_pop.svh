// FIFO pop against a skip with three bad FIFO headers

    localparam int PopSweepLast = 59;

    // Clocks of the end of the pop and of the commit's read of the bad word at skip_addr
    task watch_pop(input int skip_addr, ref bit stop, output longint pop_end, output longint skip);
      pop_end = -1;
      skip = -1;
      while (!stop) begin
        @(posedge vif.clk);
        if (vif.evt.obf_done && pop_end < 0) pop_end = vif.cycle;
        if (vif.evt.ecc.uncorrectable && int'(vif.evt.ecc.addr) == skip_addr &&
            int'(vif.evt.ecc.client) == ClientCommit && skip < 0) begin
          skip = vif.cycle;
        end
      end
    endtask

    // Wait until the FIFO frame handed over last is stored
    task wait_stored(input string what);
      longint start = vif.cycle;
      while (eligible_q.size() != 0) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 2000) fail({what, ": FIFO frame never stored"});
      end
    endtask

    // Check that the events since mark are skips of the given FIFO buffers by the commit, in order
    function void expect_skips(input string what, input int mark, input int first,
                               input int second = -1);
      int expected[$];
      expected.push_back(4 * first + 1);
      if (second >= 0) expected.push_back(4 * second + 1);
      if (ecc_events.size() - mark != expected.size())
        fail($sformatf("%s: %0d check events, expected %0d skips", what, ecc_events.size() - mark,
                       expected.size()));
      foreach (expected[i]) begin
        ecc_event_t e = ecc_events[mark+i];
        if (!e.uncorrectable || e.addr != expected[i] || e.client != ClientCommit)
          fail($sformatf("%s: event %0d at word %0d by client %0d, expected a skip of word %0d",
                         what, i, e.addr, e.client, expected[i]));
      end
    endfunction

    // Pop the only frame of buffer F0 while a new frame skips F3, which is bad like F1 and F2
    task test_ecc_pop();
      int members[4] = '{50, 51, 52, 53};
      int skip_addr = 4 * members[3] + 1;
      logic [31:0] fifo_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      int deltas[int];
      string covered = "";
      int last = PopSweepLast;
      int later = 0;
      void'($value$plusargs("pop_last=%d", last));
      void'($value$plusargs("later=%d", later));
      configure_start();
      for (int offset = 0; offset <= last; offset++) begin
        stg_slot_result_t r;
        FifoFrame frame;
        logic [31:0] words[64];
        logic [31:0] value;
        longint duration;
        longint pop_end;
        longint skip;
        bit stop = 1'b0;
        int pushed;
        int dropped;
        int mark;
        $display("[%0d] offset %0d", vif.cycle, offset);

        // Start clean, with word 1 of F1, F2 and F3 uncorrectable
        reset_unit(3);
        configure_start();
        config_buffer(members[0], fifo_cfg, 16, 1'b0, 1'b0);
        for (int k = 1; k < 4; k++) begin
          arm(4 * members[k] + 1, 8, 9);
          config_buffer(members[k], fifo_cfg, 16, 1'b0, 1'b0);
          wait_applied($sformatf("buffer %0d word 1", members[k]));
        end
        filter_word   = 32'h0;
        fifo_cfg_word = 3'b011;
        write_ok(RegFifoFilter, filter_word);
        write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
        rebuild_ring();
        for (int k = 1; k < 4; k++) fifo_skip[members[k]] = 1'b1;
        vif.poc.state <= POC_NORMAL_ACTIVE;

        // Store one frame in F0, then skip F1 and F2 and drop the next frame
        pushed = pushes;
        slot_end(200, 0, 0, 0, 16, duration);
        mark = ecc_events.size();
        slot_end(201, 0, 0, 1, 16, duration);
        repeat (8) @(negedge vif.clk);
        if (pushes != pushed + 1 || eligible_q.size() != 1)
          fail($sformatf("%0d frames stored of 2, expected the first only", pushes - pushed));
        void'(eligible_q.pop_front());
        expect_skips($sformatf("offset %0d, dropped frame", offset), mark, members[1], members[2]);
        read_ok(RegFifoStatus, value);
        if (value[7:0] != 8'd1) fail($sformatf("FIFO_STATUS %08x after the drop", value));

        // Pop F0 and hand over the next frame offset clocks after the pop starts
        write_tbuf(0, 16, words);
        r = make_result(202, 0, 0, 0, 16);
        frame = new();
        frame.rx_header = model_rx_header(r.header);
        frame.status = model_status(r, 0);
        frame.rx_length = 16;
        frame.data = words;
        bus_gap_max = 0;
        mark = ecc_events.size();
        pushed = pushes;
        dropped = overflows;
        fork
          begin
            fork
              host_pop();
              begin
                repeat (offset) @(negedge vif.clk);
                eligible_q.push_back(frame);
                hand_over(r);
              end
            join
            stop = 1'b1;
          end
          watch_pop(skip_addr, stop, pop_end, skip);
        join
        bus_gap_max = 3;
        if (pop_end < 0 || skip < 0) fail("pop end or skip of F3 not seen");
        deltas[int'(skip - pop_end)] = offset;
        $display("[%0d] offset %0d: pop ended in clock %0d, F3 skipped %0d clocks later",
                 vif.cycle, offset, pop_end, skip - pop_end);

        // The new frame skips F3 only, sits in F0 as the only frame, and the next pop returns it
        wait_stored("frame after the pop");
        if (pushes != pushed + 1 || overflows != dropped || fifo_q.size() != 1 ||
            fifo_q[0].buffer != members[0]) begin
          fail($sformatf("offset %0d: frame during the pop not stored in buffer %0d", offset,
                         members[0]));
        end
        expect_skips($sformatf("offset %0d, frame during the pop", offset), mark, members[3]);
        quiet_check($sformatf("offset %0d, after the skip", offset));
        host_pop();
        quiet_check($sformatf("offset %0d, after the second pop", offset));

        if (later == 0) continue;

        // Later frames: the next one skips F1 and F2 and is dropped, the one after skips F3
        // and goes to F0
        mark = ecc_events.size();
        pushed = pushes;
        slot_end(203, 1, 0, 0, 8, duration);
        repeat (8) @(negedge vif.clk);
        if (pushes != pushed || eligible_q.size() != 1) begin
          for (int i = mark; i < ecc_events.size(); i++)
            $display("  event at word %0d by client %0d", ecc_events[i].addr, ecc_events[i].client);
          read_ok(RegNewData0 + 16'(4 * (members[0] / 32)), value);
          $display("  NEW_DATA%0d %08x", members[0] / 32, value);
          fail($sformatf("offset %0d: frame after the pops stored, expected dropped", offset));
        end
        void'(eligible_q.pop_front());
        expect_skips($sformatf("offset %0d, frame after the pops", offset), mark, members[1],
                     members[2]);
        mark = ecc_events.size();
        slot_end(204, 1, 0, 1, 12, duration);
        wait_stored($sformatf("offset %0d, second frame after the pops", offset));
        expect_skips($sformatf("offset %0d, second frame after the pops", offset), mark, members[3]);
        if (fifo_q.size() != 1 || fifo_q[0].buffer != members[0])
          fail($sformatf("offset %0d: model FIFO out of step", offset));
        quiet_check($sformatf("offset %0d, second frame after the pops", offset));
        host_pop();
        quiet_check($sformatf("offset %0d, FIFO emptied", offset));
      end

      // The offsets must carry the skip from before the pop end to past ten clocks after it,
      // and put it at least once within those ten clocks. Clocks that no offset reaches are
      // listed, because the commit can wait for the FIFO to settle.
      if (last < PopSweepLast) return;
      begin
        int first_delta = 1000;
        int last_delta = -1000;
        int reached = 0;
        string missed = "";
        foreach (deltas[d]) begin
          if (d < first_delta) first_delta = d;
          if (d > last_delta) last_delta = d;
        end
        for (int d = 0; d <= 10; d++) begin
          if (deltas.exists(d)) begin
            reached++;
            covered = $sformatf("%s %0d", covered, d);
          end else begin
            missed = $sformatf("%s %0d", missed, d);
          end
        end
        $display("[%0d] skip clocks after the pop end from %0d to %0d, within ten clocks:%s",
                 vif.cycle, first_delta, last_delta, covered);
        if (missed != "") $display("[%0d] no offset reached clocks%s", vif.cycle, missed);
        if (first_delta >= 0 || last_delta <= 10 || reached == 0)
          fail("the sweep did not carry the skip across the ten clocks after the pop end");
      end
    endtask

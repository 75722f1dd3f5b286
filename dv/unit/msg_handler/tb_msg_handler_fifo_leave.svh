// FIFO frames that leave other than by a pop, and transient buffer overruns

    localparam int LeaveLength = 16;

    bit verbose_leave = 1'b1;
    int leave_reads;
    int leave_rewrites;

    // Configure FIFO members of one length, both channels, with no filter
    task leave_configure(input int members[$]);
      configure_start();
      foreach (members[i]) begin
        config_buffer(members[i], make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), LeaveLength, 1'b0,
                      1'b0);
      end
      filter_word   = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      $display("[%0d] FIFO ring %s", vif.cycle, words_text(ring));
    endtask

    // Store frames of slots that no receive buffer takes, and wait until each one has ended
    task leave_frames(input int count, input int slot);
      longint duration;
      for (int k = 0; k < count; k++) begin
        slot_end(slot + k, k % 64, 0, k % 2, $urandom_range(1, 2 * LeaveLength), duration);
      end
      repeat (8) @(negedge vif.clk);
      if (eligible_q.size() != 0) fail("FIFO frame never resolved");
    endtask

    function string held_text();
      string text = "";
      foreach (fifo_q[k]) text = {text, k > 0 ? ", " : "", $sformatf("%0d", fifo_q[k].buffer)};
      return fifo_q.size() == 0 ? "none" : text;
    endfunction

    // Rewrite a buffer's configuration through IBF_CMD and wait for the transfer
    task leave_rewrite(input int b, input logic [31:0] cfg, input logic [31:0] ptr);
      bit accepted;
      host_input(b, 1'b1, 1'b0, 1'b0, cfg, ptr, accepted);
      if (!accepted) fail($sformatf("configuration write of buffer %0d refused", b));
      wait_input_idle();
      if (verbose_leave)
        $display("[%0d] buffer %0d rewritten, FIFO frames in %s", vif.cycle, b, held_text());
    endtask

    // Read a FIFO member through OBF_CMD and compare with the frame the model holds there
    task leave_read(input int b, input bit read_header, input bit read_data);
      OutputCmd cmd;
      FifoFrame f = null;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      issue_output(b, read_header, read_data, 1'b0, cmd);
      if (cmd == null) fail($sformatf("output of buffer %0d refused", b));
      wait_output_done(cmd);

      // The monitor took the frame out at the end of a data read, a header read leaves it
      if (read_data) begin
        f = cmd.entry;
      end else begin
        foreach (fifo_q[k]) if (fifo_q[k].buffer == b) f = fifo_q[k];
      end
      read_output(read_data ? words_of(length_of(b)) : 0, header, data, status);
      if (status[0] || int'(status[14:8]) != b)
        fail($sformatf("OBF_STATUS 0x%08x for buffer %0d", status, b));
      if (read_header) begin
        if (header[0] != m_cfg[b] || header[1] != m_ptr[b])
          fail($sformatf("buffer %0d: words 0 and 1 %08x %08x", b, header[0], header[1]));
        if (header[3][31] != (f != null))
          fail($sformatf("buffer %0d: new_data %0d, expected %0d", b, header[3][31], f != null));
        if (f != null && (header[2] != f.rx_header || header[3][29:0] != f.status[29:0])) begin
          fail($sformatf("buffer %0d: header %08x %08x, expected %08x %08x", b, header[2],
                         header[3], f.rx_header, f.status));
        end
      end
      if (read_data && f != null) begin
        for (int i = 0; i < f.words; i++) begin
          if (data[i] != f.data[i])
            fail($sformatf("buffer %0d: word %0d %08x, expected %08x", b, i, data[i], f.data[i]));
        end
      end
      outputs_checked++;
      if (verbose_leave) begin
        string held = f != null ? "held a frame" : "held none";
        $display("[%0d] buffer %0d read (header %0d, data %0d), %s, FIFO frames in %s", vif.cycle,
                 b, read_header, read_data, held, held_text());
      end
    endtask

    // Read or rewrite a random FIFO member in the random traffic, when the output is free
    task leave_random();
      int b;
      bit accepted;
      if (ring.size() == 0) return;
      b = ring[$urandom_range(0, ring.size() - 1)];
      if ($urandom_range(0, 2) == 0) begin
        host_input(b, 1'b1, 1'b0, 1'b0, m_cfg[b], m_ptr[b], accepted);
        if (accepted) leave_rewrites++;
      end else if (output_cmd == null || output_cmd.done_cycle >= 0) begin
        leave_read(b, $urandom_range(0, 1), 1'b1);
        leave_reads++;
      end
    endtask

    // Pop every frame the model holds, then once more from the empty FIFO
    task leave_drain(input string where);
      logic [31:0] value;
      while (fifo_q.size() > 0) host_pop();
      host_pop();
      read_ok(RegObfStatus, value);
      if (!value[15]) fail({where, ": last pop did not find the FIFO empty"});
      quiet_check(where);
    endtask

    // Check FIFO_STATUS against the model and clear its overflow bit
    task leave_status(input string where, input bit overflow);
      logic [31:0] value;
      read_ok(RegFifoStatus, value);
      if (value[8:0] != {overflow, 8'(fifo_q.size())}) begin
        fail($sformatf("%s: FIFO_STATUS %03x, expected %0d frames, overflow %0d", where,
                       value[8:0], fifo_q.size(), overflow));
      end
      if (overflow) write_ok(RegFifoStatus, 32'h100);
    endtask

    // A change of the members empties the FIFO and restarts it at the lowest member
    task test_fifo_join();
      logic [31:0] fifo_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      leave_configure('{2, 5, 8});

      // Join buffer 20 while buffers 2 and 5 hold frames
      leave_frames(2, 100);
      quiet_check("two frames stored");
      leave_rewrite(20, fifo_cfg, make_ptr(next_pointer, LeaveLength));
      next_pointer += words_of(LeaveLength);
      if (fifo_emptied != 1) fail("model did not empty the FIFO at the join");
      quiet_check("after the join");
      leave_status("after the join", 1'b0);

      // Fill past the four members from the lowest one on, then pop in order
      leave_frames(5, 110);
      if (fifo_q.size() != 4 || fifo_q[0].buffer != 2 || overflows != 1)
        fail($sformatf("after the join: frames in %s, %0d overflows", held_text(), overflows));
      leave_status("after filling four members", 1'b1);
      quiet_check("after filling four members");
      leave_drain("after the join and the drain");

      // Let buffer 8 leave while buffers 2 and 5 hold frames
      leave_frames(2, 120);
      leave_rewrite(8, make_cfg(1, 0, 0, 0, 0, 1, 1, 0, 0, 300), m_ptr[8]);
      if (fifo_emptied != 2) fail("model did not empty the FIFO at the leave");
      quiet_check("after the leave");
      leave_status("after the leave", 1'b0);
      leave_frames(4, 130);
      if (fifo_q.size() != 3 || fifo_q[0].buffer != 2 || fifo_q[2].buffer != 20)
        fail($sformatf("after the leave: frames in %s", held_text()));
      leave_status("after filling three members", 1'b1);
      leave_drain("after the leave and the drain");
    endtask

    // A configuration write of a member that holds a frame takes that frame out of the FIFO
    task test_fifo_rewrite();
      leave_configure('{2, 5, 8});

      // Fill and overflow, then rewrite the oldest with its own words
      leave_frames(4, 100);
      leave_status("full", 1'b1);
      leave_rewrite(2, m_cfg[2], m_ptr[2]);
      leave_status("after the rewrite of the oldest", 1'b0);
      quiet_check("after the rewrite of the oldest");

      // The next frame goes into buffer 2, the one after it finds buffer 5 full
      repeat (200) @(negedge vif.clk);
      leave_frames(2, 110);
      if (fifo_q.size() != 3 || fifo_q[2].buffer != 2 || overflows != 2)
        fail($sformatf("after the rewrite: frames in %s, %0d overflows", held_text(), overflows));
      leave_status("refilled", 1'b1);
      quiet_check("refilled");

      // Rewrite the middle and the newest frame, the pops pass both by
      leave_rewrite(fifo_q[1].buffer, m_cfg[fifo_q[1].buffer], m_ptr[fifo_q[1].buffer]);
      leave_rewrite(fifo_q[$].buffer, m_cfg[fifo_q[$].buffer], m_ptr[fifo_q[$].buffer]);
      leave_status("after two rewrites", 1'b0);
      quiet_check("after two rewrites");
      leave_drain("after the rewrites and the drain");

      // Refill round the ring, then rewrite each member in turn between pops
      leave_frames(3, 120);
      leave_rewrite(fifo_q[0].buffer, m_cfg[fifo_q[0].buffer], m_ptr[fifo_q[0].buffer]);
      host_pop();
      leave_frames(1, 130);
      leave_rewrite(fifo_q[$].buffer, m_cfg[fifo_q[$].buffer], m_ptr[fifo_q[$].buffer]);
      quiet_check("after rewrites between pops");
      leave_drain("after the last drain");
    endtask

    // A data read of a member that holds a frame takes that frame out of the FIFO
    task test_fifo_read();
      leave_configure('{2, 5, 8, 11});

      // Fill, then read a header alone and the data of the second oldest frame
      leave_frames(4, 100);
      leave_read(fifo_q[0].buffer, 1'b1, 1'b0);
      leave_status("after a header read", 1'b0);
      leave_read(fifo_q[1].buffer, 1'b1, 1'b1);
      leave_status("after a data read in the middle", 1'b0);
      quiet_check("after a data read in the middle");

      // The next commit finds the oldest frame in buffer 2 and drops, with frames missing
      leave_frames(1, 110);
      if (overflows != 1) fail($sformatf("%0d overflows, expected 1", overflows));
      leave_status("overflow with a member free", 1'b1);

      // Read the newest and then the oldest, pop, and refill behind the gaps
      leave_read(fifo_q[$].buffer, 1'b0, 1'b1);
      leave_read(fifo_q[0].buffer, 1'b1, 1'b1);
      quiet_check("after data reads of the ends");
      leave_frames(2, 120);
      leave_status("refilled", 1'b0);
      quiet_check("refilled");
      host_pop();
      leave_read(fifo_q[0].buffer, 1'b1, 1'b1);
      leave_read(fifo_q[0].buffer, 1'b1, 1'b1);
      leave_status("after reads of the rest", 1'b0);
      quiet_check("after reads of the rest");

      // A data read of a member without a frame changes nothing
      leave_read(ring[ring_write], 1'b1, 1'b1);
      leave_frames(3, 130);
      leave_drain("after the drain");
    endtask

    localparam int RaceFirst = -40;
    localparam int RaceLast = 80;

    // First clock, as the monitor counts, in which the commit takes a result again
    task watch_commit_end(output longint ready_again);
      do @(posedge vif.clk); while (!(vif.slot_result_valid && vif.slot_result_ready));
      do @(posedge vif.clk); while (!vif.slot_result_ready);
      ready_again = vif.cycle;
    endtask

    // A change of the members swept across a FIFO commit of 64 words
    task test_fifo_race();
      logic [31:0] fifo_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      int members[3] = '{2, 5, 8};
      int outcomes[string];
      int last = RaceLast;
      void'($value$plusargs("race_last=%d", last));
      verbose_leave = 1'b0;
      configure_start();
      for (int offset = RaceFirst; offset <= last; offset++) begin
        longint duration;
        longint ready_again;
        longint finish;
        longint join_done;
        int pointer;
        int pushed;
        bit accepted;
        string outcome;

        // Start clean with one frame stored in buffer 2
        reset_unit(3);
        configure_start();
        foreach (members[i]) config_buffer(members[i], fifo_cfg, 127, 1'b0, 1'b0);
        pointer = next_pointer;
        filter_word   = 32'h0;
        fifo_cfg_word = 3'b011;
        write_ok(RegFifoFilter, filter_word);
        write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
        rebuild_ring();
        vif.poc.state <= POC_NORMAL_ACTIVE;
        leave_frames(1, 100);

        // Join buffer 20 with its command issued offset clocks after a frame of 64 words is
        // handed over, or before it for a negative offset
        pushed = pushes;
        handoff_hold = 1'b1;
        handoff_go   = 1'b0;
        tbuf_written = 1'b0;
        bus_gap_max  = 0;
        fork
          slot_end(101, 1, 0, 0, 127, duration);
          watch_commit_end(ready_again);
          begin
            while (!tbuf_written) @(negedge vif.clk);
            if (offset >= 0) begin
              handoff_go = 1'b1;
              repeat (offset) @(negedge vif.clk);
            end
            fork
              host_input(20, 1'b1, 1'b0, 1'b0, fifo_cfg, make_ptr(pointer, 16), accepted);
              if (offset < 0) begin
                repeat (-offset) @(negedge vif.clk);
                handoff_go = 1'b1;
              end
            join
            if (!accepted) fail("configuration write of buffer 20 refused");
            wait_input_idle();
          end
        join
        handoff_hold = 1'b0;
        bus_gap_max  = 3;
        join_done = input_cmd.done_cycle;
        finish = ready_again - 1;

        // A commit that ended with or before the write was stored and emptied. One that ended
        // later either held its lock across the write and is dropped, or took its lock after
        // it and went into the lowest member of the new ring.
        if (finish <= join_done) begin
          if (pushes != pushed + 1 || last_push > join_done)
            fail($sformatf("offset %0d: commit ended in clock %0d, the write in %0d, %0d pushes",
                           offset, finish, join_done, pushes - pushed));
          outcome = "stored, then emptied";
        end else if (pushes == pushed) begin
          if (eligible_q.size() != 1) fail($sformatf("offset %0d: model out of step", offset));
          void'(eligible_q.pop_front());
          outcome = "emptied in flight";
        end else begin
          if (last_push <= join_done || fifo_q.size() != 1 || fifo_q[0].buffer != members[0])
            fail($sformatf("offset %0d: push in clock %0d after the write in %0d, frames in %s",
                           offset, last_push, join_done, held_text()));
          outcome = "stored in the new ring";
        end
        if (!outcomes.exists(outcome)) outcomes[outcome] = 0;
        outcomes[outcome]++;
        $display("[%0d] offset %0d: write ended in clock %0d, commit in %0d, %s", vif.cycle,
                 offset, join_done, finish, outcome);
        quiet_check($sformatf("offset %0d, after the join", offset));

        // The ring restarts at buffer 2 and pops return every frame in order
        leave_frames(2, 110);
        leave_drain($sformatf("offset %0d, after the drain", offset));
      end
      foreach (outcomes[o]) $display("%0d offsets: %s", outcomes[o], o);
      if (last == RaceLast && outcomes.size() != 3)
        fail("the sweep did not reach all three outcomes of the race");
    endtask

    // Write a channel's transient buffer every clock, at words first to last in turn
    task overrun_writes(input int ch, input int first, input int last, input int clocks);
      for (int k = 0; k < clocks; k++) begin
        @(negedge vif.clk);
        vif.tbuf_wr[ch].valid <= 1'b1;
        vif.tbuf_wr[ch].addr  <= 6'(first + k % (last - first + 1));
        vif.tbuf_wr[ch].data  <= {8'hBB, 18'(k), 6'(ch)};
      end
      @(negedge vif.clk);
      vif.tbuf_wr[ch].valid <= 1'b0;
    endtask

    // Commit a slot while the next frame writes the transient buffer of one channel
    task overrun_case(input string what, input int slot, input int kind, input int ch,
                      input int length, input int write_ch, input int first, input int last,
                      input int expected_min, input int expected_max);
      longint duration;
      int overruns_before = overruns;
      handoff_hold = 1'b1;
      handoff_go   = 1'b0;
      tbuf_written = 1'b0;
      overrun_allowed = expected_max > 0;
      fork
        slot_end(slot, 1, kind, ch, length, duration);
        begin
          while (!tbuf_written) @(negedge vif.clk);
          handoff_go = 1'b1;
          overrun_writes(write_ch, first, last, 60);
        end
      join
      handoff_hold = 1'b0;
      repeat (8) @(negedge vif.clk);
      overrun_allowed = 1'b0;
      $display("[%0d] %s: %0d overrun events, expected %0d to %0d", vif.cycle, what,
               overruns - overruns_before, expected_min, expected_max);
      if (overruns - overruns_before < expected_min || overruns - overruns_before > expected_max)
        fail($sformatf("%s: %0d overrun events", what, overruns - overruns_before));
    endtask

    // Flag only transient buffer writes to words that the commit has yet to copy
    task test_tbuf_overrun();
      configure_start();
      config_buffer(30, make_cfg(1, 0, 0, 0, 0, 1, 1, 0, 0, 10), 127, 1'b0, 1'b0);
      config_buffer(31, make_cfg(1, 0, 0, 0, 0, 1, 1, 0, 0, 11), 127, 1'b0, 1'b0);
      rx_buffers = '{30, 31};
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Copies of no word, the other channel, and words past the copy
      overrun_case("no frame, channel A written", 10, 2, 0, 0, 0, 0, 63, 0, 0);
      overrun_case("null frame, channel A written", 10, 1, 0, 20, 0, 0, 63, 0, 0);
      overrun_case("frame on B, channel A written", 11, 0, 1, 127, 0, 0, 63, 0, 0);
      overrun_case("ten words on B, words 10 to 63 written", 11, 0, 1, 20, 1, 10, 63, 0, 0);
      host_output(30, 1'b1, 1'b0, 1'b0);
      host_output(31, 1'b1, 1'b1, 1'b0);
      quiet_check("after commits without an overrun");

      // The last word of a 64-word copy rewritten while the copy runs
      overrun_case("64 words on A, word 63 written", 10, 0, 0, 127, 0, 63, 63, 1, 60);
      quiet_check("after the overrun");
    endtask

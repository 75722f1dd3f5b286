// FIFO pops that meet a commit into the full FIFO

    localparam int MeetLength = 127;
    localparam int MeetFirstLead = 16;
    localparam int MeetLastLead = 130;
    localparam int MeetLockWait = 1000;

    int     meet_members[3] = '{2, 5, 8};
    longint meet_accept;
    longint meet_handoff;
    longint meet_pop_end;
    longint meet_outcome;
    bit     meet_stored;

    // Record the pop's acceptance and end, the slot result handoff and the commit's outcome
    task meet_watch(ref bit stop);
      meet_accept  = -1;
      meet_handoff = -1;
      meet_pop_end = -1;
      meet_outcome = -1;
      meet_stored  = 1'b0;
      while (!stop) begin
        @(posedge vif.clk);
        if (meet_accept < 0 && vif.rbus_req.valid && vif.rbus_req.write &&
            vif.rbus_req.addr == RegObfCmd) begin
          meet_accept = vif.cycle;
        end
        if (meet_handoff < 0 && vif.slot_result_valid && vif.slot_result_ready) begin
          meet_handoff = vif.cycle;
        end
        if (meet_pop_end < 0 && vif.evt.obf_done) meet_pop_end = vif.cycle;
        if (meet_outcome < 0 && (vif.evt.fifo_not_empty || vif.evt.fifo_overflow)) begin
          meet_outcome = vif.cycle;
          meet_stored  = vif.evt.fifo_not_empty;
        end
      end
    endtask

    // Check FIFO_STATUS against a value worked out from the rule of the case
    task meet_status(input string what, input logic [8:0] expected);
      logic [31:0] value;
      read_ok(RegFifoStatus, value);
      if (value[8:0] != expected || fifo_q.size() != int'(expected[7:0])) begin
        fail($sformatf("%s: FIFO_STATUS %03x, expected %03x (model holds %0d frames)", what,
                       value[8:0], expected, fifo_q.size()));
      end
    endtask

    // Start clean with three members of 127 words, each holding a frame of 64 words
    task meet_fill();
      logic [31:0] fifo_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      longint duration;
      reset_unit(3);
      configure_start();
      foreach (meet_members[i]) begin
        config_buffer(meet_members[i], fifo_cfg, MeetLength, 1'b0, 1'b0);
      end
      filter_word   = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      foreach (meet_members[i]) slot_end(100 + i, i, 0, i % 2, MeetLength, duration);
      repeat (8) @(negedge vif.clk);
      if (eligible_q.size() != 0 || fifo_q.size() != 3) fail("FIFO not filled by three frames");
      meet_status("after the fill", 9'h003);
    endtask

    // Pop the oldest frame, accepted lead clocks before the handoff of a frame for the FIFO
    task meet_early(input int lead, output longint pop_after, output longint duration);
      bit stop = 1'b0;
      int pushed;
      int dropped;
      string what;
      meet_fill();
      pushed  = pushes;
      dropped = overflows;
      handoff_hold = 1'b1;
      handoff_go   = 1'b0;
      tbuf_written = 1'b0;
      bus_gap_max  = 0;
      fork
        meet_watch(stop);
        begin
          fork
            slot_end(200, 3, 0, 0, MeetLength, duration);
            begin
              while (!tbuf_written) @(negedge vif.clk);
              fork
                host_pop();
                begin
                  while (meet_accept < 0) @(posedge vif.clk);
                  while (vif.cycle < meet_accept + lead - 1) @(posedge vif.clk);
                  handoff_go = 1'b1;
                end
              join
            end
          join
          stop = 1'b1;
        end
      join
      handoff_hold = 1'b0;
      bus_gap_max  = 3;
      if (meet_accept < 0 || meet_handoff < 0 || meet_pop_end < 0 || meet_outcome < 0)
        fail($sformatf("lead %0d: pop, handoff or commit outcome not seen", lead));
      if (meet_handoff - meet_accept != lead)
        fail($sformatf("lead %0d: handoff %0d clocks after the pop", lead,
                       meet_handoff - meet_accept));
      pop_after = meet_pop_end - meet_handoff;
      what = $sformatf("pop accepted %0d clocks before the slot end, ended %0d clocks after it",
                       lead, pop_after);

      // Expect room, because the pop held the lock before the commit could ask for it
      if (pushes != pushed + 1 || overflows != dropped) begin
        fail($sformatf("%s: frame dropped with the overflow flag, expected stored", what));
      end
      if (fifo_q[$].buffer != meet_members[0]) begin
        fail($sformatf("%s: frame stored in buffer %0d, expected %0d", what, fifo_q[$].buffer,
                       meet_members[0]));
      end
      meet_status(what, 9'h003);
      $display("[%0d] %s: stored in buffer %0d, commit %0d clocks", vif.cycle, what,
               meet_members[0], duration);
      leave_drain(what);
    endtask

    // Sweep the lead of a pop that meets the commit into the full FIFO
    task test_fifo_pop_room();
      int first = MeetFirstLead;
      int last = MeetLastLead;
      int ended_before = 0;
      int ended_after = 0;
      longint latest = -1000;
      longint longest = 0;
      void'($value$plusargs("lead_first=%d", first));
      void'($value$plusargs("lead_last=%d", last));
      verbose_leave = 1'b0;
      configure_start();
      for (int lead = first; lead <= last; lead++) begin
        longint pop_after;
        longint duration;
        meet_early(lead, pop_after, duration);
        if (pop_after < 0) ended_before++;
        else ended_after++;
        if (pop_after > latest) latest = pop_after;
        if (duration > longest) longest = duration;
      end
      $display("[%0d] %0d pops ended before the slot end and %0d after it, the latest %0d later",
               vif.cycle, ended_before, ended_after, latest);
      $display("[%0d] longest commit %0d clocks, limit %0d", vif.cycle, longest, HazardCycles);

      // Check that the sweep reached pops that end before the slot end and well past it
      if (first == MeetFirstLead && last == MeetLastLead && (ended_before == 0 || latest < 20))
        fail("the sweep did not carry the pop end across the slot end");
    endtask

    // Pop once the commit holds the lock of the full buffer, which drops the frame
    task test_fifo_pop_late();
      verbose_leave = 1'b0;
      configure_start();
      for (int delay = 0; delay < 4; delay++) begin
        bit stop = 1'b0;
        int pushed;
        int dropped;
        longint duration;
        string what;
        meet_fill();
        pushed  = pushes;
        dropped = overflows;
        bus_gap_max = 0;
        what = $sformatf("pop accepted %0d clocks after the commit took the lock", delay);
        fork
          meet_watch(stop);
          begin
            fork
              slot_end(200, 3, 0, 0, MeetLength, duration);
              begin
                // Wait for the lock of the full buffer, which the commit must take to test it
                // No port shows the lock, so the lock register inside the unit is read.
                longint start;
                while (meet_handoff < 0) @(negedge vif.clk);
                start = vif.cycle;
                while (!(dut.u_locks.commit_q.valid &&
                         int'(dut.u_locks.commit_q.buffer) == meet_members[0])) begin
                  @(negedge vif.clk);
                  if (meet_outcome >= 0 || vif.cycle - start > MeetLockWait) begin
                    fail($sformatf("%s: commit ended without the lock of buffer %0d", what,
                                   meet_members[0]));
                  end
                end
                repeat (delay) @(negedge vif.clk);
                host_pop();
              end
            join
            stop = 1'b1;
          end
        join
        bus_gap_max = 3;
        if (meet_outcome < 0 || meet_pop_end < 0) fail({what, ": pop end or outcome not seen"});

        // Expect the drop, because the commit tested the buffer first
        if (pushes != pushed || overflows != dropped + 1 || meet_stored)
          fail($sformatf("%s: frame stored, expected dropped with the overflow flag", what));
        if (meet_outcome > meet_pop_end)
          fail($sformatf("%s: drop %0d clocks after the pop ended", what,
                         meet_outcome - meet_pop_end));
        meet_status(what, 9'h102);
        write_ok(RegFifoStatus, 32'h100);
        meet_status({what, ", overflow cleared"}, 9'h002);
        $display("[%0d] %s: dropped %0d clocks after the slot end, pop ended %0d clocks later",
                 vif.cycle, what, meet_outcome - meet_handoff, meet_pop_end - meet_outcome);
        leave_drain(what);
      end
    endtask

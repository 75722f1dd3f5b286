// FIFO commits that meet a full FIFO and uncorrectable word 1 reads

    // A frame the model expects to find in a FIFO buffer
    typedef struct {
      int          buffer;
      logic [31:0] rx_header;
      logic [29:0] status;
      logic [31:0] data      [64];
      int          words;
      int          number;
    } fifo_entry_t;

    localparam int FifoLength = 16;

    bit          fifo_direct;
    int          direct_pushes;
    int          direct_overflows;
    int          spec_ring          [$];
    int          spec_last;
    bit          spec_bad           [128];
    fifo_entry_t spec_stored        [$];
    bit          spec_overflow;
    int          spec_frames;
    int          spec_uncorrectable;
    int          spec_first_addr;
    int          spec_first_client;
    logic [31:0] spec_cfg;

    // Count the FIFO strobes while the direct model is in use
    task fifo_watch();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) continue;
        if (vif.evt.fifo_not_empty) begin
          direct_pushes++;
          pushes++;
        end
        if (vif.evt.fifo_overflow) begin
          direct_overflows++;
          overflows++;
        end
      end
    endtask

    function int ring_index(input int b);
      foreach (spec_ring[i]) if (spec_ring[i] == b) return i;
      return -1;
    endfunction

    function bit spec_full(input int b);
      foreach (spec_stored[i]) if (spec_stored[i].buffer == b) return 1'b1;
      return 1'b0;
    endfunction

    // Predict a commit: start after the last buffer filled or skipped, skip at most one bad word 1
    function FifoOutcome spec_predict();
      FifoOutcome o = new();
      int n = spec_ring.size();
      int first = (spec_last + 1) % n;
      o.target = -1;
      o.overflow = 1'b0;
      for (int step = 0; step < 2; step++) begin
        int b = spec_ring[(first+step)%n];
        if (spec_full(b)) begin
          o.overflow = 1'b1;
          return o;
        end
        if (!spec_bad[b]) begin
          o.target = b;
          return o;
        end
        o.reads.push_back(4 * b + 1);
      end
      return o;
    endfunction

    // Join buffers to the ring, with a double error planted in word 1 of the bad ones
    task fifo_configure(input int members[$], input int bad[$]);
      configure_start();
      fifo_direct = 1'b1;
      fork
        fifo_watch();
      join_none
      spec_cfg = make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0);
      foreach (members[i]) begin
        int b = members[i];
        if (b inside {bad}) arm(4 * b + 1, 3, 19);
        config_buffer(b, spec_cfg, FifoLength, 1'b0, 1'b0);
        if (b inside {bad}) begin
          wait_applied($sformatf("buffer %0d word 1", b));
          spec_bad[b] = 1'b1;
        end
        spec_ring.push_back(b);
      end
      spec_ring.sort();
      spec_last = spec_ring.size() - 1;
      filter_word   = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      vif.poc.state <= POC_NORMAL_ACTIVE;
      $display("[%0d] FIFO ring %s, word 1 uncorrectable in %s", vif.cycle, words_text(spec_ring),
               words_text(bad));
    endtask

    // Rewrite a ring member with its own configuration, planting or repairing word 1
    task fifo_rewrite(input int b, input bit make_bad);
      bit accepted;
      if (spec_full(b)) fail($sformatf("rewrite of buffer %0d, which holds a frame", b));
      if (make_bad) arm(4 * b + 1, 5, 26);
      host_input(b, 1'b1, 1'b0, 1'b0, spec_cfg, m_ptr[b], accepted);
      if (!accepted) fail($sformatf("rewrite of buffer %0d refused", b));
      wait_input_idle();
      if (make_bad) wait_applied($sformatf("buffer %0d word 1", b));
      spec_bad[b] = make_bad;
      if (make_bad) $display("[%0d] buffer %0d rewritten, word 1 uncorrectable", vif.cycle, b);
      else $display("[%0d] buffer %0d rewritten, word 1 clean", vif.cycle, b);
    endtask

    function string words_text(input int words[$]);
      string text = "";
      foreach (words[i]) text = {text, i > 0 ? ", " : "", $sformatf("%0d", words[i])};
      return words.size() == 0 ? "none" : text;
    endfunction

    // Events since mark: the commit reads of bad words in order and nothing else
    function void check_commit_events(input string what, input int mark, input int reads[$]);
      int seen = ecc_events.size() - mark;
      for (int i = 0; i < seen; i++) begin
        ecc_event_t e = ecc_events[mark+i];
        if (i >= reads.size() || !e.uncorrectable || e.addr != reads[i] || e.client != ClientCommit)
        begin
          fail($sformatf(
               "%s: expected commit reads of bad words %s, read %0d was %s, word %0d client %0d",
               what,
               words_text(reads),
               i,
               e.corrected ? "corrected" : "uncorrectable",
               e.addr,
               e.client
               ));
        end
      end
      if (seen != reads.size()) begin
        fail($sformatf(
             "%s: expected uncorrectable commit reads of words %s, seen %0d events",
             what,
             words_text(reads),
             seen
             ));
      end
      foreach (reads[i]) begin
        if (spec_uncorrectable == 0) begin
          spec_first_addr   = reads[i];
          spec_first_client = ClientCommit;
        end
        spec_uncorrectable++;
      end
    endfunction

    // NEW_DATA and FIFO_STATUS against the stored frames
    task check_fifo_state(input string what);
      logic [31:0] value;
      bit expected[128];
      foreach (expected[b]) expected[b] = 1'b0;
      foreach (spec_stored[i]) expected[spec_stored[i].buffer] = 1'b1;
      for (int r = 0; r < 4; r++) begin
        read_ok(RegNewData0 + 16'(4 * r), value);
        for (int i = 0; i < 32; i++) begin
          if (value[i] != expected[32*r+i]) begin
            fail($sformatf(
                 "%s: NEW_DATA of buffer %0d is %0d, expected %0d",
                 what,
                 32 * r + i,
                 value[i],
                 expected[32*r+i]
                 ));
          end
        end
      end
      read_ok(RegFifoStatus, value);
      if (int'(value[7:0]) != spec_stored.size() || value[8] != spec_overflow) begin
        fail($sformatf(
             "%s: FIFO_STATUS %03x, expected %0d frames and overflow %0d",
             what,
             value[8:0],
             spec_stored.size(),
             spec_overflow
             ));
      end
      if (seen_rx_done != 0) fail($sformatf("%s: rx_done from a FIFO buffer", what));
    endtask

    // Clear FIFO_STATUS[8]
    task clear_overflow();
      logic [31:0] value;
      write_ok(RegFifoStatus, 32'h100);
      spec_overflow = 1'b0;
      read_ok(RegFifoStatus, value);
      if (value[8]) fail("FIFO_STATUS[8] not cleared");
    endtask

    // Deliver one frame that only the FIFO takes and check the outcome the model predicts
    task fifo_frame();
      FifoOutcome o = spec_predict();
      stg_slot_result_t r;
      logic [31:0] words[64];
      string what;
      int mark;
      int pushes_before = direct_pushes;
      int overflows_before = direct_overflows;
      int ch = spec_frames % 2;
      spec_frames++;
      what = $sformatf("frame %0d", spec_frames);
      if (o.target >= 0) what = $sformatf("%s into buffer %0d", what, o.target);
      else if (o.overflow) what = {what, " dropped, FIFO full"};
      else what = {what, " dropped after two skips"};
      if (o.reads.size() > 0) begin
        what = $sformatf("%s, reading bad word %s", what, words_text(o.reads));
      end
      write_tbuf(ch, FifoLength, words);
      r = make_result(300 + spec_frames, spec_frames % 64, 0, ch, FifoLength);
      mark = ecc_events.size();
      hand_over(r);
      repeat (6) @(negedge vif.clk);

      // Compare strobes and check reads with the prediction
      if (direct_pushes - pushes_before != (o.target >= 0) ||
          direct_overflows - overflows_before != o.overflow) begin
        fail($sformatf(
             "%s: expected %0d fifo_not_empty and %0d fifo_overflow, seen %0d and %0d",
             what,
             o.target >= 0,
             o.overflow,
             direct_pushes - pushes_before,
             direct_overflows - overflows_before
             ));
      end
      check_commit_events(what, mark, o.reads);
      if (o.target >= 0) begin
        fifo_entry_t e;
        e.buffer = o.target;
        e.rx_header = model_rx_header(r.header);
        e.status = 30'(model_status(r, o.target));
        e.data = words;
        e.words = words_of(FifoLength);
        e.number = spec_frames;
        spec_stored.push_back(e);
      end

      // Move the write position past every buffer skipped or filled
      foreach (o.reads[i]) spec_last = ring_index(o.reads[i] / 4);
      if (o.target >= 0) spec_last = ring_index(o.target);
      if (o.overflow) spec_overflow = 1'b1;
      check_fifo_state(what);
      $display("[%0d] %s, as expected", vif.cycle, what);
    endtask

    // Pop the oldest frame, which must be the oldest the model stored
    task fifo_pop();
      OutputCmd cmd;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      int mark = ecc_events.size();
      int passed[128];
      string what;
      foreach (passed[b]) passed[b] = 0;
      issue_output(0, 1'b0, 1'b0, 1'b1, cmd);
      if (cmd == null) fail("FIFO pop refused");
      wait_output_done(cmd);
      repeat (4) @(negedge vif.clk);
      read_ok(RegObfStatus, status);
      if (spec_stored.size() == 0) begin
        what = "pop of the empty FIFO";
        if (!status[15]) fail($sformatf("%s: OBF_STATUS %08x without fifo_empty", what, status));
      end else begin
        fifo_entry_t e = spec_stored.pop_front();
        what = $sformatf("pop of frame %0d from buffer %0d", e.number, e.buffer);
        if (status[15] || status[16] || int'(status[14:8]) != e.buffer)
          fail($sformatf("%s: OBF_STATUS %08x", what, status));
        read_output(e.words, header, data, status);
        if (header[0] != spec_cfg || header[1] != m_ptr[e.buffer] || header[2] != e.rx_header ||
            header[3][29:0] != e.status || !header[3][31]) begin
          fail($sformatf(
               "%s: header %08x %08x %08x %08x, expected %08x %08x %08x %08x",
               what,
               header[0],
               header[1],
               header[2],
               header[3],
               spec_cfg,
               m_ptr[e.buffer],
               e.rx_header,
               {2'b10, e.status}
               ));
        end
        for (int i = 0; i < e.words; i++) begin
          if (data[i] != e.data[i])
            fail($sformatf("%s: data word %0d %08x, expected %08x", what, i, data[i], e.data[i]));
        end
      end

      // How often a pop reads a skipped buffer's word 1 is left open, at most once each
      for (int i = mark; i < ecc_events.size(); i++) begin
        ecc_event_t e = ecc_events[i];
        int b = e.addr / 4;
        if (!e.uncorrectable || e.client != ClientHost || e.addr % 4 != 1 || !spec_bad[b] ||
            passed[b] > 0) begin
          fail($sformatf(
               "%s: %s read of word %0d by client %0d",
               what,
               e.corrected ? "corrected" : "uncorrectable",
               e.addr,
               e.client
               ));
        end
        passed[b]++;
        if (spec_uncorrectable == 0) begin
          spec_first_addr   = e.addr;
          spec_first_client = e.client;
        end
        spec_uncorrectable++;
      end
      check_fifo_state(what);
      $display("[%0d] %s, as expected", vif.cycle, what);
    endtask

    // Uncorrectable count and first record as the host interface derives them from the events
    function void check_ecc_totals(input int expected);
      int count = 0;
      int first = -1;
      foreach (ecc_events[i]) begin
        if (ecc_events[i].corrected) begin
          fail($sformatf("corrected read of word %0d", ecc_events[i].addr));
        end
        if (first < 0) first = i;
        count++;
      end
      if (count != spec_uncorrectable || count < expected) begin
        fail($sformatf(
             "uncorrectable reads %0d, expected %0d with at least %0d by commits",
             count,
             spec_uncorrectable,
             expected
             ));
      end
      if (count > 0 && (ecc_events[first].addr != spec_first_addr ||
                        ecc_events[first].client != spec_first_client)) begin
        fail($sformatf(
             "first uncorrectable read word %0d client %0d, expected word %0d client %0d",
             ecc_events[first].addr,
             ecc_events[first].client,
             spec_first_addr,
             spec_first_client
             ));
      end
      $display("[%0d] %0d uncorrectable reads, the first of word %0d by client %0d, as expected",
               vif.cycle, count, spec_first_addr, spec_first_client);
    endfunction

    // A full FIFO behind a skipped buffer: every commit starts after the last buffer filled or
    // skipped, so the bad word is read again only on the next round
    task test_ecc_fifo_reread();
      fifo_configure('{60, 61, 62, 63}, '{61});

      // Fill, skipping 61, then a frame with the next buffer full
      $display("[%0d] fill past 61, then full", vif.cycle);
      repeat (3) fifo_frame();
      fifo_frame();

      // Free 60 and fill it, then the skip finds 62 full, and the next commit starts at 62
      $display("[%0d] skip into a full buffer", vif.cycle);
      fifo_pop();
      clear_overflow();
      fifo_frame();
      fifo_frame();
      clear_overflow();
      fifo_frame();

      // Right after it was full, 62 is free and takes the frame without a skip
      $display("[%0d] commit after the FIFO was full", vif.cycle);
      fifo_pop();
      fifo_frame();
      fifo_frame();

      // Drain, and later frames arrive
      $display("[%0d] drain and refill", vif.cycle);
      while (spec_stored.size() > 0) fifo_pop();
      fifo_pop();
      repeat (4) fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      check_ecc_totals(3);
    endtask

    // Skips at the end of the ring wrap to the first member, which may be free, full or bad
    task test_ecc_fifo_wrap();
      fifo_configure('{60, 61, 62, 63}, '{63});

      // Skip 63 into a full 60, then the next commit starts at the free 60
      $display("[%0d] skip that wraps into a full buffer", vif.cycle);
      repeat (3) fifo_frame();
      fifo_frame();
      fifo_pop();
      clear_overflow();
      $display("[%0d] commit after the skip into a free buffer", vif.cycle);
      fifo_frame();
      fifo_frame();

      // Refill behind the wrap, then make the first member bad as well, so the next commit
      // starts after both bad buffers
      $display("[%0d] skip that wraps into a bad buffer", vif.cycle);
      fifo_pop();
      fifo_pop();
      clear_overflow();
      fifo_frame();
      fifo_frame();
      fifo_pop();
      fifo_rewrite(60, 1'b1);
      fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      fifo_frame();

      // Repair 63, then the first member is skipped on the next round
      $display("[%0d] repair 63", vif.cycle);
      fifo_rewrite(63, 1'b0);
      repeat (3) fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      fifo_pop();
      fifo_frame();
      fifo_pop();
      check_ecc_totals(4);
    endtask

    // Two bad neighbours drop the frame that meets them, without the overflow flag, and the
    // next commit starts after them
    task test_ecc_fifo_double();
      fifo_configure('{60, 61, 62, 63}, '{61, 62});

      // The frame behind 60 meets both bad buffers, and later frames go on past them
      $display("[%0d] two skips", vif.cycle);
      fifo_frame();
      fifo_frame();
      fifo_frame();
      fifo_pop();
      fifo_frame();
      fifo_pop();

      // Repair 62, then frames arrive, the ring fills behind the skip, and a skip meets a full 62
      $display("[%0d] repair 62", vif.cycle);
      fifo_rewrite(62, 1'b0);
      repeat (3) fifo_frame();
      fifo_frame();
      fifo_pop();
      fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      fifo_pop();
      check_ecc_totals(4);
    endtask

    // Take a member out of the drained ring and back in, which starts the ring at its lowest member
    task fifo_rejoin(input int b, input bit make_bad);
      bit accepted;
      if (spec_stored.size() != 0) fail("rejoin with frames in the FIFO");
      host_input(b, 1'b1, 1'b0, 1'b0, spec_cfg & ~(32'h1 << CfgEnable), m_ptr[b], accepted);
      if (!accepted) fail($sformatf("disabling buffer %0d refused", b));
      wait_input_idle();
      if (make_bad) arm(4 * b + 1, 7, 30);
      host_input(b, 1'b1, 1'b0, 1'b0, spec_cfg, m_ptr[b], accepted);
      if (!accepted) fail($sformatf("enabling buffer %0d refused", b));
      wait_input_idle();
      if (make_bad) wait_applied($sformatf("buffer %0d word 1", b));
      spec_bad[b]   = make_bad;
      spec_last     = spec_ring.size() - 1;
      check_fifo_state($sformatf("buffer %0d rejoined", b));
      if (make_bad) begin
        $display("[%0d] buffer %0d rejoined the ring, word 1 uncorrectable", vif.cycle, b);
      end else begin
        $display("[%0d] buffer %0d rejoined the ring, word 1 clean", vif.cycle, b);
      end
    endtask

    // Every case up to the first frame dropped after a skip, the ring restarted between cases
    task test_ecc_fifo_skip();
      fifo_configure('{60, 61, 62, 63}, '{61});

      // Skip, a full FIFO after the skip, and a skip into a full buffer
      $display("[%0d] skip, then full", vif.cycle);
      repeat (3) fifo_frame();
      fifo_frame();
      fifo_pop();
      fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      clear_overflow();

      // The last member bad, so the skip wraps into a full first member
      fifo_rejoin(61, 1'b0);
      fifo_rejoin(63, 1'b1);
      $display("[%0d] skip that wraps into a full buffer", vif.cycle);
      repeat (3) fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      clear_overflow();

      // The skip wraps into a free first member, and a lap later into a full one
      fifo_rejoin(63, 1'b1);
      $display("[%0d] skip that wraps into a free buffer", vif.cycle);
      repeat (3) fifo_frame();
      fifo_pop();
      fifo_frame();
      fifo_frame();
      fifo_pop();
      fifo_pop();
      repeat (2) fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      clear_overflow();

      // The first member bad as well: a skip at the start, and two skips across the wrap
      fifo_rejoin(60, 1'b1);
      $display("[%0d] first and last members bad", vif.cycle);
      fifo_frame();
      fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();

      // Repaired, every member takes a frame again
      fifo_rejoin(60, 1'b0);
      fifo_rejoin(63, 1'b0);
      $display("[%0d] all members clean", vif.cycle);
      repeat (4) fifo_frame();
      fifo_frame();
      while (spec_stored.size() > 0) fifo_pop();
      fifo_pop();
      check_ecc_totals(8);
    endtask

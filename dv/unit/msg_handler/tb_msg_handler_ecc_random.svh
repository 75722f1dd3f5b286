// Message RAM protection random test

    localparam int FaultNone = 0;
    localparam int FaultSingle = 1;
    localparam int FaultDouble = 2;
    localparam int NumClients = 5;
    localparam longint WriteBackWindow = 8;
    localparam longint ScrubSlack = 400;
    localparam longint LateClear = 800;
    localparam int OpsPerRound = 100;

    // Planted errors, as the model holds them
    int     fault_kind    [RamWords];
    int     fault_a       [RamWords];
    int     fault_b       [RamWords];
    longint fault_since   [RamWords];
    int     cleared_kind  [RamWords];
    longint cleared_at    [RamWords];
    int     scrub_hits    [RamWords];
    int     plants_single;
    int     plants_double;
    int     writes_over_faults;

    // Check outcomes per client and word, and the share the operations account for
    int     seen_corr     [NumClients] [RamWords];
    int     seen_uncorr   [NumClients] [RamWords];
    int     seen_total    [NumClients] [2];
    int     booked_total  [NumClients] [2];
    int     bound_least   [NumClients] [2];
    int     bound_most    [NumClients] [2];

    // Words one operation of each client reads
    int     op_addr       [NumClients] [$];
    int     op_least      [NumClients] [$];
    int     op_most       [NumClients] [$];
    int     op_fault      [NumClients] [$];
    int     op_corr0      [NumClients] [$];
    int     op_uncorr0    [NumClients] [$];
    int     op_total0     [NumClients] [2];
    bit     op_loose      [NumClients];
    longint op_start      [NumClients];

    // Injection in flight, and the word its own transfer must not count as cleaned
    int     plant_addr = -1;
    int     plant_a;
    int     plant_b;
    int     plant_guard = -1;
    int     plant_landed = -1;
    InputCmd input_seen;

    // Scrub walk
    int     scrub_interval;
    int     scrub_last_addr = -1;
    longint scrub_last_cycle;
    int     passed_addr   [$];
    longint passed_from   [$];
    longint passed_to     [$];

    // Error records since the last clear, and the clock by which each must be set
    bit     record_valid  [2];
    int     record_addr   [2];
    int     record_client [2];
    longint record_cycle  [2];
    longint record_due    [2];

    bit     rx_busy;
    bit     mix_stop;
    int     mix_scratch;
    int     mix_seed;
    int     tx_slot_max;
    bit     passed_skip   [128];
    int     mix_counts    [string];
    longint last_event;

    // Print what the model and the reports say about one word
    function void show_word(input int addr);
      $display("  word %0d: fault %0d bits %0d %0d since %0d, cleared %0d at %0d", addr,
               fault_kind[addr], fault_a[addr], fault_b[addr], fault_since[addr],
               cleared_kind[addr], cleared_at[addr]);
      for (int c = 0; c < NumClients; c++) begin
        if (seen_corr[c][addr] + seen_uncorr[c][addr] != 0)
          $display("    client %0d: %0d corrected, %0d uncorrectable", c, seen_corr[c][addr],
                   seen_uncorr[c][addr]);
      end
    endfunction

    // Forget the error of a word that was written, or repaired by a write-back
    function void fault_clear(input int addr, input bit repair = 1'b0);
      if ((addr == plant_guard && !repair) || fault_kind[addr] == FaultNone) return;
      if (fault_kind[addr] == FaultDouble && scrub_interval > 0) begin
        longint life = vif.cycle - fault_since[addr];
        longint sweep = longint'(RamWords) * scrub_interval - ScrubSlack;
        longint most = sweep > 0 ? life / sweep + 1 : life;
        if (scrub_hits[addr] > most) begin
          fail($sformatf("scrub read word %0d %0d times in %0d cycles at interval %0d", addr,
                         scrub_hits[addr], life, scrub_interval));
        end
      end
      cleared_kind[addr] = fault_kind[addr];
      cleared_at[addr] = vif.cycle;
      fault_kind[addr] = FaultNone;
    endfunction

    function void fault_set(input int addr, input int a, input int b);
      if (fault_kind[addr] != FaultNone) writes_over_faults++;
      plant_guard = -1;
      fault_clear(addr);
      fault_kind[addr] = b < 0 ? FaultSingle : FaultDouble;
      fault_a[addr] = a;
      fault_b[addr] = b;
      fault_since[addr] = vif.cycle;
      scrub_hits[addr] = 0;
    endfunction

    // Word as a client receives it: corrected, or with both flipped data bits
    function logic [31:0] as_read(input int addr, input logic [31:0] good);
      if (fault_kind[addr] != FaultDouble) return good;
      return flip_data(good, fault_a[addr], fault_b[addr]);
    endfunction

    function logic [31:0] model_word(input int addr);
      int b = addr / 4;
      if (addr >= DataBase) return m_ram[addr][31:0];
      case (addr % 4)
        0: return m_cfg[b];
        1: return m_ptr[b];
        2: return m_rx_header[b][31:0];
        default: return m_status[b][31:0];
      endcase
    endfunction

    // Words an input transfer wrote, which lose their error
    function void input_writes(input InputCmd cmd);
      int b = cmd.buffer;
      int pointer = cmd.write_cfg ? int'(cmd.ptr[20:10]) : ptr_of(b);
      int length = cmd.write_cfg ? int'(cmd.ptr[6:0]) : length_of(b);
      bit bad = !cmd.write_cfg && fault_kind[4*b+1] == FaultDouble;
      if (cmd.write_cfg) begin
        for (int w = 0; w < 4; w++) fault_clear(4 * b + w);
        m_rx_header[b] = known('0);
        m_status[b] = known('0);
      end
      if (cmd.write_data && !bad) begin
        for (int i = 0; i < words_of(length); i++) fault_clear(pointer + i);
      end
    endfunction

    // Check one outcome against the planted errors and follow the scrub
    function void mix_event(input bit uncorrectable, input int addr, input int client);
      int kind = uncorrectable ? FaultDouble : FaultSingle;
      bit now_ok = fault_kind[addr] == kind;
      bit late_ok = cleared_kind[addr] == kind && vif.cycle - cleared_at[addr] <= WriteBackWindow;
      if (client < 0 || client >= NumClients) fail($sformatf("check event with client %0d", client));
      if (!now_ok && !late_ok) begin
        fail($sformatf(
             "%s read of word %0d by client %0d, the model holds %0d there (cleared %0d at %0d)",
             uncorrectable ? "uncorrectable" : "corrected",
             addr,
             client,
             fault_kind[addr],
             cleared_kind[addr],
             cleared_at[addr]
             ));
      end
      seen_total[client][uncorrectable]++;
      if (uncorrectable) seen_uncorr[client][addr]++;
      else seen_corr[client][addr]++;
      if (!record_valid[uncorrectable]) begin
        record_valid[uncorrectable] = 1'b1;
        record_addr[uncorrectable] = addr;
        record_client[uncorrectable] = client;
        record_cycle[uncorrectable] = vif.cycle;
      end
      if (client == ClientScrub) begin
        if (now_ok && uncorrectable) scrub_hits[addr]++;
        scrub_walk(addr);
      end

      // A corrected word is written back
      if (!uncorrectable && now_ok) fault_clear(addr, 1'b1);
    endfunction

    // The scrub walks up one word per request, never faster than its interval, and reads every
    // word it passes
    function void scrub_walk(input int addr);
      if (scrub_last_addr >= 0) begin
        int steps = (addr - scrub_last_addr + RamWords) % RamWords;
        if (steps == 0) steps = RamWords;
        if (vif.cycle - scrub_last_cycle + ScrubSlack < longint'(steps) * scrub_interval) begin
          fail($sformatf("scrub went from word %0d to %0d in %0d cycles at interval %0d",
                         scrub_last_addr, addr, vif.cycle - scrub_last_cycle, scrub_interval));
        end
        for (int k = 1; k < steps; k++) begin
          int x = (scrub_last_addr + k) % RamWords;
          if (fault_kind[x] != FaultNone && fault_since[x] + 4 < scrub_last_cycle) begin
            passed_addr.push_back(x);
            passed_from.push_back(fault_since[x]);
            passed_to.push_back(vif.cycle);
          end
        end
      end
      scrub_last_addr  = addr;
      scrub_last_cycle = vif.cycle;
    endfunction

    // A passed word may have been rewritten shortly before the model learned of it, so the
    // verdict waits until every write in flight then has ended
    function void passed_check();
      while (passed_addr.size() > 0 && vif.cycle > passed_to[0] + LateClear) begin
        int x = passed_addr.pop_front();
        longint from = passed_from.pop_front();
        longint to = passed_to.pop_front();
        bit rewritten = fault_kind[x] == FaultNone || fault_since[x] != from;
        if (!rewritten || cleared_at[x] > to + LateClear) begin
          fail($sformatf("scrub passed word %0d, planted at %0d, before cycle %0d without a report",
                         x, from, to));
        end
      end
    endfunction

    task mix_monitor();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || ignore_events) continue;
        // Play IRQ_STATUS[21] and [22]: a clear starts new records, and a read in its clock is
        // the first after it
        for (int k = 0; k < 2; k++) if (vif.irq_clear[k]) record_valid[k] = 1'b0;
        vif.irq_status <= (vif.irq_status & ~vif.irq_clear) |
            {vif.evt.ecc.uncorrectable, vif.evt.ecc.corrected};
        if (vif.evt.ecc.corrected || vif.evt.ecc.uncorrectable) begin
          last_event = vif.cycle;
          mix_event(vif.evt.ecc.uncorrectable, int'(vif.evt.ecc.addr), int'(vif.evt.ecc.client));
        end
        if (vif.inject_done) begin
          if (plant_addr < 0) fail("injection applied with none planted by this test");
          if (int'(vif.ecc_ctrl.inject_addr) != plant_addr) fail("injection at an unexpected word");
          fault_set(plant_addr, plant_a, plant_b);
          plant_guard  = plant_addr;
          plant_landed = plant_addr;
          plant_addr  = -1;
        end
        if (vif.evt.ibf_done && input_cmd != null && input_cmd != input_seen) begin
          input_seen = input_cmd;
          input_writes(input_cmd);
          plant_guard = -1;
        end
        passed_check();
      end
    endtask

    // Operations

    function void op_begin(input int client, input bit loose = 1'b0);
      op_addr[client].delete();
      op_least[client].delete();
      op_most[client].delete();
      op_fault[client].delete();
      op_corr0[client].delete();
      op_uncorr0[client].delete();
      op_total0[client] = seen_total[client];
      op_loose[client] = loose;
      op_start[client] = vif.cycle;
    endfunction

    // A word the operation reads, at least least times when the read is certain, at most most
    function void op_read(input int client, input int addr, input int least, input int most);
      for (int j = 0; j < op_addr[client].size(); j++) begin
        if (op_addr[client][j] == addr) begin
          op_least[client][j] += least;
          op_most[client][j]  += most;
          return;
        end
      end
      op_addr[client].push_back(addr);
      op_least[client].push_back(least);
      op_most[client].push_back(most);
      op_fault[client].push_back(fault_kind[addr]);
      op_corr0[client].push_back(seen_corr[client][addr]);
      op_uncorr0[client].push_back(seen_uncorr[client][addr]);
    endfunction

    // Compare the outcomes of the operation's reads with the errors planted when it began
    function void op_end(input int client, input string what);
      int booked[2] = '{0, 0};
      for (int j = 0; j < op_addr[client].size(); j++) begin
        int addr = op_addr[client][j];
        int corr = seen_corr[client][addr] - op_corr0[client][j];
        int uncorr = seen_uncorr[client][addr] - op_uncorr0[client][j];
        int least = op_least[client][j];
        int most = op_most[client][j];
        string where = $sformatf("%s: word %0d", what, addr);
        if (!op_loose[client] && op_fault[client][j] != FaultNone && (corr + uncorr > most ||
            (op_fault[client][j] == FaultDouble && (corr != 0 || uncorr < least)) ||
            (op_fault[client][j] == FaultSingle && (uncorr != 0 ||
            (least > 0 && fault_kind[addr] == FaultSingle && fault_since[addr] < op_start[client])))))
          show_word(addr);
        if (op_loose[client]) begin
          if (corr + uncorr > most) fail($sformatf("%s read %0d times", where, corr + uncorr));
          bound_most[client][0] += most;
          bound_most[client][1] += most;
        end else if (op_fault[client][j] == FaultDouble) begin
          if (corr != 0 || uncorr < least || uncorr > most) begin
            fail($sformatf("%s with a double error: %0d uncorrectable and %0d corrected reads, expected %0d to %0d uncorrectable",
                           where, uncorr, corr, least, most));
          end
          bound_least[client][1] += least;
          bound_most[client][1]  += most;
          if (least > 0 && vif.cycle < record_due[1]) record_due[1] = vif.cycle;
        end else if (op_fault[client][j] == FaultSingle) begin
          if (uncorr != 0 || corr > most) begin
            fail($sformatf("%s with a single error: %0d corrected and %0d uncorrectable reads, expected at most %0d corrected",
                           where, corr, uncorr, most));
          end
          if (least > 0 && fault_kind[addr] == FaultSingle && fault_since[addr] < op_start[client])
            fail($sformatf("%s: read with a single error and never corrected", where));
          bound_most[client][0] += most;
          if (least > 0 && vif.cycle < record_due[0]) record_due[0] = vif.cycle;
        end else if (corr + uncorr != 0) begin
          fail($sformatf("%s holds no error, %0d reads reported one", where, corr + uncorr));
        end
        booked[0] += corr;
        booked[1] += uncorr;
      end
      for (int k = 0; k < 2; k++) begin
        if (seen_total[client][k] - op_total0[client][k] != booked[k]) begin
          fail($sformatf("%s: %0d %s reads by client %0d, %0d of them at words it reads", what,
                         seen_total[client][k] - op_total0[client][k],
                         k ? "uncorrectable" : "corrected", client, booked[k]));
        end
        booked_total[client][k] += booked[k];
      end
    endfunction

    task take_rx();
      while (rx_busy) @(negedge vif.clk);
      rx_busy = 1'b1;
    endtask

    task settle();
      repeat (4) @(negedge vif.clk);
    endtask

    function void count(input string what);
      if (mix_counts.exists(what)) mix_counts[what]++;
      else mix_counts[what] = 1;
    endfunction

    // Host transfers

    // Read a buffer and check every word moved, OBF_STATUS[16] and the reads reported
    task mix_output(input int b, input bit read_header, input bit read_data);
      OutputCmd cmd;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] expected_header[4];
      logic [31:0] expected_data[64];
      logic [31:0] status;
      bit receive = !m_cfg[b][CfgTransmit];
      bit flagged = 1'b0;
      int n;
      if (read_data && fault_kind[4*b+1] == FaultDouble) begin
        read_data   = 1'b0;
        read_header = 1'b1;
      end
      if (receive) take_rx();
      n = read_data ? words_of(length_of(b)) : 0;
      $display("[%0d] output of buffer %0d, header %0d data %0d", vif.cycle, b, read_header,
               read_data);
      op_begin(ClientHost);
      if (read_header) begin
        for (int w = 0; w < 4; w++) begin
          int addr = 4 * b + w;
          expected_header[w] = as_read(addr, model_word(addr));
          flagged |= fault_kind[addr] == FaultDouble;
          op_read(ClientHost, addr, 1, w == 1 && read_data ? 2 : 1);
        end
      end else if (read_data) begin
        // The length and pointer may come from word 1 or from a copy, the specification does
        // not say which, so a data read alone may read word 1 or not
        op_read(ClientHost, 4 * b + 1, 0, 1);
      end
      for (int i = 0; i < n; i++) begin
        int addr = ptr_of(b) + i;
        expected_data[i] = as_read(addr, m_ram[addr][31:0]);
        flagged |= fault_kind[addr] == FaultDouble;
        op_read(ClientHost, addr, 1, 1);
      end
      issue_output(b, read_header, read_data, 1'b0, cmd);
      if (cmd == null) fail($sformatf("output of buffer %0d refused", b));
      wait_output_done(cmd);
      settle();
      read_output(n, header, data, status);
      if (status[0] || int'(status[14:8]) != b || status[16] != flagged) begin
        fail($sformatf("output of buffer %0d: OBF_STATUS %08x, expected ecc_error %0d", b, status,
                       flagged));
      end
      if (read_header) begin
        for (int w = 0; w < 4; w++) begin
          logic [31:0] mask = w == 3 ? 32'h3FFF_FFFF : 32'hFFFF_FFFF;
          if (((header[w] ^ expected_header[w]) & mask) != 0) begin
            fail($sformatf("output of buffer %0d: header word %0d %08x, expected %08x", b, w,
                           header[w], expected_header[w]));
          end
        end
      end
      for (int i = 0; i < n; i++) begin
        if (data[i] !== expected_data[i]) begin
          fail($sformatf("output of buffer %0d: data word %0d (word %0d) %08x, expected %08x", b,
                         i, ptr_of(b) + i, data[i], expected_data[i]));
        end
      end
      op_end(ClientHost, $sformatf("output of buffer %0d", b));
      if (read_data) last_clear[b] = versions[b].size() - 1;
      if (receive) rx_busy = 1'b0;
      outputs_checked++;
      if (flagged) count("output with ecc_error");
      else count("output");
    endtask

    // Pop the FIFO and check the frame, with header word 0 as read
    task mix_pop();
      OutputCmd cmd;
      FifoFrame f;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      bit flagged = 1'b0;
      int b = -1;
      int words = 0;
      take_rx();
      f = fifo_q.size() > 0 ? fifo_q[0] : null;
      if (f != null) words = f.words;
      op_begin(ClientHost);
      if (f != null) begin
        b = f.buffer;
        flagged = fault_kind[4*b] == FaultDouble || fault_kind[4*b+1] == FaultDouble;
        for (int w = 0; w < 4; w++) op_read(ClientHost, 4 * b + w, 1, w == 1 ? 2 : 1);
        for (int i = 0; i < f.words; i++) op_read(ClientHost, ptr_of(b) + i, 1, 1);
      end
      $display("[%0d] pop, expected from buffer %0d", vif.cycle, b);
      issue_output(0, 1'b0, 1'b0, 1'b1, cmd);
      if (cmd == null) fail("FIFO pop refused");
      wait_output_done(cmd);
      settle();
      if (cmd.entry != f) fail("FIFO pop resolved against another frame");
      read_output(words, header, data, status);
      if (f == null) begin
        if (!status[15]) fail($sformatf("pop from an empty FIFO: OBF_STATUS %08x", status));
      end else begin
        logic [31:0] word0 = as_read(4 * b, m_cfg[b]);
        logic [31:0] word1 = as_read(4 * b + 1, m_ptr[b]);
        if (status[15] || int'(status[14:8]) != b || status[16] != flagged) begin
          fail($sformatf("pop from buffer %0d: OBF_STATUS %08x, expected ecc_error %0d", b,
                         status, flagged));
        end
        if (header[0] != word0 || header[1] != word1 || header[2] != f.rx_header ||
            header[3][29:0] != f.status[29:0]) begin
          fail($sformatf("pop from buffer %0d: header %08x %08x %08x %08x, expected %08x %08x %08x %08x",
                         b, header[0], header[1], header[2], header[3], word0, word1, f.rx_header,
                         f.status));
        end
        for (int i = 0; i < f.words; i++) begin
          if (data[i] != f.data[i])
            fail($sformatf("pop from buffer %0d: word %0d %08x, expected %08x", b, i, data[i],
                           f.data[i]));
        end
      end
      op_end(ClientHost, $sformatf("pop from buffer %0d", b));
      rx_busy = 1'b0;
      outputs_checked++;
      if (f == null) count("empty pop");
      else if (flagged) count("pop with ecc_error");
      else count("pop");
    endtask

    // Write the data of a transmit buffer, which reads word 1 first
    task mix_input(input int b, input bit set_pending);
      mword_t saved[64];
      bit saved_pending = m_pending[b];
      int saved_versions = versions[b].size();
      bit bad = fault_kind[4*b+1] == FaultDouble;
      logic [31:0] status;
      bit accepted;
      for (int i = 0; i < words_of(length_of(b)); i++) saved[i] = m_ram[ptr_of(b)+i];
      op_begin(ClientHost);
      op_read(ClientHost, 4 * b + 1, 1, 1);
      host_input(b, 1'b0, 1'b1, set_pending, '0, '0, accepted);
      if (!accepted) fail($sformatf("data write of buffer %0d refused", b));
      wait_input_idle();
      settle();
      read_ok(RegIbfStatus, status);
      if (status[16] != bad) begin
        fail($sformatf("data write of buffer %0d: IBF_STATUS %08x, expected ecc_error %0d", b,
                       status, bad));
      end
      op_end(ClientHost, $sformatf("data write of buffer %0d", b));

      // Nothing was written, so the model keeps the earlier content and pending bit
      if (bad) begin
        for (int i = 0; i < words_of(length_of(b)); i++) m_ram[ptr_of(b)+i] = saved[i];
        m_pending[b] = saved_pending;
        while (versions[b].size() > saved_versions) void'(versions[b].pop_back());
        versions[b][$].t_end = -1;
      end
      if (bad) count("data write refused by word 1");
      else count("data write");
    endtask

    // Plant a single or double error in a word that the traffic reads
    task mix_plant();
      int choice;
      int b = -1;
      int w = 0;
      int addr = -1;
      int a;
      int second;
      bit double;
      bit accepted;
      bit receive = 1'b0;
      bit repair = 1'b0;
      string what;

      // Choose with commits held off, because a commit changes which FIFO buffers hold frames
      take_rx();
      for (int tries = 0; tries < 20 && addr < 0; tries++) begin
        choice = $urandom_range(0, 5);
        double = $urandom_range(0, 1);
        b = -1;
        case (choice)
          0: begin
            b = tx_buffers[$urandom_range(0, tx_buffers.size()-1)];
            if (length_of(b) == 0 || fault_kind[4*b+1] == FaultDouble) continue;
            w = 4 + $urandom_range(0, words_of(length_of(b)) - 1);
            addr = ptr_of(b) + w - 4;
          end
          1: begin
            b = tx_buffers[$urandom_range(0, tx_buffers.size()-1)];
            w = $urandom_range(0, 1);
            addr = 4 * b + w;
          end
          2: begin
            b = rx_buffers[$urandom_range(0, rx_buffers.size()-1)];
            w = $urandom_range(0, 3);
            addr = 4 * b + w;
            receive = 1'b1;
          end
          3: begin
            b = rx_buffers[$urandom_range(0, rx_buffers.size()-1)];
            if (length_of(b) == 0 || fault_kind[4*b+1] == FaultDouble) continue;
            w = 4 + $urandom_range(0, words_of(length_of(b)) - 1);
            addr = ptr_of(b) + w - 4;
            receive = 1'b1;
          end
          4: begin
            bit holds = 1'b0;
            int others = 0;
            b = ring[$urandom_range(0, ring.size()-1)];
            w = $urandom_range(0, 1);
            foreach (fifo_q[k]) holds |= fifo_q[k].buffer == b;
            foreach (ring[k]) others += ring[k] != b && fault_kind[4*ring[k]+1] == FaultDouble;

            // Keep at most two skipped buffers, so that one good member remains, and repair a
            // skipped buffer only in an empty FIFO, because the FIFO model keeps the frames in
            // one run of the ring
            if (holds || (w == 1 && double && (others > 1 || ring.size() < 3))) continue;
            if (fault_kind[4*b+1] == FaultDouble && fifo_q.size() > 0) continue;
            repair = fault_kind[4*b+1] == FaultDouble && !(w == 1 && double);
            addr = 4 * b + w;
            receive = 1'b1;
          end
          default: begin
            if (next_pointer >= RamWords) continue;
            addr = $urandom_range(next_pointer, RamWords - 1);
          end
        endcase
        if (fault_kind[addr] == FaultSingle || vif.cycle - cleared_at[addr] < 4 * WriteBackWindow)
          addr = -1;
        if (addr < 0) repair = 1'b0;
      end
      if (addr < 0) begin
        rx_busy = 1'b0;
        return;
      end
      a = $urandom_range(0, 38);
      second = -1;
      if (double) second = (a + $urandom_range(1, 38)) % 39;
      if (!receive) rx_busy = 1'b0;
      what = $sformatf("%s error, bits %0d %0d, in word %0d (buffer %0d word %0d)",
                       double ? "double" : "single", a, second, addr, b, w);
      $display("[%0d] plant %s", vif.cycle, what);
      plant_addr = addr;
      plant_landed = -1;
      plant_a = a;
      plant_b = second;
      arm(addr, a, second);
      op_begin(ClientHost);
      if (b < 0) begin
        host_input(mix_scratch, 1'b1, 1'b1, 1'b0, make_cfg(0, 0, 0, 0, 0, 0, 0, 0, 0, 0),
                   make_ptr(addr, 2), accepted);
      end else if (w >= 4) begin
        op_read(ClientHost, 4 * b + 1, 1, 1);
        host_input(b, 1'b0, 1'b1, !receive && $urandom_range(0, 1), '0, '0, accepted);
      end else begin
        host_input(b, 1'b1, 1'b0, !receive && $urandom_range(0, 1), m_cfg[b], m_ptr[b], accepted);
      end
      if (!accepted) fail({"planting refused: ", what});
      wait_input_idle();
      wait_applied(what);
      settle();
      op_end(ClientHost, {"planting ", what});
      if (plant_landed != addr) fail({"model missed the injection: ", what});
      if (receive) rx_busy = 1'b0;
      if (double) plants_double++;
      else plants_single++;
      if (b < 0) what = "free word";
      else if (w >= 4) what = "data word";
      else what = $sformatf("header word %0d", w);
      if (double) count({"plant double ", what});
      else count({"plant single ", what});
      if (repair && passed_skip[b]) count("repair of a FIFO buffer skipped by a dropped frame");
      else if (repair) count("repair of a skipped FIFO buffer");
      if (repair) passed_skip[b] = 1'b0;
    endtask

    // Media access and encoder

    task mix_match(input int slot, input int cyc, output TxDesc desc[2]);
      stg_match_rsp_t rsp;
      int lookup[2];
      bit bad[2];
      bit racing = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        lookup[ch] = model_tx_lookup(slot, cyc, ch);
        bad[ch] = lookup[ch] >= 0 && fault_kind[4*lookup[ch]+1] == FaultDouble;
      end

      // An input transfer that holds the lock of a looked-up buffer completes before the lookup,
      // so its writes may or may not be seen
      if (input_cmd != null && input_cmd.done_cycle < 0)
        racing = input_cmd.buffer == lookup[0] || input_cmd.buffer == lookup[1];
      op_begin(ClientHeader, racing);
      if (racing) count("match during an input transfer, checked loosely");
      for (int ch = 0; ch < 2; ch++) begin
        if (lookup[ch] >= 0 && (ch == 0 || lookup[1] != lookup[0])) begin
          int readers = lookup[0] == lookup[1] ? 2 : 1;
          op_read(ClientHeader, 4 * lookup[ch] + 1, 1, readers);
        end
      end
      ecc_match(slot, cyc, rsp);
      settle();
      op_end(ClientHeader, $sformatf("match of slot %0d cycle %0d", slot, cyc));
      for (int ch = 0; ch < 2; ch++) begin
        stg_tx_desc_t d = ch == 0 ? rsp.tx_a : rsp.tx_b;
        int b = lookup[ch];
        bit hit_ok = d.hit ? b >= 0 && int'(d.buffer) == b && (!bad[ch] || racing) :
            b < 0 || bad[ch] || racing;
        if (!hit_ok) begin
          fail($sformatf("match of slot %0d cycle %0d channel %0d: hit %0d buffer %0d, expected buffer %0d with %s word 1",
                         slot, cyc, ch, d.hit, d.buffer, b, bad[ch] ? "a bad" : "a good"));
        end
        if (d.hit && (int'(d.length) != length_of(b) || (!racing && d.pending != m_pending[b]))) begin
          fail($sformatf("match of buffer %0d: length %0d pending %0d, expected %0d %0d", b,
                         d.length, d.pending, length_of(b), m_pending[b]));
        end
        desc[ch] = desc_of(d);
        if (b >= 0 && d.hit) count("match");
        else if (b >= 0) count("match refused by word 1");
      end
    endtask

    task mix_fetch(input int ch, input TxDesc d);
      int p = ptr_of(d.buffer);
      for (int i = 0; i < words_of(d.length); i++) begin
        logic [31:0] data;
        logic [31:0] expected;
        bit uncorrectable;
        bit double;
        int latency;
        repeat ($urandom_range(0, 4)) @(negedge vif.clk);
        double = fault_kind[p+i] == FaultDouble;
        expected = as_read(p + i, m_ram[p+i][31:0]);
        ecc_fetch(ch, d.buffer, i, data, uncorrectable, latency);
        if (data !== expected || uncorrectable != double) begin
          fail($sformatf("fetch channel %0d buffer %0d word %0d: %08x uncorrectable %0d, expected %08x %0d",
                         ch, d.buffer, i, data, uncorrectable, expected, double));
        end
        words_fetched++;
        if (double) count("fetch of an uncorrectable word");
      end
    endtask

    task mix_media();
      while (!mix_stop) begin
        TxDesc desc[2];
        bit sent[2];
        mix_match($urandom_range(1, tx_slot_max), $urandom_range(0, 63), desc);
        op_begin(ClientFetch);
        for (int ch = 0; ch < 2; ch++) begin
          sent[ch] = $urandom_range(0, 9) != 0;
          if (desc[ch].hit && sent[ch] && desc[ch].pending) begin
            for (int i = 0; i < words_of(desc[ch].length); i++)
              op_read(ClientFetch, ptr_of(desc[ch].buffer) + i, 1, 1);
          end
        end
        fork
          if (desc[0].hit && sent[0] && desc[0].pending) mix_fetch(0, desc[0]);
          if (desc[1].hit && sent[1] && desc[1].pending) mix_fetch(1, desc[1]);
        join
        repeat ($urandom_range(0, 20)) @(negedge vif.clk);
        for (int ch = 0; ch < 2; ch++) if (desc[ch].hit) release_frame(ch, desc[ch], sent[ch]);
        settle();
        op_end(ClientFetch, "frame fetch");
        repeat ($urandom_range(0, 40)) @(negedge vif.clk);
      end
    endtask

    // Frame processing

    function int rx_target(input int slot, input int cyc, input int kind, input int ch);
      stg_slot_result_t r = '0;
      r.slot_id = 11'(slot);
      r.cycle   = 6'(cyc);
      if (kind != 2) begin
        r.channel = 1'(ch);
        if (ch == 0) r.status_a.valid_frame = 1'b1;
        else r.status_b.valid_frame = 1'b1;
      end
      return model_rx_lookup(r);
    endfunction

    // Check where a FIFO commit put its frame, and move the write position past every buffer it
    // skipped when it stored nothing, which the event monitor does for a stored frame
    function void fifo_outcome(input int slot, input int next, input int target, input bit full,
                               input int skipped, input int pushes_before,
                               input int overflows_before, input int eligible_before);
      string what = $sformatf("FIFO commit of slot %0d with buffer %0d next", slot, next);
      int stored = pushes - pushes_before;
      int dropped = overflows - overflows_before;
      if (target >= 0) begin
        if (stored != 1 || dropped != 0 || fifo_q[$].buffer != target) begin
          fail($sformatf("%s: %0d frames stored, last in %0d, %0d overflows, expected the frame in %0d",
                         what, stored, stored > 0 ? fifo_q[$].buffer : -1, dropped, target));
        end
        return;
      end
      if (full && (stored != 0 || dropped != 1)) begin
        fail($sformatf("%s: %0d frames stored and %0d overflows, expected a full FIFO", what,
                       stored, dropped));
      end
      if (!full) begin
        if (stored != 0 || dropped != 0 || eligible_q.size() != eligible_before + 1) begin
          fail($sformatf("%s: %0d frames stored and %0d overflows, expected a drop by two bad buffers",
                         what, stored, dropped));
        end
        void'(eligible_q.pop_back());
      end
      for (int k = 0; k < skipped; k++) passed_skip[ring[(ring_write+k)%ring.size()]] = 1'b1;
      ring_write = (ring_write + skipped) % ring.size();
    endfunction

    task mix_commit();
      int slot;
      int cyc;
      int ch;
      int kind;
      int length;
      int b;
      int next = -1;
      int after;
      int target = -1;
      int skipped = 0;
      int overflows_before;
      int eligible_before;
      bit to_fifo;
      bit full = 1'b0;
      bit bad = 1'b0;
      longint duration;
      mword_t saved[64];
      mword_t saved_header;
      mword_t saved_status;
      int saved_rx_done;
      int saved_seen_rx_done;
      int saved_versions;
      int saved_delivered;
      int pushes_before;
      take_rx();
      pick_rx_slot(slot, cyc, ch);
      if ($urandom_range(0, 3) == 0) slot = $urandom_range(1, 60);
      kind   = $urandom_range(0, 9) < 7 ? 0 : $urandom_range(1, 2);
      length = $urandom_range(0, 1) ? $urandom_range(0, 127) : 127;
      b = rx_target(slot, cyc, kind, ch);
      to_fifo = b < 0 && kind == 0 && ring.size() > 0;
      foreach (ring[k]) fifo_skip[ring[k]] = fault_kind[4*ring[k]+1] == FaultDouble;
      op_begin(ClientCommit);
      if (b >= 0) begin
        bad = fault_kind[4*b+1] == FaultDouble;
        $display("[%0d] commit of slot %0d cycle %0d kind %0d length %0d into buffer %0d, bad word 1 %0d",
                 vif.cycle, slot, cyc, kind, length, b, bad);
        op_read(ClientCommit, 4 * b + 1, 1, 1);
        for (int i = 0; i < words_of(length_of(b)); i++) saved[i] = m_ram[ptr_of(b)+i];
        saved_header = m_rx_header[b];
        saved_status = m_status[b];
        saved_rx_done = expect_rx_done;
        saved_versions = versions[b].size();
        saved_delivered = last_delivered[b];
      end else if (to_fifo) begin
        string held = "";
        foreach (fifo_q[k]) held = {held, $sformatf(" %0d", fifo_q[k].buffer)};
        next  = ring[ring_write];
        after = ring[(ring_write+1)%ring.size()];
        $display("[%0d] FIFO commit of slot %0d, next buffer %0d, frames in%s, skipped %0d", vif.cycle,
                 slot, next, held, ring.size() - fifo_usable());

        // Start at the buffer after the last one filled or skipped, skip a bad word 1 and try
        // the buffer after it, and drop the frame at a full buffer or a second bad word 1
        if (!fifo_skip[next]) begin
          full = fifo_holds(next);
          op_read(ClientCommit, 4 * next + 1, full ? 0 : 1, 1);
          if (!full) target = next;
        end else if (!fifo_skip[after]) begin
          full = fifo_holds(after);
          skipped = 1;
          op_read(ClientCommit, 4 * next + 1, 1, 1);
          op_read(ClientCommit, 4 * after + 1, full ? 0 : 1, 1);
          if (!full) target = after;
          if (full) count("FIFO commit, skip with the FIFO full");
          else count("FIFO commit, skip");
        end else begin
          skipped = 2;
          op_read(ClientCommit, 4 * next + 1, 1, 1);
          op_read(ClientCommit, 4 * after + 1, 1, 1);
          count("FIFO commit, two skips");
        end
      end
      pushes_before = pushes;
      overflows_before = overflows;
      eligible_before = eligible_q.size();
      saved_seen_rx_done = seen_rx_done;
      slot_end(slot, cyc, kind, ch, length, duration);
      settle();
      op_end(ClientCommit, $sformatf("commit of slot %0d cycle %0d kind %0d into %0d", slot, cyc,
                                     kind, b >= 0 ? b : next));
      if (to_fifo) fifo_outcome(slot, next, target, full, skipped, pushes_before,
                                overflows_before, eligible_before);
      if (b >= 0 && bad) begin
        // A bad word 1 drops the commit: the model keeps what the buffer held
        if (seen_rx_done != saved_seen_rx_done) fail("rx_done from a commit dropped by word 1");
        for (int i = 0; i < words_of(length_of(b)); i++) m_ram[ptr_of(b)+i] = saved[i];
        m_rx_header[b] = saved_header;
        m_status[b] = saved_status;
        expect_rx_done = saved_rx_done;
        while (versions[b].size() > saved_versions) void'(versions[b].pop_back());
        versions[b][$].t_end = -1;
        last_delivered[b] = saved_delivered;
        count("commit dropped by word 1");
      end else if (b >= 0) begin
        if (kind == 0) begin
          int copy = words_of(length) < words_of(length_of(b)) ? words_of(length) :
              words_of(length_of(b));
          for (int i = 0; i < copy; i++) fault_clear(ptr_of(b) + i);
          fault_clear(4 * b + 2);
        end
        fault_clear(4 * b + 3);
        count("commit");
      end else if (pushes != pushes_before) begin
        FifoFrame f = fifo_q[$];
        int fb = f.buffer;
        for (int i = 0; i < f.words; i++) begin
          m_ram[ptr_of(fb)+i] = known(f.data[i]);
          fault_clear(ptr_of(fb) + i);
        end
        m_rx_header[fb] = known(f.rx_header);
        m_status[fb] = known(f.status);
        fault_clear(4 * fb + 2);
        fault_clear(4 * fb + 3);
        count("FIFO commit");
      end
      rx_busy = 1'b0;
    endtask

    // Host operations

    task mix_host(input int ops);
      for (int op = 0; op < ops; op++) begin
        int choice = $urandom_range(0, 9);
        if (choice < 3) begin
          mix_plant();
        end else if (choice < 5) begin
          mix_input(tx_buffers[$urandom_range(0, tx_buffers.size()-1)], $urandom_range(0, 3) != 0);
        end else if (choice < 7) begin
          int read = $urandom_range(1, 3);
          mix_output(rx_buffers[$urandom_range(0, rx_buffers.size()-1)], read[0], read[1]);
        end else if (choice == 7) begin
          int read = $urandom_range(1, 3);
          mix_output(tx_buffers[$urandom_range(0, tx_buffers.size()-1)], read[0], read[1]);
        end else if (choice == 8) begin
          mix_pop();
        end else begin
          repeat ($urandom_range(0, 200)) @(negedge vif.clk);
        end
      end
    endtask

    // Counts, records and the account of every read since the last clear
    task mix_quiet(input string where);
      int total[2] = '{0, 0};
      quiet_check(where);
      repeat (20) @(negedge vif.clk);
      for (int c = 0; c < NumClients; c++) begin
        for (int k = 0; k < 2; k++) total[k] += seen_total[c][k];
        if (c == ClientScrub) continue;
        for (int k = 0; k < 2; k++) begin
          if (seen_total[c][k] != booked_total[c][k]) begin
            fail($sformatf("%s: client %0d made %0d %s reads, operations account for %0d", where,
                           c, seen_total[c][k], k ? "uncorrectable" : "corrected",
                           booked_total[c][k]));
          end
        end
        if (seen_total[c][1] < bound_least[c][1] || seen_total[c][1] > bound_most[c][1] ||
            seen_total[c][0] > bound_most[c][0]) begin
          fail($sformatf("%s: client %0d counts %0d corrected and %0d uncorrectable, model %0d and %0d to %0d",
                         where, c, seen_total[c][0], seen_total[c][1], bound_most[c][0],
                         bound_least[c][1], bound_most[c][1]));
        end
      end
      for (int k = 0; k < 2; k++) begin
        string name = k ? "uncorrectable" : "corrected";
        if (record_due[k] < longint'(64'h7FFF_FFFF_FFFF_FFFF)) begin
          if (!record_valid[k] || record_cycle[k] > record_due[k] + 4) begin
            fail($sformatf("%s: first %s read due by cycle %0d, recorded valid %0d at %0d", where,
                           name, record_due[k], record_valid[k], record_cycle[k]));
          end
        end
        if (record_valid[k]) begin
          $display("[%0d] %s: %s record word %0d client %0d from cycle %0d, due by %0d", vif.cycle,
                   where, name, record_addr[k], record_client[k], record_cycle[k],
                   record_due[k] < longint'(64'h7FFF_FFFF_FFFF_FFFF) ? record_due[k] : -1);
        end
      end
      $display("[%0d] %s: ECC_COUNT corrected %0d uncorrectable %0d, scrub %0d and %0d", vif.cycle,
               where, total[0], total[1], seen_total[ClientScrub][0], seen_total[ClientScrub][1]);

      // Compare the registers with the model, away from a report
      while (vif.cycle < last_event + 4) @(negedge vif.clk);
      if (vif.ecc_count !== {16'(total[1]), 16'(total[0])}) begin
        fail($sformatf("%s: ECC_COUNT %08x, expected corrected %0d uncorrectable %0d", where,
                       vif.ecc_count, total[0], total[1]));
      end
      for (int k = 0; k < 2; k++) begin
        logic [31:0] register = k ? vif.ecc_uncorr_rec : vif.ecc_corr_rec;
        logic [31:0] expected = {record_valid[k], 16'd0, 3'(record_client[k]), 1'b0,
                                 11'(record_addr[k])};
        if (register[31] !== record_valid[k] || (record_valid[k] && register !== expected)) begin
          fail($sformatf("%s: record %0d (0 ECC_CORR_REC, 1 ECC_UNCORR_REC) %08x, expected %08x",
                         where, k, register, expected));
        end
      end

      // Clear both interrupt bits, which starts new records
      @(negedge vif.clk);
      vif.irq_clear <= 2'b11;
      @(negedge vif.clk);
      vif.irq_clear <= 2'b00;
      record_due = '{default: longint'(64'h7FFF_FFFF_FFFF_FFFF)};
    endtask

    task set_scrub(input int interval);
      @(negedge vif.clk);
      vif.ecc_ctrl.scrub_interval <= 12'(interval);
      scrub_interval  = interval;
      scrub_last_addr = -1;
    endtask

    // Two sweeps at a short interval with no other traffic: every double error is read two or
    // three times, every single error once and repaired
    task scrub_sweeps();
      int before_corr[RamWords];
      int before_uncorr[RamWords];
      int kind[RamWords];
      int interval = 2;
      int old = scrub_interval;
      int doubles = 0;
      int singles = 0;
      for (int addr = 0; addr < RamWords; addr++) begin
        kind[addr] = fault_kind[addr];
        before_corr[addr] = seen_corr[ClientScrub][addr];
        before_uncorr[addr] = seen_uncorr[ClientScrub][addr];
      end
      set_scrub(interval);
      $display("[%0d] two scrub sweeps at interval %0d", vif.cycle, interval);
      repeat (old + 2 * RamWords * interval + 100) @(negedge vif.clk);
      set_scrub(0);
      repeat (20) @(negedge vif.clk);
      for (int addr = 0; addr < RamWords; addr++) begin
        int corr = seen_corr[ClientScrub][addr] - before_corr[addr];
        int uncorr = seen_uncorr[ClientScrub][addr] - before_uncorr[addr];
        if (kind[addr] == FaultDouble && (uncorr < 2 || uncorr > 3 || corr != 0))
          fail($sformatf("sweeps read double error word %0d %0d times", addr, uncorr));
        if (kind[addr] == FaultSingle && (corr != 1 || uncorr != 0 || fault_kind[addr] != FaultNone))
          fail($sformatf("sweeps corrected single error word %0d %0d times", addr, corr));
        if (kind[addr] == FaultNone && corr + uncorr != 0)
          fail($sformatf("sweeps reported clean word %0d", addr));
        doubles += kind[addr] == FaultDouble;
        singles += kind[addr] == FaultSingle;
      end
      $display("[%0d] sweeps repaired %0d single errors and found %0d double errors", vif.cycle,
               singles, doubles);
    endtask

    // Read every word of the message RAM through output transfers
    task ram_sweep();
      int doubles = 0;
      int uncorr_before = seen_total[ClientHost][1];
      int corr_before = seen_total[ClientHost][0];
      bit accepted;
      foreach (fault_kind[addr]) doubles += fault_kind[addr] == FaultDouble;
      $display("[%0d] read every header word", vif.cycle);
      for (int b = 0; b < 128; b++) mix_output(b, 1'b1, 1'b0);

      // Disable every buffer, then cover the data section with 24 buffers of 64 words
      $display("[%0d] read every data word", vif.cycle);
      vif.poc.state <= POC_CONFIG;
      for (int b = 0; b < 128; b++) begin
        if (m_cfg[b][CfgEnable]) begin
          host_input(b, 1'b1, 1'b0, 1'b0, m_cfg[b] & ~(32'h1 << CfgEnable), m_ptr[b], accepted);
          if (!accepted) fail($sformatf("disabling buffer %0d refused", b));
          wait_input_idle();
        end
      end
      for (int b = 0; b < (RamWords - DataBase) / 64; b++) begin
        host_input(b, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 1000 + b), make_ptr(
                   DataBase + 64 * b, 127), accepted);
        if (!accepted) fail($sformatf("configuration of sweep buffer %0d refused", b));
        wait_input_idle();
      end
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      for (int b = 0; b < (RamWords - DataBase) / 64; b++) mix_output(b, 1'b0, 1'b1);
      if (seen_total[ClientHost][1] - uncorr_before != doubles ||
          seen_total[ClientHost][0] != corr_before) begin
        fail($sformatf("sweep: %0d uncorrectable and %0d corrected reads, %0d double errors held",
                       seen_total[ClientHost][1] - uncorr_before,
                       seen_total[ClientHost][0] - corr_before, doubles));
      end
      $display("[%0d] every word read as the model holds it, %0d with a double error", vif.cycle,
               doubles);
    endtask

    task test_ecc_random(input int ops);
      int rounds;
      int n_tx;
      int n_rx;
      int n_fifo;
      bit used[128];
      string outcomes[] = '{
          "plant single data word",
          "plant double data word",
          "plant double header word 0",
          "plant double header word 1",
          "fetch of an uncorrectable word",
          "match refused by word 1",
          "commit dropped by word 1",
          "FIFO commit, skip",
          "FIFO commit, skip with the FIFO full",
          "FIFO commit, two skips",
          "repair of a FIFO buffer skipped by a dropped frame",
          "output with ecc_error",
          "pop with ecc_error",
          "data write refused by word 1"
      };
      if (!$value$plusargs("scrub=%d", scrub_interval)) scrub_interval = 40;
      if (!$value$plusargs("seed=%d", mix_seed)) mix_seed = 1;
      rounds = (ops + OpsPerRound - 1) / OpsPerRound;
      foreach (fault_kind[addr]) begin
        fault_kind[addr] = FaultNone;
        cleared_kind[addr] = FaultNone;
        cleared_at[addr] = -1000;
      end
      for (int k = 0; k < 2; k++) record_due[k] = longint'(64'h7FFF_FFFF_FFFF_FFFF);
      fork
        mix_monitor();
      join_none
      configure_start();

      // The initialization leaves every word 0 with good check bits
      foreach (m_ram[addr]) m_ram[addr] = known('0);
      for (int b = 0; b < 128; b++) begin
        m_rx_header[b] = known('0);
        m_status[b] = known('0);
      end
      n_tx = $urandom_range(6, 12);
      n_rx = $urandom_range(6, 12);
      n_fifo = $urandom_range(3, 5);
      tx_slot_max = 6;
      configure_random(n_tx, n_rx, n_fifo, tx_slot_max, 8);
      foreach (used[b]) used[b] = 1'b0;
      foreach (tx_buffers[k]) used[tx_buffers[k]] = 1'b1;
      foreach (rx_buffers[k]) used[rx_buffers[k]] = 1'b1;
      foreach (fifo_buffers[k]) used[fifo_buffers[k]] = 1'b1;
      mix_scratch = 0;
      while (used[mix_scratch]) mix_scratch++;
      $display("[%0d] FIFO ring %p, scratch buffer %0d, free data words from %0d, scrub interval %0d",
               vif.cycle, ring, mix_scratch, next_pointer, scrub_interval);
      set_scrub(scrub_interval);

      for (int round = 0; round < rounds; round++) begin
        mix_stop = 1'b0;
        $display("[%0d] round %0d: %0d inputs, %0d outputs, %0d commits, %0d frames, %0d single and %0d double errors planted",
                 vif.cycle, round, inputs_done, outputs_checked, frames_committed, frames_sent,
                 plants_single, plants_double);
        fork
          begin
            mix_host(OpsPerRound);
            mix_stop = 1'b1;
          end
          mix_media();
          while (!mix_stop) begin
            mix_commit();
            repeat ($urandom_range(0, 60)) @(negedge vif.clk);
          end
        join
        mix_quiet($sformatf("round %0d", round));
      end

      // Drain the FIFO, sweep with the scrub, then read every word
      while (fifo_q.size() > 0) mix_pop();
      mix_pop();
      mix_quiet("after the FIFO drain");
      scrub_sweeps();
      ram_sweep();
      mix_quiet("after the sweep");
      foreach (mix_counts[what]) $display("  %0d %s", mix_counts[what], what);
      $display("%0d single and %0d double errors planted, %0d over an earlier error",
               plants_single, plants_double, writes_over_faults);
      foreach (outcomes[k]) begin
        if (!mix_counts.exists(outcomes[k])) fail({"the traffic never reached: ", outcomes[k]});
      end
    endtask

// Slot-level reference model

`timescale 1ns / 1ps

package stg_dv_model_pkg;
  import stg_dv_pkg::*;

  // One committed transmit buffer content
  class stg_dv_content;
    int seq;
    int length;
    byte unsigned payload[$];
    realtime issued_ns;
    realtime done_ns;
    int frames;
  endclass

  // What the wire monitor saw of one frame on one channel
  typedef struct {
    bit found;
    realtime start_ns;
    bit good;
    logic [39:0] header;
    byte unsigned payload[$];
  } wire_view_t;

  // Expected frame of one sender on one channel
  typedef struct {
    bit sent;
    int sender;
    int buffer;
    header_t header;
  } frame_plan_t;

  // Status a test expects on one channel instead of the plan
  typedef struct {
    bit enabled;
    chan_status_t status;
    bit syntax_any;
    bit content_any;
  } chan_expect_t;

  class stg_dv_slot_model;
    node_cfg_t cfg[$];
    buffer_t buffers[int][$];
    stg_dv_content history[int][$];
    bit normal[int];
    int frames_checked;
    int frames_null;

    // Cycle of the frame that the last read of each buffer returned
    int last_read_cycle[int];
    int words_checked;
    int length_seen[128];
    int channel_seen[2];
    int errors;
    string name;

    // In noise mode a lost channel counts as rejected rather than as an error
    bit lenient;
    bit injected[2];
    int accepted;
    int rejected;
    int injected_rejected;
    chan_expect_t expect_chan[2];

    // A channel whose status the test cannot predict, near the edge of a line fault
    bit dont_care[2];

    function new(string name);
      this.name = name;
      frames_checked = 0;
      frames_null = 0;
      words_checked = 0;
      errors = 0;
      foreach (length_seen[i]) length_seen[i] = 0;
      channel_seen[0] = 0;
      channel_seen[1] = 0;
      lenient = 1'b0;
      injected = '{1'b0, 1'b0};
      accepted = 0;
      rejected = 0;
      injected_rejected = 0;
      expect_chan[0].enabled = 1'b0;
      expect_chan[1].enabled = 1'b0;
      dont_care = '{1'b0, 1'b0};
    endfunction

    function automatic void add_node(node_cfg_t c);
      cfg.push_back(c);
      normal[cfg.size()-1] = 1'b1;
    endfunction

    function automatic void add_buffer(int node, buffer_t b);
      buffers[node].push_back(b);
    endfunction

    function automatic int key(int node, int number);
      return node * 128 + number;
    endfunction

    function automatic bit find_buffer(int node, int number, output buffer_t b);
      if (!buffers.exists(node)) return 1'b0;
      foreach (buffers[node][i]) begin
        if (buffers[node][i].number == number) begin
          b = buffers[node][i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit buffer_matches(buffer_t b, int slot, int cycle);
      int mask;
      mask = (1 << b.repetition) - 1;
      return b.enable && b.slot_id == slot && (cycle & mask) == (b.cycle_base & mask);
    endfunction

    // Lowest matching transmit buffer on a channel
    function automatic int tx_buffer(int node, int slot, int cycle, int ch);
      int best;
      best = -1;
      if (!buffers.exists(node)) return -1;
      foreach (buffers[node][i]) begin
        buffer_t b;
        b = buffers[node][i];
        if (b.transmit && !b.fifo && buffer_matches(
                b, slot, cycle
            ) && (ch == 0 ? b.channel_a : b.channel_b))
          if (best < 0 || b.number < best) best = b.number;
      end
      return best;
    endfunction

    // Lowest matching receive buffer for the chosen channel
    function automatic int rx_buffer(int node, int slot, int cycle, int ch);
      int best;
      best = -1;
      if (!buffers.exists(node)) return -1;
      foreach (buffers[node][i]) begin
        buffer_t b;
        b = buffers[node][i];
        if (!b.transmit && !b.fifo && buffer_matches(
                b, slot, cycle
            ) && (ch == 0 ? b.channel_a : b.channel_b))
          if (best < 0 || b.number < best) best = b.number;
      end
      return best;
    endfunction

    // Record a content committed by an input transfer
    function automatic stg_dv_content commit(int node, int number, byte unsigned payload[$],
                                             int length, realtime issued_ns, realtime done_ns);
      stg_dv_content c;
      c = new();
      c.seq = history[key(node, number)].size();
      c.length = length;
      c.payload = payload;
      c.issued_ns = issued_ns;
      c.done_ns = done_ns;
      c.frames = 0;
      history[key(node, number)].push_back(c);
      return c;
    endfunction

    function automatic int next_seq(int node, int number);
      return history.exists(key(node, number)) ? history[key(node, number)].size() : 0;
    endfunction

    // Plan the frame a node sends on a channel in a static slot during normal operation
    function automatic frame_plan_t plan(int sender, int slot, int cycle, int ch);
      frame_plan_t p;
      node_cfg_t c;
      buffer_t b;
      c = cfg[sender];
      p.sent = 1'b0;
      p.sender = sender;
      p.buffer = tx_buffer(sender, slot, cycle, ch);
      p.header.sync = c.sync_node && slot == c.key_slot;
      p.header.startup = c.coldstart && slot == c.key_slot;
      p.header.membership = membership_flag(sender, cycle);
      p.header.slot_id = slot;
      p.header.cycle = cycle;
      p.header.node_id = c.node_id;
      p.header.null_frame = 1'b0;
      p.header.length = 0;
      if (!normal[sender]) return p;
      if (p.buffer >= 0) begin
        void'(find_buffer(sender, p.buffer, b));
        p.sent = 1'b1;
        p.header.length = b.length;
      end else if ((c.sync_node || c.coldstart) && slot == c.key_slot &&
                   ((c.channels >> ch) & 1)) begin
        p.sent = 1'b1;
        p.header.null_frame = 1'b1;
      end
      return p;
    endfunction

    // Membership flag and vector a sender carries. Membership is not built, so no frame carries
    // a vector. Its prediction from the received sets belongs here.
    function automatic bit membership_flag(int sender, int cycle);
      return 1'b0;
    endfunction

    // Find the sender of a slot, the node that plans a frame on either channel
    function automatic int sender_of(int receiver, int slot, int cycle);
      for (int n = 0; n < cfg.size(); n++) begin
        frame_plan_t a;
        frame_plan_t b;
        if (n == receiver) continue;
        a = plan(n, slot, cycle, 0);
        b = plan(n, slot, cycle, 1);
        if (a.sent || b.sent) return n;
      end
      return -1;
    endfunction

    function automatic void report(string msg);
      errors++;
      $display("%t %s: ERROR %s", $realtime, name, msg);
    endfunction

    // Check one receive buffer read back by a receiving host against the prediction
    function automatic void check_receive(int receiver, int number, int cycle,
                                          logic [31:0] words[4], logic [31:0] data[$],
                                          wire_view_t seen[2], realtime max_lookahead_ns);
      buffer_t b;
      frame_plan_t p[2];
      int sender;
      int chosen;
      rx_header_t h;
      slot_status_t s;
      string where;
      stg_dv_content candidates[$];
      logic [31:0] expect_words[$];
      int copy_words;
      int matched;
      int allowed_matches;
      realtime lock_earliest;

      if (!find_buffer(receiver, number, b)) begin
        report($sformatf("node %0d buffer %0d is not configured in the model", receiver, number));
        return;
      end
      where =
          $sformatf("node %0d buffer %0d slot %0d cycle %0d", receiver, number, b.slot_id, cycle);
      if (words[0] !== buf_cfg_word(b))
        report($sformatf("%s: word 0 reads %08h, configured %08h", where, words[0], buf_cfg_word(b)
               ));
      if (words[1] !== buf_ptr_word(b))
        report($sformatf("%s: word 1 reads %08h, configured %08h", where, words[1], buf_ptr_word(b)
               ));

      sender = sender_of(receiver, b.slot_id, cycle);
      if (sender < 0) begin
        report($sformatf("%s: no sender planned, the test configuration is wrong", where));
        return;
      end
      p[0]   = plan(sender, b.slot_id, cycle, 0);
      p[1]   = plan(sender, b.slot_id, cycle, 1);
      chosen = p[0].sent ? 0 : 1;
      if (rx_buffer(receiver, b.slot_id, cycle, chosen) != number) begin
        report($sformatf(
               "%s: the buffer does not take this slot, the test configuration is wrong", where));
        return;
      end

      // Slot status word, per channel from the plan or the test's expectation
      s = decode_slot_status(words[3]);
      chosen = -1;
      for (int ch = 0; ch < 2; ch++) begin
        chan_status_t e;
        chan_status_t got;
        e.valid_frame = p[ch].sent;
        e.syntax_err = 1'b0;
        e.content_err = 1'b0;
        e.boundary_err = 1'b0;
        e.tx_conflict = 1'b0;
        e.activity = p[ch].sent;
        got = s.chan[ch];
        if (expect_chan[ch].enabled) begin
          e = expect_chan[ch].status;
          if (expect_chan[ch].syntax_any) got.syntax_err = e.syntax_err;
          if (expect_chan[ch].content_any) got.content_err = e.content_err;
        end
        if (dont_care[ch]) begin
          e.valid_frame = got.valid_frame;
        end else if (lenient) begin
          if (injected[ch]) begin
            if (got.valid_frame)
              report($sformatf("%s: corrupted frame on channel %s accepted", where, ch ? "B" : "A"
                     ));
            else injected_rejected++;
          end else if (p[ch].sent) begin
            if (got.valid_frame) begin
              accepted++;
            end else begin
              rejected++;
              $display("%t %s: %s: frame on channel %s rejected, status %s", $realtime, name,
                       where, ch ? "B" : "A", chan_status_str(got));
            end
          end else if (got.valid_frame) begin
            report($sformatf(
                   "%s: valid frame on channel %s where none was sent", where, ch ? "B" : "A"));
          end
          e.valid_frame = got.valid_frame;
          if (got.valid_frame && (got.syntax_err || got.content_err || got.boundary_err))
            report($sformatf(
                   "%s: channel %s valid with error flags %s",
                   where,
                   ch ? "B" : "A",
                   chan_status_str(
                       got
                   )
                   ));
        end else if (got != e) begin
          report($sformatf(
                 "%s: channel %s status %s, expected %s",
                 where,
                 ch ? "B" : "A",
                 chan_status_str(
                     s.chan[ch]
                 ),
                 chan_status_str(
                     e
                 )
                 ));
        end
        if (chosen < 0 && e.valid_frame) chosen = ch;
      end

      // Without a valid frame only the status word is written
      if (chosen < 0) begin
        if (s.cycle != cycle)
          report($sformatf("%s: status cycle %0d, expected %0d", where, s.cycle, cycle));
        return;
      end
      if (s.channel != chosen)
        report($sformatf("%s: status names channel %0d, expected %0d", where, s.channel, chosen));
      if (s.cycle != cycle)
        report($sformatf("%s: status cycle %0d, expected %0d", where, s.cycle, cycle));
      if (s.null_frame != p[chosen].header.null_frame)
        report($sformatf(
               "%s: status null flag %0d, expected %0d",
               where,
               s.null_frame,
               p[chosen].header.null_frame
               ));
      if (s.membership != p[chosen].header.membership)
        report($sformatf(
               "%s: status membership flag %0d, expected %0d",
               where,
               s.membership,
               p[chosen].header.membership
               ));
      if (s.tx_pending)
        report($sformatf("%s: status of a receive buffer shows transmit pending", where));
      if (p[chosen].header.null_frame) begin
        frames_null++;
        return;
      end
      // The status word carries the new-data bit as it stood before this read cleared it
      if (s.new_data != !(last_read_cycle.exists(key(receiver, number)) &&
                          last_read_cycle[key(receiver, number)] == cycle))
        report($sformatf(
               "%s: new-data bit %0d in the status word %08h, expected %0d",
               where,
               s.new_data,
               words[3],
               !s.new_data
               ));
      last_read_cycle[key(receiver, number)] = cycle;
      if (s.length_mismatch != (p[chosen].header.length != b.length))
        report($sformatf(
               "%s: length mismatch flag %0d, frame length %0d, buffer length %0d",
               where,
               s.length_mismatch,
               p[chosen].header.length,
               b.length
               ));

      // Received header word
      h = decode_rx_header(words[2]);
      if (h.slot_id != b.slot_id || h.cycle != cycle || h.length != p[chosen].header.length ||
          h.node_id != p[chosen].header.node_id || h.sync != p[chosen].header.sync ||
          h.startup != p[chosen].header.startup)
        report({
               $sformatf(
                   "%s: header slot %0d cycle %0d length %0d node %0d sync %0d startup %0d",
                   where,
                   h.slot_id,
                   h.cycle,
                   h.length,
                   h.node_id,
                   h.sync,
                   h.startup
               ),
               $sformatf(
                   ", expected %0d %0d %0d %0d %0d %0d",
                   b.slot_id,
                   cycle,
                   p[chosen].header.length,
                   p[chosen].header.node_id,
                   p[chosen].header.sync,
                   p[chosen].header.startup
               )
               });

      // Payload against the wire and against the committed contents
      copy_words = (p[chosen].header.length + 1) / 2;
      if ((b.length + 1) / 2 < copy_words) copy_words = (b.length + 1) / 2;
      if (data.size() < copy_words) begin
        report($sformatf(
               "%s: only %0d data words read, %0d expected", where, data.size(), copy_words));
        return;
      end
      if (!seen[chosen].found) begin
        report(
            $sformatf(
            "%s: no frame of this slot and cycle was seen on channel %s", where, chosen ? "B" : "A"
            ));
        return;
      end
      pack_words(seen[chosen].payload, expect_words);
      for (int i = 0; i < copy_words; i++) begin
        if (i >= expect_words.size() || data[i] !== expect_words[i]) begin
          report($sformatf(
                 "%s: data word %0d reads %08h, the wire carried %08h",
                 where,
                 i,
                 data[i],
                 i < expect_words.size() ? expect_words[i] : 32'hx
                 ));
          break;
        end
      end

      // Exactly one committed content must match, and it must be one the lock could have taken
      candidates = history[key(sender, p[chosen].buffer)];
      lock_earliest = seen[chosen].start_ns - max_lookahead_ns;
      matched = 0;
      allowed_matches = 0;
      foreach (candidates[k]) begin
        bit same;
        bit allowed;
        pack_words(candidates[k].payload, expect_words);
        same = 1'b1;
        for (int i = 0; i < copy_words; i++) begin
          logic [31:0] want;
          want = i < expect_words.size() ? expect_words[i] : 32'h0;
          if (data[i] !== want) begin
            same = 1'b0;
            break;
          end
        end
        allowed = candidates[k].issued_ns < seen[chosen].start_ns;
        for (int m = k + 1; m < candidates.size(); m++)
        if (candidates[m].done_ns < lock_earliest) allowed = 1'b0;
        if (same) begin
          matched++;
          if (allowed) begin
            allowed_matches++;
            candidates[k].frames++;
          end
        end
      end
      if (allowed_matches == 0)
        report($sformatf(
               "%s: payload equals %s committed content of node %0d buffer %0d",
               where,
               matched ? "only a stale or future" : "no",
               sender,
               p[chosen].buffer
               ));

      frames_checked++;
      words_checked += copy_words;
      length_seen[p[chosen].header.length]++;
      channel_seen[chosen]++;
    endfunction
  endclass

endpackage

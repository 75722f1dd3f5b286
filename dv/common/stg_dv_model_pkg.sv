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
    bit poisoned;
  } frame_plan_t;

  // Status a test expects on one channel instead of the plan
  typedef struct {
    bit enabled;
    chan_status_t status;
    bit syntax_any;
    bit content_any;
  } chan_expect_t;

  // Outcome of one message RAM read
  typedef enum int {
    EccClean,
    EccCorrected,
    EccUncorrectable
  } ecc_outcome_e;

  // Reader of a message RAM word, numbered as in the error records
  typedef enum int {
    EccFetch = 0,
    EccHeader = 1,
    EccHost = 2,
    EccCommit = 3,
    EccScrub = 4
  } ecc_client_e;

  // Transmission of one buffer on one channel as the message RAM lets it go
  typedef enum int {
    TxClean,
    TxSilent,
    TxPoisoned
  } ecc_tx_e;

  // Check bit rows of the (39,32) code, c0 first
  localparam logic [31:0] EccRowMask[7] = '{
      32'h00001FFF,
      32'h007FE00F,
      32'h1F81E0F0,
      32'h638E2311,
      32'hACB24D22,
      32'hD5549644,
      32'hFA691888
  };

  function automatic logic [6:0] ecc_check_bits(logic [31:0] data);
    logic [6:0] c;
    for (int i = 0; i < 7; i++) c[i] = ^(data & EccRowMask[i]);
    return c;
  endfunction

  // Check bits that data bit j enters
  function automatic logic [6:0] ecc_column(int j);
    logic [6:0] c;
    for (int i = 0; i < 7; i++) c[i] = EccRowMask[i][j];
    return c;
  endfunction

  // Decode one stored code word: clean, one bit corrected, or uncorrectable with the data as read
  function automatic ecc_outcome_e ecc_decode(logic [31:0] data, logic [6:0] check,
                                              output logic [31:0] fixed);
    logic [6:0] syndrome;
    fixed = data;
    syndrome = check ^ ecc_check_bits(data);
    if (syndrome == 0) return EccClean;
    if ($countones(syndrome) == 1) return EccCorrected;
    for (int j = 0; j < 32; j++) begin
      if (syndrome == ecc_column(j)) begin
        fixed[j] = !fixed[j];
        return EccCorrected;
      end
    end
    return EccUncorrectable;
  endfunction

  // Error record register, ECC_CORR_REC or ECC_UNCORR_REC
  typedef struct {
    bit valid;
    int addr;
    int client;
  } ecc_record_t;

  // Message RAM of one node with its check code, injection and error reporting. Reads whose
  // number the specification leaves open (a second channel reading a word that the first one
  // corrected, a second header read of a buffer sent on both channels) raise only the upper
  // count, so each count is predicted as a range.
  class stg_dv_ecc_model;
    string name;
    int errors;

    // Stored code words. A word the model never saw written holds 0 from the initialization, and
    // a word written with content the model does not follow is clean with unknown data.
    logic [31:0] stored_data[int];
    logic [6:0] stored_check[int];
    bit unknown[int];

    // Buffer configuration as last written by the host
    buffer_t buffer_cfg[int];

    // ECC_INJECT
    bit armed;
    int inject_addr;
    int inject_a;
    int inject_b;
    bit inject_double;
    int injections;

    // ECC_COUNT as a range, IRQ_STATUS[22:21] and the records
    int corrected_lo;
    int corrected_hi;
    int uncorrectable_lo;
    int uncorrectable_hi;
    bit irq_corrected;
    bit irq_uncorrectable;
    ecc_record_t corr_rec;
    ecc_record_t uncorr_rec;

    // IBF_STATUS[16] and OBF_STATUS[16]
    bit ibf_error;
    bit obf_error;

    // Reads seen, by client and outcome
    int reads[5][3];

    // Receive FIFO: the members in ascending number, the index of the last one filled or skipped
    // (-1 when the next frame goes to the lowest member), the members that hold a frame, oldest
    // first, and the new-data bit of every member. A member holds a frame exactly while its
    // new-data bit is set, and FIFO_STATUS[7:0] counts these members.
    int fifo_members[$];
    int fifo_last;
    int fifo_frames[$];
    bit fifo_new_data[int];
    bit fifo_overflow;
    int fifo_skips;
    int fifo_drops;
    int fifo_removed;
    int fifo_emptied;

    function new(string name);
      this.name = name;
      errors = 0;
      injections = 0;
      init();
    endfunction

    function automatic void report(string msg);
      errors++;
      $display("%t %s: ERROR %s", $realtime, name, msg);
    endfunction

    // State after a reset of rst_n_i and the initialization that follows it
    function automatic void init();
      int none[$];
      stored_data.delete();
      stored_check.delete();
      unknown.delete();
      buffer_cfg.delete();
      armed = 1'b0;
      inject_addr = 0;
      inject_a = 0;
      inject_b = 0;
      inject_double = 1'b0;
      corrected_lo = 0;
      corrected_hi = 0;
      uncorrectable_lo = 0;
      uncorrectable_hi = 0;
      irq_corrected = 1'b0;
      irq_uncorrectable = 1'b0;
      corr_rec = '{valid: 1'b0, addr: 0, client: 0};
      uncorr_rec = '{valid: 1'b0, addr: 0, client: 0};
      ibf_error = 1'b0;
      obf_error = 1'b0;
      foreach (reads[i, j]) reads[i][j] = 0;
      fifo_reset(none);
      fifo_overflow = 1'b0;
      fifo_skips = 0;
      fifo_drops = 0;
      fifo_removed = 0;
      fifo_emptied = 0;
    endfunction

    // A configuration write that changes the members empties the FIFO and clears the new-data
    // bits of the members
    function automatic void fifo_reset(int members[$]);
      fifo_members = members;
      fifo_members.sort();
      fifo_last = -1;
      fifo_frames = {};
      fifo_new_data.delete();
    endfunction

    function automatic bit fifo_member(buffer_t b);
      return b.enable && b.fifo && !b.transmit;
    endfunction

    function automatic bit fifo_holds(int number);
      return fifo_new_data.exists(number) && fifo_new_data[number];
    endfunction

    // FIFO_STATUS[7:0], the members whose new-data bit is set
    function automatic int fifo_count();
      int count;
      count = 0;
      foreach (fifo_members[i]) if (fifo_holds(fifo_members[i])) count++;
      if (count != fifo_frames.size())
        report($sformatf("FIFO model: %0d members hold a frame, %0d frames listed", count,
                         fifo_frames.size()));
      return count;
    endfunction

    function automatic logic [31:0] fifo_status_word();
      return 32'(fifo_count()) | (32'(fifo_overflow) << 8);
    endfunction

    // A data read or a configuration write of a member that holds a frame takes the frame out,
    // so a pop passes that member by. Returns 1 when a frame was taken out.
    function automatic bit fifo_remove(int number);
      int index[$];
      if (!fifo_holds(number)) return 1'b0;
      fifo_new_data[number] = 1'b0;
      index = fifo_frames.find_first_index(x) with (x == number);
      if (index.size() == 0) report($sformatf("FIFO model: buffer %0d holds no listed frame", number));
      else fifo_frames.delete(index[0]);
      fifo_removed++;
      return 1'b1;
    endfunction

    // Configuration write through IBF_CMD: a change of the members empties the FIFO, and a write
    // that keeps them takes out the frame the buffer holds
    function automatic void fifo_configure(buffer_t b);
      int members[$];
      bit was;
      was = b.number inside {fifo_members};
      if (was == fifo_member(b)) begin
        void'(fifo_remove(b.number));
        return;
      end
      foreach (fifo_members[i]) if (fifo_members[i] != b.number) members.push_back(fifo_members[i]);
      if (fifo_member(b)) members.push_back(b.number);
      fifo_reset(members);
      fifo_emptied++;
    endfunction

    // FIFO commit of a delivered frame. The commit starts after the last buffer filled or
    // skipped. Each buffer in turn has the full test, then its word 1 is read, and a buffer whose
    // word 1 is uncorrectable is skipped for the one after it, at most twice. A skipped buffer
    // becomes the last one, also when the frame is then dropped. Returns the buffer that took the
    // frame, -1 when the FIFO was full, or -2 when the frame was dropped at a second bad buffer.
    // The full test is made under the buffer's lock, so call fifo_pop and fifo_commit in the
    // order in which they take it: a pop that holds the lock when the commit asks for it comes
    // first and leaves its buffer free.
    function automatic int fifo_commit(byte unsigned payload[$]);
      int index;
      int tries;
      if (fifo_members.size() == 0) return -1;
      tries = fifo_members.size() < 2 ? fifo_members.size() : 2;
      index = (fifo_last + 1) % fifo_members.size();
      for (int attempt = 0; attempt < tries; attempt++) begin
        int number;
        number = fifo_members[index];
        if (fifo_holds(number)) begin
          fifo_overflow = 1'b1;
          fifo_drops++;
          return -1;
        end
        if (commit(number, payload, 1'b1)) begin
          fifo_skips++;
          fifo_last = index;
          index = (index + 1) % fifo_members.size();
          continue;
        end
        fifo_new_data[number] = 1'b1;
        fifo_frames.push_back(number);
        fifo_last = index;
        return number;
      end
      return -2;
    endfunction

    // FIFO pop of the oldest frame, its four header words and its data. Whether the pop reads
    // word 1 of the skipped buffers it passes over is left open. Returns the buffer, or -1 when
    // the FIFO is empty.
    function automatic int fifo_pop(output bit error_seen, output logic [31:0] header[4],
                                    output logic [31:0] data[$], output bit header_known[4],
                                    output bit data_known[$]);
      int number;
      error_seen = 1'b0;
      data = {};
      data_known = {};
      foreach (header[i]) header[i] = 'x;
      foreach (header_known[i]) header_known[i] = 1'b0;
      if (fifo_frames.size() == 0) return -1;
      number = fifo_frames.pop_front();
      fifo_new_data[number] = 1'b0;
      foreach (fifo_members[i]) begin
        logic [31:0] value;
        if (peek(4 * fifo_members[i] + 1, value) == EccUncorrectable) maybe_read(4 * fifo_members[i] + 1);
      end
      error_seen = output_transfer(number, 1'b1, 1'b1, header, data, header_known, data_known);
      return number;
    endfunction

    // W1C write of FIFO_STATUS[8]
    function automatic void fifo_clear_overflow();
      fifo_overflow = 1'b0;
    endfunction


    // ECC_INJECT write: 1 when it answers SLVERR and changes nothing
    function automatic bit inject_refused(int bit_a, int bit_b, bit double_flip);
      return bit_a > 38 || (double_flip && (bit_b > 38 || bit_b == bit_a));
    endfunction

    function automatic bit write_inject(int addr, int bit_a, int bit_b, bit double_flip, bit arm);
      if (inject_refused(bit_a, bit_b, double_flip)) return 1'b1;
      armed = arm;
      inject_addr = addr;
      inject_a = bit_a;
      inject_b = bit_b;
      inject_double = double_flip;
      return 1'b0;
    endfunction

    function automatic logic [31:0] inject_word();
      return {armed, inject_double, 6'(inject_b), 2'b0, 6'(inject_a), 5'b0, 11'(inject_addr)};
    endfunction

    // Store one word, encoded, with the armed injection applied when it names this address
    function automatic void write(int addr, logic [31:0] value, bit known = 1'b1);
      logic [38:0] code;
      code = {ecc_check_bits(known ? value : 32'h0), known ? value : 32'h0};
      if (armed && addr == inject_addr) begin
        code[inject_a] = !code[inject_a];
        if (inject_double) code[inject_b] = !code[inject_b];
        armed = 1'b0;
        injections++;
      end
      stored_data[addr] = code[31:0];
      stored_check[addr] = code[38:32];
      if (known) unknown.delete(addr);
      else unknown[addr] = 1'b1;
    endfunction

    // The model follows the content of a word that the host wrote or a commit filled with a
    // frame it predicted. A 2-state simulator turns 'x into 0, so this flag is kept apart.
    function automatic bit known(int addr);
      return !unknown.exists(addr);
    endfunction

    // Outcome of a read without reading
    function automatic ecc_outcome_e peek(int addr, output logic [31:0] value);
      logic [31:0] data;
      logic [6:0] check;
      ecc_outcome_e outcome;
      data = stored_data.exists(addr) ? stored_data[addr] : 32'h0;
      check = stored_check.exists(addr) ? stored_check[addr] : 7'h0;
      outcome = ecc_decode(data, check, value);
      if (unknown.exists(addr) && outcome != EccUncorrectable) value = 'x;
      return outcome;
    endfunction

    function automatic bit has_error(int addr);
      logic [31:0] value;
      return peek(addr, value) != EccClean;
    endfunction

    // Count one read that surely happens, set the interrupt bit and take the record when the bit
    // was clear
    function automatic void count(ecc_outcome_e outcome, int addr, ecc_client_e client);
      reads[int'(client)][int'(outcome)]++;
      if (outcome == EccCorrected) begin
        if (corrected_lo < 65535) corrected_lo++;
        if (corrected_hi < 65535) corrected_hi++;
        if (!irq_corrected) corr_rec = '{valid: 1'b1, addr: addr, client: int'(client)};
        irq_corrected = 1'b1;
      end else if (outcome == EccUncorrectable) begin
        if (uncorrectable_lo < 65535) uncorrectable_lo++;
        if (uncorrectable_hi < 65535) uncorrectable_hi++;
        if (!irq_uncorrectable) uncorr_rec = '{valid: 1'b1, addr: addr, client: int'(client)};
        irq_uncorrectable = 1'b1;
      end
    endfunction

    // Read one word: count it, and write a corrected word back, which is a write for ECC_INJECT
    function automatic ecc_outcome_e read(int addr, ecc_client_e client, output logic [31:0] value);
      ecc_outcome_e outcome;
      outcome = peek(addr, value);
      count(outcome, addr, client);
      if (outcome == EccCorrected) write(addr, value, !unknown.exists(addr));
      return outcome;
    endfunction

    // A read the specification allows but does not require. It can only raise the upper count,
    // because an error it finds was found by a read before it.
    function automatic void maybe_read(int addr);
      logic [31:0] value;
      ecc_outcome_e outcome;
      outcome = peek(addr, value);
      if (outcome == EccCorrected && corrected_hi < 65535) corrected_hi++;
      if (outcome == EccUncorrectable && uncorrectable_hi < 65535) uncorrectable_hi++;
    endfunction

    // Host writes to ECC_COUNT and IRQ_STATUS
    function automatic void clear_counts(logic [3:0] strobe);
      if (strobe[0] || strobe[1]) begin
        corrected_lo = 0;
        corrected_hi = 0;
      end
      if (strobe[2] || strobe[3]) begin
        uncorrectable_lo = 0;
        uncorrectable_hi = 0;
      end
    endfunction

    function automatic void clear_irq(logic [31:0] mask);
      if (mask[21]) begin
        irq_corrected = 1'b0;
        corr_rec.valid = 1'b0;
      end
      if (mask[22]) begin
        irq_uncorrectable = 1'b0;
        uncorr_rec.valid = 1'b0;
      end
    endfunction

    function automatic int words_of(buffer_t b);
      return (b.length + 1) / 2;
    endfunction

    // Input transfer through IBF_CMD. A configuration write stores words 0 to 3 from the command
    // without reading them and acts on the FIFO. A data write alone reads word 1 first and writes
    // nothing when it is uncorrectable. Returns IBF_STATUS[16]. The buffer range check may read
    // word 1 once more.
    function automatic bit input_transfer(buffer_t b, logic [31:0] data[$], bit write_cfg,
                                          bit write_data);
      buffer_t target;
      int base;
      base = 4 * b.number;
      target = b;
      if (write_cfg) begin
        write(base, buf_cfg_word(b));
        write(base + 1, buf_ptr_word(b));
        write(base + 2, 32'h0);
        write(base + 3, 32'h0);
        buffer_cfg[b.number] = b;
        fifo_configure(b);
      end else if (write_data) begin
        logic [31:0] word1;
        maybe_read(base + 1);
        if (read(base + 1, EccHost, word1) == EccUncorrectable) begin
          ibf_error = 1'b1;
          return 1'b1;
        end
        if (buffer_cfg.exists(b.number)) target = buffer_cfg[b.number];
        target.length = int'(word1[6:0]);
        target.data_ptr = int'(word1[20:10]);
      end
      if (write_data)
        for (int i = 0; i < words_of(target); i++)
          write(target.data_ptr + i, i < data.size() ? data[i] : 32'h0);
      ibf_error = 1'b0;
      return 1'b0;
    endfunction

    // Output transfer through OBF_CMD of the header words, the data or both, with the words the
    // host half then holds, each with a flag that the model knows its content. Returns
    // OBF_STATUS[16]. A data read takes its length and pointer from word 1, which it may read
    // again after a header read, and clears the new-data bit, so it takes a FIFO member's frame
    // out of the FIFO.
    function automatic bit output_transfer(int number, bit read_hdr, bit read_data,
                                           output logic [31:0] header[4],
                                           output logic [31:0] data[$],
                                           output bit header_known[4], output bit data_known[$]);
      bit error_seen;
      logic [31:0] word1;
      int base;
      base = 4 * number;
      error_seen = 1'b0;
      data = {};
      data_known = {};
      foreach (header[i]) header[i] = 'x;
      foreach (header_known[i]) header_known[i] = 1'b0;
      if (read_hdr) begin
        for (int i = 0; i < 4; i++) begin
          header_known[i] = known(base + i);
          if (read(base + i, EccHost, header[i]) == EccUncorrectable) error_seen = 1'b1;
        end
      end
      if (read_data) begin
        ecc_outcome_e outcome;
        if (read_hdr) begin
          maybe_read(base + 1);
          outcome = peek(base + 1, word1);
        end else begin
          outcome = read(base + 1, EccHost, word1);
        end
        if (outcome == EccUncorrectable)
          report($sformatf("buffer %0d: data read through an uncorrectable word 1 is not predicted",
                           number));
        void'(fifo_remove(number));
        if (buffer_cfg.exists(number) && buffer_cfg[number].enable) begin
          for (int i = 0; i < (int'(word1[6:0]) + 1) / 2; i++) begin
            logic [31:0] value;
            data_known.push_back(known(int'(word1[20:10]) + i));
            if (read(int'(word1[20:10]) + i, EccHost, value) == EccUncorrectable)
              error_seen = 1'b1;
            data.push_back(value);
          end
        end
      end
      obf_error = error_seen;
      return error_seen;
    endfunction

    // Transmission of a buffer in one slot on the channels it serves. The header read of word 1
    // comes first, once per channel lock. Then each channel's encoder reads every payload word.
    // A word that one channel corrected may be written back before or after the other channel
    // reads it.
    function automatic void transmit(int number, bit channel_a, bit channel_b, bit pending,
                                     output ecc_tx_e outcome[2]);
      logic [31:0] word1;
      bit on[2];
      bit corrected_first[int];
      on[0] = channel_a;
      on[1] = channel_b;
      outcome = '{TxSilent, TxSilent};
      if (!channel_a && !channel_b) return;
      if (read(4 * number + 1, EccHeader, word1) == EccUncorrectable) begin
        if (channel_a && channel_b) maybe_read(4 * number + 1);
        return;
      end
      if (channel_a && channel_b) maybe_read(4 * number + 1);
      for (int ch = 0; ch < 2; ch++) begin
        if (!on[ch]) continue;
        outcome[ch] = TxClean;
        for (int i = 0; i < (int'(word1[6:0]) + 1) / 2; i++) begin
          int addr;
          logic [31:0] value;
          addr = int'(word1[20:10]) + i;

          // A null frame carries zeros, and whether its encoder reads the payload is left open
          if (!pending) begin
            maybe_read(addr);
            continue;
          end
          if (corrected_first.exists(addr)) begin
            if (corrected_hi < 65535) corrected_hi++;
            continue;
          end
          case (read(addr, EccFetch, value))
            EccUncorrectable: outcome[ch] = TxPoisoned;
            EccCorrected: corrected_first[addr] = 1'b1;
            default: ;
          endcase
        end
      end
    endfunction

    // Receive commit into a buffer: word 1 first under the lock, then the frame's data words,
    // the received header and the status word, whose content the model does not follow. Returns
    // 1 when the commit writes nothing.
    function automatic bit commit(int number, byte unsigned payload[$], bit deliver);
      logic [31:0] word1;
      logic [31:0] words[$];
      if (read(4 * number + 1, EccCommit, word1) == EccUncorrectable) return 1'b1;
      if (deliver) begin
        pack_words(payload, words);
        for (int i = 0; i < (int'(word1[6:0]) + 1) / 2 && i < words.size(); i++)
          write(int'(word1[20:10]) + i, words[i]);
        write(4 * number + 2, 32'h0, 1'b0);
      end
      write(4 * number + 3, 32'h0, 1'b0);
      return 1'b0;
    endfunction

    // Scrub reads of a set of addresses
    function automatic void scrub(int addr);
      logic [31:0] value;
      void'(read(addr, EccScrub, value));
    endfunction

    // Register words as the model predicts them
    function automatic logic [31:0] record_word(ecc_record_t r);
      return {r.valid, 16'h0, 3'(r.client), 1'b0, 11'(r.addr)};
    endfunction

    // Compare the registers read by a test with the prediction
    function automatic void check_registers(string where, logic [31:0] count_word,
                                            logic [31:0] irq_status, logic [31:0] corr_word,
                                            logic [31:0] uncorr_word);
      int corrected;
      int uncorrectable;
      corrected = int'(count_word[15:0]);
      uncorrectable = int'(count_word[31:16]);
      if (corrected < corrected_lo || corrected > corrected_hi)
        report($sformatf("%s: ECC_COUNT corrected %0d, expected %0d to %0d", where, corrected,
                         corrected_lo, corrected_hi));
      if (uncorrectable < uncorrectable_lo || uncorrectable > uncorrectable_hi)
        report($sformatf("%s: ECC_COUNT uncorrectable %0d, expected %0d to %0d", where,
                         uncorrectable, uncorrectable_lo, uncorrectable_hi));
      if (irq_status[21] !== irq_corrected || irq_status[22] !== irq_uncorrectable)
        report($sformatf("%s: IRQ_STATUS[22:21] %b, expected %b%b", where, irq_status[22:21],
                         irq_uncorrectable, irq_corrected));
      check_record(where, "ECC_CORR_REC", corr_word, corr_rec);
      check_record(where, "ECC_UNCORR_REC", uncorr_word, uncorr_rec);
    endfunction

    // A record that is not valid may hold any address and client
    function automatic void check_record(string where, string reg_name, logic [31:0] value,
                                         ecc_record_t r);
      if (value[31] !== r.valid || (r.valid && value !== record_word(r)))
        report($sformatf("%s: %s %08h, expected %s", where, reg_name, value,
                         r.valid ? $sformatf("%08h (address %0d, client %0d)", record_word(r),
                                             r.addr, r.client) : "valid 0"));
    endfunction
  endclass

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

    // Transmissions that the message RAM left out or poisoned, and receptions of poisoned frames
    ecc_tx_e ecc_tx[string];
    int poisoned_checked;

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
      poisoned_checked = 0;
      members_predicted = 0;
      flags_checked = 0;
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

    function automatic string tx_key(int sender, int slot, int cycle, int ch);
      return $sformatf("%0d/%0d/%0d/%0d", sender, slot, cycle, ch);
    endfunction

    // Record how the message RAM let a slot's buffer go out, per channel
    function automatic void set_tx_outcome(int sender, int slot, int cycle, ecc_tx_e outcome[2]);
      for (int ch = 0; ch < 2; ch++) ecc_tx[tx_key(sender, slot, cycle, ch)] = outcome[ch];
    endfunction

    // Status a receiver shows on a channel for a planned frame. A poisoned frame has its frame
    // CRC inverted, so it is seen and rejected with a syntax error.
    function automatic chan_status_t planned_status(frame_plan_t p);
      chan_status_t e;
      e.valid_frame = p.sent && !p.poisoned;
      e.syntax_err = p.sent && p.poisoned;
      e.content_err = 1'b0;
      e.boundary_err = 1'b0;
      e.tx_conflict = 1'b0;
      e.activity = p.sent;
      return e;
    endfunction

    // Senders of valid static frames in a cycle, as every node of a fault-free cluster receives
    // them, which is R(c) of every node and the vector it sends in the next cycle. A node's own
    // frame counts when it is read back valid, so a poisoned frame sets no bit.
    function automatic logic [63:0] reception_set(int cycle);
      logic [63:0] r;
      r = '0;
      for (int n = 0; n < cfg.size(); n++) begin
        if (!normal[n]) continue;
        for (int slot = 1; slot <= cfg[n].static_slots; slot++) begin
          for (int ch = 0; ch < 2; ch++) begin
            frame_plan_t p;
            p = plan(n, slot, cycle, ch);
            if (p.sent && !p.poisoned) r[cfg[n].node_id] = 1'b1;
          end
        end
      end
      return r;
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
    function automatic frame_plan_t plan(int sender, int slot, int cycle, int ch,
                                         bit even_if_silent = 1'b0);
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
      p.poisoned = 1'b0;
      if (!normal[sender] && !even_if_silent) return p;

      // A buffer whose word 1 was uncorrectable is left out, one with a bad payload word poisons
      if (p.buffer >= 0 && ecc_tx.exists(tx_key(sender, slot, cycle, ch))) begin
        case (ecc_tx[tx_key(sender, slot, cycle, ch)])
          TxSilent: p.buffer = -1;
          TxPoisoned: p.poisoned = 1'b1;
          default: ;
        endcase
      end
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

    // Membership flag of a planned frame. The flag depends on when the sender entered normal
    // operation, which a plan by cycle count cannot tell, so check_receive predicts it from
    // the frame's start time instead (see Membership prediction).
    function automatic bit membership_flag(int sender, int cycle);
      return 1'b0;
    endfunction

    // ---------------------------------------------------------------------------------------
    // Membership prediction
    //
    // Fault-free traffic only: every live node receives every frame of every other live node.
    // A node is live from the time its host first saw it in normal operation to the time it
    // crashed. Times within a fifth of a cycle of a cycle boundary give no prediction, because
    // the host sees a state change only when it next polls.
    // ---------------------------------------------------------------------------------------
    realtime live_from[int][$];
    realtime live_to[int][$];
    int members_predicted;
    int flags_checked;

    function automatic void set_live(int n, bit live, realtime at_ns, real cycle_ns);
      if (live) begin
        live_from[n].push_back(at_ns);
        live_to[n].push_back(1.0e18);
      end else if (live_to.exists(n) && live_to[n].size() > 0) begin
        live_to[n][live_to[n].size()-1] = at_ns;
      end
    endfunction

    // Live interval of a node that covers a cycle [start, start + T), or -1. A node seen in
    // normal operation early in a cycle entered it in the NIT before and sends from that cycle.
    function automatic int live_interval(int n, realtime start, real cycle_ns);
      real margin;
      margin = 0.2 * cycle_ns;
      if (!live_from.exists(n)) return -1;
      foreach (live_from[n][k])
      if (live_from[n][k] <= start + margin && live_to[n][k] >= start + cycle_ns + margin)
        return k;
      return -1;
    endfunction

    // 1 when a node certainly sent in the cycle [start, start + T), 0 when it certainly did
    // not, 2 when the poll times leave it open
    function automatic int sent_in(int n, realtime start, real cycle_ns);
      real margin;
      margin = 0.2 * cycle_ns;
      if (live_interval(n, start, cycle_ns) >= 0) return 1;
      if (!live_from.exists(n)) return 0;
      foreach (live_from[n][k])
      if (live_to[n][k] > start - margin && live_from[n][k] < start + margin) return 2;
      return 0;
    endfunction

    // 1 when a node certainly sent the flag and its vector in the cycle at start: it entered
    // normal operation in the NIT of cycle k and the cycle is k + 2 or later
    function automatic int flagged_in(int n, realtime start, real cycle_ns);
      int k;
      int sent;
      sent = sent_in(n, start, cycle_ns);
      if (sent != 1) return sent;
      k = live_interval(n, start, cycle_ns);
      if (live_from[n][k] <= start - 0.8 * cycle_ns) return 1;
      if (live_from[n][k] >= start - 0.5 * cycle_ns) return 0;
      return 2;
    endfunction

    // M of the cycle before the one that starts at cycle_start. Node i is in M(c - 1) when it
    // sent in c - 2 and at least two other nodes sent their vectors in c - 1, all of them
    // holding i, since nobody votes on itself.
    function automatic bit predict_members(realtime cycle_start, real cycle_ns,
                                           output logic [63:0] want);
      want = '0;
      for (int i = 0; i < cfg.size(); i++) begin
        int sent;
        int voters;
        sent = sent_in(i, cycle_start - 2.0 * cycle_ns, cycle_ns);
        if (sent == 2) return 1'b0;
        voters = 0;
        for (int j = 0; j < cfg.size(); j++) begin
          int flagged;
          if (j == i) continue;
          flagged = flagged_in(j, cycle_start - cycle_ns, cycle_ns);
          if (flagged == 2) return 1'b0;
          voters += flagged;
        end
        want[cfg[i].node_id] = sent == 1 && voters >= 2;
      end
      members_predicted++;
      return 1'b1;
    endfunction

    // ---------------------------------------------------------------------------------------

    // Find the sender of a slot, the node that plans a frame on either channel, or else the
    // silent node that would send in it
    function automatic int sender_of(int receiver, int slot, int cycle);
      for (int silent = 0; silent < 2; silent++) begin
        for (int n = 0; n < cfg.size(); n++) begin
          frame_plan_t a;
          frame_plan_t b;
          if (n == receiver) continue;
          a = plan(n, slot, cycle, 0, silent != 0);
          b = plan(n, slot, cycle, 1, silent != 0);
          if (a.sent || b.sent) return n;
        end
      end

      // The owner of a buffer that the message RAM left out of the slot
      for (int n = 0; n < cfg.size(); n++) begin
        if (n == receiver) continue;
        if (tx_buffer(n, slot, cycle, 0) >= 0 || tx_buffer(n, slot, cycle, 1) >= 0) return n;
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
      // Near a fault edge a sender that has just gone silent may still have sent its frame
      p[0]   = plan(sender, b.slot_id, cycle, 0, dont_care[0]);
      p[1]   = plan(sender, b.slot_id, cycle, 1, dont_care[1]);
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
        e = planned_status(p[ch]);
        if (p[ch].poisoned) poisoned_checked++;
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
      if (seen[chosen].found) begin
        int flag;
        real cycle_ns;
        cycle_ns = real'(cfg[sender].cycle_len) * 1000.0;
        flag = flagged_in(sender, seen[chosen].start_ns - real'((b.slot_id - 1) *
                          cfg[sender].slot_len + cfg[sender].action_point) * 1000.0, cycle_ns);
        if (flag != 2) begin
          flags_checked++;
          if (s.membership != flag)
            report($sformatf("%s: status membership flag %0d, expected %0d", where, s.membership,
                             flag));
        end
      end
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

  // Host timer settings, one field per register field
  typedef struct {
    bit enable;
    bit continuous;
    int macrotick;
    int cycle_base;
    int repetition;
  } abs_timer_t;

  typedef struct {
    bit enable;
    bit continuous;
    int count;
  } rel_timer_t;

  // Expected firing of an absolute timer, optional near the edges of the observed window
  typedef struct {
    int cycle;
    bit optional;
  } timer_firing_t;

  function automatic logic [31:0] abs_timer_word(abs_timer_t t);
    return {
      t.enable, t.continuous, 3'b0, 3'(t.repetition), 2'b0, 6'(t.cycle_base), 2'b0, 14'(t.macrotick)
    };
  endfunction

  function automatic logic [31:0] rel_timer_word(rel_timer_t t);
    return {t.enable, t.continuous, 6'b0, 24'(t.count)};
  endfunction

  // Cycle selection as for buffer matching, a repetition of 7 acting as 6
  function automatic bit timer_selects(abs_timer_t t, int cycle);
    int mask;
    mask = (1 << (t.repetition > 6 ? 6 : t.repetition)) - 1;
    return (cycle & mask) == (t.cycle_base & mask);
  endfunction

  // Firings of an absolute timer enabled between two schedule positions and disabled between
  // two later ones, each position an unwrapped cycle and a macrotick. A firing within slack
  // macroticks of an uncertain span is optional. A single-shot timer fires at the first
  // selected macrotick only, so its list ends after the first firing that is not optional.
  function automatic void abs_timer_firings(abs_timer_t t, int cycle_len, int on_from[2],
                                            int on_to[2], int off_from[2], int off_to[2],
                                            int slack, output timer_firing_t list[$]);
    longint on_begin;
    longint on_end;
    longint off_begin;
    longint off_end;
    list = {};
    if (!t.enable || t.macrotick >= cycle_len) return;
    on_begin  = longint'(on_from[0]) * cycle_len + on_from[1] - slack;
    on_end    = longint'(on_to[0]) * cycle_len + on_to[1] + slack;
    off_begin = longint'(off_from[0]) * cycle_len + off_from[1] - slack;
    off_end   = longint'(off_to[0]) * cycle_len + off_to[1] + slack;
    for (int c = on_from[0]; c <= off_to[0]; c++) begin
      longint at;
      timer_firing_t f;
      at = longint'(c) * cycle_len + t.macrotick;
      if (!timer_selects(t, c % 64) || at < on_begin || at > off_end) continue;
      f.cycle = c;
      f.optional = at <= on_end || at >= off_begin;
      list.push_back(f);
      if (!t.continuous && !f.optional) break;
    end
  endfunction

  // Macroticks from a start of the relative timer to each firing, count 0 acting as 1
  function automatic int rel_timer_period(rel_timer_t t);
    return t.count == 0 ? 1 : t.count;
  endfunction

endpackage

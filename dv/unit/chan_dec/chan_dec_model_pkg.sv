// Channel decoder test model

package chan_dec_model_pkg;

  // Pseudo-random source, xorshift64*
  class Rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next32();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    // Uniform integer in [lo, hi]
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next32() % 32'(hi - lo + 1));
    endfunction

    // Uniform real in [0, 1)
    function real uniform();
      return real'(next32()) / 4294967296.0;
    endfunction

    function real between(real lo, real hi);
      return lo + (hi - lo) * uniform();
    endfunction

    function bit chance(real p);
      return uniform() < p;
    endfunction
  endclass

  // Header CRC, CRC-16/CCITT-FALSE, one bit at a time
  function automatic bit [15:0] crc16(byte unsigned data[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (data[i]) begin
      for (int b = 7; b >= 0; b--) begin
        bit feedback = crc[15] ^ data[i][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  // Frame CRC, CRC-32C, from a byte table
  bit [31:0] crc32c_table[256];
  bit crc32c_ready = 0;

  function automatic void crc32c_init();
    for (int n = 0; n < 256; n++) begin
      bit [31:0] c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc32c_table[n] = c;
    end
    crc32c_ready = 1;
  endfunction

  function automatic bit [31:0] crc32c(byte unsigned data[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    if (!crc32c_ready) crc32c_init();
    foreach (data[i]) crc = crc32c_table[(crc^32'(data[i]))&32'hFF] ^ (crc >> 8);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // How a frame ends on the wire
  typedef enum int {
    TailEnd,    // frame end sequence 0, 1
    TailCut,    // line released high after the last byte
    TailBadEnd  // 0, 0 where 0, 1 belongs
  } tail_e;

  // What an item is
  typedef enum int {
    ItemFrame,
    ItemLow,    // a single low phase of a given length, then high
    ItemWakeup  // the two-symbol wakeup pattern
  } item_kind_e;

  // Error class of a frame, for reporting
  typedef enum int {
    FaultNone,
    FaultCutBeforeEnd,
    FaultCutInByte,
    FaultCorruptPayload,
    FaultCorruptHeader,
    FaultCorruptCrc,
    FaultShort,
    FaultLong,
    FaultBadEnd,
    FaultBadByteStart,
    FaultLongHigh,
    FaultBadLow
  } fault_e;

  // One item on the wire, as built by the transmitter model
  class Item;
    item_kind_e kind = ItemFrame;
    fault_e fault = FaultNone;
    // header fields
    bit sync_flag;
    bit startup_flag;
    bit null_flag;
    bit membership;
    bit [10:0] slot_id;
    bit [5:0] cycle;
    bit [6:0] length;
    bit [5:0] node_id;
    bit [63:0] vector;
    byte unsigned payload[$];
    // wire shape
    int low_bits;  // TSS plus the frame start 0, or the symbol low phase
    int extra_high;  // ones added after the frame start 1
    byte unsigned bytes[$];  // every byte sent, CRCs included
    int cut_byte = -1;  // byte cut after cut_bits data bits
    int cut_bits;
    int bad_start_byte = -1;  // byte whose byte start is sent 1, 1
    tail_e tail = TailEnd;
    int high_after;  // high bits after the item (gap, or the WUS high phase)

    function bit [39:0] header_bits();
      return {
        sync_flag, startup_flag, null_flag, membership, slot_id, cycle, length, node_id, 6'b0
      };
    endfunction

    // Build the byte stream with both CRCs
    function void build();
      bit [39:0] h = header_bits();
      bit [15:0] hcrc;
      bit [31:0] fcrc;
      bytes.delete();
      for (int i = 4; i >= 0; i--) bytes.push_back(h[8*i+:8]);
      hcrc = crc16(bytes);
      bytes.push_back(hcrc[15:8]);
      bytes.push_back(hcrc[7:0]);
      if (membership) for (int i = 7; i >= 0; i--) bytes.push_back(vector[8*i+:8]);
      foreach (payload[i]) bytes.push_back(payload[i]);
      fcrc = crc32c(bytes);
      for (int i = 0; i < 4; i++) bytes.push_back(fcrc[8*i+:8]);
    endfunction

    // True when the frame holds 11 ones in a row, where a decoder that has stopped on an
    // error sees the channel idle and may start on the bits that follow
    function bit idle_inside();
      bit bits[$];
      int fall_bit;
      int run = 0;
      wire_bits(bits, fall_bit);
      foreach (bits[i]) begin
        run = bits[i] ? run + 1 : 0;
        if (run >= 11) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Wire bits, MSB first, without the trailing high phase
    function void wire_bits(ref bit bits[$], ref int first_fall_bit);
      bits.delete();
      first_fall_bit = -1;
      if (kind == ItemLow) begin
        repeat (low_bits) bits.push_back(1'b0);
        return;
      end
      if (kind == ItemWakeup) begin
        repeat (60) bits.push_back(1'b0);
        repeat (180) bits.push_back(1'b1);
        repeat (60) bits.push_back(1'b0);
        return;
      end
      repeat (low_bits) bits.push_back(1'b0);
      bits.push_back(1'b1);
      repeat (extra_high) bits.push_back(1'b1);
      foreach (bytes[i]) begin
        int nbits = (i == cut_byte) ? cut_bits : 8;
        bits.push_back(1'b1);
        if (i == 0) first_fall_bit = bits.size();
        bits.push_back(i == bad_start_byte ? 1'b1 : 1'b0);
        for (int b = 7; b > 7 - nbits; b--) bits.push_back(bytes[i][b]);
        if (i == cut_byte) return;
      end
      if (tail == TailEnd) begin
        bits.push_back(1'b0);
        bits.push_back(1'b1);
      end else if (tail == TailBadEnd) begin
        bits.push_back(1'b0);
        bits.push_back(1'b0);
      end
    endfunction
  endclass

  // Decoder result for one item, observed or expected
  class Record;
    bit is_symbol;
    bit cas;
    bit wus;
    bit started;
    bit [23:0] tstamp;
    bit header_seen;
    bit header_ok;
    bit [39:0] header;
    byte unsigned data[$];
    bit vector_flag[$];
    bit ended;
    bit [3:0] err;  // coding, header_crc, frame_crc, length

    function bit good();
      return started && ended && header_seen && header_ok && err == 4'b0;
    endfunction

    function string show();
      if (is_symbol) return cas ? "CAS" : "WUS";
      return $sformatf(
          "frame hdr%0s=%010h ok=%0b bytes=%0d end=%0b err=%04b",
          header_seen ? "" : "(none)",
          header,
          header_ok,
          data.size(),
          ended,
          err
      );
    endfunction
  endclass

  // Expected result of a frame item, from the bytes as sent
  function automatic Record predict(Item it, int tss_len);
    Record r = new();
    byte unsigned rx[$];
    int n;
    int expected;
    bit coding_end;
    bit [39:0] h;
    if (it.kind == ItemLow) begin
      if (it.low_bits >= 26 && it.low_bits <= 34) begin
        r.is_symbol = 1;
        r.cas = 1;
      end else if (it.low_bits >= 50 && it.low_bits <= 70) begin
        r.is_symbol = 1;
        r.wus = 1;
      end else begin
        return null;
      end
      return r;
    end
    if (it.kind == ItemWakeup) begin
      r.is_symbol = 1;
      r.wus = 1;
      return r;
    end

    // Frames that never reach their first byte-start edge
    if (it.low_bits < 2 || it.low_bits > tss_len + 2) return null;
    if (it.extra_high > 1) return null;
    if (it.bad_start_byte == 0) return null;
    r.started = 1;

    // Bytes as the decoder completes them
    foreach (it.bytes[i]) begin
      byte unsigned b = it.bytes[i];
      if (i == it.bad_start_byte) break;
      if (i == it.cut_byte) begin
        for (int k = 0; k < 8 - it.cut_bits; k++) b[k] = 1'b1;
        rx.push_back(b);
        break;
      end
      rx.push_back(b);
    end
    n = rx.size();
    coding_end = (it.bad_start_byte >= 0) || (it.cut_byte >= 0) || (it.tail != TailEnd);
    r.ended = 1;

    // Header and header CRC
    if (n < 7) begin
      r.err = coding_end ? 4'b1000 : 4'b0001;
      return r;
    end
    begin
      byte unsigned hb[$];
      for (int i = 0; i < 5; i++) hb.push_back(rx[i]);
      h = {rx[0], rx[1], rx[2], rx[3], rx[4]};
      r.header_seen = 1;
      r.header = h;
      r.header_ok = (crc16(hb) == {rx[5], rx[6]});
    end
    if (!r.header_ok) begin
      r.err = 4'b0100;
      return r;
    end

    // Payload, vector and end
    expected = 11 + (h[36] ? 8 : 0) + 2 * int'(h[18:12]);
    for (int i = 7; i < n && i < expected - 4; i++) begin
      r.data.push_back(rx[i]);
      r.vector_flag.push_back(h[36] && i < 15);
    end
    if (n >= expected) begin
      byte unsigned body[$];
      bit [31:0] crc;
      bit crc_bad;
      for (int i = 0; i < expected - 4; i++) body.push_back(rx[i]);
      crc = crc32c(body);
      crc_bad = (crc != {rx[expected-1], rx[expected-2], rx[expected-3], rx[expected-4]});
      if (n > expected) r.err = {2'b00, crc_bad, 1'b1};
      else if (coding_end) r.err = {1'b1, 1'b0, crc_bad, 1'b0};
      else r.err = {2'b00, crc_bad, 1'b0};
    end else begin
      r.err = coding_end ? 4'b1000 : 4'b0001;
    end
    return r;
  endfunction

  // Compare an observed record with the expected one
  function automatic string compare(Record exp, Record got);
    if (exp.is_symbol != got.is_symbol) return "symbol/frame mismatch";
    if (exp.is_symbol) begin
      if (exp.cas != got.cas || exp.wus != got.wus) return "wrong symbol";
      return "";
    end
    if (!got.started) return "no frame start";
    if (exp.header_seen != got.header_seen)
      return $sformatf("header_valid %0b expected %0b", got.header_seen, exp.header_seen);
    if (exp.header_seen) begin
      if (exp.header_ok != got.header_ok)
        return $sformatf("header_crc_ok %0b expected %0b", got.header_ok, exp.header_ok);
      if (exp.header != got.header)
        return $sformatf("header %010h expected %010h", got.header, exp.header);
    end
    if (exp.data.size() != got.data.size())
      return $sformatf("%0d bytes expected %0d", got.data.size(), exp.data.size());
    foreach (exp.data[i]) begin
      if (exp.data[i] != got.data[i])
        return $sformatf("byte %0d is %02h expected %02h", i, got.data[i], exp.data[i]);
      if (exp.vector_flag[i] != got.vector_flag[i])
        return $sformatf("byte %0d vector flag %0b", i, got.vector_flag[i]);
    end
    if (!got.ended) return "no frame end";
    if (exp.err != got.err)
      return $sformatf(
          "frame_err %04b expected %04b (coding, header_crc, frame_crc, length)", got.err, exp.err
      );
    return "";
  endfunction

endpackage

// Testbench types and helpers

`timescale 1ns / 1ps

package stg_dv_pkg;

  // Register offsets
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegPocCmd = 16'h0004;
  localparam logic [15:0] RegEccCfg = 16'h0040;
  localparam logic [15:0] RegEccStatus = 16'h0044;
  localparam logic [15:0] RegEccCount = 16'h0048;
  localparam logic [15:0] RegEccCorrRec = 16'h004C;
  localparam logic [15:0] RegEccUncorrRec = 16'h0050;
  localparam logic [15:0] RegEccInject = 16'h0054;
  localparam logic [15:0] RegPocStatus = 16'h0008;
  localparam logic [15:0] RegErrorFlags = 16'h000C;
  localparam logic [15:0] RegCycleStatus = 16'h0010;
  localparam logic [15:0] RegErrorCount = 16'h0014;
  localparam logic [15:0] RegChannelStatus = 16'h0018;
  localparam logic [15:0] RegSlotStatus = 16'h001C;
  localparam logic [15:0] RegNodeCfg = 16'h0100;
  localparam logic [15:0] RegLineCfg = 16'h0104;
  localparam logic [15:0] RegCycleCfg = 16'h0108;
  localparam logic [15:0] RegStaticCfg = 16'h010C;
  localparam logic [15:0] RegDynCfg = 16'h0110;
  localparam logic [15:0] RegSegCfg = 16'h0114;
  localparam logic [15:0] RegSyncLimits = 16'h0118;
  localparam logic [15:0] RegSyncCfg = 16'h011C;
  localparam logic [15:0] RegStartupCfg = 16'h0120;
  localparam logic [15:0] RegPocCfg = 16'h0124;
  localparam logic [15:0] RegMaCfg = 16'h0128;
  localparam logic [15:0] RegIrqStatus = 16'h0200;
  localparam logic [15:0] RegIrqEnable = 16'h0204;
  localparam logic [15:0] RegIrqLine = 16'h0208;
  localparam logic [15:0] RegSyncStatus = 16'h0300;
  localparam logic [15:0] RegSyncFlags = 16'h0304;
  localparam logic [15:0] RegNewData = 16'h0400;
  localparam logic [15:0] RegTxPending = 16'h0410;
  localparam logic [15:0] RegFifoStatus = 16'h0420;
  localparam logic [15:0] RegFifoFilter = 16'h0424;
  localparam logic [15:0] RegFifoCfg = 16'h0428;
  localparam logic [15:0] RegGuardian = 16'h0800;
  localparam logic [15:0] RegIbfCfg = 16'h1000;
  localparam logic [15:0] RegIbfPtr = 16'h1004;
  localparam logic [15:0] RegIbfCmd = 16'h1008;
  localparam logic [15:0] RegIbfStatus = 16'h100C;
  localparam logic [15:0] RegIbfData = 16'h1100;
  localparam logic [15:0] RegObfCfg = 16'h1200;
  localparam logic [15:0] RegObfPtr = 16'h1204;
  localparam logic [15:0] RegObfHdr = 16'h1208;
  localparam logic [15:0] RegObfSlotStatus = 16'h120C;
  localparam logic [15:0] RegObfCmd = 16'h1210;
  localparam logic [15:0] RegObfStatus = 16'h1214;
  localparam logic [15:0] RegObfData = 16'h1300;

  // Guardian register offsets
  localparam logic [15:0] GdCtrl = 16'h0800;
  localparam logic [15:0] GdStatus = 16'h0804;
  localparam logic [15:0] GdMeasured = 16'h0808;
  localparam logic [15:0] GdRate = 16'h080C;
  localparam logic [15:0] GdLineCfg = 16'h0810;
  localparam logic [15:0] GdCycleCfg = 16'h0814;
  localparam logic [15:0] GdStaticCfg = 16'h0818;
  localparam logic [15:0] GdSegCfg = 16'h081C;
  localparam logic [15:0] GdWindowCfg = 16'h0820;
  localparam logic [15:0] GdListenCfg = 16'h0824;
  localparam logic [15:0] GdLimitCfg = 16'h0828;
  localparam logic [15:0] GdRateCfg = 16'h082C;
  localparam logic [15:0] GdSlotTable = 16'h0A00;

  localparam logic [31:0] IdValue = 32'h5354_0100;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // AXI4-Lite manager outputs
  typedef struct packed {
    logic        awvalid;
    logic [15:0] awaddr;
    logic [2:0]  awprot;
    logic        wvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        bready;
    logic        arvalid;
    logic [15:0] araddr;
    logic [2:0]  arprot;
    logic        rready;
  } axi_req_t;

  // POC commands and states
  typedef enum int {
    CmdNop = 0,
    CmdConfig = 1,
    CmdReady = 2,
    CmdWakeup = 3,
    CmdRun = 4,
    CmdAllowColdstart = 5,
    CmdHalt = 6,
    CmdFreeze = 7
  } poc_cmd_e;

  typedef enum int {
    PocConfig = 0,
    PocReady = 1,
    PocWakeup = 2,
    PocStartup = 3,
    PocNormalActive = 4,
    PocNormalPassive = 5,
    PocHalt = 6
  } poc_state_e;

  // Node configuration, one field per register field
  typedef struct {
    int node_id;
    bit coldstart;
    bit sync_node;
    int key_slot;
    int rate;
    int tss_len;
    int channels;
    int delay_comp_a;
    int delay_comp_b;
    int cycle_len;
    int static_slots;
    int slot_len;
    int action_point;
    int static_payload;
    int minislots;
    int minislot_len;
    int minislot_ap;
    int symbol_window;
    int nit_len;
    int offset_limit;
    int rate_limit;
    int rate_damp;
    int listen_timeout;
    int noise_timeout;
    int passive_limit;
    int halt_limit;
    int active_return;
    int shadow_delay;
    int fifo_value;
    int fifo_mask;
    int fifo_channels;
    bit fifo_reject_null;
  } node_cfg_t;

  // Message buffer as the host configures it
  typedef struct {
    int number;
    bit enable;
    bit transmit;
    bit channel_a;
    bit channel_b;
    bit fifo;
    bit continuous;
    int slot_id;
    int cycle_base;
    int repetition;
    int length;
    int data_ptr;
  } buffer_t;

  // Received header word and slot status word as the host reads them
  typedef struct {
    bit sync;
    bit startup;
    int slot_id;
    int cycle;
    int length;
    int node_id;
  } rx_header_t;

  typedef struct {
    bit valid_frame;
    bit syntax_err;
    bit content_err;
    bit boundary_err;
    bit tx_conflict;
    bit activity;
  } chan_status_t;

  typedef struct {
    chan_status_t chan[2];
    bit delivered;
    bit null_frame;
    bit membership;
    int channel;
    int cycle;
    bit new_data;
    bit length_mismatch;
    bit tx_pending;
  } slot_status_t;

  // Timing helpers
  function automatic int ut_per_mt(int rate);
    return 80 >> rate;
  endfunction

  function automatic int clocks_per_ut(int rate);
    return 1 << rate;
  endfunction

  function automatic real bit_ns(int rate);
    return 100.0 * (1 << rate);
  endfunction

  function automatic int frame_bytes(int length_words, bit membership);
    return 5 + 2 + (membership ? 8 : 0) + 2 * length_words + 4;
  endfunction

  function automatic int frame_bits(int length_words, bit membership, int tss_len);
    return tss_len + 2 + 10 * frame_bytes(length_words, membership) + 2;
  endfunction

  function automatic int frame_mt(int length_words, bit membership, int tss_len, int rate);
    int bits;
    bits = frame_bits(length_words, membership, tss_len) << rate;
    return (bits + 9) / 10;
  endfunction

  // Register words
  function automatic logic [31:0] node_cfg_word(node_cfg_t cfg);
    return 32'(cfg.node_id & 'h3f) | (32'(cfg.coldstart) << 8) | (32'(cfg.sync_node) << 9) |
        (32'(cfg.key_slot & 'h3ff) << 16);
  endfunction

  function automatic logic [31:0] line_cfg_word(node_cfg_t cfg);
    return 32'(cfg.rate & 3) | (32'(cfg.tss_len & 'hf) << 4) | (32'(cfg.channels & 3) << 8) |
        (32'(cfg.delay_comp_a & 'hff) << 16) | (32'(cfg.delay_comp_b & 'hff) << 24);
  endfunction

  function automatic logic [31:0] cycle_cfg_word(node_cfg_t cfg);
    return 32'(cfg.cycle_len & 'h3fff) | (32'(cfg.static_slots & 'h3ff) << 16);
  endfunction

  function automatic logic [31:0] static_cfg_word(node_cfg_t cfg);
    return 32'(cfg.slot_len & 'h7ff) | (32'(cfg.action_point & 'h3f) << 16) |
        (32'(cfg.static_payload & 'h7f) << 24);
  endfunction

  function automatic logic [31:0] dyn_cfg_word(node_cfg_t cfg);
    return 32'(cfg.minislots & 'h7ff) | (32'(cfg.minislot_len & 'h3f) << 16) |
        (32'(cfg.minislot_ap & 'h1f) << 24);
  endfunction

  function automatic logic [31:0] seg_cfg_word(node_cfg_t cfg);
    return 32'(cfg.symbol_window & 'hff) | (32'(cfg.nit_len & 'h3ff) << 16);
  endfunction

  function automatic logic [31:0] sync_limits_word(node_cfg_t cfg);
    return 32'(cfg.offset_limit & 'hffff) | (32'(cfg.rate_limit & 'hffff) << 16);
  endfunction

  function automatic logic [31:0] startup_cfg_word(node_cfg_t cfg);
    return 32'(cfg.listen_timeout & 'hffff) | (32'(cfg.noise_timeout & 'hffff) << 16);
  endfunction

  function automatic logic [31:0] poc_cfg_word(node_cfg_t cfg);
    return 32'(cfg.passive_limit & 'hf) | (32'(cfg.halt_limit & 'hf) << 4) |
        (32'(cfg.active_return & 'hf) << 8);
  endfunction

  function automatic logic [31:0] fifo_filter_word(node_cfg_t cfg);
    return 32'(cfg.fifo_value & 'h7ff) | (32'(cfg.fifo_mask & 'h7ff) << 16);
  endfunction

  function automatic logic [31:0] fifo_cfg_word(node_cfg_t cfg);
    return 32'(cfg.fifo_channels & 3) | (32'(cfg.fifo_reject_null) << 2);
  endfunction

  // Buffer words
  function automatic logic [31:0] buf_cfg_word(buffer_t b);
    return 32'(b.slot_id & 'h7ff) | (32'(b.cycle_base & 'h3f) << 11) |
        (32'(b.repetition & 7) << 17) | (32'(b.channel_a) << 20) | (32'(b.channel_b) << 21) |
        (32'(b.transmit) << 22) | (32'(b.continuous) << 23) | (32'(b.fifo) << 24) |
        (32'(b.enable) << 31);
  endfunction

  function automatic logic [31:0] buf_ptr_word(buffer_t b);
    return 32'(b.length & 'h7f) | (32'(b.data_ptr & 'h7ff) << 10);
  endfunction

  function automatic rx_header_t decode_rx_header(logic [31:0] w);
    rx_header_t h;
    h.slot_id = int'(w[10:0]);
    h.cycle = int'(w[16:11]);
    h.length = int'(w[23:17]);
    h.node_id = int'(w[29:24]);
    h.sync = w[30];
    h.startup = w[31];
    return h;
  endfunction

  function automatic chan_status_t decode_chan_status(logic [5:0] bits);
    chan_status_t s;
    s.valid_frame = bits[5];
    s.syntax_err = bits[4];
    s.content_err = bits[3];
    s.boundary_err = bits[2];
    s.tx_conflict = bits[1];
    s.activity = bits[0];
    return s;
  endfunction

  function automatic slot_status_t decode_slot_status(logic [31:0] w);
    slot_status_t s;
    s.chan[0] = decode_chan_status(w[5:0]);
    s.chan[1] = decode_chan_status(w[11:6]);
    s.null_frame = w[12];
    s.membership = w[13];
    s.channel = int'(w[14]);
    s.cycle = int'(w[20:15]);
    s.length_mismatch = w[21];
    s.tx_pending = w[30];
    s.new_data = w[31];
    s.delivered = 1'b0;
    return s;
  endfunction

  function automatic string chan_status_str(chan_status_t s);
    return $sformatf(
        "v%0d s%0d c%0d b%0d t%0d a%0d",
        s.valid_frame,
        s.syntax_err,
        s.content_err,
        s.boundary_err,
        s.tx_conflict,
        s.activity
    );
  endfunction

  // Decode the SLOT_STATUS register
  function automatic slot_status_t decode_slot_status_reg(logic [31:0] w, output int slot_id);
    slot_status_t s;
    slot_id = int'(w[10:0]);
    s.chan[0] = decode_chan_status(w[16:11]);
    s.chan[1] = decode_chan_status(w[22:17]);
    s.delivered = w[23];
    s.channel = int'(w[24]);
    s.cycle = int'(w[30:25]);
    s.new_data = 1'b0;
    s.length_mismatch = 1'b0;
    s.null_frame = 1'b0;
    s.membership = 1'b0;
    s.tx_pending = 1'b0;
    return s;
  endfunction

  // Deterministic random source, xorshift64*
  function automatic longint unsigned rand_next(ref longint unsigned state);
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic longint unsigned rand_seed(longint unsigned seed, longint unsigned salt);
    longint unsigned s;
    s = (seed + 1) * 64'h9E3779B97F4A7C15 ^ (salt + 7) * 64'hBF58476D1CE4E5B9;
    if (s == 0) s = 1;
    return s;
  endfunction

  // Reflected CRC-32C and CRC-16/CCITT-FALSE, bitwise
  function automatic logic [15:0] crc16_update(logic [15:0] crc, logic [7:0] data);
    crc ^= {data, 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    return crc;
  endfunction

  function automatic logic [31:0] crc32c_update(logic [31:0] crc, logic [7:0] data);
    crc ^= {24'h0, data};
    for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'h82F63B78 : crc >> 1;
    return crc;
  endfunction

  typedef struct {
    bit sync;
    bit startup;
    bit null_frame;
    bit membership;
    int slot_id;
    int cycle;
    int length;
    int node_id;
  } header_t;

  function automatic logic [39:0] header_bits(header_t h);
    logic [39:0] w;
    w = '0;
    w[39] = h.sync;
    w[38] = h.startup;
    w[37] = h.null_frame;
    w[36] = h.membership;
    w[35:25] = 11'(h.slot_id);
    w[24:19] = 6'(h.cycle);
    w[18:12] = 7'(h.length);
    w[11:6] = 6'(h.node_id);
    return w;
  endfunction

  // Build the frame bytes from header, vector and payload
  function automatic void frame_byte_list(header_t h, logic [63:0] vector, byte unsigned payload[$],
                                          output byte unsigned bytes[$]);
    logic [39:0] hw;
    logic [15:0] hcrc;
    logic [31:0] fcrc;
    bytes = {};
    hw = header_bits(h);
    for (int i = 4; i >= 0; i--) bytes.push_back(hw[8*i+:8]);
    hcrc = 16'hFFFF;
    for (int i = 0; i < 5; i++) hcrc = crc16_update(hcrc, bytes[i]);
    bytes.push_back(hcrc[15:8]);
    bytes.push_back(hcrc[7:0]);
    if (h.membership) for (int i = 7; i >= 0; i--) bytes.push_back(vector[8*i+:8]);
    foreach (payload[i]) bytes.push_back(payload[i]);
    fcrc = 32'hFFFFFFFF;
    foreach (bytes[i]) fcrc = crc32c_update(fcrc, bytes[i]);
    fcrc = ~fcrc;
    for (int i = 0; i < 4; i++) bytes.push_back(fcrc[8*i+:8]);
  endfunction

  // Wire bits of a frame, idle not included
  function automatic void frame_wire_bits(byte unsigned bytes[$], int tss_len, output bit bits[$]);
    bits = {};
    repeat (tss_len) bits.push_back(1'b0);
    bits.push_back(1'b0);
    bits.push_back(1'b1);
    foreach (bytes[i]) begin
      bits.push_back(1'b1);
      bits.push_back(1'b0);
      for (int b = 7; b >= 0; b--) bits.push_back(bytes[i][b]);
    end
    bits.push_back(1'b0);
    bits.push_back(1'b1);
  endfunction

  // One low phase on a star output, a frame or a symbol
  typedef struct {
    realtime start_ns;
    realtime byte_start_ns;
    realtime end_ns;
    int low_bits;
    bit is_symbol;
    bit complete;
    bit coding_ok;
    bit header_crc_ok;
    bit frame_crc_ok;
    logic [39:0] header;
    byte unsigned bytes[$];
  } wire_frame_t;

  // Frames seen by the wire monitors, per channel
  wire_frame_t wire_frames[2][$];

  // Payload pattern with a tag, so a receiver can name the content it got
  function automatic byte unsigned pattern_byte(int node_id, int buffer, int seq, int index);
    longint unsigned s;
    case (index)
      0: return 8'(seq);
      1: return 8'(seq >> 8);
      2: return 8'(node_id);
      3: return 8'(buffer);
      default: begin
        s = rand_seed(longint'(seq) * 131 + longint'(node_id) * 7 + longint'(buffer) * 1031, index);
        return 8'(rand_next(s) >> 17);
      end
    endcase
  endfunction

  // Pack payload bytes little-endian into words
  function automatic void pack_words(byte unsigned payload[$], output logic [31:0] words[$]);
    words = {};
    for (int i = 0; i < payload.size(); i += 4) begin
      logic [31:0] w;
      w = '0;
      for (int j = 0; j < 4 && i + j < payload.size(); j++) w[8*j+:8] = payload[i+j];
      words.push_back(w);
    end
  endfunction

endpackage

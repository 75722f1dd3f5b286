// Host interface unit testbench

`timescale 1ns / 1ps

module tb_host_if;
  import stg_pkg::*;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam int IrqBits = 23;
  localparam int ScrubIntervalLimit = 3900;
  localparam int CodewordBits = 39;
  localparam int SyncWords = 8;
  localparam int SyncEntries = 15;

  // Register kinds of the map
  typedef enum int {
    KindRo,
    KindWo,
    KindRw,
    KindCfg,
    KindW1c,
    KindClear,
    KindMts,
    KindEccCfg,
    KindEccCount,
    KindEccInject
  } reg_kind_e;

  typedef struct {
    logic [15:0] offset;
    reg_kind_e   kind;
    logic [31:0] mask;
    logic [31:0] reset_value;
    string       name;
  } reg_desc_t;

  // One AXI access of the manager model
  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          aw_delay;
    int          w_delay;
    int          a_delay;
  } axi_op_t;

  // Expected response
  typedef struct {
    logic        valid;
    logic [31:0] data;
    logic [1:0]  resp;
    longint      due;
    string       what;
  } expect_t;

  // Forwarded access waiting for the register bus
  typedef struct {
    logic        valid;
    logic        issued;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    longint      accepted;
  } forward_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #6.25 clk = ~clk;

  // Design under test signals
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  stg_cfg_t cfg;
  stg_member_slot_t [NumNodes-1:0] member_slots;
  logic cmd_valid;
  stg_poc_cmd_e cmd;
  stg_poc_ctrl_t poc = '0;
  logic cmd_refused = 1'b0;
  logic cfg_err = 1'b0;
  logic [3:0] fail_count = '0;
  stg_tb_t tbv = '0;
  stg_cs_status_t cs = '0;
  logic corr_fail = 1'b0;
  stg_slot_result_t slot_result = '0;
  logic slot_result_valid = 1'b0;
  logic [1:0] dec_idle = '0;
  logic [1:0] enc_underrun = '0;
  logic lock_late = 1'b0;
  stg_mh_evt_t mh_evt = '0;
  stg_sync_evt_t cs_reading = '0;
  stg_poc_evt_t poc_evt = '0;
  stg_mem_status_t mem_status = '0;
  stg_bg_evt_t bg_evt = '0;
  logic [1:0] mts_pending;
  logic [1:0] mts_sent = '0;
  logic [1:0] mts_rx = '0;
  stg_rbus_req_t rbus_req;
  stg_rbus_rsp_t rbus_rsp = '0;
  stg_rbus_req_t mh_rbus_req;
  stg_rbus_rsp_t mh_rbus_rsp;
  stg_rbus_req_t gd_rbus_req;
  stg_rbus_rsp_t gd_rbus_rsp;
  logic [1:0] irq;
  logic init_busy = 1'b0;
  logic inject_done = 1'b0;
  stg_ecc_ctrl_t ecc_ctrl;

  stg_host_if u_dut (
      .clk_i              (clk),
      .rst_n_i            (rst_n),
      .s_axi_awvalid      (awvalid),
      .s_axi_awready      (awready),
      .s_axi_awaddr       (awaddr),
      .s_axi_awprot       (3'b000),
      .s_axi_wvalid       (wvalid),
      .s_axi_wready       (wready),
      .s_axi_wdata        (wdata),
      .s_axi_wstrb        (wstrb),
      .s_axi_bvalid       (bvalid),
      .s_axi_bready       (bready),
      .s_axi_bresp        (bresp),
      .s_axi_arvalid      (arvalid),
      .s_axi_arready      (arready),
      .s_axi_araddr       (araddr),
      .s_axi_arprot       (3'b010),
      .s_axi_rvalid       (rvalid),
      .s_axi_rready       (rready),
      .s_axi_rdata        (rdata),
      .s_axi_rresp        (rresp),
      .cfg_o              (cfg),
      .member_slots_o     (member_slots),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .poc_i              (poc),
      .cmd_refused_i      (cmd_refused),
      .cfg_err_i          (cfg_err),
      .fail_count_i       (fail_count),
      .tb_i               (tbv),
      .cs_status_i        (cs),
      .corr_fail_i        (corr_fail),
      .slot_result_i      (slot_result),
      .slot_result_valid_i(slot_result_valid),
      .dec_idle_i         (dec_idle),
      .enc_underrun_i     (enc_underrun),
      .lock_late_i        (lock_late),
      .mh_evt_i           (mh_evt),
      .init_busy_i        (init_busy),
      .inject_done_i      (inject_done),
      .ecc_ctrl_o         (ecc_ctrl),
      .cs_reading_i       (cs_reading),
      .poc_evt_i          (poc_evt),
      .mem_status_i       (mem_status),
      .bg_evt_i           (bg_evt),
      .mts_pending_o      (mts_pending),
      .mts_sent_i         (mts_sent),
      .mts_rx_i           (mts_rx),
      .rbus_req_o         (mh_rbus_req),
      .rbus_rsp_i         (mh_rbus_rsp),
      .gd_rbus_req_o      (gd_rbus_req),
      .gd_rbus_rsp_i      (gd_rbus_rsp),
      .irq_o              (irq)
  );

  // Test knobs
  string test_name = "random";
  int seed = 1;
  int num_ops = 2000;
  longint max_cycles = 400000;

  // Register map from the interface specification
  reg_desc_t reg_map[$];

  function automatic logic [31:0] field(input int hi, input int lo);
    return 32'(((64'd1 << (hi + 1)) - 64'd1) & ~((64'd1 << lo) - 64'd1));
  endfunction

  function automatic void add_reg(input logic [15:0] offset, input reg_kind_e kind,
                                  input logic [31:0] mask, input logic [31:0] reset_value,
                                  input string name);
    reg_desc_t desc;
    desc.offset = offset;
    desc.kind = kind;
    desc.mask = mask;
    desc.reset_value = reset_value;
    desc.name = name;
    reg_map.push_back(desc);
  endfunction

  function automatic void build_map();
    add_reg(16'h000, KindRo, '1, 32'h5354_0100, "ID");
    add_reg(16'h004, KindWo, field(3, 0), 0, "POC_CMD");
    add_reg(16'h008, KindRo, '1, 0, "POC_STATUS");
    add_reg(16'h00C, KindW1c, field(13, 0), 0, "ERROR_FLAGS");
    add_reg(16'h010, KindRo, '1, 0, "CYCLE_STATUS");
    add_reg(16'h014, KindRo, '1, 0, "ERROR_COUNT");
    add_reg(16'h018, KindRo, '1, 0, "CHANNEL_STATUS");
    add_reg(16'h01C, KindRo, '1, 0, "SLOT_STATUS");
    add_reg(16'h020, KindRo, '1, 0, "MEMBERSHIP_LO");
    add_reg(16'h024, KindRo, '1, 0, "MEMBERSHIP_HI");
    add_reg(16'h028, KindW1c, field(9, 8), 0, "WAKEUP_STATUS");
    add_reg(16'h02C, KindClear, '1, 0, "CHAN_ERR_A");
    add_reg(16'h030, KindClear, '1, 0, "CHAN_ERR_B");
    add_reg(16'h034, KindMts, field(2, 0) | field(9, 8), 0, "MTS_CTRL");
    add_reg(16'h038, KindRo, '1, 0, "TIME_LO");
    add_reg(16'h03C, KindRo, '1, 0, "TIME_HI");
    add_reg(16'h040, KindEccCfg, field(11, 0), 0, "ECC_CFG");
    add_reg(16'h044, KindRo, '1, 0, "ECC_STATUS");
    add_reg(16'h048, KindEccCount, '1, 0, "ECC_COUNT");
    add_reg(16'h04C, KindRo, '1, 0, "ECC_CORR_REC");
    add_reg(16'h050, KindRo, '1, 0, "ECC_UNCORR_REC");
    add_reg(16'h054, KindEccInject, field(31, 24) | field(21, 16) | field(10, 0), 0, "ECC_INJECT");
    add_reg(16'h100, KindCfg, field(5, 0) | field(8, 8) | field(9, 9) | field(25, 16), 0,
            "NODE_CFG");
    add_reg(16'h104, KindCfg, field(1, 0) | field(7, 4) | field(9, 8) | field(23, 16) | field(31, 24
            ), (32'd5 << 4) | (32'd3 << 8), "LINE_CFG");
    add_reg(16'h108, KindCfg, field(13, 0) | field(25, 16), 0, "CYCLE_CFG");
    add_reg(16'h10C, KindCfg, field(10, 0) | field(21, 16) | field(30, 24), 0, "STATIC_CFG");
    add_reg(16'h110, KindCfg, field(10, 0) | field(21, 16) | field(28, 24), 0, "DYN_CFG");
    add_reg(16'h114, KindCfg, field(7, 0) | field(25, 16), 0, "SEG_CFG");
    add_reg(16'h118, KindCfg, field(15, 0) | field(31, 16), 0, "SYNC_LIMITS");
    add_reg(16'h11C, KindCfg, field(3, 0), 0, "SYNC_CFG");
    add_reg(16'h120, KindCfg, field(15, 0) | field(31, 16), 0, "STARTUP_CFG");
    add_reg(16'h124, KindCfg, field(3, 0) | field(7, 4) | field(11, 8) | field(15, 12) | field(16, 16
            ), 0, "POC_CFG");
    add_reg(16'h128, KindCfg, field(7, 0) | field(20, 8), 0, "MA_CFG");
    add_reg(16'h12C, KindCfg, field(9, 0) | field(15, 15) | field(21, 16), 0, "MEMBER_SLOT");
    add_reg(16'h200, KindW1c, field(IrqBits - 1, 0), 0, "IRQ_STATUS");
    add_reg(16'h204, KindRw, field(IrqBits - 1, 0), 0, "IRQ_ENABLE");
    add_reg(16'h208, KindRw, field(IrqBits - 1, 0), 0, "IRQ_LINE");
    add_reg(16'h210, KindRw, field(31, 30) | field(26, 24) | field(21, 16) | field(13, 0), 0,
            "TIMER0_CFG");
    add_reg(16'h214, KindRw, field(31, 30) | field(26, 24) | field(21, 16) | field(13, 0), 0,
            "TIMER1_CFG");
    add_reg(16'h218, KindRw, field(31, 30) | field(23, 0), 0, "REL_TIMER_CFG");
    add_reg(16'h21C, KindRo, '1, 0, "REL_TIMER_COUNT");
    add_reg(16'h300, KindRo, '1, 0, "SYNC_STATUS");
    add_reg(16'h304, KindRo, '1, 0, "SYNC_FLAGS");
    add_reg(16'h308, KindRo, '1, 0, "CHAN_SLOT_A");
    add_reg(16'h30C, KindRo, '1, 0, "CHAN_SLOT_B");
    add_reg(16'h310, KindRo, '1, 0, "SYNC_COUNT");
    add_reg(16'h314, KindRo, '1, 0, "OFFSET_HISTORY");
    for (int word = 0; word < SyncWords; word++) begin
      add_reg(16'h320 + 16'(4 * word), KindRo, '1, 0, $sformatf("SYNC_ID_EVEN(%0d)", word));
      add_reg(16'h340 + 16'(4 * word), KindRo, '1, 0, $sformatf("SYNC_ID_ODD(%0d)", word));
    end
  endfunction

  function automatic int find_reg(input logic [15:0] addr);
    foreach (reg_map[index]) begin
      if (reg_map[index].offset == addr) return index;
    end
    return -1;
  endfunction

  function automatic logic is_forwarded(input logic [15:0] addr);
    return addr[1:0] == 2'b00 &&
        ((addr >= 16'h0400 && addr <= 16'h04FF) || (addr >= 16'h1000 && addr <= 16'h13FF) ||
         is_guardian(addr));
  endfunction

  function automatic logic is_guardian(input logic [15:0] addr);
    return addr >= 16'h0800 && addr <= 16'h0BFF;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Register model state
  logic [31:0] m_val[logic [15:0]];
  logic [31:0] m_slot_status;
  stg_poc_state_e m_prev_state;
  logic m_cmd_expect;
  logic m_correction_seen;
  logic [3:0] m_cmd_value;
  logic [31:0] m_member_hold;
  logic [31:0] m_time_hold;
  logic [1:0] m_wakeup_result;
  logic [7:0] m_chan_err[2][3];
  logic [31:0] m_chan_slot[2];
  logic [1:0] m_mts_request;
  logic m_mts_refused;
  logic [1:0] m_mts_rx;
  logic [23:0] m_rel_left;
  logic [9:0] m_sync_ids[2][SyncEntries];
  int m_sync_count[2];
  logic [5:0] m_sync_cycle[2];
  logic [15:0] m_offset_history[2];
  logic [9:0] m_pending_ids[$];
  logic [5:0] m_correction_cycle;
  logic [15:0] m_ecc_count[2];
  logic [31:0] m_ecc_record[2];

  // Progress and coverage counters
  longint edge_count = 0;
  longint first_high_edge = -1;
  int errors_seen = 0;
  int ops_done = 0;
  int reads_done = 0;
  int writes_done = 0;
  int count_aw_first = 0;
  int count_w_first = 0;
  int count_together = 0;
  int count_b_stall = 0;
  int count_r_stall = 0;
  int count_unaligned = 0;
  int count_unmapped = 0;
  int count_read_only = 0;
  int count_locked = 0;
  int count_guardian = 0;
  int count_forward_err = 0;
  int count_forward = 0;
  int count_same_local = 0;
  int count_same_forward = 0;
  int count_w1c_clear = 0;
  int count_partial_strobe = 0;
  int count_cmd = 0;
  int count_irq_line[2] = '{0, 0};
  int count_resets = 0;
  int count_traffic_resets = 0;
  int count_first_cycle = 0;
  int count_cfg_write = 0;
  int count_error_set = 0;
  int count_cs_sample = 0;
  int count_timer_fire[2] = '{0, 0};
  int count_timer_single = 0;
  int count_timer_write_fire = 0;
  int count_rel_fire = 0;
  int count_rel_single = 0;
  int count_chan_err = 0;
  int count_chan_err_clear = 0;
  int count_chan_err_saturated = 0;
  int count_mts_sent = 0;
  int count_mts_refused = 0;
  int count_member_update = 0;
  int count_member_pair = 0;
  int count_time_pair = 0;
  int count_wakeup = 0;
  int count_sync_list = 0;
  int count_bg_event = 0;
  int count_ecc_event[2] = '{0, 0};
  int count_ecc_record[2] = '{0, 0};
  int count_ecc_held[2] = '{0, 0};
  int count_ecc_clear_meet[2] = '{0, 0};
  int count_ecc_count_clear = 0;
  int count_ecc_refused = 0;
  int count_inject_done = 0;
  int count_ecc_tests = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, edge_count);
    $fatal(1, "%s", reason);
  endtask

  // Reset the model
  function automatic void model_reset();
    foreach (reg_map[index]) begin
      m_val[reg_map[index].offset] = reg_map[index].reset_value;
    end
    m_slot_status = '0;
    m_inject_renewed = 1'b0;
    m_prev_state = POC_CONFIG;
    m_cmd_expect = 1'b0;
    m_cmd_value = '0;
    m_correction_seen = 1'b0;
    m_member_hold = '0;
    m_time_hold = '0;
    m_wakeup_result = '0;
    m_chan_err = '{default: '0};
    m_chan_slot = '{default: '0};
    m_mts_request = '0;
    m_mts_refused = 1'b0;
    m_mts_rx = '0;
    m_rel_left = '0;
    m_sync_ids = '{default: '0};
    m_sync_count = '{0, 0};
    m_sync_cycle = '{default: '0};
    m_offset_history = '{default: '0};
    m_pending_ids.delete();
    m_correction_cycle = '0;
    m_ecc_count = '{default: '0};
    m_ecc_record = '{default: '0};
  endfunction

  // Position registers read 0 while the schedule is not running
  function automatic logic [31:0] cycle_status_now();
    if (!tbv.running) return '0;
    return {6'b0, tbv.segment, 2'b0, tbv.cycle, 2'b0, tbv.mt_in_cycle};
  endfunction

  function automatic logic [31:0] sync_id_word(input int parity, input int word);
    logic [31:0] data;
    data = '0;
    if (2 * word < m_sync_count[parity]) data[9:0] = m_sync_ids[parity][2*word];
    if (2 * word + 1 < m_sync_count[parity]) data[25:16] = m_sync_ids[parity][2*word+1];
    return data;
  endfunction

  // Read a register as the map defines it, from the current inputs
  function automatic void model_read(input logic [15:0] addr, output logic [31:0] data,
                                     output logic err, output string why);
    int index;
    data  = '0;
    err   = 1'b0;
    why   = "";
    index = find_reg(addr);
    if (addr[1:0] != 2'b00) begin
      err = 1'b1;
      why = "unaligned";
    end else if (is_guardian(addr)) begin
      err = 1'b1;
      why = "guardian";
    end else if (index < 0) begin
      err = 1'b1;
      why = "unmapped";
    end else begin
      unique case (addr)
        16'h000: data = 32'h5354_0100;
        16'h004: data = '0;
        16'h008: data = {22'b0, poc.coldstart_allowed, tbv.running, poc.startup, poc.state};
        16'h010: data = cycle_status_now();
        16'h014: data = {28'b0, fail_count};
        16'h018: data = {30'b0, dec_idle};
        16'h01C: data = m_slot_status;
        16'h020: data = mem_status.members[31:0];
        16'h024: data = m_member_hold;
        16'h028: data = {22'b0, m_val[16'h028][9:8], 6'b0, m_wakeup_result};
        16'h02C: data = {8'b0, m_chan_err[0][2], m_chan_err[0][1], m_chan_err[0][0]};
        16'h030: data = {8'b0, m_chan_err[1][2], m_chan_err[1][1], m_chan_err[1][0]};
        16'h034: data = {22'b0, m_mts_rx, 5'b0, m_mts_refused, m_mts_request};
        16'h038: data = tbv.running ? 32'(tbv.ut_in_cycle) : '0;
        16'h03C: data = m_time_hold;
        16'h044: data = {31'b0, init_busy};
        16'h048: data = {m_ecc_count[1], m_ecc_count[0]};
        16'h04C: data = m_ecc_record[0];
        16'h050: data = m_ecc_record[1];
        16'h21C: data = 32'(m_rel_left);
        16'h308: data = m_chan_slot[0];
        16'h30C: data = m_chan_slot[1];
        16'h310:
        data = {
          2'b0,
          m_sync_cycle[1],
          2'b0,
          m_sync_cycle[0],
          4'b0,
          4'(m_sync_count[1]),
          4'b0,
          4'(m_sync_count[0])
        };
        16'h314: data = {m_offset_history[1], m_offset_history[0]};        16'h300: data = {cs.rate, cs.offset};
        16'h304:
        data = {
          24'b0, cs.rate_clamped, cs.offset_clamped, cs.missing_sync, cs.few_readings, cs.readings
        };
        default: begin
          if (addr >= 16'h320 && addr < 16'h360) data = sync_id_word(int'(addr[6]), int'(addr[4:2]));
          else data = m_val[addr];
        end
      endcase
    end
  endfunction

  // Expected configuration output, packed field by field from the map
  function automatic stg_cfg_t model_cfg();
    stg_cfg_t c;
    c = '0;
    c.node_id = m_val[16'h100][5:0];
    c.coldstart = m_val[16'h100][8];
    c.sync_node = m_val[16'h100][9];
    c.key_slot = m_val[16'h100][25:16];
    c.rate = stg_rate_e'(m_val[16'h104][1:0]);
    c.tss_len = m_val[16'h104][7:4];
    c.channels = m_val[16'h104][9:8];
    c.delay_comp_a = m_val[16'h104][23:16];
    c.delay_comp_b = m_val[16'h104][31:24];
    c.cycle_len = m_val[16'h108][13:0];
    c.static_slots = m_val[16'h108][25:16];
    c.static_slot_len = m_val[16'h10C][10:0];
    c.action_point = m_val[16'h10C][21:16];
    c.static_payload = m_val[16'h10C][30:24];
    c.minislots = m_val[16'h110][10:0];
    c.minislot_len = m_val[16'h110][21:16];
    c.minislot_ap = m_val[16'h110][28:24];
    c.symbol_window = m_val[16'h114][7:0];
    c.nit_len = m_val[16'h114][25:16];
    c.offset_limit = m_val[16'h118][15:0];
    c.rate_limit = m_val[16'h118][31:16];
    c.rate_damp = m_val[16'h11C][3:0];
    c.listen_timeout = m_val[16'h120][15:0];
    c.noise_timeout = m_val[16'h120][31:16];
    c.passive_limit = m_val[16'h124][3:0];
    c.halt_limit = m_val[16'h124][7:4];
    c.active_return = m_val[16'h124][11:8];
    c.recovery_cycles = m_val[16'h124][15:12];
    c.wakeup_channel = m_val[16'h124][16];
    c.shadow_delay = m_val[16'h128][7:0];
    c.bg_margin = m_val[16'h128][20:8];
    return c;
  endfunction

  function automatic stg_ecc_ctrl_t model_ecc_ctrl();
    stg_ecc_ctrl_t c;
    c.scrub_interval = m_val[16'h040][11:0];
    c.inject_armed = m_val[16'h054][31];
    c.inject_addr = m_val[16'h054][10:0];
    c.inject_bit_a = m_val[16'h054][21:16];
    c.inject_bit_b = m_val[16'h054][29:24];
    c.inject_double = m_val[16'h054][30];
    c.inject_renewed = m_inject_renewed;
    return c;
  endfunction

  function automatic logic [1:0] model_irq();
    logic [IrqBits-1:0] pending;
    pending = m_val[16'h200][IrqBits-1:0] & m_val[16'h204][IrqBits-1:0];
    return {|(pending & m_val[16'h208][IrqBits-1:0]), |(pending & ~m_val[16'h208][IrqBits-1:0])};
  endfunction

  // Cycle selection of an absolute timer, a repetition of 7 acting as 6
  function automatic logic timer_selects(input logic [31:0] timer, input logic [5:0] cycle);
    logic [5:0] mask;
    mask = 6'((1 << (timer[26:24] == 3'd7 ? 6 : int'(timer[26:24]))) - 1);
    return (cycle & mask) == (timer[21:16] & mask);
  endfunction

  // Manager and responder state
  axi_op_t write_queue[$];
  axi_op_t read_queue[$];
  axi_op_t write_op;
  axi_op_t read_op;
  logic write_busy = 1'b0;
  logic read_busy = 1'b0;
  logic aw_sent = 1'b0;
  logic w_sent = 1'b0;
  logic ar_sent = 1'b0;
  logic aw_fired = 1'b0;
  logic w_fired = 1'b0;
  logic ar_fired = 1'b0;
  logic b_fired = 1'b0;
  logic r_fired = 1'b0;
  int write_wait = 0;
  int read_wait = 0;
  int bready_percent = 70;
  int rready_percent = 70;
  logic reset_noise = 1'b0;
  logic [31:0] last_rdata;
  logic [1:0] last_rresp;
  logic [1:0] last_bresp;

  // Scoreboard state
  logic tb_aw_got = 1'b0;
  logic tb_w_got = 1'b0;
  logic [15:0] tb_aw_addr;
  logic [31:0] tb_w_data;
  logic [3:0] tb_w_strb;
  longint tb_aw_edge;
  longint tb_w_edge;
  logic wr_apply = 1'b0;
  logic [15:0] wr_apply_addr;
  logic [31:0] wr_apply_data;
  logic [3:0] wr_apply_strb;
  logic rd_sample = 1'b0;
  logic [15:0] rd_sample_addr;
  longint last_write_done_edge = -10;
  longint cmd_edges[$];
  logic [15:0] last_read_addr = '0;
  logic [15:0] last_write_done_addr;
  expect_t exp_b;
  expect_t exp_r;
  forward_t fwd_w;
  forward_t fwd_r;
  logic rbus_seen = 1'b0;
  logic rbus_answered = 1'b0;
  stg_rbus_req_t rbus_cur;

  // Serve the message handler and guardian buses as one forwarded bus, the guardian region
  // standing in for the guardian's registers
  assign rbus_req = mh_rbus_req.valid ? mh_rbus_req : gd_rbus_req;
  assign mh_rbus_rsp = is_guardian(rbus_cur.addr) ? '0 : rbus_rsp;
  assign gd_rbus_rsp = is_guardian(rbus_cur.addr) ? rbus_rsp : '0;

  int rbus_delay = 0;
  int rbus_err_percent = 15;
  logic [31:0] mh_mem[logic [15:0]];

  function automatic void clear_tracking();
    tb_aw_got = 1'b0;
    tb_w_got = 1'b0;
    wr_apply = 1'b0;
    rd_sample = 1'b0;
    exp_b = '{valid: 1'b0, data: '0, resp: '0, due: 0, what: ""};
    exp_r = '{valid: 1'b0, data: '0, resp: '0, due: 0, what: ""};
    fwd_w = '{valid: 1'b0, issued: 1'b0, addr: '0, data: '0, strb: '0, accepted: 0};
    fwd_r = '{valid: 1'b0, issued: 1'b0, addr: '0, data: '0, strb: '0, accepted: 0};
    rbus_seen = 1'b0;
    rbus_answered = 1'b0;
  endfunction

  // What the write of this clock did to the registers with their own update rules
  logic [2:0] w_timer_written;
  logic [2:0] w_chan_clear[2];
  logic [1:0] w_mts_request;
  logic [2:0] w_mts_clear;
  logic [1:0] w_wakeup_clear;
  logic [1:0] w_ecc_count_clear;
  logic w_inject_written;
  logic m_inject_renewed;

  // An injection names bit positions of the 39-bit codeword, two different ones when double
  function automatic logic inject_bad(input logic [31:0] value);
    if (int'(value[21:16]) >= CodewordBits) return 1'b1;
    return value[30] && (int'(value[29:24]) >= CodewordBits || value[29:24] == value[21:16]);
  endfunction

  // Apply one local write to the model, return whether it answers SLVERR
  function automatic logic model_write(input logic [15:0] addr, input logic [31:0] data,
                                       input logic [3:0] strb, output logic [31:0] err_clear,
                                       output logic [IrqBits-1:0] irq_clear, output string why);
    logic [31:0] mask;
    int index;
    mask = strobe_mask(strb);
    err_clear = '0;
    irq_clear = '0;
    why = "";
    index = find_reg(addr);
    if (addr[1:0] != 2'b00) begin
      why = "unaligned";
      count_unaligned++;
      return 1'b1;
    end
    if (is_guardian(addr)) begin
      why = "guardian";
      count_guardian++;
      return 1'b1;
    end
    if (index < 0) begin
      why = "unmapped";
      count_unmapped++;
      return 1'b1;
    end
    if (strb != 4'hF && strb != 4'h0) count_partial_strobe++;
    unique case (reg_map[index].kind)
      KindRo: begin
        why = "read-only";
        count_read_only++;
        return 1'b1;
      end
      KindWo: begin
        if (strb[0]) begin
          m_cmd_expect = 1'b1;
          m_cmd_value  = data[3:0];
          count_cmd++;
        end
      end
      KindCfg: begin
        if (poc.state != POC_CONFIG) begin
          why = "locked";
          count_locked++;
          return 1'b1;
        end
        m_val[addr] = (m_val[addr] & ~mask | data & mask) & reg_map[index].mask;
        count_cfg_write++;
      end
      KindRw: begin
        m_val[addr] = (m_val[addr] & ~mask | data & mask) & reg_map[index].mask;
        if (addr inside {16'h210, 16'h214, 16'h218}) w_timer_written[int'(addr[3:2])] = 1'b1;
      end
      KindClear: begin
        for (int lane = 0; lane < 3; lane++) w_chan_clear[int'(addr == 16'h030)][lane] = strb[lane];
      end
      KindMts: begin
        w_mts_request = data[1:0] & {2{strb[0]}};
        w_mts_clear = {data[9:8] & {2{strb[1]}}, data[2] & strb[0]};
      end
      KindEccCfg: begin
        logic [31:0] value;
        value = (m_val[addr] & ~mask | data & mask) & reg_map[index].mask;
        if (int'(value) > ScrubIntervalLimit) begin
          why = "scrub interval above the limit";
          count_ecc_refused++;
          return 1'b1;
        end
        m_val[addr] = value;
      end
      KindEccCount: begin
        w_ecc_count_clear = {strb[3] || strb[2], strb[1] || strb[0]};
        count_ecc_count_clear++;
      end
      KindEccInject: begin
        logic [31:0] value;
        logic [31:0] held;
        held = m_val[addr];
        if (inject_done && !m_inject_renewed) held[31] = 1'b0;
        value = (held & ~mask | data & mask) & reg_map[index].mask;
        if (inject_bad(value)) begin
          why = "injection bit position refused";
          count_ecc_refused++;
          return 1'b1;
        end
        m_val[addr] = value;
        w_inject_written = 1'b1;
      end
      default: begin
        if (addr == 16'h00C) err_clear = data & mask & reg_map[index].mask;
        else if (addr == 16'h028) w_wakeup_clear = data[9:8] & {2{strb[1]}};
        else irq_clear = IrqBits'(data & mask & reg_map[index].mask);
      end
    endcase
    return 1'b0;
  endfunction

  // Model step and checks at every clock edge, on the values before the edge
  always @(posedge clk) begin
    logic [31:0] value;
    logic err;
    string why;
    logic [31:0] err_clear;
    logic [IrqBits-1:0] irq_clear;
    logic [13:0] err_set;
    logic [IrqBits-1:0] irq_set;
    logic [13:0] err_now;
    logic cs_sample;
    logic [31:0] timer_before[3];
    logic [23:0] left_before;
    logic [13:0] cycle_len_before;
    logic [1:0] timer_fire;
    logic rel_fire;
    edge_count++;
    if (edge_count > max_cycles) fail("cycle watchdog expired");

    aw_fired = awvalid && awready;
    w_fired  = wvalid && wready;
    ar_fired = arvalid && arready;
    b_fired  = bvalid && bready;
    r_fired  = rvalid && rready;

    if (!rst_n) begin
      // Check outputs in reset
      if (awready || wready || arready) fail("ready asserted in reset");
      if (bvalid || rvalid || cmd_valid || rbus_req.valid || irq != 2'b00 || mts_pending != 2'b00 ||
          ecc_ctrl != '0) begin
        fail("response, command, bus request or interrupt active in reset");
      end
      model_reset();
      clear_tracking();
      if (cfg !== model_cfg()) fail("cfg_o differs from reset values in reset");
      first_high_edge = -1;
    end else begin
      if (first_high_edge < 0) first_high_edge = edge_count;

      // Check level outputs against the model
      if (cfg !== model_cfg()) begin
        fail($sformatf("cfg_o %h expected %h", cfg, model_cfg()));
      end
      if (irq !== model_irq()) begin
        fail($sformatf(
             "irq_o %b expected %b (status %h enable %h line %h)",
             irq,
             model_irq(),
             m_val[16'h200],
             m_val[16'h204],
             m_val[16'h208]
             ));
      end
      if (irq[0]) count_irq_line[0]++;
      if (irq[1]) count_irq_line[1]++;
      if (mts_pending !== m_mts_request) begin
        fail($sformatf("mts_pending_o %b expected %b", mts_pending, m_mts_request));
      end
      if (ecc_ctrl !== model_ecc_ctrl()) begin
        fail($sformatf("ecc_ctrl_o %h expected %h", ecc_ctrl, model_ecc_ctrl()));
      end

      // Check response timing and unexpected responses
      if (bvalid && !exp_b.valid) fail("B response without an accepted write");
      if (rvalid && !exp_r.valid) fail("R response without an accepted read");
      if (exp_b.valid && exp_b.due == edge_count && !bvalid) fail({"B response late, ", exp_b.what});
      if (exp_r.valid && exp_r.due == edge_count && !rvalid) fail({"R response late, ", exp_r.what});
      if (exp_b.valid && exp_b.due > edge_count && bvalid) fail("B response early");
      if (exp_r.valid && exp_r.due > edge_count && rvalid) fail("R response early");
      if (bvalid && !bready) count_b_stall++;
      if (rvalid && !rready) count_r_stall++;

      // Sample the read accepted one clock ago
      if (rd_sample) begin
        model_read(rd_sample_addr, value, err, why);
        if (rd_sample_addr == 16'h020) m_member_hold = mem_status.members[63:32];
        if (rd_sample_addr == 16'h038) m_time_hold = cycle_status_now();
        if (rd_sample_addr == 16'h024 && last_read_addr == 16'h020) count_member_pair++;
        if (rd_sample_addr == 16'h03C && last_read_addr == 16'h038) count_time_pair++;
        last_read_addr = rd_sample_addr;
        exp_r = '{
            valid: 1'b1,
            data: value,
            resp: err ? SlvErr : Okay,
            due: edge_count + 1,
            what: $sformatf("read %h %s", rd_sample_addr, why)
        };
        rd_sample = 1'b0;
      end

      // Keep the timers as they stood before this clock's write, which decides their firing
      timer_before[0] = m_val[16'h210];
      timer_before[1] = m_val[16'h214];
      timer_before[2] = m_val[16'h218];
      left_before = m_rel_left;
      cycle_len_before = m_val[16'h108][13:0];
      w_timer_written = '0;
      w_chan_clear = '{default: '0};
      w_mts_request = '0;
      w_mts_clear = '0;
      w_wakeup_clear = '0;
      w_ecc_count_clear = '0;
      w_inject_written = 1'b0;

      // Apply the write accepted one clock ago
      err_clear = '0;
      irq_clear = '0;
      if (wr_apply) begin
        err = model_write(wr_apply_addr, wr_apply_data, wr_apply_strb, err_clear, irq_clear, why);
        exp_b = '{
            valid: 1'b1,
            data: '0,
            resp: err ? SlvErr : Okay,
            due: edge_count + 1,
            what: $sformatf("write %h %s", wr_apply_addr, why)
        };
        if (|(err_clear[13:0] & m_val[16'h00C][13:0]) ||
            |(irq_clear & m_val[16'h200][IrqBits-1:0])) begin
          count_w1c_clear++;
        end
        wr_apply = 1'b0;
      end

      // Check that a command reaches the POC in the clock its write takes effect
      if (cmd_valid) cmd_edges.push_back(edge_count);
      if (cmd_valid !== m_cmd_expect) begin
        fail($sformatf("cmd_valid_o %b expected %b", cmd_valid, m_cmd_expect));
      end
      if (cmd_valid && cmd !== stg_poc_cmd_e'(m_cmd_value)) begin
        fail($sformatf("cmd_o %0d expected %0d", cmd, m_cmd_value));
      end
      m_cmd_expect = 1'b0;

      // Collect events of this cycle
      cs_sample = m_correction_seen && (tbv.cycle_start || !tbv.running);
      err_set = '0;
      err_set[0] = cmd_refused;
      err_set[1] = cfg_err;
      err_set[2] = cs_sample && cs.few_readings;
      err_set[3] = cs_sample && cs.missing_sync;
      err_set[4] = cs_sample && cs.offset_clamped;
      err_set[5] = cs_sample && cs.rate_clamped;
      err_set[6] = lock_late || mh_evt.lock_late;
      err_set[7] = enc_underrun[0];
      err_set[8] = enc_underrun[1];
      err_set[9] = mh_evt.tbuf_overrun;
      err_set[10] = mh_evt.ibf_refused;
      err_set[11] = mh_evt.obf_refused;
      err_set[12] = mh_evt.fifo_overflow;
      err_set[13] = corr_fail;
      err_now = m_val[16'h00C][13:0] & ~err_clear[13:0];
      irq_set = '0;
      irq_set[0] = tbv.running && tbv.cycle_start;
      irq_set[1] = mh_evt.rx_done;
      irq_set[2] = mh_evt.tx_done;
      irq_set[3] = mh_evt.fifo_not_empty;
      irq_set[4] = poc.state != m_prev_state;
      irq_set[5] = |(err_set & ~err_now);
      irq_set[6] = mh_evt.ibf_done;
      irq_set[7] = mh_evt.obf_done;
      irq_set[8] = corr_fail;
      if (irq_set[5]) count_error_set++;

      // Fire the absolute timers from the registers before the write
      for (int k = 0; k < 2; k++) begin
        timer_fire[k] = timer_before[k][31] && tbv.running && tbv.mtick &&
            tbv.mt_in_cycle == timer_before[k][13:0] && timer_before[k][13:0] < cycle_len_before &&
            timer_selects(timer_before[k], tbv.cycle);
        if (timer_fire[k]) begin
          count_timer_fire[k]++;
          if (w_timer_written[k]) count_timer_write_fire++;
          if (!timer_before[k][30] && !w_timer_written[k]) begin
            m_val[16'h210+16'(4*k)][31] = 1'b0;
            count_timer_single++;
          end
        end
      end
      irq_set[9]  = timer_fire[0];
      irq_set[10] = timer_fire[1];

      // Count the relative timer down, then let a write restart or stop it
      rel_fire = 1'b0;
      if (timer_before[2][31] && tbv.mtick) begin
        if (left_before <= 24'd1) begin
          rel_fire = 1'b1;
          count_rel_fire++;
          if (w_timer_written[2]) count_timer_write_fire++;
          if (timer_before[2][30]) begin
            m_rel_left = timer_before[2][23:0];
          end else begin
            m_rel_left = '0;
            if (!w_timer_written[2]) m_val[16'h218][31] = 1'b0;
            count_rel_single++;
          end
        end else begin
          m_rel_left = left_before - 24'd1;
        end
      end
      if (w_timer_written[2]) m_rel_left = m_val[16'h218][31] ? m_val[16'h218][23:0] : '0;
      irq_set[11] = rel_fire;

      // Membership, wakeup and guardian events
      if (mem_status.update) count_member_update++;
      irq_set[12] = mem_status.update && mem_status.changed;
      irq_set[13] = mem_status.minority;
      if (poc_evt.wakeup_done) begin
        m_wakeup_result = poc_evt.wakeup_result;
        count_wakeup++;
      end
      m_val[16'h028][9:8] = m_val[16'h028][9:8] & ~w_wakeup_clear | poc_evt.wus_rx;
      irq_set[14] = |poc_evt.wus_rx;
      irq_set[15] = poc_evt.wakeup_done;
      irq_set[16] = bg_evt.violation;
      irq_set[17] = |bg_evt.stuck;
      irq_set[18] = |bg_evt.babble;
      if (|bg_evt) count_bg_event++;
      irq_set[19] = cs_sample &&
          (cs.few_readings || cs.missing_sync || cs.offset_clamped || cs.rate_clamped);

      // Message RAM errors: counts cleared first, records taken while the status bit is clear
      // or cleared in this clock, and the injection disarmed unless rewritten in this clock
      irq_set[21] = mh_evt.ecc.corrected;
      irq_set[22] = mh_evt.ecc.uncorrectable;
      for (int kind = 0; kind < 2; kind++) begin
        logic event_now;
        logic status_before;
        event_now = kind == 0 ? mh_evt.ecc.corrected : mh_evt.ecc.uncorrectable;
        status_before = m_val[16'h200][21+kind];
        if (w_ecc_count_clear[kind]) m_ecc_count[kind] = '0;
        if (event_now) begin
          count_ecc_event[kind]++;
          if (m_ecc_count[kind] != 16'hFFFF) m_ecc_count[kind]++;
          if (!status_before || irq_clear[21+kind]) begin
            m_ecc_record[kind] = {1'b1, 16'b0, 3'(mh_evt.ecc.client), 1'b0, mh_evt.ecc.addr};
            count_ecc_record[kind]++;
            if (status_before) count_ecc_clear_meet[kind]++;
          end else begin
            count_ecc_held[kind]++;
          end
        end else if (irq_clear[21+kind]) begin
          m_ecc_record[kind][31] = 1'b0;
        end
      end
      // A done strobe reports a hit of the clock before, which a write in that clock replaced
      if (inject_done) begin
        count_inject_done++;
        if (!w_inject_written && !m_inject_renewed) m_val[16'h054][31] = 1'b0;
      end
      m_inject_renewed = w_inject_written;

      // Clear the channel error counters, then count the slot end
      for (int ch = 0; ch < 2; ch++) begin
        for (int kind = 0; kind < 3; kind++) begin
          if (w_chan_clear[ch][kind]) begin
            m_chan_err[ch][kind] = '0;
            count_chan_err_clear++;
          end
        end
      end
      if (slot_result_valid && tbv.running) begin
        for (int ch = 0; ch < 2; ch++) begin
          stg_chan_status_t status;
          logic [2:0] hit;
          status = ch == 0 ? slot_result.status_a : slot_result.status_b;
          hit = {status.boundary_err, status.content_err, status.syntax_err};
          for (int kind = 0; kind < 3; kind++) begin
            if (hit[kind] && m_chan_err[ch][kind] == 8'd255) count_chan_err_saturated++;
            if (hit[kind] && m_chan_err[ch][kind] != 8'd255) begin
              m_chan_err[ch][kind]++;
              irq_set[20] = 1'b1;
              count_chan_err++;
            end
          end
          if (status != '0) m_chan_slot[ch] = {9'b0, slot_result.cycle, 6'(status), slot_result.slot_id};
        end
      end

      // Media test symbol requests, receptions and the refusal outside NORMAL_ACTIVE
      if (|w_mts_request && poc.state != POC_NORMAL_ACTIVE) begin
        m_mts_refused = 1'b1;
        count_mts_refused++;
      end else begin
        m_mts_refused = m_mts_refused & ~w_mts_clear[0];
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (mts_sent[ch] && m_mts_request[ch]) count_mts_sent++;
        if (mts_sent[ch]) m_mts_request[ch] = 1'b0;
      end
      if (poc.state == POC_NORMAL_ACTIVE) m_mts_request = m_mts_request | w_mts_request;
      else m_mts_request = '0;
      m_mts_rx = m_mts_rx & ~w_mts_clear[2:1] | mts_rx;

      // Replace the sync list of the cycle that ended
      if (cs_sample) begin
        int parity;
        parity = int'(m_correction_cycle[0]);
        m_sync_count[parity] = m_pending_ids.size();
        m_sync_cycle[parity] = m_correction_cycle;
        m_offset_history[parity] = cs.offset;
        foreach (m_pending_ids[i]) m_sync_ids[parity][i] = m_pending_ids[i];
        count_sync_list++;
      end

      // Readings of a cycle never reach the list of another
      if (tbv.cycle_start || !tbv.running) m_pending_ids.delete();
      if (cs_reading.valid && m_pending_ids.size() < SyncEntries) m_pending_ids.push_back(cs_reading.slot);

      // Update the model registers
      m_val[16'h00C] = 32'(err_now | err_set);
      m_val[16'h200] = 32'(m_val[16'h200][IrqBits-1:0] & ~irq_clear | irq_set);
      m_prev_state   = poc.state;
      if (cs_sample) m_correction_seen = 1'b0;
      if (tbv.running && tbv.static_end) begin
        m_correction_seen  = 1'b1;
        m_correction_cycle = tbv.cycle;
      end
      if (cs_sample) count_cs_sample++;
      if (slot_result_valid) begin
        m_slot_status = {
          1'b0,
          slot_result.cycle,
          slot_result.channel,
          slot_result.delivered,
          slot_result.status_b,
          slot_result.status_a,
          slot_result.slot_id
        };
      end

      // Check the register bus request
      if (rbus_req.valid && !rbus_seen) begin
        rbus_seen = 1'b1;
        rbus_answered = 1'b0;
        rbus_cur = rbus_req;
        rbus_delay = $urandom_range(0, 3) == 0 ? $urandom_range(4, 12) : $urandom_range(0, 2);
        if (rbus_req.write) begin
          if (!fwd_w.valid || fwd_w.issued) fail("register bus write without a forwarded write");
          if (rbus_req.addr !== fwd_w.addr || rbus_req.wdata !== fwd_w.data ||
              rbus_req.wstrb !== fwd_w.strb) begin
            fail($sformatf(
                 "register bus write %h %h %h expected %h %h %h",
                 rbus_req.addr,
                 rbus_req.wdata,
                 rbus_req.wstrb,
                 fwd_w.addr,
                 fwd_w.data,
                 fwd_w.strb
                 ));
          end
          if (fwd_r.valid && !fwd_r.issued && fwd_r.accepted <= fwd_w.accepted) begin
            fail("forwarded write passed a read accepted no later");
          end
          fwd_w.issued = 1'b1;
        end else begin
          if (!fwd_r.valid || fwd_r.issued) fail("register bus read without a forwarded read");
          if (rbus_req.addr !== fwd_r.addr) begin
            fail($sformatf("register bus read %h expected %h", rbus_req.addr, fwd_r.addr));
          end
          if (fwd_w.valid && !fwd_w.issued && fwd_w.accepted < fwd_r.accepted) begin
            fail("forwarded read passed an earlier write");
          end
          fwd_r.issued = 1'b1;
        end
      end else if (rbus_req.valid && rbus_req !== rbus_cur) begin
        fail("register bus request changed before its response");
      end else if (!rbus_req.valid && rbus_seen && !rbus_answered) begin
        fail("register bus request dropped before its response");
      end

      // Observe handshakes of this edge
      if (aw_fired) begin
        tb_aw_got  = 1'b1;
        tb_aw_addr = awaddr;
        tb_aw_edge = edge_count;
      end
      if (w_fired) begin
        tb_w_got  = 1'b1;
        tb_w_data = wdata;
        tb_w_strb = wstrb;
        tb_w_edge = edge_count;
      end
      if (tb_aw_got && tb_w_got) begin
        if (tb_aw_edge < tb_w_edge) count_aw_first++;
        else if (tb_w_edge < tb_aw_edge) count_w_first++;
        else count_together++;
        if (is_forwarded(tb_aw_addr)) begin
          fwd_w = '{
              valid: 1'b1,
              issued: 1'b0,
              addr: tb_aw_addr,
              data: tb_w_data,
              strb: tb_w_strb,
              accepted: edge_count
          };
          count_forward++;
          if (is_guardian(tb_aw_addr)) count_guardian++;
        end else begin
          wr_apply = 1'b1;
          wr_apply_addr = tb_aw_addr;
          wr_apply_data = tb_w_data;
          wr_apply_strb = tb_w_strb;
        end
        last_write_done_edge = edge_count;
        last_write_done_addr = tb_aw_addr;
        tb_aw_got = 1'b0;
        tb_w_got = 1'b0;
      end
      if (ar_fired) begin
        if (last_write_done_edge == edge_count && last_write_done_addr == araddr) begin
          if (is_forwarded(araddr)) count_same_forward++;
          else if (find_reg(araddr) >= 0) count_same_local++;
        end
        if (is_forwarded(araddr)) begin
          fwd_r = '{
              valid: 1'b1,
              issued: 1'b0,
              addr: araddr,
              data: '0,
              strb: '0,
              accepted: edge_count
          };
          count_forward++;
        end else begin
          rd_sample = 1'b1;
          rd_sample_addr = araddr;
        end
      end
      if (b_fired) begin
        if (bresp !== exp_b.resp) begin
          fail($sformatf("%s: BRESP %b expected %b", exp_b.what, bresp, exp_b.resp));
        end
        last_bresp  = bresp;
        exp_b.valid = 1'b0;
        writes_done++;
        ops_done++;
      end
      if (r_fired) begin
        if (rresp !== exp_r.resp || rdata !== exp_r.data) begin
          fail($sformatf(
               "%s: RDATA %h RRESP %b expected %h %b",
               exp_r.what,
               rdata,
               rresp,
               exp_r.data,
               exp_r.resp
               ));
        end
        last_rdata  = rdata;
        last_rresp  = rresp;
        exp_r.valid = 1'b0;
        reads_done++;
        ops_done++;
      end
    end
  end

  // Answer the register bus after a random latency
  task automatic respond_rbus();
    logic err;
    logic [31:0] data;
    logic [31:0] mask;
    rbus_rsp = '0;
    if (!rst_n || !rbus_seen) return;
    if (rbus_answered) begin
      rbus_seen = 1'b0;
      return;
    end
    if (rbus_delay > 0) begin
      rbus_delay--;
      return;
    end
    err = is_guardian(rbus_cur.addr) || $urandom_range(0, 99) < rbus_err_percent;
    if (err) count_forward_err++;
    if (!mh_mem.exists(rbus_cur.addr)) mh_mem[rbus_cur.addr] = $urandom;
    data = mh_mem[rbus_cur.addr];
    if (rbus_cur.write) begin
      mask = strobe_mask(rbus_cur.wstrb);
      if (!err) mh_mem[rbus_cur.addr] = data & ~mask | rbus_cur.wdata & mask;
      exp_b = '{
          valid: 1'b1,
          data: '0,
          resp: err ? SlvErr : Okay,
          due: edge_count + 2,
          what: $sformatf("forwarded write %h", rbus_cur.addr)
      };
      fwd_w.valid = 1'b0;
    end else begin
      exp_r = '{
          valid: 1'b1,
          data: err ? '0 : data,
          resp: err ? SlvErr : Okay,
          due: edge_count + 2,
          what: $sformatf("forwarded read %h", rbus_cur.addr)
      };
      fwd_r.valid = 1'b0;
    end
    rbus_rsp.valid = 1'b1;
    rbus_rsp.err   = err;
    rbus_rsp.rdata = $urandom;
    if (!rbus_cur.write && !err) rbus_rsp.rdata = data;
    rbus_answered = 1'b1;
  endtask

  // Drive the AXI channels, all inputs change on the falling edge
  task automatic drive_axi();
    // Drive noise in reset, nothing may be accepted
    if (!rst_n) begin
      write_busy = 1'b0;
      read_busy = 1'b0;
      aw_sent = 1'b0;
      w_sent = 1'b0;
      ar_sent = 1'b0;
      awvalid = reset_noise && $urandom_range(0, 1) == 1;
      wvalid = reset_noise && $urandom_range(0, 1) == 1;
      arvalid = reset_noise && $urandom_range(0, 1) == 1;
      awaddr = 16'($urandom);
      araddr = 16'($urandom);
      bready = 1'b0;
      rready = 1'b0;
      return;
    end
    if (first_high_edge < 0) begin
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      return;
    end

    // Write channel
    if (write_busy) begin
      if (aw_fired && awvalid) aw_sent = 1'b1;
      if (w_fired && wvalid) w_sent = 1'b1;
    end
    if (b_fired && write_busy && aw_sent && w_sent) write_busy = 1'b0;
    if (!write_busy && write_queue.size() > 0) begin
      write_op = write_queue.pop_front();
      write_busy = 1'b1;
      aw_sent = 1'b0;
      w_sent = 1'b0;
      write_wait = 0;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    if (write_busy) begin
      write_wait++;
      if (write_wait > 5000) fail("write never completed");
      if (!aw_sent) begin
        if (write_op.aw_delay > 0) write_op.aw_delay--;
        else begin
          awvalid = 1'b1;
          awaddr  = write_op.addr;
        end
      end
      if (!w_sent) begin
        if (write_op.w_delay > 0) write_op.w_delay--;
        else begin
          wvalid = 1'b1;
          wdata  = write_op.data;
          wstrb  = write_op.strb;
        end
      end
    end
    bready = $urandom_range(0, 99) < bready_percent;

    // Read channel
    if (read_busy && ar_fired && arvalid) ar_sent = 1'b1;
    if (r_fired && read_busy && ar_sent) read_busy = 1'b0;
    if (!read_busy && read_queue.size() > 0) begin
      read_op   = read_queue.pop_front();
      read_busy = 1'b1;
      ar_sent   = 1'b0;
      read_wait = 0;
    end
    arvalid = 1'b0;
    if (read_busy) begin
      read_wait++;
      if (read_wait > 5000) fail("read never completed");
      if (!ar_sent) begin
        if (read_op.a_delay > 0) read_op.a_delay--;
        else begin
          arvalid = 1'b1;
          araddr  = read_op.addr;
        end
      end
    end
    rready = $urandom_range(0, 99) < rready_percent;
  endtask

  // Status input stimulus
  logic random_stimulus = 1'b0;
  logic random_poc_state = 1'b0;

  // Time base state of the random stimulus: a cycle of random length with a static segment end,
  // and macroticks every few clocks that keep counting while the schedule is stopped
  int tb_phase = 0;
  int tb_cycle_clocks = 100;
  int tb_static_clocks = 60;
  int tb_mt_clocks = 4;
  int tb_mt_phase = 0;

  task automatic drive_time_base();
    tbv.cycle_start = 1'b0;
    tbv.static_end = 1'b0;
    tbv.mtick = 1'b0;
    if ($urandom_range(0, 2999) == 0) tbv.running = !tbv.running;

    // Run only with a cycle length of 2 or more, and end each cycle before that many macroticks
    if (m_val[16'h108][13:0] < 14'd2) tbv.running = 1'b0;
    tb_mt_phase++;
    if (tb_mt_phase >= tb_mt_clocks) begin
      tb_mt_phase = 0;
      tbv.mtick = 1'b1;
      tbv.mt_in_cycle = tbv.mt_in_cycle + 14'd1;
    end
    // Hold the position at 0 while stopped, as the time base shows it then
    if (!tbv.running) begin
      tb_phase = 0;
      tbv.ut_in_cycle = '0;
      tbv.mt_in_cycle = '0;
      tbv.cycle = '0;
      tbv.segment = SEG_STATIC;
      return;
    end
    tb_phase++;
    tbv.ut_in_cycle = 21'(tb_phase);
    if (tb_phase >= tb_cycle_clocks || tbv.mt_in_cycle >= m_val[16'h108][13:0]) begin
      tb_phase = 0;
      tb_mt_phase = 0;
      tb_cycle_clocks = $urandom_range(40, 200);
      tb_static_clocks = tb_cycle_clocks * 6 / 10;
      tb_mt_clocks = $urandom_range(2, 6);
      tbv.cycle_start = 1'b1;
      tbv.mtick = 1'b1;
      tbv.mt_in_cycle = '0;
      tbv.ut_in_cycle = '0;
      tbv.cycle = tbv.cycle + 6'd1;
    end
    if (tb_phase == tb_static_clocks) tbv.static_end = 1'b1;
    tbv.segment = tb_phase < tb_static_clocks ? SEG_STATIC :
        tb_phase < tb_cycle_clocks - 8 ? SEG_SYMBOL : SEG_NIT;
  endtask

  task automatic drive_status();
    stg_poc_state_e states[7];
    states = '{
        POC_CONFIG,
        POC_READY,
        POC_WAKEUP,
        POC_STARTUP,
        POC_NORMAL_ACTIVE,
        POC_NORMAL_PASSIVE,
        POC_HALT
    };
    if (!rst_n) begin
      mem_status = '0;
      cs_reading = '0;
      inject_done = 1'b0;
      poc_evt = '0;
      bg_evt = '0;
      mts_sent = '0;
      mts_rx = '0;
    end
    if (random_poc_state && $urandom_range(0, 299) == 0) begin
      poc.state = $urandom_range(0, 2) == 0 ? POC_CONFIG : states[$urandom_range(0, 6)];
    end
    if (!random_stimulus) return;
    poc.startup = stg_startup_e'($urandom_range(0, 8));
    poc.coldstart_allowed = 1'($urandom_range(0, 1));
    poc.tb_run = 1'($urandom);
    cmd_refused = $urandom_range(0, 199) == 0;
    cfg_err = $urandom_range(0, 199) == 0;
    corr_fail = $urandom_range(0, 149) == 0;
    lock_late = $urandom_range(0, 249) == 0;
    enc_underrun = {$urandom_range(0, 249) == 0, $urandom_range(0, 249) == 0};
    if ($urandom_range(0, 99) == 0) fail_count = 4'($urandom);
    if ($urandom_range(0, 49) == 0) dec_idle = 2'($urandom);
    drive_time_base();
    tbv.stamp = 24'($urandom);
    if ($urandom_range(0, 29) == 0) begin
      cs = stg_cs_status_t'({$urandom, $urandom});
      cs.few_readings = $urandom_range(0, 2) == 0;
      cs.missing_sync = $urandom_range(0, 2) == 0;
      cs.offset_clamped = $urandom_range(0, 2) == 0;
      cs.rate_clamped = $urandom_range(0, 2) == 0;
    end

    // Slot results and sync readings come only while the schedule runs, in the static segment
    slot_result_valid = tbv.running && tb_phase > 0 && tb_phase < tb_static_clocks &&
        $urandom_range(0, 7) == 0 &&
        m_val[16'h108][25:16] >= 10'd2;
    slot_result = stg_slot_result_t'({$urandom, $urandom, $urandom});
    slot_result.slot_id = random_static_slot();
    if ($urandom_range(0, 1) == 0) slot_result.status_a = '0;
    if ($urandom_range(0, 1) == 0) slot_result.status_b = '0;
    cs_reading = '0;
    if (tbv.running && tb_phase > 0 && tb_phase < tb_static_clocks && $urandom_range(0, 11) == 0) begin
      cs_reading.valid = 1'b1;
      cs_reading.slot = 10'($urandom);
      cs_reading.odd = tbv.cycle[0];
      cs_reading.deviation = 16'($urandom);
    end
    mh_evt = '0;
    mh_evt.rx_done = $urandom_range(0, 59) == 0;
    mh_evt.tx_done = $urandom_range(0, 59) == 0;
    mh_evt.fifo_not_empty = $urandom_range(0, 9) == 0;
    mh_evt.fifo_overflow = $urandom_range(0, 299) == 0;
    mh_evt.ibf_done = $urandom_range(0, 99) == 0;
    mh_evt.obf_done = $urandom_range(0, 99) == 0;
    mh_evt.ibf_refused = $urandom_range(0, 299) == 0;
    mh_evt.obf_refused = $urandom_range(0, 299) == 0;
    mh_evt.tbuf_overrun = $urandom_range(0, 299) == 0;
    mh_evt.fetch_underrun = $urandom_range(0, 99) == 0;
    mh_evt.lock_late = $urandom_range(0, 299) == 0;
    if ($urandom_range(0, 29) == 0) begin
      mh_evt.ecc.corrected = $urandom_range(0, 2) != 0;
      mh_evt.ecc.uncorrectable = !mh_evt.ecc.corrected;
      mh_evt.ecc.addr = 11'($urandom);
      mh_evt.ecc.client = stg_ecc_client_e'($urandom_range(0, 4));
    end
    if ($urandom_range(0, 499) == 0) init_busy = !init_busy;
    inject_done = ecc_ctrl.inject_armed && $urandom_range(0, 39) == 0;

    // The membership unit holds the vector, which changes only with its update strobe at a cycle
    // start, and is 0 after a reset
    mem_status.update = 1'b0;
    mem_status.changed = 1'b0;
    mem_status.minority = 1'b0;
    if (rst_n && tbv.cycle_start && $urandom_range(0, 1) == 0) begin
      mem_status.update = 1'b1;
      mem_status.changed = $urandom_range(0, 1) == 0;
      mem_status.minority = $urandom_range(0, 3) == 0;
      if (mem_status.changed) mem_status.members = {$urandom, $urandom};
    end

    // Wakeup, guardian and media test symbol events
    poc_evt = '0;
    poc_evt.wakeup_done = $urandom_range(0, 399) == 0;
    poc_evt.wakeup_result = stg_wakeup_e'($urandom_range(0, 3));
    poc_evt.wus_rx = $urandom_range(0, 199) == 0 ? 2'($urandom) : 2'b00;
    bg_evt = '0;
    bg_evt.violation = $urandom_range(0, 399) == 0;
    bg_evt.stuck = $urandom_range(0, 399) == 0 ? 2'($urandom) : 2'b00;
    bg_evt.babble = $urandom_range(0, 399) == 0 ? 2'($urandom) : 2'b00;
    mts_sent = '0;
    if (tbv.segment == SEG_SYMBOL && $urandom_range(0, 3) == 0) mts_sent = mts_pending & 2'($urandom);
    mts_rx = $urandom_range(0, 99) == 0 ? 2'($urandom) : 2'b00;
  endtask

  // Reset requests from the test sequence
  int reset_request = 0;

  always @(negedge clk) begin
    if (reset_request > 0) begin
      rst_n = 1'b0;
      reset_request--;
      if (reset_request == 0) count_resets++;
    end else begin
      rst_n = 1'b1;
    end
    drive_status();
    drive_axi();
    respond_rbus();
  end

  // Sequence helpers, all waiting on the falling edge

  task automatic wait_idle();
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
      if (guard > 20000) fail("manager never went idle");
    end while (write_busy || read_busy || write_queue.size() > 0 || read_queue.size() > 0 ||
               exp_b.valid || exp_r.valid || fwd_w.valid || fwd_r.valid || wr_apply || rd_sample);
  endtask

  function automatic axi_op_t make_op(input logic write, input logic [15:0] addr,
                                      input logic [31:0] data, input logic [3:0] strb);
    axi_op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.aw_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0;
    op.w_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0;
    op.a_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0;
    return op;
  endfunction

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int done_before;
    done_before = writes_done;
    write_queue.push_back(make_op(1'b1, addr, data, strb));
    wait_idle();
    if (writes_done != done_before + 1) fail($sformatf("write %h lost", addr));
    resp = last_bresp;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int done_before;
    done_before = reads_done;
    read_queue.push_back(make_op(1'b0, addr, '0, '0));
    wait_idle();
    if (reads_done != done_before + 1) fail($sformatf("read %h lost", addr));
    data = last_rdata;
    resp = last_rresp;
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] resp);
    logic [1:0] got;
    axi_write(addr, data, strb, got);
    if (got !== resp) fail($sformatf("write %h answered %b, expected %b", addr, got, resp));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] data,
                             input logic [1:0] resp);
    logic [31:0] got;
    logic [ 1:0] got_resp;
    axi_read(addr, got, got_resp);
    if (got_resp !== resp || (resp == Okay && got !== data)) begin
      fail($sformatf("read %h gave %h %b, expected %h %b", addr, got, got_resp, data, resp));
    end
  endtask

  task automatic set_state(input stg_poc_state_e state);
    @(negedge clk);
    poc.state = state;
    @(negedge clk);
  endtask

  // Pulse one event input for a clock
  task automatic pulse(input int which);
    @(negedge clk);
    unique case (which)
      0: cmd_refused = 1'b1;
      1: cfg_err = 1'b1;
      2: corr_fail = 1'b1;
      3: lock_late = 1'b1;
      4: enc_underrun = 2'b01;
      5: enc_underrun = 2'b10;
      6: mh_evt.tbuf_overrun = 1'b1;
      7: mh_evt.ibf_refused = 1'b1;
      8: mh_evt.obf_refused = 1'b1;
      9: mh_evt.fifo_overflow = 1'b1;
      10: mh_evt.rx_done = 1'b1;
      11: mh_evt.tx_done = 1'b1;
      12: mh_evt.ibf_done = 1'b1;
      13: mh_evt.obf_done = 1'b1;
      14: tbv.cycle_start = 1'b1;
      17: tbv.static_end = 1'b1;
      18: tbv.running = 1'b0;
      15: slot_result_valid = 1'b1;
      default: mh_evt.lock_late = 1'b1;
    endcase
    @(negedge clk);
    cmd_refused = 1'b0;
    cfg_err = 1'b0;
    corr_fail = 1'b0;
    lock_late = 1'b0;
    enc_underrun = 2'b00;
    mh_evt = '0;
    tbv.cycle_start = 1'b0;
    tbv.static_end = 1'b0;
    slot_result_valid = 1'b0;
  endtask

  // A slot number within the configured static segment
  function automatic logic [10:0] random_static_slot();
    int slots;
    slots = int'(m_val[16'h108][25:16]);
    return 11'($urandom_range(1, slots < 1 ? 1 : slots));
  endfunction

  function automatic logic [31:0] timer_word(input logic enable, input logic continuous,
                                             input logic [2:0] repetition,
                                             input logic [5:0] cycle_base,
                                             input logic [13:0] macrotick);
    return {enable, continuous, 3'b0, repetition, 2'b0, cycle_base, 2'b0, macrotick};
  endfunction

  // One static slot end with the given channel status
  task automatic slot_end(input logic [5:0] status_a, input logic [5:0] status_b,
                          input logic [10:0] slot, input logic [5:0] cycle);
    @(negedge clk);
    slot_result = '0;
    slot_result.status_a = status_a;
    slot_result.status_b = status_b;
    slot_result.slot_id = slot;
    slot_result.cycle = cycle;
    slot_result_valid = 1'b1;
    @(negedge clk);
    slot_result_valid = 1'b0;
  endtask

  // One macrotick start showing the given macrotick
  task automatic macrotick_at(input logic [13:0] macrotick);
    @(negedge clk);
    tbv.mtick = 1'b1;
    tbv.mt_in_cycle = macrotick;
    @(negedge clk);
    tbv.mtick = 1'b0;
  endtask

  // Pick an address for random traffic
  function automatic logic [15:0] random_addr();
    int pick;
    logic [15:0] addr;
    pick = $urandom_range(0, 99);
    if (pick < 55) begin
      addr = reg_map[$urandom_range(0, reg_map.size()-1)].offset;
    end else if (pick < 75) begin
      addr = $urandom_range(0, 1) == 0 ? 16'h0400 + 16'($urandom_range(0, 3) * 4) :
          16'h1000 + 16'($urandom_range(0, 3) * 4);
      if ($urandom_range(0, 3) == 0) addr = 16'h0400 + 16'($urandom_range(0, 63) * 4);
      if ($urandom_range(0, 3) == 0) addr = 16'h1000 + 16'($urandom_range(0, 255) * 4);
    end else if (pick < 83) begin
      addr = 16'h0800 + 16'($urandom_range(0, 255) * 4);
    end else if (pick < 92) begin
      addr = 16'($urandom) & 16'hFFFC;
    end else if (pick < 97) begin
      addr = reg_map[$urandom_range(0, reg_map.size()-1)].offset + 16'($urandom_range(1, 3));
    end else begin
      addr = $urandom_range(0, 1) == 0 ? 16'h0400 + 16'($urandom_range(0, 255)) :
          16'h1000 + 16'($urandom_range(0, 1023));
      addr[1:0] = 2'($urandom_range(1, 3));
    end
    return addr;
  endfunction

  function automatic logic [3:0] random_strb();
    return $urandom_range(0, 2) == 0 ? 4'($urandom) : 4'hF;
  endfunction

  // Random traffic with random status inputs and resets in mid traffic
  task automatic run_random(input int count, input logic with_resets);
    int issued;
    int last_report;
    axi_op_t op;
    random_stimulus = 1'b1;
    random_poc_state = 1'b1;
    issued = 0;
    last_report = 0;
    while (issued < count) begin
      @(negedge clk);
      if (write_queue.size() < 2 && $urandom_range(0, 2) == 0) begin
        op = make_op(1'b1, random_addr(), $urandom, random_strb());
        if (op.addr == 16'h004) op.data = 32'($urandom_range(0, 15));

        // Keep most timer settings within reach of the short cycles of the stimulus
        if (op.addr inside {16'h210, 16'h214} && $urandom_range(0, 3) != 0) begin
          op.data[13:0]  = 14'($urandom_range(0, 60));
          op.data[26:24] = 3'($urandom_range(0, 2));
        end
        if (op.addr == 16'h218 && $urandom_range(0, 3) != 0) op.data[23:0] = 24'($urandom_range(0, 30));
        write_queue.push_back(op);
        issued++;
      end
      if (read_queue.size() < 2 && $urandom_range(0, 2) == 0) begin
        read_queue.push_back(make_op(1'b0, random_addr(), '0, '0));
        issued++;
      end
      bready_percent = $urandom_range(0, 9) == 0 ? $urandom_range(5, 100) : bready_percent;
      rready_percent = $urandom_range(0, 9) == 0 ? $urandom_range(5, 100) : rready_percent;
      if (with_resets && $urandom_range(0, 2999) == 0) begin
        count_traffic_resets++;
        write_queue.delete();
        read_queue.delete();
        reset_noise   = 1'b1;
        reset_request = $urandom_range(1, 6);
        wait (reset_request == 0);
        @(negedge clk);
        reset_noise = 1'b0;
      end
      if (issued / 10000 != last_report) begin
        last_report = issued / 10000;
        $display("[%0d] %0d accesses issued, %0d done, %0d resets", edge_count, issued, ops_done,
                 count_traffic_resets);
      end
    end
    wait_idle();
    random_stimulus  = 1'b0;
    random_poc_state = 1'b0;
  endtask

  // Reset values, reset noise and an access in the first cycle after reset
  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] reset round %0d", edge_count, round);
      reset_noise   = 1'b1;
      reset_request = 5 + round;
      wait (reset_request == 0);
      reset_noise = 1'b0;

      // Queue a write, a read and check they are accepted at the first possible edge
      write_queue.push_back('{write: 1'b1, addr: 16'h204, data: 32'h0000_0155, strb: 4'hF,
                            aw_delay: 0, w_delay: 0, a_delay: 0});
      read_queue.push_back('{write: 1'b0, addr: 16'h104, data: '0, strb: '0, aw_delay: 0,
                           w_delay: 0, a_delay: 0});
      wait (first_high_edge >= 0);
      @(posedge clk);
      #1;
      if (!wr_apply || !rd_sample) begin
        fail("access presented in the first cycle after reset was not accepted at once");
      end
      count_first_cycle++;
      wait_idle();

      // Read every register and compare with the reset values of the map
      foreach (reg_map[index]) begin
        if (reg_map[index].kind inside {KindRo, KindWo} && reg_map[index].offset != 16'h000) begin
          axi_read(reg_map[index].offset, data, resp);
        end else if (reg_map[index].offset == 16'h204) begin
          expect_read(16'h204, 32'h0000_0155, Okay);
        end else if (reg_map[index].offset == 16'h00C || reg_map[index].offset == 16'h200) begin
          expect_read(reg_map[index].offset, 32'h0, Okay);
        end else begin
          expect_read(reg_map[index].offset, reg_map[index].reset_value, Okay);
        end
      end
      expect_read(16'h104, 32'h0000_0350, Okay);
      axi_write(16'h204, 32'h0, 4'hF, resp);
    end
  endtask

  // Directed register checks
  task automatic test_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] value;

    $display("[%0d] configuration registers in CONFIG", edge_count);
    set_state(POC_CONFIG);
    foreach (reg_map[index]) begin
      if (reg_map[index].kind != KindCfg) continue;
      value = $urandom;
      expect_write(reg_map[index].offset, value, 4'hF, Okay);
      expect_read(reg_map[index].offset, value & reg_map[index].mask, Okay);
      expect_write(reg_map[index].offset, ~value, 4'b0101, Okay);
      expect_read(reg_map[index].offset,
                  (value & 32'hFF00_FF00 | ~value & 32'h00FF_00FF) & reg_map[index].mask, Okay);
      expect_write(reg_map[index].offset, '1, 4'b0000, Okay);
      expect_write(reg_map[index].offset, '1, 4'b1000, Okay);
      expect_write(reg_map[index].offset, '1, 4'hF, Okay);
      expect_read(reg_map[index].offset, reg_map[index].mask, Okay);
    end

    $display("[%0d] configuration locked outside CONFIG", edge_count);
    for (int state = 1; state < 7; state++) begin
      set_state(stg_poc_state_e'(state));
      foreach (reg_map[index]) begin
        if (reg_map[index].kind != KindCfg) continue;
        expect_write(reg_map[index].offset, 32'h0, 4'hF, SlvErr);
        expect_read(reg_map[index].offset, reg_map[index].mask, Okay);
      end
    end
    set_state(POC_CONFIG);
    foreach (reg_map[index]) begin
      if (reg_map[index].kind == KindCfg) begin
        expect_write(reg_map[index].offset, $urandom, 4'hF, Okay);
      end
    end

    $display("[%0d] read-only, unmapped, unaligned and guardian accesses", edge_count);
    foreach (reg_map[index]) begin
      if (reg_map[index].kind == KindRo) begin
        expect_write(reg_map[index].offset, '1, 4'hF, SlvErr);
      end
      expect_read(reg_map[index].offset + 16'd1, '0, SlvErr);
      expect_write(reg_map[index].offset + 16'd2, '1, 4'hF, SlvErr);
    end
    expect_read(16'h0000, 32'h5354_0100, Okay);
    foreach (reg_map[index]) begin
      if (reg_map[index].kind == KindRo) begin
        axi_read(reg_map[index].offset, data, resp);
      end
    end
    for (int index = 0; index < 16; index++) begin
      expect_read(16'h0800 + 16'(index * 68), '0, SlvErr);
      expect_write(16'h0800 + 16'(index * 68), '1, 4'hF, SlvErr);
    end
    expect_read(16'h0BFC, '0, SlvErr);
    expect_write(16'h0BFC, '1, 4'hF, SlvErr);
    foreach (reg_map[index]) begin
      expect_read(reg_map[index].offset ^ 16'h2000, '0, SlvErr);
    end
    expect_read(16'h0058, '0, SlvErr);
    expect_read(16'h0130, '0, SlvErr);
    expect_read(16'h020C, '0, SlvErr);
    expect_read(16'h0220, '0, SlvErr);
    expect_read(16'h0318, '0, SlvErr);
    expect_read(16'h031C, '0, SlvErr);
    expect_read(16'h0360, '0, SlvErr);
    expect_write(16'h0058, '1, 4'hF, SlvErr);
    expect_write(16'h0220, '1, 4'hF, SlvErr);
    expect_write(16'h0360, '1, 4'hF, SlvErr);
    expect_read(16'h0500, '0, SlvErr);
    expect_read(16'h0C00, '0, SlvErr);
    expect_read(16'h1400, '0, SlvErr);
    expect_read(16'h0402, '0, SlvErr);
    expect_write(16'h1101, '1, 4'hF, SlvErr);
    expect_write(16'h13FF, '1, 4'hF, SlvErr);
    expect_write(16'h0FFC, '1, 4'hF, SlvErr);
    expect_write(16'hFFFC, '1, 4'hF, SlvErr);

    $display("[%0d] commands", edge_count);
    for (int command = 0; command < 16; command++) begin
      expect_write(16'h004, 32'(command), 4'hF, Okay);
      expect_read(16'h004, 32'h0, Okay);
    end
    expect_write(16'h004, 32'h2, 4'b1110, Okay);
    set_state(POC_READY);
    expect_write(16'h004, 32'(CMD_ALLOW_COLDSTART), 4'h1, Okay);
    poc.coldstart_allowed = 1'b1;
    expect_read(16'h008, {22'b0, 1'b1, tbv.running, poc.startup, POC_READY}, Okay);
    set_state(POC_HALT);
    poc.coldstart_allowed = 1'b0;
    expect_read(16'h008, {22'b0, 1'b0, tbv.running, poc.startup, POC_HALT}, Okay);
    set_state(POC_CONFIG);

    $display("[%0d] interrupt enable and line strobes", edge_count);
    expect_write(16'h204, 32'h1FF, 4'h1, Okay);
    expect_read(16'h204, 32'h0FF, Okay);
    expect_write(16'h204, 32'h000, 4'h1, Okay);
    expect_write(16'h204, 32'hFFFF_FFFF, 4'h2, Okay);
    expect_read(16'h204, 32'h0000_FF00, Okay);
    expect_write(16'h208, 32'hFFFF_FFFF, 4'hC, Okay);
    expect_read(16'h208, 32'h007F_0000, Okay);
    expect_write(16'h208, 32'h0000_0155, 4'h3, Okay);
    expect_read(16'h208, 32'h007F_0155, Okay);

    $display("[%0d] error flags and interrupts", edge_count);
    expect_write(16'h204, 32'h1FF, 4'hF, Okay);
    expect_write(16'h208, 32'h0AA, 4'hF, Okay);
    tbv.running = 1'b1;
    for (int which = 0; which < 17; which++) begin
      pulse(which);
      axi_read(16'h00C, data, resp);
      axi_read(16'h200, data, resp);
      if ((which < 10 || which == 16) && data[5] !== 1'b1) begin
        fail("error flag set raised no interrupt");
      end
      expect_write(16'h00C, 32'hFFFF_FF00, 4'b1110, Okay);
      expect_write(16'h00C, '1, 4'hF, Okay);
      expect_read(16'h00C, 32'h0, Okay);
      expect_write(16'h200, '1, 4'h1, Okay);
      expect_write(16'h200, '1, 4'h2, Okay);
      expect_read(16'h200, 32'h0, Okay);
    end
    cs = '0;
    cs.few_readings = 1'b1;
    cs.missing_sync = 1'b1;
    cs.offset_clamped = 1'b1;
    cs.rate_clamped = 1'b1;
    cs.readings = 4'd3;
    cs.offset = -16'sd7;
    cs.rate = 16'sd300;
    expect_read(16'h00C, 32'h0, Okay);
    pulse(14);
    expect_read(16'h00C, 32'h0, Okay);
    pulse(17);
    expect_read(16'h00C, 32'h0, Okay);
    pulse(14);
    expect_read(16'h00C, 32'h0000_003C, Okay);
    expect_read(16'h300, {16'd300, 16'hFFF9}, Okay);
    expect_read(16'h304, 32'h0000_00F3, Okay);
    expect_write(16'h00C, '1, 4'hF, Okay);
    pulse(14);
    expect_read(16'h00C, 32'h0, Okay);
    pulse(17);
    pulse(18);
    tbv.running = 1'b1;
    expect_read(16'h00C, 32'h0000_003C, Okay);
    expect_write(16'h00C, '1, 4'hF, Okay);
    cs = '0;
    pulse(17);
    pulse(14);
    expect_read(16'h00C, 32'h0, Okay);
    slot_result = stg_slot_result_t'({$urandom, $urandom, $urandom});
    slot_result.slot_id = random_static_slot();
    pulse(15);
    axi_read(16'h01C, data, resp);
    expect_write(16'h200, '1, 4'hF, Okay);
    expect_write(16'h208, 32'h000, 4'hF, Okay);
    pulse(10);
    expect_read(16'h200, 32'h002, Okay);
    if (irq !== 2'b01) fail("receive done not on line 0");
    expect_write(16'h208, 32'h002, 4'hF, Okay);
    if (irq !== 2'b10) fail("receive done not moved to line 1");
    expect_write(16'h204, 32'h000, 4'hF, Okay);
    if (irq !== 2'b00) fail("disabled interrupt still on a line");
    expect_write(16'h200, 32'h002, 4'hF, Okay);
    tbv.running = 1'b0;

    $display("[%0d] channel slot registers and error counters", edge_count);
    expect_write(16'h108, {6'b0, 10'd1023, 2'b0, 14'd40}, 4'hF, Okay);
    tbv.running = 1'b1;
    expect_write(16'h204, 32'h0010_0000, 4'hF, Okay);
    expect_write(16'h208, 32'h0010_0000, 4'hF, Okay);
    expect_write(16'h02C, '1, 4'hF, Okay);
    expect_write(16'h030, '1, 4'hF, Okay);
    slot_end(6'b010000, 6'b000000, 11'd5, 6'd9);
    expect_read(16'h308, {9'b0, 6'd9, 6'b010000, 11'd5}, Okay);
    axi_read(16'h30C, data, resp);
    expect_read(16'h02C, 32'h0000_0001, Okay);
    if (irq !== 2'b10) fail("channel error increment not on line 1");
    slot_end(6'b000000, 6'b001100, 11'd7, 6'd10);
    expect_read(16'h308, {9'b0, 6'd9, 6'b010000, 11'd5}, Okay);
    expect_read(16'h30C, {9'b0, 6'd10, 6'b001100, 11'd7}, Okay);
    expect_read(16'h030, 32'h0001_0100, Okay);
    slot_end(6'b000001, 6'b100001, 11'd1023, 6'd63);
    expect_read(16'h308, {9'b0, 6'd63, 6'b000001, 11'd1023}, Okay);
    expect_read(16'h30C, {9'b0, 6'd63, 6'b100001, 11'd1023}, Okay);
    expect_write(16'h030, '1, 4'b0010, Okay);
    expect_read(16'h030, 32'h0001_0000, Okay);
    for (int slot = 0; slot < 260; slot++) slot_end(6'b011100, 6'b000000, 11'(slot + 1), 6'd1);
    expect_read(16'h02C, 32'h00FF_FFFF, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);
    slot_end(6'b011100, 6'b000000, 11'd3, 6'd2);
    expect_read(16'h200, 32'h0, Okay);
    expect_write(16'h02C, '1, 4'b1000, Okay);
    expect_read(16'h02C, 32'h00FF_FFFF, Okay);
    expect_write(16'h02C, 32'h0, 4'b0101, Okay);
    expect_read(16'h02C, 32'h0000_FF00, Okay);
    expect_write(16'h204, 32'h0, 4'hF, Okay);
    expect_write(16'h208, 32'h0, 4'hF, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);

    $display("[%0d] absolute and relative timers", edge_count);
    expect_write(16'h204, 32'h0000_0E00, 4'hF, Okay);
    expect_write(16'h208, 32'h0000_0400, 4'hF, Okay);
    tbv.cycle = 6'd5;
    expect_write(16'h210, timer_word(1'b1, 1'b0, 3'd1, 6'd1, 14'd12), 4'hF, Okay);
    expect_write(16'h214, timer_word(1'b1, 1'b1, 3'd0, 6'd0, 14'd39), 4'hF, Okay);
    macrotick_at(14'd12);
    expect_read(16'h200, 32'h0000_0200, Okay);
    if (irq !== 2'b01) fail("timer 0 not on line 0");
    expect_read(16'h210, timer_word(1'b0, 1'b0, 3'd1, 6'd1, 14'd12), Okay);
    expect_write(16'h200, 32'h0000_0200, 4'hF, Okay);
    tbv.cycle = 6'd6;
    expect_write(16'h210, timer_word(1'b1, 1'b1, 3'd1, 6'd1, 14'd12), 4'hF, Okay);
    macrotick_at(14'd12);
    expect_read(16'h200, 32'h0, Okay);
    macrotick_at(14'd39);
    expect_read(16'h200, 32'h0000_0400, Okay);
    if (irq !== 2'b10) fail("timer 1 not on line 1");
    expect_write(16'h200, '1, 4'hF, Okay);
    tbv.running = 1'b0;
    tbv.cycle = 6'd7;
    macrotick_at(14'd12);
    expect_read(16'h200, 32'h0, Okay);
    tbv.running = 1'b1;
    macrotick_at(14'd12);
    expect_read(16'h200, 32'h0000_0200, Okay);
    expect_read(16'h210, timer_word(1'b1, 1'b1, 3'd1, 6'd1, 14'd12), Okay);
    expect_write(16'h210, 32'h0, 4'hF, Okay);
    expect_write(16'h214, 32'h0, 4'hF, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);
    expect_write(16'h218, {1'b1, 1'b0, 6'b0, 24'd3}, 4'hF, Okay);
    expect_read(16'h21C, 32'd3, Okay);
    macrotick_at(14'd1);
    macrotick_at(14'd2);
    expect_read(16'h21C, 32'd1, Okay);
    expect_read(16'h200, 32'h0, Okay);
    macrotick_at(14'd3);
    expect_read(16'h200, 32'h0000_0800, Okay);
    if (irq !== 2'b01) fail("relative timer not on line 0");
    expect_read(16'h218, {1'b0, 1'b0, 6'b0, 24'd3}, Okay);
    expect_read(16'h21C, 32'd0, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);
    expect_write(16'h218, {1'b1, 1'b1, 6'b0, 24'd0}, 4'hF, Okay);
    expect_read(16'h21C, 32'd0, Okay);
    macrotick_at(14'd4);
    expect_read(16'h200, 32'h0000_0800, Okay);
    expect_write(16'h218, 32'h0, 4'hF, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);
    expect_write(16'h204, 32'h0, 4'hF, Okay);
    expect_write(16'h208, 32'h0, 4'hF, Okay);

    $display("[%0d] membership, time and wakeup registers", edge_count);
    @(negedge clk);
    mem_status = '{update: 1'b1, changed: 1'b1, minority: 1'b1, members: 64'h0123_4567_89AB_CDEF};
    @(negedge clk);
    mem_status.update = 1'b0;
    mem_status.changed = 1'b0;
    mem_status.minority = 1'b0;
    expect_read(16'h200, 32'h0000_3000, Okay);
    expect_read(16'h024, 32'h0, Okay);
    expect_read(16'h020, 32'h89AB_CDEF, Okay);
    @(negedge clk);
    mem_status.update = 1'b1;
    mem_status.members = 64'hFEDC_BA98_7654_3210;
    @(negedge clk);
    mem_status.update = 1'b0;
    expect_read(16'h024, 32'h0123_4567, Okay);
    expect_read(16'h020, 32'h7654_3210, Okay);
    expect_read(16'h024, 32'hFEDC_BA98, Okay);
    tbv.ut_in_cycle = 21'h12345;
    tbv.mt_in_cycle = 14'd33;
    tbv.cycle = 6'd21;
    tbv.segment = SEG_NIT;
    expect_read(16'h038, 32'h0001_2345, Okay);
    tbv.cycle = 6'd22;
    expect_read(16'h03C, {6'b0, 2'd3, 2'b0, 6'd21, 2'b0, 14'd33}, Okay);
    @(negedge clk);
    poc_evt = '{wakeup_done: 1'b1, wakeup_result: WU_COLLISION, wus_rx: 2'b10};
    @(negedge clk);
    poc_evt = '0;
    expect_read(16'h028, 32'h0000_0203, Okay);
    expect_read(16'h200, 32'h0000_F000, Okay);
    expect_write(16'h028, '1, 4'b1101, Okay);
    expect_read(16'h028, 32'h0000_0203, Okay);
    expect_write(16'h028, '1, 4'b0010, Okay);
    expect_read(16'h028, 32'h0000_0003, Okay);
    expect_write(16'h200, '1, 4'hF, Okay);

    $display("[%0d] media test symbol requests", edge_count);
    set_state(POC_READY);
    expect_write(16'h034, 32'h0000_0003, 4'hF, Okay);
    expect_read(16'h034, 32'h0000_0004, Okay);
    if (mts_pending !== 2'b00) fail("media test symbol requested outside NORMAL_ACTIVE");
    set_state(POC_NORMAL_ACTIVE);
    expect_write(16'h034, 32'h0000_0004, 4'hE, Okay);
    expect_read(16'h034, 32'h0000_0004, Okay);
    expect_write(16'h034, 32'h0000_0006, 4'h1, Okay);
    expect_read(16'h034, 32'h0000_0002, Okay);
    if (mts_pending !== 2'b10) fail("media test symbol request B not pending");
    @(negedge clk);
    mts_sent = 2'b10;
    mts_rx = 2'b01;
    @(negedge clk);
    mts_sent = 2'b00;
    mts_rx = 2'b00;
    expect_read(16'h034, 32'h0000_0100, Okay);
    expect_write(16'h034, 32'h0000_0101, 4'h3, Okay);
    expect_read(16'h034, 32'h0000_0001, Okay);
    set_state(POC_NORMAL_PASSIVE);
    expect_read(16'h034, 32'h0000_0000, Okay);
    set_state(POC_CONFIG);
    tbv = '0;

    $display("[%0d] W1C clear against a new event", edge_count);
    for (int offset = 0; offset < 7; offset++) begin
      pulse(0);
      pulse(10);
      expect_write(16'h200, 32'h0000_0020, 4'hF, Okay);
      write_queue.push_back('{write: 1'b1, addr: (offset % 2 == 0) ? 16'h00C : 16'h200,
                            data: 32'h0000_0003, strb: 4'hF, aw_delay: 0, w_delay: 0,
                            a_delay: 0});
      repeat (offset / 2) @(negedge clk);
      cmd_refused = 1'b1;
      mh_evt.rx_done = 1'b1;
      @(negedge clk);
      cmd_refused = 1'b0;
      mh_evt.rx_done = 1'b0;
      wait_idle();
      axi_read(16'h00C, data, resp);
      axi_read(16'h200, data, resp);
      expect_write(16'h00C, '1, 4'hF, Okay);
      expect_write(16'h200, '1, 4'hF, Okay);
    end

    $display("[%0d] forwarded register bus accesses", edge_count);
    rbus_err_percent = 0;
    expect_write(16'h1100, 32'hA5A5_5A5A, 4'hF, Okay);
    expect_read(16'h1100, 32'hA5A5_5A5A, Okay);
    expect_write(16'h1100, 32'h1234_5678, 4'b0110, Okay);
    expect_read(16'h1100, 32'hA534_565A, Okay);
    expect_write(16'h0424, 32'h0000_0001, 4'hF, Okay);
    expect_read(16'h0424, 32'h0000_0001, Okay);
    axi_read(16'h13FC, data, resp);
    rbus_err_percent = 100;
    expect_write(16'h1008, 32'h0, 4'hF, SlvErr);
    expect_read(16'h04FC, '0, SlvErr);
    rbus_err_percent = 15;
    for (int index = 0; index < 200; index++) begin
      if ($urandom_range(0, 1) == 0) axi_write(random_addr(), $urandom, random_strb(), resp);
      else axi_read(random_addr(), data, resp);
    end
  endtask

  // Same-cycle read and write to one register
  task automatic test_same_cycle(input int rounds);
    logic [15:0] addr;
    logic [15:0] candidates[$];
    candidates = '{
        16'h00C,
        16'h100,
        16'h104,
        16'h11C,
        16'h200,
        16'h204,
        16'h208,
        16'h020,
        16'h024,
        16'h028,
        16'h02C,
        16'h030,
        16'h034,
        16'h038,
        16'h210,
        16'h214,
        16'h218,
        16'h21C,
        16'h0400,
        16'h0428,
        16'h1000,
        16'h1100,
        16'h1300
    };
    random_stimulus = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      wait_idle();
      addr = candidates[$urandom_range(0, candidates.size()-1)];
      poc.state = $urandom_range(0, 3) == 0 ? POC_READY : POC_CONFIG;
      write_queue.push_back('{write: 1'b1, addr: addr, data: $urandom, strb: random_strb(),
                            aw_delay: 0, w_delay: 0, a_delay: 0});
      read_queue.push_back('{write: 1'b0, addr: addr, data: '0, strb: '0, aw_delay: 0,
                           w_delay: 0, a_delay: 0});
      if ($urandom_range(0, 3) == 0) begin
        write_queue[0].aw_delay = $urandom_range(1, 3);
        read_queue[0].a_delay   = write_queue[0].aw_delay;
      end else if ($urandom_range(0, 3) == 0) begin
        write_queue[0].w_delay = $urandom_range(1, 3);
        read_queue[0].a_delay  = write_queue[0].w_delay;
      end
      if (round % 200 == 0) $display("[%0d] same-cycle round %0d", edge_count, round);
    end
    wait_idle();
    random_stimulus = 1'b0;
  endtask

  // Check the C register header against the map and the package types
  task automatic test_header();
    int rc;
    string text;
    string names[string];
    stg_rx_hdr_t rx;
    stg_buf_ptr_t ptr;
    stg_slot_status_t status;
    stg_buf_cfg_t buf_cfg;
    int check;

    rc = $system(
        "gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only \"$STG_ROOT/sw/include/stg_ttcc_regs.h\"")
        ;
    if (rc != 0) fail("header does not compile on its own");
    $display("header compiles alone");

    // Build the check program in memory and hand it to the compiler on its standard input, so
    // that the test writes no file wherever it runs
    text = "#include \"stg_ttcc_regs.h\"\n";
    text = {text, "#define STG_CHECK(name, cond) typedef char name[(cond) ? 1 : -1]\n"};
    check = 0;

    // Offsets
    foreach (reg_map[index]) begin
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_%s == 0x%04hu);", check++, reg_map[index].name,
                reg_map[index].offset), "\n"};
    end
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_NEW_DATA(3) == 0x040Cu);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_TX_PENDING(0) == 0x0410u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_FIFO_STATUS == 0x0420u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_FIFO_FILTER == 0x0424u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_FIFO_CFG == 0x0428u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_IBF_CMD == 0x1008u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_IBF_DATA(63) == 0x11FCu);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_OBF_SLOT_STATUS == 0x120Cu);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_OBF_STATUS == 0x1214u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_REG_OBF_DATA(63) == 0x13FCu);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ID_VALUE == 0x53540100u);", check++), "\n"};

    // Configuration fields cover exactly the writable bits
    names["NODE_CFG"] = "NODE_ID COLDSTART SYNC_NODE KEY_SLOT";
    names["LINE_CFG"] = "RATE TSS_LEN CHANNELS DELAY_COMP_A DELAY_COMP_B";
    names["CYCLE_CFG"] = "CYCLE_LEN STATIC_SLOTS";
    names["STATIC_CFG"] = "SLOT_LEN ACTION_POINT PAYLOAD";
    names["DYN_CFG"] = "MINISLOTS MINISLOT_LEN MINISLOT_AP";
    names["SEG_CFG"] = "SYMBOL_WINDOW NIT";
    names["SYNC_LIMITS"] = "OFFSET RATE";
    names["SYNC_CFG"] = "RATE_DAMP";
    names["STARTUP_CFG"] = "LISTEN NOISE";
    names["POC_CFG"] = "PASSIVE_LIMIT HALT_LIMIT ACTIVE_RETURN RECOVERY WAKEUP_CH";
    names["MA_CFG"] = "SHADOW_DELAY BG_MARGIN";
    foreach (reg_map[index]) begin
      string expr;
      string word;
      string list;
      if (!names.exists(reg_map[index].name)) continue;
      list = {names[reg_map[index].name], " "};
      expr = "0u";
      word = "";
      for (int position = 0; position < list.len(); position++) begin
        if (list[position] == " ") begin
          expr = {expr, " | STG_", reg_map[index].name, "_", word, "_MASK"};
          word = "";
        end else begin
          word = {word, list.substr(position, position)};
        end
      end
      text = {text, $sformatf("STG_CHECK(check_%0d, (%s) == 0x%08hu);", check++, expr, reg_map[index].mask), "\n"};
    end
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_LINE_CFG_RESET == 0x%08hu);", check++,
              reg_map[find_reg(16'h104)].reset_value), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ERR_ALL == 0x%08hu);", check++, reg_map[find_reg(
              16'h00C)].mask), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_ALL == 0x%08hu);", check++, reg_map[find_reg(
              16'h200)].mask), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ERR_CORR_FAILED == (1u << 13));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_CORR_FAILED == (1u << 8));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_TIMER0 == (1u << 9));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_REL_TIMER == (1u << 11));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_CHAN_ERROR == (1u << 20));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_ECC_CORRECTED == (1u << 21));", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_IRQ_ECC_UNCORRECTABLE == (1u << 22));", check++),
            "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ECC_CFG_SCRUB_INTERVAL_MASK == 0x%08hu);", check++,
              reg_map[find_reg(16'h040)].mask), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ECC_SCRUB_INTERVAL_MAX == %0du);", check++,
              ScrubIntervalLimit), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ECC_STATUS_INIT_BUSY == 1u);", check++), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, (STG_ECC_COUNT_CORRECTED_MASK | STG_ECC_COUNT_UNCORRECTABLE_MASK) == 0xFFFFFFFFu && STG_ECC_COUNT_UNCORRECTABLE_SHIFT == 16u);",
            check++), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, STG_ECC_REC_ADDRESS_MASK == 0x7FFu && STG_ECC_REC_CLIENT_MASK == 0x7000u && STG_ECC_REC_VALID == 0x80000000u);",
            check++), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, (STG_ECC_INJECT_ADDRESS_MASK | STG_ECC_INJECT_BIT_A_MASK | STG_ECC_INJECT_BIT_B_MASK | STG_ECC_INJECT_DOUBLE | STG_ECC_INJECT_ARMED) == 0x%08hu);",
            check++, reg_map[find_reg(16'h054)].mask), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ECC_CODEWORD_BITS == %0du);", check++, CodewordBits),
            "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_ECC_CLIENT_SCRUB == %0d && STG_ECC_CLIENT_COMMIT == %0d);",
              check++, ECC_SCRUB, ECC_COMMIT), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, STG_IBF_STATUS_ECC_ERROR == (1u << 16) && STG_OBF_STATUS_ECC_ERROR == (1u << 16));",
            check++), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, (STG_TIMER_MACROTICK_MASK | STG_TIMER_CYCLE_BASE_MASK | %s) == 0x%08hu);",
            check++, "STG_TIMER_REPETITION_MASK | STG_TIMER_CONTINUOUS | STG_TIMER_ENABLE",
            reg_map[find_reg(16'h210)].mask), "\n"};
    text = {text, $sformatf(
            "STG_CHECK(check_%0d, (STG_REL_TIMER_COUNT_MASK | %s) == 0x%08hu);", check++,
            "STG_REL_TIMER_CONTINUOUS | STG_REL_TIMER_ENABLE", reg_map[find_reg(16'h218)].mask),
            "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_SLOT_STATUS_CYCLE_MASK == 0x7E000000u);", check++), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_CMD_FREEZE == %0d);", check++, CMD_FREEZE), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_CMD_ALLOW_COLDSTART == %0d);", check++,
              CMD_ALLOW_COLDSTART), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_POC_HALT == %0d);", check++, POC_HALT), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_POC_NORMAL_PASSIVE == %0d);", check++,
              POC_NORMAL_PASSIVE), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_SU_INTEGRATION_CONSISTENCY == %0d);", check++,
              SU_INTEGRATION_CONSISTENCY), "\n"};
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RATE_2M5 == %0d);", check++, RATE_2M5), "\n"};

    // Buffer word layouts from the package types
    rx = '0;
    rx.slot_id = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_SLOT_ID_MASK == 0x%08hu);", check++, 32'(rx)), "\n"};
    rx = '0;
    rx.cycle = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_CYCLE_MASK == 0x%08hu);", check++, 32'(rx)), "\n"};
    rx = '0;
    rx.length = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_LENGTH_MASK == 0x%08hu);", check++, 32'(rx)), "\n"};
    rx = '0;
    rx.node_id = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_NODE_ID_MASK == 0x%08hu);", check++, 32'(rx)), "\n"};
    rx = '0;
    rx.sync = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_SYNC == 0x%08hu);", check++, 32'(rx)), "\n"};
    rx = '0;
    rx.startup = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_RX_HDR_STARTUP == 0x%08hu);", check++, 32'(rx)), "\n"};
    ptr = '0;
    ptr.length = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_PTR_LENGTH_MASK == 0x%08hu);", check++, 32'(ptr)), "\n"};
    ptr = '0;
    ptr.pointer = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_PTR_POINTER_MASK == 0x%08hu);", check++, 32'(ptr)), "\n"};
    status = '0;
    status.status_a = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_STATUS_A_MASK == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.status_b = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_STATUS_B_MASK == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.null_frame = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_NULL_FRAME == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.membership = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_MEMBERSHIP == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.channel = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_CHANNEL == 0x%08hu);", check++, 32'(status)), "\n"};
    status = '0;
    status.cycle = '1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_CYCLE_MASK == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.length_mismatch = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_LENGTH_MISMATCH == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.tx_pending = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_TX_PENDING == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.new_data = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_STATUS_NEW_DATA == 0x%08hu);", check++,
              32'(status)), "\n"};
    status = '0;
    status.status_a.valid_frame = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_CHAN_VALID_FRAME == 0x%08hu);", check++, 32'(status)), "\n"};
    status = '0;
    status.status_a.activity = 1'b1;
    text = {text, $sformatf("STG_CHECK(check_%0d, STG_CHAN_ACTIVITY == 0x%08hu);", check++, 32'(status)), "\n"};
    if ($bits(stg_buf_cfg_t) == 32) begin
      buf_cfg = '0;
      buf_cfg.slot_id = '1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_SLOT_ID_MASK == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.cycle_base = '1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_CYCLE_BASE_MASK == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.repetition = '1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_REPETITION_MASK == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.channel_a = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_CHANNEL_A == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.channel_b = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_CHANNEL_B == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.transmit = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_TRANSMIT == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.continuous = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_CONTINUOUS == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.fifo = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_FIFO == 0x%08hu);", check++, 32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.irq_enable = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_IRQ_ENABLE == 0x%08hu);", check++,
                32'(buf_cfg)), "\n"};
      buf_cfg = '0;
      buf_cfg.enable = 1'b1;
      text = {text, $sformatf("STG_CHECK(check_%0d, STG_BUF_CFG_ENABLE == 0x%08hu);", check++, 32'(buf_cfg)), "\n"};
    end
    $display("generated %0d header checks", check);

    rc = $system({"printf '%s' '", text, "' | gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only ",
                  "-I\"$STG_ROOT/sw/include\" -x c -"});
    if (rc != 0) fail("header disagrees with the register map or the package types");
    $display("header agrees with the register map and the package types");
    if ($bits(stg_buf_cfg_t) != 32) begin
      fail($sformatf("stg_buf_cfg_t is %0d bits, a buffer word is 32", $bits(stg_buf_cfg_t)));
    end
  endtask

  // A timer set to a macrotick at or past the cycle length, shown by the time base
  task automatic test_timer_past_cycle_len();
    expect_write(16'h108, {6'b0, 10'd8, 2'b0, 14'd40}, 4'hF, Okay);
    expect_write(16'h214, timer_word(1'b1, 1'b1, 3'd0, 6'd0, 14'd40), 4'hF, Okay);
    tbv.running = 1'b1;
    macrotick_at(14'd39);
    macrotick_at(14'd40);
    expect_read(16'h200, 32'h0, Okay);
    macrotick_at(14'd41);
    expect_read(16'h200, 32'h0, Okay);
    tbv = '0;
  endtask

  // One message RAM read outcome on the event input for a clock
  task automatic ecc_event(input logic uncorrectable, input logic [10:0] addr,
                           input stg_ecc_client_e client);
    @(negedge clk);
    mh_evt.ecc.corrected = !uncorrectable;
    mh_evt.ecc.uncorrectable = uncorrectable;
    mh_evt.ecc.addr = addr;
    mh_evt.ecc.client = client;
    @(negedge clk);
    mh_evt.ecc = '0;
  endtask

  // A write whose effect meets an event in the same clock
  task automatic ecc_write_with_event(input logic [15:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, input logic uncorrectable,
                                      input logic [10:0] event_addr,
                                      input stg_ecc_client_e client);
    write_queue.push_back('{write: 1'b1, addr: addr, data: data, strb: strb, aw_delay: 0,
                          w_delay: 0, a_delay: 0});
    wait (wr_apply);
    ecc_event(uncorrectable, event_addr, client);
    wait_idle();
  endtask

  function automatic logic [31:0] record_word(input logic [10:0] addr,
                                              input stg_ecc_client_e client);
    return {1'b1, 16'b0, 3'(client), 1'b0, addr};
  endfunction

  // Pulse the done strobe of an applied injection for one clock
  task automatic pulse_inject_done();
    @(negedge clk);
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
  endtask

  // Write ECC_INJECT and pulse the done strobe lag clocks after the clock that takes the write
  task automatic write_inject_at_strobe(input logic [31:0] data, input logic [3:0] strb,
                                        input int lag);
    write_queue.push_back('{write: 1'b1, addr: 16'h054, data: data, strb: strb, aw_delay: 0,
                            w_delay: 0, a_delay: 0});
    wait (wr_apply);
    repeat (lag) @(negedge clk);
    pulse_inject_done();
    wait_idle();
  endtask

  // Message RAM protection registers, the interrupt bits and the control to the message handler
  task automatic test_ecc();
    logic [31:0] data;
    logic [ 1:0] resp;

    $display("[%0d] ECC_CFG scrub interval limit", edge_count);
    expect_read(16'h040, 32'd0, Okay);
    expect_write(16'h040, 32'd3901, 4'hF, SlvErr);
    expect_read(16'h040, 32'd0, Okay);
    if (ecc_ctrl.scrub_interval !== '0) fail("refused interval reached the message handler");
    expect_write(16'h040, 32'd3900, 4'hF, Okay);
    expect_read(16'h040, 32'd3900, Okay);
    if (ecc_ctrl.scrub_interval !== 12'd3900) fail("interval 3900 not passed on");
    expect_write(16'h040, 32'd4095, 4'hF, SlvErr);
    expect_write(16'h040, 32'd3901, 4'hF, SlvErr);
    expect_read(16'h040, 32'd3900, Okay);
    expect_write(16'h040, 32'd1, 4'hF, Okay);
    expect_read(16'h040, 32'd1, Okay);
    if (ecc_ctrl.scrub_interval !== 12'd1) fail("interval 1 not passed on");
    expect_write(16'h040, 32'd0, 4'hF, Okay);
    if (ecc_ctrl.scrub_interval !== 12'd0) fail("interval 0 not passed on");
    for (int state = 0; state < 7; state++) begin
      set_state(stg_poc_state_e'(state));
      expect_write(16'h040, 32'd100 + 32'(state), 4'hF, Okay);
      expect_read(16'h040, 32'd100 + 32'(state), Okay);
    end
    set_state(POC_CONFIG);
    expect_write(16'h040, 32'd0, 4'hF, Okay);

    $display("[%0d] ECC_STATUS", edge_count);
    init_busy = 1'b1;
    expect_read(16'h044, 32'd1, Okay);
    init_busy = 1'b0;
    expect_read(16'h044, 32'd0, Okay);
    expect_write(16'h044, '1, 4'hF, SlvErr);
    expect_write(16'h04C, '1, 4'hF, SlvErr);
    expect_write(16'h050, '1, 4'hF, SlvErr);

    $display("[%0d] interrupt bits 21 and 22", edge_count);
    expect_write(16'h200, '1, 4'hF, Okay);
    expect_read(16'h200, 32'h0, Okay);
    expect_write(16'h204, 32'h0060_0000, 4'hF, Okay);
    expect_write(16'h208, 32'h0040_0000, 4'hF, Okay);
    expect_read(16'h04C, 32'h0, Okay);
    expect_read(16'h050, 32'h0, Okay);
    ecc_event(1'b0, 11'd5, ECC_SCRUB);
    expect_read(16'h200, 32'h0020_0000, Okay);
    if (irq !== 2'b01) fail("corrected interrupt not on line 0");
    expect_read(16'h04C, record_word(11'd5, ECC_SCRUB), Okay);
    expect_read(16'h050, 32'h0, Okay);
    ecc_event(1'b1, 11'd6, ECC_COMMIT);
    expect_read(16'h200, 32'h0060_0000, Okay);
    if (irq !== 2'b11) fail("uncorrectable interrupt not on line 1");
    expect_read(16'h048, {16'd1, 16'd1}, Okay);
    expect_write(16'h200, 32'h0060_0000, 4'hF, Okay);
    expect_read(16'h200, 32'h0, Okay);
    if (irq !== 2'b00) fail("cleared interrupts still on a line");

    $display("[%0d] first uncorrectable error kept behind later errors", edge_count);
    ecc_event(1'b1, 11'd1234, ECC_HOST);
    for (int index = 0; index < 40; index++) begin
      ecc_event(1'b0, 11'(100 + index), ECC_FETCH);
    end
    ecc_event(1'b1, 11'd77, ECC_HEADER);
    expect_read(16'h050, record_word(11'd1234, ECC_HOST), Okay);
    expect_read(16'h04C, record_word(11'd100, ECC_FETCH), Okay);
    expect_read(16'h048, {16'd3, 16'd41}, Okay);

    $display("[%0d] records re-armed by the W1C clear", edge_count);
    expect_write(16'h200, 32'h0040_0000, 4'hF, Okay);
    expect_read(16'h050, record_word(11'd1234, ECC_HOST) & 32'h7FFF_FFFF, Okay);
    expect_read(16'h04C, record_word(11'd100, ECC_FETCH), Okay);
    ecc_event(1'b0, 11'd200, ECC_FETCH);
    expect_read(16'h04C, record_word(11'd100, ECC_FETCH), Okay);
    ecc_event(1'b1, 11'd2047, ECC_SCRUB);
    expect_read(16'h050, record_word(11'd2047, ECC_SCRUB), Okay);
    expect_write(16'h200, 32'h0020_0000, 4'hF, Okay);
    ecc_event(1'b0, 11'd201, ECC_COMMIT);
    expect_read(16'h04C, record_word(11'd201, ECC_COMMIT), Okay);
    expect_write(16'h200, 32'h0020_0000, 4'h8, Okay);
    expect_write(16'h200, 32'h0020_0000, 4'h3, Okay);
    expect_read(16'h200, 32'h0060_0000, Okay);

    $display("[%0d] events in the clock of the W1C clear", edge_count);
    ecc_write_with_event(16'h200, 32'h0020_0000, 4'hF, 1'b0, 11'd300, ECC_HEADER);
    expect_read(16'h04C, record_word(11'd300, ECC_HEADER), Okay);
    expect_read(16'h200, 32'h0060_0000, Okay);
    ecc_write_with_event(16'h200, 32'h0040_0000, 4'hF, 1'b1, 11'd301, ECC_FETCH);
    expect_read(16'h050, record_word(11'd301, ECC_FETCH), Okay);
    ecc_write_with_event(16'h200, 32'h0020_0000, 4'hF, 1'b1, 11'd302, ECC_HOST);
    expect_read(16'h050, record_word(11'd301, ECC_FETCH), Okay);
    expect_read(16'h04C, record_word(11'd300, ECC_HEADER) & 32'h7FFF_FFFF, Okay);

    $display("[%0d] ECC_COUNT clears by byte lane", edge_count);
    expect_read(16'h048, {16'd6, 16'd44}, Okay);
    expect_write(16'h048, 32'h0, 4'h2, Okay);
    expect_read(16'h048, {16'd6, 16'd0}, Okay);
    ecc_event(1'b0, 11'd1, ECC_FETCH);
    expect_write(16'h048, 32'hFFFF_FFFF, 4'h8, Okay);
    expect_read(16'h048, {16'd0, 16'd1}, Okay);
    ecc_event(1'b1, 11'd1, ECC_FETCH);
    expect_write(16'h048, 32'h0, 4'h4, Okay);
    expect_read(16'h048, {16'd0, 16'd1}, Okay);
    expect_write(16'h048, 32'h1234_5678, 4'h1, Okay);
    expect_read(16'h048, 32'h0, Okay);
    expect_write(16'h048, 32'hFFFF_FFFF, 4'h0, Okay);
    ecc_write_with_event(16'h048, 32'h0, 4'h3, 1'b0, 11'd9, ECC_SCRUB);
    expect_read(16'h048, {16'd0, 16'd1}, Okay);
    ecc_event(1'b1, 11'd9, ECC_SCRUB);
    ecc_write_with_event(16'h048, 32'h0, 4'hC, 1'b1, 11'd9, ECC_SCRUB);
    expect_read(16'h048, {16'd1, 16'd1}, Okay);
    expect_write(16'h048, 32'h0, 4'hF, Okay);

    $display("[%0d] ECC_COUNT saturation", edge_count);
    @(negedge clk);
    mh_evt.ecc.corrected = 1'b1;
    mh_evt.ecc.addr = 11'd42;
    mh_evt.ecc.client = ECC_SCRUB;
    repeat (65534) @(negedge clk);
    mh_evt.ecc = '0;
    expect_read(16'h048, {16'd0, 16'hFFFE}, Okay);
    ecc_event(1'b0, 11'd42, ECC_SCRUB);
    expect_read(16'h048, {16'd0, 16'hFFFF}, Okay);
    ecc_event(1'b0, 11'd42, ECC_SCRUB);
    ecc_event(1'b0, 11'd42, ECC_SCRUB);
    expect_read(16'h048, {16'd0, 16'hFFFF}, Okay);
    @(negedge clk);
    mh_evt.ecc.uncorrectable = 1'b1;
    repeat (65540) @(negedge clk);
    mh_evt.ecc = '0;
    expect_read(16'h048, {16'hFFFF, 16'hFFFF}, Okay);
    expect_write(16'h048, 32'h0, 4'h4, Okay);
    expect_read(16'h048, {16'h0, 16'hFFFF}, Okay);
    expect_write(16'h048, 32'h0, 4'h1, Okay);
    expect_read(16'h048, 32'h0, Okay);
    expect_write(16'h200, 32'h0060_0000, 4'hF, Okay);

    $display("[%0d] ECC_INJECT bit positions", edge_count);
    expect_read(16'h054, 32'h0, Okay);
    expect_write(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd39, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_write(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd63, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_read(16'h054, 32'h0, Okay);
    if (ecc_ctrl.inject_armed !== 1'b0) fail("refused injection armed");
    expect_write(16'h054, {1'b1, 1'b1, 6'd38, 2'b0, 6'd38, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_write(16'h054, {1'b1, 1'b1, 6'd39, 2'b0, 6'd3, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_write(16'h054, {1'b1, 1'b1, 6'd3, 2'b0, 6'd39, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_write(16'h054, {1'b0, 1'b1, 6'd5, 2'b0, 6'd5, 5'b0, 11'd10}, 4'hF, SlvErr);
    expect_read(16'h054, 32'h0, Okay);
    expect_write(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd38, 5'b0, 11'd2047}, 4'hF, Okay);
    expect_read(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd38, 5'b0, 11'd2047}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b1 || ecc_ctrl.inject_addr !== 11'd2047 ||
        ecc_ctrl.inject_bit_a !== 6'd38 || ecc_ctrl.inject_double !== 1'b0) begin
      fail("single injection not passed on");
    end

    $display("[%0d] ECC_INJECT armed until applied", edge_count);
    repeat (20) @(negedge clk);
    expect_read(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd38, 5'b0, 11'd2047}, Okay);
    pulse_inject_done();
    expect_read(16'h054, {1'b0, 1'b0, 6'd0, 2'b0, 6'd38, 5'b0, 11'd2047}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b0) fail("applied injection still armed");
    expect_write(16'h054, {1'b1, 1'b1, 6'd32, 2'b0, 6'd0, 5'b0, 11'd513}, 4'hF, Okay);
    if (ecc_ctrl.inject_armed !== 1'b1 || ecc_ctrl.inject_addr !== 11'd513 ||
        ecc_ctrl.inject_bit_a !== 6'd0 || ecc_ctrl.inject_bit_b !== 6'd32 ||
        ecc_ctrl.inject_double !== 1'b1) begin
      fail("double injection not passed on");
    end
    expect_write(16'h054, {1'b0, 1'b1, 6'd32, 2'b0, 6'd0, 5'b0, 11'd513}, 4'hF, Okay);
    expect_read(16'h054, {1'b0, 1'b1, 6'd32, 2'b0, 6'd0, 5'b0, 11'd513}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b0) fail("disarmed injection still armed");
    expect_write(16'h054, 32'hE000_0000, 4'h8, Okay);
    expect_read(16'h054, {1'b1, 1'b1, 6'd32, 2'b0, 6'd0, 5'b0, 11'd513}, Okay);
    expect_write(16'h054, 32'h0000_0026, 4'h4, Okay);
    expect_read(16'h054, {1'b1, 1'b1, 6'd32, 2'b0, 6'd0, 5'b0, 11'd513}, Okay);
    expect_write(16'h054, 32'h0021_0000, 4'h4, Okay);
    expect_read(16'h054, {1'b1, 1'b1, 6'd32, 2'b0, 6'd33, 5'b0, 11'd513}, Okay);
    expect_write(16'h054, 32'h0020_0000, 4'h4, SlvErr);
    expect_read(16'h054, {1'b1, 1'b1, 6'd32, 2'b0, 6'd33, 5'b0, 11'd513}, Okay);

    $display("[%0d] ECC_INJECT rewritten in the clock of the done strobe", edge_count);
    write_inject_at_strobe({1'b1, 1'b0, 6'd0, 2'b0, 6'd7, 5'b0, 11'd600}, 4'hF, 0);
    expect_read(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd7, 5'b0, 11'd600}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b1) fail("rewritten injection disarmed by the done strobe");
    pulse_inject_done();
    expect_read(16'h054, {1'b0, 1'b0, 6'd0, 2'b0, 6'd7, 5'b0, 11'd600}, Okay);

    $display("[%0d] ECC_INJECT address rewritten alone in the clock of the done strobe", edge_count);
    expect_write(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd3, 5'b0, 11'd600}, 4'hF, Okay);
    write_inject_at_strobe(32'h0000_0010, 4'h1, 0);
    expect_read(16'h054, {1'b0, 1'b0, 6'd0, 2'b0, 6'd3, 5'b0, 11'h210}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b0) fail("applied injection armed again by a write of its address");

    $display("[%0d] ECC_INJECT rewritten in the clock of the hit", edge_count);
    expect_write(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd7, 5'b0, 11'd600}, 4'hF, Okay);
    write_inject_at_strobe({1'b1, 1'b0, 6'd0, 2'b0, 6'd9, 5'b0, 11'd600}, 4'hF, 1);
    expect_read(16'h054, {1'b1, 1'b0, 6'd0, 2'b0, 6'd9, 5'b0, 11'd600}, Okay);
    if (ecc_ctrl.inject_armed !== 1'b1) fail("rewritten injection disarmed by the strobe of the old one");
    pulse_inject_done();
    expect_read(16'h054, {1'b0, 1'b0, 6'd0, 2'b0, 6'd9, 5'b0, 11'd600}, Okay);
    expect_write(16'h054, 32'h0, 4'hF, Okay);
    expect_write(16'h204, 32'h0, 4'hF, Okay);
    expect_write(16'h208, 32'h0, 4'hF, Okay);
    count_ecc_tests++;
  endtask

  // The position registers while the time base shows a position with the schedule stopped
  task automatic test_position_stopped();
    tbv.running = 1'b0;
    tbv.ut_in_cycle = 21'h01234;
    tbv.mt_in_cycle = 14'd77;
    tbv.cycle = 6'd9;
    tbv.segment = SEG_DYNAMIC;
    expect_read(16'h010, 32'h0, Okay);
    expect_read(16'h038, 32'h0, Okay);
    expect_read(16'h03C, 32'h0, Okay);
    tbv = '0;
  endtask

  // Every command code in every order of AW and W, with and without byte lane 0, each strobed to
  // the POC in the clock after the last handshake, the clock in which a write takes effect
  int count_freeze = 0;
  int count_cmd_order[3] = '{0, 0, 0};
  int count_cmd_no_lane = 0;

  task automatic test_command_edge(input int rounds);
    axi_op_t op;
    int order;
    longint due;
    for (int round = 0; round < rounds; round++) begin
      wait_idle();
      cmd_edges.delete();
      poc.state = stg_poc_state_e'($urandom_range(0, 6));
      bready_percent = $urandom_range(0, 1) ? 100 : $urandom_range(10, 60);
      op = make_op(1'b1, 16'h004, 32'($urandom_range(0, 15)), $urandom_range(0, 4) == 0 ?
                   4'($urandom_range(0, 7)) << 1 : 4'($urandom_range(0, 15)) | 4'b0001);
      if (round % 4 == 0) op.data = 32'(CMD_FREEZE);
      order = $urandom_range(0, 2);
      op.aw_delay = order == 1 ? $urandom_range(1, 4) : 0;
      op.w_delay = order == 0 ? $urandom_range(1, 4) : 0;
      write_queue.push_back(op);
      wait_idle();
      due = last_write_done_edge + 1;
      if (op.strb[0]) begin
        if (cmd_edges.size() != 1 || cmd_edges[0] != due)
          fail($sformatf("command %0d with the last handshake at edge %0d: strobes at %p, expected at edge %0d",
                         op.data[3:0], last_write_done_edge, cmd_edges, due));
        if (op.data[3:0] == 4'(CMD_FREEZE)) count_freeze++;
        count_cmd_order[order]++;
      end else begin
        if (cmd_edges.size() != 0)
          fail($sformatf("command %0d without byte lane 0 strobed at %p", op.data[3:0], cmd_edges));
        count_cmd_no_lane++;
      end
      if (round % 100 == 0) $display("[%0d] command round %0d", edge_count, round);
    end
    bready_percent = 70;
  endtask

  task automatic require(input string name, input int count);
    $display("  %-28s %0d", name, count);
    if (count == 0) fail({"never exercised: ", name});
  endtask

  // Test sequence
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", num_ops));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("tb_host_if: test %s seed %0d", test_name, seed);
    build_map();

    // Start in reset through an edge, so that the asynchronous reset is seen before the first clock
    #1 rst_n = 1'b0;
    clear_tracking();
    model_reset();

    if (test_name == "header") begin
      test_header();
      $display("TEST PASSED");
      $finish;
    end

    reset_request = 4;
    wait (reset_request == 0);
    repeat (2) @(negedge clk);

    if (test_name == "reset") test_reset();
    else if (test_name == "registers") test_registers();
    else if (test_name == "same_cycle") test_same_cycle(num_ops);
    else if (test_name == "timer_past_cycle_len") test_timer_past_cycle_len();
    else if (test_name == "position_stopped") test_position_stopped();
    else if (test_name == "command_edge") test_command_edge(num_ops);
    else if (test_name == "ecc") test_ecc();
    else run_random(num_ops, 1'b1);
    wait_idle();

    $display("summary after %0d cycles: %0d writes, %0d reads", edge_count, writes_done,
             reads_done);
    if (test_name == "reset") begin
      require("resets", count_resets);
      require("first-cycle accesses", count_first_cycle);
    end else if (test_name == "registers") begin
      require("configuration writes", count_cfg_write);
      require("partial strobes", count_partial_strobe);
      require("locked writes", count_locked);
      require("read-only writes", count_read_only);
      require("unmapped writes", count_unmapped);
      require("unaligned writes", count_unaligned);
      require("guardian writes", count_guardian);
      require("commands", count_cmd);
      require("W1C clears", count_w1c_clear);
      require("error flags newly set", count_error_set);
      require("clock sync flags taken", count_cs_sample);
      require("irq line 0", count_irq_line[0]);
      require("irq line 1", count_irq_line[1]);
      require("forwarded accesses", count_forward);
      require("forwarded errors", count_forward_err);
    end else if (test_name == "same_cycle") begin
      require("same-cycle local", count_same_local);
      require("same-cycle forwarded", count_same_forward);
      require("AW before W", count_aw_first);
      require("W before AW", count_w_first);
    end else if (test_name == "command_edge") begin
      require("FREEZE commands", count_freeze);
      require("commands with AW before W", count_cmd_order[0]);
      require("commands with W before AW", count_cmd_order[1]);
      require("commands with AW and W together", count_cmd_order[2]);
      require("commands without byte lane 0", count_cmd_no_lane);
    end else if (test_name == "ecc") begin
      require("ECC directed checks", count_ecc_tests);
      require("ECC refusals", count_ecc_refused);
      require("corrected records taken", count_ecc_record[0]);
      require("uncorrectable records taken", count_ecc_record[1]);
      require("corrected records held", count_ecc_held[0]);
      require("uncorrectable records held", count_ecc_held[1]);
      require("corrected events meeting a clear", count_ecc_clear_meet[0]);
      require("uncorrectable events meeting a clear", count_ecc_clear_meet[1]);
      require("injections applied", count_inject_done);
    end else if (test_name == "timer_past_cycle_len" || test_name == "position_stopped") begin
      require("directed reads", reads_done);
    end else begin
      require("AW before W", count_aw_first);
      require("W before AW", count_w_first);
      require("AW and W together", count_together);
      require("B stalls", count_b_stall);
      require("R stalls", count_r_stall);
      require("locked writes", count_locked);
      require("read-only writes", count_read_only);
      require("unmapped writes", count_unmapped);
      require("unaligned writes", count_unaligned);
      require("guardian writes", count_guardian);
      require("forwarded accesses", count_forward);
      require("forwarded errors", count_forward_err);
      require("W1C clears", count_w1c_clear);
      require("commands", count_cmd);
      require("irq line 0", count_irq_line[0]);
      require("irq line 1", count_irq_line[1]);
      require("resets in traffic", count_traffic_resets);
      require("timer 0 firings", count_timer_fire[0]);
      require("timer 1 firings", count_timer_fire[1]);
      require("single-shot timer firings", count_timer_single);
      require("relative timer firings", count_rel_fire);
      require("single-shot relative firings", count_rel_single);
      require("timer writes in a firing clock", count_timer_write_fire);
      require("channel error increments", count_chan_err);
      require("channel error clears", count_chan_err_clear);
      require("media test symbols sent", count_mts_sent);
      require("media test requests refused", count_mts_refused);
      require("membership updates", count_member_update);
      require("MEMBERSHIP_LO then HI", count_member_pair);
      require("TIME_LO then TIME_HI", count_time_pair);
      require("wakeup outcomes", count_wakeup);
      require("sync lists replaced", count_sync_list);
      require("guardian events", count_bg_event);
      require("corrected events", count_ecc_event[0]);
      require("uncorrectable events", count_ecc_event[1]);
      require("corrected records held", count_ecc_held[0]);
      require("uncorrectable records held", count_ecc_held[1]);
      require("ECC count clears", count_ecc_count_clear);
      require("ECC refusals", count_ecc_refused);
      require("injections applied", count_inject_done);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

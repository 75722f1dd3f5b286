// Host interface register file

module stg_host_if_regs
  import stg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_n_i,
    // read port, data valid the cycle after capture
    input  logic                    rd_capture_i,
    input  logic             [15:0] rd_addr_i,
    output logic             [31:0] rd_data_o,
    output logic                    rd_err_o,
    // write port, address captured ahead of the write
    input  logic                    aw_capture_i,
    input  logic             [15:0] aw_addr_i,
    input  logic                    wr_valid_i,
    input  logic             [31:0] wr_data_i,
    input  logic             [ 3:0] wr_strb_i,
    output logic                    wr_err_o,
    // engine side
    output stg_cfg_t                cfg_o,
    output logic                    cmd_valid_o,
    output stg_poc_cmd_e            cmd_o,
    input  stg_poc_ctrl_t           poc_i,
    input  logic                    cmd_refused_i,
    input  logic                    cfg_err_i,
    input  logic             [ 3:0] fail_count_i,
    input  stg_tb_t                 tb_i,
    input  stg_cs_status_t          cs_status_i,
    input  logic                    corr_fail_i,
    input  stg_slot_result_t        slot_result_i,
    input  logic                    slot_result_valid_i,
    input  logic             [ 1:0] dec_idle_i,
    input  logic             [ 1:0] enc_underrun_i,
    input  logic                    lock_late_i,
    input  stg_mh_evt_t             mh_evt_i,
    output logic             [ 1:0] irq_o
);

  `include "stg_assert.svh"

  // Register index
  typedef enum logic [4:0] {
    IdxId,
    IdxPocCmd,
    IdxPocStatus,
    IdxErrorFlags,
    IdxCycleStatus,
    IdxErrorCount,
    IdxChanStatus,
    IdxSlotStatus,
    IdxNodeCfg,
    IdxLineCfg,
    IdxCycleCfg,
    IdxStaticCfg,
    IdxDynCfg,
    IdxSegCfg,
    IdxSyncLimits,
    IdxSyncCfg,
    IdxStartupCfg,
    IdxPocCfg,
    IdxMaCfg,
    IdxIrqStatus,
    IdxIrqEnable,
    IdxIrqLine,
    IdxSyncStatus,
    IdxSyncFlags
  } reg_index_e;

  localparam int unsigned NumRegs = 24;
  localparam int unsigned NumCfgRegs = 11;
  localparam int unsigned ErrW = 14;
  localparam int unsigned IrqW = 9;

  localparam logic [15:0] RegOffset[NumRegs] = '{
      RegId,
      RegPocCmd,
      RegPocStatus,
      RegErrorFlags,
      RegCycleStatus,
      RegErrorCount,
      RegChanStatus,
      RegSlotStatus,
      RegNodeCfg,
      RegLineCfg,
      RegCycleCfg,
      RegStaticCfg,
      RegDynCfg,
      RegSegCfg,
      RegSyncLimits,
      RegSyncCfg,
      RegStartupCfg,
      RegPocCfg,
      RegMaCfg,
      RegIrqStatus,
      RegIrqEnable,
      RegIrqLine,
      RegSyncStatus,
      RegSyncFlags
  };

  // Writable bits and reset values of the configuration words
  localparam logic [31:0] CfgMask[NumCfgRegs] = '{
      32'h03FF_033F,
      32'hFFFF_03F3,
      32'h03FF_3FFF,
      32'h7F3F_07FF,
      32'h1F3F_07FF,
      32'h03FF_00FF,
      32'hFFFF_FFFF,
      32'h0000_000F,
      32'hFFFF_FFFF,
      32'h0001_FFFF,
      32'h001F_FFFF
  };
  localparam logic [31:0] CfgReset[NumCfgRegs] = '{
      32'h0,
      32'h0000_0350,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  // Error flag bits
  localparam int unsigned ErrCmdRefused = 0;
  localparam int unsigned ErrCfgCheck = 1;
  localparam int unsigned ErrFewReadings = 2;
  localparam int unsigned ErrMissingSync = 3;
  localparam int unsigned ErrOffsetClamped = 4;
  localparam int unsigned ErrRateClamped = 5;
  localparam int unsigned ErrLockLate = 6;
  localparam int unsigned ErrUnderrunA = 7;
  localparam int unsigned ErrUnderrunB = 8;
  localparam int unsigned ErrTbufOverrun = 9;
  localparam int unsigned ErrIbfRefused = 10;
  localparam int unsigned ErrObfRefused = 11;
  localparam int unsigned ErrFifoOverflow = 12;
  localparam int unsigned ErrCorrFail = 13;

  // Interrupt bits
  localparam int unsigned IrqCycleStart = 0;
  localparam int unsigned IrqRxDone = 1;
  localparam int unsigned IrqTxDone = 2;
  localparam int unsigned IrqFifoNotEmpty = 3;
  localparam int unsigned IrqPocChange = 4;
  localparam int unsigned IrqErrorSet = 5;
  localparam int unsigned IrqIbfDone = 6;
  localparam int unsigned IrqObfDone = 7;
  localparam int unsigned IrqCorrFail = 8;

  // Decode one aligned byte address into a one-hot register select
  function automatic logic [NumRegs-1:0] decode(input logic [15:0] addr);
    logic [NumRegs-1:0] select;
    for (int index = 0; index < NumRegs; index++) begin
      select[index] = addr == RegOffset[index];
    end
    return select;
  endfunction

  // Expand write strobes into a bit mask
  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  logic [NumRegs-1:0] rd_select_q;
  logic [NumRegs-1:0] aw_select_q;
  logic [NumRegs-1:0] wr_select;
  logic [31:0] wr_mask;
  logic wr_read_only;
  logic wr_locked;
  logic wr_commit;

  logic [31:0] cfg_d[NumCfgRegs];
  logic [31:0] cfg_q[NumCfgRegs];
  logic [ErrW-1:0] err_set;
  logic [ErrW-1:0] err_clear;
  logic [ErrW-1:0] err_d;
  logic [ErrW-1:0] err_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_status_d;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_d;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_line_d;
  logic [IrqW-1:0] irq_line_q;
  logic [1:0] irq_d;
  logic [1:0] irq_q;
  logic [31:0] slot_status_q;
  stg_poc_state_e poc_state_q;
  logic cmd_valid_d;
  logic cmd_valid_q;
  stg_poc_cmd_e cmd_d;
  stg_poc_cmd_e cmd_q;
  logic cs_sample;
  logic cs_pending_d;
  logic cs_pending_q;
  logic [31:0] read_value[NumRegs];
  logic unused_inputs;

  // Capture address decodes
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_select_q <= '0;
      aw_select_q <= '0;
    end else begin
      if (rd_capture_i) begin
        rd_select_q <= rd_addr_i[1:0] == 2'b00 ? decode(rd_addr_i) : '0;
      end
      if (aw_capture_i) begin
        aw_select_q <= aw_addr_i[1:0] == 2'b00 ? decode(aw_addr_i) : '0;
      end
    end
  end

  // Check write access
  assign wr_mask = byte_mask(wr_strb_i);
  assign wr_read_only = aw_select_q[IdxId] || aw_select_q[IdxPocStatus] ||
      aw_select_q[IdxCycleStatus] || aw_select_q[IdxErrorCount] ||
      aw_select_q[IdxChanStatus] || aw_select_q[IdxSlotStatus] ||
      aw_select_q[IdxSyncStatus] || aw_select_q[IdxSyncFlags];
  assign wr_locked = |aw_select_q[IdxMaCfg:IdxNodeCfg] && poc_i.state != POC_CONFIG;
  assign wr_err_o = !(|aw_select_q) || wr_read_only || wr_locked;
  assign wr_commit = wr_valid_i && !wr_err_o;
  assign wr_select = wr_commit ? aw_select_q : '0;

  // Update configuration words
  always_comb begin
    for (int index = 0; index < NumCfgRegs; index++) begin
      cfg_d[index] = cfg_q[index];
      if (wr_select[int'(IdxNodeCfg)+index]) begin
        cfg_d[index] = (cfg_q[index] & ~wr_mask | wr_data_i & wr_mask) & CfgMask[index];
      end
    end
  end

  // Issue commands from byte lane 0
  assign cmd_valid_d = wr_select[IdxPocCmd] && wr_strb_i[0];
  assign cmd_d = cmd_valid_d ? stg_poc_cmd_e'(wr_data_i[3:0]) : cmd_q;

  // Take the clock sync flags once per correction
  // The flags hold the last correction, published a few clocks after the static segment ends.
  // They are taken at the next cycle start or schedule stop, and only after a static segment end
  // to avoid counting a stale result again.
  assign cs_sample = cs_pending_q && (tb_i.cycle_start || !tb_i.running);
  assign cs_pending_d = tb_i.running && tb_i.static_end || cs_pending_q && !cs_sample;

  // Collect error events
  always_comb begin
    err_set = '0;
    err_set[ErrCmdRefused] = cmd_refused_i;
    err_set[ErrCfgCheck] = cfg_err_i;
    err_set[ErrFewReadings] = cs_sample && cs_status_i.few_readings;
    err_set[ErrMissingSync] = cs_sample && cs_status_i.missing_sync;
    err_set[ErrOffsetClamped] = cs_sample && cs_status_i.offset_clamped;
    err_set[ErrRateClamped] = cs_sample && cs_status_i.rate_clamped;
    err_set[ErrLockLate] = lock_late_i || mh_evt_i.lock_late;
    err_set[ErrUnderrunA] = enc_underrun_i[ChA];
    err_set[ErrUnderrunB] = enc_underrun_i[ChB];
    err_set[ErrTbufOverrun] = mh_evt_i.tbuf_overrun;
    err_set[ErrIbfRefused] = mh_evt_i.ibf_refused;
    err_set[ErrObfRefused] = mh_evt_i.obf_refused;
    err_set[ErrFifoOverflow] = mh_evt_i.fifo_overflow;
    err_set[ErrCorrFail] = corr_fail_i;
  end

  // Update sticky error flags, a set wins over a clear in the same cycle
  assign err_clear = wr_select[IdxErrorFlags] ? wr_data_i[ErrW-1:0] & wr_mask[ErrW-1:0] : '0;
  assign err_d = err_q & ~err_clear | err_set;

  // Collect interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IrqCycleStart] = tb_i.running && tb_i.cycle_start;
    irq_set[IrqRxDone] = mh_evt_i.rx_done;
    irq_set[IrqTxDone] = mh_evt_i.tx_done;
    irq_set[IrqFifoNotEmpty] = mh_evt_i.fifo_not_empty;
    irq_set[IrqPocChange] = poc_i.state != poc_state_q;
    irq_set[IrqErrorSet] = |(err_set & ~(err_q & ~err_clear));
    irq_set[IrqIbfDone] = mh_evt_i.ibf_done;
    irq_set[IrqObfDone] = mh_evt_i.obf_done;
    irq_set[IrqCorrFail] = corr_fail_i;
  end

  // Update interrupt registers
  assign irq_clear = wr_select[IdxIrqStatus] ? wr_data_i[IrqW-1:0] & wr_mask[IrqW-1:0] : '0;
  assign irq_status_d = irq_status_q & ~irq_clear | irq_set;
  assign irq_enable_d = wr_select[IdxIrqEnable] ?
      irq_enable_q & ~wr_mask[IrqW-1:0] | wr_data_i[IrqW-1:0] & wr_mask[IrqW-1:0] : irq_enable_q;
  assign irq_line_d = wr_select[IdxIrqLine] ?
      irq_line_q & ~wr_mask[IrqW-1:0] | wr_data_i[IrqW-1:0] & wr_mask[IrqW-1:0] : irq_line_q;

  // Route pending interrupts to the lines
  assign irq_d[0] = |(irq_status_d & irq_enable_d & ~irq_line_d);
  assign irq_d[1] = |(irq_status_d & irq_enable_d & irq_line_d);

  // Store registers
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int index = 0; index < NumCfgRegs; index++) begin
        cfg_q[index] <= CfgReset[index];
      end
      err_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_line_q <= '0;
      irq_q <= '0;
      slot_status_q <= '0;
      poc_state_q <= POC_CONFIG;
      cs_pending_q <= 1'b0;
      cmd_valid_q <= 1'b0;
      cmd_q <= CMD_NOP;
    end else begin
      cfg_q <= cfg_d;
      err_q <= err_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_line_q <= irq_line_d;
      irq_q <= irq_d;
      poc_state_q <= poc_i.state;
      cs_pending_q <= cs_pending_d;
      cmd_valid_q <= cmd_valid_d;
      cmd_q <= cmd_d;
      if (slot_result_valid_i) begin
        slot_status_q <= {
          1'b0,
          slot_result_i.cycle,
          slot_result_i.channel,
          slot_result_i.delivered,
          slot_result_i.status_b,
          slot_result_i.status_a,
          slot_result_i.slot_id
        };
      end
    end
  end

  // Assemble read values
  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      read_value[index] = '0;
    end
    read_value[IdxId] = IdValue;
    read_value[IdxPocStatus] = {
      22'b0, poc_i.coldstart_allowed, tb_i.running, poc_i.startup, poc_i.state
    };
    read_value[IdxErrorFlags] = 32'(err_q);
    read_value[IdxCycleStatus] = {6'b0, tb_i.segment, 2'b0, tb_i.cycle, 2'b0, tb_i.mt_in_cycle};
    read_value[IdxErrorCount] = 32'(fail_count_i);
    read_value[IdxChanStatus] = 32'(dec_idle_i);
    read_value[IdxSlotStatus] = slot_status_q;
    for (int index = 0; index < NumCfgRegs; index++) begin
      read_value[int'(IdxNodeCfg)+index] = cfg_q[index];
    end
    read_value[IdxIrqStatus] = 32'(irq_status_q);
    read_value[IdxIrqEnable] = 32'(irq_enable_q);
    read_value[IdxIrqLine] = 32'(irq_line_q);
    read_value[IdxSyncStatus] = {cs_status_i.rate, cs_status_i.offset};
    read_value[IdxSyncFlags] = {
      24'b0,
      cs_status_i.rate_clamped,
      cs_status_i.offset_clamped,
      cs_status_i.missing_sync,
      cs_status_i.few_readings,
      cs_status_i.readings
    };
  end

  // Select read data from the registered decode
  always_comb begin
    rd_data_o = '0;
    for (int index = 0; index < NumRegs; index++) begin
      rd_data_o |= rd_select_q[index] ? read_value[index] : '0;
    end
  end
  assign rd_err_o = !(|rd_select_q);

  // Pack the protocol configuration
  always_comb begin
    cfg_o = '0;
    cfg_o.node_id = cfg_q[0][5:0];
    cfg_o.coldstart = cfg_q[0][8];
    cfg_o.sync_node = cfg_q[0][9];
    cfg_o.key_slot = cfg_q[0][25:16];
    cfg_o.rate = stg_rate_e'(cfg_q[1][1:0]);
    cfg_o.tss_len = cfg_q[1][7:4];
    cfg_o.channels = cfg_q[1][9:8];
    cfg_o.delay_comp_a = cfg_q[1][23:16];
    cfg_o.delay_comp_b = cfg_q[1][31:24];
    cfg_o.cycle_len = cfg_q[2][13:0];
    cfg_o.static_slots = cfg_q[2][25:16];
    cfg_o.static_slot_len = cfg_q[3][10:0];
    cfg_o.action_point = cfg_q[3][21:16];
    cfg_o.static_payload = cfg_q[3][30:24];
    cfg_o.minislots = cfg_q[4][10:0];
    cfg_o.minislot_len = cfg_q[4][21:16];
    cfg_o.minislot_ap = cfg_q[4][28:24];
    cfg_o.symbol_window = cfg_q[5][7:0];
    cfg_o.nit_len = cfg_q[5][25:16];
    cfg_o.offset_limit = cfg_q[6][15:0];
    cfg_o.rate_limit = cfg_q[6][31:16];
    cfg_o.rate_damp = cfg_q[7][3:0];
    cfg_o.listen_timeout = cfg_q[8][15:0];
    cfg_o.noise_timeout = cfg_q[8][31:16];
    cfg_o.passive_limit = cfg_q[9][3:0];
    cfg_o.halt_limit = cfg_q[9][7:4];
    cfg_o.active_return = cfg_q[9][11:8];
    cfg_o.recovery_cycles = cfg_q[9][15:12];
    cfg_o.wakeup_channel = cfg_q[9][16];
    cfg_o.shadow_delay = cfg_q[10][7:0];
    cfg_o.bg_margin = cfg_q[10][20:8];
  end

  // Leave out fields the registers do not show
  // The message handler fetch underrun carries no channel, and the encoders report each
  // underrun with its channel, so ERROR_FLAGS takes the encoder strobes alone.
  assign unused_inputs = ^{poc_i, tb_i, slot_result_i.header, mh_evt_i.fetch_underrun};

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign irq_o = irq_q;

  // Check register rules
  `STG_ASSERT(RdSelectOneHot, $onehot0(rd_select_q))
  `STG_ASSERT(AwSelectOneHot, $onehot0(aw_select_q))
  `STG_ASSERT(CmdStrobeOneClock, cmd_valid_q |=> !cmd_valid_q)
  `STG_ASSERT(CfgLockedOutsideConfig, poc_i.state != POC_CONFIG |=> $stable(cfg_o))

endmodule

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
    output stg_member_slot_t [NumNodes-1:0] member_slots_o,
    output logic                    cmd_valid_o,
    output stg_poc_cmd_e            cmd_o,
    input  stg_poc_ctrl_t           poc_i,
    input  logic                    cmd_refused_i,
    input  logic                    cfg_err_i,
    input  logic             [ 3:0] fail_count_i,
    input  stg_tb_t                 tb_i,
    input  stg_cs_status_t          cs_status_i,
    input  stg_sync_evt_t           cs_reading_i,
    input  logic                    corr_fail_i,
    input  stg_slot_result_t        slot_result_i,
    input  logic                    slot_result_valid_i,
    input  logic             [ 1:0] dec_idle_i,
    input  logic             [ 1:0] enc_underrun_i,
    input  logic                    lock_late_i,
    input  stg_mh_evt_t             mh_evt_i,
    input  logic                    init_busy_i,
    input  logic                    inject_done_i,
    output stg_ecc_ctrl_t           ecc_ctrl_o,
    input  stg_poc_evt_t            poc_evt_i,
    input  stg_mem_status_t         mem_status_i,
    input  stg_bg_evt_t             bg_evt_i,
    output logic             [ 1:0] mts_pending_o,
    input  logic             [ 1:0] mts_sent_i,
    input  logic             [ 1:0] mts_rx_i,
    output logic             [ 1:0] irq_o
);

  `include "stg_assert.svh"

  localparam int unsigned SyncIdWords = 8;

  // Register index
  typedef enum logic [5:0] {
    IdxId,
    IdxPocCmd,
    IdxPocStatus,
    IdxErrorFlags,
    IdxCycleStatus,
    IdxErrorCount,
    IdxChanStatus,
    IdxSlotStatus,
    IdxMemberLo,
    IdxMemberHi,
    IdxWakeupStatus,
    IdxChanErrA,
    IdxChanErrB,
    IdxMtsCtrl,
    IdxTimeLo,
    IdxTimeHi,
    IdxEccCfg,
    IdxEccCount,
    IdxEccInject,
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
    IdxMemberSlot,
    IdxIrqStatus,
    IdxIrqEnable,
    IdxIrqLine,
    IdxTimer0,
    IdxTimer1,
    IdxRelTimer,
    IdxRelCount,
    IdxSyncStatus,
    IdxSyncFlags,
    IdxChanSlotA,
    IdxChanSlotB,
    IdxSyncCount,
    IdxOffsetHistory,
    IdxEccStatus,
    IdxEccCorrRec,
    IdxEccUncorrRec,
    IdxSyncIdEven,
    IdxSyncIdOdd = IdxSyncIdEven + 6'(SyncIdWords),
    IdxLast = IdxSyncIdOdd + 6'(SyncIdWords) - 6'd1
  } reg_index_e;

  localparam int unsigned NumRegs = int'(IdxLast) + 1;
  localparam int unsigned NumCfgRegs = 11;
  localparam int unsigned NumTimers = 3;
  localparam int unsigned RelCountW = 24;
  localparam int unsigned ErrW = 14;
  localparam int unsigned IrqW = 23;

  // Offsets of the registers that the shared package does not list
  localparam logic [15:0] RegTimeLo = 16'h0038;
  localparam logic [15:0] RegTimeHi = 16'h003C;
  localparam logic [15:0] RegEccCfg = 16'h0040;
  localparam logic [15:0] RegEccStatus = 16'h0044;
  localparam logic [15:0] RegEccCount = 16'h0048;
  localparam logic [15:0] RegEccCorrRec = 16'h004C;
  localparam logic [15:0] RegEccUncorrRec = 16'h0050;
  localparam logic [15:0] RegEccInject = 16'h0054;
  localparam logic [15:0] RegTimer0 = 16'h0210;
  localparam logic [15:0] RegTimer1 = 16'h0214;
  localparam logic [15:0] RegRelTimer = 16'h0218;
  localparam logic [15:0] RegRelCount = 16'h021C;
  localparam logic [15:0] RegChanSlotA = 16'h0308;
  localparam logic [15:0] RegChanSlotB = 16'h030C;
  localparam logic [15:0] RegSyncCount = 16'h0310;
  localparam logic [15:0] RegOffsetHistory = 16'h0314;
  localparam logic [15:0] RegSyncIdEven = 16'h0320;
  localparam logic [15:0] RegSyncIdOdd = 16'h0340;

  // Byte offset of each register index
  function automatic logic [15:0] reg_offset(input int unsigned index);
    if (index >= int'(IdxSyncIdOdd)) begin
      return RegSyncIdOdd + 16'(4 * (index - int'(IdxSyncIdOdd)));
    end
    if (index >= int'(IdxSyncIdEven)) begin
      return RegSyncIdEven + 16'(4 * (index - int'(IdxSyncIdEven)));
    end
    unique case (index)
      int'(IdxId):            return RegId;
      int'(IdxPocCmd):        return RegPocCmd;
      int'(IdxPocStatus):     return RegPocStatus;
      int'(IdxErrorFlags):    return RegErrorFlags;
      int'(IdxCycleStatus):   return RegCycleStatus;
      int'(IdxErrorCount):    return RegErrorCount;
      int'(IdxChanStatus):    return RegChanStatus;
      int'(IdxSlotStatus):    return RegSlotStatus;
      int'(IdxMemberLo):      return RegMemberLo;
      int'(IdxMemberHi):      return RegMemberHi;
      int'(IdxWakeupStatus):  return RegWakeupStatus;
      int'(IdxChanErrA):      return RegChanErrA;
      int'(IdxChanErrB):      return RegChanErrB;
      int'(IdxMtsCtrl):       return RegMtsCtrl;
      int'(IdxTimeLo):        return RegTimeLo;
      int'(IdxTimeHi):        return RegTimeHi;
      int'(IdxEccCfg):        return RegEccCfg;
      int'(IdxEccStatus):     return RegEccStatus;
      int'(IdxEccCount):      return RegEccCount;
      int'(IdxEccCorrRec):    return RegEccCorrRec;
      int'(IdxEccUncorrRec):  return RegEccUncorrRec;
      int'(IdxEccInject):     return RegEccInject;
      int'(IdxNodeCfg):       return RegNodeCfg;
      int'(IdxLineCfg):       return RegLineCfg;
      int'(IdxCycleCfg):      return RegCycleCfg;
      int'(IdxStaticCfg):     return RegStaticCfg;
      int'(IdxDynCfg):        return RegDynCfg;
      int'(IdxSegCfg):        return RegSegCfg;
      int'(IdxSyncLimits):    return RegSyncLimits;
      int'(IdxSyncCfg):       return RegSyncCfg;
      int'(IdxStartupCfg):    return RegStartupCfg;
      int'(IdxPocCfg):        return RegPocCfg;
      int'(IdxMaCfg):         return RegMaCfg;
      int'(IdxMemberSlot):    return RegMemberSlot;
      int'(IdxIrqStatus):     return RegIrqStatus;
      int'(IdxIrqEnable):     return RegIrqEnable;
      int'(IdxIrqLine):       return RegIrqLine;
      int'(IdxTimer0):        return RegTimer0;
      int'(IdxTimer1):        return RegTimer1;
      int'(IdxRelTimer):      return RegRelTimer;
      int'(IdxRelCount):      return RegRelCount;
      int'(IdxSyncStatus):    return RegSyncStatus;
      int'(IdxSyncFlags):     return RegSyncFlags;
      int'(IdxChanSlotA):     return RegChanSlotA;
      int'(IdxChanSlotB):     return RegChanSlotB;
      int'(IdxSyncCount):     return RegSyncCount;
      int'(IdxOffsetHistory): return RegOffsetHistory;
      default:                return 16'hFFFF;
    endcase
  endfunction

  // Registers that refuse every write
  function automatic logic read_only(input int unsigned index);
    return index == int'(IdxId) || index == int'(IdxPocStatus) ||
        index == int'(IdxCycleStatus) || index == int'(IdxErrorCount) ||
        index == int'(IdxChanStatus) || index == int'(IdxSlotStatus) ||
        index == int'(IdxMemberLo) || index == int'(IdxMemberHi) || index == int'(IdxTimeLo) ||
        index == int'(IdxTimeHi) || index == int'(IdxRelCount) || index >= int'(IdxSyncStatus);
  endfunction

  function automatic logic [NumRegs-1:0] read_only_mask();
    logic [NumRegs-1:0] mask;
    for (int unsigned index = 0; index < NumRegs; index++) begin
      mask[index] = read_only(index);
    end
    return mask;
  endfunction

  localparam logic [NumRegs-1:0] ReadOnly = read_only_mask();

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
  localparam int unsigned IrqTimer0 = 9;
  localparam int unsigned IrqTimer1 = 10;
  localparam int unsigned IrqRelTimer = 11;
  localparam int unsigned IrqMembership = 12;
  localparam int unsigned IrqMinority = 13;
  localparam int unsigned IrqWakeupRx = 14;
  localparam int unsigned IrqWakeupDone = 15;
  localparam int unsigned IrqBgViolation = 16;
  localparam int unsigned IrqBgStuck = 17;
  localparam int unsigned IrqBgBabble = 18;
  localparam int unsigned IrqSyncFlags = 19;
  localparam int unsigned IrqChanError = 20;
  localparam int unsigned IrqEccCorrected = 21;
  localparam int unsigned IrqEccUncorrectable = 22;

  // MTS_CTRL bits
  localparam int unsigned MtsRefused = 2;
  localparam int unsigned MtsRxA = 8;

  // WAKEUP_STATUS bits
  localparam int unsigned WusRxA = 8;

  // Decode one aligned byte address into a one-hot register select
  function automatic logic [NumRegs-1:0] decode(input logic [15:0] addr);
    logic [NumRegs-1:0] select;
    for (int unsigned index = 0; index < NumRegs; index++) begin
      select[index] = addr == reg_offset(index);
    end
    return select;
  endfunction

  // Expand write strobes into a bit mask
  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  logic [NumRegs-1:0] rd_select_q;
  logic rd_take_q;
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
  logic cs_sample;
  logic cs_pending_d;
  logic cs_pending_q;
  logic cs_flagged;
  logic [31:0] read_value[NumRegs];
  logic unused_inputs;

  // Membership slot table, written one entry at a time through MEMBER_SLOT
  stg_member_slot_t [NumNodes-1:0] member_slots_q;
  logic [NodeW-1:0] member_index_q;
  logic [31:0] member_word;
  logic [31:0] member_word_new;

  // Holding registers for reads in two parts
  logic [31:0] member_hi_q;
  logic [31:0] time_hi_q;

  // Wakeup and media test symbol state
  stg_wakeup_e wakeup_result_q;
  logic [1:0] wus_rx_d;
  logic [1:0] wus_rx_q;
  logic [1:0] mts_request_d;
  logic [1:0] mts_request_q;
  logic mts_refused_d;
  logic mts_refused_q;
  logic [1:0] mts_rx_d;
  logic [1:0] mts_rx_q;
  logic mts_write;
  logic [1:0] mts_set;

  // Timers and status vectors
  logic [NumTimers-1:0] timer_wr;
  logic [31:0] timer_cfg[NumTimers];
  logic [RelCountW-1:0] rel_count;
  logic [NumTimers-1:0] timer_fire;
  logic [2:0] chan_err_clear[NumChannels];
  logic [31:0] chan_err[NumChannels];
  logic chan_err_inc;
  logic [31:0] chan_slot[NumChannels];
  logic [31:0] sync_count;
  logic [31:0] offset_history;
  logic [31:0] sync_id_even[SyncIdWords];
  logic [31:0] sync_id_odd[SyncIdWords];

  // Message RAM protection registers
  logic ecc_refused;
  logic [31:0] ecc_cfg;
  logic [31:0] ecc_status;
  logic [31:0] ecc_count;
  logic [31:0] ecc_corr_rec;
  logic [31:0] ecc_uncorr_rec;
  logic [31:0] ecc_inject;

  // Capture address decodes
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_select_q <= '0;
      rd_take_q   <= 1'b0;
      aw_select_q <= '0;
    end else begin
      rd_take_q <= rd_capture_i;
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
  assign wr_read_only = |(aw_select_q & ReadOnly);
  assign wr_locked = |aw_select_q[IdxMemberSlot:IdxNodeCfg] && poc_i.state != POC_CONFIG;
  assign wr_err_o = !(|aw_select_q) || wr_read_only || wr_locked || ecc_refused;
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

  // Merge a MEMBER_SLOT write into the entry it names
  assign member_word = {
    10'b0,
    member_index_q,
    member_slots_q[member_index_q].checked,
    5'b0,
    member_slots_q[member_index_q].slot
  };
  assign member_word_new = member_word & ~wr_mask | wr_data_i & wr_mask;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      member_slots_q <= '0;
      member_index_q <= '0;
    end else if (wr_select[IdxMemberSlot]) begin
      member_index_q <= member_word_new[21:16];
      member_slots_q[member_word_new[21:16]] <= '{
          checked: member_word_new[15],
          slot: member_word_new[StaticSlotW-1:0]
      };
    end
  end

  assign member_slots_o = member_slots_q;

  // Issue commands from byte lane 0
  // The strobe leaves unregistered, so the POC acts on the edge that updates every other register
  // and a FREEZE stops the schedule in the clock after the last handshake. POC_CMD is never
  // locked or read-only, so its decode bit stands in for the access check.
  assign cmd_valid_o = wr_valid_i && aw_select_q[IdxPocCmd] && wr_strb_i[0];
  assign cmd_o = stg_poc_cmd_e'(wr_data_i[3:0]);

  // Take the clock sync flags once per correction
  // The flags hold the last correction, published a few clocks after the static segment ends.
  // They are taken at the next cycle start or schedule stop, and only after a static segment end
  // to avoid counting a stale result again.
  assign cs_sample = cs_pending_q && (tb_i.cycle_start || !tb_i.running);
  assign cs_pending_d = tb_i.running && tb_i.static_end || cs_pending_q && !cs_sample;
  assign cs_flagged = cs_status_i.few_readings || cs_status_i.missing_sync ||
      cs_status_i.offset_clamped || cs_status_i.rate_clamped;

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

  // Write the timers
  assign timer_wr = {wr_select[IdxRelTimer], wr_select[IdxTimer1], wr_select[IdxTimer0]};

  stg_host_if_timers #(
      .NumTimers(NumTimers),
      .RelCountW(RelCountW)
  ) u_timers (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .tb_i       (tb_i),
      .cycle_len_i(cfg_o.cycle_len),
      .wr_i       (timer_wr),
      .wr_data_i  (wr_data_i),
      .wr_mask_i  (wr_mask),
      .cfg_o      (timer_cfg),
      .rel_count_o(rel_count),
      .fire_o     (timer_fire)
  );

  // Clear channel error counters by byte lane
  assign chan_err_clear[ChA] = wr_select[IdxChanErrA] ? wr_strb_i[2:0] : '0;
  assign chan_err_clear[ChB] = wr_select[IdxChanErrB] ? wr_strb_i[2:0] : '0;

  stg_host_if_status #(
      .SyncIdWords(SyncIdWords)
  ) u_status (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .tb_i               (tb_i),
      .static_slots_i     (cfg_o.static_slots),
      .slot_result_i      (slot_result_i),
      .slot_result_valid_i(slot_result_valid_i),
      .reading_i          (cs_reading_i),
      .cs_sample_i        (cs_sample),
      .cs_status_i        (cs_status_i),
      .chan_err_clear_i   (chan_err_clear),
      .chan_err_o         (chan_err),
      .chan_err_inc_o     (chan_err_inc),
      .chan_slot_o        (chan_slot),
      .sync_count_o       (sync_count),
      .offset_history_o   (offset_history),
      .sync_id_even_o     (sync_id_even),
      .sync_id_odd_o      (sync_id_odd)
  );

  // Keep the scrub interval, the injection, the counts and the error records
  stg_host_if_ecc u_ecc (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .cfg_sel_i      (aw_select_q[IdxEccCfg]),
      .inject_sel_i   (aw_select_q[IdxEccInject]),
      .cfg_wr_i       (wr_select[IdxEccCfg]),
      .count_wr_i     (wr_select[IdxEccCount]),
      .inject_wr_i    (wr_select[IdxEccInject]),
      .wr_data_i      (wr_data_i),
      .wr_strb_i      (wr_strb_i),
      .wr_refused_o   (ecc_refused),
      .irq_status_i   (irq_status_q[IrqEccUncorrectable:IrqEccCorrected]),
      .irq_clear_i    (irq_clear[IrqEccUncorrectable:IrqEccCorrected]),
      .evt_i          (mh_evt_i.ecc),
      .init_busy_i    (init_busy_i),
      .inject_done_i  (inject_done_i),
      .ctrl_o         (ecc_ctrl_o),
      .cfg_o          (ecc_cfg),
      .status_o       (ecc_status),
      .count_o        (ecc_count),
      .corr_rec_o     (ecc_corr_rec),
      .uncorr_rec_o   (ecc_uncorr_rec),
      .inject_o       (ecc_inject)
  );

  // Record wakeup outcomes and received patterns
  assign wus_rx_d = wus_rx_q & ~(wr_select[IdxWakeupStatus] ?
      wr_data_i[WusRxA+:2] & wr_mask[WusRxA+:2] : 2'b00) | poc_evt_i.wus_rx;

  // Hold media test symbol requests while the node is active
  // A request written outside NORMAL_ACTIVE is dropped and flagged, and a request meeting its
  // sent strobe in one clock stays set, so the write is served in a later symbol window.
  assign mts_write = wr_select[IdxMtsCtrl] && wr_strb_i[0];
  assign mts_set = mts_write ? wr_data_i[1:0] : 2'b00;
  always_comb begin
    mts_request_d = mts_request_q & ~mts_sent_i;
    mts_refused_d = mts_refused_q;
    if (mts_write && wr_data_i[MtsRefused]) begin
      mts_refused_d = 1'b0;
    end
    if (poc_i.state != POC_NORMAL_ACTIVE) begin
      mts_request_d = 2'b00;
      if (|mts_set) begin
        mts_refused_d = 1'b1;
      end
    end else begin
      mts_request_d = mts_request_d | mts_set;
    end
  end
  assign mts_rx_d = mts_rx_q & ~(wr_select[IdxMtsCtrl] ?
      wr_data_i[MtsRxA+:2] & wr_mask[MtsRxA+:2] : 2'b00) | mts_rx_i;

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
    irq_set[IrqTimer0] = timer_fire[0];
    irq_set[IrqTimer1] = timer_fire[1];
    irq_set[IrqRelTimer] = timer_fire[2];
    irq_set[IrqMembership] = mem_status_i.update && mem_status_i.changed;
    irq_set[IrqMinority] = mem_status_i.update && mem_status_i.minority;
    irq_set[IrqWakeupRx] = |poc_evt_i.wus_rx;
    irq_set[IrqWakeupDone] = poc_evt_i.wakeup_done;
    irq_set[IrqBgViolation] = bg_evt_i.violation;
    irq_set[IrqBgStuck] = |bg_evt_i.stuck;
    irq_set[IrqBgBabble] = |bg_evt_i.babble;
    irq_set[IrqSyncFlags] = cs_sample && cs_flagged;
    irq_set[IrqChanError] = chan_err_inc;
    irq_set[IrqEccCorrected] = mh_evt_i.ecc.corrected;
    irq_set[IrqEccUncorrectable] = mh_evt_i.ecc.uncorrectable;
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
      member_hi_q <= '0;
      time_hi_q <= '0;
      wakeup_result_q <= WU_NONE;
      wus_rx_q <= '0;
      mts_request_q <= '0;
      mts_refused_q <= 1'b0;
      mts_rx_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      err_q <= err_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_line_q <= irq_line_d;
      irq_q <= irq_d;
      poc_state_q <= poc_i.state;
      cs_pending_q <= cs_pending_d;
      wus_rx_q <= wus_rx_d;
      mts_request_q <= mts_request_d;
      mts_refused_q <= mts_refused_d;
      mts_rx_q <= mts_rx_d;
      if (poc_evt_i.wakeup_done) begin
        wakeup_result_q <= poc_evt_i.wakeup_result;
      end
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

      // Copy the second half in the clock that reads the first
      if (rd_take_q && rd_select_q[IdxMemberLo]) begin
        member_hi_q <= mem_status_i.members[63:32];
      end
      if (rd_take_q && rd_select_q[IdxTimeLo]) begin
        time_hi_q <= read_value[IdxCycleStatus];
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
    read_value[IdxCycleStatus] = tb_i.running ?
        {6'b0, tb_i.segment, 2'b0, tb_i.cycle, 2'b0, tb_i.mt_in_cycle} : '0;
    read_value[IdxErrorCount] = 32'(fail_count_i);
    read_value[IdxChanStatus] = 32'(dec_idle_i);
    read_value[IdxSlotStatus] = slot_status_q;
    read_value[IdxMemberLo] = mem_status_i.members[31:0];
    read_value[IdxMemberHi] = member_hi_q;
    read_value[IdxWakeupStatus] = {22'b0, wus_rx_q, 6'b0, wakeup_result_q};
    read_value[IdxChanErrA] = chan_err[ChA];
    read_value[IdxChanErrB] = chan_err[ChB];
    read_value[IdxMtsCtrl] = {22'b0, mts_rx_q, 5'b0, mts_refused_q, mts_request_q};
    read_value[IdxTimeLo] = tb_i.running ? 32'(tb_i.ut_in_cycle) : '0;
    read_value[IdxTimeHi] = time_hi_q;
    read_value[IdxEccCfg] = ecc_cfg;
    read_value[IdxEccStatus] = ecc_status;
    read_value[IdxEccCount] = ecc_count;
    read_value[IdxEccCorrRec] = ecc_corr_rec;
    read_value[IdxEccUncorrRec] = ecc_uncorr_rec;
    read_value[IdxEccInject] = ecc_inject;
    for (int index = 0; index < NumCfgRegs; index++) begin
      read_value[int'(IdxNodeCfg)+index] = cfg_q[index];
    end
    read_value[IdxMemberSlot] = member_word;
    read_value[IdxIrqStatus] = 32'(irq_status_q);
    read_value[IdxIrqEnable] = 32'(irq_enable_q);
    read_value[IdxIrqLine] = 32'(irq_line_q);
    read_value[IdxTimer0] = timer_cfg[0];
    read_value[IdxTimer1] = timer_cfg[1];
    read_value[IdxRelTimer] = timer_cfg[2];
    read_value[IdxRelCount] = 32'(rel_count);
    read_value[IdxSyncStatus] = {cs_status_i.rate, cs_status_i.offset};
    read_value[IdxSyncFlags] = {
      24'b0,
      cs_status_i.rate_clamped,
      cs_status_i.offset_clamped,
      cs_status_i.missing_sync,
      cs_status_i.few_readings,
      cs_status_i.readings
    };
    read_value[IdxChanSlotA] = chan_slot[ChA];
    read_value[IdxChanSlotB] = chan_slot[ChB];
    read_value[IdxSyncCount] = sync_count;
    read_value[IdxOffsetHistory] = offset_history;
    for (int word = 0; word < SyncIdWords; word++) begin
      read_value[int'(IdxSyncIdEven)+word] = sync_id_even[word];
      read_value[int'(IdxSyncIdOdd)+word]  = sync_id_odd[word];
    end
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
  assign unused_inputs = ^{
    poc_i,
    tb_i,
    slot_result_i.header,
    mh_evt_i.fetch_underrun,
    member_word_new[31:22],
    member_word_new[14:10]
  };

  assign mts_pending_o = mts_request_q;
  assign irq_o = irq_q;

  // Check register rules
  `STG_ASSERT(RdSelectOneHot, $onehot0(rd_select_q))
  `STG_ASSERT(AwSelectOneHot, $onehot0(aw_select_q))
  `STG_ASSERT(CmdStrobeOneClock, cmd_valid_o |=> !cmd_valid_o)
  `STG_ASSERT(CmdOnlyOnCommit, cmd_valid_o |-> wr_commit)
  `STG_ASSERT(CfgLockedOutsideConfig, poc_i.state != POC_CONFIG |=> $stable(cfg_o))
  `STG_ASSERT(MemberSlotsLocked, poc_i.state != POC_CONFIG |=> $stable(member_slots_o))
  `STG_ASSERT(MtsOnlyWhenActive, |mts_request_q |-> poc_state_q == POC_NORMAL_ACTIVE)
  `STG_ASSERT(
      IrqLinesFollowStatus,
      irq_q == {|(irq_status_q & irq_enable_q & irq_line_q), |(irq_status_q & irq_enable_q & ~irq_line_q)})

  // Check that every register has its own offset
  `STG_ASSERT_INIT(RegOffsetsDistinct, distinct_offsets())

  function automatic logic distinct_offsets();
    logic [15:0] offset;
    for (int unsigned first = 0; first < NumRegs; first++) begin
      offset = reg_offset(first);
      if (offset == 16'hFFFF || offset[1:0] != 2'b00) return 1'b0;
      for (int unsigned second = first + 1; second < NumRegs; second++) begin
        if (offset == reg_offset(second)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endmodule

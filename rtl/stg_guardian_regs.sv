// Guardian registers

module stg_guardian_regs
  import stg_pkg::*;
  import stg_guardian_pkg::*;
#(
    localparam int unsigned ReqW = 1 + RegWordW + 32 + 4,
    localparam int unsigned RspW = 1 + 32
) (
    input  logic                                clk_i,
    input  logic                                rst_n_i,
    input  logic                                bridge_rst_n_i,
    input  logic                                req_valid_i,
    input  logic            [         ReqW-1:0] req_data_i,
    output logic                                rsp_valid_o,
    input  logic                                rsp_ready_i,
    output logic            [         RspW-1:0] rsp_data_o,
    input  stg_bg_state_e                       state_i,
    input  logic            [  NumChannels-1:0] stuck_i,
    input  logic            [  NumChannels-1:0] babble_i,
    input  logic                                startup_open_i,
    input  logic                                rate_known_i,
    input  logic            [             15:0] violations_i,
    input  logic            [        TickW-1:0] measured_i,
    input  logic            [        TickW-1:0] rate_i,
    output stg_gd_cfg_t                         cfg_o,
    output stg_gd_derived_t                     derived_o,
    output logic                                armed_o,
    output logic                                arm_o,
    output logic            [  NumChannels-1:0] clear_stuck_o,
    output logic            [  NumChannels-1:0] clear_babble_o,
    output logic                                table_en_o,
    output logic                                table_we_o,
    output logic            [TableRamAddrW-1:0] table_addr_o,
    output logic            [             31:0] table_wdata_o,
    input  logic            [             31:0] table_rdata_i
);

  `include "stg_assert.svh"

  localparam int unsigned CfgWords = 8;
  localparam int unsigned CfgIndexW = 3;
  localparam logic [CfgWords-1:0][31:0] CfgMask = {
    32'h0000_FFFF,  // GD_RATE_CFG
    32'hFFFF_FFFF,  // GD_LIMIT_CFG
    32'hFFFF_FFFF,  // GD_LISTEN_CFG
    32'h03FF_1FFF,  // GD_WINDOW_CFG
    32'h0FFF_3FFF,  // GD_SEG_CFG
    32'hFF3F_07FF,  // GD_STATIC_CFG
    32'h03FF_3FFF,  // GD_CYCLE_CFG
    32'h0000_7FF3  // GD_LINE_CFG
  };
  localparam logic [TableAddrW-1:0] TableLastWord = '1;

  typedef enum logic [2:0] {
    RegIdle,
    RegTableRead,
    RegTableMerge,
    RegRespond
  } reg_state_e;

  // Split the request
  logic req_write;
  logic [RegWordW-1:0] req_word;
  logic [31:0] req_wdata;
  logic [3:0] req_wstrb;
  logic [ReqW-1:0] req_q;
  logic pending_q;
  logic [31:0] lane_mask;

  assign {req_write, req_word, req_wdata, req_wstrb} = req_q;
  assign lane_mask = {{8{req_wstrb[3]}}, {8{req_wstrb[2]}}, {8{req_wstrb[1]}}, {8{req_wstrb[0]}}};

  // Configuration words
  logic [CfgWords-1:0][31:0] cfg_words_q;
  stg_gd_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.rate = (cfg_words_q[0][1:0] == 2'd3) ? RATE_10M : stg_rate_e'(cfg_words_q[0][1:0]);
    cfg.tss_len = cfg_words_q[0][7:4];
    cfg.ticks_per_mt = cfg_words_q[0][14:8];
    cfg.cycle_len = cfg_words_q[1][13:0];
    cfg.static_slots = cfg_words_q[1][25:16];
    cfg.slot_len = cfg_words_q[2][10:0];
    cfg.action_point = cfg_words_q[2][21:16];
    cfg.shadow_delay = cfg_words_q[2][31:24];
    cfg.dyn_len = cfg_words_q[3][13:0];
    cfg.symbol_len = cfg_words_q[3][23:16];
    cfg.dyn_perm = cfg_words_q[3][25:24];
    cfg.symbol_perm = cfg_words_q[3][27:26];
    cfg.margin = cfg_words_q[4][12:0];
    cfg.key_slot = cfg_words_q[4][25:16];
    cfg.listen_timeout = cfg_words_q[5][15:0];
    cfg.stuck_limit = cfg_words_q[5][31:16];
    cfg.babble_limit = cfg_words_q[6][15:0];
    cfg.tolerance = cfg_words_q[6][31:16];
    cfg.rate_bound = cfg_words_q[7][15:0];
  end

  assign cfg_o = cfg;

  // Multiply the schedule figures one at a time with a shared shift-and-add unit
  // The figures change only with a configuration write, so every write starts the sequence
  // again, and arming waits until it has ended.
  localparam int unsigned McandW = 16;
  localparam int unsigned MplierW = 16;
  localparam int unsigned ProductW = McandW + MplierW;
  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] StepLast = StepW'(MplierW - 1);
  localparam logic [1:0] SettleLast = 2'd3;

  typedef enum logic [3:0] {
    ProdDt,
    ProdSlot,
    ProdCycle,
    ProdStatic,
    ProdDyn,
    ProdSymbol,
    ProdPpm,
    ProdRest,
    ProdBound,
    ProdListen,
    ProdSettle,
    ProdDone
  } product_e;

  product_e product_q;
  logic [StepW-1:0] step_q;
  logic [1:0] settle_q;
  logic [ProductW-1:0] shifted_q;
  logic [MplierW-1:0] mplier_bits_q;
  logic [ProductW-1:0] acc_q;
  logic [McandW-1:0] mcand;
  logic [MplierW-1:0] mplier;
  logic [ProductW-1:0] acc_next;
  logic product_end;
  logic derive_start;
  logic derive_ready;

  // Operands of the current product
  logic [MtCycleW:0] rest_mt_q;
  logic [TickW-1:0] rate_bound_q;

  always_comb begin
    mcand  = '0;
    mplier = MplierW'(cfg.ticks_per_mt);
    unique case (product_q)
      ProdDt:     mcand = McandW'(cfg.action_point);
      ProdSlot:   mcand = McandW'(cfg.slot_len);
      ProdCycle:  mcand = McandW'(cfg.cycle_len);
      ProdStatic: begin
        mcand  = McandW'(cfg.slot_len);
        mplier = MplierW'(cfg.static_slots);
      end
      ProdDyn:    mcand = McandW'(cfg.dyn_len);
      ProdSymbol: mcand = McandW'(cfg.symbol_len);
      ProdPpm:    mcand = cfg.rate_bound;
      ProdRest:   mcand = McandW'(rest_mt_q);
      ProdBound: begin
        mcand  = McandW'(cfg.cycle_len);
        mplier = MplierW'(rate_bound_q[13:0]);
      end
      ProdListen: begin
        mcand  = cfg.listen_timeout;
        mplier = cfg.rate_bound;
      end
      default:    mcand = '0;
    endcase
  end

  // Add the multiplicand for each set multiplier bit, the first step from the operands
  always_comb begin
    if (step_q == '0) begin
      acc_next = mplier[0] ? ProductW'(mcand) : '0;
    end else begin
      acc_next = acc_q + (mplier_bits_q[0] ? shifted_q : '0);
    end
  end

  assign product_end = (product_q < ProdSettle) && (step_q == StepLast);
  assign derive_ready = (product_q == ProdDone);

  // Products of two fields
  logic [12:0] dt_q;
  logic [SlotPosW-1:0] slot_ticks_q;
  logic [TickW-1:0] cycle_ticks_q;
  logic [TickW-1:0] static_mt_q;
  logic [TickW-1:0] dyn_ticks_q;
  logic [14:0] symbol_ticks_q;
  logic [22:0] tpm_ppm_q;
  logic [TickW-1:0] rest_len_q;
  logic [TickW-1:0] cycle_bound_q;
  logic [31:0] listen_ppm_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      product_q      <= ProdDt;
      step_q         <= '0;
      settle_q       <= '0;
      shifted_q      <= '0;
      mplier_bits_q  <= '0;
      acc_q          <= '0;
      dt_q           <= '0;
      slot_ticks_q   <= '0;
      cycle_ticks_q  <= '0;
      static_mt_q    <= '0;
      dyn_ticks_q    <= '0;
      symbol_ticks_q <= '0;
      tpm_ppm_q      <= '0;
      rest_len_q     <= '0;
      cycle_bound_q  <= '0;
      listen_ppm_q   <= '0;
    end else if (derive_start) begin
      product_q <= ProdDt;
      step_q    <= '0;
      settle_q  <= '0;
    end else if (product_q == ProdSettle) begin
      // Let the registered steps below take the last product
      settle_q <= settle_q + 1'b1;
      if (settle_q == SettleLast) begin
        product_q <= ProdDone;
      end
    end else if (product_q != ProdDone) begin
      acc_q <= acc_next;
      if (step_q == '0) begin
        shifted_q     <= ProductW'(mcand) << 1;
        mplier_bits_q <= mplier >> 1;
      end else begin
        shifted_q     <= shifted_q << 1;
        mplier_bits_q <= mplier_bits_q >> 1;
      end
      step_q <= step_q + 1'b1;

      // Store the finished product
      if (product_end) begin
        step_q <= '0;
        product_q <= product_e'(product_q + 1'b1);
        unique case (product_q)
          ProdDt:     dt_q <= 13'(acc_next);
          ProdSlot:   slot_ticks_q <= SlotPosW'(acc_next);
          ProdCycle:  cycle_ticks_q <= TickW'(acc_next);
          ProdStatic: static_mt_q <= TickW'(acc_next);
          ProdDyn:    dyn_ticks_q <= TickW'(acc_next);
          ProdSymbol: symbol_ticks_q <= 15'(acc_next);
          ProdPpm:    tpm_ppm_q <= 23'(acc_next);
          ProdRest:   rest_len_q <= TickW'(acc_next);
          ProdBound:  cycle_bound_q <= TickW'(acc_next >> 10);
          ProdListen: listen_ppm_q <= acc_next;
          default:    ;
        endcase
      end
    end
  end

  // Derive the rest of the figures from the products with shifts and adds
  logic [2:0] bit_shift;
  logic [9:0] tss_ticks_q;
  logic [12:0] shadow_ticks_q;
  logic [4:0] latency_q;
  logic [33:0] bound_product_q;
  logic [41:0] listen_scaled_q;
  logic [15:0] listen_allowance;
  logic [15:0] listen_lag;
  logic [16:0] listen_cut;
  stg_gd_derived_t derived_q;

  assign bit_shift = 3'd3 + {1'b0, cfg.rate};

  // Open the startup window early by the drift of the listen timeout and the idle detection
  // The allowance is L x rate_bound x 1,074 / 2^30 plus 1, which rounds L x rate_bound / 10^6
  // up. The lag covers 12 bits of idle detection and one macrotick of each prescaler.
  assign listen_allowance = 16'(listen_scaled_q >> 30) + 16'd1;

  always_comb begin
    unique case (cfg.rate)
      RATE_5M:  listen_lag = 16'd5;
      RATE_2M5: listen_lag = 16'd7;
      default:  listen_lag = 16'd4;
    endcase
  end

  assign listen_cut = {1'b0, listen_allowance} + {1'b0, listen_lag};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tss_ticks_q     <= '0;
      shadow_ticks_q  <= '0;
      latency_q       <= '0;
      rest_mt_q       <= '0;
      bound_product_q <= '0;
      rate_bound_q    <= '0;
      listen_scaled_q <= '0;
      derived_q       <= '0;
    end else begin
      tss_ticks_q    <= 10'({6'd0, cfg.tss_len} + 10'd3) << bit_shift;
      shadow_ticks_q <= 13'({5'd0, cfg.shadow_delay} << bit_shift);
      unique case (cfg.rate)
        RATE_5M:  latency_q <= 5'd8;
        RATE_2M5: latency_q <= 5'd14;
        default:  latency_q <= 5'd6;
      endcase

      // Window edges, the rest of the cycle and the rate bound
      derived_q.slot_ticks <= slot_ticks_q;
      derived_q.owner_open   <= (SlotPosW'(dt_q) > SlotPosW'(cfg.margin)) ?
          SlotPosW'(dt_q) - SlotPosW'(cfg.margin) : '0;
      derived_q.window_close <= slot_ticks_q - SlotPosW'(dt_q) + SlotPosW'(cfg.margin);
      derived_q.shadow_open <= SlotPosW'(dt_q) + SlotPosW'(shadow_ticks_q) - SlotPosW'(cfg.margin);
      derived_q.frame_offset <= SlotPosW'(dt_q) + SlotPosW'(tss_ticks_q) + SlotPosW'(latency_q);
      derived_q.cycle_ticks <= cycle_ticks_q;
      derived_q.rate_nominal <= TickW'({cfg.ticks_per_mt, 10'd0});
      derived_q.dyn_end <= PosW'(dyn_ticks_q);
      derived_q.symbol_end <= PosW'(dyn_ticks_q) + PosW'(symbol_ticks_q);
      derived_q.startup_ticks <= TimerW'(StartupBits) << bit_shift;
      rest_mt_q <= ({7'd0, cfg.cycle_len} > static_mt_q) ?
          (MtCycleW + 1)'({7'd0, cfg.cycle_len} - static_mt_q) : '0;
      // Multiply by 1,074 / 2^20, which stands for 1,024 / 10^6
      bound_product_q <= ({11'd0, tpm_ppm_q} << 10) + ({11'd0, tpm_ppm_q} << 5) +
          ({11'd0, tpm_ppm_q} << 4) + ({11'd0, tpm_ppm_q} << 1);
      rate_bound_q <= TickW'(bound_product_q >> 20);
      listen_scaled_q <= ({10'd0, listen_ppm_q} << 10) + ({10'd0, listen_ppm_q} << 5) +
          ({10'd0, listen_ppm_q} << 4) + ({10'd0, listen_ppm_q} << 1);
      derived_q.listen_open <= ({1'b0, cfg.listen_timeout} > listen_cut) ?
          TimerW'({1'b0, cfg.listen_timeout} - listen_cut) : '0;

      // Overdue point and cycle bound
      derived_q.rest_len <= PosW'(rest_len_q);
      derived_q.overdue_at <= PosW'(rest_len_q) + PosW'(cfg.tolerance);
      derived_q.rate_bound <= rate_bound_q;
      derived_q.cycle_bound <= cycle_bound_q;
    end
  end

  assign derived_o = derived_q;

  // Arming check
  logic shadow_any;
  logic arm_ok;
  logic [TableWords-1:0] shadow_word_q;

  assign shadow_any = |shadow_word_q;
  assign arm_ok = ({1'b0, cfg.margin} < {1'b0, dt_q}) &&
      (slot_ticks_q >= SlotPosW'(MinSlotTicks)) &&
      (derived_q.listen_open >= TimerW'(cfg.cycle_len)) &&
      !(shadow_any && ({1'b0, shadow_ticks_q} < {1'b0, dt_q} + {cfg.margin, 1'b0}));

  // Find shadow codes in a table word, the word of slot 1,024 without its last slot
  function automatic logic has_shadow(input logic [31:0] word, input logic last_word);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      if (!(last_word && slot == 7)) begin
        found |= (word[4*slot+:2] == BG_SLOT_SHADOW) || (word[4*slot+2+:2] == BG_SLOT_SHADOW);
      end
    end
    return found;
  endfunction

  // Clear the slot table after reset, one word a tick
  logic init_q;
  logic [TableAddrW-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == TableLastWord) begin
        init_q <= 1'b0;
      end
    end
  end

  // Read back the registers
  logic [31:0] read_data;
  logic read_ok;
  logic [15:0] status_low;

  assign status_low = {2'b00, rate_known_i, startup_open_i, babble_i, stuck_i, 5'd0, state_i};

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    if (req_word == GdWordCtrl) begin
      read_data = '0;
    end else if (req_word == GdWordStatus) begin
      read_data = {violations_i, status_low};
    end else if (req_word == GdWordMeasured) begin
      read_data = 32'(measured_i);
    end else if (req_word == GdWordRate) begin
      read_data = 32'(rate_i);
    end else if (req_word >= GdWordLineCfg && req_word <= GdWordRateCfg) begin
      read_data = cfg_words_q[CfgIndexW'(req_word-GdWordLineCfg)];
    end else begin
      read_ok = 1'b0;
    end
  end

  // Serve one access at a time
  // The request and its answer are reset with the bridge, so a reset of either domain drops an
  // access in flight. The configuration keeps to the guardian domain reset.
  reg_state_e reg_state_q;
  logic armed_q;
  logic arm_q;
  logic [NumChannels-1:0] clear_stuck_q;
  logic [NumChannels-1:0] clear_babble_q;
  logic rsp_err_q;
  logic [31:0] rsp_rdata_q;
  logic is_table;
  logic is_cfg;
  logic [CfgIndexW-1:0] cfg_index;
  logic [TableAddrW-1:0] table_word;
  logic [31:0] merged;
  logic arm_request;
  logic serve;
  logic ctrl_write;
  logic arm_write;
  logic clear_write;
  logic cfg_write;

  assign is_table = req_word[RegWordW-1];
  assign is_cfg = (req_word >= GdWordLineCfg) && (req_word <= GdWordRateCfg);
  assign cfg_index = CfgIndexW'(req_word - GdWordLineCfg);
  assign table_word = req_word[TableAddrW-1:0];
  assign merged = (table_rdata_i & ~lane_mask) | (req_wdata & lane_mask);

  // Hold an arming write until the schedule figures are ready
  assign arm_request = !is_table && req_write && (req_word == GdWordCtrl) && req_wstrb[0] &&
      req_wdata[0] && !armed_q;
  assign serve = (reg_state_q == RegIdle) && pending_q && !init_q &&
      (derive_ready || !arm_request);
  assign ctrl_write = serve && !is_table && req_write && (req_word == GdWordCtrl);
  assign arm_write = serve && arm_request;
  assign clear_write = ctrl_write && req_wstrb[1];
  assign cfg_write = serve && !is_table && req_write && is_cfg && !armed_q;
  assign derive_start = cfg_write;

  always_ff @(posedge clk_i or negedge bridge_rst_n_i) begin
    if (!bridge_rst_n_i) begin
      req_q       <= '0;
      pending_q   <= 1'b0;
      reg_state_q <= RegIdle;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      // Hold the request that crossed over
      if (req_valid_i) begin
        req_q     <= req_data_i;
        pending_q <= 1'b1;
      end

      unique case (reg_state_q)
        RegIdle: begin
          if (serve) begin
            rsp_err_q   <= 1'b0;
            rsp_rdata_q <= '0;
            reg_state_q <= RegRespond;
            if (is_table) begin
              if (req_write && armed_q) begin
                rsp_err_q <= 1'b1;
              end else begin
                reg_state_q <= RegTableRead;
              end
            end else if (!req_write) begin
              rsp_err_q   <= !read_ok;
              rsp_rdata_q <= read_ok ? read_data : '0;
            end else if (ctrl_write) begin
              rsp_err_q <= arm_write && !arm_ok;
            end else if (!cfg_write) begin
              rsp_err_q <= 1'b1;
            end
          end
        end
        RegTableRead: begin
          reg_state_q <= req_write ? RegTableMerge : RegRespond;
          if (!req_write) begin
            rsp_rdata_q <= table_rdata_i;
          end
        end
        RegTableMerge: begin
          reg_state_q <= RegRespond;
        end
        RegRespond: begin
          if (rsp_ready_i) begin
            pending_q   <= 1'b0;
            reg_state_q <= RegIdle;
          end
        end
        default: reg_state_q <= RegIdle;
      endcase
    end
  end

  // Apply the configuration writes, arming and flag clears
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cfg_words_q    <= '0;
      armed_q        <= 1'b0;
      arm_q          <= 1'b0;
      clear_stuck_q  <= '0;
      clear_babble_q <= '0;
      shadow_word_q  <= '0;
    end else begin
      arm_q          <= arm_write && arm_ok;
      clear_stuck_q  <= clear_write ? req_wdata[11:10] : '0;
      clear_babble_q <= clear_write ? req_wdata[9:8] : '0;
      if (arm_write && arm_ok) begin
        armed_q <= 1'b1;
      end
      if (cfg_write) begin
        cfg_words_q[cfg_index] <= (cfg_words_q[cfg_index] & ~lane_mask) |
            (req_wdata & lane_mask & CfgMask[cfg_index]);
      end
      if (reg_state_q == RegTableMerge) begin
        shadow_word_q[table_word] <= has_shadow(merged, table_word == TableLastWord);
      end
    end
  end

  assign rsp_valid_o = (reg_state_q == RegRespond);
  assign rsp_data_o  = {rsp_err_q, rsp_rdata_q};

  // Drive the table port, the sweep first
  always_comb begin
    table_en_o    = 1'b0;
    table_we_o    = 1'b0;
    table_addr_o  = '0;
    table_wdata_o = '0;
    if (init_q) begin
      table_en_o   = 1'b1;
      table_we_o   = 1'b1;
      table_addr_o = TableRamAddrW'(init_addr_q);
    end else if (reg_state_q == RegIdle && pending_q && is_table && !(req_write && armed_q)) begin
      table_en_o   = 1'b1;
      table_addr_o = TableRamAddrW'(table_word);
    end else if (reg_state_q == RegTableMerge) begin
      table_en_o    = 1'b1;
      table_we_o    = 1'b1;
      table_addr_o  = TableRamAddrW'(table_word);
      table_wdata_o = merged;
    end
  end

  assign armed_o = armed_q;
  assign arm_o = arm_q;
  assign clear_stuck_o = clear_stuck_q;
  assign clear_babble_o = clear_babble_q;

  `STG_ASSERT(no_request_while_busy, req_valid_i |-> !pending_q)
  `STG_ASSERT(table_locked, table_we_o |-> !armed_q)
  `STG_ASSERT(armed_with_figures, armed_q |-> derive_ready)

endmodule

// Cover points of the test plan

// Bound into every stg_ttcc of the top-level and cluster builds. Each group samples on the event
// it names, never on every clock, so that the long cluster runs pay little for it. Verilator
// returns 0 from get_coverage(), so scripts/coverage.py reads the hits from the data files.
module stg_dv_cover
  import stg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_n_i,
    input stg_poc_ctrl_t    poc_i,
    input stg_tb_t          tb_i,
    input stg_dec_evt_t     dec_evt_i          [NumChannels],
    input stg_slot_result_t slot_result_i,
    input logic             slot_result_valid_i,
    input stg_corr_t        corr_i,
    input logic             corr_ok_i,
    input logic             corr_fail_i,
    input stg_cs_status_t   cs_status_i,
    input logic             cmd_refused_i,
    input logic             cfg_err_i,
    input logic             lock_late_i,
    input logic       [1:0] enc_underrun_i,
    input stg_mh_evt_t      mh_evt_i,
    input stg_poc_evt_t     poc_evt_i,
    input stg_mem_status_t  mem_status_i,
    input logic             minority_i,
    input stg_bg_evt_t      bg_evt_i,
    input logic             s_axi_awvalid,
    input logic             s_axi_awready,
    input logic      [15:0] s_axi_awaddr,
    input logic             s_axi_bvalid,
    input logic             s_axi_bready,
    input logic       [1:0] s_axi_bresp,
    input logic             s_axi_arvalid,
    input logic             s_axi_arready,
    input logic      [15:0] s_axi_araddr,
    input logic             s_axi_rvalid,
    input logic             s_axi_rready,
    input logic       [1:0] s_axi_rresp
);

  // Frame error kinds, decoder flags then slot status bits
  typedef enum logic [3:0] {
    ERR_CODING       = 4'd0,
    ERR_HEADER_CRC   = 4'd1,
    ERR_FRAME_CRC    = 4'd2,
    ERR_LENGTH       = 4'd3,
    ERR_SYNTAX       = 4'd4,
    ERR_CONTENT      = 4'd5,
    ERR_BOUNDARY     = 4'd6,
    ERR_TX_CONFLICT  = 4'd7
  } err_kind_e;

  // Interrupt sources in IRQ_STATUS bit order
  typedef enum logic [4:0] {
    IRQ_CYCLE_START       = 5'd0,
    IRQ_RX_DONE           = 5'd1,
    IRQ_TX_DONE           = 5'd2,
    IRQ_FIFO_NOT_EMPTY    = 5'd3,
    IRQ_POC_STATE         = 5'd4,
    IRQ_ERROR             = 5'd5,
    IRQ_IBF_DONE          = 5'd6,
    IRQ_OBF_DONE          = 5'd7,
    IRQ_CORRECTION_FAILED = 5'd8,
    IRQ_MEMBERSHIP        = 5'd12,
    IRQ_MINORITY          = 5'd13,
    IRQ_WAKEUP_RX         = 5'd14,
    IRQ_WAKEUP_DONE       = 5'd15,
    IRQ_BG_VIOLATION      = 5'd16,
    IRQ_BG_STUCK          = 5'd17,
    IRQ_BG_BABBLE         = 5'd18,
    IRQ_SYNC_FLAGS        = 5'd19
  } irq_source_e;

  // AXI regions of the register map
  typedef enum logic [1:0] {
    REGION_LOCAL    = 2'd0,
    REGION_MESSAGE  = 2'd1,
    REGION_GUARDIAN = 2'd2,
    REGION_NONE     = 2'd3
  } region_e;

  function automatic region_e region_of(logic [15:0] addr);
    if (addr < RegMhBase) return REGION_LOCAL;
    if (addr < 16'h0500 || (addr >= RegIbfBase && addr < 16'h1400)) return REGION_MESSAGE;
    if (addr >= RegGuardianBase && addr <= RegGuardianLast) return REGION_GUARDIAN;
    return REGION_NONE;
  endfunction

  // POC states and the transitions of the specification
  covergroup cg_poc with function sample (stg_poc_state_e from, stg_poc_state_e to);
    cp_state: coverpoint to {
      bins config_state = {POC_CONFIG};
      bins ready = {POC_READY};
      bins wakeup = {POC_WAKEUP};
      bins startup = {POC_STARTUP};
      bins normal_active = {POC_NORMAL_ACTIVE};
      bins normal_passive = {POC_NORMAL_PASSIVE};
      bins halt = {POC_HALT};
    }
    cp_transition: coverpoint {from, to} {
      bins config_to_ready = {{POC_CONFIG, POC_READY}};
      bins ready_to_config = {{POC_READY, POC_CONFIG}};
      bins halt_to_config = {{POC_HALT, POC_CONFIG}};
      bins ready_to_wakeup = {{POC_READY, POC_WAKEUP}};
      bins wakeup_to_ready = {{POC_WAKEUP, POC_READY}};
      bins ready_to_startup = {{POC_READY, POC_STARTUP}};
      bins startup_to_active = {{POC_STARTUP, POC_NORMAL_ACTIVE}};
      bins active_to_passive = {{POC_NORMAL_ACTIVE, POC_NORMAL_PASSIVE}};
      bins passive_to_active = {{POC_NORMAL_PASSIVE, POC_NORMAL_ACTIVE}};
      bins passive_to_startup = {{POC_NORMAL_PASSIVE, POC_STARTUP}};
      bins ready_to_halt = {{POC_READY, POC_HALT}};
      bins wakeup_to_halt = {{POC_WAKEUP, POC_HALT}};
      bins startup_to_halt = {{POC_STARTUP, POC_HALT}};
      bins active_to_halt = {{POC_NORMAL_ACTIVE, POC_HALT}};
      bins passive_to_halt = {{POC_NORMAL_PASSIVE, POC_HALT}};
    }
  endgroup

  // Startup sub-states
  covergroup cg_startup with function sample (stg_startup_e sub);
    cp_sub: coverpoint sub {
      bins listen = {SU_LISTEN};
      bins coldstart_cas = {SU_COLDSTART_CAS};
      bins collision_res = {SU_COLLISION_RES};
      bins consistency_check = {SU_CONSISTENCY_CHECK};
      bins integration_listen = {SU_INTEGRATION_LISTEN};
      bins integration_check = {SU_INTEGRATION_CHECK};
      bins join_state = {SU_JOIN};
      bins integration_consistency = {SU_INTEGRATION_CONSISTENCY};
    }
  endgroup

  // Frame error kinds per channel
  covergroup cg_frame_err with function sample (err_kind_e kind, logic channel);
    cp_kind: coverpoint kind {
      bins coding = {ERR_CODING};
      bins header_crc = {ERR_HEADER_CRC};
      bins frame_crc = {ERR_FRAME_CRC};
      bins length = {ERR_LENGTH};
      bins syntax = {ERR_SYNTAX};
      bins content = {ERR_CONTENT};
      bins boundary = {ERR_BOUNDARY};
      bins tx_conflict = {ERR_TX_CONFLICT};
    }
    cp_channel: coverpoint channel {bins a = {1'b0}; bins b = {1'b1};}
    x_kind_channel: cross cp_kind, cp_channel;
  endgroup

  // Clock sync reading count classes with the clamps, once per correction
  covergroup cg_sync with function sample (logic [3:0] readings, logic offset_clamped,
                                           logic rate_clamped);
    cp_none: coverpoint readings {bins none = {0};}
    cp_class: coverpoint readings {
      bins few = {[1 : 3]};
      bins four_to_six = {[4 : 6]};
      bins seven_or_more = {[7 : 15]};
    }
    cp_offset_clamp: coverpoint offset_clamped {bins clamped = {1'b1};}
    cp_rate_clamp: coverpoint rate_clamped {bins clamped = {1'b1};}
    x_class_offset: cross cp_class, cp_offset_clamp;
    x_class_rate: cross cp_class, cp_rate_clamp;
  endgroup

  // Cycle count wrap from 63 to 0, with a rate correction from cycle 63 applied from cycle 0
  covergroup cg_wrap with function sample (logic rate_in_63, logic rate_nonzero);
    cp_wrap: coverpoint rate_in_63 {bins rate_pending = {1'b1};}
    cp_nonzero: coverpoint rate_nonzero iff (rate_in_63) {bins nonzero = {1'b1};}
  endgroup

  // Interrupt sources visible at the unit ports around the host interface
  covergroup cg_irq with function sample (irq_source_e source);
    cp_source: coverpoint source {
      bins cycle_start = {IRQ_CYCLE_START};
      bins rx_done = {IRQ_RX_DONE};
      bins tx_done = {IRQ_TX_DONE};
      bins fifo_not_empty = {IRQ_FIFO_NOT_EMPTY};
      bins poc_state = {IRQ_POC_STATE};
      bins error = {IRQ_ERROR};
      bins ibf_done = {IRQ_IBF_DONE};
      bins obf_done = {IRQ_OBF_DONE};
      bins correction_failed = {IRQ_CORRECTION_FAILED};
      bins membership = {IRQ_MEMBERSHIP};
      bins minority = {IRQ_MINORITY};
      bins wakeup_rx = {IRQ_WAKEUP_RX};
      bins wakeup_done = {IRQ_WAKEUP_DONE};
      bins bg_violation = {IRQ_BG_VIOLATION};
      bins bg_stuck = {IRQ_BG_STUCK};
      bins bg_babble = {IRQ_BG_BABBLE};
      bins sync_flags = {IRQ_SYNC_FLAGS};
    }
  endgroup

  // AXI responses per direction and region, an unmapped address apart because it always answers
  // SLVERR
  covergroup cg_axi with function sample (logic write, logic [1:0] resp, region_e region);
    cp_direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_resp: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10};}
    cp_region: coverpoint region {
      bins local_regs = {REGION_LOCAL};
      bins message = {REGION_MESSAGE};
      bins guardian = {REGION_GUARDIAN};
    }
    cp_unmapped: coverpoint region {bins unmapped = {REGION_NONE};}
    x_direction_resp: cross cp_direction, cp_resp;
    x_resp_region: cross cp_resp, cp_region;
  endgroup

  cg_poc       poc_cg = new();
  cg_startup   startup_cg = new();
  cg_frame_err frame_err_cg = new();
  cg_sync      sync_cg = new();
  cg_wrap      wrap_cg = new();
  cg_irq       irq_cg = new();
  cg_axi       axi_cg = new();

  stg_poc_state_e state_q;
  stg_startup_e   startup_q;
  logic           started_q;
  logic [15:0]    aw_addr_q;
  logic [15:0]    ar_addr_q;

  // Sample the POC on every change of state or sub-state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q   <= POC_CONFIG;
      startup_q <= SU_IDLE;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      state_q   <= poc_i.state;
      startup_q <= poc_i.startup;
      if (started_q && poc_i.state != state_q) begin
        poc_cg.sample(state_q, poc_i.state);
        irq_cg.sample(IRQ_POC_STATE);
      end
      if (poc_i.startup != startup_q) startup_cg.sample(poc_i.startup);
    end
  end

  // Sample the decoder errors at frame end and the slot status at slot end
  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (dec_evt_i[ch].frame_end) begin
          if (dec_evt_i[ch].frame_err.coding) frame_err_cg.sample(ERR_CODING, 1'(ch));
          if (dec_evt_i[ch].frame_err.header_crc) frame_err_cg.sample(ERR_HEADER_CRC, 1'(ch));
          if (dec_evt_i[ch].frame_err.frame_crc) frame_err_cg.sample(ERR_FRAME_CRC, 1'(ch));
          if (dec_evt_i[ch].frame_err.length) frame_err_cg.sample(ERR_LENGTH, 1'(ch));
        end
      end
      if (slot_result_valid_i) begin
        if (slot_result_i.status_a.syntax_err) frame_err_cg.sample(ERR_SYNTAX, 1'b0);
        if (slot_result_i.status_a.content_err) frame_err_cg.sample(ERR_CONTENT, 1'b0);
        if (slot_result_i.status_a.boundary_err) frame_err_cg.sample(ERR_BOUNDARY, 1'b0);
        if (slot_result_i.status_a.tx_conflict) frame_err_cg.sample(ERR_TX_CONFLICT, 1'b0);
        if (slot_result_i.status_b.syntax_err) frame_err_cg.sample(ERR_SYNTAX, 1'b1);
        if (slot_result_i.status_b.content_err) frame_err_cg.sample(ERR_CONTENT, 1'b1);
        if (slot_result_i.status_b.boundary_err) frame_err_cg.sample(ERR_BOUNDARY, 1'b1);
        if (slot_result_i.status_b.tx_conflict) frame_err_cg.sample(ERR_TX_CONFLICT, 1'b1);
      end
    end
  end

  // Sample the clock sync status once per correction, one clock after its strobe
  logic correction_q;
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      correction_q <= 1'b0;
    end else begin
      correction_q <= corr_ok_i || corr_fail_i;
      if (correction_q) begin
        sync_cg.sample(cs_status_i.readings, cs_status_i.offset_clamped, cs_status_i.rate_clamped);
        if (cs_status_i.few_readings || cs_status_i.missing_sync || cs_status_i.offset_clamped ||
            cs_status_i.rate_clamped)
          irq_cg.sample(IRQ_SYNC_FLAGS);
      end
    end
  end

  // Note a rate correction computed in cycle 63 and sample it when the count wraps to 0
  logic [CycleW-1:0] cycle_q;
  logic              rate_63_q;
  logic              rate_63_nonzero_q;
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cycle_q           <= '0;
      rate_63_q         <= 1'b0;
      rate_63_nonzero_q <= 1'b0;
    end else begin
      cycle_q <= tb_i.cycle;
      if (corr_i.rate_valid) begin
        rate_63_q         <= tb_i.cycle == 6'd63;
        rate_63_nonzero_q <= tb_i.cycle == 6'd63 && corr_i.rate != '0;
      end else if (tb_i.cycle != cycle_q) begin
        if (tb_i.running && cycle_q == 6'd63 && tb_i.cycle == '0)
          wrap_cg.sample(rate_63_q, rate_63_nonzero_q);
        rate_63_q         <= 1'b0;
        rate_63_nonzero_q <= 1'b0;
      end
    end
  end

  // Sample each interrupt source when its event occurs
  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      if (tb_i.cycle_start && tb_i.running) irq_cg.sample(IRQ_CYCLE_START);
      if (mh_evt_i.rx_done) irq_cg.sample(IRQ_RX_DONE);
      if (mh_evt_i.tx_done) irq_cg.sample(IRQ_TX_DONE);
      if (mh_evt_i.fifo_not_empty) irq_cg.sample(IRQ_FIFO_NOT_EMPTY);
      if (cmd_refused_i || cfg_err_i || lock_late_i || |enc_underrun_i || mh_evt_i.tbuf_overrun ||
          mh_evt_i.ibf_refused || mh_evt_i.obf_refused || mh_evt_i.fifo_overflow || corr_fail_i)
        irq_cg.sample(IRQ_ERROR);
      if (mh_evt_i.ibf_done) irq_cg.sample(IRQ_IBF_DONE);
      if (mh_evt_i.obf_done) irq_cg.sample(IRQ_OBF_DONE);
      if (corr_fail_i) irq_cg.sample(IRQ_CORRECTION_FAILED);
      if (mem_status_i.update && mem_status_i.changed) irq_cg.sample(IRQ_MEMBERSHIP);
      if (minority_i && poc_i.state == POC_NORMAL_ACTIVE) irq_cg.sample(IRQ_MINORITY);
      if (|poc_evt_i.wus_rx) irq_cg.sample(IRQ_WAKEUP_RX);
      if (poc_evt_i.wakeup_done) irq_cg.sample(IRQ_WAKEUP_DONE);
      if (bg_evt_i.violation) irq_cg.sample(IRQ_BG_VIOLATION);
      if (|bg_evt_i.stuck) irq_cg.sample(IRQ_BG_STUCK);
      if (|bg_evt_i.babble) irq_cg.sample(IRQ_BG_BABBLE);
    end
  end

  // Sample each AXI response with the region of its address
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      aw_addr_q <= '0;
      ar_addr_q <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) aw_addr_q <= s_axi_awaddr;
      if (s_axi_arvalid && s_axi_arready) ar_addr_q <= s_axi_araddr;
      if (s_axi_bvalid && s_axi_bready) axi_cg.sample(1'b1, s_axi_bresp, region_of(aw_addr_q));
      if (s_axi_rvalid && s_axi_rready) axi_cg.sample(1'b0, s_axi_rresp, region_of(ar_addr_q));
    end
  end

endmodule

bind stg_ttcc stg_dv_cover u_dv_cover (
    .clk_i              (clk_i),
    .rst_n_i            (rst_n),
    .poc_i              (poc),
    .tb_i               (tb),
    .dec_evt_i          (dec_evt),
    .slot_result_i      (slot_result),
    .slot_result_valid_i(slot_result_valid && slot_result_ready),
    .corr_i             (corr),
    .corr_ok_i          (corr_ok),
    .corr_fail_i        (corr_fail),
    .cs_status_i        (cs_status),
    .cmd_refused_i      (cmd_refused),
    .cfg_err_i          (cfg_err),
    .lock_late_i        (lock_late),
    .enc_underrun_i     (enc_underrun),
    .mh_evt_i           (mh_evt),
    .poc_evt_i          (poc_evt),
    .mem_status_i       (mem_status),
    .minority_i         (minority),
    .bg_evt_i           (bg_evt),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axi_rresp        (s_axi_rresp)
);

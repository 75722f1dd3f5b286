// POC testbench node with time base and key slot sender models

`timescale 1ns / 1ps

module tb_poc_node
  import stg_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 model_rst_n,
    input  stg_cfg_t             cfg,
    input  logic                 cmd_valid,
    input  stg_poc_cmd_e         cmd,
    input  stg_dec_evt_t         dec_evt    [NumChannels],
    input  stg_frame_evt_t       frame_evt,
    input  logic                 corr_ok,
    input  logic                 corr_fail,
    input  logic                 minority,
    input  logic                 majority,
    input  logic                 init_busy,
    output stg_poc_ctrl_t        poc,
    output stg_tb_init_t         tb_init,
    output logic                 cmd_refused,
    output logic                 cfg_err,
    output logic           [3:0] fail_count,
    output stg_tb_t              tb,
    output logic                 tx_start,
    output stg_header_t          tx_header
);

  stg_poc dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .cfg_i        (cfg),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .tb_i         (tb),
      .dec_evt_i    (dec_evt),
      .frame_evt_i  (frame_evt),
      .corr_ok_i    (corr_ok),
      .corr_fail_i  (corr_fail),
      .minority_i   (minority),
      .majority_i   (majority),
      .init_busy_i  (init_busy),
      .poc_o        (poc),
      .tb_init_o    (tb_init),
      .cmd_refused_o(cmd_refused),
      .cfg_err_o    (cfg_err),
      .fail_count_o (fail_count)
  );

  int unsigned ut_div;
  int unsigned mt_div;
  int unsigned mt_pos;
  int unsigned cycle_count;
  int unsigned static_len;

  // Position of a macrotick count, static segment then NIT
  function automatic stg_tb_t position(input int unsigned m, input stg_tb_t base);
    stg_tb_t t;
    t             = base;
    t.mt_in_cycle = MtCycleW'(m);
    if (m < static_len) begin
      t.segment    = SEG_STATIC;
      t.slot       = StaticSlotW'(m / cfg.static_slot_len + 1);
      t.mt_in_slot = SlotLenW'(m % cfg.static_slot_len);
    end else begin
      t.segment    = (m < cfg.cycle_len - cfg.nit_len) ? SEG_SYMBOL : SEG_NIT;
      t.slot       = '0;
      t.mt_in_slot = '0;
    end
    return t;
  endfunction

  // Time base model: free-running stamp, schedule start by tb_run or tb_init
  always @(posedge clk or negedge model_rst_n) begin
    stg_tb_t t;
    if (!model_rst_n) begin
      tb        <= '0;
      tx_start  <= 1'b0;
      tx_header <= '0;
      ut_div      = 0;
      mt_div      = 0;
      mt_pos      = 0;
      cycle_count = 0;
    end else begin
      static_len = cfg.static_slots * cfg.static_slot_len;
      t = tb;
      t.cycle_start = 1'b0;
      t.slot_start = 1'b0;
      t.action_point = 1'b0;
      t.slot_end = 1'b0;
      t.static_end = 1'b0;
      t.nit_start = 1'b0;
      t.cycle_end = 1'b0;
      t.utick = 1'b0;
      t.mtick = 1'b0;
      ut_div++;
      if (ut_div >= clocks_per_ut(cfg.rate)) begin
        ut_div  = 0;
        t.utick = 1'b1;
        t.stamp = t.stamp + 1;
        mt_div++;
        if (mt_div >= ut_per_mt(cfg.rate)) begin
          mt_div  = 0;
          t.mtick = 1'b1;
        end
      end

      if (!tb.running) begin
        if (tb_init.valid) begin
          longint unsigned total;
          total = longint'((tb_init.slot - 1) * cfg.static_slot_len + cfg.action_point) *
              ut_per_mt(cfg.rate) + longint'(StampW'(t.stamp - tb_init.ap_stamp));
          mt_pos = int'(total / ut_per_mt(cfg.rate));
          mt_div = int'(total % ut_per_mt(cfg.rate));
          cycle_count = tb_init.cycle;
          t.running = 1'b1;
          t = position(mt_pos, t);
          t.cycle = CycleW'(cycle_count);
        end else if (poc.tb_run) begin
          mt_pos = 0;
          mt_div = 0;
          cycle_count = 0;
          t.running = 1'b1;
          t = position(0, t);
          t.cycle = '0;
          t.cycle_start = 1'b1;
          t.slot_start = 1'b1;
        end
      end else if (!poc.tb_run) begin
        t.running = 1'b0;
        t.slot = '0;
      end else if (t.mtick) begin
        mt_pos++;
        if (mt_pos >= cfg.cycle_len) begin
          mt_pos = 0;
          cycle_count = (cycle_count + 1) % 64;
          t.cycle_start = 1'b1;
          t.cycle_end = 1'b1;
        end
        t = position(mt_pos, t);
        t.cycle = CycleW'(cycle_count);
        t.slot_start = t.segment == SEG_STATIC && t.mt_in_slot == 0;
        t.slot_end = tb.segment == SEG_STATIC && tb.slot != 0 &&
            (t.slot_start || t.segment != SEG_STATIC);
        t.static_end = mt_pos == static_len;
        t.nit_start = mt_pos == cfg.cycle_len - cfg.nit_len;
        if (t.segment == SEG_STATIC && t.mt_in_slot == SlotLenW'(cfg.action_point)) begin
          t.action_point = 1'b1;
          t.ap_stamp = t.stamp;
        end
      end
      tb <= t;

      // Send in the key slot when media access would
      tx_start <= 1'b0;
      if (tb.running && tb.action_point && tb.slot == cfg.key_slot &&
          (poc.tx_allowed || poc.tx_startup || poc.tx_sync)) begin
        stg_header_t h;
        h = '0;
        h.sync = poc.tx_sync || poc.tx_startup;
        h.startup = poc.tx_startup;
        h.slot_id = SlotW'(tb.slot);
        h.cycle = tb.cycle;
        h.node_id = cfg.node_id;
        tx_start  <= 1'b1;
        tx_header <= h;
      end
    end
  end

endmodule

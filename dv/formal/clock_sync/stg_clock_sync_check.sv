// Clock sync midpoint and limit checks

module stg_clock_sync_check
  import stg_pkg::*;
(
    input logic          clk_i,
    input logic          rst_n_i,
    input stg_cfg_t      cfg_i,
    input stg_tb_t       tb_i,
    input stg_poc_ctrl_t poc_i,
    input stg_sync_evt_t sync_evt_i,
    input logic          sync_started_i,
    input stg_corr_t     corr_o
);

  `include "stg_assert.svh"

  localparam int unsigned CountW = 4;
  localparam int unsigned WideW = DevW + 2;

  // Find the cycle boundaries and the clears of the protocol
  logic running_q;
  stg_poc_state_e state_q;
  logic restart;

  assign restart = tb_i.cycle_start || (tb_i.running && !running_q) ||
      (poc_i.state == POC_STARTUP && state_q != POC_STARTUP) || (running_q && !tb_i.running);

  // Record the readings of the cycle, the own one as 0
  logic own_reading;
  logic [CountW-1:0] count_q;
  logic signed [MaxSyncSlots-1:0][DevW-1:0] reading_q;

  assign own_reading = sync_started_i && cfg_i.sync_node;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      running_q <= 1'b0;
      state_q <= POC_CONFIG;
      count_q <= '0;
      reading_q <= '0;
    end else begin
      running_q <= tb_i.running;
      state_q <= poc_i.state;
      if (restart) begin
        count_q <= '0;
      end else if (tb_i.running && count_q < CountW'(MaxSyncSlots)) begin
        if (own_reading && sync_evt_i.valid && count_q < CountW'(MaxSyncSlots - 1)) begin
          reading_q[count_q] <= '0;
          reading_q[count_q+1'b1] <= sync_evt_i.deviation;
          count_q <= count_q + CountW'(2);
        end else if (own_reading || sync_evt_i.valid) begin
          reading_q[count_q] <= own_reading ? '0 : sync_evt_i.deviation;
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // Count the clamped readings on each side of the offset
  logic signed [WideW-1:0] limit;
  logic signed [WideW-1:0] offset;
  logic [CountW:0] at_or_below;
  logic [CountW:0] at_or_above;
  logic [CountW:0] needed;

  assign limit = WideW'(cfg_i.offset_limit);
  assign offset = WideW'($signed(corr_o.offset));
  assign needed = (count_q >= CountW'(7)) ? 3 : (count_q >= CountW'(4)) ? 2 : 1;

  // Count only in the clock that publishes an offset, to keep the simulations fast
  always_comb begin
    at_or_below = '0;
    at_or_above = '0;
    for (int i = 0; i < MaxSyncSlots && corr_o.offset_valid; i++) begin
      logic signed [WideW-1:0] value;
      value = WideW'($signed(reading_q[i]));
      if (value > limit) value = limit;
      if (value < -limit) value = -limit;
      if (CountW'(i) < count_q && value <= offset) at_or_below = at_or_below + 1'b1;
      if (CountW'(i) < count_q && value >= offset) at_or_above = at_or_above + 1'b1;
    end
  end

  // Whichever k readings are faulty, the offset lies in the clamped range of the others
  logic offset_in_good_range;
  logic offset_in_limit;
  logic rate_in_limit;
  logic signed [WideW-1:0] rate_limit;
  logic signed [WideW-1:0] rate;

  assign offset_in_good_range = count_q == '0 ? offset == '0 :
      (at_or_below >= needed && at_or_above >= needed);
  assign offset_in_limit = -limit <= offset && offset <= limit;
  assign rate_limit = (cfg_i.rate_limit > CorrW'(2 ** (CorrW - 1) - 1)) ?
      WideW'(2 ** (CorrW - 1) - 1) : WideW'(cfg_i.rate_limit);
  assign rate = WideW'($signed(corr_o.rate));
  assign rate_in_limit = -rate_limit <= rate && rate <= rate_limit;

  `STG_ASSERT(offset_within_good_readings, corr_o.offset_valid |-> offset_in_good_range)
  `STG_ASSERT(offset_within_configured_limit, corr_o.offset_valid |-> offset_in_limit)
  `STG_ASSERT(rate_within_configured_limit, corr_o.rate_valid |-> rate_in_limit)

endmodule

bind stg_clock_sync stg_clock_sync_check u_midpoint_check (
    .clk_i     (clk_i),
    .rst_n_i   (rst_n_i),
    .cfg_i     (cfg_i),
    .tb_i      (tb_i),
    .poc_i     (poc_i),
    .sync_evt_i(sync_evt_i),
    .sync_started_i(sync_started_i),
    .corr_o    (corr_o)
);

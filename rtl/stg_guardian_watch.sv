// Guardian channel watch: idle timer, stuck and babble

module stg_guardian_watch
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  stg_gd_cfg_t                   cfg_i,
    input  logic        [       TimerW-1:0] listen_open_i,
    input  logic                          armed_i,
    input  logic        [NumChannels-1:0] idle_i,
    input  logic        [NumChannels-1:0] low_i,
    input  logic        [NumChannels-1:0] txen_n_i,
    input  logic        [NumChannels-1:0] clear_stuck_i,
    input  logic        [NumChannels-1:0] clear_babble_i,
    input  logic                          restart_idle_i,
    output logic                          both_idle_o,
    output logic                          listen_done_o,
    output logic                          listen_twice_o,
    output logic        [NumChannels-1:0] stuck_o,
    output logic        [NumChannels-1:0] babble_o,
    output logic        [NumChannels-1:0] stuck_set_o,
    output logic        [NumChannels-1:0] babble_set_o
);

  `include "stg_assert.svh"

  // Each unit takes the fields it needs from the shared structures
  logic unused_fields;

  assign unused_fields = ^{cfg_i};

  localparam int unsigned LimitW = 17;
  localparam logic [TimerW-1:0] TimerMax = '1;
  localparam logic [LimitW-1:0] LimitMax = '1;

  // Nominal macrotick prescaler
  logic [6:0] prescale_q;
  logic mt_strobe;

  assign mt_strobe = (prescale_q + 1'b1 >= cfg_i.ticks_per_mt);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prescale_q <= '0;
    end else if (mt_strobe) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Idle timer from arming, a stuck channel counts as idle
  logic [TimerW-1:0] idle_timer_q;
  logic both_idle;

  assign both_idle = &(idle_i | stuck_o);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      idle_timer_q <= '0;
    end else if (!armed_i || !both_idle || restart_idle_i) begin
      idle_timer_q <= '0;
    end else if (mt_strobe && idle_timer_q != TimerMax) begin
      idle_timer_q <= idle_timer_q + 1'b1;
    end
  end

  assign both_idle_o = both_idle;
  assign listen_done_o = both_idle && (idle_timer_q >= listen_open_i);
  assign listen_twice_o = both_idle && (idle_timer_q >= {cfg_i.listen_timeout, 1'b0});

  // Count low time per channel, of the line and of the engine's enable
  logic [NumChannels-1:0][LimitW-1:0] low_count_q;
  logic [NumChannels-1:0][LimitW-1:0] tx_count_q;
  logic [NumChannels-1:0] stuck_q;
  logic [NumChannels-1:0] babble_q;
  logic [NumChannels-1:0] stuck_set;
  logic [NumChannels-1:0] babble_set;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      stuck_set[ch] = armed_i && !stuck_q[ch] && !clear_stuck_i[ch] &&
          (low_count_q[ch] > LimitW'(cfg_i.stuck_limit));
      babble_set[ch] = armed_i && !babble_q[ch] && !clear_babble_i[ch] &&
          (tx_count_q[ch] > LimitW'(cfg_i.babble_limit));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      low_count_q <= '0;
      tx_count_q  <= '0;
      stuck_q     <= '0;
      babble_q    <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        // Stuck line
        if (!armed_i || !low_i[ch] || clear_stuck_i[ch]) begin
          low_count_q[ch] <= '0;
        end else if (mt_strobe && low_count_q[ch] != LimitMax) begin
          low_count_q[ch] <= low_count_q[ch] + 1'b1;
        end
        if (clear_stuck_i[ch]) begin
          stuck_q[ch] <= 1'b0;
        end else if (stuck_set[ch]) begin
          stuck_q[ch] <= 1'b1;
        end

        // Babbling engine
        if (!armed_i || txen_n_i[ch] || clear_babble_i[ch]) begin
          tx_count_q[ch] <= '0;
        end else if (mt_strobe && tx_count_q[ch] != LimitMax) begin
          tx_count_q[ch] <= tx_count_q[ch] + 1'b1;
        end
        if (clear_babble_i[ch]) begin
          babble_q[ch] <= 1'b0;
        end else if (babble_set[ch]) begin
          babble_q[ch] <= 1'b1;
        end
      end
    end
  end

  assign stuck_o = stuck_q;
  assign babble_o = babble_q;
  assign stuck_set_o = stuck_set;
  assign babble_set_o = babble_set;

  `STG_ASSERT(counts_only_armed, !armed_i |=> low_count_q == '0 && tx_count_q == '0)

endmodule

// POC wakeup

module stg_poc_wakeup
  import stg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    // Only some fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t                       cfg_i,
    input  stg_tb_t                        tb_i,
    input  stg_dec_evt_t                   dec_evt_i  [NumChannels],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           start_i,
    input  logic                           in_wakeup_i,
    output logic                           wus_req_o,
    output logic                           done_o,
    output stg_wakeup_e                    result_o,
    output logic                           busy_o,
    output logic                           mute_o,
    output logic         [NumChannels-1:0] wus_rx_o
);

  `include "stg_assert.svh"

  localparam int unsigned ListenW = 16;
  localparam int unsigned PatternW = 12;
  localparam int unsigned LowBits = 60;
  localparam int unsigned WusBits = 240;
  localparam int unsigned IdleWaitBits = 32;
  localparam logic [PatternW-1:0] LowUt = PatternW'(LowBits * SamplesPerBit);
  localparam logic [PatternW-1:0] WusUt = PatternW'(WusBits * SamplesPerBit);
  localparam logic [PatternW-1:0] PatternUt = PatternW'(2 * WusBits * SamplesPerBit);
  localparam logic [PatternW-1:0] IdleWaitUt = PatternW'(IdleWaitBits * SamplesPerBit);

  typedef enum logic [1:0] {
    WuIdle,
    WuListen,
    WuSend
  } phase_e;

  phase_e                        phase_q;
  phase_e                        phase_d;
  logic        [    ListenW-1:0] listen_q;
  logic        [    ListenW-1:0] listen_d;
  logic        [   PatternW-1:0] pattern_q;
  logic        [   PatternW-1:0] pattern_d;
  logic                          pattern_active_q;
  logic                          pattern_active_d;
  logic                          quiet_q;
  logic                          quiet_d;
  logic                          collision_q;
  logic                          collision_d;
  logic                          wus_req_q;
  logic                          wus_req_d;
  logic                          done_q;
  logic                          done_d;
  stg_wakeup_e                   result_q;
  stg_wakeup_e                   result_d;
  logic                          mute_q;
  logic        [NumChannels-1:0] wus_rx_q;
  logic        [NumChannels-1:0] wus_rx_d;

  logic                          wake_idle;
  logic                          wake_active;
  logic                          high_first;
  logic                          high_second;
  logic                          in_high;
  logic                          idle_due;

  // Select the wakeup channel
  assign wake_idle = cfg_i.wakeup_channel ? dec_evt_i[ChB].idle : dec_evt_i[ChA].idle;
  assign wake_active = cfg_i.wakeup_channel ? dec_evt_i[ChB].active : dec_evt_i[ChA].active;

  // Locate the high phases of the own pattern, in which the node does not drive
  assign high_first = pattern_q >= LowUt && pattern_q < WusUt;
  assign high_second = pattern_q >= WusUt + LowUt && pattern_q < PatternUt;
  assign in_high = high_first || high_second;
  assign idle_due = (high_first && pattern_q >= LowUt + IdleWaitUt) ||
      (high_second && pattern_q >= WusUt + LowUt + IdleWaitUt);

  // Next state
  always_comb begin
    phase_d          = phase_q;
    listen_d         = listen_q;
    pattern_d        = pattern_q;
    pattern_active_d = pattern_active_q;
    quiet_d          = quiet_q;
    collision_d      = collision_q;
    wus_req_d        = 1'b0;
    done_d           = 1'b0;
    result_d         = result_q;

    // Time the pattern in microticks
    if (pattern_active_q && tb_i.utick && pattern_q != '1) begin
      pattern_d = pattern_q + PatternW'(1);
    end
    if (pattern_active_q && pattern_q >= PatternUt) begin
      pattern_active_d = 1'b0;
    end

    unique case (phase_q)
      WuIdle: begin
        if (start_i) begin
          listen_d = '0;
          phase_d  = WuListen;
        end
      end

      // Listen for the listen timeout and give up on any activity
      WuListen: begin
        if (tb_i.mtick && listen_q != '1) begin
          listen_d = listen_q + ListenW'(1);
        end
        if (wake_active) begin
          done_d   = 1'b1;
          result_d = WU_TRAFFIC;
          phase_d  = WuIdle;
        end else if (listen_q >= cfg_i.listen_timeout) begin
          wus_req_d        = 1'b1;
          pattern_d        = '0;
          pattern_active_d = 1'b1;
          quiet_d          = 1'b0;
          collision_d      = 1'b0;
          phase_d          = WuSend;
        end
      end

      // Watch each high phase: idle soon after the own low phase, then idle throughout
      WuSend: begin
        if (!in_high) begin
          quiet_d = 1'b0;
        end else if (wake_idle) begin
          quiet_d = 1'b1;
        end
        if (in_high && ((quiet_q && wake_active) || (idle_due && !quiet_q))) begin
          collision_d = 1'b1;
        end
        if (pattern_q >= PatternUt) begin
          done_d   = 1'b1;
          result_d = collision_q ? WU_COLLISION : WU_SENT;
          phase_d  = WuIdle;
        end
      end

      default: phase_d = WuIdle;
    endcase

    // Drop the wakeup without an outcome when the POC leaves WAKEUP
    if (!in_wakeup_i && phase_q != WuIdle) begin
      done_d    = 1'b0;
      wus_req_d = 1'b0;
      result_d  = result_q;
      phase_d   = WuIdle;
    end
  end

  // Flag received wakeup symbols, except the own pattern on the wakeup channel
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      wus_rx_d[ch] = dec_evt_i[ch].symbol_wus &&
          !(pattern_active_q && cfg_i.wakeup_channel == 1'(ch));
    end
  end

  // Register state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q          <= WuIdle;
      listen_q         <= '0;
      pattern_q        <= '0;
      pattern_active_q <= 1'b0;
      quiet_q          <= 1'b0;
      collision_q      <= 1'b0;
      wus_req_q        <= 1'b0;
      done_q           <= 1'b0;
      result_q         <= WU_NONE;
      mute_q           <= 1'b0;
      wus_rx_q         <= '0;
    end else begin
      phase_q          <= phase_d;
      listen_q         <= listen_d;
      pattern_q        <= pattern_d;
      pattern_active_q <= pattern_active_d;
      quiet_q          <= quiet_d;
      collision_q      <= collision_d;
      wus_req_q        <= wus_req_d;
      done_q           <= done_d;
      result_q         <= result_d;
      mute_q           <= pattern_active_q && (collision_q || !in_wakeup_i);
      wus_rx_q         <= wus_rx_d;
    end
  end

  assign wus_req_o = wus_req_q;
  assign done_o    = done_q;
  assign result_o  = result_q;
  assign busy_o    = pattern_active_q || phase_q != WuIdle;
  assign mute_o    = mute_q;
  assign wus_rx_o  = wus_rx_q;

`ifndef STG_NO_ASSERT
  // Check the outcome and the pattern request
  `STG_ASSERT(DoneHasOutcome, done_o |-> result_o != WU_NONE)
  `STG_ASSERT(OneRequestPerPattern, wus_req_o |-> $past(phase_q) == WuListen)
  `STG_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `STG_ASSERT(PatternBounded, pattern_active_q |-> pattern_q <= PatternUt)
`endif

endmodule

// Protocol operation control

module stg_poc
  import stg_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    // Only some fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t             cfg_i,
    input  logic                 cmd_valid_i,
    input  stg_poc_cmd_e         cmd_i,
    input  stg_tb_t              tb_i,
    input  stg_dec_evt_t         dec_evt_i    [NumChannels],
    input  stg_frame_evt_t       frame_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 corr_ok_i,
    input  logic                 corr_fail_i,
    input  logic                 minority_i,
    input  logic                 majority_i,
    input  logic                 init_busy_i,
    output stg_poc_ctrl_t        poc_o,
    output stg_poc_evt_t         poc_evt_o,
    output logic                 wus_mute_o,
    output stg_tb_init_t         tb_init_o,
    output logic                 cmd_refused_o,
    output logic                 cfg_err_o,
    output logic           [3:0] fail_count_o
);

  `include "stg_assert.svh"

  localparam int unsigned TimerW = 12;
  localparam int unsigned ListenW = 16;
  localparam int unsigned CasWaitBits = 48;
  localparam logic [TimerW-1:0] CasWaitUt = TimerW'(CasWaitBits * SamplesPerBit);
  localparam int unsigned PhaseW = 2;
  localparam int unsigned SlotCountW = 4;
  localparam logic [PhaseW-1:0] LastJoinCheck = PhaseW'(1);
  localparam logic [PhaseW-1:0] LastPlainCheck = PhaseW'(2);
  // Silent cycle ends after which a node active alone restarts when recovery is 0 and it
  // sends no startup frames
  localparam logic [3:0] ActiveRecoveryMin = 4'd2;

  // Sender of a startup frame in the checked cycle
  typedef struct packed {
    logic             valid;
    logic [NodeW-1:0] node_id;
  } sender_t;

  localparam int unsigned MaxNodes = 1 << NodeW;

  stg_poc_state_e                  state_q;
  stg_poc_state_e                  state_d;
  stg_startup_e                    sub_q;
  stg_startup_e                    sub_d;
  logic                            allowed_q;
  logic                            allowed_d;
  logic                            halt_pending_q;
  logic                            halt_pending_d;
  logic                            tb_run_q;
  logic                            tb_run_d;
  logic                            startup_tx_q;
  logic                            startup_tx_d;
  logic                            cas_req_q;
  logic                            cas_req_d;
  logic           [    TimerW-1:0] timer_q;
  logic           [    TimerW-1:0] timer_d;
  logic           [   ListenW-1:0] listen_q;
  logic           [   ListenW-1:0] listen_d;
  logic           [   ListenW-1:0] noise_q;
  logic           [   ListenW-1:0] noise_d;
  sender_t                         first_q;
  sender_t                         first_d;
  logic                            seen_q;
  logic                            seen_d;
  logic                            second_q;
  logic                            second_d;
  logic           [  MaxNodes-1:0] steady_set_q;
  logic           [  MaxNodes-1:0] steady_set_d;
  sender_t                         member_q;
  sender_t                         member_d;
  logic                            second_member_q;
  logic                            second_member_d;
  logic           [    PhaseW-1:0] phase_q;
  logic           [    PhaseW-1:0] phase_d;
  logic                            slot_startup_q;
  logic                            slot_startup_d;
  logic                            slot_misfit_q;
  logic                            slot_misfit_d;
  logic           [SlotCountW-1:0] startup_slots_q;
  logic           [SlotCountW-1:0] startup_slots_d;
  logic           [SlotCountW-1:0] misfit_slots_q;
  logic           [SlotCountW-1:0] misfit_slots_d;
  logic           [           3:0] fail_q;
  logic           [           3:0] fail_d;
  stg_tb_init_t                    tb_init_q;
  stg_tb_init_t                    tb_init_d;
  logic                            refused_q;
  logic                            refused_d;
  logic                            cfg_err_q;
  logic                            cfg_err_d;
  logic                            heard_q;
  logic                            heard_d;
  logic                            corr_seen_q;
  logic                            corr_seen_d;
  logic                            pair_q;
  logic                            pair_d;
  logic           [           3:0] silent_q;
  logic           [           3:0] silent_d;
  logic           [           3:0] good_q;
  logic           [           3:0] good_d;
  logic                            resume_q;
  logic                            resume_d;

  logic                            check_start;
  logic                            check_busy;
  logic                            check_done;
  logic                            check_pass;
  logic                            init_refused_q;
  logic                            config_ok;

  logic                            formed;
  logic                            any_active;
  logic                            bad_frame;
  logic                            cas_seen;
  logic                            startup_other;
  logic                            startup_scheduled;
  logic                            misfit_frame;
  logic                            slot_startup_now;
  logic                            slot_misfit_now;
  logic           [SlotCountW-1:0] startup_slots_now;
  logic           [SlotCountW-1:0] misfit_slots_now;
  logic                            schedule_fits;
  logic                            check_passed;
  logic           [    PhaseW-1:0] last_check;
  logic                            listen_expired;
  logic                            seen_now;
  logic                            second_now;
  logic                            member_now;
  logic                            second_member_now;
  logic                            steady_now;
  logic                            candidate_keep;
  logic                            candidate_clear;
  stg_tb_init_t                    pair;
  logic                            candidate_busy;
  logic                            may_coldstart;
  logic                            accept_cmd;
  logic           [           3:0] fail_next;
  logic                            heard_now;
  logic                            cycle_closed;
  logic           [           3:0] silent_next;
  logic                            recover_active;
  logic           [           3:0] good_next;
  logic                            recover;
  logic                            pair_good;

  logic                            wakeup_start;
  logic                            wakeup_channel_on;
  logic                            wakeup_wus_req;
  logic                            wakeup_done;
  stg_wakeup_e                     wakeup_result;
  logic                            wakeup_busy;
  logic           [           1:0] wus_rx;

  // Check the configuration on leaving CONFIG
  stg_poc_cfg_check u_cfg_check (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .cfg_i  (cfg_i),
      .start_i(check_start),
      .busy_o (check_busy),
      .done_o (check_done),
      .pass_o (check_pass)
  );

  // Refuse READY while the message RAM is still being initialized
  // The flag is taken with the command, and the check reports it with the other rules.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_refused_q <= 1'b0;
    end else if (check_start) begin
      init_refused_q <= init_busy_i;
    end
  end

  assign config_ok = check_pass && !init_refused_q;

  // Listen, send the wakeup pattern and watch for collisions
  stg_poc_wakeup u_wakeup (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_i      (cfg_i),
      .tb_i       (tb_i),
      .dec_evt_i  (dec_evt_i),
      .start_i    (wakeup_start),
      .in_wakeup_i(state_q == POC_WAKEUP),
      .wus_req_o  (wakeup_wus_req),
      .done_o     (wakeup_done),
      .result_o   (wakeup_result),
      .busy_o     (wakeup_busy),
      .mute_o     (wus_mute_o),
      .wus_rx_o   (wus_rx)
  );

  assign wakeup_channel_on = cfg_i.wakeup_channel ? cfg_i.channels[ChB] : cfg_i.channels[ChA];

  // Keep, time and drop the integration candidate
  stg_poc_candidate u_candidate (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_i      (cfg_i),
      .tb_i       (tb_i),
      .frame_evt_i(frame_evt_i),
      .keep_i     (candidate_keep),
      .clear_i    (candidate_clear),
      .pair_o     (pair),
      .busy_o     (candidate_busy)
  );

  assign candidate_keep = state_q == POC_STARTUP &&
      (sub_q == SU_LISTEN || sub_q == SU_INTEGRATION_LISTEN || sub_q == SU_COLLISION_RES);

  // Classify channel and frame events
  always_comb begin
    formed     = frame_evt_i.valid;
    any_active = 1'b0;
    bad_frame  = 1'b0;
    cas_seen   = 1'b0;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      formed = formed || dec_evt_i[ch].frame_start || dec_evt_i[ch].header_valid ||
          dec_evt_i[ch].frame_end || dec_evt_i[ch].symbol_cas || dec_evt_i[ch].symbol_wus;
      any_active = any_active || dec_evt_i[ch].active;
      bad_frame = bad_frame || (dec_evt_i[ch].frame_end && dec_evt_i[ch].frame_err != '0);
      cas_seen = cas_seen || dec_evt_i[ch].symbol_cas;
    end
  end

  assign may_coldstart = cfg_i.coldstart && allowed_q;
  assign startup_other = frame_evt_i.valid && frame_evt_i.header.startup && !frame_evt_i.own;
  assign startup_scheduled = startup_other && frame_evt_i.scheduled;
  assign misfit_frame = frame_evt_i.valid && !frame_evt_i.scheduled && !frame_evt_i.own &&
      tb_i.segment == SEG_STATIC;

  // Ignore activity that forms no frame or symbol within the noise timeout
  // Hold the CAS while a frame is still in the candidate stages, so that it is kept in LISTEN.
  assign listen_expired = listen_q >= cfg_i.listen_timeout && !formed && !candidate_busy &&
      (!any_active || noise_q >= cfg_i.noise_timeout);

  // Record the first two senders of the cycle in frame event order
  assign seen_now = seen_q || startup_scheduled;
  assign second_now = second_q ||
      (startup_scheduled && first_q.valid && frame_evt_i.header.node_id != first_q.node_id);

  // Find two different members of the steady set in the later check cycles of a non-coldstart node
  assign member_now = startup_scheduled && phase_q != '0 &&
      steady_set_q[frame_evt_i.header.node_id];
  assign second_member_now = second_member_q ||
      (member_now && member_q.valid && frame_evt_i.header.node_id != member_q.node_id);
  assign steady_now = phase_q == '0 || second_member_now;
  assign fail_next = (fail_q == '1) ? fail_q : fail_q + 4'd1;

  // Count static slots with a fitting startup frame and with a frame that misses the schedule
  // A slot end and the NIT start share a clock when the NIT follows the static segment.
  assign slot_startup_now = slot_startup_q || startup_scheduled;
  assign slot_misfit_now = slot_misfit_q || misfit_frame;
  assign startup_slots_now = startup_slots_q +
      SlotCountW'(tb_i.slot_end && slot_startup_now && startup_slots_q != '1);
  assign misfit_slots_now = misfit_slots_q +
      SlotCountW'(tb_i.slot_end && slot_misfit_now && misfit_slots_q != '1);
  assign schedule_fits = misfit_slots_now <= startup_slots_now;

  // Pass a check cycle on its startup frames, and only while the schedule fits the traffic
  assign check_passed = schedule_fits &&
      (sub_q == SU_INTEGRATION_CONSISTENCY ? second_now && steady_now : seen_now);
  assign last_check = sub_q == SU_INTEGRATION_CONSISTENCY ? LastPlainCheck : LastJoinCheck;

  // Close each cycle with the clique test of membership, one strobe per cycle end
  assign cycle_closed = majority_i || minority_i;
  assign heard_now = frame_evt_i.valid && frame_evt_i.scheduled && !frame_evt_i.own &&
      frame_evt_i.header.slot_id != '0 &&
      frame_evt_i.header.slot_id <= SlotW'(cfg_i.static_slots);
  assign silent_next = (silent_q == '1) ? silent_q : silent_q + 4'd1;
  assign good_next = (good_q == '1) ? good_q : good_q + 4'd1;
  assign recover = !heard_q && cfg_i.recovery_cycles != '0 && silent_next >= cfg_i.recovery_cycles;

  // Bound the active recovery of a node that sends no startup frames, even with a recovery of 0
  // Only a node active alone reaches its second silent cycle end, and without startup frames it
  // would hold the coldstart nodes in LISTEN for as long as it sends. The test is on the startup
  // frames and not on the coldstart bit, because a coldstart node that integrated before its
  // coldstart allowance sends none.
  assign recover_active = recover ||
      (!heard_q && cfg_i.recovery_cycles == '0 && !startup_tx_q &&
       silent_next >= ActiveRecoveryMin);
  assign pair_good = pair_q && corr_seen_q && majority_i;

  // Next state
  always_comb begin
    state_d         = state_q;
    sub_d           = sub_q;
    allowed_d       = allowed_q;
    halt_pending_d  = halt_pending_q;
    tb_run_d        = tb_run_q;
    startup_tx_d    = startup_tx_q;
    candidate_clear = 1'b0;
    first_d         = first_q;
    seen_d          = seen_q;
    second_d        = second_q;
    steady_set_d    = steady_set_q;
    member_d        = member_q;
    second_member_d = second_member_now;
    phase_d         = phase_q;
    slot_startup_d  = slot_startup_now;
    slot_misfit_d   = slot_misfit_now;
    startup_slots_d = startup_slots_now;
    misfit_slots_d  = misfit_slots_now;
    fail_d          = fail_q;
    tb_init_d       = '0;
    cas_req_d       = 1'b0;
    refused_d       = 1'b0;
    cfg_err_d       = 1'b0;
    check_start     = 1'b0;
    accept_cmd      = 1'b0;
    wakeup_start    = 1'b0;
    silent_d        = silent_q;
    good_d          = good_q;
    pair_d          = pair_q;
    resume_d        = resume_q;

    // Note frames from other nodes and good corrections in the cycle being closed
    heard_d         = cycle_closed ? heard_now : heard_q || heard_now;
    corr_seen_d     = cycle_closed ? corr_ok_i : corr_seen_q || corr_ok_i;

    // Count microticks for the CAS phase
    timer_d         = timer_q;
    if (tb_i.utick && timer_q != '1) begin
      timer_d = timer_q + TimerW'(1);
    end

    // Run the listen and noise timers in LISTEN only
    listen_d = listen_q;
    noise_d  = noise_q;
    if (sub_q != SU_LISTEN || formed) begin
      listen_d = '0;
    end else if (tb_i.mtick && listen_q != '1) begin
      listen_d = listen_q + ListenW'(1);
    end
    if (sub_q != SU_LISTEN || formed || !any_active) begin
      noise_d = '0;
    end else if (tb_i.mtick && noise_q != '1) begin
      noise_d = noise_q + ListenW'(1);
    end

    // Collect startup frames of the checked cycle
    if (startup_scheduled) begin
      seen_d = 1'b1;
      if (!first_q.valid) begin
        first_d.valid   = 1'b1;
        first_d.node_id = frame_evt_i.header.node_id;
      end else if (frame_evt_i.header.node_id != first_q.node_id) begin
        second_d = 1'b1;
      end
    end
    if (member_now && !member_q.valid) begin
      member_d.valid   = 1'b1;
      member_d.node_id = frame_evt_i.header.node_id;
    end
    if (tb_i.slot_end) begin
      slot_startup_d = 1'b0;
      slot_misfit_d  = 1'b0;
    end
    if (tb_i.nit_start) begin
      seen_d          = 1'b0;
      second_d        = 1'b0;
      first_d         = '0;
      member_d        = '0;
      second_member_d = 1'b0;
      startup_slots_d = '0;
      misfit_slots_d  = '0;
    end

    // Collect every sender of the first check cycle into the steady set
    if (sub_q != SU_INTEGRATION_CONSISTENCY) begin
      steady_set_d = '0;
    end else if (startup_scheduled && phase_q == '0) begin
      steady_set_d[frame_evt_i.header.node_id] = 1'b1;
    end

    unique case (state_q)
      POC_CONFIG: begin
        if (check_done) begin
          if (config_ok) begin
            state_d = POC_READY;
          end else begin
            cfg_err_d = 1'b1;
          end
        end
      end

      POC_WAKEUP: begin
        if (wakeup_done) begin
          state_d = POC_READY;
        end
      end

      POC_STARTUP: begin
        unique case (sub_q)
          SU_LISTEN, SU_INTEGRATION_LISTEN: begin
            if (pair.valid) begin
              tb_init_d       = pair;
              tb_run_d        = 1'b1;
              candidate_clear = 1'b1;
              phase_d         = '0;
              sub_d           = SU_INTEGRATION_CHECK;
            end else if (sub_q == SU_LISTEN && listen_expired) begin
              cas_req_d = 1'b1;
              timer_d   = '0;
              sub_d     = SU_COLDSTART_CAS;
            end else if (sub_q == SU_INTEGRATION_LISTEN && may_coldstart) begin
              sub_d = SU_LISTEN;
            end
          end

          // Let the own CAS and any CAS overlapping it pass before cycle 0
          SU_COLDSTART_CAS: begin
            if (timer_q >= CasWaitUt) begin
              tb_run_d     = 1'b1;
              startup_tx_d = 1'b1;
              phase_d      = '0;
              sub_d        = SU_COLLISION_RES;
            end
          end

          SU_COLLISION_RES: begin
            if (startup_other || cas_seen || bad_frame) begin
              tb_run_d     = 1'b0;
              startup_tx_d = 1'b0;
              sub_d        = SU_LISTEN;
            end else if (tb_i.nit_start) begin
              phase_d = phase_q + 1'b1;
              if (phase_q == LastJoinCheck) begin
                phase_d = '0;
                sub_d   = SU_CONSISTENCY_CHECK;
              end
            end
          end

          // Decide at the NIT so the transmit flags hold from the next cycle's first look-ahead
          SU_INTEGRATION_CHECK: begin
            if (tb_i.nit_start) begin
              phase_d = '0;
              if (may_coldstart) begin
                startup_tx_d = 1'b1;
                sub_d        = SU_JOIN;
              end else begin
                sub_d = SU_INTEGRATION_CONSISTENCY;
              end
            end
          end

          SU_CONSISTENCY_CHECK, SU_JOIN, SU_INTEGRATION_CONSISTENCY: begin
            if (tb_i.nit_start) begin
              if (check_passed) begin
                phase_d = phase_q + 1'b1;
                if (phase_q == last_check) begin
                  phase_d = '0;
                  state_d = POC_NORMAL_ACTIVE;
                  sub_d   = SU_IDLE;
                end
              end else begin
                tb_run_d     = 1'b0;
                startup_tx_d = 1'b0;
                sub_d        = may_coldstart ? SU_LISTEN : SU_INTEGRATION_LISTEN;
              end
            end
          end

          default: begin
            tb_run_d     = 1'b0;
            startup_tx_d = 1'b0;
            sub_d        = may_coldstart ? SU_LISTEN : SU_INTEGRATION_LISTEN;
          end
        endcase
      end

      POC_NORMAL_ACTIVE: begin
        if (cycle_closed) begin
          silent_d = heard_q ? '0 : silent_next;
        end
        if (cycle_closed && recover_active) begin
          // Restart a node left alone, so that its frames cannot hold off a coldstart for ever
          tb_run_d     = 1'b0;
          startup_tx_d = 1'b0;
          fail_d       = '0;
          phase_d      = '0;
          state_d      = POC_STARTUP;
          sub_d        = may_coldstart ? SU_LISTEN : SU_INTEGRATION_LISTEN;
        end else if (minority_i) begin
          startup_tx_d = 1'b0;
          state_d      = POC_NORMAL_PASSIVE;
        end
      end

      POC_NORMAL_PASSIVE: begin
        // Open a double cycle at each even cycle start spent passive
        if (tb_i.cycle_start && !tb_i.cycle[0]) begin
          pair_d = 1'b1;
        end
        if (corr_fail_i) begin
          pair_d = 1'b0;
        end

        if (cycle_closed) begin
          silent_d = heard_q ? '0 : silent_next;
          if (recover) begin
            // Restart a cluster that went silent as a whole
            tb_run_d     = 1'b0;
            startup_tx_d = 1'b0;
            fail_d       = '0;
            phase_d      = '0;
            state_d      = POC_STARTUP;
            sub_d        = may_coldstart ? SU_LISTEN : SU_INTEGRATION_LISTEN;
          end else if (!tb_i.cycle[0]) begin
            pair_d = pair_good;
          end else if (pair_good) begin
            good_d = good_next;
            pair_d = 1'b0;
            if (cfg_i.active_return != '0 && good_next >= cfg_i.active_return) begin
              startup_tx_d = resume_q;
              state_d      = POC_NORMAL_ACTIVE;
            end
          end else begin
            good_d = '0;
            pair_d = 1'b0;
          end
        end
      end

      default: ;
    endcase

    // Count failed clock corrections
    if (state_q == POC_NORMAL_ACTIVE || state_q == POC_NORMAL_PASSIVE) begin
      if (corr_fail_i) begin
        fail_d = fail_next;
        if (cfg_i.passive_limit != '0 && fail_next >= cfg_i.passive_limit &&
            state_q == POC_NORMAL_ACTIVE) begin
          startup_tx_d = 1'b0;
          state_d      = POC_NORMAL_PASSIVE;
        end
        if (cfg_i.halt_limit != '0 && fail_next >= cfg_i.halt_limit) begin
          state_d = POC_HALT;
        end
      end else if (corr_ok_i) begin
        fail_d = '0;
      end
    end

    // Halt at the cycle end after a HALT command
    if (halt_pending_q && (tb_i.cycle_end || !tb_i.running)) begin
      state_d = POC_HALT;
    end

    // Apply host commands
    if (cmd_valid_i) begin
      unique case (cmd_i)
        CMD_NOP: accept_cmd = 1'b1;
        CMD_CONFIG: begin
          if (state_q == POC_READY || state_q == POC_HALT) begin
            accept_cmd = 1'b1;
            state_d    = POC_CONFIG;
          end
        end
        CMD_READY: begin
          if (state_q == POC_CONFIG && !check_busy) begin
            accept_cmd  = 1'b1;
            check_start = 1'b1;
          end
        end
        CMD_WAKEUP: begin
          if (state_q == POC_READY && wakeup_channel_on && !wakeup_busy) begin
            accept_cmd   = 1'b1;
            wakeup_start = 1'b1;
            state_d      = POC_WAKEUP;
          end
        end
        CMD_RUN: begin
          if (state_q == POC_READY) begin
            accept_cmd      = 1'b1;
            fail_d          = '0;
            candidate_clear = 1'b1;
            state_d         = POC_STARTUP;
            sub_d           = (cfg_i.coldstart && allowed_q) ? SU_LISTEN : SU_INTEGRATION_LISTEN;
          end
        end
        CMD_ALLOW_COLDSTART: begin
          if (state_q == POC_READY || state_q == POC_STARTUP) begin
            accept_cmd = 1'b1;
            allowed_d  = 1'b1;
          end
        end
        CMD_HALT: begin
          if (state_q == POC_STARTUP || state_q == POC_NORMAL_ACTIVE ||
              state_q == POC_NORMAL_PASSIVE) begin
            accept_cmd     = 1'b1;
            halt_pending_d = 1'b1;
            if (!tb_i.running) begin
              state_d = POC_HALT;
            end
          end
        end
        CMD_FREEZE: begin
          if (state_q != POC_CONFIG) begin
            accept_cmd = 1'b1;
            state_d    = POC_HALT;
          end
        end
        default: ;
      endcase
      refused_d = !accept_cmd;
    end

    // Leave startup and the schedule on HALT and CONFIG
    if (state_d == POC_HALT || state_d == POC_CONFIG) begin
      sub_d          = SU_IDLE;
      allowed_d      = 1'b0;
      halt_pending_d = 1'b0;
      tb_run_d       = 1'b0;
      startup_tx_d   = 1'b0;
      tb_init_d      = '0;
    end
    if (state_d != POC_STARTUP) begin
      candidate_clear = 1'b1;
    end

    // Start the silent count on entry into NORMAL_ACTIVE
    if (state_q != POC_NORMAL_ACTIVE && state_d == POC_NORMAL_ACTIVE) begin
      silent_d = '0;
    end

    // Start the passive counts on entry
    if (state_q != POC_NORMAL_PASSIVE && state_d == POC_NORMAL_PASSIVE) begin
      silent_d = '0;
      good_d   = '0;
      pair_d   = 1'b0;
      resume_d = startup_tx_q;
    end
  end

  // Register state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q         <= POC_CONFIG;
      sub_q           <= SU_IDLE;
      allowed_q       <= 1'b0;
      halt_pending_q  <= 1'b0;
      tb_run_q        <= 1'b0;
      startup_tx_q    <= 1'b0;
      cas_req_q       <= 1'b0;
      timer_q         <= '0;
      listen_q        <= '0;
      noise_q         <= '0;
      first_q         <= '0;
      seen_q          <= 1'b0;
      second_q        <= 1'b0;
      steady_set_q    <= '0;
      member_q        <= '0;
      second_member_q <= 1'b0;
      phase_q         <= '0;
      slot_startup_q  <= 1'b0;
      slot_misfit_q   <= 1'b0;
      startup_slots_q <= '0;
      misfit_slots_q  <= '0;
      fail_q          <= '0;
      tb_init_q       <= '0;
      refused_q       <= 1'b0;
      cfg_err_q       <= 1'b0;
      heard_q         <= 1'b0;
      corr_seen_q     <= 1'b0;
      pair_q          <= 1'b0;
      silent_q        <= '0;
      good_q          <= '0;
      resume_q        <= 1'b0;
    end else begin
      state_q         <= state_d;
      sub_q           <= sub_d;
      allowed_q       <= allowed_d;
      halt_pending_q  <= halt_pending_d;
      tb_run_q        <= tb_run_d;
      startup_tx_q    <= startup_tx_d;
      cas_req_q       <= cas_req_d;
      timer_q         <= timer_d;
      listen_q        <= listen_d;
      noise_q         <= noise_d;
      first_q         <= first_d;
      seen_q          <= seen_d;
      second_q        <= second_d;
      steady_set_q    <= steady_set_d;
      member_q        <= member_d;
      second_member_q <= second_member_d;
      phase_q         <= phase_d;
      slot_startup_q  <= slot_startup_d;
      slot_misfit_q   <= slot_misfit_d;
      startup_slots_q <= startup_slots_d;
      misfit_slots_q  <= misfit_slots_d;
      fail_q          <= fail_d;
      tb_init_q       <= tb_init_d;
      refused_q       <= refused_d;
      cfg_err_q       <= cfg_err_d;
      heard_q         <= heard_d;
      corr_seen_q     <= corr_seen_d;
      pair_q          <= pair_d;
      silent_q        <= silent_d;
      good_q          <= good_d;
      resume_q        <= resume_d;
    end
  end

  // Drive outputs
  always_comb begin
    poc_o                   = '0;
    poc_o.state             = state_q;
    poc_o.startup           = sub_q;
    poc_o.coldstart_allowed = allowed_q;
    poc_o.tb_run            = tb_run_q;
    poc_o.tx_allowed        = state_q == POC_NORMAL_ACTIVE;
    poc_o.tx_startup        = startup_tx_q;
    poc_o.tx_sync           = cfg_i.sync_node && (state_q == POC_NORMAL_ACTIVE || startup_tx_q);
    poc_o.cas_req           = cas_req_q;
    poc_o.wus_req           = wakeup_wus_req;
  end

  // Report wakeup outcomes and received wakeup symbols
  always_comb begin
    poc_evt_o               = '0;
    poc_evt_o.wakeup_done   = wakeup_done && state_q == POC_WAKEUP;
    poc_evt_o.wakeup_result = wakeup_result;
    poc_evt_o.wus_rx        = wus_rx;
  end

  assign tb_init_o     = tb_init_q;
  assign cmd_refused_o = refused_q;
  assign cfg_err_o     = cfg_err_q;
  assign fail_count_o  = fail_q;

`ifndef STG_NO_ASSERT
  // Check state legality and command handling
  logic state_legal;
  logic plain_later_check;
  assign state_legal = state_q inside {POC_CONFIG, POC_READY, POC_WAKEUP, POC_STARTUP,
      POC_NORMAL_ACTIVE, POC_NORMAL_PASSIVE, POC_HALT};
  assign plain_later_check = sub_q == SU_INTEGRATION_CONSISTENCY && phase_q != '0;
  `STG_ASSERT(StateLegal, state_legal)
  `STG_ASSERT(SubStateLegal,
              (state_q == POC_STARTUP) == (sub_q != SU_IDLE) && sub_q <= SU_INTEGRATION_CONSISTENCY)
  `STG_ASSERT(ConfigExitsToReady, state_q == POC_CONFIG |=> state_q inside {POC_CONFIG, POC_READY})
  `STG_ASSERT(ReadyAfterCheck,
              state_q == POC_CONFIG && state_d == POC_READY |-> check_done && check_pass)
  `STG_ASSERT(NoReadyDuringInit, state_q == POC_CONFIG && state_d == POC_READY |-> !init_refused_q)
  `STG_ASSERT(FreezeHalts,
              cmd_valid_i && cmd_i == CMD_FREEZE && state_q != POC_CONFIG |=> state_q == POC_HALT)
  `STG_ASSERT(RefusedOnlyOnCommand, cmd_refused_o |-> $past(cmd_valid_i))
  `STG_ASSERT(RefusedKeepsState,
              cmd_valid_i && refused_d && state_q inside {POC_READY, POC_HALT} |=> $stable(state_q))
  `STG_ASSERT(TxOnlyWhenActive, poc_o.tx_allowed |-> state_q == POC_NORMAL_ACTIVE)
  `STG_ASSERT(RunOutsideStartup,
              tb_run_q |-> state_q inside {POC_STARTUP, POC_NORMAL_ACTIVE, POC_NORMAL_PASSIVE})
  `STG_ASSERT(InitWithRun, tb_init_o.valid |-> tb_run_q)
  `STG_ASSERT(StartupTxWithRun, poc_o.tx_startup |-> tb_run_q)
  `STG_ASSERT(CloseOnce, !(majority_i && minority_i))
  `STG_ASSERT(PhaseInRange, phase_q <= LastPlainCheck)
  `STG_ASSERT(ActiveAfterFit,
              state_q == POC_STARTUP && state_d == POC_NORMAL_ACTIVE |-> schedule_fits)
  `STG_ASSERT(RestartAtClose,
              state_q inside {POC_NORMAL_ACTIVE, POC_NORMAL_PASSIVE} && state_d == POC_STARTUP |->
              cycle_closed && (state_q == POC_NORMAL_ACTIVE ? recover_active : recover))
  `STG_ASSERT(ReturnAtClose,
              state_q == POC_NORMAL_PASSIVE && state_d == POC_NORMAL_ACTIVE |-> cycle_closed)
  `STG_ASSERT(SecondAfterFirst, second_q |-> first_q.valid)
  `STG_ASSERT(SteadySetOfTwo, plain_later_check |-> $countones(steady_set_q) >= 2)
  `STG_ASSERT(SteadySetFrozen, plain_later_check |-> steady_set_d == steady_set_q)
  `STG_ASSERT(MemberInSet, member_q.valid |-> steady_set_q[member_q.node_id])
  `STG_ASSERT(SecondMemberAfterFirst, second_member_q |-> member_q.valid)
  `STG_ASSERT(PlainActiveWithSteady,
              plain_later_check && state_d == POC_NORMAL_ACTIVE |-> second_member_now)
  `STG_ASSERT(IntegrateOnPair, tb_init_d.valid |-> pair.valid)
`endif

endmodule

// Freeze model of the media access testbench: real encoders, the schedule stopped under a frame

// One dynamic frame of the real encoder, in clocks of the testbench
typedef struct {
  bit     active;
  bit     zero_ended;
  bit     frozen;
  bit     txd_wrong;
  longint go_at;
  longint bit_end_at;
  longint ap_at;
  longint zero_end_at;
  int     buffer;
} freeze_frame_t;

typedef enum int {
  FreezeIdle,
  FreezeArmed,
  FreezeStopped,
  FreezeSettled
} freeze_state_e;

localparam int FreezeSettleClocks = 40;

int unsigned   freeze_point;
int unsigned   freezes_to_run;
freeze_state_e freeze_state = FreezeIdle;
freeze_frame_t freeze_frame[NumChannels];
longint        freeze_stop_at = -1;
longint        freeze_halt_at = -1;
longint        freeze_settle_at = -1;
int unsigned   n_freezes;
int unsigned   n_freeze_frames;
int unsigned   n_freeze_frozen;
int unsigned   n_freeze_cut;
int unsigned   n_freeze_stretch_cut;

// Name of the point of the frame at which the schedule stops
function automatic string freeze_point_name();
  unique case (freeze_point)
    0: return "10 clocks after the start";
    1: return "the middle";
    2: return "the closing 0";
    default: return "the last bit before the closing 0";
  endcase
endfunction

// Clock at which the schedule stops under a frame that has just started
function automatic longint freeze_pick_stop(freeze_frame_t f);
  longint first;
  int cpu;
  cpu = dyn_cpu();
  unique case (freeze_point)
    0: return f.go_at + 10;
    1: return f.go_at + (f.bit_end_at - f.go_at) / 2;
    2: begin
      // Stop in the stretch when there is one, else in the first bit of the closing 0
      first = f.bit_end_at - longint'(8 * cpu) + 1;
      if (f.ap_at > f.bit_end_at + 1 && rand_range(0, 3) != 0)
        return f.bit_end_at + 1 + longint'(rand_range(0, int'(f.ap_at - f.bit_end_at - 1)));
      return first + longint'(rand_range(0, int'(f.bit_end_at - first)));
    end
    default: begin
      first = f.bit_end_at - longint'(16 * cpu) + 1;
      return first + longint'(rand_range(0, 8 * cpu - 1));
    end
  endcase
endfunction

// Hold the POC in HALT from the freeze on, as FREEZE does
function automatic void freeze_poc(inout stg_poc_ctrl_t p);
  if (freeze_halt_at >= 0 && now + 1 >= freeze_halt_at) begin
    p.state      = POC_HALT;
    p.startup    = SU_IDLE;
    p.tx_allowed = 1'b0;
    p.tx_startup = 1'b0;
    p.tx_sync    = 1'b0;
    p.tb_run     = 1'b0;
    p.cas_req    = 1'b0;
    p.wus_req    = 1'b0;
  end
endfunction

// Forget the frames and the dynamic reference after a reset
task automatic freeze_clear();
  for (int ch = 0; ch < NumChannels; ch++) begin
    freeze_frame[ch] = '{default: 0};
    dyn_req_seen[ch].delete();
    dyn_req_expected[ch].delete();
    dyn_line[ch].delete();
    dyn_count[ch] = '{default: 0};
    dyn_start_seen[ch] = -1;
  end
  dyn_expected.delete();
  dyn_seen.delete();
  freeze_state = FreezeIdle;
  freeze_stop_at = -1;
  freeze_halt_at = -1;
  freeze_settle_at = -1;
endtask

// Check the real encoders against the rule for a frame on the line when the schedule stops
// The closing 0 ends in the first microtick at or after the end of its first bit that is a
// minislot action point of the running schedule or falls after the stop. The closing 1 follows,
// and txen_n_o rises one bit later, never after the frame's natural end.
task automatic freeze_check();
  int cpu;
  cpu = dyn_cpu();

  // Take each dynamic frame that starts, and arm the stop on the first one after a reset
  for (int ch = 0; ch < NumChannels; ch++) begin
    if (tx_go[ch] && tx_req[ch].dynamic) begin
      freeze_frame_t f;
      if (freeze_frame[ch].active) fail($sformatf("ch %0d: frame started on a busy encoder", ch));
      f = '{default: 0};
      f.active = 1'b1;
      f.go_at = now;
      f.buffer = int'(tx_req[ch].buffer);
      f.bit_end_at = now + longint'(8 * cpu * dyn_bits_low_end(int'(tx_req[ch].header.length)));
      f.ap_at = -1;
      foreach (dyn_ap_clk[i]) begin
        if (f.ap_at < 0 && dyn_ap_clk[i] >= f.bit_end_at) f.ap_at = dyn_ap_clk[i];
      end
      if (f.ap_at < 0) fail($sformatf("ch %0d: no minislot action point after the frame", ch));
      freeze_frame[ch] = f;
      n_freeze_frames++;
      if (freeze_state == FreezeIdle) begin
        freeze_stop_at = freeze_pick_stop(f);
        freeze_halt_at = freeze_stop_at - longint'(rand_range(0, 1));
        stop_at = freeze_stop_at;
        freeze_state = FreezeArmed;
        $display("[%0t] freeze %0d at clock %0d, %s of the frame on ch %0d (go %0d, closing 0 from %0d, action point %0d)",
                 $time, n_freezes + 1, freeze_stop_at, freeze_point_name(), ch, f.go_at,
                 f.bit_end_at - 8 * cpu + 1, f.ap_at);
      end
    end
  end

  // Note the stop, and the frames that were on the line then
  if (freeze_state == FreezeArmed && !tb.running) begin
    if (now != freeze_stop_at) fail($sformatf("schedule stopped at %0d, not at %0d", now,
                                              freeze_stop_at));
    freeze_state = FreezeStopped;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (freeze_frame[ch].active) begin
        freeze_frame[ch].frozen = 1'b1;
        n_freeze_frozen++;
      end
    end
  end

  // Start nothing once frozen
  if (freeze_state == FreezeStopped) begin
    if (tx_go != 2'b00 || cas_go != 2'b00) fail($sformatf("tx_go %b cas_go %b after the freeze",
                                                          tx_go, cas_go));
  end

  // Follow each frame on the line
  for (int ch = 0; ch < NumChannels; ch++) begin
    freeze_frame_t f;
    longint natural_end;
    longint txen_end;
    f = freeze_frame[ch];
    if (!f.active || now <= f.go_at) continue;
    natural_end = f.ap_at + longint'(8 * cpu) + 1;

    // End the closing 0 at the action point, or at the first microtick after the stop
    if (!f.zero_ended && now >= f.bit_end_at && tb.utick &&
        (!tb.running || now == f.ap_at)) begin
      f.zero_ended = 1'b1;
      f.zero_end_at = now;
      if (now < f.ap_at) n_freeze_cut++;
      if (now < f.ap_at && now > f.bit_end_at) n_freeze_stretch_cut++;
    end
    txen_end = f.zero_ended ? f.zero_end_at + longint'(8 * cpu) + 1 : -1;

    if (txen_end < 0 || now < txen_end) begin
      if (real_txen_n[ch] !== 1'b0 || real_busy[ch] !== 1'b1) begin
        fail($sformatf("ch %0d: txen_n_o %b busy_o %b at clock %0d of the frame started at %0d",
                       ch, real_txen_n[ch], real_busy[ch], now, f.go_at));
        f.active = 1'b0;
      end else if (f.txd_wrong) begin
        // Report a wrong end sequence once, and go on to check the end of the frame
      end else if (now > f.bit_end_at - longint'(8 * cpu) && !f.zero_ended && real_txd[ch] !== 1'b0) begin
        fail($sformatf("ch %0d: closing 0 high at clock %0d", ch, now));
        f.txd_wrong = 1'b1;
      end else if (f.zero_ended && now > f.zero_end_at && real_txd[ch] !== 1'b1) begin
        fail($sformatf("ch %0d: closing 1 low at clock %0d, the closing 0 should have ended at %0d",
                       ch, now, f.zero_end_at));
        f.txd_wrong = 1'b1;
      end
    end else begin
      // Release the line, end the frame and report it done, no later than its natural end
      if (real_txen_n[ch] !== 1'b1 || real_txd[ch] !== 1'b1 || real_busy[ch] !== 1'b0 ||
          real_done[ch] !== 1'b1) begin
        fail($sformatf(
             "ch %0d: txen_n_o %b txd_o %b busy_o %b done_o %b at clock %0d, expected the frame ended (stop %0d, natural end %0d)",
             ch, real_txen_n[ch], real_txd[ch], real_busy[ch], real_done[ch], now,
             f.frozen ? freeze_stop_at : -1, natural_end));
      end
      if (now > natural_end) fail($sformatf("ch %0d: frame ended at %0d, after its natural end %0d",
                                            ch, now, natural_end));
      f.active = 1'b0;
    end
    freeze_frame[ch] = f;
  end

  // Once the frames have ended, check the encoders idle and every lock released
  if (freeze_state == FreezeStopped && !freeze_frame[ChA].active && !freeze_frame[ChB].active) begin
    if (freeze_settle_at < 0) freeze_settle_at = now + FreezeSettleClocks;
    if (now == freeze_settle_at) begin
      if (real_busy !== 2'b00 || real_txen_n !== 2'b11) begin
        fail($sformatf("encoders busy_o %b txen_n_o %b %0d clocks after the frames", real_busy,
                       real_txen_n, FreezeSettleClocks));
      end
      foreach (locks[i]) begin
        fail($sformatf("ch %0d: buffer %0d still locked after the freeze", locks[i].ch,
                       locks[i].buffer));
      end
      n_freezes++;
      freeze_state = FreezeSettled;
    end
  end
endtask

// Report the freezes and check that each one met a frame on the line
task automatic freeze_summary();
  $display("freeze summary: %0d freezes at %s, %0d dynamic frames checked, %0d on the line at a freeze, %0d closing 0 ended early, %0d of them in the stretch",
           n_freezes, freeze_point_name(), n_freeze_frames, n_freeze_frozen, n_freeze_cut,
           n_freeze_stretch_cut);
  if (n_freezes < freezes_to_run) fail("not every freeze was checked");
  if (n_freeze_frozen < freezes_to_run) fail("a freeze met no frame on the line");
  if (n_freeze_cut == 0) fail("no freeze ended a closing 0 before its action point");
  if (freeze_point == 2 && n_freeze_stretch_cut == 0) fail("no freeze ended a stretch");
endtask

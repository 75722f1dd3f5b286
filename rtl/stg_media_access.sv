// Media access

module stg_media_access
  import stg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    // Only some fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t              cfg_i,
    input  stg_tb_t               tb_i,
    input  stg_poc_ctrl_t         poc_i,
    input  stg_dec_evt_t          dec_evt_i    [NumChannels],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  mem_flag_i,
    output stg_match_req_t        match_req_o,
    input  logic                  match_ready_i,
    input  stg_match_rsp_t        match_rsp_i,
    output stg_tx_release_t       tx_release_o [NumChannels],
    output stg_tx_req_t           tx_req_o     [NumChannels],
    output logic            [1:0] tx_go_o,
    output logic            [1:0] cas_go_o,
    output logic            [1:0] wus_go_o,
    output logic                  minislot_ap_o,
    output logic                  minislot_off_o,
    input  logic            [1:0] enc_busy_i,
    input  logic            [1:0] enc_done_i,
    input  logic            [1:0] enc_fetch_i,
    output logic            [1:0] own_tx_o,
    output logic                  sync_started_o,
    output logic                  lock_late_o,
    output stg_dyn_slot_t         dyn_slot_o   [NumChannels],
    output stg_dyn_evt_t          dyn_evt_o,
    input  logic            [1:0] mts_pending_i,
    output logic            [1:0] mts_sent_o,
    output logic                  cfg_ready_o
);

  `include "stg_assert.svh"

  localparam int unsigned TokenDepth = 4;
  localparam int unsigned TokenIndexW = $clog2(TokenDepth);
  localparam int unsigned NeedW = 17;
  localparam int unsigned TakeoverW = 12;
  localparam logic [SlotW-1:0] LastSlot = '1;
  // Fixed part of the bits before a dynamic frame stretches: 3 start and end bits, 11 bytes
  localparam int unsigned DynFixedBits = 3 + 10 * 11;
  // Shortest low phase of an MTS, in microticks
  localparam int unsigned MtsUt = 8 * 30;

  // Requested slot, from look-ahead to match response
  typedef struct packed {
    logic              valid;
    logic              sent;
    logic              late;
    logic              dynamic;
    logic              coldstart;
    logic [1:0]        skip;
    logic [SlotW-1:0]  slot_id;
    logic [CycleW-1:0] cycle;
  } token_t;

  // Prepared frame of one channel
  typedef struct packed {
    logic             valid;
    logic             locked;
    logic             discard;
    logic             started;
    logic             finished;
    logic             armed;
    logic             dynamic;
    logic             shadow;
    logic             pending;
    logic [NeedW-1:0] need;
    stg_header_t      header;
    logic [BufW-1:0]  buffer;
  } entry_t;

  // Static slot in progress
  typedef struct packed {
    logic                   valid;
    logic [StaticSlotW-1:0] slot;
    logic [CycleW-1:0]      cycle;
  } position_t;

  token_t                                 token_q      [ TokenDepth];
  token_t                                 token_d      [ TokenDepth];
  token_t                                 push_token   [          2];
  logic                                   push_valid   [          2];
  entry_t                                 act_q        [NumChannels];
  entry_t                                 act_d        [NumChannels];
  entry_t                                 stage_q      [NumChannels];
  entry_t                                 stage_d      [NumChannels];
  entry_t                                 rsp_entry    [NumChannels];
  position_t                              current_q;
  position_t                              current_d;
  logic                                   running_q;
  logic                                   lock_late_d;
  logic                                   lock_late_q;
  logic               [              1:0] own_d;
  logic               [              1:0] own_q;
  logic               [              1:0] go;
  logic                                   sync_started_d;
  logic                                   sync_started_q;
  stg_tx_release_t                        release_d    [NumChannels];
  stg_tx_release_t                        release_q    [NumChannels];
  logic               [              1:0] quiet_q;
  logic               [              1:0] quiet_d;
  logic               [    TakeoverW-1:0] takeover_q   [NumChannels];
  logic               [    TakeoverW-1:0] takeover_d   [NumChannels];
  stg_dyn_evt_t                           dyn_evt_d;
  stg_dyn_evt_t                           dyn_evt_q;

  logic                                   keep;
  logic                                   stopped;
  logic                                   start_now;
  logic                                   static_slot;
  logic                                   slot_over;
  logic                                   request_found;
  logic               [  TokenIndexW-1:0] request_index;
  logic                                   rsp_late;
  logic                                   token_overflow;
  logic                                   stage_overwrite;
  logic               [   TokenDepth-1:0] ap_hit;
  logic               [        NeedW-1:0] rate_margin;

  // Dynamic segment
  stg_dyn_slot_t                          dyn_slot     [NumChannels];
  logic                                   dyn_start    [NumChannels];
  logic               [        SlotW-1:0] dyn_start_slot[NumChannels];
  logic                                   dyn_tx_ap    [NumChannels];
  logic                                   dyn_muted    [NumChannels];
  logic                                   dyn_mute_evt [NumChannels];
  logic               [        NeedW-1:0] dyn_need     [NumChannels];
  logic                                   dyn_fits     [NumChannels];
  logic                                   dyn_end;
  logic                                   minislot_ap;
  logic                                   minislot_off;

  // Symbol window
  logic               [     MtCycleW-1:0] symbol_ap_mt_q;
  logic                                   symbol_fits_q;
  logic               [             14:0] symbol_room_ut;
  logic               [              1:0] mts_go;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      dyn_need[ch] = act_q[ch].need;
    end
  end

  stg_media_access_dyn u_dyn (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .cfg_i        (cfg_i),
      .tb_i         (tb_i),
      .dec_evt_i    (dec_evt_i),
      .need_i       (dyn_need),
      .minislot_ap_o(minislot_ap),
      .grid_off_o   (minislot_off),
      .dyn_slot_o   (dyn_slot),
      .start_o      (dyn_start),
      .start_slot_o (dyn_start_slot),
      .tx_ap_o      (dyn_tx_ap),
      .muted_o      (dyn_muted),
      .mute_evt_o   (dyn_mute_evt),
      .fits_o       (dyn_fits),
      .segment_end_o(dyn_end),
      .cfg_ready_o  (cfg_ready_o)
  );

  // Multiply a macrotick count by the microticks per macrotick, by shift and add
  function automatic logic [14:0] mt_to_ut(input logic [7:0] mt, input stg_rate_e rate);
    logic [14:0] value;
    value = 15'(mt);
    unique case (rate)
      RATE_5M:  return (value << 5) + (value << 3);
      RATE_2M5: return (value << 4) + (value << 2);
      default:  return (value << 6) + (value << 4);
    endcase
  endfunction

  // Microticks a dynamic frame needs before the segment end, without the rate margin
  function automatic logic [NeedW-1:0] dynamic_need(input logic [3:0] tss_len,
                                                    input logic [LengthW-1:0] length);
    return (NeedW'(tss_len) << 3) + NeedW'(8 * DynFixedBits) + (NeedW'(length) << 7) +
        (NeedW'(length) << 5);
  endfunction

  // Tell whether a release reports a sent dynamic frame of an entry's buffer
  function automatic logic sent_dynamic(input stg_tx_release_t done, input logic entry_dynamic,
                                        input logic [BufW-1:0] entry_buffer);
    return done.valid && done.sent && done.dynamic && entry_dynamic && done.buffer == entry_buffer;
  endfunction

  // Decode schedule events
  // The coldstart request is made during the CAS, before the schedule runs.
  // Count the fall of the schedule as a stop too, because the POC may drop its run request for
  // one clock only and integrate at once, which would leave the old schedule's frames locked.
  assign keep = tb_i.running || poc_i.tb_run ||
      (poc_i.state == POC_STARTUP && poc_i.startup == SU_COLDSTART_CAS);
  assign stopped = !keep || (running_q && !tb_i.running);
  assign start_now = tb_i.running && !running_q;
  assign static_slot = tb_i.running && tb_i.segment == SEG_STATIC && tb_i.slot != '0;
  assign slot_over = current_q.valid && (tb_i.slot_end || tb_i.static_end || !tb_i.running);
  assign rate_margin = (cfg_i.rate_limit[CorrW-1] ? NeedW'(16'h7FFF) : NeedW'(cfg_i.rate_limit)) +
      NeedW'(1);

  // Collect the requests of this clock, at most two, in slot order
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      push_valid[i] = 1'b0;
      push_token[i] = '0;
      push_token[i].valid = 1'b1;
    end

    if (static_slot && tb_i.slot_start && tb_i.slot < cfg_i.static_slots) begin
      push_valid[0]         = 1'b1;
      push_token[0].slot_id = SlotW'(tb_i.slot) + SlotW'(1);
      push_token[0].cycle   = tb_i.cycle;
    end else if (static_slot && tb_i.slot_start && cfg_i.minislots != '0) begin
      push_valid[0]         = 1'b1;
      push_token[0].dynamic = 1'b1;
      push_token[0].slot_id = SlotW'(tb_i.slot) + SlotW'(1);
      push_token[0].cycle   = tb_i.cycle;
    end else if (tb_i.running && tb_i.nit_start) begin
      push_valid[0]         = 1'b1;
      push_token[0].slot_id = SlotW'(1);
      push_token[0].cycle   = tb_i.cycle + CycleW'(1);
    end else if (!tb_i.running && poc_i.cas_req && poc_i.state == POC_STARTUP) begin
      push_valid[0]           = 1'b1;
      push_token[0].coldstart = 1'b1;
      push_token[0].slot_id   = SlotW'(1);
    end else begin
      // Ask for the next dynamic slot of each channel, once when both agree
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        push_valid[ch]         = dyn_start[ch] && dyn_start_slot[ch] != LastSlot;
        push_token[ch].dynamic = 1'b1;
        push_token[ch].slot_id = dyn_start_slot[ch] + SlotW'(1);
        push_token[ch].cycle   = tb_i.cycle;
        push_token[ch].skip    = (ch == ChA) ? 2'b10 : 2'b01;
      end
      if (push_valid[ChA] && push_valid[ChB] && dyn_start_slot[ChA] == dyn_start_slot[ChB]) begin
        push_token[ChA].skip = 2'b00;
        push_valid[ChB]      = 1'b0;
      end
    end
  end

  // Present the oldest token not yet sent
  always_comb begin
    request_found = 1'b0;
    request_index = '0;
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      if (!request_found && token_q[i].valid && !token_q[i].sent) begin
        request_found = 1'b1;
        request_index = i[TokenIndexW-1:0];
      end
    end
  end

  always_comb begin
    match_req_o         = '0;
    match_req_o.valid   = request_found;
    match_req_o.slot_id = token_q[request_index].slot_id;
    match_req_o.cycle   = token_q[request_index].cycle;
    match_req_o.skip    = token_q[request_index].skip;
  end

  // Find tokens whose action point is now
  always_comb begin
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      ap_hit[i] = 1'b0;
      if (token_q[i].valid && tb_i.running && token_q[i].cycle == tb_i.cycle) begin
        if (token_q[i].dynamic) begin
          for (int unsigned ch = 0; ch < NumChannels; ch++) begin
            if (!token_q[i].skip[ch] && dyn_tx_ap[ch] &&
                dyn_slot[ch].slot_id == token_q[i].slot_id) begin
              ap_hit[i] = 1'b1;
            end
          end
        end else begin
          ap_hit[i] = tb_i.action_point && token_q[i].slot_id == SlotW'(tb_i.slot);
        end
      end
    end
  end

  // Update the token queue
  always_comb begin
    int unsigned count;
    token_d        = token_q;
    lock_late_d    = 1'b0;
    token_overflow = 1'b0;

    // Mark sent, late and abandoned tokens
    if (match_req_o.valid && match_ready_i) begin
      token_d[request_index].sent = 1'b1;
    end
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      if (ap_hit[i] && !token_q[i].late) begin
        lock_late_d = 1'b1;
      end
      if (ap_hit[i] || stopped || (dyn_end && token_q[i].dynamic)) begin
        token_d[i].late = 1'b1;
      end
    end
    rsp_late = token_d[0].late;

    // Retire the answered token
    if (match_rsp_i.valid) begin
      for (int unsigned i = 0; i + 1 < TokenDepth; i++) begin
        token_d[i] = token_d[i+1];
      end
      token_d[TokenDepth-1] = '0;
    end

    // Append new tokens in slot order
    count = 0;
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      if (token_d[i].valid) begin
        count = i + 1;
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      if (push_valid[p]) begin
        if (count < TokenDepth) begin
          token_d[count] = push_token[p];
          count = count + 1;
        end else begin
          token_overflow = 1'b1;
        end
      end
    end
  end

  // Build the prepared frame of each channel from the match response
  always_comb begin
    stg_tx_desc_t desc;
    logic         key;
    logic         startup;
    logic         sync;
    logic         key_null;
    logic         dynamic;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      desc = (ch == ChA) ? match_rsp_i.tx_a : match_rsp_i.tx_b;
      dynamic = token_q[0].dynamic;
      key = !dynamic && match_rsp_i.slot_id == SlotW'(cfg_i.key_slot);
      startup = poc_i.tx_startup || token_q[0].coldstart;
      sync = poc_i.tx_sync || startup;
      key_null = !desc.hit && key && sync && cfg_i.channels[ch];

      rsp_entry[ch] = '0;
      rsp_entry[ch].valid = match_rsp_i.valid && (desc.hit || (key_null && !rsp_late));
      rsp_entry[ch].locked = desc.hit;
      rsp_entry[ch].discard = rsp_late;
      rsp_entry[ch].dynamic = dynamic;
      rsp_entry[ch].shadow = desc.hit && desc.shadow && !dynamic;
      rsp_entry[ch].pending = desc.hit && desc.pending;
      rsp_entry[ch].need = dynamic_need(cfg_i.tss_len, desc.length) + rate_margin;
      rsp_entry[ch].header.sync = key && sync && !rsp_entry[ch].shadow;
      rsp_entry[ch].header.startup = key && startup && !rsp_entry[ch].shadow;
      rsp_entry[ch].header.null_frame = !dynamic && (!desc.hit || !desc.pending);
      rsp_entry[ch].header.slot_id = match_rsp_i.slot_id;
      rsp_entry[ch].header.cycle = match_rsp_i.cycle;
      rsp_entry[ch].header.length = desc.hit ? desc.length : '0;
      rsp_entry[ch].header.node_id = cfg_i.node_id;
      rsp_entry[ch].buffer = desc.hit ? desc.buffer : '0;
    end
  end

  // Watch each channel for activity since the static slot start, for shadows
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      quiet_d[ch] = quiet_q[ch];
      if (static_slot && (tb_i.slot_start || start_now)) begin
        quiet_d[ch] = 1'b1;
      end
      if (dec_evt_i[ch].low) begin
        quiet_d[ch] = 1'b0;
      end
    end
  end

  // Send, release and advance the prepared frames of each channel
  always_comb begin
    logic            permit;
    logic            act_due;
    logic            dyn_due;
    logic            act_ended;
    logic            stage_due;
    logic            takeover;
    logic            dyn_ready;
    entry_t          stage_next;
    logic [TakeoverW-1:0] takeover_at;

    permit = poc_i.tx_allowed ||
        (tb_i.slot == cfg_i.key_slot && (poc_i.tx_startup || poc_i.tx_sync));
    takeover_at = TakeoverW'(cfg_i.shadow_delay) << 3;
    stage_overwrite = 1'b0;
    sync_started_d = 1'b0;
    dyn_evt_d = '0;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      act_d[ch] = act_q[ch];
      stage_d[ch] = stage_q[ch];
      release_d[ch] = '0;
      own_d[ch] = own_q[ch] && !slot_over && !dyn_slot[ch].stop;
      takeover_d[ch] = takeover_q[ch];
      if (tb_i.utick && takeover_q[ch] != '1) begin
        takeover_d[ch] = takeover_q[ch] + TakeoverW'(1);
      end

      act_due = act_q[ch].valid && !act_q[ch].discard && !act_q[ch].started &&
          !act_q[ch].dynamic && !act_q[ch].armed && tb_i.running && tb_i.action_point &&
          act_q[ch].header.slot_id == SlotW'(tb_i.slot) && act_q[ch].header.cycle == tb_i.cycle;
      dyn_due = act_q[ch].valid && !act_q[ch].discard && !act_q[ch].started &&
          act_q[ch].dynamic && dyn_tx_ap[ch] && act_q[ch].header.slot_id == dyn_slot[ch].slot_id &&
          act_q[ch].header.cycle == tb_i.cycle;
      if (act_q[ch].dynamic) begin
        act_ended = (dyn_slot[ch].stop && act_q[ch].header.slot_id == dyn_slot[ch].slot_id) ||
            dyn_end;
      end else begin
        act_ended = slot_over && act_q[ch].header.slot_id == SlotW'(current_q.slot) &&
            act_q[ch].header.cycle == current_q.cycle;
      end
      // A takeover on the clock of the slot end or a stop would start a frame whose slot is over
      takeover = act_q[ch].valid && act_q[ch].armed && !act_q[ch].started &&
          !act_q[ch].discard && tb_i.utick && tb_i.running && !act_ended && !stopped &&
          takeover_q[ch] + TakeoverW'(1) == takeover_at;
      stage_due = stage_q[ch].valid && tb_i.running && !stage_q[ch].dynamic &&
          tb_i.action_point && stage_q[ch].header.slot_id == SlotW'(tb_i.slot) &&
          stage_q[ch].header.cycle == tb_i.cycle;
      dyn_ready = act_q[ch].pending && poc_i.tx_allowed && !dyn_muted[ch];

      // Start the frame on the action point, after the takeover delay, or in its minislot
      // The three starts exclude each other, because a dynamic entry has no static action point
      // and is never armed. They are ORed, not chained, so that none waits on the others.
      go[ch] = ((act_due && !act_q[ch].shadow && permit) ||
                (takeover && quiet_q[ch] && poc_i.tx_allowed && cfg_i.shadow_delay != '0) ||
                (dyn_due && dyn_ready && dyn_fits[ch])) && !enc_busy_i[ch];
      if (act_due && act_q[ch].shadow) begin
        act_d[ch].armed = 1'b1;
        takeover_d[ch]  = '0;
      end
      if (dyn_due && dyn_ready && !dyn_fits[ch]) begin
        dyn_evt_d.deferred[ch] = 1'b1;
        dyn_evt_d.buffer       = act_q[ch].buffer;
      end
      if (go[ch]) begin
        act_d[ch].started = 1'b1;
        own_d[ch]         = 1'b1;
        sync_started_d    = sync_started_d || act_q[ch].header.sync;
      end

      // Release after encoder done, or once the frame can no longer start
      // An underrun ends the frame with a payload fetch still in flight, so the release of a
      // sent frame waits for that fetch to be answered.
      if (act_q[ch].valid && act_q[ch].started && (enc_done_i[ch] || act_q[ch].finished)) begin
        if (enc_fetch_i[ch]) begin
          act_d[ch].finished = 1'b1;
          act_d[ch].discard  = 1'b1;
        end else begin
          release_d[ch].valid   = act_q[ch].locked;
          release_d[ch].sent    = 1'b1;
          release_d[ch].buffer  = act_q[ch].buffer;
          release_d[ch].dynamic = act_q[ch].dynamic;
          act_d[ch]             = '0;
        end
      end else if (act_q[ch].valid && !act_q[ch].started &&
                   (act_q[ch].discard || act_ended || stopped)) begin
        // Withdraw the request first and release the buffer only once the encoder has no
        // prefetch of it in flight, because a fetch outlives the request that started it.
        if (act_q[ch].discard && !enc_fetch_i[ch] && !enc_busy_i[ch]) begin
          release_d[ch].valid  = act_q[ch].locked;
          release_d[ch].sent   = 1'b0;
          release_d[ch].buffer = act_q[ch].buffer;
          act_d[ch]            = '0;
        end else begin
          act_d[ch].discard = 1'b1;
        end
      end

      // A staged frame that meets its action point has missed it, dynamic ones end with the
      // segment, and all end with the schedule
      stage_next = stage_q[ch];
      if (stage_due || (dyn_end && stage_q[ch].dynamic) || stopped) begin
        stage_next.discard = 1'b1;
      end

      // Drop a dead staged frame while the channel is still sending
      if (act_q[ch].valid && !release_d[ch].valid && stage_q[ch].valid &&
          (stage_q[ch].discard || stopped)) begin
        release_d[ch].valid  = stage_q[ch].locked;
        release_d[ch].sent   = 1'b0;
        release_d[ch].buffer = stage_q[ch].buffer;
        stage_next           = '0;
      end

      // Move the staged frame up when the channel is free
      if (!act_q[ch].valid) begin
        if (stage_q[ch].valid) begin
          act_d[ch]   = stage_next;
          stage_d[ch] = rsp_entry[ch];
        end else begin
          act_d[ch]   = rsp_entry[ch];
          stage_d[ch] = '0;
        end
      end else begin
        stage_d[ch] = stage_next;
        if (rsp_entry[ch].valid) begin
          stage_overwrite = stage_overwrite || stage_q[ch].valid;
          stage_d[ch]     = rsp_entry[ch];
        end
      end

      dyn_evt_d.muted[ch] = dyn_mute_evt[ch];
    end

    // A dynamic frame that ends clears the pending copy of its buffer on the other channel,
    // also for two clocks after, until the buffer table shows the cleared bit to new answers
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      for (int unsigned other = 0; other < NumChannels; other++) begin
        if (other != ch) begin
          if (sent_dynamic(release_d[other], act_d[ch].dynamic, act_d[ch].buffer) ||
              sent_dynamic(release_q[other], act_d[ch].dynamic, act_d[ch].buffer)) begin
            act_d[ch].pending = 1'b0;
          end
          if (sent_dynamic(release_d[other], stage_d[ch].dynamic, stage_d[ch].buffer) ||
              sent_dynamic(release_q[other], stage_d[ch].dynamic, stage_d[ch].buffer)) begin
            stage_d[ch].pending = 1'b0;
          end
        end
      end
    end
  end

  // Track the static slot in progress
  always_comb begin
    current_d = current_q;
    if (slot_over) begin
      current_d.valid = 1'b0;
    end
    if (static_slot && (tb_i.slot_start || start_now)) begin
      current_d.valid = 1'b1;
      current_d.slot  = tb_i.slot;
      current_d.cycle = tb_i.cycle;
    end
  end

  // Place the media test symbol at the symbol window's action point
  assign symbol_room_ut = mt_to_ut(cfg_i.symbol_window - {1'b0, cfg_i.action_point, 1'b0},
                                   cfg_i.rate);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      symbol_ap_mt_q <= '0;
      symbol_fits_q  <= 1'b0;
    end else begin
      symbol_ap_mt_q <= cfg_i.cycle_len - MtCycleW'(cfg_i.nit_len) -
          MtCycleW'(cfg_i.symbol_window) + MtCycleW'(cfg_i.action_point);
      symbol_fits_q <= cfg_i.symbol_window >= 8'({cfg_i.action_point, 1'b0}) &&
          symbol_room_ut >= 15'(MtsUt);
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      mts_go[ch] = tb_i.running && tb_i.mtick && tb_i.segment == SEG_SYMBOL &&
          tb_i.mt_in_cycle == symbol_ap_mt_q && symbol_fits_q && poc_i.tx_allowed &&
          mts_pending_i[ch] && !enc_busy_i[ch] && !go[ch];
    end
  end

  // Register state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned i = 0; i < TokenDepth; i++) begin
        token_q[i] <= '0;
      end
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        act_q[ch]      <= '0;
        stage_q[ch]    <= '0;
        release_q[ch]  <= '0;
        takeover_q[ch] <= '1;
      end
      current_q   <= '0;
      running_q   <= 1'b0;
      lock_late_q <= 1'b0;
      own_q       <= '0;
      sync_started_q <= 1'b0;
      quiet_q     <= '0;
      dyn_evt_q   <= '0;
    end else begin
      token_q     <= token_d;
      act_q       <= act_d;
      stage_q     <= stage_d;
      release_q   <= release_d;
      takeover_q  <= takeover_d;
      current_q   <= current_d;
      running_q   <= tb_i.running;
      lock_late_q <= lock_late_d;
      own_q       <= own_d;
      sync_started_q <= sync_started_d;
      quiet_q     <= quiet_d;
      dyn_evt_q   <= dyn_evt_d;
    end
  end

  // Drive outputs
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      tx_req_o[ch].valid             = act_q[ch].valid && !act_q[ch].discard;
      tx_req_o[ch].header            = act_q[ch].header;
      tx_req_o[ch].header.membership = mem_flag_i && !act_q[ch].dynamic;
      tx_req_o[ch].buffer            = act_q[ch].buffer;
      tx_req_o[ch].dynamic           = act_q[ch].dynamic;
      tx_release_o[ch]               = release_q[ch];
      dyn_slot_o[ch]                 = dyn_slot[ch];
    end
  end

  assign tx_go_o       = go;
  assign own_tx_o      = own_q;
  assign sync_started_o = sync_started_q;
  assign lock_late_o   = lock_late_q;
  assign cas_go_o      = (poc_i.cas_req ? cfg_i.channels : 2'b00) | mts_go;
  assign wus_go_o      = poc_i.wus_req ? cfg_i.channels : 2'b00;
  assign mts_sent_o    = mts_go;
  assign minislot_ap_o = minislot_ap;
  assign minislot_off_o = minislot_off;
  assign dyn_evt_o     = dyn_evt_q;

`ifndef STG_NO_ASSERT
  // Check handshakes and buffer ownership
  logic rsp_expected;
  assign rsp_expected = token_q[0].valid && token_q[0].sent &&
      token_q[0].slot_id == match_rsp_i.slot_id && token_q[0].cycle == match_rsp_i.cycle;
  `STG_ASSERT(MatchReqHeld, match_req_o.valid && !match_ready_i |=> $stable(match_req_o))
  `STG_ASSERT(MatchRspExpected, match_rsp_i.valid |-> rsp_expected)
  `STG_ASSERT(TokenQueueRoom, !token_overflow)
  `STG_ASSERT(StageFree, !stage_overwrite)
  `STG_ASSERT(GoPreparedA, tx_go_o[ChA] |-> tx_req_o[ChA].valid && tb_i.utick)
  `STG_ASSERT(GoPreparedB, tx_go_o[ChB] |-> tx_req_o[ChB].valid && tb_i.utick)
  `STG_ASSERT(DynamicFrameSent, tx_go_o[ChA] && act_q[ChA].dynamic |-> act_q[ChA].pending)
  `STG_ASSERT(SyncAtKeyAction,
              sync_started_d |-> tb_i.action_point && tb_i.slot == cfg_i.key_slot)
  `STG_ASSERT(ShadowAfterDelay, tx_go_o[ChB] && act_q[ChB].shadow |-> act_q[ChB].armed)
  `STG_ASSERT(ArmedStaticA, act_q[ChA].armed |-> !act_q[ChA].dynamic)
  `STG_ASSERT(ArmedStaticB, act_q[ChB].armed |-> !act_q[ChB].dynamic)
  `STG_ASSERT(TakeoverInSlotA, tx_go_o[ChA] && act_q[ChA].armed |-> tb_i.running && !slot_over)
  `STG_ASSERT(TakeoverInSlotB, tx_go_o[ChB] && act_q[ChB].armed |-> tb_i.running && !slot_over)
  `STG_ASSERT(SentReleaseNoFetchA,
              release_d[ChA].valid && release_d[ChA].sent |-> !enc_fetch_i[ChA])
  `STG_ASSERT(SentReleaseNoFetchB,
              release_d[ChB].valid && release_d[ChB].sent |-> !enc_fetch_i[ChB])

  // Count the locks held per channel to check one release per locked buffer
  logic [1:0] locks_q[NumChannels];
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        locks_q[ch] <= '0;
      end
    end else begin
      locks_q[ChA] <= locks_q[ChA] + 2'(match_rsp_i.valid && match_rsp_i.tx_a.hit) -
          2'(tx_release_o[ChA].valid);
      locks_q[ChB] <= locks_q[ChB] + 2'(match_rsp_i.valid && match_rsp_i.tx_b.hit) -
          2'(tx_release_o[ChB].valid);
    end
  end
  `STG_ASSERT(ReleaseOnceA, tx_release_o[ChA].valid |-> locks_q[ChA] != '0)
  `STG_ASSERT(ReleaseOnceB, tx_release_o[ChB].valid |-> locks_q[ChB] != '0)
  `STG_ASSERT(LocksBoundedA, locks_q[ChA] != 2'd3)
  `STG_ASSERT(LocksBoundedB, locks_q[ChB] != 2'd3)
`endif

endmodule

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
    input  logic            [1:0] enc_busy_i,
    input  logic            [1:0] enc_done_i,
    output logic            [1:0] own_tx_o,
    output logic                  lock_late_o
);

  `include "stg_assert.svh"

  localparam int unsigned TokenDepth = 2;

  // Requested slot, from look-ahead to match response
  typedef struct packed {
    logic              valid;
    logic              sent;
    logic              late;
    logic [SlotW-1:0]  slot_id;
    logic [CycleW-1:0] cycle;
  } token_t;

  // Prepared frame of one channel
  typedef struct packed {
    logic            valid;
    logic            locked;
    logic            discard;
    logic            started;
    stg_header_t     header;
    logic [BufW-1:0] buffer;
  } entry_t;

  // Static slot in progress
  typedef struct packed {
    logic                   valid;
    logic [StaticSlotW-1:0] slot;
    logic [CycleW-1:0]      cycle;
  } position_t;

  token_t                                   token_q         [ TokenDepth];
  token_t                                   token_d         [ TokenDepth];
  entry_t                                   act_q           [NumChannels];
  entry_t                                   act_d           [NumChannels];
  entry_t                                   stage_q         [NumChannels];
  entry_t                                   stage_d         [NumChannels];
  entry_t                                   rsp_entry       [NumChannels];
  position_t                                current_q;
  position_t                                current_d;
  logic                                     running_q;
  logic                                     lock_late_d;
  logic                                     lock_late_q;
  logic            [                   1:0] own_d;
  logic            [                   1:0] own_q;
  logic            [                   1:0] go;
  stg_tx_release_t                          release_d       [NumChannels];
  stg_tx_release_t                          release_q       [NumChannels];

  logic                                     start_now;
  logic                                     stopped;
  logic                                     static_slot;
  logic                                     slot_over;
  logic                                     push_current;
  logic                                     push_next;
  token_t                                   current_token;
  token_t                                   next_token;
  logic                                     request_found;
  logic            [$clog2(TokenDepth)-1:0] request_index;
  logic                                     rsp_late;
  logic                                     token_overflow;
  logic                                     stage_overwrite;
  logic            [        TokenDepth-1:0] ap_hit;

  // Decode schedule events
  assign start_now = tb_i.running && !running_q;
  assign stopped = !tb_i.running;
  assign static_slot = tb_i.running && tb_i.segment == SEG_STATIC && tb_i.slot != '0;
  assign slot_over = current_q.valid && (tb_i.slot_end || tb_i.static_end || stopped);

  // Request the current slot when the schedule starts ahead of its action point
  assign push_current = start_now && static_slot && tb_i.mt_in_slot < SlotLenW'(cfg_i.action_point);
  always_comb begin
    current_token         = '0;
    current_token.valid   = 1'b1;
    current_token.slot_id = SlotW'(tb_i.slot);
    current_token.cycle   = tb_i.cycle;
  end

  // Look one slot ahead, or to slot 1 of the next cycle from the NIT. A schedule that starts
  // inside a static slot has had no slot start there, so its first clock counts as one.
  always_comb begin
    next_token       = '0;
    next_token.valid = 1'b1;
    push_next        = 1'b0;
    if (static_slot && (tb_i.slot_start || start_now) && tb_i.slot < cfg_i.static_slots) begin
      push_next          = 1'b1;
      next_token.slot_id = SlotW'(tb_i.slot) + SlotW'(1);
      next_token.cycle   = tb_i.cycle;
    end else if (tb_i.running && tb_i.nit_start) begin
      push_next          = 1'b1;
      next_token.slot_id = SlotW'(1);
      next_token.cycle   = tb_i.cycle + CycleW'(1);
    end
  end

  // Present the oldest token not yet sent
  always_comb begin
    request_found = 1'b0;
    request_index = '0;
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      if (!request_found && token_q[i].valid && !token_q[i].sent) begin
        request_found = 1'b1;
        request_index = i[$clog2(TokenDepth)-1:0];
      end
    end
  end

  always_comb begin
    match_req_o         = '0;
    match_req_o.valid   = request_found;
    match_req_o.slot_id = token_q[request_index].slot_id;
    match_req_o.cycle   = token_q[request_index].cycle;
  end

  // Find tokens whose action point is now
  always_comb begin
    for (int unsigned i = 0; i < TokenDepth; i++) begin
      ap_hit[i] = token_q[i].valid && tb_i.running && tb_i.action_point &&
          token_q[i].slot_id == SlotW'(tb_i.slot) && token_q[i].cycle == tb_i.cycle;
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
      if (ap_hit[i] || stopped) begin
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
    if (push_current) begin
      if (count < TokenDepth) begin
        token_d[count] = current_token;
        count = count + 1;
      end else begin
        token_overflow = 1'b1;
      end
    end
    if (push_next) begin
      if (count < TokenDepth) begin
        token_d[count] = next_token;
      end else begin
        token_overflow = 1'b1;
      end
    end
  end

  // Build the prepared frame of each channel from the match response
  always_comb begin
    stg_tx_desc_t desc;
    logic         key;
    logic         key_null;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      desc = (ch == ChA) ? match_rsp_i.tx_a : match_rsp_i.tx_b;
      key = match_rsp_i.slot_id == SlotW'(cfg_i.key_slot);
      key_null = !desc.hit && key && (poc_i.tx_startup || poc_i.tx_sync) && cfg_i.channels[ch];

      rsp_entry[ch] = '0;
      rsp_entry[ch].valid = match_rsp_i.valid && (desc.hit || (key_null && !rsp_late));
      rsp_entry[ch].locked = desc.hit;
      rsp_entry[ch].discard = rsp_late;
      rsp_entry[ch].header.sync = key && (poc_i.tx_sync || poc_i.tx_startup);
      rsp_entry[ch].header.startup = key && poc_i.tx_startup;
      rsp_entry[ch].header.null_frame = !desc.hit || !desc.pending;
      rsp_entry[ch].header.membership = mem_flag_i;
      rsp_entry[ch].header.slot_id = match_rsp_i.slot_id;
      rsp_entry[ch].header.cycle = match_rsp_i.cycle;
      rsp_entry[ch].header.length = desc.hit ? desc.length : '0;
      rsp_entry[ch].header.node_id = cfg_i.node_id;
      rsp_entry[ch].buffer = desc.hit ? desc.buffer : '0;
    end
  end

  // Send, release and advance the prepared frames of each channel
  always_comb begin
    logic   permit;
    logic   act_due;
    logic   act_ended;
    logic   stage_due;
    entry_t stage_next;

    permit          = poc_i.tx_allowed ||
        (tb_i.slot == cfg_i.key_slot && (poc_i.tx_startup || poc_i.tx_sync));
    stage_overwrite = 1'b0;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      act_d[ch] = act_q[ch];
      stage_d[ch] = stage_q[ch];
      release_d[ch] = '0;
      own_d[ch] = own_q[ch] && !slot_over;

      act_due   = act_q[ch].valid && !act_q[ch].discard && !act_q[ch].started &&
          tb_i.running && tb_i.action_point &&
          act_q[ch].header.slot_id == SlotW'(tb_i.slot) && act_q[ch].header.cycle == tb_i.cycle;
      act_ended = slot_over && act_q[ch].header.slot_id == SlotW'(current_q.slot) &&
          act_q[ch].header.cycle == current_q.cycle;
      stage_due = stage_q[ch].valid && tb_i.running && tb_i.action_point &&
          stage_q[ch].header.slot_id == SlotW'(tb_i.slot) && stage_q[ch].header.cycle == tb_i.cycle;

      // Start the frame on the action point
      go[ch] = act_due && permit && !enc_busy_i[ch];
      if (go[ch]) begin
        act_d[ch].started = 1'b1;
        own_d[ch]         = 1'b1;
      end

      // Release at encoder done, or once the frame can no longer start
      if (act_q[ch].valid && act_q[ch].started && enc_done_i[ch]) begin
        release_d[ch].valid  = act_q[ch].locked;
        release_d[ch].sent   = 1'b1;
        release_d[ch].buffer = act_q[ch].buffer;
        act_d[ch]            = '0;
      end else if (act_q[ch].valid && !act_q[ch].started &&
                   (act_q[ch].discard || act_ended || stopped)) begin
        release_d[ch].valid  = act_q[ch].locked;
        release_d[ch].sent   = 1'b0;
        release_d[ch].buffer = act_q[ch].buffer;
        act_d[ch]            = '0;
      end

      // A staged frame that meets its action point has missed it
      stage_next = stage_q[ch];
      if (stage_due) begin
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

  // Register state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned i = 0; i < TokenDepth; i++) begin
        token_q[i] <= '0;
      end
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        act_q[ch]     <= '0;
        stage_q[ch]   <= '0;
        release_q[ch] <= '0;
      end
      current_q   <= '0;
      running_q   <= 1'b0;
      lock_late_q <= 1'b0;
      own_q       <= '0;
    end else begin
      token_q     <= token_d;
      act_q       <= act_d;
      stage_q     <= stage_d;
      release_q   <= release_d;
      current_q   <= current_d;
      running_q   <= tb_i.running;
      lock_late_q <= lock_late_d;
      own_q       <= own_d;
    end
  end

  // Drive outputs
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      tx_req_o[ch].valid  = act_q[ch].valid && !act_q[ch].discard;
      tx_req_o[ch].header = act_q[ch].header;
      tx_req_o[ch].buffer = act_q[ch].buffer;
      tx_release_o[ch]    = release_q[ch];
    end
  end

  assign tx_go_o     = go;
  assign own_tx_o    = own_q;
  assign lock_late_o = lock_late_q;
  assign cas_go_o    = poc_i.cas_req ? cfg_i.channels : 2'b00;
  assign wus_go_o    = poc_i.wus_req ? cfg_i.channels : 2'b00;

`ifndef STG_NO_ASSERT
  // Check handshakes and buffer ownership
  logic rsp_expected;
  assign rsp_expected = token_q[0].valid && token_q[0].sent &&
      token_q[0].slot_id == match_rsp_i.slot_id && token_q[0].cycle == match_rsp_i.cycle;
  `STG_ASSERT(MatchReqHeld, match_req_o.valid && !match_ready_i |=> $stable(match_req_o))
  `STG_ASSERT(MatchRspExpected, match_rsp_i.valid |-> rsp_expected)
  `STG_ASSERT(TokenQueueRoom, !token_overflow)
  `STG_ASSERT(StageFree, !stage_overwrite)
  `STG_ASSERT(GoPreparedA, tx_go_o[ChA] |-> tx_req_o[ChA].valid && tb_i.action_point)
  `STG_ASSERT(GoPreparedB, tx_go_o[ChB] |-> tx_req_o[ChB].valid && tb_i.action_point)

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

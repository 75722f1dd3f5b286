// Buffer locks

module stg_msg_locks
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_n_i,
    input  stg_buf_sel_t    match_req_i     [NumChannels],
    output logic            match_gnt_o,
    input  stg_buf_sel_t    match_drop_i    [NumChannels],
    input  stg_tx_release_t tx_release_i    [NumChannels],
    output stg_buf_sel_t    tx_sent_o       [NumChannels],
    output logic            tx_dynamic_o    [NumChannels],
    output stg_buf_sel_t    tx_held_o       [NumChannels][2],
    input  logic            host_hold_i,
    input  stg_buf_sel_t    host_req_i,
    output logic            host_gnt_o,
    input  logic            host_release_i,
    input  stg_buf_sel_t    commit_req_i,
    output logic            commit_gnt_o,
    input  logic            commit_release_i
);

  `include "stg_assert.svh"

  stg_buf_sel_t tx_q       [NumChannels] [2];
  stg_buf_sel_t tx_d       [NumChannels] [2];
  stg_buf_sel_t host_q;
  stg_buf_sel_t commit_q;
  logic         release_hit[NumChannels];

  // Report whether a buffer is held by the host or the commit, or by a transmitter
  function automatic logic held_by_writer(input logic [BufW-1:0] buffer);
    return (host_q.valid && host_q.buffer == buffer) ||
           (commit_q.valid && commit_q.buffer == buffer);
  endfunction

  function automatic logic held_by_transmit(input logic [BufW-1:0] buffer);
    logic held;
    held = 1'b0;
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int i = 0; i < 2; i++) begin
        held |= tx_q[ch][i].valid && tx_q[ch][i].buffer == buffer;
      end
    end
    return held;
  endfunction

  function automatic logic match_names(input logic [BufW-1:0] buffer);
    logic names;
    names = 1'b0;
    for (int ch = 0; ch < NumChannels; ch++) begin
      names |= match_req_i[ch].valid && match_req_i[ch].buffer == buffer;
    end
    return names;
  endfunction

  // Grant the transmitters first, then the host, then the commit
  always_comb begin
    match_gnt_o = 1'b0;
    if (match_req_i[ChA].valid || match_req_i[ChB].valid) begin
      match_gnt_o = 1'b1;
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (match_req_i[ch].valid && held_by_writer(match_req_i[ch].buffer)) begin
          match_gnt_o = 1'b0;
        end
      end
    end
    // Hold new host locks back while a match waits, so one host transfer at most delays it
    host_gnt_o = host_req_i.valid && !host_hold_i && !host_q.valid &&
        !held_by_writer(host_req_i.buffer) &&
        !held_by_transmit(host_req_i.buffer) && !(match_gnt_o && match_names(host_req_i.buffer));
    commit_gnt_o = commit_req_i.valid && !commit_q.valid && !held_by_writer(commit_req_i.buffer) &&
        !held_by_transmit(commit_req_i.buffer) && !(match_gnt_o && match_names(commit_req_i.buffer))
        && !(host_gnt_o && host_req_i.buffer == commit_req_i.buffer);
  end

  // Release the oldest matching transmit entry, then queue a new grant
  always_comb begin
    tx_d = tx_q;
    for (int ch = 0; ch < NumChannels; ch++) begin
      release_hit[ch] = 1'b0;
      tx_sent_o[ch]   = '0;
      if (tx_release_i[ch].valid) begin
        if (tx_q[ch][0].valid && tx_q[ch][0].buffer == tx_release_i[ch].buffer) begin
          release_hit[ch] = 1'b1;
          tx_d[ch][0]     = tx_q[ch][1];
          tx_d[ch][1]     = '0;
        end else if (tx_q[ch][1].valid && tx_q[ch][1].buffer == tx_release_i[ch].buffer) begin
          release_hit[ch] = 1'b1;
          tx_d[ch][1]     = '0;
        end
      end

      // Drop the newest lock of a channel that the match answered with no buffer
      if (match_drop_i[ch].valid) begin
        if (tx_d[ch][1].valid) begin
          tx_d[ch][1] = '0;
        end else begin
          tx_d[ch][0] = '0;
        end
      end

      tx_sent_o[ch].valid  = release_hit[ch] && tx_release_i[ch].sent;
      tx_sent_o[ch].buffer = tx_release_i[ch].buffer;
      tx_dynamic_o[ch]     = tx_release_i[ch].dynamic;
      if (match_gnt_o && match_req_i[ch].valid) begin
        if (!tx_d[ch][0].valid) begin
          tx_d[ch][0] = match_req_i[ch];
        end else begin
          tx_d[ch][1] = match_req_i[ch];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        tx_q[ch][0] <= '0;
        tx_q[ch][1] <= '0;
      end
      host_q   <= '0;
      commit_q <= '0;
    end else begin
      tx_q <= tx_d;
      if (host_gnt_o) begin
        host_q <= host_req_i;
      end else if (host_release_i) begin
        host_q <= '0;
      end
      if (commit_gnt_o) begin
        commit_q <= commit_req_i;
      end else if (commit_release_i) begin
        commit_q <= '0;
      end
    end
  end

  assign tx_held_o = tx_q;

  // Check exclusive ownership
  `STG_ASSERT(host_commit_exclusive,
              !(host_q.valid && commit_q.valid && host_q.buffer == commit_q.buffer))
  `STG_ASSERT(host_transmit_exclusive, !(host_q.valid && held_by_transmit(host_q.buffer)))
  `STG_ASSERT(commit_transmit_exclusive, !(commit_q.valid && held_by_transmit(commit_q.buffer)))

  // Every transmit lock must be released before a third one is taken on its channel
  `STG_ASSERT(transmit_a_released,
              !(match_gnt_o && match_req_i[ChA].valid && tx_q[ChA][1].valid && !release_hit[ChA]))
  `STG_ASSERT(transmit_b_released,
              !(match_gnt_o && match_req_i[ChB].valid && tx_q[ChB][1].valid && !release_hit[ChB]))

  // Release only what is held, the host never withdraws a lock request
  `STG_ASSERT(transmit_a_release_held, !tx_release_i[ChA].valid || release_hit[ChA])
  `STG_ASSERT(transmit_b_release_held, !tx_release_i[ChB].valid || release_hit[ChB])
  `STG_ASSERT(host_release_held, !(host_release_i && !host_q.valid))
  `STG_ASSERT(commit_release_held, !(commit_release_i && !commit_q.valid))
  `STG_ASSERT(drop_a_held,
              !match_drop_i[ChA].valid || (tx_q[ChA][1].valid ?
                  tx_q[ChA][1].buffer == match_drop_i[ChA].buffer :
                  tx_q[ChA][0].valid && tx_q[ChA][0].buffer == match_drop_i[ChA].buffer))
  `STG_ASSERT(drop_b_held,
              !match_drop_i[ChB].valid || (tx_q[ChB][1].valid ?
                  tx_q[ChB][1].buffer == match_drop_i[ChB].buffer :
                  tx_q[ChB][0].valid && tx_q[ChB][0].buffer == match_drop_i[ChB].buffer))
  `STG_ASSERT(drop_not_granted, !(match_gnt_o && (match_drop_i[ChA].valid || match_drop_i[ChB].valid)))
  `STG_ASSERT(host_request_stable, host_req_i.valid && !host_gnt_o |=> host_req_i.valid)

endmodule

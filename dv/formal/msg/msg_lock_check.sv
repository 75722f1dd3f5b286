// Message buffer lock exclusion check

module msg_lock_check
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input logic            clk_i,
    input stg_buf_sel_t    match_req_i   [NumChannels],
    input stg_buf_sel_t    match_drop_i  [NumChannels],
    input stg_tx_release_t tx_release_i  [NumChannels],
    input logic            host_hold_i,
    input stg_buf_sel_t    host_req_i,
    input logic            host_release_i,
    input stg_buf_sel_t    commit_req_i,
    input logic            commit_release_i
);

  // Hold reset for the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Locks with the host, protocol and commit sides free
  logic match_gnt;
  stg_buf_sel_t tx_sent[NumChannels];
  logic tx_dynamic[NumChannels];
  stg_buf_sel_t tx_held[NumChannels][2];
  logic host_gnt;
  logic commit_gnt;

  stg_msg_locks u_locks (
      .clk_i           (clk_i),
      .rst_n_i         (started_q),
      .match_req_i     (match_req_i),
      .match_gnt_o     (match_gnt),
      .match_drop_i    (match_drop_i),
      .tx_release_i    (tx_release_i),
      .tx_sent_o       (tx_sent),
      .tx_dynamic_o    (tx_dynamic),
      .tx_held_o       (tx_held),
      .host_hold_i     (host_hold_i),
      .host_req_i      (host_req_i),
      .host_gnt_o      (host_gnt),
      .host_release_i  (host_release_i),
      .commit_req_i    (commit_req_i),
      .commit_gnt_o    (commit_gnt),
      .commit_release_i(commit_release_i)
  );

  // Own record of the locks each transaction holds, from the grants and releases
  stg_buf_sel_t host_q;
  stg_buf_sel_t commit_q;
  stg_buf_sel_t tx_q[NumChannels][2];
  logic [NumChannels-1:0] tx_release_hit;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      tx_release_hit[ch] = tx_release_i[ch].valid &&
          ((tx_q[ch][0].valid && tx_q[ch][0].buffer == tx_release_i[ch].buffer) ||
           (tx_q[ch][1].valid && tx_q[ch][1].buffer == tx_release_i[ch].buffer));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      host_q <= '0;
      commit_q <= '0;
      for (int ch = 0; ch < NumChannels; ch++) begin
        tx_q[ch][0] <= '0;
        tx_q[ch][1] <= '0;
      end
    end else begin
      if (host_gnt) host_q <= host_req_i;
      else if (host_release_i) host_q <= '0;
      if (commit_gnt) commit_q <= commit_req_i;
      else if (commit_release_i) commit_q <= '0;
      for (int ch = 0; ch < NumChannels; ch++) begin
        stg_buf_sel_t held[2];
        held = tx_q[ch];
        if (tx_release_i[ch].valid) begin
          // Keep the older lock first, so that the newest is known for a drop
          if (held[0].valid && held[0].buffer == tx_release_i[ch].buffer) begin
            held[0] = held[1];
            held[1] = '0;
          end else if (held[1].valid && held[1].buffer == tx_release_i[ch].buffer) begin
            held[1] = '0;
          end
        end
        if (match_drop_i[ch].valid) begin
          if (held[1].valid && held[1].buffer == match_drop_i[ch].buffer) held[1] = '0;
          else if (held[0].valid && held[0].buffer == match_drop_i[ch].buffer) held[0] = '0;
        end
        if (match_gnt && match_req_i[ch].valid) begin
          if (!held[0].valid) held[0] = match_req_i[ch];
          else held[1] = match_req_i[ch];
        end
        tx_q[ch] <= held;
      end
    end
  end

  // Requests as the message handler makes them: a request is held until granted, only a held
  // lock is released, and a channel holds at most two transmit locks
  logic host_wait_q = 1'b0;
  logic commit_wait_q = 1'b0;
  stg_buf_sel_t host_req_q;
  stg_buf_sel_t commit_req_q;

  always_ff @(posedge clk_i) begin
    host_wait_q <= started_q && host_req_i.valid && !host_gnt;
    commit_wait_q <= started_q && commit_req_i.valid && !commit_gnt;
    host_req_q <= host_req_i;
    commit_req_q <= commit_req_i;
  end

  // Narrow the buffers to four, which still lets every pair of transactions meet on one
  localparam int unsigned BufferBits = 2;

  always_comb begin
    assume (host_req_i.buffer < BufW'(2 ** BufferBits));
    assume (commit_req_i.buffer < BufW'(2 ** BufferBits));
    for (int ch = 0; ch < NumChannels; ch++) begin
      assume (match_req_i[ch].buffer < BufW'(2 ** BufferBits));
      assume (tx_release_i[ch].buffer < BufW'(2 ** BufferBits));
    end
  end

  always_comb begin
    if (host_wait_q) assume (host_req_i == host_req_q);
    if (commit_wait_q) assume (commit_req_i == commit_req_q);
    if (host_req_i.valid) assume (!host_q.valid);
    if (commit_req_i.valid) assume (!commit_q.valid);
    if (!host_q.valid) assume (!host_release_i);
    if (!commit_q.valid) assume (!commit_release_i);
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (tx_release_i[ch].valid) assume (tx_release_hit[ch]);
      if (match_req_i[ch].valid && tx_q[ch][1].valid) assume (tx_release_hit[ch]);
      // A drop gives back the newest lock of its channel after a bad header read, never in the
      // clock of a grant and never together with a release of that buffer
      assume (match_drop_i[ch].buffer < BufW'(2 ** BufferBits));
      if (match_drop_i[ch].valid) begin
        assume (tx_q[ch][1].valid ? tx_q[ch][1].buffer == match_drop_i[ch].buffer :
                tx_q[ch][0].valid && tx_q[ch][0].buffer == match_drop_i[ch].buffer);
        assume (!match_gnt);
        assume (!(tx_release_i[ch].valid && tx_release_i[ch].buffer == match_drop_i[ch].buffer));
      end
    end
  end

  // No buffer is held by two of the host, the commit and a transmitter at once
  logic host_commit_apart;
  logic [NumChannels-1:0] host_transmit_apart;
  logic [NumChannels-1:0] commit_transmit_apart;

  assign host_commit_apart = !(host_q.valid && commit_q.valid && host_q.buffer == commit_q.buffer);

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      host_transmit_apart[ch] = 1'b1;
      commit_transmit_apart[ch] = 1'b1;
      for (int i = 0; i < 2; i++) begin
        if (tx_q[ch][i].valid && host_q.valid && tx_q[ch][i].buffer == host_q.buffer) begin
          host_transmit_apart[ch] = 1'b0;
        end
        if (tx_q[ch][i].valid && commit_q.valid && tx_q[ch][i].buffer == commit_q.buffer) begin
          commit_transmit_apart[ch] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assert (host_commit_apart);
      assert (&host_transmit_apart);
      assert (&commit_transmit_apart);
    end
  end

endmodule

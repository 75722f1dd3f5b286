// Transmit match, lock and header read

module stg_msg_match
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  stg_match_req_t               match_req_i,
    output logic                         match_ready_o,
    output stg_match_rsp_t               match_rsp_o,
    output logic                         hold_o,
    input  stg_buf_entry_t               entries_i      [    Buffers],
    input  logic           [Buffers-1:0] pending_i,
    input  logic                         table_wr_i,
    output stg_buf_sel_t                 lock_req_o     [NumChannels],
    input  logic                         lock_gnt_i,
    output stg_buf_sel_t                 lock_drop_o    [NumChannels],
    output stg_ram_req_t                 ram_req_o,
    input  logic                         ram_gnt_i,
    // Only the length and the uncorrectable flag of word 1 are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_ram_rsp_t                 ram_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         ram_rsp_valid_i
);

  `include "stg_assert.svh"

  function automatic logic [Buffers-1:0] transmit_hits(
      input stg_buf_entry_t entries[Buffers], input logic [SlotW-1:0] slot_id,
      input logic [CycleW-1:0] cycle, input logic skip, input int channel);
    for (int i = 0; i < Buffers; i++) begin
      transmit_hits[i] = entries[i].enable && entries[i].transmit &&
          entries[i].slot_id == slot_id &&
          cycle_match(entries[i].cycle_base, entries[i].repetition, cycle) &&
          (channel == ChA ? entries[i].channel_a : entries[i].channel_b) && !skip;
    end
  endfunction

  // Longest answer in clk_i cycles, counted from the first clock a request is presented
  localparam int unsigned LatencyBound = 128;
  localparam int unsigned AgeW = 8;

  typedef enum logic [2:0] {
    MATCH_IDLE,
    MATCH_COMPARE,
    MATCH_ENCODE,
    MATCH_LOCK,
    MATCH_READ,
    MATCH_WAIT,
    MATCH_CAPTURE,
    MATCH_RESPOND
  } match_state_e;

  match_state_e               state_q;
  match_state_e               state_d;
  logic         [  SlotW-1:0] slot_id_q;
  logic         [ CycleW-1:0] cycle_q;
  logic         [        1:0] skip_q;
  logic         [Buffers-1:0] hits_q         [NumChannels];
  logic                       encode_start;
  logic                       encode_valid   [NumChannels];
  logic                       encode_found   [NumChannels];
  logic         [   BufW-1:0] encode_index   [NumChannels];
  stg_tx_desc_t               desc_q         [NumChannels];
  logic                       changed_q;
  logic                       read_channel_q;
  logic                       active_q;
  logic                       shared;
  logic         [LengthW-1:0] length;

  // Compare every entry with the requested slot and cycle
  // The compare runs inside the register branch of the compare state, the one clock whose result
  // the encoders take, so that a simulator evaluates it only then. The hit vectors are built
  // whole and registered whole, because bitwise nonblocking writes into an array of vectors make
  // a slow simulation model.
  always_ff @(posedge clk_i) begin
    if (state_q == MATCH_COMPARE) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        hits_q[ch] <= transmit_hits(entries_i, slot_id_q, cycle_q, skip_q[ch], ch);
      end
    end
  end

  // Start the encoders once the compare result is registered
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      encode_start <= 1'b0;
    end else begin
      encode_start <= state_q == MATCH_COMPARE;
    end
  end

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_encoder
    stg_msg_prio_enc #(
        .Width (Buffers),
        .GroupW(8),
        .IndexW(BufW)
    ) u_encoder (
        .clk_i   (clk_i),
        .rst_n_i (rst_n_i),
        .valid_i (encode_start),
        .enable_i(state_q == MATCH_ENCODE),
        .vector_i(hits_q[ch]),
        .valid_o (encode_valid[ch]),
        .found_o (encode_found[ch]),
        .index_o (encode_index[ch])
    );

    assign lock_req_o[ch].valid  = state_q == MATCH_LOCK && !changed_q && !table_wr_i &&
                                   desc_q[ch].hit;
    assign lock_req_o[ch].buffer = desc_q[ch].buffer;
  end

  // Step through compare, lock and header read
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MATCH_IDLE: begin
        if (match_req_i.valid && active_q) begin
          state_d = MATCH_COMPARE;
        end
      end
      MATCH_COMPARE: begin
        state_d = MATCH_ENCODE;
      end
      MATCH_ENCODE: begin
        if (encode_valid[ChA]) begin
          state_d = (encode_found[ChA] || encode_found[ChB]) ? MATCH_LOCK : MATCH_RESPOND;
        end
      end
      MATCH_LOCK: begin
        if (changed_q || table_wr_i) begin
          state_d = MATCH_COMPARE;
        end else if (lock_gnt_i) begin
          state_d = MATCH_READ;
        end
      end
      MATCH_READ: begin
        if (ram_gnt_i) begin
          state_d = MATCH_WAIT;
        end
      end
      MATCH_WAIT: begin
        state_d = MATCH_CAPTURE;
      end
      MATCH_CAPTURE: begin
        if (!read_channel_q && desc_q[ChB].hit && !shared) begin
          state_d = MATCH_READ;
        end else begin
          state_d = MATCH_RESPOND;
        end
      end
      default: begin
        state_d = MATCH_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= MATCH_IDLE;
      slot_id_q      <= '0;
      cycle_q        <= '0;
      skip_q         <= '0;
      desc_q[ChA]    <= '0;
      desc_q[ChB]    <= '0;
      changed_q      <= 1'b0;
      read_channel_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (match_ready_o && match_req_i.valid) begin
        slot_id_q <= match_req_i.slot_id;
        cycle_q   <= match_req_i.cycle;
        skip_q    <= match_req_i.skip;
      end

      // Restart the compare when the table changes before the locks are taken
      if (state_q == MATCH_IDLE || state_d == MATCH_COMPARE) begin
        changed_q <= 1'b0;
      end else if (table_wr_i) begin
        changed_q <= 1'b1;
      end

      if (state_q == MATCH_ENCODE && encode_valid[ChA]) begin
        for (int ch = 0; ch < NumChannels; ch++) begin
          desc_q[ch].hit     <= encode_found[ch];
          desc_q[ch].buffer  <= encode_index[ch];
          desc_q[ch].pending <= 1'b0;
          desc_q[ch].length  <= '0;
          desc_q[ch].shadow  <= entries_i[encode_index[ch]].shadow;
        end
        read_channel_q <= encode_found[ChA] ? 1'b0 : 1'b1;
      end

      // Lengths come from word 1, read under the lock
      // An uncorrectable word 1 answers its channels as if no buffer matched.
      if (state_q == MATCH_CAPTURE) begin
        desc_q[read_channel_q].length <= length;
        if (shared) begin
          desc_q[ChB].length <= length;
        end
        if (ram_rsp_i.uncorrectable) begin
          desc_q[read_channel_q].hit <= 1'b0;
          if (shared) begin
            desc_q[ChB].hit <= 1'b0;
          end
        end
        read_channel_q <= 1'b1;
      end
    end
  end

  assign length = ram_rsp_i.data[LengthW-1:0];
  assign shared = !read_channel_q && desc_q[ChB].hit && desc_q[ChB].buffer == desc_q[ChA].buffer;

  // Release the locks of the channels answered with no match
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_drop
    assign lock_drop_o[ch].valid = state_q == MATCH_CAPTURE && ram_rsp_i.uncorrectable &&
                                   (read_channel_q == 1'(ch) || (ch == ChB && shared));
    assign lock_drop_o[ch].buffer = desc_q[ch].buffer;
  end

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.req   = state_q == MATCH_READ;
    ram_req_o.write = 1'b0;
    ram_req_o.addr  = header_addr(desc_q[read_channel_q].buffer, 2'(HdrPtr));
  end

  // Take no request while in reset
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign match_ready_o = active_q && state_q == MATCH_IDLE;

  // Hold host locks back until this request and any queued one hold theirs
  assign hold_o = match_req_i.valid || state_q inside {MATCH_COMPARE, MATCH_ENCODE, MATCH_LOCK};

  // Answer with the pending flags sampled under the lock
  always_comb begin
    match_rsp_o              = '0;
    match_rsp_o.valid        = state_q == MATCH_RESPOND;
    match_rsp_o.slot_id      = slot_id_q;
    match_rsp_o.cycle        = cycle_q;
    match_rsp_o.tx_a         = desc_q[ChA];
    match_rsp_o.tx_b         = desc_q[ChB];
    match_rsp_o.tx_a.pending = desc_q[ChA].hit && pending_i[desc_q[ChA].buffer];
    match_rsp_o.tx_b.pending = desc_q[ChB].hit && pending_i[desc_q[ChB].buffer];
  end

  `STG_ASSERT(match_request_held, match_req_i.valid && !match_ready_o |=> match_req_i.valid)

  // Measure each answer against the look-ahead latency bound
  logic [AgeW-1:0] wait_age_q;
  logic [AgeW-1:0] run_age_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wait_age_q <= '0;
      run_age_q  <= '0;
    end else begin
      if (match_req_i.valid && match_ready_o) begin
        wait_age_q <= '0;
        run_age_q  <= wait_age_q + 1'b1;
      end else begin
        if (match_req_i.valid && wait_age_q != '1) begin
          wait_age_q <= wait_age_q + 1'b1;
        end
        if (state_q != MATCH_IDLE && run_age_q != '1) begin
          run_age_q <= run_age_q + 1'b1;
        end
      end
    end
  end

  `STG_ASSERT(match_latency_bound, match_rsp_o.valid |-> run_age_q <= AgeW'(LatencyBound))
  `STG_ASSERT(encoders_aligned, encode_valid[ChA] == encode_valid[ChB])
  `STG_ASSERT(header_answered, ram_rsp_valid_i == (state_q == MATCH_CAPTURE))

endmodule

// Receive commit and transient buffers

module stg_msg_commit
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers,
    parameter int unsigned PayloadWords = TbufWords,
    localparam int unsigned TbufIndexW = $clog2(PayloadWords)
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  stg_tbuf_wr_t                       tbuf_wr_i           [NumChannels],
    input  stg_slot_result_t                   slot_result_i,
    input  logic                               slot_result_valid_i,
    output logic                               slot_result_ready_o,
    input  stg_buf_entry_t                     entries_i           [    Buffers],
    input  logic             [    Buffers-1:0] new_data_i,
    input  logic             [    Buffers-1:0] pending_i,
    input  logic                               table_wr_i,
    input  logic             [      SlotW-1:0] filter_value_i,
    input  logic             [      SlotW-1:0] filter_mask_i,
    input  logic             [NumChannels-1:0] filter_channels_i,
    input  logic                               filter_reject_null_i,
    input  logic                               fifo_ready_i,
    input  logic                               fifo_present_i,
    input  logic                               fifo_restart_i,
    input  logic             [       BufW-1:0] fifo_buffer_i,
    output logic                               fifo_push_o,
    output logic                               fifo_skip_o,
    output logic                               fifo_overflow_o,
    output stg_buf_sel_t                       lock_req_o,
    input  logic                               lock_gnt_i,
    output logic                               lock_release_o,
    output stg_ram_req_t                       ram_req_o,
    input  logic                               ram_gnt_i,
    // The commit reads word 1 only for its uncorrectable flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_ram_rsp_t                       ram_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               ram_rsp_valid_i,
    output stg_buf_sel_t                       set_new_data_o,
    output logic                               rx_done_o,
    output logic                               tbuf_overrun_o
);

  `include "stg_assert.svh"

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_COMPARE,
    COMMIT_ENCODE,
    COMMIT_DECIDE,
    COMMIT_TARGET,
    COMMIT_LOCK,
    COMMIT_CHECK,
    COMMIT_VERIFY,
    COMMIT_COPY,
    COMMIT_HEADER,
    COMMIT_STATUS,
    COMMIT_SKIP,
    COMMIT_FINISH
  } commit_state_e;

  commit_state_e                      state_q;
  commit_state_e                      state_d;
  stg_slot_result_t                   result_q;
  logic             [    Buffers-1:0] hits_q;
  logic                               encode_start_q;
  logic                               lookup_enable;
  logic                               encode_valid;
  logic                               encode_found;
  logic             [       BufW-1:0] encode_index;
  logic             [       BufW-1:0] target_q;
  logic                               to_fifo_q;
  logic                               changed_q;
  logic             [ WordCountW-1:0] words_q;
  logic             [ WordCountW-1:0] index_q;
  logic             [ WordCountW-1:0] index_d;
  logic                               read_valid_q;
  logic                               read_valid_d;
  logic                               any_valid;
  logic                               fifo_accepts;
  stg_rx_hdr_t                        rx_header;
  stg_slot_status_t                   slot_status;

  logic                               tbuf_read_en      [NumChannels];
  logic             [ TbufIndexW-1:0] tbuf_read_addr;
  logic             [           31:0] tbuf_rdata        [NumChannels];
  logic                               tbuf_collision;
  logic             [ WordCountW-1:0] tbuf_write_word;
  logic                               tbuf_overrun_q;
  logic                               active_q;
  logic             [MsgRamAddrW-1:0] target_pointer_q;
  logic             [    LengthW-1:0] target_length_q;
  logic                               target_irq_q;
  logic                               target_new_data_q;
  logic                               target_pending_q;
  logic                               discard_q;
  logic                               skipped_q;
  logic                               fifo_stale_q;
  logic                               fifo_current;
  logic                               fifo_full;
  logic                               full_q;

  // Port A of each transient buffer only writes
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [           31:0] tbuf_unused       [NumChannels];
  /* verilator lint_on UNUSEDSIGNAL */

  // Transient buffers, written by frame processing and read by the copy
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_tbuf
    stg_ram_2p #(
        .Depth(PayloadWords),
        .Width(32)
    ) u_tbuf (
        .clk_i    (clk_i),
        .a_en_i   (tbuf_wr_i[ch].valid),
        .a_we_i   (1'b1),
        .a_addr_i (tbuf_wr_i[ch].addr[TbufIndexW-1:0]),
        .a_wdata_i(tbuf_wr_i[ch].data),
        .a_rdata_o(tbuf_unused[ch]),
        .b_en_i   (tbuf_read_en[ch]),
        .b_we_i   (1'b0),
        .b_addr_i (tbuf_read_addr),
        .b_wdata_i('0),
        .b_rdata_o(tbuf_rdata[ch])
    );
  end

  assign any_valid = result_q.status_a.valid_frame || result_q.status_b.valid_frame;

  // Compare every receive entry with the slot, cycle and channel
  // The compare and the encoder load only in the clocks whose results the decide state can read,
  // so that a simulator evaluates them only then. The decide state reads the encoder three clocks
  // after the compare, and it may wait there, so both keep loading through it.
  assign lookup_enable = state_q inside {COMMIT_ENCODE, COMMIT_DECIDE};

  always_ff @(posedge clk_i) begin
    if (lookup_enable) begin
      for (int i = 0; i < Buffers; i++) begin
        automatic
        logic
        channel_ok = any_valid ?
            (result_q.channel ? entries_i[i].channel_b : entries_i[i].channel_a) :
            (entries_i[i].channel_a || entries_i[i].channel_b);
        hits_q[i] <= entries_i[i].enable && !entries_i[i].transmit && !entries_i[i].fifo &&
                     entries_i[i].slot_id == result_q.slot_id &&
                     cycle_match(
            entries_i[i].cycle_base, entries_i[i].repetition, result_q.cycle
        ) && channel_ok;
      end
    end
  end

  stg_msg_prio_enc #(
      .Width (Buffers),
      .GroupW(8),
      .IndexW(BufW)
  ) u_encoder (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (encode_start_q),
      .enable_i(lookup_enable),
      .vector_i(hits_q),
      .valid_o (encode_valid),
      .found_o (encode_found),
      .index_o (encode_index)
  );

  // Check the FIFO acceptance filter
  assign fifo_accepts = result_q.delivered && fifo_present_i &&
                        ((result_q.slot_id ^ filter_value_i) & filter_mask_i) == '0 &&
                        filter_channels_i[result_q.channel] &&
                        !(filter_reject_null_i && result_q.header.null_frame);

  // Step through lookup, lock, copy and header words
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      COMMIT_IDLE: begin
        if (slot_result_valid_i && active_q) begin
          state_d = COMMIT_COMPARE;
        end
      end
      COMMIT_COMPARE: begin
        state_d = COMMIT_ENCODE;
      end
      COMMIT_ENCODE: begin
        if (encode_valid) begin
          state_d = COMMIT_DECIDE;
        end
      end
      COMMIT_DECIDE: begin
        if (changed_q) begin
          state_d = COMMIT_COMPARE;
        end else if (encode_found) begin
          state_d = COMMIT_TARGET;
        end else if (!fifo_accepts) begin
          state_d = COMMIT_IDLE;
        end else if (fifo_ready_i) begin
          state_d = COMMIT_TARGET;
        end
      end
      COMMIT_TARGET: begin
        state_d = COMMIT_LOCK;
      end
      COMMIT_LOCK: begin
        if (changed_q || table_wr_i) begin
          state_d = COMMIT_COMPARE;
        end else if (lock_gnt_i) begin
          state_d = COMMIT_CHECK;
        end
      end

      // Test a FIFO buffer for a frame, then read word 1, both under the lock
      // The FIFO buffer is tested only here, so that a pop that holds its lock finishes first
      // and makes room. A full buffer ends the commit with nothing read or written.
      COMMIT_CHECK: begin
        if (fifo_full) begin
          state_d = COMMIT_FINISH;
        end else if (ram_gnt_i) begin
          state_d = COMMIT_VERIFY;
        end
      end
      COMMIT_VERIFY: begin
        if (ram_rsp_valid_i) begin
          if (!ram_rsp_i.uncorrectable) begin
            state_d = COMMIT_COPY;
          end else begin
            state_d = to_fifo_q ? COMMIT_SKIP : COMMIT_FINISH;
          end
        end
      end
      COMMIT_COPY: begin
        if (index_q == words_q) begin
          state_d = result_q.delivered ? COMMIT_HEADER : COMMIT_STATUS;
        end
      end
      COMMIT_HEADER: begin
        if (ram_gnt_i) begin
          state_d = COMMIT_STATUS;
        end
      end
      COMMIT_STATUS: begin
        if (ram_gnt_i) begin
          state_d = COMMIT_FINISH;
        end
      end

      // Try the FIFO buffer after a bad one once, then drop the frame
      COMMIT_SKIP: begin
        state_d = skipped_q ? COMMIT_IDLE : COMMIT_DECIDE;
      end
      default: begin
        state_d = COMMIT_IDLE;
      end
    endcase
  end

  // Copy one word per granted clock, the transient buffer read runs one word ahead
  always_comb begin
    index_d      = index_q;
    read_valid_d = 1'b0;
    if (state_q == COMMIT_COPY) begin
      if (read_valid_q && ram_gnt_i) begin
        index_d = index_q + 1'b1;
      end
      read_valid_d = !tbuf_collision;
    end
  end

  assign tbuf_read_addr = index_d[TbufIndexW-1:0];
  assign tbuf_write_word = WordCountW'(tbuf_wr_i[result_q.channel].addr[TbufIndexW-1:0]);
  assign tbuf_collision = tbuf_wr_i[result_q.channel].valid &&
                          tbuf_wr_i[result_q.channel].addr[TbufIndexW-1:0] == tbuf_read_addr;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_read
    assign tbuf_read_en[ch] = state_q == COMMIT_COPY && result_q.channel == 1'(ch) &&
                              !tbuf_collision;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q           <= COMMIT_IDLE;
      result_q          <= '0;
      encode_start_q    <= 1'b0;
      target_q          <= '0;
      to_fifo_q         <= 1'b0;
      changed_q         <= 1'b0;
      words_q           <= '0;
      index_q           <= '0;
      target_pointer_q  <= '0;
      target_length_q   <= '0;
      target_irq_q      <= 1'b0;
      target_new_data_q <= 1'b0;
      target_pending_q  <= 1'b0;
      read_valid_q      <= 1'b0;
      discard_q         <= 1'b0;
      skipped_q         <= 1'b0;
      full_q            <= 1'b0;
      fifo_stale_q      <= 1'b0;
      tbuf_overrun_q    <= 1'b0;
    end else begin
      state_q           <= state_d;
      encode_start_q    <= state_q == COMMIT_COMPARE;
      index_q           <= index_d;
      read_valid_q      <= read_valid_d;

      // Sample the target flags, which stay put while the commit holds the lock
      // In the first clock under the lock the sample already shows the clear made by a transfer
      // that released the lock before the grant.
      target_new_data_q <= new_data_i[target_q];
      target_pending_q  <= pending_i[target_q];
      if (slot_result_ready_o && slot_result_valid_i) begin
        result_q <= slot_result_i;
      end
      if (state_q == COMMIT_IDLE) begin
        discard_q <= 1'b0;
        skipped_q <= 1'b0;
        full_q    <= 1'b0;
      end
      if (state_q == COMMIT_CHECK && fifo_full) begin
        full_q <= 1'b1;
      end
      if (state_q == COMMIT_VERIFY && ram_rsp_valid_i) begin
        discard_q <= ram_rsp_i.uncorrectable;
      end
      if (state_q == COMMIT_SKIP) begin
        skipped_q <= 1'b1;
      end

      // Flag a transient buffer write to a word that the copy has yet to read or write
      // The flag goes out a clock late, to keep the compare off the path from the transient
      // buffer port to the event outputs.
      tbuf_overrun_q <= state_q == COMMIT_COPY && tbuf_wr_i[result_q.channel].valid &&
                        tbuf_write_word >= index_d && tbuf_write_word < words_q;

      // Note a FIFO restart after the decide state chose the FIFO buffer
      if (state_q == COMMIT_IDLE || state_q == COMMIT_DECIDE) begin
        fifo_stale_q <= 1'b0;
      end else if (fifo_restart_i) begin
        fifo_stale_q <= 1'b1;
      end

      // Restart the lookup when the table changes before the lock is taken
      if (state_q == COMMIT_IDLE || state_d == COMMIT_COMPARE) begin
        changed_q <= 1'b0;
      end else if (table_wr_i) begin
        changed_q <= 1'b1;
      end

      if (state_q == COMMIT_DECIDE) begin
        target_q  <= encode_found ? encode_index : fifo_buffer_i;
        to_fifo_q <= !encode_found;
      end

      // Read the target entry a clock ahead of the lock request
      // A table write after this read sets changed_q, and the lookup then starts again before the
      // lock is taken, so the copy never uses a stale pointer or length.
      if (state_q == COMMIT_TARGET) begin
        target_pointer_q <= entries_i[target_q].pointer;
        target_length_q  <= entries_i[target_q].length;
        target_irq_q     <= entries_i[target_q].irq_enable;
      end

      // Copy the shorter of the received and the configured payload
      if (state_q == COMMIT_LOCK) begin
        index_q <= '0;
        words_q <= '0;
        if (result_q.delivered) begin
          words_q <= data_words(result_q.header.length) < data_words(target_length_q) ?
              data_words(result_q.header.length) : data_words(target_length_q);
        end
      end
    end
  end

  // Build the received header and slot status words
  always_comb begin
    rx_header.startup = result_q.header.startup;
    rx_header.sync = result_q.header.sync;
    rx_header.node_id = result_q.header.node_id;
    rx_header.length = result_q.header.length;
    rx_header.cycle = result_q.header.cycle;
    rx_header.slot_id = result_q.header.slot_id;

    slot_status = '0;
    slot_status.new_data = result_q.delivered || target_new_data_q;
    slot_status.tx_pending = target_pending_q;
    slot_status.length_mismatch = result_q.delivered && result_q.header.length != target_length_q;
    slot_status.cycle = result_q.cycle;
    slot_status.channel = result_q.channel;
    slot_status.membership = result_q.header.membership;
    slot_status.null_frame = result_q.header.null_frame;
    slot_status.status_b = result_q.status_b;
    slot_status.status_a = result_q.status_a;
  end

  assign fifo_full = to_fifo_q && target_new_data_q;

  always_comb begin
    ram_req_o = '0;
    unique case (state_q)
      COMMIT_CHECK: begin
        ram_req_o.req  = !fifo_full;
        ram_req_o.addr = header_addr(target_q, 2'(HdrPtr));
      end
      COMMIT_COPY: begin
        ram_req_o.req   = read_valid_q && index_q != words_q;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = target_pointer_q + MsgRamAddrW'(index_q);
        ram_req_o.wdata = tbuf_rdata[result_q.channel];
      end
      COMMIT_HEADER: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = header_addr(target_q, 2'(HdrRx));
        ram_req_o.wdata = rx_header;
      end
      COMMIT_STATUS: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = header_addr(target_q, 2'(HdrStatus));
        ram_req_o.wdata = slot_status;
      end
      default: ;
    endcase
  end

  // Take no result while in reset
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign slot_result_ready_o = active_q && state_q == COMMIT_IDLE;

  assign lock_req_o.valid = state_q == COMMIT_LOCK && !changed_q && !table_wr_i;
  assign lock_req_o.buffer = target_q;
  assign lock_release_o = state_q == COMMIT_FINISH || state_q == COMMIT_SKIP;

  // Report the outcome as the lock is released, nothing when word 1 was uncorrectable
  // A FIFO commit that ends after a change of the members belongs to the FIFO that the change
  // emptied, so it leaves the new-data bit clear, neither fills nor skips a buffer and reports
  // no overflow.
  assign fifo_current = !to_fifo_q || !(fifo_stale_q || fifo_restart_i);
  assign set_new_data_o.valid = state_q == COMMIT_FINISH && result_q.delivered && !discard_q &&
                                !full_q && fifo_current;
  assign set_new_data_o.buffer = target_q;
  assign fifo_push_o = state_q == COMMIT_FINISH && to_fifo_q && !full_q && fifo_current;
  assign fifo_skip_o = state_q == COMMIT_SKIP && fifo_current;
  assign rx_done_o             = state_q == COMMIT_FINISH && result_q.delivered && !to_fifo_q &&
                                 target_irq_q && !discard_q;
  assign fifo_overflow_o = state_q == COMMIT_FINISH && full_q && fifo_current;
  assign tbuf_overrun_o = tbuf_overrun_q;

  `STG_ASSERT(result_held, slot_result_valid_i && !slot_result_ready_o |=> slot_result_valid_i)
  `STG_ASSERT(check_answered, ram_rsp_valid_i |-> state_q == COMMIT_VERIFY)
  `STG_ASSERT(discard_writes_nothing, !(discard_q && ram_req_o.req && ram_req_o.write))
  `STG_ASSERT(fifo_push_clean, !(fifo_push_o && discard_q))
  `STG_ASSERT(fifo_push_free, fifo_push_o |-> !target_new_data_q)
  `STG_ASSERT(fifo_overflow_full, fifo_overflow_o |-> target_new_data_q && full_q)
  `STG_ASSERT(fifo_full_reads_nothing, full_q |-> !ram_req_o.req)
  `STG_ASSERT(copy_inside_tbuf, state_q != COMMIT_COPY || words_q <= WordCountW'(PayloadWords))
  `STG_ASSERT(delivered_is_valid,
              !(slot_result_valid_i && slot_result_i.delivered && slot_result_i.header.null_frame))

endmodule

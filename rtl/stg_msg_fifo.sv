// Receive FIFO ring pointers

module stg_msg_fifo
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  stg_buf_entry_t               entries_i       [Buffers],
    input  logic                         push_i,
    input  logic                         skip_i,
    input  logic                         pop_i,
    input  logic           [Buffers-1:0] new_data_i,
    input  stg_table_wr_t                table_wr_i,
    input  stg_buf_sel_t                 clear_new_data_i,
    output logic           [Buffers-1:0] flush_o,
    output logic                         restart_o,
    output logic                         ready_o,
    output logic                         present_o,
    output logic           [   BufW-1:0] write_buffer_o,
    output logic           [   BufW-1:0] read_buffer_o,
    output logic           [        7:0] count_o
);

  `include "stg_assert.svh"

  function automatic logic [Buffers-1:0] members_above(input logic [Buffers-1:0] members,
                                                       input logic [BufW-1:0] pointer);
    for (int i = 0; i < Buffers; i++) begin
      members_above[i] = members[i] && BufW'(i) > pointer;
    end
  endfunction

  localparam int unsigned SettleClocks = 4;

  logic [Buffers-1:0] members_d;
  logic [Buffers-1:0] members_q;
  logic [Buffers-1:0] after_write_q;
  logic [Buffers-1:0] after_read_q;
  logic [Buffers-1:0] skipped_q;
  logic [   BufW-1:0] write_q;
  logic [   BufW-1:0] read_q;
  logic [        7:0] count_q;
  logic [        2:0] settle_q;
  logic               advance_write_q;
  logic               advance_read_q;
  logic               restart_q;
  logic               present_q;
  logic               members_changed;
  logic               member_write;
  logic               change_q;
  logic               release_valid;
  logic [   BufW-1:0] release_buffer;
  logic               remove;
  logic               settled;
  logic               both_on_write;
  logic               mask_enable;
  logic               encode_enable;
  logic               first_valid;
  logic               first_found;
  logic               write_next_valid;
  logic               read_next_valid;
  logic [   BufW-1:0] first_index;
  logic               write_next_found;
  logic [   BufW-1:0] write_next_index;
  logic               read_next_found;
  logic [   BufW-1:0] read_next_index;

  // Collect enabled receive buffers with the FIFO flag
  always_comb begin
    for (int i = 0; i < Buffers; i++) begin
      members_d[i] = entries_i[i].enable && entries_i[i].fifo && !entries_i[i].transmit;
    end
  end

  // Mask the members above each pointer
  // The masks load only when the membership or a pointer has moved. A pointer moves only in a
  // clock that also loads the settle count, so the masks keep exactly the values that reloading
  // them every clock would give, and a simulator skips the compares in the other clocks.
  assign members_changed = members_d != members_q;
  assign mask_enable = members_changed || settle_q == 3'(SettleClocks);

  always_ff @(posedge clk_i) begin
    if (mask_enable) begin
      after_write_q <= members_above(members_d, write_q);
      after_read_q  <= members_above(members_d, read_q);
    end
  end

  // Load the encoders while the ring settles
  // The pointers take encoder results only once the settle count is zero, four clocks after the
  // last change of membership or pointers, and the encoders need three of those clocks to load.
  assign encode_enable = settle_q != '0;

  stg_msg_prio_enc #(
      .Width (Buffers),
      .GroupW(8),
      .IndexW(BufW)
  ) u_first (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (1'b1),
      .enable_i(encode_enable),
      .vector_i(members_q),
      .valid_o (first_valid),
      .found_o (first_found),
      .index_o (first_index)
  );

  stg_msg_prio_enc #(
      .Width (Buffers),
      .GroupW(8),
      .IndexW(BufW)
  ) u_write_next (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (1'b1),
      .enable_i(encode_enable),
      .vector_i(after_write_q),
      .valid_o (write_next_valid),
      .found_o (write_next_found),
      .index_o (write_next_index)
  );

  stg_msg_prio_enc #(
      .Width (Buffers),
      .GroupW(8),
      .IndexW(BufW)
  ) u_read_next (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (1'b1),
      .enable_i(encode_enable),
      .vector_i(after_read_q),
      .valid_o (read_next_valid),
      .found_o (read_next_found),
      .index_o (read_next_index)
  );

  assign settled = settle_q == '0 && first_valid && write_next_valid && read_next_valid;

  // Find a member frame cleared by a data read or a configuration write
  // A pop clears the new-data bit of the frame it takes, which the pop itself counts.
  assign release_valid = table_wr_i.valid || (clear_new_data_i.valid && !pop_i);
  assign release_buffer = table_wr_i.valid ? table_wr_i.buffer : clear_new_data_i.buffer;
  assign remove = release_valid && members_q[release_buffer] && new_data_i[release_buffer];

  // Find both pointers on the write buffer with no frame stored
  assign both_on_write = count_q == '0 && !pop_i && !advance_read_q && read_q == write_q &&
                         !skipped_q[read_q];

  // Move the pointers once the encoders have seen the latest state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      members_q       <= '0;
      write_q         <= '0;
      read_q          <= '0;
      count_q         <= '0;
      settle_q        <= 3'(SettleClocks);
      advance_write_q <= 1'b0;
      advance_read_q  <= 1'b0;
      restart_q       <= 1'b1;
      present_q       <= 1'b0;
      skipped_q       <= '0;
      change_q        <= 1'b0;
    end else begin
      members_q <= members_d;
      change_q  <= member_write;
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      // Restart the ring whenever its membership changes
      if (members_changed) begin
        restart_q <= 1'b1;
        settle_q  <= 3'(SettleClocks);
      end else if (settled && restart_q) begin
        restart_q       <= 1'b0;
        advance_write_q <= 1'b0;
        advance_read_q  <= 1'b0;
        present_q       <= first_found;
        write_q         <= first_index;
        read_q          <= first_index;
        skipped_q       <= '0;
        settle_q        <= 3'(SettleClocks);
      end else if (settled && (advance_write_q || advance_read_q)) begin
        if (advance_write_q) begin
          write_q <= write_next_found ? write_next_index : first_index;
        end
        if (advance_read_q) begin
          read_q <= read_next_found ? read_next_index : first_index;
        end
        advance_write_q <= 1'b0;
        advance_read_q  <= 1'b0;
        settle_q        <= 3'(SettleClocks);
      end else if (settled && skipped_q[read_q]) begin
        skipped_q[read_q] <= 1'b0;
        read_q            <= read_next_found ? read_next_index : first_index;
        settle_q          <= 3'(SettleClocks);
      end

      // Pass a skipped buffer by, on the write side now and on the read side when it gets there
      // An empty FIFO moves both pointers on only once the read pointer stands on the write
      // pointer, because after a pop it may still be stepping past marked buffers. A removed
      // frame is marked like a skipped buffer, so a pop passes it by. The ring ignores every
      // event while it restarts, because the restart empties it.
      if (!restart_q) begin
        if (push_i || skip_i) begin
          advance_write_q <= 1'b1;
        end
        if (skip_i && both_on_write) begin
          advance_read_q <= 1'b1;
        end else if (skip_i) begin
          skipped_q[write_q] <= 1'b1;
        end
        if (remove) begin
          skipped_q[release_buffer] <= 1'b1;
        end
        if (pop_i) begin
          advance_read_q <= 1'b1;
        end
        if (push_i && !pop_i) begin
          count_q <= remove ? count_q : count_q + 1'b1;
        end else if ((pop_i || remove) && !push_i) begin
          count_q <= count_q - 1'b1;
        end
      end

      // Empty the count as soon as the membership changes
      if (members_changed || restart_q) begin
        count_q <= '0;
      end
    end
  end

  // Clear the new-data bits of every member while the ring restarts
  // This also takes out the frame of a commit that ended in the clock of the table write.
  assign flush_o = restart_q ? members_q : '0;

  // Announce the restart from the clock after the table write that changes the membership
  // The membership compare would tell a clock later than the commit must stop a push.
  assign member_write = table_wr_i.valid &&
      (table_wr_i.entry.enable && table_wr_i.entry.fifo && !table_wr_i.entry.transmit) !=
      members_d[table_wr_i.buffer];
  assign restart_o = change_q || restart_q;

  assign ready_o        = settled && !restart_q && !advance_write_q && !advance_read_q &&
                          !skipped_q[read_q];
  assign present_o = present_q;
  assign write_buffer_o = write_q;
  assign read_buffer_o = read_q;
  assign count_o = count_q;

  `STG_ASSERT(single_push, !(push_i && advance_write_q))
  `STG_ASSERT(single_pop, !(pop_i && advance_read_q))
  `STG_ASSERT(no_underflow, !(pop_i && count_q == '0))
  `STG_ASSERT(no_count_overflow, !(push_i && count_q == 8'(Buffers)))
  `STG_ASSERT(single_skip, !((push_i || skip_i) && advance_write_q))
  `STG_ASSERT(skip_alone, !(skip_i && push_i))
  `STG_ASSERT(write_never_skipped, !(ready_o && skipped_q[write_q]))
  `STG_ASSERT(read_advance_unmarked,
              !(settled && !restart_q && advance_read_q && skipped_q[read_q]))
  `STG_ASSERT(empty_pointers_meet, ready_o && count_q == '0 |-> read_q == write_q)
  `STG_ASSERT(release_alone, !(table_wr_i.valid && clear_new_data_i.valid))
  `STG_ASSERT(change_announced, members_changed |-> change_q)
  `STG_ASSERT(no_remove_underflow, !(remove && !restart_q && count_q == '0))
  `STG_ASSERT(count_is_frames, restart_q || count_q == 8'($countones(members_q & new_data_i)))
  `STG_ASSERT(read_holds_frame, ready_o && count_q != '0 |-> new_data_i[read_q])
  `STG_ASSERT(skipped_hold_no_frame, restart_q || (skipped_q & members_q & new_data_i) == '0)

endmodule

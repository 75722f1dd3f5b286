// Frame processing, one channel

module stg_frame_proc_chan
  import stg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  logic             [      NodeW-1:0] node_id_i,
    input  logic             [            3:0] tss_len_i,
    input  logic             [            7:0] delay_comp_i,
    input  logic                               in_slot_i,
    input  logic                               dynamic_i,
    input  logic                               slot_start_i,
    input  logic             [      SlotW-1:0] slot_id_i,
    input  logic             [     CycleW-1:0] cycle_i,
    // The line level is used by media access only
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_dec_evt_t                       dec_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               own_tx_i,
    input  logic                               own_crc_inverted_i,
    output stg_tbuf_wr_t                       tbuf_wr_o,
    output stg_chan_status_t                   status_o,
    output stg_header_t                        slot_header_o,
    output logic             [     StampW-1:0] slot_ap_stamp_o,
    output logic                               sync_frame_o,
    output logic                               evt_pending_o,
    output logic                               evt_scheduled_o,
    output logic                               evt_own_o,
    output stg_header_t                        evt_header_o,
    output logic             [     StampW-1:0] evt_ap_stamp_o,
    output logic             [           63:0] evt_vector_o,
    input  logic                               evt_take_i
);

  `include "stg_assert.svh"

  localparam int unsigned ByteCountW = 9;
  localparam int unsigned StartBits = 3;

  // Frame in progress on the channel
  logic                         in_frame_q;
  logic                         in_frame_d;
  logic                         frame_late_q;
  logic                         frame_late_d;
  logic        [    StampW-1:0] frame_ap_q;
  logic        [    StampW-1:0] frame_ap_d;
  stg_header_t                  header_q;
  stg_header_t                  header_d;
  logic                         header_ok_q;
  logic                         header_ok_d;
  logic        [          63:0] vector_q;
  logic        [          63:0] vector_d;
  logic                         evt_pending_q;
  logic                         evt_pending_d;
  logic                         evt_scheduled_q;
  logic                         evt_scheduled_d;
  logic                         evt_own_q;
  logic                         evt_own_d;

  // Slot context, restarted at every static slot start
  logic                         activity_q;
  logic                         activity_d;
  logic                         carry_q;
  logic                         carry_d;
  logic                         syntax_q;
  logic                         syntax_d;
  logic                         content_q;
  logic                         content_d;
  logic                         boundary_q;
  logic                         boundary_d;
  logic                         own_q;
  logic                         own_d;
  logic                         own_bad_q;
  logic                         own_bad_d;
  logic                         started_q;
  logic                         started_d;
  logic                         have_frame_q;
  logic                         have_frame_d;
  logic                         frame_open_q;
  logic                         frame_open_d;
  logic                         frame_valid_q;
  logic                         frame_valid_d;
  logic                         frame_match_q;
  logic                         frame_match_d;
  logic                         frame_start_bad_q;
  logic                         frame_start_bad_d;
  stg_header_t                  slot_header_q;
  stg_header_t                  slot_header_d;
  logic        [    StampW-1:0] slot_ap_q;
  logic        [    StampW-1:0] slot_ap_d;

  // Payload packing
  logic        [ByteCountW-1:0] byte_count_q;
  logic        [ByteCountW-1:0] byte_count_d;
  logic        [          31:0] pack_q;
  logic        [          31:0] pack_d;
  logic                         wr_valid_q;
  logic                         wr_valid_d;
  logic        [ TbufAddrW-1:0] wr_addr_q;
  logic        [ TbufAddrW-1:0] wr_addr_d;
  logic        [          31:0] wr_data_q;
  logic        [          31:0] wr_data_d;
  logic        [ByteCountW-1:0] wr_next_q;

  logic                         context_reset;
  logic                         select_frame;
  logic                         selected_q;
  logic                         frame_good;
  logic                         frame_ends_slot_frame;
  logic        [    StampW-1:0] ap_offset;

  assign context_reset = !in_slot_i || slot_start_i;
  assign frame_good = dec_evt_i.frame_end && dec_evt_i.frame_err == '0 && header_ok_q;

  // Take the sender's action point back from the first byte start edge
  assign ap_offset = StampW'({tss_len_i, 3'b000}) + StampW'(StartBits * SamplesPerBit)
                     + StampW'(delay_comp_i);

  // Follow the decoder events
  always_comb begin
    in_frame_d            = in_frame_q;
    frame_late_d          = frame_late_q;
    frame_ap_d            = frame_ap_q;
    header_d              = header_q;
    header_ok_d           = header_ok_q;
    vector_d              = vector_q;
    evt_pending_d         = evt_pending_q && !evt_take_i;
    evt_scheduled_d       = evt_scheduled_q;
    evt_own_d             = evt_own_q;
    activity_d            = activity_q;
    carry_d               = carry_q;
    syntax_d              = syntax_q;
    content_d             = content_q;
    boundary_d            = boundary_q;
    own_d                 = own_q || own_tx_i;
    own_bad_d             = own_bad_q || own_crc_inverted_i;
    started_d             = started_q;
    have_frame_d          = have_frame_q;
    frame_open_d          = frame_open_q;
    frame_valid_d         = frame_valid_q;
    frame_match_d         = frame_match_q;
    frame_start_bad_d     = frame_start_bad_q;
    slot_header_d         = slot_header_q;
    slot_ap_d             = slot_ap_q;
    byte_count_d          = byte_count_q;
    pack_d                = pack_q;
    wr_valid_d            = 1'b0;
    wr_addr_d             = wr_addr_q;
    wr_data_d             = wr_data_q;
    frame_ends_slot_frame = 1'b0;
    select_frame          = 1'b0;

    // Restart the slot context
    // A frame still open from the last slot is a boundary error in this slot as well.
    if (context_reset) begin
      activity_d    = 1'b0;
      carry_d       = dec_evt_i.active;
      syntax_d      = 1'b0;
      content_d     = 1'b0;
      boundary_d    = in_frame_q;
      own_d         = 1'b0;
      own_bad_d     = 1'b0;
      started_d     = 1'b0;
      have_frame_d  = 1'b0;
      frame_open_d  = 1'b0;
      frame_valid_d = 1'b0;
      byte_count_d  = '0;
      pack_d        = '0;
    end

    // Track activity and symbols
    // Activity carried over the slot start ends only when the channel goes idle. Being active at
    // the slot start alone is no error, since with a short action point offset the idle detection
    // of the last frame can reach past the slot start.
    if (in_slot_i) begin
      activity_d = activity_d || dec_evt_i.active;
      if (dec_evt_i.idle) begin
        carry_d = 1'b0;
      end
      if (dec_evt_i.symbol_cas || dec_evt_i.symbol_wus) begin
        syntax_d = 1'b1;
      end
    end

    // Open a frame
    if (dec_evt_i.frame_start) begin
      in_frame_d   = 1'b1;
      frame_late_d = in_slot_i && carry_d;
      frame_ap_d   = dec_evt_i.tstamp - ap_offset;
      header_ok_d  = 1'b0;
      vector_d     = '0;
      if (in_slot_i) begin
        started_d = 1'b1;
        if (carry_d) begin
          boundary_d = 1'b1;
        end
        if (have_frame_d) begin
          content_d = 1'b1;
        end
      end
    end

    // Take the first good header of a frame started in this slot
    // A header without its frame start, as after a reset, never makes a frame event
    if (dec_evt_i.header_valid) begin
      header_d    = dec_evt_i.header;
      header_ok_d = dec_evt_i.header_crc_ok && in_frame_q;
      if (in_slot_i && dec_evt_i.header_crc_ok && started_d && !have_frame_d) begin
        select_frame = 1'b1;
        have_frame_d = 1'b1;
        frame_open_d = 1'b1;
        slot_header_d = dec_evt_i.header;
        slot_ap_d = frame_ap_q;
        frame_start_bad_d = frame_late_q;
        frame_match_d     = dec_evt_i.header.slot_id == slot_id_i
                            && dec_evt_i.header.cycle == cycle_i;
        byte_count_d = '0;
        pack_d = '0;
        if (!frame_match_d) begin
          content_d = 1'b1;
        end
      end
    end

    // Collect the vector and pack the payload
    if (dec_evt_i.byte_valid) begin
      if (dec_evt_i.byte_vector) begin
        vector_d = {vector_q[55:0], dec_evt_i.byte_data};
      end else if (in_slot_i && frame_open_d && !byte_count_q[ByteCountW-1]) begin
        byte_count_d = byte_count_q + 1'b1;
        unique case (byte_count_q[1:0])
          2'd0: pack_d[7:0] = dec_evt_i.byte_data;
          2'd1: pack_d[15:8] = dec_evt_i.byte_data;
          2'd2: pack_d[23:16] = dec_evt_i.byte_data;
          default: pack_d[31:24] = dec_evt_i.byte_data;
        endcase
        if (byte_count_q[1:0] == 2'd3) begin
          wr_valid_d = 1'b1;
          wr_addr_d  = byte_count_q[TbufAddrW+1:2];
          wr_data_d  = pack_d;
          pack_d     = '0;
        end
      end
    end

    // Close the frame and queue its event
    if (dec_evt_i.frame_end) begin
      in_frame_d = 1'b0;
      if (in_slot_i) begin
        if (dec_evt_i.frame_err != '0) begin
          syntax_d = 1'b1;
        end
        if (frame_open_d) begin
          frame_ends_slot_frame = 1'b1;
          frame_open_d = 1'b0;
          frame_valid_d = dec_evt_i.frame_err == '0 && frame_match_d && !frame_start_bad_d;
          if (byte_count_d[1:0] != 2'd0) begin
            wr_valid_d = 1'b1;
            wr_addr_d  = byte_count_d[TbufAddrW+1:2];
            wr_data_d  = pack_d;
          end
        end
      end
      if (frame_good) begin
        evt_pending_d   = 1'b1;
        evt_scheduled_d = frame_ends_slot_frame && frame_match_d && !frame_start_bad_d &&
            !dynamic_i;
        evt_own_d       = header_q.node_id == node_id_i;
      end
    end
  end

  // Register the frame state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_frame_q      <= 1'b0;
      frame_late_q    <= 1'b0;
      frame_ap_q      <= '0;
      header_q        <= '0;
      header_ok_q     <= 1'b0;
      vector_q        <= '0;
      evt_pending_q   <= 1'b0;
      evt_scheduled_q <= 1'b0;
      evt_own_q       <= 1'b0;
    end else begin
      in_frame_q      <= in_frame_d;
      frame_late_q    <= frame_late_d;
      frame_ap_q      <= frame_ap_d;
      header_q        <= header_d;
      header_ok_q     <= header_ok_d;
      vector_q        <= vector_d;
      evt_pending_q   <= evt_pending_d;
      evt_scheduled_q <= evt_scheduled_d;
      evt_own_q       <= evt_own_d;
    end
  end

  // Register the slot context
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      activity_q        <= 1'b0;
      carry_q           <= 1'b0;
      syntax_q          <= 1'b0;
      content_q         <= 1'b0;
      boundary_q        <= 1'b0;
      own_q             <= 1'b0;
      own_bad_q         <= 1'b0;
      started_q         <= 1'b0;
      have_frame_q      <= 1'b0;
      frame_open_q      <= 1'b0;
      frame_valid_q     <= 1'b0;
      frame_match_q     <= 1'b0;
      frame_start_bad_q <= 1'b0;
      slot_header_q     <= '0;
      slot_ap_q         <= '0;
      byte_count_q      <= '0;
      pack_q            <= '0;
      wr_valid_q        <= 1'b0;
      wr_addr_q         <= '0;
      wr_data_q         <= '0;
    end else begin
      activity_q        <= activity_d;
      carry_q           <= carry_d;
      syntax_q          <= syntax_d;
      content_q         <= content_d;
      boundary_q        <= boundary_d;
      own_q             <= own_d;
      own_bad_q         <= own_bad_d;
      started_q         <= started_d;
      have_frame_q      <= have_frame_d;
      frame_open_q      <= frame_open_d;
      frame_valid_q     <= frame_valid_d;
      frame_match_q     <= frame_match_d;
      frame_start_bad_q <= frame_start_bad_d;
      slot_header_q     <= slot_header_d;
      slot_ap_q         <= slot_ap_d;
      byte_count_q      <= byte_count_d;
      pack_q            <= pack_d;
      wr_valid_q        <= wr_valid_d;
      wr_addr_q         <= wr_addr_d;
      wr_data_q         <= wr_data_d;
    end
  end

  // Report the slot so far
  // On the boundary clock own_tx_i still belongs to the ending slot, so it is ORed in here. An own
  // frame sent with its CRC inverted on purpose is no conflict, although it reads back invalid.
  always_comb begin
    status_o.valid_frame = frame_valid_q;
    status_o.syntax_err = syntax_q;
    status_o.content_err = content_q;
    status_o.boundary_err = boundary_q || in_frame_q;
    status_o.tx_conflict  = (own_q || own_tx_i) && !own_bad_q
                            && !(frame_valid_q && slot_header_q.node_id == node_id_i);
    status_o.activity = activity_q;
  end

  assign slot_header_o = slot_header_q;
  assign slot_ap_stamp_o = slot_ap_q;
  assign sync_frame_o = frame_valid_q && slot_header_q.sync && slot_header_q.node_id != node_id_i;
  assign tbuf_wr_o.valid = wr_valid_q;
  assign tbuf_wr_o.addr = wr_addr_q;
  assign tbuf_wr_o.data = wr_data_q;
  assign evt_pending_o = evt_pending_q;
  assign evt_scheduled_o = evt_scheduled_q;
  assign evt_own_o = evt_own_q;
  assign evt_header_o = header_q;
  assign evt_ap_stamp_o = frame_ap_q;
  assign evt_vector_o = vector_q;

  // Count slot frames and buffer writes apart from the packing
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_next_q  <= '0;
      selected_q <= 1'b0;
    end else if (context_reset) begin
      wr_next_q  <= '0;
      selected_q <= 1'b0;
    end else begin
      if (wr_valid_d) begin
        wr_next_q <= wr_next_q + 1'b1;
      end
      if (select_frame) begin
        selected_q <= 1'b1;
      end
    end
  end

  // Check the transient buffer writes
  `STG_ASSERT(tbuf_addr_bound, wr_valid_d |-> wr_next_q < ByteCountW'(TbufWords))
  `STG_ASSERT(tbuf_in_order, wr_valid_d |-> ByteCountW'(wr_addr_d) == wr_next_q)
  `STG_ASSERT(one_slot_frame, select_frame && !context_reset |-> !selected_q)

  // Check that a frame event is taken before the next frame changes its fields
  `STG_ASSERT(evt_not_lost, frame_good |-> !evt_pending_q || evt_take_i)
  `STG_ASSERT(evt_taken_before_next, dec_evt_i.frame_start |-> !evt_pending_q || evt_take_i)

endmodule

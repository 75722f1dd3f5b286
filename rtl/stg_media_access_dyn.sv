// Media access dynamic slot counting

module stg_media_access_dyn
  import stg_pkg::*;
#(
    localparam int unsigned RoomW = 26,
    localparam int unsigned NeedW = 17
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    // Only the dynamic segment fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t                       cfg_i,
    input  stg_tb_t                        tb_i,
    input  stg_dec_evt_t                   dec_evt_i  [NumChannels],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NeedW-1:0]   need_i     [NumChannels],
    output logic                           minislot_ap_o,
    output logic                           grid_off_o,
    output stg_dyn_slot_t                  dyn_slot_o [NumChannels],
    output logic                           start_o    [NumChannels],
    output logic             [SlotW-1:0]   start_slot_o[NumChannels],
    output logic                           tx_ap_o    [NumChannels],
    output logic                           muted_o    [NumChannels],
    output logic                           mute_evt_o [NumChannels],
    output logic                           fits_o     [NumChannels],
    output logic                           segment_end_o,
    output logic                           cfg_ready_o
);

  `include "stg_assert.svh"

  localparam logic [SlotW-1:0] LastSlot = '1;
  localparam int unsigned MinislotsW = 11;
  localparam int unsigned BitIndexW = $clog2(MinislotsW + 1);

  typedef enum logic [2:0] {
    ChOff,
    ChQuiet,
    ChBusy,
    ChEnded,
    ChLast
  } chan_state_e;

  logic                            active_q;
  logic        [             10:0] index_q;
  logic        [              5:0] mt_q;
  logic        [              5:0] mt_next;
  logic                            begin_now;
  logic                            tick;
  logic                            over;
  logic                            boundary;
  logic                            ap_now;
  logic                            at_len;
  logic                            at_ap;
  logic                            ap_zero;
  logic        [             12:0] step_q;
  logic signed [        RoomW-1:0] first_q;
  logic        [   MinislotsW-1:0] minislots_q;
  logic        [              5:0] minislot_len_q;
  logic        [              4:0] minislot_ap_q;
  stg_rate_e                       rate_q;
  logic        [    BitIndexW-1:0] bit_index_q;
  logic                            derive_busy_q;
  logic                            cfg_changed;
  logic signed [        RoomW-1:0] room_q;
  logic signed [        RoomW-1:0] room_d;
  logic signed [        RoomW-1:0] room_next;

  chan_state_e                     state_q    [NumChannels];
  chan_state_e                     state_d    [NumChannels];
  logic        [        SlotW-1:0] slot_q     [NumChannels];
  logic        [        SlotW-1:0] slot_d     [NumChannels];
  logic                            muted_q    [NumChannels];
  logic                            muted_d    [NumChannels];
  logic                            frame_q    [NumChannels];
  logic                            frame_d    [NumChannels];
  logic                            header_ok_q[NumChannels];
  logic                            header_ok_d[NumChannels];
  logic                            stop       [NumChannels];
  logic                            ap_ready   [NumChannels];

  // Multiply a macrotick count by the microticks per macrotick, by shift and add
  function automatic logic [12:0] mt_to_ut(input logic [5:0] mt, input stg_rate_e rate);
    logic [12:0] value;
    value = 13'(mt);
    unique case (rate)
      RATE_5M:  return (value << 5) + (value << 3);
      RATE_2M5: return (value << 4) + (value << 2);
      default:  return (value << 6) + (value << 4);
    endcase
  endfunction

  // Derive the minislot length and the room ahead of minislot 0 from the configuration
  // The room is (minislots - 2) times the minislot length in microticks. Both change only on a
  // configuration write, so the product is built by shift and add over the minislot count,
  // most significant bit first, and then the two minislots are taken off. The derivation
  // restarts on every change and after reset, and the node is held in CONFIG until it ends.
  assign cfg_changed = cfg_i.minislots != minislots_q || cfg_i.minislot_len != minislot_len_q ||
      cfg_i.rate != rate_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      step_q         <= '0;
      first_q        <= '0;
      minislots_q    <= '0;
      minislot_len_q <= '0;
      minislot_ap_q  <= '0;
      rate_q         <= RATE_10M;
      bit_index_q    <= BitIndexW'(MinislotsW);
      derive_busy_q  <= 1'b1;
    end else begin
      step_q        <= mt_to_ut(cfg_i.minislot_len, cfg_i.rate);
      minislot_ap_q <= cfg_i.minislot_ap;

      // Restart on a change
      if (cfg_changed) begin
        minislots_q    <= cfg_i.minislots;
        minislot_len_q <= cfg_i.minislot_len;
        rate_q         <= cfg_i.rate;
        bit_index_q    <= BitIndexW'(MinislotsW);
        derive_busy_q  <= 1'b1;
        first_q        <= '0;
      end else if (derive_busy_q && bit_index_q != '0) begin
        // Add the step for each set bit of the count
        bit_index_q <= bit_index_q - 1'b1;
        first_q     <= (first_q <<< 1) +
            (minislots_q[bit_index_q-1'b1] ? RoomW'(signed'({1'b0, step_q})) : RoomW'(0));
      end else if (derive_busy_q) begin
        // Take off the two minislots ahead of the first transmit slot
        first_q       <= first_q - RoomW'(signed'({1'b0, step_q, 1'b0}));
        derive_busy_q <= 1'b0;
      end
    end
  end

  // Follow the minislot grid
  // The grid compares against the registered minislot fields, which equal the configuration
  // while the grid runs because the configuration changes only in CONFIG. This keeps the
  // configuration inputs off the path to the frame start.
  assign begin_now = tb_i.running && tb_i.static_end && tb_i.segment == SEG_DYNAMIC;
  assign over = active_q && (!tb_i.running || tb_i.segment != SEG_DYNAMIC);
  assign tick = active_q && tb_i.mtick && !over;
  assign mt_next = mt_q + 6'd1;
  assign at_len = mt_next == minislot_len_q;
  assign at_ap = mt_next == 6'(minislot_ap_q);
  assign ap_zero = minislot_ap_q == '0;
  assign boundary = tick && at_len;

  always_comb begin
    if (begin_now) begin
      ap_now = ap_zero;
    end else begin
      ap_now = tick && (at_len ? ap_zero : at_ap);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q <= 1'b0;
      index_q  <= '0;
      mt_q     <= '0;
    end else if (begin_now) begin
      active_q <= 1'b1;
      index_q  <= '0;
      mt_q     <= '0;
    end else if (over) begin
      active_q <= 1'b0;
    end else if (boundary) begin
      index_q <= index_q + 11'd1;
      mt_q    <= '0;
    end else if (tick) begin
      mt_q <= mt_next;
    end
  end

  // Count down the room left after each minislot
  assign room_next = room_q - RoomW'(signed'({1'b0, step_q}));

  always_comb begin
    room_d = room_q;
    if (begin_now) begin
      room_d = first_q;
    end else if (boundary) begin
      room_d = room_next;
    end
  end

  // Check each frame against every room this clock can leave
  // The time base only selects among the compares, which keeps the subtract and the compares
  // off the path from its inputs to the frame start.
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      if (begin_now) begin
        fits_o[ch] = first_q >= signed'(RoomW'(need_i[ch]));
      end else if (boundary) begin
        fits_o[ch] = room_next >= signed'(RoomW'(need_i[ch]));
      end else begin
        fits_o[ch] = room_q >= signed'(RoomW'(need_i[ch]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      room_q <= '0;
    end else begin
      room_q <= room_d;
    end
  end

  // Count the dynamic slots of each channel
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    always_comb begin
      state_d[ch]     = state_q[ch];
      slot_d[ch]      = slot_q[ch];
      muted_d[ch]     = muted_q[ch];
      frame_d[ch]     = frame_q[ch];
      header_ok_d[ch] = header_ok_q[ch];
      stop[ch]        = 1'b0;
      start_o[ch]     = 1'b0;

      // Close the slot at the minislot end, or all of them at the segment end
      if (begin_now) begin
        state_d[ch] = ChQuiet;
        slot_d[ch]  = SlotW'(cfg_i.static_slots) + SlotW'(1);
        muted_d[ch] = 1'b0;
        start_o[ch] = 1'b1;
      end else if (over) begin
        stop[ch]    = state_q[ch] != ChOff;
        state_d[ch] = ChOff;
      end else if (boundary) begin
        unique case (state_q[ch])
          ChQuiet, ChLast: begin
            stop[ch] = 1'b1;
            if (slot_q[ch] == LastSlot) begin
              state_d[ch] = ChOff;
            end else begin
              state_d[ch] = ChQuiet;
              slot_d[ch]  = slot_q[ch] + SlotW'(1);
              start_o[ch] = 1'b1;
            end
          end
          ChEnded: state_d[ch] = ChLast;
          default: ;
        endcase
      end
      if (start_o[ch]) begin
        frame_d[ch]     = 1'b0;
        header_ok_d[ch] = 1'b0;
      end

      // Follow the activity of the slot
      unique case (state_d[ch])
        ChQuiet: begin
          if (dec_evt_i[ch].low) begin
            state_d[ch] = ChBusy;
          end
        end
        ChBusy: begin
          if (dec_evt_i[ch].frame_start && !frame_q[ch]) begin
            frame_d[ch] = 1'b1;
          end
          if (dec_evt_i[ch].header_valid && frame_q[ch]) begin
            header_ok_d[ch] = dec_evt_i[ch].header_crc_ok &&
                dec_evt_i[ch].header.slot_id == slot_q[ch];
          end
          if (dec_evt_i[ch].symbol_cas || dec_evt_i[ch].symbol_wus) begin
            muted_d[ch] = 1'b1;
          end
          if (dec_evt_i[ch].frame_end && frame_q[ch]) begin
            state_d[ch] = ChEnded;
            if (dec_evt_i[ch].frame_err.coding || dec_evt_i[ch].frame_err.length ||
                !header_ok_q[ch]) begin
              muted_d[ch] = 1'b1;
            end
          end else if (dec_evt_i[ch].idle && !frame_q[ch]) begin
            state_d[ch] = ChEnded;
            muted_d[ch] = 1'b1;
          end
        end
        default: ;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        state_q[ch]     <= ChOff;
        slot_q[ch]      <= '0;
        muted_q[ch]     <= 1'b0;
        frame_q[ch]     <= 1'b0;
        header_ok_q[ch] <= 1'b0;
      end else begin
        state_q[ch]     <= state_d[ch];
        slot_q[ch]      <= slot_d[ch];
        muted_q[ch]     <= muted_d[ch];
        frame_q[ch]     <= frame_d[ch];
        header_ok_q[ch] <= header_ok_d[ch];
      end
    end

    // Find the transmit action point of a quiet slot from registered state
    // This gives ap_now && state_d == ChQuiet, with the time base and the line only selecting
    // between terms that are already there, which keeps the slot FSM off the path from the time
    // base to the frame start.
    always_comb begin
      if (at_len) begin
        ap_ready[ch] = ap_zero && state_q[ch] inside {ChQuiet, ChLast} && slot_q[ch] != LastSlot;
      end else begin
        ap_ready[ch] = at_ap && state_q[ch] == ChQuiet;
      end
      if (begin_now) begin
        tx_ap_o[ch] = ap_zero && !dec_evt_i[ch].low;
      end else begin
        tx_ap_o[ch] = tick && ap_ready[ch] && !dec_evt_i[ch].low;
      end
    end

    // Present the slot to frame processing and to the transmit side
    assign dyn_slot_o[ch].open    = state_q[ch] != ChOff || begin_now;
    assign dyn_slot_o[ch].start   = start_o[ch];
    assign dyn_slot_o[ch].stop    = stop[ch];
    assign dyn_slot_o[ch].slot_id = slot_q[ch];
    assign start_slot_o[ch]       = slot_d[ch];
    assign muted_o[ch]            = muted_q[ch];
    assign mute_evt_o[ch]         = muted_d[ch] && !muted_q[ch] && !begin_now;

    `STG_ASSERT(quiet_in_first_minislot, state_q[ch] == ChQuiet && boundary |-> stop[ch])
    `STG_ASSERT(tx_ap_in_quiet_slot, tx_ap_o[ch] == (ap_now && state_d[ch] == ChQuiet))
    `STG_ASSERT(slot_in_dynamic_range,
                state_q[ch] != ChOff |-> slot_q[ch] > SlotW'(cfg_i.static_slots))
  end

  assign minislot_ap_o = ap_now;
  assign grid_off_o    = !active_q || over;
  assign segment_end_o = over;
  assign cfg_ready_o   = !derive_busy_q && !cfg_changed;

  `STG_ASSERT(minislot_ap_on_utick, minislot_ap_o |-> tb_i.utick)
  `STG_ASSERT(minislot_ap_on_grid, minislot_ap_o && !begin_now |-> !grid_off_o)
  `STG_ASSERT(minislot_len_held, active_q || begin_now |-> minislot_len_q == cfg_i.minislot_len)
  `STG_ASSERT(minislot_ap_held, active_q || begin_now |-> minislot_ap_q == cfg_i.minislot_ap)
  `STG_ASSERT(room_ready_at_segment, begin_now |-> cfg_ready_o)
  `STG_ASSERT(minislot_count, boundary |-> index_q + 11'd1 < cfg_i.minislots)

endmodule

// Channel decoder

module stg_chan_dec
  import stg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_n_i,
    input  stg_cfg_t                  cfg_i,
    input  logic                      utick_i,
    input  logic         [StampW-1:0] stamp_i,
    input  logic                      rxd_i,
    // An open port keeps the frame end unstretched
    input  logic                      stretch_i,
    output stg_dec_evt_t              evt_o
);

  `include "stg_assert.svh"

  localparam int unsigned CountW = 9;
  localparam int unsigned HeaderBytes = 5;
  localparam int unsigned HeaderCrcEnd = 7;
  localparam int unsigned VectorBytes = 8;
  localparam int unsigned FrameCrcBytes = 4;
  localparam logic [CountW-1:0] LastHeaderIndex = CountW'(HeaderCrcEnd - 1);
  localparam logic [CountW-1:0] VectorEnd = CountW'(HeaderCrcEnd + VectorBytes);
  localparam logic [15:0] Crc16Init = 16'hFFFF;
  localparam logic [31:0] Crc32Init = 32'hFFFF_FFFF;
  // Register value left by CRC-32C after the data and its own CRC, before the final inversion
  localparam logic [31:0] Crc32Residue = 32'hB798_B438;
  // Samples from the rxd_i edge to the stamp taken at the filtered edge, per rate
  localparam logic [StampW-1:0] Latency10M = StampW'(4);
  localparam logic [StampW-1:0] Latency5M = StampW'(3);
  localparam logic [StampW-1:0] Latency2M5 = StampW'(3);

  // Only the rate and the TSS length reach the decoder
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // Bit layer
  logic abort_q;
  logic idle;
  logic low;
  logic byte_start;
  logic first_byte;
  logic [StampW-1:0] edge_stamp;
  logic byte_done;
  logic [7:0] byte_data;
  logic end_seq;
  logic coding_err;
  logic cas;
  logic wus;

  stg_chan_dec_bit u_bit (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .tss_len_i   (cfg_i.tss_len),
      .utick_i     (utick_i),
      .stamp_i     (stamp_i),
      .rxd_i       (rxd_i),
      .abort_i     (abort_q),
      .stretch_i   (stretch_i),
      .idle_o      (idle),
      .low_o       (low),
      .byte_start_o(byte_start),
      .first_byte_o(first_byte),
      .edge_stamp_o(edge_stamp),
      .byte_done_o (byte_done),
      .byte_data_o (byte_data),
      .end_seq_o   (end_seq),
      .coding_err_o(coding_err),
      .cas_o       (cas),
      .wus_o       (wus)
  );

  // Correct the edge stamp for the fixed decoder latency
  logic [StampW-1:0] latency;

  always_comb begin
    unique case (cfg_i.rate)
      RATE_5M:  latency = Latency5M;
      RATE_2M5: latency = Latency2M5;
      default:  latency = Latency10M;
    endcase
  end

  // Update both CRCs with the received byte
  logic [CountW-1:0] index_q;
  logic [15:0] crc16_q;
  logic [31:0] crc32_q;
  logic [15:0] crc16_next;
  logic [31:0] crc32_next;

  stg_crc16 u_crc16 (
      .crc_i (crc16_q),
      .data_i(byte_data),
      .crc_o (crc16_next)
  );

  stg_crc32c u_crc32c (
      .crc_i (crc32_q),
      .data_i(byte_data),
      .crc_o (crc32_next)
  );

  // Frame tracking
  logic in_frame_q;
  logic header_known_q;
  logic membership_q;
  logic [CountW-1:0] expected_q;
  logic [CountW-1:0] payload_end_q;
  logic header_check_q;
  logic header_bad_q;
  logic crc_check_q;
  logic crc_reached_q;
  logic crc_bad_q;
  stg_header_t header_q;
  logic [CountW-1:0] expected_next;

  // Bytes in frame: header, header CRC, optional vector, payload, frame CRC
  assign expected_next = CountW'(HeaderCrcEnd + FrameCrcBytes)
                       + (header_q.membership ? CountW'(VectorBytes) : CountW'(0))
                       + {1'b0, header_q.length, 1'b0};

  // Decide the frame end and its flags
  logic end_now;
  logic header_fail;
  logic extra_byte;
  stg_frame_err_t err_now;

  assign header_fail = header_bad_q;
  assign extra_byte  = byte_start && !first_byte && header_known_q && (index_q == expected_q);

  always_comb begin
    end_now = 1'b0;
    err_now = '0;
    if (in_frame_q) begin
      if (header_fail) begin
        end_now            = 1'b1;
        err_now.header_crc = 1'b1;
      end else if (coding_err) begin
        end_now           = 1'b1;
        err_now.coding    = 1'b1;
        err_now.frame_crc = crc_reached_q && crc_bad_q;
      end else if (extra_byte) begin
        end_now           = 1'b1;
        err_now.length    = 1'b1;
        err_now.frame_crc = crc_bad_q;
      end else if (end_seq) begin
        end_now           = 1'b1;
        err_now.length    = !(header_known_q && index_q == expected_q);
        err_now.frame_crc = crc_reached_q && crc_bad_q;
      end
    end
  end

  // Byte pipeline, header check and frame CRC check
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_frame_q     <= 1'b0;
      index_q        <= '0;
      crc16_q        <= Crc16Init;
      crc32_q        <= Crc32Init;
      header_q       <= '0;
      header_known_q <= 1'b0;
      membership_q   <= 1'b0;
      expected_q     <= '0;
      payload_end_q  <= '0;
      header_check_q <= 1'b0;
      header_bad_q   <= 1'b0;
      crc_check_q    <= 1'b0;
      crc_reached_q  <= 1'b0;
      crc_bad_q      <= 1'b0;
      abort_q        <= 1'b0;
    end else begin
      header_check_q <= 1'b0;
      header_bad_q   <= header_check_q && (crc16_q != '0);
      crc_check_q    <= 1'b0;
      abort_q        <= 1'b0;

      // Open a frame at its first byte start
      if (byte_start && first_byte) begin
        in_frame_q     <= 1'b1;
        index_q        <= '0;
        crc16_q        <= Crc16Init;
        crc32_q        <= Crc32Init;
        header_known_q <= 1'b0;
        crc_reached_q  <= 1'b0;
        crc_bad_q      <= 1'b0;
      end

      // Take in a completed byte
      if (byte_done && in_frame_q) begin
        index_q <= index_q + 1'b1;
        crc32_q <= crc32_next;
        if (index_q < CountW'(HeaderCrcEnd)) begin
          crc16_q <= crc16_next;
        end
        if (index_q < CountW'(HeaderBytes)) begin
          header_q <= {header_q[$bits(stg_header_t)-9:0], byte_data};
        end
        header_check_q <= (index_q == LastHeaderIndex);
        crc_check_q    <= header_known_q && (index_q + 1'b1 == expected_q);
      end

      // Check the header CRC and size the frame
      if (header_check_q && crc16_q == '0) begin
        header_known_q <= 1'b1;
        membership_q   <= header_q.membership;
        expected_q     <= expected_next;
        payload_end_q  <= expected_next - CountW'(FrameCrcBytes);
      end

      // Check the frame CRC at the byte count the header gives
      if (crc_check_q) begin
        crc_reached_q <= 1'b1;
        crc_bad_q     <= (crc32_q != Crc32Residue);
      end

      // Close the frame, and stop the bit layer where it would go on decoding
      if (end_now) begin
        in_frame_q <= 1'b0;
        abort_q    <= header_fail || extra_byte;
      end
    end
  end

  // Register the events
  stg_dec_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      evt_q        <= '0;
      evt_q.active <= 1'b1;
    end else begin
      evt_q.frame_start  <= byte_start && first_byte;
      evt_q.header_valid <= header_check_q && in_frame_q;
      evt_q.byte_valid   <= byte_done && in_frame_q && header_known_q && (index_q < payload_end_q);
      evt_q.frame_end    <= end_now;
      evt_q.symbol_cas   <= cas;
      evt_q.symbol_wus   <= wus;
      evt_q.idle         <= idle;
      evt_q.active       <= !idle;
      evt_q.low          <= low;
      if (byte_start && first_byte) begin
        evt_q.tstamp <= edge_stamp - latency;
      end
      if (header_check_q) begin
        evt_q.header_crc_ok <= (crc16_q == '0);
        evt_q.header        <= header_q;
      end
      if (byte_done) begin
        evt_q.byte_vector <= membership_q && (index_q < VectorEnd);
        evt_q.byte_data   <= byte_data;
      end
      if (end_now) begin
        evt_q.frame_err <= err_now;
      end
    end
  end

  assign evt_o = evt_q;

  // Event order invariants
  logic frame_complete;
  logic frame_open_q;
  logic header_seen_q;
  logic header_ok_q;
  logic [6:0] byte_gap_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frame_open_q  <= 1'b0;
      header_seen_q <= 1'b0;
      header_ok_q   <= 1'b0;
      byte_gap_q    <= '1;
    end else begin
      if (evt_q.frame_start) begin
        frame_open_q  <= 1'b1;
        header_seen_q <= 1'b0;
        header_ok_q   <= 1'b0;
      end else if (evt_q.frame_end) begin
        frame_open_q <= 1'b0;
      end
      if (evt_q.header_valid) begin
        header_seen_q <= 1'b1;
        header_ok_q   <= evt_q.header_crc_ok;
      end
      if (evt_q.byte_valid) begin
        byte_gap_q <= '0;
      end else if (utick_i && byte_gap_q != '1) begin
        byte_gap_q <= byte_gap_q + 1'b1;
      end
    end
  end

  assign frame_complete = header_known_q && (index_q == expected_q) && crc_reached_q && !crc_bad_q;

  `STG_ASSERT(frame_start_when_closed, evt_q.frame_start |-> !frame_open_q)
  `STG_ASSERT(frame_end_when_open, evt_q.frame_end |-> frame_open_q)
  `STG_ASSERT(header_in_frame, evt_q.header_valid |-> frame_open_q && !evt_q.frame_end)
  `STG_ASSERT(header_once, evt_q.header_valid |-> !header_seen_q)
  `STG_ASSERT(byte_after_good_header, evt_q.byte_valid |-> frame_open_q && header_ok_q)
  // Byte starts are realigned no earlier than 3 samples ahead of the nominal 10 bits
  `STG_ASSERT(byte_spacing, evt_q.byte_valid |-> byte_gap_q >= 7'd76)
  `STG_ASSERT(no_symbol_in_frame, (evt_q.symbol_cas || evt_q.symbol_wus) |-> !frame_open_q)
  `STG_ASSERT(frame_ends_before_idle, frame_open_q |-> !evt_q.idle)
  `STG_ASSERT(idle_active_exclusive, evt_q.idle != evt_q.active)
  `STG_ASSERT(one_end_cause, $onehot0({header_fail, coding_err, extra_byte, end_seq})
              || !in_frame_q)
  `STG_ASSERT(count_bounded, in_frame_q && header_known_q |-> index_q <= expected_q)
  `STG_ASSERT(good_frame_complete, end_now && err_now == '0 |-> frame_complete)

endmodule

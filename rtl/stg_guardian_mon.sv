// Guardian bus monitor, one channel

module stg_guardian_mon
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    input  stg_rate_e            rate_i,
    input  logic           [3:0] tss_len_i,
    input  logic                 rxd_i,
    output logic                 idle_o,
    output logic                 low_o,
    output logic                 edge_o,
    output stg_gd_header_t       header_o
);

  `include "stg_assert.svh"

  localparam int unsigned HeaderBytes = 5;
  localparam int unsigned HeaderCrcEnd = 7;
  localparam int unsigned IndexW = 3;
  localparam logic [15:0] Crc16Init = 16'hFFFF;

  // Sample strobe, one in 1, 2 or 4 ticks
  logic [1:0] prescale_q;
  logic [1:0] prescale_last;
  logic utick;

  always_comb begin
    unique case (rate_i)
      RATE_5M:  prescale_last = 2'd1;
      RATE_2M5: prescale_last = 2'd3;
      default:  prescale_last = 2'd0;
    endcase
  end

  assign utick = (prescale_q >= prescale_last);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prescale_q <= '0;
    end else if (utick) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Bit layer, a separate instance from the engine's decoder
  logic abort_q;
  logic byte_start;
  logic first_byte;
  logic [StampW-1:0] edge_stamp;
  logic byte_done;
  logic [7:0] byte_data;
  logic end_seq;
  logic coding_err;
  logic cas;
  logic wus;
  logic low;

  stg_chan_dec_bit u_bit (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .tss_len_i   (tss_len_i),
      .utick_i     (utick),
      .stamp_i     ('0),
      .rxd_i       (rxd_i),
      .abort_i     (abort_q),
      .stretch_i   (1'b0),
      .idle_o      (idle_o),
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

  // Symbols and stamps are not needed here
  logic unused_bit;

  assign unused_bit = ^{edge_stamp, cas, wus, low};

  // Raw level for stuck detection, ahead of the glitch filter
  logic rxd_sync;

  stg_sync #(
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_sync_low (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (rxd_i),
      .q_o    (rxd_sync)
  );

  assign low_o = !rxd_sync;

  // Header bytes and their CRC
  logic [15:0] crc_q;
  logic [15:0] crc_next;

  stg_crc16 u_crc16 (
      .crc_i (crc_q),
      .data_i(byte_data),
      .crc_o (crc_next)
  );

  logic in_frame_q;
  logic [IndexW-1:0] index_q;
  logic [8*HeaderBytes-1:0] header_q;
  logic check_q;
  logic edge_q;
  stg_header_t header;

  assign header = stg_header_t'(header_q);

  // Only the flags, the slot ID and the cycle count matter to the guardian
  logic unused_header;

  assign unused_header = ^{header.null_frame, header.membership, header.length, header.node_id,
                           header.reserved};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_frame_q <= 1'b0;
      index_q    <= '0;
      header_q   <= '0;
      crc_q      <= Crc16Init;
      check_q    <= 1'b0;
      abort_q    <= 1'b0;
      edge_q     <= 1'b0;
    end else begin
      check_q <= 1'b0;
      abort_q <= 1'b0;
      edge_q  <= 1'b0;

      // Open a frame at its first byte start
      if (byte_start && first_byte) begin
        in_frame_q <= 1'b1;
        index_q    <= '0;
        crc_q      <= Crc16Init;
        edge_q     <= 1'b1;
      end else if (in_frame_q && (coding_err || end_seq)) begin
        in_frame_q <= 1'b0;
      end else if (in_frame_q && byte_done) begin
        index_q <= index_q + 1'b1;
        crc_q   <= crc_next;
        if (index_q < IndexW'(HeaderBytes)) begin
          header_q <= {header_q[8*HeaderBytes-9:0], byte_data};
        end
        if (index_q == IndexW'(HeaderCrcEnd - 1)) begin
          in_frame_q <= 1'b0;
          check_q    <= 1'b1;
        end
      end

      // Stop the bit layer after the header, it waits for idle again
      if (check_q) begin
        abort_q <= 1'b1;
      end
    end
  end

  // Report a header with a correct CRC
  stg_gd_header_t header_out_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      header_out_q <= '0;
    end else begin
      header_out_q.valid <= check_q && (crc_q == '0);
      if (check_q) begin
        header_out_q.sync    <= header.sync;
        header_out_q.startup <= header.startup;
        header_out_q.slot_id <= header.slot_id;
        header_out_q.cycle   <= header.cycle;
      end
    end
  end

  assign edge_o   = edge_q;
  assign header_o = header_out_q;

  `STG_ASSERT(header_after_edge, check_q |-> !edge_q)
  `STG_ASSERT(one_event, !(edge_o && header_o.valid))

endmodule

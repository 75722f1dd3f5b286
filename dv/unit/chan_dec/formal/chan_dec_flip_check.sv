// Single flipped sample check of the decoder bit layer

module chan_dec_flip_check
  import stg_pkg::*;
(
    input logic       clk_i,
    input logic       rxd_i,
    input logic [8:0] flip_at_i
);

  localparam logic [2:0] LastSample = 3'(SamplesPerBit - 1);

  // Hold reset for the first clock only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Count clocks and bit cells of the clean sender
  logic [8:0] clock_q = '0;
  logic [2:0] cell_q = '0;
  logic rxd_q = 1'b1;
  logic [8:0] flip_q = '0;

  always_ff @(posedge clk_i) begin
    if (clock_q != '1) clock_q <= clock_q + 1'b1;
    cell_q <= (cell_q == LastSample) ? '0 : cell_q + 1'b1;
    rxd_q  <= rxd_i;
    flip_q <= flip_at_i;
  end

  // Count the whole bits of each high run of the clean line
  logic [6:0] high_bits_q = '0;

  always_ff @(posedge clk_i) begin
    if (cell_q == '0) begin
      if (!rxd_i) high_bits_q <= '0;
      else if (high_bits_q != '1) high_bits_q <= high_bits_q + 1'b1;
    end
  end

  // Clean line: idle for 12 bits after reset, changes only at bit boundaries, and no high run of
  // exactly 11 bits, where one flipped sample legitimately decides whether the channel went idle
  always_comb begin
    if (!started_q) assume (rxd_i);
    if (started_q) assume (flip_at_i == flip_q);
    if (started_q && cell_q != '0) assume (rxd_i == rxd_q);
    if (clock_q < 9'd96) assume (rxd_i);
    if (cell_q == '0 && rxd_q && !rxd_i) assume (high_bits_q != 7'd11);
  end

  // The same line with one sample inverted
  logic rxd_flipped;

  assign rxd_flipped = rxd_i ^ (clock_q == flip_at_i);

  // Decoder bit layer on the clean line and on the flipped one
  logic idle_clean;
  logic start_clean;
  logic first_clean;
  logic [StampW-1:0] stamp_clean;
  logic done_clean;
  logic [7:0] data_clean;
  logic end_clean;
  logic error_clean;
  logic cas_clean;
  logic wus_clean;
  logic idle_flip;
  logic start_flip;
  logic first_flip;
  logic [StampW-1:0] stamp_flip;
  logic done_flip;
  logic [7:0] data_flip;
  logic end_flip;
  logic error_flip;
  logic cas_flip;
  logic wus_flip;

  stg_chan_dec_bit u_clean (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n),
      .tss_len_i   (4'd3),
      .utick_i     (1'b1),
      .stamp_i     ('0),
      .rxd_i       (rxd_i),
      .abort_i     (1'b0),
      .stretch_i   (1'b0),
      .idle_o      (idle_clean),
      .byte_start_o(start_clean),
      .first_byte_o(first_clean),
      .edge_stamp_o(stamp_clean),
      .byte_done_o (done_clean),
      .byte_data_o (data_clean),
      .end_seq_o   (end_clean),
      .coding_err_o(error_clean),
      .cas_o       (cas_clean),
      .wus_o       (wus_clean)
  );

  stg_chan_dec_bit u_flip (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n),
      .tss_len_i   (4'd3),
      .utick_i     (1'b1),
      .stamp_i     ('0),
      .rxd_i       (rxd_flipped),
      .abort_i     (1'b0),
      .stretch_i   (1'b0),
      .idle_o      (idle_flip),
      .byte_start_o(start_flip),
      .first_byte_o(first_flip),
      .edge_stamp_o(stamp_flip),
      .byte_done_o (done_flip),
      .byte_data_o (data_flip),
      .end_seq_o   (end_flip),
      .coding_err_o(error_flip),
      .cas_o       (cas_flip),
      .wus_o       (wus_flip)
  );

  // Count the decoded bytes and keep the last one of each copy
  logic [3:0] bytes_clean_q = '0;
  logic [3:0] bytes_flip_q = '0;
  logic [7:0] last_clean_q = '0;
  logic [7:0] last_flip_q = '0;
  logic [3:0] errors_clean_q = '0;
  logic [3:0] errors_flip_q = '0;

  always_ff @(posedge clk_i) begin
    if (done_clean) begin
      bytes_clean_q <= bytes_clean_q + 1'b1;
      last_clean_q  <= data_clean;
    end
    if (done_flip) begin
      bytes_flip_q <= bytes_flip_q + 1'b1;
      last_flip_q  <= data_flip;
    end
    errors_clean_q <= errors_clean_q + 4'(error_clean) + 4'(end_clean) + 4'(cas_clean) + 4'(wus_clean);
    errors_flip_q <= errors_flip_q + 4'(error_flip) + 4'(end_flip) + 4'(cas_flip) + 4'(wus_flip);
  end

  // The flip may move a byte by one sample, but never changes one
  logic same_bytes;
  logic no_drift;
  logic same_events;

  assign same_bytes = (bytes_clean_q != bytes_flip_q) || (last_clean_q == last_flip_q);
  assign no_drift = (bytes_clean_q - bytes_flip_q + 4'd1) <= 4'd2;
  assign same_events = (errors_clean_q - errors_flip_q + 4'd1) <= 4'd2;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assert (same_bytes);
      assert (no_drift);
      assert (same_events);
    end
  end

  // Reach a decoded byte in both copies, with the flip inside its bit cells
  always_ff @(posedge clk_i) begin
    cover (bytes_clean_q == 4'd1 && bytes_flip_q == 4'd1);
    cover (bytes_clean_q == 4'd1 && bytes_flip_q == 4'd1 && flip_q > 9'd150);
  end

endmodule

// Single flipped sample check in simulation

module stg_chan_dec_flip_sva
  import stg_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_n_i,
    input stg_cfg_t              cfg_i,
    input logic                  utick_i,
    input logic     [StampW-1:0] stamp_i,
    input logic                  stretch_i,
    input logic                  clean_rxd_i,
    input logic                  rxd_i,
    input logic                  idle_i,
    input logic                  byte_done_i,
    input logic     [       7:0] byte_data_i,
    input logic                  end_seq_i,
    input logic                  coding_err_i,
    input logic                  cas_i,
    input logic                  wus_i
);

  // Reference decoder on the line before the flips
  stg_dec_evt_t clean_evt;

  stg_chan_dec u_clean (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .cfg_i    (cfg_i),
      .utick_i  (utick_i),
      .stamp_i  (stamp_i),
      .rxd_i    (clean_rxd_i),
      .stretch_i(stretch_i),
      .evt_o    (clean_evt)
  );

  logic clean_idle;
  logic clean_done;
  logic [7:0] clean_data;
  logic clean_events;
  logic flip_events;

  assign clean_idle = u_clean.u_bit.idle_o;
  assign clean_done = u_clean.u_bit.byte_done_o;
  assign clean_data = u_clean.u_bit.byte_data_o;
  assign clean_events = u_clean.u_bit.end_seq_o || u_clean.u_bit.coding_err_o ||
      u_clean.u_bit.cas_o || u_clean.u_bit.wus_o;
  assign flip_events = end_seq_i || coding_err_i || cas_i || wus_i;

  // Keep the flipped clock edges of the last 64 clocks
  localparam int unsigned RecentClocks = 64;

  logic flipped;
  logic [RecentClocks-1:0] recent_q;
  logic [6:0] recent_count;
  logic [1:0] recent_flips;

  assign flipped = clean_rxd_i != rxd_i;
  assign recent_count = 7'($countones({recent_q, flipped}));
  assign recent_flips = recent_count > 7'd1 ? 2'd2 : 2'(recent_count);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) recent_q <= '0;
    else recent_q <= {recent_q[RecentClocks-2:0], flipped};
  end

  // Arm while both copies are idle, and count the flipped clock edges since then
  // A flip while idle still counts, because its effect reaches the decoder many clocks later. The
  // check stands down on a second flip, and where the reference goes idle alone, because a flip
  // inside a high run of exactly 11 bits legitimately decides whether the channel went idle.
  logic armed_q;
  logic [1:0] flips_q;
  logic [15:0] clean_bytes_q;
  logic [15:0] flip_bytes_q;
  logic [7:0] clean_last_q;
  logic [7:0] flip_last_q;
  logic [15:0] clean_events_q;
  logic [15:0] flip_events_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      armed_q        <= 1'b0;
      flips_q        <= '0;
      clean_bytes_q  <= '0;
      flip_bytes_q   <= '0;
      clean_last_q   <= '0;
      flip_last_q    <= '0;
      clean_events_q <= '0;
      flip_events_q  <= '0;
    end else if (clean_idle && idle_i) begin
      armed_q        <= recent_flips != 2'd2;
      flips_q        <= recent_flips;
      clean_bytes_q  <= '0;
      flip_bytes_q   <= '0;
      clean_last_q   <= '0;
      flip_last_q    <= '0;
      clean_events_q <= '0;
      flip_events_q  <= '0;
    end else begin
      if (flipped && flips_q != 2'd2) flips_q <= flips_q + 1'b1;
      if ((flipped && flips_q != 2'd0) || (clean_idle && !idle_i)) armed_q <= 1'b0;
      if (clean_done) begin
        clean_bytes_q <= clean_bytes_q + 1'b1;
        clean_last_q  <= clean_data;
      end
      if (byte_done_i) begin
        flip_bytes_q <= flip_bytes_q + 1'b1;
        flip_last_q  <= byte_data_i;
      end
      clean_events_q <= clean_events_q + 16'(clean_events);
      flip_events_q  <= flip_events_q + 16'(flip_events);
    end
  end

  // Bytes agree, and each copy is at most one byte or event ahead
  flip_same_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      armed_q && clean_bytes_q == flip_bytes_q |-> clean_last_q == flip_last_q)
  else $error("%m: a single flipped sample changed a decoded byte");

  flip_no_drift :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      armed_q |-> clean_bytes_q - flip_bytes_q + 16'd1 <= 16'd2)
  else $error("%m: a single flipped sample lost or added a byte");

  flip_same_events :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      armed_q |-> clean_events_q - flip_events_q + 16'd1 <= 16'd2)
  else $error("%m: a single flipped sample changed the end, error or symbol events");

  // Report the first byte checked under a single flip, so that a run shows the check took part
  int unsigned checked_bytes = 0;

  always_ff @(posedge clk_i) begin
    if (armed_q && flips_q == 2'd1 && byte_done_i) begin
      checked_bytes <= checked_bytes + 1;
      if (checked_bytes % 500 == 0) begin
        $display("[%0t] flip check: %0d bytes decoded after a single flipped sample", $time,
                 checked_bytes + 1);
      end
    end
  end

endmodule

bind tb_chan_dec stg_chan_dec_flip_sva u_flip_sva (
    .clk_i       (clk),
    .rst_n_i     (rst_n),
    .cfg_i       (cfg),
    .utick_i     (utick),
    .stamp_i     (stamp),
    .stretch_i   (1'b0),
    .clean_rxd_i (line),
    .rxd_i       (rxd),
    .idle_i      (dut.u_bit.idle_o),
    .byte_done_i (dut.u_bit.byte_done_o),
    .byte_data_i (dut.u_bit.byte_data_o),
    .end_seq_i   (dut.u_bit.end_seq_o),
    .coding_err_i(dut.u_bit.coding_err_o),
    .cas_i       (dut.u_bit.cas_o),
    .wus_i       (dut.u_bit.wus_o)
);

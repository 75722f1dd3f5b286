// Event pulse crossing

module stg_guardian_pulse (
    input  logic src_clk_i,
    input  logic src_rst_n_i,
    input  logic src_pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_n_i,
    output logic dst_pulse_o
);

  `include "stg_assert.svh"

  logic req_q;
  logic ack_src;
  logic req_dst;
  logic req_dst_q;

  // Raise the request on an event and lower it once acknowledged
  // An event that comes while the last one is still crossing is dropped. Only the rising edge
  // of the request counts, so a reset of the source side never shows as an event.
  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      req_q <= 1'b0;
    end else if (req_q) begin
      req_q <= !ack_src;
    end else begin
      req_q <= src_pulse_i && !ack_src;
    end
  end

  stg_sync u_sync_ack (
      .clk_i  (src_clk_i),
      .rst_n_i(src_rst_n_i),
      .d_i    (req_dst_q),
      .q_o    (ack_src)
  );

  // Detect the request edge on the destination side
  stg_sync u_sync_req (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n_i),
      .d_i    (req_q),
      .q_o    (req_dst)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      req_dst_q <= 1'b0;
    end else begin
      req_dst_q <= req_dst;
    end
  end

  assign dst_pulse_o = req_dst && !req_dst_q;

  `STG_ASSERT_CLK(one_clock_pulse, dst_clk_i, dst_rst_n_i, dst_pulse_o |=> !dst_pulse_o)

endmodule

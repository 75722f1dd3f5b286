// Four-phase CDC handshake

module stg_cdc_handshake #(
  parameter int unsigned Width = 32
) (
  input  logic             src_clk_i,
  input  logic             src_rst_n_i,
  input  logic             src_valid_i,
  output logic             src_ready_o,
  input  logic [Width-1:0] src_data_i,
  input  logic             dst_clk_i,
  input  logic             dst_rst_n_i,
  output logic             dst_valid_o,
  output logic [Width-1:0] dst_data_o
);

  `include "stg_assert.svh"

  logic             req_q;
  logic             ack_src;
  logic             busy_q;
  logic [Width-1:0] data_q;
  logic             req_dst;
  logic             req_dst_q;
  logic             ack_q;

  // Source: capture data and raise the request
  assign src_ready_o = !busy_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      req_q  <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      if (src_valid_i && !busy_q) begin
        req_q  <= 1'b1;
        busy_q <= 1'b1;
      end else if (req_q && ack_src) begin
        req_q <= 1'b0;
      end else if (!req_q && !ack_src) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Keep the data out of reset. The destination resets a few clocks after the source when the
  // source domain alone is reset, and may still take a request raised before; the data must
  // not change under it.
  always_ff @(posedge src_clk_i) begin
    if (src_valid_i && !busy_q) begin
      data_q <= src_data_i;
    end
  end

  stg_sync u_sync_ack (
    .clk_i  (src_clk_i),
    .rst_n_i(src_rst_n_i),
    .d_i    (ack_q),
    .q_o    (ack_src)
  );

  // Destination: take the data on the request edge and acknowledge
  stg_sync u_sync_req (
    .clk_i  (dst_clk_i),
    .rst_n_i(dst_rst_n_i),
    .d_i    (req_q),
    .q_o    (req_dst)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      req_dst_q <= 1'b0;
      ack_q     <= 1'b0;
    end else begin
      req_dst_q <= req_dst;
      ack_q     <= req_dst;
    end
  end

  assign dst_valid_o = req_dst && !req_dst_q;
  assign dst_data_o  = data_q;

  // Data held stable while the request is up
  `STG_ASSERT_CLK(data_stable, src_clk_i, src_rst_n_i, busy_q |=> $stable(data_q))
  `STG_ASSERT_CLK(no_lost_request, src_clk_i, src_rst_n_i, src_valid_i && !src_ready_o |=> src_valid_i)

endmodule

// Clock sync extreme-reading list

module stg_clock_sync_sort #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 3,
    parameter bit KeepLargest = 1'b0
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  logic                               clear_i,
    input  logic                               in_valid_i,
    input  logic signed [Width-1:0]            in_value_i,
    output logic        [Depth-1:0]            valid_o,
    output logic signed [Depth-1:0][Width-1:0] value_o,
    output logic                               busy_o
);

  `include "stg_assert.svh"

  `STG_ASSERT_INIT(depth_min, Depth >= 2)

  logic [Depth-1:0] entry_valid_q, entry_valid_d;
  logic signed [Depth-1:0][Width-1:0] entry_q, entry_d;
  // carry i feeds stage i + 1
  logic [Depth-1:0] carry_valid_q, carry_valid_d;
  logic signed [Depth-1:0][Width-1:0] carry_q, carry_d;

  logic [Depth-1:0] stage_valid;
  logic signed [Depth-1:0][Width-1:0] stage_value;
  logic [Depth-1:0] displace;

  // Feed stage 0 from the input and every later stage from its carry register
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      stage_valid[i] = i == 0 ? in_valid_i : carry_valid_q[i-1];
      stage_value[i] = i == 0 ? in_value_i : carry_q[i-1];
      if (KeepLargest) begin
        displace[i] = $signed(stage_value[i]) > $signed(entry_q[i]);
      end else begin
        displace[i] = $signed(stage_value[i]) < $signed(entry_q[i]);
      end
    end
  end

  // Insert one compare stage per clock and pass the loser down
  always_comb begin
    entry_valid_d = entry_valid_q;
    entry_d = entry_q;
    carry_valid_d = '0;
    carry_d = carry_q;
    for (int i = 0; i < Depth; i++) begin
      if (stage_valid[i]) begin
        if (!entry_valid_q[i]) begin
          entry_valid_d[i] = 1'b1;
          entry_d[i] = stage_value[i];
        end else if (displace[i]) begin
          entry_d[i] = stage_value[i];
          carry_valid_d[i] = 1'b1;
          carry_d[i] = entry_q[i];
        end else begin
          carry_valid_d[i] = 1'b1;
          carry_d[i] = stage_value[i];
        end
      end
    end
    if (clear_i) begin
      entry_valid_d = '0;
      carry_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      entry_valid_q <= '0;
      entry_q <= '0;
      carry_valid_q <= '0;
      carry_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      entry_q <= entry_d;
      carry_valid_q <= carry_valid_d;
      carry_q <= carry_d;
    end
  end

  assign valid_o = entry_valid_q;
  assign value_o = entry_q;
  assign busy_o  = |carry_valid_q[Depth-2:0];

  // The last carry drops out of the list
  logic unused_carry;
  assign unused_carry = ^{carry_valid_q[Depth-1], carry_q[Depth-1]};

  // Checks
  for (genvar i = 1; i < Depth; i++) begin : g_order
    if (KeepLargest) begin : g_largest
      `STG_ASSERT(
          order,
          entry_valid_q[i] |-> entry_valid_q[i-1] && $signed(entry_q[i]) <= $signed(entry_q[i-1]))
    end else begin : g_smallest
      `STG_ASSERT(
          order,
          entry_valid_q[i] |-> entry_valid_q[i-1] && $signed(entry_q[i]) >= $signed(entry_q[i-1]))
    end
  end

endmodule

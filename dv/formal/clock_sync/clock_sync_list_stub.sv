// Free stand-in for the extreme-reading lists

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

  // Take any entries at each clear and hold them for the cycle
  logic [Depth-1:0] free_valid;
  logic signed [Depth-1:0][Width-1:0] free_value;
  logic [Depth-1:0] valid_q;
  logic signed [Depth-1:0][Width-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
      value_q <= '0;
    end else if (clear_i) begin
      valid_q <= free_valid;
      value_q <= free_value;
    end
  end

  assign valid_o = valid_q;
  assign value_o = value_q;
  assign busy_o  = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{in_valid_i, in_value_i, KeepLargest};

endmodule

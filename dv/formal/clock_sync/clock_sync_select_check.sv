// Midpoint selection against the good readings

module clock_sync_select_check #(
    parameter int unsigned Width = 16
) (
    input logic                    clk_i,
    input logic        [      3:0] count_i,
    input logic signed [Width-1:0] reading_i [15],
    input logic        [     14:0] faulty_i,
    input logic signed [Width-1:0] smallest_i,
    input logic signed [Width-1:0] largest_i,
    input logic        [Width-1:0] limit_i
);

  localparam int unsigned Readings = 15;
  localparam int unsigned WideW = Width + 2;
  localparam int unsigned CountW = 4;

  // Discard count of the protocol's table
  logic [CountW-1:0] discard;

  assign discard = (count_i >= CountW'(7)) ? CountW'(2) : (count_i >= CountW'(4)) ? CountW'(1) :
      CountW'(0);

  // Rank both picks among the readings, and find the range of the good ones
  logic [CountW-1:0] below_small;
  logic [CountW-1:0] at_most_small;
  logic [CountW-1:0] above_large;
  logic [CountW-1:0] at_least_large;
  logic [CountW-1:0] faulty_count;
  logic good_seen;
  logic signed [Width-1:0] good_min;
  logic signed [Width-1:0] good_max;

  always_comb begin
    below_small = '0;
    at_most_small = '0;
    above_large = '0;
    at_least_large = '0;
    faulty_count = '0;
    good_seen = 1'b0;
    good_min = '0;
    good_max = '0;
    for (int i = 0; i < Readings; i++) begin
      if (CountW'(i) < count_i) begin
        below_small += CountW'(reading_i[i] < smallest_i);
        at_most_small += CountW'(reading_i[i] <= smallest_i);
        above_large += CountW'(reading_i[i] > largest_i);
        at_least_large += CountW'(reading_i[i] >= largest_i);
        if (faulty_i[i]) begin
          faulty_count += 1'b1;
        end else begin
          if (!good_seen || reading_i[i] < good_min) good_min = reading_i[i];
          if (!good_seen || reading_i[i] > good_max) good_max = reading_i[i];
          good_seen = 1'b1;
        end
      end
    end
  end

  // Picks of the lists: the (discard + 1)-th smallest and largest reading, as the list proof
  // shows for the entries, from 1 to 15 readings with at most as many faulty as discarded
  always_comb begin
    assume (count_i != '0);
    assume (below_small <= discard && at_most_small > discard);
    assume (above_large <= discard && at_least_large > discard);
    assume (faulty_count <= discard);
  end

  // Clamp and halve as the protocol states them
  function automatic logic signed [WideW-1:0] clamp(input logic signed [WideW-1:0] value,
                                                    input logic signed [WideW-1:0] bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  logic signed [WideW-1:0] limit;
  logic signed [WideW-1:0] sum;
  logic signed [WideW-1:0] biased_sum;
  logic signed [WideW-1:0] midpoint;
  logic signed [WideW-1:0] offset;

  assign limit = WideW'(limit_i);
  assign sum = WideW'(smallest_i) + WideW'(largest_i);
  assign biased_sum = sum < 0 ? sum + WideW'(1) : sum;
  assign midpoint = biased_sum >>> 1;
  assign offset = clamp(midpoint, limit);

  // Register one flag so that the bit-level engine sees a sequential design
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Both picks and the clamped midpoint lie in the range of the good readings
  always_comb begin
    if (started_q) begin
      assert (good_seen);
      assert (good_min <= smallest_i && smallest_i <= good_max);
      assert (good_min <= largest_i && largest_i <= good_max);
      assert (clamp(WideW'(good_min), limit) <= offset && offset <= clamp(WideW'(good_max), limit));
    end
  end

  // Reach 15 readings with 2 faulty outside the good range
  always_comb begin
    cover (count_i == 4'd15 && faulty_count == 4'd2 && good_min < good_max &&
           below_small == 4'd2 && above_large == 4'd2);
  end

endmodule

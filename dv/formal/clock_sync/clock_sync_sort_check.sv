// Clock sync extreme-reading list check

module clock_sync_sort_check #(
    parameter int unsigned Width = 16
) (
    input logic                    clk_i,
    input logic                    clear_i,
    input logic                    in_valid_i,
    input logic signed [Width-1:0] in_value_i,
    input logic signed [Width-1:0] threshold_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = 2;
  localparam logic [CountW-1:0] CountMax = CountW'(Depth);

  // Hold reset for the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // One free threshold, fixed for the whole run
  logic signed [Width-1:0] threshold;
  logic signed [Width-1:0] threshold_q;

  assign threshold = threshold_i;

  always_ff @(posedge clk_i) begin
    threshold_q <= threshold_i;
  end

  always_comb begin
    if (started_q) assume (threshold_i == threshold_q);
  end

  // Both lists on the same readings
  logic [Depth-1:0] small_valid;
  logic [Depth-1:0] large_valid;
  logic signed [Depth-1:0][Width-1:0] smallest;
  logic signed [Depth-1:0][Width-1:0] largest;
  logic small_busy;
  logic large_busy;

  stg_clock_sync_sort #(
      .Width      (Width),
      .Depth      (Depth),
      .KeepLargest(1'b0)
  ) u_small (
      .clk_i     (clk_i),
      .rst_n_i   (started_q),
      .clear_i   (clear_i),
      .in_valid_i(in_valid_i),
      .in_value_i(in_value_i),
      .valid_o   (small_valid),
      .value_o   (smallest),
      .busy_o    (small_busy)
  );

  stg_clock_sync_sort #(
      .Width      (Width),
      .Depth      (Depth),
      .KeepLargest(1'b1)
  ) u_large (
      .clk_i     (clk_i),
      .rst_n_i   (started_q),
      .clear_i   (clear_i),
      .in_valid_i(in_valid_i),
      .in_value_i(in_value_i),
      .valid_o   (large_valid),
      .value_o   (largest),
      .busy_o    (large_busy)
  );

  // Count the readings since the last clear, and those on each side of the threshold, up to the
  // list depth
  logic [CountW-1:0] total_q = '0;
  logic [CountW-1:0] below_q = '0;
  logic [CountW-1:0] at_most_q = '0;
  logic [CountW-1:0] above_q = '0;
  logic [CountW-1:0] at_least_q = '0;

  function automatic logic [CountW-1:0] step(input logic [CountW-1:0] count, input logic hit);
    return (hit && count != CountMax) ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!started_q || clear_i) begin
      total_q    <= '0;
      below_q    <= '0;
      at_most_q  <= '0;
      above_q    <= '0;
      at_least_q <= '0;
    end else if (in_valid_i) begin
      total_q    <= step(total_q, 1'b1);
      below_q    <= step(below_q, in_value_i < threshold);
      at_most_q  <= step(at_most_q, in_value_i <= threshold);
      above_q    <= step(above_q, in_value_i > threshold);
      at_least_q <= step(at_least_q, in_value_i >= threshold);
    end
  end

  // Once the lists settle, entry j holds the (j+1)-th smallest and the (j+1)-th largest reading:
  // it lies below the threshold exactly when more than j readings do, for every threshold
  logic [Depth-1:0] small_right;
  logic [Depth-1:0] large_right;

  always_comb begin
    for (int j = 0; j < Depth; j++) begin
      small_right[j] = small_valid[j] == (total_q > CountW'(j)) &&
          (!small_valid[j] || (($signed(smallest[j]) < threshold) == (below_q > CountW'(j)) &&
                               ($signed(smallest[j]) <= threshold) == (at_most_q > CountW'(j))));
      large_right[j] = large_valid[j] == (total_q > CountW'(j)) &&
          (!large_valid[j] || (($signed(largest[j]) > threshold) == (above_q > CountW'(j)) &&
                               ($signed(largest[j]) >= threshold) == (at_least_q > CountW'(j))));
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && !small_busy) assert (&small_right);
    if (started_q && !large_busy) assert (&large_right);
  end

  // Reach full lists with the threshold between the entries
  always_ff @(posedge clk_i) begin
    if (started_q) begin
      cover (!small_busy && total_q == CountMax && $signed(
          smallest[0]
      ) < threshold && $signed(
          smallest[2]
      ) > threshold);
      cover (!large_busy && total_q == CountMax && $signed(
          largest[0]
      ) > threshold && $signed(
          largest[2]
      ) < threshold);
    end
  end

endmodule

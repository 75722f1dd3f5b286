// Pipelined lowest-index encoder

module stg_msg_prio_enc #(
    parameter int unsigned Width = 128,
    parameter int unsigned GroupW = 8,
    parameter int unsigned IndexW = $clog2(Width),
    localparam int unsigned Groups = (Width + GroupW - 1) / GroupW,
    localparam int unsigned PaddedW = Groups * GroupW,
    localparam int unsigned PaddedIndexW = $clog2(PaddedW),
    localparam int unsigned GroupIndexW = $clog2(GroupW)
) (
    input  logic              clk_i,
    input  logic              rst_n_i,
    input  logic              valid_i,
    input  logic              enable_i,
    input  logic [ Width-1:0] vector_i,
    output logic              valid_o,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  `include "stg_assert.svh"

  typedef logic [Groups-1:0][GroupIndexW-1:0] group_low_t;

  // Pad a vector that does not fill its last group with zeros
  logic [PaddedW-1:0] padded;

  assign padded = PaddedW'(vector_i);

  function automatic logic [Groups-1:0] any_groups(input logic [PaddedW-1:0] vector);
    for (int g = 0; g < Groups; g++) begin
      any_groups[g] = |vector[g*GroupW+:GroupW];
    end
  endfunction

  function automatic group_low_t lowest_bits(input logic [PaddedW-1:0] vector);
    lowest_bits = '0;
    for (int g = 0; g < Groups; g++) begin
      for (int b = GroupW - 1; b >= 0; b--) begin
        if (vector[g*GroupW+b]) begin
          lowest_bits[g] = GroupIndexW'(b);
        end
      end
    end
  endfunction

  function automatic logic [IndexW-1:0] lowest_index(input logic [Groups-1:0] any,
                                                     input group_low_t low);
    logic [PaddedIndexW-1:0] index;
    index = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (any[g]) begin
        index = PaddedIndexW'(g * GroupW + int'(low[g]));
      end
    end
    return IndexW'(index);
  endfunction

  logic                    stage_valid_q;
  logic       [Groups-1:0] group_any_q;
  group_low_t              group_low_q;

  // Find the lowest set bit inside each group
  // Both stages compute inside their enabled register branches rather than in combinational
  // blocks, so that a simulator evaluates the search only in the clocks that load it. The
  // registers hold while enable_i is low.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_valid_q <= 1'b0;
      group_any_q   <= '0;
    end else begin
      stage_valid_q <= valid_i;
      if (enable_i) begin
        group_any_q <= any_groups(padded);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      group_low_q <= lowest_bits(padded);
    end
  end

  // Pick the lowest group
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
      found_o <= 1'b0;
      index_o <= '0;
    end else begin
      valid_o <= stage_valid_q;
      if (enable_i) begin
        found_o <= |group_any_q;
        index_o <= lowest_index(group_any_q, group_low_q);
      end
    end
  end

  `STG_ASSERT_INIT(index_fits, IndexW >= $clog2(Width))

endmodule

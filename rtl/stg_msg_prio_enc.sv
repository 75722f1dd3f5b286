// Pipelined lowest-index encoder

module stg_msg_prio_enc #(
    parameter int unsigned Width = 128,
    parameter int unsigned GroupW = 8,
    localparam int unsigned IndexW = $clog2(Width),
    localparam int unsigned Groups = Width / GroupW,
    localparam int unsigned GroupIndexW = $clog2(GroupW)
) (
    input  logic              clk_i,
    input  logic              rst_n_i,
    input  logic              valid_i,
    input  logic [ Width-1:0] vector_i,
    output logic              valid_o,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  `include "stg_assert.svh"

  logic                   stage_valid_q;
  logic [     Groups-1:0] group_any_d;
  logic [     Groups-1:0] group_any_q;
  logic [GroupIndexW-1:0] group_low_d   [Groups];
  logic [GroupIndexW-1:0] group_low_q   [Groups];
  logic                   found_d;
  logic [     IndexW-1:0] index_d;

  // Find the lowest set bit inside each group
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_any_d[g] = |vector_i[g*GroupW+:GroupW];
      group_low_d[g] = '0;
      for (int b = GroupW - 1; b >= 0; b--) begin
        if (vector_i[g*GroupW+b]) begin
          group_low_d[g] = GroupIndexW'(b);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_valid_q <= 1'b0;
      group_any_q   <= '0;
    end else begin
      stage_valid_q <= valid_i;
      group_any_q   <= group_any_d;
    end
  end

  always_ff @(posedge clk_i) begin
    group_low_q <= group_low_d;
  end

  // Pick the lowest group
  always_comb begin
    found_d = |group_any_q;
    index_d = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        index_d = {(IndexW - GroupIndexW)'(g), group_low_q[g]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
      found_o <= 1'b0;
      index_o <= '0;
    end else begin
      valid_o <= stage_valid_q;
      found_o <= found_d;
      index_o <= index_d;
    end
  end

  `STG_ASSERT_INIT(group_fits, Width % GroupW == 0)

endmodule

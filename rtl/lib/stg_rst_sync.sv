// Reset synchronizer

module stg_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,
  input  logic rst_n_i,
  output logic rst_n_o
);

  `include "stg_assert.svh"

  `STG_ASSERT_INIT(stages_min, Stages >= 2)

  logic [Stages-1:0] stage_q;

  // Assert at once, release after the chain fills
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_o = stage_q[Stages-1];

endmodule

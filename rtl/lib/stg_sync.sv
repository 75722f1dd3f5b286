// Bit synchronizer

module stg_sync #(
  parameter int unsigned Stages = 2,
  parameter logic ResetValue = 1'b0
) (
  input  logic clk_i,
  input  logic rst_n_i,
  input  logic d_i,
  output logic q_o
);

  `include "stg_assert.svh"

  `STG_ASSERT_INIT(stages_min, Stages >= 2)

  logic [Stages-1:0] stage_q;

  // Shift through the metastability chain
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], d_i};
    end
  end

  assign q_o = stage_q[Stages-1];

endmodule

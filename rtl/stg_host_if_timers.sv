// Host interface timers

module stg_host_if_timers
  import stg_pkg::*;
#(
    parameter int unsigned NumTimers = 3,
    parameter int unsigned RelCountW = 24
) (
    input  logic                    clk_i,
    input  logic                    rst_n_i,
    input  stg_tb_t                 tb_i,
    input  logic    [ MtCycleW-1:0] cycle_len_i,
    // register writes, one strobe per timer register
    input  logic    [NumTimers-1:0] wr_i,
    input  logic    [         31:0] wr_data_i,
    input  logic    [         31:0] wr_mask_i,
    // register contents
    output logic    [         31:0] cfg_o      [NumTimers],
    output logic    [RelCountW-1:0] rel_count_o,
    output logic    [NumTimers-1:0] fire_o
);

  `include "stg_assert.svh"

  localparam int unsigned NumAbsTimers = NumTimers - 1;
  localparam int unsigned RelIndex = NumTimers - 1;

  // Writable bits of the absolute and the relative timer registers
  localparam logic [31:0] AbsMask = 32'hC73F_3FFF;
  localparam logic [31:0] RelMask = 32'hC0FF_FFFF;

  // Field positions
  localparam int unsigned EnableBit = 31;
  localparam int unsigned ContinuousBit = 30;

  // Match a cycle against a cycle base and repetition, 7 acting as 6
  function automatic logic cycle_match(input logic [CycleW-1:0] cycle_base,
                                       input logic [2:0] repetition,
                                       input logic [CycleW-1:0] cycle);
    return ({2'b00, cycle ^ cycle_base} & ((8'd1 << repetition) - 8'd1)) == 8'd0;
  endfunction

  logic [31:0] cfg_d[NumTimers];
  logic [31:0] cfg_q[NumTimers];
  logic [RelCountW-1:0] count_d;
  logic [RelCountW-1:0] count_q;
  logic [NumTimers-1:0] fire;
  logic [31:0] written[NumTimers];
  logic [RelCountW-1:0] rel_reload;

  // Merge the write data under the byte mask
  always_comb begin
    for (int index = 0; index < NumTimers; index++) begin
      written[index] = (cfg_q[index] & ~wr_mask_i | wr_data_i & wr_mask_i) &
          (index == RelIndex ? RelMask : AbsMask);
    end
  end

  // Fire the absolute timers at their macrotick in the selected cycles
  // A macrotick at or past the cycle length is never reached, so such a timer stays armed and
  // silent whatever position the time base shows.
  always_comb begin
    for (int index = 0; index < NumAbsTimers; index++) begin
      fire[index] = cfg_q[index][EnableBit] && tb_i.running && tb_i.mtick &&
          tb_i.mt_in_cycle == cfg_q[index][MtCycleW-1:0] &&
          cfg_q[index][MtCycleW-1:0] < cycle_len_i &&
          cycle_match(cfg_q[index][21:16], cfg_q[index][26:24], tb_i.cycle);
    end
  end

  // Fire the relative timer when its last macrotick has passed
  assign rel_reload = cfg_q[RelIndex][RelCountW-1:0];
  assign fire[RelIndex] = cfg_q[RelIndex][EnableBit] && tb_i.mtick && count_q <= RelCountW'(1);

  // Update the registers, a host write winning over a firing in the same clock
  always_comb begin
    for (int index = 0; index < NumTimers; index++) begin
      cfg_d[index] = cfg_q[index];
      if (fire[index] && !cfg_q[index][ContinuousBit]) begin
        cfg_d[index][EnableBit] = 1'b0;
      end
      if (wr_i[index]) begin
        cfg_d[index] = written[index];
      end
    end

    count_d = count_q;
    if (wr_i[RelIndex]) begin
      count_d = written[RelIndex][EnableBit] ? written[RelIndex][RelCountW-1:0] : '0;
    end else if (fire[RelIndex]) begin
      count_d = cfg_q[RelIndex][ContinuousBit] ? rel_reload : '0;
    end else if (cfg_q[RelIndex][EnableBit] && tb_i.mtick) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int index = 0; index < NumTimers; index++) begin
        cfg_q[index] <= '0;
      end
      count_q <= '0;
    end else begin
      cfg_q   <= cfg_d;
      count_q <= count_d;
    end
  end

  // Leave out the time base fields the timers do not use
  logic unused_tb;
  assign unused_tb = ^tb_i;

  assign cfg_o = cfg_q;
  assign rel_count_o = count_q;
  assign fire_o = fire;

  // Check timer rules
  `STG_ASSERT(AbsFireOnlyRunning, |fire[NumAbsTimers-1:0] |-> tb_i.running && tb_i.mtick)
  `STG_ASSERT(AbsFireInCycle, |fire[NumAbsTimers-1:0] |-> tb_i.mt_in_cycle < cycle_len_i)
  `STG_ASSERT(RelIdleWhenDisabled, !cfg_q[RelIndex][EnableBit] |-> count_q == '0)
  `STG_ASSERT(SingleShotStops,
              fire[0] && !cfg_q[0][ContinuousBit] && !wr_i[0] |=> !cfg_q[0][EnableBit])

endmodule

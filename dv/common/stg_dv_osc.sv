// Oscillator with offset and jitter

`timescale 1ns / 1ps

module stg_dv_osc #(
    parameter longint unsigned Salt = 1
) (
    input  int   ppb_i,
    input  int   jitter_ps_i,
    input  int   seed_i,
    input  logic start_i,
    input  logic hold_i,
    output logic clk_o
);
  import stg_dv_pkg::*;

  real edge_ns;
  real half_ns;
  real jitter_ns;
  real target_ns;
  longint unsigned rng;
  longint unsigned cycles;

  // Keep an ideal edge time and add jitter per edge, so jitter never accumulates
  initial begin
    clk_o  = 1'b0;
    cycles = 0;

    // Poll the start and hold inputs. A wait on them would add to the scheduling work of every
    // simulation step.
    #0.001;
    while (!start_i) #(10.0);
    rng = rand_seed(longint'(seed_i), Salt);
    edge_ns = $realtime + real'(rand_next(rng) % 12500) / 1000.0;
    forever begin
      // Stop at the current level while held, as a crashed oscillator does
      if (hold_i) begin
        while (hold_i) #(100.0);
        edge_ns = $realtime;
      end
      half_ns   = 6.25 / (1.0 + real'(ppb_i) * 1.0e-9);
      jitter_ns = real'(jitter_ps_i) / 1000.0;
      edge_ns += half_ns;
      target_ns = edge_ns;
      if (jitter_ps_i > 0) begin
        target_ns += jitter_ns * (real'(rand_next(rng) % 2001) / 1000.0 - 1.0);
      end
      if (target_ns <= $realtime) target_ns = $realtime + 0.001;
      #(target_ns - $realtime);
      if (hold_i) continue;
      clk_o = ~clk_o;
      if (clk_o) cycles++;
    end
  end
endmodule

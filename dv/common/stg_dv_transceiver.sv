// Transceiver with edge delays and receive noise

`timescale 1ns / 1ps

module stg_dv_transceiver #(
    parameter longint unsigned Salt  = 1,
    parameter bit              Noise = 1
) (
    input  logic              clk_i,
    input  logic              txd_i,
    input  logic              txen_n_i,
    input  logic              bgen_n_i,
    input  logic              bus_i,
    output logic              bus_o,
    output logic              rxd_o,
    output logic              driving_o,
    input  int                tx_rise_ps_i,
    input  int                tx_fall_ps_i,
    input  int                rx_rise_ps_i,
    input  int                rx_fall_ps_i,
    input  int unsigned       noise_threshold_i,
    input  logic        [1:0] rx_force_i,
    input  logic              ignore_bgen_i,
    input  int                seed_i
);
  import stg_dv_pkg::*;

  logic pad;
  logic rx_line;
  logic noise;
  longint unsigned rng;
  longint unsigned flips;
  longint unsigned samples;

  // Drive only while both enables are low
  assign driving_o = !txen_n_i && (!bgen_n_i || ignore_bgen_i);
  assign pad = driving_o ? txd_i : 1'b1;

  initial begin
    noise   = 1'b0;
    flips   = 0;
    samples = 0;
    rng     = rand_seed(longint'(seed_i), Salt);
  end

  // Delay each edge by its own transport delay
  stg_dv_delay u_tx_delay (
      .in_i     (pad),
      .rise_ps_i(tx_rise_ps_i),
      .fall_ps_i(tx_fall_ps_i),
      .out_o    (bus_o)
  );

  stg_dv_delay u_rx_delay (
      .in_i     (bus_i),
      .rise_ps_i(rx_rise_ps_i),
      .fall_ps_i(rx_fall_ps_i),
      .out_o    (rx_line)
  );

  // Invert one sample period at a time, changing at the falling clock edge. The gap to the next
  // inverted period is drawn from the geometric distribution, so quiet periods cost no events.
  // A build without noise leaves the process out, as its waits slow every simulation step.
  if (Noise) begin : g_noise
    initial begin
      forever begin
        real p;
        real u;
        longint unsigned gap;
        if (noise_threshold_i == 0) begin
          @(noise_threshold_i);
          continue;
        end
        p   = real'(noise_threshold_i) / 4294967296.0;
        u   = (real'(rand_next(rng) >> 11) + 1.0) / 9007199254740992.0;
        gap = longint'($floor($ln(u) / $ln(1.0 - p)));
        samples += gap + 1;
        if (gap > 2) #(real'(gap - 2) * 12.4);
        @(negedge clk_i);
        if (noise_threshold_i == 0) continue;
        noise = 1'b1;
        flips++;
        @(negedge clk_i);
        noise = 1'b0;
      end
    end
  end

  // Apply a local force: 1 low, 2 high, 3 invert
  always_comb begin
    case (rx_force_i)
      2'd1: rxd_o = 1'b0;
      2'd2: rxd_o = 1'b1;
      2'd3: rxd_o = !(rx_line ^ noise);
      default: rxd_o = rx_line ^ noise;
    endcase
  end
endmodule

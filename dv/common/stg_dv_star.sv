// Star coupler for one channel

`timescale 1ns / 1ps

module stg_dv_star #(
    parameter int Inputs = 3
) (
    input  logic [Inputs-1:0] bus_i,
    output logic              bus_o,
    input  int                delay_ps_i,
    input  int                truncate_bits_i,
    input  int                bit_ps_i,
    input  logic [       1:0] force_i
);
  logic wired;
  logic gated;
  logic delayed;
  logic truncating;
  realtime last_rise;
  int unsigned transmissions;

  assign wired = &bus_i;

  initial begin
    truncating = 1'b0;
    gated = 1'b1;
    last_rise = 0;
    transmissions = 0;
  end

  // Swallow the first bits after an idle phase, as activity detection does
  initial begin
    forever begin
      @(wired);
      if (wired) begin
        last_rise = $realtime;
        gated = 1'b1;
      end else if (($realtime - last_rise >= 10.0 * real'(bit_ps_i) / 1000.0 || last_rise == 0) &&
                   truncate_bits_i > 0) begin
        transmissions++;
        truncating = 1'b1;
        #(real'(truncate_bits_i * bit_ps_i) / 1000.0);
        truncating = 1'b0;
        gated = wired;
        if (wired) last_rise = $realtime;
      end else begin
        gated = 1'b0;
      end
    end
  end

  stg_dv_delay u_delay (
      .in_i     (gated),
      .rise_ps_i(delay_ps_i),
      .fall_ps_i(delay_ps_i),
      .out_o    (delayed)
  );

  // Apply a channel force: 1 low, 2 high, 3 invert
  always_comb begin
    case (force_i)
      2'd1: bus_o = 1'b0;
      2'd2: bus_o = 1'b1;
      2'd3: bus_o = !delayed;
      default: bus_o = delayed;
    endcase
  end
endmodule

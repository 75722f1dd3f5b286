// Star coupler for one channel

`timescale 1ns / 1ps

module stg_dv_star #(
    parameter int Inputs = 3,
    parameter int Receivers = 2
) (
    input  logic [   Inputs-1:0] bus_i,
    output logic                 bus_o,
    output logic [Receivers-1:0] rx_o,
    input  int                   delay_ps_i,
    input  int                   truncate_bits_i,
    input  int                   bit_ps_i,
    input  logic [          1:0] force_i,
    input  int                   skew_input_i,
    input  int                   skew_ps_i      [Receivers]
);
  logic others;
  logic skewed;
  logic gated_others;
  logic gated_skewed;
  logic delayed_others;
  logic delayed_skewed;
  logic delayed;
  logic [Receivers-1:0] skewed_at;

  // Split off one input whose delay may differ per receiver
  always_comb begin
    others = 1'b1;
    skewed = 1'b1;
    for (int i = 0; i < Inputs; i++) begin
      if (i == skew_input_i) skewed = bus_i[i];
      else others &= bus_i[i];
    end
  end

  stg_dv_star_gate u_gate_others (
      .in_i           (others),
      .out_o          (gated_others),
      .truncate_bits_i(truncate_bits_i),
      .bit_ps_i       (bit_ps_i)
  );

  stg_dv_star_gate u_gate_skewed (
      .in_i           (skewed),
      .out_o          (gated_skewed),
      .truncate_bits_i(truncate_bits_i),
      .bit_ps_i       (bit_ps_i)
  );

  stg_dv_delay u_delay (
      .in_i     (gated_others),
      .rise_ps_i(delay_ps_i),
      .fall_ps_i(delay_ps_i),
      .out_o    (delayed_others)
  );

  stg_dv_delay u_delay_skewed (
      .in_i     (gated_skewed),
      .rise_ps_i(delay_ps_i),
      .fall_ps_i(delay_ps_i),
      .out_o    (delayed_skewed)
  );

  assign delayed = delayed_others & delayed_skewed;

  // Give every receiver its own delay of the skewed input
  for (genvar r = 0; r < Receivers; r++) begin : g_rx
    stg_dv_delay u_delay_rx (
        .in_i     (gated_skewed),
        .rise_ps_i(delay_ps_i + skew_ps_i[r]),
        .fall_ps_i(delay_ps_i + skew_ps_i[r]),
        .out_o    (skewed_at[r])
    );
  end

  // Apply a channel force to every output: 1 low, 2 high, 3 invert
  function automatic logic forced(logic value, logic [1:0] mode);
    case (mode)
      2'd1: return 1'b0;
      2'd2: return 1'b1;
      2'd3: return !value;
      default: return value;
    endcase
  endfunction

  assign bus_o = forced(delayed, force_i);
  for (genvar r = 0; r < Receivers; r++) begin : g_out
    assign rx_o[r] = forced(delayed_others & skewed_at[r], force_i);
  end
endmodule

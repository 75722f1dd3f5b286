// Star coupler input stage

`timescale 1ns / 1ps

module stg_dv_star_gate (
    input  logic in_i,
    output logic out_o,
    input  int   truncate_bits_i,
    input  int   bit_ps_i
);
  logic truncating;
  realtime last_rise;
  int unsigned transmissions;

  initial begin
    truncating = 1'b0;
    out_o = 1'b1;
    last_rise = 0;
    transmissions = 0;
  end

  // Swallow the first bits after an idle phase, as activity detection does
  initial begin
    forever begin
      @(in_i);
      if (in_i) begin
        last_rise = $realtime;
        out_o = 1'b1;
      end else if (($realtime - last_rise >= 10.0 * real'(bit_ps_i) / 1000.0 || last_rise == 0) &&
                   truncate_bits_i > 0) begin
        transmissions++;
        truncating = 1'b1;
        #(real'(truncate_bits_i * bit_ps_i) / 1000.0);
        truncating = 1'b0;
        out_o = in_i;
        if (in_i) last_rise = $realtime;
      end else begin
        out_o = 1'b0;
      end
    end
  end
endmodule

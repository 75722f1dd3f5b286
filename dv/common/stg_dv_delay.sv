// Transport delay with separate rising and falling delays

`timescale 1ns / 1ps

module stg_dv_delay (
    input  logic in_i,
    input  int   rise_ps_i,
    input  int   fall_ps_i,
    output logic out_o
);
  initial out_o = 1'b1;

  // Apply every edge after its own delay in a process of its own. Static sensitivity and plain
  // delays keep Verilator's per-step scheduling cost low, which bounds the cluster's speed.
  always @(in_i) begin
    automatic logic value = in_i;
    automatic real delay_ns = real'(in_i ? rise_ps_i : fall_ps_i) / 1000.0;
    fork
      begin
        #(delay_ns);
        out_o = value;
      end
    join_none
  end
endmodule

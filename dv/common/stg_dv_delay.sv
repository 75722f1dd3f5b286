// Transport delay with separate rising and falling delays

`timescale 1ns / 1ps

module stg_dv_delay (
    input  logic in_i,
    input  int   rise_ps_i,
    input  int   fall_ps_i,
    output logic out_o
);
  int unsigned issued;
  int unsigned applied;

  initial begin
    out_o   = 1'b1;
    issued  = 0;
    applied = 0;
  end

  // Apply every edge after its own delay in a process of its own. Static sensitivity and plain
  // delays keep Verilator's per-step scheduling cost low, which bounds the cluster's speed.
  // An edge overtaken by a later one is dropped, because a pulse shorter than the difference of
  // the two delays would otherwise leave the output at its old level for good.
  always @(in_i) begin
    automatic logic value = in_i;
    automatic real delay_ns = real'(in_i ? rise_ps_i : fall_ps_i) / 1000.0;
    automatic int unsigned order = issued + 1;
    issued = order;
    fork
      begin
        #(delay_ns);
        if (order > applied) begin
          out_o   = value;
          applied = order;
        end
      end
    join_none
  end
endmodule

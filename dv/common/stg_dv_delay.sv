// Transport delay with separate rising and falling delays

`timescale 1ns / 1ps

module stg_dv_delay (
    input  logic in_i,
    input  int   rise_ps_i,
    input  int   fall_ps_i,
    output logic out_o
);
  realtime due[$];
  logic value[$];
  event changed;

  // Queue every edge with its due time, keeping the queue in time order
  initial begin
    out_o = 1'b1;
    forever begin
      realtime at;
      int position;
      @(in_i);
      at = $realtime + real'(in_i ? rise_ps_i : fall_ps_i) / 1000.0;
      position = due.size();
      while (position > 0 && due[position-1] > at) position--;
      due.insert(position, at);
      value.insert(position, in_i);
      ->changed;
    end
  end

  // Apply the queued edges at their times
  initial begin
    forever begin
      if (due.size() == 0) @(changed);
      if (due[0] > $realtime) #(due[0] - $realtime);
      out_o = value[0];
      void'(due.pop_front());
      void'(value.pop_front());
    end
  end
endmodule

// Frame monitor on a star output

`timescale 1ns / 1ps

module stg_dv_wire_mon #(
    parameter int Channel = 0
) (
    input logic bus_i,
    input int   bit_ps_i
);
  import stg_dv_pkg::*;

  realtime last_fall;
  realtime last_rise;
  bit enable;

  initial begin
    enable = 1'b1;
    last_fall = 0;
    last_rise = 0;
  end

  always @(negedge bus_i) last_fall = $realtime;
  always @(posedge bus_i) last_rise = $realtime;

  // Wait out the window, then report its falling edge. Callers open windows that can hold only
  // one falling edge, so the monitor needs no polling.
  task automatic wait_fall(real limit_ns, output bit seen, output realtime at);
    realtime start;
    start = $realtime;
    #(limit_ns);
    seen = last_fall > start || bus_i == 1'b0;
    at   = last_fall;
  endtask

  // Decide the expected byte count from the header
  function automatic int expected_bytes(logic [39:0] header);
    return frame_bytes(int'(header[18:12]), header[36]);
  endfunction

  task automatic decode_frame(realtime start_ns, int low_bits);
    wire_frame_t f;
    real bit_ns;
    realtime edge_ns;
    bit seen;
    int want;
    byte unsigned value;
    logic [15:0] hcrc;
    logic [31:0] fcrc;

    bit_ns = real'(bit_ps_i) / 1000.0;
    f.start_ns = start_ns;
    f.low_bits = low_bits;
    f.is_symbol = 1'b0;
    f.complete = 1'b0;
    f.coding_ok = 1'b0;
    f.header_crc_ok = 1'b0;
    f.frame_crc_ok = 1'b0;
    f.header = '0;
    f.bytes = {};
    want = 7;

    // Frame start 1 is on the line, wait for the first byte start edge
    wait_fall(2.5 * bit_ns, seen, edge_ns);
    f.byte_start_ns = edge_ns;
    while (seen) begin
      // Sample eight data bits at their centres from the byte start edge. A line held low
      // reports an old edge, and a delay into the past stops the simulator.
      if (edge_ns + 1.5 * bit_ns > $realtime) #(edge_ns + 1.5 * bit_ns - $realtime);
      value = 0;
      for (int b = 0; b < 8; b++) begin
        value = {value[6:0], bus_i};
        #(bit_ns);
      end
      f.bytes.push_back(value);
      if (f.bytes.size() == 5) begin
        for (int i = 0; i < 5; i++) f.header[39-8*i-:8] = f.bytes[i];
        want = expected_bytes(f.header);
      end

      // Byte start or frame end follows
      if (bus_i == 1'b1) begin
        wait_fall(1.5 * bit_ns, seen, edge_ns);
        if (!seen) break;
      end else begin
        #(bit_ns);
        f.complete  = (bus_i == 1'b1);
        f.coding_ok = f.complete && f.bytes.size() == want;
        break;
      end
    end
    f.end_ns = $realtime;

    // Check both CRCs
    if (f.bytes.size() >= 7) begin
      hcrc = 16'hFFFF;
      for (int i = 0; i < 5; i++) hcrc = crc16_update(hcrc, f.bytes[i]);
      f.header_crc_ok = (hcrc == {f.bytes[5], f.bytes[6]});
    end
    if (f.bytes.size() >= 11) begin
      fcrc = 32'hFFFFFFFF;
      for (int i = 0; i < f.bytes.size() - 4; i++) fcrc = crc32c_update(fcrc, f.bytes[i]);
      fcrc = ~fcrc;
      f.frame_crc_ok = fcrc == {f.bytes[$], f.bytes[$-1], f.bytes[$-2], f.bytes[$-3]};
    end
    wire_frames[Channel].push_back(f);
  endtask

  // Measure each low phase, then decode a frame or note a symbol
  initial begin
    realtime start_ns;
    int low_bits;
    wire_frame_t symbol;
    forever begin
      @(negedge bus_i);
      start_ns = $realtime;
      @(posedge bus_i);
      low_bits = int'(($realtime - start_ns) * 1000.0 / real'(bit_ps_i));
      if (!enable) continue;
      if (low_bits >= 20) begin
        symbol.start_ns = start_ns;
        symbol.end_ns = $realtime;
        symbol.low_bits = low_bits;
        symbol.is_symbol = 1'b1;
        symbol.complete = 1'b1;
        symbol.bytes = {};
        wire_frames[Channel].push_back(symbol);
      end else begin
        decode_frame(start_ns, low_bits);

        // Wait for idle after the frame, as a receiver does
        forever begin
          bit seen;
          realtime at;
          wait_fall(11.0 * real'(bit_ps_i) / 1000.0, seen, at);
          if (!seen) break;
          if (bus_i == 1'b0) @(posedge bus_i);
        end
      end
    end
  end
endmodule

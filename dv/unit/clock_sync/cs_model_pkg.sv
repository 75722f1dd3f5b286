// Clock sync reference model

package cs_model_pkg;

  localparam int MaxEvenSlots = 15;
  localparam int CorrMax = 32767;

  // Ascending sort by selection; the simulator's built-in sort orders int queues as unsigned
  function automatic void sort_signed(ref int values[$]);
    int smallest;
    int swap;
    for (int i = 0; i < values.size(); i++) begin
      smallest = i;
      for (int j = i + 1; j < values.size(); j++) if (values[j] < values[smallest]) smallest = j;
      swap = values[i];
      values[i] = values[smallest];
      values[smallest] = swap;
    end
  endfunction

  // Fault-tolerant midpoint by full sort, halved toward zero
  function automatic int ft_midpoint(int readings[$], bit floor_rounding = 1'b0);
    int values[$];
    int n;
    int k;
    int sum;
    values = readings;
    n = values.size();
    sort_signed(values);
    k   = n >= 7 ? 2 : (n >= 4 ? 1 : 0);
    sum = values[k] + values[n-1-k];
    if (floor_rounding) begin
      return sum >>> 1;
    end
    return sum / 2;
  endfunction

  function automatic int clamp(int value, int limit, output bit clamped);
    clamped = 1'b0;
    if (value > limit) begin
      clamped = 1'b1;
      return limit;
    end
    if (value < -limit) begin
      clamped = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  class cs_model;
    // Configuration
    int offset_limit;
    int rate_limit;
    int rate_damp;
    bit floor_rounding;

    // State
    int rate;
    int even_dev[int];
    int even_offset;
    bit own_even;
    int last_cycle;

    // Results of the last cycle
    int readings;
    int rate_readings;
    int midpoint;
    int offset;
    bit few;
    bit missing;
    bit offset_clamped;
    bit rate_clamped;
    bit rate_update;
    bit fail;

    function new(int offset_limit, int rate_limit, int rate_damp, bit floor_rounding = 1'b0);
      this.offset_limit = offset_limit;
      this.rate_limit = rate_limit;
      this.rate_damp = rate_damp;
      this.floor_rounding = floor_rounding;
      clear();
    endfunction

    function void clear();
      rate = 0;
      even_dev.delete();
      even_offset = 0;
      own_even = 1'b0;
      last_cycle = -1;
    endfunction

    // One cycle: remote sync readings by slot plus the own reading
    function void step(int cycle, int slots[$], int devs[$], bit own);
      int offset_values[$];
      int rate_values  [$];
      int sum;
      int limit;
      bit paired;

      paired = cycle % 2 == 1 && last_cycle == cycle - 1;
      foreach (devs[i]) offset_values.push_back(devs[i]);
      if (own) offset_values.push_back(0);
      readings = offset_values.size();
      few = readings >= 1 && readings <= 3;
      missing = readings == 0;
      midpoint = missing ? 0 : ft_midpoint(offset_values, floor_rounding);
      offset = clamp(midpoint, offset_limit, offset_clamped);

      rate_update = 1'b0;
      rate_clamped = 1'b0;
      rate_readings = 0;
      if (cycle % 2 == 0) begin
        even_dev.delete();
        foreach (slots[i]) begin
          if (i < MaxEvenSlots) even_dev[slots[i]] = devs[i];
        end
        own_even = own;
        even_offset = offset;
      end else if (paired) begin
        foreach (slots[i]) begin
          if (even_dev.exists(slots[i])) begin
            rate_values.push_back(devs[i] - even_dev[slots[i]] + even_offset);
          end
        end
        if (own && own_even) rate_values.push_back(0);
        rate_readings = rate_values.size();
        if (rate_readings > 0) begin
          rate_update = 1'b1;
          sum = rate + ft_midpoint(rate_values, floor_rounding);
          if (sum > rate_damp) sum -= rate_damp;
          else if (sum < -rate_damp) sum += rate_damp;
          else sum = 0;
          limit = rate_limit > CorrMax ? CorrMax : rate_limit;
          rate  = clamp(sum, limit, rate_clamped);
        end
      end
      fail = missing || offset_clamped || rate_clamped;
      last_cycle = cycle;
    endfunction
  endclass

endpackage

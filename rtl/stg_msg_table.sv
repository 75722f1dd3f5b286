// Buffer table, flags and range check

module stg_msg_table
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers  = NumBuffers,
    parameter int unsigned RamWords = MsgRamWords,
    parameter int unsigned DataBase = MsgDataBase
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  stg_table_wr_t                table_wr_i,
    input  stg_buf_sel_t                 set_new_data_i,
    input  stg_buf_sel_t                 clear_new_data_i,
    input  stg_buf_sel_t                 set_pending_i,
    input  stg_buf_sel_t                 clear_flags_i,
    input  logic           [Buffers-1:0] flush_new_data_i,
    input  stg_buf_sel_t                 tx_sent_i       [NumChannels],
    input  logic                         tx_dynamic_i    [NumChannels],
    input  stg_range_req_t               range_req_i,
    output logic                         range_done_o,
    output logic                         range_ok_o,
    output stg_buf_entry_t               entries_o       [    Buffers],
    output logic           [Buffers-1:0] new_data_o,
    output logic           [Buffers-1:0] pending_o
);

  `include "stg_assert.svh"

  // Scan at most sixteen entries per clock, all of them when there are fewer
  localparam int unsigned ScanLanes = Buffers < 16 ? Buffers : 16;
  localparam int unsigned ScanSteps = Buffers / ScanLanes;
  localparam int unsigned StepW = ScanSteps > 1 ? $clog2(ScanSteps) : 1;

  typedef logic [MsgRamAddrW:0] range_bound_t;

  stg_buf_entry_t                   entries_q            [Buffers];
  logic           [    Buffers-1:0] new_data_d;
  logic           [    Buffers-1:0] new_data_q;
  logic           [    Buffers-1:0] pending_d;
  logic           [    Buffers-1:0] pending_q;

  logic                             scan_active_q;
  logic           [      StepW-1:0] scan_step_q;
  logic           [       BufW-1:0] scan_buffer_q;
  range_bound_t                     scan_low_q;
  range_bound_t                     scan_high_q;
  logic                             scan_need_overlap_q;
  logic                             scan_inside_q;
  logic                             scan_overlap_q;
  logic                             range_done_q;

  logic           [MsgRamAddrW-1:0] request_pointer;
  logic           [    LengthW-1:0] request_length;
  logic                             request_need_inside;
  logic                             request_need_overlap;

  // Write entries when a configuration transfer commits
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int i = 0; i < Buffers; i++) begin
        entries_q[i] <= '0;
      end
    end else if (table_wr_i.valid) begin
      entries_q[table_wr_i.buffer] <= table_wr_i.entry;
    end
  end

  assign entries_o = entries_q;

  // Update new-data and pending flags, a configuration write clears both
  always_comb begin
    new_data_d = new_data_q;
    pending_d  = pending_q;
    if (clear_flags_i.valid) begin
      new_data_d[clear_flags_i.buffer] = 1'b0;
      pending_d[clear_flags_i.buffer]  = 1'b0;
    end
    if (set_new_data_i.valid) begin
      new_data_d[set_new_data_i.buffer] = 1'b1;
    end
    if (clear_new_data_i.valid) begin
      new_data_d[clear_new_data_i.buffer] = 1'b0;
    end
    new_data_d = new_data_d & ~flush_new_data_i;
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (tx_sent_i[ch].valid &&
          (tx_dynamic_i[ch] || !entries_q[tx_sent_i[ch].buffer].continuous)) begin
        pending_d[tx_sent_i[ch].buffer] = 1'b0;
      end
    end
    if (set_pending_i.valid) begin
      pending_d[set_pending_i.buffer] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      new_data_q <= '0;
      pending_q  <= '0;
    end else begin
      new_data_q <= new_data_d;
      pending_q  <= pending_d;
    end
  end

  assign new_data_o = new_data_q;
  assign pending_o = pending_q;

  // Select the range to check, the new one or the stored one
  assign request_pointer = range_req_i.write_cfg ? range_req_i.pointer :
                           entries_q[range_req_i.buffer].pointer;
  assign request_length  = range_req_i.write_cfg ? range_req_i.length :
                           entries_q[range_req_i.buffer].length;
  assign request_need_inside = (range_req_i.write_cfg && range_req_i.enable) ||
                               (range_req_i.write_data && data_words(
      request_length
  ) != '0);
  // Refuse a data write through a disabled buffer into an enabled buffer's data, which would
  // bypass that buffer's lock. An enabled buffer never overlaps another, so its writes pass.
  assign request_need_overlap = ((range_req_i.write_cfg && range_req_i.enable) ||
                                 range_req_i.write_data) && data_words(
      request_length
  ) != '0;

  // Check that a data range lies inside the data section
  function automatic logic range_inside(input logic [MsgRamAddrW-1:0] pointer,
                                        input logic [LengthW-1:0] length);
    range_bound_t range_end;
    range_end = range_bound_t'(pointer) + range_bound_t'(data_words(length));
    return range_bound_t'(pointer) >= range_bound_t'(DataBase) &&
        range_end <= range_bound_t'(RamWords);
  endfunction

  // Compare one step of entries per clock against the new range
  function automatic logic step_overlap(
      input stg_buf_entry_t entries[Buffers], input logic [StepW-1:0] step,
      input logic [BufW-1:0] own_buffer, input range_bound_t low, input range_bound_t high);
    step_overlap = 1'b0;
    for (int lane = 0; lane < ScanLanes; lane++) begin
      automatic logic [BufW-1:0] index = BufW'(step * ScanLanes + lane);
      automatic range_bound_t other_low = range_bound_t'(entries[index].pointer);
      automatic
      range_bound_t
      other_high = other_low + range_bound_t'(data_words(
          entries[index].length
      ));
      if (entries[index].enable && index != own_buffer && other_high != other_low &&
          other_low < high && low < other_high) begin
        step_overlap = 1'b1;
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      scan_active_q       <= 1'b0;
      scan_step_q         <= '0;
      scan_buffer_q       <= '0;
      scan_low_q          <= '0;
      scan_high_q         <= '0;
      scan_need_overlap_q <= 1'b0;
      scan_inside_q       <= 1'b0;
      scan_overlap_q      <= 1'b0;
      range_done_q        <= 1'b0;
    end else begin
      range_done_q <= 1'b0;
      if (range_req_i.valid && !scan_active_q && !range_done_q) begin
        scan_active_q <= 1'b1;
        scan_step_q <= '0;
        scan_buffer_q <= range_req_i.buffer;
        scan_low_q <= range_bound_t'(request_pointer);
        scan_high_q <= range_bound_t'(request_pointer) + range_bound_t'(data_words(request_length));
        scan_need_overlap_q <= request_need_overlap;
        scan_inside_q <= !request_need_inside || range_inside(request_pointer, request_length);
        scan_overlap_q <= 1'b0;
      end else if (scan_active_q) begin
        scan_overlap_q <= scan_overlap_q || step_overlap(
            entries_q, scan_step_q, scan_buffer_q, scan_low_q, scan_high_q
        );
        scan_step_q <= scan_step_q + 1'b1;
        if (scan_step_q == StepW'(ScanSteps - 1)) begin
          scan_active_q <= 1'b0;
          range_done_q  <= 1'b1;
        end
      end
    end
  end

  assign range_done_o = range_done_q;
  assign range_ok_o   = scan_inside_q && !(scan_need_overlap_q && scan_overlap_q);

  // Flag updates name one buffer per source
  `STG_ASSERT(
      no_set_clear_new_data,
      !(set_new_data_i.valid && clear_new_data_i.valid && set_new_data_i.buffer == clear_new_data_i.buffer))
  `STG_ASSERT(table_stable_during_scan, !(scan_active_q && table_wr_i.valid))

endmodule

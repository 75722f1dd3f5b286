// Host interface status vectors

module stg_host_if_status
  import stg_pkg::*;
#(
    parameter int unsigned SyncIdWords = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  stg_tb_t                            tb_i,
    input  logic             [StaticSlotW-1:0] static_slots_i,
    input  stg_slot_result_t                   slot_result_i,
    input  logic                               slot_result_valid_i,
    input  stg_sync_evt_t                      reading_i,
    input  logic                               cs_sample_i,
    input  stg_cs_status_t                     cs_status_i,
    // counter clears, one per channel and byte lane
    input  logic             [            2:0] chan_err_clear_i   [NumChannels],
    output logic             [           31:0] chan_err_o         [NumChannels],
    output logic                               chan_err_inc_o,
    output logic             [           31:0] chan_slot_o        [NumChannels],
    output logic             [           31:0] sync_count_o,
    output logic             [           31:0] offset_history_o,
    output logic             [           31:0] sync_id_even_o     [SyncIdWords],
    output logic             [           31:0] sync_id_odd_o      [SyncIdWords]
);

  `include "stg_assert.svh"

  localparam int unsigned NumKinds = 3;
  localparam int unsigned CountW = 8;
  localparam int unsigned ListW = 4;
  localparam int unsigned KindSyntax = 0;
  localparam int unsigned KindContent = 1;
  localparam int unsigned KindBoundary = 2;

  // Channel error counters
  logic static_result;
  logic [NumKinds-1:0] hit[NumChannels];
  logic [CountW-1:0] err_count_d[NumChannels][NumKinds];
  logic [CountW-1:0] err_count_q[NumChannels][NumKinds];
  logic [NumChannels*NumKinds-1:0] increment;

  // Last static slot per channel
  stg_chan_status_t chan_status[NumChannels];
  logic [31:0] chan_slot_q[NumChannels];

  // Sync frame lists
  logic clear_work;
  logic [ListW-1:0] work_count_q;
  logic [StaticSlotW-1:0] work_id_q[MaxSyncSlots];
  logic collect_odd_q;
  logic [CycleW-1:0] collect_cycle_q;
  logic [ListW-1:0] even_count_q;
  logic [ListW-1:0] odd_count_q;
  logic [CycleW-1:0] even_cycle_q;
  logic [CycleW-1:0] odd_cycle_q;
  logic [StaticSlotW-1:0] even_id_q[MaxSyncSlots];
  logic [StaticSlotW-1:0] odd_id_q[MaxSyncSlots];
  logic signed [CorrW-1:0] even_offset_q;
  logic signed [CorrW-1:0] odd_offset_q;

  // Take static slot results only, whatever else the result stream carries
  assign static_result = slot_result_valid_i && tb_i.running &&
      slot_result_i.slot_id <= SlotW'(static_slots_i);

  assign chan_status[ChA] = slot_result_i.status_a;
  assign chan_status[ChB] = slot_result_i.status_b;

  // Count errors per channel, a clear in the same clock counting first
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      hit[ch][KindSyntax]   = static_result && chan_status[ch].syntax_err;
      hit[ch][KindContent]  = static_result && chan_status[ch].content_err;
      hit[ch][KindBoundary] = static_result && chan_status[ch].boundary_err;
      for (int kind = 0; kind < NumKinds; kind++) begin
        err_count_d[ch][kind] = chan_err_clear_i[ch][kind] ? '0 : err_count_q[ch][kind];
        increment[ch*NumKinds+kind] = hit[ch][kind] && err_count_d[ch][kind] != '1;
        if (increment[ch*NumKinds+kind]) begin
          err_count_d[ch][kind] = err_count_d[ch][kind] + 1'b1;
        end
      end
    end
  end

  // Clear the working sync list at each cycle start and once it is published
  assign clear_work = cs_sample_i || tb_i.cycle_start || !tb_i.running;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        for (int kind = 0; kind < NumKinds; kind++) begin
          err_count_q[ch][kind] <= '0;
        end
        chan_slot_q[ch] <= '0;
      end
      work_count_q <= '0;
      collect_odd_q <= 1'b0;
      collect_cycle_q <= '0;
      even_count_q <= '0;
      odd_count_q <= '0;
      even_cycle_q <= '0;
      odd_cycle_q <= '0;
      for (int index = 0; index < MaxSyncSlots; index++) begin
        work_id_q[index] <= '0;
        even_id_q[index] <= '0;
        odd_id_q[index]  <= '0;
      end
      even_offset_q <= '0;
      odd_offset_q  <= '0;
    end else begin
      err_count_q <= err_count_d;

      // Keep the last static slot with a status on each channel
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (static_result && chan_status[ch] != '0) begin
          chan_slot_q[ch] <= {9'b0, slot_result_i.cycle, chan_status[ch], slot_result_i.slot_id};
        end
      end

      // Note the parity of the cycle whose readings are collected
      if (tb_i.running && tb_i.static_end) begin
        collect_odd_q   <= tb_i.cycle[0];
        collect_cycle_q <= tb_i.cycle;
      end

      // Publish the list and the offset with the clock sync flags
      if (cs_sample_i) begin
        for (int index = 0; index < MaxSyncSlots; index++) begin
          if (collect_odd_q) begin
            odd_id_q[index] <= ListW'(index) < work_count_q ? work_id_q[index] : '0;
          end else begin
            even_id_q[index] <= ListW'(index) < work_count_q ? work_id_q[index] : '0;
          end
        end
        if (collect_odd_q) begin
          odd_count_q  <= work_count_q;
          odd_cycle_q  <= collect_cycle_q;
          odd_offset_q <= cs_status_i.offset;
        end else begin
          even_count_q  <= work_count_q;
          even_cycle_q  <= collect_cycle_q;
          even_offset_q <= cs_status_i.offset;
        end
      end

      // Collect the slot IDs of the readings in arrival order
      if (clear_work) begin
        work_count_q <= '0;
      end else if (reading_i.valid && work_count_q < ListW'(MaxSyncSlots)) begin
        work_id_q[work_count_q] <= reading_i.slot;
        work_count_q <= work_count_q + 1'b1;
      end
    end
  end

  // Assemble the register words
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      chan_err_o[ch] = {
        8'b0,
        err_count_q[ch][KindBoundary],
        err_count_q[ch][KindContent],
        err_count_q[ch][KindSyntax]
      };
    end
    for (int word = 0; word < SyncIdWords; word++) begin
      sync_id_even_o[word] = '0;
      sync_id_odd_o[word] = '0;
      sync_id_even_o[word][StaticSlotW-1:0] = even_id_q[2*word];
      sync_id_odd_o[word][StaticSlotW-1:0] = odd_id_q[2*word];
      if (2 * word + 1 < MaxSyncSlots) begin
        sync_id_even_o[word][16+:StaticSlotW] = even_id_q[2*word+1];
        sync_id_odd_o[word][16+:StaticSlotW]  = odd_id_q[2*word+1];
      end
    end
  end

  assign chan_err_inc_o = |increment;
  assign chan_slot_o = chan_slot_q;
  assign sync_count_o = {
    2'b0, odd_cycle_q, 2'b0, even_cycle_q, 4'b0, odd_count_q, 4'b0, even_count_q
  };
  assign offset_history_o = {odd_offset_q, even_offset_q};

  // Leave out fields the status vectors do not show
  logic unused_inputs;
  assign unused_inputs = ^{tb_i, slot_result_i, reading_i, cs_status_i};

  // Check that no reading meets the clear at a cycle start, where it would be lost
  `STG_ASSERT(ReadingNotAtCycleStart, !(reading_i.valid && tb_i.cycle_start))

endmodule

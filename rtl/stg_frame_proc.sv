// Frame processing

module stg_frame_proc
  import stg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    input  stg_cfg_t               cfg_i,
    input  stg_tb_t                tb_i,
    input  stg_poc_ctrl_t          poc_i,
    input  stg_dec_evt_t           dec_evt_i          [NumChannels],
    input  logic             [1:0] own_tx_i,
    input  logic             [1:0] own_crc_inverted_i,
    // An open port reads as no dynamic slot
    input  stg_dyn_slot_t          dyn_slot_i         [NumChannels],
    output stg_tbuf_wr_t           tbuf_wr_o          [NumChannels],
    output stg_slot_result_t       slot_result_o,
    output logic                   slot_result_valid_o,
    input  logic                   slot_result_ready_i,
    output stg_sync_evt_t          sync_evt_o,
    output stg_frame_evt_t         frame_evt_o,
    output logic             [1:0] mts_rx_o
);

  `include "stg_assert.svh"

  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultIndexW = $clog2(ResultDepth);

  localparam logic signed [DevW-1:0] DevMax = {1'b0, {(DevW - 1) {1'b1}}};
  localparam logic signed [DevW-1:0] DevMin = {1'b1, {(DevW - 1) {1'b0}}};

  logic                               in_static;
  logic                               in_static_q;
  logic             [StaticSlotW-1:0] slot_q;
  logic             [     CycleW-1:0] cycle_q;
  logic                               slot_end;
  logic             [NumChannels-1:0] in_slot;
  logic             [NumChannels-1:0] chan_start;
  logic             [      SlotW-1:0] chan_slot      [NumChannels];
  logic             [NumChannels-1:0] dyn_stop;
  logic                               dyn_joint;
  logic             [            1:0] mts_rx_q;

  stg_chan_status_t                   status         [NumChannels];
  stg_header_t                        slot_header    [NumChannels];
  logic             [     StampW-1:0] slot_ap_stamp  [NumChannels];
  logic             [NumChannels-1:0] sync_frame;
  logic             [NumChannels-1:0] evt_pending;
  logic             [NumChannels-1:0] evt_scheduled;
  logic             [NumChannels-1:0] evt_own;
  stg_header_t                        evt_header     [NumChannels];
  logic             [     StampW-1:0] evt_ap_stamp   [NumChannels];
  logic             [           63:0] evt_vector     [NumChannels];
  logic             [NumChannels-1:0] evt_take;
  logic             [            7:0] delay_comp     [NumChannels];

  stg_slot_result_t                   result_fifo_q  [ResultDepth];
  logic             [ResultIndexW-1:0] result_head_q;
  logic             [ResultIndexW:0]   result_count_q;
  stg_slot_result_t                   push_result    [2];
  logic             [            1:0] push_valid;
  logic                               result_pop;
  logic                               result_overflow;
  stg_slot_result_t                   result_d;
  logic                               sync_stage_q;
  logic             [NumChannels-1:0] sync_cand_q;
  logic             [     StampW-1:0] sync_diff_q    [NumChannels];
  logic             [StaticSlotW-1:0] sync_slot_q;
  logic                               sync_odd_q;
  logic signed      [       DevW-1:0] deviation      [NumChannels];
  stg_sync_evt_t                      sync_evt_q;
  stg_sync_evt_t                      sync_evt_d;
  stg_frame_evt_t                     frame_evt_q;
  stg_frame_evt_t                     frame_evt_d;

  // Leave the protocol state and most of the configuration unused
  logic                               unused_inputs;
  assign unused_inputs = ^{poc_i, cfg_i, tb_i};

  // Find the static slots and remember the slot that is about to end
  assign in_static = tb_i.running && tb_i.segment == SEG_STATIC && tb_i.slot != '0;
  assign slot_end = tb_i.slot_end && in_static_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_static_q <= 1'b0;
      slot_q      <= '0;
      cycle_q     <= '0;
    end else begin
      in_static_q <= in_static;
      slot_q      <= tb_i.slot;
      cycle_q     <= tb_i.cycle;
    end
  end

  assign delay_comp[ChA] = cfg_i.delay_comp_a;
  assign delay_comp[ChB] = cfg_i.delay_comp_b;

  // Give each channel its static slot or its own dynamic slot
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      in_slot[ch]    = in_static || dyn_slot_i[ch].open;
      chan_start[ch] = in_static ? tb_i.slot_start : dyn_slot_i[ch].start;
      chan_slot[ch]  = in_static ? SlotW'(tb_i.slot) : dyn_slot_i[ch].slot_id;
      dyn_stop[ch]   = dyn_slot_i[ch].stop;
    end
  end

  // Process each channel
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    stg_frame_proc_chan u_chan (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n_i),
        .node_id_i      (cfg_i.node_id),
        .tss_len_i      (cfg_i.tss_len),
        .delay_comp_i   (delay_comp[ch]),
        .in_slot_i      (in_slot[ch]),
        .dynamic_i      (!in_static),
        .slot_start_i   (chan_start[ch]),
        .slot_id_i      (chan_slot[ch]),
        .cycle_i        (tb_i.cycle),
        .dec_evt_i      (dec_evt_i[ch]),
        .own_tx_i       (own_tx_i[ch]),
        .own_crc_inverted_i(own_crc_inverted_i[ch]),
        .tbuf_wr_o      (tbuf_wr_o[ch]),
        .status_o       (status[ch]),
        .slot_header_o  (slot_header[ch]),
        .slot_ap_stamp_o(slot_ap_stamp[ch]),
        .sync_frame_o   (sync_frame[ch]),
        .evt_pending_o  (evt_pending[ch]),
        .evt_scheduled_o(evt_scheduled[ch]),
        .evt_own_o      (evt_own[ch]),
        .evt_header_o   (evt_header[ch]),
        .evt_ap_stamp_o (evt_ap_stamp[ch]),
        .evt_vector_o   (evt_vector[ch]),
        .evt_take_i     (evt_take[ch])
    );
  end

  // Choose channel A when it has a valid frame, else B
  always_comb begin
    result_d          = '0;
    result_d.slot_id  = SlotW'(slot_q);
    result_d.cycle    = cycle_q;
    result_d.status_a = status[ChA];
    result_d.status_b = status[ChB];
    if (status[ChA].valid_frame) begin
      result_d.channel   = 1'b0;
      result_d.header    = slot_header[ChA];
      result_d.delivered = !slot_header[ChA].null_frame;
    end else if (status[ChB].valid_frame) begin
      result_d.channel   = 1'b1;
      result_d.header    = slot_header[ChB];
      result_d.delivered = !slot_header[ChB].null_frame;
    end
  end

  // Form dynamic results, one for both channels when their slots end together with one ID
  assign dyn_joint = dyn_stop == 2'b11 && dyn_slot_i[ChA].slot_id == dyn_slot_i[ChB].slot_id;

  always_comb begin
    push_valid     = '0;
    push_result[0] = result_d;
    push_result[1] = '0;
    if (slot_end) begin
      push_valid[0] = 1'b1;
    end else if (dyn_joint) begin
      push_valid[0]          = 1'b1;
      push_result[0].slot_id = dyn_slot_i[ChA].slot_id;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        push_result[ch]         = '0;
        push_result[ch].slot_id = dyn_slot_i[ch].slot_id;
        push_result[ch].cycle   = cycle_q;
        if (dyn_stop[ch]) begin
          push_valid[ch] = 1'b1;
          if (ch == ChA) begin
            push_result[ch].status_a = status[ChA];
          end else begin
            push_result[ch].status_b = status[ChB];
          end
          if (status[ch].valid_frame) begin
            push_result[ch].channel   = 1'(ch);
            push_result[ch].header    = slot_header[ch];
            push_result[ch].delivered = !slot_header[ch].null_frame;
          end
        end
      end
    end
  end

  // Queue the slot results until the message handler takes them
  assign result_pop = slot_result_valid_o && slot_result_ready_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    logic [ResultIndexW-1:0] tail;
    logic [  ResultIndexW:0] count;
    if (!rst_n_i) begin
      for (int i = 0; i < ResultDepth; i++) begin
        result_fifo_q[i] <= '0;
      end
      result_head_q  <= '0;
      result_count_q <= '0;
    end else begin
      tail  = result_head_q + result_count_q[ResultIndexW-1:0];
      count = result_count_q - (ResultIndexW + 1)'(result_pop);
      if (result_pop) begin
        result_head_q <= result_head_q + 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (push_valid[p] && count < (ResultIndexW + 1)'(ResultDepth)) begin
          result_fifo_q[tail] <= push_result[p];
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      result_count_q <= count;
    end
  end

  always_comb begin
    logic [ResultIndexW:0] room;
    room = (ResultIndexW + 1)'(ResultDepth) - result_count_q +
        (ResultIndexW + 1)'(result_pop);
    result_overflow = (ResultIndexW + 1)'(push_valid[0]) + (ResultIndexW + 1)'(push_valid[1]) >
        room;
  end

  assign slot_result_o       = result_fifo_q[result_head_q];
  assign slot_result_valid_o = result_count_q != '0;

  // Flag media test symbols received in the symbol window
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mts_rx_q <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        mts_rx_q[ch] <= dec_evt_i[ch].symbol_cas && tb_i.running && tb_i.segment == SEG_SYMBOL;
      end
    end
  end

  assign mts_rx_o = mts_rx_q;

  // Take the deviations at slot end
  // The time base still holds the action point of the ending slot on this clock.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_stage_q <= 1'b0;
      sync_cand_q  <= '0;
      sync_diff_q  <= '{default: '0};
      sync_slot_q  <= '0;
      sync_odd_q   <= 1'b0;
    end else begin
      sync_stage_q <= slot_end && sync_frame != '0;
      if (slot_end) begin
        sync_cand_q <= sync_frame;
        sync_slot_q <= slot_q;
        sync_odd_q  <= cycle_q[0];
        for (int ch = 0; ch < NumChannels; ch++) begin
          sync_diff_q[ch] <= slot_ap_stamp[ch] - tb_i.ap_stamp;
        end
      end
    end
  end

  // Saturate each deviation and keep the smaller one
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (sync_diff_q[ch][StampW-1:DevW-1] == '0 || sync_diff_q[ch][StampW-1:DevW-1] == '1) begin
        deviation[ch] = sync_diff_q[ch][DevW-1:0];
      end else begin
        deviation[ch] = sync_diff_q[ch][StampW-1] ? DevMin : DevMax;
      end
    end
    sync_evt_d       = '0;
    sync_evt_d.valid = sync_stage_q;
    sync_evt_d.slot  = sync_slot_q;
    sync_evt_d.odd   = sync_odd_q;
    if (sync_cand_q == 2'b11) begin
      sync_evt_d.deviation = deviation[ChA] < deviation[ChB] ? deviation[ChA] : deviation[ChB];
    end else if (sync_cand_q[ChA]) begin
      sync_evt_d.deviation = deviation[ChA];
    end else begin
      sync_evt_d.deviation = deviation[ChB];
    end
  end

  // Pass one frame event per clock, channel A first
  always_comb begin
    evt_take    = '0;
    frame_evt_d = '0;
    if (evt_pending[ChA]) begin
      evt_take[ChA] = 1'b1;
    end else if (evt_pending[ChB]) begin
      evt_take[ChB] = 1'b1;
    end
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (evt_take[ch]) begin
        frame_evt_d.valid     = 1'b1;
        frame_evt_d.channel   = 1'(ch);
        frame_evt_d.scheduled = evt_scheduled[ch];
        frame_evt_d.own       = evt_own[ch];
        frame_evt_d.header    = evt_header[ch];
        frame_evt_d.ap_stamp  = evt_ap_stamp[ch];
        frame_evt_d.vector    = evt_vector[ch];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_evt_q  <= '0;
      frame_evt_q <= '0;
    end else begin
      sync_evt_q  <= sync_evt_d;
      frame_evt_q <= frame_evt_d;
    end
  end

  assign sync_evt_o  = sync_evt_q;
  assign frame_evt_o = frame_evt_q;

  // Check the slot result handoff
  `STG_ASSERT(slot_result_no_overrun, !result_overflow)
  `STG_ASSERT(static_dynamic_apart, !(slot_end && dyn_stop != '0))
  `STG_ASSERT(slot_result_held,
              slot_result_valid_o && !slot_result_ready_i |=> slot_result_valid_o && $stable
              (slot_result_o))

endmodule

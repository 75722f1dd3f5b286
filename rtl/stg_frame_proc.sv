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
    output stg_tbuf_wr_t           tbuf_wr_o          [NumChannels],
    output stg_slot_result_t       slot_result_o,
    output logic                   slot_result_valid_o,
    input  logic                   slot_result_ready_i,
    output stg_sync_evt_t          sync_evt_o,
    output stg_frame_evt_t         frame_evt_o
);

  `include "stg_assert.svh"

  localparam logic signed [DevW-1:0] DevMax = {1'b0, {(DevW - 1) {1'b1}}};
  localparam logic signed [DevW-1:0] DevMin = {1'b1, {(DevW - 1) {1'b0}}};

  logic                               in_static;
  logic                               in_static_q;
  logic             [StaticSlotW-1:0] slot_q;
  logic             [     CycleW-1:0] cycle_q;
  logic                               slot_end;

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

  stg_slot_result_t                   result_q;
  stg_slot_result_t                   result_d;
  logic                               result_valid_q;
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

  // Process each channel
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_chan
    stg_frame_proc_chan u_chan (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n_i),
        .node_id_i      (cfg_i.node_id),
        .tss_len_i      (cfg_i.tss_len),
        .delay_comp_i   (delay_comp[ch]),
        .static_i       (in_static),
        .slot_start_i   (tb_i.slot_start),
        .slot_i         (tb_i.slot),
        .cycle_i        (tb_i.cycle),
        .dec_evt_i      (dec_evt_i[ch]),
        .own_tx_i       (own_tx_i[ch]),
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

  // Hold the slot result until the message handler takes it
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      result_q       <= '0;
      result_valid_q <= 1'b0;
    end else if (slot_end) begin
      result_q       <= result_d;
      result_valid_q <= 1'b1;
    end else if (slot_result_ready_i) begin
      result_valid_q <= 1'b0;
    end
  end

  assign slot_result_o       = result_q;
  assign slot_result_valid_o = result_valid_q;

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
  `STG_ASSERT(slot_result_no_overrun, slot_end |-> !slot_result_valid_o || slot_result_ready_i)
  `STG_ASSERT(slot_result_held,
              slot_result_valid_o && !slot_result_ready_i |=> slot_result_valid_o && $stable
              (slot_result_o))

endmodule

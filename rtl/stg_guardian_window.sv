// Guardian windows and enables

module stg_guardian_window
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  stg_bg_state_e                   state_i,
    input  stg_gd_pos_t                     pos_i,
    input  logic          [    GdSlotW-1:0] key_slot_i,
    input  logic          [NumChannels-1:0] dyn_perm_i,
    input  logic          [NumChannels-1:0] symbol_perm_i,
    input  logic          [   SlotPosW-1:0] owner_open_i,
    input  logic          [   SlotPosW-1:0] shadow_open_i,
    input  logic          [   SlotPosW-1:0] window_close_i,
    input  logic          [       PosW-1:0] dyn_end_i,
    input  logic          [       PosW-1:0] symbol_end_i,
    input  logic          [NumChannels-1:0] idle_i,
    input  logic                            startup_open_i,
    input  logic          [NumChannels-1:0] babble_i,
    output logic          [NumChannels-1:0] bgen_n_o
);

  `include "stg_assert.svh"

  // Compare the position with the window edges
  logic in_owner;
  logic in_shadow;
  logic in_dyn;
  logic in_symbol;
  logic key_slot;
  logic [NumChannels-1:0] allow;

  assign in_owner = pos_i.running && pos_i.in_static && pos_i.slot_pos >= owner_open_i &&
      pos_i.slot_pos < window_close_i;
  assign in_shadow = pos_i.running && pos_i.in_static && pos_i.slot_pos >= shadow_open_i &&
      pos_i.slot_pos < window_close_i;
  assign in_dyn = pos_i.running && !pos_i.in_static && pos_i.rest_pos < dyn_end_i;
  assign in_symbol = pos_i.running && !pos_i.in_static && pos_i.rest_pos >= dyn_end_i &&
      pos_i.rest_pos < symbol_end_i;
  assign key_slot = (pos_i.slot == key_slot_i);

  // Track a channel idle from the slot start until a shadow window opens
  // Activity inside the open window is the shadow's own frame, so it no longer closes it.
  logic [NumChannels-1:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      quiet_q <= '0;
    end else if (pos_i.slot_start) begin
      quiet_q <= idle_i;
    end else begin
      quiet_q <= quiet_q & (idle_i | {NumChannels{in_shadow}});
    end
  end

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic [1:0] code;
      logic open_static;
      logic open_segment;
      code = pos_i.code[2*ch+:2];
      open_static = (code == BG_SLOT_OWNER && in_owner) ||
          (code == BG_SLOT_SHADOW && in_shadow && quiet_q[ch]);
      open_segment = (dyn_perm_i[ch] && in_dyn) || (symbol_perm_i[ch] && in_symbol);
      allow[ch] = !babble_i[ch] && (startup_open_i ||
          (state_i == BG_SYNC && (open_static || open_segment)) ||
          (state_i == BG_PROVISIONAL && key_slot && code == BG_SLOT_OWNER && in_owner));
    end
  end

  // Register the decision, then drive the enables from flops
  logic [NumChannels-1:0] allow_q;
  logic [NumChannels-1:0] bgen_n_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      allow_q  <= '0;
      bgen_n_q <= '1;
    end else begin
      allow_q  <= allow;
      bgen_n_q <= ~allow_q;
    end
  end

  assign bgen_n_o = bgen_n_q;

  // Enable only inside a window of the guardian's own schedule, two ticks after it
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_check
    logic [1:0] code;
    logic owner_window;
    logic shadow_window;
    logic segment_window;
    logic window;

    assign code = pos_i.code[2*ch+:2];
    assign owner_window = pos_i.running && pos_i.in_static && code == BG_SLOT_OWNER &&
        owner_open_i <= pos_i.slot_pos && pos_i.slot_pos < window_close_i;
    assign shadow_window = pos_i.running && pos_i.in_static && code == BG_SLOT_SHADOW &&
        shadow_open_i <= pos_i.slot_pos && pos_i.slot_pos < window_close_i && quiet_q[ch];
    assign segment_window = pos_i.running && !pos_i.in_static &&
        ((dyn_perm_i[ch] && pos_i.rest_pos < dyn_end_i) ||
         (symbol_perm_i[ch] && dyn_end_i <= pos_i.rest_pos && pos_i.rest_pos < symbol_end_i));
    assign window = !babble_i[ch] && (startup_open_i ||
        (state_i == BG_SYNC && (owner_window || shadow_window || segment_window)) ||
        (state_i == BG_PROVISIONAL && owner_window && pos_i.slot == key_slot_i));

`ifndef SYNTHESIS
    // Delay the window condition in flops, because $past of this net misfires in Verilator
    logic window_q1;
    logic window_q2;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        window_q1 <= 1'b0;
        window_q2 <= 1'b0;
      end else begin
        window_q1 <= window;
        window_q2 <= window_q1;
      end
    end

    `STG_ASSERT(bgen_in_window, !bgen_n_o[ch] |-> window_q2)
`endif
  end

  `STG_ASSERT(blocked_unarmed,
              state_i inside {BG_UNARMED, BG_BLOCKED} && !startup_open_i |-> ##2 bgen_n_o == '1)

endmodule

// Guardian window check

module guardian_window_check
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_n_i,
    input logic [            2:0] state_i,
    input logic                   running_i,
    input logic                   in_static_i,
    input logic [    GdSlotW-1:0] slot_i,
    input logic [   SlotPosW-1:0] slot_pos_i,
    input logic [       PosW-1:0] rest_pos_i,
    input logic                   slot_start_i,
    input logic [      CodeW-1:0] code_i,
    input logic [    GdSlotW-1:0] key_slot_i,
    input logic [NumChannels-1:0] dyn_perm_i,
    input logic [NumChannels-1:0] symbol_perm_i,
    input logic [   SlotPosW-1:0] owner_open_i,
    input logic [   SlotPosW-1:0] shadow_open_i,
    input logic [   SlotPosW-1:0] window_close_i,
    input logic [       PosW-1:0] dyn_end_i,
    input logic [       PosW-1:0] symbol_end_i,
    input logic [NumChannels-1:0] idle_i,
    input logic                   startup_open_i,
    input logic [NumChannels-1:0] babble_i
);

  // Start in reset, then let the reset move freely
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n_i);
  end

  // Guardian windows on any sequence of time base positions
  stg_gd_pos_t pos;
  logic [NumChannels-1:0] bgen_n;

  assign pos.running = running_i;
  assign pos.in_static = in_static_i;
  assign pos.slot = slot_i;
  assign pos.slot_pos = slot_pos_i;
  assign pos.rest_pos = rest_pos_i;
  assign pos.slot_start = slot_start_i;
  assign pos.code = code_i;

  stg_guardian_window u_window (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .state_i       (stg_bg_state_e'(state_i)),
      .pos_i         (pos),
      .key_slot_i    (key_slot_i),
      .dyn_perm_i    (dyn_perm_i),
      .symbol_perm_i (symbol_perm_i),
      .owner_open_i  (owner_open_i),
      .shadow_open_i (shadow_open_i),
      .window_close_i(window_close_i),
      .dyn_end_i     (dyn_end_i),
      .symbol_end_i  (symbol_end_i),
      .idle_i        (idle_i),
      .startup_open_i(startup_open_i),
      .babble_i      (babble_i),
      .bgen_n_o      (bgen_n)
  );

  // Channel idle from the slot start until the shadow window opens, as the protocol states it
  logic [NumChannels-1:0] quiet_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      quiet_q <= '0;
    end else if (slot_start_i) begin
      quiet_q <= idle_i;
    end else begin
      quiet_q <= quiet_q & (idle_i | {NumChannels{running_i && in_static_i &&
          shadow_open_i <= slot_pos_i && slot_pos_i < window_close_i}});
    end
  end

  // Window condition from the guardian's state, written from the protocol's table
  logic [NumChannels-1:0] window;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic [1:0] code;
      logic owner;
      logic shadow;
      logic dynamic;
      logic symbol;
      code = code_i[2*ch+:2];
      owner = running_i && in_static_i && code == 2'd1 &&
          owner_open_i <= slot_pos_i && slot_pos_i < window_close_i;
      shadow = running_i && in_static_i && code == 2'd2 && quiet_q[ch] &&
          shadow_open_i <= slot_pos_i && slot_pos_i < window_close_i;
      dynamic = running_i && !in_static_i && dyn_perm_i[ch] && rest_pos_i < dyn_end_i;
      symbol = running_i && !in_static_i && symbol_perm_i[ch] && dyn_end_i <= rest_pos_i &&
          rest_pos_i < symbol_end_i;
      window[ch] = !babble_i[ch] && (startup_open_i ||
          (state_i == 3'd3 && (owner || shadow || dynamic || symbol)) ||
          (state_i == 3'd2 && owner && slot_i == key_slot_i));
    end
  end

  // Delay the condition by the two ticks of the enable pipeline
  logic [NumChannels-1:0] window_q1;
  logic [NumChannels-1:0] window_q2;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      window_q1 <= '0;
      window_q2 <= '0;
    end else begin
      window_q1 <= window;
      window_q2 <= window_q1;
    end
  end

  // bgen_n_o is low exactly inside a window, and never outside one
  assert property (@(posedge clk_i) bgen_n[0] == !window_q2[0]);
  assert property (@(posedge clk_i) bgen_n[1] == !window_q2[1]);

  // Reach an open window on each channel and a blocked one
  cover property (@(posedge clk_i) rst_n_i && !bgen_n[0] && state_i == 3'd3);
  cover property (@(posedge clk_i) rst_n_i && !bgen_n[1] && state_i == 3'd2);

endmodule

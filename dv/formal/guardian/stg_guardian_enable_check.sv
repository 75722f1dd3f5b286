// Guardian enables against the configured windows

module stg_guardian_enable_check
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input logic                                bg_clk_i,
    input logic                                bg_rst_n,
    input stg_gd_cfg_t                         cfg,
    input stg_gd_derived_t                     derived,
    input stg_bg_state_e                       state,
    input stg_gd_pos_t                         pos,
    input logic                                table_a_en,
    input logic                                table_a_we,
    input logic            [TableRamAddrW-1:0] table_a_addr,
    input logic            [             31:0] table_a_wdata,
    input logic            [  NumChannels-1:0] bgen_n_o
);

  `include "stg_assert.svh"

  // Keep a copy of the slot table from its write port
  logic [TableRamWords-1:0][31:0] table_q;

  always_ff @(posedge bg_clk_i or negedge bg_rst_n) begin
    if (!bg_rst_n) begin
      table_q <= '0;
    end else if (table_a_en && table_a_we) begin
      table_q[table_a_addr] <= table_a_wdata;
    end
  end

  // Configured window of each channel at the guardian's slot and position
  logic [NumChannels-1:0] permitted;
  logic [NumChannels-1:0] permitted_q1;
  logic [NumChannels-1:0] permitted_q2;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic [GdSlotW-1:0] index;
      logic [3:0] nibble;
      logic [1:0] code;
      logic owner;
      logic shadow;
      logic segment;
      index = pos.slot - 1'b1;
      nibble = table_q[index[GdSlotW-1:3]][4*index[2:0]+:4];
      code = (pos.slot != '0 && pos.slot <= cfg.static_slots) ? nibble[2*ch+:2] : BG_SLOT_CLOSED;
      owner = pos.running && pos.in_static && code == BG_SLOT_OWNER &&
          pos.slot_pos >= derived.owner_open && pos.slot_pos < derived.window_close;
      shadow = pos.running && pos.in_static && code == BG_SLOT_SHADOW &&
          pos.slot_pos >= derived.shadow_open && pos.slot_pos < derived.window_close;
      segment = pos.running && !pos.in_static &&
          ((cfg.dyn_perm[ch] && pos.rest_pos < derived.dyn_end) ||
           (cfg.symbol_perm[ch] && pos.rest_pos >= derived.dyn_end &&
            pos.rest_pos < derived.symbol_end));
      permitted[ch] = state == BG_UNSYNC || (state == BG_SYNC && (owner || shadow || segment)) ||
          (state == BG_PROVISIONAL && owner && pos.slot == cfg.key_slot);
    end
  end

  // Delay by the two ticks of the enable pipeline in flops, as $past misfires in Verilator here
  always_ff @(posedge bg_clk_i or negedge bg_rst_n) begin
    if (!bg_rst_n) begin
      permitted_q1 <= '0;
      permitted_q2 <= '0;
    end else begin
      permitted_q1 <= permitted;
      permitted_q2 <= permitted_q1;
    end
  end

  `STG_ASSERT_CLK(enable_a_in_configured_window, bg_clk_i, bg_rst_n,
                  !bgen_n_o[ChA] |-> permitted_q2[ChA])
  `STG_ASSERT_CLK(enable_b_in_configured_window, bg_clk_i, bg_rst_n,
                  !bgen_n_o[ChB] |-> permitted_q2[ChB])

endmodule

bind stg_guardian stg_guardian_enable_check u_enable_check (
    .bg_clk_i     (bg_clk_i),
    .bg_rst_n     (bg_rst_n),
    .cfg          (cfg),
    .derived      (derived),
    .state        (state),
    .pos          (pos),
    .table_a_en   (table_a_en),
    .table_a_we   (table_a_we),
    .table_a_addr (table_a_addr),
    .table_a_wdata(table_a_wdata),
    .bgen_n_o     (bgen_n_o)
);

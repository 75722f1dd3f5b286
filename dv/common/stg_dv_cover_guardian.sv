// Guardian cover points

// Bound into the guardian's synchronization unit, on bg_clk_i. A cycle start decision takes up
// to 20 ticks, so a violation within 24 ticks of a cycle start counts as a refused start and any
// other as a frame whose slot ID differs from the guardian's slot.
module stg_dv_cover_guardian
  import stg_pkg::*;
  import stg_guardian_pkg::*;
(
    input logic          clk_i,
    input logic          rst_n_i,
    input logic          take_i,
    input stg_bg_state_e state_o,
    input logic          violation_o
);

  localparam int unsigned StartTicks = 24;

  typedef enum logic {
    VIOLATION_FRAME = 1'b0,
    VIOLATION_START = 1'b1
  } violation_e;

  covergroup cg_guardian with function sample (stg_bg_state_e from, stg_bg_state_e to);
    cp_state: coverpoint to {
      bins unsync = {BG_UNSYNC};
      bins provisional = {BG_PROVISIONAL};
      bins sync = {BG_SYNC};
      bins blocked = {BG_BLOCKED};
    }
    cp_transition: coverpoint {from, to} {
      bins unarmed_to_unsync = {{BG_UNARMED, BG_UNSYNC}};
      bins unsync_to_sync = {{BG_UNSYNC, BG_SYNC}};
      bins blocked_to_sync = {{BG_BLOCKED, BG_SYNC}};
      bins unsync_to_provisional = {{BG_UNSYNC, BG_PROVISIONAL}};
      bins provisional_to_sync = {{BG_PROVISIONAL, BG_SYNC}};
      bins provisional_to_blocked = {{BG_PROVISIONAL, BG_BLOCKED}};
      bins sync_to_unsync = {{BG_SYNC, BG_UNSYNC}};
      bins blocked_to_unsync = {{BG_BLOCKED, BG_UNSYNC}};
    }
  endgroup

  covergroup cg_violation with function sample (violation_e kind, stg_bg_state_e state);
    cp_kind: coverpoint kind {
      bins frame_slot = {VIOLATION_FRAME};
      bins cycle_start = {VIOLATION_START};
    }
  endgroup

  cg_guardian    guardian_cg = new();
  cg_violation   violation_cg = new();
  stg_bg_state_e state_q;
  logic [4:0]    since_take_q;

  // Sample each state change and each violation with its kind
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= BG_UNARMED;
      since_take_q <= 5'(StartTicks);
    end else begin
      state_q <= state_o;
      if (take_i) since_take_q <= '0;
      else if (since_take_q != 5'(StartTicks)) since_take_q <= since_take_q + 5'd1;
      if (state_o != state_q) guardian_cg.sample(state_q, state_o);
      if (violation_o)
        violation_cg.sample(take_i || since_take_q < 5'(StartTicks) ? VIOLATION_START :
                            VIOLATION_FRAME, state_o);
    end
  end

endmodule

bind stg_guardian_sync stg_dv_cover_guardian u_dv_cover (
    .clk_i      (clk_i),
    .rst_n_i    (rst_n_i),
    .take_i     (take_i),
    .state_o    (state_o),
    .violation_o(violation_o)
);

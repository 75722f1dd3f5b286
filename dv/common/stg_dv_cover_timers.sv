// Timer cover points

// Bound into the timer unit of the host interface, whose firings have no port at the top of the
// host interface
module stg_dv_cover_timers (
    input logic       clk_i,
    input logic       rst_n_i,
    input logic [2:0] fire_o
);

  covergroup cg_timers with function sample (logic [1:0] timer);
    cp_timer: coverpoint timer {
      bins timer0 = {2'd0};
      bins timer1 = {2'd1};
      bins rel_timer = {2'd2};
    }
  endgroup

  cg_timers timers_cg = new();

  // Sample each timer that fires
  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int i = 0; i < 3; i++) if (fire_o[i]) timers_cg.sample(2'(i));
    end
  end

endmodule

bind stg_host_if_timers stg_dv_cover_timers u_dv_cover (
    .clk_i  (clk_i),
    .rst_n_i(rst_n_i),
    .fire_o (fire_o)
);

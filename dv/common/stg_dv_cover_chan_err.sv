// Channel error counter cover point

// Bound into the status unit of the host interface, whose counter increments have no port at the
// top of the host interface
module stg_dv_cover_chan_err (
    input logic clk_i,
    input logic rst_n_i,
    input logic chan_err_inc_o
);

  covergroup cg_chan_err with function sample (logic increment);
    cp_increment: coverpoint increment {bins chan_error = {1'b1};}
  endgroup

  cg_chan_err chan_err_cg = new();

  // Sample each increment of a channel error counter
  always_ff @(posedge clk_i) begin
    if (rst_n_i && chan_err_inc_o) chan_err_cg.sample(1'b1);
  end

endmodule

bind stg_host_if_status stg_dv_cover_chan_err u_dv_cover (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .chan_err_inc_o(chan_err_inc_o)
);

// Buffer lock cover points

// Bound into the message handler's lock unit. A host transfer that asks for a buffer lock meets
// that buffer free, held by a transmission on either channel, or asked for by a receive commit.
module stg_dv_cover_buffer
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n_i,
    input stg_buf_sel_t tx_held_o  [NumChannels][2],
    input stg_buf_sel_t host_req_i,
    input logic         host_gnt_o,
    input stg_buf_sel_t commit_req_i
);

  typedef enum logic [1:0] {
    BUFFER_FREE     = 2'd0,
    BUFFER_TRANSMIT = 2'd1,
    BUFFER_COMMIT   = 2'd2
  } buffer_state_e;

  covergroup cg_buffer with function sample (buffer_state_e state);
    cp_state: coverpoint state {
      bins free = {BUFFER_FREE};
      bins transmit_held = {BUFFER_TRANSMIT};
      bins commit_pending = {BUFFER_COMMIT};
    }
  endgroup

  cg_buffer buffer_cg = new();
  logic     host_req_q;

  function automatic buffer_state_e state_of(logic [BufW-1:0] buffer);
    for (int ch = 0; ch < NumChannels; ch++)
      for (int i = 0; i < 2; i++)
        if (tx_held_o[ch][i].valid && tx_held_o[ch][i].buffer == buffer) return BUFFER_TRANSMIT;
    if (commit_req_i.valid && commit_req_i.buffer == buffer) return BUFFER_COMMIT;
    return BUFFER_FREE;
  endfunction

  // Sample the state of the buffer when a host transfer first asks for its lock
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      host_req_q <= 1'b0;
    end else begin
      host_req_q <= host_req_i.valid && !host_gnt_o;
      if (host_req_i.valid && !host_req_q) buffer_cg.sample(state_of(host_req_i.buffer));
    end
  end

endmodule

bind stg_msg_locks stg_dv_cover_buffer u_dv_cover (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .tx_held_o   (tx_held_o),
    .host_req_i  (host_req_i),
    .host_gnt_o  (host_gnt_o),
    .commit_req_i(commit_req_i)
);

// Message RAM write-back cover points

// Bound into the message RAM arbiter. The queue is full when the queued write-backs and the
// reads in flight leave no room, so a read that asks waits for the write-back ahead of it.
module stg_dv_cover_wb
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n_i,
    input stg_ram_req_t req_i    [NumRamClients],
    input logic         read_room,
    input logic         wb_gnt,
    input logic         scrub_read
);

  typedef enum logic [1:0] {
    WB_WRITTEN   = 2'd0,
    WB_FULL      = 2'd1,
    WB_READ_HELD = 2'd2
  } wb_state_e;

  covergroup cg_wb with function sample (wb_state_e state);
    cp_state: coverpoint state {
      bins written = {WB_WRITTEN};
      bins full = {WB_FULL};
      bins read_held = {WB_READ_HELD};
    }
  endgroup

  cg_wb wb_cg = new();
  logic read_asked;

  always_comb begin
    read_asked = scrub_read;
    for (int c = 0; c < NumRamClients; c++) begin
      read_asked |= req_i[c].req && !req_i[c].write;
    end
  end

  // Sample each write-back, each clock without room, and each read held for it
  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      if (wb_gnt) wb_cg.sample(WB_WRITTEN);
      if (!read_room) wb_cg.sample(WB_FULL);
      if (!read_room && read_asked) wb_cg.sample(WB_READ_HELD);
    end
  end

endmodule

bind stg_msg_arbiter stg_dv_cover_wb u_dv_cover_wb (
    .clk_i     (clk_i),
    .rst_n_i   (rst_n_i),
    .req_i     (req_i),
    .read_room (read_room),
    .wb_gnt    (wb_gnt),
    .scrub_read(scrub_req.req)
);

// Message handler handoff proof harness

module msg_handoff_check
  import stg_pkg::*;
  import stg_msg_pkg::*;
(
    input logic             clk_i,
    input stg_poc_ctrl_t    poc_i,
    input stg_rbus_req_t    rbus_req_i,
    input stg_match_req_t   match_req_i,
    input stg_tx_release_t  tx_release_i       [NumChannels],
    input stg_fetch_req_t   fetch_req_i        [NumChannels],
    input stg_tbuf_wr_t     tbuf_wr_i          [NumChannels],
    input stg_slot_result_t slot_result_i,
    input logic             slot_result_valid_i,
    input stg_dyn_evt_t     dyn_evt_i
);

  // Two buffers of at most two data words in a message RAM of 16 words
  localparam int unsigned Buffers = 2;
  localparam int unsigned RamWords = 16;
  localparam int unsigned PayloadBytes = 8;
  localparam int unsigned PayloadWords = 2;
  localparam int unsigned DataBase = 4 * Buffers;

  // Hold reset for the first clock only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  stg_rbus_rsp_t  rbus_rsp;
  logic           match_ready;
  stg_match_rsp_t match_rsp;
  stg_fetch_rsp_t fetch_rsp         [NumChannels];
  logic           slot_result_ready;
  stg_mh_evt_t    evt;
  logic           inject_done;
  logic           init_busy;

  stg_msg_handler #(
      .Buffers     (Buffers),
      .RamWords    (RamWords),
      .PayloadBytes(PayloadBytes)
  ) u_handler (
      .clk_i              (clk_i),
      .rst_n_i            (started_q),
      .poc_i              (poc_i),
      .rbus_req_i         (rbus_req_i),
      .rbus_rsp_o         (rbus_rsp),
      .match_req_i        (match_req_i),
      .match_ready_o      (match_ready),
      .match_rsp_o        (match_rsp),
      .tx_release_i       (tx_release_i),
      .fetch_req_i        (fetch_req_i),
      .fetch_rsp_o        (fetch_rsp),
      .tbuf_wr_i          (tbuf_wr_i),
      .slot_result_i      (slot_result_i),
      .slot_result_valid_i(slot_result_valid_i),
      .slot_result_ready_o(slot_result_ready),
      .dyn_evt_i          (dyn_evt_i),
      .evt_o              (evt),
      .ecc_ctrl_i         ('0),
      .inject_done_o      (inject_done),
      .init_busy_o        (init_busy)
  );

  // Own record of the transmit locks, from the grants and releases, with a mark on each lock
  // that a match answer has reported to media access
  stg_buf_sel_t tx_q[NumChannels][2];
  logic [1:0] reported_q[NumChannels];
  logic [NumChannels-1:0] release_reported;
  logic [NumChannels-1:0] fetch_reported;
  logic [NumChannels-1:0] channel_full;

  // Media access and the encoders know a lock only from the match answer, and a release takes
  // the older of two locks on one buffer
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic release_old;
      logic fetch_old;
      release_old = tx_q[ch][0].valid && tx_q[ch][0].buffer == tx_release_i[ch].buffer;
      fetch_old = tx_q[ch][0].valid && tx_q[ch][0].buffer == fetch_req_i[ch].buffer;
      release_reported[ch] = release_old ? reported_q[ch][0] :
          tx_q[ch][1].valid && tx_q[ch][1].buffer == tx_release_i[ch].buffer && reported_q[ch][1];
      fetch_reported[ch] = (fetch_old && reported_q[ch][0]) ||
          (tx_q[ch][1].valid && tx_q[ch][1].buffer == fetch_req_i[ch].buffer && reported_q[ch][1]);
      channel_full[ch] = tx_q[ch][1].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        tx_q[ch][0] <= '0;
        tx_q[ch][1] <= '0;
        reported_q[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        stg_buf_sel_t held[2];
        logic [1:0] reported;
        held = tx_q[ch];
        reported = reported_q[ch];
        if (tx_release_i[ch].valid) begin
          if (held[0].valid && held[0].buffer == tx_release_i[ch].buffer) begin
            held[0]  = held[1];
            held[1]  = '0;
            reported = {1'b0, reported[1]};
          end else if (held[1].valid && held[1].buffer == tx_release_i[ch].buffer) begin
            held[1] = '0;
            reported[1] = 1'b0;
          end
        end
        if (u_handler.match_lock_gnt && u_handler.match_lock_req[ch].valid) begin
          if (!held[0].valid) begin
            held[0] = u_handler.match_lock_req[ch];
            reported[0] = 1'b0;
          end else begin
            held[1] = u_handler.match_lock_req[ch];
            reported[1] = 1'b0;
          end
        end
        if (match_rsp.valid) begin
          reported = {held[1].valid, held[0].valid};
        end
        tx_q[ch] <= held;
        reported_q[ch] <= reported;
      end
    end
  end

  // Requests as the host interface, media access, the encoders and frame processing make them
  logic                               rbus_wait_q = 1'b0;
  logic                               match_wait_q = 1'b0;
  logic                               result_wait_q = 1'b0;
  logic             [NumChannels-1:0] fetch_wait_q = '0;
  stg_rbus_req_t                      rbus_req_q;
  stg_match_req_t                     match_req_q;
  stg_slot_result_t                   result_q;
  stg_fetch_req_t                     fetch_req_q          [NumChannels];

  always_ff @(posedge clk_i) begin
    rbus_wait_q   <= started_q && rbus_req_i.valid && !rbus_rsp.valid;
    match_wait_q  <= started_q && match_req_i.valid && !match_ready;
    result_wait_q <= started_q && slot_result_valid_i && !slot_result_ready;
    rbus_req_q    <= rbus_req_i;
    match_req_q   <= match_req_i;
    result_q      <= slot_result_i;
    for (int ch = 0; ch < NumChannels; ch++) begin
      fetch_wait_q[ch] <= started_q && fetch_req_i[ch].valid && !fetch_rsp[ch].valid;
      fetch_req_q[ch]  <= fetch_req_i[ch];
    end
  end

  logic rbus_command;

  assign rbus_command = rbus_req_i.valid && rbus_req_i.write &&
      (rbus_req_i.addr == RegIbfCmd || rbus_req_i.addr == RegObfCmd);

  always_comb begin
    if (rbus_wait_q) assume (rbus_req_i == rbus_req_q);
    if (match_wait_q) assume (match_req_i == match_req_q);
    if (result_wait_q) assume (slot_result_valid_i && slot_result_i == result_q);
    if (slot_result_valid_i && slot_result_i.delivered) assume (!slot_result_i.header.null_frame);

    // Name only the buffers of the reduced size
    if (rbus_command) assume (rbus_req_i.wdata[BufW-1:0] < BufW'(Buffers));

    // Keep lengths to the largest payload and leave the pointer free, so that ranges can overlap
    if (u_handler.ibf_cmd.valid && u_handler.ibf_cmd.write_cfg) begin
      assume (u_handler.ibf_cmd.ptr.length <= LengthW'(2 * PayloadWords));
    end

    for (int ch = 0; ch < NumChannels; ch++) begin
      if (fetch_wait_q[ch]) assume (fetch_req_i[ch] == fetch_req_q[ch]);
      if (fetch_req_i[ch].valid) begin
        assume (fetch_reported[ch]);
        assume (WordCountW'(fetch_req_i[ch].word) < data_words(
            u_handler.entries[fetch_req_i[ch].buffer].length
        ));
      end
      if (tx_release_i[ch].valid) begin
        assume (release_reported[ch]);
        assume (!(fetch_req_i[ch].valid && !fetch_rsp[ch].valid &&
                  fetch_req_i[ch].buffer == tx_release_i[ch].buffer));
      end
      if (match_req_i.valid) assume (!channel_full[ch]);
    end
  end

  // Reach a fetch while an input transfer waits for its buffer, an output transfer read while a
  // commit waits for its buffer, and a data write through a disabled buffer refused for its
  // overlap with an enabled one
  logic data_fetched;
  logic data_copied_out;
  logic input_waits_for_fetch;
  logic commit_waits_for_output;
  logic overlap_refused;

  assign data_fetched = u_handler.ram_gnt[RamFetch] &&
      u_handler.ram_req[RamFetch].addr >= MsgRamAddrW'(DataBase);
  assign data_copied_out = u_handler.ram_gnt[RamHost] && !u_handler.ram_req[RamHost].write &&
      u_handler.ram_req[RamHost].addr >= MsgRamAddrW'(DataBase);
  assign input_waits_for_fetch = data_fetched && u_handler.u_xfer.input_q &&
      u_handler.host_lock_req.valid && u_handler.host_lock_req.buffer == fetch_req_i[ChA].buffer &&
      fetch_req_i[ChA].valid;
  assign commit_waits_for_output = data_copied_out && u_handler.commit_lock_req.valid &&
      u_handler.commit_lock_req.buffer == u_handler.host_lock_req.buffer;
  assign overlap_refused = u_handler.range_done && !u_handler.range_ok &&
      u_handler.u_table.scan_inside_q && !u_handler.range_req.write_cfg &&
      !u_handler.entries[u_handler.range_req.buffer].enable;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      cover (input_waits_for_fetch);
      cover (commit_waits_for_output);
      cover (overlap_refused);
    end
  end

endmodule

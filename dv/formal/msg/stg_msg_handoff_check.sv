// Atomic buffer handoff check

module stg_msg_handoff_check
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers,
    parameter int unsigned RamWords = MsgRamWords,
    parameter int unsigned PayloadWords = TbufWords,
    localparam int unsigned DataWordW = $clog2(PayloadWords),
    localparam int unsigned HostRamAddrW = DataWordW + 2
) (
    input logic                                clk_i,
    input logic                                rst_n_i,
    input stg_ram_req_t                        ram_req            [NumRamClients],
    input logic            [NumRamClients-1:0] ram_gnt,
    input stg_buf_sel_t                        host_lock_req,
    input logic                                host_lock_gnt,
    input logic                                host_lock_release,
    input stg_buf_sel_t                        commit_lock_req,
    input logic                                commit_lock_gnt,
    input logic                                commit_lock_release,
    input stg_buf_sel_t                        match_lock_req     [  NumChannels],
    input logic                                match_lock_gnt,
    input stg_match_rsp_t                      match_rsp_i,
    input stg_tx_release_t                     tx_release_i       [  NumChannels],
    input stg_fetch_req_t                      fetch_req_i        [  NumChannels],
    input stg_buf_entry_t                      entries            [      Buffers],
    input logic                                input_command,
    input logic                                input_half,
    input logic                                obf_host,
    input logic                                transfer_ram_en,
    input logic                                transfer_ram_we,
    input logic            [ HostRamAddrW-1:0] transfer_ram_addr,
    input logic                                host_ram_en,
    input logic                                host_ram_we,
    input logic            [ HostRamAddrW-1:0] host_ram_addr
);

  `include "stg_assert.svh"

  localparam int unsigned RamAddrW = $clog2(RamWords);

  typedef logic [RamWords-1:0] word_set_t;
  typedef logic [1:0][PayloadWords-1:0] half_set_t;
  typedef logic [MsgRamAddrW:0] range_bound_t;

  // Mark words by the RAM word that an address reaches, because a range past the end wraps
  function automatic logic [RamAddrW-1:0] word_of(input logic [MsgRamAddrW-1:0] addr);
    return addr[RamAddrW-1:0];
  endfunction

  // Message RAM accesses of this clock
  logic      transfer_write;
  logic      transfer_read;
  logic      commit_write;
  logic      fetch_read;
  logic      header_read;
  word_set_t written;

  assign transfer_write = ram_gnt[RamHost] && ram_req[RamHost].write;
  assign transfer_read  = ram_gnt[RamHost] && !ram_req[RamHost].write;
  assign commit_write   = ram_gnt[RamCommit] && ram_req[RamCommit].write;
  assign fetch_read     = ram_gnt[RamFetch] && !ram_req[RamFetch].write;
  assign header_read    = ram_gnt[RamHeader] && !ram_req[RamHeader].write;

  always_comb begin
    written = '0;
    if (transfer_write) begin
      written[word_of(ram_req[RamHost].addr)] = 1'b1;
    end
    if (commit_write) begin
      written[word_of(ram_req[RamCommit].addr)] = 1'b1;
    end
  end

  // Record the locks from their grants and releases
  logic host_held_q;
  logic commit_held_q;
  logic [BufW-1:0] host_buffer_q;
  logic [BufW-1:0] commit_buffer_q;
  stg_buf_sel_t tx_q[NumChannels][2];
  stg_buf_sel_t tx_d[NumChannels][2];

  // Words written by a transaction that still holds its lock
  word_set_t transfer_dirty_q;
  word_set_t commit_dirty_q;
  word_set_t dirty;

  assign dirty = transfer_dirty_q | commit_dirty_q;

  // Words a lock holder must not read, dirty at its grant or written since
  word_set_t transfer_stale_q;
  word_set_t tx_stale_q[NumChannels][2];
  word_set_t tx_stale_d[NumChannels][2];

  // A channel answered with no buffer gives back the lock of its match, which an uncorrectable
  // word 1 leaves behind with no release from media access
  logic [NumChannels-1:0] match_open_q;
  logic [NumChannels-1:0] match_missed;

  assign match_missed[0] = match_rsp_i.valid && match_open_q[0] && !match_rsp_i.tx_a.hit;
  assign match_missed[1] = match_rsp_i.valid && match_open_q[1] && !match_rsp_i.tx_b.hit;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      match_open_q <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (match_lock_gnt && match_lock_req[ch].valid) match_open_q[ch] <= 1'b1;
        else if (match_rsp_i.valid) match_open_q[ch] <= 1'b0;
      end
    end
  end

  always_comb begin
    tx_d = tx_q;
    tx_stale_d = tx_stale_q;
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int i = 0; i < 2; i++) begin
        tx_stale_d[ch][i] = tx_stale_q[ch][i] | written;
      end
      if (match_missed[ch]) begin
        if (tx_q[ch][1].valid) begin
          tx_d[ch][1] = '0;
          tx_stale_d[ch][1] = '0;
        end else begin
          tx_d[ch][0] = '0;
          tx_stale_d[ch][0] = '0;
        end
      end
      // Release from the locks left after the clear, which may fall in the same clock
      if (tx_release_i[ch].valid) begin
        if (tx_d[ch][0].valid && tx_d[ch][0].buffer == tx_release_i[ch].buffer) begin
          tx_d[ch][0] = tx_d[ch][1];
          tx_d[ch][1] = '0;
          tx_stale_d[ch][0] = tx_stale_d[ch][1];
          tx_stale_d[ch][1] = '0;
        end else if (tx_d[ch][1].valid && tx_d[ch][1].buffer == tx_release_i[ch].buffer) begin
          tx_d[ch][1] = '0;
          tx_stale_d[ch][1] = '0;
        end
      end
      if (match_lock_gnt && match_lock_req[ch].valid) begin
        if (!tx_d[ch][0].valid) begin
          tx_d[ch][0] = match_lock_req[ch];
          tx_stale_d[ch][0] = dirty | written;
        end else begin
          tx_d[ch][1] = match_lock_req[ch];
          tx_stale_d[ch][1] = dirty | written;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      host_held_q      <= 1'b0;
      commit_held_q    <= 1'b0;
      host_buffer_q    <= '0;
      commit_buffer_q  <= '0;
      transfer_dirty_q <= '0;
      commit_dirty_q   <= '0;
      transfer_stale_q <= '0;
      for (int ch = 0; ch < NumChannels; ch++) begin
        for (int i = 0; i < 2; i++) begin
          tx_q[ch][i]       <= '0;
          tx_stale_q[ch][i] <= '0;
        end
      end
    end else begin
      if (host_lock_gnt) begin
        host_held_q   <= 1'b1;
        host_buffer_q <= host_lock_req.buffer;
      end else if (host_lock_release) begin
        host_held_q <= 1'b0;
      end
      if (commit_lock_gnt) begin
        commit_held_q   <= 1'b1;
        commit_buffer_q <= commit_lock_req.buffer;
      end else if (commit_lock_release) begin
        commit_held_q <= 1'b0;
      end
      tx_q <= tx_d;
      tx_stale_q <= tx_stale_d;

      // Clear the dirty words of a transaction as it releases its lock
      transfer_dirty_q <= host_lock_release ? '0 :
          transfer_dirty_q | (transfer_write ? written : '0);
      commit_dirty_q <= commit_lock_release ? '0 : commit_dirty_q | (commit_write ? written : '0);

      // Mark for a new holder the words it must not read
      transfer_stale_q <= (host_lock_gnt ? dirty : transfer_stale_q) | written;
    end
  end

  // Writes stay inside the writer's lock
  logic transfer_write_locked;
  logic commit_write_locked;

  assign transfer_write_locked = !transfer_write || host_held_q;
  assign commit_write_locked   = !commit_write || commit_held_q;

  // Writes reach the data of an enabled buffer only under that buffer's lock
  function automatic logic in_other_data(input stg_buf_entry_t entries_in[Buffers],
                                         input logic [MsgRamAddrW-1:0] addr,
                                         input logic [BufW-1:0] owner);
    in_other_data = 1'b0;
    for (int b = 0; b < Buffers; b++) begin
      automatic range_bound_t low = range_bound_t'(entries_in[b].pointer);
      automatic range_bound_t high = low + range_bound_t'(data_words(entries_in[b].length));
      if (entries_in[b].enable && BufW'(b) != owner && range_bound_t'(addr) >= low &&
          range_bound_t'(addr) < high) begin
        in_other_data = 1'b1;
      end
    end
  endfunction

  logic transfer_write_owned;
  logic commit_write_owned;

  // Search the table only in a clock that writes
  always_comb begin
    transfer_write_owned = 1'b1;
    commit_write_owned   = 1'b1;
    if (transfer_write) begin
      transfer_write_owned = !in_other_data(entries, ram_req[RamHost].addr, host_buffer_q);
    end
    if (commit_write) begin
      commit_write_owned = !in_other_data(entries, ram_req[RamCommit].addr, commit_buffer_q);
    end
  end

  // Output transfer reads stay inside the lock and see only whole transactions
  logic transfer_read_locked;
  logic transfer_read_whole;

  assign transfer_read_locked = !transfer_read || host_held_q;
  assign transfer_read_whole  = !transfer_read || !transfer_stale_q[word_of(ram_req[RamHost].addr)];

  // Take a fetch read as the request of each channel whose word it addresses
  logic [NumChannels-1:0] fetch_hit;
  logic [NumChannels-1:0] fetch_locked;
  logic [NumChannels-1:0] fetch_whole;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic [MsgRamAddrW-1:0] word_addr;
      word_addr = entries[fetch_req_i[ch].buffer].pointer + MsgRamAddrW'(fetch_req_i[ch].word);
      fetch_hit[ch] = fetch_read && fetch_req_i[ch].valid && ram_req[RamFetch].addr == word_addr;
      fetch_locked[ch] = 1'b1;
      fetch_whole[ch] = 1'b1;
      if (fetch_hit[ch]) begin
        if (tx_q[ch][0].valid && tx_q[ch][0].buffer == fetch_req_i[ch].buffer) begin
          fetch_whole[ch] = !tx_stale_q[ch][0][word_of(ram_req[RamFetch].addr)];
        end else if (tx_q[ch][1].valid && tx_q[ch][1].buffer == fetch_req_i[ch].buffer) begin
          fetch_whole[ch] = !tx_stale_q[ch][1][word_of(ram_req[RamFetch].addr)];
        end else begin
          fetch_locked[ch] = 1'b0;
        end
      end
    end
  end

  logic fetch_read_requested;
  logic fetch_read_locked;
  logic fetch_read_whole;

  assign fetch_read_requested = !fetch_read || fetch_hit != '0;
  assign fetch_read_locked    = &fetch_locked;
  assign fetch_read_whole     = &fetch_whole;

  // Take a header read as the read of every transmit lock on that buffer
  logic header_read_locked;
  logic header_read_whole;

  always_comb begin
    logic held;
    held = 1'b0;
    header_read_whole = 1'b1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int i = 0; i < 2; i++) begin
        if (tx_q[ch][i].valid && header_addr(
                tx_q[ch][i].buffer, 2'(HdrPtr)
            ) == ram_req[RamHeader].addr) begin
          held = 1'b1;
          if (tx_stale_q[ch][i][word_of(ram_req[RamHeader].addr)]) begin
            header_read_whole = !header_read;
          end
        end
      end
    end
    header_read_locked = !header_read || held;
  end

  // Host buffer words written since the input half left the host or the output half reached it
  half_set_t input_fresh_q;
  half_set_t output_fresh_q;
  half_set_t output_written;
  half_set_t output_fresh;
  logic obf_host_q;
  logic input_half_steady;
  logic output_half_steady;

  logic transfer_ram_out;
  logic transfer_ram_half;
  logic [DataWordW-1:0] transfer_ram_word;
  logic host_ram_out;
  logic host_ram_half;
  logic [DataWordW-1:0] host_ram_word;

  assign {transfer_ram_out, transfer_ram_half, transfer_ram_word} = transfer_ram_addr;
  assign {host_ram_out, host_ram_half, host_ram_word} = host_ram_addr;

  always_comb begin
    output_written = '0;
    if (transfer_ram_en && transfer_ram_we && transfer_ram_out) begin
      output_written[transfer_ram_half][transfer_ram_word] = 1'b1;
    end
    output_fresh = output_fresh_q;
    if (obf_host != obf_host_q) begin
      output_fresh[obf_host] = '0;
    end
    output_fresh |= output_written;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      input_fresh_q  <= '0;
      output_fresh_q <= '0;
      obf_host_q     <= 1'b0;
    end else begin
      obf_host_q <= obf_host;
      if (input_command) begin
        input_fresh_q[input_half] <= '0;
      end else if (host_ram_en && host_ram_we && !host_ram_out) begin
        input_fresh_q[host_ram_half][host_ram_word] <= 1'b1;
      end
      output_fresh_q <= output_fresh;
    end
  end

  assign input_half_steady = !(transfer_ram_en && !transfer_ram_we && !transfer_ram_out &&
                               input_fresh_q[transfer_ram_half][transfer_ram_word]);
  assign output_half_steady = !(host_ram_en && !host_ram_we && host_ram_out &&
                                output_fresh[host_ram_half][host_ram_word]);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      handoff_transfer_write_locked : assert (transfer_write_locked);
      handoff_commit_write_locked : assert (commit_write_locked);
      handoff_transfer_write_owned : assert (transfer_write_owned);
      handoff_commit_write_owned : assert (commit_write_owned);
      handoff_transfer_read_locked : assert (transfer_read_locked);
      handoff_transfer_read_whole : assert (transfer_read_whole);
      handoff_fetch_read_requested : assert (fetch_read_requested);
      handoff_fetch_read_locked : assert (fetch_read_locked);
      handoff_fetch_read_whole : assert (fetch_read_whole);
      handoff_header_read_locked : assert (header_read_locked);
      handoff_header_read_whole : assert (header_read_whole);
      handoff_input_half_steady : assert (input_half_steady);
      handoff_output_half_steady : assert (output_half_steady);
    end
  end
`else
  `STG_ASSERT(handoff_transfer_write_locked, transfer_write_locked)
  `STG_ASSERT(handoff_commit_write_locked, commit_write_locked)
  `STG_ASSERT(handoff_transfer_write_owned, transfer_write_owned)
  `STG_ASSERT(handoff_commit_write_owned, commit_write_owned)
  `STG_ASSERT(handoff_transfer_read_locked, transfer_read_locked)
  `STG_ASSERT(handoff_transfer_read_whole, transfer_read_whole)
  `STG_ASSERT(handoff_fetch_read_requested, fetch_read_requested)
  `STG_ASSERT(handoff_fetch_read_locked, fetch_read_locked)
  `STG_ASSERT(handoff_fetch_read_whole, fetch_read_whole)
  `STG_ASSERT(handoff_header_read_locked, header_read_locked)
  `STG_ASSERT(handoff_header_read_whole, header_read_whole)
  `STG_ASSERT(handoff_input_half_steady, input_half_steady)
  `STG_ASSERT(handoff_output_half_steady, output_half_steady)
`endif

endmodule

bind stg_msg_handler stg_msg_handoff_check #(
    .Buffers     (Buffers),
    .RamWords    (RamWords),
    .PayloadWords(PayloadWords)
) u_handoff_check (
    .clk_i              (clk_i),
    .rst_n_i            (rst_n_i),
    .ram_req            (ram_req),
    .ram_gnt            (ram_gnt),
    .host_lock_req      (host_lock_req),
    .host_lock_gnt      (host_lock_gnt),
    .host_lock_release  (host_lock_release),
    .commit_lock_req    (commit_lock_req),
    .commit_lock_gnt    (commit_lock_gnt),
    .commit_lock_release(commit_lock_release),
    .match_lock_req     (match_lock_req),
    .match_lock_gnt     (match_lock_gnt),
    .match_rsp_i        (match_rsp_o),
    .tx_release_i       (tx_release_i),
    .fetch_req_i        (fetch_req_i),
    .entries            (entries),
    .input_command      (ibf_cmd.valid),
    .input_half         (ibf_cmd.half),
    .obf_host           (u_host.obf_host_q),
    .transfer_ram_en    (hram_en),
    .transfer_ram_we    (hram_we),
    .transfer_ram_addr  (hram_addr),
    .host_ram_en        (u_host.hram_a_en),
    .host_ram_we        (u_host.hram_a_we),
    .host_ram_addr      (u_host.hram_a_addr)
);

// Message handler

module stg_msg_handler
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers,
    parameter int unsigned RamWords = MsgRamWords,
    parameter int unsigned PayloadBytes = MaxPayloadBytes,
    localparam int unsigned PayloadWords = 2 ** $clog2((PayloadBytes + 3) / 4),
    localparam int unsigned HostRamAddrW = $clog2(PayloadWords) + 2
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  stg_poc_ctrl_t    poc_i,
    input  stg_rbus_req_t    rbus_req_i,
    output stg_rbus_rsp_t    rbus_rsp_o,
    input  stg_match_req_t   match_req_i,
    output logic             match_ready_o,
    output stg_match_rsp_t   match_rsp_o,
    input  stg_tx_release_t  tx_release_i       [NumChannels],
    input  stg_fetch_req_t   fetch_req_i        [NumChannels],
    output stg_fetch_rsp_t   fetch_rsp_o        [NumChannels],
    input  stg_tbuf_wr_t     tbuf_wr_i          [NumChannels],
    input  stg_slot_result_t slot_result_i,
    input  logic             slot_result_valid_i,
    output logic             slot_result_ready_o,
    // An open port reads as no dynamic segment event
    input  stg_dyn_evt_t     dyn_evt_i,
    input  stg_ecc_ctrl_t    ecc_ctrl_i,
    output logic             inject_done_o,
    output logic             init_busy_o,
    output stg_mh_evt_t      evt_o
);

  `include "stg_assert.svh"

  // Place the data section after the four header words of every buffer
  localparam int unsigned DataBase = 4 * Buffers;

  // Buffer table and flags
  stg_buf_entry_t                      entries             [      Buffers];
  logic            [      Buffers-1:0] new_data;
  logic            [      Buffers-1:0] pending;
  stg_table_wr_t                       table_wr;
  stg_buf_sel_t                        set_new_data;
  stg_buf_sel_t                        clear_new_data;
  stg_buf_sel_t                        set_pending;
  stg_buf_sel_t                        clear_flags;
  stg_buf_sel_t                        tx_sent             [  NumChannels];
  logic                                tx_dynamic          [  NumChannels];
  stg_range_req_t                      range_req;
  logic                                range_done;
  logic                                range_ok;

  // Message RAM clients
  stg_ram_req_t                        ram_req             [NumRamClients];
  logic            [NumRamClients-1:0] ram_gnt;
  stg_ram_rsp_t                        ram_rsp;
  logic            [NumRamClients-1:0] ram_rsp_valid;
  stg_ecc_evt_t                        ecc_evt;

  // Locks
  stg_buf_sel_t                        match_lock_req      [  NumChannels];
  logic                                match_lock_gnt;
  stg_buf_sel_t                        match_lock_drop     [  NumChannels];
  logic                                match_hold;
  stg_buf_sel_t                        tx_held             [  NumChannels] [2];
  stg_buf_sel_t                        host_lock_req;
  logic                                host_lock_gnt;
  logic                                host_lock_release;
  stg_buf_sel_t                        commit_lock_req;
  logic                                commit_lock_gnt;
  logic                                commit_lock_release;

  // FIFO
  logic                                fifo_push;
  logic                                fifo_skip;
  logic                                fifo_pop;
  logic                                fifo_ready;
  logic                                fifo_present;
  logic            [         BufW-1:0] fifo_write_buffer;
  logic            [         BufW-1:0] fifo_read_buffer;
  logic            [              7:0] fifo_count;
  logic                                fifo_overflow;
  logic            [      Buffers-1:0] fifo_flush;
  logic                                fifo_restart;
  logic            [        SlotW-1:0] filter_value;
  logic            [        SlotW-1:0] filter_mask;
  logic            [  NumChannels-1:0] filter_channels;
  logic                                filter_reject_null;

  // Host transfers
  stg_ibf_cmd_t                        ibf_cmd;
  stg_obf_cmd_t                        obf_cmd;
  logic                                ibf_done;
  logic                                ibf_error;
  stg_obf_done_t                       obf_done;
  logic                                obf_uncorrectable;
  stg_obf_hdr_wr_t                     obf_hdr_wr;
  logic                                hram_en;
  logic                                hram_we;
  logic            [ HostRamAddrW-1:0] hram_addr;
  logic            [             31:0] hram_wdata;
  logic            [             31:0] hram_rdata;
  logic                                ibf_refused;
  logic                                obf_refused;
  logic                                rx_done;
  logic                                tbuf_overrun;

  stg_msg_table #(
      .Buffers (Buffers),
      .RamWords(RamWords),
      .DataBase(DataBase)
  ) u_table (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .table_wr_i      (table_wr),
      .set_new_data_i  (set_new_data),
      .clear_new_data_i(clear_new_data),
      .set_pending_i   (set_pending),
      .clear_flags_i   (clear_flags),
      .flush_new_data_i(fifo_flush),
      .tx_sent_i       (tx_sent),
      .tx_dynamic_i    (tx_dynamic),
      .range_req_i     (range_req),
      .range_done_o    (range_done),
      .range_ok_o      (range_ok),
      .entries_o       (entries),
      .new_data_o      (new_data),
      .pending_o       (pending)
  );

  stg_msg_arbiter #(
      .RamWords(RamWords)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .req_i        (ram_req),
      .gnt_o        (ram_gnt),
      .rsp_o        (ram_rsp),
      .rsp_valid_o  (ram_rsp_valid),
      .ecc_ctrl_i   (ecc_ctrl_i),
      .inject_done_o(inject_done_o),
      .init_busy_o  (init_busy_o),
      .ecc_evt_o    (ecc_evt)
  );

  stg_msg_locks u_locks (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .match_req_i     (match_lock_req),
      .match_gnt_o     (match_lock_gnt),
      .match_drop_i    (match_lock_drop),
      .tx_release_i    (tx_release_i),
      .tx_sent_o       (tx_sent),
      .tx_dynamic_o    (tx_dynamic),
      .tx_held_o       (tx_held),
      .host_hold_i     (match_hold),
      .host_req_i      (host_lock_req),
      .host_gnt_o      (host_lock_gnt),
      .host_release_i  (host_lock_release),
      .commit_req_i    (commit_lock_req),
      .commit_gnt_o    (commit_lock_gnt),
      .commit_release_i(commit_lock_release)
  );

  stg_msg_fetch #(
      .Buffers(Buffers)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .fetch_req_i    (fetch_req_i),
      .fetch_rsp_o    (fetch_rsp_o),
      .entries_i      (entries),
      .tx_held_i      (tx_held),
      .ram_req_o      (ram_req[RamFetch]),
      .ram_gnt_i      (ram_gnt[RamFetch]),
      .ram_rsp_i      (ram_rsp),
      .ram_rsp_valid_i(ram_rsp_valid[RamFetch])
  );

  stg_msg_match #(
      .Buffers(Buffers)
  ) u_match (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .match_req_i    (match_req_i),
      .match_ready_o  (match_ready_o),
      .match_rsp_o    (match_rsp_o),
      .hold_o         (match_hold),
      .entries_i      (entries),
      .pending_i      (pending),
      .table_wr_i     (table_wr.valid),
      .lock_req_o     (match_lock_req),
      .lock_gnt_i     (match_lock_gnt),
      .lock_drop_o    (match_lock_drop),
      .ram_req_o      (ram_req[RamHeader]),
      .ram_gnt_i      (ram_gnt[RamHeader]),
      .ram_rsp_i      (ram_rsp),
      .ram_rsp_valid_i(ram_rsp_valid[RamHeader])
  );

  stg_msg_host #(
      .Buffers     (Buffers),
      .PayloadWords(PayloadWords)
  ) u_host (
      .clk_i               (clk_i),
      .rst_n_i             (rst_n_i),
      .poc_i               (poc_i),
      .rbus_req_i          (rbus_req_i),
      .rbus_rsp_o          (rbus_rsp_o),
      .new_data_i          (new_data),
      .pending_i           (pending),
      .fifo_count_i        (fifo_count),
      .fifo_overflow_i     (fifo_overflow),
      .filter_value_o      (filter_value),
      .filter_mask_o       (filter_mask),
      .filter_channels_o   (filter_channels),
      .filter_reject_null_o(filter_reject_null),
      .range_req_o         (range_req),
      .range_done_i        (range_done),
      .range_ok_i          (range_ok),
      .ibf_cmd_o           (ibf_cmd),
      .obf_cmd_o           (obf_cmd),
      .ibf_done_i          (ibf_done),
      .ibf_error_i         (ibf_error),
      .obf_done_i          (obf_done),
      .obf_uncorrectable_i (obf_uncorrectable),
      .obf_hdr_wr_i        (obf_hdr_wr),
      .hram_en_i           (hram_en),
      .hram_we_i           (hram_we),
      .hram_addr_i         (hram_addr),
      .hram_wdata_i        (hram_wdata),
      .hram_rdata_o        (hram_rdata),
      .ibf_refused_o       (ibf_refused),
      .obf_refused_o       (obf_refused),
      .dyn_evt_i           (dyn_evt_i)
  );

  stg_msg_xfer #(
      .Buffers     (Buffers),
      .PayloadWords(PayloadWords)
  ) u_xfer (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .ibf_cmd_i          (ibf_cmd),
      .obf_cmd_i          (obf_cmd),
      .entries_i          (entries),
      .new_data_i         (new_data),
      .pending_i          (pending),
      .fifo_count_i       (fifo_count),
      .fifo_ready_i       (fifo_ready),
      .fifo_buffer_i      (fifo_read_buffer),
      .fifo_pop_o         (fifo_pop),
      .lock_req_o         (host_lock_req),
      .lock_gnt_i         (host_lock_gnt),
      .lock_release_o     (host_lock_release),
      .ram_req_o          (ram_req[RamHost]),
      .ram_gnt_i          (ram_gnt[RamHost]),
      .ram_rsp_i          (ram_rsp),
      .ram_rsp_valid_i    (ram_rsp_valid[RamHost]),
      .hram_en_o          (hram_en),
      .hram_we_o          (hram_we),
      .hram_addr_o        (hram_addr),
      .hram_wdata_o       (hram_wdata),
      .hram_rdata_i       (hram_rdata),
      .table_wr_o         (table_wr),
      .clear_flags_o      (clear_flags),
      .set_pending_o      (set_pending),
      .clear_new_data_o   (clear_new_data),
      .ibf_done_o         (ibf_done),
      .ibf_error_o        (ibf_error),
      .obf_done_o         (obf_done),
      .obf_uncorrectable_o(obf_uncorrectable),
      .obf_hdr_wr_o       (obf_hdr_wr)
  );

  stg_msg_fifo #(
      .Buffers(Buffers)
  ) u_fifo (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .entries_i       (entries),
      .push_i          (fifo_push),
      .skip_i          (fifo_skip),
      .pop_i           (fifo_pop),
      .new_data_i      (new_data),
      .table_wr_i      (table_wr),
      .clear_new_data_i(clear_new_data),
      .flush_o         (fifo_flush),
      .restart_o       (fifo_restart),
      .ready_o         (fifo_ready),
      .present_o       (fifo_present),
      .write_buffer_o  (fifo_write_buffer),
      .read_buffer_o   (fifo_read_buffer),
      .count_o         (fifo_count)
  );

  stg_msg_commit #(
      .Buffers     (Buffers),
      .PayloadWords(PayloadWords)
  ) u_commit (
      .clk_i               (clk_i),
      .rst_n_i             (rst_n_i),
      .tbuf_wr_i           (tbuf_wr_i),
      .slot_result_i       (slot_result_i),
      .slot_result_valid_i (slot_result_valid_i),
      .slot_result_ready_o (slot_result_ready_o),
      .entries_i           (entries),
      .new_data_i          (new_data),
      .pending_i           (pending),
      .table_wr_i          (table_wr.valid),
      .filter_value_i      (filter_value),
      .filter_mask_i       (filter_mask),
      .filter_channels_i   (filter_channels),
      .filter_reject_null_i(filter_reject_null),
      .fifo_ready_i        (fifo_ready),
      .fifo_present_i      (fifo_present),
      .fifo_restart_i      (fifo_restart),
      .fifo_buffer_i       (fifo_write_buffer),
      .fifo_push_o         (fifo_push),
      .fifo_skip_o         (fifo_skip),
      .fifo_overflow_o     (fifo_overflow),
      .lock_req_o          (commit_lock_req),
      .lock_gnt_i          (commit_lock_gnt),
      .lock_release_o      (commit_lock_release),
      .ram_req_o           (ram_req[RamCommit]),
      .ram_gnt_i           (ram_gnt[RamCommit]),
      .ram_rsp_i           (ram_rsp),
      .ram_rsp_valid_i     (ram_rsp_valid[RamCommit]),
      .set_new_data_o      (set_new_data),
      .rx_done_o           (rx_done),
      .tbuf_overrun_o      (tbuf_overrun)
  );

  // Report events, underrun and late locks are seen by the encoder and media access
  always_comb begin
    evt_o = '0;
    evt_o.rx_done = rx_done;
    evt_o.tx_done        = (tx_sent[ChA].valid && entries[tx_sent[ChA].buffer].irq_enable) ||
                           (tx_sent[ChB].valid && entries[tx_sent[ChB].buffer].irq_enable);
    evt_o.fifo_not_empty = fifo_push;
    evt_o.fifo_overflow = fifo_overflow;
    evt_o.ibf_done = ibf_done;
    evt_o.obf_done = obf_done.valid;
    evt_o.ibf_refused = ibf_refused;
    evt_o.obf_refused = obf_refused;
    evt_o.tbuf_overrun = tbuf_overrun;
    evt_o.ecc = ecc_evt;
  end

endmodule

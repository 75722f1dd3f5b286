// Host transfers between the shadow halves and the message RAM

module stg_msg_xfer
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers,
    parameter int unsigned PayloadWords = TbufWords,
    localparam int unsigned DataWordW = $clog2(PayloadWords),
    localparam int unsigned HostRamAddrW = DataWordW + 2
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  stg_ibf_cmd_t                       ibf_cmd_i,
    input  stg_obf_cmd_t                       obf_cmd_i,
    input  stg_buf_entry_t                     entries_i          [Buffers],
    input  logic            [     Buffers-1:0] new_data_i,
    input  logic            [     Buffers-1:0] pending_i,
    input  logic            [             7:0] fifo_count_i,
    input  logic                               fifo_ready_i,
    input  logic            [        BufW-1:0] fifo_buffer_i,
    output logic                               fifo_pop_o,
    output stg_buf_sel_t                       lock_req_o,
    input  logic                               lock_gnt_i,
    output logic                               lock_release_o,
    output stg_ram_req_t                       ram_req_o,
    input  logic                               ram_gnt_i,
    // The corrected flag is for the write-back, not for the transfer
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_ram_rsp_t                       ram_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               ram_rsp_valid_i,
    output logic                               hram_en_o,
    output logic                               hram_we_o,
    output logic            [HostRamAddrW-1:0] hram_addr_o,
    output logic            [            31:0] hram_wdata_o,
    input  logic            [            31:0] hram_rdata_i,
    output stg_table_wr_t                      table_wr_o,
    output stg_buf_sel_t                       clear_flags_o,
    output stg_buf_sel_t                       set_pending_o,
    output stg_buf_sel_t                       clear_new_data_o,
    output logic                               ibf_done_o,
    output logic                               ibf_error_o,
    output stg_obf_done_t                      obf_done_o,
    output logic                               obf_uncorrectable_o,
    output stg_obf_hdr_wr_t                    obf_hdr_wr_o
);

  `include "stg_assert.svh"

  typedef enum logic [3:0] {
    XFER_IDLE,
    XFER_POP,
    XFER_EMPTY,
    XFER_LOCK,
    XFER_CHECK,
    XFER_VERIFY,
    XFER_HEADER_IN,
    XFER_DATA_IN,
    XFER_HEADER_OUT,
    XFER_DATA_OUT,
    XFER_FINISH
  } xfer_state_e;

  xfer_state_e                    state_q;
  xfer_state_e                    state_d;
  stg_ibf_cmd_t                   ibf_wait_q;
  stg_obf_cmd_t                   obf_wait_q;
  logic                           last_input_q;
  logic                           input_q;
  // Valid and buffer of the running command move to buffer_q
  /* verilator lint_off UNUSEDSIGNAL */
  stg_ibf_cmd_t                   ibf_q;
  stg_obf_cmd_t                   obf_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       BufW-1:0] buffer_q;
  logic         [MsgRamAddrW-1:0] pointer_q;
  logic         [ WordCountW-1:0] words_q;
  logic         [ WordCountW-1:0] issue_q;
  logic         [ WordCountW-1:0] issue_d;
  logic         [ WordCountW-1:0] capture_q;
  logic                           read_valid_q;
  logic                           capture;
  logic                           input_error_q;
  logic                           uncorrectable_q;
  logic                           take_input;
  logic                           take_output;
  logic         [ WordCountW-1:0] header_words;
  logic                           header_last;
  logic         [           31:0] header_word;

  // Alternate between waiting input and output commands
  assign take_input  = state_q == XFER_IDLE && ibf_wait_q.valid &&
                       (!obf_wait_q.valid || !last_input_q);
  assign take_output = state_q == XFER_IDLE && obf_wait_q.valid && !take_input;

  assign header_words = WordCountW'(4);
  assign header_last = issue_q == header_words - 1'b1;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      XFER_IDLE: begin
        if (take_input) begin
          state_d = XFER_LOCK;
        end else if (take_output) begin
          state_d = obf_wait_q.pop ? XFER_POP : XFER_LOCK;
        end
      end
      XFER_POP: begin
        if (fifo_ready_i) begin
          state_d = fifo_count_i == '0 ? XFER_EMPTY : XFER_LOCK;
        end
      end
      XFER_LOCK: begin
        if (lock_gnt_i) begin
          if (input_q && ibf_q.write_cfg) begin
            state_d = XFER_HEADER_IN;
          end else if (input_q) begin
            state_d = ibf_q.write_data ? XFER_CHECK : XFER_DATA_IN;
          end else begin
            state_d = obf_q.read_header ? XFER_HEADER_OUT : XFER_DATA_OUT;
          end
        end
      end

      // Read word 1 before a data write, and write nothing if it is uncorrectable
      XFER_CHECK: begin
        if (ram_gnt_i) begin
          state_d = XFER_VERIFY;
        end
      end
      XFER_VERIFY: begin
        if (ram_rsp_valid_i) begin
          state_d = ram_rsp_i.uncorrectable ? XFER_FINISH : XFER_DATA_IN;
        end
      end
      XFER_HEADER_IN: begin
        if (ram_gnt_i && header_last) begin
          state_d = XFER_DATA_IN;
        end
      end
      XFER_DATA_IN: begin
        if (issue_q == words_q) begin
          state_d = XFER_FINISH;
        end
      end
      XFER_HEADER_OUT: begin
        if (capture_q == header_words) begin
          state_d = XFER_DATA_OUT;
        end
      end
      XFER_DATA_OUT: begin
        if (capture_q == words_q) begin
          state_d = XFER_FINISH;
        end
      end
      default: begin
        state_d = XFER_IDLE;
      end
    endcase
  end

  // Count issued and captured words, reads run one word ahead of writes
  always_comb begin
    issue_d = issue_q;
    unique case (state_q)
      XFER_DATA_IN: begin
        if (read_valid_q && ram_gnt_i) begin
          issue_d = issue_q + 1'b1;
        end
      end
      XFER_HEADER_IN, XFER_HEADER_OUT, XFER_DATA_OUT: begin
        if (ram_gnt_i) begin
          issue_d = issue_q + 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q         <= XFER_IDLE;
      ibf_wait_q      <= '0;
      obf_wait_q      <= '0;
      last_input_q    <= 1'b0;
      input_q         <= 1'b0;
      ibf_q           <= '0;
      obf_q           <= '0;
      buffer_q        <= '0;
      pointer_q       <= '0;
      words_q         <= '0;
      issue_q         <= '0;
      capture_q       <= '0;
      read_valid_q    <= 1'b0;
      input_error_q   <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      issue_q      <= issue_d;
      read_valid_q <= state_q == XFER_DATA_IN;

      // Note an uncorrectable word 1 of an input and any uncorrectable word of an output
      if (state_q == XFER_VERIFY && ram_rsp_valid_i) begin
        input_error_q <= ram_rsp_i.uncorrectable;
      end
      if (capture && ram_rsp_i.uncorrectable) begin
        uncorrectable_q <= 1'b1;
      end

      // Queue one command of each kind
      if (ibf_cmd_i.valid) begin
        ibf_wait_q <= ibf_cmd_i;
      end else if (take_input) begin
        ibf_wait_q.valid <= 1'b0;
      end
      if (obf_cmd_i.valid) begin
        obf_wait_q <= obf_cmd_i;
      end else if (take_output) begin
        obf_wait_q.valid <= 1'b0;
      end

      if (take_input) begin
        input_q      <= 1'b1;
        last_input_q <= 1'b1;
        ibf_q        <= ibf_wait_q;
        buffer_q     <= ibf_wait_q.buffer;
      end else if (take_output) begin
        input_q      <= 1'b0;
        last_input_q <= 1'b0;
        obf_q        <= obf_wait_q;
        buffer_q     <= obf_wait_q.buffer;
      end

      // Read the oldest FIFO buffer, header and data
      if (state_q == XFER_POP && fifo_ready_i) begin
        buffer_q          <= fifo_buffer_i;
        obf_q.read_header <= 1'b1;
        obf_q.read_data   <= 1'b1;
      end

      // Take length and pointer from the new configuration or from the table
      if (state_q == XFER_LOCK) begin
        issue_q         <= '0;
        capture_q       <= '0;
        input_error_q   <= 1'b0;
        uncorrectable_q <= 1'b0;
        if (input_q && ibf_q.write_cfg) begin
          pointer_q <= ibf_q.ptr.pointer;
          words_q   <= ibf_q.write_data ? data_words(ibf_q.ptr.length) : '0;
        end else begin
          pointer_q <= entries_i[buffer_q].pointer;
          // Read data only through an enabled buffer, because only its lock keeps commits out
          // of the range
          words_q <= (input_q ? ibf_q.write_data : obf_q.read_data && entries_i[buffer_q].enable) ?
              data_words(
              entries_i[buffer_q].length
          ) : '0;
        end
      end

      if (state_q == XFER_HEADER_IN && state_d == XFER_DATA_IN) begin
        issue_q <= '0;
      end
      if (state_q == XFER_HEADER_OUT && state_d == XFER_DATA_OUT) begin
        issue_q   <= '0;
        capture_q <= '0;
      end else if (capture) begin
        capture_q <= capture_q + 1'b1;
      end
    end
  end

  // Pick the header word of a configuration write
  // The received header and status words are cleared, because they hold no defined value after
  // reset.
  always_comb begin
    unique case (issue_q[1:0])
      2'(HdrCfg): header_word = ibf_q.cfg;
      2'(HdrPtr): header_word = ibf_q.ptr;
      default:    header_word = '0;
    endcase
  end

  // Capture read words two clocks after their grants
  assign capture = ram_rsp_valid_i && (state_q == XFER_HEADER_OUT || state_q == XFER_DATA_OUT);

  // Drive the message RAM
  always_comb begin
    ram_req_o = '0;
    unique case (state_q)
      XFER_CHECK: begin
        ram_req_o.req  = 1'b1;
        ram_req_o.addr = header_addr(buffer_q, 2'(HdrPtr));
      end
      XFER_HEADER_IN: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = header_addr(buffer_q, issue_q[1:0]);
        ram_req_o.wdata = header_word;
      end
      XFER_DATA_IN: begin
        ram_req_o.req   = read_valid_q && issue_q != words_q;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = pointer_q + MsgRamAddrW'(issue_q);
        ram_req_o.wdata = hram_rdata_i;
      end
      XFER_HEADER_OUT: begin
        ram_req_o.req  = issue_q != header_words;
        ram_req_o.addr = header_addr(buffer_q, issue_q[1:0]);
      end
      XFER_DATA_OUT: begin
        ram_req_o.req  = issue_q != words_q;
        ram_req_o.addr = pointer_q + MsgRamAddrW'(issue_q);
      end
      default: ;
    endcase
  end

  // Drive the shadow half of the host buffer RAM
  always_comb begin
    hram_en_o    = 1'b0;
    hram_we_o    = 1'b0;
    hram_addr_o  = '0;
    hram_wdata_o = ram_rsp_i.data;
    if (state_q == XFER_DATA_IN) begin
      hram_en_o   = 1'b1;
      hram_addr_o = {1'b0, ibf_q.half, issue_d[DataWordW-1:0]};
    end else if (state_q == XFER_DATA_OUT && capture) begin
      hram_en_o   = 1'b1;
      hram_we_o   = 1'b1;
      hram_addr_o = {1'b1, obf_q.half, capture_q[DataWordW-1:0]};
    end
  end

  // Return header words, the status word carries the live flags
  always_comb begin
    obf_hdr_wr_o       = '0;
    obf_hdr_wr_o.valid = state_q == XFER_HEADER_OUT && capture;
    obf_hdr_wr_o.index = capture_q[1:0];
    obf_hdr_wr_o.data  = ram_rsp_i.data;
    if (capture_q[1:0] == 2'(HdrStatus)) begin
      obf_hdr_wr_o.data[31] = new_data_i[buffer_q];
      obf_hdr_wr_o.data[30] = pending_i[buffer_q];
    end
  end

  assign lock_req_o.valid  = state_q == XFER_LOCK;
  assign lock_req_o.buffer = buffer_q;
  assign lock_release_o    = state_q == XFER_FINISH;

  // Apply table and flag changes in the same clock as the lock release
  always_comb begin
    table_wr_o = '0;
    table_wr_o.valid = state_q == XFER_FINISH && input_q && ibf_q.write_cfg;
    table_wr_o.buffer = buffer_q;
    table_wr_o.entry = make_entry(ibf_q.cfg, ibf_q.ptr);
    clear_flags_o.valid = table_wr_o.valid;
    clear_flags_o.buffer = buffer_q;
    set_pending_o.valid = state_q == XFER_FINISH && input_q && ibf_q.set_pending && !input_error_q;
    set_pending_o.buffer = buffer_q;
    clear_new_data_o.valid = state_q == XFER_FINISH && !input_q && obf_q.read_data;
    clear_new_data_o.buffer = buffer_q;
  end

  assign fifo_pop_o            = state_q == XFER_FINISH && !input_q && obf_q.pop;
  assign ibf_done_o            = state_q == XFER_FINISH && input_q;
  assign ibf_error_o           = state_q == XFER_FINISH && input_q && input_error_q;
  assign obf_uncorrectable_o   = state_q == XFER_FINISH && !input_q && uncorrectable_q;
  assign obf_done_o.valid      = (state_q == XFER_FINISH && !input_q) || state_q == XFER_EMPTY;
  assign obf_done_o.fifo_empty = state_q == XFER_EMPTY;
  assign obf_done_o.buffer     = buffer_q;

  `STG_ASSERT(one_input_waiting, !(ibf_cmd_i.valid && ibf_wait_q.valid))
  `STG_ASSERT(one_output_waiting, !(obf_cmd_i.valid && obf_wait_q.valid))
  `STG_ASSERT(read_answered,
              ram_rsp_valid_i |-> state_q inside {XFER_VERIFY, XFER_HEADER_OUT, XFER_DATA_OUT})
  `STG_ASSERT(error_writes_nothing, !(input_error_q && ram_req_o.req && ram_req_o.write))
  `STG_ASSERT(data_inside_half, words_q <= WordCountW'(PayloadWords))

endmodule

// Encoder payload fetch

module stg_msg_fetch
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned Buffers = NumBuffers
) (
    input  logic           clk_i,
    input  logic           rst_n_i,
    input  stg_fetch_req_t fetch_req_i    [NumChannels],
    output stg_fetch_rsp_t fetch_rsp_o    [NumChannels],
    input  stg_buf_entry_t entries_i      [    Buffers],
    input  stg_buf_sel_t   tx_held_i      [NumChannels][2],
    output stg_ram_req_t   ram_req_o,
    input  logic           ram_gnt_i,
    // The corrected flag is for the write-back, not for the encoder
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_ram_rsp_t   ram_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           ram_rsp_valid_i
);

  `include "stg_assert.svh"

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQUEST,
    FETCH_DATA,
    FETCH_ANSWER
  } fetch_state_e;

  fetch_state_e                   state_q[NumChannels];
  fetch_state_e                   state_d[NumChannels];
  logic         [MsgRamAddrW-1:0] addr_q [NumChannels];
  logic                           select;

  // Serve channel A first, each channel has one request in flight
  assign select = state_q[ChA] != FETCH_REQUEST;

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.req   = state_q[ChA] == FETCH_REQUEST || state_q[ChB] == FETCH_REQUEST;
    ram_req_o.write = 1'b0;
    ram_req_o.addr  = addr_q[select];
  end

  // Answer from the arbiter's decode register, two clocks after the grant
  // The channels never read in the same clock, so their answers never meet either.
  `STG_ASSERT(one_read, !(state_q[ChA] == FETCH_DATA && state_q[ChB] == FETCH_DATA))
  `STG_ASSERT(answer_decoded,
              ram_rsp_valid_i == (state_q[ChA] == FETCH_ANSWER || state_q[ChB] == FETCH_ANSWER))

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    always_comb begin
      state_d[ch] = state_q[ch];
      unique case (state_q[ch])
        FETCH_IDLE: begin
          if (fetch_req_i[ch].valid) begin
            state_d[ch] = FETCH_REQUEST;
          end
        end
        FETCH_REQUEST: begin
          if (ram_gnt_i && select == 1'(ch)) begin
            state_d[ch] = FETCH_DATA;
          end
        end
        FETCH_DATA: begin
          state_d[ch] = FETCH_ANSWER;
        end
        default: begin
          state_d[ch] = FETCH_IDLE;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        state_q[ch] <= FETCH_IDLE;
        addr_q[ch]  <= '0;
      end else begin
        state_q[ch] <= state_d[ch];
        if (state_q[ch] == FETCH_IDLE && fetch_req_i[ch].valid) begin
          addr_q[ch] <= entries_i[fetch_req_i[ch].buffer].pointer +
                        MsgRamAddrW'(fetch_req_i[ch].word);
        end
      end
    end

    assign fetch_rsp_o[ch].valid         = state_q[ch] == FETCH_ANSWER;
    assign fetch_rsp_o[ch].uncorrectable = state_q[ch] == FETCH_ANSWER && ram_rsp_i.uncorrectable;
    assign fetch_rsp_o[ch].data          = ram_rsp_i.data;

    // Check the encoder handshake and that the buffer is locked for this channel
    stg_fetch_req_t request;
    stg_fetch_req_t waiting_q;
    stg_buf_sel_t   held_old;
    stg_buf_sel_t   held_new;

    assign request  = fetch_req_i[ch];
    assign held_old = tx_held_i[ch][0];
    assign held_new = tx_held_i[ch][1];

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        waiting_q <= '0;
      end else begin
        waiting_q       <= request;
        waiting_q.valid <= request.valid && !fetch_rsp_o[ch].valid;
      end
    end

    `STG_ASSERT(fetch_held,
                !waiting_q.valid ||
                            (request.valid && request.buffer == waiting_q.buffer &&
                             request.word == waiting_q.word))
    `STG_ASSERT(fetch_locked,
                !request.valid ||
                              (held_old.valid && held_old.buffer == request.buffer) ||
                              (held_new.valid && held_new.buffer == request.buffer))
  end

endmodule

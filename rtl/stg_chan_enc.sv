// Channel encoder

module stg_chan_enc
  import stg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    input  stg_cfg_t              cfg_i,
    input  logic                  utick_i,
    input  stg_tx_req_t           tx_req_i,
    input  logic                  tx_go_i,
    input  logic                  cas_go_i,
    input  logic                  wus_go_i,
    input  logic                  wus_stop_i,
    input  logic                  minislot_ap_i,
    input  logic                  minislot_off_i,
    input  logic           [63:0] vector_i,
    output stg_fetch_req_t        fetch_req_o,
    input  stg_fetch_rsp_t        fetch_rsp_i,
    output logic                  txd_o,
    output logic                  txen_n_o,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  underrun_o,
    output logic                  crc_inverted_o
);

  `include "stg_assert.svh"

  localparam int unsigned BitCountW = 8;
  localparam int unsigned ByteBits = 10;
  localparam int unsigned HeaderBytes = 5;
  localparam int unsigned HeaderCrcBytes = 2;
  localparam int unsigned VectorBytes = 8;
  localparam int unsigned FrameCrcBytes = 4;
  localparam int unsigned CasBits = 30;
  localparam int unsigned WusLowBits = 60;
  localparam int unsigned WusHighBits = 180;
  localparam int unsigned PayloadByteW = 8;
  localparam int unsigned WordCountW = 7;
  localparam int unsigned FieldCountW = 3;
  localparam int unsigned AgeW = 7;
  // A fetch answered within this many clocks (1 us) must never cause an underrun
  localparam int unsigned SlowFetchClocks = 80;

  typedef enum logic [2:0] {
    PhIdle,
    PhTss,
    PhByte,
    PhEnd,
    PhStretch,
    PhCas,
    PhWusLow,
    PhWusHigh
  } phase_e;

  typedef enum logic [2:0] {
    FieldHeader,
    FieldHeaderCrc,
    FieldVector,
    FieldPayload,
    FieldFrameCrc,
    FieldDone
  } field_e;

  // Wire sequencer
  phase_e                         phase_q;
  phase_e                         phase_d;
  logic        [             2:0] sample_q;
  logic        [             2:0] sample_d;
  logic        [   BitCountW-1:0] bit_count_q;
  logic        [   BitCountW-1:0] bit_count_d;
  logic        [    ByteBits-1:0] shift_q;
  logic        [    ByteBits-1:0] shift_d;
  logic                           shift_last_q;
  logic                           shift_last_d;
  logic                           wus_second_q;
  logic                           wus_second_d;
  logic                           dynamic_q;
  logic                           dynamic_d;
  logic                           txd_q;
  logic                           txd_d;
  logic                           txen_n_q;
  logic                           txen_n_d;
  logic                           busy_q;
  logic                           busy_d;
  logic                           done_q;
  logic                           done_d;
  logic                           underrun_q;
  logic                           underrun_d;
  logic                           crc_inverted_q;
  logic                           bit_end;
  logic                           stretch_end;
  logic                           byte_load;

  // Frame content
  stg_header_t                    header_q;
  stg_header_t                    header_d;
  logic        [            63:0] vector_q;
  logic        [            63:0] vector_d;
  logic        [            15:0] crc16_q;
  logic        [            15:0] crc16_d;
  logic        [            31:0] crc32_q;
  logic        [            31:0] crc32_d;
  logic        [            15:0] crc16_next;
  logic        [            31:0] crc32_next;
  logic        [            31:0] crc32_final;

  // Byte staging
  field_e                         field_q;
  field_e                         field_d;
  logic        [ FieldCountW-1:0] field_count_q;
  logic        [ FieldCountW-1:0] field_count_d;
  logic        [PayloadByteW-1:0] payload_count_q;
  logic        [PayloadByteW-1:0] payload_count_d;
  logic        [PayloadByteW-1:0] payload_bytes;
  logic                           staged_valid_q;
  logic                           staged_valid_d;
  logic        [             7:0] staged_byte_q;
  logic        [             7:0] staged_byte_d;
  logic                           staged_crc16_q;
  logic                           staged_crc16_d;
  logic                           staged_crc32_q;
  logic                           staged_crc32_d;
  logic                           staged_last_q;
  logic                           staged_last_d;
  logic                           stage_ready;
  logic        [             7:0] stage_byte;
  logic                           stage_crc16;
  logic                           stage_crc32;
  logic                           stage_pop;
  logic                           stage_take;
  logic                           frame_phase;

  // Payload prefetch
  logic                           req_valid_q;
  logic                           req_valid_d;
  logic        [        BufW-1:0] req_buffer_q;
  logic        [        BufW-1:0] req_buffer_d;
  logic        [   TbufAddrW-1:0] req_word_q;
  logic        [   TbufAddrW-1:0] req_word_d;
  logic                           req_stale_q;
  logic                           req_stale_d;
  logic                           fetch_run_q;
  logic                           fetch_run_d;
  logic        [  WordCountW-1:0] fetch_next_q;
  logic        [  WordCountW-1:0] fetch_next_d;
  logic        [  WordCountW-1:0] fetch_total_q;
  logic        [  WordCountW-1:0] fetch_total_d;
  logic        [        BufW-1:0] fetch_buffer_q;
  logic        [        BufW-1:0] fetch_buffer_d;
  logic        [            31:0] word_q           [2];
  logic        [            31:0] word_d           [2];
  logic                           word_rd_q;
  logic                           word_rd_d;
  logic                           word_wr_q;
  logic                           word_wr_d;
  logic        [             1:0] word_count_q;
  logic        [             1:0] word_count_d;
  logic                           word_push;
  logic                           word_bad_q;
  logic                           req_issue;
  logic                           req_valid_seen_q;
  logic                           valid_rise;
  logic                           frame_go;
  logic                           cas_start;
  logic                           wus_start;
  logic                           frame_stop;
  logic                           fetch_start;

  // Fetch age for the underrun check
  logic        [        AgeW-1:0] req_age_q;
  logic                           fetch_slow_q;

  // Leave all of the configuration but the TSS length unused
  logic                           unused_cfg;
  assign unused_cfg = ^{cfg_i};

  // Decode the start requests
  assign frame_go = tx_go_i && tx_req_i.valid && !busy_q;
  assign cas_start = cas_go_i && !tx_go_i && !busy_q;
  assign wus_start = wus_go_i && !tx_go_i && !cas_go_i && !busy_q;
  assign bit_end = utick_i && (sample_q == 3'(SamplesPerBit - 1));
  assign valid_rise = tx_req_i.valid && !req_valid_seen_q;

  // End the closing 0 of a dynamic frame at a minislot action point, or at any microtick while
  // the minislot grid is off, because a stopped schedule or an ended segment raises no action point
  assign stretch_end = minislot_ap_i || minislot_off_i;

  // Header CRC, frame CRC and payload size
  stg_crc16 u_crc16 (
      .crc_i (crc16_q),
      .data_i(staged_byte_q),
      .crc_o (crc16_next)
  );

  stg_crc32c u_crc32c (
      .crc_i (crc32_q),
      .data_i(staged_byte_q),
      .crc_o (crc32_next)
  );

  // Send the bitwise inverse of the frame CRC, which every receiver rejects, when a payload word
  // of the frame was fetched uncorrectable
  assign crc32_final   = word_bad_q ? crc32_q : ~crc32_q;
  assign payload_bytes = {header_q.length, 1'b0};

  // Select the next byte to stage
  always_comb begin
    stage_ready = 1'b1;
    stage_byte  = 8'h00;
    stage_crc16 = 1'b0;
    stage_crc32 = 1'b1;
    stage_pop   = 1'b0;
    unique case (field_q)
      FieldHeader: begin
        stage_crc16 = 1'b1;
        unique case (field_count_q)
          3'd0:    stage_byte = header_q[39:32];
          3'd1:    stage_byte = header_q[31:24];
          3'd2:    stage_byte = header_q[23:16];
          3'd3:    stage_byte = header_q[15:8];
          default: stage_byte = header_q[7:0];
        endcase
      end
      FieldHeaderCrc: begin
        stage_byte = field_count_q[0] ? crc16_q[7:0] : crc16_q[15:8];
      end
      FieldVector: begin
        stage_byte = vector_q[63:56];
      end
      FieldPayload: begin
        if (header_q.null_frame) begin
          stage_byte = 8'h00;
        end else begin
          stage_ready = word_count_q != 2'd0;
          unique case (payload_count_q[1:0])
            2'd0:    stage_byte = word_q[word_rd_q][7:0];
            2'd1:    stage_byte = word_q[word_rd_q][15:8];
            2'd2:    stage_byte = word_q[word_rd_q][23:16];
            default: stage_byte = word_q[word_rd_q][31:24];
          endcase
          stage_pop = stage_ready
                      && (payload_count_q[1:0] == 2'd3 || payload_count_q == payload_bytes - 1'b1);
        end
      end
      FieldFrameCrc: begin
        stage_crc32 = 1'b0;
        unique case (field_count_q[1:0])
          2'd0:    stage_byte = crc32_final[7:0];
          2'd1:    stage_byte = crc32_final[15:8];
          2'd2:    stage_byte = crc32_final[23:16];
          default: stage_byte = crc32_final[31:24];
        endcase
      end
      default: begin
        stage_ready = 1'b0;
        stage_crc32 = 1'b0;
      end
    endcase
  end

  // Advance the wire sequencer
  always_comb begin
    phase_d      = phase_q;
    sample_d     = sample_q;
    bit_count_d  = bit_count_q;
    shift_d      = shift_q;
    shift_last_d = shift_last_q;
    wus_second_d = wus_second_q;
    dynamic_d    = dynamic_q;
    txd_d        = txd_q;
    txen_n_d     = txen_n_q;
    busy_d       = busy_q;
    done_d       = 1'b0;
    underrun_d   = 1'b0;
    byte_load    = 1'b0;

    if (utick_i) begin
      sample_d = sample_q + 3'd1;
    end

    // Decode a start only while idle, so the running sequencer never depends on the start strobes
    if (!busy_q) begin
      if (frame_go || cas_start || wus_start) begin
        sample_d     = 3'd0;
        bit_count_d  = '0;
        wus_second_d = 1'b0;
        txd_d        = 1'b0;
        txen_n_d     = 1'b0;
        busy_d       = 1'b1;
        if (frame_go) begin
          phase_d   = PhTss;
          dynamic_d = tx_req_i.dynamic;
        end else if (cas_start) begin
          phase_d = PhCas;
        end else begin
          phase_d = PhWusLow;
        end
      end
    end else if (phase_q == PhStretch) begin
      if (utick_i && stretch_end) begin
        phase_d  = PhEnd;
        sample_d = 3'd0;
        txd_d    = 1'b1;
      end
    end else if (bit_end) begin
      unique case (phase_q)
        PhTss: begin
          // The TSS and the low bit of the frame start run as one low phase
          if (bit_count_q == BitCountW'(cfg_i.tss_len) + 1'b1) begin
            byte_load   = 1'b1;
            bit_count_d = '0;
            phase_d     = PhByte;
            txd_d       = 1'b1;
          end else begin
            bit_count_d = bit_count_q + 1'b1;
            txd_d       = bit_count_d == BitCountW'(cfg_i.tss_len) + 1'b1;
          end
        end
        PhByte: begin
          if (bit_count_q == BitCountW'(ByteBits - 1)) begin
            bit_count_d = '0;
            if (shift_last_q) begin
              phase_d = PhEnd;
              txd_d   = 1'b0;
            end else begin
              byte_load = 1'b1;
              txd_d     = 1'b1;
            end
          end else begin
            bit_count_d = bit_count_q + 1'b1;
            shift_d     = {shift_q[ByteBits-2:0], 1'b0};
            txd_d       = shift_q[ByteBits-2];
          end
        end
        // A dynamic frame holds its closing 0 until a minislot action point
        PhEnd: begin
          if (bit_count_q == '0) begin
            bit_count_d = 8'd1;
            if (dynamic_q && !stretch_end) begin
              phase_d = PhStretch;
            end else begin
              txd_d = 1'b1;
            end
          end else begin
            phase_d  = PhIdle;
            txen_n_d = 1'b1;
            busy_d   = 1'b0;
            done_d   = 1'b1;
          end
        end
        PhCas: begin
          if (bit_count_q == BitCountW'(CasBits - 1)) begin
            phase_d  = PhIdle;
            txd_d    = 1'b1;
            txen_n_d = 1'b1;
            busy_d   = 1'b0;
            done_d   = 1'b1;
          end else begin
            bit_count_d = bit_count_q + 1'b1;
          end
        end
        PhWusLow: begin
          if (bit_count_q == BitCountW'(WusLowBits - 1)) begin
            phase_d     = PhWusHigh;
            bit_count_d = '0;
            txd_d       = 1'b1;
            txen_n_d    = 1'b1;
          end else begin
            bit_count_d = bit_count_q + 1'b1;
          end
        end
        PhWusHigh: begin
          if (bit_count_q == BitCountW'(WusHighBits - 1)) begin
            bit_count_d = '0;
            if (wus_second_q) begin
              phase_d = PhIdle;
              busy_d  = 1'b0;
              done_d  = 1'b1;
            end else begin
              phase_d      = PhWusLow;
              wus_second_d = 1'b1;
              txd_d        = 1'b0;
              txen_n_d     = 1'b0;
            end
          end else begin
            bit_count_d = bit_count_q + 1'b1;
          end
        end
        default: begin
        end
      endcase

      // Abort when the byte due now has not been staged
      if (byte_load) begin
        if (staged_valid_q) begin
          shift_d      = {2'b10, staged_byte_q};
          shift_last_d = staged_last_q;
        end else begin
          phase_d    = PhIdle;
          txd_d      = 1'b1;
          txen_n_d   = 1'b1;
          busy_d     = 1'b0;
          done_d     = 1'b1;
          underrun_d = 1'b1;
          byte_load  = 1'b0;
        end
      end
    end

    // Stop a wakeup pattern at once, so the line is released from the output flops
    if (wus_stop_i && (phase_q == PhWusLow || phase_q == PhWusHigh)) begin
      phase_d  = PhIdle;
      txd_d    = 1'b1;
      txen_n_d = 1'b1;
      busy_d   = 1'b0;
      done_d   = 1'b1;
    end
  end

  // Stop the prefetch when a frame ends or aborts
  assign frame_phase = phase_q inside {PhTss, PhByte, PhEnd, PhStretch};
  assign frame_stop  = done_d && frame_phase;
  assign stage_take  = busy_q && !done_d && !staged_valid_q && stage_ready;

  // Stage bytes ahead of the wire and update the CRCs as they are loaded
  always_comb begin
    header_d        = header_q;
    vector_d        = vector_q;
    crc16_d         = crc16_q;
    crc32_d         = crc32_q;
    field_d         = field_q;
    field_count_d   = field_count_q;
    payload_count_d = payload_count_q;
    staged_valid_d  = staged_valid_q;
    staged_byte_d   = staged_byte_q;
    staged_crc16_d  = staged_crc16_q;
    staged_crc32_d  = staged_crc32_q;
    staged_last_d   = staged_last_q;

    // Load the header, vector and CRC seeds in every idle clock
    // The start strobe comes late in the clock from the schedule, so it must not drive the load
    // enable of these wide registers. The value loaded in the start clock is the one a start
    // would have loaded, and idle loads are never read.
    if (!busy_q) begin
      header_d = tx_req_i.header;
      vector_d = vector_i;
      crc16_d  = 16'hFFFF;
      crc32_d  = 32'hFFFF_FFFF;
    end

    // Update the CRCs as bytes are loaded
    if (byte_load && staged_crc16_q) begin
      crc16_d = crc16_next;
    end
    if (byte_load && staged_crc32_q) begin
      crc32_d = crc32_next;
    end

    // Shift the vector as it is staged
    if (stage_take && field_q == FieldVector) begin
      vector_d = {vector_q[55:0], 8'h00};
    end

    if (frame_go) begin
      field_d         = FieldHeader;
      field_count_d   = '0;
      payload_count_d = '0;
      staged_valid_d  = 1'b0;
    end else if (byte_load) begin
      staged_valid_d = 1'b0;
    end else if (stage_take) begin
      staged_valid_d = 1'b1;
      staged_byte_d  = stage_byte;
      staged_crc16_d = stage_crc16;
      staged_crc32_d = stage_crc32;
      staged_last_d  = field_q == FieldFrameCrc && field_count_q == 3'(FrameCrcBytes - 1);
      field_count_d  = field_count_q + 1'b1;

      // Step to the next field
      unique case (field_q)
        FieldHeader: begin
          if (field_count_q == 3'(HeaderBytes - 1)) begin
            field_d       = FieldHeaderCrc;
            field_count_d = '0;
          end
        end
        FieldHeaderCrc: begin
          if (field_count_q == 3'(HeaderCrcBytes - 1)) begin
            field_count_d = '0;
            if (header_q.membership) begin
              field_d = FieldVector;
            end else if (header_q.length != '0) begin
              field_d = FieldPayload;
            end else begin
              field_d = FieldFrameCrc;
            end
          end
        end
        FieldVector: begin
          if (field_count_q == 3'(VectorBytes - 1)) begin
            field_count_d = '0;
            field_d = header_q.length != '0 ? FieldPayload : FieldFrameCrc;
          end
        end
        FieldPayload: begin
          field_count_d   = '0;
          payload_count_d = payload_count_q + 1'b1;
          if (payload_count_q == payload_bytes - 1'b1) begin
            field_d = FieldFrameCrc;
          end
        end
        FieldFrameCrc: begin
          if (field_count_q == 3'(FrameCrcBytes - 1)) begin
            field_d = FieldDone;
          end
        end
        default: begin
        end
      endcase
    end

    // Park the staging logic between frames
    if (done_d) begin
      field_d        = FieldDone;
      staged_valid_d = 1'b0;
    end
  end

  // Prefetch from the rising edge of the request
  assign fetch_start = valid_rise;
  assign req_issue = fetch_run_q && !req_valid_q && fetch_next_q != fetch_total_q
                     && word_count_q != 2'd2;
  assign word_push = req_valid_q && fetch_rsp_i.valid && !req_stale_q;

  // Keep at most two words and one request in flight
  always_comb begin
    req_valid_d    = req_valid_q;
    req_buffer_d   = req_buffer_q;
    req_word_d     = req_word_q;
    req_stale_d    = req_stale_q;
    fetch_run_d    = fetch_run_q;
    fetch_next_d   = fetch_next_q;
    fetch_total_d  = fetch_total_q;
    fetch_buffer_d = fetch_buffer_q;
    word_d         = word_q;
    word_rd_d      = word_rd_q;
    word_wr_d      = word_wr_q;
    word_count_d   = word_count_q;

    // Retire the outstanding request
    if (req_valid_q && fetch_rsp_i.valid) begin
      req_valid_d = 1'b0;
      req_stale_d = 1'b0;
    end

    // Queue the answer and hand words to the staging logic
    if (word_push) begin
      word_d[word_wr_q] = fetch_rsp_i.data;
      word_wr_d         = !word_wr_q;
    end
    if (stage_take && stage_pop) begin
      word_rd_d = !word_rd_q;
    end
    word_count_d = word_count_q + 2'(word_push) - 2'(stage_take && stage_pop);

    // Issue the next word
    if (req_issue) begin
      req_valid_d  = 1'b1;
      req_buffer_d = fetch_buffer_q;
      req_word_d   = fetch_next_q[TbufAddrW-1:0];
      fetch_next_d = fetch_next_q + 1'b1;
    end

    // Start, cancel or finish a prefetch
    // A request still in flight stays valid until answered, and its answer is dropped.
    if (fetch_start || (!tx_req_i.valid && !busy_q) || frame_stop) begin
      fetch_run_d  = 1'b0;
      word_count_d = '0;
      word_rd_d    = 1'b0;
      word_wr_d    = 1'b0;
      if (req_valid_q && !fetch_rsp_i.valid) begin
        req_stale_d = 1'b1;
      end
      if (req_issue) begin
        req_valid_d  = 1'b0;
        fetch_next_d = fetch_next_q;
      end
    end
    if (fetch_start) begin
      fetch_run_d    = !tx_req_i.header.null_frame && tx_req_i.header.length != '0;
      fetch_next_d   = '0;
      fetch_total_d  = WordCountW'(({1'b0, tx_req_i.header.length} + 8'd1) >> 1);
      fetch_buffer_d = tx_req_i.buffer;
    end
  end

  // Register the sequencer
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q      <= PhIdle;
      sample_q     <= '0;
      bit_count_q  <= '0;
      shift_q      <= '0;
      shift_last_q <= 1'b0;
      wus_second_q <= 1'b0;
      dynamic_q    <= 1'b0;
      txd_q        <= 1'b1;
      txen_n_q     <= 1'b1;
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      underrun_q   <= 1'b0;
    end else begin
      phase_q      <= phase_d;
      sample_q     <= sample_d;
      bit_count_q  <= bit_count_d;
      shift_q      <= shift_d;
      shift_last_q <= shift_last_d;
      wus_second_q <= wus_second_d;
      dynamic_q    <= dynamic_d;
      txd_q        <= txd_d;
      txen_n_q     <= txen_n_d;
      busy_q       <= busy_d;
      done_q       <= done_d;
      underrun_q   <= underrun_d;
    end
  end

  // Register the byte staging
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      header_q        <= '0;
      vector_q        <= '0;
      crc16_q         <= '0;
      crc32_q         <= '0;
      field_q         <= FieldDone;
      field_count_q   <= '0;
      payload_count_q <= '0;
      staged_valid_q  <= 1'b0;
      staged_byte_q   <= '0;
      staged_crc16_q  <= 1'b0;
      staged_crc32_q  <= 1'b0;
      staged_last_q   <= 1'b0;
    end else begin
      header_q        <= header_d;
      vector_q        <= vector_d;
      crc16_q         <= crc16_d;
      crc32_q         <= crc32_d;
      field_q         <= field_d;
      field_count_q   <= field_count_d;
      payload_count_q <= payload_count_d;
      staged_valid_q  <= staged_valid_d;
      staged_byte_q   <= staged_byte_d;
      staged_crc16_q  <= staged_crc16_d;
      staged_crc32_q  <= staged_crc32_d;
      staged_last_q   <= staged_last_d;
    end
  end

  // Register the prefetch
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      req_valid_q      <= 1'b0;
      req_buffer_q     <= '0;
      req_word_q       <= '0;
      req_stale_q      <= 1'b0;
      req_valid_seen_q <= 1'b0;
      fetch_run_q      <= 1'b0;
      fetch_next_q     <= '0;
      fetch_total_q    <= '0;
      fetch_buffer_q   <= '0;
      word_q           <= '{default: '0};
      word_rd_q        <= 1'b0;
      word_wr_q        <= 1'b0;
      word_count_q     <= '0;
    end else begin
      req_valid_q      <= req_valid_d;
      req_buffer_q     <= req_buffer_d;
      req_word_q       <= req_word_d;
      req_stale_q      <= req_stale_d;
      req_valid_seen_q <= tx_req_i.valid;
      fetch_run_q      <= fetch_run_d;
      fetch_next_q     <= fetch_next_d;
      fetch_total_q    <= fetch_total_d;
      fetch_buffer_q   <= fetch_buffer_d;
      word_q           <= word_d;
      word_rd_q        <= word_rd_d;
      word_wr_q        <= word_wr_d;
      word_count_q     <= word_count_d;
    end
  end

  // Note an uncorrectable payload word of this frame, and report the frame at its end
  // The flag is only set by answers that are kept, so a dropped answer of a cancelled prefetch
  // never marks the next frame.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      word_bad_q     <= 1'b0;
      crc_inverted_q <= 1'b0;
    end else begin
      if (fetch_start) begin
        word_bad_q <= 1'b0;
      end else if (word_push && fetch_rsp_i.uncorrectable) begin
        word_bad_q <= 1'b1;
      end
      crc_inverted_q <= frame_stop && !underrun_d && word_bad_q;
    end
  end

  // Track how long fetches of this frame have waited
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      req_age_q    <= '0;
      fetch_slow_q <= 1'b0;
    end else begin
      if (!req_valid_q || fetch_rsp_i.valid) begin
        req_age_q <= '0;
      end else if (req_age_q != '1) begin
        req_age_q <= req_age_q + 1'b1;
      end
      if (fetch_start) begin
        fetch_slow_q <= 1'b0;
      end else if (req_valid_q && req_age_q >= AgeW'(SlowFetchClocks)) begin
        fetch_slow_q <= 1'b1;
      end
    end
  end

  // Drive the outputs from flops
  assign fetch_req_o.valid  = req_valid_q;
  assign fetch_req_o.buffer = req_buffer_q;
  assign fetch_req_o.word   = req_word_q;
  assign txd_o              = txd_q;
  assign txen_n_o           = txen_n_q;
  assign busy_o             = busy_q;
  assign done_o             = done_q;
  assign underrun_o         = underrun_q;
  assign crc_inverted_o     = crc_inverted_q;

  // Check the fetch handshake
  `STG_ASSERT(fetch_req_held,
              fetch_req_o.valid && !fetch_rsp_i.valid |=> fetch_req_o.valid && $stable
              (fetch_req_o.buffer) && $stable(fetch_req_o.word))
  `STG_ASSERT(fetch_rsp_requested, fetch_rsp_i.valid |-> fetch_req_o.valid)
  `STG_ASSERT(prefetch_depth, word_count_q <= 2'd2)

  // Check the start strobes
  `STG_ASSERT(go_on_utick, tx_go_i |-> utick_i)
  `STG_ASSERT(go_with_request, tx_go_i |-> tx_req_i.valid)
  `STG_ASSERT(go_when_free, (tx_go_i || cas_go_i || wus_go_i) |-> !busy_q)

  // Check that an underrun only follows a fetch slower than 1 us
  `STG_ASSERT(underrun_only_slow, underrun_q |-> fetch_slow_q)
  `STG_ASSERT(crc_inverted_at_frame_end, crc_inverted_q |-> done_q && !underrun_q)

  // Check the line outputs
  `STG_ASSERT(txen_with_busy, !txen_n_q |-> busy_q)
  `STG_ASSERT(stretch_low, phase_q == PhStretch |-> !txd_q && !txen_n_q && dynamic_q)
  `STG_ASSERT(stretch_ends_off_grid,
              phase_q == PhStretch && utick_i && minislot_off_i |=> phase_q == PhEnd)
  `STG_ASSERT(done_ends_busy, done_q |-> !busy_q)
  `STG_ASSERT(idle_when_free, !busy_q |-> phase_q == PhIdle)

endmodule

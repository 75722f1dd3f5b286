// Channel decoder bit layer

module stg_chan_dec_bit
  import stg_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_n_i,
    input  logic [       3:0] tss_len_i,
    input  logic              utick_i,
    input  logic [StampW-1:0] stamp_i,
    input  logic              rxd_i,
    input  logic              abort_i,
    input  logic              stretch_i,
    output logic              idle_o,
    output logic              low_o,
    output logic              byte_start_o,
    output logic              first_byte_o,
    output logic [StampW-1:0] edge_stamp_o,
    output logic              byte_done_o,
    output logic [       7:0] byte_data_o,
    output logic              end_seq_o,
    output logic              coding_err_o,
    output logic              cas_o,
    output logic              wus_o
);

  `include "stg_assert.svh"

  localparam int unsigned VoteSamples = 5;
  localparam int unsigned PhaseW = 3;
  localparam logic [PhaseW-1:0] StrobePhase = PhaseW'(4);
  localparam int unsigned IdleSamples = 11 * SamplesPerBit;
  localparam int unsigned IdleCountW = 7;
  localparam int unsigned LowCountW = 7;
  localparam logic [LowCountW-1:0] LowCountMax = '1;
  localparam logic [LowCountW-1:0] FrameLowMin = LowCountW'(2);
  localparam logic [LowCountW-1:0] CasLowMin = LowCountW'(26);
  localparam logic [LowCountW-1:0] CasLowMax = LowCountW'(34);
  localparam logic [LowCountW-1:0] WusLowMin = LowCountW'(50);
  localparam logic [LowCountW-1:0] WusLowMax = LowCountW'(70);
  // A truncated TSS leaves the strobe grid off the sender's bits, so the 2-bit high phase
  // before the first byte start can hold 1 to 3 strobes
  localparam logic [1:0] HighStrobesExtra = 2'd2;
  localparam logic [IdleCountW-1:0] HighMinSamples = IdleCountW'(SamplesPerBit / 2);

  typedef enum logic [2:0] {
    BitWaitIdle,
    BitLow,
    BitHigh,
    BitBssLow,
    BitData,
    BitBoundary,
    BitBssEdge,
    BitFes
  } bit_state_e;

  // Input synchronizer
  logic rxd_sync;

  stg_sync #(
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (rxd_i),
      .q_o    (rxd_sync)
  );

  // Sample history and majority vote
  logic [VoteSamples-2:0] sample_q;
  logic [VoteSamples-1:0] window;
  logic [2:0] ones;
  logic vote;
  logic vote_q;
  logic fall;

  assign window = {sample_q, rxd_sync};

  always_comb begin
    ones = '0;
    for (int i = 0; i < VoteSamples; i++) begin
      ones = ones + 3'(window[i]);
    end
  end

  assign vote = (ones >= 3'd3);
  assign fall = utick_i && vote_q && !vote;
  assign low_o = !vote_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sample_q <= '1;
      vote_q   <= 1'b1;
    end else if (utick_i) begin
      sample_q <= window[VoteSamples-2:0];
      vote_q   <= vote;
    end
  end

  // Count filtered ones for channel idle
  logic [IdleCountW-1:0] ones_run_q;
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ones_run_q <= '0;
      idle_q     <= 1'b0;
    end else if (utick_i) begin
      if (!vote) begin
        ones_run_q <= '0;
        idle_q     <= 1'b0;
      end else if (ones_run_q == IdleCountW'(IdleSamples - 1)) begin
        idle_q <= 1'b1;
      end else begin
        ones_run_q <= ones_run_q + 1'b1;
      end
    end
  end

  assign idle_o = idle_q;

  // Realign the sample phase only where a start or byte-start edge is legal
  bit_state_e state_q;
  bit_state_e state_d;
  logic [PhaseW-1:0] phase_q;
  logic realign;
  logic strobe;

  // Take the first byte-start edge only after half a bit of high, because two flipped samples
  // around the rising edge of the frame start can make a glitch of one or two samples in the vote
  logic high_long;

  assign high_long = (ones_run_q >= HighMinSamples);

  always_comb begin
    unique case (state_q)
      BitWaitIdle: realign = fall && idle_q;
      BitHigh: realign = fall && high_long;
      BitBssEdge: realign = fall;
      default: realign = 1'b0;
    endcase
  end

  assign strobe = utick_i && !realign && (phase_q == StrobePhase - 1'b1);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q <= '0;
    end else if (realign) begin
      phase_q <= '0;
    end else if (utick_i) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Classify the low phase that a one has just ended
  logic [LowCountW-1:0] low_count_q;
  logic [LowCountW-1:0] frame_low_max;
  logic low_is_frame;
  logic low_is_cas;
  logic low_is_wus;

  assign frame_low_max = LowCountW'(tss_len_i) + LowCountW'(2);
  assign low_is_frame = (low_count_q >= FrameLowMin) && (low_count_q <= frame_low_max);
  assign low_is_cas = (low_count_q >= CasLowMin) && (low_count_q <= CasLowMax);
  assign low_is_wus = (low_count_q >= WusLowMin) && (low_count_q <= WusLowMax);

  // Walk the bit-level syntax
  logic [1:0] high_count_q;
  logic [2:0] bit_index_q;
  logic [7:0] shift_q;
  logic byte_start_d;
  logic byte_done_d;
  logic end_seq_d;
  logic coding_err_d;
  logic cas_d;
  logic wus_d;

  always_comb begin
    state_d      = state_q;
    byte_start_d = 1'b0;
    byte_done_d  = 1'b0;
    end_seq_d    = 1'b0;
    coding_err_d = 1'b0;
    cas_d        = 1'b0;
    wus_d        = 1'b0;
    if (abort_i) begin
      state_d = BitWaitIdle;
    end else if (realign) begin
      if (state_q == BitWaitIdle) begin
        state_d = BitLow;
      end else begin
        state_d      = BitBssLow;
        byte_start_d = 1'b1;
      end
    end else if (strobe) begin
      unique case (state_q)
        BitLow: begin
          if (vote) begin
            state_d = low_is_frame ? BitHigh : BitWaitIdle;
            cas_d   = low_is_cas;
            wus_d   = low_is_wus;
          end
        end
        BitHigh: begin
          if (high_count_q == HighStrobesExtra) begin
            state_d = BitWaitIdle;
          end
        end
        BitBssLow: begin
          if (vote) begin
            state_d      = BitWaitIdle;
            coding_err_d = 1'b1;
          end else begin
            state_d = BitData;
          end
        end
        BitData: begin
          if (bit_index_q == 3'd7) begin
            state_d     = BitBoundary;
            byte_done_d = 1'b1;
          end
        end
        BitBoundary: state_d = vote ? BitBssEdge : BitFes;
        BitBssEdge: begin
          state_d      = BitWaitIdle;
          coding_err_d = 1'b1;
        end
        // Hold a stretched closing 0 of a dynamic frame until the line rises
        BitFes: begin
          if (vote || !stretch_i) begin
            state_d      = BitWaitIdle;
            end_seq_d    = vote;
            coding_err_d = !vote;
          end
        end
        default:     state_d = BitWaitIdle;
      endcase
    end
  end

  // Count low bits, high bits and data bits
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= BitWaitIdle;
      low_count_q  <= '0;
      high_count_q <= '0;
      bit_index_q  <= '0;
      shift_q      <= '0;
    end else begin
      state_q <= state_d;
      if (realign) begin
        low_count_q  <= '0;
        high_count_q <= '0;
        bit_index_q  <= '0;
      end else if (strobe) begin
        if (state_q == BitLow && !vote && low_count_q != LowCountMax) begin
          low_count_q <= low_count_q + 1'b1;
        end
        if (state_q == BitHigh) begin
          high_count_q <= high_count_q + 1'b1;
        end
        if (state_q == BitData) begin
          bit_index_q <= bit_index_q + 1'b1;
          shift_q     <= {shift_q[6:0], vote};
        end
      end
    end
  end

  // Register the bit-layer strobes
  logic byte_start_q;
  logic first_byte_q;
  logic [StampW-1:0] edge_stamp_q;
  logic byte_done_q;
  logic end_seq_q;
  logic coding_err_q;
  logic cas_q;
  logic wus_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      byte_start_q <= 1'b0;
      first_byte_q <= 1'b0;
      edge_stamp_q <= '0;
      byte_done_q  <= 1'b0;
      end_seq_q    <= 1'b0;
      coding_err_q <= 1'b0;
      cas_q        <= 1'b0;
      wus_q        <= 1'b0;
    end else begin
      byte_start_q <= byte_start_d;
      byte_done_q  <= byte_done_d;
      end_seq_q    <= end_seq_d;
      coding_err_q <= coding_err_d;
      cas_q        <= cas_d;
      wus_q        <= wus_d;
      if (byte_start_d) begin
        first_byte_q <= (state_q == BitHigh);
      end
      if (byte_start_d && state_q == BitHigh) begin
        edge_stamp_q <= stamp_i;
      end
    end
  end

  assign byte_start_o = byte_start_q;
  assign first_byte_o = first_byte_q;
  assign edge_stamp_o = edge_stamp_q;
  assign byte_done_o  = byte_done_q;
  assign byte_data_o  = shift_q;
  assign end_seq_o    = end_seq_q;
  assign coding_err_o = coding_err_q;
  assign cas_o        = cas_q;
  assign wus_o        = wus_q;

  // Bit-layer invariants
  `STG_ASSERT(strobe_on_utick, strobe |-> utick_i)
  `STG_ASSERT(realign_not_strobe, !(realign && strobe))
  `STG_ASSERT(realign_on_fall, realign |-> fall)
  `STG_ASSERT(one_bit_strobe, $onehot0({byte_start_q, byte_done_q, end_seq_q, coding_err_q, cas_q,
                                        wus_q}))
  `STG_ASSERT(frame_states_not_idle,
              (state_q inside {BitBssLow, BitData, BitBoundary, BitBssEdge, BitFes}) |-> !idle_q)

endmodule

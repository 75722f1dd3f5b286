// Host interface message RAM protection registers

module stg_host_if_ecc
  import stg_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_n_i,
    // register writes, the selects from the address decode and the strobes once committed
    input  logic                 cfg_sel_i,
    input  logic                 inject_sel_i,
    input  logic                 cfg_wr_i,
    input  logic                 count_wr_i,
    input  logic                 inject_wr_i,
    input  logic          [31:0] wr_data_i,
    input  logic          [ 3:0] wr_strb_i,
    output logic                 wr_refused_o,
    // interrupt status bits of the two outcomes, and their W1C clear of this clock
    input  logic          [ 1:0] irq_status_i,
    input  logic          [ 1:0] irq_clear_i,
    // message handler side
    input  stg_ecc_evt_t         evt_i,
    input  logic                 init_busy_i,
    input  logic                 inject_done_i,
    output stg_ecc_ctrl_t        ctrl_o,
    // register contents
    output logic          [31:0] cfg_o,
    output logic          [31:0] status_o,
    output logic          [31:0] count_o,
    output logic          [31:0] corr_rec_o,
    output logic          [31:0] uncorr_rec_o,
    output logic          [31:0] inject_o
);

  `include "stg_assert.svh"

  localparam int unsigned CodewordBits = EccWordW;

  // Field positions of ECC_INJECT
  localparam int unsigned InjectBitALsb = 16;
  localparam int unsigned InjectBitBLsb = 24;
  localparam int unsigned InjectDoubleBit = 30;
  localparam int unsigned InjectArmedBit = 31;
  localparam logic [31:0] InjectMask = 32'hFF3F_07FF;

  // Index of each outcome in the two-bit groups
  localparam int unsigned OutCorrected = 0;
  localparam int unsigned OutUncorrectable = 1;

  // Address and client of the first error since the status bit was last clear
  typedef struct packed {
    logic                   valid;
    stg_ecc_client_e        client;
    logic [MsgRamAddrW-1:0] addr;
  } record_t;

  logic [31:0] wr_mask;
  logic [ScrubIntervalW-1:0] cfg_written;
  logic inject_applied;
  logic [31:0] inject_held;
  logic [31:0] inject_written;
  logic [EccBitW-1:0] written_bit_a;
  logic [EccBitW-1:0] written_bit_b;
  logic cfg_bad;
  logic inject_bad;

  logic [ScrubIntervalW-1:0] interval_q;
  logic inject_armed_q;
  logic [MsgRamAddrW-1:0] inject_addr_q;
  logic [EccBitW-1:0] inject_bit_a_q;
  logic [EccBitW-1:0] inject_bit_b_q;
  logic inject_double_q;
  logic inject_renewed_q;
  logic [EccCountW-1:0] count_d[2];
  logic [EccCountW-1:0] count_q[2];
  logic [1:0] count_clear;
  logic [1:0] outcome;
  logic [1:0] record_take;
  record_t [1:0] record_q;

  // Merge the write data under the byte mask
  // A write that leaves byte lane 3 alone keeps armed as the done strobe of this clock leaves it,
  // so that it never arms again an injection already applied.
  assign inject_applied = inject_done_i && !inject_renewed_q;
  assign inject_held = {inject_o[InjectArmedBit] && !inject_applied, inject_o[InjectArmedBit-1:0]};
  assign wr_mask = {{8{wr_strb_i[3]}}, {8{wr_strb_i[2]}}, {8{wr_strb_i[1]}}, {8{wr_strb_i[0]}}};
  assign cfg_written = interval_q & ~wr_mask[ScrubIntervalW-1:0] |
      wr_data_i[ScrubIntervalW-1:0] & wr_mask[ScrubIntervalW-1:0];
  assign inject_written = (inject_held & ~wr_mask | wr_data_i & wr_mask) & InjectMask;
  assign written_bit_a = inject_written[InjectBitALsb+:EccBitW];
  assign written_bit_b = inject_written[InjectBitBLsb+:EccBitW];

  // Refuse an interval past the sweep limit, and bit positions outside the codeword
  assign cfg_bad = cfg_written > ScrubIntervalW'(ScrubIntervalMax);
  assign inject_bad = written_bit_a >= EccBitW'(CodewordBits) ||
      inject_written[InjectDoubleBit] &&
      (written_bit_b >= EccBitW'(CodewordBits) || written_bit_b == written_bit_a);
  assign wr_refused_o = cfg_sel_i && cfg_bad || inject_sel_i && inject_bad;

  // Store the scrub interval and the injection
  // A write in the clock of the done strobe wins, because it names a new injection. The strobe
  // reports a hit of the clock before, so after a write in that clock it belongs to the replaced
  // injection and leaves armed alone.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      interval_q       <= '0;
      inject_armed_q   <= 1'b0;
      inject_addr_q    <= '0;
      inject_bit_a_q   <= '0;
      inject_bit_b_q   <= '0;
      inject_double_q  <= 1'b0;
      inject_renewed_q <= 1'b0;
    end else begin
      inject_renewed_q <= inject_wr_i;
      if (cfg_wr_i) begin
        interval_q <= cfg_written;
      end
      if (inject_wr_i) begin
        inject_armed_q  <= inject_written[InjectArmedBit];
        inject_addr_q   <= inject_written[MsgRamAddrW-1:0];
        inject_bit_a_q  <= written_bit_a;
        inject_bit_b_q  <= written_bit_b;
        inject_double_q <= inject_written[InjectDoubleBit];
      end else if (inject_applied) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  assign ctrl_o = '{
          scrub_interval: interval_q,
          inject_armed: inject_armed_q,
          inject_addr: inject_addr_q,
          inject_bit_a: inject_bit_a_q,
          inject_bit_b: inject_bit_b_q,
          inject_double: inject_double_q,
          inject_renewed: inject_renewed_q
      };

  // Count corrected and uncorrectable reads, a clear of the clock taking effect first
  assign outcome[OutCorrected] = evt_i.corrected;
  assign outcome[OutUncorrectable] = evt_i.uncorrectable;
  assign count_clear[OutCorrected] = count_wr_i && (wr_strb_i[0] || wr_strb_i[1]);
  assign count_clear[OutUncorrectable] = count_wr_i && (wr_strb_i[2] || wr_strb_i[3]);

  always_comb begin
    for (int kind = 0; kind < 2; kind++) begin
      count_d[kind] = count_clear[kind] ? '0 : count_q[kind];
      if (outcome[kind] && count_d[kind] != '1) begin
        count_d[kind] = count_d[kind] + 1'b1;
      end
    end
  end

  // Record an error that finds its status bit clear, or cleared in this clock
  // Clearing the status bit also clears the valid flag of its record, unless an error of the
  // same clock is recorded.
  assign record_take = outcome & (~irq_status_i | irq_clear_i);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_q  <= '{default: '0};
      record_q <= '0;
    end else begin
      count_q <= count_d;
      for (int kind = 0; kind < 2; kind++) begin
        if (record_take[kind]) begin
          record_q[kind] <= '{valid: 1'b1, client: evt_i.client, addr: evt_i.addr};
        end else if (irq_clear_i[kind]) begin
          record_q[kind].valid <= 1'b0;
        end
      end
    end
  end

  // Assemble the register contents
  assign cfg_o = 32'(interval_q);
  assign status_o = 32'(init_busy_i);
  assign count_o = {count_q[OutUncorrectable], count_q[OutCorrected]};
  assign corr_rec_o = {
    record_q[OutCorrected].valid,
    16'b0,
    record_q[OutCorrected].client,
    1'b0,
    record_q[OutCorrected].addr
  };
  assign uncorr_rec_o = {
    record_q[OutUncorrectable].valid,
    16'b0,
    record_q[OutUncorrectable].client,
    1'b0,
    record_q[OutUncorrectable].addr
  };
  assign inject_o = {
    inject_armed_q, inject_double_q, inject_bit_b_q, 2'b0, inject_bit_a_q, 5'b0, inject_addr_q
  };

  // Check the register rules
  `STG_ASSERT(OneOutcomePerClock, !(evt_i.corrected && evt_i.uncorrectable))
  `STG_ASSERT(IntervalInRange, interval_q <= ScrubIntervalW'(ScrubIntervalMax))
  `STG_ASSERT(InjectBitAInRange, inject_bit_a_q < EccBitW'(CodewordBits))
  `STG_ASSERT(InjectBitBInRange, inject_double_q |-> inject_bit_b_q < EccBitW'(CodewordBits))
  `STG_ASSERT(InjectBitsApart, inject_double_q |-> inject_bit_b_q != inject_bit_a_q)
  // Check that armed falls only by a write or by a hit made with the current injection
  `STG_ASSERT(InjectClearedByCurrentHit, $fell(inject_armed_q) && !$past(inject_wr_i) |-> $past
                                         (inject_done_i) && !$past(inject_wr_i, 2))
  `STG_ASSERT(InjectDoneWhileArmed, inject_done_i && !inject_renewed_q |-> inject_armed_q)
  `STG_ASSERT(
      CountsSaturate,
      count_q[OutCorrected] == '1 && !count_clear[OutCorrected] |=> count_q[OutCorrected] == '1)
  `STG_ASSERT(RecordHeldWhileSet,
              irq_status_i[OutUncorrectable] && !irq_clear_i[OutUncorrectable] |=> $stable
              (record_q[OutUncorrectable]))

endmodule

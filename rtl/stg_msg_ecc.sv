// Message RAM initialization, write-back, scrub and injection

module stg_msg_ecc
  import stg_pkg::*;
  import stg_msg_pkg::*;
#(
    parameter int unsigned RamWords = MsgRamWords,
    parameter int unsigned WbDepth  = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  stg_ecc_ctrl_t                ecc_ctrl_i,
    // Only the kind and address of the granted access, and the corrected word, are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_ram_req_t                 access_i,
    input  stg_ram_read_t                read_stage1_i,
    input  stg_ram_read_t                read_stage2_i,
    input  stg_ram_rsp_t                 read_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         init_busy_o,
    output stg_ram_req_t                 init_req_o,
    output stg_ram_req_t                 wb_req_o,
    input  logic                         wb_gnt_i,
    output stg_ram_req_t                 scrub_req_o,
    input  logic                         scrub_gnt_i,
    output logic                         read_room_o,
    output logic          [EccWordW-1:0] inject_flip_o,
    output logic                         inject_done_o
);

  `include "stg_assert.svh"

  localparam int unsigned CountW = $clog2(WbDepth + 3);

  // Write-back queue entry
  typedef struct packed {
    logic                   valid;
    logic [MsgRamAddrW-1:0] addr;
    logic [31:0]            data;
  } wb_entry_t;

  logic                           init_busy_q;
  logic      [   MsgRamAddrW-1:0] init_addr_q;
  wb_entry_t                      wb_q           [WbDepth];
  logic      [       WbDepth-1:0] wb_valid;
  logic      [       WbDepth-1:0] wb_head;
  logic      [       WbDepth-1:0] wb_free;
  logic      [        CountW-1:0] wb_count;
  logic      [        CountW-1:0] outstanding;
  logic                           written;
  logic                           stage2_stale_q;
  logic                           enqueue;
  logic      [ScrubIntervalW-1:0] scrub_timer_q;
  logic                           scrub_req_q;
  logic                           scrub_due;
  logic      [   MsgRamAddrW-1:0] scrub_addr_q;
  logic                           inject_hit;
  logic                           inject_done_q;
  logic      [      EccWordW-1:0] inject_mask;

  assign written = access_i.req && access_i.write;

  // Write every word with zero data and check bits after reset
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == MsgRamAddrW'(RamWords - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  always_comb begin
    init_req_o       = '0;
    init_req_o.req   = init_busy_q;
    init_req_o.write = 1'b1;
    init_req_o.addr  = init_addr_q;
  end

  // Mark a read stale once a write to its address is granted after it
  // Stage 1 is the clock after the read grant, in which no other access to the same clock can
  // have been a write of that read, so only stage 2 and the queue need the mark.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage2_stale_q <= 1'b0;
    end else begin
      stage2_stale_q <= written && access_i.addr == read_stage1_i.addr;
    end
  end

  assign enqueue = read_stage2_i.valid && read_rsp_i.corrected && !stage2_stale_q &&
                   !(written && access_i.addr == read_stage2_i.addr);

  // Pick the lowest valid entry to write and the lowest free one to fill
  always_comb begin
    for (int i = 0; i < WbDepth; i++) begin
      wb_valid[i] = wb_q[i].valid;
    end
  end

  assign wb_head = wb_valid & ~(wb_valid - 1'b1);
  assign wb_free = ~wb_valid & ~(~wb_valid - 1'b1);

  always_comb begin
    wb_req_o = '0;
    for (int i = 0; i < WbDepth; i++) begin
      if (wb_head[i]) begin
        wb_req_o.req   = 1'b1;
        wb_req_o.write = 1'b1;
        wb_req_o.addr  = wb_q[i].addr;
        wb_req_o.wdata = wb_q[i].data;
      end
    end
  end

  // Queue corrected words, drop every entry that a granted write makes stale
  // The granted write-back is itself a write to its address, so it leaves the queue the same way.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int i = 0; i < WbDepth; i++) begin
        wb_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < WbDepth; i++) begin
        if (written && wb_q[i].addr == access_i.addr) begin
          wb_q[i].valid <= 1'b0;
        end
        if (enqueue && wb_free[i]) begin
          wb_q[i].valid <= 1'b1;
          wb_q[i].addr  <= read_stage2_i.addr;
          wb_q[i].data  <= read_rsp_i.data;
        end
      end
    end
  end

  // Grant a read only while at most WbDepth words are owed to the queue
  // A clock without room grants no read, so the waiting write-back takes it. One write-back
  // therefore leaves the queue in the two clocks before the last admitted read lands, and the
  // queue never holds more than WbDepth entries although one more word may be owed.
  always_comb begin
    wb_count = '0;
    for (int i = 0; i < WbDepth; i++) begin
      wb_count += CountW'(wb_valid[i]);
    end
  end

  assign outstanding = wb_count + CountW'(read_stage1_i.valid) + CountW'(read_stage2_i.valid);
  assign read_room_o = outstanding <= CountW'(WbDepth);

  // Raise a scrub read every interval, counted from one request to the next
  assign scrub_due = scrub_timer_q == '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      scrub_timer_q <= '0;
      scrub_req_q   <= 1'b0;
      scrub_addr_q  <= '0;
    end else begin
      if (scrub_gnt_i) begin
        scrub_addr_q <= scrub_addr_q == MsgRamAddrW'(RamWords - 1) ? '0 : scrub_addr_q + 1'b1;
      end
      if (ecc_ctrl_i.scrub_interval == '0) begin
        scrub_timer_q <= '0;
        scrub_req_q   <= 1'b0;
      end else if (scrub_due && (!scrub_req_q || scrub_gnt_i)) begin
        scrub_timer_q <= ecc_ctrl_i.scrub_interval - 1'b1;
        scrub_req_q   <= 1'b1;
      end else begin
        if (!scrub_due) begin
          scrub_timer_q <= scrub_timer_q - 1'b1;
        end
        if (scrub_gnt_i) begin
          scrub_req_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    scrub_req_o      = '0;
    scrub_req_o.req  = scrub_req_q && !init_busy_q;
    scrub_req_o.addr = scrub_addr_q;
  end

  // Flip the armed bits of the next write granted to the armed address
  // The host interface clears armed one clock after the done pulse, so the clock of the pulse is
  // masked to keep a second write to that address from taking the flip again, unless the host
  // rewrote the injection in the clock of the hit. The initialization writes are not grants, so
  // an injection armed meanwhile waits for the first granted write.
  always_comb begin
    for (int k = 0; k < EccWordW; k++) begin
      inject_mask[k] = EccBitW'(k) == ecc_ctrl_i.inject_bit_a ||
                       (ecc_ctrl_i.inject_double && EccBitW'(k) == ecc_ctrl_i.inject_bit_b);
    end
  end

  assign inject_hit = written && !init_busy_q && ecc_ctrl_i.inject_armed &&
                      !(inject_done_q && !ecc_ctrl_i.inject_renewed) &&
                      access_i.addr == ecc_ctrl_i.inject_addr;
  assign inject_flip_o = inject_hit ? inject_mask : '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_hit;
    end
  end

  assign inject_done_o = inject_done_q;

  // Check the queue and the pipeline it follows
  `STG_ASSERT(wb_no_overflow, !(enqueue && wb_free == '0))
  `STG_ASSERT(wb_room_exact, outstanding <= CountW'(WbDepth + 1))
  `STG_ASSERT(
      wb_granted_head,
      !wb_gnt_i || (wb_req_o.req && access_i.req && access_i.write && access_i.addr == wb_req_o.addr))
  `STG_ASSERT(no_grant_in_init,
              !init_busy_q || (access_i.req && access_i.write && access_i.addr == init_addr_q))
  `STG_ASSERT(scrub_granted_when_asked, !scrub_gnt_i || scrub_req_o.req)
  // Check that one arming flips one write
  // The host interface may arm again in the clock of the hit or of the done pulse, so only the
  // clock of the pulse can be checked here, and only while the injection was not rewritten.
  `STG_ASSERT(inject_once, inject_hit |=> !inject_hit || ecc_ctrl_i.inject_renewed)
  `STG_ASSERT(inject_never_in_init, !(init_busy_q && inject_flip_o != '0))

  // Check every write-back against the last write to its address, kept per word
  // The per-word record exists only in simulation.
`ifndef STG_NO_ASSERT
  localparam int unsigned RamAddrW = $clog2(RamWords);

  logic [31:0] clock_q;
  logic [31:0] last_write_q[RamWords];
  logic [31:0] read_clock_q[WbDepth];
  logic [31:0] head_read_clock;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      clock_q <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (written) begin
      last_write_q[access_i.addr[RamAddrW-1:0]] <= clock_q;
    end
    for (int i = 0; i < WbDepth; i++) begin
      if (enqueue && wb_free[i]) begin
        read_clock_q[i] <= clock_q - 32'd2;
      end
    end
  end

  always_comb begin
    head_read_clock = '0;
    for (int i = 0; i < WbDepth; i++) begin
      if (wb_head[i]) begin
        head_read_clock = read_clock_q[i];
      end
    end
  end

  `STG_ASSERT(wb_after_last_write,
              !wb_gnt_i || last_write_q[wb_req_o.addr[RamAddrW-1:0]] < head_read_clock)
`endif

  // Check that a write-back never follows a newer write to its address
  for (genvar i = 0; i < WbDepth; i++) begin : g_wb_check
    `STG_ASSERT(wb_entry_current,
                wb_q[i].valid && written && access_i.addr == wb_q[i].addr |=> !wb_q[i].valid)
  end

endmodule

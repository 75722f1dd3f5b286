// Message handler unit testbench

`timescale 1ns / 1ps

// Signals of the unit, driven and sampled by the testbench classes
interface tb_msg_handler_if (
    input logic clk
);
  import stg_pkg::*;

  logic             rst_n;
  longint           cycle;
  stg_poc_ctrl_t    poc;
  stg_rbus_req_t    rbus_req;
  stg_rbus_rsp_t    rbus_rsp;
  stg_match_req_t   match_req;
  logic             match_ready;
  stg_match_rsp_t   match_rsp;
  stg_tx_release_t  tx_release        [NumChannels];
  stg_fetch_req_t   fetch_req         [NumChannels];
  stg_fetch_rsp_t   fetch_rsp         [NumChannels];
  stg_tbuf_wr_t     tbuf_wr           [NumChannels];
  stg_slot_result_t slot_result;
  logic             slot_result_valid;
  logic             slot_result_ready;
  stg_mh_evt_t      evt;
  stg_ecc_ctrl_t    ecc_ctrl;
  logic             inject_done;
  logic             init_busy;
  logic [1:0]       irq_status;
  logic [1:0]       irq_clear;
  logic [31:0]      ecc_count;
  logic [31:0]      ecc_corr_rec;
  logic [31:0]      ecc_uncorr_rec;

  // Host interface beside the unit, for the tests of its ECC registers
  logic             host_ecc;
  stg_ecc_ctrl_t    host_ecc_ctrl;
  logic             axi_awvalid;
  logic             axi_awready;
  logic [15:0]      axi_awaddr;
  logic             axi_wvalid;
  logic             axi_wready;
  logic [31:0]      axi_wdata;
  logic [3:0]       axi_wstrb;
  logic             axi_bvalid;
  logic             axi_bready;
  logic [1:0]       axi_bresp;
  logic             axi_arvalid;
  logic             axi_arready;
  logic [15:0]      axi_araddr;
  logic             axi_rvalid;
  logic             axi_rready;
  logic [31:0]      axi_rdata;
  logic [1:0]       axi_rresp;
endinterface

module tb_msg_handler;

  import stg_pkg::*;

  localparam int DataBase = 512;
  localparam int RamWords = 2048;
  localparam longint HazardCycles = 720;
  localparam longint BehindHostCycles = 160;

  // Configuration word layout
  localparam int CfgEnable = 31;
  localparam int CfgIrq = 25;
  localparam int CfgFifo = 24;
  localparam int CfgContinuous = 23;
  localparam int CfgTransmit = 22;
  localparam int CfgChannelB = 21;
  localparam int CfgChannelA = 20;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  longint max_cycles = 4_000_000;

  tb_msg_handler_if tb (.clk(clk));

  always #6.25 clk = !clk;

  initial begin
    tb.cycle = 0;
    tb.rst_n = 1'b0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  always @(posedge clk) begin
    tb.cycle <= tb.cycle + 1;
  end

  // Stop a run that never finishes
  always @(posedge clk) begin
    if (tb.cycle > max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", tb.cycle);
      $fatal(1, "watchdog");
    end
  end

  // Unit under test
  stg_msg_handler dut (
      .clk_i              (clk),
      .rst_n_i            (tb.rst_n),
      .poc_i              (tb.poc),
      .rbus_req_i         (tb.rbus_req),
      .rbus_rsp_o         (tb.rbus_rsp),
      .dyn_evt_i          ('0),
      .match_req_i        (tb.match_req),
      .match_ready_o      (tb.match_ready),
      .match_rsp_o        (tb.match_rsp),
      .tx_release_i       (tb.tx_release),
      .fetch_req_i        (tb.fetch_req),
      .fetch_rsp_o        (tb.fetch_rsp),
      .tbuf_wr_i          (tb.tbuf_wr),
      .slot_result_i      (tb.slot_result),
      .slot_result_valid_i(tb.slot_result_valid),
      .slot_result_ready_o(tb.slot_result_ready),
      .ecc_ctrl_i         (tb.host_ecc ? tb.host_ecc_ctrl : tb.ecc_ctrl),
      .inject_done_o      (tb.inject_done),
      .init_busy_o        (tb.init_busy),
      .evt_o              (tb.evt)
  );

  // Error counts and records of the host interface, fed by the unit's check events
  stg_host_if_ecc u_ecc_regs (
      .clk_i        (clk),
      .rst_n_i      (tb.rst_n),
      .cfg_sel_i    (1'b0),
      .inject_sel_i (1'b0),
      .cfg_wr_i     (1'b0),
      .count_wr_i   (1'b0),
      .inject_wr_i  (1'b0),
      .wr_data_i    ('0),
      .wr_strb_i    ('0),
      .wr_refused_o (),
      .irq_status_i (tb.irq_status),
      .irq_clear_i  (tb.irq_clear),
      .evt_i        (tb.evt.ecc),
      .init_busy_i  (tb.init_busy),
      .inject_done_i(1'b0),
      .ctrl_o       (),
      .cfg_o        (),
      .status_o     (),
      .count_o      (tb.ecc_count),
      .corr_rec_o   (tb.ecc_corr_rec),
      .uncorr_rec_o (tb.ecc_uncorr_rec),
      .inject_o     ()
  );


  `include "tb_msg_handler_host_if.svh"

  // A model word carries a known flag above its 32 bits, words never written are unknown
  typedef logic [32:0] mword_t;
  localparam mword_t Unknown = 33'd0;

  // One whole content of a buffer and the cycles in which it was current
  class Version;
    mword_t header    [ 4];
    mword_t data      [64];
    int     words;
    longint t_start;
    longint t_end;
    bit     delivered;
  endclass

  // A frame that went, or will go, to the FIFO
  class FifoFrame;
    logic             [31:0] rx_header;
    stg_slot_status_t        status;
    logic             [31:0] data      [64];
    int                      rx_length;
    int                      buffer;
    int                      words;
    longint                  pushed;
  endclass

  class InputCmd;
    int            buffer;
    bit            write_cfg;
    bit            write_data;
    bit            set_pending;
    logic   [31:0] cfg;
    logic   [31:0] ptr;
    logic   [31:0] data        [64];
    longint        done_cycle        = -1;
  endclass

  class OutputCmd;
    int       buffer;
    bit       read_header;
    bit       read_data;
    bit       pop;
    longint   issue_cycle;
    longint   done_cycle    = -1;
    bit       expect_empty;
    FifoFrame entry;
  endclass

  // Where a commit into the FIFO must end, and the bad words it must read on the way
  class FifoOutcome;
    int target;
    bit overflow;
    int reads   [$];
  endclass

  class TxDesc;
    bit     hit;
    int     buffer;
    bit     pending;
    int     length;
    mword_t data    [64];
  endclass

  // Testbench state, model and traffic generators
  class Bench;
    virtual tb_msg_handler_if vif;

    function new(virtual tb_msg_handler_if vif);
      this.vif = vif;
    endfunction

    // Stop at the first mismatch
    function void fail(input string message);
      $display("TEST FAILED: %s (cycle %0d)", message, vif.cycle);
      $fatal(1, "%s", message);
    endfunction

    function mword_t known(input logic [31:0] value);
      return {1'b1, value};
    endfunction

    function bit same(input logic [31:0] actual, input mword_t expected,
                      input logic [31:0] mask = 32'hFFFF_FFFF);
      return !expected[32] || ((actual ^ expected[31:0]) & mask) == '0;
    endfunction

    // Reference model of the buffers, written from the interface specification

    logic     [31:0] m_cfg              [     128];
    logic     [31:0] m_ptr              [     128];
    mword_t          m_rx_header        [     128];
    mword_t          m_status           [     128];
    mword_t          m_ram              [RamWords];
    bit              m_pending          [     128];
    Version          versions           [     128] [ $];
    int              last_delivered     [     128];
    int              last_clear         [     128];

    int              ring               [       $];
    int              ring_write;
    FifoFrame        fifo_q             [       $];
    FifoFrame        eligible_q         [       $];
    logic     [31:0] filter_word;
    logic     [ 2:0] fifo_cfg_word;

    InputCmd         input_cmd;
    OutputCmd        output_cmd;
    logic     [31:0] half_cfg           [       2];
    logic     [31:0] half_ptr           [       2];
    logic     [31:0] half_data          [       2] [64];
    bit              ibf_host;

    int              serial;
    int              expect_ibf_refused;
    int              expect_obf_refused;
    int              expect_rx_done;
    int              expect_tx_done;
    int              seen_ibf_refused;
    int              seen_obf_refused;
    int              seen_rx_done;
    int              seen_tx_done;
    int              pushes;
    int              overflows;
    int              fifo_released;
    int              fifo_leave;
    longint          last_push;
    int              fifo_emptied;
    bit              overrun_allowed;
    int              overruns;
    int              frames_committed;
    int              frames_sent;
    int              words_fetched;
    int              outputs_checked;
    int              inputs_done;
    longint          max_commit_cycles;
    longint          max_fetch_cycles;
    longint          max_match_cycles;
    longint          min_match_cycles                    = 1000000;
    longint          min_commit_cycles                   = 1000000;
    bit              ignore_events;

    function int words_of(input int length);
      return (length + 1) / 2;
    endfunction

    function logic [31:0] make_cfg(input bit enable, input bit irq, input bit fifo,
                                   input bit continuous, input bit transmit, input bit channel_b,
                                   input bit channel_a, input int repetition, input int base,
                                   input int slot);
      return {
        enable,
        5'd0,
        irq,
        fifo,
        continuous,
        transmit,
        channel_b,
        channel_a,
        3'(repetition),
        6'(base),
        11'(slot)
      };
    endfunction

    function logic [31:0] make_ptr(input int pointer, input int length);
      return {11'd0, 11'(pointer), 3'd0, 7'(length)};
    endfunction

    function int ptr_of(input int b);
      return int'(m_ptr[b][20:10]);
    endfunction

    function int length_of(input int b);
      return int'(m_ptr[b][6:0]);
    endfunction

    function bit cycle_ok(input logic [31:0] cfg, input int cyc);
      int mask = (1 << cfg[19:17]) - 1;
      return ((cyc ^ int'(cfg[16:11])) & mask) == 0;
    endfunction

    function Version snapshot(input int b, input longint t);
      Version v = new();
      v.header[0] = known(m_cfg[b]);
      v.header[1] = known(m_ptr[b]);
      v.header[2] = m_rx_header[b];
      v.header[3] = m_status[b];
      v.words = words_of(length_of(b));
      for (int i = 0; i < 64; i++) begin
        v.data[i] = i < v.words ? m_ram[(ptr_of(b)+i)%RamWords] : Unknown;
      end
      v.t_start = t;
      v.t_end   = -1;
      return v;
    endfunction

    // Expected new-data flag of a buffer
    function bit model_new_data(input int b);
      if (m_cfg[b][CfgEnable] && m_cfg[b][CfgFifo] && !m_cfg[b][CfgTransmit]) begin
        foreach (fifo_q[i]) begin
          if (fifo_q[i].buffer == b) return 1'b1;
        end
        return 1'b0;
      end
      return last_delivered[b] > last_clear[b];
    endfunction

    // Rebuild the FIFO ring after configuration
    function void rebuild_ring();
      ring.delete();
      for (int b = 0; b < 128; b++) begin
        if (fifo_member(b)) ring.push_back(b);
      end
      ring_write = 0;
      fifo_q.delete();
    endfunction

    function bit fifo_member(input int b);
      return m_cfg[b][CfgEnable] && m_cfg[b][CfgFifo] && !m_cfg[b][CfgTransmit];
    endfunction

    // A member holds a FIFO frame while the model has one stored in it
    function bit fifo_holds(input int b);
      foreach (fifo_q[k]) if (fifo_q[k].buffer == b) return 1'b1;
      return 1'b0;
    endfunction

    // Ring position of the next commit, past the buffers with a bad word 1
    function int fifo_next();
      int w = ring_write;
      for (int k = 0; k < ring.size() && fifo_skip[ring[w]]; k++) w = (w + 1) % ring.size();
      return w;
    endfunction

    // Take the frame of a member out of the FIFO, for a data read or a configuration write
    function FifoFrame fifo_release(input int b);
      foreach (fifo_q[k]) begin
        if (fifo_q[k].buffer == b) begin
          FifoFrame f = fifo_q[k];
          fifo_q.delete(k);
          fifo_released++;
          return f;
        end
      end
      return null;
    endfunction

    // Input command outcome
    function bit range_refused(input int b, input bit write_cfg, input bit write_data,
                               input logic [31:0] cfg, input logic [31:0] ptr);
      int pointer = write_cfg ? int'(ptr[20:10]) : ptr_of(b);
      int length = write_cfg ? int'(ptr[6:0]) : length_of(b);
      int n = words_of(length);
      bit enable = cfg[CfgEnable];
      bit need_inside = (write_cfg && enable) || (write_data && n != 0);
      bit need_overlap = ((write_cfg && enable) || write_data) && n != 0;
      if (need_inside && !(pointer >= DataBase && pointer + n <= RamWords)) return 1'b1;
      if (need_overlap) begin
        for (int j = 0; j < 128; j++) begin
          int other = ptr_of(j);
          int other_n = words_of(length_of(j));
          if (j != b && m_cfg[j][CfgEnable] && other_n != 0 && other < pointer + n &&
              pointer < other + other_n) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function void apply_input(input InputCmd cmd);
      int b = cmd.buffer;
      Version v;
      if (cmd.write_cfg) begin
        bit was_member = fifo_member(b);
        m_cfg[b] = cmd.cfg;
        m_ptr[b] = cmd.ptr;
        m_pending[b] = 1'b0;

        // A change of the members empties the FIFO, a rewrite of a member removes its frame
        if (fifo_member(b) != was_member) begin
          if (fifo_q.size() > 0) fifo_emptied++;
          rebuild_ring();
        end else if (was_member) begin
          void'(fifo_release(b));
        end
      end
      if (cmd.write_data) begin
        for (int i = 0; i < words_of(length_of(b)); i++) m_ram[ptr_of(b)+i] = known(cmd.data[i]);
      end
      if (cmd.set_pending) m_pending[b] = 1'b1;
      v = snapshot(b, vif.cycle);
      if (versions[b].size() > 0 && versions[b][$].t_end < 0) versions[b][$].t_end = vif.cycle;
      versions[b].push_back(v);
      if (cmd.write_cfg) last_clear[b] = versions[b].size() - 1;
    endfunction

    function bit tx_matches(input int b, input int slot, input int cyc, input int ch);
      logic [31:0] c = m_cfg[b];
      return c[CfgEnable] && c[CfgTransmit] && int'(c[10:0]) == slot && cycle_ok(
          c, cyc
      ) && (ch == 0 ? c[CfgChannelA] : c[CfgChannelB]);
    endfunction

    // Lowest enabled transmit buffer for a slot, cycle and channel
    function int model_tx_lookup(input int slot, input int cyc, input int ch);
      for (int b = 0; b < 128; b++) begin
        logic [31:0] c = m_cfg[b];
        if (c[CfgEnable] && c[CfgTransmit] && int'(c[10:0]) == slot && cycle_ok(
                c, cyc
            ) && (ch == 0 ? c[CfgChannelA] : c[CfgChannelB])) begin
          return b;
        end
      end
      return -1;
    endfunction

    // Lowest receive buffer for a slot result
    function int model_rx_lookup(input stg_slot_result_t r);
      bit any_valid = r.status_a.valid_frame || r.status_b.valid_frame;
      for (int b = 0; b < 128; b++) begin
        logic [31:0] c = m_cfg[b];
        bit channel_ok = any_valid ? (r.channel ? c[CfgChannelB] : c[CfgChannelA]) :
                                     (c[CfgChannelA] || c[CfgChannelB]);
        if (c[CfgEnable] && !c[CfgTransmit] && !c[CfgFifo] && int'(c[10:0]) == int'(r.slot_id) &&
            cycle_ok(
                c, int'(r.cycle)
            ) && channel_ok) begin
          return b;
        end
      end
      return -1;
    endfunction

    function stg_slot_status_t model_status(input stg_slot_result_t r, input int b);
      stg_slot_status_t s = '0;
      s.length_mismatch = r.delivered && int'(r.header.length) != length_of(b);
      s.cycle = r.cycle;
      s.channel = r.channel;
      s.membership = r.header.membership;
      s.null_frame = r.header.null_frame;
      s.status_b = r.status_b;
      s.status_a = r.status_a;
      return s;
    endfunction

    function logic [31:0] model_rx_header(input stg_header_t h);
      stg_rx_hdr_t x;
      x.startup = h.startup;
      x.sync = h.sync;
      x.node_id = h.node_id;
      x.length = h.length;
      x.cycle = h.cycle;
      x.slot_id = h.slot_id;
      return x;
    endfunction

    // Event monitor

    task monitor();
      forever begin
        // Sample strobes on the rising edge, where inputs driven on the falling edge have settled
        @(posedge vif.clk);
        if (!vif.rst_n || ignore_events) continue;
        // FIFO outcomes come before pops of the same clock, which the hardware sees one clock late
        if (vif.evt.fifo_not_empty && !fifo_direct) begin
          FifoFrame f;
          int b;
          if (eligible_q.size() == 0) fail("FIFO push without a FIFO frame in flight");
          f = eligible_q.pop_front();
          ring_write = fifo_next();
          b = ring[ring_write];
          if (fifo_holds(b)) fail($sformatf("FIFO push into buffer %0d, which holds a frame", b));
          ring_write = (ring_write + 1) % ring.size();
          f.buffer = b;
          f.words = words_of(f.rx_length) < words_of(length_of(b)) ? words_of(f.rx_length) :
              words_of(length_of(b));
          f.status.length_mismatch = f.rx_length != length_of(b);
          f.pushed = vif.cycle;
          last_push = vif.cycle;
          fifo_q.push_back(f);
          pushes++;
        end
        if (vif.evt.fifo_overflow && !fifo_direct) begin
          if (eligible_q.size() == 0) fail("FIFO overflow without a FIFO frame in flight");
          if (!fifo_holds(ring[fifo_next()])) begin
            fail($sformatf("FIFO overflow with buffer %0d free, %0d of %0d buffers used",
                           ring[fifo_next()], fifo_q.size(), fifo_usable()));
          end
          void'(eligible_q.pop_front());
          overflows++;
        end
        if (vif.evt.ibf_done) begin
          if (input_cmd == null || input_cmd.done_cycle >= 0) fail("input done without a command");
          apply_input(input_cmd);
          input_cmd.done_cycle = vif.cycle;
          inputs_done++;
        end
        if (vif.evt.obf_done) begin
          if (output_cmd == null || output_cmd.done_cycle >= 0)
            fail("output done without a command");
          output_cmd.done_cycle = vif.cycle;
          if (output_cmd.pop) begin
            if (fifo_q.size() == 0) output_cmd.expect_empty = 1'b1;
            else output_cmd.entry = fifo_q.pop_front();
          end else if (output_cmd.read_data) begin
            output_cmd.entry = fifo_release(output_cmd.buffer);
          end
        end
        if (vif.evt.ibf_refused) seen_ibf_refused++;
        if (vif.evt.obf_refused) seen_obf_refused++;
        if (vif.evt.rx_done) seen_rx_done++;
        if (vif.evt.tx_done) seen_tx_done++;
        if (vif.evt.tbuf_overrun) begin
          if (!overrun_allowed) fail("transient buffer overrun");
          overruns++;
        end
        if (vif.evt.fetch_underrun || vif.evt.lock_late)
          fail("unexpected underrun or late lock event");
        if (!ecc_allowed && (vif.evt.ecc.corrected || vif.evt.ecc.uncorrectable || vif.inject_done))
          fail("message RAM error event with no error planted");
      end
    endtask

    // Register bus, as the host interface drives it

    int bus_gap_max = 3;

    task bus_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                    input logic [3:0] wstrb, output logic [31:0] rdata, output bit err,
                    output longint issue);
      int wait_cycles = 0;
      repeat ($urandom_range(0, bus_gap_max)) @(negedge vif.clk);
      vif.rbus_req.valid <= 1'b1;
      vif.rbus_req.write <= write;
      vif.rbus_req.addr  <= addr;
      vif.rbus_req.wdata <= wdata;
      vif.rbus_req.wstrb <= wstrb;
      issue = vif.cycle;
      do begin
        @(negedge vif.clk);
        wait_cycles++;
        if (wait_cycles > 64) fail($sformatf("no register response for 0x%04x", addr));
      end while (!vif.rbus_rsp.valid);
      rdata = vif.rbus_rsp.rdata;
      err   = vif.rbus_rsp.err;

      // Hold the request through the response clock, as a registered requester does
      @(negedge vif.clk);
      vif.rbus_req.valid <= 1'b0;
    endtask

    task reg_write(input logic [15:0] addr, input logic [31:0] data, output bit err,
                   input logic [3:0] wstrb = 4'hF);
      logic [31:0] unused;
      longint issue;
      bus_access(1'b1, addr, data, wstrb, unused, err, issue);
    endtask

    task reg_read(input logic [15:0] addr, output logic [31:0] data, output bit err);
      longint issue;
      bus_access(1'b0, addr, '0, 4'h0, data, err, issue);
    endtask

    task write_ok(input logic [15:0] addr, input logic [31:0] data);
      bit err;
      reg_write(addr, data, err);
      if (err) fail($sformatf("SLVERR on write to 0x%04x", addr));
    endtask

    task read_ok(input logic [15:0] addr, output logic [31:0] data);
      bit err;
      reg_read(addr, data, err);
      if (err) fail($sformatf("SLVERR on read of 0x%04x", addr));
    endtask

    task expect_err(input bit write, input logic [15:0] addr, input logic [31:0] data);
      bit err;
      logic [31:0] rdata;
      longint issue;
      bus_access(write, addr, data, 4'hF, rdata, err, issue);
      if (!err) fail($sformatf("no SLVERR on %s of 0x%04x", write ? "write" : "read", addr));
    endtask

    // Host transfers

    function logic [31:0] host_word(input int b, input int i);
      serial++;
      return {4'hA, 3'(b >> 4), 1'b0, 18'(serial), 6'(i)};
    endfunction

    // Fill the host half and issue an input command
    task host_input(input int b, input bit write_cfg, input bit write_data, input bit set_pending,
                    input logic [31:0] cfg, input logic [31:0] ptr, output bit accepted);
      bit err;
      logic [31:0] unused;
      longint issue;
      bit expect_busy;
      bit expect_range;
      int n;
      if (write_cfg) begin
        write_ok(RegIbfCfg, cfg);
        write_ok(RegIbfPtr, ptr);
        half_cfg[ibf_host] = cfg;
        half_ptr[ibf_host] = ptr;
      end
      n = words_of(write_cfg ? int'(ptr[6:0]) : length_of(b));
      if (write_data) begin
        for (int i = 0; i < n; i++) begin
          logic [31:0] w = host_word(b, i);
          write_ok(RegIbfData + 16'(4 * i), w);
          half_data[ibf_host][i] = w;
        end
      end
      bus_access(1'b1, RegIbfCmd, {21'd0, set_pending, write_data, write_cfg, 1'b0, 7'(b)}, 4'hF,
                 unused, err, issue);
      expect_busy = input_cmd != null && (input_cmd.done_cycle < 0 || input_cmd.done_cycle >= issue);
      expect_range = !expect_busy &&
          range_refused(b, write_cfg, write_data, half_cfg[ibf_host], half_ptr[ibf_host]);
      if (err != (expect_busy || expect_range)) begin
        fail($sformatf(
             "IBF_CMD buffer %0d: SLVERR %0d, expected busy %0d range %0d",
             b,
             err,
             expect_busy,
             expect_range
             ));
      end
      accepted = !err;
      if (err) begin
        expect_ibf_refused++;
      end else begin
        InputCmd cmd = new();
        cmd.buffer = b;
        cmd.write_cfg = write_cfg;
        cmd.write_data = write_data;
        cmd.set_pending = set_pending;
        cmd.cfg = half_cfg[ibf_host];
        cmd.ptr = half_ptr[ibf_host];
        cmd.data = half_data[ibf_host];
        input_cmd = cmd;
        ibf_host = !ibf_host;
      end
    endtask

    task wait_input_idle();
      longint start = vif.cycle;
      while (input_cmd != null && input_cmd.done_cycle < 0) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 20000) fail("input transfer never finished");
      end
    endtask

    task wait_output_done(input OutputCmd cmd);
      longint start = vif.cycle;
      while (cmd.done_cycle < 0) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 200000) fail("output transfer never finished");
      end
    endtask

    // Issue an output command; a second command right after checks the busy refusal
    task issue_output(input int b, input bit read_header, input bit read_data, input bit pop,
                      output OutputCmd cmd);
      bit err;
      logic [31:0] unused;
      longint issue;
      bit expect_busy;
      bus_access(1'b1, RegObfCmd, {21'd0, pop, read_data, read_header, 1'b0, 7'(b)}, 4'hF, unused,
                 err, issue);
      expect_busy = output_cmd != null && (output_cmd.done_cycle < 0 || output_cmd.done_cycle >= issue);
      if (err != expect_busy)
        fail($sformatf("OBF_CMD: SLVERR %0d, expected %0d", err, expect_busy));
      cmd = null;
      if (err) begin
        expect_obf_refused++;
      end else begin
        cmd = new();
        cmd.buffer = b;
        cmd.read_header = read_header;
        cmd.read_data = read_data;
        cmd.pop = pop;
        cmd.issue_cycle = issue;
        output_cmd = cmd;
      end
    endtask

    task read_output(input int words, output logic [31:0] header[4], output logic [31:0] data[64],
                     output logic [31:0] status);
      read_ok(RegObfStatus, status);
      for (int w = 0; w < 4; w++) read_ok(RegObfCfg + 16'(4 * w), header[w]);
      for (int i = 0; i < 64; i++) data[i] = '0;
      for (int i = 0; i < words; i++) read_ok(RegObfData + 16'(4 * i), data[i]);
    endtask

    // Read a buffer through the output buffer and find the content it must be one of
    task host_output(input int b, input bit read_header, input bit read_data, input bit try_second);
      OutputCmd cmd;
      OutputCmd second;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      int found = -1;
      int n = read_data ? words_of(length_of(b)) : 0;
      issue_output(b, read_header, read_data, 1'b0, cmd);
      if (cmd == null) return;
      if (try_second) begin
        issue_output(b, read_header, read_data, 1'b0, second);
        if (second != null) cmd = second;
      end
      wait_output_done(cmd);
      read_output(n, header, data, status);
      if (status[0] || int'(status[14:8]) != b)
        fail($sformatf("OBF_STATUS 0x%08x for buffer %0d", status, b));
      for (int k = versions[b].size() - 1; k >= 0 && found < 0; k--) begin
        Version v = versions[b][k];
        bit match = v.t_start <= cmd.done_cycle && (v.t_end < 0 || v.t_end >= cmd.issue_cycle);
        if (match && read_header) begin
          for (int w = 0; w < 3; w++) match &= same(header[w], v.header[w]);
          match &= same(header[3], v.header[3], 32'h3FFF_FFFF);
        end
        // Data is read only through an enabled buffer
        if (match && read_data && v.header[0][31]) begin
          for (int i = 0; i < n; i++) match &= same(data[i], v.data[i]);
        end
        if (match) found = k;
      end
      if (found < 0) begin
        $display("buffer %0d read in cycles %0d..%0d, %0d versions", b, cmd.issue_cycle,
                 cmd.done_cycle, versions[b].size());
        $display("  header %08x %08x %08x %08x, data[0] %08x data[%0d] %08x", header[0], header[1],
                 header[2], header[3], data[0], n - 1, data[n>0?n-1 : 0]);
        if (versions[b].size() > 0) begin
          Version v = versions[b][$];
          $display("  latest %08x %08x %08x %08x, data[0] %08x", v.header[0], v.header[1],
                   v.header[2], v.header[3], v.data[0]);
        end
        fail($sformatf("output of buffer %0d is no whole content", b));
      end
      if (read_data && found > last_clear[b]) last_clear[b] = found;
      outputs_checked++;
    endtask

    // Pop the FIFO and compare with the oldest model frame
    task host_pop();
      OutputCmd cmd;
      logic [31:0] header[4];
      logic [31:0] data[64];
      logic [31:0] status;
      FifoFrame f;
      issue_output(0, 1'b0, 1'b0, 1'b1, cmd);
      if (cmd == null) return;
      wait_output_done(cmd);
      f = cmd.entry;
      read_ok(RegObfStatus, status);
      if (status[15]) begin
        if (f != null) begin
          if (f.pushed < cmd.done_cycle - 4) fail("FIFO pop reported empty with frames stored");
          fifo_q.push_front(f);
        end
        return;
      end
      if (f == null) fail("FIFO pop returned a frame from an empty FIFO");
      if (int'(status[14:8]) != f.buffer)
        fail($sformatf("FIFO pop from buffer %0d, expected %0d", status[14:8], f.buffer));
      read_output(f.words, header, data, status);
      if (header[0] != m_cfg[f.buffer] || header[1] != m_ptr[f.buffer] ||
          header[2] != f.rx_header || header[3][29:0] != f.status[29:0]) begin
        fail($sformatf(
             "FIFO frame header %08x %08x, expected %08x %08x",
             header[2],
             header[3],
             f.rx_header,
             f.status
             ));
      end
      for (int i = 0; i < f.words; i++) begin
        if (data[i] != f.data[i])
          fail($sformatf("FIFO frame word %0d %08x, expected %08x", i, data[i], f.data[i]));
      end
      outputs_checked++;
    endtask

    // Media access and encoder models

    bit frame_pending_release;

    task match_slot(input int slot, input int cyc, output TxDesc desc[2]);
      longint start;
      int requested[2];
      for (int ch = 0; ch < 2; ch++) requested[ch] = model_tx_lookup(slot, cyc, ch);
      vif.match_req.valid   <= 1'b1;
      vif.match_req.slot_id <= 11'(slot);
      vif.match_req.cycle   <= 6'(cyc);
      start = vif.cycle;
      while (!vif.match_ready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.match_req.valid <= 1'b0;
      while (!vif.match_rsp.valid) begin
        @(negedge vif.clk);
        if (vif.cycle - start > 200000) fail("no match response");
      end
      if (vif.cycle - start > max_match_cycles) max_match_cycles = vif.cycle - start;
      if (vif.cycle - start < min_match_cycles) min_match_cycles = vif.cycle - start;
      if (int'(vif.match_rsp.slot_id) != slot || int'(vif.match_rsp.cycle) != cyc)
        fail("match response slot");
      for (int ch = 0; ch < 2; ch++) begin
        stg_tx_desc_t d = ch == 0 ? vif.match_rsp.tx_a : vif.match_rsp.tx_b;
        int expected = model_tx_lookup(slot, cyc, ch);
        int answer = d.hit ? int'(d.buffer) : -1;

        // A reconfiguration that finished after the lock may leave the older choice standing
        if (answer != expected && answer == requested[ch] && (answer < 0 || tx_matches(
                answer, slot, cyc, ch
            ))) begin
          expected = answer;
        end
        desc[ch] = new();
        desc[ch].hit = d.hit;
        desc[ch].buffer = int'(d.buffer);
        desc[ch].pending = d.pending;
        desc[ch].length = int'(d.length);
        if (d.hit != (expected >= 0) || (d.hit && int'(d.buffer) != expected)) begin
          fail($sformatf(
               "match slot %0d cycle %0d channel %0d: hit %0d buffer %0d, expected %0d",
               slot,
               cyc,
               ch,
               d.hit,
               d.buffer,
               expected
               ));
        end
        if (d.hit) begin
          Version v = versions[expected][$];
          if (int'(d.length) != length_of(expected) || d.pending != m_pending[expected]) begin
            fail($sformatf(
                 "match buffer %0d: length %0d pending %0d, expected %0d %0d",
                 expected,
                 d.length,
                 d.pending,
                 length_of(
                     expected
                 ),
                 m_pending[expected]
                 ));
          end
          desc[ch].data = v.data;
        end
      end
    endtask

    // Fetch the payload as the encoder does, then release as media access does
    task fetch_frame(input int ch, input TxDesc d, input bit sent);
      if (!(sent && d.pending)) return;
      for (int i = 0; i < words_of(d.length); i++) begin
        longint start;
        repeat ($urandom_range(0, 6)) @(negedge vif.clk);
        vif.fetch_req[ch].valid  <= 1'b1;
        vif.fetch_req[ch].buffer <= 7'(d.buffer);
        vif.fetch_req[ch].word   <= 6'(i);
        start = vif.cycle;
        do @(negedge vif.clk); while (!vif.fetch_rsp[ch].valid);
        if (vif.cycle - start > max_fetch_cycles) max_fetch_cycles = vif.cycle - start;
        if (!same(vif.fetch_rsp[ch].data, d.data[i])) begin
          fail($sformatf(
               "channel %0d buffer %0d word %0d: %08x, expected %09x",
               ch,
               d.buffer,
               i,
               vif.fetch_rsp[ch].data,
               d.data[i]
               ));
        end
        words_fetched++;
        @(negedge vif.clk);
        vif.fetch_req[ch].valid <= 1'b0;
      end
    endtask

    task release_frame(input int ch, input TxDesc d, input bit sent);
      vif.tx_release[ch].valid  <= 1'b1;
      vif.tx_release[ch].sent   <= sent;
      vif.tx_release[ch].buffer <= 7'(d.buffer);
      if (sent) begin
        if (!m_cfg[d.buffer][CfgContinuous]) m_pending[d.buffer] = 1'b0;
        if (m_cfg[d.buffer][CfgIrq]) expect_tx_done++;
        frames_sent++;
      end
      @(negedge vif.clk);
      vif.tx_release[ch].valid <= 1'b0;
    endtask

    task run_frame(input TxDesc desc[2]);
      bit sent[2];
      for (int ch = 0; ch < 2; ch++) sent[ch] = $urandom_range(0, 9) != 0;
      fork
        if (desc[0].hit) fetch_frame(0, desc[0], sent[0]);
        if (desc[1].hit) fetch_frame(1, desc[1], sent[1]);
      join
      repeat ($urandom_range(0, 20)) @(negedge vif.clk);
      for (int ch = 0; ch < 2; ch++) begin
        if (desc[ch].hit) release_frame(ch, desc[ch], sent[ch]);
      end
    endtask

    // Look ahead one slot while the previous frame runs
    task media_run(input int slots, input int slot_max, ref bit stop);
      TxDesc previous[2];
      TxDesc current[2];
      bit have_previous = 0;
      int last_slot = -1;
      for (int s = 0; s < slots && !stop; s++) begin
        int slot;
        do slot = $urandom_range(1, slot_max); while (slot == last_slot);
        last_slot = slot;
        fork
          match_slot(slot, $urandom_range(0, 63), current);
          if (have_previous) run_frame(previous);
        join
        previous = current;
        have_previous = 1;
        repeat ($urandom_range(0, 40)) @(negedge vif.clk);
      end
      if (have_previous) run_frame(previous);
    endtask

    // Frame processing model

    bit handoff_hold;
    bit handoff_go;
    bit tbuf_written;

    // Write the transient buffer, hand over the slot result and wait for the commit
    task slot_end(input int slot, input int cyc, input int kind, input int ch, input int length,
                  output longint duration);
      stg_slot_result_t r = '0;
      logic [31:0] words[64];
      int n = words_of(length);
      int b;
      longint handoff;
      Version previous;
      serial++;

      // Build the result, kind 0 delivered, 1 null, 2 no frame
      r.slot_id = 11'(slot);
      r.cycle   = 6'(cyc);
      if (kind != 2) begin
        r.channel = 1'(ch);
        r.header.slot_id = 11'(slot);
        r.header.cycle = 6'(cyc);
        r.header.length = 7'(length);
        r.header.node_id = 6'(serial);
        r.header.sync = 1'($urandom_range(0, 1));
        r.header.startup = r.header.sync && $urandom_range(0, 1);
        r.header.membership = 1'($urandom_range(0, 1));
        r.header.null_frame = kind == 1;
        r.delivered = kind == 0;
        if (ch == 0) begin
          r.status_a.valid_frame = 1'b1;
          r.status_b.valid_frame = 1'($urandom_range(0, 1));
        end else begin
          r.status_b.valid_frame = 1'b1;
        end
      end
      r.status_a.activity = r.status_a.valid_frame || $urandom_range(0, 1);
      r.status_b.activity = r.status_b.valid_frame || $urandom_range(0, 1);
      r.status_a.syntax_err = !r.status_a.valid_frame && $urandom_range(0, 1);
      r.status_b.content_err = !r.status_b.valid_frame && $urandom_range(0, 1);

      // Write the payload words at frame pace
      if (kind != 2) begin
        for (int i = 0; i < n; i++) begin
          words[i] = {4'hD, 1'(ch), 3'd0, 18'(serial), 6'(i)};
          repeat ($urandom_range(0, 2)) @(negedge vif.clk);
          vif.tbuf_wr[ch].valid <= 1'b1;
          vif.tbuf_wr[ch].addr  <= 6'(i);
          vif.tbuf_wr[ch].data  <= words[i];
          @(negedge vif.clk);
          vif.tbuf_wr[ch].valid <= 1'b0;
        end
      end

      // Hand over and predict the outcome
      if (handoff_hold) begin
        tbuf_written = 1'b1;
        while (!handoff_go) @(negedge vif.clk);
      end
      vif.slot_result <= r;
      vif.slot_result_valid <= 1'b1;
      while (!vif.slot_result_ready) @(negedge vif.clk);
      handoff = vif.cycle;
      @(negedge vif.clk);
      vif.slot_result_valid <= 1'b0;
      b = model_rx_lookup(r);
      if (b >= 0) begin
        Version v;
        if (r.delivered) begin
          int copy = n < words_of(length_of(b)) ? n : words_of(length_of(b));
          for (int i = 0; i < copy; i++) m_ram[ptr_of(b)+i] = known(words[i]);
          m_rx_header[b] = known(model_rx_header(r.header));
          if (m_cfg[b][CfgIrq]) expect_rx_done++;
        end
        m_status[b] = known(model_status(r, b));
        v = snapshot(b, handoff);
        v.delivered = r.delivered;
        previous = versions[b].size() > 0 ? versions[b][$] : null;
        versions[b].push_back(v);
        if (r.delivered) last_delivered[b] = versions[b].size() - 1;
      end else if (r.delivered && ring.size() > 0 &&
                   ((slot ^ int'(filter_word[10:0])) & int'(filter_word[26:16])) == 0 &&
                   fifo_cfg_word[ch] && !(fifo_cfg_word[2] && r.header.null_frame)) begin
        FifoFrame f = new();
        f.rx_header = model_rx_header(r.header);
        f.status = model_status(r, 0);
        f.rx_length = length;
        for (int i = 0; i < 64; i++) f.data[i] = i < n ? words[i] : '0;
        eligible_q.push_back(f);
      end
      do @(negedge vif.clk); while (!vif.slot_result_ready);
      duration = vif.cycle - handoff;
      if (previous != null) previous.t_end = vif.cycle;
      if (duration > max_commit_cycles) max_commit_cycles = duration;
      if (r.delivered && n == 64 && duration < min_commit_cycles) min_commit_cycles = duration;
      if (duration > HazardCycles) fail($sformatf("commit took %0d cycles", duration));
      frames_committed++;
    endtask

    // Configuration

    int tx_buffers[$];
    int rx_buffers[$];
    int fifo_buffers[$];
    int next_pointer;

    task config_buffer(input int b, input logic [31:0] cfg, input int length, input bit write_data,
                       input bit set_pending);
      bit accepted;
      logic [31:0] ptr = make_ptr(next_pointer, length);
      host_input(b, 1'b1, write_data, set_pending, cfg, ptr, accepted);
      if (!accepted) fail($sformatf("configuration of buffer %0d refused", b));
      next_pointer += words_of(length);
      wait_input_idle();
    endtask

    // Random roles, slots and lengths that fit the data section
    task configure_random(input int n_tx, input int n_rx, input int n_fifo, input int tx_slots,
                          input int rx_slots);
      int order[128];
      foreach (order[i]) order[i] = i;
      order.shuffle();
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      for (int k = 0; k < n_tx + n_rx + n_fifo; k++) begin
        int b = order[k];
        int length = $urandom_range(0, 3) == 0 ? 127 : $urandom_range(0, 60);
        int channels = $urandom_range(1, 3);
        int repetition = $urandom_range(0, 2);
        if (next_pointer + words_of(length) > RamWords) length = 0;
        if (k < n_tx) begin
          config_buffer(b, make_cfg(
                        1,
                        $urandom_range(
                            0, 1
                        ),
                        0,
                        $urandom_range(
                            0, 3
                        ) == 0,
                        1,
                        channels[1],
                        channels[0],
                        repetition,
                        $urandom_range(
                            0, 63
                        ),
                        $urandom_range(
                            1, tx_slots)
                        ), length, 1'b1, $urandom_range(0, 1));
          tx_buffers.push_back(b);
        end else if (k < n_tx + n_rx) begin
          config_buffer(b, make_cfg(
                        1,
                        1,
                        0,
                        0,
                        0,
                        channels[1],
                        channels[0],
                        repetition,
                        $urandom_range(
                            0, 63
                        ),
                        $urandom_range(
                            20, 20 + rx_slots - 1)
                        ), length, 1'b0, 1'b0);
          rx_buffers.push_back(b);
        end else begin
          config_buffer(b, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), length, 1'b0, 1'b0);
          fifo_buffers.push_back(b);
        end
      end
      filter_word   = 32'h0000_0000;
      fifo_cfg_word = 3'b111;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      $display("configured %0d transmit, %0d receive and %0d FIFO buffers, %0d data words used",
               n_tx, n_rx, n_fifo, next_pointer - DataBase);
    endtask

    // Compare the flag registers with the model once traffic has stopped
    task quiet_check(input string where);
      logic [31:0] value;
      wait_input_idle();
      repeat (20) @(negedge vif.clk);
      for (int r = 0; r < 4; r++) begin
        read_ok(RegNewData0 + 16'(4 * r), value);
        for (int i = 0; i < 32; i++) begin
          if (value[i] != model_new_data(32 * r + i)) begin
            fail($sformatf("%s: NEW_DATA of buffer %0d is %0d", where, 32 * r + i, value[i]));
          end
        end
        read_ok(RegTxPending0 + 16'(4 * r), value);
        for (int i = 0; i < 32; i++) begin
          if (value[i] != m_pending[32*r+i]) begin
            fail($sformatf("%s: TX_PENDING of buffer %0d is %0d", where, 32 * r + i, value[i]));
          end
        end
      end
      read_ok(RegFifoStatus, value);
      if (int'(value[7:0]) != fifo_q.size()) begin
        fail($sformatf("%s: FIFO_STATUS count %0d, expected %0d", where, value[7:0], fifo_q.size()
             ));
      end
      if (eligible_q.size() != 0) fail($sformatf("%s: FIFO frames never resolved", where));
      if (seen_rx_done != expect_rx_done || seen_tx_done != expect_tx_done) begin
        fail($sformatf(
             "%s: rx_done %0d/%0d, tx_done %0d/%0d",
             where,
             seen_rx_done,
             expect_rx_done,
             seen_tx_done,
             expect_tx_done
             ));
      end
      if (seen_ibf_refused != expect_ibf_refused || seen_obf_refused != expect_obf_refused) begin
        fail($sformatf(
             "%s: refusals ibf %0d/%0d obf %0d/%0d",
             where,
             seen_ibf_refused,
             expect_ibf_refused,
             seen_obf_refused,
             expect_obf_refused
             ));
      end
      $display("[%0d] %s: flags, FIFO count and events agree", vif.cycle, where);
    endtask

    // Tests

    task pick_rx_slot(output int slot, output int cyc, output int ch);
      int b = rx_buffers[$urandom_range(0, rx_buffers.size()-1)];
      slot = int'(m_cfg[b][10:0]);
      cyc  = $urandom_range(0, 63);
      ch   = m_cfg[b][CfgChannelA] ? 0 : 1;
      if (m_cfg[b][CfgChannelA] && m_cfg[b][CfgChannelB]) ch = $urandom_range(0, 1);
    endtask

    task random_slot_end(input bit hot);
      int slot;
      int cyc;
      int ch;
      int kind;
      int length;
      longint duration;
      pick_rx_slot(slot, cyc, ch);
      if (!hot && $urandom_range(0, 3) == 0) slot = $urandom_range(1, 60);
      kind   = $urandom_range(0, 9) < 7 ? 0 : $urandom_range(1, 2);
      length = $urandom_range(0, 1) ? $urandom_range(0, 127) : 127;
      slot_end(slot, cyc, kind, ch, length, duration);
    endtask

    // Host, media access and frame processing traffic at once
    task traffic(input int ops, input bit hot);
      bit stop = 0;
      int tx_pick;
      int rx_pick;
      tx_pick = hot ? 2 : tx_buffers.size();
      rx_pick = hot ? 2 : rx_buffers.size();
      fork
        begin
          for (int op = 0; op < ops; op++) begin
            int choice = $urandom_range(0, 9);
            bit accepted;
            if (op % 100 == 0) begin
              $display("[%0d] op %0d: %0d inputs, %0d outputs, %0d commits, %0d frames sent",
                       vif.cycle, op, inputs_done, outputs_checked, frames_committed, frames_sent);
            end
            if (choice < 4) begin
              int b = tx_buffers[$urandom_range(0, tx_pick-1)];
              host_input(b, 1'b0, 1'b1, $urandom_range(0, 3) != 0, '0, '0, accepted);
            end else if (choice < 7) begin
              int b = rx_buffers[$urandom_range(0, rx_pick-1)];
              host_output(b, 1'b1, 1'b1, $urandom_range(0, 4) == 0);
            end else if (choice == 7) begin
              host_pop();
            end else if (choice == 9 && fifo_leave && $urandom_range(0, 1) == 0) begin
              leave_random();
            end else if (choice == 8) begin
              int b = $urandom_range(
                  0, 1
              ) ? tx_buffers[$urandom_range(
                  0, tx_pick-1
              )] : rx_buffers[$urandom_range(
                  0, rx_pick-1
              )];
              host_output(b, $urandom_range(0, 1), $urandom_range(0, 1), 1'b0);
            end else begin
              repeat ($urandom_range(0, 200)) @(negedge vif.clk);
            end
          end
          stop = 1;
        end
        media_run(1_000_000, hot ? 3 : 14, stop);
        begin
          while (!stop) begin
            random_slot_end(hot);
            repeat ($urandom_range(0, 60)) @(negedge vif.clk);
          end
        end
      join
    endtask

    task test_random(input int ops, input bit hot);
      if (hot) configure_random(2, 2, 3, 3, 2);
      else configure_random(24, 24, 6, 12, 16);
      void'($value$plusargs("fifo_leave=%d", fifo_leave));
      verbose_leave = 1'b0;
      traffic(ops, hot);
      if (fifo_leave) begin
        $display("%0d data reads and %0d rewrites of FIFO members, %0d frames taken out",
                 leave_reads, leave_rewrites, fifo_released);
        if (fifo_released == 0) fail("no FIFO frame left by a data read or a rewrite");
      end
      quiet_check("after traffic");
      while (fifo_q.size() > 0) host_pop();
      host_pop();
      quiet_check("after FIFO drain");
      $display("max commit %0d cycles, max fetch %0d cycles, max match %0d cycles",
               max_commit_cycles, max_fetch_cycles, max_match_cycles);
    endtask

    task test_basic();
      TxDesc desc[2];
      bit accepted;
      longint duration;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;

      // Configure one transmit, two receive and two FIFO buffers
      $display("[%0d] configure", vif.cycle);
      config_buffer(5, make_cfg(1, 1, 0, 0, 1, 1, 1, 0, 0, 3), 20, 1'b1, 1'b1);
      config_buffer(9, make_cfg(1, 1, 0, 1, 1, 0, 1, 1, 1, 4), 7, 1'b1, 1'b0);
      config_buffer(12, make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 30), 10, 1'b0, 1'b0);
      config_buffer(2, make_cfg(1, 0, 0, 0, 0, 1, 0, 2, 1, 30), 10, 1'b0, 1'b0);
      config_buffer(40, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 16, 1'b0, 1'b0);
      config_buffer(41, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 16, 1'b0, 1'b0);
      tx_buffers = '{5, 9};
      rx_buffers = '{12, 2};
      filter_word = 32'h0;
      fifo_cfg_word = 3'b011;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      quiet_check("after configuration");

      // Transmit a single-shot buffer on both channels
      $display("[%0d] transmit", vif.cycle);
      match_slot(3, 17, desc);
      if (!desc[0].hit || !desc[1].hit || desc[0].buffer != 5 || !desc[0].pending)
        fail("slot 3 match");
      run_frame(desc);
      match_slot(4, 6, desc);
      if (desc[0].hit || desc[1].hit) fail("slot 4 in an even cycle must not match buffer 9");
      match_slot(4, 7, desc);
      if (!desc[0].hit || desc[1].hit || desc[0].pending) fail("slot 4 match");
      run_frame(desc);
      host_input(9, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
      wait_input_idle();
      match_slot(4, 3, desc);
      if (!desc[0].pending) fail("slot 4 pending after input");
      run_frame(desc);
      quiet_check("after transmit");

      // Receive on both receive buffers, the lower number wins
      $display("[%0d] receive", vif.cycle);
      slot_end(30, 5, 0, 0, 10, duration);
      slot_end(30, 5, 0, 1, 6, duration);
      slot_end(30, 6, 0, 1, 14, duration);
      quiet_check("after receive");
      host_output(12, 1'b1, 1'b1, 1'b0);
      host_output(2, 1'b1, 1'b0, 1'b0);
      quiet_check("after header read");
      host_output(2, 1'b0, 1'b1, 1'b0);
      slot_end(30, 9, 1, 0, 4, duration);
      slot_end(30, 9, 2, 0, 0, duration);
      host_output(12, 1'b1, 1'b1, 1'b0);
      quiet_check("after null frame");

      // Send unmatched frames to the FIFO
      $display("[%0d] FIFO", vif.cycle);
      slot_end(100, 1, 0, 0, 12, duration);
      slot_end(101, 1, 0, 1, 40, duration);
      quiet_check("after FIFO frames");
      host_pop();
      host_pop();
      host_pop();
      quiet_check("after FIFO pops");
    endtask

    task test_slverr();
      logic [31:0] value;
      bit accepted;
      OutputCmd cmd;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      $display("[%0d] configure", vif.cycle);
      config_buffer(0, make_cfg(1, 0, 0, 0, 1, 0, 1, 0, 0, 1), 127, 1'b1, 1'b0);
      config_buffer(1, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 2), 40, 1'b0, 1'b0);
      tx_buffers = '{0};
      rx_buffers = '{1};
      write_ok(RegFifoCfg, 32'h5);
      read_ok(RegFifoCfg, value);
      if (value != 32'h5) fail("FIFO_CFG read back");
      write_ok(RegFifoFilter, 32'hFFFF_FFFF);
      read_ok(RegFifoFilter, value);
      if (value != 32'h07FF_07FF) fail("FIFO_FILTER read back");
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Configuration registers outside CONFIG, read-only and unmapped registers
      $display("[%0d] register errors", vif.cycle);
      expect_err(1'b1, RegFifoCfg, 32'h0);
      expect_err(1'b1, RegFifoFilter, 32'h0);
      read_ok(RegFifoCfg, value);
      if (value != 32'h5) fail("FIFO_CFG changed outside CONFIG");
      expect_err(1'b1, RegNewData0, 32'h1);
      expect_err(1'b1, RegTxPending0 + 16'h4, 32'h1);
      expect_err(1'b1, RegIbfStatus, 32'h1);
      expect_err(1'b1, RegObfCfg, 32'h1);
      expect_err(1'b1, RegObfStatus, 32'h1);
      expect_err(1'b1, RegObfData + 16'h10, 32'h1);
      expect_err(1'b0, 16'h0430, 32'h0);
      expect_err(1'b0, 16'h1010, 32'h0);
      expect_err(1'b0, 16'h1218, 32'h0);
      expect_err(1'b0, RegIbfData + 16'h2, 32'h0);
      expect_err(1'b1, 16'h04FC, 32'h0);
      read_ok(RegIbfCmd, value);
      if (value != 0) fail("IBF_CMD reads 0");

      // Honour byte strobes on the host half
      write_ok(RegIbfData + 16'h8, 32'hFFFF_FFFF);
      begin
        bit err;
        reg_write(RegIbfData + 16'h8, 32'h1234_5678, err, 4'b0101);
        if (err) fail("strobed write");
      end
      read_ok(RegIbfData + 16'h8, value);
      if (value != 32'hFF34_FF78) fail($sformatf("strobed IBF_DATA reads %08x", value));
      write_ok(RegIbfCfg, 32'hFFFF_FFFF);
      begin
        bit err;
        reg_write(RegIbfCfg, 32'h0000_0000, err, 4'b0010);
      end
      read_ok(RegIbfCfg, value);
      if (value != 32'hFFFF_00FF) fail($sformatf("strobed IBF_CFG reads %08x", value));

      // Refuse ranges outside the data section or on top of another buffer
      $display("[%0d] range refusals", vif.cycle);
      host_input(7, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(500, 10),
                 accepted);
      if (accepted) fail("pointer below the data section accepted");
      read_ok(RegIbfPtr, value);
      if (value != make_ptr(500, 10)) fail("halves swapped on a refused command");
      host_input(7, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(2040, 20),
                 accepted);
      if (accepted) fail("range past the data section accepted");
      host_input(7, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(
                 DataBase + 63, 4), accepted);
      if (accepted) fail("overlap with buffer 0 accepted");
      host_input(7, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(
                 DataBase + 64 + 19, 4), accepted);
      if (accepted) fail("overlap with buffer 1 accepted");
      host_input(7, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(2038, 20),
                 accepted);
      if (!accepted) fail("range ending at the last word refused");
      wait_input_idle();
      host_input(8, 1'b1, 1'b0, 1'b0, make_cfg(0, 0, 0, 0, 0, 1, 0, 0, 0, 9), make_ptr(100, 8),
                 accepted);
      if (!accepted) fail("disabled configuration refused");
      wait_input_idle();
      host_input(8, 1'b0, 1'b1, 1'b0, '0, '0, accepted);
      if (accepted) fail("data transfer into the header section accepted");
      host_input(1, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 2), make_ptr(
                 DataBase + 64 + 10, 40), accepted);
      if (!accepted) fail("moving a buffer over its own range refused");
      wait_input_idle();

      // Refuse commands while the shadow half is busy
      $display("[%0d] busy refusals", vif.cycle);
      for (int k = 0; k < 4; k++) begin
        host_input(0, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
        bus_gap_max = 0;
        host_input(0, 1'b0, 1'b0, 1'b1, '0, '0, accepted);
        bus_gap_max = 3;
        wait_input_idle();
      end
      if (expect_ibf_refused < 8) fail("too few input refusals exercised");
      bus_gap_max = 0;
      for (int k = 0; k < 4; k++) host_output(0, 1'b1, 1'b1, 1'b1);
      bus_gap_max = 3;
      if (expect_obf_refused < 2) fail("too few output refusals exercised");
      quiet_check("after refusals");
    endtask

    task test_fifo();
      longint duration;
      logic [31:0] value;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      $display("[%0d] configure", vif.cycle);
      config_buffer(10, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 20, 1'b0, 1'b0);
      config_buffer(3, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 127, 1'b0, 1'b0);
      config_buffer(77, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 6, 1'b0, 1'b0);
      config_buffer(50, make_cfg(1, 0, 1, 0, 0, 1, 1, 0, 0, 0), 30, 1'b0, 1'b0);
      config_buffer(4, make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 5), 8, 1'b0, 1'b0);
      rx_buffers = '{4};
      filter_word = {5'd0, 11'h700, 5'd0, 11'h100};
      fifo_cfg_word = 3'b111;
      write_ok(RegFifoFilter, filter_word);
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Fill past capacity, with frames the filter drops in between
      $display("[%0d] fill", vif.cycle);
      slot_end(12'h105, 1, 0, 0, 10, duration);
      slot_end(12'h105, 2, 0, 1, 40, duration);
      slot_end(12'h210, 3, 0, 0, 10, duration);
      slot_end(5, 4, 0, 1, 10, duration);
      slot_end(12'h1FF, 5, 1, 0, 10, duration);
      slot_end(12'h1FF, 6, 0, 1, 127, duration);
      slot_end(12'h1FF, 7, 0, 0, 3, duration);
      slot_end(12'h1FF, 8, 0, 0, 3, duration);
      slot_end(12'h1FF, 9, 0, 1, 0, duration);
      if (pushes != 4 || overflows != 2)
        fail($sformatf("%0d pushes, %0d overflows", pushes, overflows));
      read_ok(RegFifoStatus, value);
      if (value != 32'h104) fail($sformatf("FIFO_STATUS %08x", value));
      write_ok(RegFifoStatus, 32'h0);
      read_ok(RegFifoStatus, value);
      if (value != 32'h104) fail("FIFO_STATUS overflow cleared by a 0 write");
      write_ok(RegFifoStatus, 32'h100);
      read_ok(RegFifoStatus, value);
      if (value != 32'h004) fail("FIFO_STATUS overflow not cleared");
      quiet_check("after fill");

      // Pop in order, then once more from the empty FIFO
      $display("[%0d] drain", vif.cycle);
      repeat (4) host_pop();
      host_pop();
      read_ok(RegObfStatus, value);
      if (!value[15]) fail("pop from an empty FIFO not flagged");
      quiet_check("after drain");

      // Wrap around the ring with pops in between
      $display("[%0d] wrap", vif.cycle);
      for (int k = 0; k < 10; k++) begin
        slot_end(12'h100 + k, k, 0, k % 2, $urandom_range(0, 127), duration);
        if (k % 3 == 2) host_pop();
      end
      read_ok(RegObfStatus, value);
      if (value[15]) fail("empty flag after a successful pop");
      while (fifo_q.size() > 0) host_pop();
      quiet_check("after wrap");

      // Channel filter
      vif.poc.state <= POC_CONFIG;
      fifo_cfg_word = 3'b101;
      write_ok(RegFifoCfg, {29'd0, fifo_cfg_word});
      vif.poc.state <= POC_NORMAL_ACTIVE;
      slot_end(12'h120, 1, 0, 1, 10, duration);
      slot_end(12'h121, 1, 0, 0, 10, duration);
      if (fifo_q.size() != 1) fail("channel filter");
      host_pop();
      quiet_check("after channel filter");
    endtask

    task test_max_payload();
      TxDesc desc[2];
      bit accepted;
      longint duration;
      OutputCmd cmd;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      $display("[%0d] configure", vif.cycle);
      config_buffer(20, make_cfg(1, 1, 0, 1, 1, 1, 1, 0, 0, 1), 127, 1'b1, 1'b1);
      config_buffer(21, make_cfg(1, 1, 0, 0, 1, 1, 1, 0, 0, 2), 127, 1'b1, 1'b0);
      config_buffer(30, make_cfg(1, 1, 0, 0, 0, 0, 1, 0, 0, 10), 127, 1'b0, 1'b0);
      config_buffer(31, make_cfg(1, 1, 0, 0, 0, 1, 0, 0, 0, 11), 127, 1'b0, 1'b0);
      tx_buffers = '{20, 21};
      rx_buffers = '{30, 31};
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // 254-byte payload out on both channels and in on both channels
      $display("[%0d] 254-byte frames", vif.cycle);
      match_slot(1, 0, desc);
      if (desc[0].length != 127 || desc[1].length != 127) fail("length 127 expected");
      run_frame(desc);
      if (words_fetched < 64) fail("too few words fetched");
      slot_end(10, 3, 0, 0, 127, duration);
      slot_end(11, 3, 0, 1, 127, duration);
      host_output(30, 1'b1, 1'b1, 1'b0);
      host_output(31, 1'b1, 1'b1, 1'b0);

      // A commit behind one host transfer of 64 words
      $display("[%0d] commit behind host transfers", vif.cycle);
      for (int k = 0; k < 4; k++) begin
        handoff_hold = 1'b1;
        handoff_go   = 1'b0;
        tbuf_written = 1'b0;
        fork
          slot_end(10, k, 0, 0, 127, duration);
          begin
            while (!tbuf_written) @(negedge vif.clk);
            bus_gap_max = 0;
            if (k % 2 == 0) begin
              host_input(21, 1'b0, 1'b1, 1'b0, '0, '0, accepted);
              if (!accepted) fail("input refused");
            end else begin
              issue_output(31, 1'b1, 1'b1, 1'b0, cmd);
              if (cmd == null) fail("output refused");
            end
            handoff_go = 1'b1;
          end
        join
        handoff_hold = 1'b0;
        bus_gap_max  = 3;
        $display("  commit of 64 words behind a %s transfer: %0d cycles",
                 k % 2 == 0 ? "input" : "output", duration);
        if (duration > BehindHostCycles) fail($sformatf("commit took %0d cycles", duration));
        wait_input_idle();
        if (output_cmd != null) wait_output_done(output_cmd);
      end
      quiet_check("after 254-byte frames");
    endtask

    // Return the model to the state after reset, the message RAM content is undefined
    function void reset_model();
      for (int b = 0; b < 128; b++) begin
        Version v;
        m_cfg[b] = '0;
        m_ptr[b] = '0;
        m_rx_header[b] = Unknown;
        m_status[b] = Unknown;
        m_pending[b] = 1'b0;
        last_delivered[b] = -1;
        last_clear[b] = -1;
        versions[b].delete();
        v = snapshot(b, vif.cycle);
        versions[b].push_back(v);
      end
      foreach (m_ram[i]) m_ram[i] = Unknown;
      for (int h = 0; h < 2; h++) begin
        half_cfg[h] = '0;
        half_ptr[h] = '0;
        foreach (half_data[h][i]) half_data[h][i] = '0;
      end
      ibf_host   = 1'b0;
      input_cmd  = null;
      output_cmd = null;
      ring.delete();
      fifo_q.delete();
      eligible_q.delete();
      tx_buffers.delete();
      rx_buffers.delete();
      fifo_buffers.delete();
      expect_ibf_refused = seen_ibf_refused;
      expect_obf_refused = seen_obf_refused;
      expect_rx_done = seen_rx_done;
      expect_tx_done = seen_tx_done;
    endfunction

    // Drive every input to its idle value
    function void idle_inputs();
      vif.rbus_req <= '0;
      vif.match_req <= '0;
      vif.slot_result_valid <= 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        vif.tx_release[ch] <= '0;
        vif.fetch_req[ch] <= '0;
        vif.tbuf_wr[ch] <= '0;
      end
    endfunction

    // The message RAM is written for RamWords clocks after reset, no RAM access is granted meanwhile
    task check_init(input longint released);
      while (vif.init_busy) @(negedge vif.clk);
      if (vif.cycle - released != RamWords) begin
        fail($sformatf("initialization ended %0d cycles after reset, expected %0d",
                       vif.cycle - released, RamWords));
      end
    endtask

    // Reset in mid-traffic, then access every port in the first clock after reset
    task test_reset();
      for (int round = 0; round < 4; round++) begin
        TxDesc desc[2];
        logic [31:0] value[3];
        bit err[3];
        longint issue;
        longint duration;
        $display("[%0d] round %0d: traffic", vif.cycle, round);
        if (round % 2 == 0) configure_random(2, 2, 3, 3, 2);
        else configure_random(12, 12, 4, 8, 8);
        fork
          begin
            fork
              traffic(1_000_000, round % 2 == 0);
              repeat ($urandom_range(2000, 10000)) @(negedge vif.clk);
            join_any
            disable fork;
          end
        join
        $display("[%0d] round %0d: reset", vif.cycle, round);
        ignore_events = 1'b1;

        // The requesters share the reset, so their inputs drop with it
        idle_inputs();
        vif.rst_n <= 1'b0;
        repeat ($urandom_range(1, 5)) @(negedge vif.clk);
        vif.rst_n <= 1'b1;
        reset_model();
        ignore_events = 1'b0;
        bus_gap_max   = 0;
        @(posedge vif.clk);
        if (!vif.init_busy) fail("no initialization after reset");
        fork
          bus_access(1'b0, RegNewData0 + 16'(4 * (round % 4)), '0, 4'h0, value[0], err[0], issue);
          match_slot(1, 0, desc);
          slot_end(20, 1, 0, 0, 6, duration);
          check_init(vif.cycle);
        join
        bus_gap_max = 3;
        if (err[0] || value[0] != 0) fail("NEW_DATA after reset");
        read_ok(RegIbfStatus, value[1]);
        read_ok(RegFifoStatus, value[2]);
        if (value[1] != 0 || value[2] != 0) fail("status registers after reset");
        quiet_check("after reset");
      end
      configure_random(2, 2, 3, 3, 2);
      traffic(300, 1'b1);
      quiet_check("after the last reset");
    endtask

    // Sweep a host transfer across the match of its transmit buffer and the commit of its receive buffer
    task test_sweep();
      TxDesc desc[2];
      int landed[2];
      bit accepted;
      longint duration;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      config_buffer(6, make_cfg(1, 0, 0, 1, 1, 1, 1, 0, 0, 2), 127, 1'b1, 1'b1);
      config_buffer(7, make_cfg(1, 0, 0, 0, 0, 1, 1, 0, 0, 3), 127, 1'b0, 1'b0);
      tx_buffers = '{6};
      rx_buffers = '{7};
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      bus_gap_max = 0;
      for (int offset = 0; offset < 360; offset += 4) begin
        if (offset % 40 == 0) $display("[%0d] offset %0d", vif.cycle, offset);

        // Input transfer against the match and the fetches
        fork
          host_input(6, 1'b0, 1'b1, 1'b1, '0, '0, accepted);
          begin
            repeat (offset) @(negedge vif.clk);
            match_slot(2, offset % 64, desc);
            run_frame(desc);
          end
        join
        wait_input_idle();

        // Output transfer against the commit
        fork
          host_output(7, 1'b1, 1'b1, 1'b0);
          begin
            repeat (offset / 4) @(negedge vif.clk);
            slot_end(3, offset % 64, 0, offset % 8 == 0, 127, duration);
          end
        join
      end
      // Reconfigure a lower buffer into and out of the slot while its match runs
      $display("[%0d] reconfiguration against the match", vif.cycle);
      for (int offset = 0; offset < 200; offset += 2) begin
        int slot = (offset / 2) % 2 == 0 ? 2 : 9;
        fork
          host_input(3, 1'b1, 1'b1, 1'b1, make_cfg(1, 0, 0, 0, 1, 1, 0, 0, 0, slot), make_ptr(
                     DataBase + 200, 40), accepted);
          begin
            repeat (offset / 2) @(negedge vif.clk);
            match_slot(2, offset % 64, desc);
            run_frame(desc);
          end
        join
        if (!accepted) fail("reconfiguration refused");
        wait_input_idle();
      end
      quiet_check("after sweep");

      // Reconfigure a lower receive buffer into and out of the slot while its commit runs.
      // The model cannot tell which buffer won, so the outcome is read back and judged by order.
      $display("[%0d] reconfiguration against the commit", vif.cycle);
      landed[0] = 0;
      landed[1] = 0;
      for (int offset = 0; offset < 64; offset++) begin
        int slot = offset % 2 == 0 ? 3 : 11;
        longint commit_done;
        longint input_done;
        logic [31:0] expected;
        logic [31:0] word[2];
        int buffers[2] = '{4, 7};
        handoff_hold = 1'b1;
        handoff_go   = 1'b0;
        tbuf_written = 1'b0;
        fork
          begin
            slot_end(3, offset, 0, 0, 127, duration);
            commit_done = vif.cycle;
            expected = {4'hD, 1'b0, 3'd0, 18'(serial), 6'd0};
          end
          begin
            while (!tbuf_written) @(negedge vif.clk);
            fork
              host_input(4, 1'b1, 1'b0, 1'b0, make_cfg(1, 0, 0, 0, 0, 1, 1, 0, 0, slot), make_ptr(
                         DataBase + 300, 127), accepted);
              begin
                repeat (offset) @(negedge vif.clk);
                handoff_go = 1'b1;
              end
            join
          end
        join
        handoff_hold = 1'b0;
        if (!accepted) fail("reconfiguration refused");
        wait_input_idle();
        input_done = input_cmd.done_cycle;
        for (int k = 0; k < 2; k++) begin
          OutputCmd cmd;
          issue_output(buffers[k], 1'b0, 1'b1, 1'b0, cmd);
          if (cmd == null) fail("output refused");
          wait_output_done(cmd);
          read_ok(RegObfData, word[k]);
        end
        if ((word[0] == expected) == (word[1] == expected)) begin
          fail($sformatf(
               "frame %08x in buffer 4: %0d, in buffer 7: %0d",
               expected,
               word[0] == expected,
               word[1] == expected
               ));
        end
        landed[word[0]==expected?0 : 1]++;
        if (word[0] == expected && slot == 11 && commit_done > input_done) begin
          fail("commit into a buffer that had left the slot");
        end
        if (word[0] == expected && slot == 3 && commit_done < input_done) begin
          fail("commit into a buffer before it joined the slot");
        end
      end
      $display("frames into buffer 4: %0d, into buffer 7: %0d", landed[0], landed[1]);
      bus_gap_max = 3;
    endtask

    // Words of the message RAM as the RAM model holds them
    function void peek_ram(output logic [31:0] words[RamWords]);
      for (int i = 0; i < RamWords / 2; i++) begin
        words[i] = dut.u_arbiter.g_bank[0].u_ram.mem[i];
        words[RamWords/2+i] = dut.u_arbiter.g_bank[1].u_ram.mem[i];
      end
    endfunction

    // Issue one input command that the model refuses, and check that nothing changed
    task refused_input(input string what, input int b, input bit write_cfg, input bit write_data,
                       input logic [31:0] cfg, input logic [31:0] ptr);
      logic [31:0] ram_before[RamWords];
      logic [31:0] ram_after[RamWords];
      logic [31:0] flags_before[8];
      logic [31:0] flags_after[8];
      logic [31:0] status;
      int refused_before = seen_ibf_refused;
      bit accepted;
      if (!range_refused(b, write_cfg, write_data, cfg, write_cfg ? ptr : m_ptr[b]))
        fail({what, ": the model accepts this command"});
      wait_input_idle();
      repeat (4) @(negedge vif.clk);
      peek_ram(ram_before);
      for (int r = 0; r < 4; r++) begin
        read_ok(RegNewData0 + 16'(4 * r), flags_before[r]);
        read_ok(RegTxPending0 + 16'(4 * r), flags_before[4+r]);
      end
      host_input(b, write_cfg, write_data, 1'b0, cfg, ptr, accepted);
      if (accepted) fail({what, ": accepted"});
      read_ok(RegIbfStatus, status);
      if (status[0]) fail({what, ": an input transfer started"});
      repeat (40) @(negedge vif.clk);
      if (seen_ibf_refused != refused_before + 1) begin
        fail($sformatf("%s: %0d refusal events", what, seen_ibf_refused - refused_before));
      end
      peek_ram(ram_after);
      for (int i = 0; i < RamWords; i++) begin
        if (ram_after[i] !== ram_before[i]) begin
          fail($sformatf(
               "%s: message RAM word %0d changed from %08x to %08x",
               what,
               i,
               ram_before[i],
               ram_after[i]
               ));
        end
      end
      for (int r = 0; r < 4; r++) begin
        read_ok(RegNewData0 + 16'(4 * r), flags_after[r]);
        read_ok(RegTxPending0 + 16'(4 * r), flags_after[4+r]);
      end
      if (flags_after != flags_before) fail({what, ": NEW_DATA or TX_PENDING changed"});
      $display("[%0d] %s: SLVERR, no RAM word and no flag changed", vif.cycle, what);
    endtask

    // Issue one input command that the model accepts and wait for its transfer
    task accepted_input(input string what, input int b, input bit write_cfg, input bit write_data,
                        input logic [31:0] cfg, input logic [31:0] ptr);
      bit accepted;
      if (range_refused(b, write_cfg, write_data, cfg, write_cfg ? ptr : m_ptr[b]))
        fail({what, ": the model refuses this command"});
      host_input(b, write_cfg, write_data, 1'b0, cfg, ptr, accepted);
      if (!accepted) fail({what, ": refused"});
      wait_input_idle();
      $display("[%0d] %s: accepted", vif.cycle, what);
    endtask

    // Data writes through disabled buffers against the ranges of enabled ones
    task test_overlap();
      TxDesc desc[2];
      longint duration;
      logic [31:0] off;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      off = make_cfg(0, 0, 0, 0, 1, 0, 1, 0, 0, 6);

      // Enabled transmit buffer 10 on words 512 to 521, receive buffer 11 on 522 to 525
      $display("[%0d] configure", vif.cycle);
      config_buffer(10, make_cfg(1, 0, 0, 1, 1, 0, 1, 0, 0, 3), 20, 1'b1, 1'b1);
      config_buffer(11, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 5), 8, 1'b0, 1'b0);
      tx_buffers = '{10};
      rx_buffers = '{11};

      // Disabled buffers, over the enabled ranges, over nothing, and over a disabled range only
      accepted_input("disabled buffer 20 over buffers 10 and 11", 20, 1'b1, 1'b0, off, make_ptr(
                     DataBase + 6, 10));
      accepted_input("disabled buffer 21 over nothing", 21, 1'b1, 1'b0, off, make_ptr(
                     DataBase + 100, 6));
      accepted_input("disabled buffer 22 over buffer 21", 22, 1'b1, 1'b0, off, make_ptr(
                     DataBase + 102, 8));
      accepted_input("disabled buffer 23 over nothing", 23, 1'b1, 1'b0, off, make_ptr(
                     DataBase + 200, 4));
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;
      slot_end(5, 1, 0, 0, 8, duration);
      quiet_check("after configuration");

      // Refuse data writes that would reach an enabled buffer's data
      $display("[%0d] refusals", vif.cycle);
      refused_input("data through disabled buffer 20", 20, 1'b0, 1'b1, '0, '0);
      refused_input("configuration and data leaving buffer 23 disabled over buffer 11", 23, 1'b1,
                    1'b1, off, make_ptr(DataBase + 11, 4));
      refused_input("configuration and data leaving buffer 21 disabled over buffer 10", 21, 1'b1,
                    1'b1, off, make_ptr(DataBase + 9, 2));
      host_output(23, 1'b1, 1'b0, 1'b0);
      host_output(21, 1'b1, 1'b1, 1'b0);
      quiet_check("after refusals");

      // The enabled buffers still hold their own content
      $display("[%0d] enabled buffers after the refusals", vif.cycle);
      match_slot(3, 0, desc);
      if (!desc[0].hit || desc[0].buffer != 10) fail("slot 3 match");
      run_frame(desc);
      host_output(10, 1'b1, 1'b1, 1'b0);
      host_output(11, 1'b1, 1'b1, 1'b0);

      // Accept data writes that reach no enabled buffer
      $display("[%0d] writes through disabled buffers", vif.cycle);
      accepted_input("data through disabled buffer 21", 21, 1'b0, 1'b1, '0, '0);
      host_output(21, 1'b1, 1'b1, 1'b0);
      accepted_input("data through disabled buffer 22 over disabled buffer 21", 22, 1'b0, 1'b1, '0,
                     '0);
      host_output(22, 1'b1, 1'b1, 1'b0);
      accepted_input("configuration and data leaving buffer 23 disabled over buffer 22", 23, 1'b1,
                     1'b1, off, make_ptr(DataBase + 104, 3));
      host_output(23, 1'b1, 1'b1, 1'b0);
      accepted_input("configuration and data of length 0 leaving buffer 20 over buffer 10", 20,
                     1'b1, 1'b1, off, make_ptr(DataBase + 2, 0));
      accepted_input("data of length 0 through disabled buffer 20", 20, 1'b0, 1'b1, '0, '0);
      accepted_input("data through enabled buffer 10", 10, 1'b0, 1'b1, '0, '0);
      match_slot(3, 1, desc);
      run_frame(desc);
      slot_end(5, 2, 0, 0, 8, duration);
      host_output(11, 1'b1, 1'b1, 1'b0);
      quiet_check("after accepted writes");
    endtask

    // Read through a disabled buffer over an enabled receive buffer while commits into it run
    task test_overlap_read();
      longint duration;
      logic [31:0] seen[$][64];
      int stale = 0;
      vif.poc.state <= POC_CONFIG;
      next_pointer = DataBase;
      config_buffer(11, make_cfg(1, 0, 0, 0, 0, 0, 1, 0, 0, 5), 127, 1'b0, 1'b0);
      rx_buffers = '{11};
      accepted_input("disabled buffer 20 over buffer 11", 20, 1'b1, 1'b0, make_cfg(
                     0, 0, 0, 0, 0, 0, 1, 0, 0, 6), make_ptr(DataBase, 127));
      rebuild_ring();
      vif.poc.state <= POC_NORMAL_ACTIVE;

      // Fill both output halves with whole frames read through buffer 11
      for (int k = 0; k < 2; k++) begin
        OutputCmd cmd;
        logic [31:0] words[64];
        slot_end(5, k, 0, 0, 127, duration);
        issue_output(11, 1'b0, 1'b1, 1'b0, cmd);
        if (cmd == null) fail("output of buffer 11 refused");
        wait_output_done(cmd);
        for (int i = 0; i < 64; i++) read_ok(RegObfData + 16'(4 * i), words[i]);
        seen.push_back(words);
      end

      // Read through buffer 20 while buffer 11 commits, at every phase of the commit
      bus_gap_max = 0;
      for (int offset = 0; offset < 120; offset += 2) begin
        OutputCmd cmd;
        logic [31:0] words[64];
        if (offset % 20 == 0) $display("[%0d] offset %0d", vif.cycle, offset);
        handoff_hold = 1'b1;
        handoff_go   = 1'b0;
        tbuf_written = 1'b0;
        fork
          slot_end(5, offset % 64, 0, 0, 127, duration);
          begin
            while (!tbuf_written) @(negedge vif.clk);
            fork
              begin
                repeat (offset / 2) @(negedge vif.clk);
                issue_output(20, 1'b0, 1'b1, 1'b0, cmd);
                if (cmd == null) fail("output refused");
              end
              begin
                repeat (60 - offset / 2) @(negedge vif.clk);
                handoff_go = 1'b1;
              end
            join
          end
        join
        handoff_hold = 1'b0;
        wait_output_done(cmd);
        for (int i = 0; i < 64; i++) read_ok(RegObfData + 16'(4 * i), words[i]);

        // Expect the half unchanged since it was last seen, two transfers ago
        for (int i = 0; i < 64; i++) begin
          if (words[i] !== seen[seen.size()-2][i]) begin
            $display("[%0d] offset %0d: word %0d %08x, held %08x", vif.cycle, offset, i,
                     words[i], seen[seen.size()-2][i]);
            stale++;
            break;
          end
        end
        seen.push_back(words);
      end
      bus_gap_max = 3;
      if (stale != 0) fail($sformatf("%0d reads through disabled buffer 20 wrote the data half", stale));
    endtask

    `include "tb_msg_handler_ecc.svh"
    `include "tb_msg_handler_ecc_fifo.svh"
    `include "tb_msg_handler_ecc_random.svh"
    `include "tb_msg_handler_ecc_inject.svh"
    `include "tb_msg_handler_ecc_pop.svh"
    `include "tb_msg_handler_fifo_leave.svh"
    `include "tb_msg_handler_fifo_pop.svh"

    task run();
      string test_name;
      int seed;
      int ops;
      int hot;
      if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("ops=%d", ops)) ops = 300;
      if (!$value$plusargs("hot=%d", hot)) hot = 0;
      void'($urandom(seed));
      $display("test %s, seed %0d", test_name, seed);

      reset_model();

      vif.poc = '0;
      vif.poc.state = POC_CONFIG;
      vif.rbus_req = '0;
      vif.match_req = '0;
      vif.slot_result = '0;
      vif.slot_result_valid = 1'b0;
      vif.ecc_ctrl = '0;
      vif.irq_status = '0;
      vif.irq_clear = '0;
      host_idle();
      for (int ch = 0; ch < 2; ch++) begin
        vif.tx_release[ch] = '0;
        vif.fetch_req[ch] = '0;
        vif.tbuf_wr[ch] = '0;
      end
      repeat (5) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      fork
        monitor();
        ecc_monitor();
      join_none
      @(posedge vif.clk);
      if (!vif.init_busy) fail("no initialization after reset");
      fork
        check_init(vif.cycle);
      join_none
      repeat (10) @(negedge vif.clk);

      case (test_name)
        "basic": test_basic();
        "slverr": test_slverr();
        "fifo": test_fifo();
        "max_payload": test_max_payload();
        "random": test_random(ops, hot != 0);
        "reset": test_reset();
        "sweep": test_sweep();
        "overlap": test_overlap();
        "overlap_read": test_overlap_read();
        "ecc_fetch": test_ecc_fetch();
        "ecc_header": test_ecc_header();
        "ecc_output": test_ecc_output();
        "ecc_input": test_ecc_input();
        "ecc_config": test_ecc_config();
        "ecc_commit": test_ecc_commit();
        "ecc_fifo": test_ecc_fifo();
        "ecc_writeback": test_ecc_writeback();
        "ecc_drop": test_ecc_drop();
        "ecc_scrub": test_ecc_scrub();
        "ecc_bits": test_ecc_bits();
        "ecc_init": test_ecc_init();
        "ecc_wb_full": test_ecc_wb_full();
        "ecc_header_release": test_ecc_header_release();
        "ecc_fifo_skip": test_ecc_fifo_skip();
        "ecc_fifo_reread": test_ecc_fifo_reread();
        "ecc_fifo_wrap": test_ecc_fifo_wrap();
        "ecc_fifo_double": test_ecc_fifo_double();
        "ecc_random": test_ecc_random(ops);
        "ecc_inject_rewrite": test_ecc_inject_rewrite();
        "ecc_inject_init": test_ecc_inject_init();
        "ecc_pop": test_ecc_pop();
        "fifo_join": test_fifo_join();
        "fifo_rewrite": test_fifo_rewrite();
        "fifo_read": test_fifo_read();
        "fifo_race": test_fifo_race();
        "fifo_pop_room": test_fifo_pop_room();
        "fifo_pop_late": test_fifo_pop_late();
        "tbuf_overrun": test_tbuf_overrun();
        default: fail({"unknown test ", test_name});
      endcase

      $display("%0d inputs, %0d outputs checked, %0d commits, %0d frames sent, %0d words fetched",
               inputs_done, outputs_checked, frames_committed, frames_sent, words_fetched);
      $display("%0d FIFO pushes, %0d overflows, %0d cycles", pushes, overflows, vif.cycle);
      $display("match %0d to %0d cycles, fetch up to %0d cycles, commit up to %0d cycles",
               min_match_cycles, max_match_cycles, max_fetch_cycles, max_commit_cycles);
      if (min_commit_cycles < 1000000) begin
        $display("fastest commit of 64 words %0d cycles", min_commit_cycles);
      end
      $display("TEST PASSED");
      $finish;
    endtask

  endclass

  Bench bench;

  initial begin
    bench = new(tb);
    bench.run();
  end

endmodule

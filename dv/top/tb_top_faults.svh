// Line faults and resets

// Wait for the first byte start edge of the next frame on a star, before any force
task automatic wait_byte_start(int ch, output realtime at);
  if (ch == 0) begin
    @(negedge g_star[0].u_star.delayed);
    @(posedge g_star[0].u_star.delayed);
    @(negedge g_star[0].u_star.delayed);
  end else begin
    @(negedge g_star[1].u_star.delayed);
    @(posedge g_star[1].u_star.delayed);
    @(negedge g_star[1].u_star.delayed);
  end
  at = $realtime;
endtask

// Wait until a star has been high for 11 bits, then for the first byte start edge after it.
// Started inside a frame, the plain wait would take two data edges for the frame start.
task automatic wait_quiet_byte_start(int ch, output realtime at);
  real step_ns;
  realtime quiet_from;
  step_ns = real'(star_bit_ps) / 4000.0;
  quiet_from = $realtime;
  while ($realtime - quiet_from < 11.0 * 4.0 * step_ns) begin
    #(step_ns);
    if ((ch == 0 ? g_star[0].u_star.delayed : g_star[1].u_star.delayed) !== 1'b1)
      quiet_from = $realtime;
  end
  wait_byte_start(ch, at);
endtask

function automatic real bit_ns_of(int n);
  return 8.0 * real'(clocks_per_ut(rate)) * clk_period_ns(n);
endfunction

typedef enum int {
  FaultNone,
  FaultCutA,
  FaultCutBoth,
  FaultCorruptA,
  FaultSecondBadCrc,
  FaultSecondGood,
  FaultSecondBadHeader,
  FaultTruncateA
} fault_e;

// Membership flag of a node's latest intact frame in a slot
function automatic bit last_membership(int ch, int slot, int node_id);
  for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
    wire_frame_t f;
    f = wire_frames[ch][i];
    if (f.is_symbol || !f.header_crc_ok || f.bytes.size() < 7) continue;
    if (int'(f.header[35:25]) != slot || int'(f.header[11:6]) != node_id) continue;
    if (injected(ch, f.start_ns, f.start_ns + 1.0)) continue;
    return f.header[36];
  end
  return 1'b0;
endfunction

// Apply one fault to node 0's next frame in slot 3, starting from its byte start edge
task automatic fault_slot3(fault_e fault, int length_words, int cycle, output realtime ap);
  realtime start;
  realtime last_bit_end;
  real bit_ns;
  int bytes;
  realtime last;
  realtime period;
  int last_cycle;
  bit membership;
  if (!last_frame(0, 3, node_cfg[0].node_id, last, period, last_cycle))
    fail_now("no frames of node 0 in slot 3 on channel A");

  // Size the frame as the last one was sent, since the vector adds 8 bytes from the second
  // normal cycle on
  membership = last_membership(0, 3, node_cfg[0].node_id);
  ap = last;
  while (ap - 30_000.0 < $realtime) ap += period;
  #(ap - 30_000.0 - $realtime);
  wait_byte_start(0, start);
  ap = start - real'(8 * (node_cfg[0].tss_len + 3) * clocks_per_ut(rate)) * 12.5;
  bit_ns = bit_ns_of(0);
  bytes = frame_bytes(length_words, membership);
  last_bit_end = start + (10.0 * real'(bytes) - 1.0) * bit_ns;
  case (fault)
    FaultCutA: force_star(0, 2'd2, last_bit_end + 0.05 * bit_ns, 4.0 * bit_ns);
    FaultCutBoth: begin
      force_star(0, 2'd2, last_bit_end + 0.05 * bit_ns, 4.0 * bit_ns);
      force_star(1, 2'd2, last_bit_end + 0.05 * bit_ns + 20.0, 4.0 * bit_ns);
    end
    FaultCorruptA: force_star(0, 2'd3, start + (10.0 * 12.0 + 1.0 + 3.0) * bit_ns, bit_ns);
    FaultTruncateA:
    force_star(0, 2'd2, start + (10.0 * 9.0 + 4.5) * bit_ns, real'(bytes) * 10.0 * bit_ns);
    FaultSecondBadCrc, FaultSecondGood, FaultSecondBadHeader: begin
      header_t h;
      byte unsigned payload[$];
      int invert;
      h.sync = 1'b0;
      h.startup = 1'b0;
      h.null_frame = 1'b0;
      h.membership = 1'b0;
      h.slot_id = 3;
      h.cycle = cycle;
      h.length = length_words;
      h.node_id = node_cfg[0].node_id;
      for (int i = 0; i < 2 * length_words; i++) payload.push_back(8'(8'h5A ^ i));

      // Invert a frame CRC bit, a header bit, or nothing
      invert = -1;
      if (fault == FaultSecondBadCrc)
        invert = node_cfg[0].tss_len + 2 + 10 * (frame_bytes(length_words, 1'b0) - 1) + 5;
      if (fault == FaultSecondBadHeader) invert = node_cfg[0].tss_len + 2 + 10 * 2 + 4;
      #(last_bit_end + 14.0 * bit_ns - $realtime);
      inject_frame(0, h, payload, node_cfg[0].tss_len, 100.0 * real'(1 << rate), invert, -1);
    end
    default: ;
  endcase
endtask

function automatic chan_expect_t expect_status(bit valid, bit syntax, bit content, bit activity,
                                               bit syntax_any);
  chan_expect_t e;
  e.enabled = 1'b1;
  e.status.valid_frame = valid;
  e.status.syntax_err = syntax;
  e.status.content_err = content;
  e.status.boundary_err = 1'b0;
  e.status.tx_conflict = 1'b0;
  e.status.activity = activity;
  e.syntax_any = syntax_any;
  e.content_any = 1'b0;
  return e;
endfunction

task automatic test_cut_frame();
  buffer_t rx;
  fault_e faults[$];
  int length_words;
  length_words = 16;
  setup_handoff(length_words, frame_mt(length_words, 1'b0, 5, rate) + 8);
  void'(model.find_buffer(1, 8, rx));
  watchdog_cycles = longint'(80) * longint'(node_cfg[0].cycle_len) * 80 * 2;
  start_cluster(1'b0, 1'b0);
  wait_all_normal(40);
  check_drivers = 1'b1;
  #(2.0 * real'(cycle_ns(0)));
  faults = {
    FaultNone,
    FaultCutA,
    FaultNone,
    FaultCutBoth,
    FaultCorruptA,
    FaultTruncateA,
    FaultSecondBadCrc,
    FaultSecondGood,
    FaultSecondBadHeader,
    FaultNone
  };

  foreach (faults[k]) begin
    realtime ap;
    realtime start;
    realtime period;
    int cycle;
    logic [31:0] header[4];
    logic [31:0] data[$];
    wire_view_t seen[2];
    bit ok;
    if (!last_frame(0, 3, node_cfg[0].node_id, start, period, cycle))
      fail_now("no frames of node 0 in slot 3");
    cycle = (cycle + 1) % 64;
    fault_slot3(faults[k], length_words, cycle, ap);

    // Expected status of the slot at the receiver
    model.expect_chan[0].enabled = 1'b0;
    model.expect_chan[1].enabled = 1'b0;
    case (faults[k])
      FaultCutA, FaultCorruptA, FaultTruncateA:
      model.expect_chan[0] = expect_status(1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
      FaultCutBoth: begin
        model.expect_chan[0] = expect_status(1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
        model.expect_chan[1] = expect_status(1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
      end
      FaultSecondBadCrc, FaultSecondBadHeader:
      model.expect_chan[0] = expect_status(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
      FaultSecondGood: model.expect_chan[0] = expect_status(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      default: ;
    endcase

    // Read the receive buffer once the slot has ended
    #(ap + real'(node_cfg[0].slot_len - 8 + 4) * 1000.0 - $realtime);
    host[1].output_transfer(rx.number, (rx.length + 1) / 2, header, data, ok);
    if (!ok) begin
      error("node 1: output transfer failed");
      continue;
    end
    for (int ch = 0; ch < 2; ch++) seen[ch] = wire_view(ch, rx.slot_id, cycle, $realtime, 1.0e6);
    if (faults[k] == FaultSecondBadCrc || faults[k] == FaultSecondGood ||
        faults[k] == FaultSecondBadHeader)
      seen[0] = seen[1];
    begin
      int errors_before;
      errors_before = model.errors;
      model.check_receive(1, rx.number, cycle, header, data, seen, lookahead_ns(0, 3));
      $display("%t cut_frame: %s in cycle %0d, status %08h: %s", $realtime, faults[k].name(),
               cycle, header[3], model.errors == errors_before ? "as expected" : "MISMATCH");
    end
  end
  model.expect_chan[0].enabled = 1'b0;
  model.expect_chan[1].enabled = 1'b0;
  stop_services();
endtask

// Start an AXI read and write on the clock edge right after a reset ends
task automatic access_at_release(int n, logic [15:0] read_addr, logic [1:0] read_resp,
                                 logic [31:0] read_value, logic [15:0] write_addr,
                                 logic [31:0] write_value, logic [1:0] write_resp, bit bg);
  virtual stg_dv_axi_if bus;
  int count;
  bus = axi_vif[n];
  bus.req.arvalid = 1'b0;
  bus.req.awvalid = 1'b0;
  bus.req.wvalid = 1'b0;
  bus.req.rready = 1'b1;
  bus.req.bready = 1'b1;
  @(negedge clk[n]);
  if (bg) bg_rst_n[n] = 1'b1;
  else rst_n[n] = 1'b1;
  bus.req.arvalid = 1'b1;
  bus.req.araddr  = read_addr;
  bus.req.awvalid = 1'b1;
  bus.req.awaddr  = write_addr;
  bus.req.wvalid  = 1'b1;
  bus.req.wdata   = write_value;
  bus.req.wstrb   = 4'hF;
  // Sample ready and valid on the falling edge, where they are settled, and drop a valid or
  // ready only after the rising edge that completes its handshake. Sampling on the rising edge
  // can see the value of that same edge and drop BREADY before the response is taken.
  fork
    begin
      count = 0;
      while (!bus.arready && count++ < 1000) @(negedge clk[n]);
      @(posedge clk[n]);
      #0.001;
      bus.req.arvalid = 1'b0;
      @(negedge clk[n]);
      while (!bus.rvalid && count++ < 1000) @(negedge clk[n]);
      if (!bus.rvalid) error($sformatf("node %0d: read at reset release never answered", n));
      else if (bus.rresp != read_resp || (read_resp == RespOkay && bus.rdata !== read_value))
        error($sformatf(
              "node %0d: read %04h at reset release gave %08h resp %0d",
              n,
              read_addr,
              bus.rdata,
              bus.rresp
              ));
      else
        $display(
            "%t node %0d: read %04h in the first cycle after reset: %08h resp %0d",
            $realtime,
            n,
            read_addr,
            bus.rdata,
            bus.rresp
        );
      @(posedge clk[n]);
      #0.001;
      bus.req.rready = 1'b0;
    end
    begin
      int aw;
      bit aw_take;
      bit w_take;
      aw = 0;
      while ((bus.req.awvalid || bus.req.wvalid) && aw < 1000) begin
        aw++;
        aw_take = bus.req.awvalid && bus.awready;
        w_take  = bus.req.wvalid && bus.wready;
        @(posedge clk[n]);
        #0.001;
        if (aw_take) bus.req.awvalid = 1'b0;
        if (w_take) bus.req.wvalid = 1'b0;
        @(negedge clk[n]);
      end
      aw = 0;
      while (!bus.bvalid && aw++ < 1000) @(negedge clk[n]);
      if (!bus.bvalid) error($sformatf("node %0d: write at reset release never answered", n));
      else if (bus.bresp != write_resp)
        error($sformatf(
              "node %0d: write %04h at reset release gave resp %0d", n, write_addr, bus.bresp));
      else
        $display(
            "%t node %0d: write %04h in the first cycle after reset: resp %0d",
            $realtime,
            n,
            write_addr,
            bus.bresp
        );
      @(posedge clk[n]);
      #0.001;
      bus.req.bready = 1'b0;
    end
  join
  @(posedge clk[n]);
endtask

// Nodes that transmitted in every cycle of a time range
function automatic int cycles_with_frames(int n, realtime from_ns, realtime to_ns, output int gaps);
  int count;
  realtime last;
  count = 0;
  gaps  = 0;
  last  = from_ns;
  foreach (wire_frames[0][i]) begin
    wire_frame_t f;
    f = wire_frames[0][i];
    if (f.start_ns < from_ns || f.start_ns > to_ns || f.is_symbol || !f.header_crc_ok) continue;
    if (int'(f.header[11:6]) != node_cfg[n].node_id || int'(f.header[35:25]) != node_cfg[n].key_slot)
      continue;
    if (f.start_ns - last > 1.5 * real'(cycle_ns(n)) && count > 0) gaps++;
    last = f.start_ns;
    count++;
  end
  return count;
endfunction

task automatic test_reset_clk();
  realtime reset_at;
  realtime back_at;
  int frames;
  int gaps;
  int count;
  logic [31:0] value;
  setup_schedule(8, 4);
  watchdog_cycles = longint'(200) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b1, 1'b1);
  wait_all_normal(60);
  #(6.0 * real'(cycle_ns(0)));

  // Reset node 1's clk_i domain during its own frame
  $display("%t reset_clk: reset node 1 clk_i domain in mid-traffic", $realtime);
  service_stop = 1'b1;
  #(real'(2 * poll_ns) + 60_000.0);
  count = txen_fall[1][0].size();
  while (txen_fall[1][0].size() <= count) #(100.0);
  #(5000.0);
  reset_at = $realtime;
  rst_n[1] = 1'b0;
  normal_since[1] = -1;
  model.normal[1] = 1'b0;
  #(3000.0);
  access_at_release(1, RegId, RespOkay, IdValue, RegNodeCfg, node_cfg_word(node_cfg[1]), RespOkay,
                    1'b0);
  host[1].reset_signals();
  host[1].read_ok(RegNodeCfg, value);
  if (value !== node_cfg_word(node_cfg[1]))
    error($sformatf("node 1: NODE_CFG %08h after the write at reset release", value));
  host[1].read_ok(RegPocStatus, value);
  if (value[3:0] != 4'(PocConfig)) error($sformatf("node 1: POC_STATUS %08h after reset", value));

  // Expect the guardian to drop to UNSYNC and block while the engine is down
  if (!bg_clk_hold[1]) begin
    #(2.0 * real'(cycle_ns(0)));
    host[1].read_ok(GdStatus, value);
    $display("%t reset_clk: node 1 GD_STATUS %08h, bgen_n %b", $realtime, value, bgen_n_all[1]);
    if (value[2:0] != 3'd1)
      error($sformatf("node 1: guardian state %0d without cycle starts, expected UNSYNC",
                      value[2:0]));
    if (bgen_n_all[1] != 2'b11) error("node 1: guardian open without cycle starts");
  end

  // Reconfigure node 1 and let it rejoin
  service_stop = 1'b0;
  fork
    node_service(0);
  join_none
  bring_up(1, 1'b1);
  fork
    node_service(1);
  join_none
  model.normal[1] = 1'b1;
  wait_all_normal(40);
  back_at = $realtime;
  $display("%t reset_clk: node 1 back in normal operation after %0.2f ms", $realtime,
           (back_at - reset_at) / 1.0e6);
  #(8.0 * real'(cycle_ns(0)));
  count = cycles_with_frames(0, reset_at, $realtime, gaps);
  $display(
      "reset_clk: node 0 sent its key slot in %0d cycles during the outage and after, %0d gaps",
      count, gaps);
  if (gaps != 0) error("node 0 missed cycles while node 1 was reset");

  // Reset node 0's bg_clk_i domain during its own frame
  $display("%t reset_clk: reset node 0 bg_clk_i domain in mid-traffic", $realtime);
  count = txen_fall[0][0].size();
  while (txen_fall[0][0].size() <= count) #(100.0);
  #(5000.0);
  reset_at = $realtime;
  bg_rst_n[0] = 1'b0;
  #(2000.0);
  $display("%t reset_clk: bgen_n during the guardian reset: node 0 %b", $realtime, bgen_n_all[0]);
  #(3000.0);
  @(negedge bg_clk[0]);
  bg_rst_n[0] = 1'b1;
  fork
    begin
      logic [1:0] resp;
      // The host port sees the release through a synchronizer, so a read in the first cycles
      // after it answers SLVERR or, once the domain is up, waits through the table clear and
      // returns the reset value
      host[0].read(RegGuardian, value, resp);
      $display("%t reset_clk: guardian register read at the release answered %s, %08h", $realtime,
               resp == RespSlverr ? "SLVERR" : "OKAY", value);
      if (resp != RespSlverr && (resp != RespOkay || value !== 32'h0))
        error("node 0: guardian register read at the release answered neither SLVERR nor 0");
      host[0].read(RegId, value, resp);
      if (resp != RespOkay || value !== IdValue)
        error("node 0: ID read failed after the guardian reset");
    end
  join

  // Reprogram and re-arm the guardian, whose registers the reset has cleared
  for (int ch = 0; ch < 2; ch++) begin
    dont_care_from[ch].push_back(reset_at);
    dont_care_to[ch].push_back(reset_at + 1.0e9);
  end
  if (!bg_clk_hold[0]) begin
    for (int i = 0; i < 64; i++) begin
      logic [1:0] resp;
      host[0].read(GdStatus, value, resp);
      if (resp == RespOkay) break;
    end
    arm_guardian(0);
    wait_guardian_rate(0);
    for (int i = 0; i < 400; i++) begin
      host[0].read_ok(GdStatus, value);
      if (value[2:0] == 3'd3) break;
      #(real'(cycle_ns(0)) / 4.0);
    end
    if (value[2:0] != 3'd3) error($sformatf("node 0: guardian not in SYNC after the re-arm (%08h)",
                                            value));
  end
  for (int ch = 0; ch < 2; ch++) dont_care_to[ch][$] = $realtime + real'(cycle_ns(0));
  back_at = $realtime;
  #(10.0 * real'(cycle_ns(0)));
  count = cycles_with_frames(0, back_at + real'(cycle_ns(0)), $realtime, gaps);
  $display(
      "reset_clk: node 0 sent its key slot in %0d cycles after its guardian was re-armed, %0d gaps, bgen_n now %b",
      count, gaps, bgen_n_all[0]);
  if (gaps != 0) error("node 0 missed cycles after its guardian was re-armed");
  if (normal_since[0] < 0 || normal_since[1] < 0) error("a node left normal operation");
  stop_services();
  check_wire(back_at + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(count);
endtask

// Noise on every receiver, with injected truncations and corruptions
task automatic test_noise();
  int frames;
  int lengths;
  int injected_count;
  int cycles;
  real acceptance;
  realtime started;
  int payload;
  if (!$value$plusargs("frames=%d", frames)) frames = 5000;
  if (!$value$plusargs("payload=%d", payload)) payload = 8;
  if (!ReceiveNoise) fail_now("this build leaves out the receive noise");
  setup_schedule(payload, 4);
  for (int n = 0; n < nodes; n++)
    for (int ch = 0; ch < 2; ch++) noise_threshold[n][ch] = 32'd4294967;
  watchdog_cycles = longint'(frames / 6 + 200) * longint'(node_cfg[0].cycle_len) * 80;
  model.lenient   = 1'b1;
  start_cluster(1'b1, 1'b1);
  wait_all_normal(60);
  started = $realtime;
  injected_count = 0;
  cycles = 0;
  while (model.accepted + model.rejected < frames) begin
    #(real'(cycle_ns(0)));
    if (random_below(4) == 0) begin
      realtime at;
      int ch;
      int cut;
      bit named;
      ch  = random_below(2);
      cut = 72 + random_below(34);

      // Corrupt or cut one frame after its header, excluded from the acceptance count
      // A cut holds the line high past the end of the longest frame, vector included.
      wait_quiet_byte_start(ch, at);
      if (random_below(2) == 0)
        force_star(ch, 2'd3, at + real'(72 + random_below(34)) * 100.0 * real'(1 << rate),
                   100.0 * real'(1 << rate));
      else
        force_star(ch, 2'd2, at + real'(cut) * 100.0 * real'(1 << rate),
                   real'(10 * frame_bytes(payload, 1'b1) + 4 - cut) * 100.0 * real'(1 << rate));

      // Name the frame by its intact header once it has ended
      #(real'(frame_mt(payload, 1'b1, 15, rate) + 30) * 1000.0);
      named = 1'b0;
      for (int i = wire_frames[ch].size() - 1; i >= 0; i--) begin
        if (wire_frames[ch][i].byte_start_ns < at - 1000.0) break;
        if (wire_frames[ch][i].byte_start_ns <= at + 1000.0 && wire_frames[ch][i].bytes.size() >= 7 &&
            wire_frames[ch][i].header_crc_ok) begin
          injected_frames[ch][64 * int'(wire_frames[ch][i].header[35:25]) +
                              int'(wire_frames[ch][i].header[24:19])] = 1'b1;
          named = 1'b1;
        end
      end
      if (!named)
        error($sformatf("no frame with an intact header at the fault injected at %0t", at));
      injected_count++;
    end
    cycles++;
    if (cycles % 50 == 0) begin
      $display("%t noise: %0d frames counted, %0d rejected, %0d injected, %0d errors", $realtime,
               model.accepted + model.rejected, model.rejected, injected_count,
               errors + model.errors);
      $fflush;
    end
  end
  stop_services();
  check_wire(started + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), lengths);
  acceptance = 100.0 * real'(model.accepted) / real'(model.accepted + model.rejected);
  report_model(lengths);
  $display(
      "noise: %0d of %0d frames accepted (%0.3f%%), %0d injected faults, %0d injected frames rejected, %0.1f ms",
      model.accepted, model.accepted + model.rejected, acceptance, injected_count,
      model.injected_rejected, ($realtime - started) / 1.0e6);
  if (acceptance < 99.9) error($sformatf("acceptance %0.3f%% is below 99.9%%", acceptance));
endtask

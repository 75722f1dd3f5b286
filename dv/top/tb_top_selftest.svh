// Testbench self-test without the design

// Check over some clocks that the host model drives no valid or ready to a node
task automatic selftest_request_idle(int n, int clocks, string when);
  int held;
  held = 0;
  repeat (clocks) begin
    @(negedge clk[n]);
    if (axi_vif[n].arvalid || axi_vif[n].rready || axi_vif[n].awvalid || axi_vif[n].wvalid ||
        axi_vif[n].bready)
      held++;
  end
  if (held != 0)
    error($sformatf("the host model holds a valid or ready on %0d of %0d clocks %s", held, clocks,
                    when));
endtask

// Start a transfer, pull the node's reset while it is in flight, and check that it returns lost
task automatic selftest_cut_one(int n, bit write, bit data_phase);
  logic [31:0] data;
  logic [1:0] resp;
  bit cut;
  bit pulled;
  int unsigned lost_before;
  int unsigned unexpected_before;
  string what;
  what = write ? "write" : (data_phase ? "read in its data phase" : "read in its address phase");
  lost_before = host[n].lost;
  unexpected_before = host[n].lost_unexpected;
  pulled = 1'b0;
  cut = 1'b0;
  fork
    begin
      if (write) host[n].write_raw(RegNodeCfg, 32'h0, 4'hF, 1'b1, resp, cut);
      else host[n].read_raw(RegId, 1'b1, data, resp, cut);
    end
    begin
      // Pull the reset between the clock edges, after the request is seen on the port
      int count;
      count = 0;
      do begin
        @(negedge clk[n]);
        count++;
      end while (count < 1000 && !(write ? axi_vif[n].awvalid || axi_vif[n].wvalid :
                                   data_phase ? axi_vif[n].arvalid && axi_vif[n].arready :
                                   axi_vif[n].arvalid));
      if (data_phase) begin
        @(posedge clk[n]);
        #1.0;
      end
      if (count < 1000) begin
        rst_n[n] = 1'b0;
        pulled = 1'b1;
      end
    end
  join
  if (!pulled) error($sformatf("selftest: the %s never showed on the port", what));
  if (!cut || resp != RespLost)
    error($sformatf("a %s cut by the reset returned cut %0d resp %0d", what, cut, resp));
  if (host[n].lost != lost_before + 1)
    error($sformatf("the lost count rose by %0d for a %s cut by the reset",
                    host[n].lost - lost_before, what));
  if (host[n].lost_unexpected != unexpected_before)
    error($sformatf("a %s that may be lost counted as unexpected", what));
  selftest_request_idle(n, 20, {"after a ", what, " was cut"});
endtask

// Release a node's reset and read ID at once
task automatic selftest_release_read(int n, string when);
  logic [31:0] data;
  logic [1:0] resp;
  bit cut;
  @(negedge clk[n]);
  rst_n[n] = 1'b1;
  host[n].read_raw(RegId, 1'b0, data, resp, cut);
  if (cut || resp != RespOkay || data !== IdValue)
    error($sformatf("ID read %s returned cut %0d resp %0d data %08h, expected %08h", when, cut,
                    resp, data, IdValue));
endtask

task automatic selftest_reset_cut(int n);
  logic [31:0] data;
  logic [1:0] resp;
  bit cut;
  int unsigned lost_before;
  realtime issued_at;
  realtime lost_at;
  int requests;
  $display("selftest: host transfers cut by the reset of node %0d", n);

  // Bring the node out of reset with an idle port
  host[n].reset_signals();
  bg_rst_n[n] = 1'b1;
  #(100.0);
  selftest_release_read(n, "after the first release");

  // Cut a read in each phase and a write
  selftest_cut_one(n, 1'b0, 1'b0);
  selftest_release_read(n, "after a read was cut in its address phase");
  selftest_cut_one(n, 1'b0, 1'b1);
  selftest_release_read(n, "after a read was cut in its data phase");
  selftest_cut_one(n, 1'b1, 1'b0);

  // Issue a read in reset, which is lost at its first clock edge without reaching the port
  lost_before = host[n].lost;
  issued_at = $realtime;
  requests = 0;
  fork
    begin
      host[n].read_raw(RegId, 1'b1, data, resp, cut);
      lost_at = $realtime;
    end
    repeat (4) begin
      @(negedge clk[n]);
      if (axi_vif[n].arvalid || axi_vif[n].rready) requests++;
    end
  join
  if (!cut || resp != RespLost || host[n].lost != lost_before + 1 || requests != 0)
    error($sformatf("a read issued in reset returned cut %0d resp %0d, %0d requests on the port",
                    cut, resp, requests));
  if (lost_at - issued_at > 12.7)
    error($sformatf("a read issued in reset took %0.1f ns to be lost", lost_at - issued_at));
  selftest_request_idle(n, 10, "after a read issued in reset");

  // Count a loss that the caller did not allow, without stopping the test
  host[n].stop_on_unexpected_loss = 1'b0;
  host[n].read_raw(RegId, 1'b0, data, resp, cut);
  if (!cut || host[n].lost_unexpected != 1)
    error($sformatf("a read lost where no loss was allowed counted %0d unexpected losses",
                    host[n].lost_unexpected));
  host[n].lost_unexpected = 0;
  host[n].stop_on_unexpected_loss = 1'b1;

  // Read at once after the release, then put the node back in reset
  selftest_release_read(n, "in the first cycle after the release");
  host[n].read_ok(RegId, data);
  if (data !== IdValue) error($sformatf("ID reads %08h after the release", data));
  $display("selftest: %0d transfers of node %0d lost to its reset", host[n].lost, n);
  rst_n[n] = 1'b0;
  bg_rst_n[n] = 1'b0;
  host[n].reset_signals();
endtask

task automatic test_selftest();
  stg_dv_host self_host;
  logic [31:0] shadow[1024];
  logic [31:0] value;
  logic [1:0] resp;
  byte unsigned check[$];
  logic [15:0] crc16;
  logic [31:0] crc32;
  longint unsigned count_start;
  realtime time_start;
  real measured_ppm;
  header_t h;
  byte unsigned payload[$];
  realtime edge_in;
  realtime edge_star;
  realtime edge_rx;
  int frames_before;
  longint unsigned flips_start;
  longint unsigned samples_start;
  real flip_rate;

  // Hold the nodes in reset and off the star
  tx_block = '1;
  osc_start = 1'b1;
  rst_n = '0;
  bg_rst_n = '0;
  watchdog_cycles = 2_000_000;

  // Check the CRC functions against their catalogue check values
  $display("selftest: CRC check values");
  check = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
  crc16 = 16'hFFFF;
  crc32 = 32'hFFFFFFFF;
  foreach (check[i]) begin
    crc16 = crc16_update(crc16, check[i]);
    crc32 = crc32c_update(crc32, check[i]);
  end
  crc32 = ~crc32;
  if (crc16 != 16'h29B1) error($sformatf("CRC-16 check value %04h", crc16));
  if (crc32 != 32'hE3069283) error($sformatf("CRC-32C check value %08h", crc32));

  // Exercise the host model against a memory with random ready timing
  $display("selftest: AXI host model against a memory");
  self_host = new("self", self_axi, seed);
  self_host.reset_signals();
  #(100.0);
  self_rst_n = 1'b1;
  foreach (shadow[i]) shadow[i] = 32'h0;
  for (int i = 0; i < 400; i++) begin
    logic [15:0] addr;
    logic [31:0] data;
    logic [ 3:0] strb;
    addr = 16'(random_below(1024) * 4);
    if (random_below(10) == 0) addr = 16'h1000 + 16'(random_below(100) * 4);
    if (random_below(20) == 0) addr = addr | 16'h1;
    data = 32'(rand_next(rng));
    strb = 4'(random_below(16));
    if (random_below(2) == 0) begin
      fork
        self_host.write(addr, data, resp, strb);
        begin
          logic [ 1:0] rresp;
          logic [31:0] rdata;
          logic [15:0] raddr;
          raddr = 16'(random_below(1024) * 4);
          self_host.read(raddr, rdata, rresp);
          if (rresp != RespOkay) error($sformatf("self memory read %04h SLVERR", raddr));
        end
      join
    end else begin
      self_host.write(addr, data, resp, strb);
    end
    if (addr >= 16'h1000 || addr[1:0] != 0) begin
      if (resp != RespSlverr) error($sformatf("self memory write %04h: no SLVERR", addr));
    end else begin
      if (resp != RespOkay) error($sformatf("self memory write %04h: SLVERR", addr));
      for (int b = 0; b < 4; b++) if (strb[b]) shadow[addr[11:2]][8*b+:8] = data[8*b+:8];
    end
    addr = 16'(random_below(1024) * 4);
    self_host.read(addr, value, resp);
    if (resp != RespOkay || value !== shadow[addr[11:2]])
      error($sformatf("self memory read %04h = %08h, expected %08h", addr, value, shadow[addr[11:2]]
            ));
  end
  $display("selftest: %0d writes, %0d reads, %0d SLVERR", self_host.writes, self_host.reads,
           self_host.slverrs);

  // Measure an oscillator offset
  $display("selftest: oscillator at +1500 ppm");
  clk_ppb[1]   = 1_500_000;
  jitter_ps[1] = 20;
  repeat (10) @(posedge clk[1]);
  count_start = clk_count[1];
  time_start  = $realtime;
  repeat (40000) @(posedge clk[1]);
  measured_ppm = (12.5 * real'(clk_count[1] - count_start) / ($realtime - time_start) - 1.0) * 1.0e6;
  $display("selftest: measured %0.1f ppm", measured_ppm);
  if (measured_ppm < 1495.0 || measured_ppm > 1505.0)
    error($sformatf("oscillator measured %0.1f ppm, set 1500", measured_ppm));

  // Send a frame through the star with truncation and decode it on the wire
  $display("selftest: injected frame through the star");
  star_truncate_bits[0] = 2;
  h.sync = 1'b1;
  h.startup = 1'b0;
  h.null_frame = 1'b0;
  h.membership = 1'b0;
  h.slot_id = 1234 % 2048;
  h.cycle = 37;
  h.length = 9;
  h.node_id = 45;
  payload = {};
  for (int i = 0; i < 18; i++) payload.push_back(pattern_byte(45, 3, 7, i));
  frames_before = wire_frames[0].size();
  fork
    begin
      @(negedge inject[0]);
      edge_in = $realtime;
      @(negedge star_out[0]);
      edge_star = $realtime;
      @(negedge g_node[0].rxd[0]);
      edge_rx = $realtime;
    end
  join_none
  #(1.0);
  inject_frame(0, h, payload, 7, 100.0, -1, -1);
  #(3000.0);
  if (wire_frames[0].size() != frames_before + 1) begin
    error($sformatf("wire monitor saw %0d frames, expected 1", wire_frames[0].size() - frames_before
          ));
    for (int i = frames_before; i < wire_frames[0].size(); i++)
    $display(
        "  frame at %0t low %0d bits, %0d bytes, end %0t",
        wire_frames[0][i].start_ns,
        wire_frames[0][i].low_bits,
        wire_frames[0][i].bytes.size(),
        wire_frames[0][i].end_ns
    );
  end else begin
    wire_frame_t  f;
    byte unsigned want[$];
    f = wire_frames[0][$];
    frame_byte_list(h, 64'h0, payload, want);
    if (!(f.complete && f.coding_ok && f.header_crc_ok && f.frame_crc_ok))
      error($sformatf(
            "wire monitor flags %0d%0d%0d%0d",
            f.complete,
            f.coding_ok,
            f.header_crc_ok,
            f.frame_crc_ok
            ));
    if (f.bytes != want) error("wire monitor bytes differ from the injected frame");
    if (f.header != header_bits(h)) error($sformatf("wire monitor header %010h", f.header));
    if (f.low_bits != 7 + 1 - 2)
      error($sformatf(
            "low phase %0d bits at %0t after truncation, expected 6", f.low_bits, f.start_ns));
  end
  if (edge_star - edge_in < 299.0 || edge_star - edge_in > 301.0)
    error($sformatf(
          "star output fell %0.3f ns after its input, expected 100 + 200 truncated",
          edge_star - edge_in
          ));
  if (edge_rx - edge_star < real'(rx_fall_ps[0][0]) / 1000.0 - 0.01 ||
      edge_rx - edge_star > real'(rx_fall_ps[0][0]) / 1000.0 + 12.6)
    error($sformatf("receiver pin fell %0.3f ns after the star output", edge_rx - edge_star));
  star_truncate_bits[0] = 1;

  // Pass a frame through a star delay longer than a bit
  star_delay_ps[0] = 250_000;
  frames_before = wire_frames[0].size();
  inject_frame(0, h, payload, 5, 100.0, -1, -1);
  #(3000.0);
  if (wire_frames[0].size() != frames_before + 1 || !wire_frames[0][$].frame_crc_ok ||
      !wire_frames[0][$].coding_ok)
    error("a frame through a 250 ns star delay was not seen whole");
  star_delay_ps[0] = 100_000;

  // Corrupt a frame by forcing the star, and check the monitor sees it
  $display("selftest: forced star window");
  fork
    inject_frame(0, h, payload, 5, 100.0, -1, -1);
    force_star(0, 2'd3, $realtime + 5000.0, 100.0);
  join
  #(3000.0);
  if (wire_frames[0][$].frame_crc_ok && wire_frames[0][$].coding_ok)
    error("a frame with one inverted bit passed the wire monitor");

  // Measure the receive noise rate
  $display("selftest: receive noise at 1e-3");
  flips_start = g_node[0].g_chan[0].u_trx.flips;
  samples_start = g_node[0].g_chan[0].u_trx.samples;
  noise_threshold[0][0] = 32'd4294967;
  repeat (300000) @(posedge clk[0]);
  noise_threshold[0][0] = 0;
  flip_rate = real'(g_node[0].g_chan[0].u_trx.flips - flips_start) /
      real'(g_node[0].g_chan[0].u_trx.samples - samples_start);
  $display("selftest: %0d flips in %0d samples, rate %0.2e",
           g_node[0].g_chan[0].u_trx.flips - flips_start,
           g_node[0].g_chan[0].u_trx.samples - samples_start, flip_rate);
  if (flip_rate < 0.75e-3 || flip_rate > 1.25e-3) error($sformatf("noise rate %0.2e", flip_rate));

  // Cut host transfers of node 1 with its reset
  selftest_reset_cut(1);

  // Show the nodes' line outputs in reset
  for (int n = 0; n < nodes; n++)
    $display(
        "selftest: node %0d in reset drives txen_n %b bgen_n %b", n, txen_n_all[n], bgen_n_all[n]
    );
endtask

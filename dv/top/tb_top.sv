// Cluster testbench

`timescale 1ns / 1ps

// Nodes are built for the largest cluster, and a test activates the first +nodes of them.
// Receive noise can be left out of a build, which speeds up a large cluster.
module tb_top #(
    parameter int MaxNodes = 2,
    parameter bit ReceiveNoise = 1
);
  import stg_dv_pkg::*;
  import stg_dv_host_pkg::*;
  import stg_dv_model_pkg::*;
  import stg_dv_dyn_model_pkg::*;

  localparam int Drivers = MaxNodes + 1;

  // Run control
  int nodes;
  string test_name;
  int seed;
  int errors;
  int warnings;
  longint unsigned watchdog_cycles;
  longint unsigned rng;
  realtime run_start;

  // Oscillators and resets
  int clk_ppb[MaxNodes];
  int bg_ppb[MaxNodes];
  int jitter_ps[MaxNodes];
  logic osc_start;
  logic [MaxNodes-1:0] node_on;
  logic [MaxNodes-1:0] clk_hold;
  logic [MaxNodes-1:0] bg_clk_hold;
  bit engine_babble[MaxNodes];
  logic [MaxNodes-1:0] rst_n;
  logic [MaxNodes-1:0] bg_rst_n;
  logic [MaxNodes-1:0] clk;
  logic [MaxNodes-1:0] bg_clk;
  longint unsigned clk_count[MaxNodes];

  // Line models
  int tx_rise_ps[MaxNodes][2];
  int tx_fall_ps[MaxNodes][2];
  int rx_rise_ps[MaxNodes][2];
  int rx_fall_ps[MaxNodes][2];
  int unsigned noise_threshold[MaxNodes][2];
  logic [1:0] rx_force[MaxNodes][2];
  logic [MaxNodes-1:0] tx_block;
  logic ignore_bgen;
  int star_delay_ps[2];
  int star_truncate_bits[2];
  int star_bit_ps;
  logic [1:0] star_force[2];
  int star_skew_input[2];
  int star_skew_ps[2][MaxNodes];
  logic [1:0] inject;
  logic [Drivers-1:0] star_in[2];
  logic [1:0] star_out;
  logic [MaxNodes-1:0] star_rx[2];
  logic node_bus[MaxNodes][2];
  logic [1:0] driving[MaxNodes];
  logic [2*MaxNodes-1:0] driving_flat;
  logic [1:0] txen_n_all[MaxNodes];
  logic [1:0] bgen_n_all[MaxNodes];
  logic [1:0] irq_all[MaxNodes];
  realtime irq_rise_at[MaxNodes][2];
  int irq_rises[MaxNodes][2];
  bit check_drivers;
  int driver_overlaps;

  // Engine outputs forced by the testbench, as a babbling node
  logic [MaxNodes-1:0] babble;
  logic [1:0] babble_txd[MaxNodes];

  // Transmit start times seen at each node's own pins
  realtime txen_fall[MaxNodes][2][$];
  longint unsigned txen_fall_clk[MaxNodes][2][$];

  // Host models and the reference model
  virtual stg_dv_axi_if axi_vif[MaxNodes];
  stg_dv_host host[MaxNodes];
  stg_dv_slot_model model;
  node_cfg_t node_cfg[MaxNodes];

  // Self-test memory behind its own host
  logic self_rst_n;
  stg_dv_axi_if self_axi (
      .clk  (clk[0]),
      .rst_n(self_rst_n)
  );
  stg_dv_axi_mem u_self_mem (
      .bus   (self_axi),
      .seed_i(seed)
  );

  // Nodes with oscillators and transceivers
  for (genvar n = 0; n < MaxNodes; n++) begin : g_node
    logic [1:0] rxd;
    logic [1:0] txd;
    logic [1:0] txen_n;
    logic [1:0] bgen_n;
    logic [1:0] irq;
    logic [1:0] pad_txd;
    logic [1:0] pad_txen_n;

    stg_dv_osc #(
        .Salt(10 + n)
    ) u_osc (
        .ppb_i      (clk_ppb[n]),
        .jitter_ps_i(jitter_ps[n]),
        .seed_i     (seed),
        .start_i    (osc_start && node_on[n]),
        .hold_i     (clk_hold[n]),
        .clk_o      (clk[n])
    );

    stg_dv_osc #(
        .Salt(20 + n)
    ) u_bg_osc (
        .ppb_i      (bg_ppb[n]),
        .jitter_ps_i(jitter_ps[n]),
        .seed_i     (seed),
        .start_i    (osc_start && node_on[n]),
        .hold_i     (bg_clk_hold[n]),
        .clk_o      (bg_clk[n])
    );

    stg_dv_axi_if u_axi (
        .clk  (clk[n]),
        .rst_n(rst_n[n])
    );

`ifdef STG_NETLIST
    // Take the synthesized netlist for node 0 and the RTL for the other nodes
    stg_dv_gls_node #(
        .Netlist(n == 0)
    ) u_dut (
`else
    stg_ttcc u_dut (
`endif
        .clk_i        (clk[n]),
        .rst_n_i      (rst_n[n]),
        .bg_clk_i     (bg_clk[n]),
        .bg_rst_n_i   (bg_rst_n[n]),
        .s_axi_awvalid(u_axi.awvalid),
        .s_axi_awready(u_axi.awready),
        .s_axi_awaddr (u_axi.awaddr),
        .s_axi_awprot (u_axi.awprot),
        .s_axi_wvalid (u_axi.wvalid),
        .s_axi_wready (u_axi.wready),
        .s_axi_wdata  (u_axi.wdata),
        .s_axi_wstrb  (u_axi.wstrb),
        .s_axi_bvalid (u_axi.bvalid),
        .s_axi_bready (u_axi.bready),
        .s_axi_bresp  (u_axi.bresp),
        .s_axi_arvalid(u_axi.arvalid),
        .s_axi_arready(u_axi.arready),
        .s_axi_araddr (u_axi.araddr),
        .s_axi_arprot (u_axi.arprot),
        .s_axi_rvalid (u_axi.rvalid),
        .s_axi_rready (u_axi.rready),
        .s_axi_rdata  (u_axi.rdata),
        .s_axi_rresp  (u_axi.rresp),
        .irq_o        (irq),
        .rxd_i        (rxd),
        .txd_o        (txd),
        .txen_n_o     (txen_n),
        .bgen_n_o     (bgen_n)
    );

    // Hold the engine transmit enable low inside the node, ahead of its guardian
    always @(engine_babble[n]) begin
      if (engine_babble[n]) force u_dut.txen_n_o = 2'b00;
      else release u_dut.txen_n_o;
    end

    // Replace the engine outputs while the node babbles
    assign pad_txd    = babble[n] ? babble_txd[n] : txd;
    assign pad_txen_n = babble[n] ? 2'b00 : txen_n | {2{tx_block[n]}};

    // Ignore the pins until the first clock edge after the reset release. Without this, the
    // outputs settling at time 0 or during reset can be recorded as a transmit start.
    bit pins_live = 1'b0;
    always @(posedge clk[n] or negedge rst_n[n]) begin
      if (!rst_n[n]) pins_live <= 1'b0;
      else pins_live <= 1'b1;
    end

    for (genvar ch = 0; ch < 2; ch++) begin : g_chan
      logic bus;
      logic drive;

      stg_dv_transceiver #(
          .Salt (100 + 2 * n + ch),
          .Noise(ReceiveNoise)
      ) u_trx (
          .clk_i            (clk[n]),
          .txd_i            (pad_txd[ch]),
          .txen_n_i         (pad_txen_n[ch]),
          .bgen_n_i         (bgen_n[ch]),
          .bus_i            (star_rx[ch][n]),
          .bus_o            (bus),
          .rxd_o            (rxd[ch]),
          .driving_o        (drive),
          .tx_rise_ps_i     (tx_rise_ps[n][ch]),
          .tx_fall_ps_i     (tx_fall_ps[n][ch]),
          .rx_rise_ps_i     (rx_rise_ps[n][ch]),
          .rx_fall_ps_i     (rx_fall_ps[n][ch]),
          .noise_threshold_i(noise_threshold[n][ch]),
          .rx_force_i       (rx_force[n][ch]),
          .ignore_bgen_i    (ignore_bgen),
          .seed_i           (seed)
      );

      assign node_bus[n][ch] = bus;
      assign driving[n][ch]  = drive;
      assign driving_flat[2*n+ch] = drive;

      // Record transmit starts at the pins
      always @(negedge txen_n[ch]) begin
        if (rst_n[n] && pins_live && !tx_block[n]) begin
          txen_fall[n][ch].push_back($realtime);
          txen_fall_clk[n][ch].push_back(clk_count[n]);
        end
      end
    end

    assign txen_n_all[n] = txen_n;
    assign bgen_n_all[n] = bgen_n;
    assign irq_all[n] = irq;

    always @(posedge clk[n]) clk_count[n] <= clk_count[n] + 1;

    // Time each rise of an interrupt line
    for (genvar line = 0; line < 2; line++) begin : g_irq
      always @(posedge irq[line]) begin
        irq_rise_at[n][line] = $realtime;
        irq_rises[n][line]++;
      end
    end

    initial begin
      clk_count[n] = 0;
      axi_vif[n]   = u_axi;
      irq_rises[n] = '{0, 0};
    end
  end

  // Star couplers, with the testbench as an extra driver
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      for (int n = 0; n < MaxNodes; n++) star_in[ch][n] = node_bus[n][ch];
      star_in[ch][MaxNodes] = inject[ch];
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_star
    stg_dv_star #(
        .Inputs   (Drivers),
        .Receivers(MaxNodes)
    ) u_star (
        .bus_i          (star_in[ch]),
        .bus_o          (star_out[ch]),
        .rx_o           (star_rx[ch]),
        .delay_ps_i     (star_delay_ps[ch]),
        .truncate_bits_i(star_truncate_bits[ch]),
        .bit_ps_i       (star_bit_ps),
        .force_i        (star_force[ch]),
        .skew_input_i   (star_skew_input[ch]),
        .skew_ps_i      (star_skew_ps[ch])
    );
  end

  stg_dv_wire_mon #(
      .Channel(0)
  ) u_mon_a (
      .bus_i   (star_out[0]),
      .bit_ps_i(star_bit_ps)
  );

  stg_dv_wire_mon #(
      .Channel(1)
  ) u_mon_b (
      .bus_i   (star_out[1]),
      .bit_ps_i(star_bit_ps)
  );

  // Flag two nodes driving one channel at once
  always @(driving_flat) begin
    for (int ch = 0; ch < 2; ch++) begin
      int count;
      count = 0;
      for (int n = 0; n < MaxNodes; n++) count += int'(driving[n][ch]);
      if (check_drivers && count > 1) begin
        driver_overlaps++;
        if (driver_overlaps <= 5)
          $display(
              "%t ERROR: %0d nodes drive channel %s at once", $realtime, count, ch ? "B" : "A"
          );
      end
    end
  end

  // Print line activity in a window given by +trace_from and +trace_to (ns)
  initial begin
    real trace_from;
    real trace_to;
    if ($value$plusargs("trace_from=%f", trace_from)) begin
      if (!$value$plusargs("trace_to=%f", trace_to)) trace_to = trace_from + 100_000.0;
      #(trace_from);
      while ($realtime < trace_to) begin
        @(star_out[0] or star_out[1] or txen_n_all[0] or txen_n_all[1] or inject or
          g_node[0].txd or g_node[1].txd);
        $display("%t trace: star %b, txen_n %b %b, txd %b %b, driving %b %b, inject %b", $realtime,
                 star_out, txen_n_all[0], txen_n_all[1], g_node[0].txd, g_node[1].txd, driving[0],
                 driving[1], inject);
      end
    end
  end

  // Cycle watchdog on node 0's clock
  initial begin
    wait (osc_start === 1'b1);
    forever begin
      @(posedge clk[0]);
      if (watchdog_cycles != 0 && clk_count[0] > watchdog_cycles) begin
        $display("%t TEST FAILED: watchdog after %0d clock cycles in test %s", $realtime,
                 clk_count[0], test_name);
        $fatal(1, "watchdog");
      end
    end
  end

  // Result helpers
  function automatic void error(string msg);
    errors++;
    $display("%t ERROR: %s", $realtime, msg);
    $fflush;
  endfunction

  task automatic finish_test();
    int total;
    total = errors + model.errors + driver_overlaps;
    for (int n = 0; n < nodes; n++) total += int'(axi_vif[n].violations);
    for (int n = 0; n < nodes; n++) total += int'(host[n].lost_unexpected);
    total += int'(self_axi.violations);
    $display(
        "%t %s: %0d errors (testbench %0d, model %0d, driver overlaps %0d), %0.1f ms simulated",
        $realtime, test_name, total, errors, model.errors, driver_overlaps,
        ($realtime - run_start) / 1.0e6);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, total);
      $fatal(1, "test failed");
    end
  endtask

  task automatic fail_now(string msg);
    $display("%t TEST FAILED: %s", $realtime, msg);
    $fatal(1, "test failed");
  endtask

  function automatic int random_below(int limit);
    if (limit <= 0) return 0;
    return int'(rand_next(rng) % longint'(limit));
  endfunction

  `include "tb_top_util.svh"
  `include "tb_top_selftest.svh"
  `include "tb_top_static.svh"
  `include "tb_top_drift.svh"
  `include "tb_top_host.svh"
  `include "tb_top_overlap.svh"
  `include "tb_top_faults.svh"
  `include "tb_top_lookahead.svh"
  `include "tb_top_dyn.svh"
  `include "tb_top_shadow.svh"
  `include "tb_top_cluster.svh"
  `include "tb_top_targets.svh"
  `include "tb_top_membership.svh"
  `include "tb_top_replay.svh"
  `include "tb_top_replay16.svh"
  `include "tb_top_poc.svh"
  `include "tb_top_timers.svh"
  `include "tb_top_guardian.svh"
  `include "tb_top_media.svh"
  `include "tb_top_cover.svh"
  `include "tb_top_cover2.svh"
  `include "tb_top_spec.svh"
  `include "tb_top_ecc.svh"
  `include "tb_top_fifo.svh"
  `include "tb_top_freeze.svh"
  `include "tb_top_rejoin.svh"
  `include "tb_top_evidence.svh"
  `include "tb_top_rate.svh"

  // Test selection
  initial begin
    errors = 0;
    warnings = 0;
    driver_overlaps = 0;
    check_drivers = 1'b0;
    osc_start = 1'b0;
    self_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("nodes=%d", nodes)) nodes = 2;
    if (nodes < 2 || nodes > MaxNodes) fail_now($sformatf("+nodes=%0d is outside 2 to %0d", nodes, MaxNodes));
    rng = rand_seed(longint'(seed), 3);
    watchdog_cycles = 80_000_000;
    set_defaults();
    model = new("model");

    // Give every reset a real falling edge before the clocks start
    rst_n = '1;
    bg_rst_n = '1;
    #0.5;
    rst_n = '0;
    bg_rst_n = '0;
    #0.5;
    for (int n = 0; n < nodes; n++) host[n] = new($sformatf("node%0d", n), axi_vif[n], seed + n);
    run_start = $realtime;
    $display("%t test %s seed %0d", $realtime, test_name, seed);
    case (test_name)
      "selftest": test_selftest();
      "two_nodes_static": test_two_nodes_static();
      "drift": test_drift();
      "wrap": test_wrap();
      "host_rewrite": test_host_rewrite();
      "host_read": test_host_read();
      "overlap_write": test_overlap_write();
      "cut_frame": test_cut_frame();
      "reset_clk": test_reset_clk();
      "noise": test_noise();
      "precision": test_precision();
      "restart": test_restart();
      "collision": test_collision();
      "stuck": test_stuck();
      "three_sync": test_three_sync();
      "guardian_stuck": test_guardian_stuck();
      "guardian_babble": test_guardian_babble();
      "guardian_reset_bg": test_guardian_reset_bg();
      "guardian_sr1": test_guardian_sr1();
      "guardian_tr2": test_guardian_tr2();
      "guardian_listen_bound": test_guardian_listen_bound();
      "guardian_listen_past": test_guardian_listen_past();
      "guardian_own_cut": test_guardian_own_cut();
      "membership_agree": test_membership_agree();
      "membership_crash": test_membership_crash();
      "membership_passive": test_membership_passive();
      "membership_recovery": test_membership_recovery();
      "forged_startup": test_forged_startup();
      "member_foreign_id": test_member_foreign_id();
      "member_three_lost": test_member_three_lost();
      "member_split_single": test_member_split_single();
      "finding11_two_voters": test_finding11_two_voters();
      "finding12_lone_voter": test_finding12_lone_voter();
      "finding13_new_voter": test_finding13_new_voter();
      "finding14_joining": test_finding14_joining();
      "finding15_lone_cycle": test_finding15_lone_cycle();
      "finding16": test_finding16();
      "lone_plain": test_lone_plain();
      "finding6_phase": test_finding6_phase();
      "finding7_senders": test_finding7_senders();
      "finding8_passive": test_finding8_passive();
      "wakeup_sleeping": test_wakeup_sleeping();
      "wakeup_traffic": test_wakeup_traffic();
      "wakeup_collision": test_wakeup_collision();
      "three_node_crash": test_three_node_crash();
      "membership_each_cycle": test_membership_each_cycle();
      "passive_return": test_passive_return();
      "recovery_noise": test_recovery_noise();
      "wakeup_channel_b": test_wakeup_channel_b();
      "cfg_recovery": test_cfg_recovery();
      "cfg_rules": test_cfg_rules();
      "lone_active": test_lone_active(1'b0);
      "lone_active_entry": test_lone_active(1'b1);
      "deaf_sync_node": test_deaf_sync_node();
      "passive_halt": test_passive_halt();
      "timer_abs": test_timer_abs();
      "timer_rel": test_timer_rel();
      "reset_regs": test_reset_regs();
      "lookahead": test_lookahead();
      "dyn_lookahead": test_dyn_lookahead();
      "dyn_random": test_dyn_random();
      "dyn_sr4": test_dyn_sr4();
      "dyn_noise": test_dyn_noise();
      "dyn_cut": test_dyn_cut();
      "dyn_latest": test_dyn_latest();
      "dyn_cfg_check": test_dyn_cfg_check();
      "dyn_one_channel": test_dyn_one_channel();
      "shadow_takeover": test_shadow_takeover();
      "shadow_lag": test_shadow_lag();
      "mts": test_mts();
      "media_shadow_stop": test_media_shadow_stop();
      "freeze_sweep": test_freeze_sweep();
      "lone_recovery": test_lone_recovery();
      "listen_edge": test_listen_edge();
      "rewrite_random": test_rewrite_random();
      "cover_sync": test_cover_sync();
      "cover_host": test_cover_host();
      "cover_halt": test_cover_halt();
      "cover_irq": test_cover_irq();
      "ecc_cfg": test_ecc_cfg();
      "ecc_obf": test_ecc_obf();
      "ecc_records": test_ecc_records();
      "ecc_init": test_ecc_init();
      "ecc_tx_single": test_ecc_tx_single();
      "ecc_tx_double": test_ecc_tx_double();
      "ecc_tx_header": test_ecc_tx_header();
      "ecc_rx_header": test_ecc_rx_header();
      "ecc_fifo": test_ecc_fifo();
      "fifo_members": test_fifo_members();
      "fifo_frame_out": test_fifo_frame_out();
      "fifo_pop_commit": test_fifo_pop_commit();
      "freeze_dyn": test_freeze_dyn();
      "guardian_faulty_count": test_guardian_faulty_count();
      "return_own_reading": test_return_own_reading();
      "guardian_late_candidate": test_guardian_late_candidate();
      "guardian_count_vote": test_guardian_count_vote();
      "guardian_rate_late": test_guardian_rate_late();
      default: fail_now($sformatf("unknown or missing test name \"%s\" (+test=<name>)", test_name));
    endcase
    finish_test();
  end
endmodule

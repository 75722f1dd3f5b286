// Static schedule of two nodes and the static exchange test

// Node n owns slots n+1 and n+3, one transmit buffer per slot and cycle class of four cycles,
// and one receive buffer per remote slot and class.
task automatic setup_schedule(int payload_words, int extra_mt);
  for (int n = 0; n < nodes; n++) begin
    node_cfg[n] = make_cfg(n, payload_words, 2 * nodes, extra_mt);
    model.add_node(node_cfg[n]);
  end
  for (int n = 0; n < nodes; n++) begin
    for (int k = 0; k < 2; k++) begin
      for (int m = 0; m < 4; m++) begin
        buffer_t b;
        int length;
        bit on_a;
        bit on_b;

        // Spread the lengths over 0 to the longest, both ends included
        case ((m + 2 * k + n) % 4)
          0: length = payload_words;
          1: length = 0;
          2: length = 1 + (payload_words * (3 + n + k)) / 11;
          default: length = payload_words - 1 - n;
        endcase
        if (k == 1 && m == 0) length = (n == 0) ? 1 : payload_words;
        on_a = !(k == 1 && m == 3 && n == 1);
        on_b = !(k == 1 && m == 3 && n == 0);
        b = make_buffer(4 * k + m, 1'b1, n + 1 + 2 * k, m, 2, on_a, on_b, length);
        model.add_buffer(n, b);

        // Receive the other node's slot, one buffer shorter than the frames it gets
        b = make_buffer(8 + 4 * k + m, 1'b0, (n + 1) % nodes + 1 + 2 * k, m, 2, 1'b1, 1'b1,
                        payload_words);
        if (k == 1 && m == 2) b.length = payload_words / 3;
        model.add_buffer(n, b);
      end
    end
  end
  for (int n = 0; n < nodes; n++) begin
    $display(
        "node %0d: slot %0d MT, cycle %0d MT, action point %0d MT, delay compensation A %0d B %0d uT",
        n, node_cfg[n].slot_len, node_cfg[n].cycle_len, node_cfg[n].action_point,
        node_cfg[n].delay_comp_a, node_cfg[n].delay_comp_b);
  end
endtask

// Start both nodes and the host services
task automatic start_cluster(bit write, bit read);
  power_up();
  for (int n = 0; n < nodes; n++) begin
    service_write[n] = write;
    service_read[n]  = read;
  end
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          bring_up(node, node_cfg[node].coldstart);
        join_none
      end
      wait fork;
    end
  join
  start_services();
endtask

task automatic test_two_nodes_static();
  int cycles;
  int frames;
  int lengths;
  realtime check_from;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 50;
  setup_schedule(127, 4);
  watchdog_cycles = longint'(cycles + 60) * longint'(node_cfg[0].cycle_len) * 80;
  check_new_data_reg = 1'b1;
  start_cluster(1'b1, 1'b1);
  wait_all_normal(40);
  check_drivers = 1'b1;
  check_from = $realtime;
  for (int c = 0; c < cycles + 3; c++) begin
    #(real'(cycle_ns(0)));
    if (c % 10 == 9) begin
      $display("%t cycle %0d of %0d in normal operation, %0d frames checked, %0d errors",
               $realtime, c + 1, cycles + 3, model.frames_checked, errors + model.errors);
      $fflush;
    end
  end
  stop_services();
  check_wire(check_from + real'(cycle_ns(0)), $realtime - real'(cycle_ns(0)), frames);
  report_model(lengths);
  $display("wire: %0d frames checked against the schedule", frames);

  // Check that no message RAM read found an error, as nothing was injected
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] count;
    host[n].read_ok(RegEccCount, count);
    $display("node %0d: ECC_COUNT %08h", n, count);
    if (count != 32'h0) error($sformatf("node %0d: ECC_COUNT %08h without injection", n, count));
  end

  if (model.frames_checked < 2 * nodes * cycles)
    error(
        $sformatf(
        "only %0d delivered frames checked, %0d expected", model.frames_checked, 2 * nodes * cycles
        ));
  if (model.length_seen[0] == 0 || model.length_seen[127] == 0)
    error("payloads of 0 and 254 bytes were not both delivered");
endtask

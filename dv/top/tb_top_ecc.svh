// Message RAM protection tests

localparam logic [31:0] IrqEccBits = 32'h0060_0000;
localparam int EccInitClocks = 2048;

// Expected frame of a checked cycle on one channel
typedef struct {
  int sender;
  int slot;
  int ch;
  ecc_tx_e outcome;
  logic [31:0] words[$];
} ecc_wire_t;

stg_dv_ecc_model ecc[MaxNodes];
bit ecc_pending[MaxNodes][int];
logic [31:0] ecc_slot_seen[MaxNodes][int];
bit ecc_poll_stop;
ecc_wire_t ecc_wire[$];
dyn_cycle_t ecc_dyn_cycle;
logic [63:0] ecc_vector_want[int];
int ecc_cycles_checked;
int ecc_frames_poisoned;
int ecc_slots_silent;
int ecc_vectors_checked;
int ecc_status_checked;

// Registers and transfers

function automatic logic [31:0] ecc_inject_value(int addr, int bit_a, int bit_b, bit double_flip,
                                                 bit arm);
  return {arm, double_flip, 6'(bit_b), 2'b0, 6'(bit_a), 5'b0, 11'(addr)};
endfunction

task automatic ecc_new_models();
  for (int n = 0; n < nodes; n++) ecc[n] = new($sformatf("ecc%0d", n));
endtask

// Wait for the end of the initialization after a reset
task automatic ecc_wait_init(int n);
  logic [31:0] value;
  realtime start;
  start = $realtime;
  forever begin
    host[n].read_ok(RegEccStatus, value);
    if (!value[0]) break;
    if ($realtime - start > 200_000.0)
      fail_now($sformatf("node %0d: ECC_STATUS still %08h 200 us after the reset", n, value));
    #(1000.0);
  end
endtask

// Arm ECC_INJECT, or try a write that the model refuses
task automatic ecc_inject(int n, int addr, int bit_a, int bit_b, bit double_flip, bit arm = 1'b1);
  logic [1:0] resp;
  logic [31:0] value;
  bit refused;
  host[n].write(RegEccInject, ecc_inject_value(addr, bit_a, bit_b, double_flip, arm), resp);
  refused = ecc[n].write_inject(addr, bit_a, bit_b, double_flip, arm);
  if ((resp == RespSlverr) != refused)
    error($sformatf("node %0d: ECC_INJECT address %0d bits %0d %0d double %0d answered %0d, expected %s",
                    n, addr, bit_a, bit_b, double_flip, resp, refused ? "SLVERR" : "OKAY"));
  host[n].read_ok(RegEccInject, value);
  if (value !== ecc[n].inject_word())
    error($sformatf("node %0d: ECC_INJECT reads %08h, expected %08h", n, value,
                    ecc[n].inject_word()));
endtask

// Input transfer checked against the model: IBF_STATUS[16], IRQ_STATUS[6] and ECC_INJECT
task automatic ecc_write(int n, buffer_t b, logic [31:0] data[$], bit write_cfg, bit write_data,
                         bit set_pending, output bit wrote);
  logic [31:0] status;
  logic [31:0] irq;
  bit ok;
  bit want_error;
  host[n].write_ok(RegIrqStatus, 32'h0000_0040);
  host[n].input_transfer(b, data, write_cfg, write_data, set_pending, ok);
  if (ok) host[n].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) fail_now($sformatf("node %0d: input transfer of buffer %0d did not complete", n, b.number));
  want_error = ecc[n].input_transfer(b, data, write_cfg, write_data);
  wrote = !want_error;
  host[n].read_ok(RegIbfStatus, status);
  if (status[16] !== want_error || int'(status[14:8]) != b.number)
    error($sformatf("node %0d: IBF_STATUS %08h after the transfer of buffer %0d, expected ecc_error %0d",
                    n, status, b.number, want_error));
  host[n].read_ok(RegIrqStatus, irq);
  if (!irq[6]) error($sformatf("node %0d: IRQ_STATUS[6] clear after an input transfer", n));
  host[n].read_ok(RegEccInject, status);
  if (status !== ecc[n].inject_word())
    error($sformatf("node %0d: ECC_INJECT reads %08h after a transfer, expected %08h", n, status,
                    ecc[n].inject_word()));
endtask

// New content for a buffer, written through IBF_CMD and recorded in both models
task automatic ecc_write_tx(int n, int number, bit write_cfg, bit set_pending = 1'b1);
  buffer_t b;
  byte unsigned payload[$];
  logic [31:0] words[$];
  realtime issued;
  bit wrote;
  if (!model.find_buffer(n, number, b)) fail_now($sformatf("node %0d has no buffer %0d", n, number));
  make_payload(n, b, model.next_seq(n, number), payload);
  pack_words(payload, words);
  issued = $realtime;
  ecc_write(n, b, words, write_cfg, 1'b1, set_pending, wrote);
  if (!wrote) return;
  void'(model.commit(n, number, payload, b.length, issued, $realtime));
  if (set_pending) ecc_pending[n][number] = 1'b1;
  if (set_pending && b.slot_id > node_cfg[0].static_slots) dyn.set_pending(n, number);
endtask

// Output transfer checked against the model: OBF_STATUS and every word the model knows
task automatic ecc_read(int n, int number, bit read_hdr, bit read_data, output logic [31:0] header[4],
                        output logic [31:0] data[$]);
  logic [31:0] want_header[4];
  logic [31:0] want_data[$];
  bit header_known[4];
  bit data_known[$];
  logic [31:0] value;
  logic [ 1:0] resp;
  bit want_error;
  bit ok;
  host[n].wait_not_busy(RegObfStatus, 200, ok);
  if (!ok) fail_now($sformatf("node %0d: output buffer still busy", n));
  host[n].write(RegObfCmd, 32'(number & 'h7f) | (32'(read_hdr) << 8) | (32'(read_data) << 9), resp);
  if (resp != RespOkay) fail_now($sformatf("node %0d: OBF_CMD for buffer %0d refused", n, number));
  host[n].wait_not_busy(RegObfStatus, 200, ok);
  if (!ok) fail_now($sformatf("node %0d: output transfer of buffer %0d did not end", n, number));
  want_error = ecc[n].output_transfer(number, read_hdr, read_data, want_header, want_data,
                                      header_known, data_known);
  host[n].read_ok(RegObfStatus, value);
  if (value[16] !== want_error || int'(value[14:8]) != number)
    error($sformatf("node %0d: OBF_STATUS %08h after reading buffer %0d, expected ecc_error %0d",
                    n, value, number, want_error));
  for (int i = 0; i < 4; i++) begin
    host[n].read_ok(RegObfCfg + 16'(4 * i), header[i]);
    if (!header_known[i]) continue;
    // The slot status word carries the new-data and pending bits, which the model leaves out
    if (i == 3 && header[i][29:0] === want_header[i][29:0]) continue;
    if (header[i] !== want_header[i])
      error($sformatf("node %0d buffer %0d: header word %0d reads %08h, expected %08h", n, number,
                      i, header[i], want_header[i]));
  end
  data = {};
  foreach (want_data[i]) begin
    host[n].read_ok(RegObfData + 16'(4 * i), value);
    data.push_back(value);
    if (data_known[i] && value !== want_data[i])
      error($sformatf("node %0d buffer %0d: data word %0d (address %0d) reads %08h, expected %08h",
                      n, number, i, int'(want_header[1][20:10]) + i, value, want_data[i]));
  end
endtask

// Compare ECC_COUNT, IRQ_STATUS[22:21] and both records with the model
task automatic ecc_check_regs(int n, string where);
  logic [31:0] count;
  logic [31:0] irq;
  logic [31:0] corr;
  logic [31:0] uncorr;
  host[n].read_ok(RegEccCount, count);
  host[n].read_ok(RegIrqStatus, irq);
  host[n].read_ok(RegEccCorrRec, corr);
  host[n].read_ok(RegEccUncorrRec, uncorr);
  ecc[n].check_registers($sformatf("node %0d %s", n, where), count, irq, corr, uncorr);
  $display("%t node %0d %s: ECC_COUNT %08h IRQ_STATUS %08h ECC_CORR_REC %08h ECC_UNCORR_REC %08h",
           $realtime, n, where, count, irq, corr, uncorr);
endtask

// Count the errors that the message RAM models reported
task automatic ecc_finish();
  for (int n = 0; n < nodes; n++) begin
    if (ecc[n] == null) continue;
    errors += ecc[n].errors;
    $display("node %0d message RAM model: %0d injections, reads fetch %0d/%0d, header %0d/%0d, host %0d/%0d, commit %0d/%0d, scrub %0d/%0d (corrected/uncorrectable), %0d errors",
             n, ecc[n].injections, ecc[n].reads[0][1], ecc[n].reads[0][2], ecc[n].reads[1][1],
             ecc[n].reads[1][2], ecc[n].reads[2][1], ecc[n].reads[2][2], ecc[n].reads[3][1],
             ecc[n].reads[3][2], ecc[n].reads[4][1], ecc[n].reads[4][2], ecc[n].errors);
  end
endtask

// Clear both counts and both interrupt bits
task automatic ecc_clear_regs(int n);
  host[n].write_ok(RegEccCount, 32'h0);
  ecc[n].clear_counts(4'hF);
  host[n].write_ok(RegIrqStatus, IrqEccBits);
  ecc[n].clear_irq(IrqEccBits);
endtask

// Plant an error in one data word: point a window buffer at it and write it with the injection
task automatic ecc_plant_word(int n, buffer_t window, int addr, logic [31:0] value, int bit_a,
                              int bit_b, bit double_flip);
  logic [31:0] words[$];
  bit wrote;
  window.data_ptr = addr;
  window.length = 2;
  words = '{value};
  ecc_inject(n, addr, bit_a, bit_b, double_flip);
  ecc_write(n, window, words, 1'b1, 1'b1, 1'b0, wrote);
endtask

// Write one data word through a window buffer
task automatic ecc_put_word(int n, buffer_t window, int addr, logic [31:0] value);
  logic [31:0] words[$];
  bit wrote;
  window.data_ptr = addr;
  window.length = 2;
  words = '{value};
  ecc_write(n, window, words, 1'b1, 1'b1, 1'b0, wrote);
endtask

// Read one data word through a window buffer
task automatic ecc_read_word(int n, buffer_t window, int addr);
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] none[$];
  bit wrote;
  window.data_ptr = addr;
  window.length = 2;
  ecc_write(n, window, none, 1'b1, 1'b0, 1'b0, wrote);
  ecc_read(n, window.number, 1'b0, 1'b1, header, data);
endtask

// Receive buffer in a slot nobody sends in, used to reach any data word
function automatic buffer_t ecc_window(int number);
  buffer_t b;
  b = make_buffer(number, 1'b0, 2000, 0, 0, 1'b1, 1'b1, 2);
  return b;
endfunction

// Register tests without traffic

// Start node 0 alone in CONFIG, after its initialization
task automatic ecc_power_up();
  watchdog_cycles = 4_000_000;
  tx_block = '1;
  power_up();
  ecc_new_models();
  for (int n = 0; n < nodes; n++) host[n].reset_signals();
  ecc_wait_init(0);
  ecc_check_regs(0, "after the initialization");
endtask

// Largest scrub interval (SE-5), ECC_INJECT refusals and replacement, count clears by byte lane,
// and the scrub finding a corrected and an uncorrectable word
task automatic test_ecc_cfg();
  logic [31:0] value;
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [ 1:0] resp;
  longint unsigned scrub_from;
  longint unsigned scrub_to;
  buffer_t window;
  int passes_lo;
  int passes_hi;
  ecc_power_up();
  window = ecc_window(100);

  // ECC_CFG takes 3,900 and refuses 3,901 and more
  $display("%t ecc_cfg: scrub interval limits", $realtime);
  host[0].read_ok(RegEccCfg, value);
  if (value !== 32'h0) error($sformatf("ECC_CFG resets to %08h, expected 0", value));
  host[0].write(RegEccCfg, 32'd3901, resp);
  host[0].read_ok(RegEccCfg, value);
  if (resp != RespSlverr || value !== 32'h0)
    error($sformatf("ECC_CFG = 3901 answered %0d and reads %0d, expected SLVERR and 0", resp, value));
  host[0].write(RegEccCfg, 32'd3900, resp);
  host[0].read_ok(RegEccCfg, value);
  if (resp != RespOkay || value !== 32'd3900)
    error($sformatf("ECC_CFG = 3900 answered %0d and reads %0d, expected OKAY and 3900", resp, value));
  host[0].write(RegEccCfg, 32'd4095, resp);
  host[0].read_ok(RegEccCfg, value);
  if (resp != RespSlverr || value !== 32'd3900)
    error($sformatf("ECC_CFG = 4095 answered %0d and reads %0d, expected SLVERR and 3900", resp,
                    value));
  host[0].write_ok(RegEccCfg, 32'd0);

  // Injection fields out of range are refused, bit_b counts only with double
  $display("%t ecc_cfg: ECC_INJECT checks", $realtime);
  ecc_inject(0, 1500, 5, 9, 1'b1, 1'b0);
  ecc_inject(0, 1501, 39, 0, 1'b0);
  ecc_inject(0, 1502, 63, 1, 1'b1);
  ecc_inject(0, 1503, 7, 39, 1'b1);
  ecc_inject(0, 1504, 7, 7, 1'b1);
  ecc_inject(0, 1505, 38, 63, 1'b0, 1'b0);
  ecc_inject(0, 1506, 0, 38, 1'b1, 1'b0);

  // A second arming replaces the first, and disarming plants nothing
  ecc_inject(0, 1510, 3, 0, 1'b0);
  ecc_inject(0, 1511, 4, 36, 1'b1);
  ecc_put_word(0, window, 1510, 32'h1357_9BDF);
  ecc_put_word(0, window, 1511, 32'h2468_ACE0);
  ecc_inject(0, 1512, 6, 0, 1'b0);
  ecc_inject(0, 1512, 6, 0, 1'b0, 1'b0);
  ecc_put_word(0, window, 1512, 32'hFEDC_BA98);
  ecc_read_word(0, window, 1510);
  ecc_read_word(0, window, 1512);
  ecc_read_word(0, window, 1511);
  ecc_check_regs(0, "after the replaced injection");

  // Byte lanes 0 and 1 clear the corrected count, 2 and 3 the uncorrectable one
  $display("%t ecc_cfg: ECC_COUNT clears by byte lane", $realtime);
  ecc_plant_word(0, window, 1520, 32'h0F0F_0F0F, 33, 0, 1'b0);
  ecc_read_word(0, window, 1520);
  ecc_read_word(0, window, 1511);
  ecc_check_regs(0, "before the lane clears");
  host[0].write(RegEccCount, 32'hFFFF_FFFF, resp, 4'b0100);
  ecc[0].clear_counts(4'b0100);
  if (resp != RespOkay) error($sformatf("ECC_COUNT write answered %0d", resp));
  ecc_check_regs(0, "after a lane 2 clear");
  host[0].write(RegEccCount, 32'h0, resp, 4'b0010);
  ecc[0].clear_counts(4'b0010);
  ecc_check_regs(0, "after a lane 1 clear");
  ecc_read_word(0, window, 1511);
  host[0].write(RegEccCount, 32'h0, resp, 4'b1000);
  ecc[0].clear_counts(4'b1000);
  ecc_check_regs(0, "after a lane 3 clear");
  ecc_clear_regs(0);

  // The scrub reads every word once per 2,048 requests at an interval of 1
  $display("%t ecc_cfg: scrub at an interval of 1", $realtime);
  ecc_put_word(0, window, 1511, 32'h2468_ACE0);
  ecc_plant_word(0, window, 1600, 32'hA5A5_5A5A, 17, 0, 1'b0);
  ecc_plant_word(0, window, 1700, 32'h5A5A_A5A5, 2, 35, 1'b1);
  ecc_check_regs(0, "before the scrub");
  host[0].write_ok(RegEccCfg, 32'd1);
  scrub_from = clk_count[0];
  #(real'(5 * 2048 / 2) * clk_period_ns(0));
  host[0].write_ok(RegEccCfg, 32'd0);
  scrub_to = clk_count[0];
  ecc[0].scrub(1600);
  ecc[0].scrub(1700);

  // Passes over one address in the window, with a few clocks of write latency at each end
  passes_lo = int'((scrub_to - scrub_from - 16) / 2048);
  passes_hi = int'((scrub_to - scrub_from + 16 + 2047) / 2048);
  if (passes_lo < 1) fail_now("the scrub window is shorter than one sweep");
  for (int k = 1; k < passes_lo; k++) ecc[0].scrub(1700);
  for (int k = passes_lo; k < passes_hi; k++) ecc[0].maybe_read(1700);
  ecc_check_regs(0, $sformatf("after %0d clocks of scrub", scrub_to - scrub_from));
  ecc_read_word(0, window, 1600);
  ecc_check_regs(0, "after reading the scrubbed word");
  if (ecc[0].reads[EccScrub][EccCorrected] != 1 || ecc[0].reads[EccScrub][EccUncorrectable] < 2)
    error("the scrub did not meet the planted words as intended");
  ecc_finish();
endtask

// Output transfers of data words with double errors in data bits, in check bits and in both
task automatic test_ecc_obf();
  buffer_t b;
  logic [31:0] words[$];
  logic [31:0] header[4];
  logic [31:0] data[$];
  bit wrote;
  ecc_power_up();
  b = make_buffer(5, 1'b0, 2001, 0, 0, 1'b1, 1'b1, 8);
  words = '{32'h1111_2222, 32'h3333_4444, 32'h5555_6666, 32'h7777_8888};

  // Data bits 3 and 17 of word 2
  $display("%t ecc_obf: double error in data bits", $realtime);
  ecc_inject(0, b.data_ptr + 2, 3, 17, 1'b1);
  ecc_write(0, b, words, 1'b1, 1'b1, 1'b0, wrote);
  ecc_read(0, 5, 1'b1, 1'b1, header, data);
  ecc_check_regs(0, "after the first read");

  // A header read alone moves no bad word, a second data read counts again
  ecc_read(0, 5, 1'b1, 1'b0, header, data);
  ecc_read(0, 5, 1'b0, 1'b1, header, data);
  ecc_check_regs(0, "after the second data read");

  // Check bits c1 and c5 of word 0, then data bit 30 and check bit c6 of word 3
  $display("%t ecc_obf: double errors in check bits", $realtime);
  ecc_inject(0, b.data_ptr, 33, 37, 1'b1);
  ecc_write(0, b, words, 1'b0, 1'b1, 1'b0, wrote);
  ecc_read(0, 5, 1'b0, 1'b1, header, data);
  ecc_inject(0, b.data_ptr + 3, 30, 38, 1'b1);
  ecc_write(0, b, words, 1'b0, 1'b1, 1'b0, wrote);
  ecc_read(0, 5, 1'b0, 1'b1, header, data);
  ecc_check_regs(0, "after the check bit errors");

  // A clean write repairs the words
  ecc_write(0, b, words, 1'b0, 1'b1, 1'b0, wrote);
  ecc_read(0, 5, 1'b1, 1'b1, header, data);
  ecc_check_regs(0, "after the repair");
  if (ecc[0].reads[EccHost][EccUncorrectable] < 4) error("fewer uncorrectable host reads than planted");
  ecc_finish();
endtask

// An uncorrectable read, then many corrected ones, through output transfers (SE-3)
task automatic test_ecc_records();
  buffer_t window;
  int singles[$];
  ecc_power_up();
  window = ecc_window(100);

  // Plant the errors, each through the window buffer
  $display("%t ecc_records: planting 2 double and 13 single errors", $realtime);
  ecc_plant_word(0, window, 1200, 32'hDEAD_BEEF, 0, 31, 1'b1);
  ecc_plant_word(0, window, 1400, 32'hCAFE_F00D, 12, 32, 1'b1);
  for (int k = 0; k < 13; k++) begin
    singles.push_back(1300 + 7 * k);
    ecc_plant_word(0, window, singles[k], 32'(k * 32'h0101_0101 + 32'h1234_5678), (5 * k) % 39, 0,
                   1'b0);
  end
  ecc_check_regs(0, "after planting");

  // The first uncorrectable read stays recorded through the corrected ones
  ecc_read_word(0, window, 1200);
  ecc_check_regs(0, "after the uncorrectable read");
  for (int k = 0; k < 11; k++) begin
    ecc_read_word(0, window, singles[k]);
    if (k % 4 == 0) ecc_check_regs(0, $sformatf("after %0d corrected reads", k + 1));
  end
  ecc_read_word(0, window, 1400);
  ecc_check_regs(0, "after a second uncorrectable read");

  // Clearing IRQ_STATUS[21] lets the next corrected read take the record
  host[0].write_ok(RegIrqStatus, 32'h0020_0000);
  ecc[0].clear_irq(32'h0020_0000);
  ecc_check_regs(0, "after clearing IRQ_STATUS[21]");
  ecc_read_word(0, window, singles[11]);
  ecc_read_word(0, window, singles[12]);
  ecc_check_regs(0, "after two more corrected reads");

  // Written back words read clean, and the uncorrectable one is recorded again after its clear
  ecc_read_word(0, window, singles[0]);
  ecc_read_word(0, window, singles[5]);
  host[0].write_ok(RegIrqStatus, 32'h0040_0000);
  ecc[0].clear_irq(32'h0040_0000);
  ecc_read_word(0, window, 1400);
  ecc_check_regs(0, "after clearing IRQ_STATUS[22]");
  if (ecc[0].reads[EccHost][EccCorrected] != 13)
    error($sformatf("%0d corrected reads, 13 planted", ecc[0].reads[EccHost][EccCorrected]));
  ecc_finish();
endtask

// A reset in mid-initialization, a host transfer and READY during the initialization, and a
// register access in the first cycle after the reset
task automatic test_ecc_init();
  logic [31:0] value;
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] words[$];
  logic [1:0] resp;
  longint unsigned release_clk;
  longint unsigned last_busy;
  longint unsigned first_idle;
  buffer_t b;
  bit ok;
  poc_state_e state;
  bit running;
  watchdog_cycles = 4_000_000;
  tx_block = '1;
  node_cfg[0] = make_cfg(0, 8, 4, 4);
  power_up();
  ecc_new_models();
  host[0].reset_signals();

  // Reset again 1,000 clocks into the initialization
  $display("%t ecc_init: reset 1000 clocks into the initialization", $realtime);
  host[0].read_ok(RegEccStatus, value);
  if (!value[0]) error($sformatf("ECC_STATUS %08h right after the reset, expected init_busy", value));
  repeat (1000) @(posedge clk[0]);
  host[0].read_ok(RegEccStatus, value);
  if (!value[0]) error($sformatf("ECC_STATUS %08h 1000 clocks into the initialization", value));
  rst_n[0] = 1'b0;
  #(1500.0);
  fork
    begin
      @(posedge rst_n[0]);
      release_clk = clk_count[0];
    end
  join_none
  access_at_release(0, RegEccStatus, RespOkay, 32'h1, RegEccCfg, 32'd7, RespOkay, 1'b0);
  host[0].reset_signals();
  ecc[0].init();
  host[0].read_ok(RegEccCfg, value);
  if (value !== 32'd7) error($sformatf("ECC_CFG reads %08h after the write at the release", value));
  host[0].write_ok(RegEccCfg, 32'd0);

  // A transfer issued now is accepted and waits for the initialization
  b = make_buffer(3, 1'b1, 3, 0, 0, 1'b1, 1'b1, 8);
  words = '{32'hA1A2_A3A4, 32'hB1B2_B3B4, 32'hC1C2_C3C4, 32'hD1D2_D3D4};
  host[0].input_transfer(b, words, 1'b1, 1'b1, 1'b1, ok);
  if (!ok) error("IBF_CMD during the initialization was refused");
  host[0].read_ok(RegIbfStatus, value);
  host[0].read_ok(RegEccStatus, header[0]);
  if (!header[0][0]) fail_now("the input transfer was issued after the initialization had ended");
  if (!value[0]) error($sformatf("IBF_STATUS %08h during the initialization, expected shadow_busy", value));

  // READY is refused while it runs
  host[0].configure(node_cfg[0], errors);
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  host[0].write_ok(RegPocCmd, 32'(CmdReady));
  repeat (20) @(posedge clk[0]);
  host[0].poc_state(state, running);
  host[0].read_ok(RegErrorFlags, value);
  host[0].read_ok(RegEccStatus, header[0]);
  if (!header[0][0]) fail_now("READY came after the initialization, so its refusal was not tested");
  if (state != PocConfig || !value[1])
    error($sformatf("READY during the initialization: POC state %0d, ERROR_FLAGS %08h, expected CONFIG and bit 1",
                    state, value));
  host[0].read_ok(RegIbfStatus, value);
  if (!value[0]) error($sformatf("IBF_STATUS %08h: the transfer ended during the initialization", value));

  // Time the end of the initialization with back-to-back reads
  host[0].delay_max = 0;
  last_busy = 0;
  first_idle = 0;
  forever begin
    host[0].read_ok(RegEccStatus, value);
    if (value[0]) last_busy = clk_count[0];
    else begin
      first_idle = clk_count[0];
      break;
    end
    if (clk_count[0] > release_clk + 3 * EccInitClocks) break;
  end
  host[0].delay_max = 3;
  $display("%t ecc_init: ECC_STATUS last busy %0d clocks and first idle %0d clocks after the release",
           $realtime, last_busy - release_clk, first_idle - release_clk);

  // The internal release follows the pin by a few clocks, and a read answers a few clocks later
  if (first_idle == 0 || first_idle < release_clk + EccInitClocks ||
      first_idle > release_clk + EccInitClocks + 24)
    error($sformatf("ECC_STATUS fell %0d clocks after the second release, expected 2048 to 2072",
                    first_idle - release_clk));

  // The transfer completes, READY is taken
  host[0].wait_not_busy(RegIbfStatus, 200, ok);
  if (!ok) error("the input transfer did not complete after the initialization");
  void'(ecc[0].input_transfer(b, words, 1'b1, 1'b1));
  host[0].read_ok(RegIrqStatus, value);
  if (!value[6]) error($sformatf("IRQ_STATUS %08h after the transfer, expected bit 6", value));
  host[0].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
  host[0].poc_command(CmdReady);
  host[0].poc_state(state, running);
  host[0].read_ok(RegErrorFlags, value);
  if (state != PocReady || value[1])
    error($sformatf("READY after the initialization: POC state %0d, ERROR_FLAGS %08h", state, value));
  ecc_read(0, 3, 1'b1, 1'b1, header, data);
  foreach (words[i])
    if (i >= data.size() || data[i] !== words[i])
      error($sformatf("buffer 3 data word %0d reads %08h, written %08h during the initialization", i,
                      i < data.size() ? data[i] : 32'hx, words[i]));
  ecc_check_regs(0, "after the initialization");
  ecc_finish();
endtask

// Traffic tests: two nodes, six static slots and a dynamic segment. Node 0 sends in slots 3 and
// 5 (channel A only) and in dynamic slots 7 and 9, node 1 in slots 4 and 6 and in dynamic slots 8
// and 10. Every buffer matches the even cycles only, so the odd cycle between two checked cycles
// is free for the host.

task automatic ecc_setup_cluster(bit fifo = 1'b0, bit key_buffer = 1'b0);
  if (nodes != 2) fail_now("the message RAM traffic tests need +nodes=2");
  for (int n = 0; n < nodes; n++) begin
    node_cfg_t c;
    c = make_cfg(n, 8, 6, 4);
    c.action_point = 4;
    c.slot_len = 2 * c.action_point + frame_mt(8, 1'b1, c.tss_len, rate) + 4;
    c.minislots = 40;
    c.minislot_len = 8;
    c.minislot_ap = 4;
    c.cycle_len = c.static_slots * c.slot_len + c.minislots * c.minislot_len + c.symbol_window +
        c.nit_len;
    c.rate_limit = c.cycle_len * ut_per_mt(rate) * 4 / 1000 + 8;
    c.listen_timeout = c.cycle_len * 11 / 10;
    c.noise_timeout = c.cycle_len * 2;
    if (fifo && n == 1) begin
      c.fifo_value = 9;
      c.fifo_mask = 'h7ff;
      c.fifo_channels = 3;
    end
    node_cfg[n] = c;
    model.add_node(c);
  end
  dyn_nodes = 2;
  dyn = new(dyn_timing_of(node_cfg[0]), 2);

  // Node 0
  model.add_buffer(0, make_buffer(0, 1'b1, 3, 0, 1, 1'b1, 1'b1, 8));
  model.add_buffer(0, make_buffer(1, 1'b1, 5, 0, 1, 1'b1, 1'b0, 8));
  model.add_buffer(0, make_buffer(2, 1'b0, 4, 0, 1, 1'b1, 1'b1, 8));
  model.add_buffer(0, make_buffer(3, 1'b0, 6, 0, 1, 1'b1, 1'b1, 8));
  dyn_add_tx(0, 4, 7, 4, 1'b1, 1'b1, 1, 0);
  dyn_add_tx(0, 5, 9, 4, 1'b1, 1'b1, 1, 0);
  model.add_buffer(0, make_buffer(6, 1'b0, 8, 0, 1, 1'b1, 1'b1, 4));
  model.add_buffer(0, make_buffer(7, 1'b0, 10, 0, 1, 1'b1, 1'b1, 4));
  if (key_buffer) model.add_buffer(0, make_buffer(8, 1'b1, 1, 0, 1, 1'b1, 1'b1, 8));

  // Node 1, whose buffer 8 points at word 1024, so that pointer bits 6 and 7 flipped point it
  // at buffer 11
  model.add_buffer(1, make_buffer(8, 1'b0, 3, 0, 1, 1'b1, 1'b1, 8));
  model.add_buffer(1, make_buffer(9, 1'b0, 5, 0, 1, 1'b1, 1'b1, 8));
  model.add_buffer(1, make_buffer(10, 1'b1, 4, 0, 1, 1'b1, 1'b1, 8));
  model.add_buffer(1, make_buffer(11, 1'b1, 6, 0, 1, 1'b1, 1'b1, 6));
  dyn_add_tx(1, 12, 8, 4, 1'b1, 1'b1, 1, 0);
  dyn_add_tx(1, 13, 10, 4, 1'b1, 1'b1, 1, 0);
  model.add_buffer(1, make_buffer(14, 1'b0, 7, 0, 1, 1'b1, 1'b1, 4));
  if (!fifo) begin
    model.add_buffer(1, make_buffer(15, 1'b0, 9, 0, 1, 1'b1, 1'b1, 4));
  end else begin
    // Dynamic slot 9 goes to the FIFO of buffers 17 and 18, which buffer 16 joins later
    for (int number = 16; number < 19; number++) begin
      buffer_t b;
      b = make_buffer(number, 1'b0, 2000, 0, 0, 1'b1, 1'b1, 4);
      b.fifo = number > 16;
      model.add_buffer(1, b);
    end
  end
  dyn_report_setup();
endtask

// Wait for the start of a cycle of the given parity, seen early in its static segment
task automatic ecc_wait_cycle(bit odd, output int cycle);
  int first;
  int macrotick;
  int segment;
  realtime start;
  start = $realtime;
  host[0].cycle_position(first, macrotick, segment);
  forever begin
    #(1000.0);
    host[0].cycle_position(cycle, macrotick, segment);
    if (cycle != first) begin
      if (cycle % 2 == int'(odd) && segment == 0 && macrotick < node_cfg[0].slot_len) return;
      first = cycle;
    end
    if ($realtime - start > 4.0 * real'(cycle_ns(0)))
      fail_now($sformatf("no %s cycle start within 4 cycles", odd ? "odd" : "even"));
  end
endtask

// Start the cluster, mirror the loaded buffers into the message RAM models and read every
// receive buffer once
task automatic ecc_start_cluster();
  int cycle;
  watchdog_cycles = longint'(60) * longint'(node_cfg[0].cycle_len) * 80;
  start_cluster(1'b0, 1'b0);
  ecc_new_models();
  for (int n = 0; n < nodes; n++) begin
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      byte unsigned payload[$];
      logic [31:0] words[$];
      b = model.buffers[n][i];
      latest_payload(n, b.number, payload);
      pack_words(payload, words);
      void'(ecc[n].input_transfer(b, words, 1'b1, b.transmit));

      // Receive buffers take frames during the startup, which the model does not follow
      if (!b.transmit) begin
        for (int k = 0; k < (b.length + 1) / 2; k++) ecc[n].write(b.data_ptr + k, 32'h0, 1'b0);
        ecc[n].write(4 * b.number + 2, 32'h0, 1'b0);
        ecc[n].write(4 * b.number + 3, 32'h0, 1'b0);
      end
    end
  end
  wait_all_normal(40);
  check_drivers = 1'b1;
  ecc_wait_cycle(1'b1, cycle);
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] flags;
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      logic [31:0] header[4];
      logic [31:0] data[$];
      b = model.buffers[n][i];
      if (!b.transmit && !b.fifo) ecc_read(n, b.number, 1'b1, 1'b1, header, data);
    end
    ecc_fifo_drain(n);
    host[n].write_ok(DynStatusReg, 32'h0000_0303);
    host[n].write_ok(RegErrorFlags, 32'hFFFF_FFFF);
    ecc_check_regs(n, "after the startup");
    ecc_clear_regs(n);
  end
  $display("%t message RAM traffic test: cluster running, cycle %0d", $realtime, cycle);
endtask

// FIFO members of a node as the slot model holds them
function automatic void ecc_fifo_members(int n, output int members[$]);
  members = {};
  foreach (model.buffers[n][i])
    if (model.buffers[n][i].fifo && model.buffers[n][i].enable && !model.buffers[n][i].transmit)
      members.push_back(model.buffers[n][i].number);
  members.sort();
endfunction

// Pop the frames stored during the startup, whose words are clean, and start the FIFO model
// behind the last of them
task automatic ecc_fifo_drain(int n);
  int members[$];
  int last;
  logic [31:0] value;
  bit ok;
  ecc_fifo_members(n, members);
  if (members.size() == 0) return;
  last = -1;
  for (int k = 0; k < 2 * members.size() + 1; k++) begin
    host[n].write_ok(RegObfCmd, 32'h1 << 10);
    host[n].wait_not_busy(RegObfStatus, 200, ok);
    host[n].read_ok(RegObfStatus, value);
    if (value[15]) break;
    last = int'(value[14:8]);
  end
  if (!value[15]) fail_now($sformatf("node %0d: FIFO not empty after %0d pops", n, 2 * members.size() + 1));
  host[n].write_ok(RegFifoStatus, 32'h100);
  ecc[n].fifo_clear_overflow();
  ecc[n].fifo_reset(members);
  foreach (members[i]) if (members[i] == last) ecc[n].fifo_last = i;
  $display("%t node %0d: FIFO drained, last frame in buffer %0d", $realtime, n, last);
endtask

// Expected FIFO frame of each member that holds one, by node and buffer. The model gives the
// order of the pops.
typedef struct {
  int slot;
  int cycle;
  int sender;
  byte unsigned payload[$];
} ecc_fifo_frame_t;
ecc_fifo_frame_t ecc_fifo_held[MaxNodes][int];

// Pop every frame the model holds, then find the FIFO empty
task automatic ecc_fifo_check(int n);
  logic [31:0] value;
  bit ok;
  if (ecc[n].fifo_members.size() == 0) return;
  host[n].read_ok(RegFifoStatus, value);
  if (value !== ecc[n].fifo_status_word())
    error($sformatf("node %0d: FIFO_STATUS %08h, expected %08h", n, value,
                    ecc[n].fifo_status_word()));
  forever begin
    logic [31:0] want_header[4];
    logic [31:0] want_data[$];
    logic [31:0] words[$];
    bit header_known[4];
    bit data_known[$];
    bit want_error;
    int number;
    ecc_fifo_frame_t f;
    rx_header_t h;
    host[n].write_ok(RegObfCmd, 32'h1 << 10);
    host[n].wait_not_busy(RegObfStatus, 200, ok);
    number = ecc[n].fifo_pop(want_error, want_header, want_data, header_known, data_known);
    host[n].read_ok(RegObfStatus, value);
    if (number < 0) begin
      if (!value[15]) error($sformatf("node %0d: OBF_STATUS %08h after a pop of the empty FIFO", n, value));
      break;
    end
    if (value[15] || int'(value[14:8]) != number || value[16] !== want_error)
      error($sformatf("node %0d: OBF_STATUS %08h after a FIFO pop, expected buffer %0d, ecc_error %0d",
                      n, value, number, want_error));
    if (!ecc_fifo_held[n].exists(number)) begin
      error($sformatf("node %0d: the FIFO model pops buffer %0d, which holds no expected frame", n,
                      number));
      continue;
    end
    f = ecc_fifo_held[n][number];
    ecc_fifo_held[n].delete(number);
    host[n].read_ok(RegObfHdr, value);
    h = decode_rx_header(value);
    if (h.slot_id != f.slot || h.cycle != f.cycle || h.node_id != node_cfg[f.sender].node_id ||
        h.length != f.payload.size() / 2)
      error($sformatf("node %0d: FIFO buffer %0d header %08h, expected slot %0d cycle %0d node %0d",
                      n, number, value, f.slot, f.cycle, node_cfg[f.sender].node_id));
    pack_words(f.payload, words);
    foreach (words[i]) begin
      host[n].read_ok(RegObfData + 16'(4 * i), value);
      if (value !== words[i])
        error($sformatf("node %0d: FIFO buffer %0d data word %0d %08h, sent %08h", n, number, i,
                        value, words[i]));
    end
    $display("%t node %0d: FIFO pop from buffer %0d, slot %0d cycle %0d", $realtime, n, number,
             f.slot, f.cycle);
  end
endtask

// Give every transmit buffer of both nodes new content with its pending bit, except those named
task automatic ecc_write_all(bit skip[MaxNodes][int]);
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          begin
            foreach (model.buffers[node][i]) begin
              buffer_t b;
              b = model.buffers[node][i];
              if (!b.transmit || skip[node].exists(b.number)) continue;
              ecc_write_tx(node, b.number, 1'b0);
            end
          end
        join_none
      end
      wait fork;
    end
  join
endtask

// A delivered frame that no receive buffer takes goes to the FIFO through the filter
task automatic ecc_fifo_store(int m, int slot, int cycle, int sender, byte unsigned payload[$]);
  ecc_fifo_frame_t f;
  int number;
  if (ecc[m].fifo_members.size() == 0) return;
  if ((slot & node_cfg[m].fifo_mask) != (node_cfg[m].fifo_value & node_cfg[m].fifo_mask)) return;
  number = ecc[m].fifo_commit(payload);
  if (number == -1) fail_now($sformatf("node %0d: the FIFO would be full", m));

  // Drop the frame behind two bad buffers, without the overflow flag
  if (number < 0) return;
  f.slot = slot;
  f.cycle = cycle;
  f.sender = sender;
  f.payload = payload;
  ecc_fifo_held[m][number] = f;
endtask

// Predict a cycle in slot order: the header read and payload fetch of every transmission, the
// commit of every receive buffer, the frames on the wire and the vectors sent in the next cycle
task automatic ecc_predict(int cycle);
  dyn_disturb_t disturb;
  dyn_frame_t frames[$];
  dyn_deferred_t deferred[$];
  dyn_slot_rec_t slot_recs[$];
  ecc_wire.delete();

  // Static slots
  for (int slot = 1; slot <= node_cfg[0].static_slots; slot++) begin
    for (int n = 0; n < nodes; n++) begin
      buffer_t b;
      int number;
      ecc_tx_e outcome[2];
      logic [31:0] words[$];
      byte unsigned payload[$];
      number = model.tx_buffer(n, slot, cycle, 0);
      if (number < 0) number = model.tx_buffer(n, slot, cycle, 1);
      if (number < 0) continue;
      void'(model.find_buffer(n, number, b));
      words = {};
      for (int i = 0; i < (b.length + 1) / 2; i++) begin
        logic [31:0] value;
        void'(ecc[n].peek(b.data_ptr + i, value));
        words.push_back(value);
      end
      ecc[n].transmit(number, b.channel_a, b.channel_b,
                      ecc_pending[n].exists(number) && ecc_pending[n][number], outcome);
      model.set_tx_outcome(n, slot, cycle, outcome);
      if (outcome[0] != TxSilent || outcome[1] != TxSilent) ecc_pending[n][number] = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        ecc_wire_t w;
        if (!(ch == 0 ? b.channel_a : b.channel_b)) continue;
        w.sender = n;
        w.slot = slot;
        w.ch = ch;
        w.outcome = outcome[ch];
        w.words = words;
        ecc_wire.push_back(w);
      end

      // Commit at every other node
      latest_payload(n, number, payload);
      for (int m = 0; m < nodes; m++) begin
        int rx;
        frame_plan_t p[2];
        bit deliver;
        if (m == n) continue;
        p[0] = model.plan(n, slot, cycle, 0);
        p[1] = model.plan(n, slot, cycle, 1);
        deliver = (p[0].sent && !p[0].poisoned) || (p[1].sent && !p[1].poisoned);
        rx = model.rx_buffer(m, slot, cycle, (p[0].sent && !p[0].poisoned) ? 0 : 1);
        if (rx < 0) rx = model.rx_buffer(m, slot, cycle, 0);
        if (rx >= 0) void'(ecc[m].commit(rx, payload, deliver));
        else if (deliver) ecc_fifo_store(m, slot, cycle, n, payload);
      end
    end
  end

  // Dynamic slots: poisoned frames keep their place, so the prediction stays as without errors
  disturb = quiet();
  foreach (dyn.buffers[i]) begin
    dyn_buffer_t d;
    ecc_tx_e outcome[2];
    logic [31:0] words[$];
    buffer_t b;
    d = dyn.buffers[i];
    if (!dyn.is_pending(d.node, d.number)) continue;
    void'(model.find_buffer(d.node, d.number, b));
    words = {};
    for (int k = 0; k < (b.length + 1) / 2; k++) begin
      logic [31:0] value;
      void'(ecc[d.node].peek(b.data_ptr + k, value));
      words.push_back(value);
    end
    ecc[d.node].transmit(d.number, d.channel_a, d.channel_b, 1'b1, outcome);
    for (int ch = 0; ch < 2; ch++) begin
      ecc_wire_t w;
      if (!(ch == 0 ? d.channel_a : d.channel_b)) continue;
      if (outcome[ch] == TxSilent) fail_now("a dynamic buffer with a bad word 1 is not predicted here");
      if (outcome[ch] == TxPoisoned) disturb.poisoned_slot[ch] = d.slot_id;
      w.sender = d.node;
      w.slot = d.slot_id;
      w.ch = ch;
      w.outcome = outcome[ch];
      w.words = words;
      ecc_wire.push_back(w);
    end
  end
  dyn.predict(cycle, disturb, frames, deferred, slot_recs);
  if (deferred.size() > 0) fail_now("a dynamic frame was deferred, the segment is too short");
  ecc_dyn_cycle.cycle = cycle;
  ecc_dyn_cycle.start_ns = $realtime;
  ecc_dyn_cycle.frames = {};
  ecc_dyn_cycle.deferred = deferred;
  ecc_dyn_cycle.slots = slot_recs;
  ecc_dyn_cycle.disturb = disturb;
  ecc_dyn_cycle.checked = 1'b1;
  foreach (frames[k]) begin
    dyn_expect_t e;
    e.frame = frames[k];
    latest_payload(frames[k].sender, frames[k].buffer, e.payload);
    ecc_dyn_cycle.frames.push_back(e);
    if (frames[k].ch != 0) continue;
    for (int m = 0; m < nodes; m++) begin
      bit taken;
      if (m == frames[k].sender) continue;
      taken = 1'b0;
      foreach (model.buffers[m][j]) begin
        buffer_t b;
        b = model.buffers[m][j];
        if (b.transmit || b.fifo || b.slot_id != frames[k].slot_id) continue;
        void'(ecc[m].commit(b.number, e.payload, !frames[k].poisoned));
        taken = 1'b1;
      end
      if (!taken && !frames[k].poisoned)
        ecc_fifo_store(m, frames[k].slot_id, cycle, frames[k].sender, e.payload);
    end
  end
  dyn.mark_sent(frames);

  // The vector that each node sends in the next cycle
  ecc_vector_want[(cycle + 1) % 64] = model.reception_set(cycle);
  ecc_vector_want[(cycle + 2) % 64] = model.reception_set((cycle + 1) % 64);
endtask

// Poll a node's SLOT_STATUS through a cycle and keep the last result of every slot
task automatic ecc_poll_slots(int n, int cycle);
  ecc_slot_seen[n].delete();
  while (!ecc_poll_stop) begin
    logic [31:0] value;
    host[n].read_ok(RegSlotStatus, value);
    if (int'(value[30:25]) == cycle) ecc_slot_seen[n][int'(value[10:0])] = value;

    // Leave the port free for a clock, or a waiting read of the same host never gets it
    host[n].clocks(2);
  end
endtask

// Check the frames of a cycle on the wire: a clean frame carries the words, a poisoned one the
// words as read with its CRC-32C inverted, and a silent buffer sends nothing
function automatic void ecc_check_wire(int cycle, realtime from_ns);
  foreach (ecc_wire[i]) begin
    ecc_wire_t w;
    bit found;
    w = ecc_wire[i];
    found = 1'b0;
    foreach (wire_frames[w.ch][k]) begin
      wire_frame_t f;
      logic [31:0] crc;
      logic [31:0] sent;
      logic [31:0] payload[$];
      byte unsigned bytes[$];
      int first;
      bit whole;
      string where;
      f = wire_frames[w.ch][k];
      if (f.start_ns < from_ns || f.is_symbol || f.bytes.size() < 7 || !f.header_crc_ok) continue;
      if (int'(f.header[35:25]) != w.slot || int'(f.header[24:19]) != cycle) continue;
      if (int'(f.header[11:6]) != node_cfg[w.sender].node_id) continue;
      found = 1'b1;
      where = $sformatf("channel %s slot %0d cycle %0d", w.ch ? "B" : "A", w.slot, cycle);
      if (w.outcome == TxSilent) begin
        error($sformatf("%s: node %0d sent a frame from a buffer with an uncorrectable word 1",
                        where, w.sender));
        continue;
      end
      // A dynamic frame holds its closing 0 to a minislot action point, which the monitor
      // does not take as a frame end, so its length is checked by its bytes instead
      whole = w.slot > node_cfg[0].static_slots ?
          f.bytes.size() == frame_bytes(int'(f.header[18:12]), f.header[36]) :
          f.complete && f.coding_ok;
      if (!whole || f.frame_crc_ok == (w.outcome == TxPoisoned)) begin
        error($sformatf("%s: frame complete %0d coding %0d with %0d bytes, frame CRC %0d, expected a %s frame",
                        where, f.complete, f.coding_ok, f.bytes.size(), f.frame_crc_ok,
                        w.outcome == TxPoisoned ? "whole poisoned" : "good"));
        continue;
      end
      crc = 32'hFFFFFFFF;
      for (int j = 0; j < f.bytes.size() - 4; j++) crc = crc32c_update(crc, f.bytes[j]);
      sent = {f.bytes[$], f.bytes[$-1], f.bytes[$-2], f.bytes[$-3]};
      if (w.outcome == TxPoisoned && sent !== crc) begin
        error($sformatf("%s: frame CRC %08h, expected the inverse of %08h", where, sent, ~crc));
        continue;
      end
      first = 7 + (f.header[36] ? 8 : 0);
      for (int j = first; j < f.bytes.size() - 4; j++) bytes.push_back(f.bytes[j]);
      pack_words(bytes, payload);
      foreach (w.words[j]) begin
        if (j >= payload.size() || payload[j] !== w.words[j]) begin
          error($sformatf("%s: payload word %0d is %08h on the wire, expected %08h", where, j,
                          j < payload.size() ? payload[j] : 32'hx, w.words[j]));
          break;
        end
      end
      if (w.outcome == TxPoisoned) ecc_frames_poisoned++;
    end
    if (!found && w.outcome != TxSilent)
      error($sformatf("channel %s slot %0d cycle %0d: no frame of node %0d on the wire",
                      w.ch ? "B" : "A", w.slot, cycle, w.sender));
    if (!found && w.outcome == TxSilent) ecc_slots_silent++;
  end
endfunction

// Membership vectors in the static frames of a cycle against the reception sets of the model
function automatic void ecc_check_vectors(int cycle, realtime from_ns);
  if (!ecc_vector_want.exists(cycle)) return;
  for (int ch = 0; ch < 2; ch++) begin
    foreach (wire_frames[ch][k]) begin
      wire_frame_t f;
      logic [63:0] vector;
      f = wire_frames[ch][k];
      if (f.start_ns < from_ns || f.is_symbol || f.bytes.size() < 15 || !f.header_crc_ok) continue;
      if (int'(f.header[24:19]) != cycle || !f.header[36]) continue;
      if (int'(f.header[35:25]) > node_cfg[0].static_slots) continue;
      for (int j = 0; j < 8; j++) vector[63-8*j-:8] = f.bytes[7+j];
      ecc_vectors_checked++;
      if (vector !== ecc_vector_want[cycle])
        error($sformatf("channel %s slot %0d cycle %0d: vector %016h, expected %016h",
                        ch ? "B" : "A", f.header[35:25], cycle, vector, ecc_vector_want[cycle]));
    end
  end
endfunction

// Read one static receive buffer and check it against the slot model, or, when its word 1 is
// uncorrectable, read its header words alone
task automatic ecc_read_rx(int n, buffer_t b, int cycle);
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] word1;
  wire_view_t seen[2];

  // Such a buffer was configured in the odd cycle before, so its commit left new-data clear
  if (ecc[n].peek(4 * b.number + 1, word1) == EccUncorrectable) begin
    ecc_read(n, b.number, 1'b1, 1'b0, header, data);
    if (header[3][31] || header[2] !== 32'h0)
      error($sformatf("node %0d buffer %0d: header %08h and status %08h after a dropped commit",
                      n, b.number, header[2], header[3]));
    return;
  end
  ecc_read(n, b.number, 1'b1, 1'b1, header, data);
  for (int ch = 0; ch < 2; ch++)
    seen[ch] = wire_view(ch, b.slot_id, cycle, $realtime, 2.0 * real'(cycle_ns(n)));
  model.check_receive(n, b.number, cycle, header, data, seen, lookahead_ns(n, b.slot_id));
endtask

// Check a predicted cycle in the odd cycle after it
task automatic ecc_check_cycle(int cycle, realtime cycle_start);
  // Own slot status of every sender
  for (int n = 0; n < nodes; n++) begin
    for (int slot = 1; slot <= node_cfg[0].static_slots + 4; slot++) begin
      frame_plan_t p[2];
      slot_status_t s;
      int slot_id;
      if (model.tx_buffer(n, slot, cycle, 0) < 0 && model.tx_buffer(n, slot, cycle, 1) < 0) continue;
      if (!ecc_slot_seen[n].exists(slot)) begin
        error($sformatf("node %0d: SLOT_STATUS never showed slot %0d of cycle %0d", n, slot, cycle));
        continue;
      end
      s = decode_slot_status_reg(ecc_slot_seen[n][slot], slot_id);
      for (int ch = 0; ch < 2; ch++) begin
        chan_status_t want;
        p[ch] = model.plan(n, slot, cycle, ch);
        if (slot > node_cfg[0].static_slots) begin
          p[ch].sent = model.tx_buffer(n, slot, cycle, ch) >= 0;
          p[ch].poisoned = 1'b0;
          foreach (ecc_wire[i])
          if (ecc_wire[i].slot == slot && ecc_wire[i].ch == ch)
            p[ch].poisoned = ecc_wire[i].outcome == TxPoisoned;
        end
        want = model.planned_status(p[ch]);
        ecc_status_checked++;
        if (s.chan[ch] != want)
          error($sformatf("node %0d: own status of slot %0d cycle %0d on channel %s is %s, expected %s",
                          n, slot, cycle, ch ? "B" : "A", chan_status_str(s.chan[ch]),
                          chan_status_str(want)));
      end
    end
  end

  // Deliveries at every receiver
  for (int n = 0; n < nodes; n++) begin
    foreach (model.buffers[n][i]) begin
      buffer_t b;
      b = model.buffers[n][i];
      if (b.transmit || b.fifo || b.slot_id > node_cfg[0].static_slots || !class_matches(b, cycle))
        continue;
      ecc_read_rx(n, b, cycle);
    end
    dyn_host_reads(n, ecc_dyn_cycle);
    ecc_fifo_check(n);
  end

  // Wire, vectors, flags and registers
  ecc_check_wire(cycle, cycle_start - 1000.0);
  ecc_check_vectors(cycle, cycle_start - 1000.0);
  ecc_check_vectors((cycle + 63) % 64, cycle_start - real'(cycle_ns(0)) - 1000.0);
  for (int n = 0; n < nodes; n++) begin
    logic [31:0] flags;
    host[n].read_ok(RegErrorFlags, flags);
    if (flags[9:6] != 0)
      error($sformatf("node %0d: ERROR_FLAGS %08h after cycle %0d, lock late, underrun or overrun",
                      n, flags, cycle));
    host[n].write_ok(RegErrorFlags, flags);
    ecc_check_regs(n, $sformatf("after cycle %0d", cycle));
    ecc_clear_regs(n);
  end
  ecc_cycles_checked++;
  $display("%t cycle %0d checked: %0d poisoned frames and %0d silent slots so far, %0d errors",
           $realtime, cycle, ecc_frames_poisoned, ecc_slots_silent, errors + model.errors);
  $fflush;
endtask

// Run the even cycle after the current odd one and check it. Returns in the odd cycle after it.
task automatic ecc_run_cycle(string label);
  int cycle;
  int odd;
  int macrotick;
  int segment;
  realtime start;
  $display("%t %s", $realtime, label);
  $fflush;
  host[0].cycle_position(odd, macrotick, segment);
  ecc_predict((odd + 1) % 64);
  ecc_wait_cycle(1'b0, cycle);
  if (cycle != (odd + 1) % 64)
    fail_now($sformatf("the host work of cycle %0d ran into cycle %0d", odd, cycle));
  start = $realtime - real'(node_cfg[0].slot_len + 2) * 1000.0;

  // Poll both nodes through the cycle, in a process of their own
  ecc_poll_stop = 1'b0;
  fork
    begin
      for (int n = 0; n < nodes; n++) begin
        fork
          automatic int node = n;
          ecc_poll_slots(node, cycle);
        join_none
      end
      ecc_wait_cycle(1'b1, odd);
      ecc_poll_stop = 1'b1;
      wait fork;
    end
  join
  ecc_check_cycle(cycle, start);
endtask

task automatic ecc_traffic_end(int min_cycles);
  stop_services();
  $display("message RAM traffic: %0d cycles checked, %0d poisoned frames, %0d silent slots, %0d own statuses, %0d vectors, model %0d frames (%0d poisoned receptions)",
           ecc_cycles_checked, ecc_frames_poisoned, ecc_slots_silent, ecc_status_checked,
           ecc_vectors_checked, model.frames_checked, model.poisoned_checked);
  if (ecc_cycles_checked < min_cycles) error($sformatf("only %0d cycles checked", ecc_cycles_checked));
  ecc_finish();
endtask

// A single flip in a transmit payload word: the receiver gets the exact bytes, and the word is
// written back, so a later read counts nothing
task automatic test_ecc_tx_single();
  bit skip[MaxNodes][int];
  logic [31:0] header[4];
  logic [31:0] data[$];
  buffer_t b;
  ecc_setup_cluster();
  ecc_start_cluster();
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_single: clean cycle");

  // Buffer 1 sends on channel A alone, so exactly one read finds the error
  void'(model.find_buffer(0, 1, b));
  ecc_inject(0, b.data_ptr + 2, 9, 0, 1'b0);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_single: single flip in data bit 9 of buffer 1 word 2");
  ecc_read(0, 1, 1'b1, 1'b1, header, data);
  ecc_check_regs(0, "after reading buffer 1 back");

  // A check bit flip in a buffer sent on both channels
  void'(model.find_buffer(0, 0, b));
  ecc_inject(0, b.data_ptr + 3, 34, 0, 1'b0);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_single: single flip in check bit c2 of buffer 0 word 3");
  ecc_read(0, 0, 1'b1, 1'b1, header, data);
  ecc_check_regs(0, "after reading buffer 0 back");
  if (ecc[0].reads[EccFetch][EccCorrected] < 2) error("fewer corrected fetches than planted");
  ecc_traffic_end(3);
endtask

// A double flip in a payload word of a static slot, then of a dynamic slot: every receiver
// rejects the frame, the later dynamic slots are delivered, and only the uncorrectable flag rises
task automatic test_ecc_tx_double();
  bit skip[MaxNodes][int];
  bit none[MaxNodes][int];
  buffer_t b;
  ecc_setup_cluster(1'b0, 1'b1);
  ecc_start_cluster();
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_double: clean cycle");

  void'(model.find_buffer(0, 0, b));
  ecc_inject(0, b.data_ptr + 1, 4, 20, 1'b1);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_double: data bits 4 and 20 of buffer 0 word 1, static slot 3");

  void'(model.find_buffer(0, 4, b));
  ecc_inject(0, b.data_ptr, 1, 36, 1'b1);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_double: data bit 1 and check bit c4 of buffer 4 word 0, dynamic slot 7");

  // Both at once, and then a clean cycle after the rewrites
  void'(model.find_buffer(0, 0, b));
  ecc_inject(0, b.data_ptr + 3, 31, 30, 1'b1);
  ecc_write_tx(0, 0, 1'b0);
  void'(model.find_buffer(0, 5, b));
  ecc_inject(0, b.data_ptr + 1, 0, 8, 1'b1);
  skip[0][0] = 1'b1;
  ecc_write_all(skip);
  skip[0].delete();
  ecc_run_cycle("ecc_tx_double: static slot 3 and dynamic slot 9 in one cycle");
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_double: clean cycle after the rewrites");

  // Every static frame of node 0 poisoned, its sync frame in key slot 1 included: no node
  // receives node 0 in that cycle, so the vectors of the next cycle leave it out
  skip[0].delete();
  for (int number = 0; number < 9; number++) begin
    if (!model.find_buffer(0, number, b) || !b.transmit || b.slot_id > node_cfg[0].static_slots)
      continue;
    ecc_inject(0, b.data_ptr + number % 4, (3 * number) % 32, 32 + number % 7, 1'b1);
    ecc_write_tx(0, number, 1'b0);
    skip[0][number] = 1'b1;
  end
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_double: every static frame of node 0, slots 1, 3 and 5");
  ecc_write_all(none);
  ecc_run_cycle("ecc_tx_double: clean cycle after the rewrites");
  ecc_write_all(none);
  ecc_run_cycle("ecc_tx_double: clean cycle");
  if (ecc_frames_poisoned < 11) error($sformatf("only %0d poisoned frames seen", ecc_frames_poisoned));
  if (ecc_vectors_checked == 0) error("no membership vector was checked");
  ecc_traffic_end(8);
endtask

// A flip in word 1 of a transmit buffer: corrected, the frame goes out whole. Two flips: the slot
// stays silent until a configuration write repairs the buffer, a data write alone does not (SE-1)
task automatic test_ecc_tx_header();
  bit skip[MaxNodes][int];
  bit none[MaxNodes][int];
  logic [31:0] header[4];
  logic [31:0] data[$];
  ecc_setup_cluster();
  ecc_start_cluster();
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_header: clean cycle");

  ecc_inject(0, 1, 3, 0, 1'b0);
  ecc_write_tx(0, 0, 1'b1);
  skip[0][0] = 1'b1;
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_header: length bit 3 of buffer 0 word 1");

  // Pointer bits 6 and 7, which would point the fetch at buffer 3
  ecc_inject(0, 1, 16, 17, 1'b1);
  ecc_write_tx(0, 0, 1'b1);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_tx_header: pointer bits 6 and 7 of buffer 0 word 1");

  // A data write reads word 1 first and writes nothing
  ecc_write_all(none);
  ecc_run_cycle("ecc_tx_header: after a data write to buffer 0");

  // A configuration write stores word 1 from the command
  ecc_write_tx(0, 0, 1'b1);
  ecc_write_all(skip);
  ecc_read(0, 0, 1'b1, 1'b1, header, data);
  ecc_run_cycle("ecc_tx_header: after the configuration write to buffer 0");
  ecc_write_all(none);
  ecc_run_cycle("ecc_tx_header: clean cycle");
  if (ecc_slots_silent < 4) error($sformatf("only %0d silent slot channels seen", ecc_slots_silent));
  ecc_traffic_end(6);
endtask

// A flip in word 1 of a receive buffer: corrected, the frame is delivered. Two flips: the frame
// is dropped and no other buffer changes. A configuration write repairs the buffer.
task automatic test_ecc_rx_header();
  bit skip[MaxNodes][int];
  logic [31:0] header[4];
  logic [31:0] data[$];
  logic [31:0] empty[$];
  buffer_t b;
  bit wrote;
  ecc_setup_cluster();
  ecc_start_cluster();
  ecc_write_all(skip);
  ecc_run_cycle("ecc_rx_header: clean cycle");

  void'(model.find_buffer(1, 8, b));
  ecc_inject(1, 4 * 8 + 1, 12, 0, 1'b0);
  ecc_write(1, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_rx_header: pointer bit 2 of buffer 8 word 1 at node 1");

  // Pointer bits 6 and 7, which would point the commit at buffer 11
  ecc_inject(1, 4 * 8 + 1, 16, 17, 1'b1);
  ecc_write(1, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_rx_header: pointer bits 6 and 7 of buffer 8 word 1 at node 1");

  // Every other buffer of node 1 reads as the model holds it
  foreach (model.buffers[1][i]) begin
    if (model.buffers[1][i].number == 8) continue;
    ecc_read(1, model.buffers[1][i].number, 1'b1, 1'b1, header, data);
  end
  ecc_check_regs(1, "after reading back node 1's buffers");

  // The configuration write repairs word 1
  ecc_write(1, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_rx_header: after the configuration write to buffer 8");
  if (ecc[1].reads[EccCommit][EccUncorrectable] != 1 || ecc[1].reads[EccCommit][EccCorrected] != 1)
    error("the commits did not meet the planted words as intended");
  ecc_traffic_end(4);
endtask

// A FIFO commit meets a buffer whose word 1 is uncorrectable: the frame goes to the next
// member, the pop never returns the bad buffer, and the commit tries it again each time the ring
// comes round to it, until a configuration write repairs it
task automatic test_ecc_fifo();
  bit skip[MaxNodes][int];
  buffer_t b;
  logic [31:0] empty[$];
  bit wrote;
  ecc_setup_cluster(1'b1);
  ecc_start_cluster();

  // Buffer 16 joins the FIFO with both pointer bits 6 and 7 of its word 1 flipped. The change of
  // members empties the FIFO, so the next frame goes to buffer 16 first.
  foreach (model.buffers[1][i]) if (model.buffers[1][i].number == 16) model.buffers[1][i].fifo = 1'b1;
  void'(model.find_buffer(1, 16, b));
  ecc_inject(1, 4 * 16 + 1, 16, 17, 1'b1);
  ecc_write(1, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_fifo: buffer 16 joins the FIFO with an uncorrectable word 1");
  ecc_write_all(skip);
  ecc_run_cycle("ecc_fifo: the FIFO goes on past buffer 16");
  ecc_write_all(skip);
  ecc_run_cycle("ecc_fifo: the ring comes round to buffer 16 again");

  // The same configuration written again repairs word 1 and leaves the members as they are
  ecc_write(1, b, empty, 1'b1, 1'b0, 1'b0, wrote);
  ecc_write_all(skip);
  ecc_run_cycle("ecc_fifo: after the configuration write to buffer 16");
  ecc_write_all(skip);
  ecc_run_cycle("ecc_fifo: buffer 16 takes its frame");
  if (ecc[1].fifo_skips != 2 || ecc[1].reads[EccCommit][EccUncorrectable] != 2)
    error($sformatf("%0d FIFO skips and %0d uncorrectable commits, 2 of each planned",
                    ecc[1].fifo_skips, ecc[1].reads[EccCommit][EccUncorrectable]));
  ecc_traffic_end(5);
endtask

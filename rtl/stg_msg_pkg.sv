// Message handler internal types

package stg_msg_pkg;

  import stg_pkg::*;

  // Message RAM clients in priority order
  localparam int unsigned NumRamClients = 4;
  localparam int unsigned RamFetch = 0;
  localparam int unsigned RamHeader = 1;
  localparam int unsigned RamHost = 2;
  localparam int unsigned RamCommit = 3;

  // Check bit equations of the Hsiao (39,32) code, bit j of row i set when data bit j enters
  // check bit i
  localparam logic [EccCheckW-1:0][31:0] EccRows = {
    32'hFA691888,
    32'hD5549644,
    32'hACB24D22,
    32'h638E2311,
    32'h1F81E0F0,
    32'h007FE00F,
    32'h00001FFF
  };

  // Data word count of a payload, up to 64
  localparam int unsigned WordCountW = 7;

  // Header words of a buffer
  localparam int unsigned HdrCfg = 0;
  localparam int unsigned HdrPtr = 1;
  localparam int unsigned HdrRx = 2;
  localparam int unsigned HdrStatus = 3;

  // One word access to the message RAM
  typedef struct packed {
    logic                   req;
    logic                   write;
    logic [MsgRamAddrW-1:0] addr;
    logic [31:0]            wdata;
  } stg_ram_req_t;

  // Decoded word of one message RAM read
  typedef struct packed {
    logic        corrected;
    logic        uncorrectable;
    logic [31:0] data;
  } stg_ram_rsp_t;

  // Message RAM read in flight between grant and decode
  typedef struct packed {
    logic                   valid;
    logic [MsgRamAddrW-1:0] addr;
  } stg_ram_read_t;

  // Flop copy of a buffer's configuration
  typedef struct packed {
    logic                   enable;
    logic                   transmit;
    logic                   channel_a;
    logic                   channel_b;
    logic                   fifo;
    logic                   continuous;
    logic                   irq_enable;
    logic                   shadow;
    logic [SlotW-1:0]       slot_id;
    logic [CycleW-1:0]      cycle_base;
    logic [2:0]             repetition;
    logic [MsgRamAddrW-1:0] pointer;
    logic [LengthW-1:0]     length;
  } stg_buf_entry_t;

  // Buffer named by a request or a strobe
  typedef struct packed {
    logic            valid;
    logic [BufW-1:0] buffer;
  } stg_buf_sel_t;

  // Table write at the end of a configuration transfer
  typedef struct packed {
    logic            valid;
    logic [BufW-1:0] buffer;
    stg_buf_entry_t  entry;
  } stg_table_wr_t;

  // Data range check of a new configuration
  typedef struct packed {
    logic                   valid;
    logic [BufW-1:0]        buffer;
    logic                   write_cfg;
    logic                   write_data;
    logic                   enable;
    logic [MsgRamAddrW-1:0] pointer;
    logic [LengthW-1:0]     length;
  } stg_range_req_t;

  // Input transfer command, taken from the half that just became the shadow
  typedef struct packed {
    logic            valid;
    logic [BufW-1:0] buffer;
    logic            write_cfg;
    logic            write_data;
    logic            set_pending;
    logic            half;
    stg_buf_cfg_t    cfg;
    stg_buf_ptr_t    ptr;
  } stg_ibf_cmd_t;

  // Output transfer command
  typedef struct packed {
    logic            valid;
    logic [BufW-1:0] buffer;
    logic            read_header;
    logic            read_data;
    logic            pop;
    logic            half;
  } stg_obf_cmd_t;

  // Output transfer completion
  typedef struct packed {
    logic            valid;
    logic            fifo_empty;
    logic [BufW-1:0] buffer;
  } stg_obf_done_t;

  // Header word written into the output shadow half
  typedef struct packed {
    logic        valid;
    logic [1:0]  index;
    logic [31:0] data;
  } stg_obf_hdr_wr_t;

  // Data words of a payload length in 16-bit words
  function automatic logic [WordCountW-1:0] data_words(input logic [LengthW-1:0] length);
    return WordCountW'(({1'b0, length} + 8'd1) >> 1);
  endfunction

  // Message RAM address of a header word
  function automatic logic [MsgRamAddrW-1:0] header_addr(input logic [BufW-1:0] buffer,
                                                         input logic [1:0] word);
    return {2'b00, buffer, word};
  endfunction

  // Build a table entry from header words 0 and 1, reserved bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stg_buf_entry_t make_entry(input stg_buf_cfg_t cfg, input stg_buf_ptr_t ptr);
    stg_buf_entry_t entry;
    entry.enable     = cfg.enable;
    entry.transmit   = cfg.transmit;
    entry.channel_a  = cfg.channel_a;
    entry.channel_b  = cfg.channel_b;
    entry.fifo       = cfg.fifo;
    entry.continuous = cfg.continuous;
    entry.irq_enable = cfg.irq_enable;
    entry.shadow     = cfg.shadow;
    entry.slot_id    = cfg.slot_id;
    entry.cycle_base = cfg.cycle_base;
    entry.repetition = cfg.repetition;
    entry.pointer    = ptr.pointer;
    entry.length     = ptr.length;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cycle filter: base and cycle agree in the low repetition bits
  function automatic logic cycle_match(input logic [CycleW-1:0] cycle_base,
                                       input logic [2:0] repetition,
                                       input logic [CycleW-1:0] cycle);
    return ({2'b00, cycle ^ cycle_base} & ((8'd1 << repetition) - 8'd1)) == 8'd0;
  endfunction

endpackage

// Stanger-TTCC shared types

package stg_pkg;

  // Sizes
  localparam int unsigned NumChannels = 2;
  localparam int unsigned NumBuffers = 128;
  localparam int unsigned BufW = 7;
  localparam int unsigned NodeW = 6;
  localparam int unsigned NumNodes = 64;
  localparam int unsigned SlotW = 11;
  localparam int unsigned StaticSlotW = 10;
  localparam int unsigned SlotLenW = 11;
  localparam int unsigned CycleW = 6;
  localparam int unsigned LengthW = 7;
  localparam int unsigned MtCycleW = 14;
  localparam int unsigned UtCycleW = 21;
  localparam int unsigned StampW = 24;
  localparam int unsigned DevW = 16;
  localparam int unsigned CorrW = 16;
  localparam int unsigned TbufWords = 64;
  localparam int unsigned TbufAddrW = 6;
  localparam int unsigned MsgRamWords = 2048;
  localparam int unsigned MsgRamAddrW = 11;

  // Message RAM protection, Hsiao (39,32)
  localparam int unsigned EccCheckW = 7;
  localparam int unsigned EccWordW = 32 + EccCheckW;
  localparam int unsigned EccBitW = 6;
  localparam int unsigned ScrubIntervalW = 12;
  localparam int unsigned ScrubIntervalMax = 3900;
  localparam int unsigned EccCountW = 16;
  localparam int unsigned MsgDataBase = 512;
  localparam int unsigned MaxSyncSlots = 15;
  localparam int unsigned SamplesPerBit = 8;
  localparam int unsigned MaxPayloadBytes = 254;

  // Channel index
  localparam int unsigned ChA = 0;
  localparam int unsigned ChB = 1;

  // Wire header, bit 39 is sent first
  typedef struct packed {
    logic               sync;
    logic               startup;
    logic               null_frame;
    logic               membership;
    logic [SlotW-1:0]   slot_id;
    logic [CycleW-1:0]  cycle;
    logic [LengthW-1:0] length;
    logic [NodeW-1:0]   node_id;
    logic [5:0]         reserved;
  } stg_header_t;

  // Line rate
  typedef enum logic [1:0] {
    RATE_10M  = 2'd0,
    RATE_5M   = 2'd1,
    RATE_2M5  = 2'd2
  } stg_rate_e;

  // Cycle segment
  typedef enum logic [1:0] {
    SEG_STATIC  = 2'd0,
    SEG_DYNAMIC = 2'd1,
    SEG_SYMBOL  = 2'd2,
    SEG_NIT     = 2'd3
  } stg_segment_e;

  // Protocol operation control state
  typedef enum logic [3:0] {
    POC_CONFIG         = 4'd0,
    POC_READY          = 4'd1,
    POC_WAKEUP         = 4'd2,
    POC_STARTUP        = 4'd3,
    POC_NORMAL_ACTIVE  = 4'd4,
    POC_NORMAL_PASSIVE = 4'd5,
    POC_HALT           = 4'd6
  } stg_poc_state_e;

  // Startup sub-state, meaningful in POC_STARTUP
  typedef enum logic [3:0] {
    SU_IDLE               = 4'd0,
    SU_LISTEN             = 4'd1,
    SU_COLDSTART_CAS      = 4'd2,
    SU_COLLISION_RES      = 4'd3,
    SU_CONSISTENCY_CHECK  = 4'd4,
    SU_INTEGRATION_LISTEN = 4'd5,
    SU_INTEGRATION_CHECK  = 4'd6,
    SU_JOIN               = 4'd7,
    SU_INTEGRATION_CONSISTENCY = 4'd8
  } stg_startup_e;

  // Host command, written to POC_CMD
  typedef enum logic [3:0] {
    CMD_NOP             = 4'd0,
    CMD_CONFIG          = 4'd1,
    CMD_READY           = 4'd2,
    CMD_WAKEUP          = 4'd3,
    CMD_RUN             = 4'd4,
    CMD_ALLOW_COLDSTART = 4'd5,
    CMD_HALT            = 4'd6,
    CMD_FREEZE          = 4'd7
  } stg_poc_cmd_e;

  // Protocol configuration, written by the host in CONFIG
  typedef struct packed {
    // node
    logic [NodeW-1:0]       node_id;
    logic                   coldstart;
    logic                   sync_node;
    logic [StaticSlotW-1:0] key_slot;
    // line
    stg_rate_e              rate;
    logic [3:0]             tss_len;
    logic [1:0]             channels;
    logic [7:0]             delay_comp_a;
    logic [7:0]             delay_comp_b;
    // cycle
    logic [MtCycleW-1:0]    cycle_len;
    logic [StaticSlotW-1:0] static_slots;
    logic [SlotLenW-1:0]    static_slot_len;
    logic [5:0]             action_point;
    logic [LengthW-1:0]     static_payload;
    logic [10:0]            minislots;
    logic [5:0]             minislot_len;
    logic [4:0]             minislot_ap;
    logic [7:0]             symbol_window;
    logic [9:0]             nit_len;
    // clock sync
    logic [CorrW-1:0]       offset_limit;
    logic [CorrW-1:0]       rate_limit;
    logic [3:0]             rate_damp;
    // startup and error handling
    logic [15:0]            listen_timeout;
    logic [15:0]            noise_timeout;
    logic [3:0]             passive_limit;
    logic [3:0]             halt_limit;
    logic [3:0]             active_return;
    logic [3:0]             recovery_cycles;
    logic                   wakeup_channel;
    // media access
    logic [7:0]             shadow_delay;
    logic [12:0]            bg_margin;
  } stg_cfg_t;

  // Decoder frame error flags, valid with frame_end
  typedef struct packed {
    logic coding;
    logic header_crc;
    logic frame_crc;
    logic length;
  } stg_frame_err_t;

  // Decoder to frame processing, one per channel, every field a one-clock strobe
  // except idle and active
  typedef struct packed {
    logic                frame_start;
    logic [StampW-1:0]   tstamp;
    logic                header_valid;
    logic                header_crc_ok;
    stg_header_t         header;
    logic                byte_valid;
    logic                byte_vector;
    logic [7:0]          byte_data;
    logic                frame_end;
    stg_frame_err_t      frame_err;
    logic                symbol_cas;
    logic                symbol_wus;
    logic                idle;
    logic                active;
    logic                low;
  } stg_dec_evt_t;

  // Time base to every engine unit
  typedef struct packed {
    logic                   running;
    logic                   utick;
    logic                   mtick;
    logic [StampW-1:0]      stamp;
    logic [UtCycleW-1:0]    ut_in_cycle;
    logic [MtCycleW-1:0]    mt_in_cycle;
    logic [CycleW-1:0]      cycle;
    stg_segment_e           segment;
    logic [StaticSlotW-1:0] slot;
    logic [SlotLenW-1:0]    mt_in_slot;
    logic                   cycle_start;
    logic                   slot_start;
    logic                   action_point;
    logic [StampW-1:0]      ap_stamp;
    logic                   slot_end;
    logic                   static_end;
    logic                   nit_start;
    logic                   cycle_end;
  } stg_tb_t;

  // Integration request, the sender's action point of slot in cycle was at ap_stamp
  typedef struct packed {
    logic                   valid;
    logic [CycleW-1:0]      cycle;
    logic [StaticSlotW-1:0] slot;
    logic [StampW-1:0]      ap_stamp;
  } stg_tb_init_t;

  // Clock corrections to the time base
  typedef struct packed {
    logic                    offset_valid;
    logic signed [CorrW-1:0] offset;
    logic                    rate_valid;
    logic signed [CorrW-1:0] rate;
  } stg_corr_t;

  // Per channel status of one slot
  typedef struct packed {
    logic valid_frame;
    logic syntax_err;
    logic content_err;
    logic boundary_err;
    logic tx_conflict;
    logic activity;
  } stg_chan_status_t;

  // Slot status word of a buffer (header word 3)
  typedef struct packed {
    logic              new_data;
    logic              tx_pending;
    logic [7:0]        reserved;
    logic              length_mismatch;
    logic [CycleW-1:0] cycle;
    logic              channel;
    logic              membership;
    logic              null_frame;
    stg_chan_status_t  status_b;
    stg_chan_status_t  status_a;
  } stg_slot_status_t;

  // Frame processing to message handler at slot end
  typedef struct packed {
    logic [SlotW-1:0]   slot_id;
    logic [CycleW-1:0]  cycle;
    logic               delivered;
    logic               channel;
    stg_header_t        header;
    stg_chan_status_t   status_a;
    stg_chan_status_t   status_b;
  } stg_slot_result_t;

  // Transient buffer write, one per channel
  typedef struct packed {
    logic                 valid;
    logic [TbufAddrW-1:0] addr;
    logic [31:0]          data;
  } stg_tbuf_wr_t;

  // Sync frame deviation, one per static slot with a valid sync frame
  typedef struct packed {
    logic                   valid;
    logic [StaticSlotW-1:0] slot;
    logic                   odd;
    logic signed [DevW-1:0] deviation;
  } stg_sync_evt_t;

  // Valid frame, scheduled or not
  typedef struct packed {
    logic              valid;
    logic              channel;
    logic              scheduled;
    logic              own;
    stg_header_t       header;
    logic [StampW-1:0] ap_stamp;
    logic [63:0]       vector;
  } stg_frame_evt_t;

  // Clock sync status
  typedef struct packed {
    logic                    few_readings;
    logic                    missing_sync;
    logic                    offset_clamped;
    logic                    rate_clamped;
    logic [3:0]              readings;
    logic signed [CorrW-1:0] offset;
    logic signed [CorrW-1:0] rate;
  } stg_cs_status_t;

  // Protocol operation control to time base, media access and encoders
  typedef struct packed {
    stg_poc_state_e state;
    stg_startup_e   startup;
    logic           coldstart_allowed;
    logic           tb_run;
    logic           tx_allowed;
    logic           tx_startup;
    logic           tx_sync;
    logic           cas_req;
    logic           wus_req;
  } stg_poc_ctrl_t;

  // Media access to message handler, look-ahead for the next slot, skip leaves channels out
  typedef struct packed {
    logic              valid;
    logic [SlotW-1:0]  slot_id;
    logic [CycleW-1:0] cycle;
    logic [1:0]        skip;
  } stg_match_req_t;

  // Transmit descriptor of one channel
  typedef struct packed {
    logic               hit;
    logic [BufW-1:0]    buffer;
    logic               pending;
    logic [LengthW-1:0] length;
    logic               shadow;
  } stg_tx_desc_t;

  // Message handler answer to a match request, buffers locked and headers read
  typedef struct packed {
    logic              valid;
    logic [SlotW-1:0]  slot_id;
    logic [CycleW-1:0] cycle;
    stg_tx_desc_t      tx_b;
    stg_tx_desc_t      tx_a;
  } stg_match_rsp_t;

  // Release of a transmit lock, per channel, a sent dynamic frame always clears pending
  typedef struct packed {
    logic            valid;
    logic            sent;
    logic [BufW-1:0] buffer;
    logic            dynamic;
  } stg_tx_release_t;

  // Media access to encoder, a dynamic frame stretches its closing 0
  typedef struct packed {
    logic            valid;
    stg_header_t     header;
    logic [BufW-1:0] buffer;
    logic            dynamic;
  } stg_tx_req_t;

  // Dynamic slot of one channel, media access to frame processing
  typedef struct packed {
    logic             open;
    logic             start;
    logic             stop;
    logic [SlotW-1:0] slot_id;
  } stg_dyn_slot_t;

  // Dynamic segment events, media access to the message handler, strobes
  typedef struct packed {
    logic [1:0]      deferred;
    logic [BufW-1:0] buffer;
    logic [1:0]      muted;
  } stg_dyn_evt_t;

  // Encoder payload fetch
  typedef struct packed {
    logic                 valid;
    logic [BufW-1:0]      buffer;
    logic [TbufAddrW-1:0] word;
  } stg_fetch_req_t;

  // An uncorrectable word is still delivered, flagged, so the frame keeps its length
  typedef struct packed {
    logic        valid;
    logic        uncorrectable;
    logic [31:0] data;
  } stg_fetch_rsp_t;

  // Internal register bus from host interface to message handler
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } stg_rbus_req_t;

  typedef struct packed {
    logic        valid;
    logic        err;
    logic [31:0] rdata;
  } stg_rbus_rsp_t;

  // Buffer configuration word (header word 0)
  typedef struct packed {
    logic              enable;
    logic [3:0]        reserved;
    logic              shadow;
    logic              irq_enable;
    logic              fifo;
    logic              continuous;
    logic              transmit;
    logic              channel_b;
    logic              channel_a;
    logic [2:0]        repetition;
    logic [CycleW-1:0] cycle_base;
    logic [SlotW-1:0]  slot_id;
  } stg_buf_cfg_t;

  // Buffer length and data pointer word (header word 1)
  typedef struct packed {
    logic [10:0]          reserved_hi;
    logic [MsgRamAddrW-1:0] pointer;
    logic [2:0]           reserved_lo;
    logic [LengthW-1:0]   length;
  } stg_buf_ptr_t;

  // Received header word (header word 2)
  typedef struct packed {
    logic               startup;
    logic               sync;
    logic [NodeW-1:0]   node_id;
    logic [LengthW-1:0] length;
    logic [CycleW-1:0]  cycle;
    logic [SlotW-1:0]   slot_id;
  } stg_rx_hdr_t;

  // Message RAM client that read a word, as reported in the error records
  typedef enum logic [2:0] {
    ECC_FETCH  = 3'd0,
    ECC_HEADER = 3'd1,
    ECC_HOST   = 3'd2,
    ECC_COMMIT = 3'd3,
    ECC_SCRUB  = 3'd4
  } stg_ecc_client_e;

  // Outcome of one message RAM read, at most one per clock
  typedef struct packed {
    logic                   corrected;
    logic                   uncorrectable;
    logic [MsgRamAddrW-1:0] addr;
    stg_ecc_client_e        client;
  } stg_ecc_evt_t;

  // Host interface to message handler, scrub interval and armed injection
  typedef struct packed {
    logic [ScrubIntervalW-1:0] scrub_interval;
    logic                      inject_armed;
    logic [MsgRamAddrW-1:0]    inject_addr;
    logic [EccBitW-1:0]        inject_bit_a;
    logic [EccBitW-1:0]        inject_bit_b;
    logic                      inject_double;
    logic                      inject_renewed;
  } stg_ecc_ctrl_t;

  // Message handler events to the host interface
  typedef struct packed {
    logic rx_done;
    logic tx_done;
    logic fifo_not_empty;
    logic fifo_overflow;
    logic ibf_done;
    logic obf_done;
    logic ibf_refused;
    logic obf_refused;
    logic tbuf_overrun;
    logic fetch_underrun;
    logic lock_late;
    stg_ecc_evt_t ecc;
  } stg_mh_evt_t;

  // Wakeup outcome
  typedef enum logic [1:0] {
    WU_NONE      = 2'd0,
    WU_SENT      = 2'd1,
    WU_TRAFFIC   = 2'd2,
    WU_COLLISION = 2'd3
  } stg_wakeup_e;

  // Protocol operation control events to the host interface, strobes
  typedef struct packed {
    logic        wakeup_done;
    stg_wakeup_e wakeup_result;
    logic [1:0]  wus_rx;
  } stg_poc_evt_t;

  // Membership to the host interface, members held between updates
  typedef struct packed {
    logic        update;
    logic        changed;
    logic        minority;
    logic [63:0] members;
  } stg_mem_status_t;

  // Static slot in which a node ID counts for membership
  typedef struct packed {
    logic                   checked;
    logic [StaticSlotW-1:0] slot;
  } stg_member_slot_t;

  // Guardian events, strobes on clk_i
  typedef struct packed {
    logic       violation;
    logic [1:0] stuck;
    logic [1:0] babble;
  } stg_bg_evt_t;

  // Guardian state as the host reads it
  typedef enum logic [2:0] {
    BG_UNARMED     = 3'd0,
    BG_UNSYNC      = 3'd1,
    BG_PROVISIONAL = 3'd2,
    BG_SYNC        = 3'd3,
    BG_BLOCKED     = 3'd4
  } stg_bg_state_e;

  // Guardian permission of one static slot and channel
  typedef enum logic [1:0] {
    BG_SLOT_CLOSED = 2'd0,
    BG_SLOT_OWNER  = 2'd1,
    BG_SLOT_SHADOW = 2'd2
  } stg_bg_slot_e;

  // Register map, byte offsets
  localparam logic [15:0] RegId           = 16'h0000;
  localparam logic [15:0] RegPocCmd       = 16'h0004;
  localparam logic [15:0] RegPocStatus    = 16'h0008;
  localparam logic [15:0] RegErrorFlags   = 16'h000C;
  localparam logic [15:0] RegCycleStatus  = 16'h0010;
  localparam logic [15:0] RegErrorCount   = 16'h0014;
  localparam logic [15:0] RegChanStatus   = 16'h0018;
  localparam logic [15:0] RegSlotStatus   = 16'h001C;
  localparam logic [15:0] RegMemberLo     = 16'h0020;
  localparam logic [15:0] RegMemberHi     = 16'h0024;
  localparam logic [15:0] RegWakeupStatus = 16'h0028;
  localparam logic [15:0] RegChanErrA     = 16'h002C;
  localparam logic [15:0] RegChanErrB     = 16'h0030;
  localparam logic [15:0] RegMtsCtrl      = 16'h0034;
  localparam logic [15:0] RegNodeCfg      = 16'h0100;
  localparam logic [15:0] RegLineCfg      = 16'h0104;
  localparam logic [15:0] RegCycleCfg     = 16'h0108;
  localparam logic [15:0] RegStaticCfg    = 16'h010C;
  localparam logic [15:0] RegDynCfg       = 16'h0110;
  localparam logic [15:0] RegSegCfg       = 16'h0114;
  localparam logic [15:0] RegSyncLimits   = 16'h0118;
  localparam logic [15:0] RegSyncCfg      = 16'h011C;
  localparam logic [15:0] RegStartupCfg   = 16'h0120;
  localparam logic [15:0] RegPocCfg       = 16'h0124;
  localparam logic [15:0] RegMaCfg        = 16'h0128;
  localparam logic [15:0] RegMemberSlot   = 16'h012C;
  localparam logic [15:0] RegIrqStatus    = 16'h0200;
  localparam logic [15:0] RegIrqEnable    = 16'h0204;
  localparam logic [15:0] RegIrqLine      = 16'h0208;
  localparam logic [15:0] RegSyncStatus   = 16'h0300;
  localparam logic [15:0] RegSyncFlags    = 16'h0304;
  localparam logic [15:0] RegMhBase       = 16'h0400;
  localparam logic [15:0] RegNewData0     = 16'h0400;
  localparam logic [15:0] RegTxPending0   = 16'h0410;
  localparam logic [15:0] RegFifoStatus   = 16'h0420;
  localparam logic [15:0] RegFifoFilter   = 16'h0424;
  localparam logic [15:0] RegFifoCfg      = 16'h0428;
  localparam logic [15:0] RegDynStatus    = 16'h042C;
  localparam logic [15:0] RegGuardianBase = 16'h0800;
  localparam logic [15:0] RegGuardianLast = 16'h0BFC;
  localparam logic [15:0] RegGdCtrl       = 16'h0800;
  localparam logic [15:0] RegGdStatus     = 16'h0804;
  localparam logic [15:0] RegGdMeasured   = 16'h0808;
  localparam logic [15:0] RegGdRate       = 16'h080C;
  localparam logic [15:0] RegGdLineCfg    = 16'h0810;
  localparam logic [15:0] RegGdCycleCfg   = 16'h0814;
  localparam logic [15:0] RegGdStaticCfg  = 16'h0818;
  localparam logic [15:0] RegGdSegCfg     = 16'h081C;
  localparam logic [15:0] RegGdWindowCfg  = 16'h0820;
  localparam logic [15:0] RegGdListenCfg  = 16'h0824;
  localparam logic [15:0] RegGdLimitCfg   = 16'h0828;
  localparam logic [15:0] RegGdRateCfg    = 16'h082C;
  localparam logic [15:0] RegGdSlotTable  = 16'h0A00;
  localparam logic [15:0] RegIbfBase      = 16'h1000;
  localparam logic [15:0] RegIbfCfg       = 16'h1000;
  localparam logic [15:0] RegIbfPtr       = 16'h1004;
  localparam logic [15:0] RegIbfCmd       = 16'h1008;
  localparam logic [15:0] RegIbfStatus    = 16'h100C;
  localparam logic [15:0] RegIbfData      = 16'h1100;
  localparam logic [15:0] RegObfBase      = 16'h1200;
  localparam logic [15:0] RegObfCfg       = 16'h1200;
  localparam logic [15:0] RegObfPtr       = 16'h1204;
  localparam logic [15:0] RegObfHdr       = 16'h1208;
  localparam logic [15:0] RegObfSlotStat  = 16'h120C;
  localparam logic [15:0] RegObfCmd       = 16'h1210;
  localparam logic [15:0] RegObfStatus    = 16'h1214;
  localparam logic [15:0] RegObfData      = 16'h1300;

  localparam logic [31:0] IdValue = 32'h5354_0100;

  // Microticks per nominal macrotick as 5 x 2^k, so that a length can be scaled with a shift
  function automatic logic [2:0] ut_per_mt_shift(input stg_rate_e rate);
    unique case (rate)
      RATE_5M:  return 3'd3;
      RATE_2M5: return 3'd2;
      default:  return 3'd4;
    endcase
  endfunction

  // Microticks per nominal macrotick
  function automatic logic [6:0] ut_per_mt(input stg_rate_e rate);
    return 7'd5 << ut_per_mt_shift(rate);
  endfunction

  // Clocks per microtick
  function automatic logic [2:0] clocks_per_ut(input stg_rate_e rate);
    unique case (rate)
      RATE_5M:  return 3'd2;
      RATE_2M5: return 3'd4;
      default:  return 3'd1;
    endcase
  endfunction

endpackage

// Bus guardian internal types

package stg_guardian_pkg;

  import stg_pkg::*;

  // Widths
  localparam int unsigned TickW = 21;
  localparam int unsigned PosW = 22;
  // Predicted cycle starts can lie more than two cycles of 16 ms apart, as signed differences
  localparam int unsigned GdStampW = 24;
  localparam int unsigned SlotPosW = 18;
  localparam int unsigned GdSlotW = 10;
  localparam int unsigned GdDevW = 16;
  localparam int unsigned ErrW = 18;
  localparam int unsigned DevCountW = 4;
  localparam int unsigned MaxDeviations = 15;
  localparam int unsigned TimerW = 17;
  localparam int unsigned TableWords = 128;
  localparam int unsigned TableAddrW = 7;
  localparam int unsigned TableRamWords = 256;
  localparam int unsigned TableRamAddrW = 8;
  localparam int unsigned RegWordW = 8;
  localparam int unsigned CodeW = 4;

  // Engine clocks between rate marks, 1,024 nominal macroticks of 80 clocks
  localparam int unsigned RateMarkClocks = 81920;
  localparam int unsigned RateMarkW = 17;

  // Shortest static slot that arming accepts, in ticks
  // An accepted start can be decided 20 ticks after it was taken, the slot table read of the
  // next slot takes 2 more, and the rate DDA can add a second microtick in one tick.
  localparam int unsigned MinSlotTicks = 24;

  // Startup window length in bits, a whole wakeup pattern
  localparam int unsigned StartupBits = 480;

  // Register words, offsets from the guardian base divided by 4
  localparam logic [RegWordW-1:0] GdWordCtrl = 8'h00;
  localparam logic [RegWordW-1:0] GdWordStatus = 8'h01;
  localparam logic [RegWordW-1:0] GdWordMeasured = 8'h02;
  localparam logic [RegWordW-1:0] GdWordRate = 8'h03;
  localparam logic [RegWordW-1:0] GdWordLineCfg = 8'h04;
  localparam logic [RegWordW-1:0] GdWordRateCfg = 8'h0B;

  // Configuration registers as the host writes them
  typedef struct packed {
    stg_rate_e           rate;
    logic [3:0]          tss_len;
    logic [6:0]          ticks_per_mt;
    logic [MtCycleW-1:0] cycle_len;
    logic [GdSlotW-1:0]  static_slots;
    logic [SlotLenW-1:0] slot_len;
    logic [5:0]          action_point;
    logic [7:0]          shadow_delay;
    logic [MtCycleW-1:0] dyn_len;
    logic [7:0]          symbol_len;
    logic [1:0]          dyn_perm;
    logic [1:0]          symbol_perm;
    logic [12:0]         margin;
    logic [GdSlotW-1:0]  key_slot;
    logic [15:0]         listen_timeout;
    logic [15:0]         stuck_limit;
    logic [15:0]         babble_limit;
    logic [15:0]         tolerance;
    logic [15:0]         rate_bound;
  } stg_gd_cfg_t;

  // Schedule figures derived from the configuration, in guardian microticks or ticks
  typedef struct packed {
    logic [SlotPosW-1:0] slot_ticks;
    logic [SlotPosW-1:0] owner_open;
    logic [SlotPosW-1:0] window_close;
    logic [SlotPosW-1:0] shadow_open;
    logic [SlotPosW-1:0] frame_offset;
    logic [PosW-1:0]     rest_len;
    logic [PosW-1:0]     overdue_at;
    logic [PosW-1:0]     dyn_end;
    logic [PosW-1:0]     symbol_end;
    logic [TickW-1:0]    cycle_ticks;
    logic [TickW-1:0]    rate_nominal;
    logic [TickW-1:0]    rate_bound;
    logic [TickW-1:0]    cycle_bound;
    logic [TimerW-1:0]   startup_ticks;
    logic [TimerW-1:0]   listen_open;
  } stg_gd_derived_t;

  // Header of a frame read by the guardian monitor
  typedef struct packed {
    logic             valid;
    logic             sync;
    logic             startup;
    logic [SlotW-1:0] slot_id;
    logic [CycleW-1:0] cycle;
  } stg_gd_header_t;

  // Position of the first byte-start edge of a frame in the guardian schedule
  typedef struct packed {
    logic                in_static;
    logic [GdSlotW-1:0]  slot;
    logic [SlotPosW-1:0] pos;
    logic [SlotPosW-1:0] age;
  } stg_gd_edge_t;

  // Candidate set: the earliest and latest predicted start and the counts that its candidates name
  typedef struct packed {
    logic                     valid;
    logic [GdStampW-1:0]      first;
    logic [GdStampW-1:0]      last;
    logic [(1 << CycleW)-1:0] counts;
  } stg_gd_set_t;

  // Time base position
  typedef struct packed {
    logic                running;
    logic                in_static;
    logic [GdSlotW-1:0]  slot;
    logic [SlotPosW-1:0] slot_pos;
    logic [PosW-1:0]     rest_pos;
    logic                slot_start;
    logic [CodeW-1:0]    code;
  } stg_gd_pos_t;

endpackage

// herd-tam shared definitions: limits, WIR opcodes, register offsets and the
// packed structs that cross unit boundaries in the engine and the wrapper.
package herd_tam_pkg;

  // ---------------------------------------------------------------------------
  // Limits fixed by the specification (widths of counters and struct fields)
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_TILES = 64;
  localparam int unsigned TILE_IDX_W = 6;
  localparam int unsigned MAX_TAM_W = 8;
  localparam int unsigned PAT_W = 16;
  localparam int unsigned BEAT_W = 12;
  localparam int unsigned FAIL_COUNT_W = 16;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned MAX_TAM_LATENCY = 3;
  localparam int unsigned SCAN_LEN_W = 5;
  localparam int unsigned WRSTN_CLOCKS = 2;

  // ---------------------------------------------------------------------------
  // Wrapper instruction register
  // ---------------------------------------------------------------------------
  localparam int unsigned WIR_W = 4;

  typedef enum logic [WIR_W-1:0] {
    OP_NORMAL  = 4'h0,
    OP_INTEST  = 4'h1,
    OP_EXTEST  = 4'h2,
    OP_ISOLATE = 4'h3,
    // 4'h4 to 4'h7 are held for the later companions; 4'h8 to 4'hE are spare.
    // Every opcode not listed here decodes as OP_BYPASS.
    OP_BYPASS  = 4'hF
  } wir_op_e;

  // One-hot state of the WIR update stage: the instruction in force, or
  // transit in the intermediate clock of a two-edge (break-before-make) change.
  typedef struct packed {
    logic normal;
    logic bypass;
    logic intest;
    logic extest;
    logic isolate;
    logic transit;
  } wir_mode_t;

  // Path selects, one flop each, driving the wrapper muxes directly. Each pair
  // of a functional mux ({out_safe, out_update}, {in_safe, in_cell}) changes in
  // at most one bit per edge; the other selects are 0 in transit.
  typedef struct packed {
    logic out_safe;    // tile outputs take their safe values
    logic out_update;  // tile outputs take the WBR update stages
    logic in_safe;     // core inputs take their safe values
    logic in_cell;     // core inputs take the WBR input cells
    logic clk_free;    // core clock enable held high
    logic core_test;   // core clock and scan enable follow this tile's WPC
    logic dr_wbr;      // serial data register is the WBR, else WBY
    logic wpp_wbr;     // WPI/WPO open onto the WBR segments
    logic wpp_bypass;  // WPI/WPO open onto the parallel bypass register
  } wrp_ctrl_t;

  // ---------------------------------------------------------------------------
  // Wrapper serial control (WSC) and wrapper parallel control (WPC)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic select_wir;
    logic shift_wr;
    logic capture_wr;
    logic update_wr;
    logic wrstn;       // active low, synchronous
  } wsc_t;

  // Idle: no strobe, WRSTN released.
  localparam wsc_t WSC_IDLE = 5'b00001;

  typedef struct packed {
    logic shift;
    logic capture;
    logic update;
  } wpc_t;

  // ---------------------------------------------------------------------------
  // Pattern record, one per shift beat, byte lanes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] mask;      // 1 = compare this lane
    logic [7:0] expected;
    logic [7:0] stimulus;
  } rec_t;

  // ---------------------------------------------------------------------------
  // Slot pipeline
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BEAT_SHIFT   = 2'd0,
    BEAT_CAPTURE = 2'd1,
    BEAT_UPDATE  = 2'd2
  } beat_kind_e;

  typedef struct packed {
    logic                  valid;
    logic                  active;    // tile is in the run's tile mask
    beat_kind_e            kind;
    logic [TILE_IDX_W-1:0] tile;
    logic [PAT_W-1:0]      pattern;
    logic [BEAT_W-1:0]     beat;
    logic [7:0]            expected;
    logic [7:0]            mask;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Per-tile diagnosis context (62 bits, stored behind the context RAM wrapper)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FAIL_COUNT_W-1:0] fail_count;     // saturating
    logic [7:0]              fail_union;     // OR of all failing bits
    logic [7:0]              first_mask;     // failing bits of the recorded fail
    logic [BEAT_W-1:0]       first_beat;
    logic [PAT_W-1:0]        first_pattern;
    logic                    first_valid;    // the (FAIL_SKIP + 1)-th fail is recorded
    logic                    fail;           // sticky
  } ctx_t;

  localparam int unsigned CTX_W = $bits(ctx_t);

  // ---------------------------------------------------------------------------
  // Run configuration (live register values; units latch them at start)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]          pat_base;
    logic [PAT_W-1:0]     pat_count;
    logic [BEAT_W-1:0]    shift_beats;
    logic                 outward;
    logic                 stop_on_fail;
    logic [15:0]          fetch_timeout;
    logic [15:0]          fail_skip;
    logic [MAX_TILES-1:0] tile_mask;
  } run_cfg_t;

  typedef enum logic [1:0] {
    CAUSE_NONE     = 2'd0,
    CAUSE_FETCH    = 2'd1,
    CAUSE_TIMEOUT  = 2'd2,
    CAUSE_SOFTWARE = 2'd3
  } abort_cause_e;

  // ---------------------------------------------------------------------------
  // Serial command
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SER_WIR_BCAST = 2'd0,
    SER_SCAN      = 2'd1,
    SER_RESET     = 2'd2,
    SER_RESERVED  = 2'd3
  } ser_op_e;

  typedef struct packed {
    logic [WIR_W-1:0]      opcode;     // SER_WIR_BCAST
    logic [SCAN_LEN_W-1:0] length_m1;  // SER_SCAN: bits to shift, minus one
    logic                  update;     // SER_SCAN: UpdateWR after the shift
    logic                  capture;    // SER_SCAN: CaptureWR before the shift
    logic                  target_dr;  // SER_SCAN: 1 = data-register chain
    ser_op_e               op;
  } ser_cmd_t;

  // ---------------------------------------------------------------------------
  // Control register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam int unsigned CTL_ADR_W = 8;

  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CONFIG = 8'h04;
  localparam logic [7:0] REG_CTRL = 8'h08;
  localparam logic [7:0] REG_STATUS = 8'h0C;
  localparam logic [7:0] REG_ERROR = 8'h10;
  localparam logic [7:0] REG_IRQ_EN = 8'h14;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h18;
  localparam logic [7:0] REG_PAT_BASE = 8'h20;
  localparam logic [7:0] REG_PAT_COUNT = 8'h24;
  localparam logic [7:0] REG_SHIFT_BEATS = 8'h28;
  localparam logic [7:0] REG_RUN_MODE = 8'h2C;
  localparam logic [7:0] REG_TILE_MASK0 = 8'h30;
  localparam logic [7:0] REG_TILE_MASK1 = 8'h34;
  localparam logic [7:0] REG_FETCH_TIMEOUT = 8'h38;
  localparam logic [7:0] REG_FAIL_SKIP = 8'h3C;
  localparam logic [7:0] REG_FAIL_MAP0 = 8'h40;
  localparam logic [7:0] REG_FAIL_MAP1 = 8'h44;
  localparam logic [7:0] REG_ABORT_MAP0 = 8'h48;
  localparam logic [7:0] REG_ABORT_MAP1 = 8'h4C;
  localparam logic [7:0] REG_DONE_MAP0 = 8'h50;
  localparam logic [7:0] REG_DONE_MAP1 = 8'h54;
  localparam logic [7:0] REG_ACTIVE_MAP0 = 8'h58;
  localparam logic [7:0] REG_ACTIVE_MAP1 = 8'h5C;
  localparam logic [7:0] REG_RUN_CYCLES = 8'h60;
  localparam logic [7:0] REG_STALL_CYCLES = 8'h64;
  localparam logic [7:0] REG_FAIL_ADDR = 8'h68;
  localparam logic [7:0] REG_DIAG_INDEX = 8'h70;
  localparam logic [7:0] REG_DIAG_CTX0 = 8'h74;
  localparam logic [7:0] REG_DIAG_CTX1 = 8'h78;
  localparam logic [7:0] REG_DIAG_CTX2 = 8'h7C;
  localparam logic [7:0] REG_SER_CMD = 8'h80;
  localparam logic [7:0] REG_SER_DIN = 8'h84;
  localparam logic [7:0] REG_SER_DOUT = 8'h88;
  localparam logic [7:0] REG_WSC_SEL = 8'h8C;
  localparam logic [7:0] REG_STOP_MAP0 = 8'h90;
  localparam logic [7:0] REG_STOP_MAP1 = 8'h94;

  // "HT", major version 1, minor version 0
  localparam logic [31:0] ID_VALUE = 32'h4854_0100;

  // CTRL bits (write-only, read as zero)
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_SOFT_RESET = 2;

  // STATUS bits (read-only)
  localparam int unsigned STATUS_RUN_BUSY = 0;
  localparam int unsigned STATUS_SER_BUSY = 1;
  localparam int unsigned STATUS_RUN_END = 2;
  localparam int unsigned STATUS_ABORTED = 3;
  localparam int unsigned STATUS_CAUSE_LSB = 4;  // two bits, abort_cause_e
  localparam int unsigned STATUS_ANY_FAIL = 6;
  localparam int unsigned STATUS_WSC_EXT = 7;
  localparam int unsigned STATUS_STOPPED = 8;

  // RUN_MODE bits
  localparam int unsigned RUN_MODE_OUTWARD = 0;
  localparam int unsigned RUN_MODE_STOP_ON_FAIL = 1;

  // ERROR bits (sticky, write one to clear)
  localparam int unsigned ERR_FETCH = 0;
  localparam int unsigned ERR_TIMEOUT = 1;
  localparam int unsigned ERR_START_BUSY = 2;
  localparam int unsigned ERR_START_CONFIG = 3;
  localparam int unsigned ERR_SER_REFUSED = 4;
  localparam int unsigned ERR_WSC_SEL_REFUSED = 5;
  localparam int unsigned ERR_W = 6;

  // IRQ_EN and IRQ_STATUS bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;

endpackage

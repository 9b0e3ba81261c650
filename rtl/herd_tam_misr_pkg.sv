// herd_tam_misr definitions: register map, error and status bits, the MISR
// polynomial table of the specification, and the structs between units.
package herd_tam_misr_pkg;

  // ---------------------------------------------------------------------------
  // Signature limits
  // ---------------------------------------------------------------------------
  localparam int unsigned SIG_W_MAX = 32;
  // Vote and active counts run to MAX_TILES inclusive.
  localparam int unsigned TILE_CNT_W = herd_tam_pkg::TILE_IDX_W + 1;

  // A width is legal when the polynomial table has a row for it.
  function automatic logic misr_width_legal(input int unsigned width);
    return (width == 16) || (width == 24) || (width == 32);
  endfunction

  // Galois feedback mask: the coefficients of x^0 .. x^(W-1) of the
  // maximum-length polynomial of the tap table the specification cites.
  function automatic logic [SIG_W_MAX-1:0] misr_poly(input int unsigned width);
    unique case (width)
      16:      return 32'h0000_A011;  // x^16 + x^15 + x^13 + x^4 + 1
      24:      return 32'h00C2_0001;  // x^24 + x^23 + x^22 + x^17 + 1
      default: return 32'h0040_0007;  // x^32 + x^22 + x^2 + x + 1
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Structs between units
  // ---------------------------------------------------------------------------
  // Live register values the sequencer latches at ARM.
  typedef struct packed {
    logic [31:0]                        shift_count;   // 0 = end by STOP only
    logic                               auto_analyse;
    logic [herd_tam_pkg::MAX_TAM_W-1:0] lane_mask;     // 1 = lane compacts
    logic [herd_tam_pkg::MAX_TILES-1:0] tile_mask;
  } misr_cfg_t;

  // The shift slots of one clock reduced to one observation: none, one (and
  // its tile), or several (a TAM rule break).
  typedef struct packed {
    logic                                valid;
    logic                                multi;
    logic [herd_tam_pkg::TILE_IDX_W-1:0] tile;
  } misr_obs_t;

  typedef enum logic [1:0] {
    MISR_IDLE    = 2'd0,
    MISR_ARMED   = 2'd1,
    MISR_DRAIN   = 2'd2,
    MISR_ANALYSE = 2'd3
  } misr_state_e;

  // Analysis sweeps: candidate (with the golden compare), count, then the
  // clock that processes the last read.
  typedef enum logic [1:0] {
    SWEEP_CAND  = 2'd0,
    SWEEP_COUNT = 2'd1,
    SWEEP_TAIL  = 2'd2
  } misr_sweep_e;

  // ---------------------------------------------------------------------------
  // Control register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MISR_REG_ID = 8'h00;
  localparam logic [7:0] MISR_REG_CONFIG = 8'h04;
  localparam logic [7:0] MISR_REG_CTRL = 8'h08;
  localparam logic [7:0] MISR_REG_STATUS = 8'h0C;
  localparam logic [7:0] MISR_REG_ERROR = 8'h10;
  localparam logic [7:0] MISR_REG_IRQ_EN = 8'h14;
  localparam logic [7:0] MISR_REG_IRQ_STATUS = 8'h18;
  localparam logic [7:0] MISR_REG_SEED = 8'h20;
  localparam logic [7:0] MISR_REG_GOLDEN = 8'h24;
  localparam logic [7:0] MISR_REG_SHIFT_COUNT = 8'h28;
  localparam logic [7:0] MISR_REG_MODE = 8'h2C;
  localparam logic [7:0] MISR_REG_TILE_MASK0 = 8'h30;
  localparam logic [7:0] MISR_REG_TILE_MASK1 = 8'h34;
  localparam logic [7:0] MISR_REG_LANE_MASK = 8'h38;
  localparam logic [7:0] MISR_REG_FAIL_MAP0 = 8'h40;
  localparam logic [7:0] MISR_REG_FAIL_MAP1 = 8'h44;
  localparam logic [7:0] MISR_REG_OUTLIER_MAP0 = 8'h48;
  localparam logic [7:0] MISR_REG_OUTLIER_MAP1 = 8'h4C;
  localparam logic [7:0] MISR_REG_ACTIVE_MAP0 = 8'h58;
  localparam logic [7:0] MISR_REG_ACTIVE_MAP1 = 8'h5C;
  localparam logic [7:0] MISR_REG_SLOT_COUNT = 8'h60;
  localparam logic [7:0] MISR_REG_MAJ_VALUE = 8'h64;
  localparam logic [7:0] MISR_REG_VOTE = 8'h68;
  localparam logic [7:0] MISR_REG_SIG_INDEX = 8'h70;
  localparam logic [7:0] MISR_REG_SIG_VALUE = 8'h74;

  // "MS", major version 1, minor version 0
  localparam logic [31:0] MISR_ID_VALUE = 32'h4D53_0100;

  // CTRL bits (write-only, read as zero); with several set, the first of
  // STOP, ARM, ANALYSE acts.
  localparam int unsigned MISR_CTRL_ARM = 0;
  localparam int unsigned MISR_CTRL_STOP = 1;
  localparam int unsigned MISR_CTRL_ANALYSE = 2;

  // STATUS bits (read-only)
  localparam int unsigned MISR_STATUS_BUSY = 0;
  localparam int unsigned MISR_STATUS_ARMED = 1;
  localparam int unsigned MISR_STATUS_DRAIN = 2;
  localparam int unsigned MISR_STATUS_ANALYSING = 3;
  localparam int unsigned MISR_STATUS_COMPACT_END = 4;
  localparam int unsigned MISR_STATUS_BY_COUNT = 5;
  localparam int unsigned MISR_STATUS_ANALYSED = 6;
  localparam int unsigned MISR_STATUS_MAJORITY = 7;
  localparam int unsigned MISR_STATUS_NO_MAJORITY = 8;
  localparam int unsigned MISR_STATUS_ANY_FAIL = 9;

  // ERROR bits (sticky, write one to clear)
  localparam int unsigned MISR_ERR_ARM_BUSY = 0;
  localparam int unsigned MISR_ERR_ARM_EMPTY = 1;
  localparam int unsigned MISR_ERR_ANALYSE_BUSY = 2;
  localparam int unsigned MISR_ERR_ANALYSE_EMPTY = 3;
  localparam int unsigned MISR_ERR_STROBE = 4;
  localparam int unsigned MISR_ERR_W = 5;

  // IRQ_EN and IRQ_STATUS bits
  localparam int unsigned MISR_IRQ_DONE = 0;
  localparam int unsigned MISR_IRQ_ERROR = 1;
  localparam int unsigned MISR_IRQ_ANALYSED = 2;
  localparam int unsigned MISR_IRQ_W = 3;

  // MODE bits
  localparam int unsigned MISR_MODE_AUTO_ANALYSE = 0;

  // VOTE fields
  localparam int unsigned MISR_VOTE_ACTIVE_LSB = 16;

endpackage

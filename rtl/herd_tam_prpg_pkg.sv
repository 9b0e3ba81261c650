// herd_tam_prpg definitions: register map, error bits, the LFSR polynomial and
// phase-shifter tables of the specification, and the structs between units.
package herd_tam_prpg_pkg;

  // ---------------------------------------------------------------------------
  // Generator limits
  // ---------------------------------------------------------------------------
  localparam int unsigned PRPG_W_MAX = 32;
  localparam int unsigned PRPG_LANES = herd_tam_pkg::MAX_TAM_W;
  // The generator resets to this state, and SEED to the same value.
  localparam logic [PRPG_W_MAX-1:0] PRPG_SEED_RESET = 32'h0000_0001;

  // A width is legal when the polynomial table has a row for it.
  function automatic logic prpg_width_legal(input int unsigned width);
    return (width == 16) || (width == 24) || (width == 32);
  endfunction

  // Feedback bits of the Fibonacci LFSR: bit k-1 for each tap k of the
  // maximum-length tap table the specification cites.
  function automatic logic [PRPG_W_MAX-1:0] prpg_feedback_mask(input int unsigned width);
    unique case (width)
      16:      return 32'h0000_D008;  // taps 16, 15, 13, 4
      24:      return 32'h00E1_0000;  // taps 24, 23, 22, 17
      default: return 32'h8020_0003;  // taps 32, 22, 2, 1
    endcase
  endfunction

  // Phase shifter: lane s is the XOR of the three LFSR bits set in its mask,
  // chosen so that the lane phases sit near the eighths of the period.
  function automatic logic [PRPG_W_MAX-1:0] prpg_lane_mask(input int unsigned width,
                                                           input int unsigned lane);
    logic [PRPG_LANES-1:0][PRPG_W_MAX-1:0] masks;
    unique case (width)
      16: begin
        masks = {
          32'h0000_3008,  // lane 7: bits 3, 12, 13
          32'h0000_0888,  // lane 6: bits 3, 7, 11
          32'h0000_4044,  // lane 5: bits 2, 6, 14
          32'h0000_8044,  // lane 4: bits 2, 6, 15
          32'h0000_1022,  // lane 3: bits 1, 5, 12
          32'h0000_C002,  // lane 2: bits 1, 14, 15
          32'h0000_00A1,  // lane 1: bits 0, 5, 7
          32'h0000_0501  // lane 0: bits 0, 8, 10
        };
      end
      24: begin
        masks = {
          32'h0000_2102,  // lane 7: bits 1, 8, 13
          32'h0020_0060,  // lane 6: bits 5, 6, 21
          32'h0011_4000,  // lane 5: bits 14, 16, 20
          32'h0000_0214,  // lane 4: bits 2, 4, 9
          32'h0002_1008,  // lane 3: bits 3, 12, 17
          32'h0080_0480,  // lane 2: bits 7, 10, 23
          32'h0044_8000,  // lane 1: bits 15, 18, 22
          32'h0008_0801  // lane 0: bits 0, 11, 19
        };
      end
      default: begin
        masks = {
          32'h0014_8000,  // lane 7: bits 15, 18, 20
          32'h0000_1220,  // lane 6: bits 5, 9, 12
          32'h00C0_0040,  // lane 5: bits 6, 22, 23
          32'h2008_0800,  // lane 4: bits 11, 19, 29
          32'h1000_2008,  // lane 3: bits 3, 13, 28
          32'h0300_0001,  // lane 2: bits 0, 24, 25
          32'h4000_0104,  // lane 1: bits 2, 8, 30
          32'h8800_0010  // lane 0: bits 4, 27, 31
        };
      end
    endcase
    return masks[lane];
  endfunction

  // ---------------------------------------------------------------------------
  // Structs between units
  // ---------------------------------------------------------------------------
  // Run configuration: live register values, latched by the sequencer at start.
  typedef struct packed {
    logic [herd_tam_pkg::PAT_W-1:0]     pat_count;
    logic [herd_tam_pkg::BEAT_W-1:0]    shift_beats;
    logic [herd_tam_pkg::MAX_TILES-1:0] tile_mask;
  } prpg_cfg_t;

  // The slot the sequencer issues at the end of this clock; valid marks an
  // edge at which the forwarding stage takes the PRPG's own TAM.
  typedef struct packed {
    logic                                valid;
    logic                                first;    // first slot of a shift beat
    logic                                capture;  // capture beat, else shift
    logic                                active;   // tile is in the latched mask
    logic [herd_tam_pkg::TILE_IDX_W-1:0] tile;
  } prpg_slot_t;

  // ---------------------------------------------------------------------------
  // Control register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [7:0] PRPG_REG_ID = 8'h00;
  localparam logic [7:0] PRPG_REG_CONFIG = 8'h04;
  localparam logic [7:0] PRPG_REG_CTRL = 8'h08;
  localparam logic [7:0] PRPG_REG_STATUS = 8'h0C;
  localparam logic [7:0] PRPG_REG_ERROR = 8'h10;
  localparam logic [7:0] PRPG_REG_IRQ_EN = 8'h14;
  localparam logic [7:0] PRPG_REG_IRQ_STATUS = 8'h18;
  localparam logic [7:0] PRPG_REG_GEN_CONFIG = 8'h1C;
  localparam logic [7:0] PRPG_REG_SEED = 8'h20;
  localparam logic [7:0] PRPG_REG_PAT_COUNT = 8'h24;
  localparam logic [7:0] PRPG_REG_SHIFT_BEATS = 8'h28;
  localparam logic [7:0] PRPG_REG_TILE_MASK0 = 8'h30;
  localparam logic [7:0] PRPG_REG_TILE_MASK1 = 8'h34;
  localparam logic [7:0] PRPG_REG_LFSR = 8'h40;
  localparam logic [7:0] PRPG_REG_RUN_CYCLES = 8'h60;

  // "PR", major version 1, minor version 0
  localparam logic [31:0] PRPG_ID_VALUE = 32'h5052_0100;

  // CTRL bits (write-only, read as zero)
  localparam int unsigned PRPG_CTRL_START = 0;
  localparam int unsigned PRPG_CTRL_ABORT = 1;

  // STATUS bits (read-only)
  localparam int unsigned PRPG_STATUS_BUSY = 0;
  localparam int unsigned PRPG_STATUS_RUN_END = 1;
  localparam int unsigned PRPG_STATUS_ABORTED = 2;
  localparam int unsigned PRPG_STATUS_ENG_BUSY = 3;

  // ERROR bits (sticky, write one to clear)
  localparam int unsigned PRPG_ERR_START_BUSY = 0;
  localparam int unsigned PRPG_ERR_START_ENGINE = 1;
  localparam int unsigned PRPG_ERR_EMPTY_MASK = 2;
  localparam int unsigned PRPG_ERR_ZERO_COUNT = 3;
  localparam int unsigned PRPG_ERR_ZERO_BEATS = 4;
  localparam int unsigned PRPG_ERR_ZERO_SEED = 5;
  localparam int unsigned PRPG_ERR_COLLISION = 6;
  localparam int unsigned PRPG_ERR_W = 7;

  // IRQ_EN and IRQ_STATUS bits
  localparam int unsigned PRPG_IRQ_DONE = 0;
  localparam int unsigned PRPG_IRQ_ERROR = 1;

endpackage

// herd_tam_tap definitions: controller states, opcodes, decoded instruction
// selects, the CTL_ACCESS register layout and the bridge's no-response limit.
package herd_tam_tap_pkg;

  // ---------------------------------------------------------------------------
  // Controller states, with the encoding of the specification
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TAP_EXIT2_DR   = 4'h0,
    TAP_EXIT1_DR   = 4'h1,
    TAP_SHIFT_DR   = 4'h2,
    TAP_PAUSE_DR   = 4'h3,
    TAP_SELECT_IR  = 4'h4,
    TAP_UPDATE_DR  = 4'h5,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SELECT_DR  = 4'h7,
    TAP_EXIT2_IR   = 4'h8,
    TAP_EXIT1_IR   = 4'h9,
    TAP_SHIFT_IR   = 4'hA,
    TAP_PAUSE_IR   = 4'hB,
    TAP_IDLE       = 4'hC,
    TAP_UPDATE_IR  = 4'hD,
    TAP_CAPTURE_IR = 4'hE,
    TAP_RESET      = 4'hF
  } tap_state_e;

  // ---------------------------------------------------------------------------
  // Instruction register: legal lengths and opcodes (zero-extended to IR_W;
  // BYPASS is all ones at every length, so it is not listed)
  // ---------------------------------------------------------------------------
  localparam int unsigned TAP_IR_W_MIN = 3;
  localparam int unsigned TAP_IR_W_MAX = 8;

  localparam logic [7:0] TAP_OP_EXTEST = 8'h00;
  localparam logic [7:0] TAP_OP_SAMPLE = 8'h01;
  localparam logic [7:0] TAP_OP_IDCODE = 8'h02;
  localparam logic [7:0] TAP_OP_WIR_SCAN = 8'h04;
  localparam logic [7:0] TAP_OP_WDR_SCAN = 8'h05;
  localparam logic [7:0] TAP_OP_CTL_ACCESS = 8'h06;

  // Decoded instruction, one flop per field. Exactly one of bypass, idcode,
  // bsr, wsp and ctl names the data register; extest and select_wir qualify
  // bsr and wsp.
  typedef struct packed {
    logic bypass;
    logic idcode;
    logic bsr;         // pad boundary-scan register (SAMPLE/PRELOAD, EXTEST)
    logic extest;
    logic wsp;         // wrapper daisy chain (WIR_SCAN, WDR_SCAN)
    logic select_wir;
    logic ctl;         // CTL_ACCESS
  } tap_sel_t;

  // IDCODE alone (fields in declaration order: bypass, idcode, bsr, ...)
  localparam tap_sel_t TAP_SEL_IDCODE = 7'b010_0000;

  // ---------------------------------------------------------------------------
  // CTL_ACCESS data register: bit 0 is the first bit in and out
  // ---------------------------------------------------------------------------
  localparam int unsigned CTL_DR_W = 46;

  typedef struct packed {
    logic [31:0] wdata;
    logic [7:0]  adr;
    logic [3:0]  sel;
    logic        we;
    logic        req;    // 1 = Update-DR issues this request
  } ctl_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic [5:0]  reserved;
    logic        short_scan;  // sticky: a request scan of under CTL_DR_W steps
    logic        refused;     // sticky, cleared by the capture that reads it
    logic        busy;
    logic        timeout;
    logic        err;
    logic        ack;
    logic        done;
    logic        zero;        // REQ's position: a capture never arms a request
  } ctl_status_t;

  // Clocks from the issue edge by which ACK or ERR must have been sampled.
  localparam int unsigned CTL_TIMEOUT_CLOCKS = 256;

endpackage

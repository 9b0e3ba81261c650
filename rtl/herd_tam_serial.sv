// herd-tam serial controller: WSC and WSI sequences for the WIR broadcast, the
// raw scan and the wrapper reset, WSO capture, and the external WSC select.
module herd_tam_serial
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input  logic            clk,
    input  logic            rst_n,
    // Command from the control registers
    input  logic            regs_ser_start_i,
    input  ser_cmd_t        regs_ser_cmd_i,
    input  logic     [31:0] regs_ser_din_i,
    input  logic            regs_soft_reset_i,
    input  logic            regs_wsc_ext_i,
    // Status to the control registers
    output logic            ser_busy_o,
    output logic     [31:0] ser_dout_o,
    // Wrapper serial port (daisy chain)
    output wsc_t            wsc_o,
    output logic            wsi_o,
    input  logic            wso_i,
    // External WSC source
    input  wsc_t            ext_wsc_i,
    input  logic            ext_wsi_i,
    output logic            ext_wso_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SCAN_MAX = 1 << SCAN_LEN_W;
  localparam int unsigned WIR_CHAIN_LEN = N_TILES * WIR_W;
  localparam int unsigned SHIFT_MAX = (WIR_CHAIN_LEN > SCAN_MAX) ? WIR_CHAIN_LEN : SCAN_MAX;
  localparam int unsigned SHIFT_IDX_W = $clog2(SHIFT_MAX);
  localparam logic [SHIFT_IDX_W-1:0] WIR_SHIFT_LAST = SHIFT_IDX_W'(WIR_CHAIN_LEN - 1);
  localparam int unsigned RST_CNT_W = (WRSTN_CLOCKS > 1) ? $clog2(WRSTN_CLOCKS) : 1;
  localparam logic [RST_CNT_W-1:0] RST_CNT_LAST = RST_CNT_W'(WRSTN_CLOCKS - 1);

  if (N_TILES < 4 || N_TILES > MAX_TILES) begin : g_bad_n_tiles
    $error("herd_tam_serial: N_TILES must be 4 to 64");
  end

  // The state names the WSC action driven in the current clock.
  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_CAPTURE = 3'd1,
    ST_SHIFT   = 3'd2,
    ST_UPDATE  = 3'd3,
    ST_RESET   = 3'd4
  } ser_state_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  ser_state_e                   ser_state_q;
  ser_state_e                   ser_state_d;
  logic                         ser_busy_q;
  wsc_t                         ser_wsc_q;
  wsc_t                         ser_wsc_d;
  logic       [           31:0] ser_data_q;
  logic       [           31:0] ser_data_d;
  logic                         ser_data_en;
  logic       [           31:0] ser_dout_q;
  logic       [           31:0] ser_dout_d;
  logic                         ser_dout_en;
  logic       [SHIFT_IDX_W-1:0] ser_shift_idx_q;
  logic       [SHIFT_IDX_W-1:0] ser_shift_idx_d;
  logic       [SHIFT_IDX_W-1:0] ser_shift_last_q;
  logic       [SHIFT_IDX_W-1:0] ser_shift_last_d;
  logic                         ser_select_wir_q;
  logic                         ser_select_wir_d;
  logic                         ser_select_wir;
  logic                         ser_do_update_q;
  logic                         ser_do_update_d;
  logic                         ser_scan_q;
  logic                         ser_scan_d;
  logic                         ser_rst_phase_q;
  logic                         ser_rst_phase_d;
  logic       [  RST_CNT_W-1:0] ser_rst_cnt_q;
  logic       [  RST_CNT_W-1:0] ser_rst_cnt_d;
  logic                         ser_rst_en;
  logic                         ser_rst_last;

  logic                         cmd_start;
  logic                         cmd_is_wir;
  logic                         cmd_is_scan;
  logic                         cmd_is_reset;
  ser_state_e                   cmd_first_state;
  logic                         shift_active;
  logic                         shift_done;
  logic                         shift_advance;
  logic                         shift_sample;

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  // The control registers start a command only while this unit is idle and
  // never with the reserved operation; both are also checked here so that a
  // stray pulse cannot disturb a running sequence.
  assign cmd_is_wir = (regs_ser_cmd_i.op == SER_WIR_BCAST);
  assign cmd_is_scan = (regs_ser_cmd_i.op == SER_SCAN);
  assign cmd_is_reset = (regs_ser_cmd_i.op == SER_RESET);
  assign cmd_start = regs_ser_start_i & ~regs_soft_reset_i & (ser_state_q == ST_IDLE) &
      (cmd_is_wir | cmd_is_scan | cmd_is_reset);

  always_comb begin
    if (cmd_is_reset) begin
      cmd_first_state = ST_RESET;
    end else if (cmd_is_scan && regs_ser_cmd_i.capture) begin
      cmd_first_state = ST_CAPTURE;
    end else begin
      cmd_first_state = ST_SHIFT;
    end
  end

  assign shift_active  = (ser_state_q == ST_SHIFT);
  assign shift_done    = shift_active & (ser_shift_idx_q == ser_shift_last_q);
  assign shift_advance = shift_active & ~shift_done;
  // WSO is the wrappers' flop output, stable in the shift clock: sample it at
  // the edge that ends the shift.
  assign shift_sample  = shift_active & ser_scan_q;
  assign ser_rst_last  = ser_rst_phase_q & (ser_rst_cnt_q == RST_CNT_LAST);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_comb begin
    ser_state_d = ser_state_q;
    if (regs_soft_reset_i) begin
      ser_state_d = ST_IDLE;
    end else begin
      unique case (ser_state_q)
        ST_IDLE: begin
          if (cmd_start) begin
            ser_state_d = cmd_first_state;
          end
        end
        ST_CAPTURE: ser_state_d = ST_SHIFT;
        ST_SHIFT: begin
          if (shift_done && ser_do_update_q) begin
            ser_state_d = ST_UPDATE;
          end else if (shift_done) begin
            ser_state_d = ST_IDLE;
          end
        end
        ST_UPDATE: ser_state_d = ST_IDLE;
        ST_RESET: begin
          if (ser_rst_last) begin
            ser_state_d = ST_IDLE;
          end
        end
        default: ser_state_d = ST_IDLE;
      endcase
    end
  end

  // Command fields latched at start, so later register writes cannot change a
  // running sequence.
  assign ser_shift_last_d = cmd_is_wir ? WIR_SHIFT_LAST : SHIFT_IDX_W'(regs_ser_cmd_i.length_m1);
  assign ser_select_wir_d = cmd_is_wir | (cmd_is_scan & ~regs_ser_cmd_i.target_dr);
  assign ser_do_update_d  = cmd_is_wir | (cmd_is_scan & regs_ser_cmd_i.update);
  assign ser_scan_d       = cmd_is_scan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_shift_last_q <= '0;
      ser_select_wir_q <= 1'b0;
      ser_do_update_q  <= 1'b0;
      ser_scan_q       <= 1'b0;
    end else if (cmd_start) begin
      ser_shift_last_q <= ser_shift_last_d;
      ser_select_wir_q <= ser_select_wir_d;
      ser_do_update_q  <= ser_do_update_d;
      ser_scan_q       <= ser_scan_d;
    end
  end

  // Shift index: shift i of the command is the clock with index i.
  assign ser_shift_idx_d = cmd_start ? '0 : (ser_shift_idx_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_shift_idx_q <= '0;
    end else if (cmd_start | shift_advance) begin
      ser_shift_idx_q <= ser_shift_idx_d;
    end
  end

  // Shift data: bit 0 is WSI in the current shift clock. The WIR broadcast
  // repeats the opcode every four shifts, so every tile ends with it.
  assign ser_data_en = cmd_start | shift_advance;

  always_comb begin
    if (cmd_start) begin
      ser_data_d = cmd_is_wir ? {(32 / WIR_W) {regs_ser_cmd_i.opcode}} : regs_ser_din_i;
    end else begin
      ser_data_d = {ser_data_q[0], ser_data_q[31:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_data_q <= '0;
    end else if (ser_data_en) begin
      ser_data_q <= ser_data_d;
    end
  end

  // Received bits: cleared at every command start, so bits at or above
  // LENGTH read 0; only a scan records WSO.
  assign ser_dout_en = cmd_start | shift_sample;

  always_comb begin
    ser_dout_d = ser_dout_q;
    if (cmd_start) begin
      ser_dout_d = '0;
    end else begin
      ser_dout_d[ser_shift_idx_q[SCAN_LEN_W-1:0]] = wso_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_dout_q <= '0;
    end else if (ser_dout_en) begin
      ser_dout_q <= ser_dout_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WRSTN: low for WRSTN_CLOCKS clocks after a wrapper reset command starts or
  // a soft reset arrives; a soft reset stops any command and restarts the count.
  // ---------------------------------------------------------------------------
  assign ser_rst_en = regs_soft_reset_i | (cmd_start & cmd_is_reset) | ser_rst_phase_q;

  always_comb begin
    if (regs_soft_reset_i || (cmd_start && cmd_is_reset)) begin
      ser_rst_phase_d = 1'b1;
      ser_rst_cnt_d   = '0;
    end else begin
      ser_rst_phase_d = ser_rst_phase_q & ~ser_rst_last;
      ser_rst_cnt_d   = ser_rst_last ? '0 : (ser_rst_cnt_q + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_rst_phase_q <= 1'b0;
      ser_rst_cnt_q   <= '0;
    end else if (ser_rst_en) begin
      ser_rst_phase_q <= ser_rst_phase_d;
      ser_rst_cnt_q   <= ser_rst_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WSC drive flops: the bundle for the next clock is decoded from the next
  // state, so every WSC signal leaves this unit from a flop.
  // ---------------------------------------------------------------------------
  assign ser_select_wir = cmd_start ? ser_select_wir_d : ser_select_wir_q;

  always_comb begin
    ser_wsc_d       = WSC_IDLE;
    ser_wsc_d.wrstn = ~ser_rst_phase_d;
    unique case (ser_state_d)
      ST_CAPTURE: begin
        ser_wsc_d.select_wir = ser_select_wir;
        ser_wsc_d.capture_wr = 1'b1;
      end
      ST_SHIFT: begin
        ser_wsc_d.select_wir = ser_select_wir;
        ser_wsc_d.shift_wr   = 1'b1;
      end
      ST_UPDATE: begin
        ser_wsc_d.select_wir = ser_select_wir;
        ser_wsc_d.update_wr  = 1'b1;
      end
      default: begin
        ser_wsc_d.select_wir = 1'b0;
      end
    endcase
  end

  // WRSTN resets low: the wrappers see reset while the engine is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_state_q <= ST_IDLE;
      ser_busy_q  <= 1'b0;
      ser_wsc_q   <= '0;
    end else begin
      ser_state_q <= ser_state_d;
      ser_busy_q  <= (ser_state_d != ST_IDLE);
      ser_wsc_q   <= ser_wsc_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WSC source select. The engine's WRSTN still reaches the wrappers when the
  // external source is selected, so a pin or soft reset always returns every
  // wrapper to NORMAL.
  // ---------------------------------------------------------------------------
  always_comb begin
    if (regs_wsc_ext_i) begin
      wsc_o       = ext_wsc_i;
      wsc_o.wrstn = ext_wsc_i.wrstn & ser_wsc_q.wrstn;
      wsi_o       = ext_wsi_i;
    end else begin
      wsc_o = ser_wsc_q;
      wsi_o = ser_data_q[0];
    end
  end

  assign ext_wso_o  = wso_i;
  assign ser_busy_o = ser_busy_q;
  assign ser_dout_o = ser_dout_q;

endmodule

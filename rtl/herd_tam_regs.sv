// herd-tam control slave: Wishbone B4 pipelined register file, START and serial
// command checks, sticky error bits and the level interrupt.
module herd_tam_regs
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned CHAIN_LEN   = 256,
    parameter int unsigned TAM_LATENCY = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Control slave, Wishbone B4 pipelined
    input  logic                          ctl_cyc_i,
    input  logic                          ctl_stb_i,
    input  logic                          ctl_we_i,
    // Bits 1:0 of the byte address are ignored: every register is a word.
    input  logic         [ CTL_ADR_W-1:0] ctl_adr_i,
    input  logic         [          31:0] ctl_dat_i,
    input  logic         [           3:0] ctl_sel_i,
    output logic         [          31:0] ctl_dat_o,
    output logic                          ctl_ack_o,
    output logic                          ctl_err_o,
    output logic                          ctl_stall_o,
    // Run control
    output run_cfg_t                      regs_cfg_o,
    output logic                          regs_run_start_o,
    output logic                          regs_run_abort_o,
    output logic                          regs_soft_reset_o,
    // Serial control
    output logic                          regs_ser_start_o,
    output ser_cmd_t                      regs_ser_cmd_o,
    output logic         [          31:0] regs_ser_din_o,
    output logic                          regs_wsc_ext_o,
    output logic         [TILE_IDX_W-1:0] regs_diag_index_o,
    // Sequencer status
    input  logic                          seq_run_busy_i,
    input  logic                          seq_run_end_i,
    input  logic                          seq_run_aborted_i,
    input  logic                          seq_run_stopped_i,
    input  abort_cause_e                  seq_abort_cause_i,
    input  logic         [          31:0] seq_run_cycles_i,
    input  logic         [          31:0] seq_stall_cycles_i,
    // Fetch status
    input  logic                          fetch_err_i,
    input  logic                          fetch_timeout_i,
    input  logic         [          31:0] fetch_regs_fail_addr_i,
    // Checker status
    input  logic         [   N_TILES-1:0] chk_active_map_i,
    input  logic         [   N_TILES-1:0] chk_fail_map_i,
    input  logic         [   N_TILES-1:0] chk_abort_map_i,
    input  logic         [   N_TILES-1:0] chk_done_map_i,
    input  logic         [   N_TILES-1:0] chk_stop_map_i,
    input  ctx_t                          chk_diag_ctx_i,
    // Serial controller status
    input  logic                          ser_busy_i,
    input  logic         [          31:0] ser_dout_i,
    // Interrupt
    output logic                          irq_o
);

  // ---------------------------------------------------------------------------
  // Elaboration checks and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFT_BEATS_RESET_INT = (CHAIN_LEN + TAM_W - 1) / TAM_W;
  localparam logic [BEAT_W-1:0] SHIFT_BEATS_RESET = BEAT_W'(SHIFT_BEATS_RESET_INT);
  localparam logic [31:0] CONFIG_VALUE = {
    16'(CHAIN_LEN), 2'b00, 2'(TAM_LATENCY), 4'(TAM_W), 8'(N_TILES)
  };
  // The serial unit holds WRSTN low for WRSTN_CLOCKS clocks from the edge
  // that ends the soft reset pulse; a serial command or a run started before
  // then would reach wrappers still held in reset.
  localparam int unsigned WRST_CNT_W = $clog2(WRSTN_CLOCKS + 1);
  localparam logic [WRST_CNT_W-1:0] WRST_HOLD_CLOCKS = WRST_CNT_W'(WRSTN_CLOCKS);

  if (N_TILES < 4 || N_TILES > MAX_TILES) begin : g_bad_n_tiles
    $error("herd_tam_regs: N_TILES must be 4 to 64");
  end
  if (TAM_W < 1 || TAM_W > MAX_TAM_W) begin : g_bad_tam_w
    $error("herd_tam_regs: TAM_W must be 1 to 8");
  end
  if (TAM_LATENCY > MAX_TAM_LATENCY) begin : g_bad_tam_latency
    $error("herd_tam_regs: TAM_LATENCY must be 0 to 3");
  end
  if (CHAIN_LEN < 1 || SHIFT_BEATS_RESET_INT >= (1 << BEAT_W)) begin : g_bad_chain_len
    $error("herd_tam_regs: ceil(CHAIN_LEN / TAM_W) must be 1 to 4095");
  end

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic                          ctl_accept;
  logic         [ CTL_ADR_W-1:0] ctl_offset;
  logic                          ctl_hit;
  logic                          ctl_wr;
  logic                          ctl_rd;
  logic         [          31:0] ctl_rd_data;

  // Register write strobes (accepted write to the register's offset)
  logic                          wr_ctrl;
  logic                          wr_error;
  logic                          wr_irq_en;
  logic                          wr_irq_status;
  logic                          wr_pat_base;
  logic                          wr_pat_count;
  logic                          wr_shift_beats;
  logic                          wr_run_mode;
  logic                          wr_tile_mask0;
  logic                          wr_tile_mask1;
  logic                          wr_fetch_timeout;
  logic                          wr_fail_skip;
  logic                          wr_diag_index;
  logic                          wr_ser_cmd;
  logic                          wr_ser_din;
  logic                          wr_wsc_sel;

  // Register state
  logic                          ctl_ack_q;
  logic                          ctl_err_q;
  logic                          ctl_stall_q;
  logic         [          31:0] ctl_dat_q;
  logic         [     ERR_W-1:0] error_q;
  logic         [           1:0] irq_en_q;
  logic                          irq_done_q;
  logic                          run_end_q;
  logic                          run_aborted_q;
  logic                          run_stopped_q;
  abort_cause_e                  run_cause_q;
  logic         [          31:2] pat_base_q;
  logic         [     PAT_W-1:0] pat_count_q;
  logic         [    BEAT_W-1:0] shift_beats_q;
  logic         [           1:0] run_mode_q;
  logic         [   N_TILES-1:0] tile_mask_q;
  logic         [          15:0] fetch_timeout_q;
  logic         [          15:0] fail_skip_q;
  logic         [TILE_IDX_W-1:0] diag_index_q;
  ser_cmd_t                      ser_cmd_q;
  logic         [          31:0] ser_din_q;
  logic                          wsc_ext_q;
  logic                          run_start_q;
  logic                          run_abort_q;
  logic                          soft_reset_q;
  logic                          soft_reset_pend_q;
  logic                          ser_start_q;
  logic         [WRST_CNT_W-1:0] wrst_hold_q;

  // Write data merged under the byte enables
  logic         [          31:0] ctl_wr_bits;
  logic         [           1:0] wr_irq_en_value;
  logic         [          31:2] wr_pat_base_value;
  logic         [     PAT_W-1:0] wr_pat_count_value;
  logic         [    BEAT_W-1:0] wr_shift_beats_value;
  logic         [           1:0] wr_run_mode_value;
  logic         [   N_TILES-1:0] wr_tile_mask_value;
  logic         [          15:0] wr_fetch_timeout_value;
  logic         [          15:0] wr_fail_skip_value;
  logic         [TILE_IDX_W-1:0] wr_diag_index_value;
  logic         [          31:0] wr_ser_din_word;
  logic                          wr_wsc_sel_value;
  ser_cmd_t                      ser_cmd_new;

  // Live views widened to the register width
  logic         [ MAX_TILES-1:0] tile_mask_wide;
  logic         [ MAX_TILES-1:0] active_map_wide;
  logic         [ MAX_TILES-1:0] fail_map_wide;
  logic         [ MAX_TILES-1:0] abort_map_wide;
  logic         [ MAX_TILES-1:0] done_map_wide;
  logic         [ MAX_TILES-1:0] stop_map_wide;

  // Command checks
  logic         [           2:0] ctrl_cmd;
  logic                          ctrl_abort;
  logic                          ctrl_soft_reset;
  logic                          ctrl_start;
  logic                          soft_reset_req;
  logic                          soft_reset_go;
  logic                          soft_reset_busy;
  logic                          run_busy;
  logic                          ser_busy;
  logic                          start_cfg_bad;
  logic                          start_busy_err;
  logic                          start_cfg_err;
  logic                          start_legal;
  logic                          ser_refuse;
  logic                          ser_refused_err;
  logic                          ser_legal;
  logic                          wsc_change;
  logic                          wsc_refused_err;
  logic                          wsc_write_en;
  logic         [     ERR_W-1:0] error_set;
  logic         [     ERR_W-1:0] error_clr;
  logic                          error_en;
  logic                          irq_done_clr;
  logic                          irq_done_en;

  // Byte-lane write: the bits of lanes whose ctl_sel_i bit is set take the
  // write data, the others keep their value.
  function automatic logic [31:0] sel_merge(
      input logic [31:0] old_word, input logic [31:0] new_word, input logic [31:0] lane_bits);
    return (old_word & ~lane_bits) | (new_word & lane_bits);
  endfunction

  // SER_CMD register image of the command struct.
  function automatic logic [31:0] ser_cmd_word(input ser_cmd_t cmd);
    logic [31:0] word;
    word        = '0;
    word[1:0]   = cmd.op;
    word[2]     = cmd.target_dr;
    word[3]     = cmd.capture;
    word[4]     = cmd.update;
    word[12:8]  = cmd.length_m1;
    word[19:16] = cmd.opcode;
    return word;
  endfunction

  // A request is accepted in a clock with CYC, STB and no stall; bits 1:0 of
  // the byte address are ignored.
  assign ctl_accept = ctl_cyc_i & ctl_stb_i & ~ctl_stall_q;
  assign ctl_offset = {ctl_adr_i[CTL_ADR_W-1:2], 2'b00};
  assign ctl_wr     = ctl_accept & ctl_we_i;
  assign ctl_rd     = ctl_accept & ~ctl_we_i;

  always_comb begin
    unique case (ctl_offset)
      REG_ID, REG_CONFIG, REG_CTRL, REG_STATUS, REG_ERROR, REG_IRQ_EN, REG_IRQ_STATUS,
      REG_PAT_BASE, REG_PAT_COUNT, REG_SHIFT_BEATS, REG_RUN_MODE, REG_TILE_MASK0,
      REG_TILE_MASK1, REG_FETCH_TIMEOUT, REG_FAIL_SKIP, REG_FAIL_MAP0, REG_FAIL_MAP1,
      REG_ABORT_MAP0, REG_ABORT_MAP1, REG_DONE_MAP0, REG_DONE_MAP1, REG_ACTIVE_MAP0,
      REG_ACTIVE_MAP1, REG_RUN_CYCLES, REG_STALL_CYCLES, REG_FAIL_ADDR, REG_DIAG_INDEX,
      REG_DIAG_CTX0, REG_DIAG_CTX1, REG_DIAG_CTX2, REG_SER_CMD, REG_SER_DIN, REG_SER_DOUT,
      REG_WSC_SEL, REG_STOP_MAP0, REG_STOP_MAP1:
      ctl_hit = 1'b1;
      default: ctl_hit = 1'b0;
    endcase
  end

  assign wr_ctrl = ctl_wr & (ctl_offset == REG_CTRL);
  assign wr_error = ctl_wr & (ctl_offset == REG_ERROR);
  assign wr_irq_en = ctl_wr & (ctl_offset == REG_IRQ_EN);
  assign wr_irq_status = ctl_wr & (ctl_offset == REG_IRQ_STATUS);
  assign wr_pat_base = ctl_wr & (ctl_offset == REG_PAT_BASE);
  assign wr_pat_count = ctl_wr & (ctl_offset == REG_PAT_COUNT);
  assign wr_shift_beats = ctl_wr & (ctl_offset == REG_SHIFT_BEATS);
  assign wr_run_mode = ctl_wr & (ctl_offset == REG_RUN_MODE);
  assign wr_tile_mask0 = ctl_wr & (ctl_offset == REG_TILE_MASK0);
  assign wr_tile_mask1 = ctl_wr & (ctl_offset == REG_TILE_MASK1);
  assign wr_fetch_timeout = ctl_wr & (ctl_offset == REG_FETCH_TIMEOUT);
  assign wr_fail_skip = ctl_wr & (ctl_offset == REG_FAIL_SKIP);
  assign wr_diag_index = ctl_wr & (ctl_offset == REG_DIAG_INDEX);
  assign wr_ser_cmd = ctl_wr & (ctl_offset == REG_SER_CMD);
  assign wr_ser_din = ctl_wr & (ctl_offset == REG_SER_DIN);
  assign wr_wsc_sel = ctl_wr & (ctl_offset == REG_WSC_SEL);

  // ---------------------------------------------------------------------------
  // Merged write data
  // ---------------------------------------------------------------------------
  assign tile_mask_wide = MAX_TILES'(tile_mask_q);
  assign active_map_wide = MAX_TILES'(chk_active_map_i);
  assign fail_map_wide = MAX_TILES'(chk_fail_map_i);
  assign abort_map_wide = MAX_TILES'(chk_abort_map_i);
  assign done_map_wide = MAX_TILES'(chk_done_map_i);
  assign stop_map_wide = MAX_TILES'(chk_stop_map_i);

  assign ctl_wr_bits = {{8{ctl_sel_i[3]}}, {8{ctl_sel_i[2]}}, {8{ctl_sel_i[1]}}, {8{ctl_sel_i[0]}}};

  // Each register's new value is its register image merged with the write
  // data, then cut to the stored field.
  assign wr_irq_en_value = 2'(sel_merge(32'(irq_en_q), ctl_dat_i, ctl_wr_bits));
  assign wr_pat_base_value = 30'(sel_merge({pat_base_q, 2'b00}, ctl_dat_i, ctl_wr_bits) >> 2);
  assign wr_pat_count_value = PAT_W'(sel_merge(32'(pat_count_q), ctl_dat_i, ctl_wr_bits));
  assign wr_shift_beats_value = BEAT_W'(sel_merge(32'(shift_beats_q), ctl_dat_i, ctl_wr_bits));
  assign wr_run_mode_value = 2'(sel_merge(32'(run_mode_q), ctl_dat_i, ctl_wr_bits));
  assign wr_fetch_timeout_value = 16'(sel_merge(32'(fetch_timeout_q), ctl_dat_i, ctl_wr_bits));
  assign wr_fail_skip_value = 16'(sel_merge(32'(fail_skip_q), ctl_dat_i, ctl_wr_bits));
  assign wr_diag_index_value = TILE_IDX_W'(sel_merge(32'(diag_index_q), ctl_dat_i, ctl_wr_bits));
  assign wr_ser_din_word = sel_merge(ser_din_q, ctl_dat_i, ctl_wr_bits);
  assign wr_wsc_sel_value = 1'(sel_merge(32'(wsc_ext_q), ctl_dat_i, ctl_wr_bits));

  // Every SER_CMD field lies within one byte lane.
  always_comb begin
    ser_cmd_new = ser_cmd_q;
    if (ctl_sel_i[0]) begin
      ser_cmd_new.op        = ser_op_e'(ctl_dat_i[1:0]);
      ser_cmd_new.target_dr = ctl_dat_i[2];
      ser_cmd_new.capture   = ctl_dat_i[3];
      ser_cmd_new.update    = ctl_dat_i[4];
    end
    if (ctl_sel_i[1]) begin
      ser_cmd_new.length_m1 = ctl_dat_i[12:8];
    end
    if (ctl_sel_i[2]) begin
      ser_cmd_new.opcode = ctl_dat_i[19:16];
    end
  end

  // TILE_MASK0 and TILE_MASK1 are the two halves of one mask; only its low
  // N_TILES bits are stored.
  assign wr_tile_mask_value = N_TILES'({
    sel_merge(tile_mask_wide[63:32], ctl_dat_i, wr_tile_mask1 ? ctl_wr_bits : 32'h0),
    sel_merge(tile_mask_wide[31:0], ctl_dat_i, wr_tile_mask0 ? ctl_wr_bits : 32'h0)
  });

  // ---------------------------------------------------------------------------
  // START, ABORT, SOFT_RESET and serial command checks
  // ---------------------------------------------------------------------------
  // ABORT or SOFT_RESET in the same write as START wins: START is ignored.
  assign ctrl_cmd = wr_ctrl ? (ctl_dat_i[2:0] & {3{ctl_sel_i[0]}}) : 3'b000;
  assign ctrl_soft_reset = ctrl_cmd[CTRL_SOFT_RESET];
  assign ctrl_abort = ctrl_cmd[CTRL_ABORT] | ctrl_soft_reset;
  assign ctrl_start = ctrl_cmd[CTRL_START] & ~ctrl_abort;

  // SOFT_RESET aborts a run at once, but its wrapper reset waits until no run
  // is busy: WRSTN must not return a wrapper to NORMAL before every slot in
  // flight has sampled its WPO. The pulse is set at the aborted run's end
  // edge, or at the accept edge when idle; a SOFT_RESET accepted while one is
  // pending merges with it, one accepted in the pulse clock gets a pulse of
  // its own two clocks later.
  assign soft_reset_req = ctrl_soft_reset | soft_reset_pend_q;
  assign soft_reset_go = soft_reset_req & ~soft_reset_q & (~run_busy | seq_run_end_i);
  // From the SOFT_RESET accept until the WRSTN pulse has ended the wrappers
  // are being reset: the serial port reads busy.
  assign soft_reset_busy = soft_reset_pend_q | soft_reset_q | (wrst_hold_q != '0);

  // Busy includes a start pulse not yet seen by the unit it starts.
  assign run_busy = seq_run_busy_i | run_start_q;
  assign ser_busy = ser_busy_i | ser_start_q | soft_reset_busy;

  assign start_cfg_bad = (tile_mask_q == '0) | (pat_count_q == '0) | (shift_beats_q == '0);
  assign start_busy_err = ctrl_start & (run_busy | ser_busy);
  assign start_cfg_err = ctrl_start & ~(run_busy | ser_busy) & start_cfg_bad;
  assign start_legal = ctrl_start & ~(run_busy | ser_busy) & ~start_cfg_bad;

  // A SER_CMD write always stores the value; it starts the command only when
  // nothing else owns the WSC and the operation is defined.
  assign ser_refuse = run_busy | ser_busy | wsc_ext_q | (ser_cmd_new.op == SER_RESERVED);
  assign ser_refused_err = wr_ser_cmd & ser_refuse;
  assign ser_legal = wr_ser_cmd & ~ser_refuse;

  // The WSC source may only change while neither a run nor a serial command
  // is busy; a write of the current value is no change and always passes.
  assign wsc_change = wr_wsc_sel & (wr_wsc_sel_value != wsc_ext_q);
  assign wsc_refused_err = wsc_change & (run_busy | ser_busy);
  assign wsc_write_en = wsc_change & ~(run_busy | ser_busy);

  // ---------------------------------------------------------------------------
  // Error, interrupt and run status
  // ---------------------------------------------------------------------------
  always_comb begin
    error_set                      = '0;
    error_set[ERR_FETCH]           = fetch_err_i;
    error_set[ERR_TIMEOUT]         = fetch_timeout_i;
    error_set[ERR_START_BUSY]      = start_busy_err;
    error_set[ERR_START_CONFIG]    = start_cfg_err;
    error_set[ERR_SER_REFUSED]     = ser_refused_err;
    error_set[ERR_WSC_SEL_REFUSED] = wsc_refused_err;
  end

  // A new event wins over a write-one-to-clear in the same clock.
  assign error_clr    = wr_error ? (ctl_dat_i[ERR_W-1:0] & {ERR_W{ctl_sel_i[0]}}) : '0;
  assign error_en     = wr_error | (error_set != '0);

  assign irq_done_clr = wr_irq_status & ctl_sel_i[0] & ctl_dat_i[IRQ_DONE];
  assign irq_done_en  = irq_done_clr | seq_run_end_i;


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_en) begin
      error_q <= (error_q & ~error_clr) | error_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done_q <= 1'b0;
    end else if (irq_done_en) begin
      irq_done_q <= seq_run_end_i;
    end
  end

  // START clears the run outcome; the end of a run records it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_end_q     <= 1'b0;
      run_aborted_q <= 1'b0;
      run_stopped_q <= 1'b0;
      run_cause_q   <= CAUSE_NONE;
    end else if (seq_run_end_i) begin
      run_end_q     <= 1'b1;
      run_aborted_q <= seq_run_aborted_i;
      run_stopped_q <= seq_run_stopped_i;
      run_cause_q   <= seq_abort_cause_i;
    end else if (start_legal) begin
      run_end_q     <= 1'b0;
      run_aborted_q <= 1'b0;
      run_stopped_q <= 1'b0;
      run_cause_q   <= CAUSE_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Command pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start_q       <= 1'b0;
      run_abort_q       <= 1'b0;
      soft_reset_q      <= 1'b0;
      soft_reset_pend_q <= 1'b0;
      ser_start_q       <= 1'b0;
    end else begin
      run_start_q       <= start_legal;
      run_abort_q       <= ctrl_abort;
      soft_reset_q      <= soft_reset_go;
      soft_reset_pend_q <= soft_reset_req & ~soft_reset_go;
      ser_start_q       <= ser_legal;
    end
  end

  // Counts the clocks in which the serial controller's WRSTN is low after a
  // soft reset pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrst_hold_q <= '0;
    end else if (soft_reset_q) begin
      wrst_hold_q <= WRST_HOLD_CLOCKS;
    end else if (wrst_hold_q != '0) begin
      wrst_hold_q <= wrst_hold_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q <= '0;
    end else if (wr_irq_en) begin
      irq_en_q <= wr_irq_en_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_base_q <= '0;
    end else if (wr_pat_base) begin
      pat_base_q <= wr_pat_base_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_count_q <= '0;
    end else if (wr_pat_count) begin
      pat_count_q <= wr_pat_count_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_beats_q <= SHIFT_BEATS_RESET;
    end else if (wr_shift_beats) begin
      shift_beats_q <= wr_shift_beats_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_mode_q <= '0;
    end else if (wr_run_mode) begin
      run_mode_q <= wr_run_mode_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_mask_q <= '0;
    end else if (wr_tile_mask0 | wr_tile_mask1) begin
      tile_mask_q <= wr_tile_mask_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_timeout_q <= '0;
    end else if (wr_fetch_timeout) begin
      fetch_timeout_q <= wr_fetch_timeout_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_skip_q <= '0;
    end else if (wr_fail_skip) begin
      fail_skip_q <= wr_fail_skip_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_index_q <= '0;
    end else if (wr_diag_index) begin
      diag_index_q <= wr_diag_index_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_cmd_q <= '0;
    end else if (wr_ser_cmd) begin
      ser_cmd_q <= ser_cmd_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_din_q <= '0;
    end else if (wr_ser_din) begin
      ser_din_q <= wr_ser_din_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsc_ext_q <= 1'b0;
    end else if (wsc_write_en) begin
      wsc_ext_q <= wr_wsc_sel_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and termination
  // ---------------------------------------------------------------------------
  always_comb begin
    ctl_rd_data = '0;
    unique case (ctl_offset)
      REG_ID:            ctl_rd_data = ID_VALUE;
      REG_CONFIG:        ctl_rd_data = CONFIG_VALUE;
      REG_CTRL:          ctl_rd_data = '0;
      REG_STATUS: begin
        ctl_rd_data[STATUS_RUN_BUSY]     = run_busy;
        ctl_rd_data[STATUS_SER_BUSY]     = ser_busy;
        ctl_rd_data[STATUS_RUN_END]      = run_end_q;
        ctl_rd_data[STATUS_ABORTED]      = run_aborted_q;
        ctl_rd_data[STATUS_CAUSE_LSB+:2] = run_cause_q;
        ctl_rd_data[STATUS_ANY_FAIL]     = |chk_fail_map_i;
        ctl_rd_data[STATUS_WSC_EXT]      = wsc_ext_q;
        ctl_rd_data[STATUS_STOPPED]      = run_stopped_q;
      end
      REG_ERROR:         ctl_rd_data[ERR_W-1:0] = error_q;
      REG_IRQ_EN:        ctl_rd_data[1:0] = irq_en_q;
      REG_IRQ_STATUS: begin
        ctl_rd_data[IRQ_DONE]  = irq_done_q;
        ctl_rd_data[IRQ_ERROR] = |error_q;
      end
      REG_PAT_BASE:      ctl_rd_data = {pat_base_q, 2'b00};
      REG_PAT_COUNT:     ctl_rd_data[PAT_W-1:0] = pat_count_q;
      REG_SHIFT_BEATS:   ctl_rd_data[BEAT_W-1:0] = shift_beats_q;
      REG_RUN_MODE:      ctl_rd_data[1:0] = run_mode_q;
      REG_TILE_MASK0:    ctl_rd_data = tile_mask_wide[31:0];
      REG_TILE_MASK1:    ctl_rd_data = tile_mask_wide[63:32];
      REG_FETCH_TIMEOUT: ctl_rd_data[15:0] = fetch_timeout_q;
      REG_FAIL_SKIP:     ctl_rd_data[15:0] = fail_skip_q;
      REG_FAIL_MAP0:     ctl_rd_data = fail_map_wide[31:0];
      REG_FAIL_MAP1:     ctl_rd_data = fail_map_wide[63:32];
      REG_ABORT_MAP0:    ctl_rd_data = abort_map_wide[31:0];
      REG_ABORT_MAP1:    ctl_rd_data = abort_map_wide[63:32];
      REG_DONE_MAP0:     ctl_rd_data = done_map_wide[31:0];
      REG_DONE_MAP1:     ctl_rd_data = done_map_wide[63:32];
      REG_ACTIVE_MAP0:   ctl_rd_data = active_map_wide[31:0];
      REG_ACTIVE_MAP1:   ctl_rd_data = active_map_wide[63:32];
      REG_RUN_CYCLES:    ctl_rd_data = seq_run_cycles_i;
      REG_STALL_CYCLES:  ctl_rd_data = seq_stall_cycles_i;
      REG_FAIL_ADDR:     ctl_rd_data = fetch_regs_fail_addr_i;
      REG_DIAG_INDEX:    ctl_rd_data[TILE_IDX_W-1:0] = diag_index_q;
      // While a run is busy the context RAM's read port belongs to the checker.
      REG_DIAG_CTX0: begin
        if (!run_busy) begin
          ctl_rd_data[PAT_W-1:0]  = chk_diag_ctx_i.first_pattern;
          ctl_rd_data[16+:BEAT_W] = chk_diag_ctx_i.first_beat;
          ctl_rd_data[31]         = chk_diag_ctx_i.fail;
        end
      end
      REG_DIAG_CTX1: begin
        if (!run_busy) begin
          ctl_rd_data[7:0]   = chk_diag_ctx_i.first_mask;
          ctl_rd_data[15:8]  = chk_diag_ctx_i.fail_union;
          ctl_rd_data[31:16] = chk_diag_ctx_i.fail_count;
        end
      end
      REG_DIAG_CTX2: begin
        if (!run_busy) begin
          ctl_rd_data[0] = chk_diag_ctx_i.first_valid;
        end
      end
      REG_SER_CMD:       ctl_rd_data = ser_cmd_word(ser_cmd_q);
      REG_SER_DIN:       ctl_rd_data = ser_din_q;
      REG_SER_DOUT:      ctl_rd_data = ser_dout_i;
      REG_WSC_SEL:       ctl_rd_data[0] = wsc_ext_q;
      REG_STOP_MAP0:     ctl_rd_data = stop_map_wide[31:0];
      REG_STOP_MAP1:     ctl_rd_data = stop_map_wide[63:32];
      default:           ctl_rd_data = '0;
    endcase
  end

  // Every accepted request terminates in the next clock: ACK inside the map,
  // ERR outside it. The stall lets the checker's registered context read
  // catch up before the next access is accepted: with the new DIAG_INDEX tile
  // after its write, and after a run's end edge with the DIAG_INDEX tile in
  // place of the last pipeline read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ack_q   <= 1'b0;
      ctl_err_q   <= 1'b0;
      ctl_stall_q <= 1'b0;
    end else begin
      ctl_ack_q   <= ctl_accept & ctl_hit;
      ctl_err_q   <= ctl_accept & ~ctl_hit;
      ctl_stall_q <= wr_diag_index | seq_run_end_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_dat_q <= '0;
    end else if (ctl_accept) begin
      ctl_dat_q <= (ctl_rd & ctl_hit) ? ctl_rd_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ctl_dat_o = ctl_dat_q;
  assign ctl_ack_o = ctl_ack_q;
  assign ctl_err_o = ctl_err_q;
  assign ctl_stall_o = ctl_stall_q;

  assign regs_cfg_o.pat_base = {pat_base_q, 2'b00};
  assign regs_cfg_o.pat_count = pat_count_q;
  assign regs_cfg_o.shift_beats = shift_beats_q;
  assign regs_cfg_o.outward = run_mode_q[RUN_MODE_OUTWARD];
  assign regs_cfg_o.stop_on_fail = run_mode_q[RUN_MODE_STOP_ON_FAIL];
  assign regs_cfg_o.fetch_timeout = fetch_timeout_q;
  assign regs_cfg_o.fail_skip = fail_skip_q;
  assign regs_cfg_o.tile_mask = tile_mask_wide;

  assign regs_run_start_o = run_start_q;
  assign regs_run_abort_o = run_abort_q;
  assign regs_soft_reset_o = soft_reset_q;
  assign regs_ser_start_o = ser_start_q;
  assign regs_ser_cmd_o = ser_cmd_q;
  assign regs_ser_din_o = ser_din_q;
  assign regs_wsc_ext_o = wsc_ext_q;
  assign regs_diag_index_o = diag_index_q;

  assign irq_o = (irq_done_q & irq_en_q[IRQ_DONE]) | ((|error_q) & irq_en_q[IRQ_ERROR]);

  // Byte lanes within a word are selected by ctl_sel_i, not by the address.
  logic unused_adr_bits;
  assign unused_adr_bits = ^ctl_adr_i[1:0];

endmodule

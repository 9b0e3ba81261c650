// Unit test of herd_tam_regs alone: reset values, access types, byte enables,
// write-one-to-clear, ERR on unmapped offsets, pipelined accesses, DIAG_INDEX
// stall, START / SER_CMD / WSC_SEL refusals, status (stopped runs included)
// and interrupt. The other engine units are replaced by small behavioural
// models driven by this bench.
module tb_regs #(
    parameter int N_TILES = 16,
    parameter int TAM_W = 8,
    parameter int CHAIN_LEN = 256,
    parameter int TAM_LATENCY = 0
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SHIFT_BEATS_RESET = ((CHAIN_LEN + TAM_W - 1) / TAM_W) & 32'hFFF;
  localparam logic [63:0] TILE_BITS = (N_TILES >= 64) ? {64{1'b1}} : ((64'd1 << N_TILES) - 64'd1);

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  // Control bus
  logic ctl_cyc, ctl_stb, ctl_we, ctl_ack, ctl_err, ctl_stall;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_wdat, ctl_rdat;
  logic [3:0] ctl_sel;

  // Unit outputs
  run_cfg_t regs_cfg;
  logic regs_run_start, regs_run_abort, regs_soft_reset;
  logic regs_ser_start;
  ser_cmd_t regs_ser_cmd;
  logic [31:0] regs_ser_din;
  logic regs_wsc_ext;
  logic [5:0] regs_diag_index;
  logic irq;

  // Unit inputs, driven by this bench
  logic seq_run_busy, seq_run_end, seq_run_aborted, seq_run_stopped;
  abort_cause_e seq_abort_cause;
  logic [31:0] seq_run_cycles = 32'h0, seq_stall_cycles = 32'h0;
  logic fetch_err = 1'b0, fetch_timeout = 1'b0;
  logic [31:0] fetch_fail_addr = 32'h0;
  logic [N_TILES-1:0] active_map = '0, fail_map = '0, abort_map = '0, done_map = '0;
  logic [N_TILES-1:0] stop_map = '0;
  ctx_t diag_ctx;
  logic ser_busy;
  logic [31:0] ser_dout = 32'h0;

  wb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (ctl_cyc),
      .stb_o  (ctl_stb),
      .we_o   (ctl_we),
      .adr_o  (ctl_adr),
      .dat_o  (ctl_wdat),
      .sel_o  (ctl_sel),
      .dat_i  (ctl_rdat),
      .ack_i  (ctl_ack),
      .err_i  (ctl_err),
      .stall_i(ctl_stall)
  );

  herd_tam_regs #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_cyc_i             (ctl_cyc),
      .ctl_stb_i             (ctl_stb),
      .ctl_we_i              (ctl_we),
      .ctl_adr_i             (ctl_adr),
      .ctl_dat_i             (ctl_wdat),
      .ctl_sel_i             (ctl_sel),
      .ctl_dat_o             (ctl_rdat),
      .ctl_ack_o             (ctl_ack),
      .ctl_err_o             (ctl_err),
      .ctl_stall_o           (ctl_stall),
      .regs_cfg_o            (regs_cfg),
      .regs_run_start_o      (regs_run_start),
      .regs_run_abort_o      (regs_run_abort),
      .regs_soft_reset_o     (regs_soft_reset),
      .regs_ser_start_o      (regs_ser_start),
      .regs_ser_cmd_o        (regs_ser_cmd),
      .regs_ser_din_o        (regs_ser_din),
      .regs_wsc_ext_o        (regs_wsc_ext),
      .regs_diag_index_o     (regs_diag_index),
      .seq_run_busy_i        (seq_run_busy),
      .seq_run_end_i         (seq_run_end),
      .seq_run_aborted_i     (seq_run_aborted),
      .seq_run_stopped_i     (seq_run_stopped),
      .seq_abort_cause_i     (seq_abort_cause),
      .seq_run_cycles_i      (seq_run_cycles),
      .seq_stall_cycles_i    (seq_stall_cycles),
      .fetch_err_i           (fetch_err),
      .fetch_timeout_i       (fetch_timeout),
      .fetch_regs_fail_addr_i(fetch_fail_addr),
      .chk_active_map_i      (active_map),
      .chk_fail_map_i        (fail_map),
      .chk_abort_map_i       (abort_map),
      .chk_done_map_i        (done_map),
      .chk_stop_map_i        (stop_map),
      .chk_diag_ctx_i        (diag_ctx),
      .ser_busy_i            (ser_busy),
      .ser_dout_i            (ser_dout),
      .irq_o                 (irq)
  );

  // ---------------------------------------------------------------------------
  // Behavioural models of the neighbouring units
  // ---------------------------------------------------------------------------
  // Sequencer: busy from the edge ending the start pulse; a run lasts run_len
  // clocks (0 = until end_now is raised), then one end pulse with the outcome.
  // With abort_end_delay > 0 an abort pulse taken at edge Ax ends the run at
  // edge Ax + abort_end_delay (aborted, cause software), as the sequencer's
  // drain does. At the end edge the tile post_ctx_tile gets post_ctx when
  // post_ctx_en is set: the checker's last context write. The aborted and
  // stopped outcome flops stay set after the end until the next start pulse.
  int run_len = 8;
  bit end_now = 1'b0;
  bit end_aborted = 1'b0;
  bit end_stopped = 1'b0;
  abort_cause_e end_cause = CAUSE_NONE;
  int run_left;
  int abort_end_delay = 0;
  int abort_left = -1;
  longint run_end_edge = 0;
  bit post_ctx_en = 1'b0;
  int post_ctx_tile = 0;
  ctx_t post_ctx;
  ctx_t ctx_table[64];
  always @(posedge clk or negedge rst_n) begin
    bit end_by_abort;
    if (!rst_n) begin
      seq_run_busy <= 1'b0;
      seq_run_end <= 1'b0;
      seq_run_aborted <= 1'b0;
      seq_run_stopped <= 1'b0;
      seq_abort_cause <= CAUSE_NONE;
      run_left   = 0;
      abort_left = -1;
    end else begin
      end_by_abort = 1'b0;
      if (seq_run_end) begin
        run_end_edge = u_host.edge_count + 1;
        if (post_ctx_en) ctx_table[post_ctx_tile] = post_ctx;
        seq_run_busy <= 1'b0;
        seq_run_end  <= 1'b0;
        abort_left = -1;
      end else if (seq_run_busy) begin
        if (run_left > 0) run_left--;
        if (abort_left > 0) begin
          abort_left--;
          if (abort_left == 0) end_by_abort = 1'b1;
        end
        if (regs_run_abort && abort_end_delay > 0 && abort_left < 0) begin
          if (abort_end_delay == 1) end_by_abort = 1'b1;
          else abort_left = abort_end_delay - 1;
        end
        if ((run_len > 0 && run_left == 0) || end_now || end_by_abort) begin
          seq_run_end <= 1'b1;
          seq_run_aborted <= end_aborted | end_by_abort;
          seq_run_stopped <= end_stopped & !end_aborted & !end_by_abort;
          seq_abort_cause <= end_by_abort ? CAUSE_SOFTWARE : end_aborted ? end_cause : CAUSE_NONE;
          abort_left = -1;
        end
      end
      if (regs_run_start) begin
        if (seq_run_busy) begin
          $display("TEST FAILED: start pulse while the run is busy");
          $fatal(1, "start while busy");
        end
        seq_run_busy <= 1'b1;
        seq_run_aborted <= 1'b0;
        seq_run_stopped <= 1'b0;
        seq_abort_cause <= CAUSE_NONE;
        run_left = run_len;
      end
    end
  end

  // Serial controller: busy for ser_len clocks after the start pulse.
  int ser_len = 6;
  int ser_left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_busy <= 1'b0;
      ser_left = 0;
    end else begin
      if (ser_busy) begin
        ser_left--;
        if (ser_left <= 0) ser_busy <= 1'b0;
      end
      if (regs_ser_start) begin
        ser_busy <= 1'b1;
        ser_left = ser_len;
      end
      // A soft reset stops a serial command at once (its WRSTN pulse follows).
      if (regs_soft_reset) begin
        ser_busy <= 1'b0;
        ser_left = 0;
      end
    end
  end

  // Checker's diagnosis port: the context RAM's registered read of DIAG_INDEX
  // while no run is busy. While a run is busy the pipeline owns the read port:
  // the data is another slot's context (random with diag_junk_random, else 0).
  bit diag_junk_random = 1'b0;
  always @(posedge clk) begin
    if (!seq_run_busy) diag_ctx <= ctx_table[regs_diag_index];
    else if (diag_junk_random) diag_ctx <= ctx_t'({$urandom, $urandom});
    else diag_ctx <= '0;
  end

  // ---------------------------------------------------------------------------
  // Monitors of the unit's pulses and stall
  // ---------------------------------------------------------------------------
  int start_count = 0, abort_count = 0, soft_count = 0, ser_start_count = 0, stall_count = 0;
  longint start_edge = 0, abort_edge = 0, soft_edge = 0, ser_start_edge = 0, stall_edge = 0;
  ser_cmd_t ser_cmd_at_start;
  logic [31:0] ser_din_at_start;
  run_cfg_t cfg_at_start;
  logic prev_start = 1'b0, prev_abort = 1'b0, prev_soft = 1'b0, prev_ser = 1'b0;
  // SOFT_RESET window: SER_BUSY reads 1 from the clock after the accept edge
  // until the WRSTN pulse (WRSTN_CLOCKS clocks after the soft reset pulse) ends.
  longint soft_accept_edge = 0;
  bit soft_pending = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) soft_pending = 1'b0;
    if (rst_n) begin
      if (regs_run_start) begin
        start_count++;
        start_edge   = u_host.edge_count + 1;
        cfg_at_start = regs_cfg;
      end
      if (regs_run_abort) begin
        abort_count++;
        abort_edge = u_host.edge_count + 1;
      end
      if (regs_soft_reset) begin
        soft_count++;
        soft_edge = u_host.edge_count + 1;
        soft_pending = 1'b0;
      end
      if (ctl_cyc && ctl_stb && !ctl_stall && ctl_we && {ctl_adr[7:2], 2'b00} == REG_CTRL &&
          ctl_sel[0] && ctl_wdat[CTRL_SOFT_RESET]) begin
        soft_accept_edge = u_host.edge_count + 1;
        soft_pending = 1'b1;
      end
      if (regs_ser_start) begin
        ser_start_count++;
        ser_start_edge   = u_host.edge_count + 1;
        ser_cmd_at_start = regs_ser_cmd;
        ser_din_at_start = regs_ser_din;
      end
      if (ctl_stall) begin
        stall_count++;
        stall_edge = u_host.edge_count + 1;
      end
      if (regs_run_start && prev_start) fail_now("regs_run_start_o longer than one clock");
      if (regs_run_abort && prev_abort) fail_now("regs_run_abort_o longer than one clock");
      if (regs_soft_reset && prev_soft) fail_now("regs_soft_reset_o longer than one clock");
      if (regs_ser_start && prev_ser) fail_now("regs_ser_start_o longer than one clock");
      if (ctl_ack && ctl_err) fail_now("ACK and ERR together");
      prev_start <= regs_run_start;
      prev_abort <= regs_run_abort;
      prev_soft  <= regs_soft_reset;
      prev_ser   <= regs_ser_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void fail_now(input string msg);
    errors++;
    $display("TEST FAILED: %s (edge %0d)", msg, u_host.edge_count + 1);
    if (errors >= 30) $fatal(1, "too many failures");
  endfunction

  function automatic void check32(input string what, input logic [31:0] got,
                                  input logic [31:0] exp);
    checks++;
    if (got !== exp) fail_now($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
  endfunction

  task automatic rd(input logic [7:0] adr, output logic [31:0] data);
    bit err;
    u_host.read(adr, data, err);
    if (err) fail_now($sformatf("read of 0x%02h answered ERR", adr));
    if (u_host.last_latency != 1)
      fail_now($sformatf(
               "read of 0x%02h acknowledged after %0d clocks, expected 1", adr, u_host.last_latency
               ));
  endtask

  task automatic wr_sel(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel);
    bit err;
    u_host.write_sel(adr, data, sel, err);
    if (err) fail_now($sformatf("write of 0x%02h answered ERR", adr));
    if (u_host.last_latency != 1)
      fail_now($sformatf(
               "write of 0x%02h acknowledged after %0d clocks, expected 1", adr, u_host.last_latency
               ));
  endtask

  task automatic wr(input logic [7:0] adr, input logic [31:0] data);
    wr_sel(adr, data, 4'hF);
  endtask

  task automatic expect_rd(input logic [7:0] adr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(adr, data);
    check32($sformatf("%s (0x%02h)", what, adr), data, exp);
  endtask

  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register model written from the specification's register map
  // ---------------------------------------------------------------------------
  localparam int NUM_REGS = 36;
  logic [7:0] reg_offsets[NUM_REGS];
  initial begin
    reg_offsets = '{
        8'h00,
        8'h04,
        8'h08,
        8'h0C,
        8'h10,
        8'h14,
        8'h18,
        8'h20,
        8'h24,
        8'h28,
        8'h2C,
        8'h30,
        8'h34,
        8'h38,
        8'h3C,
        8'h40,
        8'h44,
        8'h48,
        8'h4C,
        8'h50,
        8'h54,
        8'h58,
        8'h5C,
        8'h60,
        8'h64,
        8'h68,
        8'h70,
        8'h74,
        8'h78,
        8'h7C,
        8'h80,
        8'h84,
        8'h88,
        8'h8C,
        8'h90,
        8'h94
    };
  end

  function automatic bit is_mapped(input logic [7:0] adr);
    for (int i = 0; i < NUM_REGS; i++) if (reg_offsets[i] == {adr[7:2], 2'b00}) return 1'b1;
    return 1'b0;
  endfunction

  // Writable bits of each RW register (0 for RO, WO and W1C registers).
  function automatic logic [31:0] rw_mask(input logic [7:0] adr);
    case (adr)
      REG_IRQ_EN: return 32'h3;
      REG_PAT_BASE: return 32'hFFFF_FFFC;
      REG_PAT_COUNT: return 32'hFFFF;
      REG_SHIFT_BEATS: return 32'hFFF;
      REG_RUN_MODE: return 32'h3;
      REG_TILE_MASK0: return TILE_BITS[31:0];
      REG_TILE_MASK1: return TILE_BITS[63:32];
      REG_FETCH_TIMEOUT: return 32'hFFFF;
      REG_FAIL_SKIP: return 32'hFFFF;
      REG_DIAG_INDEX: return 32'h3F;
      REG_SER_CMD: return 32'h000F_1F1F;
      REG_SER_DIN: return 32'hFFFF_FFFF;
      REG_WSC_SEL: return 32'h1;
      default: return 32'h0;
    endcase
  endfunction

  logic [31:0] shadow[256];  // RW register values
  bit ser_cmd_known = 1'b1;  // SER_CMD content after a refused write is not specified
  logic [ERR_W-1:0] model_error = '0;
  bit model_done = 1'b0;
  bit model_run_end = 1'b0;
  bit model_aborted = 1'b0;
  bit model_stopped = 1'b0;
  logic [1:0] model_cause = 2'd0;

  task automatic model_reset();
    for (int i = 0; i < 256; i++) shadow[i] = 32'h0;
    shadow[REG_SHIFT_BEATS] = SHIFT_BEATS_RESET;
    ser_cmd_known = 1'b1;
    model_error = '0;
    model_done = 1'b0;
    model_run_end = 1'b0;
    model_aborted = 1'b0;
    model_stopped = 1'b0;
    model_cause = 2'd0;
  endtask

  function automatic logic [31:0] config_value();
    logic [31:0] value;
    value = 32'h0;
    value[7:0] = 8'(N_TILES);
    value[11:8] = 4'(TAM_W);
    value[13:12] = 2'(TAM_LATENCY);
    value[31:16] = 16'(CHAIN_LEN);
    return value;
  endfunction

  function automatic logic [31:0] map_word(input logic [N_TILES-1:0] map, input int word);
    logic [63:0] wide;
    wide = 64'(map);
    return word ? wide[63:32] : wide[31:0];
  endfunction

  // SER_BUSY from a SOFT_RESET for an access accepted at edge accept: from the
  // clock after the SOFT_RESET accept edge until the WRSTN pulse has ended (the
  // pulse is low in the WRSTN_CLOCKS clocks after the soft reset pulse).
  function automatic bit soft_busy_expected(input longint accept);
    if (soft_accept_edge == 0 || accept <= soft_accept_edge) return 1'b0;
    if (soft_pending) return 1'b1;
    return (soft_edge > soft_accept_edge) && (accept <= soft_edge + WRSTN_CLOCKS);
  endfunction

  function automatic logic [31:0] ctx0_word(input ctx_t ctx);
    return {ctx.fail, 3'b000, ctx.first_beat, ctx.first_pattern};
  endfunction

  function automatic logic [31:0] ctx1_word(input ctx_t ctx);
    return {ctx.fail_count, ctx.fail_union, ctx.first_mask};
  endfunction

  function automatic logic [31:0] ctx2_word(input ctx_t ctx);
    return {31'h0, ctx.first_valid};
  endfunction

  function automatic logic [31:0] expected_value(input logic [7:0] adr);
    logic [31:0] value;
    ctx_t ctx;
    value = 32'h0;
    ctx   = ctx_table[shadow[REG_DIAG_INDEX][5:0]];
    case (adr)
      REG_ID: value = ID_VALUE;
      REG_CONFIG: value = config_value();
      REG_CTRL: value = 32'h0;
      REG_STATUS: begin
        value[STATUS_RUN_BUSY] = seq_run_busy;
        value[STATUS_SER_BUSY] = ser_busy | soft_busy_expected(u_host.last_accept_edge);
        value[STATUS_RUN_END] = model_run_end;
        value[STATUS_ABORTED] = model_aborted;
        value[STATUS_CAUSE_LSB+:2] = model_cause;
        value[STATUS_ANY_FAIL] = |fail_map;
        value[STATUS_WSC_EXT] = shadow[REG_WSC_SEL][0];
        value[STATUS_STOPPED] = model_stopped;
      end
      REG_ERROR: value = 32'(model_error);
      REG_IRQ_STATUS: value = {30'h0, |model_error, model_done};
      REG_FAIL_MAP0: value = map_word(fail_map, 0);
      REG_FAIL_MAP1: value = map_word(fail_map, 1);
      REG_ABORT_MAP0: value = map_word(abort_map, 0);
      REG_ABORT_MAP1: value = map_word(abort_map, 1);
      REG_DONE_MAP0: value = map_word(done_map, 0);
      REG_DONE_MAP1: value = map_word(done_map, 1);
      REG_ACTIVE_MAP0: value = map_word(active_map, 0);
      REG_ACTIVE_MAP1: value = map_word(active_map, 1);
      REG_STOP_MAP0: value = map_word(stop_map, 0);
      REG_STOP_MAP1: value = map_word(stop_map, 1);
      REG_RUN_CYCLES: value = seq_run_cycles;
      REG_STALL_CYCLES: value = seq_stall_cycles;
      REG_FAIL_ADDR: value = fetch_fail_addr;
      REG_DIAG_CTX0:
      if (!seq_run_busy) begin
        value[15:0]  = ctx.first_pattern;
        value[27:16] = ctx.first_beat;
        value[31]    = ctx.fail;
      end
      REG_DIAG_CTX1:
      if (!seq_run_busy) begin
        value[7:0]   = ctx.first_mask;
        value[15:8]  = ctx.fail_union;
        value[31:16] = ctx.fail_count;
      end
      REG_DIAG_CTX2: if (!seq_run_busy) value[0] = ctx.first_valid;
      REG_SER_DOUT: value = ser_dout;
      default: value = shadow[adr] & rw_mask(adr);
    endcase
    return value;
  endfunction

  // Read every listed register and compare with the model.
  task automatic check_all_regs(input string when);
    logic [31:0] data;
    for (int i = 0; i < NUM_REGS; i++) begin
      if (reg_offsets[i] == REG_SER_CMD && !ser_cmd_known) continue;
      rd(reg_offsets[i], data);
      check32($sformatf("%s: register 0x%02h", when, reg_offsets[i]), data, expected_value(
              reg_offsets[i]));
    end
  endtask

  task automatic check_cfg(input string when);
    checks++;
    if (regs_cfg.pat_base[31:2] !== shadow[REG_PAT_BASE][31:2])
      fail_now($sformatf("%s: regs_cfg_o.pat_base 0x%08h", when, regs_cfg.pat_base));
    if (regs_cfg.pat_count !== shadow[REG_PAT_COUNT][15:0])
      fail_now($sformatf("%s: regs_cfg_o.pat_count 0x%04h", when, regs_cfg.pat_count));
    if (regs_cfg.shift_beats !== shadow[REG_SHIFT_BEATS][11:0])
      fail_now($sformatf("%s: regs_cfg_o.shift_beats 0x%03h", when, regs_cfg.shift_beats));
    if (regs_cfg.outward !== shadow[REG_RUN_MODE][RUN_MODE_OUTWARD])
      fail_now($sformatf("%s: regs_cfg_o.outward %b", when, regs_cfg.outward));
    if (regs_cfg.stop_on_fail !== shadow[REG_RUN_MODE][RUN_MODE_STOP_ON_FAIL])
      fail_now($sformatf("%s: regs_cfg_o.stop_on_fail %b", when, regs_cfg.stop_on_fail));
    if (regs_cfg.fail_skip !== shadow[REG_FAIL_SKIP][15:0])
      fail_now($sformatf("%s: regs_cfg_o.fail_skip 0x%04h", when, regs_cfg.fail_skip));
    if (regs_cfg.fetch_timeout !== shadow[REG_FETCH_TIMEOUT][15:0])
      fail_now($sformatf("%s: regs_cfg_o.fetch_timeout 0x%04h", when, regs_cfg.fetch_timeout));
    if (regs_cfg.tile_mask[N_TILES-1:0] !==
        N_TILES'({shadow[REG_TILE_MASK1], shadow[REG_TILE_MASK0]}))
      fail_now($sformatf("%s: regs_cfg_o.tile_mask 0x%016h", when, regs_cfg.tile_mask));
    if (regs_diag_index !== shadow[REG_DIAG_INDEX][5:0])
      fail_now($sformatf("%s: regs_diag_index_o %0d", when, regs_diag_index));
    if (regs_ser_din !== shadow[REG_SER_DIN])
      fail_now($sformatf("%s: regs_ser_din_o 0x%08h", when, regs_ser_din));
    if (regs_wsc_ext !== shadow[REG_WSC_SEL][0])
      fail_now($sformatf("%s: regs_wsc_ext_o %b", when, regs_wsc_ext));
  endtask

  task automatic check_irq(input string when);
    bit exp;
    exp = (model_done & shadow[REG_IRQ_EN][IRQ_DONE]) |
        ((|model_error) & shadow[REG_IRQ_EN][IRQ_ERROR]);
    checks++;
    if (irq !== exp) fail_now($sformatf("%s: irq_o %b, expected %b", when, irq, exp));
  endtask

  // Model-tracked write of a RW register.
  task automatic wr_model(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel);
    logic [31:0] bytes;
    bytes = {{8{sel[3]}}, {8{sel[2]}}, {8{sel[1]}}, {8{sel[0]}}};
    wr_sel(adr, data, sel);
    shadow[adr] = (shadow[adr] & ~bytes) | (data & bytes);
  endtask

  // Write ERROR / IRQ_STATUS with one-to-clear semantics in the model.
  task automatic w1c(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel);
    logic [31:0] bytes;
    bytes = {{8{sel[3]}}, {8{sel[2]}}, {8{sel[1]}}, {8{sel[0]}}};
    wr_sel(adr, data, sel);
    if (adr == REG_ERROR) model_error = model_error & ~ERR_W'(data & bytes);
    if (adr == REG_IRQ_STATUS && data[IRQ_DONE] && sel[0]) model_done = 1'b0;
  endtask

  // A legal START (configuration already programmed): checks the pulse timing
  // and that the status bits of the last run were cleared.
  task automatic legal_start(input string when);
    int count_before;
    count_before = start_count;
    wr(REG_CTRL, 32'h1 << CTRL_START);
    clocks(2);
    checks++;
    if (start_count != count_before + 1) fail_now($sformatf("%s: no start pulse", when));
    else if (start_edge != u_host.burst_accept_edge[0] + 1)
      fail_now($sformatf(
               "%s: start pulse at edge %0d, accept edge %0d",
               when,
               start_edge,
               u_host.burst_accept_edge[0]
               ));
    model_run_end = 1'b0;
    model_aborted = 1'b0;
    model_stopped = 1'b0;
    model_cause   = 2'd0;
  endtask

  task automatic refused_start(input string when, input int err_bit);
    int count_before;
    logic [31:0] status_before, status_after;
    rd(REG_STATUS, status_before);
    count_before = start_count;
    wr(REG_CTRL, 32'h1 << CTRL_START);
    clocks(3);
    checks++;
    if (start_count != count_before) fail_now($sformatf("%s: refused START pulsed", when));
    model_error[err_bit] = 1'b1;
    rd(REG_STATUS, status_after);
    check32($sformatf("%s: STATUS unchanged", when), status_after, status_before);
    expect_rd(REG_ERROR, 32'(model_error), $sformatf("%s: ERROR", when));
    w1c(REG_ERROR, 32'h1 << err_bit, 4'hF);
    expect_rd(REG_ERROR, 32'(model_error), $sformatf("%s: ERROR cleared", when));
  endtask

  task automatic end_run(input bit aborted, input abort_cause_e cause);
    end_aborted = aborted;
    end_cause = cause;
    end_now = 1'b1;
    wait (seq_run_end === 1'b1);
    @(posedge clk);
    end_now = 1'b0;
    clocks(1);
    model_run_end = 1'b1;
    model_aborted = aborted;
    model_stopped = 1'b0;
    model_cause = aborted ? cause : CAUSE_NONE;
    model_done = 1'b1;
  endtask

  // A run that ends stopped on a fail: RUN_END and STOPPED, not aborted, no
  // cause, DONE interrupt status as for a normal end.
  task automatic end_run_stopped();
    end_stopped = 1'b1;
    end_run(1'b0, CAUSE_NONE);
    end_stopped   = 1'b0;
    model_stopped = 1'b1;
  endtask

  task automatic program_good_config();
    wr_model(REG_PAT_COUNT, 32'd3, 4'hF);
    wr_model(REG_SHIFT_BEATS, 32'd5, 4'hF);
    wr_model(REG_TILE_MASK0, 32'h0000_0005, 4'hF);
  endtask

  // A DIAG_CTX read burst across a run's end edge. The run ends lead clocks
  // after the burst's first request; the first request after the end edge is
  // presented in the clock after it (a pipelined host reading at once). Reads
  // accepted up to the end edge see a busy run (0); the clock after the end
  // edge is stalled; later reads see the context the run left.
  // With with_ctx2 the burst reads DIAG_CTX0, 1 and 2 in turn.
  task automatic diag_end_trial(input int trial, input int lead, inout int cover_ctx0,
                                inout int cover_ctx1, input bit with_ctx2, inout int cover_ctx2);
    int tile, count_before, first_after;
    ctx_t post;
    longint end_edge, accept;
    logic [31:0] exp;
    tile = $urandom_range(63);
    wr_model(REG_DIAG_INDEX, 32'(tile), 4'hF);
    post = ctx_t'({$urandom, $urandom});
    post.fail = 1'b1;
    post.fail_count[0] = 1'b1;
    // DIAG_CTX2 must read the context, not 0: first_valid set.
    if (with_ctx2) post.first_valid = 1'b1;
    post_ctx_tile = tile;
    post_ctx = post;
    post_ctx_en = 1'b1;
    diag_junk_random = trial[0];
    end_aborted = 1'b0;
    end_cause = CAUSE_NONE;
    run_len = 0;
    legal_start($sformatf("diagnosis at the run end %0d: START", trial));
    for (int i = 0; i < 10; i++) begin
      u_host.burst_we[i] = 1'b0;
      if (with_ctx2)
        u_host.burst_adr[i] = ((i + trial) % 3 == 0) ? REG_DIAG_CTX0 :
            ((i + trial) % 3 == 1) ? REG_DIAG_CTX1 : REG_DIAG_CTX2;
      else u_host.burst_adr[i] = ((i + trial / 6) % 2) ? REG_DIAG_CTX1 : REG_DIAG_CTX0;
      u_host.burst_wdata[i] = 32'h0;
      u_host.burst_sel[i]   = 4'hF;
    end
    count_before = stall_count;
    fork
      u_host.burst(10);
      begin
        // The burst's first edge, then lead clocks; end_now is sampled at the
        // next edge, so the end edge is two edges later.
        @(posedge clk);
        repeat (lead) @(posedge clk);
        @(negedge clk);
        end_now = 1'b1;
      end
    join
    end_now = 1'b0;
    clocks(2);
    model_run_end = 1'b1;
    model_aborted = 1'b0;
    model_cause = 2'd0;
    model_done = 1'b1;
    end_edge = run_end_edge;
    first_after = -1;
    for (int i = 0; i < 10; i++) begin
      accept = u_host.burst_accept_edge[i];
      if (u_host.burst_err[i]) fail_now($sformatf("diagnosis at the run end %0d: ERR", trial));
      if (accept == end_edge + 1)
        fail_now($sformatf(
                 "diagnosis at the run end %0d: read %0d accepted in the clock after the end edge",
                 trial,
                 i
                 ));
      if (accept > end_edge && first_after < 0) first_after = i;
      if (u_host.burst_adr[i] == REG_DIAG_CTX0)
        exp = (accept <= end_edge) ? 32'h0 : ctx0_word(post);
      else if (u_host.burst_adr[i] == REG_DIAG_CTX2)
        exp = (accept <= end_edge) ? 32'h0 : ctx2_word(post);
      else exp = (accept <= end_edge) ? 32'h0 : ctx1_word(post);
      check32($sformatf(
              "diagnosis at the run end %0d: read %0d of 0x%02h accepted %0d edges after the end edge",
              trial,
              i,
              u_host.burst_adr[i],
              accept - end_edge
              ), u_host.burst_rdata[i], exp);
    end
    if (first_after > 0 && u_host.burst_accept_edge[first_after-1] <= end_edge) begin
      // Presented in the clock after the end edge.
      if (u_host.burst_adr[first_after] == REG_DIAG_CTX0) cover_ctx0++;
      else if (u_host.burst_adr[first_after] == REG_DIAG_CTX2) cover_ctx2++;
      else cover_ctx1++;
    end
    checks++;
    if (stall_count != count_before + 1)
      fail_now($sformatf(
               "diagnosis at the run end %0d: STALL high %0d clocks, expected 1",
               trial,
               stall_count - count_before
               ));
    else if (stall_edge != end_edge + 1)
      fail_now($sformatf(
               "diagnosis at the run end %0d: STALL in the clock ending at edge %0d, end edge %0d",
               trial,
               stall_edge,
               end_edge
               ));
    post_ctx_en = 1'b0;
    diag_junk_random = 1'b0;
  endtask

  // CTRL.SOFT_RESET and a burst behind it: STATUS every clock, and at cmd_pos a
  // SER_CMD (cmd_kind 1) or START (cmd_kind 2) write. busy: a run is busy and
  // ends delay clocks after the abort is taken. Checks the abort and soft
  // reset pulses, SER_BUSY and RUN_BUSY in every clock, and that the command
  // is refused as busy when accepted in the window.
  task automatic soft_reset_trial(input string name, input bit busy, input int delay,
                                  input int cmd_kind, input int cmd_pos, input bit ser_running);
    int length, abort_before, soft_before, start_before, ser_before;
    longint accept, end_edge, window_end, cmd_edge, edge_at;
    bit started, ser_started;
    logic [31:0] status;
    program_good_config();
    if (ser_running) begin
      ser_len = 40;
      wr(REG_SER_CMD, 32'h0000_1F01);
      ser_cmd_known = 1'b0;
      clocks(1);
    end
    if (busy) begin
      run_len = 0;
      abort_end_delay = delay;
      legal_start({name, ": START"});
    end
    length = busy ? delay + 14 : 10;
    for (int i = 0; i < length; i++) begin
      u_host.burst_we[i] = 1'b0;
      u_host.burst_adr[i] = REG_STATUS;
      u_host.burst_wdata[i] = 32'h0;
      u_host.burst_sel[i] = 4'hF;
    end
    u_host.burst_we[0] = 1'b1;
    u_host.burst_adr[0] = REG_CTRL;
    u_host.burst_wdata[0] = 32'h1 << CTRL_SOFT_RESET;
    if (cmd_kind != 0) begin
      u_host.burst_we[cmd_pos] = 1'b1;
      u_host.burst_adr[cmd_pos] = (cmd_kind == 1) ? REG_SER_CMD : REG_CTRL;
      u_host.burst_wdata[cmd_pos] = (cmd_kind == 1) ? 32'h0000_0101 : 32'h1 << CTRL_START;
    end
    abort_before = abort_count;
    soft_before  = soft_count;
    start_before = start_count;
    ser_before   = ser_start_count;
    u_host.burst(length);
    clocks(4);
    accept = u_host.burst_accept_edge[0];
    cmd_edge = (cmd_kind != 0) ? u_host.burst_accept_edge[cmd_pos] : 0;
    started = (start_count != start_before);
    ser_started = (ser_start_count != ser_before);
    checks++;
    if (abort_count != abort_before + 1 || abort_edge != accept + 1)
      fail_now({name, ": regs_run_abort_o not pulsed once in the clock after the accept edge"});
    checks++;
    if (soft_count != soft_before + 1) begin
      fail_now($sformatf("%s: %0d soft reset pulses, expected 1", name, soft_count - soft_before));
    end else if (busy) begin
      end_edge = run_end_edge;
      if (end_edge != accept + 1 + delay)
        fail_now($sformatf(
                 "%s: bench run ended at edge %0d, not %0d", name, end_edge, accept + 1 + delay));
      if (soft_edge <= end_edge)
        fail_now($sformatf(
                 "%s: soft reset pulse in the clock ending at edge %0d, a run busy until the end edge %0d",
                 name,
                 soft_edge,
                 end_edge
                 ));
      else if (soft_edge > end_edge + 2)
        fail_now($sformatf(
                 "%s: soft reset pulse at edge %0d, %0d clocks after the run end edge",
                 name,
                 soft_edge,
                 soft_edge - end_edge
                 ));
    end else if (soft_edge != accept + 1) begin
      fail_now(
          $sformatf(
          "%s: soft reset pulse at edge %0d while idle, expected %0d", name, soft_edge, accept + 1
          ));
    end
    // The window ends WRSTN_CLOCKS clocks after the soft reset pulse; while a
    // run is busy that pulse comes after the end edge at the earliest.
    window_end = soft_edge;
    if (busy && window_end <= run_end_edge) window_end = run_end_edge + 1;
    window_end += WRSTN_CLOCKS;
    // One message per trial and kind of wrong STATUS bit.
    begin
      string busy_wrong, late_wrong, run_wrong;
      busy_wrong = "";
      late_wrong = "";
      run_wrong  = "";
      for (int i = 1; i < length; i++) begin
        if (u_host.burst_adr[i] != REG_STATUS) continue;
        edge_at = u_host.burst_accept_edge[i];
        status  = u_host.burst_rdata[i];
        checks++;
        if (edge_at <= window_end && status[STATUS_SER_BUSY] !== 1'b1)
          busy_wrong = {busy_wrong, $sformatf(" %0d", edge_at - accept)};
        // One clock of slack at the end of the window (see the test plan).
        if (edge_at > window_end + 1 && !ser_started && status[STATUS_SER_BUSY] !== 1'b0)
          late_wrong = {late_wrong, $sformatf(" %0d", edge_at - accept)};
        if (busy && !(started && edge_at > cmd_edge) &&
            status[STATUS_RUN_BUSY] !== ((edge_at <= run_end_edge) ? 1'b1 : 1'b0))
          run_wrong = {run_wrong, $sformatf(" %0d", edge_at - accept)};
      end
      if (busy_wrong != "")
        fail_now($sformatf(
                 "%s: STATUS.SER_BUSY 0 in the window (ends %0d after the SOFT_RESET accept) at%s",
                 name,
                 window_end - accept,
                 busy_wrong
                 ));
      if (late_wrong != "")
        fail_now($sformatf(
                 "%s: STATUS.SER_BUSY 1 after the window (ends %0d after the SOFT_RESET accept) at%s",
                 name,
                 window_end - accept,
                 late_wrong
                 ));
      if (run_wrong != "")
        fail_now($sformatf(
                 "%s: STATUS.RUN_BUSY wrong (run end %0d after the SOFT_RESET accept) at%s",
                 name,
                 run_end_edge - accept,
                 run_wrong
                 ));
    end
    if (cmd_kind != 0 && cmd_edge <= window_end) begin
      checks++;
      if (cmd_kind == 1 && ser_started)
        fail_now($sformatf(
                 "%s: SER_CMD accepted at edge %0d (%0d after SOFT_RESET) started a command",
                 name,
                 cmd_edge,
                 cmd_edge - accept
                 ));
      if (cmd_kind == 2 && started)
        fail_now($sformatf(
                 "%s: START accepted at edge %0d (%0d after SOFT_RESET) started a run",
                 name,
                 cmd_edge,
                 cmd_edge - accept
                 ));
      if (cmd_kind == 1) model_error[ERR_SER_REFUSED] = 1'b1;
      else model_error[ERR_START_BUSY] = 1'b1;
    end else if (cmd_kind != 0) begin
      fail_now($sformatf(
               "%s: command accepted at edge %0d, after the window (bench timing)", name, cmd_edge
               ));
    end
    if (cmd_kind == 1) ser_cmd_known = 1'b0;
    if (busy) begin
      model_run_end = 1'b1;
      model_aborted = 1'b1;
      model_cause = CAUSE_SOFTWARE;
      model_done = 1'b1;
    end
    // Clean up after a wrongly accepted command.
    if (started) begin
      end_run(1'b0, CAUSE_NONE);
      model_error[ERR_START_BUSY] = 1'b0;
    end
    if (ser_started) begin
      wait (ser_busy === 1'b0);
      model_error[ERR_SER_REFUSED] = 1'b0;
    end
    if (ser_running) wait (ser_busy === 1'b0);
    clocks(6);
    if (started || ser_started) begin
      logic [31:0] error;
      rd(REG_ERROR, error);
      model_error = error[ERR_W-1:0];
    end
    expect_rd(REG_ERROR, 32'(model_error), {name, ": ERROR"});
    w1c(REG_ERROR, 32'hFF, 4'hF);
    abort_end_delay = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : main
    logic [31:0] data, value, exp;
    logic [3:0] sel;
    bit err;
    int unsigned seed;
    int count_before;
    longint write_edge;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < 64; i++) ctx_table[i] = ctx_t'({$urandom, $urandom});
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    clocks(3);

    // 1. Reset values of every register and of the configuration outputs.
    check_all_regs("reset");
    check_cfg("reset");
    check_irq("reset");
    if (regs_run_start !== 1'b0 || regs_run_abort !== 1'b0 || regs_soft_reset !== 1'b0 ||
        regs_ser_start !== 1'b0)
      fail_now("a command pulse is high out of reset");

    // 2. Access types: RW registers keep what is written (masked), read-only
    //    registers ignore writes, CTRL reads 0. SER_CMD and WSC_SEL writes have
    //    side effects and are tested below.
    for (int pass = 0; pass < 3; pass++) begin
      for (int i = 0; i < NUM_REGS; i++) begin
        logic [7:0] adr;
        adr = reg_offsets[i];
        if (adr == REG_CTRL || adr == REG_SER_CMD || adr == REG_WSC_SEL || adr == REG_ERROR ||
            adr == REG_IRQ_STATUS)
          continue;
        value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
        if (rw_mask(adr) != 0) wr_model(adr, value, 4'hF);
        else wr(adr, value);
      end
      check_all_regs($sformatf("access pass %0d", pass));
      check_cfg($sformatf("access pass %0d", pass));
    end
    expect_rd(REG_CTRL, 32'h0, "CTRL reads 0");

    // 3. Byte enables on every RW register.
    for (int i = 0; i < 40; i++) begin
      logic [7:0] adr;
      adr = reg_offsets[$urandom_range(NUM_REGS-1)];
      if (rw_mask(adr) == 0 || adr == REG_SER_CMD || adr == REG_WSC_SEL) continue;
      sel = 4'($urandom);
      wr_model(adr, $urandom, sel);
      expect_rd(adr, shadow[adr] & rw_mask(adr), $sformatf("SEL 0x%h write", sel));
    end
    check_cfg("after byte-enable writes");

    // Every byte-enable pattern on FAIL_SKIP and RUN_MODE.
    for (int i = 0; i < 32; i++) begin
      logic [7:0] adr;
      adr = i[0] ? REG_RUN_MODE : REG_FAIL_SKIP;
      sel = 4'(i / 2);
      wr_model(adr, $urandom, sel);
      expect_rd(adr, shadow[adr] & rw_mask(adr), $sformatf("SEL 0x%h write", sel));
    end
    check_cfg("after byte-enable writes of FAIL_SKIP and RUN_MODE");

    // Sub-word addresses reach the word (bits 1:0 ignored).
    expect_rd(8'h3E, shadow[REG_FAIL_SKIP] & rw_mask(REG_FAIL_SKIP), "FAIL_SKIP at 0x3E");
    expect_rd(8'h2F, shadow[REG_RUN_MODE] & rw_mask(REG_RUN_MODE), "RUN_MODE at 0x2F");
    expect_rd(8'h7D, expected_value(REG_DIAG_CTX2), "DIAG_CTX2 at 0x7D");
    expect_rd(8'h93, expected_value(REG_STOP_MAP0), "STOP_MAP0 at 0x93");
    expect_rd(8'h01, ID_VALUE, "ID at byte address 1");
    expect_rd(8'h03, ID_VALUE, "ID at byte address 3");
    expect_rd(8'h26, shadow[REG_PAT_COUNT] & rw_mask(REG_PAT_COUNT), "PAT_COUNT at 0x26");

    // 4. ERR on every unlisted word offset, reads and writes; nothing changes.
    for (int offset = 0; offset < 256; offset += 4) begin
      if (is_mapped(8'(offset))) continue;
      u_host.read(8'(offset), data, err);
      checks++;
      if (!err) fail_now($sformatf("read of unmapped 0x%02h acknowledged", offset));
      if (u_host.last_latency != 1)
        fail_now($sformatf("ERR for 0x%02h after %0d clocks", offset, u_host.last_latency));
      u_host.write(8'(offset), 32'hFFFF_FFFF, err);
      checks++;
      if (!err) fail_now($sformatf("write of unmapped 0x%02h acknowledged", offset));
      u_host.read(8'(offset + 2), data, err);
      if (!err) fail_now($sformatf("read of unmapped 0x%02h acknowledged", offset + 2));
    end
    check_all_regs("after unmapped accesses");

    // 5. Back-to-back pipelined reads of every register: one request a clock,
    //    one ACK a clock, each one clock after its accept edge.
    for (int i = 0; i < NUM_REGS; i++) begin
      u_host.burst_we[i] = 1'b0;
      u_host.burst_adr[i] = reg_offsets[i];
      u_host.burst_wdata[i] = 32'h0;
      u_host.burst_sel[i] = 4'hF;
    end
    u_host.burst(NUM_REGS);
    for (int i = 0; i < NUM_REGS; i++) begin
      if (u_host.burst_err[i]) fail_now($sformatf("burst read of 0x%02h got ERR", reg_offsets[i]));
      check32($sformatf("burst read of 0x%02h", reg_offsets[i]), u_host.burst_rdata[i],
              expected_value(reg_offsets[i]));
      if (u_host.burst_response_edge[i] != u_host.burst_accept_edge[i] + 1)
        fail_now($sformatf(
                 "burst read %0d answered %0d clocks after accept",
                 i,
                 u_host.burst_response_edge[i] - u_host.burst_accept_edge[i]
                 ));
      if (i > 0 && u_host.burst_accept_edge[i] != u_host.burst_accept_edge[i-1] + 1)
        fail_now($sformatf("burst read %0d not accepted in the next clock", i));
    end
    // Mixed writes and reads back to back, with unmapped offsets among them.
    for (int i = 0; i < 8; i++) begin
      u_host.burst_we[2*i] = 1'b1;
      u_host.burst_adr[2*i] = (i == 3) ? 8'h1C : REG_PAT_BASE;
      u_host.burst_wdata[2*i] = 32'h1000_0000 * i + 32'h44;
      u_host.burst_sel[2*i] = 4'hF;
      u_host.burst_we[2*i+1] = 1'b0;
      u_host.burst_adr[2*i+1] = (i == 5) ? 8'hFC : REG_PAT_BASE;
      u_host.burst_wdata[2*i+1] = 32'h0;
      u_host.burst_sel[2*i+1] = 4'hF;
    end
    u_host.burst(16);
    for (int i = 0; i < 16; i++) begin
      bit exp_err;
      exp_err = (u_host.burst_adr[i] != REG_PAT_BASE);
      if (u_host.burst_err[i] != exp_err)
        fail_now($sformatf(
                 "mixed burst %0d (0x%02h): ERR %b, expected %b",
                 i,
                 u_host.burst_adr[i],
                 u_host.burst_err[i],
                 exp_err
                 ));
      if (u_host.burst_response_edge[i] != u_host.burst_accept_edge[i] + 1)
        fail_now($sformatf("mixed burst %0d answered late", i));
      if (i > 0 && u_host.burst_accept_edge[i] != u_host.burst_accept_edge[i-1] + 1)
        fail_now($sformatf("mixed burst %0d stalled", i));
      if (!u_host.burst_we[i] && !exp_err) begin
        // A read right after a write of the same register sees the new value.
        exp = (i >= 1 && u_host.burst_adr[i-1] == REG_PAT_BASE) ? u_host.burst_wdata[i-1] :
            u_host.burst_wdata[i-3];
        check32($sformatf("read %0d after write", i), u_host.burst_rdata[i], exp & 32'hFFFF_FFFC);
      end
    end
    shadow[REG_PAT_BASE] = u_host.burst_wdata[14];

    // 6. DIAG_INDEX stall: the access after a DIAG_INDEX write waits one clock
    //    and sees the new tile's context; stall is low otherwise.
    for (int i = 0; i < 6; i++) begin
      int tile;
      tile = (i == 0) ? 0 : (i == 1) ? 63 : $urandom_range(63);
      count_before = stall_count;
      u_host.burst_we[0] = 1'b1;
      u_host.burst_adr[0] = REG_DIAG_INDEX;
      u_host.burst_wdata[0] = 32'(tile) | 32'hFFFF_FF00;
      u_host.burst_sel[0] = 4'hF;
      u_host.burst_we[1] = 1'b0;
      u_host.burst_adr[1] = REG_DIAG_CTX0;
      u_host.burst_we[2] = 1'b0;
      u_host.burst_adr[2] = REG_DIAG_CTX1;
      u_host.burst_we[3] = 1'b0;
      u_host.burst_adr[3] = REG_DIAG_INDEX;
      u_host.burst(4);
      shadow[REG_DIAG_INDEX] = 32'(tile);
      clocks(1);
      if (stall_count != count_before + 1)
        fail_now($sformatf(
                 "DIAG_INDEX write: STALL high %0d clocks, expected 1", stall_count - count_before
                 ));
      else if (stall_edge != u_host.burst_accept_edge[0] + 1)
        fail_now("DIAG_INDEX write: STALL not in the clock after the accept edge");
      if (u_host.burst_accept_edge[1] != u_host.burst_accept_edge[0] + 2)
        fail_now($sformatf(
                 "DIAG_CTX0 read accepted %0d clocks after the DIAG_INDEX write",
                 u_host.burst_accept_edge[1] - u_host.burst_accept_edge[0]
                 ));
      check32($sformatf("DIAG_CTX0 of tile %0d after DIAG_INDEX write", tile),
              u_host.burst_rdata[1], expected_value(REG_DIAG_CTX0));
      check32($sformatf("DIAG_CTX1 of tile %0d after DIAG_INDEX write", tile),
              u_host.burst_rdata[2], expected_value(REG_DIAG_CTX1));
      check32("DIAG_INDEX read back", u_host.burst_rdata[3], 32'(tile));
      if (u_host.burst_err[1] || u_host.burst_err[2] || u_host.burst_err[3])
        fail_now("DIAG burst got ERR");
    end
    if (regs_diag_index !== shadow[REG_DIAG_INDEX][5:0]) fail_now("regs_diag_index_o");
    count_before = stall_count;
    check_all_regs("stall is low without a DIAG_INDEX write");
    if (stall_count != count_before) fail_now("STALL high without a DIAG_INDEX write");

    // 7. Live inputs: maps, counters, failing address, received serial bits.
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      active_map <= N_TILES'({$urandom, $urandom});
      fail_map <= (i == 3) ? '0 : N_TILES'({$urandom, $urandom});
      abort_map <= N_TILES'({$urandom, $urandom});
      done_map <= N_TILES'({$urandom, $urandom});
      stop_map <= N_TILES'({$urandom, $urandom});
      seq_run_cycles <= $urandom;
      seq_stall_cycles <= $urandom;
      fetch_fail_addr <= $urandom;
      ser_dout <= $urandom;
      clocks(2);
      check_all_regs($sformatf("live inputs %0d", i));
    end

    // 8. Error bits: sticky, write-one-to-clear, byte enables; IRQ_STATUS and
    //    irq_o for every enable.
    wr_model(REG_IRQ_EN, 32'h3, 4'hF);
    check_irq("no cause");
    @(posedge clk);
    fetch_err <= 1'b1;
    @(posedge clk);
    fetch_err <= 1'b0;
    clocks(2);
    model_error[ERR_FETCH] = 1'b1;
    expect_rd(REG_ERROR, 32'(model_error), "FETCH_ERR alone");
    check_irq("fetch ERR");
    @(posedge clk);
    fetch_timeout <= 1'b1;
    @(posedge clk);
    fetch_timeout <= 1'b0;
    clocks(2);
    model_error[ERR_TIMEOUT] = 1'b1;
    expect_rd(REG_ERROR, 32'(model_error), "FETCH_ERR and FETCH_TIMEOUT set");
    expect_rd(REG_IRQ_STATUS, {30'h0, 1'b1, model_done}, "IRQ_STATUS.ERROR");
    w1c(REG_ERROR, 32'h0, 4'hF);
    expect_rd(REG_ERROR, 32'(model_error), "write of 0 clears nothing");
    w1c(REG_ERROR, 32'hFFFF_FFFF, 4'b1110);
    expect_rd(REG_ERROR, 32'(model_error), "write one without byte 0 clears nothing");
    w1c(REG_IRQ_STATUS, 32'h2, 4'hF);
    expect_rd(REG_ERROR, 32'(model_error), "IRQ_STATUS.ERROR is read-only");
    check_irq("two causes");
    wr_model(REG_IRQ_EN, 32'h1, 4'hF);
    check_irq("ERROR not enabled");
    wr_model(REG_IRQ_EN, 32'h2, 4'hF);
    check_irq("ERROR enabled");
    w1c(REG_ERROR, 32'h1 << ERR_FETCH, 4'h1);
    expect_rd(REG_ERROR, 32'(model_error), "FETCH_ERR cleared alone");
    check_irq("one cause left");
    w1c(REG_ERROR, 32'h1 << ERR_TIMEOUT, 4'hF);
    expect_rd(REG_ERROR, 32'h0, "all cleared");
    check_irq("no cause after clear");

    // 9. START refusals and a legal START.
    wr_model(REG_TILE_MASK0, 32'h0, 4'hF);
    wr_model(REG_TILE_MASK1, 32'h0, 4'hF);
    wr_model(REG_PAT_COUNT, 32'd2, 4'hF);
    wr_model(REG_SHIFT_BEATS, 32'd4, 4'hF);
    refused_start("START with an empty tile mask", ERR_START_CONFIG);
    if (N_TILES < 64) begin
      wr_model(REG_TILE_MASK0, ~TILE_BITS[31:0], 4'hF);
      wr_model(REG_TILE_MASK1, ~TILE_BITS[63:32], 4'hF);
      refused_start("START with mask bits only above N_TILES", ERR_START_CONFIG);
    end
    wr_model(REG_TILE_MASK0, 32'h0000_0002, 4'hF);
    wr_model(REG_PAT_COUNT, 32'h0, 4'hF);
    refused_start("START with PAT_COUNT 0", ERR_START_CONFIG);
    wr_model(REG_PAT_COUNT, 32'h1_0000, 4'hF);
    refused_start("START with PAT_COUNT 0 in its 16 bits", ERR_START_CONFIG);
    wr_model(REG_PAT_COUNT, 32'd7, 4'hF);
    wr_model(REG_SHIFT_BEATS, 32'h0, 4'hF);
    refused_start("START with SHIFT_BEATS 0", ERR_START_CONFIG);
    wr_model(REG_SHIFT_BEATS, 32'h1000, 4'hF);
    refused_start("START with SHIFT_BEATS 0 in its 12 bits", ERR_START_CONFIG);
    count_before = start_count;
    wr_sel(REG_CTRL, 32'h1 << CTRL_START, 4'b1110);
    clocks(2);
    if (start_count != count_before) fail_now("START written without byte 0 started a run");
    wr_model(REG_SHIFT_BEATS, 32'd9, 4'hF);
    wr_model(REG_RUN_MODE, 32'h3, 4'hF);
    wr_model(REG_FETCH_TIMEOUT, 32'h1234, 4'hF);
    wr_model(REG_FAIL_SKIP, 32'hFFFF_BEEF, 4'hF);
    if (N_TILES > 32) begin
      wr_model(REG_TILE_MASK0, 32'h0, 4'hF);
      wr_model(REG_TILE_MASK1, 32'h1 << (N_TILES - 33), 4'hF);
    end
    run_len = 0;
    legal_start("legal START");
    checks++;
    if (cfg_at_start.pat_count !== 16'd7 || cfg_at_start.shift_beats !== 12'd9 ||
        cfg_at_start.outward !== 1'b1 || cfg_at_start.fetch_timeout !== 16'h1234 ||
        cfg_at_start.stop_on_fail !== 1'b1 || cfg_at_start.fail_skip !== 16'hBEEF ||
        cfg_at_start.tile_mask[N_TILES-1:0] !==
        N_TILES'({shadow[REG_TILE_MASK1], shadow[REG_TILE_MASK0]}))
      fail_now("regs_cfg_o during the start pulse");
    expect_rd(REG_STATUS, expected_value(REG_STATUS), "STATUS while busy");
    refused_start("START while the run is busy", ERR_START_BUSY);
    check_all_regs("run busy");
    end_run(1'b1, CAUSE_TIMEOUT);
    check_all_regs("after an aborted run end");
    check_irq("done while only ERROR is enabled");
    wr_model(REG_IRQ_EN, 32'h1, 4'hF);
    check_irq("done enabled");
    w1c(REG_IRQ_STATUS, 32'h0, 4'hF);
    expect_rd(REG_IRQ_STATUS, {30'h0, |model_error, model_done}, "DONE kept by a write of 0");
    w1c(REG_IRQ_STATUS, 32'h1, 4'hF);
    expect_rd(REG_IRQ_STATUS, {30'h0, |model_error, model_done}, "DONE cleared");
    check_irq("done cleared");

    // A refused START keeps the last run's status; a legal one clears it.
    wr_model(REG_PAT_COUNT, 32'h0, 4'hF);
    refused_start("START with PAT_COUNT 0 after a run", ERR_START_CONFIG);
    check_all_regs("status of the last run kept");
    wr_model(REG_PAT_COUNT, 32'd1, 4'hF);
    legal_start("second START");
    check_all_regs("second run busy, last run's status cleared");
    end_run(1'b0, CAUSE_NONE);
    check_all_regs("completed run");
    check_irq("completed run");

    // START while a serial command is busy.
    ser_len = 40;
    shadow[REG_SER_CMD] = 32'h0007_0000;
    wr(REG_SER_CMD, shadow[REG_SER_CMD]);
    clocks(1);
    refused_start("START while a serial command is busy", ERR_START_BUSY);
    wait (ser_busy === 1'b0);
    clocks(1);

    // Back to back: START, then STATUS in the next clock reads RUN_BUSY, and a
    // second START in the next clock is refused.
    run_len = 0;
    u_host.burst_we[0] = 1'b1;
    u_host.burst_adr[0] = REG_CTRL;
    u_host.burst_wdata[0] = 32'h1 << CTRL_START;
    u_host.burst_sel[0] = 4'hF;
    u_host.burst_we[1] = 1'b0;
    u_host.burst_adr[1] = REG_STATUS;
    u_host.burst_we[2] = 1'b1;
    u_host.burst_adr[2] = REG_CTRL;
    u_host.burst_wdata[2] = 32'h1 << CTRL_START;
    u_host.burst_we[3] = 1'b0;
    u_host.burst_adr[3] = REG_ERROR;
    count_before = start_count;
    u_host.burst(4);
    clocks(2);
    if (start_count != count_before + 1)
      fail_now($sformatf(
               "back-to-back STARTs: %0d start pulses, expected 1", start_count - count_before));
    checks++;
    if (u_host.burst_rdata[1][STATUS_RUN_BUSY] !== 1'b1)
      fail_now("STATUS.RUN_BUSY not 1 in the clock after the START accept edge");
    model_error[ERR_START_BUSY] = 1'b1;
    model_run_end = 1'b0;
    model_aborted = 1'b0;
    model_stopped = 1'b0;
    model_cause = 2'd0;
    expect_rd(REG_ERROR, 32'(model_error), "second back-to-back START refused");
    w1c(REG_ERROR, 32'hFF, 4'hF);

    // 10. CTRL.ABORT and CTRL.SOFT_RESET pulses (during the run).
    count_before = abort_count;
    wr(REG_CTRL, 32'h1 << CTRL_ABORT);
    write_edge = u_host.burst_accept_edge[0];
    clocks(2);
    if (abort_count != count_before + 1 || abort_edge != write_edge + 1)
      fail_now("ABORT: regs_run_abort_o not pulsed in the clock after the accept edge");
    // SOFT_RESET while the run is busy: the abort pulse at once, the soft
    // reset pulse (WRSTN) only once the run has ended; SER_BUSY reads 1 from
    // the accept until the WRSTN pulse has ended.
    count_before = soft_count;
    value = abort_count;
    wr(REG_CTRL, 32'h1 << CTRL_SOFT_RESET);
    write_edge = u_host.burst_accept_edge[0];
    clocks(2);
    if (abort_count != value + 1 || abort_edge != write_edge + 1)
      fail_now("SOFT_RESET: regs_run_abort_o not pulsed in the clock after the accept edge");
    if (soft_count != count_before)
      fail_now("SOFT_RESET while a run is busy: regs_soft_reset_o pulsed before the run ended");
    check_all_regs("registers keep their values over SOFT_RESET");
    if (soft_count != count_before)
      fail_now("SOFT_RESET while a run is busy: regs_soft_reset_o pulsed before the run ended");
    end_run(1'b1, CAUSE_SOFTWARE);
    clocks(2);
    if (soft_count != count_before + 1)
      fail_now($sformatf(
               "SOFT_RESET: %0d soft reset pulses after the run end, expected 1",
               soft_count - count_before
               ));
    else if (soft_edge <= run_end_edge || soft_edge > run_end_edge + 2)
      fail_now($sformatf(
               "SOFT_RESET: soft reset pulse at edge %0d, run end edge %0d (expected in one of the two clocks after it)",
               soft_edge,
               run_end_edge
               ));
    if (abort_count != value + 1) fail_now("SOFT_RESET: regs_run_abort_o pulsed again");
    clocks(4);
    check_all_regs("after a software abort");

    // 11. SER_CMD: legal commands, command fields and refusals.
    ser_len = 6;
    for (int i = 0; i < 6; i++) begin
      logic [31:0] cmd;
      cmd = $urandom & 32'h000F_1F1F;
      if (cmd[1:0] == 2'd3) cmd[1:0] = 2'd1;
      wr_model(REG_SER_DIN, $urandom, 4'hF);
      count_before = ser_start_count;
      wr(REG_SER_CMD, cmd | 32'hFFF0_E0E0);
      write_edge = u_host.burst_accept_edge[0];
      shadow[REG_SER_CMD] = cmd;
      ser_cmd_known = 1'b1;
      u_host.read_burst(REG_STATUS, 1, 0);
      checks++;
      if (u_host.burst_rdata[0][STATUS_SER_BUSY] !== 1'b1)
        fail_now("STATUS.SER_BUSY not 1 right after a SER_CMD write");
      clocks(1);
      if (ser_start_count != count_before + 1 || ser_start_edge != write_edge + 1)
        fail_now("SER_CMD: regs_ser_start_o not pulsed in the clock after the accept edge");
      checks++;
      if (ser_cmd_at_start.op !== ser_op_e'(cmd[1:0]) || ser_cmd_at_start.target_dr !== cmd[2] ||
          ser_cmd_at_start.capture !== cmd[3] || ser_cmd_at_start.update !== cmd[4] ||
          ser_cmd_at_start.length_m1 !== cmd[12:8] || ser_cmd_at_start.opcode !== cmd[19:16])
        fail_now($sformatf("regs_ser_cmd_o 0x%h for SER_CMD 0x%08h", ser_cmd_at_start, cmd));
      if (ser_din_at_start !== shadow[REG_SER_DIN]) fail_now("regs_ser_din_o at the start pulse");
      wait (ser_busy === 1'b0);
      clocks(1);
      check_all_regs("after a serial command");
    end
    // Refused: OP 3, while a serial command is busy, while a run is busy,
    // while WSC_SEL.EXTERNAL is 1.
    ser_len = 30;
    for (int kind = 0; kind < 4; kind++) begin
      logic [31:0] cmd;
      cmd = (kind == 0) ? 32'h0003_0003 : 32'h0000_0F01;
      if (kind == 1) begin
        wr(REG_SER_CMD, 32'h0000_0101);
        clocks(1);
      end
      if (kind == 2) legal_start("START for SER_CMD refusal");
      if (kind == 3) wr_model(REG_WSC_SEL, 32'h1, 4'hF);
      clocks(1);
      count_before = ser_start_count;
      wr(REG_SER_CMD, cmd);
      ser_cmd_known = 1'b0;
      clocks(3);
      if (ser_start_count != count_before)
        fail_now($sformatf("refused SER_CMD (case %0d) pulsed regs_ser_start_o", kind));
      model_error[ERR_SER_REFUSED] = 1'b1;
      expect_rd(REG_ERROR, 32'(model_error), $sformatf("SER_REFUSED (case %0d)", kind));
      w1c(REG_ERROR, 32'h1 << ERR_SER_REFUSED, 4'hF);
      if (kind == 1) wait (ser_busy === 1'b0);
      if (kind == 2) end_run(1'b0, CAUSE_NONE);
      if (kind == 3) wr_model(REG_WSC_SEL, 32'h0, 4'hF);
      clocks(1);
    end
    check_all_regs("after SER_CMD refusals");

    // 12. WSC_SEL: change refused while busy, same value accepted.
    ser_len = 30;
    wr(REG_SER_CMD, 32'h0000_0101);
    clocks(1);
    wr(REG_WSC_SEL, 32'h1);
    wr(REG_WSC_SEL, 32'h0);
    clocks(2);
    model_error[ERR_WSC_SEL_REFUSED] = 1'b1;
    expect_rd(REG_ERROR, 32'(model_error), "WSC_SEL change while a serial command is busy");
    expect_rd(REG_WSC_SEL, 32'h0, "WSC_SEL unchanged after refusal");
    w1c(REG_ERROR, 32'h1 << ERR_WSC_SEL_REFUSED, 4'hF);
    expect_rd(REG_ERROR, 32'(model_error), "same WSC_SEL value while busy is no error");
    wait (ser_busy === 1'b0);
    wr_model(REG_WSC_SEL, 32'h1, 4'hF);
    legal_start("START for WSC_SEL refusal");
    wr(REG_WSC_SEL, 32'h0);
    clocks(2);
    model_error[ERR_WSC_SEL_REFUSED] = 1'b1;
    expect_rd(REG_ERROR, 32'(model_error), "WSC_SEL change while a run is busy");
    expect_rd(REG_WSC_SEL, 32'h1, "WSC_SEL kept after refusal");
    expect_rd(REG_STATUS, expected_value(REG_STATUS), "STATUS.WSC_EXT");
    end_run(1'b0, CAUSE_NONE);
    check_irq("after WSC_SEL refusal");
    w1c(REG_ERROR, 32'hFF, 4'hF);
    wr_model(REG_WSC_SEL, 32'h0, 4'hF);
    check_all_regs("after WSC_SEL");
    check_cfg("after WSC_SEL");

    // 13. Diagnosis window at a run's end: ctl_stall_o is high in the clock
    //     after the end edge, so a read pipelined right behind the end gets
    //     the context the run left, never the pipeline's read.
    begin
      int cover_ctx0, cover_ctx1, cover_ctx2;
      cover_ctx0 = 0;
      cover_ctx1 = 0;
      cover_ctx2 = 0;
      for (int trial = 0; trial < 12; trial++)
      diag_end_trial(trial, trial % 6, cover_ctx0, cover_ctx1, 1'b0, cover_ctx2);
      if (cover_ctx0 == 0 || cover_ctx1 == 0)
        fail_now($sformatf(
                 "diagnosis at the run end: DIAG_CTX0 %0d and DIAG_CTX1 %0d times right after the end edge",
                 cover_ctx0,
                 cover_ctx1
                 ));
      // DIAG_CTX2 among them, the request right after the end edge in every
      // position of the three.
      for (int trial = 0; trial < 6; trial++)
      diag_end_trial(12 + trial, trial, cover_ctx0, cover_ctx1, 1'b1, cover_ctx2);
      if (cover_ctx2 == 0)
        fail_now("diagnosis at the run end: DIAG_CTX2 never read right after the end edge");
      check_all_regs("after the diagnosis reads at the run end");
    end

    // 14. CTRL.SOFT_RESET: while a run is busy the abort pulse at once and the
    //     soft reset pulse once the run has ended; while idle at once. SER_BUSY
    //     reads 1 up to the end of the WRSTN pulse; SER_CMD and START in that
    //     window are refused as busy.
    begin
      int delays[3];
      delays[0] = TAM_LATENCY + 2;
      delays[1] = 1;
      delays[2] = 6;
      for (int d = 0; d < 3; d++) begin
        soft_reset_trial($sformatf("soft reset busy, drain %0d", delays[d]), 1'b1, delays[d], 0, 0,
                         1'b0);
        for (int kind = 1; kind <= 2; kind++) begin
          soft_reset_trial($sformatf(
                           "soft reset busy, drain %0d, command %0d before the end", delays[d], kind
                           ), 1'b1, delays[d], kind, 1, 1'b0);
          for (int pos = delays[d] + 2; pos <= delays[d] + 3; pos++)
          soft_reset_trial($sformatf(
                           "soft reset busy, drain %0d, command %0d at %0d", delays[d], kind, pos),
                           1'b1, delays[d], kind, pos, 1'b0);
        end
      end
      soft_reset_trial("soft reset idle", 1'b0, 0, 0, 0, 1'b0);
      soft_reset_trial("soft reset in a serial command", 1'b0, 0, 0, 0, 1'b1);
      for (int kind = 1; kind <= 2; kind++)
      for (int pos = 1; pos <= 1 + WRSTN_CLOCKS; pos++)
      soft_reset_trial($sformatf("soft reset idle, command %0d at %0d", kind, pos), 1'b0, 0, kind,
                       pos, 1'b0);
      clocks(4);
      check_all_regs("after the soft reset trials");
      check_irq("after the soft reset trials");
    end

    // 15. A run that ends stopped on a fail: STATUS.STOPPED with RUN_END,
    //     ABORTED and ABORT_CAUSE 0, no error bit, IRQ_STATUS.DONE and irq_o
    //     as for a normal end; the stop map live; STOPPED kept by a refused
    //     START and cleared by a legal one; FAIL_SKIP and RUN_MODE written
    //     during the run are live on regs_cfg_o and reach the next START.
    begin
      logic [31:0] exp_status;
      w1c(REG_IRQ_STATUS, 32'h1, 4'hF);
      wr_model(REG_IRQ_EN, 32'h1, 4'hF);
      program_good_config();
      wr_model(REG_RUN_MODE, 32'h2, 4'hF);
      wr_model(REG_FAIL_SKIP, 32'h5, 4'hF);
      run_len = 0;
      legal_start("START of a run that stops");
      checks++;
      if (cfg_at_start.stop_on_fail !== 1'b1 || cfg_at_start.outward !== 1'b0 ||
          cfg_at_start.fail_skip !== 16'h5)
        fail_now("stop run: regs_cfg_o during the start pulse");
      wr_model(REG_FAIL_SKIP, 32'h0001_1234, 4'hF);
      wr_model(REG_RUN_MODE, 32'h1, 4'hF);
      check_cfg("stop run: configuration written while busy");
      @(posedge clk);
      stop_map   <= N_TILES'(32'h0000_0005);
      fail_map   <= N_TILES'(32'h0000_0004);
      active_map <= N_TILES'(32'h0000_0005);
      clocks(2);
      check_all_regs("stop run busy");
      check_irq("stop run busy");
      end_run_stopped();
      check_all_regs("after a stopped run");
      check_irq("after a stopped run");
      exp_status = 32'h0;
      exp_status[STATUS_RUN_END] = 1'b1;
      exp_status[STATUS_STOPPED] = 1'b1;
      exp_status[STATUS_ANY_FAIL] = 1'b1;
      expect_rd(REG_STATUS, exp_status, "STATUS after a stopped run");
      expect_rd(REG_ERROR, 32'h0, "ERROR after a stopped run");
      expect_rd(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a stopped run");
      wr_model(REG_PAT_COUNT, 32'h0, 4'hF);
      refused_start("START with PAT_COUNT 0 after a stopped run", ERR_START_CONFIG);
      expect_rd(REG_STATUS, exp_status, "STATUS of the stopped run kept by a refused START");
      wr_model(REG_PAT_COUNT, 32'd2, 4'hF);
      legal_start("START after a stopped run");
      checks++;
      if (cfg_at_start.stop_on_fail !== 1'b0 || cfg_at_start.outward !== 1'b1 ||
          cfg_at_start.fail_skip !== 16'h1234)
        fail_now("START after a stopped run: configuration written during that run not taken");
      check_all_regs("STOPPED cleared by START");
      // Stopped, then aborted: STOPPED gone, ABORTED with its cause.
      end_run(1'b1, CAUSE_FETCH);
      check_all_regs("aborted run after a stopped one");
      wr_model(REG_RUN_MODE, 32'h3, 4'hF);
      legal_start("START of a second run that stops");
      end_run_stopped();
      check_all_regs("stopped run after an aborted one");
      legal_start("START of a run that completes");
      end_run(1'b0, CAUSE_NONE);
      check_all_regs("completed run after a stopped one");
      check_irq("completed run after a stopped one");
      @(posedge clk);
      stop_map   <= '0;
      fail_map   <= '0;
      active_map <= '0;
      clocks(2);
    end

    // 16. Pin reset in operation returns every register to its reset value.
    for (int i = 0; i < NUM_REGS; i++) begin
      if (rw_mask(
              reg_offsets[i]
          ) != 0 && reg_offsets[i] != REG_SER_CMD && reg_offsets[i] != REG_WSC_SEL)
        wr_model(reg_offsets[i], 32'hFFFF_FFFF, 4'hF);
    end
    run_len = 0;
    legal_start("START before pin reset");
    @(posedge clk);
    fetch_err <= 1'b1;
    @(posedge clk);
    fetch_err <= 1'b0;
    active_map <= '0;
    fail_map <= '0;
    abort_map <= '0;
    done_map <= '0;
    stop_map <= '0;
    seq_run_cycles <= 32'h0;
    seq_stall_cycles <= 32'h0;
    fetch_fail_addr <= 32'h0;
    ser_dout <= 32'h0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    clocks(3);
    check_all_regs("after pin reset");
    check_cfg("after pin reset");
    check_irq("after pin reset");

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule

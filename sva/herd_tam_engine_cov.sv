// Cover points of herd_tam_engine for make coverage: parameter corners, run
// modes and outcomes, slot kinds, stalls, abort causes and where they land,
// stop on fail, the fail walk, context saturation, serial commands, refusals,
// register access and resets in operation. Verilator only.
module herd_tam_engine_cov
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned CHAIN_LEN   = 256,
    parameter int unsigned TAM_LATENCY = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rst_sync_n,
    // control slave
    input logic                         ctl_cyc_i,
    input logic                         ctl_stb_i,
    input logic                         ctl_we_i,
    input logic         [CTL_ADR_W-1:0] ctl_adr_i,
    input logic                         ctl_stall_o,
    input logic                         ctl_err_o,
    input logic                         irq_o,
    // pattern master
    input logic                         pat_stb_o,
    input logic                         pat_stall_i,
    // internal interfaces
    input run_cfg_t                     regs_cfg,
    input logic                         regs_run_start,
    input logic                         regs_soft_reset,
    input logic                         regs_ser_start,
    input ser_cmd_t                     regs_ser_cmd,
    input logic                         ser_busy,
    input logic                         seq_run_busy,
    input logic                         seq_run_end,
    input logic                         seq_run_aborted,
    input logic                         seq_run_stopped,
    input abort_cause_e                 seq_abort_cause,
    input slot_t                        seq_tam_issue,
    input logic                         fetch_seq_valid,
    input logic                         fetch_err,
    input logic                         fetch_timeout,
    // control registers
    input logic                         regs_run_busy,
    input logic                         regs_ser_busy,
    input logic                         regs_wsc_ext,
    input logic                         regs_ctrl_soft_reset,
    input logic                         regs_start_busy_err,
    input logic                         regs_start_cfg_err,
    input logic         [  N_TILES-1:0] regs_tile_mask,
    input logic         [    PAT_W-1:0] regs_pat_count,
    input logic         [   BEAT_W-1:0] regs_shift_beats,
    input logic                         regs_ser_refused_err,
    input ser_op_e                      regs_ser_new_op,
    input logic                         regs_wsc_refused_err,
    input logic                         regs_wsc_write_en,
    input logic                         regs_wsc_value,
    // sequencer
    input logic         [          1:0] seq_state,
    input logic                         seq_outward,
    input logic                         seq_issue_stall,
    input logic                         seq_rec_needed,
    input logic                         seq_abort_req,
    input logic                         seq_abort_take,
    input logic                         seq_stop_req,
    input logic                         seq_stop_take,
    // checker
    input logic                         chk_ram_wr_en,
    input logic                         chk_fail_any,
    input logic                         chk_fail_record,
    input ctx_t                         chk_ctx_old,
    input logic         [         15:0] chk_fail_skip,
    // fetch
    input logic         [          2:0] fetch_fifo_count
);

  // The sequencer's run states, as the specification names them.
  localparam logic [1:0] SEQ_PREFILL = 2'd1;
  localparam logic [1:0] SEQ_ISSUE = 2'd2;
  localparam logic [1:0] SEQ_DRAIN = 2'd3;

  // Run outcome at the end edge: 0 done, 1 stopped, 2 to 4 aborted by a fetch
  // ERR, a fetch timeout or software.
  logic [2:0] cov_outcome;
  logic       cov_ctl_accept;
  logic [7:0] cov_ctl_offset;

  always_comb begin
    cov_outcome = 3'd0;
    if (seq_run_stopped) cov_outcome = 3'd1;
    if (seq_run_aborted) cov_outcome = 3'd2 + 3'(seq_abort_cause) - 3'd1;
  end

  // The build's parameters, as values a covergroup can sample.
  localparam logic [6:0] COV_N_TILES = 7'(N_TILES);
  localparam logic [3:0] COV_TAM_W = 4'(TAM_W);
  localparam logic [1:0] COV_TAM_LATENCY = 2'(TAM_LATENCY);
  localparam logic COV_CHAIN_PARTIAL = (CHAIN_LEN % TAM_W) != 0;
  localparam logic COV_N4 = (N_TILES == 4);

  logic [6:0] cov_n_tiles;
  logic [3:0] cov_tam_w;
  logic [1:0] cov_tam_latency;
  logic       cov_chain_partial;

  assign cov_n_tiles       = COV_N_TILES;
  assign cov_tam_w         = COV_TAM_W;
  assign cov_tam_latency   = COV_TAM_LATENCY;
  assign cov_chain_partial = COV_CHAIN_PARTIAL;

  assign cov_ctl_accept    = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;
  assign cov_ctl_offset    = {ctl_adr_i[CTL_ADR_W-1:2], 2'b00};

  // Parameter corners of the runs that complete: the smallest and largest
  // tile count, every TAM latency, one and eight lanes, and a chain length
  // that is not a multiple of TAM_W (a partial last beat).
  covergroup cg_eng_params;
    cp_n_tiles: coverpoint cov_n_tiles {
      bins n4 = {7'd4}; bins between = {[7'd5 : 7'd63]}; bins n64 = {7'd64};
    }
    cp_tam_latency: coverpoint cov_tam_latency {bins latency[] = {[0 : 3]};}
    cp_tam_w: coverpoint cov_tam_w {
      bins one = {4'd1}; bins between = {[4'd2 : 4'd7]}; bins eight = {4'd8};
    }
    cp_chain_partial: coverpoint cov_chain_partial {bins whole = {1'b0}; bins partial = {1'b1};}
  endgroup

  // Run modes at the start pulse: inward and outward, with and without stop
  // on fail, and the fail walk and fetch timeout settings.
  covergroup cg_eng_start;
    cp_outward: coverpoint regs_cfg.outward {bins inward = {1'b0}; bins outward = {1'b1};}
    cp_stop_on_fail: coverpoint regs_cfg.stop_on_fail {bins off = {1'b0}; bins on = {1'b1};}
    cp_fail_skip: coverpoint (regs_cfg.fail_skip != '0) {bins zero = {1'b0}; bins nonzero = {1'b1};}
    cp_timeout: coverpoint (regs_cfg.fetch_timeout != '0) {bins off = {1'b0}; bins on = {1'b1};}
    x_outward_stop: cross cp_outward, cp_stop_on_fail;
  endgroup

  covergroup cg_eng_end;
    cp_outcome: coverpoint cov_outcome {
      bins done = {3'd0};
      bins stopped = {3'd1};
      bins abort_fetch = {3'd2};
      bins abort_timeout = {3'd3};
      bins abort_software = {3'd4};
    }
    cp_outward: coverpoint seq_outward {bins inward = {1'b0}; bins outward = {1'b1};}
  endgroup

  // Every beat kind issued to an active and to an inactive tile.
  covergroup cg_eng_slot;
    cp_kind: coverpoint seq_tam_issue.kind {
      bins shift = {BEAT_SHIFT}; bins capture = {BEAT_CAPTURE}; bins update = {BEAT_UPDATE};
    }
    cp_active: coverpoint seq_tam_issue.active {bins inactive = {1'b0}; bins active = {1'b1};}
    x_kind_active: cross cp_kind, cp_active;
  endgroup

  // Serial commands started, with the scan options and the broadcast opcode.
  covergroup cg_eng_ser;
    cp_op: coverpoint regs_ser_cmd.op {
      bins wir_bcast = {SER_WIR_BCAST}; bins scan = {SER_SCAN}; bins wrapper_reset = {SER_RESET};
    }
  endgroup

  covergroup cg_eng_scan;
    cp_target: coverpoint regs_ser_cmd.target_dr {bins wir = {1'b0}; bins dr = {1'b1};}
    cp_capture: coverpoint regs_ser_cmd.capture {bins off = {1'b0}; bins on = {1'b1};}
    cp_update: coverpoint regs_ser_cmd.update {bins off = {1'b0}; bins on = {1'b1};}
    x_target_capture: cross cp_target, cp_capture;
    x_target_update: cross cp_target, cp_update;
  endgroup

  covergroup cg_eng_bcast;
    cp_opcode: coverpoint regs_ser_cmd.opcode {
      bins normal = {OP_NORMAL};
      bins intest = {OP_INTEST};
      bins extest = {OP_EXTEST};
      bins isolate = {OP_ISOLATE};
      bins bypass = {OP_BYPASS};
      bins undefined = {[4'h4 : 4'hE]};
    }
  endgroup

  // Every writable register written, every register read.
  covergroup cg_eng_write;
    cp_reg: coverpoint cov_ctl_offset {
      bins ctrl = {REG_CTRL};
      bins error = {REG_ERROR};
      bins irq_en = {REG_IRQ_EN};
      bins irq_status = {REG_IRQ_STATUS};
      bins pat_base = {REG_PAT_BASE};
      bins pat_count = {REG_PAT_COUNT};
      bins shift_beats = {REG_SHIFT_BEATS};
      bins run_mode = {REG_RUN_MODE};
      bins tile_mask0 = {REG_TILE_MASK0};
      bins tile_mask1 = {REG_TILE_MASK1};
      bins fetch_timeout = {REG_FETCH_TIMEOUT};
      bins fail_skip = {REG_FAIL_SKIP};
      bins diag_index = {REG_DIAG_INDEX};
      bins ser_cmd = {REG_SER_CMD};
      bins ser_din = {REG_SER_DIN};
      bins wsc_sel = {REG_WSC_SEL};
    }
  endgroup

  covergroup cg_eng_read;
    cp_reg: coverpoint cov_ctl_offset {
      bins id = {REG_ID};
      bins config_ = {REG_CONFIG};
      bins ctrl = {REG_CTRL};
      bins status = {REG_STATUS};
      bins error = {REG_ERROR};
      bins irq_en = {REG_IRQ_EN};
      bins irq_status = {REG_IRQ_STATUS};
      bins pat_base = {REG_PAT_BASE};
      bins pat_count = {REG_PAT_COUNT};
      bins shift_beats = {REG_SHIFT_BEATS};
      bins run_mode = {REG_RUN_MODE};
      bins tile_mask0 = {REG_TILE_MASK0};
      bins tile_mask1 = {REG_TILE_MASK1};
      bins fetch_timeout = {REG_FETCH_TIMEOUT};
      bins fail_skip = {REG_FAIL_SKIP};
      bins fail_map0 = {REG_FAIL_MAP0};
      bins fail_map1 = {REG_FAIL_MAP1};
      bins abort_map0 = {REG_ABORT_MAP0};
      bins abort_map1 = {REG_ABORT_MAP1};
      bins done_map0 = {REG_DONE_MAP0};
      bins done_map1 = {REG_DONE_MAP1};
      bins active_map0 = {REG_ACTIVE_MAP0};
      bins active_map1 = {REG_ACTIVE_MAP1};
      bins run_cycles = {REG_RUN_CYCLES};
      bins stall_cycles = {REG_STALL_CYCLES};
      bins fail_addr = {REG_FAIL_ADDR};
      bins diag_index = {REG_DIAG_INDEX};
      bins diag_ctx0 = {REG_DIAG_CTX0};
      bins diag_ctx1 = {REG_DIAG_CTX1};
      bins diag_ctx2 = {REG_DIAG_CTX2};
      bins ser_cmd = {REG_SER_CMD};
      bins ser_din = {REG_SER_DIN};
      bins ser_dout = {REG_SER_DOUT};
      bins wsc_sel = {REG_WSC_SEL};
      bins stop_map0 = {REG_STOP_MAP0};
      bins stop_map1 = {REG_STOP_MAP1};
    }
  endgroup

  cg_eng_params cg_eng_params_i = new();
  cg_eng_start cg_eng_start_i = new();
  cg_eng_end cg_eng_end_i = new();
  cg_eng_slot cg_eng_slot_i = new();
  cg_eng_ser cg_eng_ser_i = new();
  cg_eng_scan cg_eng_scan_i = new();
  cg_eng_bcast cg_eng_bcast_i = new();
  cg_eng_write cg_eng_write_i = new();
  cg_eng_read cg_eng_read_i = new();

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (regs_run_start) cg_eng_start_i.sample();
      if (seq_run_end) cg_eng_end_i.sample();
      if (seq_run_end && !seq_run_aborted && !seq_run_stopped) cg_eng_params_i.sample();
      if (seq_tam_issue.valid) cg_eng_slot_i.sample();
      if (regs_ser_start) cg_eng_ser_i.sample();
      if (regs_ser_start && (regs_ser_cmd.op == SER_SCAN)) cg_eng_scan_i.sample();
      if (regs_ser_start && (regs_ser_cmd.op == SER_WIR_BCAST)) cg_eng_bcast_i.sample();
      if (cov_ctl_accept && ctl_we_i) cg_eng_write_i.sample();
      if (cov_ctl_accept && !ctl_we_i) cg_eng_read_i.sample();
    end
  end

  // Pin reset in operation: the state of the clock before the reset edge.
  // The flags are written only from the first clock out of reset on, so the
  // random initial state cannot count.
  logic cov_armed_q = 1'b0;
  logic cov_run_busy_q;
  logic cov_ser_busy_q;

  always @(posedge clk) begin
    if (rst_sync_n) cov_armed_q <= 1'b1;
    cov_run_busy_q <= rst_sync_n && seq_run_busy;
    cov_ser_busy_q <= rst_sync_n && ser_busy;
  end

  // Stall, aborts and stop on fail, by where they land.
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_issue_stall);
  c_abort_in_prefill :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_abort_take && (seq_state == SEQ_PREFILL));
  c_abort_in_issue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_abort_take && (seq_state == SEQ_ISSUE));
  c_abort_in_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    seq_abort_take && seq_rec_needed && !fetch_seq_valid);
  c_abort_after_last_issue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_abort_req && (seq_state == SEQ_DRAIN));
  c_stop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_stop_take);
  c_stop_after_last_issue :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_stop_req && (seq_state == SEQ_DRAIN));
  c_abort_wins_over_stop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_abort_take && seq_stop_req);
  c_fetch_err :
  cover property (@(posedge clk) disable iff (!rst_sync_n) fetch_err);
  c_fetch_timeout :
  cover property (@(posedge clk) disable iff (!rst_sync_n) fetch_timeout);
  c_fetch_wait_state :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pat_stb_o && pat_stall_i);
  // The specification's corner: N_TILES 4 with a wait-stated pattern slave.
  c_fetch_wait_state_n4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) COV_N4 && pat_stb_o && pat_stall_i);
  c_stall_n4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) COV_N4 && seq_issue_stall);
  c_prefetch_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) fetch_fifo_count == 3'(PREFETCH_DEPTH));

  // The fail walk and the saturating count, at the context merge.
  c_fail_recorded_first :
  cover property (@(posedge clk) disable iff (!rst_sync_n) chk_fail_record && (chk_fail_skip == '0));
  c_fail_recorded_skipped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) chk_fail_record && (chk_fail_skip != '0));
  c_fail_before_record :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    chk_ram_wr_en && chk_fail_any && !chk_ctx_old.first_valid &&
    (chk_ctx_old.fail_count < chk_fail_skip));
  c_fail_after_record :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    chk_ram_wr_en && chk_fail_any && chk_ctx_old.first_valid);
  c_fail_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    chk_ram_wr_en && chk_fail_any && (chk_ctx_old.fail_count == '1));

  // Refusals and error bits.
  c_start_busy_run :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_start_busy_err && regs_run_busy);
  c_start_busy_serial :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_start_busy_err && !regs_run_busy);
  c_start_empty_mask :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_start_cfg_err && (regs_tile_mask == '0));
  c_start_pat_count_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_start_cfg_err && (regs_pat_count == '0));
  c_start_shift_beats_zero :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_start_cfg_err && (regs_shift_beats == '0));
  c_ser_refused_run_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_ser_refused_err && regs_run_busy);
  c_ser_refused_ser_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_ser_refused_err && regs_ser_busy);
  c_ser_refused_external :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_ser_refused_err && regs_wsc_ext);
  c_ser_refused_reserved :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    regs_ser_refused_err && (regs_ser_new_op == SER_RESERVED));
  c_wsc_sel_external :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_wsc_write_en && regs_wsc_value);
  c_wsc_sel_internal :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_wsc_write_en && !regs_wsc_value);
  c_wsc_sel_refused :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_wsc_refused_err);
  c_ctl_unmapped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctl_err_o);
  c_ctl_stalled_request :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctl_cyc_i && ctl_stb_i && ctl_stall_o);
  c_diag_read_while_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    cov_ctl_accept && !ctl_we_i && (cov_ctl_offset == REG_DIAG_CTX0) && regs_run_busy);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_sync_n) irq_o);

  // Resets in operation.
  c_soft_reset_in_run :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_ctrl_soft_reset && regs_run_busy);
  c_soft_reset_idle :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_ctrl_soft_reset && !regs_run_busy);
  c_soft_reset_in_serial :
  cover property (@(posedge clk) disable iff (!rst_sync_n) regs_soft_reset && ser_busy);
  c_pin_reset_in_run :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_run_busy_q);
  c_pin_reset_in_serial :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_ser_busy_q);

endmodule

bind herd_tam_engine herd_tam_engine_cov #(
    .N_TILES    (N_TILES),
    .TAM_W      (TAM_W),
    .CHAIN_LEN  (CHAIN_LEN),
    .TAM_LATENCY(TAM_LATENCY)
) u_herd_tam_engine_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rst_sync_n          (rst_sync_n),
    .ctl_cyc_i           (ctl_cyc_i),
    .ctl_stb_i           (ctl_stb_i),
    .ctl_we_i            (ctl_we_i),
    .ctl_adr_i           (ctl_adr_i),
    .ctl_stall_o         (ctl_stall_o),
    .ctl_err_o           (ctl_err_o),
    .irq_o               (irq_o),
    .pat_stb_o           (pat_stb_o),
    .pat_stall_i         (pat_stall_i),
    .regs_cfg            (regs_cfg),
    .regs_run_start      (regs_run_start),
    .regs_soft_reset     (regs_soft_reset),
    .regs_ser_start      (regs_ser_start),
    .regs_ser_cmd        (regs_ser_cmd),
    .ser_busy            (ser_busy),
    .seq_run_busy        (seq_run_busy),
    .seq_run_end         (seq_run_end),
    .seq_run_aborted     (seq_run_aborted),
    .seq_run_stopped     (seq_run_stopped),
    .seq_abort_cause     (seq_abort_cause),
    .seq_tam_issue       (seq_tam_issue),
    .fetch_seq_valid     (fetch_seq_valid),
    .fetch_err           (fetch_err),
    .fetch_timeout       (fetch_timeout),
    .regs_run_busy       (u_regs.run_busy),
    .regs_ser_busy       (u_regs.ser_busy),
    .regs_wsc_ext        (u_regs.wsc_ext_q),
    .regs_ctrl_soft_reset(u_regs.ctrl_soft_reset),
    .regs_start_busy_err (u_regs.start_busy_err),
    .regs_start_cfg_err  (u_regs.start_cfg_err),
    .regs_tile_mask      (u_regs.tile_mask_q),
    .regs_pat_count      (u_regs.pat_count_q),
    .regs_shift_beats    (u_regs.shift_beats_q),
    .regs_ser_refused_err(u_regs.ser_refused_err),
    .regs_ser_new_op     (u_regs.ser_cmd_new.op),
    .regs_wsc_refused_err(u_regs.wsc_refused_err),
    .regs_wsc_write_en   (u_regs.wsc_write_en),
    .regs_wsc_value      (u_regs.wr_wsc_sel_value),
    .seq_state           (u_seq.state_q),
    .seq_outward         (u_seq.outward_q),
    .seq_issue_stall     (u_seq.issue_stall),
    .seq_rec_needed      (u_seq.rec_needed),
    .seq_abort_req       (u_seq.abort_req),
    .seq_abort_take      (u_seq.abort_take),
    .seq_stop_req        (u_seq.stop_req),
    .seq_stop_take       (u_seq.stop_take),
    .chk_ram_wr_en       (u_checker.ram_wr_en),
    .chk_fail_any        (u_checker.fail_any_s2),
    .chk_fail_record     (u_checker.fail_record_s2),
    .chk_ctx_old         (u_checker.ctx_old_s2),
    .chk_fail_skip       (u_checker.fail_skip_q),
    .fetch_fifo_count    (u_fetch.fifo_count)
);

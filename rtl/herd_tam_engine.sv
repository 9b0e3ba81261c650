// herd-tam test engine top: the time-shared TCM that serves every wrapped tile
// over one parallel TAM, with a Wishbone control slave, a Wishbone pattern
// master and a serial controller for the wrappers' WSC daisy chain.
module herd_tam_engine
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned CHAIN_LEN   = 256,
    parameter int unsigned TAM_LATENCY = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // control slave, Wishbone B4 pipelined
    input  logic                          ctl_cyc_i,
    input  logic                          ctl_stb_i,
    input  logic                          ctl_we_i,
    input  logic [        7:0]            ctl_adr_i,
    input  logic [       31:0]            ctl_dat_i,
    input  logic [        3:0]            ctl_sel_i,
    output logic [       31:0]            ctl_dat_o,
    output logic                          ctl_ack_o,
    output logic                          ctl_err_o,
    output logic                          ctl_stall_o,
    // pattern master, Wishbone B4 pipelined
    output logic                          pat_cyc_o,
    output logic                          pat_stb_o,
    output logic                          pat_we_o,
    output logic [       31:0]            pat_adr_o,
    output logic [        3:0]            pat_sel_o,
    output logic [       31:0]            pat_dat_o,
    input  logic [       31:0]            pat_dat_i,
    input  logic                          pat_ack_i,
    input  logic                          pat_err_i,
    input  logic                          pat_stall_i,
    // parallel TAM
    output logic [  TAM_W-1:0]            wpi_o,
    output wpc_t [N_TILES-1:0]            wpc_o,
    input  logic [N_TILES-1:0][TAM_W-1:0] wpo_i,
    // serial daisy chain and the external WSC source
    output wsc_t                          wsc_o,
    output logic                          wsi_o,
    input  logic                          wso_i,
    input  wsc_t                          ext_wsc_i,
    input  logic                          ext_wsi_i,
    output logic                          ext_wso_o,
    // level interrupt
    output logic                          irq_o
);

  // ---------------------------------------------------------------------------
  // Parameter ranges of the specification, checked at elaboration
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_SHIFT_BEATS = (1 << BEAT_W) - 1;

  if ((N_TILES < 4) || (N_TILES > MAX_TILES)) begin : g_bad_n_tiles
    $fatal(1, "herd_tam_engine: N_TILES must be 4 to 64");
  end
  if ((TAM_W < 1) || (TAM_W > MAX_TAM_W)) begin : g_bad_tam_w
    $fatal(1, "herd_tam_engine: TAM_W must be 1 to 8");
  end
  if (TAM_LATENCY > MAX_TAM_LATENCY) begin : g_bad_tam_latency
    $fatal(1, "herd_tam_engine: TAM_LATENCY must be 0 to 3");
  end
  // SHIFT_BEATS is 12 bits, so ceil(CHAIN_LEN / TAM_W) must stay within 4,095.
  if ((CHAIN_LEN < 1) || (CHAIN_LEN > MAX_SHIFT_BEATS * TAM_W)) begin : g_bad_chain_len
    $fatal(1, "herd_tam_engine: CHAIN_LEN must be 1 to 4095 x TAM_W");
  end

  // ---------------------------------------------------------------------------
  // Internal interfaces, named as in the specification's interface table
  // ---------------------------------------------------------------------------
  logic                       rst_sync_n;

  run_cfg_t                   regs_cfg;
  logic                       regs_run_start;
  logic                       regs_run_abort;
  logic                       regs_soft_reset;
  logic                       regs_ser_start;
  ser_cmd_t                   regs_ser_cmd;
  logic         [       31:0] regs_ser_din;
  logic                       regs_wsc_ext;
  logic         [        5:0] regs_diag_index;

  logic                       ser_busy;
  logic         [       31:0] ser_dout;

  rec_t                       fetch_seq_rec;
  logic                       fetch_seq_valid;
  logic                       fetch_err;
  logic                       fetch_timeout;
  logic         [       31:0] fetch_regs_fail_addr;

  logic                       seq_fetch_pop;
  logic                       seq_fetch_stop;
  slot_t                      seq_tam_issue;
  logic         [        7:0] seq_tam_wpi;
  logic                       seq_run_busy;
  logic                       seq_run_end;
  logic                       seq_run_aborted;
  logic                       seq_run_stopped;
  abort_cause_e               seq_abort_cause;
  logic         [       31:0] seq_run_cycles;
  logic         [       31:0] seq_stall_cycles;

  slot_t                      tam_chk_slot;
  logic         [        7:0] tam_chk_wpo;

  logic         [N_TILES-1:0] chk_active_map;
  logic         [N_TILES-1:0] chk_fail_map;
  logic         [N_TILES-1:0] chk_abort_map;
  logic         [N_TILES-1:0] chk_done_map;
  logic         [N_TILES-1:0] chk_stop_map;
  ctx_t                       chk_diag_ctx;
  logic                       chk_seq_fail;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  herd_tam_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  herd_tam_regs #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_cyc_i             (ctl_cyc_i),
      .ctl_stb_i             (ctl_stb_i),
      .ctl_we_i              (ctl_we_i),
      .ctl_adr_i             (ctl_adr_i),
      .ctl_dat_i             (ctl_dat_i),
      .ctl_sel_i             (ctl_sel_i),
      .ctl_dat_o             (ctl_dat_o),
      .ctl_ack_o             (ctl_ack_o),
      .ctl_err_o             (ctl_err_o),
      .ctl_stall_o           (ctl_stall_o),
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
      .fetch_regs_fail_addr_i(fetch_regs_fail_addr),
      .chk_active_map_i      (chk_active_map),
      .chk_fail_map_i        (chk_fail_map),
      .chk_abort_map_i       (chk_abort_map),
      .chk_done_map_i        (chk_done_map),
      .chk_stop_map_i        (chk_stop_map),
      .chk_diag_ctx_i        (chk_diag_ctx),
      .ser_busy_i            (ser_busy),
      .ser_dout_i            (ser_dout),
      .irq_o                 (irq_o)
  );

  herd_tam_serial #(
      .N_TILES(N_TILES)
  ) u_serial (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_ser_start_i (regs_ser_start),
      .regs_ser_cmd_i   (regs_ser_cmd),
      .regs_ser_din_i   (regs_ser_din),
      .regs_soft_reset_i(regs_soft_reset),
      .regs_wsc_ext_i   (regs_wsc_ext),
      .ser_busy_o       (ser_busy),
      .ser_dout_o       (ser_dout),
      .wsc_o            (wsc_o),
      .wsi_o            (wsi_o),
      .wso_i            (wso_i),
      .ext_wsc_i        (ext_wsc_i),
      .ext_wsi_i        (ext_wsi_i),
      .ext_wso_o        (ext_wso_o)
  );

  herd_tam_fetch #(
      .DEPTH(PREFETCH_DEPTH)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .pat_cyc_o             (pat_cyc_o),
      .pat_stb_o             (pat_stb_o),
      .pat_we_o              (pat_we_o),
      .pat_adr_o             (pat_adr_o),
      .pat_sel_o             (pat_sel_o),
      .pat_dat_o             (pat_dat_o),
      .pat_dat_i             (pat_dat_i),
      .pat_ack_i             (pat_ack_i),
      .pat_err_i             (pat_err_i),
      .pat_stall_i           (pat_stall_i),
      .regs_cfg_i            (regs_cfg),
      .regs_run_start_i      (regs_run_start),
      .seq_fetch_stop_i      (seq_fetch_stop),
      .seq_fetch_pop_i       (seq_fetch_pop),
      .fetch_seq_rec_o       (fetch_seq_rec),
      .fetch_seq_valid_o     (fetch_seq_valid),
      .fetch_err_o           (fetch_err),
      .fetch_timeout_o       (fetch_timeout),
      .fetch_regs_fail_addr_o(fetch_regs_fail_addr)
  );

  herd_tam_seq #(
      .N_TILES    (N_TILES),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .regs_cfg_i        (regs_cfg),
      .regs_run_start_i  (regs_run_start),
      .regs_run_abort_i  (regs_run_abort),
      .fetch_seq_rec_i   (fetch_seq_rec),
      .fetch_seq_valid_i (fetch_seq_valid),
      .fetch_err_i       (fetch_err),
      .fetch_timeout_i   (fetch_timeout),
      .chk_seq_fail_i    (chk_seq_fail),
      .seq_fetch_pop_o   (seq_fetch_pop),
      .seq_fetch_stop_o  (seq_fetch_stop),
      .seq_tam_issue_o   (seq_tam_issue),
      .seq_tam_wpi_o     (seq_tam_wpi),
      .seq_run_busy_o    (seq_run_busy),
      .seq_run_end_o     (seq_run_end),
      .seq_run_aborted_o (seq_run_aborted),
      .seq_run_stopped_o (seq_run_stopped),
      .seq_abort_cause_o (seq_abort_cause),
      .seq_run_cycles_o  (seq_run_cycles),
      .seq_stall_cycles_o(seq_stall_cycles)
  );

  herd_tam_tam_port #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_tam_port (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .seq_tam_issue_i(seq_tam_issue),
      .seq_tam_wpi_i  (seq_tam_wpi),
      .wpi_o          (wpi_o),
      .wpc_o          (wpc_o),
      .wpo_i          (wpo_i),
      .tam_chk_slot_o (tam_chk_slot),
      .tam_chk_wpo_o  (tam_chk_wpo)
  );

  herd_tam_checker #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W)
  ) u_checker (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_cfg_i       (regs_cfg),
      .regs_run_start_i (regs_run_start),
      .tam_chk_slot_i   (tam_chk_slot),
      .tam_chk_wpo_i    (tam_chk_wpo),
      .seq_run_busy_i   (seq_run_busy),
      .seq_run_end_i    (seq_run_end),
      .seq_run_aborted_i(seq_run_aborted),
      .seq_run_stopped_i(seq_run_stopped),
      .chk_seq_fail_o   (chk_seq_fail),
      .regs_diag_index_i(regs_diag_index),
      .chk_diag_ctx_o   (chk_diag_ctx),
      .chk_active_map_o (chk_active_map),
      .chk_fail_map_o   (chk_fail_map),
      .chk_abort_map_o  (chk_abort_map),
      .chk_done_map_o   (chk_done_map),
      .chk_stop_map_o   (chk_stop_map)
  );

endmodule

// herd-tam MISR top: a time-shared multiple-input signature register on the
// TAM's return path, one signature per tile in one RAM, with golden compare
// and majority vote over the tiles' signatures.
module herd_tam_misr
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES      = 16,
    parameter int unsigned TAM_W        = 8,
    parameter int unsigned SIG_W        = 32,
    parameter int unsigned MISR_LATENCY = 0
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
    // TAM taps: strobes as delivered to the wrappers, and their responses
    input  wpc_t [N_TILES-1:0]            wpc_i,
    input  logic [N_TILES-1:0][TAM_W-1:0] wpo_i,
    // status
    output logic                          irq_o
);

  // ---------------------------------------------------------------------------
  // Parameter ranges of the specification, checked at elaboration
  // ---------------------------------------------------------------------------
  if ((N_TILES < 4) || (N_TILES > MAX_TILES)) begin : g_bad_n_tiles
    $fatal(1, "herd_tam_misr: N_TILES must be 4 to 64");
  end
  if ((TAM_W < 1) || (TAM_W > MAX_TAM_W)) begin : g_bad_tam_w
    $fatal(1, "herd_tam_misr: TAM_W must be 1 to 8");
  end
  if (!misr_width_legal(SIG_W)) begin : g_bad_sig_w
    $fatal(1, "herd_tam_misr: SIG_W must be 16, 24 or 32");
  end
  if (MISR_LATENCY > MAX_TAM_LATENCY) begin : g_bad_latency
    $fatal(1, "herd_tam_misr: MISR_LATENCY must be 0 to 3");
  end

  // ---------------------------------------------------------------------------
  // Internal interfaces, named as in the specification's unit table
  // ---------------------------------------------------------------------------
  logic                         rst_sync_n;

  misr_cfg_t                    regs_cfg;
  logic        [     SIG_W-1:0] regs_seed;
  logic        [     SIG_W-1:0] regs_golden;
  logic                         regs_arm;
  logic                         regs_stop;
  logic                         regs_analyse;
  logic        [TILE_IDX_W-1:0] regs_sig_index;

  misr_state_e                  seq_state;
  logic                         seq_arm;
  logic                         seq_accepting;
  logic        [   N_TILES-1:0] seq_active_map;
  logic        [     TAM_W-1:0] seq_lane_mask;
  logic        [     SIG_W-1:0] seq_seed;
  logic        [          31:0] seq_slot_count;
  logic                         seq_compact_end;
  logic                         seq_compact_done;
  logic                         seq_by_count;
  logic                         seq_ana_start;
  logic                         seq_ana_rd;
  logic        [TILE_IDX_W-1:0] seq_ana_tile;
  logic                         seq_ana_count_sweep;
  logic                         seq_ana_end;

  logic                         obs_accept;
  logic                         obs_strobe_err;
  logic                         obs_slot_valid;
  logic        [TILE_IDX_W-1:0] obs_slot_tile;
  logic        [     TAM_W-1:0] obs_slot_data;

  logic        [     SIG_W-1:0] sig_ana_value;
  logic        [     SIG_W-1:0] sig_win_value;

  logic        [   N_TILES-1:0] vote_fail_map;
  logic        [   N_TILES-1:0] vote_outlier_map;
  logic        [     SIG_W-1:0] vote_maj_value;
  logic        [TILE_CNT_W-1:0] vote_maj_count;
  logic        [TILE_CNT_W-1:0] vote_active_count;
  logic                         vote_analysed;
  logic                         vote_majority;

  herd_tam_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  herd_tam_misr_regs #(
      .N_TILES     (N_TILES),
      .TAM_W       (TAM_W),
      .SIG_W       (SIG_W),
      .MISR_LATENCY(MISR_LATENCY)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_cyc_i          (ctl_cyc_i),
      .ctl_stb_i          (ctl_stb_i),
      .ctl_we_i           (ctl_we_i),
      .ctl_adr_i          (ctl_adr_i),
      .ctl_dat_i          (ctl_dat_i),
      .ctl_sel_i          (ctl_sel_i),
      .ctl_dat_o          (ctl_dat_o),
      .ctl_ack_o          (ctl_ack_o),
      .ctl_err_o          (ctl_err_o),
      .ctl_stall_o        (ctl_stall_o),
      .regs_cfg_o         (regs_cfg),
      .regs_seed_o        (regs_seed),
      .regs_golden_o      (regs_golden),
      .regs_arm_o         (regs_arm),
      .regs_stop_o        (regs_stop),
      .regs_analyse_o     (regs_analyse),
      .regs_sig_index_o   (regs_sig_index),
      .seq_state_i        (seq_state),
      .seq_active_map_i   (seq_active_map),
      .seq_slot_count_i   (seq_slot_count),
      .seq_compact_end_i  (seq_compact_end),
      .seq_compact_done_i (seq_compact_done),
      .seq_by_count_i     (seq_by_count),
      .seq_ana_end_i      (seq_ana_end),
      .obs_strobe_err_i   (obs_strobe_err),
      .vote_fail_map_i    (vote_fail_map),
      .vote_outlier_map_i (vote_outlier_map),
      .vote_maj_value_i   (vote_maj_value),
      .vote_maj_count_i   (vote_maj_count),
      .vote_active_count_i(vote_active_count),
      .vote_analysed_i    (vote_analysed),
      .vote_majority_i    (vote_majority),
      .sig_win_value_i    (sig_win_value),
      .irq_o              (irq_o)
  );

  herd_tam_misr_seq #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W),
      .SIG_W  (SIG_W)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_cfg_i           (regs_cfg),
      .regs_seed_i          (regs_seed),
      .regs_arm_i           (regs_arm),
      .regs_stop_i          (regs_stop),
      .regs_analyse_i       (regs_analyse),
      .obs_accept_i         (obs_accept),
      .seq_state_o          (seq_state),
      .seq_arm_o            (seq_arm),
      .seq_accepting_o      (seq_accepting),
      .seq_active_map_o     (seq_active_map),
      .seq_lane_mask_o      (seq_lane_mask),
      .seq_seed_o           (seq_seed),
      .seq_slot_count_o     (seq_slot_count),
      .seq_compact_end_o    (seq_compact_end),
      .seq_compact_done_o   (seq_compact_done),
      .seq_by_count_o       (seq_by_count),
      .seq_ana_start_o      (seq_ana_start),
      .seq_ana_rd_o         (seq_ana_rd),
      .seq_ana_tile_o       (seq_ana_tile),
      .seq_ana_count_sweep_o(seq_ana_count_sweep),
      .seq_ana_end_o        (seq_ana_end)
  );

  herd_tam_misr_obs #(
      .N_TILES     (N_TILES),
      .TAM_W       (TAM_W),
      .MISR_LATENCY(MISR_LATENCY)
  ) u_obs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .wpc_i           (wpc_i),
      .wpo_i           (wpo_i),
      .seq_accepting_i (seq_accepting),
      .seq_active_map_i(seq_active_map),
      .seq_lane_mask_i (seq_lane_mask),
      .obs_accept_o    (obs_accept),
      .obs_strobe_err_o(obs_strobe_err),
      .obs_slot_valid_o(obs_slot_valid),
      .obs_slot_tile_o (obs_slot_tile),
      .obs_slot_data_o (obs_slot_data)
  );

  herd_tam_misr_sig #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W),
      .SIG_W  (SIG_W)
  ) u_sig (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .seq_arm_i       (seq_arm),
      .seq_seed_i      (seq_seed),
      .obs_slot_valid_i(obs_slot_valid),
      .obs_slot_tile_i (obs_slot_tile),
      .obs_slot_data_i (obs_slot_data),
      .seq_ana_rd_i    (seq_ana_rd),
      .seq_ana_tile_i  (seq_ana_tile),
      .regs_sig_index_i(regs_sig_index),
      .sig_ana_value_o (sig_ana_value),
      .sig_win_value_o (sig_win_value)
  );

  herd_tam_misr_vote #(
      .N_TILES(N_TILES),
      .SIG_W  (SIG_W)
  ) u_vote (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .seq_arm_i            (seq_arm),
      .seq_ana_start_i      (seq_ana_start),
      .seq_ana_rd_i         (seq_ana_rd),
      .seq_ana_tile_i       (seq_ana_tile),
      .seq_ana_count_sweep_i(seq_ana_count_sweep),
      .seq_ana_end_i        (seq_ana_end),
      .seq_active_map_i     (seq_active_map),
      .regs_golden_i        (regs_golden),
      .sig_ana_value_i      (sig_ana_value),
      .vote_fail_map_o      (vote_fail_map),
      .vote_outlier_map_o   (vote_outlier_map),
      .vote_maj_value_o     (vote_maj_value),
      .vote_maj_count_o     (vote_maj_count),
      .vote_active_count_o  (vote_active_count),
      .vote_analysed_o      (vote_analysed),
      .vote_majority_o      (vote_majority)
  );

endmodule

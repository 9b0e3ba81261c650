// herd-tam PRPG top: an LFSR and phase-shifter pattern source in series on the
// TAM's forward path, one registered stage that forwards the engine's WPI and
// WPC while idle and drives the inward beat protocol itself while running.
module herd_tam_prpg
  import herd_tam_pkg::*;
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned N_TILES   = 16,
    parameter int unsigned TAM_W     = 8,
    parameter int unsigned CHAIN_LEN = 256,
    parameter int unsigned PRPG_W    = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    // control slave, Wishbone B4 pipelined
    input  logic               ctl_cyc_i,
    input  logic               ctl_stb_i,
    input  logic               ctl_we_i,
    input  logic [        7:0] ctl_adr_i,
    input  logic [       31:0] ctl_dat_i,
    input  logic [        3:0] ctl_sel_i,
    output logic [       31:0] ctl_dat_o,
    output logic               ctl_ack_o,
    output logic               ctl_err_o,
    output logic               ctl_stall_o,
    // forward TAM from the engine
    input  logic [  TAM_W-1:0] eng_wpi_i,
    input  wpc_t [N_TILES-1:0] eng_wpc_i,
    input  logic               eng_busy_i,
    // forward TAM to the wrappers
    output logic [  TAM_W-1:0] wpi_o,
    output wpc_t [N_TILES-1:0] wpc_o,
    // status
    output logic               run_busy_o,
    output logic               irq_o
);

  // ---------------------------------------------------------------------------
  // Parameter ranges of the specification, checked at elaboration
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_SHIFT_BEATS = (1 << BEAT_W) - 1;

  if ((N_TILES < 4) || (N_TILES > MAX_TILES)) begin : g_bad_n_tiles
    $fatal(1, "herd_tam_prpg: N_TILES must be 4 to 64");
  end
  if ((TAM_W < 1) || (TAM_W > MAX_TAM_W)) begin : g_bad_tam_w
    $fatal(1, "herd_tam_prpg: TAM_W must be 1 to 8");
  end
  if ((CHAIN_LEN < 1) || (CHAIN_LEN > MAX_SHIFT_BEATS * TAM_W)) begin : g_bad_chain_len
    $fatal(1, "herd_tam_prpg: CHAIN_LEN must be 1 to 4095 x TAM_W");
  end
  if (!prpg_width_legal(PRPG_W)) begin : g_bad_prpg_w
    $fatal(1, "herd_tam_prpg: PRPG_W must be 16, 24 or 32");
  end

  // ---------------------------------------------------------------------------
  // Internal interfaces, named as in the specification's unit table
  // ---------------------------------------------------------------------------
  logic                    rst_sync_n;

  prpg_cfg_t               regs_cfg;
  logic       [PRPG_W-1:0] regs_seed;
  logic                    regs_run_start;
  logic                    regs_run_abort;
  logic                    regs_run_busy;

  prpg_slot_t              seq_slot;
  logic                    seq_run_busy;
  logic                    seq_run_end;
  logic                    seq_run_aborted;

  logic       [PRPG_W-1:0] gen_state;
  logic       [ TAM_W-1:0] gen_wpi;

  logic                    stage_regs_eng_strobe;
  logic                    stage_regs_collision;

  herd_tam_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  herd_tam_prpg_regs #(
      .N_TILES  (N_TILES),
      .TAM_W    (TAM_W),
      .CHAIN_LEN(CHAIN_LEN),
      .PRPG_W   (PRPG_W)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctl_cyc_i              (ctl_cyc_i),
      .ctl_stb_i              (ctl_stb_i),
      .ctl_we_i               (ctl_we_i),
      .ctl_adr_i              (ctl_adr_i),
      .ctl_dat_i              (ctl_dat_i),
      .ctl_sel_i              (ctl_sel_i),
      .ctl_dat_o              (ctl_dat_o),
      .ctl_ack_o              (ctl_ack_o),
      .ctl_err_o              (ctl_err_o),
      .ctl_stall_o            (ctl_stall_o),
      .regs_cfg_o             (regs_cfg),
      .regs_seed_o            (regs_seed),
      .regs_run_start_o       (regs_run_start),
      .regs_run_abort_o       (regs_run_abort),
      .regs_run_busy_o        (regs_run_busy),
      .seq_run_busy_i         (seq_run_busy),
      .seq_run_end_i          (seq_run_end),
      .seq_run_aborted_i      (seq_run_aborted),
      .gen_state_i            (gen_state),
      .stage_regs_eng_strobe_i(stage_regs_eng_strobe),
      .stage_regs_collision_i (stage_regs_collision),
      .eng_busy_i             (eng_busy_i),
      .irq_o                  (irq_o)
  );

  herd_tam_prpg_seq #(
      .N_TILES(N_TILES)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_cfg_i       (regs_cfg),
      .regs_run_start_i (regs_run_start),
      .regs_run_abort_i (regs_run_abort),
      .seq_slot_o       (seq_slot),
      .seq_run_busy_o   (seq_run_busy),
      .seq_run_end_o    (seq_run_end),
      .seq_run_aborted_o(seq_run_aborted)
  );

  herd_tam_prpg_gen #(
      .TAM_W (TAM_W),
      .PRPG_W(PRPG_W)
  ) u_gen (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .regs_seed_i     (regs_seed),
      .regs_run_start_i(regs_run_start),
      .seq_slot_i      (seq_slot),
      .gen_state_o     (gen_state),
      .gen_wpi_o       (gen_wpi)
  );

  herd_tam_prpg_stage #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W)
  ) u_stage (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .eng_wpi_i              (eng_wpi_i),
      .eng_wpc_i              (eng_wpc_i),
      .eng_busy_i             (eng_busy_i),
      .seq_slot_i             (seq_slot),
      .gen_wpi_i              (gen_wpi),
      .wpi_o                  (wpi_o),
      .wpc_o                  (wpc_o),
      .stage_regs_eng_strobe_o(stage_regs_eng_strobe),
      .stage_regs_collision_o (stage_regs_collision)
  );

  assign run_busy_o = regs_run_busy;

endmodule

// herd_tam_misr control slave: Wishbone B4 pipelined register file, command
// checks, sticky error bits, the interrupt and the signature-window stall.
module herd_tam_misr_regs
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES      = 16,
    parameter int unsigned TAM_W        = 8,
    parameter int unsigned SIG_W        = 32,
    parameter int unsigned MISR_LATENCY = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Control slave, Wishbone B4 pipelined
    input  logic                         ctl_cyc_i,
    input  logic                         ctl_stb_i,
    input  logic                         ctl_we_i,
    // Bits 1:0 of the byte address are ignored: every register is a word.
    input  logic        [ CTL_ADR_W-1:0] ctl_adr_i,
    input  logic        [          31:0] ctl_dat_i,
    input  logic        [           3:0] ctl_sel_i,
    output logic        [          31:0] ctl_dat_o,
    output logic                         ctl_ack_o,
    output logic                         ctl_err_o,
    output logic                         ctl_stall_o,
    // Commands and configuration
    output misr_cfg_t                    regs_cfg_o,
    output logic        [     SIG_W-1:0] regs_seed_o,
    output logic        [     SIG_W-1:0] regs_golden_o,
    output logic                         regs_arm_o,
    output logic                         regs_stop_o,
    output logic                         regs_analyse_o,
    output logic        [TILE_IDX_W-1:0] regs_sig_index_o,
    // Status of the units
    input  misr_state_e                  seq_state_i,
    input  logic        [   N_TILES-1:0] seq_active_map_i,
    input  logic        [          31:0] seq_slot_count_i,
    input  logic                         seq_compact_end_i,
    input  logic                         seq_compact_done_i,
    input  logic                         seq_by_count_i,
    input  logic                         seq_ana_end_i,
    input  logic                         obs_strobe_err_i,
    input  logic        [   N_TILES-1:0] vote_fail_map_i,
    input  logic        [   N_TILES-1:0] vote_outlier_map_i,
    input  logic        [     SIG_W-1:0] vote_maj_value_i,
    input  logic        [TILE_CNT_W-1:0] vote_maj_count_i,
    input  logic        [TILE_CNT_W-1:0] vote_active_count_i,
    input  logic                         vote_analysed_i,
    input  logic                         vote_majority_i,
    input  logic        [     SIG_W-1:0] sig_win_value_i,
    // Interrupt
    output logic                         irq_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [31:0] CONFIG_VALUE = {
    10'b0, 6'(SIG_W), 2'b00, 2'(MISR_LATENCY), 4'(TAM_W), 8'(N_TILES)
  };
  localparam logic [TAM_W-1:0] LANE_MASK_RESET = '1;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                  ctl_accept;
  logic [ CTL_ADR_W-1:0] ctl_offset;
  logic                  ctl_hit;
  logic                  ctl_wr;
  logic                  ctl_rd;
  logic [          31:0] ctl_rd_data;
  logic [          31:0] ctl_wr_bits;

  logic                  wr_ctrl;
  logic                  wr_error;
  logic                  wr_irq_en;
  logic                  wr_irq_status;
  logic                  wr_seed;
  logic                  wr_golden;
  logic                  wr_shift_count;
  logic                  wr_mode;
  logic                  wr_tile_mask0;
  logic                  wr_tile_mask1;
  logic                  wr_lane_mask;
  logic                  wr_sig_index;

  logic                  ctl_ack_q;
  logic                  ctl_err_q;
  logic                  ctl_stall_q;
  logic [          31:0] ctl_dat_q;
  logic [MISR_ERR_W-1:0] error_q;
  logic [MISR_IRQ_W-1:0] irq_en_q;
  logic                  irq_done_q;
  logic                  irq_analysed_q;
  logic [     SIG_W-1:0] seed_q;
  logic [     SIG_W-1:0] golden_q;
  logic [          31:0] shift_count_q;
  logic                  auto_analyse_q;
  logic [   N_TILES-1:0] tile_mask_q;
  logic [     TAM_W-1:0] lane_mask_q;
  logic [TILE_IDX_W-1:0] sig_index_q;
  logic                  arm_q;
  logic                  stop_q;
  logic                  analyse_q;

  logic [ MAX_TILES-1:0] tile_mask_wide;
  logic [ MAX_TILES-1:0] active_wide;
  logic [ MAX_TILES-1:0] fail_wide;
  logic [ MAX_TILES-1:0] outlier_wide;
  logic [MISR_IRQ_W-1:0] wr_irq_en_value;
  logic [     SIG_W-1:0] wr_seed_value;
  logic [     SIG_W-1:0] wr_golden_value;
  logic [          31:0] wr_shift_count_value;
  logic [   N_TILES-1:0] wr_tile_mask_value;
  logic [     TAM_W-1:0] wr_lane_mask_value;
  logic [TILE_IDX_W-1:0] wr_sig_index_value;

  logic [           2:0] ctrl_cmd;
  logic                  ctrl_arm;
  logic                  ctrl_stop;
  logic                  ctrl_analyse;
  logic                  busy;
  logic                  arm_legal;
  logic                  analyse_legal;
  logic [MISR_ERR_W-1:0] error_set;
  logic [MISR_ERR_W-1:0] error_clr;
  logic                  error_en;
  logic                  irq_done_clr;
  logic                  irq_done_en;
  logic                  irq_analysed_clr;
  logic                  irq_analysed_en;
  logic                  no_majority;

  function automatic logic [31:0] sel_merge(
      input logic [31:0] old_word, input logic [31:0] new_word, input logic [31:0] lane_bits);
    return (old_word & ~lane_bits) | (new_word & lane_bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  assign ctl_accept = ctl_cyc_i & ctl_stb_i & ~ctl_stall_q;
  assign ctl_offset = {ctl_adr_i[CTL_ADR_W-1:2], 2'b00};
  assign ctl_wr     = ctl_accept & ctl_we_i;
  assign ctl_rd     = ctl_accept & ~ctl_we_i;

  always_comb begin
    unique case (ctl_offset)
      MISR_REG_ID, MISR_REG_CONFIG, MISR_REG_CTRL, MISR_REG_STATUS, MISR_REG_ERROR,
      MISR_REG_IRQ_EN, MISR_REG_IRQ_STATUS, MISR_REG_SEED, MISR_REG_GOLDEN,
      MISR_REG_SHIFT_COUNT, MISR_REG_MODE, MISR_REG_TILE_MASK0, MISR_REG_TILE_MASK1,
      MISR_REG_LANE_MASK, MISR_REG_FAIL_MAP0, MISR_REG_FAIL_MAP1, MISR_REG_OUTLIER_MAP0,
      MISR_REG_OUTLIER_MAP1, MISR_REG_ACTIVE_MAP0, MISR_REG_ACTIVE_MAP1, MISR_REG_SLOT_COUNT,
      MISR_REG_MAJ_VALUE, MISR_REG_VOTE, MISR_REG_SIG_INDEX, MISR_REG_SIG_VALUE:
      ctl_hit = 1'b1;
      default: ctl_hit = 1'b0;
    endcase
  end

  assign wr_ctrl = ctl_wr & (ctl_offset == MISR_REG_CTRL);
  assign wr_error = ctl_wr & (ctl_offset == MISR_REG_ERROR);
  assign wr_irq_en = ctl_wr & (ctl_offset == MISR_REG_IRQ_EN);
  assign wr_irq_status = ctl_wr & (ctl_offset == MISR_REG_IRQ_STATUS);
  assign wr_seed = ctl_wr & (ctl_offset == MISR_REG_SEED);
  assign wr_golden = ctl_wr & (ctl_offset == MISR_REG_GOLDEN);
  assign wr_shift_count = ctl_wr & (ctl_offset == MISR_REG_SHIFT_COUNT);
  assign wr_mode = ctl_wr & (ctl_offset == MISR_REG_MODE);
  assign wr_tile_mask0 = ctl_wr & (ctl_offset == MISR_REG_TILE_MASK0);
  assign wr_tile_mask1 = ctl_wr & (ctl_offset == MISR_REG_TILE_MASK1);
  assign wr_lane_mask = ctl_wr & (ctl_offset == MISR_REG_LANE_MASK);
  assign wr_sig_index = ctl_wr & (ctl_offset == MISR_REG_SIG_INDEX);

  // ---------------------------------------------------------------------------
  // Merged write data
  // ---------------------------------------------------------------------------
  assign ctl_wr_bits = {{8{ctl_sel_i[3]}}, {8{ctl_sel_i[2]}}, {8{ctl_sel_i[1]}}, {8{ctl_sel_i[0]}}};
  assign tile_mask_wide = MAX_TILES'(tile_mask_q);
  assign active_wide = MAX_TILES'(seq_active_map_i);
  assign fail_wide = MAX_TILES'(vote_fail_map_i);
  assign outlier_wide = MAX_TILES'(vote_outlier_map_i);

  assign wr_irq_en_value = MISR_IRQ_W'(sel_merge(32'(irq_en_q), ctl_dat_i, ctl_wr_bits));
  assign wr_seed_value = SIG_W'(sel_merge(32'(seed_q), ctl_dat_i, ctl_wr_bits));
  assign wr_golden_value = SIG_W'(sel_merge(32'(golden_q), ctl_dat_i, ctl_wr_bits));
  assign wr_shift_count_value = sel_merge(shift_count_q, ctl_dat_i, ctl_wr_bits);
  assign wr_lane_mask_value = TAM_W'(sel_merge(32'(lane_mask_q), ctl_dat_i, ctl_wr_bits));
  assign wr_sig_index_value = TILE_IDX_W'(sel_merge(32'(sig_index_q), ctl_dat_i, ctl_wr_bits));

  // TILE_MASK0 and TILE_MASK1 are the two halves of one mask; only its low
  // N_TILES bits are stored.
  assign wr_tile_mask_value = N_TILES'({
    sel_merge(tile_mask_wide[63:32], ctl_dat_i, wr_tile_mask1 ? ctl_wr_bits : 32'h0),
    sel_merge(tile_mask_wide[31:0], ctl_dat_i, wr_tile_mask0 ? ctl_wr_bits : 32'h0)
  });

  // ---------------------------------------------------------------------------
  // Commands: STOP before ARM before ANALYSE within one write
  // ---------------------------------------------------------------------------
  assign ctrl_cmd = wr_ctrl ? (ctl_dat_i[2:0] & {3{ctl_sel_i[0]}}) : 3'b000;
  assign ctrl_stop = ctrl_cmd[MISR_CTRL_STOP];
  assign ctrl_arm = ctrl_cmd[MISR_CTRL_ARM] & ~ctrl_stop;
  assign ctrl_analyse = ctrl_cmd[MISR_CTRL_ANALYSE] & ~ctrl_cmd[MISR_CTRL_ARM] & ~ctrl_stop;

  // Busy includes a command pulse the sequencer has not yet taken.
  assign busy = arm_q | analyse_q | (seq_state_i != MISR_IDLE);
  assign arm_legal = ctrl_arm & ~busy & (tile_mask_q != '0);
  assign analyse_legal = ctrl_analyse & ~busy & (seq_active_map_i != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q     <= 1'b0;
      stop_q    <= 1'b0;
      analyse_q <= 1'b0;
    end else begin
      arm_q     <= arm_legal;
      stop_q    <= ctrl_stop;
      analyse_q <= analyse_legal;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    error_set                         = '0;
    error_set[MISR_ERR_ARM_BUSY]      = ctrl_arm & busy;
    error_set[MISR_ERR_ARM_EMPTY]     = ctrl_arm & ~busy & (tile_mask_q == '0);
    error_set[MISR_ERR_ANALYSE_BUSY]  = ctrl_analyse & busy;
    error_set[MISR_ERR_ANALYSE_EMPTY] = ctrl_analyse & ~busy & (seq_active_map_i == '0);
    error_set[MISR_ERR_STROBE]        = obs_strobe_err_i;
  end

  // A new event wins over a write-one-to-clear in the same clock.
  assign error_clr = wr_error ? (ctl_dat_i[MISR_ERR_W-1:0] & {MISR_ERR_W{ctl_sel_i[0]}}) : '0;
  assign error_en  = wr_error | (error_set != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_en) begin
      error_q <= (error_q & ~error_clr) | error_set;
    end
  end

  assign irq_done_clr = wr_irq_status & ctl_sel_i[0] & ctl_dat_i[MISR_IRQ_DONE];
  assign irq_done_en = irq_done_clr | seq_compact_end_i;
  assign irq_analysed_clr = wr_irq_status & ctl_sel_i[0] & ctl_dat_i[MISR_IRQ_ANALYSED];
  assign irq_analysed_en = irq_analysed_clr | seq_ana_end_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done_q <= 1'b0;
    end else if (irq_done_en) begin
      irq_done_q <= seq_compact_end_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_analysed_q <= 1'b0;
    end else if (irq_analysed_en) begin
      irq_analysed_q <= seq_ana_end_i;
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
      seed_q <= '0;
    end else if (wr_seed) begin
      seed_q <= wr_seed_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      golden_q <= '0;
    end else if (wr_golden) begin
      golden_q <= wr_golden_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_count_q <= '0;
    end else if (wr_shift_count) begin
      shift_count_q <= wr_shift_count_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_analyse_q <= 1'b0;
    end else if (wr_mode & ctl_sel_i[0]) begin
      auto_analyse_q <= ctl_dat_i[MISR_MODE_AUTO_ANALYSE];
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
      lane_mask_q <= LANE_MASK_RESET;
    end else if (wr_lane_mask) begin
      lane_mask_q <= wr_lane_mask_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_index_q <= '0;
    end else if (wr_sig_index) begin
      sig_index_q <= wr_sig_index_value;
    end
  end

  // The window's read port registers the new tile at the edge after the
  // SIG_INDEX write: the slave takes no request in that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_stall_q <= 1'b0;
    end else begin
      ctl_stall_q <= wr_sig_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and termination
  // ---------------------------------------------------------------------------
  assign no_majority = vote_analysed_i & ~vote_majority_i;

  always_comb begin
    ctl_rd_data = '0;
    unique case (ctl_offset)
      MISR_REG_ID:           ctl_rd_data = MISR_ID_VALUE;
      MISR_REG_CONFIG:       ctl_rd_data = CONFIG_VALUE;
      MISR_REG_CTRL:         ctl_rd_data = '0;
      MISR_REG_STATUS: begin
        ctl_rd_data[MISR_STATUS_BUSY]        = busy;
        ctl_rd_data[MISR_STATUS_ARMED]       = (seq_state_i == MISR_ARMED);
        ctl_rd_data[MISR_STATUS_DRAIN]       = (seq_state_i == MISR_DRAIN);
        ctl_rd_data[MISR_STATUS_ANALYSING]   = (seq_state_i == MISR_ANALYSE);
        ctl_rd_data[MISR_STATUS_COMPACT_END] = seq_compact_done_i;
        ctl_rd_data[MISR_STATUS_BY_COUNT]    = seq_by_count_i;
        ctl_rd_data[MISR_STATUS_ANALYSED]    = vote_analysed_i;
        ctl_rd_data[MISR_STATUS_MAJORITY]    = vote_majority_i;
        ctl_rd_data[MISR_STATUS_NO_MAJORITY] = no_majority;
        ctl_rd_data[MISR_STATUS_ANY_FAIL]    = (vote_fail_map_i != '0);
      end
      MISR_REG_ERROR:        ctl_rd_data[MISR_ERR_W-1:0] = error_q;
      MISR_REG_IRQ_EN:       ctl_rd_data[MISR_IRQ_W-1:0] = irq_en_q;
      MISR_REG_IRQ_STATUS: begin
        ctl_rd_data[MISR_IRQ_DONE]     = irq_done_q;
        ctl_rd_data[MISR_IRQ_ERROR]    = |error_q;
        ctl_rd_data[MISR_IRQ_ANALYSED] = irq_analysed_q;
      end
      MISR_REG_SEED:         ctl_rd_data = 32'(seed_q);
      MISR_REG_GOLDEN:       ctl_rd_data = 32'(golden_q);
      MISR_REG_SHIFT_COUNT:  ctl_rd_data = shift_count_q;
      MISR_REG_MODE:         ctl_rd_data[MISR_MODE_AUTO_ANALYSE] = auto_analyse_q;
      MISR_REG_TILE_MASK0:   ctl_rd_data = tile_mask_wide[31:0];
      MISR_REG_TILE_MASK1:   ctl_rd_data = tile_mask_wide[63:32];
      MISR_REG_LANE_MASK:    ctl_rd_data = 32'(lane_mask_q);
      MISR_REG_FAIL_MAP0:    ctl_rd_data = fail_wide[31:0];
      MISR_REG_FAIL_MAP1:    ctl_rd_data = fail_wide[63:32];
      MISR_REG_OUTLIER_MAP0: ctl_rd_data = outlier_wide[31:0];
      MISR_REG_OUTLIER_MAP1: ctl_rd_data = outlier_wide[63:32];
      MISR_REG_ACTIVE_MAP0:  ctl_rd_data = active_wide[31:0];
      MISR_REG_ACTIVE_MAP1:  ctl_rd_data = active_wide[63:32];
      MISR_REG_SLOT_COUNT:   ctl_rd_data = seq_slot_count_i;
      MISR_REG_MAJ_VALUE:    ctl_rd_data = 32'(vote_maj_value_i);
      MISR_REG_VOTE: begin
        ctl_rd_data[TILE_CNT_W-1:0] = vote_maj_count_i;
        ctl_rd_data[MISR_VOTE_ACTIVE_LSB+:TILE_CNT_W] = vote_active_count_i;
      end
      MISR_REG_SIG_INDEX:    ctl_rd_data = 32'(sig_index_q);
      MISR_REG_SIG_VALUE:    ctl_rd_data = 32'(sig_win_value_i);
      default:               ctl_rd_data = '0;
    endcase
  end

  // Every accepted request terminates in the next clock: ACK inside the map,
  // ERR outside it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ack_q <= 1'b0;
      ctl_err_q <= 1'b0;
    end else begin
      ctl_ack_q <= ctl_accept & ctl_hit;
      ctl_err_q <= ctl_accept & ~ctl_hit;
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

  assign regs_cfg_o.shift_count = shift_count_q;
  assign regs_cfg_o.auto_analyse = auto_analyse_q;
  assign regs_cfg_o.lane_mask = MAX_TAM_W'(lane_mask_q);
  assign regs_cfg_o.tile_mask = tile_mask_wide;
  assign regs_seed_o = seed_q;
  assign regs_golden_o = golden_q;
  assign regs_arm_o = arm_q;
  assign regs_stop_o = stop_q;
  assign regs_analyse_o = analyse_q;
  assign regs_sig_index_o = sig_index_q;

  assign irq_o = (irq_done_q & irq_en_q[MISR_IRQ_DONE]) |
      ((|error_q) & irq_en_q[MISR_IRQ_ERROR]) | (irq_analysed_q & irq_en_q[MISR_IRQ_ANALYSED]);

  // Byte lanes within a word are selected by ctl_sel_i, not by the address.
  logic unused_adr_bits;
  assign unused_adr_bits = ^ctl_adr_i[1:0];

endmodule

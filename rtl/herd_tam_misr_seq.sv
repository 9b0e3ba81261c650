// herd_tam_misr sequencer: idle, armed, drain and analyse states, the
// configuration latched at ARM, the compacted-slot counter with its count
// end, and the read addresses of the two analysis sweeps.
module herd_tam_misr_seq
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned TAM_W   = 8,
    parameter int unsigned SIG_W   = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  misr_cfg_t                    regs_cfg_i,
    input  logic        [     SIG_W-1:0] regs_seed_i,
    input  logic                         regs_arm_i,
    input  logic                         regs_stop_i,
    input  logic                         regs_analyse_i,
    input  logic                         obs_accept_i,
    output misr_state_e                  seq_state_o,
    output logic                         seq_arm_o,
    output logic                         seq_accepting_o,
    output logic        [   N_TILES-1:0] seq_active_map_o,
    output logic        [     TAM_W-1:0] seq_lane_mask_o,
    output logic        [     SIG_W-1:0] seq_seed_o,
    output logic        [          31:0] seq_slot_count_o,
    output logic                         seq_compact_end_o,
    output logic                         seq_compact_done_o,
    output logic                         seq_by_count_o,
    output logic                         seq_ana_start_o,
    output logic                         seq_ana_rd_o,
    output logic        [TILE_IDX_W-1:0] seq_ana_tile_o,
    output logic                         seq_ana_count_sweep_o,
    output logic                         seq_ana_end_o
);

  localparam logic [TILE_IDX_W-1:0] LAST_TILE = TILE_IDX_W'(N_TILES - 1);

  misr_state_e                  state_q;
  misr_state_e                  state_d;
  logic                         drain_last_q;
  misr_sweep_e                  sweep_q;
  logic        [TILE_IDX_W-1:0] ana_tile_q;

  logic        [   N_TILES-1:0] active_map_q;
  logic        [     TAM_W-1:0] lane_mask_q;
  logic        [     SIG_W-1:0] seed_q;
  logic        [          31:0] shift_count_q;
  logic                         auto_analyse_q;

  logic        [          31:0] slot_count_q;
  logic        [          31:0] slot_count_inc;
  logic                         slot_count_en;
  logic                         count_end;
  logic                         end_by_count_q;
  logic                         compact_done_q;

  logic                         armed;
  logic                         arm_take;
  logic                         stop_taken;
  logic                         compact_stop;
  logic                         drain_end;
  logic                         ana_start;
  logic                         ana_reading;
  logic                         ana_end;

  // ---------------------------------------------------------------------------
  // Compaction end: a STOP taken while armed, or the slot that brings the
  // count to SHIFT_COUNT (a stop in the same clock refuses that slot).
  // ---------------------------------------------------------------------------
  assign armed = (state_q == MISR_ARMED);
  // The control slave raises ARM only while idle; the state check keeps a
  // latched configuration from changing under a compaction all the same.
  assign arm_take = (state_q == MISR_IDLE) & regs_arm_i;
  assign stop_taken = armed & regs_stop_i;
  assign seq_accepting_o = armed & ~regs_stop_i;

  assign slot_count_inc = slot_count_q + 32'd1;
  assign count_end = obs_accept_i & (shift_count_q != '0) & (slot_count_inc == shift_count_q);
  assign compact_stop = stop_taken | count_end;

  // The last compacted slot is sampled at the stop edge at the latest and
  // written two edges later.
  assign drain_end = (state_q == MISR_DRAIN) & drain_last_q;

  assign ana_start = ((state_q == MISR_IDLE) & regs_analyse_i) | (drain_end & auto_analyse_q);
  assign ana_reading = (state_q == MISR_ANALYSE) & (sweep_q != SWEEP_TAIL);
  assign ana_end = (state_q == MISR_ANALYSE) & (sweep_q == SWEEP_TAIL);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MISR_IDLE: begin
        if (arm_take) begin
          state_d = MISR_ARMED;
        end else if (regs_analyse_i) begin
          state_d = MISR_ANALYSE;
        end
      end
      MISR_ARMED: begin
        if (compact_stop) begin
          state_d = MISR_DRAIN;
        end
      end
      MISR_DRAIN: begin
        if (drain_last_q && auto_analyse_q) begin
          state_d = MISR_ANALYSE;
        end else if (drain_last_q) begin
          state_d = MISR_IDLE;
        end
      end
      MISR_ANALYSE: begin
        if (ana_end) begin
          state_d = MISR_IDLE;
        end
      end
      default: state_d = MISR_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MISR_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Two drain clocks: the stop edge X enters DRAIN, X + 1 marks the last
  // drain clock, X + 2 leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_last_q <= 1'b0;
    end else begin
      drain_last_q <= (state_q == MISR_DRAIN) & ~drain_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration latched at ARM
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_map_q   <= '0;
      lane_mask_q    <= '0;
      seed_q         <= '0;
      shift_count_q  <= '0;
      auto_analyse_q <= 1'b0;
    end else if (arm_take) begin
      active_map_q   <= regs_cfg_i.tile_mask[N_TILES-1:0];
      lane_mask_q    <= regs_cfg_i.lane_mask[TAM_W-1:0];
      seed_q         <= regs_seed_i;
      shift_count_q  <= regs_cfg_i.shift_count;
      auto_analyse_q <= regs_cfg_i.auto_analyse;
    end
  end

  // ---------------------------------------------------------------------------
  // Compacted slots since ARM, saturating
  // ---------------------------------------------------------------------------
  assign slot_count_en = arm_take | (obs_accept_i & (slot_count_q != '1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else if (slot_count_en) begin
      slot_count_q <= arm_take ? '0 : slot_count_inc;
    end
  end

  // The cause is kept from the stop edge; STATUS shows it with COMPACT_END.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_by_count_q <= 1'b0;
    end else if (arm_take | compact_stop) begin
      end_by_count_q <= ~arm_take & ~stop_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_done_q <= 1'b0;
    end else if (arm_take | drain_end) begin
      compact_done_q <= ~arm_take;
    end
  end

  // ---------------------------------------------------------------------------
  // Analysis sweeps: tiles 0 .. N_TILES-1 twice, then one clock for the last
  // read's processing.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q    <= SWEEP_CAND;
      ana_tile_q <= '0;
    end else if (ana_start) begin
      sweep_q    <= SWEEP_CAND;
      ana_tile_q <= '0;
    end else if (ana_reading) begin
      if ((ana_tile_q == LAST_TILE) && (sweep_q == SWEEP_CAND)) begin
        sweep_q    <= SWEEP_COUNT;
        ana_tile_q <= '0;
      end else if (ana_tile_q == LAST_TILE) begin
        sweep_q    <= SWEEP_TAIL;
        ana_tile_q <= '0;
      end else begin
        ana_tile_q <= ana_tile_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seq_state_o = state_q;
  assign seq_arm_o = arm_take;
  assign seq_active_map_o = active_map_q;
  assign seq_lane_mask_o = lane_mask_q;
  assign seq_seed_o = seed_q;
  assign seq_slot_count_o = slot_count_q;
  assign seq_compact_end_o = drain_end;
  assign seq_compact_done_o = compact_done_q;
  assign seq_by_count_o = compact_done_q & end_by_count_q;
  assign seq_ana_start_o = ana_start;
  assign seq_ana_rd_o = ana_reading;
  assign seq_ana_tile_o = ana_tile_q;
  assign seq_ana_count_sweep_o = (sweep_q == SWEEP_COUNT);
  assign seq_ana_end_o = ana_end;

  // Only the low TAM_W lanes and N_TILES tiles of the configuration exist.
  logic unused_seq_inputs;
  assign unused_seq_inputs = ^{regs_cfg_i.lane_mask, regs_cfg_i.tile_mask};

endmodule

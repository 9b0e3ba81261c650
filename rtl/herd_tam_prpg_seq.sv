// herd_tam_prpg sequencer: run state, round-robin slot, beat and pattern
// counters of the inward beat protocol, abort and the run end. No fetch, so a
// slot issues in every clock of a run.
module herd_tam_prpg_seq
  import herd_tam_pkg::*;
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input  logic       clk,
    input  logic       rst_n,
    input  prpg_cfg_t  regs_cfg_i,
    input  logic       regs_run_start_i,
    input  logic       regs_run_abort_i,
    output prpg_slot_t seq_slot_o,
    output logic       seq_run_busy_o,
    output logic       seq_run_end_o,
    output logic       seq_run_aborted_o
);

  localparam int unsigned SEL_W = $clog2(N_TILES);
  localparam logic [SEL_W-1:0] TILE_LAST = SEL_W'(N_TILES - 1);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_ISSUE = 2'd1,
    // The last slot has issued; its strobe is at the pins in this clock.
    ST_LAST  = 2'd2
  } run_state_e;

  run_state_e               state_q;
  run_state_e               state_d;
  logic                     state_en;

  // Run configuration latched at the start pulse
  logic       [N_TILES-1:0] tile_mask_q;
  logic       [ BEAT_W-1:0] shift_beats_q;
  logic       [  PAT_W-1:0] pat_count_m1_q;

  // Position of the slot that issues at the end of this clock
  logic       [  SEL_W-1:0] tile_q;
  logic       [ BEAT_W-1:0] beat_q;
  logic       [  PAT_W-1:0] pattern_q;
  logic                     pos_en;

  logic                     issue;
  logic                     abort_take;
  logic                     tile_wrap;
  logic                     beat_capture;
  logic                     pattern_wrap;
  logic                     slot_last;

  // ---------------------------------------------------------------------------
  // Issue and end
  // ---------------------------------------------------------------------------
  // An abort is taken only while slots remain to issue; in ST_LAST the run
  // completes.
  assign abort_take = (state_q == ST_ISSUE) & regs_run_abort_i;
  assign issue = (state_q == ST_ISSUE) & ~regs_run_abort_i;

  assign tile_wrap = (tile_q == TILE_LAST);
  assign beat_capture = (beat_q == shift_beats_q);
  assign pattern_wrap = (pattern_q == pat_count_m1_q);
  assign slot_last = tile_wrap & beat_capture & pattern_wrap;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (regs_run_start_i) begin
          state_d = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        if (abort_take) begin
          state_d = ST_IDLE;
        end else if (slot_last) begin
          state_d = ST_LAST;
        end
      end
      ST_LAST: begin
        state_d = ST_IDLE;
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign state_en = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration latch
  // ---------------------------------------------------------------------------
  // PAT_COUNT and SHIFT_BEATS are not zero here: the register file refuses a
  // start with either at zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_mask_q    <= '0;
      shift_beats_q  <= '0;
      pat_count_m1_q <= '0;
    end else if (regs_run_start_i) begin
      tile_mask_q    <= regs_cfg_i.tile_mask[N_TILES-1:0];
      shift_beats_q  <= regs_cfg_i.shift_beats;
      pat_count_m1_q <= regs_cfg_i.pat_count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot, beat and pattern counters: tile fastest, then beat 0 .. L (L the
  // capture beat), then pattern
  // ---------------------------------------------------------------------------
  assign pos_en = regs_run_start_i | issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q    <= '0;
      beat_q    <= '0;
      pattern_q <= '0;
    end else if (pos_en) begin
      if (regs_run_start_i) begin
        tile_q    <= '0;
        beat_q    <= '0;
        pattern_q <= '0;
      end else if (!tile_wrap) begin
        tile_q <= tile_q + 1'b1;
      end else begin
        tile_q <= '0;
        if (!beat_capture) begin
          beat_q <= beat_q + 1'b1;
        end else begin
          beat_q    <= '0;
          pattern_q <= pattern_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seq_slot_o.valid = issue;
  assign seq_slot_o.first = (tile_q == '0) & ~beat_capture;
  assign seq_slot_o.capture = beat_capture;
  assign seq_slot_o.active = tile_mask_q[tile_q];
  assign seq_slot_o.tile = TILE_IDX_W'(tile_q);

  assign seq_run_busy_o = (state_q != ST_IDLE);
  assign seq_run_end_o = (state_q == ST_LAST) | abort_take;
  assign seq_run_aborted_o = abort_take;

endmodule

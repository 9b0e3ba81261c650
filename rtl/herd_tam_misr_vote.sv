// herd_tam_misr analyses: golden compare and the majority-vote candidate in
// the first sweep over the signatures, the candidate's count and the outlier
// map in the second, the majority verdict at the end edge.
module herd_tam_misr_vote
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned SIG_W   = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  seq_arm_i,
    input  logic                  seq_ana_start_i,
    input  logic                  seq_ana_rd_i,
    input  logic [TILE_IDX_W-1:0] seq_ana_tile_i,
    input  logic                  seq_ana_count_sweep_i,
    input  logic                  seq_ana_end_i,
    input  logic [   N_TILES-1:0] seq_active_map_i,
    input  logic [     SIG_W-1:0] regs_golden_i,
    input  logic [     SIG_W-1:0] sig_ana_value_i,
    output logic [   N_TILES-1:0] vote_fail_map_o,
    output logic [   N_TILES-1:0] vote_outlier_map_o,
    output logic [     SIG_W-1:0] vote_maj_value_o,
    output logic [TILE_CNT_W-1:0] vote_maj_count_o,
    output logic [TILE_CNT_W-1:0] vote_active_count_o,
    output logic                  vote_analysed_o,
    output logic                  vote_majority_o
);

  // The tag of the read in flight: it meets its data one edge after the read.
  logic                  tag_valid_q;
  logic [TILE_IDX_W-1:0] tag_tile_q;
  logic                  tag_count_sweep_q;

  logic [     SIG_W-1:0] golden_q;
  logic [   N_TILES-1:0] fail_map_q;
  logic [   N_TILES-1:0] outlier_map_q;
  logic [     SIG_W-1:0] cand_q;
  logic [TILE_CNT_W-1:0] cand_votes_q;
  logic [TILE_CNT_W-1:0] maj_count_q;
  logic [TILE_CNT_W-1:0] maj_count_d;
  logic [TILE_CNT_W-1:0] active_count_q;
  logic                  analysed_q;
  logic                  majority_q;

  logic [ MAX_TILES-1:0] active_wide;
  logic                  tag_active;
  logic                  sweep_cand;
  logic                  sweep_count;
  logic                  match_cand;
  logic                  match_golden;
  logic [   N_TILES-1:0] tag_dec;
  logic                  results_clear;
  logic [  TILE_CNT_W:0] maj_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= seq_ana_rd_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_tile_q        <= '0;
      tag_count_sweep_q <= 1'b0;
    end else if (seq_ana_rd_i) begin
      tag_tile_q        <= seq_ana_tile_i;
      tag_count_sweep_q <= seq_ana_count_sweep_i;
    end
  end

  // ---------------------------------------------------------------------------
  // One tile a clock; inactive tiles are read but skipped.
  // ---------------------------------------------------------------------------
  assign active_wide  = MAX_TILES'(seq_active_map_i);
  assign tag_active   = tag_valid_q & active_wide[tag_tile_q];
  assign sweep_cand   = tag_active & ~tag_count_sweep_q;
  assign sweep_count  = tag_active & tag_count_sweep_q;
  assign match_cand   = (sig_ana_value_i == cand_q);
  assign match_golden = (sig_ana_value_i == golden_q);

  always_comb begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      tag_dec[tile] = (tag_tile_q == TILE_IDX_W'(tile));
    end
  end

  // ARM and the analysis start clear every result of the last analysis.
  assign results_clear = seq_arm_i | seq_ana_start_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      golden_q <= '0;
    end else if (seq_ana_start_i) begin
      golden_q <= regs_golden_i;
    end
  end

  // Sweep 1: golden compare, active count, majority-vote candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_map_q     <= '0;
      active_count_q <= '0;
    end else if (results_clear) begin
      fail_map_q     <= '0;
      active_count_q <= '0;
    end else if (sweep_cand) begin
      fail_map_q     <= fail_map_q | (tag_dec & {N_TILES{~match_golden}});
      active_count_q <= active_count_q + 1'b1;
    end
  end

  // A candidate that meets a different signature loses a vote; with no vote
  // left the next signature becomes the candidate. A signature on more than
  // half of the tiles is the candidate at the end of the sweep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q       <= '0;
      cand_votes_q <= '0;
    end else if (results_clear) begin
      cand_q       <= '0;
      cand_votes_q <= '0;
    end else if (sweep_cand) begin
      if (cand_votes_q == '0) begin
        cand_q       <= sig_ana_value_i;
        cand_votes_q <= TILE_CNT_W'(1);
      end else if (match_cand) begin
        cand_votes_q <= cand_votes_q + 1'b1;
      end else begin
        cand_votes_q <= cand_votes_q - 1'b1;
      end
    end
  end

  // Sweep 2: the candidate's count and the outliers
  assign maj_count_d = maj_count_q + TILE_CNT_W'(sweep_count & match_cand);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maj_count_q   <= '0;
      outlier_map_q <= '0;
    end else if (results_clear) begin
      maj_count_q   <= '0;
      outlier_map_q <= '0;
    end else if (sweep_count) begin
      maj_count_q   <= maj_count_d;
      outlier_map_q <= outlier_map_q | (tag_dec & {N_TILES{~match_cand}});
    end
  end

  // The verdict takes the count with the last tile processed at the end edge.
  assign maj_twice = {maj_count_d, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      analysed_q <= 1'b0;
      majority_q <= 1'b0;
    end else if (results_clear) begin
      analysed_q <= 1'b0;
      majority_q <= 1'b0;
    end else if (seq_ana_end_i) begin
      analysed_q <= 1'b1;
      majority_q <= (maj_twice > {1'b0, active_count_q});
    end
  end

  assign vote_fail_map_o = fail_map_q;
  assign vote_outlier_map_o = outlier_map_q;
  assign vote_maj_value_o = cand_q;
  assign vote_maj_count_o = maj_count_q;
  assign vote_active_count_o = active_count_q;
  assign vote_analysed_o = analysed_q;
  assign vote_majority_o = majority_q;

endmodule

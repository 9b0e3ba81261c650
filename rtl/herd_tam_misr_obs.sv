// herd_tam_misr observer: reduces each clock's WPC strobes to one shift-slot
// observation, aligns it to the response by MISR_LATENCY flops, applies the
// compaction rule and registers the compacted slot's tile and masked WPO.
module herd_tam_misr_obs
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES      = 16,
    parameter int unsigned TAM_W        = 8,
    parameter int unsigned MISR_LATENCY = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  wpc_t [   N_TILES-1:0]            wpc_i,
    input  logic [   N_TILES-1:0][TAM_W-1:0] wpo_i,
    input  logic                             seq_accepting_i,
    input  logic [   N_TILES-1:0]            seq_active_map_i,
    input  logic [     TAM_W-1:0]            seq_lane_mask_i,
    output logic                             obs_accept_o,
    output logic                             obs_strobe_err_o,
    output logic                             obs_slot_valid_o,
    output logic [TILE_IDX_W-1:0]            obs_slot_tile_o,
    output logic [     TAM_W-1:0]            obs_slot_data_o
);

  localparam int unsigned SEL_W = $clog2(N_TILES);
  // The reduction tree has a leaf for every tile index the encoding can name.
  localparam int unsigned LEAVES = 1 << TILE_IDX_W;

  logic      [   N_TILES-1:0] slot_vec;
  logic      [    LEAVES-1:0] slot_leaves;
  logic      [  2*LEAVES-1:1] tree_any;
  logic      [  2*LEAVES-1:1] tree_multi;
  logic      [TILE_IDX_W-1:0] tile_now;
  misr_obs_t                  obs_now;
  misr_obs_t                  obs_aligned;
  misr_obs_t                  obs_prev_q;
  logic                       same_tile;
  logic                       rule_break;
  logic      [ MAX_TILES-1:0] active_wide;
  logic                       active_hit;
  logic      [     SEL_W-1:0] wpo_sel;

  logic                       slot_valid_q;
  logic      [TILE_IDX_W-1:0] slot_tile_q;
  logic      [     TAM_W-1:0] slot_data_q;

  // ---------------------------------------------------------------------------
  // Shift slots of this clock: a capture in the same clock wins in the
  // wrapper, and update does not move a segment.
  // ---------------------------------------------------------------------------
  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_slot
    assign slot_vec[tile] = wpc_i[tile].shift & ~wpc_i[tile].capture;
  end

  assign slot_leaves = LEAVES'(slot_vec);

  // Balanced tree: a node has a slot when either half has one, several when
  // either half has several or both halves have one. Its depth is log2 of the
  // leaves, so the input-to-flop path stays short at 64 tiles.
  always_comb begin
    tree_any   = '0;
    tree_multi = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      tree_any[LEAVES+leaf]   = slot_leaves[leaf];
      tree_multi[LEAVES+leaf] = 1'b0;
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      tree_any[node] = tree_any[2*node] | tree_any[2*node+1];
      tree_multi[node] = tree_multi[2*node] | tree_multi[2*node+1] |
          (tree_any[2*node] & tree_any[2*node+1]);
    end
  end

  // With one slot set, each index bit is the OR of the slots whose index has
  // that bit; with several the index is not used.
  always_comb begin
    tile_now = '0;
    for (int bit_idx = 0; bit_idx < TILE_IDX_W; bit_idx++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if (((leaf >> bit_idx) & 1) == 1) begin
          tile_now[bit_idx] = tile_now[bit_idx] | slot_leaves[leaf];
        end
      end
    end
  end

  assign obs_now.valid = tree_any[1];
  assign obs_now.multi = tree_multi[1];
  assign obs_now.tile  = tile_now;

  // ---------------------------------------------------------------------------
  // Alignment: the observation reaches the sample stage in the clock in which
  // its response is at wpo_i.
  // ---------------------------------------------------------------------------
  if (MISR_LATENCY == 0) begin : g_align_none
    assign obs_aligned = obs_now;
  end else begin : g_align_pipe
    misr_obs_t [MISR_LATENCY-1:0] obs_pipe_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        obs_pipe_q <= '0;
      end else begin
        obs_pipe_q[0] <= obs_now;
        for (int stage = 1; stage < MISR_LATENCY; stage++) begin
          obs_pipe_q[stage] <= obs_pipe_q[stage-1];
        end
      end
    end

    assign obs_aligned = obs_pipe_q[MISR_LATENCY-1];
  end

  // The previous aligned clock, whatever the state: a lone slot of the same
  // tile there would put a read on a pending write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_prev_q <= '0;
    end else begin
      obs_prev_q <= obs_aligned;
    end
  end

  // ---------------------------------------------------------------------------
  // Compaction rule
  // ---------------------------------------------------------------------------
  assign same_tile = obs_prev_q.valid & ~obs_prev_q.multi & (obs_prev_q.tile == obs_aligned.tile);
  assign rule_break = obs_aligned.valid & (obs_aligned.multi | same_tile);
  assign active_wide = MAX_TILES'(seq_active_map_i);
  assign active_hit = active_wide[obs_aligned.tile];

  assign obs_accept_o = seq_accepting_i & obs_aligned.valid & ~rule_break & active_hit;
  assign obs_strobe_err_o = seq_accepting_i & rule_break;

  // ---------------------------------------------------------------------------
  // Sample stage: the compacted slot's tile and its lane-masked response
  // ---------------------------------------------------------------------------
  assign wpo_sel = obs_aligned.tile[SEL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= obs_accept_o;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tile_q <= '0;
      slot_data_q <= '0;
    end else if (obs_accept_o) begin
      slot_tile_q <= obs_aligned.tile;
      slot_data_q <= wpo_i[wpo_sel] & seq_lane_mask_i;
    end
  end

  assign obs_slot_valid_o = slot_valid_q;
  assign obs_slot_tile_o  = slot_tile_q;
  assign obs_slot_data_o  = slot_data_q;

  // Update strobes never start a compaction.
  logic unused_obs_inputs;
  always_comb begin
    unused_obs_inputs = 1'b0;
    for (int tile = 0; tile < N_TILES; tile++) begin
      unused_obs_inputs = unused_obs_inputs ^ wpc_i[tile].update;
    end
  end

endmodule

// Bound checker of herd_tam_misr: control slave handshake, stall and sticky
// errors; the signature RMW (no read of a tile with its write pending); the
// compaction window and count; the drain and analysis lengths; the maps.
module herd_tam_misr_sva
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rst_sync_n,
    input logic                         ctl_cyc_i,
    input logic                         ctl_stb_i,
    input logic                         ctl_we_i,
    input logic        [           7:0] ctl_adr_i,
    input logic        [          31:0] ctl_dat_i,
    input logic        [           3:0] ctl_sel_i,
    input logic                         ctl_ack_o,
    input logic                         ctl_err_o,
    input logic                         ctl_stall_o,
    input misr_state_e                  seq_state,
    input misr_state_e                  seq_state_d,
    input logic        [   N_TILES-1:0] seq_active_map,
    input logic        [          31:0] seq_slot_count,
    input logic        [          31:0] seq_shift_count,
    input logic                         seq_compact_end,
    input logic                         seq_ana_start,
    input logic                         seq_ana_rd,
    input logic                         seq_ana_end,
    input logic                         obs_accept,
    input logic                         obs_slot_valid,
    input logic        [TILE_IDX_W-1:0] obs_slot_tile,
    input logic                         ram_rd_a_en,
    input logic        [TILE_IDX_W-1:0] ram_rd_a_tile,
    input logic                         ram_wr_en,
    input logic        [TILE_IDX_W-1:0] ram_wr_tile,
    input logic        [   N_TILES-1:0] vote_fail_map,
    input logic        [   N_TILES-1:0] vote_outlier_map,
    input logic                         vote_analysed,
    input logic                         vote_majority,
    input logic        [MISR_ERR_W-1:0] error_q
);

  localparam int unsigned ANA_CLOCKS = 2 * N_TILES;

  logic                  sva_off;
  logic                  sva_accept;
  logic                  sva_wr_error;
  logic                  sva_wr_sig_index;
  logic                  sva_pipe_read;
  // Tile vectors are kept at the full index range, so any index the RAM
  // ports carry selects a bit.
  logic [ MAX_TILES-1:0] sva_rd_onehot;
  logic [ MAX_TILES-1:0] sva_wr_onehot;
  logic [ MAX_TILES-1:0] sva_active_wide;

  // Values of the clock before
  logic                  sva_prev_valid_q;
  logic                  sva_accept_prev_q;
  logic                  sva_wr_error_prev_q;
  logic                  sva_wr_sig_index_prev_q;
  logic [MISR_ERR_W-1:0] sva_dat_prev_q;
  logic                  sva_sel0_prev_q;
  logic [MISR_ERR_W-1:0] sva_error_prev_q;
  logic                  sva_slot_valid_prev_q;
  logic [TILE_IDX_W-1:0] sva_slot_tile_prev_q;
  logic                  sva_stop_edge_q;
  logic                  sva_stop_edge_prev_q;

  // Shadows: the pending write of each tile, the clocks of an analysis
  logic [ MAX_TILES-1:0] sva_wr_pending_q;
  logic                  sva_ana_open_q;
  logic [          31:0] sva_ana_clocks_q;

  // Off while either reset is low: the first clocks after power-up are not
  // checked until the synchroniser has released the block.
  assign sva_off = !rst_n || !rst_sync_n;

  assign sva_accept = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;
  assign sva_wr_error = sva_accept && ctl_we_i && ({ctl_adr_i[7:2], 2'b00} == MISR_REG_ERROR);
  assign sva_wr_sig_index = sva_accept && ctl_we_i &&
      ({ctl_adr_i[7:2], 2'b00} == MISR_REG_SIG_INDEX);

  assign sva_active_wide = MAX_TILES'(seq_active_map);

  // A pipeline read is a port A read outside the analysis sweep.
  assign sva_pipe_read = ram_rd_a_en && !seq_ana_rd;

  always_comb begin
    sva_rd_onehot = '0;
    sva_wr_onehot = '0;
    if (sva_pipe_read) begin
      sva_rd_onehot[ram_rd_a_tile] = 1'b1;
    end
    if (ram_wr_en) begin
      sva_wr_onehot[ram_wr_tile] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_prev_valid_q        <= 1'b0;
      sva_accept_prev_q       <= 1'b0;
      sva_wr_error_prev_q     <= 1'b0;
      sva_wr_sig_index_prev_q <= 1'b0;
      sva_dat_prev_q          <= '0;
      sva_sel0_prev_q         <= 1'b0;
      sva_error_prev_q        <= '0;
      sva_slot_valid_prev_q   <= 1'b0;
      sva_slot_tile_prev_q    <= '0;
      sva_stop_edge_q         <= 1'b0;
      sva_stop_edge_prev_q    <= 1'b0;
      sva_wr_pending_q        <= '0;
      sva_ana_open_q          <= 1'b0;
      sva_ana_clocks_q        <= '0;
    end else begin
      sva_prev_valid_q        <= 1'b1;
      sva_accept_prev_q       <= sva_accept;
      sva_wr_error_prev_q     <= sva_wr_error;
      sva_wr_sig_index_prev_q <= sva_wr_sig_index;
      sva_dat_prev_q          <= ctl_dat_i[MISR_ERR_W-1:0];
      sva_sel0_prev_q         <= ctl_sel_i[0];
      sva_error_prev_q        <= error_q;
      sva_slot_valid_prev_q   <= obs_slot_valid;
      sva_slot_tile_prev_q    <= obs_slot_tile;
      sva_stop_edge_q         <= (seq_state == MISR_ARMED) && (seq_state_d == MISR_DRAIN);
      sva_stop_edge_prev_q    <= sva_stop_edge_q;
      // A read of a tile opens its pending write; the write closes it.
      sva_wr_pending_q        <= (sva_wr_pending_q & ~sva_wr_onehot) | sva_rd_onehot;
      if (seq_ana_start) begin
        sva_ana_open_q   <= 1'b1;
        sva_ana_clocks_q <= '0;
      end else begin
        if (seq_ana_end) begin
          sva_ana_open_q <= 1'b0;
        end
        if (sva_ana_clocks_q != '1) begin
          sva_ana_clocks_q <= sva_ana_clocks_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control slave
  // ---------------------------------------------------------------------------
  a_ctl_no_orphan :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_prev_valid_q |-> (!(ctl_ack_o || ctl_err_o) || sva_accept_prev_q))
  else $error("misr: control ACK or ERR without a request one clock earlier");

  a_ctl_terminated :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_accept_prev_q |-> (ctl_ack_o || ctl_err_o))
  else $error("misr: accepted control request not terminated one clock later");

  a_ctl_ack_err_exclusive :
  assert property (@(posedge clk) disable iff (sva_off) !(ctl_ack_o && ctl_err_o))
  else $error("misr: control ACK and ERR together");

  a_ctl_stall_after_index :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_prev_valid_q |-> (ctl_stall_o == sva_wr_sig_index_prev_q))
  else $error("misr: stall not exactly the clock after a SIG_INDEX write");

  // A set error bit falls only with a write of one to it.
  a_error_sticky :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_prev_valid_q |-> ((sva_error_prev_q & ~error_q &
      ~((sva_wr_error_prev_q && sva_sel0_prev_q) ? sva_dat_prev_q : '0)) == '0))
  else $error("misr: sticky error bit cleared without a write of one");

  // ---------------------------------------------------------------------------
  // Signature read-modify-write
  // ---------------------------------------------------------------------------
  a_no_read_with_write_pending :
  assert property (@(posedge clk) disable iff (sva_off)
    ram_rd_a_en |-> !sva_wr_pending_q[ram_rd_a_tile])
  else $error("misr: signature read of tile %0d with its write pending", ram_rd_a_tile);

  a_pending_write_done :
  assert property (@(posedge clk) disable iff (sva_off) (sva_wr_pending_q & ~sva_wr_onehot) == '0)
  else $error("misr: a signature read was not written back at the next edge");

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (sva_off) ram_wr_en |-> sva_wr_pending_q[ram_wr_tile])
  else $error("misr: signature of tile %0d written without its read", ram_wr_tile);

  a_write_window :
  assert property (@(posedge clk) disable iff (sva_off)
    ram_wr_en |-> ((seq_state == MISR_ARMED) || (seq_state == MISR_DRAIN)))
  else $error("misr: signature written outside ARMED and DRAIN");

  a_analysis_quiet :
  assert property (@(posedge clk) disable iff (sva_off)
    seq_ana_rd |-> ((sva_wr_pending_q == '0) && !ram_wr_en && !obs_slot_valid))
  else $error("misr: analysis read with a compaction in flight");

  // ---------------------------------------------------------------------------
  // Compaction
  // ---------------------------------------------------------------------------
  a_accept_armed :
  assert property (@(posedge clk) disable iff (sva_off) obs_accept |-> (seq_state == MISR_ARMED))
  else $error("misr: slot compacted outside ARMED");

  a_slot_active :
  assert property (@(posedge clk) disable iff (sva_off)
    obs_slot_valid |-> sva_active_wide[obs_slot_tile])
  else $error("misr: slot of inactive tile %0d compacted", obs_slot_tile);

  a_slot_tiles_apart :
  assert property (@(posedge clk) disable iff (sva_off)
    (obs_slot_valid && sva_slot_valid_prev_q) |-> (obs_slot_tile != sva_slot_tile_prev_q))
  else $error("misr: tile %0d compacted in two consecutive clocks", obs_slot_tile);

  a_slot_count_bound :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_shift_count != '0) |-> (seq_slot_count <= seq_shift_count))
  else $error("misr: SLOT_COUNT above SHIFT_COUNT");

  a_compact_end_two_edges :
  assert property (@(posedge clk) disable iff (sva_off) seq_compact_end == sva_stop_edge_prev_q)
  else $error("misr: compaction end not two edges after the stop edge");

  // ---------------------------------------------------------------------------
  // Analyses
  // ---------------------------------------------------------------------------
  a_analysis_length :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_ana_open_q |-> (seq_ana_end == (sva_ana_clocks_q == 32'(ANA_CLOCKS))))
  else $error("misr: analysis end not 2 x N_TILES + 1 edges after its start");

  a_analysis_end_open :
  assert property (@(posedge clk) disable iff (sva_off) seq_ana_end |-> sva_ana_open_q)
  else $error("misr: analysis end without a start");

  a_majority_analysed :
  assert property (@(posedge clk) disable iff (sva_off) vote_majority |-> vote_analysed)
  else $error("misr: MAJORITY without an analysis");

  a_maps_active :
  assert property (@(posedge clk) disable iff (sva_off)
    ((vote_fail_map | vote_outlier_map) & ~seq_active_map) == '0)
  else $error("misr: fail or outlier map bit of an inactive tile");

  // The bus bits not used above are part of the slave's interface.
  logic unused_sva_inputs;
  assign unused_sva_inputs = ^{ctl_adr_i[1:0], ctl_dat_i[31:MISR_ERR_W], ctl_sel_i[3:1]};

endmodule

bind herd_tam_misr herd_tam_misr_sva #(
    .N_TILES(N_TILES)
) u_herd_tam_misr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rst_sync_n      (rst_sync_n),
    .ctl_cyc_i       (ctl_cyc_i),
    .ctl_stb_i       (ctl_stb_i),
    .ctl_we_i        (ctl_we_i),
    .ctl_adr_i       (ctl_adr_i),
    .ctl_dat_i       (ctl_dat_i),
    .ctl_sel_i       (ctl_sel_i),
    .ctl_ack_o       (ctl_ack_o),
    .ctl_err_o       (ctl_err_o),
    .ctl_stall_o     (ctl_stall_o),
    .seq_state       (seq_state),
    .seq_state_d     (u_seq.state_d),
    .seq_active_map  (seq_active_map),
    .seq_slot_count  (seq_slot_count),
    .seq_shift_count (u_seq.shift_count_q),
    .seq_compact_end (seq_compact_end),
    .seq_ana_start   (seq_ana_start),
    .seq_ana_rd      (seq_ana_rd),
    .seq_ana_end     (seq_ana_end),
    .obs_accept      (obs_accept),
    .obs_slot_valid  (obs_slot_valid),
    .obs_slot_tile   (obs_slot_tile),
    .ram_rd_a_en     (u_sig.ram_rd_a_en),
    .ram_rd_a_tile   (TILE_IDX_W'(u_sig.ram_rd_a_addr)),
    .ram_wr_en       (u_sig.ram_wr_en),
    .ram_wr_tile     (TILE_IDX_W'(u_sig.ram_wr_addr)),
    .vote_fail_map   (vote_fail_map),
    .vote_outlier_map(vote_outlier_map),
    .vote_analysed   (vote_analysed),
    .vote_majority   (vote_majority),
    .error_q         (u_regs.error_q)
);

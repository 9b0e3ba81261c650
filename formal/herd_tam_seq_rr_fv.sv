// Formal harness of herd_tam_seq: each tile is served exactly once in every
// window of N_TILES consecutive issued slots, and two issues of one tile are
// N_TILES - 1 other issues apart.
module herd_tam_seq_rr_fv
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_LATENCY = 0
) (
    input logic     clk,
    input logic     rst_n,
    input run_cfg_t regs_cfg_i,
    input logic     regs_run_start_i,
    input logic     regs_run_abort_i,
    input rec_t     fetch_seq_rec_i,
    input logic     fetch_seq_valid_i,
    input logic     fetch_err_i,
    input logic     fetch_timeout_i,
    input logic     chk_seq_fail_i
);

  localparam int unsigned SEL_W = $clog2(N_TILES);
  localparam int unsigned CNT_W = $clog2(N_TILES + 1);
  localparam logic [TILE_IDX_W-1:0] TILE_LAST = TILE_IDX_W'(N_TILES - 1);

  // Every input is free: the configuration, the start and abort pulses, the
  // FIFO head and the fetch error pulses may take any value in any clock, a
  // superset of what the control registers and the fetch unit can drive.
  // Reset is low in the first clock and free afterwards (reset in operation).
  slot_t seq_tam_issue;
  logic  fv_init_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  herd_tam_seq #(
      .N_TILES    (N_TILES),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cfg_i        (regs_cfg_i),
      .regs_run_start_i  (regs_run_start_i),
      .regs_run_abort_i  (regs_run_abort_i),
      .fetch_seq_rec_i   (fetch_seq_rec_i),
      .fetch_seq_valid_i (fetch_seq_valid_i),
      .fetch_err_i       (fetch_err_i),
      .fetch_timeout_i   (fetch_timeout_i),
      .chk_seq_fail_i    (chk_seq_fail_i),
      .seq_fetch_pop_o   (),
      .seq_fetch_stop_o  (),
      .seq_tam_issue_o   (seq_tam_issue),
      .seq_tam_wpi_o     (),
      .seq_run_busy_o    (),
      .seq_run_end_o     (),
      .seq_run_aborted_o (),
      .seq_run_stopped_o (),
      .seq_abort_cause_o (),
      .seq_run_cycles_o  (),
      .seq_stall_cycles_o()
  );

  // ---------------------------------------------------------------------------
  // Registered history: the last N_TILES issued tiles of the run, newest at
  // index 0, and how many of them are filled. A START begins a new run, whose
  // first beat starts again at tile 0.
  // ---------------------------------------------------------------------------
  logic [   N_TILES-1:0][TILE_IDX_W-1:0] fv_hist_q;
  logic [     CNT_W-1:0]                 fv_hist_cnt_q;
  logic [TILE_IDX_W-1:0]                 fv_tile;
  logic                                  fv_issue;

  assign fv_issue = seq_tam_issue.valid;
  assign fv_tile  = seq_tam_issue.tile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_hist_q     <= '0;
      fv_hist_cnt_q <= '0;
    end else if (regs_run_start_i) begin
      fv_hist_q     <= '0;
      fv_hist_cnt_q <= '0;
    end else if (fv_issue) begin
      fv_hist_q <= {fv_hist_q[N_TILES-2:0], fv_tile};
      if (fv_hist_cnt_q != CNT_W'(N_TILES)) begin
        fv_hist_cnt_q <= fv_hist_cnt_q + 1'b1;
      end
    end
  end

  function automatic logic [TILE_IDX_W-1:0] next_tile(logic [TILE_IDX_W-1:0] tile);
    next_tile = (tile == TILE_LAST) ? '0 : tile + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // The property. A tile in range that differs from each of the previous
  // N_TILES - 1 issues makes every window of N_TILES issues a permutation of
  // the tiles; the same tile N_TILES issues back makes the gap exact.
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && fv_issue) begin
      a_tile_in_range : assert ({1'b0, fv_tile} < 7'(N_TILES));
      a_first_tile_zero : assert ((fv_hist_cnt_q != '0) || (fv_tile == '0));
      if (fv_hist_cnt_q == CNT_W'(N_TILES)) begin
        a_tile_returns : assert (fv_tile == fv_hist_q[N_TILES-1]);
      end
    end
  end

  for (genvar idx = 0; idx < N_TILES - 1; idx++) begin : g_window
    always_comb begin
      if (rst_n && fv_issue && (CNT_W'(idx) < fv_hist_cnt_q)) begin
        a_tile_distinct : assert (fv_tile != fv_hist_q[idx]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive: the history is a run of
  // consecutive tiles in range, and the slot counter is the successor of the
  // newest entry (tile 0 before the first issue).
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      i_slot_in_range : assert ({1'b0, u_seq.slot_q} < (SEL_W + 1)'(N_TILES));
      if (fv_hist_cnt_q == '0) begin
        i_slot_first : assert (u_seq.slot_q == '0);
      end else begin
        i_slot_next : assert (TILE_IDX_W'(u_seq.slot_q) == next_tile(fv_hist_q[0]));
      end
      i_cnt_in_range : assert (fv_hist_cnt_q <= CNT_W'(N_TILES));
    end
  end

  for (genvar idx = 0; idx < N_TILES - 1; idx++) begin : g_hist_chain
    always_comb begin
      if (rst_n && (CNT_W'(idx + 1) < fv_hist_cnt_q)) begin
        i_hist_chain : assert (fv_hist_q[idx] == next_tile(fv_hist_q[idx+1]));
      end
    end
  end

  for (genvar idx = 0; idx < N_TILES; idx++) begin : g_hist_range
    always_comb begin
      if (rst_n && (CNT_W'(idx) < fv_hist_cnt_q)) begin
        i_hist_in_range : assert ({1'b0, fv_hist_q[idx]} < 7'(N_TILES));
      end
    end
  end

endmodule

// herd-tam shared checker: masked compare of each sampled slot, the stop
// request for stop on fail, per-tile context read-modify-write (one update a
// clock, FAIL_SKIP for the fail walk), summary maps and the diagnosis port.
module herd_tam_checker
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned TAM_W   = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  run_cfg_t               regs_cfg_i,
    input  logic                   regs_run_start_i,
    input  slot_t                  tam_chk_slot_i,
    input  logic     [        7:0] tam_chk_wpo_i,
    input  logic                   seq_run_busy_i,
    input  logic                   seq_run_end_i,
    input  logic                   seq_run_aborted_i,
    input  logic                   seq_run_stopped_i,
    output logic                   chk_seq_fail_o,
    input  logic     [        5:0] regs_diag_index_i,
    output ctx_t                   chk_diag_ctx_o,
    output logic     [N_TILES-1:0] chk_active_map_o,
    output logic     [N_TILES-1:0] chk_fail_map_o,
    output logic     [N_TILES-1:0] chk_abort_map_o,
    output logic     [N_TILES-1:0] chk_done_map_o,
    output logic     [N_TILES-1:0] chk_stop_map_o
);

  localparam int unsigned AW = $clog2(N_TILES);
  localparam logic [7:0] LANE_MASK = 8'((9'd1 << TAM_W) - 9'd1);

  // ---------------------------------------------------------------------------
  // Pipeline (edges relative to the issue edge I, TL = TAM_LATENCY):
  //   s1 = tam_chk_slot_i, sampled at I+1+TL by the TAM port
  //   s2 = fail bits, slot, context read data and valid bit, at I+2+TL
  //   merge in the clock ending at I+3+TL, written at that edge
  // A tile's next visit issues N_TILES >= 4 clocks later, so its read at
  // I+N_TILES+2+TL comes N_TILES-1 edges after this write: no forwarding.
  // The compare's fail bits also go to the sequencer in the clock ending at
  // I+2+TL, for stop on fail.
  // ---------------------------------------------------------------------------
  logic                cmp_en_s1;
  logic  [        7:0] fail_s1;
  slot_t               chk_slot_s2;
  logic  [        7:0] chk_fail_s2;
  logic                ctx_valid_rd_s2;
  logic                diag_sel_s2;

  logic                ram_rd_en;
  logic  [     AW-1:0] ram_rd_addr;
  logic                ram_rd_valid;
  logic  [  CTX_W-1:0] ram_rd_data;
  logic                ram_wr_en;
  logic  [     AW-1:0] ram_wr_addr;
  ctx_t                ram_wr_data;

  logic  [N_TILES-1:0] ctx_valid_q;
  logic  [N_TILES-1:0] wr_tile_dec;
  logic                diag_in_range;
  logic                fail_any_s2;
  ctx_t                ctx_old_s2;
  ctx_t                ctx_merged;
  logic                fail_record_s2;
  logic  [       15:0] fail_skip_q;

  logic  [N_TILES-1:0] active_map_q;
  logic  [N_TILES-1:0] fail_map_q;
  logic  [N_TILES-1:0] abort_map_q;
  logic  [N_TILES-1:0] done_map_q;
  logic  [N_TILES-1:0] stop_map_q;

  // ---------------------------------------------------------------------------
  // Compare (sample stage -> s2)
  // ---------------------------------------------------------------------------
  assign cmp_en_s1 = tam_chk_slot_i.valid & tam_chk_slot_i.active &
      (tam_chk_slot_i.kind == BEAT_SHIFT);
  assign fail_s1 = (tam_chk_wpo_i ^ tam_chk_slot_i.expected) & tam_chk_slot_i.mask &
      LANE_MASK & {8{cmp_en_s1}};

  // The sequencer stops on this at the compare edge when stop on fail is on.
  assign chk_seq_fail_o = (fail_s1 != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_slot_s2 <= '0;
      chk_fail_s2 <= '0;
    end else begin
      chk_slot_s2 <= tam_chk_slot_i;
      chk_fail_s2 <= fail_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Context read: the pipeline owns the port while a run is busy, the
  // diagnosis window (DIAG_INDEX) otherwise.
  // ---------------------------------------------------------------------------
  assign diag_in_range = ({1'b0, regs_diag_index_i} < 7'(N_TILES));

  always_comb begin
    if (seq_run_busy_i) begin
      ram_rd_en    = tam_chk_slot_i.valid;
      ram_rd_addr  = tam_chk_slot_i.tile[AW-1:0];
      ram_rd_valid = ctx_valid_q[tam_chk_slot_i.tile[AW-1:0]];
    end else begin
      ram_rd_en    = 1'b1;
      ram_rd_addr  = regs_diag_index_i[AW-1:0];
      ram_rd_valid = diag_in_range && ctx_valid_q[regs_diag_index_i[AW-1:0]];
    end
  end

  // The valid bit travels with the read data, so an unwritten (or cleared)
  // context reads as all zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_rd_s2 <= 1'b0;
    end else if (ram_rd_en) begin
      ctx_valid_rd_s2 <= ram_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_sel_s2 <= 1'b0;
    end else begin
      diag_sel_s2 <= ~seq_run_busy_i;
    end
  end

  herd_tam_ctx_ram #(
      .DEPTH(N_TILES),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk      (clk),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Merge and write (s2 -> RAM at I+3+TL)
  // ---------------------------------------------------------------------------
  assign ctx_old_s2 = ctx_valid_rd_s2 ? ctx_t'(ram_rd_data) : '0;
  assign fail_any_s2 = (chk_fail_s2 != '0);

  // The old count is the number of earlier fails (exact below saturation), so
  // the record lands on fail number FAIL_SKIP + 1; first_valid keeps it
  // unique once the count saturates.
  assign fail_record_s2 = fail_any_s2 && !ctx_old_s2.first_valid &&
      (ctx_old_s2.fail_count == fail_skip_q);

  always_comb begin
    ctx_merged = ctx_old_s2;
    if (fail_any_s2) begin
      if (ctx_old_s2.fail_count != '1) begin
        ctx_merged.fail_count = ctx_old_s2.fail_count + 1'b1;
      end
      ctx_merged.fail_union = ctx_old_s2.fail_union | chk_fail_s2;
      ctx_merged.fail       = 1'b1;
    end
    if (fail_record_s2) begin
      ctx_merged.first_valid   = 1'b1;
      ctx_merged.first_pattern = chk_slot_s2.pattern;
      ctx_merged.first_beat    = chk_slot_s2.beat;
      ctx_merged.first_mask    = chk_fail_s2;
    end
  end

  assign ram_wr_en   = chk_slot_s2.valid & chk_slot_s2.active & (chk_slot_s2.kind == BEAT_SHIFT);
  assign ram_wr_addr = chk_slot_s2.tile[AW-1:0];
  assign ram_wr_data = ctx_merged;

  always_comb begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      wr_tile_dec[tile] = ram_wr_en && (chk_slot_s2.tile == TILE_IDX_W'(tile));
    end
  end

  // START clears every context at once by clearing the valid vector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
    end else if (regs_run_start_i) begin
      ctx_valid_q <= '0;
    end else if (ram_wr_en) begin
      ctx_valid_q <= ctx_valid_q | wr_tile_dec;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary maps
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_map_q <= '0;
      fail_skip_q  <= '0;
    end else if (regs_run_start_i) begin
      active_map_q <= regs_cfg_i.tile_mask[N_TILES-1:0];
      fail_skip_q  <= regs_cfg_i.fail_skip;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_map_q <= '0;
    end else if (regs_run_start_i) begin
      fail_map_q <= '0;
    end else if (fail_any_s2) begin
      fail_map_q <= fail_map_q | wr_tile_dec;
    end
  end

  // A stopped run tested no tile to the end: it sets the stop map, never the
  // done map, so no tile of it reads passed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_map_q <= '0;
      done_map_q  <= '0;
      stop_map_q  <= '0;
    end else if (regs_run_start_i) begin
      abort_map_q <= '0;
      done_map_q  <= '0;
      stop_map_q  <= '0;
    end else if (seq_run_end_i) begin
      if (seq_run_aborted_i) begin
        abort_map_q <= active_map_q;
      end else if (seq_run_stopped_i) begin
        stop_map_q <= active_map_q;
      end else begin
        done_map_q <= active_map_q;
      end
    end
  end

  assign chk_active_map_o = active_map_q;
  assign chk_fail_map_o = fail_map_q;
  assign chk_abort_map_o = abort_map_q;
  assign chk_done_map_o = done_map_q;
  assign chk_stop_map_o = stop_map_q;

  // ---------------------------------------------------------------------------
  // Diagnosis window: DIAG_INDEX is addressed in the clock after it changes
  // and its context is here after the next edge; zero while the pipeline
  // owns the read port (and in the clock after it hands the port back).
  // ---------------------------------------------------------------------------
  assign chk_diag_ctx_o = (diag_sel_s2 && !seq_run_busy_i && ctx_valid_rd_s2) ?
      ctx_t'(ram_rd_data) : '0;

  // Only the tile mask and FAIL_SKIP of the configuration are the checker's;
  // the s2 slot's expected value and mask are consumed in the compare stage.
  logic unused_checker_inputs;
  assign unused_checker_inputs = ^{regs_cfg_i, chk_slot_s2.expected, chk_slot_s2.mask};

endmodule

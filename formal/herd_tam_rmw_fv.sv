// Formal harness of herd_tam_seq, herd_tam_tam_port and herd_tam_checker:
// the context read-modify-write never reads a tile's context while a write of
// that tile is pending.
module herd_tam_rmw_fv
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned TAM_LATENCY = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input run_cfg_t                          regs_cfg_i,
    input logic                              regs_run_start_i,
    input logic                              regs_run_abort_i,
    input rec_t                              fetch_seq_rec_i,
    input logic                              fetch_seq_valid_i,
    input logic                              fetch_err_i,
    input logic                              fetch_timeout_i,
    input logic     [N_TILES-1:0][TAM_W-1:0] wpo_i,
    input logic     [        5:0]            regs_diag_index_i
);

  // Slot ages: stage 0 is the delay-line flop loaded at the issue edge I,
  // stage TAM_LATENCY + 1 the sample stage, TAM_LATENCY + 2 the merge stage,
  // written at the edge that ends its clock.
  localparam int unsigned N_STAGES = TAM_LATENCY + 3;
  localparam logic [TILE_IDX_W-1:0] TILE_LAST = TILE_IDX_W'(N_TILES - 1);

  slot_t       seq_tam_issue;
  logic  [7:0] seq_tam_wpi;
  slot_t       tam_chk_slot;
  logic  [7:0] tam_chk_wpo;
  logic        seq_run_busy;
  logic        seq_run_end;
  logic        seq_run_aborted;
  logic        seq_run_stopped;
  logic        chk_seq_fail;
  logic        fv_init_q = 1'b1;

  // ---------------------------------------------------------------------------
  // Assumptions: reset low in the first clock, free afterwards; the control
  // registers give a START pulse only while no run is busy (a START while
  // busy is refused). Everything else is free.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
    assume (!(regs_run_start_i && seq_run_busy));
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
      .chk_seq_fail_i    (chk_seq_fail),
      .seq_fetch_pop_o   (),
      .seq_fetch_stop_o  (),
      .seq_tam_issue_o   (seq_tam_issue),
      .seq_tam_wpi_o     (seq_tam_wpi),
      .seq_run_busy_o    (seq_run_busy),
      .seq_run_end_o     (seq_run_end),
      .seq_run_aborted_o (seq_run_aborted),
      .seq_run_stopped_o (seq_run_stopped),
      .seq_abort_cause_o (),
      .seq_run_cycles_o  (),
      .seq_stall_cycles_o()
  );

  herd_tam_tam_port #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_tam_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_tam_issue_i(seq_tam_issue),
      .seq_tam_wpi_i  (seq_tam_wpi),
      .wpi_o          (),
      .wpc_o          (),
      .wpo_i          (wpo_i),
      .tam_chk_slot_o (tam_chk_slot),
      .tam_chk_wpo_o  (tam_chk_wpo)
  );

  herd_tam_checker #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W)
  ) u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg_i       (regs_cfg_i),
      .regs_run_start_i (regs_run_start_i),
      .tam_chk_slot_i   (tam_chk_slot),
      .tam_chk_wpo_i    (tam_chk_wpo),
      .seq_run_busy_i   (seq_run_busy),
      .seq_run_end_i    (seq_run_end),
      .seq_run_aborted_i(seq_run_aborted),
      .seq_run_stopped_i(seq_run_stopped),
      .chk_seq_fail_o   (chk_seq_fail),
      .regs_diag_index_i(regs_diag_index_i),
      .chk_diag_ctx_o   (),
      .chk_active_map_o (),
      .chk_fail_map_o   (),
      .chk_abort_map_o  (),
      .chk_done_map_o   (),
      .chk_stop_map_o   ()
  );

  // ---------------------------------------------------------------------------
  // The property. A pipeline read of a slot that will write its tile opens a
  // pending write of that tile, and the write closes it: no pipeline read
  // meets a pending write, and every pending write is done at the next edge.
  // Also no context read (pipeline or diagnosis window) registered at an
  // edge addresses the tile that the same edge writes.
  // ---------------------------------------------------------------------------
  logic               fv_pipe_read;
  logic [N_TILES-1:0] fv_rd_will_write;
  logic [N_TILES-1:0] fv_wr_tile;
  logic [N_TILES-1:0] fv_wr_pending_q;

  assign fv_pipe_read = seq_run_busy && u_checker.ram_rd_en;

  always_comb begin
    fv_rd_will_write = '0;
    fv_wr_tile = '0;
    if (fv_pipe_read && tam_chk_slot.active && (tam_chk_slot.kind == BEAT_SHIFT)) begin
      fv_rd_will_write[u_checker.ram_rd_addr] = 1'b1;
    end
    if (u_checker.ram_wr_en) begin
      fv_wr_tile[u_checker.ram_wr_addr] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_wr_pending_q <= '0;
    end else begin
      fv_wr_pending_q <= (fv_wr_pending_q & ~fv_wr_tile) | fv_rd_will_write;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fv_pipe_read) begin
        a_no_read_with_write_pending : assert (!fv_wr_pending_q[u_checker.ram_rd_addr]);
      end
      a_pending_write_done : assert ((fv_wr_pending_q & ~fv_wr_tile) == '0);
      a_no_read_of_write_tile :
      assert (!(u_checker.ram_rd_en && u_checker.ram_wr_en &&
                (u_checker.ram_rd_addr == u_checker.ram_wr_addr)));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that make the proof inductive. The specification's argument:
  // slots in flight were issued in consecutive clocks one tile apart, and
  // every slot in flight belongs to a busy run that lasts until it is
  // written.
  // ---------------------------------------------------------------------------
  slot_t [N_STAGES-1:0] fv_stage;

  for (genvar age = 0; age <= TAM_LATENCY; age++) begin : g_delay_stage
    assign fv_stage[age] = u_tam_port.slot_pipe_q[age];
  end
  assign fv_stage[TAM_LATENCY+1] = u_tam_port.chk_slot_q;
  assign fv_stage[TAM_LATENCY+2] = u_checker.chk_slot_s2;

  function automatic logic [TILE_IDX_W-1:0] next_tile(logic [TILE_IDX_W-1:0] tile);
    next_tile = (tile == TILE_LAST) ? '0 : tile + 1'b1;
  endfunction

  always_comb begin
    if (rst_n) begin
      i_busy_state :
      assert (u_seq.busy_q == (u_seq.st_prefill || u_seq.st_issue || u_seq.st_drain));
      i_pending_is_merge : assert (fv_wr_pending_q == fv_wr_tile);
      if (fv_stage[0].valid && u_seq.st_issue) begin
        i_slot_next : assert (TILE_IDX_W'(u_seq.slot_q) == next_tile(fv_stage[0].tile));
      end
    end
  end

  for (genvar age = 0; age < N_STAGES; age++) begin : g_in_flight
    always_comb begin
      if (rst_n && fv_stage[age].valid) begin
        i_in_run :
        assert (u_seq.busy_q && (u_seq.st_issue || (u_seq.st_drain &&
            (u_seq.drain_cnt_q >= 3'(TAM_LATENCY + 2 - age)))));
        i_tile_in_range : assert ({1'b0, fv_stage[age].tile} < 7'(N_TILES));
      end
    end
    if (age + 1 < N_STAGES) begin : g_pair
      always_comb begin
        if (rst_n && fv_stage[age].valid && fv_stage[age+1].valid) begin
          i_consecutive : assert (fv_stage[age].tile == next_tile(fv_stage[age+1].tile));
        end
      end
    end
  end

endmodule

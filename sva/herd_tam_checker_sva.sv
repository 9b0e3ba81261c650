// Bound checker of herd_tam_checker: no context read of a tile whose write is
// pending, context writes only for active shift slots, the FAIL_SKIP record
// rule, summary-map rules including the stop map of a run stopped on a fail.
module herd_tam_checker_sva
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned AW      = $clog2(N_TILES)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_run_start_i,
    input logic                seq_run_busy_i,
    input logic                seq_run_end_i,
    input logic                seq_run_aborted_i,
    input logic                seq_run_stopped_i,
    input slot_t               tam_chk_slot_i,
    input slot_t               chk_slot_s2,
    input logic                ram_rd_en,
    input logic  [     AW-1:0] ram_rd_addr,
    input logic                ram_wr_en,
    input logic  [     AW-1:0] ram_wr_addr,
    input logic  [N_TILES-1:0] ctx_valid_q,
    input logic                fail_any_s2,
    input ctx_t                ctx_old_s2,
    input ctx_t                ctx_merged,
    input logic  [       15:0] fail_skip_q,
    input logic  [N_TILES-1:0] chk_active_map_o,
    input logic  [N_TILES-1:0] chk_fail_map_o,
    input logic  [N_TILES-1:0] chk_abort_map_o,
    input logic  [N_TILES-1:0] chk_done_map_o,
    input logic  [N_TILES-1:0] chk_stop_map_o
);

  logic [N_TILES-1:0] sva_wr_onehot;
  logic [N_TILES-1:0] sva_rd_will_write;
  logic [N_TILES-1:0] sva_wr_pending_q;
  logic               sva_pipe_read;
  logic               sva_record;
  logic [N_TILES-1:0] sva_end_maps;

  always_comb begin
    sva_wr_onehot = '0;
    if (ram_wr_en) begin
      sva_wr_onehot[ram_wr_addr] = 1'b1;
    end
  end

  // A read by the pipeline of a slot that will write its tile opens a pending
  // write for that tile; the write closes it.
  assign sva_pipe_read = seq_run_busy_i && ram_rd_en;

  always_comb begin
    sva_rd_will_write = '0;
    if (sva_pipe_read && tam_chk_slot_i.active && (tam_chk_slot_i.kind == BEAT_SHIFT)) begin
      sva_rd_will_write[ram_rd_addr] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_wr_pending_q <= '0;
    end else begin
      sva_wr_pending_q <= (sva_wr_pending_q & ~sva_wr_onehot) | sva_rd_will_write;
    end
  end

  assign sva_record   = ram_wr_en && ctx_merged.first_valid && !ctx_old_s2.first_valid;
  assign sva_end_maps = chk_done_map_o | chk_abort_map_o | chk_stop_map_o;

  a_no_read_with_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_pipe_read |-> !sva_wr_pending_q[ram_rd_addr])
  else $error("checker: context read of tile %0d with its write pending", ram_rd_addr);

  a_pending_write_done :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_wr_pending_q & ~sva_wr_onehot) == '0)
  else $error("checker: a context read was not written back at the next edge");

  // The merge stage writes at the edge that also registers the read, so a
  // read of the same tile would see the stale context.
  a_no_read_of_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ram_rd_en && ram_wr_en) |-> (ram_rd_addr != ram_wr_addr))
  else $error("checker: context read of tile %0d while its write is pending", ram_rd_addr);

  a_no_sample_of_merge_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tam_chk_slot_i.valid && chk_slot_s2.valid) |-> (tam_chk_slot_i.tile != chk_slot_s2.tile))
  else $error("checker: the same tile in the sample and merge stages");

  a_write_active_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> (chk_slot_s2.valid && chk_slot_s2.active && (chk_slot_s2.kind == BEAT_SHIFT)))
  else $error("checker: context written for an invalid, inactive or non-shift slot");

  a_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> seq_run_busy_i)
  else $error("checker: context written while no run is busy");

  a_ctx_valid_rise_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_valid_q & ~$past(
      ctx_valid_q
  ) & ~$past(
      sva_wr_onehot
  )) == '0)
  else $error("checker: context valid bit set without a write");

  a_fail_map_rise_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) ((chk_fail_map_o & ~$past(
      chk_fail_map_o
  )) != '0) |-> ($past(
      seq_run_busy_i
  ) && !$past(
      regs_run_start_i
  )))
  else $error("checker: fail map bit rose outside a run");

  a_fail_map_fall_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) ((~chk_fail_map_o & $past(
      chk_fail_map_o
  )) != '0) |-> $past(
      regs_run_start_i
  ))
  else $error("checker: fail map bit fell without a start");

  a_fail_map_in_active :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_fail_map_o & ~chk_active_map_o) == '0)
  else $error("checker: fail map bit set for an inactive tile");

  a_done_abort_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_done_map_o & chk_abort_map_o) == '0)
  else $error("checker: a tile both done and aborted");

  a_stop_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((chk_done_map_o | chk_abort_map_o) & chk_stop_map_o) == '0)
  else $error("checker: a stopped tile also done or aborted");

  a_done_abort_in_active :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_end_maps & ~chk_active_map_o) == '0)
  else $error("checker: done, abort or stop map bit set for an inactive tile");

  a_done_abort_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_end_maps != $past(
      sva_end_maps
  )) |-> ($past(
      seq_run_end_i
  ) || $past(
      regs_run_start_i
  )))
  else $error("checker: done, abort or stop map changed away from run end and start");

  // A run stopped on a fail tested no tile to the end: no tile reads passed.
  a_stopped_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_stopped_i |-> (chk_done_map_o == '0))
  else $error("checker: done map bit set in a stopped run");

  a_stopped_end_maps :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_run_end_i && seq_run_stopped_i && !seq_run_aborted_i) |=>
      ((chk_stop_map_o == chk_active_map_o) && (chk_abort_map_o == '0)))
  else $error("checker: a stopped run did not end with the stop map equal to the active map");

  // ---------------------------------------------------------------------------
  // Fail walk: the first-fail fields record fail number FAIL_SKIP + 1
  // ---------------------------------------------------------------------------
  a_record_at_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_record |-> (fail_any_s2 && (ctx_old_s2.fail_count == fail_skip_q)))
  else $error("checker: first-fail fields recorded away from fail FAIL_SKIP + 1");

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ram_wr_en && fail_any_s2 && !ctx_old_s2.first_valid &&
     (ctx_old_s2.fail_count == fail_skip_q)) |-> ctx_merged.first_valid)
  else $error("checker: fail FAIL_SKIP + 1 not recorded");

  a_first_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ram_wr_en && !sva_record) |->
      ((ctx_merged.first_valid == ctx_old_s2.first_valid) &&
       (ctx_merged.first_pattern == ctx_old_s2.first_pattern) &&
       (ctx_merged.first_beat == ctx_old_s2.first_beat) &&
       (ctx_merged.first_mask == ctx_old_s2.first_mask)))
  else $error("checker: first-fail fields changed without a record");

  a_first_valid_needs_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> (!ctx_merged.first_valid || ctx_merged.fail))
  else $error("checker: first_valid set without the sticky fail bit");

  a_fail_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> (ctx_merged.fail == (ctx_old_s2.fail || fail_any_s2)))
  else $error("checker: sticky fail bit not the OR of the old bit and this fail");

  a_fail_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> (ctx_merged.fail_count == ((fail_any_s2 && (ctx_old_s2.fail_count != '1)) ?
      ctx_old_s2.fail_count + 1'b1 : ctx_old_s2.fail_count)))
  else $error("checker: fail count did not step by one saturating fail");

  // Only the slots' position fields, and of the context the fail and first-fail
  // rules, are checked here.
  logic sva_unused;
  assign sva_unused = ^{tam_chk_slot_i, chk_slot_s2.pattern, chk_slot_s2.beat, chk_slot_s2.expected,
                        chk_slot_s2.mask, ctx_old_s2.fail_union, ctx_merged.fail_union};

endmodule

bind herd_tam_checker herd_tam_checker_sva #(
    .N_TILES(N_TILES)
) u_herd_tam_checker_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_run_start_i (regs_run_start_i),
    .seq_run_busy_i   (seq_run_busy_i),
    .seq_run_end_i    (seq_run_end_i),
    .seq_run_aborted_i(seq_run_aborted_i),
    .seq_run_stopped_i(seq_run_stopped_i),
    .tam_chk_slot_i   (tam_chk_slot_i),
    .chk_slot_s2      (chk_slot_s2),
    .ram_rd_en        (ram_rd_en),
    .ram_rd_addr      (ram_rd_addr),
    .ram_wr_en        (ram_wr_en),
    .ram_wr_addr      (ram_wr_addr),
    .ctx_valid_q      (ctx_valid_q),
    .fail_any_s2      (fail_any_s2),
    .ctx_old_s2       (ctx_old_s2),
    .ctx_merged       (ctx_merged),
    .fail_skip_q      (fail_skip_q),
    .chk_active_map_o (chk_active_map_o),
    .chk_fail_map_o   (chk_fail_map_o),
    .chk_abort_map_o  (chk_abort_map_o),
    .chk_done_map_o   (chk_done_map_o),
    .chk_stop_map_o   (chk_stop_map_o)
);

// Bound checker of herd_tam_checker: no context read of a tile whose write is
// pending, context writes only for active shift slots, summary-map rules.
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
    input slot_t               tam_chk_slot_i,
    input slot_t               chk_slot_s2,
    input logic                ram_rd_en,
    input logic  [     AW-1:0] ram_rd_addr,
    input logic                ram_wr_en,
    input logic  [     AW-1:0] ram_wr_addr,
    input logic  [N_TILES-1:0] ctx_valid_q,
    input logic  [N_TILES-1:0] chk_active_map_o,
    input logic  [N_TILES-1:0] chk_fail_map_o,
    input logic  [N_TILES-1:0] chk_abort_map_o,
    input logic  [N_TILES-1:0] chk_done_map_o
);

  logic [N_TILES-1:0] sva_wr_onehot;

  always_comb begin
    sva_wr_onehot = '0;
    if (ram_wr_en) begin
      sva_wr_onehot[ram_wr_addr] = 1'b1;
    end
  end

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

  a_done_abort_in_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((chk_done_map_o | chk_abort_map_o) & ~chk_active_map_o) == '0)
  else $error("checker: done or abort map bit set for an inactive tile");

  a_done_abort_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) ((chk_done_map_o | chk_abort_map_o) != $past(
      chk_done_map_o | chk_abort_map_o
  )) |-> ($past(
      seq_run_end_i
  ) || $past(
      regs_run_start_i
  )))
  else $error("checker: done or abort map changed away from run end and start");

  // Only the slots' position fields are checked here.
  logic sva_unused;
  assign sva_unused = ^{tam_chk_slot_i, chk_slot_s2.pattern, chk_slot_s2.beat, chk_slot_s2.expected,
                        chk_slot_s2.mask};

endmodule

bind herd_tam_checker herd_tam_checker_sva #(
    .N_TILES(N_TILES)
) u_herd_tam_checker_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_run_start_i(regs_run_start_i),
    .seq_run_busy_i  (seq_run_busy_i),
    .seq_run_end_i   (seq_run_end_i),
    .tam_chk_slot_i  (tam_chk_slot_i),
    .chk_slot_s2     (chk_slot_s2),
    .ram_rd_en       (ram_rd_en),
    .ram_rd_addr     (ram_rd_addr),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_addr     (ram_wr_addr),
    .ctx_valid_q     (ctx_valid_q),
    .chk_active_map_o(chk_active_map_o),
    .chk_fail_map_o  (chk_fail_map_o),
    .chk_abort_map_o (chk_abort_map_o),
    .chk_done_map_o  (chk_done_map_o)
);

// Bound checker of herd_tam_tam_port: one tile strobed a clock, one strobe
// kind a tile, strobes only for the issued active tile, WPI changes only
// after a shift-slot issue, sampled slot aligned to TAM_LATENCY.
module herd_tam_tam_port_sva
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned TAM_LATENCY = 0
) (
    input logic                clk,
    input logic                rst_n,
    input slot_t               seq_tam_issue_i,
    input logic  [  TAM_W-1:0] wpi_o,
    input wpc_t  [N_TILES-1:0] wpc_o,
    input slot_t               tam_chk_slot_o
);

  logic [N_TILES-1:0] sva_tile_strobe;
  logic [N_TILES-1:0] sva_tile_expected;
  logic [N_TILES-1:0] sva_shift_strobe;
  logic               sva_shift_issue;

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_tile
    assign sva_tile_strobe[tile] = wpc_o[tile].shift || wpc_o[tile].capture || wpc_o[tile].update;
    assign sva_shift_strobe[tile] = wpc_o[tile].shift;
    assign sva_tile_expected[tile] = seq_tam_issue_i.valid && seq_tam_issue_i.active &&
        (seq_tam_issue_i.tile == TILE_IDX_W'(tile));

    a_one_kind_per_tile :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wpc_o[tile]))
    else $error("tam_port: tile %0d has more than one WPC strobe in a clock", tile);
  end

  assign sva_shift_issue = seq_tam_issue_i.valid && (seq_tam_issue_i.kind == BEAT_SHIFT);

  a_one_tile_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sva_tile_strobe))
  else $error("tam_port: more than one tile strobed in a clock");

  a_strobe_issued_tile :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (sva_tile_strobe == $past(
      sva_tile_expected
  )))
  else $error("tam_port: strobe not for the active tile issued one edge earlier");

  a_strobe_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_tile_strobe != '0) |->
      ((sva_shift_strobe != '0) == ($past(
      seq_tam_issue_i.kind
  ) == BEAT_SHIFT)))
  else $error("tam_port: shift strobe kind differs from the issued beat kind");

  a_wpi_change_after_shift_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (wpi_o != $past(
      wpi_o
  )) |-> $past(
      sva_shift_issue
  ))
  else $error("tam_port: WPI changed without a shift-slot issue");

  a_sample_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_tam_issue_i.valid |-> ##(TAM_LATENCY + 2) (tam_chk_slot_o.valid &&
      (tam_chk_slot_o.tile == $past(
      seq_tam_issue_i.tile, TAM_LATENCY + 2
  ))))
  else $error("tam_port: sampled slot not aligned to I + 1 + TAM_LATENCY");

  // Only the slot's position fields are checked here.
  logic sva_unused;
  assign sva_unused = ^{seq_tam_issue_i.pattern, seq_tam_issue_i.beat, seq_tam_issue_i.expected,
                        seq_tam_issue_i.mask, tam_chk_slot_o};

endmodule

bind herd_tam_tam_port herd_tam_tam_port_sva #(
    .N_TILES    (N_TILES),
    .TAM_W      (TAM_W),
    .TAM_LATENCY(TAM_LATENCY)
) u_herd_tam_tam_port_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_tam_issue_i(seq_tam_issue_i),
    .wpi_o          (wpi_o),
    .wpc_o          (wpc_o),
    .tam_chk_slot_o (tam_chk_slot_o)
);

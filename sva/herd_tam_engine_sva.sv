// Bound checker of herd_tam_engine at its pins: TAM strobe rules (one tile a
// clock, one-clock strobes, none while the run is idle, after a stall or after
// a stop on fail) and the control slave's one-clock termination of requests.
module herd_tam_engine_sva
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rst_sync_n,
    input logic               ctl_cyc_i,
    input logic               ctl_stb_i,
    input logic               ctl_ack_o,
    input logic               ctl_err_o,
    input logic               ctl_stall_o,
    input wpc_t [N_TILES-1:0] wpc_o,
    input logic               seq_run_busy,
    input logic               seq_run_stopped,
    input logic               seq_rec_needed,
    input logic               fetch_seq_valid
);

  // Checks are off while either the pin reset or the synchronised reset is
  // low, so the first clocks after power-up (before the synchroniser has
  // seen a clock) are not checked.
  logic               sva_in_reset;
  logic [N_TILES-1:0] sva_tile_strobe;
  logic               sva_ctl_accept;
  logic [N_TILES-1:0] sva_tile_strobe_prev_q;
  logic               sva_ctl_accept_prev_q;
  logic               sva_seq_hold;
  logic               sva_seq_hold_prev_q;

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_tile
    assign sva_tile_strobe[tile] = wpc_o[tile].shift || wpc_o[tile].capture || wpc_o[tile].update;

    a_wpc_one_kind :
    assert property (@(posedge clk) disable iff (sva_in_reset) $onehot0(wpc_o[tile]))
    else $error("engine: tile %0d has more than one WPC strobe in a clock", tile);
  end

  assign sva_in_reset   = !rst_n || !rst_sync_n;
  // The issue stage holds: its next slot opens a shift beat and the prefetch
  // FIFO has no record for it.
  assign sva_seq_hold   = seq_rec_needed && !fetch_seq_valid;
  assign sva_ctl_accept = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;

  a_wpc_one_tile :
  assert property (@(posedge clk) disable iff (sva_in_reset) $onehot0(sva_tile_strobe))
  else $error("engine: more than one tile strobed in a clock");

  // Registered previous values keep each property a single expression, the
  // form the formal flow also accepts.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_tile_strobe_prev_q <= '0;
      sva_ctl_accept_prev_q  <= 1'b0;
      sva_seq_hold_prev_q    <= 1'b0;
    end else begin
      sva_tile_strobe_prev_q <= sva_tile_strobe;
      sva_ctl_accept_prev_q  <= sva_ctl_accept;
      sva_seq_hold_prev_q    <= sva_seq_hold;
    end
  end

  a_wpc_one_clock :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (sva_tile_strobe & sva_tile_strobe_prev_q) == '0)
  else $error("engine: a WPC strobe lasted more than one clock");

  a_wpc_only_while_busy :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (sva_tile_strobe == '0) || seq_run_busy)
  else $error("engine: WPC strobe while STATUS.RUN_BUSY is low");

  // The stopped flag is set at the stop edge; the last slot issued before it
  // drove its strobe in the clock ending at that edge.
  a_wpc_none_after_stop :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (sva_tile_strobe == '0) || !seq_run_stopped)
  else $error("engine: WPC strobe after the stop edge");

  // A slot issued at edge I drives its strobe at these pins in the clock after
  // I, whatever TAM_LATENCY (its flops lie outside the engine): a clock in
  // which the issue stage holds for a missing record leaves the next clock
  // without any strobe.
  a_wpc_none_after_hold :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (sva_tile_strobe == '0) || !sva_seq_hold_prev_q)
  else $error("engine: WPC strobe in the clock after a stall");

  a_ctl_term_after_request :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    !(ctl_ack_o || ctl_err_o) || sva_ctl_accept_prev_q)
  else $error("engine: control ACK or ERR without a request one clock earlier");

  a_ctl_request_terminated :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    !sva_ctl_accept_prev_q || ctl_ack_o || ctl_err_o)
  else $error("engine: accepted control request not terminated one clock later");

  a_ctl_ack_err_exclusive :
  assert property (@(posedge clk) disable iff (sva_in_reset) !(ctl_ack_o && ctl_err_o))
  else $error("engine: control ACK and ERR together");

endmodule

bind herd_tam_engine herd_tam_engine_sva #(
    .N_TILES(N_TILES)
) u_herd_tam_engine_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .ctl_cyc_i(ctl_cyc_i),
    .ctl_stb_i(ctl_stb_i),
    .ctl_ack_o(ctl_ack_o),
    .ctl_err_o(ctl_err_o),
    .ctl_stall_o(ctl_stall_o),
    .wpc_o(wpc_o),
    .seq_run_busy(seq_run_busy),
    .seq_run_stopped(seq_run_stopped),
    .seq_rec_needed(u_seq.rec_needed),
    .fetch_seq_valid(fetch_seq_valid)
);

// Bound checker of herd_tam_prpg: control slave handshake and sticky errors,
// the forwarding stage (exact forwarding, no engine strobe while owned, one
// tile a clock), slot order, no own strobe outside a run, and the run time.
module herd_tam_prpg_sva
  import herd_tam_pkg::*;
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned TAM_W   = 8,
    parameter int unsigned PRPG_W  = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rst_sync_n,
    input logic                        ctl_cyc_i,
    input logic                        ctl_stb_i,
    input logic                        ctl_we_i,
    input logic       [           7:0] ctl_adr_i,
    input logic       [          31:0] ctl_dat_i,
    input logic       [           3:0] ctl_sel_i,
    input logic                        ctl_ack_o,
    input logic                        ctl_err_o,
    input logic                        ctl_stall_o,
    input logic       [     TAM_W-1:0] eng_wpi_i,
    input wpc_t       [   N_TILES-1:0] eng_wpc_i,
    input logic       [     TAM_W-1:0] wpi_o,
    input wpc_t       [   N_TILES-1:0] wpc_o,
    input prpg_cfg_t                   regs_cfg,
    input logic                        regs_run_start,
    input logic                        regs_run_busy,
    input prpg_slot_t                  seq_slot,
    input logic                        seq_run_end,
    input logic                        seq_run_aborted,
    input logic       [    PRPG_W-1:0] gen_state,
    input logic       [     TAM_W-1:0] gen_wpi,
    input logic       [PRPG_ERR_W-1:0] error_q,
    input logic       [          31:0] run_cycles_q
);

  localparam int unsigned SEL_W = $clog2(N_TILES);

  logic                        sva_off;
  logic                        sva_accept;
  logic                        sva_wr_error;
  logic       [   N_TILES-1:0] sva_out_strobe;
  logic       [   N_TILES-1:0] sva_in_strobe;
  wpc_t       [   N_TILES-1:0] sva_own_wpc;

  // Values of the clock before, loaded at the edge that also loads the stage
  logic                        sva_prev_valid_q;
  logic                        sva_accept_prev_q;
  logic                        sva_wr_error_prev_q;
  logic       [          31:0] sva_dat_prev_q;
  logic       [           3:0] sva_sel_prev_q;
  logic       [PRPG_ERR_W-1:0] sva_error_prev_q;
  logic       [     TAM_W-1:0] sva_eng_wpi_prev_q;
  wpc_t       [   N_TILES-1:0] sva_eng_wpc_prev_q;
  logic       [   N_TILES-1:0] sva_in_strobe_prev_q;
  logic                        sva_own_prev_q;
  prpg_slot_t                  sva_slot_prev_q;
  wpc_t       [   N_TILES-1:0] sva_own_wpc_prev_q;
  logic       [     TAM_W-1:0] sva_wpi_prev_q;
  logic       [     TAM_W-1:0] sva_gen_wpi_prev_q;

  // Run shadow: open from the start pulse to the end, the last own slot's
  // tile, and the clocks since the start pulse
  logic                        sva_run_open_q;
  logic                        sva_first_slot_q;
  logic       [     SEL_W-1:0] sva_last_tile_q;
  logic       [          31:0] sva_clocks_q;
  logic       [          47:0] sva_run_len_q;

  // Off while either reset is low: the first clocks after power-up are not
  // checked until the synchroniser has released the block.
  assign sva_off = !rst_n || !rst_sync_n;

  assign sva_accept = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;
  assign sva_wr_error = sva_accept && ctl_we_i && ({ctl_adr_i[7:2], 2'b00} == PRPG_REG_ERROR);

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_tile
    assign sva_out_strobe[tile] = wpc_o[tile].shift || wpc_o[tile].capture || wpc_o[tile].update;
    assign sva_in_strobe[tile] = eng_wpc_i[tile].shift || eng_wpc_i[tile].capture ||
        eng_wpc_i[tile].update;
    // The strobe the specification gives the slot: its tile, when active.
    assign sva_own_wpc[tile].shift = seq_slot.active && (seq_slot.tile == TILE_IDX_W'(tile)) &&
        !seq_slot.capture;
    assign sva_own_wpc[tile].capture = seq_slot.active &&
        (seq_slot.tile == TILE_IDX_W'(tile)) && seq_slot.capture;
    assign sva_own_wpc[tile].update = 1'b0;

    a_own_one_kind :
    assert property (@(posedge clk) disable iff (sva_off) sva_own_prev_q |-> ($onehot0(
        wpc_o[tile]
    ) && !wpc_o[tile].update))
    else $error("prpg: own slot gives tile %0d more than one strobe or an update", tile);
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_prev_valid_q     <= 1'b0;
      sva_accept_prev_q    <= 1'b0;
      sva_wr_error_prev_q  <= 1'b0;
      sva_dat_prev_q       <= '0;
      sva_sel_prev_q       <= '0;
      sva_error_prev_q     <= '0;
      sva_eng_wpi_prev_q   <= '0;
      sva_eng_wpc_prev_q   <= '0;
      sva_in_strobe_prev_q <= '0;
      sva_own_prev_q       <= 1'b0;
      sva_slot_prev_q      <= '0;
      sva_own_wpc_prev_q   <= '0;
      sva_wpi_prev_q       <= '0;
      sva_gen_wpi_prev_q   <= '0;
    end else begin
      sva_prev_valid_q     <= 1'b1;
      sva_accept_prev_q    <= sva_accept;
      sva_wr_error_prev_q  <= sva_wr_error;
      sva_dat_prev_q       <= ctl_dat_i;
      sva_sel_prev_q       <= ctl_sel_i;
      sva_error_prev_q     <= error_q;
      sva_eng_wpi_prev_q   <= eng_wpi_i;
      sva_eng_wpc_prev_q   <= eng_wpc_i;
      sva_in_strobe_prev_q <= sva_in_strobe;
      sva_own_prev_q       <= seq_slot.valid;
      sva_slot_prev_q      <= seq_slot;
      sva_own_wpc_prev_q   <= sva_own_wpc;
      sva_wpi_prev_q       <= wpi_o;
      sva_gen_wpi_prev_q   <= gen_wpi;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_run_open_q   <= 1'b0;
      sva_first_slot_q <= 1'b0;
      sva_last_tile_q  <= '0;
      sva_clocks_q     <= '0;
      sva_run_len_q    <= '0;
    end else begin
      if (regs_run_start) begin
        sva_run_open_q <= 1'b1;
        sva_first_slot_q <= 1'b1;
        sva_clocks_q <= 32'd1;
        sva_run_len_q    <= 48'(N_TILES) * 48'(regs_cfg.pat_count) *
            (48'(regs_cfg.shift_beats) + 48'd1) + 48'd2;
      end else begin
        if (seq_run_end) begin
          sva_run_open_q <= 1'b0;
        end
        if (sva_clocks_q != '1) begin
          sva_clocks_q <= sva_clocks_q + 1'b1;
        end
      end
      if (seq_slot.valid) begin
        sva_first_slot_q <= 1'b0;
        sva_last_tile_q  <= seq_slot.tile[SEL_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control slave
  // ---------------------------------------------------------------------------
  a_ctl_no_orphan :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_prev_valid_q |-> (!(ctl_ack_o || ctl_err_o) || sva_accept_prev_q))
  else $error("prpg: control ACK or ERR without a request one clock earlier");

  a_ctl_terminated :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_accept_prev_q |-> (ctl_ack_o || ctl_err_o))
  else $error("prpg: accepted control request not terminated one clock later");

  a_ctl_ack_err_exclusive :
  assert property (@(posedge clk) disable iff (sva_off) !(ctl_ack_o && ctl_err_o))
  else $error("prpg: control ACK and ERR together");

  a_ctl_no_stall :
  assert property (@(posedge clk) disable iff (sva_off) !ctl_stall_o)
  else $error("prpg: control slave stalled");

  // A set error bit falls only with a write of one to it.
  a_error_sticky :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_prev_valid_q |-> ((sva_error_prev_q & ~error_q &
      ~((sva_wr_error_prev_q && sva_sel_prev_q[0]) ? sva_dat_prev_q[PRPG_ERR_W-1:0] : '0)) == '0))
  else $error("prpg: sticky error bit cleared without a write of one");

  // ---------------------------------------------------------------------------
  // Forwarding stage
  // ---------------------------------------------------------------------------
  a_forward_exact :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_prev_valid_q && !sva_own_prev_q) |->
      ((wpc_o == sva_eng_wpc_prev_q) && (wpi_o == sva_eng_wpi_prev_q)))
  else $error("prpg: idle stage does not forward the engine's TAM of the clock before");

  a_own_no_engine_strobe :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_own_prev_q |-> (wpc_o == sva_own_wpc_prev_q))
  else $error("prpg: owned stage carries a strobe other than its own slot's");

  a_own_wpi :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_own_prev_q |->
      (wpi_o == (sva_slot_prev_q.first ? sva_gen_wpi_prev_q : sva_wpi_prev_q)))
  else $error("prpg: own WPI not the beat value at a beat's first slot, or not held");

  a_one_tile_owned :
  assert property (@(posedge clk) disable iff (sva_off) sva_own_prev_q |-> $onehot0(sva_out_strobe))
  else $error("prpg: more than one tile strobed in a clock of a run");

  a_one_tile_forwarded :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_prev_valid_q && !sva_own_prev_q && $onehot0(
      sva_in_strobe_prev_q
  )) |-> $onehot0(
      sva_out_strobe
  ))
  else $error("prpg: forwarding made more than one tile strobed in a clock");

  // The reset left no strobe: the first clock after the release shows 0.
  a_reset_clears_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rst_sync_n && !sva_prev_valid_q) |-> ((wpc_o == '0) && (wpi_o == '0)))
  else $error("prpg: strobe or WPI left on the TAM through reset");

  // ---------------------------------------------------------------------------
  // Run: own slots only inside a run, in round-robin order, none at or after
  // an abort or the end; exact run time
  // ---------------------------------------------------------------------------
  a_own_in_run :
  assert property (@(posedge clk) disable iff (sva_off)
    seq_slot.valid |-> (sva_run_open_q && regs_run_busy && !seq_run_end))
  else $error("prpg: own slot outside a run, at its end or at an abort");

  a_own_in_run_aborted :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_run_end && seq_run_aborted) |-> !seq_slot.valid)
  else $error("prpg: slot issued at the abort edge");

  a_slot_first_tile :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_slot.valid && sva_first_slot_q) |-> (seq_slot.tile == '0))
  else $error("prpg: a run's first slot is not tile 0");

  a_slot_round_robin :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_slot.valid && !sva_first_slot_q) |->
      (seq_slot.tile == TILE_IDX_W'((32'(sva_last_tile_q) + 1) % N_TILES)))
  else $error("prpg: slots not in round-robin order");

  a_slot_no_gap :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_run_open_q && !seq_run_end) |-> seq_slot.valid)
  else $error("prpg: a clock of a run without a slot");

  a_run_time :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_run_end && !seq_run_aborted && sva_run_open_q) |->
      (48'(sva_clocks_q) + 48'd1 == sva_run_len_q))
  else $error("prpg: completed run did not end at N_TILES x P x (L + 1) + 2");

  a_run_cycles :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_run_end && sva_run_open_q && (sva_clocks_q != '1)) |=> (run_cycles_q == $past(
      sva_clocks_q
  ) + 1))
  else $error("prpg: RUN_CYCLES differs from the edges from START to the end");

  a_lfsr_not_zero :
  assert property (@(posedge clk) disable iff (sva_off) gen_state != '0)
  else $error("prpg: LFSR state is zero");

  // The byte-offset bits of the address are part of the bus, not of the map.
  logic unused_sva_inputs;
  assign unused_sva_inputs = ^{ctl_adr_i[1:0]};

endmodule

bind herd_tam_prpg herd_tam_prpg_sva #(
    .N_TILES(N_TILES),
    .TAM_W  (TAM_W),
    .PRPG_W (PRPG_W)
) u_herd_tam_prpg_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .ctl_cyc_i      (ctl_cyc_i),
    .ctl_stb_i      (ctl_stb_i),
    .ctl_we_i       (ctl_we_i),
    .ctl_adr_i      (ctl_adr_i),
    .ctl_dat_i      (ctl_dat_i),
    .ctl_sel_i      (ctl_sel_i),
    .ctl_ack_o      (ctl_ack_o),
    .ctl_err_o      (ctl_err_o),
    .ctl_stall_o    (ctl_stall_o),
    .eng_wpi_i      (eng_wpi_i),
    .eng_wpc_i      (eng_wpc_i),
    .wpi_o          (wpi_o),
    .wpc_o          (wpc_o),
    .regs_cfg       (regs_cfg),
    .regs_run_start (regs_run_start),
    .regs_run_busy  (regs_run_busy),
    .seq_slot       (seq_slot),
    .seq_run_end    (seq_run_end),
    .seq_run_aborted(seq_run_aborted),
    .gen_state      (gen_state),
    .gen_wpi        (gen_wpi),
    .error_q        (u_regs.error_q),
    .run_cycles_q   (u_regs.run_cycles_q)
);

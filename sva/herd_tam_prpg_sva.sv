// Bound checker of herd_tam_prpg: control slave handshake and sticky errors,
// the forwarding stage, and the beat protocol at the wrapper-side pins against
// a run model of its own (configuration latched at the start pulse, slot, beat
// and pattern counted from the chapter's timing); reset quiet; the run time.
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
    input logic                        regs_run_abort,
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
  // tile, and the clocks since the start pulse. The longest legal run,
  // 64 x 65,535 x 4,096 + 2 clocks, is below 2^35: the 48-bit count never
  // wraps, so the run time is checked for every run, also past RUN_CYCLES'
  // saturation.
  logic                        sva_run_open_q;
  logic                        sva_first_slot_q;
  logic       [     SEL_W-1:0] sva_last_tile_q;
  logic       [          47:0] sva_clocks_q;
  logic       [          47:0] sva_run_len_q;
  logic       [          31:0] sva_run_cycles_exp;

  // Run model, independent of the sequencer: the configuration latched from
  // the register outputs at the start pulse, and the position of the slot
  // due at the end of this clock (tile fastest, then beat 0 .. L with L the
  // capture beat, then pattern), stepped at every issue edge.
  logic       [   N_TILES-1:0] sva_cfg_mask_q;
  logic       [    BEAT_W-1:0] sva_cfg_beats_q;
  logic       [     PAT_W-1:0] sva_cfg_pats_q;
  logic                        sva_mdl_due_q;
  logic                        sva_mdl_end_clock_q;
  logic       [TILE_IDX_W-1:0] sva_mdl_tile_q;
  logic       [    BEAT_W-1:0] sva_mdl_beat_q;
  logic       [     PAT_W-1:0] sva_mdl_pattern_q;
  logic                        sva_mdl_own;
  logic                        sva_mdl_capture;
  logic                        sva_mdl_first;
  logic                        sva_mdl_slot_last;
  logic                        sva_mdl_end;
  logic                        sva_mdl_busy;
  logic       [   N_TILES-1:0] sva_mdl_shift;
  logic       [   N_TILES-1:0] sva_mdl_capture_tile;

  // The model's slot as the wrapper-side pins show it, one clock later
  logic                        sva_mdl_own_prev_q;
  logic                        sva_mdl_first_prev_q;
  logic       [   N_TILES-1:0] sva_mdl_shift_prev_q;
  logic       [   N_TILES-1:0] sva_mdl_capture_prev_q;

  // The wrapper-side strobes by kind
  logic       [   N_TILES-1:0] sva_out_shift;
  logic       [   N_TILES-1:0] sva_out_capture;
  logic       [   N_TILES-1:0] sva_out_update;

  // Set by the synchronised reset, cleared by the first start pulse after it
  logic                        sva_idle_since_reset_q;

  // Set at the first rising edge in reset: from then on the stage has left
  // its random initial value, so the reset-time check cannot see it. Declared
  // with a value, as the simulator's random initial state must not arm it.
  logic                        sva_armed_q = 1'b0;

  // Off while either reset is low: the first clocks after power-up are not
  // checked until the synchroniser has released the block.
  assign sva_off = !rst_n || !rst_sync_n;

  assign sva_accept = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;
  assign sva_wr_error = sva_accept && ctl_we_i && ({ctl_adr_i[7:2], 2'b00} == PRPG_REG_ERROR);

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_tile
    assign sva_out_strobe[tile] = wpc_o[tile].shift || wpc_o[tile].capture || wpc_o[tile].update;
    assign sva_in_strobe[tile] = eng_wpc_i[tile].shift || eng_wpc_i[tile].capture ||
        eng_wpc_i[tile].update;
    assign sva_out_shift[tile] = wpc_o[tile].shift;
    assign sva_out_capture[tile] = wpc_o[tile].capture;
    assign sva_out_update[tile] = wpc_o[tile].update;
    // The model's strobe for the due slot: its tile, when in the latched mask;
    // shift in beats 0 .. L - 1, capture in beat L.
    assign sva_mdl_shift[tile] = sva_cfg_mask_q[tile] && (sva_mdl_tile_q == TILE_IDX_W'(tile)) &&
        !sva_mdl_capture;
    assign sva_mdl_capture_tile[tile] = sva_cfg_mask_q[tile] &&
        (sva_mdl_tile_q == TILE_IDX_W'(tile)) && sva_mdl_capture;
    // The strobe the stage must load from the sequencer's slot fields: checks
    // the stage against its slot, not the beat protocol (the model does that).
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
      sva_prev_valid_q       <= 1'b0;
      sva_accept_prev_q      <= 1'b0;
      sva_wr_error_prev_q    <= 1'b0;
      sva_dat_prev_q         <= '0;
      sva_sel_prev_q         <= '0;
      sva_error_prev_q       <= '0;
      sva_eng_wpi_prev_q     <= '0;
      sva_eng_wpc_prev_q     <= '0;
      sva_in_strobe_prev_q   <= '0;
      sva_own_prev_q         <= 1'b0;
      sva_slot_prev_q        <= '0;
      sva_own_wpc_prev_q     <= '0;
      sva_wpi_prev_q         <= '0;
      sva_gen_wpi_prev_q     <= '0;
      sva_mdl_own_prev_q     <= 1'b0;
      sva_mdl_first_prev_q   <= 1'b0;
      sva_mdl_shift_prev_q   <= '0;
      sva_mdl_capture_prev_q <= '0;
    end else begin
      sva_prev_valid_q       <= 1'b1;
      sva_accept_prev_q      <= sva_accept;
      sva_wr_error_prev_q    <= sva_wr_error;
      sva_dat_prev_q         <= ctl_dat_i;
      sva_sel_prev_q         <= ctl_sel_i;
      sva_error_prev_q       <= error_q;
      sva_eng_wpi_prev_q     <= eng_wpi_i;
      sva_eng_wpc_prev_q     <= eng_wpc_i;
      sva_in_strobe_prev_q   <= sva_in_strobe;
      sva_own_prev_q         <= seq_slot.valid;
      sva_slot_prev_q        <= seq_slot;
      sva_own_wpc_prev_q     <= sva_own_wpc;
      sva_wpi_prev_q         <= wpi_o;
      sva_gen_wpi_prev_q     <= gen_wpi;
      sva_mdl_own_prev_q     <= sva_mdl_own;
      sva_mdl_first_prev_q   <= sva_mdl_own && sva_mdl_first;
      sva_mdl_shift_prev_q   <= sva_mdl_own ? sva_mdl_shift : '0;
      sva_mdl_capture_prev_q <= sva_mdl_own ? sva_mdl_capture_tile : '0;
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
        sva_clocks_q <= 48'd1;
        sva_run_len_q    <= 48'(N_TILES) * 48'(regs_cfg.pat_count) *
            (48'(regs_cfg.shift_beats) + 48'd1) + 48'd2;
      end else if (sva_run_open_q) begin
        if (seq_run_end) begin
          sva_run_open_q <= 1'b0;
        end
        sva_clocks_q <= sva_clocks_q + 1'b1;
      end
      if (seq_slot.valid) begin
        sva_first_slot_q <= 1'b0;
        sva_last_tile_q  <= seq_slot.tile[SEL_W-1:0];
      end
    end
  end

  // RUN_CYCLES after the end edge: the edges from E0 to it, saturating.
  assign sva_run_cycles_exp = ((sva_clocks_q + 48'd1) > 48'hFFFF_FFFF) ? 32'hFFFF_FFFF :
      32'(sva_clocks_q + 48'd1);

  // ---------------------------------------------------------------------------
  // Run model. A start pulse in the clock ending at E0 + 1 latches the
  // configuration; the first slot is due in the clock ending at I0 = E0 + 2.
  // A due slot issues at the clock's end unless the abort pulse is high, which
  // ends the run there; after the last slot the end clock follows.
  // ---------------------------------------------------------------------------
  assign sva_mdl_own = sva_mdl_due_q && !regs_run_abort;
  assign sva_mdl_capture = (sva_mdl_beat_q == sva_cfg_beats_q);
  assign sva_mdl_first = (sva_mdl_tile_q == '0) && !sva_mdl_capture;
  assign sva_mdl_slot_last = (sva_mdl_tile_q == TILE_IDX_W'(N_TILES - 1)) && sva_mdl_capture &&
      (sva_mdl_pattern_q == sva_cfg_pats_q - 1'b1);
  assign sva_mdl_end = sva_mdl_end_clock_q || (sva_mdl_due_q && regs_run_abort);
  assign sva_mdl_busy = regs_run_start || sva_mdl_due_q || sva_mdl_end_clock_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_cfg_mask_q      <= '0;
      sva_cfg_beats_q     <= '0;
      sva_cfg_pats_q      <= '0;
      sva_mdl_due_q       <= 1'b0;
      sva_mdl_end_clock_q <= 1'b0;
      sva_mdl_tile_q      <= '0;
      sva_mdl_beat_q      <= '0;
      sva_mdl_pattern_q   <= '0;
    end else if (regs_run_start) begin
      sva_cfg_mask_q      <= regs_cfg.tile_mask[N_TILES-1:0];
      sva_cfg_beats_q     <= regs_cfg.shift_beats;
      sva_cfg_pats_q      <= regs_cfg.pat_count;
      sva_mdl_due_q       <= 1'b1;
      sva_mdl_end_clock_q <= 1'b0;
      sva_mdl_tile_q      <= '0;
      sva_mdl_beat_q      <= '0;
      sva_mdl_pattern_q   <= '0;
    end else if (sva_mdl_own) begin
      sva_mdl_due_q       <= !sva_mdl_slot_last;
      sva_mdl_end_clock_q <= sva_mdl_slot_last;
      if (sva_mdl_tile_q != TILE_IDX_W'(N_TILES - 1)) begin
        sva_mdl_tile_q <= sva_mdl_tile_q + 1'b1;
      end else begin
        sva_mdl_tile_q <= '0;
        if (!sva_mdl_capture) begin
          sva_mdl_beat_q <= sva_mdl_beat_q + 1'b1;
        end else begin
          sva_mdl_beat_q    <= '0;
          sva_mdl_pattern_q <= sva_mdl_pattern_q + 1'b1;
        end
      end
    end else begin
      // Idle, the end clock, or an abort taken at a due slot
      sva_mdl_due_q       <= 1'b0;
      sva_mdl_end_clock_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_idle_since_reset_q <= 1'b1;
    end else if (regs_run_start) begin
      sva_idle_since_reset_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      sva_armed_q <= 1'b1;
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

  // In reset (pin or synchronised) the stage holds 0: no strobe, WPI 0.
  a_reset_quiet :
  assert property (@(posedge clk) (sva_armed_q && (!rst_n || !rst_sync_n)) |->
    ((wpc_o == '0) && (wpi_o == '0)))
  else $error("prpg: strobe or WPI on the wrapper side while in reset");

  // From the release to the first start pulse the stage only forwards: every
  // strobe at the wrapper side is the engine's of the clock before.
  a_idle_until_start :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_prev_valid_q && sva_idle_since_reset_q) |->
      ((wpc_o == sva_eng_wpc_prev_q) && (wpi_o == sva_eng_wpi_prev_q)))
  else $error("prpg: own strobe or WPI after the reset's release before a START");

  // ---------------------------------------------------------------------------
  // Beat protocol at the wrapper-side pins, against the run model: after each
  // of its issue edges exactly the slot's strobe, and only forwarding at every
  // other edge
  // ---------------------------------------------------------------------------
  a_run_shift :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_mdl_own_prev_q |-> (sva_out_shift == sva_mdl_shift_prev_q))
  else $error("prpg: shift strobes differ from the slot's (tile, mask, shift beats)");

  a_run_capture :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_mdl_own_prev_q |-> (sva_out_capture == sva_mdl_capture_prev_q))
  else $error("prpg: capture strobes differ from the slot's (tile, mask, capture beat)");

  a_run_no_update :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_mdl_own_prev_q |-> (sva_out_update == '0))
  else $error("prpg: update strobe in a clock of a run");

  a_run_inactive_quiet :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_mdl_own_prev_q |-> ((sva_out_strobe & ~sva_cfg_mask_q) == '0))
  else $error("prpg: strobe on a tile outside the latched mask in a run");

  a_run_forward :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_prev_valid_q && !sva_mdl_own_prev_q) |->
      ((wpc_o == sva_eng_wpc_prev_q) && (wpi_o == sva_eng_wpi_prev_q)))
  else $error("prpg: own strobe or WPI at an edge that is not an issue edge of a run");

  a_run_wpi_hold :
  assert property (@(posedge clk) disable iff (sva_off)
    (sva_mdl_own_prev_q && !sva_mdl_first_prev_q) |-> (wpi_o == sva_wpi_prev_q))
  else $error("prpg: WPI changed inside a beat or in the capture beat");

  a_run_wpi_beat :
  assert property (@(posedge clk) disable iff (sva_off)
    sva_mdl_first_prev_q |-> (wpi_o == sva_gen_wpi_prev_q))
  else $error("prpg: WPI not the generator's beat value at a shift beat's first slot");

  // The run's boundaries: the stage owns the TAM at the model's issue edges
  // only, BUSY spans the start pulse to the end clock, the end at its edge.
  a_run_own_edges :
  assert property (@(posedge clk) disable iff (sva_off) seq_slot.valid == sva_mdl_own)
  else $error("prpg: sequencer issue edges differ from the run's slots");

  a_run_busy :
  assert property (@(posedge clk) disable iff (sva_off) regs_run_busy == sva_mdl_busy)
  else $error("prpg: BUSY not high exactly from the start pulse to the end clock");

  a_run_end :
  assert property (@(posedge clk) disable iff (sva_off) seq_run_end == sva_mdl_end)
  else $error("prpg: run end not after the last slot or at the abort edge");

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
      (sva_clocks_q + 48'd1 == sva_run_len_q))
  else $error("prpg: completed run did not end at N_TILES x P x (L + 1) + 2");

  a_run_cycles :
  assert property (@(posedge clk) disable iff (sva_off)
    (seq_run_end && sva_run_open_q) |=> (run_cycles_q == $past(
      sva_run_cycles_exp
  )))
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
    .regs_run_abort (regs_run_abort),
    .regs_run_busy  (regs_run_busy),
    .seq_slot       (seq_slot),
    .seq_run_end    (seq_run_end),
    .seq_run_aborted(seq_run_aborted),
    .gen_state      (gen_state),
    .gen_wpi        (gen_wpi),
    .error_q        (u_regs.error_q),
    .run_cycles_q   (u_regs.run_cycles_q)
);

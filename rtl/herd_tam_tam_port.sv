// herd-tam TAM port: WPI and per-tile WPC drive flops, the slot delay line
// that matches TAM_LATENCY, and the registered WPO N:1 return mux.
module herd_tam_tam_port
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned TAM_LATENCY = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  slot_t                          seq_tam_issue_i,
    input  logic  [        7:0]            seq_tam_wpi_i,
    output logic  [  TAM_W-1:0]            wpi_o,
    output wpc_t  [N_TILES-1:0]            wpc_o,
    input  logic  [N_TILES-1:0][TAM_W-1:0] wpo_i,
    output slot_t                          tam_chk_slot_o,
    output logic  [        7:0]            tam_chk_wpo_o
);

  localparam int unsigned SEL_W = $clog2(N_TILES);

  logic  [    TAM_W-1:0] wpi_q;
  wpc_t  [  N_TILES-1:0] wpc_d;
  wpc_t  [  N_TILES-1:0] wpc_q;
  logic                  issue_shift;
  logic  [  N_TILES-1:0] tile_hit;

  // slot_pipe_q[0] is loaded at the issue edge I together with the drive
  // flops; slot_pipe_q[TAM_LATENCY] holds the slot in the clock ending at
  // I + 1 + TAM_LATENCY, when the tile's response is at the mux.
  slot_t [TAM_LATENCY:0] slot_pipe_q;
  slot_t                 slot_aligned;
  logic  [    SEL_W-1:0] wpo_sel;
  slot_t                 chk_slot_q;
  logic  [          7:0] chk_wpo_q;

  // ---------------------------------------------------------------------------
  // Drive flops
  // ---------------------------------------------------------------------------
  // Every slot of a beat carries the same stimulus, so loading on each shift
  // slot changes WPI only at the beat's first slot.
  assign issue_shift = seq_tam_issue_i.valid & (seq_tam_issue_i.kind == BEAT_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpi_q <= '0;
    end else if (issue_shift) begin
      wpi_q <= seq_tam_wpi_i[TAM_W-1:0];
    end
  end

  // One-clock strobes: only the issued tile, only when it is in the run.
  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_wpc
    assign tile_hit[tile] = seq_tam_issue_i.valid && seq_tam_issue_i.active &&
        (seq_tam_issue_i.tile == TILE_IDX_W'(tile));
    assign wpc_d[tile].shift = tile_hit[tile] && (seq_tam_issue_i.kind == BEAT_SHIFT);
    assign wpc_d[tile].capture = tile_hit[tile] && (seq_tam_issue_i.kind == BEAT_CAPTURE);
    assign wpc_d[tile].update = tile_hit[tile] && (seq_tam_issue_i.kind == BEAT_UPDATE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpc_q <= '0;
    end else begin
      wpc_q <= wpc_d;
    end
  end

  assign wpi_o = wpi_q;
  assign wpc_o = wpc_q;

  // ---------------------------------------------------------------------------
  // Slot delay line
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pipe_q <= '0;
    end else begin
      slot_pipe_q[0] <= seq_tam_issue_i;
      for (int stage = 1; stage <= TAM_LATENCY; stage++) begin
        slot_pipe_q[stage] <= slot_pipe_q[stage-1];
      end
    end
  end

  assign slot_aligned = slot_pipe_q[TAM_LATENCY];

  // ---------------------------------------------------------------------------
  // WPO return mux, sampled at I + 1 + TAM_LATENCY
  // ---------------------------------------------------------------------------
  // The select comes straight from a delay-line flop, so the mux is the only
  // logic between the tile pins and the sample register.
  assign wpo_sel = slot_aligned.tile[SEL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_slot_q <= '0;
    end else begin
      chk_slot_q <= slot_aligned;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wpo_q <= '0;
    end else if (slot_aligned.valid) begin
      chk_wpo_q <= 8'(wpo_i[wpo_sel]);
    end
  end

  assign tam_chk_slot_o = chk_slot_q;
  assign tam_chk_wpo_o  = chk_wpo_q;

  // With TAM_W below 8 the upper stimulus lanes are not driven.
  logic unused_tam_port_inputs;
  assign unused_tam_port_inputs = ^seq_tam_wpi_i;

endmodule

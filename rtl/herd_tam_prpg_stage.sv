// herd_tam_prpg forwarding stage: the one registered stage on the TAM's forward
// path. It loads the engine's WPI and WPC, or at the PRPG's issue edges its own
// slot; it never merges the two sources.
module herd_tam_prpg_stage
  import herd_tam_pkg::*;
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned TAM_W   = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic       [  TAM_W-1:0] eng_wpi_i,
    input  wpc_t       [N_TILES-1:0] eng_wpc_i,
    input  logic                     eng_busy_i,
    input  prpg_slot_t               seq_slot_i,
    input  logic       [  TAM_W-1:0] gen_wpi_i,
    output logic       [  TAM_W-1:0] wpi_o,
    output wpc_t       [N_TILES-1:0] wpc_o,
    output logic                     stage_regs_eng_strobe_o,
    output logic                     stage_regs_collision_o
);

  logic               own;
  logic               eng_strobe;
  logic [N_TILES-1:0] tile_hit;
  wpc_t [N_TILES-1:0] own_wpc;
  wpc_t [N_TILES-1:0] wpc_d;
  wpc_t [N_TILES-1:0] wpc_q;
  logic [  TAM_W-1:0] wpi_d;
  logic [  TAM_W-1:0] wpi_q;
  logic               wpi_en;

  // The PRPG owns the stage exactly at its issue edges.
  assign own        = seq_slot_i.valid;
  assign eng_strobe = |eng_wpc_i;

  // ---------------------------------------------------------------------------
  // WPC: the slot's tile only, when it is in the run; never an update
  // ---------------------------------------------------------------------------
  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_wpc
    assign tile_hit[tile] = seq_slot_i.active && (seq_slot_i.tile == TILE_IDX_W'(tile));
    assign own_wpc[tile].shift = tile_hit[tile] && !seq_slot_i.capture;
    assign own_wpc[tile].capture = tile_hit[tile] && seq_slot_i.capture;
    assign own_wpc[tile].update = 1'b0;
  end

  assign wpc_d = own ? own_wpc : eng_wpc_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpc_q <= '0;
    end else begin
      wpc_q <= wpc_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WPI: forwarded at every other edge; a new beat value at the first slot of
  // each shift beat, held through the beat and the capture beat
  // ---------------------------------------------------------------------------
  assign wpi_en = ~own | seq_slot_i.first;
  assign wpi_d  = own ? gen_wpi_i : eng_wpi_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpi_q <= '0;
    end else if (wpi_en) begin
      wpi_q <= wpi_d;
    end
  end

  assign wpi_o = wpi_q;
  assign wpc_o = wpc_q;

  // ---------------------------------------------------------------------------
  // Engine activity: refuses a start, and is a collision at an own edge
  // ---------------------------------------------------------------------------
  assign stage_regs_eng_strobe_o = eng_strobe;
  assign stage_regs_collision_o = own & (eng_strobe | eng_busy_i);

endmodule

// Tile-to-tile cascade wires in a ring (tile k's cascade outputs drive tile
// k+1's cascade inputs, the last tile's the first's) with injectable faults:
// wire i of pair k stuck at 0 or 1, or swapped with wire i+1. The fault
// vectors are flat, tile-major (bit k * CASC_W + i).
module cascade_ring #(
    parameter int N_TILES = 16,
    parameter int CASC_W  = 4
) (
    input  logic [       N_TILES-1:0][CASC_W-1:0] casc_out_i,
    input  logic [N_TILES*CASC_W-1:0]             stuck0_i,
    input  logic [N_TILES*CASC_W-1:0]             stuck1_i,
    input  logic [N_TILES*CASC_W-1:0]             swap_i,
    output logic [       N_TILES-1:0][CASC_W-1:0] casc_in_o
);

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_pair
    logic [CASC_W-1:0] wires;
    logic [CASC_W-1:0] swap;

    assign swap = swap_i[tile*CASC_W+:CASC_W];

    always_comb begin
      wires = casc_out_i[tile];
      for (int bit_index = 0; bit_index < CASC_W - 1; bit_index++) begin
        if (swap[bit_index]) begin
          wires[bit_index]   = casc_out_i[tile][bit_index+1];
          wires[bit_index+1] = casc_out_i[tile][bit_index];
        end
      end
    end

    assign casc_in_o[(tile+1)%N_TILES] = (wires & ~stuck0_i[tile*CASC_W+:CASC_W]) |
        stuck1_i[tile*CASC_W+:CASC_W];
  end

endmodule

// The tiles of the chip-level testbenches: N_TILES wrappers around behavioural
// tile models on one serial daisy chain, the TAM latency flops at the
// wrappers, and the cascade ring. Faults are set by task: stuck-at faults in
// the tiles (clear_faults, add_fault) and on the cascade wires (wire_fault).
module chip_tiles
  import herd_tam_pkg::*;
#(
    parameter int               N_TILES     = 16,
    parameter int               TAM_W       = 8,
    parameter int               IN_W        = 8,
    parameter int               OUT_W       = 8,
    parameter int               CASC_W      = 4,
    parameter int               MAX_CELLS   = 512,
    // The top functional bit is the excluded pass-through port.
    parameter logic [ IN_W-1:0] IN_EXCLUDE  = IN_W'(1) << (IN_W - 1),
    parameter logic [OUT_W-1:0] OUT_EXCLUDE = OUT_W'(1) << (OUT_W - 1),
    parameter logic [ IN_W-1:0] IN_SAFE     = IN_W'(32'h5A5A_A5A5),
    parameter logic [OUT_W-1:0] OUT_SAFE    = OUT_W'(32'h3C3C_C3C3)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // TAM on the engine's side of the latency flops.
    input  logic [        1:0]                fwd_depth_i,
    input  logic [        1:0]                ret_depth_i,
    input  logic [  TAM_W-1:0]                wpi_i,
    input  wpc_t [N_TILES-1:0]                wpc_i,
    output logic [N_TILES-1:0][    TAM_W-1:0] wpo_o,
    // Serial daisy chain, tile 0 first.
    input  wsc_t                              wsc_i,
    input  logic                              wsi_i,
    output logic                              wso_o,
    input  logic [  TAM_W-1:0][         15:0] chain_len_i,
    // Chip-side functional inputs; the cascade ring's wires come back on
    // casc_in_o for the testbench to place in them.
    input  logic [N_TILES-1:0][     IN_W-1:0] chip_in_i,
    output logic [N_TILES-1:0][   CASC_W-1:0] casc_in_o,
    // Observation at the wrappers' pins and in the tile models.
    output logic [  TAM_W-1:0]                tile_wpi_o,
    output wpc_t [N_TILES-1:0]                tile_wpc_o,
    output logic [N_TILES-1:0][    TAM_W-1:0] tile_wpo_o,
    output logic [N_TILES-1:0][    OUT_W-1:0] chip_out_o,
    output logic [N_TILES-1:0][     IN_W-1:0] core_in_o,
    output logic [N_TILES-1:0][    OUT_W-1:0] core_out_o,
    output logic [N_TILES-1:0]                core_clk_en_o,
    output logic [N_TILES-1:0]                core_scan_en_o,
    output logic [N_TILES-1:0][MAX_CELLS-1:0] cells_o
);

  // Fault kinds, numbered as in the reference model.
  typedef enum int {
    F_CELL  = 1,
    F_LOGIC = 2,
    F_OUT   = 3,
    F_IN    = 4
  } fault_kind_e;

  // Cascade wire faults, numbered as in the reference model.
  typedef enum int {
    W_NONE = 0,
    W_SA0  = 1,
    W_SA1  = 2,
    W_SWAP = 3
  } wire_fault_e;

  logic [N_TILES:0] serial_chain;
  logic [N_TILES-1:0][TAM_W-1:0] core_scan_in;
  logic [N_TILES-1:0][TAM_W-1:0] core_scan_out;
  logic [N_TILES-1:0][CASC_W-1:0] casc_out;

  // Fault vectors, flat (tile-major) so that both simulators index them at
  // run time; fault-free until a testbench sets one.
  logic [N_TILES*MAX_CELLS-1:0] flt_cell_sa0 = '0;
  logic [N_TILES*MAX_CELLS-1:0] flt_cell_sa1 = '0;
  logic [N_TILES*MAX_CELLS-1:0] flt_logic_sa0 = '0;
  logic [N_TILES*MAX_CELLS-1:0] flt_logic_sa1 = '0;
  logic [N_TILES*(OUT_W-1)-1:0] flt_out_sa0 = '0;
  logic [N_TILES*(OUT_W-1)-1:0] flt_out_sa1 = '0;
  logic [N_TILES*(IN_W-1)-1:0] flt_in_sa0 = '0;
  logic [N_TILES*(IN_W-1)-1:0] flt_in_sa1 = '0;
  logic [N_TILES*CASC_W-1:0] casc_sa0 = '0;
  logic [N_TILES*CASC_W-1:0] casc_sa1 = '0;
  logic [N_TILES*CASC_W-1:0] casc_swap = '0;

  task automatic clear_faults();
    flt_cell_sa0  = '0;
    flt_cell_sa1  = '0;
    flt_logic_sa0 = '0;
    flt_logic_sa1 = '0;
    flt_out_sa0   = '0;
    flt_out_sa1   = '0;
    flt_in_sa0    = '0;
    flt_in_sa1    = '0;
  endtask

  // One stuck-at fault on a tile; problem is empty when it was set.
  task automatic add_fault(input int tile, input int kind, input int index, input bit value,
                           output string problem);
    int cell_bit;
    int out_bit;
    int in_bit;
    problem = "";
    if (tile >= N_TILES) begin
      problem = $sformatf("fault on tile %0d beyond N_TILES", tile);
      return;
    end
    cell_bit = tile * MAX_CELLS + index;
    out_bit  = tile * (OUT_W - 1) + index;
    in_bit   = tile * (IN_W - 1) + index;
    case (kind)
      F_CELL: begin
        if (value) flt_cell_sa1[cell_bit] = 1'b1;
        else flt_cell_sa0[cell_bit] = 1'b1;
      end
      F_LOGIC: begin
        if (value) flt_logic_sa1[cell_bit] = 1'b1;
        else flt_logic_sa0[cell_bit] = 1'b1;
      end
      F_OUT: begin
        if (value) flt_out_sa1[out_bit] = 1'b1;
        else flt_out_sa0[out_bit] = 1'b1;
      end
      F_IN: begin
        if (value) flt_in_sa1[in_bit] = 1'b1;
        else flt_in_sa0[in_bit] = 1'b1;
      end
      default: problem = $sformatf("unknown fault kind %0d", kind);
    endcase
  endtask

  // Cascade wire wire_index from tile to tile + 1: fault-free, stuck at 0 or
  // 1, or swapped with the next wire; it replaces the wire's earlier fault.
  task automatic wire_fault(input int tile, input int wire_index, input int kind);
    int wire_bit;
    wire_bit = tile * CASC_W + wire_index;
    casc_sa0[wire_bit] = (kind == W_SA0);
    casc_sa1[wire_bit] = (kind == W_SA1);
    casc_swap[wire_bit] = (kind == W_SWAP);
  endtask

  // TAM latency: forward flops on WPI and WPC, the rest on the WPO return.
  tam_pipe #(
      .WIDTH(TAM_W + 3 * N_TILES)
  ) u_tam_forward (
      .clk    (clk),
      .rst_n  (rst_n),
      .depth_i(fwd_depth_i),
      .data_i ({wpi_i, wpc_i}),
      .data_o ({tile_wpi_o, tile_wpc_o})
  );

  tam_pipe #(
      .WIDTH(TAM_W * N_TILES)
  ) u_tam_return (
      .clk    (clk),
      .rst_n  (rst_n),
      .depth_i(ret_depth_i),
      .data_i (tile_wpo_o),
      .data_o (wpo_o)
  );

  cascade_ring #(
      .N_TILES(N_TILES),
      .CASC_W (CASC_W)
  ) u_cascade (
      .casc_out_i(casc_out),
      .stuck0_i  (casc_sa0),
      .stuck1_i  (casc_sa1),
      .swap_i    (casc_swap),
      .casc_in_o (casc_in_o)
  );

  assign serial_chain[0] = wsi_i;
  assign wso_o = serial_chain[N_TILES];

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_tile
    assign casc_out[tile] = chip_out_o[tile][CASC_W-1:0];

    herd_tam_wrapper #(
        .TAM_W      (TAM_W),
        .IN_W       (IN_W),
        .OUT_W      (OUT_W),
        .IN_EXCLUDE (IN_EXCLUDE),
        .OUT_EXCLUDE(OUT_EXCLUDE),
        .IN_SAFE    (IN_SAFE),
        .OUT_SAFE   (OUT_SAFE)
    ) u_wrapper (
        .clk               (clk),
        .rst_n             (rst_n),
        .wsc_i             (wsc_i),
        .wsi_i             (serial_chain[tile]),
        .wso_o             (serial_chain[tile+1]),
        .wpc_i             (tile_wpc_o[tile]),
        .wpi_i             (tile_wpi_o),
        .wpo_o             (tile_wpo_o[tile]),
        .chip_wrp_func_i   (chip_in_i[tile]),
        .wrp_chip_func_o   (chip_out_o[tile]),
        .wrp_core_func_o   (core_in_o[tile]),
        .core_wrp_func_i   (core_out_o[tile]),
        .wrp_core_clk_en_o (core_clk_en_o[tile]),
        .wrp_core_scan_en_o(core_scan_en_o[tile]),
        .wrp_core_scan_o   (core_scan_in[tile]),
        .core_wrp_scan_i   (core_scan_out[tile])
    );

    tile_model #(
        .IN_W     (IN_W),
        .OUT_W    (OUT_W),
        .TAM_W    (TAM_W),
        .MAX_CELLS(MAX_CELLS)
    ) u_tile (
        .clk            (clk),
        .rst_n          (rst_n),
        .core_func_i    (core_in_o[tile]),
        .core_func_o    (core_out_o[tile]),
        .clk_en_i       (core_clk_en_o[tile]),
        .scan_en_i      (core_scan_en_o[tile]),
        .scan_i         (core_scan_in[tile]),
        .scan_o         (core_scan_out[tile]),
        .chain_len_i    (chain_len_i),
        .flt_cell_sa0_i (flt_cell_sa0[tile*MAX_CELLS+:MAX_CELLS]),
        .flt_cell_sa1_i (flt_cell_sa1[tile*MAX_CELLS+:MAX_CELLS]),
        .flt_logic_sa0_i(flt_logic_sa0[tile*MAX_CELLS+:MAX_CELLS]),
        .flt_logic_sa1_i(flt_logic_sa1[tile*MAX_CELLS+:MAX_CELLS]),
        .flt_out_sa0_i  (flt_out_sa0[tile*(OUT_W-1)+:OUT_W-1]),
        .flt_out_sa1_i  (flt_out_sa1[tile*(OUT_W-1)+:OUT_W-1]),
        .flt_in_sa0_i   (flt_in_sa0[tile*(IN_W-1)+:IN_W-1]),
        .flt_in_sa1_i   (flt_in_sa1[tile*(IN_W-1)+:IN_W-1])
    );

    // The core scan cells, for end-state checks.
    assign cells_o[tile] = u_tile.state_q;
  end

endmodule

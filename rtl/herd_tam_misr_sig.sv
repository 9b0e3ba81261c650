// herd_tam_misr signature store: the signature RAM, the valid vector that
// seeds every tile at ARM, the read-modify-write MISR step (one a clock), the
// analysis read on port A and the signature window on port B.
module herd_tam_misr_sig
  import herd_tam_pkg::*;
  import herd_tam_misr_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned TAM_W   = 8,
    parameter int unsigned SIG_W   = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  seq_arm_i,
    input  logic [     SIG_W-1:0] seq_seed_i,
    input  logic                  obs_slot_valid_i,
    input  logic [TILE_IDX_W-1:0] obs_slot_tile_i,
    input  logic [     TAM_W-1:0] obs_slot_data_i,
    input  logic                  seq_ana_rd_i,
    input  logic [TILE_IDX_W-1:0] seq_ana_tile_i,
    input  logic [TILE_IDX_W-1:0] regs_sig_index_i,
    output logic [     SIG_W-1:0] sig_ana_value_o,
    output logic [     SIG_W-1:0] sig_win_value_o
);

  localparam int unsigned AW = $clog2(N_TILES);
  localparam logic [SIG_W-1:0] POLY = SIG_W'(misr_poly(SIG_W));

  // ---------------------------------------------------------------------------
  // Pipeline (edges relative to the sample edge A of the observer):
  //   s1 = obs_slot_*, registered at A; port A reads its tile in the clock
  //        after A
  //   s2 = the read data, the tile's valid bit, tile and data, at A+1
  //   the MISR step in the clock ending at A+2, written at that edge
  // The tile's next compacted slot is sampled N_TILES >= 4 clocks later and
  // read N_TILES-1 edges after this write: no forwarding.
  // ---------------------------------------------------------------------------
  logic                  ram_rd_a_en;
  logic [        AW-1:0] ram_rd_a_addr;
  logic [     SIG_W-1:0] ram_rd_a_data;
  logic                  ram_rd_a_written;
  logic [        AW-1:0] ram_rd_b_addr;
  logic [     SIG_W-1:0] ram_rd_b_data;
  logic                  ram_wr_en;
  logic [        AW-1:0] ram_wr_addr;
  logic [     SIG_W-1:0] ram_wr_data;

  logic [   N_TILES-1:0] sig_valid_q;
  logic [   N_TILES-1:0] wr_tile_dec;

  logic                  slot_valid_s2;
  logic [TILE_IDX_W-1:0] slot_tile_s2;
  logic [     TAM_W-1:0] slot_data_s2;
  logic                  rd_a_written_s2;
  logic [     SIG_W-1:0] sig_old_s2;
  logic [     SIG_W-1:0] sig_new_s2;

  logic                  win_in_range;
  logic                  win_in_range_q;
  logic                  win_written_q;
  logic [     SIG_W-1:0] win_seed_q;

  // One MISR step: shift up, fold the bit that leaves through the feedback
  // polynomial, add the data at the low bits.
  function automatic logic [SIG_W-1:0] misr_step(input logic [SIG_W-1:0] sig,
                                                 input logic [TAM_W-1:0] data);
    logic [SIG_W-1:0] shifted;
    shifted = {sig[SIG_W-2:0], 1'b0};
    return shifted ^ (sig[SIG_W-1] ? POLY : '0) ^ SIG_W'(data);
  endfunction

  // ---------------------------------------------------------------------------
  // Port A: the analysis sweep while analysing, the pipeline otherwise (the
  // two never overlap: the sweep starts after the drain).
  // ---------------------------------------------------------------------------
  always_comb begin
    if (seq_ana_rd_i) begin
      ram_rd_a_en      = 1'b1;
      ram_rd_a_addr    = seq_ana_tile_i[AW-1:0];
      ram_rd_a_written = sig_valid_q[seq_ana_tile_i[AW-1:0]];
    end else begin
      ram_rd_a_en      = obs_slot_valid_i;
      ram_rd_a_addr    = obs_slot_tile_i[AW-1:0];
      ram_rd_a_written = sig_valid_q[obs_slot_tile_i[AW-1:0]];
    end
  end

  // The valid bit travels with the read data: an entry not written since ARM
  // reads as the seed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_a_written_s2 <= 1'b0;
    end else if (ram_rd_a_en) begin
      rd_a_written_s2 <= ram_rd_a_written;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s2 <= 1'b0;
    end else begin
      slot_valid_s2 <= obs_slot_valid_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tile_s2 <= '0;
      slot_data_s2 <= '0;
    end else if (obs_slot_valid_i) begin
      slot_tile_s2 <= obs_slot_tile_i;
      slot_data_s2 <= obs_slot_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Port B: the window follows SIG_INDEX every clock; the in-range flag, the
  // valid bit and the seed are registered with the data, so a read shows one
  // consistent state of the tile.
  // ---------------------------------------------------------------------------
  assign win_in_range  = ({1'b0, regs_sig_index_i} < (TILE_IDX_W + 1)'(N_TILES));
  assign ram_rd_b_addr = regs_sig_index_i[AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_in_range_q <= 1'b0;
      win_written_q  <= 1'b0;
      win_seed_q     <= '0;
    end else begin
      win_in_range_q <= win_in_range;
      win_written_q  <= win_in_range & sig_valid_q[ram_rd_b_addr];
      win_seed_q     <= seq_seed_i;
    end
  end

  herd_tam_misr_ram #(
      .DEPTH(N_TILES),
      .WIDTH(SIG_W)
  ) u_ram (
      .clk        (clk),
      .wr_en_i    (ram_wr_en),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (ram_wr_data),
      .rd_a_en_i  (ram_rd_a_en),
      .rd_a_addr_i(ram_rd_a_addr),
      .rd_a_data_o(ram_rd_a_data),
      .rd_b_en_i  (1'b1),
      .rd_b_addr_i(ram_rd_b_addr),
      .rd_b_data_o(ram_rd_b_data)
  );

  // ---------------------------------------------------------------------------
  // Merge and write (s2 -> RAM at A+2)
  // ---------------------------------------------------------------------------
  assign sig_old_s2  = rd_a_written_s2 ? ram_rd_a_data : seq_seed_i;
  assign sig_new_s2  = misr_step(sig_old_s2, slot_data_s2);

  assign ram_wr_en   = slot_valid_s2;
  assign ram_wr_addr = slot_tile_s2[AW-1:0];
  assign ram_wr_data = sig_new_s2;

  always_comb begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      wr_tile_dec[tile] = ram_wr_en && (slot_tile_s2 == TILE_IDX_W'(tile));
    end
  end

  // ARM seeds every tile at once by clearing the valid vector; no compaction
  // is in flight at the ARM edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_valid_q <= '0;
    end else if (seq_arm_i) begin
      sig_valid_q <= '0;
    end else if (ram_wr_en) begin
      sig_valid_q <= sig_valid_q | wr_tile_dec;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The analysis reads the same seeded value as the pipeline would.
  assign sig_ana_value_o = sig_old_s2;
  assign sig_win_value_o = win_in_range_q ? (win_written_q ? ram_rd_b_data : win_seed_q) : '0;

  // The sweep names tiles below N_TILES only: its upper index bits are 0.
  logic unused_sig_inputs;
  assign unused_sig_inputs = ^seq_ana_tile_i;

endmodule

// Behavioural tile for the chip-level testbench: TAM_W core scan chains of
// run-time lengths, the test plan's next-state and output function, an
// excluded pass-through bit (the top bit) and stuck-at faults driven by the
// testbench on any scan cell, functional D input, functional input or output.
module tile_model #(
    parameter int IN_W      = 8,
    parameter int OUT_W     = 8,
    parameter int TAM_W     = 8,
    parameter int MAX_CELLS = 1024
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [     IN_W-1:0]       core_func_i,
    output logic [    OUT_W-1:0]       core_func_o,
    input  logic                       clk_en_i,
    input  logic                       scan_en_i,
    input  logic [    TAM_W-1:0]       scan_i,
    output logic [    TAM_W-1:0]       scan_o,
    input  logic [    TAM_W-1:0][15:0] chain_len_i,
    input  logic [MAX_CELLS-1:0]       flt_cell_sa0_i,
    input  logic [MAX_CELLS-1:0]       flt_cell_sa1_i,
    input  logic [MAX_CELLS-1:0]       flt_logic_sa0_i,
    input  logic [MAX_CELLS-1:0]       flt_logic_sa1_i,
    input  logic [    OUT_W-2:0]       flt_out_sa0_i,
    input  logic [    OUT_W-2:0]       flt_out_sa1_i,
    input  logic [     IN_W-2:0]       flt_in_sa0_i,
    input  logic [     IN_W-2:0]       flt_in_sa1_i
);

  localparam int NumIn = IN_W - 1;
  localparam int NumOut = OUT_W - 1;

  logic [MAX_CELLS-1:0] state_q;
  // Flop outputs as the logic and the next cell see them: a stuck cell is a
  // stuck flop output, in shift and in capture alike.
  logic [MAX_CELLS-1:0] cell_eff;
  logic [NumIn-1:0] func_in;
  logic [NumOut-1:0] func_out;
  int offset[TAM_W];
  int total_cells;

  assign cell_eff = (state_q & ~flt_cell_sa0_i) | flt_cell_sa1_i;
  assign func_in  = (core_func_i[NumIn-1:0] & ~flt_in_sa0_i) | flt_in_sa1_i;

  always_comb begin
    total_cells = 0;
    for (int seg = 0; seg < TAM_W; seg++) begin
      offset[seg] = total_cells;
      total_cells += int'(chain_len_i[seg]);
    end
  end

  // u[g % NumIn] spread over the cells: one constant mask per input bit.
  function automatic logic [MAX_CELLS-1:0] input_mask(input int input_bit);
    logic [MAX_CELLS-1:0] mask;
    for (int g = 0; g < MAX_CELLS; g++) mask[g] = ((g % NumIn) == input_bit);
    return mask;
  endfunction

  logic [MAX_CELLS-1:0] spread_mask[NumIn];
  initial begin
    for (int i = 0; i < NumIn; i++) spread_mask[i] = input_mask(i);
  end

  // d[g] = x[(g-1)%M] ^ (x[g] & ~x[(g+2)%M]) ^ u[g%NumIn], written with
  // rotations over the M used cells so that it costs a few vector operations.
  function automatic logic [MAX_CELLS-1:0] next_state(
      input logic [MAX_CELLS-1:0] cells, input logic [NumIn-1:0] func, input int count);
    logic [MAX_CELLS-1:0] used;
    logic [MAX_CELLS-1:0] prev_cell;
    logic [MAX_CELLS-1:0] next2_cell;
    logic [MAX_CELLS-1:0] spread;
    used = '0;
    if (count <= 0) return '0;
    used = (count >= MAX_CELLS) ? '1 : ((MAX_CELLS'(1) << count) - MAX_CELLS'(1));
    cells = cells & used;
    prev_cell = ((cells << 1) | (cells >> (count - 1))) & used;
    next2_cell = ((cells >> 2) | (cells << (count - 2))) & used;
    if (count < 2) next2_cell = cells;
    spread = '0;
    for (int i = 0; i < NumIn; i++) if (func[i]) spread = spread | spread_mask[i];
    return (prev_cell ^ (cells & ~next2_cell) ^ spread) & used;
  endfunction

  always_comb begin
    // y[k] = x[(7k)%M] ^ (x[(7k+3)%M] & x[(7k+4)%M]): registered outputs, so
    // the cascade ring has no combinational path through a tile.
    func_out = '0;
    if (total_cells > 0) begin
      for (int k = 0; k < NumOut; k++) begin
        func_out[k] = cell_eff[(7*k)%total_cells] ^
            (cell_eff[(7*k+3)%total_cells] & cell_eff[(7*k+4)%total_cells]);
      end
    end
    func_out = (func_out & ~flt_out_sa0_i) | flt_out_sa1_i;
    core_func_o = {core_func_i[IN_W-1], func_out};
    for (int seg = 0; seg < TAM_W; seg++) begin
      scan_o[seg] = cell_eff[offset[seg]+int'(chain_len_i[seg])-1];
    end
  end

  // The core's own reset gives it an arbitrary known state; pattern 0's
  // responses are masked, so nothing depends on it.
  always @(posedge clk or negedge rst_n) begin : core_clock
    logic [MAX_CELLS-1:0] next_bits;
    if (!rst_n) begin
      for (int word = 0; word < MAX_CELLS / 32; word++) state_q[word*32+:32] <= $urandom;
    end else if (clk_en_i) begin
      if (scan_en_i) begin
        // Every chain moves one cell towards its tail; each head takes its
        // scan-in. Chains sit back to back, so one shift of the vector does it.
        next_bits = cell_eff << 1;
        for (int seg = 0; seg < TAM_W; seg++) next_bits[offset[seg]] = scan_i[seg];
        state_q <= next_bits;
      end else begin
        next_bits = next_state(cell_eff, func_in, total_cells);
        state_q <= (next_bits & ~flt_logic_sa0_i) | flt_logic_sa1_i;
      end
    end
  end

endmodule

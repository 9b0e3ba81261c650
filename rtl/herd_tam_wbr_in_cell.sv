// WBR input cell: a shift stage with a capture mux on the tile input, and the
// functional mux that feeds the core input from the tile, the cell or the
// port's safe value.
module herd_tam_wbr_in_cell #(
    parameter logic SAFE_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic shift_en_i,    // take the predecessor
    input  logic capture_en_i,  // take the tile input (EXTEST capture)
    input  logic scan_i,        // predecessor in the segment
    output logic scan_o,        // shift stage, to the successor
    input  logic func_i,        // tile input from the chip net
    output logic func_o,        // to the core input
    input  logic safe_sel_i,    // wrp_ctrl_t.in_safe flop
    input  logic cell_sel_i     // wrp_ctrl_t.in_cell flop
);

  logic shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= 1'b0;
    end else if (capture_en_i) begin
      shift_q <= func_i;
    end else if (shift_en_i) begin
      shift_q <= scan_i;
    end
  end

  assign scan_o = shift_q;

  // Each select is one flop of the WIR update stage, and the WIR changes at
  // most one of the two per edge, so a mode change passes the old source, the
  // safe value or the new source, never the third input.
  always_comb begin
    if (safe_sel_i) begin
      func_o = SAFE_VALUE;
    end else if (cell_sel_i) begin
      func_o = shift_q;
    end else begin
      func_o = func_i;
    end
  end

endmodule

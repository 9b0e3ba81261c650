// Parallel bypass register for BYPASS: one flop per TAM lane between WPI and
// WPO, so the engine can check each tile's TAM wiring in one shift beat.
module herd_tam_wpp_bypass #(
    parameter int unsigned TAM_W = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             shift_en_i,   // this tile's WPC shift, in BYPASS
    input  logic [TAM_W-1:0] wpi_i,
    output logic [TAM_W-1:0] bypass_wpo_o
);

  logic [TAM_W-1:0] bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= '0;
    end else if (shift_en_i) begin
      bypass_q <= wpi_i;
    end
  end

  assign bypass_wpo_o = bypass_q;

endmodule

// Wrapper bypass register (WBY): one flop on the serial port that shortens a
// tile's data-register path to a single clock of the daisy chain.
module herd_tam_wby (
    input  logic clk,
    input  logic rst_n,
    input  logic capture_en_i,  // CaptureWR on the data register, WBY selected
    input  logic shift_en_i,    // ShiftWR on the data register, WBY selected
    input  logic wsi_i,
    output logic wby_wso_o
);

  logic wby_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wby_q <= 1'b0;
    end else if (capture_en_i) begin
      wby_q <= 1'b0;
    end else if (shift_en_i) begin
      wby_q <= wsi_i;
    end
  end

  assign wby_wso_o = wby_q;

endmodule

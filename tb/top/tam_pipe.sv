// TAM latency flops an integrator inserts on one direction of the TAM: a
// delay of 0 to MAX_DEPTH clocks chosen at run time by the test case.
module tam_pipe #(
    parameter int WIDTH     = 8,
    parameter int MAX_DEPTH = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [      1:0] depth_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [WIDTH-1:0] stage_q[MAX_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MAX_DEPTH; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[0] <= data_i;
      for (int stage = 1; stage < MAX_DEPTH; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  assign data_o = (depth_i == 2'd0) ? data_i : stage_q[depth_i-2'd1];

endmodule

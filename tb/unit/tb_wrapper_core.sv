// Behavioural tile core for the wrapper unit tests: TAM_W scan chains of
// configurable, unequal lengths (4 bits a chain in CORE_LEN, chain 0 lowest),
// a functional next-state and output function, and a noise input that makes
// the core outputs random traffic.
module tb_wrapper_core #(
    parameter int unsigned        TAM_W    = 8,
    parameter int unsigned        IN_W     = 8,
    parameter int unsigned        OUT_W    = 8,
    parameter logic        [31:0] CORE_LEN = 32'h3714_5263
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wrp_core_clk_en_i,
    input  logic             wrp_core_scan_en_i,
    input  logic [TAM_W-1:0] wrp_core_scan_i,
    output logic [TAM_W-1:0] core_wrp_scan_o,
    input  logic [ IN_W-1:0] wrp_core_func_i,
    input  logic [OUT_W-1:0] tb_core_noise_i,
    output logic [OUT_W-1:0] core_wrp_func_o
);

  function automatic int unsigned chain_len(input int unsigned lane);
    return (CORE_LEN >> (4 * lane)) & 15;
  endfunction

  function automatic int unsigned chain_offset(input int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int s = 0; s < TAM_W; s++) if (s < lane) offset += chain_len(s);
    return offset;
  endfunction

  localparam int unsigned TOTAL = chain_offset(TAM_W);

  function automatic logic [TOTAL-1:0] reset_pattern();
    logic [TOTAL-1:0] pattern;
    for (int i = 0; i < TOTAL; i++) pattern[i] = ((i * 7 + 3) % 5) < 2;
    return pattern;
  endfunction

  logic [TOTAL-1:0] core_state;
  logic [TOTAL-1:0] core_next_state;  // functional next state (scan enable low)
  logic [TOTAL-1:0] core_shift_state;  // state after one scan shift
  logic [ IN_W-1:0] core_func_clean;  // inputs with X read as 0

  // The wrapper may leave datapath cells unreset; an X must not poison the
  // core, whose outputs are the wrapper's stimulus in later checks.
  always_comb begin
    for (int i = 0; i < IN_W; i++) core_func_clean[i] = (wrp_core_func_i[i] === 1'b1);
  end

  always_comb begin
    for (int i = 0; i < TOTAL; i++) begin
      core_next_state[i] = core_state[(i+1)%TOTAL] ^
          (core_state[(3*i+1)%TOTAL] & core_func_clean[i%IN_W]) ^ core_func_clean[(i+2)%IN_W];
    end
  end

  always_comb begin
    for (int k = 0; k < OUT_W; k++) begin
      core_wrp_func_o[k] = core_state[(5*k+2)%TOTAL] ^
          (core_func_clean[k%IN_W] & core_state[k%TOTAL]) ^ tb_core_noise_i[k];
    end
  end

  always_comb begin
    for (int s = 0; s < TAM_W; s++) begin
      for (int p = 0; p < 15; p++) begin
        if (p == 0) core_shift_state[chain_offset(s)] = (wrp_core_scan_i[s] === 1'b1);
        else if (p < chain_len(s))
          core_shift_state[chain_offset(s)+p] = core_state[chain_offset(s)+p-1];
      end
      core_wrp_scan_o[s] = core_state[chain_offset(s)+chain_len(s)-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_state <= reset_pattern();
    else if (wrp_core_clk_en_i === 1'b1) begin
      if (wrp_core_scan_en_i === 1'b1) core_state <= core_shift_state;
      else core_state <= core_next_state;
    end
  end

endmodule

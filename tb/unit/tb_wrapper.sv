// Unit test of herd_tam_wrapper: a reference model of the specification's
// WIR (select steps of the glitch-free mode change), WBY, WBR and parallel
// bypass register runs in lockstep and checks every output every clock; directed
// phases check placement, INTEST capture, every instruction pair around the
// intermediate clock, strobe priority, resets mid-shift and bad input.
module tb_wrapper
  import herd_tam_pkg::*;
#(
    parameter int unsigned             TAM_W       = 8,
    parameter int unsigned             IN_W        = 8,
    parameter int unsigned             OUT_W       = 8,
    parameter logic        [ IN_W-1:0] IN_EXCLUDE  = '0,
    parameter logic        [OUT_W-1:0] OUT_EXCLUDE = '0,
    parameter logic        [ IN_W-1:0] IN_SAFE     = '0,
    parameter logic        [OUT_W-1:0] OUT_SAFE    = '0,
    parameter logic        [     31:0] CORE_LEN    = 32'h3714_5263,  // 4 bits a core chain
    parameter int unsigned             RAND_CLOCKS = 300,            // per instruction
    parameter int unsigned             LONG_CLOCKS = 6000,           // long random phase
    parameter int unsigned             WATCHDOG    = 200000
);

  // ---------------------------------------------------------------------------
  // Geometry from the specification's placement rule
  // ---------------------------------------------------------------------------
  function automatic int unsigned count_in_cells();
    int unsigned count;
    count = 0;
    for (int i = 0; i < IN_W; i++) if (!IN_EXCLUDE[i]) count++;
    return count;
  endfunction

  function automatic int unsigned count_out_cells();
    int unsigned count;
    count = 0;
    for (int i = 0; i < OUT_W; i++) if (!OUT_EXCLUDE[i]) count++;
    return count;
  endfunction

  function automatic int unsigned core_len(input int unsigned lane);
    return (CORE_LEN >> (4 * lane)) & 15;
  endfunction

  function automatic int unsigned core_offset(input int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int s = 0; s < TAM_W; s++) if (s < lane) offset += core_len(s);
    return offset;
  endfunction

  localparam int unsigned N_IN = count_in_cells();
  localparam int unsigned N_OUT = count_out_cells();
  localparam int unsigned N_CELL = N_IN + N_OUT;
  localparam int unsigned MAX_SEG = (N_CELL + TAM_W - 1) / TAM_W;
  localparam int unsigned MAX_LANE = MAX_SEG + 15;
  localparam int unsigned CORE_TOTAL = core_offset(TAM_W);

  localparam int MD_NORMAL = 0;
  localparam int MD_INTEST = 1;
  localparam int MD_EXTEST = 2;
  localparam int MD_ISOLATE = 3;
  localparam int MD_BYPASS = 4;
  localparam int N_MODES = 5;
  localparam int MD_TRANSIT = 5;  // intermediate clock of a two-edge mode change

  // ---------------------------------------------------------------------------
  // Device under test and behavioural core
  // ---------------------------------------------------------------------------
  logic             clk;
  logic             rst_n;
  logic             tb_core_rst_n;
  wsc_t             tb_wsc;
  logic             tb_wsi;
  logic             wrp_wso;
  wpc_t             tb_wpc;
  logic [TAM_W-1:0] tb_wpi;
  logic [TAM_W-1:0] wrp_wpo;
  logic [ IN_W-1:0] tb_chip_func;
  logic [OUT_W-1:0] wrp_chip_func;
  logic [ IN_W-1:0] wrp_core_func;
  logic [OUT_W-1:0] core_wrp_func;
  logic             wrp_core_clk_en;
  logic             wrp_core_scan_en;
  logic [TAM_W-1:0] wrp_core_scan;
  logic [TAM_W-1:0] core_wrp_scan;
  logic [OUT_W-1:0] tb_core_noise;

  herd_tam_wrapper #(
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .IN_EXCLUDE (IN_EXCLUDE),
      .OUT_EXCLUDE(OUT_EXCLUDE),
      .IN_SAFE    (IN_SAFE),
      .OUT_SAFE   (OUT_SAFE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .wsc_i             (tb_wsc),
      .wsi_i             (tb_wsi),
      .wso_o             (wrp_wso),
      .wpc_i             (tb_wpc),
      .wpi_i             (tb_wpi),
      .wpo_o             (wrp_wpo),
      .chip_wrp_func_i   (tb_chip_func),
      .wrp_chip_func_o   (wrp_chip_func),
      .wrp_core_func_o   (wrp_core_func),
      .core_wrp_func_i   (core_wrp_func),
      .wrp_core_clk_en_o (wrp_core_clk_en),
      .wrp_core_scan_en_o(wrp_core_scan_en),
      .wrp_core_scan_o   (wrp_core_scan),
      .core_wrp_scan_i   (core_wrp_scan)
  );

  tb_wrapper_core #(
      .TAM_W   (TAM_W),
      .IN_W    (IN_W),
      .OUT_W   (OUT_W),
      .CORE_LEN(CORE_LEN)
  ) u_core (
      .clk               (clk),
      .rst_n             (tb_core_rst_n),
      .wrp_core_clk_en_i (wrp_core_clk_en),
      .wrp_core_scan_en_i(wrp_core_scan_en),
      .wrp_core_scan_i   (wrp_core_scan),
      .core_wrp_scan_o   (core_wrp_scan),
      .wrp_core_func_i   (wrp_core_func),
      .tb_core_noise_i   (tb_core_noise),
      .core_wrp_func_o   (core_wrp_func)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping: errors, watchdog, random numbers (xorshift on +seed, so both
  // simulators reproduce a seed without depending on their $urandom seeding)
  // ---------------------------------------------------------------------------
  int unsigned err_count;
  int unsigned cycle_count;
  string phase;
  logic [31:0] rng_state;

  task automatic fail(input string msg);
    err_count++;
    $display("TEST FAILED: %s (time %0t, phase %s, config TAM_W=%0d IN_W=%0d OUT_W=%0d)", msg,
             $time, phase, TAM_W, IN_W, OUT_W);
    if (err_count >= 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic logic rbit();
    logic [31:0] value;
    value = rnd();
    return value[0];
  endfunction

  function automatic int unsigned rnd_below(input int unsigned limit);
    return rnd() % limit;
  endfunction

  function automatic logic [63:0] rnd64();
    logic [63:0] value;
    value[31:0]  = rnd();
    value[63:32] = rnd();
    return value;
  endfunction

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog, %0d clocks without completion (phase %s)", WATCHDOG, phase);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Cell maps. Cell c: input cell_idx j = c for c < N_IN, output cell_idx k = c - N_IN.
  // ---------------------------------------------------------------------------
  int cell_bit[N_CELL];  // port bit of cell_idx c
  int in_cell_of_bit[IN_W];  // cell_idx of input bit, -1 = excluded
  int out_cell_of_bit[OUT_W];  // cell_idx of output bit, -1 = excluded
  int seg_cell[TAM_W][MAX_SEG];  // cells of segment s, head to tail
  int seg_len[TAM_W];
  int seg_nin[TAM_W];  // input cells at the head of segment s
  int ser_order[N_CELL];  // serial WBR, WSI side first

  task automatic build_maps();
    int j;
    int k;
    int segment;
    int position;
    j = 0;
    for (int i = 0; i < IN_W; i++) begin
      if (IN_EXCLUDE[i]) in_cell_of_bit[i] = -1;
      else begin
        in_cell_of_bit[i] = j;
        cell_bit[j] = i;
        j++;
      end
    end
    k = 0;
    for (int i = 0; i < OUT_W; i++) begin
      if (OUT_EXCLUDE[i]) out_cell_of_bit[i] = -1;
      else begin
        out_cell_of_bit[i] = N_IN + k;
        cell_bit[N_IN+k]   = i;
        k++;
      end
    end
    for (int s = 0; s < TAM_W; s++) begin
      seg_len[s] = 0;
      seg_nin[s] = 0;
    end
    // input cell_idx j -> segment j mod TAM_W, in ascending j
    for (int jj = 0; jj < N_IN; jj++) begin
      segment = jj % TAM_W;
      seg_cell[segment][seg_len[segment]] = jj;
      seg_len[segment]++;
      seg_nin[segment]++;
    end
    // output cell_idx k -> segment (n_in + k) mod TAM_W, in ascending k
    for (int kk = 0; kk < N_OUT; kk++) begin
      segment = (N_IN + kk) % TAM_W;
      seg_cell[segment][seg_len[segment]] = N_IN + kk;
      seg_len[segment]++;
    end
    position = 0;
    for (int s = 0; s < TAM_W; s++) begin
      for (int i = 0; i < seg_len[s]; i++) begin
        ser_order[position] = seg_cell[s][i];
        position++;
      end
    end
  endtask

  // Closed forms of the same rule, used by the directed checks.
  function automatic int unsigned f_seg_len(input int unsigned segment);
    return (N_CELL + TAM_W - 1 - segment) / TAM_W;
  endfunction

  function automatic int unsigned f_seg_nin(input int unsigned segment);
    return (N_IN > segment) ? (N_IN - 1 - segment) / TAM_W + 1 : 0;
  endfunction

  // serial position (0 = next to WSI) of cell_idx c
  function automatic int unsigned f_ser_pos(input int unsigned cell_idx);
    int unsigned position;
    position = cell_idx / TAM_W;
    for (int s = 0; s < TAM_W; s++) if (s < cell_idx % TAM_W) position += f_seg_len(s);
    return position;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state. Verilator is two-state, so every value the
  // specification leaves open carries a known bit (_k) instead of an X.
  // ---------------------------------------------------------------------------
  logic [3:0] m_wir_shift;
  logic [3:0] m_wir_op;  // opcode register: the target instruction
  int m_mode;  // instruction in force, or MD_TRANSIT
  logic m_os;  // path selects of the two functional muxes
  logic m_ou;
  logic m_is;
  logic m_ic;
  logic m_wby;
  logic m_wby_k;
  logic [TAM_W-1:0] m_bypass;
  logic [TAM_W-1:0] m_bypass_k;
  logic [N_CELL-1:0] m_cell;  // shift stages
  logic [N_CELL-1:0] m_cell_k;
  logic [N_CELL-1:0] m_upd;  // update stages (output cells only)
  logic [N_CELL-1:0] m_upd_k;
  logic [N_CELL-1:0] safe_upd;  // update stage safe values

  logic [OUT_W-1:0] exp_chip_func;
  logic [OUT_W-1:0] exp_chip_func_k;
  logic [IN_W-1:0] exp_core_func;
  logic [IN_W-1:0] exp_core_func_k;
  logic exp_clk_en;
  logic exp_scan_en;
  logic [TAM_W-1:0] exp_core_scan;
  logic [TAM_W-1:0] exp_core_scan_k;
  logic [TAM_W-1:0] exp_wpo;
  logic [TAM_W-1:0] exp_wpo_k;
  logic exp_wso;
  logic exp_wso_k;

  // values seen at the last checked negedge (before the edge)
  logic last_wso;
  logic [TAM_W-1:0] last_wpo;
  logic [OUT_W-1:0] last_core_wrp_func;
  logic [IN_W-1:0] last_chip_func;
  logic [CORE_TOTAL-1:0] last_core_next;

  // cover points
  int unsigned cov_wpc[N_MODES+1][3];  // mode (or intermediate) x {shift, capture, update}
  int unsigned cov_op_loaded[16];
  int unsigned cov_mode_change[N_MODES][N_MODES];
  int unsigned cov_wsc_multi;  // two or more WSC strobes in one clock
  int unsigned cov_wrstn_strobe;  // WRSTN with another WSC strobe
  int unsigned cov_wrstn_mid_serial;
  int unsigned cov_wrstn_mid_parallel;
  int unsigned cov_rst_mid_serial;
  int unsigned cov_rst_mid_parallel;
  int unsigned cov_wpc_ignored;  // WPC strobe in NORMAL or ISOLATE
  int unsigned cov_intest_capture_checked;
  int unsigned cov_extest_serial_checked;
  int unsigned cov_extest_parallel_checked;
  int unsigned cov_bypass_checked;
  int unsigned cov_example_checked;
  // strobes in one clock: instruction x WPC {shift, capture, update} x
  // data-register WSC {capture_wr, shift_wr, update_wr}, WRSTN high
  int unsigned cov_strobe[N_MODES][8][8];
  int unsigned cov_strobe_wrstn[N_MODES][8];  // the same WPC vectors with WRSTN low
  int unsigned cov_transit_clock;  // intermediate clocks seen
  int unsigned cov_transit_strobe;  // WPC or data-register WSC strobe in an intermediate clock
  int unsigned cov_transit_update;  // second UpdateWR in an intermediate clock
  int unsigned cov_transit_wrstn;  // WRSTN low in an intermediate clock
  int unsigned cov_transit_capture;  // CaptureWR of the WIR in an intermediate clock
  int unsigned cov_transit_rst;  // rst_n asserted in an intermediate clock

  function automatic int mode_of(input logic [3:0] opcode);
    case (opcode)
      4'h0: return MD_NORMAL;
      4'h1: return MD_INTEST;
      4'h2: return MD_EXTEST;
      4'h3: return MD_ISOLATE;
      default: return MD_BYPASS;
    endcase
  endfunction

  function automatic string mode_name(input int mode);
    case (mode)
      MD_NORMAL: return "NORMAL";
      MD_INTEST: return "INTEST";
      MD_EXTEST: return "EXTEST";
      MD_ISOLATE: return "ISOLATE";
      MD_TRANSIT: return "transit";
      default: return "BYPASS";
    endcase
  endfunction

  // Select pairs of each instruction, from the path-select table:
  // tile-output mux (out_safe, out_update), core-input mux (in_safe, in_cell).
  function automatic logic [1:0] out_pair_of(input int mode);
    case (mode)
      MD_INTEST, MD_ISOLATE: return 2'b10;
      MD_EXTEST: return 2'b01;
      default: return 2'b00;
    endcase
  endfunction

  function automatic logic [1:0] in_pair_of(input int mode);
    case (mode)
      MD_EXTEST, MD_ISOLATE: return 2'b10;
      MD_INTEST: return 2'b01;
      default: return 2'b00;
    endcase
  endfunction

  // One step of a select pair {safe, other} toward the target pair.
  function automatic logic [1:0] pair_step(input logic [1:0] pair, input logic [1:0] target);
    logic [1:0] diff;
    diff = pair ^ target;
    if (diff != 2'b11) return target;
    else if (!pair[1]) return {1'b1, pair[0]};
    else return {1'b1, target[0]};
  endfunction

  task automatic model_reset();
    m_wir_shift = 4'h0;
    m_wir_op = 4'h0;
    m_mode = MD_NORMAL;
    m_os = 1'b0;
    m_ou = 1'b0;
    m_is = 1'b0;
    m_ic = 1'b0;
    m_wby = 1'b0;
    m_wby_k = 1'b0;
    // the specification clears the parallel bypass register on rst_n only
    m_bypass = '0;
    m_bypass_k = '1;
    m_cell = '0;
    m_cell_k = '0;
    m_upd = safe_upd;
    m_upd_k = '1;
  endtask

  // Expected outputs from the model's selects and state and the present inputs.
  // The other selects follow the mode; all are 0 in an intermediate clock.
  task automatic model_expect();
    int   cell_idx;
    logic clk_free;
    logic core_test;
    logic dr_wbr;
    clk_free = (m_mode == MD_NORMAL || m_mode == MD_BYPASS || m_mode == MD_ISOLATE);
    core_test = (m_mode == MD_INTEST);
    dr_wbr = (m_mode == MD_EXTEST);
    exp_chip_func_k = '1;
    exp_core_func_k = '1;
    exp_core_scan_k = '1;
    exp_wpo_k = '1;
    exp_wso_k = 1'b1;
    for (int i = 0; i < OUT_W; i++) begin
      cell_idx = out_cell_of_bit[i];
      if (cell_idx < 0) exp_chip_func[i] = core_wrp_func[i];
      else if (m_os) exp_chip_func[i] = OUT_SAFE[i];
      else if (m_ou) begin
        exp_chip_func[i]   = m_upd[cell_idx];
        exp_chip_func_k[i] = m_upd_k[cell_idx];
      end else exp_chip_func[i] = core_wrp_func[i];
    end
    for (int i = 0; i < IN_W; i++) begin
      cell_idx = in_cell_of_bit[i];
      if (cell_idx < 0) exp_core_func[i] = tb_chip_func[i];
      else if (m_is) exp_core_func[i] = IN_SAFE[i];
      else if (m_ic) begin
        exp_core_func[i]   = m_cell[cell_idx];
        exp_core_func_k[i] = m_cell_k[cell_idx];
      end else exp_core_func[i] = tb_chip_func[i];
    end
    exp_clk_en  = clk_free || (core_test && (tb_wpc.shift || tb_wpc.capture));
    exp_scan_en = core_test && !tb_wpc.capture;
    for (int s = 0; s < TAM_W; s++) begin
      if (!core_test) begin
        exp_core_scan[s]   = 1'b0;
        exp_core_scan_k[s] = 1'b0;
      end else if (seg_nin[s] > 0) begin
        exp_core_scan[s]   = m_cell[seg_cell[s][seg_nin[s]-1]];
        exp_core_scan_k[s] = m_cell_k[seg_cell[s][seg_nin[s]-1]];
      end else exp_core_scan[s] = tb_wpi[s];
      case (m_mode)
        MD_BYPASS: begin
          exp_wpo[s]   = m_bypass[s];
          exp_wpo_k[s] = m_bypass_k[s];
        end
        MD_EXTEST: begin
          exp_wpo[s]   = m_cell[seg_cell[s][seg_len[s]-1]];
          exp_wpo_k[s] = m_cell_k[seg_cell[s][seg_len[s]-1]];
        end
        MD_INTEST: begin
          if (seg_len[s] > seg_nin[s]) begin
            exp_wpo[s]   = m_cell[seg_cell[s][seg_len[s]-1]];
            exp_wpo_k[s] = m_cell_k[seg_cell[s][seg_len[s]-1]];
          end else exp_wpo[s] = core_wrp_scan[s];
        end
        default: exp_wpo[s] = 1'b0;
      endcase
    end
    if (tb_wsc.select_wir) exp_wso = m_wir_shift[0];
    else if (dr_wbr) begin
      exp_wso   = m_cell[ser_order[N_CELL-1]];
      exp_wso_k = m_cell_k[ser_order[N_CELL-1]];
    end else begin
      exp_wso   = m_wby;
      exp_wso_k = m_wby_k;
    end
  endtask

  task automatic check_vec(input string name, input logic [63:0] actual,
                           input logic [63:0] expected, input logic [63:0] known, input int width);
    for (int i = 0; i < width; i++) begin
      if (known[i] && actual[i] !== expected[i]) begin
        fail($sformatf(
             "%s bit %0d is %b, expected %b (mode %s, WIR %h, selects OS OU IS IC %b%b%b%b)",
             name,
             i,
             actual[i],
             expected[i],
             mode_name(
                 m_mode
             ),
             m_wir_op,
             m_os,
             m_ou,
             m_is,
             m_ic
             ));
        break;
      end
    end
  endtask

  task automatic check_outputs();
    check_vec("wrp_chip_func_o", 64'(wrp_chip_func), 64'(exp_chip_func), 64'(exp_chip_func_k),
              OUT_W);
    check_vec("wrp_core_func_o", 64'(wrp_core_func), 64'(exp_core_func), 64'(exp_core_func_k),
              IN_W);
    check_vec("wrp_core_clk_en_o", 64'(wrp_core_clk_en), 64'(exp_clk_en), 64'(1), 1);
    check_vec("wrp_core_scan_en_o", 64'(wrp_core_scan_en), 64'(exp_scan_en), 64'(1), 1);
    check_vec("wrp_core_scan_o", 64'(wrp_core_scan), 64'(exp_core_scan), 64'(exp_core_scan_k),
              TAM_W);
    check_vec("wpo_o", 64'(wrp_wpo), 64'(exp_wpo), 64'(exp_wpo_k), TAM_W);
    check_vec("wso_o", 64'(wrp_wso), 64'(exp_wso), 64'(exp_wso_k), 1);
  endtask

  // Parallel shift of every segment (core chain s inside segment s in INTEST).
  task automatic model_parallel_shift(input logic with_core, inout logic [N_CELL-1:0] n_cell,
                                      inout logic [N_CELL-1:0] n_cell_k);
    int   cell_idx;
    logic carry;
    logic carry_k;
    for (int s = 0; s < TAM_W; s++) begin
      carry   = tb_wpi[s];
      carry_k = 1'b1;
      for (int i = 0; i < seg_len[s]; i++) begin
        if (with_core && i == seg_nin[s]) begin
          carry   = core_wrp_scan[s];
          carry_k = 1'b1;
        end
        cell_idx = seg_cell[s][i];
        n_cell[cell_idx] = carry;
        n_cell_k[cell_idx] = carry_k;
        carry = m_cell[cell_idx];
        carry_k = m_cell_k[cell_idx];
      end
    end
  endtask

  // Next state at the rising edge from the pre-edge inputs: the WIR actions
  // (first match), the strobe table of the instruction in force, then one step
  // of each select pair toward the opcode register's instruction.
  task automatic model_step();
    int mode;
    int target;
    logic wsc_dr_capture;  // data-register WSC strobes after their own priority
    logic wsc_dr_shift;
    logic wsc_dr_update;
    logic wbr_capture;
    logic wbr_shift;
    logic wbr_update;
    logic [1:0] n_out_pair;
    logic [1:0] n_in_pair;
    logic [3:0] n_wir_shift;
    logic [3:0] n_wir_op;
    logic n_wby;
    logic n_wby_k;
    logic [TAM_W-1:0] n_bypass;
    logic [TAM_W-1:0] n_bypass_k;
    logic [N_CELL-1:0] n_cell;
    logic [N_CELL-1:0] n_cell_k;
    logic [N_CELL-1:0] n_upd;
    logic [N_CELL-1:0] n_upd_k;
    logic wir_update;
    mode = m_mode;
    n_wir_shift = m_wir_shift;
    n_wir_op = m_wir_op;
    n_wby = m_wby;
    n_wby_k = m_wby_k;
    n_bypass = m_bypass;
    n_bypass_k = m_bypass_k;
    n_cell = m_cell;
    n_cell_k = m_cell_k;
    n_upd = m_upd;
    n_upd_k = m_upd_k;
    wir_update = 1'b0;
    // WIR, first match wins
    if (!tb_wsc.wrstn) begin
      n_wir_shift = 4'h0;
      n_wir_op = 4'h0;
    end else if (tb_wsc.select_wir) begin
      if (tb_wsc.capture_wr) n_wir_shift = m_wir_op;
      else if (tb_wsc.shift_wr) n_wir_shift = {tb_wsi, m_wir_shift[3:1]};
      else if (tb_wsc.update_wr) begin
        n_wir_op   = m_wir_shift;
        wir_update = 1'b1;
      end
    end
    wsc_dr_capture = tb_wsc.wrstn && !tb_wsc.select_wir && tb_wsc.capture_wr;
    wsc_dr_shift = tb_wsc.wrstn && !tb_wsc.select_wir && !tb_wsc.capture_wr && tb_wsc.shift_wr;
    wsc_dr_update = tb_wsc.wrstn && !tb_wsc.select_wir && !tb_wsc.capture_wr &&
        !tb_wsc.shift_wr && tb_wsc.update_wr;
    // WBY in every instruction but EXTEST and the intermediate clock
    if (mode != MD_EXTEST && mode != MD_TRANSIT) begin
      if (wsc_dr_capture) begin
        n_wby   = 1'b0;
        n_wby_k = 1'b1;
      end else if (wsc_dr_shift) begin
        n_wby   = tb_wsi;
        n_wby_k = 1'b1;
      end
    end
    case (mode)
      MD_EXTEST: begin
        // both ports merged: capture, then shift, then update
        wbr_capture = wsc_dr_capture || tb_wpc.capture;
        wbr_shift   = wsc_dr_shift || tb_wpc.shift;
        wbr_update  = wsc_dr_update || tb_wpc.update;
        if (wbr_capture) begin
          for (int jj = 0; jj < N_IN; jj++) begin
            n_cell[jj]   = tb_chip_func[cell_bit[jj]];
            n_cell_k[jj] = 1'b1;
          end
        end else if (wbr_shift && wsc_dr_shift) begin
          n_cell[ser_order[0]]   = tb_wsi;
          n_cell_k[ser_order[0]] = 1'b1;
          for (int q = 1; q < N_CELL; q++) begin
            n_cell[ser_order[q]]   = m_cell[ser_order[q-1]];
            n_cell_k[ser_order[q]] = m_cell_k[ser_order[q-1]];
          end
        end else if (wbr_shift) begin
          model_parallel_shift(1'b0, n_cell, n_cell_k);
        end else if (wbr_update) begin
          for (int cc = N_IN; cc < N_CELL; cc++) begin
            n_upd[cc]   = m_cell[cc];
            n_upd_k[cc] = m_cell_k[cc];
          end
        end
      end
      MD_INTEST: begin
        if (tb_wpc.capture) begin
          for (int cc = N_IN; cc < N_CELL; cc++) begin
            n_cell[cc]   = core_wrp_func[cell_bit[cc]];
            n_cell_k[cc] = 1'b1;
          end
        end else if (tb_wpc.shift) begin
          model_parallel_shift(1'b1, n_cell, n_cell_k);
        end
      end
      MD_BYPASS: begin
        if (tb_wpc.shift) begin
          n_bypass   = tb_wpi;
          n_bypass_k = '1;
        end
      end
      default: ;
    endcase
    // WRSTN beats an update
    if (!tb_wsc.wrstn) begin
      n_upd   = safe_upd;
      n_upd_k = '1;
    end
    // select pairs, one step toward the target
    target = mode_of(n_wir_op);
    n_out_pair = pair_step({m_os, m_ou}, out_pair_of(target));
    n_in_pair = pair_step({m_is, m_ic}, in_pair_of(target));
    if (n_wir_op != m_wir_op || wir_update) begin
      if (mode != MD_TRANSIT) cov_mode_change[mode][target]++;
      if (tb_wsc.wrstn) cov_op_loaded[n_wir_op]++;
    end
    m_wir_shift = n_wir_shift;
    m_wir_op = n_wir_op;
    {m_os, m_ou} = n_out_pair;
    {m_is, m_ic} = n_in_pair;
    if (n_out_pair == out_pair_of(target) && n_in_pair == in_pair_of(target)) m_mode = target;
    else m_mode = MD_TRANSIT;
    m_wby = n_wby;
    m_wby_k = n_wby_k;
    m_bypass = n_bypass;
    m_bypass_k = n_bypass_k;
    m_cell = n_cell;
    m_cell_k = n_cell_k;
    m_upd = n_upd;
    m_upd_k = n_upd_k;
  endtask

  task automatic cover_sample();
    int strobes;
    logic [2:0] wsc_dr;
    logic [2:0] wpc_bits;
    wpc_bits = tb_wpc;
    strobes  = int'(tb_wsc.capture_wr) + int'(tb_wsc.shift_wr) + int'(tb_wsc.update_wr);
    wsc_dr   = tb_wsc.select_wir ? 3'b000 : {tb_wsc.capture_wr, tb_wsc.shift_wr, tb_wsc.update_wr};
    if (strobes >= 2) cov_wsc_multi++;
    if (!tb_wsc.wrstn && strobes >= 1) cov_wrstn_strobe++;
    if (tb_wsc.wrstn) begin
      if (tb_wpc.shift) cov_wpc[m_mode][0]++;
      if (tb_wpc.capture) cov_wpc[m_mode][1]++;
      if (tb_wpc.update) cov_wpc[m_mode][2]++;
      if ((m_mode == MD_NORMAL || m_mode == MD_ISOLATE) && tb_wpc != 3'b000) cov_wpc_ignored++;
      if (m_mode != MD_TRANSIT) cov_strobe[m_mode][wpc_bits][wsc_dr]++;
    end else if (m_mode != MD_TRANSIT) cov_strobe_wrstn[m_mode][wpc_bits]++;
    if (m_mode == MD_TRANSIT) begin
      cov_transit_clock++;
      if (tb_wpc != 3'b000 || (tb_wsc.wrstn && wsc_dr != 3'b000)) cov_transit_strobe++;
      if (!tb_wsc.wrstn) cov_transit_wrstn++;
      else if (tb_wsc.select_wir && tb_wsc.capture_wr) cov_transit_capture++;
      else if (tb_wsc.select_wir && !tb_wsc.shift_wr && tb_wsc.update_wr) cov_transit_update++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clocking: inputs change 1 ns after the rising edge; the model checks every
  // output at the falling edge and steps with the pre-edge values.
  // ---------------------------------------------------------------------------
  logic traffic_en;

  always @(negedge clk) begin
    model_expect();
    check_outputs();
    last_wso = wrp_wso;
    last_wpo = wrp_wpo;
    last_core_wrp_func = core_wrp_func;
    last_chip_func = tb_chip_func;
    last_core_next = u_core.core_next_state;
    if (!rst_n) model_reset();
    else begin
      cover_sample();
      model_step();
    end
  end

  // The reset assertion is asynchronous: NORMAL and safe values at once.
  always @(negedge rst_n) begin
    #1;
    model_reset();
    model_expect();
    check_outputs();
  end

  // Inputs are set 1 ns after a rising edge; the falling edge checks them.
  task automatic cycle();
    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  function automatic wsc_t mk_wsc(input logic select_wir, input logic shift_wr,
                                  input logic capture_wr, input logic update_wr, input logic wrstn);
    wsc_t wsc;
    wsc.select_wir = select_wir;
    wsc.shift_wr = shift_wr;
    wsc.capture_wr = capture_wr;
    wsc.update_wr = update_wr;
    wsc.wrstn = wrstn;
    return wsc;
  endfunction

  function automatic wpc_t mk_wpc(input logic shift, input logic capture, input logic update);
    wpc_t wpc;
    wpc.shift   = shift;
    wpc.capture = capture;
    wpc.update  = update;
    return wpc;
  endfunction

  localparam wpc_t WPC_NONE = 3'b000;

  // One clock with the given strobes; functional traffic is random if enabled.
  task automatic clock(input wsc_t wsc, input logic wsi, input wpc_t wpc,
                       input logic [TAM_W-1:0] wpi);
    tb_wsc = wsc;
    tb_wsi = wsi;
    tb_wpc = wpc;
    tb_wpi = wpi;
    if (traffic_en) begin
      tb_chip_func  = IN_W'(rnd64());
      tb_core_noise = OUT_W'(rnd64());
    end
    cycle();
  endtask

  task automatic idle(input int clocks);
    for (int i = 0; i < clocks; i++) clock(WSC_IDLE, rbit(), WPC_NONE, TAM_W'(rnd()));
  endtask

  task automatic wir_shift_in(input logic [3:0] opcode);
    for (int i = 0; i < 4; i++) clock(mk_wsc(1, 1, 0, 0, 1), opcode[i], WPC_NONE, TAM_W'(rnd()));
  endtask

  // Shift and update an opcode, then wait out the intermediate clock of a
  // two-edge change, so the new instruction is in force on return.
  task automatic wir_load(input logic [3:0] opcode);
    wir_shift_in(opcode);
    clock(mk_wsc(1, 0, 0, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
    if (m_mode == MD_TRANSIT) idle(1);
  endtask

  task automatic wir_read(output logic [3:0] opcode, input logic [3:0] shift_in);
    clock(mk_wsc(1, 0, 1, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
    for (int i = 0; i < 4; i++) begin
      clock(mk_wsc(1, 1, 0, 0, 1), shift_in[i], WPC_NONE, TAM_W'(rnd()));
      opcode[i] = last_wso;
    end
  endtask

  task automatic wir_expect(input logic [3:0] opcode, input string what);
    logic [3:0] readback;
    wir_read(readback, opcode);
    if (readback !== opcode)
      fail($sformatf("%s: WIR reads back %h, expected %h", what, readback, opcode));
  endtask

  task automatic pin_reset(input int clocks);
    if (m_mode == MD_TRANSIT) cov_transit_rst++;
    rst_n = 1'b0;
    #2;
    tb_wsc = WSC_IDLE;
    tb_wpc = WPC_NONE;
    for (int i = 0; i < clocks; i++) clock(WSC_IDLE, rbit(), WPC_NONE, TAM_W'(rnd()));
    rst_n = 1'b1;
    // deassertion passes the wrapper's two-flop synchroniser
    idle(4);
  endtask

  // tile outputs must equal the update stages' safe values (EXTEST after reset)
  task automatic check_outputs_safe(input string what);
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i] && wrp_chip_func[i] !== OUT_SAFE[i])
        fail($sformatf(
             "%s: tile output bit %0d is %b, safe value %b", what, i, wrp_chip_func[i], OUT_SAFE[i]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed phases
  // ---------------------------------------------------------------------------
  task automatic test_wir_opcodes();
    phase = "wir_opcodes";
    for (int op = 0; op < 16; op++) begin
      wir_load(4'(op));
      idle(2);
      wir_expect(4'(op), $sformatf("opcode %h", op));
      // a second capture reads the update stage again, not the shifted bits
      wir_expect(4'(op), $sformatf("opcode %h again", op));
    end
  endtask

  // wir_ops: 0 = no WIR strobe, 1 = WIR shift and capture, 2 = also UpdateWR
  task automatic random_clock(input int wir_ops);
    int   choice;
    wsc_t wsc;
    wpc_t wpc;
    int   mode;
    mode = m_mode;
    choice = rnd_below(100);
    wsc = WSC_IDLE;
    if (choice < 10 && wir_ops >= 1) wsc = mk_wsc(1, 1, 0, 0, 1);
    else if (choice < 13 && wir_ops >= 1) wsc = mk_wsc(1, 0, 1, 0, 1);
    else if (choice < 15 && wir_ops >= 2) wsc = mk_wsc(1, 0, 0, 1, 1);
    else if (choice < 27) wsc = mk_wsc(0, 1, 0, 0, 1);
    else if (choice < 30) wsc = mk_wsc(0, 0, 1, 0, 1);
    else if (choice < 33) wsc = mk_wsc(0, 0, 0, 1, 1);
    choice = rnd_below(8);
    case (choice)
      0, 1, 2: wpc = mk_wpc(1, 0, 0);
      3: wpc = mk_wpc(0, 1, 0);
      4: wpc = mk_wpc(0, 0, 1);
      default: wpc = WPC_NONE;
    endcase
    if (mode == MD_EXTEST && !wsc.select_wir && (wsc.shift_wr || wsc.capture_wr || wsc.update_wr))
      wpc = WPC_NONE;
    clock(wsc, rbit(), wpc, TAM_W'(rnd()));
  endtask

  task automatic test_instruction_traffic();
    for (int op = 0; op < 16; op++) begin
      phase = $sformatf("traffic_op_%h", op);
      wir_load(4'(op));
      for (int i = 0; i < RAND_CLOCKS; i++) random_clock(1);
      wir_expect(4'(op), $sformatf("opcode %h after traffic", op));
    end
  endtask

  // EXTEST over the serial port: order, update stage, capture.
  logic [N_CELL-1:0] vec_a;
  logic [N_CELL-1:0] vec_b;
  logic [N_CELL-1:0] vec_out;
  logic [ OUT_W-1:0] chip_out_before;
  int                cell_at_pos     [N_CELL];

  task automatic check_tile_out_from_serial(input logic [N_CELL-1:0] shifted, input string what);
    int cell_idx;
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i]) begin
        cell_idx = out_cell_of_bit[i];
        if (wrp_chip_func[i] !== shifted[N_CELL-1-f_ser_pos(cell_idx)])
          fail($sformatf(
               "%s: tile output bit %0d (cell %0d, serial position %0d) is %b, expected %b",
               what,
               i,
               cell_idx,
               f_ser_pos(
                   cell_idx
               ),
               wrp_chip_func[i],
               shifted[N_CELL-1-f_ser_pos(
                   cell_idx
               )]
               ));
      end
    end
  endtask

  task automatic check_tile_out_unchanged(input string what);
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i] && wrp_chip_func[i] !== chip_out_before[i])
        fail($sformatf("%s: tile output bit %0d changed during a shift", what, i));
    end
  endtask

  task automatic test_extest_serial();
    logic [IN_W-1:0] captured_in;
    logic expected;
    int cell_idx;
    phase = "extest_serial";
    for (int cc = 0; cc < N_CELL; cc++) cell_at_pos[f_ser_pos(cc)] = cc;
    wir_load(OP_EXTEST);
    chip_out_before = wrp_chip_func;
    for (int i = 0; i < N_CELL; i++) begin
      vec_a[i] = rbit();
      clock(mk_wsc(0, 1, 0, 0, 1), vec_a[i], WPC_NONE, TAM_W'(rnd()));
      check_tile_out_unchanged("serial shift");
    end
    clock(mk_wsc(0, 0, 0, 1, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
    check_tile_out_from_serial(vec_a, "after UpdateWR");
    chip_out_before = wrp_chip_func;
    idle(1);
    clock(mk_wsc(0, 0, 1, 0, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
    captured_in = last_chip_func;
    check_tile_out_unchanged("CaptureWR");
    for (int i = 0; i < N_CELL; i++) begin
      vec_b[i] = rbit();
      clock(mk_wsc(0, 1, 0, 0, 1), vec_b[i], WPC_NONE, TAM_W'(rnd()));
      vec_out[i] = last_wso;
      check_tile_out_unchanged("second serial shift");
    end
    // shift i shows serial position N_CELL-1-i
    for (int i = 0; i < N_CELL; i++) begin
      cell_idx = cell_at_pos[N_CELL-1-i];
      if (cell_idx < N_IN) expected = captured_in[cell_bit[cell_idx]];
      else expected = vec_a[i];
      if (vec_out[i] !== expected)
        fail($sformatf(
             "serial unload shift %0d (cell %0d) is %b, expected %b",
             i,
             cell_idx,
             vec_out[i],
             expected
             ));
    end
    clock(mk_wsc(0, 0, 0, 1, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
    check_tile_out_from_serial(vec_b, "after second UpdateWR");
    cov_extest_serial_checked++;
  endtask

  // Segment contents for the parallel checks: [lane][position from head]
  logic stim[MAX_LANE][TAM_W];
  logic seg_now[TAM_W][MAX_LANE];
  logic seg_prev[TAM_W][MAX_LANE];
  logic seen_wpo[MAX_LANE][TAM_W];

  int lane_len[TAM_W];  // segment lengths of the parallel phase (with core chains in INTEST)
  int beats;  // shift beats of one load: the longest segment

  task automatic check_unload(input string what);
    logic expected;
    for (int s = 0; s < TAM_W; s++) begin
      for (int b = 0; b < beats; b++) begin
        if (b < lane_len[s]) expected = seg_prev[s][lane_len[s]-1-b];
        else expected = stim[b-lane_len[s]][s];
        if (seen_wpo[b][s] !== expected)
          fail($sformatf(
               "%s: WPO lane %0d beat %0d is %b, expected %b", what, s, b, seen_wpo[b][s], expected
               ));
      end
    end
  endtask

  task automatic test_extest_parallel();
    logic [TAM_W-1:0] wpi;
    logic [IN_W-1:0] captured_in;
    int cell_idx;
    int position;
    phase = "extest_parallel";
    beats = 0;
    for (int s = 0; s < TAM_W; s++) begin
      lane_len[s] = f_seg_len(s);
      if (lane_len[s] > beats) beats = lane_len[s];
    end
    wir_load(OP_EXTEST);
    for (int round = 0; round < 3; round++) begin
      chip_out_before = wrp_chip_func;
      for (int b = 0; b < beats; b++) begin
        for (int s = 0; s < TAM_W; s++) begin
          stim[b][s] = rbit();
          wpi[s] = stim[b][s];
        end
        idle(rnd_below(3));
        clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), wpi);
        for (int s = 0; s < TAM_W; s++) seen_wpo[b][s] = last_wpo[s];
        check_tile_out_unchanged("parallel shift");
      end
      if (round > 0) begin
        check_unload("EXTEST unload");
        cov_extest_parallel_checked++;
      end
      for (int s = 0; s < TAM_W; s++)
      for (int q = 0; q < lane_len[s]; q++) seg_now[s][q] = stim[beats-1-q][s];
      idle(rnd_below(3));
      clock(WSC_IDLE, 1'b0, mk_wpc(0, 0, 1), TAM_W'(rnd()));
      for (int i = 0; i < OUT_W; i++) begin
        if (!OUT_EXCLUDE[i]) begin
          cell_idx = out_cell_of_bit[i];
          position = cell_idx / TAM_W;
          if (wrp_chip_func[i] !== seg_now[cell_idx%TAM_W][position])
            fail($sformatf(
                 "after WPC update: tile output bit %0d (segment %0d position %0d) is %b, expected %b",
                 i,
                 cell_idx % TAM_W,
                 position,
                 wrp_chip_func[i],
                 seg_now[cell_idx%TAM_W][position]
                 ));
        end
      end
      idle(rnd_below(3));
      clock(WSC_IDLE, 1'b0, mk_wpc(0, 1, 0), TAM_W'(rnd()));
      captured_in = last_chip_func;
      for (int jj = 0; jj < N_IN; jj++) seg_now[jj%TAM_W][jj/TAM_W] = captured_in[cell_bit[jj]];
      for (int s = 0; s < TAM_W; s++)
      for (int q = 0; q < lane_len[s]; q++) seg_prev[s][q] = seg_now[s][q];
    end
  endtask

  task automatic test_intest_parallel();
    int nin;
    int cell_idx;
    logic [TAM_W-1:0] wpi;
    logic [CORE_TOTAL-1:0] core_expected;
    logic [OUT_W-1:0] core_out_at_capture;
    logic expected;
    phase = "intest_parallel";
    beats = 0;
    for (int s = 0; s < TAM_W; s++) begin
      lane_len[s] = f_seg_len(s) + core_len(s);
      if (lane_len[s] > beats) beats = lane_len[s];
    end
    wir_load(OP_INTEST);
    for (int round = 0; round < 4; round++) begin
      for (int b = 0; b < beats; b++) begin
        for (int s = 0; s < TAM_W; s++) begin
          stim[b][s] = rbit();
          wpi[s] = stim[b][s];
        end
        idle(rnd_below(4));
        clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), wpi);
        for (int s = 0; s < TAM_W; s++) seen_wpo[b][s] = last_wpo[s];
      end
      if (round > 0) check_unload("INTEST unload");
      // loaded stimulus: input cells drive the core, core chains hold theirs
      for (int s = 0; s < TAM_W; s++) begin
        nin = f_seg_nin(s);
        for (int q = 0; q < lane_len[s]; q++) begin
          expected = stim[beats-1-q][s];
          if (q < nin) begin
            cell_idx = s + q * TAM_W;
            if (wrp_core_func[cell_bit[cell_idx]] !== expected)
              fail($sformatf(
                   "INTEST load: input cell %0d (segment %0d position %0d) drives %b, expected %b",
                   cell_idx,
                   s,
                   q,
                   wrp_core_func[cell_bit[cell_idx]],
                   expected
                   ));
          end else if (q < nin + core_len(s)) begin
            if (u_core.core_state[core_offset(s)+q-nin] !== expected)
              fail($sformatf(
                   "INTEST load: core chain %0d cell %0d is %b, expected %b",
                   s,
                   q - nin,
                   u_core.core_state[core_offset(
                       s
                   )+q-nin],
                   expected
                   ));
          end
        end
      end
      idle(rnd_below(4));
      clock(WSC_IDLE, 1'b0, mk_wpc(0, 1, 0), TAM_W'(rnd()));
      core_expected = last_core_next;
      core_out_at_capture = last_core_wrp_func;
      if (u_core.core_state !== core_expected)
        fail("INTEST capture: the core did not take exactly one functional clock");
      // after capture: input cells hold, core chains hold the capture, output
      // cells hold the core outputs
      for (int s = 0; s < TAM_W; s++) begin
        nin = f_seg_nin(s);
        for (int q = 0; q < lane_len[s]; q++) begin
          if (q < nin) seg_prev[s][q] = stim[beats-1-q][s];
          else if (q < nin + core_len(s)) seg_prev[s][q] = u_core.core_state[core_offset(s)+q-nin];
          else begin
            cell_idx = s + (q - core_len(s)) * TAM_W;
            seg_prev[s][q] = core_out_at_capture[cell_bit[cell_idx]];
          end
        end
      end
      if (round > 0) cov_intest_capture_checked++;
      // the core holds while no strobe is given
      core_expected = u_core.core_state;
      idle(3);
      if (u_core.core_state !== core_expected)
        fail("INTEST: the core clock ran without a WPC shift or capture");
    end
  endtask

  task automatic test_bypass_parallel();
    logic [TAM_W-1:0] held;
    logic known;
    logic [3:0] opcodes[3];
    wpc_t wpc;
    logic [TAM_W-1:0] wpi;
    opcodes[0] = OP_BYPASS;
    opcodes[1] = 4'h9;
    opcodes[2] = 4'h5;
    for (int n = 0; n < 3; n++) begin
      phase = $sformatf("bypass_%h", opcodes[n]);
      wir_load(opcodes[n]);
      known = 1'b0;
      held  = '0;
      for (int i = 0; i < 80; i++) begin
        case (rnd_below(
            5
        ))
          0, 1: wpc = mk_wpc(1, 0, 0);
          2: wpc = mk_wpc(0, 1, 0);
          3: wpc = mk_wpc(0, 0, 1);
          default: wpc = WPC_NONE;
        endcase
        wpi = TAM_W'(rnd());
        clock(WSC_IDLE, 1'b0, wpc, wpi);
        if (known && last_wpo !== held)
          fail($sformatf("bypass register showed %h before the shift, expected %h", last_wpo, held
               ));
        if (wpc.shift) begin
          held  = wpi;
          known = 1'b1;
        end
        if (known && wrp_wpo !== held)
          fail($sformatf("bypass register is %h, expected %h", wrp_wpo, held));
      end
      cov_bypass_checked++;
    end
  endtask

  // Mode changes while the WIR shifts under traffic: explicit check for
  // NORMAL to EXTEST, the model for every pair of instructions.
  task automatic test_mode_change();
    logic [3:0] ops[N_MODES];
    logic [3:0] extest_op;
    ops[MD_NORMAL] = OP_NORMAL;
    ops[MD_INTEST] = OP_INTEST;
    ops[MD_EXTEST] = OP_EXTEST;
    ops[MD_ISOLATE] = OP_ISOLATE;
    ops[MD_BYPASS] = 4'hA;
    extest_op = OP_EXTEST;
    phase = "mode_change";
    wir_load(OP_NORMAL);
    for (int i = 0; i < 4; i++) begin
      idle(rnd_below(3));
      clock(mk_wsc(1, 1, 0, 0, 1), extest_op[i], WPC_NONE, TAM_W'(rnd()));
      if (wrp_chip_func !== core_wrp_func || wrp_core_func !== tb_chip_func)
        fail("NORMAL not transparent while the WIR shifts");
      idle(1);
      if (wrp_chip_func !== core_wrp_func || wrp_core_func !== tb_chip_func)
        fail("NORMAL not transparent while the WIR shifts");
    end
    clock(mk_wsc(1, 0, 0, 1, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
    for (int i = 0; i < IN_W; i++) begin
      if (!IN_EXCLUDE[i] && wrp_core_func[i] !== IN_SAFE[i])
        fail($sformatf("core input bit %0d not safe right after the UpdateWR edge", i));
      if (IN_EXCLUDE[i] && wrp_core_func[i] !== tb_chip_func[i])
        fail($sformatf("excluded core input bit %0d does not pass through", i));
    end
    if (wrp_core_clk_en !== 1'b0) fail("core clock enable not 0 right after the UpdateWR edge");
    for (int from = 0; from < N_MODES; from ++) begin
      for (int to = 0; to < N_MODES; to++) begin
        phase = $sformatf("mode_change_%s_%s", mode_name(from), mode_name(to));
        wir_load(ops[from]);
        for (int i = 0; i < 4; i++) begin
          for (int r = rnd_below(3); r > 0; r--) random_clock(0);
          clock(mk_wsc(1, 1, 0, 0, 1), ops[to][i], WPC_NONE, TAM_W'(rnd()));
        end
        for (int r = rnd_below(3); r > 0; r--) random_clock(0);
        clock(mk_wsc(1, 0, 0, 1, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
        for (int r = 0; r < 6; r++) random_clock(0);
      end
    end
  endtask

  // WRSTN or rst_n in the middle of serial and parallel shifts.
  task automatic load_update_stages();
    // EXTEST with the update stages away from their safe values
    wir_load(OP_EXTEST);
    for (int i = 0; i < N_CELL; i++) begin
      clock(mk_wsc(0, 1, 0, 0, 1), ~safe_upd[ser_order[N_CELL-1-i]], WPC_NONE, TAM_W'(rnd()));
    end
    clock(mk_wsc(0, 0, 0, 1, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
  endtask

  task automatic after_reset_checks(input string what);
    logic [3:0] readback;
    // WIR shift stage reads NORMAL without a capture
    for (int i = 0; i < 4; i++) begin
      clock(mk_wsc(1, 1, 0, 0, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
      readback[i] = last_wso;
    end
    if (readback !== OP_NORMAL)
      fail($sformatf("%s: WIR shift stage is %h, expected NORMAL", what, readback));
    wir_expect(OP_NORMAL, what);
    // EXTEST again: the update stages must be back at their safe values
    wir_load(OP_EXTEST);
    check_outputs_safe(what);
    for (int i = 0; i < IN_W; i++)
      if (!IN_EXCLUDE[i] && wrp_core_func[i] !== IN_SAFE[i])
        fail($sformatf("%s: core input bit %0d not safe in EXTEST", what, i));
  endtask

  task automatic wrstn_pulse(input wsc_t wsc, input wpc_t wpc);
    wsc.wrstn = 1'b0;
    for (int i = 0; i < WRSTN_CLOCKS; i++) clock(wsc, rbit(), wpc, TAM_W'(rnd()));
    if (m_mode != MD_NORMAL) fail("model not NORMAL after WRSTN");
    if (wrp_chip_func !== core_wrp_func || wrp_core_func !== tb_chip_func)
      fail("not NORMAL right after WRSTN");
  endtask

  task automatic test_resets();
    // WRSTN in a serial WBR shift
    phase = "wrstn_serial_dr";
    load_update_stages();
    for (int i = 0; i < N_CELL / 2 + 1; i++)
      clock(mk_wsc(0, 1, 0, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
    wrstn_pulse(mk_wsc(0, 1, 0, 0, 0), WPC_NONE);
    cov_wrstn_mid_serial++;
    after_reset_checks("WRSTN in a serial DR shift");
    // WRSTN in a serial WIR shift (shift strobe held)
    phase = "wrstn_serial_wir";
    load_update_stages();
    clock(mk_wsc(1, 1, 0, 0, 1), 1'b1, WPC_NONE, TAM_W'(rnd()));
    clock(mk_wsc(1, 1, 0, 0, 1), 1'b1, WPC_NONE, TAM_W'(rnd()));
    wrstn_pulse(mk_wsc(1, 1, 0, 0, 0), WPC_NONE);
    cov_wrstn_mid_serial++;
    after_reset_checks("WRSTN in a serial WIR shift");
    // WRSTN between the strobes of a parallel EXTEST shift, then together
    // with a WPC update (the reset wins)
    phase = "wrstn_parallel_extest";
    load_update_stages();
    for (int i = 0; i < 3; i++) begin
      clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), TAM_W'(rnd()));
      idle(1);
    end
    wrstn_pulse(WSC_IDLE, WPC_NONE);
    cov_wrstn_mid_parallel++;
    after_reset_checks("WRSTN in a parallel EXTEST shift");
    phase = "wrstn_with_wpc_update";
    load_update_stages();
    clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), TAM_W'(rnd()));
    wrstn_pulse(WSC_IDLE, mk_wpc(0, 0, 1));
    after_reset_checks("WRSTN with a WPC update");
    // WRSTN in a parallel INTEST shift, strobe in the same clock
    phase = "wrstn_parallel_intest";
    load_update_stages();
    wir_load(OP_INTEST);
    for (int i = 0; i < 3; i++) begin
      clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), TAM_W'(rnd()));
      idle(1);
    end
    wrstn_pulse(WSC_IDLE, mk_wpc(1, 0, 0));
    cov_wrstn_mid_parallel++;
    after_reset_checks("WRSTN in a parallel INTEST shift");
    // rst_n in a serial WBR shift, asserted while the shift strobe is high
    phase = "rst_serial_dr";
    load_update_stages();
    for (int i = 0; i < N_CELL / 2 + 1; i++)
      clock(mk_wsc(0, 1, 0, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
    tb_wsc = mk_wsc(0, 1, 0, 0, 1);
    pin_reset(2);
    cov_rst_mid_serial++;
    after_reset_checks("rst_n in a serial DR shift");
    phase = "rst_serial_wir";
    load_update_stages();
    clock(mk_wsc(1, 1, 0, 0, 1), 1'b1, WPC_NONE, TAM_W'(rnd()));
    tb_wsc = mk_wsc(1, 1, 0, 0, 1);
    pin_reset(3);
    cov_rst_mid_serial++;
    after_reset_checks("rst_n in a serial WIR shift");
    // rst_n in a parallel shift, asserted while the WPC shift strobe is high
    phase = "rst_parallel_extest";
    load_update_stages();
    clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), TAM_W'(rnd()));
    tb_wpc = mk_wpc(1, 0, 0);
    pin_reset(2);
    cov_rst_mid_parallel++;
    after_reset_checks("rst_n in a parallel EXTEST shift");
    phase = "rst_parallel_intest";
    load_update_stages();
    wir_load(OP_INTEST);
    clock(WSC_IDLE, 1'b0, mk_wpc(1, 0, 0), TAM_W'(rnd()));
    idle(1);
    tb_wpc = mk_wpc(1, 0, 0);
    pin_reset(1);
    cov_rst_mid_parallel++;
    after_reset_checks("rst_n in a parallel INTEST shift");
  endtask

  // Bad input: several WSC strobes in one clock; WPC strobes where ignored.
  task automatic test_bad_input();
    wsc_t wsc;
    wpc_t wpc;
    int mode;
    logic [N_CELL-1:0] cells_before;
    logic [N_CELL-1:0] cells_known;
    logic [OUT_W-1:0] out_before;
    logic [3:0] ops[2];
    phase = "wsc_multi_strobe";
    for (int i = 0; i < 1500; i++) begin
      mode = m_mode;
      wsc = wsc_t'(5'(rnd()));
      wsc.wrstn = (rnd_below(12) != 0);
      case (rnd_below(
          6
      ))
        0: wpc = mk_wpc(1, 0, 0);
        1: wpc = mk_wpc(0, 1, 0);
        2: wpc = mk_wpc(0, 0, 1);
        default: wpc = WPC_NONE;
      endcase
      if ((mode == MD_EXTEST && !wsc.select_wir && (wsc.shift_wr || wsc.capture_wr ||
                                                    wsc.update_wr)) || !wsc.wrstn)
        wpc = WPC_NONE;
      clock(wsc, rbit(), wpc, TAM_W'(rnd()));
    end
    // WPC strobes in NORMAL and ISOLATE leave the WBR and the bypass alone
    ops[0] = OP_NORMAL;
    ops[1] = OP_ISOLATE;
    for (int n = 0; n < 2; n++) begin
      phase = $sformatf("wpc_ignored_%s", mode_name(mode_of(ops[n])));
      load_update_stages();
      clock(mk_wsc(0, 0, 1, 0, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
      out_before   = wrp_chip_func;
      cells_before = m_cell;
      cells_known  = m_cell_k;
      if (m_cell_k != '1) fail("testbench: WBR contents not all known before the ignored strobes");
      wir_load(ops[n]);
      for (int i = 0; i < 60; i++) begin
        case (rnd_below(
            3
        ))
          0: wpc = mk_wpc(1, 0, 0);
          1: wpc = mk_wpc(0, 1, 0);
          default: wpc = mk_wpc(0, 0, 1);
        endcase
        clock(WSC_IDLE, 1'b0, wpc, TAM_W'(rnd()));
        if (wrp_wpo !== '0) fail("WPO not 0 in NORMAL or ISOLATE");
      end
      wir_load(OP_EXTEST);
      for (int i = 0; i < OUT_W; i++)
      if (!OUT_EXCLUDE[i] && wrp_chip_func[i] !== out_before[i])
        fail($sformatf("update stage of tile output bit %0d changed by an ignored WPC strobe", i));
      for (int i = 0; i < N_CELL; i++) begin
        clock(mk_wsc(0, 1, 0, 0, 1), 1'b0, WPC_NONE, TAM_W'(rnd()));
        if (cells_known[ser_order[N_CELL-1-i]] && last_wso !== cells_before[ser_order[N_CELL-1-i]])
          fail($sformatf("WBR cell %0d changed by an ignored WPC strobe", ser_order[N_CELL-1-i]));
      end
    end
  endtask

  task automatic test_long_random();
    int   choice;
    wsc_t wsc;
    wpc_t wpc;
    int   mode;
    phase = "long_random";
    for (int i = 0; i < LONG_CLOCKS; i++) begin
      mode   = m_mode;
      choice = rnd_below(1000);
      if (choice < 3) begin
        tb_wpc = (rnd_below(2) != 0) ? mk_wpc(1, 0, 0) : WPC_NONE;
        tb_wsc = wsc_t'(5'(rnd()));
        pin_reset(1 + rnd_below(2));
      end else if (choice < 10) begin
        wsc = wsc_t'(5'(rnd()));
        wsc.wrstn = 1'b0;
        wpc = (rnd_below(2) != 0) ? mk_wpc(1, 0, 0) : WPC_NONE;
        clock(wsc, rbit(), wpc, TAM_W'(rnd()));
      end else if (choice < 80) begin
        wsc = wsc_t'(5'(rnd()));
        wsc.wrstn = 1'b1;
        wpc = WPC_NONE;
        if (!(mode == MD_EXTEST && !wsc.select_wir)) wpc = wpc_t'(3'b001 << rnd_below(3));
        clock(wsc, rbit(), wpc, TAM_W'(rnd()));
      end else begin
        random_clock(2);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Glitch-free mode change: every ordered pair of instructions, with every
  // kind of strobe, a second UpdateWR, WRSTN, CaptureWR and rst_n in the
  // intermediate clock
  // ---------------------------------------------------------------------------
  localparam int N_PAIR_OPS = 6;
  localparam int N_VARIANTS = 6;
  // NORMAL, INTEST, EXTEST, ISOLATE, BYPASS and an undefined opcode
  function automatic logic [3:0] pair_op(input int index);
    case (index)
      0: return OP_NORMAL;
      1: return OP_INTEST;
      2: return OP_EXTEST;
      3: return OP_ISOLATE;
      4: return OP_BYPASS;
      default: return 4'h9;
    endcase
  endfunction
  int unsigned cov_pair[N_PAIR_OPS][N_PAIR_OPS][N_VARIANTS];
  int unsigned cov_pair_rand;
  logic [N_CELL-1:0] safe_cell;  // safe value of each cell's port

  // EXTEST over WPI: every input cell and every update stage away from its
  // port's safe value, so each source of a functional mux differs from safe.
  task automatic prepare_cells();
    logic [TAM_W-1:0] wpi;
    int position;
    wir_load(OP_EXTEST);
    for (int b = 0; b < MAX_SEG; b++) begin
      for (int s = 0; s < TAM_W; s++) begin
        position = MAX_SEG - 1 - b;
        if (position < seg_len[s]) wpi[s] = ~safe_cell[seg_cell[s][position]];
        else wpi[s] = rbit();
      end
      clock(WSC_IDLE, rbit(), mk_wpc(1, 0, 0), wpi);
    end
    clock(WSC_IDLE, rbit(), mk_wpc(0, 0, 1), TAM_W'(rnd()));
    if (!cells_prepared()) fail("testbench: WBR cells not prepared");
  endtask

  function automatic logic cells_prepared();
    logic prepared;
    prepared = 1'b1;
    for (int c = 0; c < N_CELL; c++) begin
      if (c < N_IN && (!m_cell_k[c] || m_cell[c] == safe_cell[c])) prepared = 1'b0;
      if (c >= N_IN && (!m_upd_k[c] || m_upd[c] == safe_cell[c])) prepared = 1'b0;
    end
    return prepared;
  endfunction

  // From the functional select-change table: the muxes that change in two edges.
  function automatic logic out_two_edge(input int from, input int to);
    return (from == MD_EXTEST && (to == MD_INTEST || to == MD_ISOLATE)) ||
        (to == MD_EXTEST && (from == MD_INTEST || from == MD_ISOLATE));
  endfunction

  function automatic logic in_two_edge(input int from, input int to);
    return (from == MD_INTEST && (to == MD_EXTEST || to == MD_ISOLATE)) ||
        (to == MD_INTEST && (from == MD_EXTEST || from == MD_ISOLATE));
  endfunction

  // Sources of the instruction table with prepared cells (update stages and
  // input cells hold the complement of the safe values).
  task automatic check_sources(input int mode, input string what);
    logic expected;
    for (int i = 0; i < OUT_W; i++) begin
      if (OUT_EXCLUDE[i] || mode == MD_NORMAL || mode == MD_BYPASS) expected = core_wrp_func[i];
      else if (mode == MD_EXTEST) expected = ~OUT_SAFE[i];
      else expected = OUT_SAFE[i];
      if (wrp_chip_func[i] !== expected)
        fail($sformatf(
             "%s: tile output bit %0d is %b, expected %b (%s source)",
             what,
             i,
             wrp_chip_func[i],
             expected,
             mode_name(
                 mode
             )
             ));
    end
    for (int i = 0; i < IN_W; i++) begin
      if (IN_EXCLUDE[i] || mode == MD_NORMAL || mode == MD_BYPASS) expected = tb_chip_func[i];
      else if (mode == MD_INTEST) expected = ~IN_SAFE[i];
      else expected = IN_SAFE[i];
      if (wrp_core_func[i] !== expected)
        fail($sformatf(
             "%s: core input bit %0d is %b, expected %b (%s source)",
             what,
             i,
             wrp_core_func[i],
             expected,
             mode_name(
                 mode
             )
             ));
    end
  endtask

  // The intermediate clock of a two-edge change. In every two-edge change of
  // the table the mux that changes in one edge or not at all keeps the safe
  // value, so every cell-backed output is at its safe value; core clock and
  // scan enable are 0 and WPO is 0.
  task automatic check_intermediate(input string what);
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i] && wrp_chip_func[i] !== OUT_SAFE[i])
        fail($sformatf("%s: tile output bit %0d not safe in the intermediate clock", what, i));
      if (OUT_EXCLUDE[i] && wrp_chip_func[i] !== core_wrp_func[i])
        fail($sformatf("%s: excluded tile output bit %0d does not pass through", what, i));
    end
    for (int i = 0; i < IN_W; i++) begin
      if (!IN_EXCLUDE[i] && wrp_core_func[i] !== IN_SAFE[i])
        fail($sformatf("%s: core input bit %0d not safe in the intermediate clock", what, i));
      if (IN_EXCLUDE[i] && wrp_core_func[i] !== tb_chip_func[i])
        fail($sformatf("%s: excluded core input bit %0d does not pass through", what, i));
    end
    if (wrp_core_clk_en !== 1'b0 || wrp_core_scan_en !== 1'b0)
      fail($sformatf("%s: core clock or scan enable not 0 in the intermediate clock", what));
    if (wrp_wpo !== '0) fail($sformatf("%s: WPO not 0 in the intermediate clock", what));
  endtask

  task automatic check_normal(input string what);
    if (m_mode != MD_NORMAL) fail($sformatf("%s: model not NORMAL", what));
    if (wrp_chip_func !== core_wrp_func || wrp_core_func !== tb_chip_func)
      fail($sformatf("%s: not NORMAL", what));
  endtask

  // variant 0: plain change, random WPC and data-register WSC strobes in the
  //            intermediate clock (ignored) or in the first clock of B (acting)
  // variant 1: a second UpdateWR (same opcode) in the intermediate clock
  // variant 2: WRSTN low in the intermediate clock, with any other strobe
  // variant 3: CaptureWR in the UpdateWR clock (wins, reads A), in the
  //            intermediate clock (reads B) and after the change (B)
  // variant 4: a WIR shift in the intermediate clock, the next change right after
  // variant 5: rst_n asserted in the intermediate clock
  task automatic pair_run(input logic [3:0] from_op, input logic [3:0] to_op, input int variant);
    int from;
    int to;
    logic two_edge;
    logic [3:0] readback;
    logic [3:0] next_op;
    string what;
    wsc_t wsc;
    from = mode_of(from_op);
    to = mode_of(to_op);
    two_edge = out_two_edge(from, to) || in_two_edge(from, to);
    what = $sformatf("%h to %h, variant %0d", from_op, to_op, variant);
    if (!cells_prepared()) prepare_cells();
    wir_load(from_op);
    // WBY takes a new bit: WSO shows it in the intermediate clock
    if (from != MD_EXTEST) clock(mk_wsc(0, 1, 0, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
    wir_shift_in(to_op);
    case (variant)
      0: begin
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
        if (two_edge) check_intermediate(what);
        else check_sources(to, {what, ", after the UpdateWR edge"});
        if ((m_mode == MD_TRANSIT) != two_edge)
          fail($sformatf("testbench: model and select table disagree on %s", what));
        wsc = mk_wsc(0, rbit(), rbit(), rbit(), 1);
        clock(wsc, rbit(), wpc_t'(3'(rnd())), TAM_W'(rnd()));
        if (two_edge) check_sources(to, {what, ", after the second edge"});
      end
      1: begin
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), (rnd_below(4) == 0) ? wpc_t'(3'(rnd())) : WPC_NONE,
              TAM_W'(rnd()));
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), wpc_t'(3'(rnd())), TAM_W'(rnd()));
        if (m_mode != to) fail($sformatf("%s: model not settled after a second UpdateWR", what));
      end
      2: begin
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), (rnd_below(4) == 0) ? wpc_t'(3'(rnd())) : WPC_NONE,
              TAM_W'(rnd()));
        wsc = wsc_t'(5'(rnd()));
        wsc.wrstn = 1'b0;
        clock(wsc, rbit(), wpc_t'(3'(rnd())), TAM_W'(rnd()));
        idle(1);
        check_normal({what, ", two edges after WRSTN"});
      end
      3: begin
        clock(mk_wsc(1, 0, 1, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
        for (int i = 0; i < 4; i++) begin
          clock(mk_wsc(1, 1, 0, 0, 1), to_op[i], WPC_NONE, TAM_W'(rnd()));
          readback[i] = last_wso;
        end
        if (readback !== from_op)
          fail($sformatf(
               "%s: CaptureWR in the UpdateWR clock reads %h, expected %h", what, readback, from_op
               ));
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
        clock(mk_wsc(1, 0, 1, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
        for (int i = 0; i < 4; i++) begin
          clock(mk_wsc(1, 1, 0, 0, 1), to_op[i], WPC_NONE, TAM_W'(rnd()));
          readback[i] = last_wso;
        end
        if (readback !== to_op)
          fail(
              $sformatf(
              "%s: CaptureWR in the intermediate clock reads %h, expected %h", what, readback, to_op
              ));
        wir_expect(to_op, {what, ", after the change"});
      end
      4: begin
        next_op = pair_op(rnd_below(N_PAIR_OPS));
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), wpc_t'(3'(rnd())), TAM_W'(rnd()));
        // ShiftWR beats an UpdateWR in the same clock
        for (int i = 0; i < 4; i++)
        clock(mk_wsc(1, 1, 0, rbit(), 1), next_op[i], WPC_NONE, TAM_W'(rnd()));
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
      end
      default: begin
        clock(mk_wsc(1, 0, 0, 1, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
        tb_wpc = wpc_t'(3'(rnd()));
        tb_wsc = wsc_t'(5'(rnd()));
        pin_reset(1);
        check_normal({what, ", after rst_n"});
      end
    endcase
    idle(3);
  endtask

  task automatic test_mode_pairs();
    logic [3:0] undefined_op;
    logic [3:0] instr_op;
    for (int from = 0; from < N_PAIR_OPS; from ++) begin
      for (int to = 0; to < N_PAIR_OPS; to++) begin
        for (int v = 0; v < N_VARIANTS; v++) begin
          phase = $sformatf("pair_%h_%h_v%0d", pair_op(from), pair_op(to), v);
          pair_run(pair_op(from), pair_op(to), v);
          cov_pair[from][to][v]++;
        end
      end
    end
    // a few random undefined opcodes (companion and spare codes) to and from
    // each instruction
    for (int n = 0; n < 3; n++) begin
      undefined_op = 4'(4 + rnd_below(11));
      for (int k = 0; k < 5; k++) begin
        instr_op = pair_op(k);
        phase = $sformatf("pair_rand_%h_%h", instr_op, undefined_op);
        pair_run(instr_op, undefined_op, rnd_below(N_VARIANTS));
        phase = $sformatf("pair_rand_%h_%h", undefined_op, instr_op);
        pair_run(undefined_op, instr_op, rnd_below(N_VARIANTS));
        cov_pair_rand += 2;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Strobe priority: every WPC vector with every data-register WSC vector in
  // each instruction, and every WPC vector with WRSTN low
  // ---------------------------------------------------------------------------
  // Shift the registers the instruction opens to WPI/WPO out, so the lockstep
  // model sees every cell (WSO shows WBY outside EXTEST).
  task automatic observe_registers(input int mode);
    int length;
    length = 1;
    if (mode == MD_EXTEST) length = MAX_SEG;
    if (mode == MD_INTEST) begin
      for (int s = 0; s < TAM_W; s++)
      if (seg_len[s] + core_len(s) > length) length = seg_len[s] + core_len(s);
    end
    for (int i = 0; i < length; i++) begin
      clock(WSC_IDLE, rbit(), (mode == MD_EXTEST || mode == MD_INTEST) ? mk_wpc(1, 0, 0) : WPC_NONE,
            TAM_W'(rnd()));
    end
  endtask

  task automatic test_strobe_priority();
    logic [3:0] ops[N_MODES];
    int order[64];
    int pick;
    int swap;
    int mode;
    wsc_t wsc;
    logic [5:0] combo;
    // INTEST first and EXTEST last: an update stage changed where it must not
    // shows on the tile outputs once EXTEST is loaded
    ops[0] = OP_INTEST;
    ops[1] = OP_BYPASS;
    ops[2] = OP_NORMAL;
    ops[3] = OP_ISOLATE;
    ops[4] = OP_EXTEST;
    for (int n = 0; n < N_MODES; n++) begin
      mode  = mode_of(ops[n]);
      phase = $sformatf("strobes_%s", mode_name(mode));
      wir_load(ops[n]);
      if (mode != MD_EXTEST) clock(mk_wsc(0, 1, 0, 0, 1), rbit(), WPC_NONE, TAM_W'(rnd()));
      observe_registers(mode);
      for (int i = 0; i < 64; i++) order[i] = i;
      for (int i = 63; i > 0; i--) begin
        pick = rnd_below(i + 1);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
      for (int i = 0; i < 64; i++) begin
        // combo[5:3]: WPC shift, capture, update; combo[2:0]: CaptureWR,
        // ShiftWR, UpdateWR with select_wir low
        combo = 6'(order[i]);
        clock(mk_wsc(0, combo[1], combo[2], combo[0], 1), rbit(), wpc_t'(combo[5:3]),
              TAM_W'(rnd()));
        observe_registers(mode);
      end
      phase = $sformatf("strobes_wrstn_%s", mode_name(mode));
      for (int w = 0; w < 8; w++) begin
        wsc = wsc_t'(5'(rnd()));
        wsc.wrstn = 1'b0;
        clock(wsc, rbit(), wpc_t'(3'(w)), TAM_W'(rnd()));
        wir_load(ops[n]);
        observe_registers(mode);
      end
    end
  endtask

  // Any WSC vector with any WPC vector: random mode changes, strobes in
  // intermediate clocks, WRSTN one clock in ten.
  task automatic test_strobe_random();
    wsc_t wsc;
    phase = "strobe_random";
    for (int i = 0; i < 1200; i++) begin
      wsc = wsc_t'(5'(rnd()));
      wsc.wrstn = (rnd_below(10) != 0);
      clock(wsc, rbit(), wpc_t'(3'(rnd())), TAM_W'(rnd()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Parallel bypass register across resets and instruction changes, from the
  // specification's bypass register table: only a WPC shift in a clock with
  // BYPASS in force writes it, rst_n clears it, WRSTN and other instructions
  // leave it alone. The phase tracks the register itself and checks WPO after
  // every edge (the register in BYPASS, 0 in NORMAL, ISOLATE and an
  // intermediate clock), beside the lockstep model's check at every falling
  // edge.
  // ---------------------------------------------------------------------------
  logic [TAM_W-1:0] hold_expected;
  int unsigned cov_hold_wrstn[2];  // register kept through WRSTN low one clock, two clocks
  int unsigned cov_hold_wrstn_shift;  // WPC shift in a WRSTN clock of BYPASS
  int unsigned cov_hold_rst;  // register read 0 in BYPASS after rst_n in operation
  int unsigned cov_hold_trip[N_MODES];  // kept through BYPASS -> instruction -> BYPASS

  task automatic hold_check(input string what);
    if (m_mode == MD_BYPASS && wrp_wpo !== hold_expected)
      fail($sformatf("%s: WPO %h in BYPASS, bypass register %h", what, wrp_wpo, hold_expected));
    if ((m_mode == MD_NORMAL || m_mode == MD_ISOLATE || m_mode == MD_TRANSIT) && wrp_wpo !== '0)
      fail($sformatf("%s: WPO %h in %s, expected 0", what, wrp_wpo, mode_name(m_mode)));
    if (m_bypass_k != '1 || m_bypass != hold_expected)
      fail($sformatf(
           "testbench: lockstep model's bypass register %h, table %h", m_bypass, hold_expected));
  endtask

  // One clock; a WPC shift writes the register only under BYPASS in force in
  // that clock (also with WRSTN low or UpdateWR in the same clock).
  task automatic hold_clock_wsi(input wsc_t wsc, input logic wsi, input wpc_t wpc,
                                input logic [TAM_W-1:0] wpi, input string what);
    int mode;
    mode = m_mode;
    clock(wsc, wsi, wpc, wpi);
    if (mode == MD_BYPASS && wpc.shift) hold_expected = wpi;
    hold_check(what);
  endtask

  task automatic hold_clock(input wsc_t wsc, input wpc_t wpc, input logic [TAM_W-1:0] wpi,
                            input string what);
    hold_clock_wsi(wsc, rbit(), wpc, wpi, what);
  endtask

  // A value the checks tell from the cleared register and from the last one.
  function automatic logic [TAM_W-1:0] hold_value(input logic [TAM_W-1:0] avoid);
    logic [TAM_W-1:0] value;
    value = TAM_W'(rnd());
    while (value == '0 || (TAM_W > 1 && value == avoid)) value = TAM_W'(rnd());
    return value;
  endfunction

  // Clocks in which the register must hold: no WPC shift in BYPASS, any WPC
  // strobe elsewhere, WPI the complement of the register.
  task automatic hold_wait(input int clocks, input string what);
    wpc_t wpc;
    for (int i = 0; i < clocks; i++) begin
      wpc = wpc_t'(3'(rnd()));
      if (m_mode == MD_BYPASS) wpc.shift = 1'b0;
      hold_clock(WSC_IDLE, wpc, ~hold_expected, what);
    end
  endtask

  // Random WPC and data-register WSC strobes with random WPI.
  task automatic hold_traffic(input int clocks, input string what);
    for (int i = 0; i < clocks; i++)
      hold_clock(mk_wsc(0, rbit(), rbit(), rbit(), 1), wpc_t'(3'(rnd())), TAM_W'(rnd()), what);
  endtask

  // Shift and update an opcode with the given WPC strobes in the UpdateWR
  // clock; any strobes in an intermediate clock that follows.
  task automatic hold_load(input logic [3:0] opcode, input wpc_t wpc_at_update,
                           input logic [TAM_W-1:0] wpi_at_update, input string what);
    wpc_t wpc;
    for (int i = 0; i < 4; i++) begin
      wpc = wpc_t'(3'(rnd()));
      wpc.shift = 1'b0;
      hold_clock_wsi(mk_wsc(1, 1, 0, 0, 1), opcode[i], wpc, ~hold_expected, what);
    end
    hold_clock(mk_wsc(1, 0, 0, 1, 1), wpc_at_update, wpi_at_update, what);
    if (m_mode == MD_TRANSIT) hold_clock(WSC_IDLE, wpc_t'(3'(rnd())), TAM_W'(rnd()), what);
  endtask

  // A WPC shift of a new value in BYPASS, with any capture and update.
  task automatic hold_fill(input string what);
    hold_clock(WSC_IDLE, mk_wpc(1, rbit(), rbit()), hold_value(hold_expected), what);
  endtask

  task automatic hold_wrstn(input int clocks, input logic with_shift, input string what);
    wsc_t wsc;
    wpc_t wpc;
    logic [TAM_W-1:0] wpi;
    for (int i = 0; i < clocks; i++) begin
      wsc = wsc_t'(5'(rnd()));
      wsc.wrstn = 1'b0;
      wpc = wpc_t'(3'(rnd()));
      wpc.shift = with_shift;
      // a shift acts in the first clock (BYPASS) and not in the second
      // (NORMAL); with one lane the only new value is the complement
      wpi = hold_value(hold_expected);
      if (!with_shift || wpi == hold_expected) wpi = ~hold_expected;
      hold_clock(wsc, wpc, wpi, what);
    end
    if (m_mode != MD_NORMAL) fail($sformatf("%s: model not NORMAL after WRSTN", what));
  endtask

  task automatic test_bypass_hold();
    logic [3:0] bypass_op;
    logic [3:0] others[6];
    logic [TAM_W-1:0] value_before;
    string what;
    bypass_op = 4'(4 + rnd_below(11));
    others[0] = OP_NORMAL;
    others[1] = OP_INTEST;
    others[2] = OP_EXTEST;
    others[3] = OP_ISOLATE;
    others[4] = bypass_op;
    others[5] = OP_BYPASS;
    // rst_n in operation, in BYPASS and in INTEST, with WPC strobes at its
    // assertion: 0 in BYPASS before the first shift
    phase = "bypass_hold_rst";
    what = "rst_n";
    pin_reset(1);
    hold_expected = '0;
    hold_check(what);
    hold_load(OP_BYPASS, mk_wpc(1, 0, 0), ~hold_expected, what);
    hold_wait(2, what);
    for (int round = 0; round < 2; round++) begin
      what = "rst_n in BYPASS";
      hold_fill(what);
      hold_wait(2, what);
      if (round == 1) begin
        // rst_n while another instruction is in force
        what = "rst_n in INTEST after BYPASS";
        hold_load(OP_INTEST, WPC_NONE, ~hold_expected, what);
        hold_traffic(6, what);
      end
      tb_wpc = mk_wpc(1, rbit(), rbit());
      tb_wpi = hold_value(hold_expected);
      pin_reset(1 + round);
      hold_expected = '0;
      hold_check(what);
      hold_load(bypass_op, WPC_NONE, ~hold_expected, what);
      hold_wait(4, what);
      cov_hold_rst++;
    end
    // WRSTN low one clock and two, with and without a WPC shift in its
    // clocks, NORMAL and its strobes in between, then BYPASS again with a WPC
    // shift in the UpdateWR clock (acting under NORMAL: none)
    for (int clocks = 1; clocks <= 2; clocks++) begin
      for (int with_shift = 0; with_shift < 2; with_shift++) begin
        phase = $sformatf("bypass_hold_wrstn_%0d_%0d", clocks, with_shift);
        what  = $sformatf("WRSTN low %0d clock(s), WPC shift %0d", clocks, with_shift);
        hold_fill(what);
        hold_wait(rnd_below(3), what);
        value_before = hold_expected;
        hold_wrstn(clocks, 1'(with_shift), what);
        if (with_shift != 0) begin
          if (hold_expected == value_before) fail("testbench: no new value from the WRSTN clock");
          cov_hold_wrstn_shift++;
        end
        hold_wait(2 + rnd_below(3), what);
        hold_load(rbit() ? OP_BYPASS : bypass_op, mk_wpc(1, rbit(), rbit()), ~hold_expected, what);
        hold_wait(4, what);
        cov_hold_wrstn[clocks-1]++;
      end
    end
    // BYPASS -> another instruction -> BYPASS: a WPC shift in the UpdateWR
    // clock that leaves BYPASS acts under BYPASS, strobes in the other
    // instruction and in the UpdateWR clock back do not reach the register
    // (0xF and an undefined opcode stay BYPASS, so there its shifts do). The
    // second pass adds WRSTN in the other instruction, the third an INTEST ->
    // EXTEST change (an intermediate clock) on the way.
    for (int pass = 0; pass < 3; pass++) begin
      for (int n = 0; n < 6; n++) begin
        phase = $sformatf("bypass_hold_trip_%h_%0d", others[n], pass);
        what  = $sformatf("BYPASS -> %h -> BYPASS, pass %0d", others[n], pass);
        if (m_mode != MD_BYPASS) hold_load(OP_BYPASS, WPC_NONE, ~hold_expected, what);
        hold_fill(what);
        hold_load(others[n], mk_wpc(1, rbit(), rbit()), hold_value(hold_expected), what);
        hold_traffic(8 + rnd_below(8), what);
        if (pass == 1) hold_wrstn(1 + rnd_below(2), rbit(), what);
        if (pass == 2 && others[n] == OP_INTEST) begin
          hold_load(OP_EXTEST, wpc_t'(3'(rnd())), TAM_W'(rnd()), what);
          hold_traffic(6, what);
        end
        hold_load(bypass_op, mk_wpc(1, rbit(), rbit()), ~hold_expected, what);
        hold_wait(4, what);
        cov_hold_trip[mode_of(others[n])]++;
      end
    end
    phase = "bypass_hold_end";
    idle(3);
  endtask

  // The specification's worked example: 2 input and 3 output cells, TAM_W 4.
  task automatic check_worked_example();
    if (TAM_W == 4 && N_IN == 2 && N_OUT == 3) begin
      // segment 0: in0, out2; 1: in1; 2: out0; 3: out1 (cells 0, 4 / 1 / 2 / 3)
      if (seg_len[0] != 2 || seg_cell[0][0] != 0 || seg_cell[0][1] != 4 || seg_len[1] != 1 ||
          seg_cell[1][0] != 1 || seg_len[2] != 1 || seg_cell[2][0] != 2 || seg_len[3] != 1 ||
          seg_cell[3][0] != 3)
        fail("placement differs from the specification's worked example");
      cov_example_checked++;
    end
  endtask

  task automatic check_covers();
    for (int m = 0; m < N_MODES; m++) begin
      for (int w = 0; w < 3; w++)
      if (cov_wpc[m][w] == 0)
        fail($sformatf("cover: WPC strobe %0d never seen in %s", w, mode_name(m)));
      for (int t = 0; t < N_MODES; t++)
      if (cov_mode_change[m][t] == 0)
        fail($sformatf("cover: no change from %s to %s", mode_name(m), mode_name(t)));
    end
    for (int op = 0; op < 16; op++)
      if (cov_op_loaded[op] == 0) fail($sformatf("cover: opcode %h never loaded", op));
    if (cov_wsc_multi == 0) fail("cover: no clock with several WSC strobes");
    if (cov_wrstn_strobe == 0) fail("cover: no WRSTN with another WSC strobe");
    if (cov_wrstn_mid_serial == 0 || cov_wrstn_mid_parallel == 0)
      fail("cover: WRSTN mid-shift not run");
    if (cov_rst_mid_serial == 0 || cov_rst_mid_parallel == 0)
      fail("cover: rst_n mid-shift not run");
    if (cov_wpc_ignored == 0) fail("cover: no ignored WPC strobe");
    if (cov_intest_capture_checked == 0) fail("cover: no INTEST capture checked");
    if (cov_extest_serial_checked == 0) fail("cover: no EXTEST serial check");
    if (cov_extest_parallel_checked == 0) fail("cover: no EXTEST parallel check");
    if (cov_bypass_checked == 0) fail("cover: no bypass register check");
    if (cov_hold_wrstn[0] == 0 || cov_hold_wrstn[1] == 0 || cov_hold_wrstn_shift == 0 ||
        cov_hold_rst == 0)
      fail("cover: bypass register across WRSTN or rst_n not checked");
    for (int m = 0; m < N_MODES; m++)
      if (cov_hold_trip[m] == 0)
        fail($sformatf("cover: bypass register through %s not checked", mode_name(m)));
    for (int from = 0; from < N_PAIR_OPS; from ++)
      for (int to = 0; to < N_PAIR_OPS; to++)
        for (int v = 0; v < N_VARIANTS; v++)
          if (cov_pair[from][to][v] == 0)
            fail($sformatf(
                 "cover: change %h to %h, variant %0d not run", pair_op(from), pair_op(to), v));
    if (cov_pair_rand == 0) fail("cover: no change to or from a random undefined opcode");
    for (int m = 0; m < N_MODES; m++) begin
      for (int w = 0; w < 8; w++) begin
        for (int d = 0; d < 8; d++)
        if (cov_strobe[m][w][d] == 0)
          fail($sformatf("cover: WPC %b with WSC %b never seen in %s", 3'(w), 3'(d), mode_name(m)));
        if (cov_strobe_wrstn[m][w] == 0)
          fail($sformatf("cover: WPC %b with WRSTN never seen in %s", 3'(w), mode_name(m)));
      end
    end
    if (cov_transit_clock == 0 || cov_transit_strobe == 0 || cov_transit_update == 0 ||
        cov_transit_wrstn == 0 || cov_transit_capture == 0 || cov_transit_rst == 0)
      fail("cover: an intermediate-clock event was never seen");
    $display(
        "COVER: wsc_multi=%0d wrstn_strobe=%0d wpc_ignored=%0d intest_captures=%0d example=%0d",
        cov_wsc_multi, cov_wrstn_strobe, cov_wpc_ignored, cov_intest_capture_checked,
        cov_example_checked);
    $display(
        "COVER: transit clocks=%0d strobes=%0d second_update=%0d wrstn=%0d capture=%0d rst=%0d pairs_rand=%0d",
        cov_transit_clock, cov_transit_strobe, cov_transit_update, cov_transit_wrstn,
        cov_transit_capture, cov_transit_rst, cov_pair_rand);
    $display(
        "COVER: bypass register kept through WRSTN 1 clock=%0d 2 clocks=%0d, WPC shift in WRSTN=%0d, cleared by rst_n=%0d, kept through NORMAL=%0d INTEST=%0d EXTEST=%0d ISOLATE=%0d BYPASS=%0d",
        cov_hold_wrstn[0], cov_hold_wrstn[1], cov_hold_wrstn_shift, cov_hold_rst,
        cov_hold_trip[MD_NORMAL], cov_hold_trip[MD_INTEST], cov_hold_trip[MD_EXTEST],
        cov_hold_trip[MD_ISOLATE], cov_hold_trip[MD_BYPASS]);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 32'h1234_5677);
    if (rng_state == 0) rng_state = 32'h1;
    err_count = 0;
    cycle_count = 0;
    phase = "reset";
    traffic_en = 1'b1;
    build_maps();
    for (int i = 0; i < N_CELL; i++) safe_upd[i] = (i >= N_IN) ? OUT_SAFE[cell_bit[i]] : 1'b0;
    for (int i = 0; i < N_CELL; i++)
    safe_cell[i] = (i >= N_IN) ? OUT_SAFE[cell_bit[i]] : IN_SAFE[cell_bit[i]];
    rst_n = 1'b0;
    tb_core_rst_n = 1'b0;
    tb_wsc = WSC_IDLE;
    tb_wsi = 1'b0;
    tb_wpc = WPC_NONE;
    tb_wpi = '0;
    tb_chip_func = '0;
    tb_core_noise = '0;
    model_reset();
    #1;
    tb_core_rst_n = 1'b1;
    @(posedge clk);
    #1;
    pin_reset(3);
    check_worked_example();
    test_wir_opcodes();
    test_instruction_traffic();
    test_extest_serial();
    test_extest_parallel();
    test_intest_parallel();
    test_bypass_parallel();
    test_mode_change();
    test_resets();
    test_bad_input();
    test_long_random();
    test_mode_pairs();
    test_strobe_priority();
    test_strobe_random();
    test_bypass_hold();
    phase = "covers";
    check_covers();
    if (err_count != 0) $fatal(1, "%0d errors", err_count);
    $display(
        "TEST PASSED: herd_tam_wrapper TAM_W=%0d IN_W=%0d OUT_W=%0d cells=%0d+%0d seed=%0d, %0d clocks",
        TAM_W, IN_W, OUT_W, N_IN, N_OUT, seed, cycle_count);
    $finish;
  end

endmodule

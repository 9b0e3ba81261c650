// The TAM source of the PRPG and MISR chip-level testbenches: chip_engine,
// the TAM flops between it and the PRPG, the PRPG in series on the forward
// path (or a straight wire without it, USE_PRPG 0), and a Wishbone host on
// each control slave: the engine's, the PRPG's and one more of the testbench's.
module chip_source
  import herd_tam_pkg::*;
#(
    parameter int    N_TILES     = 16,
    parameter int    TAM_W       = 8,
    parameter int    CHAIN_LEN   = 256,
    parameter int    TAM_LATENCY = 1,
    parameter int    PRPG_W      = 32,
    parameter int    USE_PRPG    = 1,
    parameter int    MEM_WORDS   = 8192,
    // What the third host's slave is called in messages.
    parameter string AUX_NAME    = "MISR"
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // TAM flops between the engine and the PRPG.
    input  logic [        1:0]            pre_depth_i,
    input  logic                          eng_busy_i,
    // TAM towards the tiles and the return from them; serial daisy chain.
    output logic [  TAM_W-1:0]            wpi_o,
    output wpc_t [N_TILES-1:0]            wpc_o,
    input  logic [N_TILES-1:0][TAM_W-1:0] wpo_i,
    output wsc_t                          wsc_o,
    output logic                          wsi_o,
    input  logic                          wso_i,
    // The engine's own TAM, for the testbench's monitors.
    output logic [  TAM_W-1:0]            eng_wpi_o,
    output wpc_t [N_TILES-1:0]            eng_wpc_o,
    output logic                          eng_irq_o,
    output logic                          prpg_busy_o,
    // The third host's bus.
    output logic                          aux_cyc_o,
    output logic                          aux_stb_o,
    output logic                          aux_we_o,
    output logic [        7:0]            aux_adr_o,
    output logic [       31:0]            aux_dat_o,
    output logic [        3:0]            aux_sel_o,
    input  logic [       31:0]            aux_dat_i,
    input  logic                          aux_ack_i,
    input  logic                          aux_err_i,
    input  logic                          aux_stall_i
);

  localparam int SlaveEngine = 0;
  localparam int SlavePrpg = 1;

  logic ectl_cyc;
  logic ectl_stb;
  logic ectl_we;
  logic ectl_ack;
  logic ectl_err;
  logic ectl_stall;
  logic [7:0] ectl_adr;
  logic [31:0] ectl_dat_w;
  logic [31:0] ectl_dat_r;
  logic [3:0] ectl_sel;

  logic pctl_cyc;
  logic pctl_stb;
  logic pctl_we;
  logic pctl_ack;
  logic pctl_err;
  logic pctl_stall;
  logic [7:0] pctl_adr;
  logic [31:0] pctl_dat_w;
  logic [31:0] pctl_dat_r;
  logic [3:0] pctl_sel;

  logic [3*N_TILES-1:0] eng_wpc_bits;
  logic [TAM_W-1:0] prpg_in_wpi;
  logic [3*N_TILES-1:0] prpg_in_wpc;
  logic [3*N_TILES-1:0] prpg_wpc_bits;
  wsc_t ext_wsc_idle;
  logic ext_wso;

  assign eng_wpc_bits = eng_wpc_o;
  assign ext_wsc_idle = WSC_IDLE;
  assign wpc_o        = prpg_wpc_bits;

  chip_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY),
      .MEM_WORDS  (MEM_WORDS)
  ) u_chip_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ectl_cyc),
      .ctl_stb_i  (ectl_stb),
      .ctl_we_i   (ectl_we),
      .ctl_adr_i  (ectl_adr),
      .ctl_dat_i  (ectl_dat_w),
      .ctl_sel_i  (ectl_sel),
      .ctl_dat_o  (ectl_dat_r),
      .ctl_ack_o  (ectl_ack),
      .ctl_err_o  (ectl_err),
      .ctl_stall_o(ectl_stall),
      .wpi_o      (eng_wpi_o),
      .wpc_o      (eng_wpc_o),
      .wpo_i      (wpo_i),
      .wsc_o      (wsc_o),
      .wsi_o      (wsi_o),
      .wso_i      (wso_i),
      .ext_wsc_i  (ext_wsc_idle),
      .ext_wsi_i  (1'b0),
      .ext_wso_o  (ext_wso),
      .irq_o      (eng_irq_o)
  );

  tam_pipe #(
      .WIDTH(TAM_W + 3 * N_TILES)
  ) u_tam_pre (
      .clk    (clk),
      .rst_n  (rst_n),
      .depth_i(pre_depth_i),
      .data_i ({eng_wpi_o, eng_wpc_bits}),
      .data_o ({prpg_in_wpi, prpg_in_wpc})
  );

  if (USE_PRPG != 0) begin : g_prpg
    wpc_t [N_TILES-1:0] prpg_wpc;
    logic prpg_irq;

    assign prpg_wpc_bits = prpg_wpc;

    herd_tam_prpg #(
        .N_TILES  (N_TILES),
        .TAM_W    (TAM_W),
        .CHAIN_LEN(CHAIN_LEN),
        .PRPG_W   (PRPG_W)
    ) u_prpg (
        .clk        (clk),
        .rst_n      (rst_n),
        .ctl_cyc_i  (pctl_cyc),
        .ctl_stb_i  (pctl_stb),
        .ctl_we_i   (pctl_we),
        .ctl_adr_i  (pctl_adr),
        .ctl_dat_i  (pctl_dat_w),
        .ctl_sel_i  (pctl_sel),
        .ctl_dat_o  (pctl_dat_r),
        .ctl_ack_o  (pctl_ack),
        .ctl_err_o  (pctl_err),
        .ctl_stall_o(pctl_stall),
        .eng_wpi_i  (prpg_in_wpi),
        .eng_wpc_i  (prpg_in_wpc),
        .eng_busy_i (eng_busy_i),
        .wpi_o      (wpi_o),
        .wpc_o      (prpg_wpc),
        .run_busy_o (prpg_busy_o),
        .irq_o      (prpg_irq)
    );
  end else begin : g_no_prpg
    assign wpi_o = prpg_in_wpi;
    assign prpg_wpc_bits = prpg_in_wpc;
    assign prpg_busy_o = 1'b0;
    assign pctl_dat_r = 32'h0;
    assign pctl_ack = 1'b0;
    assign pctl_err = 1'b0;
    assign pctl_stall = 1'b0;
  end

  wb_host u_ehost (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (ectl_cyc),
      .stb_o  (ectl_stb),
      .we_o   (ectl_we),
      .adr_o  (ectl_adr),
      .dat_o  (ectl_dat_w),
      .sel_o  (ectl_sel),
      .dat_i  (ectl_dat_r),
      .ack_i  (ectl_ack),
      .err_i  (ectl_err),
      .stall_i(ectl_stall)
  );

  wb_host u_phost (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (pctl_cyc),
      .stb_o  (pctl_stb),
      .we_o   (pctl_we),
      .adr_o  (pctl_adr),
      .dat_o  (pctl_dat_w),
      .sel_o  (pctl_sel),
      .dat_i  (pctl_dat_r),
      .ack_i  (pctl_ack),
      .err_i  (pctl_err),
      .stall_i(pctl_stall)
  );

  wb_host u_ahost (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (aux_cyc_o),
      .stb_o  (aux_stb_o),
      .we_o   (aux_we_o),
      .adr_o  (aux_adr_o),
      .dat_o  (aux_dat_o),
      .sel_o  (aux_sel_o),
      .dat_i  (aux_dat_i),
      .ack_i  (aux_ack_i),
      .err_i  (aux_err_i),
      .stall_i(aux_stall_i)
  );

  // ---------------------------------------------------------------------------
  // Register access: slave 0 is the engine, 1 the PRPG, 2 the third host's.
  // A task's problem is empty when the access went as the model expects.
  // ---------------------------------------------------------------------------
  function automatic string slave_name(input int which);
    case (which)
      SlaveEngine: return "engine";
      SlavePrpg: return "PRPG";
      default: return AUX_NAME;
    endcase
  endfunction

  task automatic write(input int which, input logic [7:0] adr, input logic [31:0] data,
                       output string problem);
    bit err;
    case (which)
      SlaveEngine: u_ehost.write(adr, data, err);
      SlavePrpg: u_phost.write(adr, data, err);
      default: u_ahost.write(adr, data, err);
    endcase
    problem = err ? $sformatf("%s write 0x%02h got ERR", slave_name(which), adr) : "";
  endtask

  task automatic read(input int which, input logic [7:0] adr, output logic [31:0] data,
                      output string problem);
    bit err;
    case (which)
      SlaveEngine: u_ehost.read(adr, data, err);
      SlavePrpg: u_phost.read(adr, data, err);
      default: u_ahost.read(adr, data, err);
    endcase
    problem = err ? $sformatf("%s read 0x%02h got ERR", slave_name(which), adr) : "";
  endtask

  // A read compared with the model's value under its mask.
  task automatic check_read(input int which, input logic [7:0] adr, input logic [31:0] want,
                            input logic [31:0] mask, output logic [31:0] data,
                            output string problem);
    read(which, adr, data, problem);
    if ((data & mask) !== (want & mask)) begin
      if (problem != "") problem = {problem, "; "};
      problem = {
        problem,
        $sformatf(
            "%s read 0x%02h = 0x%08h, model 0x%08h (mask 0x%08h)",
            slave_name(
                which
            ),
            adr,
            data,
            want,
            mask
        )
      };
    end
  endtask

  // STATUS polled until neither a run nor a serial command is busy, or for
  // about limit clocks (three a read); busy is the last value seen.
  task automatic wait_engine_idle(input int limit, output logic busy, output string problem);
    int waited;
    logic [31:0] data;
    string read_problem;
    waited  = 0;
    problem = "";
    do begin
      read(SlaveEngine, REG_STATUS, data, read_problem);
      if (problem == "") problem = read_problem;
      waited += 3;
    end while ((data[STATUS_RUN_BUSY] || data[STATUS_SER_BUSY]) && waited < limit);
    busy = data[STATUS_RUN_BUSY] || data[STATUS_SER_BUSY];
  endtask

endmodule

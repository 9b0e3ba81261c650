// Chip-level testbench of herd-tam: one engine, N_TILES wrappers around
// behavioural tiles, TAM latency flops, the serial daisy chain, the cascade
// ring, a Wishbone pattern memory and a Wishbone host. It runs the command
// stream the reference model wrote into +rundir and checks every value the
// model expects.
module herd_tam_top_tb
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    parameter int TAM_LATENCY = 0,
    parameter int IN_W        = 8,
    parameter int OUT_W       = 8,
    parameter int CASC_W      = 4,
    // Pattern memory words; the model pads mem.hex to this size.
    parameter int MEM_WORDS   = 8192
);

  localparam int ScriptCmds = 4096;  // the model pads script.hex to this size
  localparam int PiW = IN_W - 1 - CASC_W;
  localparam int MaxErrors = 30;
  // DIAG_CTX2 offset (specification, Registers).
  localparam logic [7:0] DiagCtx2Adr = 8'h7C;
  // The top functional bit is the excluded pass-through port.
  localparam logic [IN_W-1:0] InExclude = IN_W'(1) << (IN_W - 1);
  localparam logic [OUT_W-1:0] OutExclude = OUT_W'(1) << (OUT_W - 1);
  localparam logic [IN_W-1:0] InSafe = IN_W'(32'h5A5A_A5A5);
  localparam logic [OUT_W-1:0] OutSafe = OUT_W'(32'h3C3C_C3C3);

  // Script commands, numbered as in the model's generator.
  typedef enum int {
    C_END        = 0,
    C_CONFIG     = 1,
    C_TAMSPLIT   = 2,
    C_CHAIN      = 3,
    C_WR         = 4,
    C_RD         = 5,
    C_RDERR      = 6,
    C_WAIT       = 7,
    C_MEMCFG     = 8,
    C_MEMERR     = 9,
    C_MEMHANG    = 10,
    C_FAULTCLR   = 11,
    C_FAULT      = 12,
    C_ARM        = 13,
    C_WAITIRQ    = 14,
    C_RUNTIME    = 15,
    C_WAITIDLE   = 16,
    C_WAITEVENT  = 17,
    C_PINRESET   = 18,
    C_MODESET    = 19,
    C_MODECHK    = 20,
    C_FETCHMARK  = 21,
    C_NOFETCH    = 22,
    C_FAILMAP    = 23,
    C_DIAGCHK    = 24,
    C_FIGURE     = 25,
    C_STROBECHK  = 26,
    C_CASC       = 27,
    C_PRINT      = 28,
    C_SERMARK    = 29,
    C_NOSER      = 30,
    C_WRSTNMARK  = 31,
    C_WRSTNCHK   = 32,
    C_AFTEREND   = 33,
    C_PISET      = 34,
    C_STROBEOUT  = 35,
    C_WIREMAP    = 36,
    C_CASCLOC    = 37,
    C_CASCFIG    = 38,
    C_OUTCHK     = 39,
    C_EXTACT     = 40,
    C_EXTSCAN    = 41,
    C_EXTWSOCHK  = 42,
    C_MEMSIZE    = 43,
    C_SERMAP     = 44,
    C_SERDIFF    = 45,
    C_SERLOCCLR  = 46,
    C_SERLOC     = 47,
    C_CASCEXP    = 48,
    C_CASCLOCM   = 49,
    C_STROBETILE = 50,
    C_WATCH      = 51,
    C_WATCHNEXT  = 52,
    C_WBRSET     = 53,
    C_EXTPUSH    = 54,
    C_EXTRUN     = 55,
    C_WALKFIG    = 56,
    C_STALLBURST = 57,
    C_WRAT       = 58,
    C_STALLS     = 59,
    C_WATCHTILE  = 60,
    C_BYPASS     = 61,
    C_HOLD       = 62,
    C_HOLDCHK    = 63,
    C_PINRESETAT = 64
  } cmd_e;

  typedef enum int {
    MODE_NORMAL  = 0,
    MODE_BYPASS  = 1,
    MODE_INTEST  = 2,
    MODE_EXTEST  = 3,
    MODE_ISOLATE = 4,
    // The intermediate clock of a two-edge change: every functional mux at
    // its safe value, core clock and scan enable 0, WPO 0.
    MODE_TRANSIT = 5
  } tile_mode_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and chip nets
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic ctl_cyc;
  logic ctl_stb;
  logic ctl_we;
  logic ctl_ack;
  logic ctl_err;
  logic ctl_stall;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_dat_w;
  logic [31:0] ctl_dat_r;
  logic [3:0] ctl_sel;

  logic pat_cyc;
  logic pat_stb;
  logic pat_we;
  logic pat_ack;
  logic pat_err;
  logic pat_stall;
  logic [31:0] pat_adr;
  logic [31:0] pat_dat_w;
  logic [31:0] pat_dat_r;
  logic [3:0] pat_sel;

  logic [TAM_W-1:0] eng_wpi;
  wpc_t [N_TILES-1:0] eng_wpc;
  logic [N_TILES-1:0][TAM_W-1:0] eng_wpo;
  logic [N_TILES-1:0][TAM_W-1:0] tile_wpo;
  logic [TAM_W-1:0] tile_wpi;
  wpc_t [N_TILES-1:0] tile_wpc;
  logic [3*N_TILES-1:0] tile_wpc_bits;

  wsc_t eng_wsc;
  logic eng_wsi;
  logic eng_wso;
  logic ext_wso;
  logic irq;

  logic [N_TILES-1:0][IN_W-1:0] chip_in;
  logic [N_TILES-1:0][IN_W-1:0] core_in;
  logic [N_TILES-1:0][OUT_W-1:0] chip_out;
  logic [N_TILES-1:0][OUT_W-1:0] core_out;
  logic [N_TILES-1:0] core_clk_en;
  logic [N_TILES-1:0] core_scan_en;
  logic [N_TILES-1:0][CASC_W-1:0] casc_in;

  // Testbench-driven state
  logic [N_TILES-1:0] excl_in;
  logic [N_TILES-1:0][PiW-1:0] pi_val;
  logic [1:0] tam_fwd;
  logic [1:0] tam_ret;
  logic [TAM_W-1:0][15:0] chain_len;
  logic [3*N_TILES-1:0] eng_wpc_bits;
  logic [N_TILES*OUT_W-1:0] chip_out_bits;
  logic [N_TILES*IN_W-1:0] core_in_bits;
  // External WSC source, driven by the script like a chip-level TAP: one
  // WSC action a clock, changed just after a rising edge; idle otherwise.
  wsc_t ext_wsc;
  logic ext_wsi;
  bit ext_wso_check = 1'b0;

  assign eng_wpc_bits  = eng_wpc;
  assign tile_wpc_bits = tile_wpc;
  assign chip_out_bits = chip_out;
  assign core_in_bits  = core_in;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design under test and its surroundings
  // ---------------------------------------------------------------------------
  herd_tam_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ctl_cyc),
      .ctl_stb_i  (ctl_stb),
      .ctl_we_i   (ctl_we),
      .ctl_adr_i  (ctl_adr),
      .ctl_dat_i  (ctl_dat_w),
      .ctl_sel_i  (ctl_sel),
      .ctl_dat_o  (ctl_dat_r),
      .ctl_ack_o  (ctl_ack),
      .ctl_err_o  (ctl_err),
      .ctl_stall_o(ctl_stall),
      .pat_cyc_o  (pat_cyc),
      .pat_stb_o  (pat_stb),
      .pat_we_o   (pat_we),
      .pat_adr_o  (pat_adr),
      .pat_sel_o  (pat_sel),
      .pat_dat_o  (pat_dat_w),
      .pat_dat_i  (pat_dat_r),
      .pat_ack_i  (pat_ack),
      .pat_err_i  (pat_err),
      .pat_stall_i(pat_stall),
      .wpi_o      (eng_wpi),
      .wpc_o      (eng_wpc),
      .wpo_i      (eng_wpo),
      .wsc_o      (eng_wsc),
      .wsi_o      (eng_wsi),
      .wso_i      (eng_wso),
      .ext_wsc_i  (ext_wsc),
      .ext_wsi_i  (ext_wsi),
      .ext_wso_o  (ext_wso),
      .irq_o      (irq)
  );

  wb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (ctl_cyc),
      .stb_o  (ctl_stb),
      .we_o   (ctl_we),
      .adr_o  (ctl_adr),
      .dat_o  (ctl_dat_w),
      .sel_o  (ctl_sel),
      .dat_i  (ctl_dat_r),
      .ack_i  (ctl_ack),
      .err_i  (ctl_err),
      .stall_i(ctl_stall)
  );

  wb_pattern_mem #(
      .WORDS(MEM_WORDS)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_i  (pat_cyc),
      .stb_i  (pat_stb),
      .we_i   (pat_we),
      .adr_i  (pat_adr),
      .sel_i  (pat_sel),
      .dat_i  (pat_dat_w),
      .dat_o  (pat_dat_r),
      .ack_o  (pat_ack),
      .err_o  (pat_err),
      .stall_o(pat_stall)
  );

  // The tiles, the TAM latency flops and the cascade ring; each tile's chip
  // inputs are its excluded bit, primary inputs and incoming cascade wires.
  chip_tiles #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .CASC_W     (CASC_W),
      .IN_EXCLUDE (InExclude),
      .OUT_EXCLUDE(OutExclude),
      .IN_SAFE    (InSafe),
      .OUT_SAFE   (OutSafe)
  ) u_tiles (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_depth_i   (tam_fwd),
      .ret_depth_i   (tam_ret),
      .wpi_i         (eng_wpi),
      .wpc_i         (eng_wpc),
      .wpo_o         (eng_wpo),
      .wsc_i         (eng_wsc),
      .wsi_i         (eng_wsi),
      .wso_o         (eng_wso),
      .chain_len_i   (chain_len),
      .chip_in_i     (chip_in),
      .casc_in_o     (casc_in),
      .tile_wpi_o    (tile_wpi),
      .tile_wpc_o    (tile_wpc),
      .tile_wpo_o    (tile_wpo),
      .chip_out_o    (chip_out),
      .core_in_o     (core_in),
      .core_out_o    (core_out),
      .core_clk_en_o (core_clk_en),
      .core_scan_en_o(core_scan_en),
      .cells_o       ()
  );

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_chip_in
    assign chip_in[tile] = {excl_in[tile], pi_val[tile], casc_in[tile]};
  end

  // ---------------------------------------------------------------------------
  // Chip inputs: random primary inputs and excluded bits every clock
  // ---------------------------------------------------------------------------
  // They change every clock during a mode check and at every START accept
  // (the ripple through the cascade ring is costly in an event simulator).
  bit chip_in_toggle = 1'b0;
  // Primary inputs held at the script's value (outward runs): the model
  // needs the values the input cells capture.
  bit pi_fixed = 1'b0;
  int start_count = 0;
  int start_count_seen = 0;

  always @(posedge clk) begin
    if (chip_in_toggle || start_count != start_count_seen) begin
      start_count_seen = start_count;
      for (int tile = 0; tile < N_TILES; tile++) begin
        excl_in[tile] <= 1'($urandom);
        if (!pi_fixed) pi_val[tile] <= PiW'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors, sampled at the falling edge (values settled after a rising edge)
  // ---------------------------------------------------------------------------
  longint edge_count = 0;
  longint watchdog_edges = 4000000;
  int errors = 0;
  int cmd_index = 0;

  bit e0_armed = 1'b0;
  longint start_edge = 0;
  longint irq_rise_edge = 0;
  logic irq_prev = 1'b0;
  int fetch_count = 0;
  // STALL held off until record 0 of each run is accepted (C_MEMCFG arg3):
  // the configured share is given to the slave from record 1 on.
  bit stall_after_first = 1'b0;
  int stall_pct_cfg = 0;
  bit first_req_pending = 1'b0;
  // Clocks since START with a request held by the slave's STALL.
  int slave_stall_count = 0;
  // STALL bursts of the next run (C_STALLBURST): the slave's STALL is high
  // in the clocks ending at edges E0 + burst_edge .. E0 + burst_edge +
  // burst_clocks - 1, and the clocks in which it held a presented request
  // are counted per burst.
  localparam int MaxBursts = 8;
  int burst_count = 0;
  bit burst_live = 1'b0;
  longint burst_edge[MaxBursts];
  int burst_clocks[MaxBursts];
  int burst_held[MaxBursts];
  int serial_action_count = 0;
  int serial_action_mark = 0;
  bit first_ack_pending = 1'b0;
  longint first_ack_edge = 0;
  int fetch_mark = 0;
  bit pshift_seen = 1'b0;
  bit sshift_seen = 1'b0;
  int strobe_shift[N_TILES];
  int strobe_capture[N_TILES];
  int strobe_update[N_TILES];
  // WRSTN at the wrappers since the last mark: low clocks and the edges that
  // began the first and the last of them.
  int wrstn_low_clocks = 0;
  longint wrstn_first_edge = -1;
  longint wrstn_last_edge = -1;
  // The last write accepted by the control slave.
  longint last_write_edge = -1;
  logic [7:0] last_write_adr = 8'h0;

  always @(posedge clk) edge_count <= edge_count + 1;

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: cmd %0d: %s", cmd_index, what);
  endtask

  always @(negedge clk) begin
    if (edge_count > watchdog_edges) begin
      $display("TEST FAILED: watchdog after %0d clocks (cmd %0d)", edge_count, cmd_index);
      $fatal(1, "watchdog");
    end
    if (rst_n === 1'b1) begin
      // The START accept edge is the next rising edge.
      if (ctl_cyc && ctl_stb && !ctl_stall && ctl_we && ctl_adr == REG_CTRL && ctl_sel[0] &&
          ctl_dat_w[CTRL_START] && e0_armed) begin
        e0_armed   = 1'b0;
        start_edge = edge_count + 1;
        start_count++;
        first_ack_pending = 1'b1;
        first_req_pending = 1'b1;
        slave_stall_count = 0;
        burst_live = (burst_count > 0);
        for (int index = 0; index < MaxBursts; index++) burst_held[index] = 0;
        for (int tile = 0; tile < N_TILES; tile++) begin
          strobe_shift[tile]   = 0;
          strobe_capture[tile] = 0;
          strobe_update[tile]  = 0;
        end
      end
      if (irq === 1'b1 && irq_prev !== 1'b1) irq_rise_edge = edge_count;
      if (pat_cyc && pat_stb && pat_stall === 1'b1) slave_stall_count++;
      // The slave registers its STALL: a share set in the clock ending at
      // edge n + 1 raises STALL in the clock ending at n + 2.
      if (burst_live) begin
        for (int index = 0; index < burst_count; index++) begin
          if (edge_count + 2 == start_edge + burst_edge[index]) u_mem.stall_pct = 100;
          if (edge_count + 2 == start_edge + burst_edge[index] + burst_clocks[index])
            u_mem.stall_pct = 0;
          if (edge_count + 1 >= start_edge + burst_edge[index] &&
              edge_count + 1 < start_edge + burst_edge[index] + burst_clocks[index]) begin
            if (pat_stall !== 1'b1)
              error($sformatf(
                    "no STALL in clock %0d of burst %0d", edge_count + 1 - start_edge, index));
            if (pat_cyc && pat_stb) burst_held[index]++;
          end
        end
      end
      if (pat_cyc && pat_stb && !pat_stall) begin
        fetch_count++;
        // Record 0 is accepted at the next edge, which already draws the
        // slave's STALL for record 1 from the configured share.
        if (first_req_pending) begin
          first_req_pending = 1'b0;
          if (stall_after_first) u_mem.stall_pct = stall_pct_cfg;
        end
      end
      if (pat_cyc && pat_ack && first_ack_pending) begin
        first_ack_pending = 1'b0;
        first_ack_edge = edge_count + 1;
      end
      for (int tile = 0; tile < N_TILES; tile++) begin
        // wpc_t is {shift, capture, update}
        if (eng_wpc_bits[3*tile+2]) begin
          strobe_shift[tile]++;
          pshift_seen = 1'b1;
        end
        if (eng_wpc_bits[3*tile+1]) strobe_capture[tile]++;
        if (eng_wpc_bits[3*tile]) strobe_update[tile]++;
        // The excluded port passes straight through in every instruction.
        if (chip_out_bits[tile*OUT_W+OUT_W-1] !== excl_in[tile] ||
            core_in_bits[tile*IN_W+IN_W-1] !== excl_in[tile])
          error($sformatf("tile %0d: excluded port not passed through", tile));
      end
      if (eng_wsc.shift_wr) sshift_seen = 1'b1;
      if (eng_wsc.wrstn === 1'b0) begin
        if (wrstn_low_clocks == 0) wrstn_first_edge = edge_count;
        wrstn_last_edge = edge_count;
        wrstn_low_clocks++;
      end
      if (ctl_cyc && ctl_stb && !ctl_stall && ctl_we) begin
        last_write_edge = edge_count + 1;
        last_write_adr  = {ctl_adr[7:2], 2'b00};
      end
      if (eng_wsc.shift_wr || eng_wsc.capture_wr || eng_wsc.update_wr || !eng_wsc.wrstn)
        serial_action_count++;
      // The specification's ext_wso_o is the chain's return, wso_i.
      if (ext_wso_check && ext_wso !== eng_wso) error("ext_wso_o differs from wso_i");
    end
    irq_prev = irq;
  end

  // ---------------------------------------------------------------------------
  // A record the pattern memory holds back (C_HOLD): from the next START on,
  // the edge that accepts its request, its release at the falling edge
  // before edge E0 + hold_release (0: none) as an ACK or an ERR, the first
  // response the engine samples from the release edge on, and CYC in the
  // clock of the response the release aims at.
  // ---------------------------------------------------------------------------
  bit hold_live = 1'b0;
  bit hold_as_err = 1'b0;
  int hold_start_count = 0;
  logic [31:0] hold_addr = 32'h0;
  longint hold_release = 0;
  longint hold_accept_edge = -1;
  longint hold_resp_edge = -1;
  logic hold_resp_cyc = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && hold_live && start_count == hold_start_count + 1) begin
      if (pat_cyc && pat_stb && !pat_stall && pat_adr == hold_addr && hold_accept_edge < 0)
        hold_accept_edge = edge_count + 1;
      if (hold_release > 0 && edge_count >= start_edge + hold_release) begin
        if (edge_count == start_edge + hold_release) hold_resp_cyc = pat_cyc;
        if (pat_cyc && (pat_ack || pat_err) && hold_resp_edge < 0) hold_resp_edge = edge_count + 1;
      end
      // The slave answers at the next edge, so the engine samples the
      // response one edge later.
      if (hold_release > 0 && edge_count + 1 == start_edge + hold_release) begin
        u_mem.hang_en = 1'b0;
        if (hold_as_err) begin
          u_mem.err_en   = 1'b1;
          u_mem.err_addr = hold_addr;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host helpers
  // ---------------------------------------------------------------------------
  task automatic host_wr(input logic [7:0] adr, input logic [31:0] data);
    bit err;
    u_host.write(adr, data, err);
    if (err) error($sformatf("write 0x%02h got ERR", adr));
  endtask

  task automatic host_rd(input logic [7:0] adr, output logic [31:0] data);
    bit err;
    u_host.read(adr, data, err);
    if (err) error($sformatf("read 0x%02h got ERR", adr));
  endtask

  task automatic host_check(input logic [7:0] adr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    host_rd(adr, data);
    if ((data & mask) !== (expected & mask))
      error($sformatf(
            "read 0x%02h = 0x%08h, expected 0x%08h under mask 0x%08h", adr, data, expected, mask));
  endtask

  // ---------------------------------------------------------------------------
  // External WSC source
  // ---------------------------------------------------------------------------
  // Present one WSC action from just after the next rising edge; the edge
  // after it takes the action.
  task automatic ext_drive(input wsc_t action, input logic data);
    @(posedge clk);
    ext_wsc <= action;
    ext_wsi <= data;
  endtask

  task automatic ext_idle();
    @(posedge clk);
    ext_wsc <= WSC_IDLE;
    ext_wsi <= 1'b0;
  endtask

  // Optional CaptureWR, LENGTH ShiftWR clocks with ext_wsi_i = din[i] and
  // ext_wso_o sampled before shift i, optional UpdateWR, back to back.
  // flags: [0] SelectWIR, [1] CaptureWR first, [2] UpdateWR last, [3] check
  // the received bits against expected.
  task automatic ext_scan(input logic [31:0] flags, input int length, input logic [31:0] din,
                          input logic [31:0] expected);
    wsc_t action;
    logic [31:0] received;
    received = '0;
    if (length < 1 || length > 32) error($sformatf("external scan of %0d bits", length));
    if (flags[1]) begin
      action = WSC_IDLE;
      action.select_wir = flags[0];
      action.capture_wr = 1'b1;
      ext_drive(action, 1'b0);
    end
    for (int shift = 0; shift < length; shift++) begin
      action = WSC_IDLE;
      action.select_wir = flags[0];
      action.shift_wr = 1'b1;
      ext_drive(action, din[shift]);
      @(negedge clk);
      received[shift] = ext_wso;
    end
    if (flags[2]) begin
      action = WSC_IDLE;
      action.select_wir = flags[0];
      action.update_wr = 1'b1;
      ext_drive(action, 1'b0);
    end
    ext_idle();
    if (flags[3] && received !== expected)
      error($sformatf(
            "external scan received 0x%08h, model 0x%08h (%0d bits)", received, expected, length));
  endtask

  // ---------------------------------------------------------------------------
  // Port-level mode check of every wrapper
  // ---------------------------------------------------------------------------
  tile_mode_e mode_expected[N_TILES];

  task automatic check_modes(input int cycles);
    logic [ IN_W-1:0] in_cells;
    logic [OUT_W-1:0] out_cells;
    in_cells = ~InExclude;
    out_cells = ~OutExclude;
    chip_in_toggle = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      for (int tile = 0; tile < N_TILES; tile++) begin
        string where;
        where = $sformatf("tile %0d in mode %0d", tile, mode_expected[tile]);
        case (mode_expected[tile])
          MODE_NORMAL, MODE_BYPASS: begin
            if (chip_out[tile] !== core_out[tile]) error({where, ": tile outputs not transparent"});
            if (core_in[tile] !== chip_in[tile]) error({where, ": core inputs not transparent"});
            if (core_clk_en[tile] !== 1'b1) error({where, ": core clock enable not 1"});
            if (core_scan_en[tile] !== 1'b0) error({where, ": core scan enable not 0"});
            if (mode_expected[tile] == MODE_NORMAL && tile_wpo[tile] !== '0)
              error({where, ": WPO not 0"});
          end
          MODE_ISOLATE: begin
            if ((chip_out[tile] & out_cells) !== (OutSafe & out_cells))
              error({where, ": tile outputs not at their safe values"});
            if ((core_in[tile] & in_cells) !== (InSafe & in_cells))
              error({where, ": core inputs not at their safe values"});
            if (core_clk_en[tile] !== 1'b1) error({where, ": core clock enable not 1"});
            if (core_scan_en[tile] !== 1'b0) error({where, ": core scan enable not 0"});
            if (tile_wpo[tile] !== '0) error({where, ": WPO not 0"});
          end
          MODE_INTEST: begin
            if ((chip_out[tile] & out_cells) !== (OutSafe & out_cells))
              error({where, ": tile outputs not at their safe values"});
            if (core_clk_en[tile] !== 1'b0) error({where, ": core clock enable not 0"});
            if (core_scan_en[tile] !== 1'b1) error({where, ": core scan enable not 1"});
          end
          default: begin
            if ((core_in[tile] & in_cells) !== (InSafe & in_cells))
              error({where, ": core inputs not at their safe values"});
            if (core_clk_en[tile] !== 1'b0) error({where, ": core clock enable not 0"});
            if (core_scan_en[tile] !== 1'b0) error({where, ": core scan enable not 0"});
          end
        endcase
      end
    end
    chip_in_toggle = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Mode watch: every tile's outputs, core inputs, core clock and scan enable,
  // and WPO (0, or the parallel bypass register in BYPASS) checked every
  // clock against the tile's own instruction in force, through the WIR
  // updates, with the WBR's update stages and input cells at values the
  // script gives
  // ---------------------------------------------------------------------------
  localparam int WatchQueue = 16;
  bit watch_on = 1'b0;
  // Expected WIR updates in order: for each tile the instruction after the
  // update and the number of intermediate clocks before it (entry e, tile t
  // at index e * N_TILES + t).
  int watch_q_mode[WatchQueue*N_TILES];
  int watch_q_transit[WatchQueue*N_TILES];
  int watch_q_head = 0;
  int watch_q_count = 0;
  int watch_transit_left[N_TILES];
  tile_mode_e watch_next[N_TILES];
  tile_mode_e watch_mode[N_TILES];
  // Intermediate clocks summed over the tiles.
  int watch_tile_transits = 0;
  // The parallel bypass register of each tile, from the model's value
  // (C_BYPASS) on: in BYPASS a WPC shift at the tile's pins loads WPI at the
  // next edge; in every other instruction and in an intermediate clock the
  // strobes are ignored.
  logic [TAM_W-1:0] bypass_expected[N_TILES];
  bit bypass_known[N_TILES];
  int bypass_shifts = 0;
  logic [OUT_W-1:0] upd_expected[N_TILES];
  logic [IN_W-1:0] incell_expected[N_TILES];
  // External WSC actions queued by the script.
  localparam int ExtQueue = 1024;
  wsc_t ext_q_action[ExtQueue];
  logic ext_q_data[ExtQueue];
  logic ext_q_check[ExtQueue];
  logic ext_q_expect[ExtQueue];
  int ext_q_count = 0;
  int watch_clocks = 0;
  int watch_transit_clocks = 0;
  int watch_changes = 0;

  task automatic check_watch(input int tile, input tile_mode_e mode);
    logic [IN_W-1:0] in_cells;
    logic [OUT_W-1:0] out_cells;
    logic [OUT_W-1:0] outs_want;
    logic [IN_W-1:0] ins_want;
    logic clk_en_want;
    logic scan_en_want;
    bit outs_plain;
    bit ins_plain;
    bit wpo_zero;
    string where;
    in_cells = ~InExclude;
    out_cells = ~OutExclude;
    outs_plain = 1'b0;
    ins_plain = 1'b0;
    outs_want = OutSafe;
    ins_want = InSafe;
    clk_en_want = 1'b1;
    scan_en_want = 1'b0;
    wpo_zero = 1'b0;
    case (mode)
      MODE_NORMAL: begin
        outs_plain = 1'b1;
        ins_plain  = 1'b1;
        wpo_zero   = 1'b1;
      end
      MODE_BYPASS: begin
        outs_plain = 1'b1;
        ins_plain  = 1'b1;
        if (bypass_known[tile] && tile_wpo[tile] !== bypass_expected[tile])
          error($sformatf(
                "clock %0d, tile %0d in BYPASS: WPO 0x%02h, bypass register 0x%02h",
                edge_count,
                tile,
                tile_wpo[tile],
                bypass_expected[tile]
                ));
      end
      MODE_INTEST: begin
        ins_want = incell_expected[tile];
        clk_en_want = 1'b0;
        scan_en_want = 1'b1;
      end
      MODE_EXTEST: begin
        outs_want   = upd_expected[tile];
        clk_en_want = 1'b0;
      end
      MODE_ISOLATE: wpo_zero = 1'b1;
      default: begin
        clk_en_want = 1'b0;
        wpo_zero = 1'b1;
      end
    endcase
    where = $sformatf("clock %0d, tile %0d in mode %0d", edge_count, tile, mode);
    if (outs_plain ? (chip_out[tile] !== core_out[tile]) :
                     ((chip_out[tile] & out_cells) !== (outs_want & out_cells)))
      error($sformatf(
            "%s: tile outputs 0x%02h (core 0x%02h, expected 0x%02h)",
            where,
            chip_out[tile],
            core_out[tile],
            outs_want & out_cells
            ));
    if (ins_plain ? (core_in[tile] !== chip_in[tile]) :
                    ((core_in[tile] & in_cells) !== (ins_want & in_cells)))
      error($sformatf(
            "%s: core inputs 0x%02h (tile inputs 0x%02h, expected 0x%02h)",
            where,
            core_in[tile],
            chip_in[tile],
            ins_want & in_cells
            ));
    if (core_clk_en[tile] !== clk_en_want) error({where, ": core clock enable"});
    if (core_scan_en[tile] !== scan_en_want) error({where, ": core scan enable"});
    if (wpo_zero && tile_wpo[tile] !== '0) error({where, ": WPO not 0"});
  endtask

  // The WIR update reaches every wrapper at the edge after a clock with
  // UpdateWR and SelectWIR: from there each tile's next clock is the
  // intermediate one (where its own select pairs need two edges) or already
  // its new instruction's. A WPC shift in this clock acts at the next edge
  // under the instruction in force in this clock.
  always @(negedge clk) begin
    if (watch_on && rst_n === 1'b1) begin
      int longest;
      for (int tile = 0; tile < N_TILES; tile++) begin
        check_watch(tile, watch_mode[tile]);
        if (watch_mode[tile] == MODE_BYPASS && tile_wpc_bits[3*tile+2] === 1'b1) begin
          bypass_expected[tile] = tile_wpi;
          bypass_known[tile] = 1'b1;
          bypass_shifts++;
        end
      end
      watch_clocks++;
      for (int tile = 0; tile < N_TILES; tile++) begin
        if (watch_transit_left[tile] > 0) begin
          watch_transit_left[tile]--;
          if (watch_transit_left[tile] == 0) watch_mode[tile] = watch_next[tile];
        end
      end
      if (eng_wsc.update_wr === 1'b1 && eng_wsc.select_wir === 1'b1 && eng_wsc.wrstn === 1'b1) begin
        if (watch_q_count == 0) error($sformatf("clock %0d: WIR update not announced", edge_count));
        else begin
          longest = 0;
          for (int tile = 0; tile < N_TILES; tile++) begin
            watch_next[tile] = tile_mode_e'(watch_q_mode[watch_q_head*N_TILES+tile]);
            watch_transit_left[tile] = watch_q_transit[watch_q_head*N_TILES+tile];
            watch_mode[tile] = (watch_transit_left[tile] > 0) ? MODE_TRANSIT : watch_next[tile];
            watch_tile_transits += watch_transit_left[tile];
            if (watch_transit_left[tile] > longest) longest = watch_transit_left[tile];
          end
          watch_q_head = (watch_q_head + 1) % WatchQueue;
          watch_q_count--;
          watch_changes++;
          watch_transit_clocks += longest;
        end
      end
    end
    // rst_n clears every wrapper flop.
    if (rst_n === 1'b0) begin
      for (int tile = 0; tile < N_TILES; tile++) bypass_expected[tile] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  logic [31:0] script[5*ScriptCmds];
  string rundir;
  logic [63:0] fail_map_dut;
  bit run_false_report;
  int campaign_total = 0;
  int campaign_hits = 0;
  // Fail walk: recorded fails expected and those read exactly.
  bit walk_on = 1'b0;
  int walk_total = 0;
  int walk_hits = 0;
  // Outward runs: the cascade wire (plus one, 0 = none) each lane and shift
  // beat unloads, index beat * 8 + lane, and the located wire faults.
  localparam int WireMapBeats = 64;
  int wire_map[WireMapBeats*8];
  int casc_total = 0;
  int casc_hits = 0;
  // Serial EXTEST: the cascade wire (plus one, 0 = none) and receiving tile
  // whose input cell a chain-long scan receives at each shift, and the wires
  // whose received bits differed from the fault-free ring, per tile.
  localparam int SerMapShifts = 4096;
  int ser_map_wire[SerMapShifts];
  int ser_map_tile[SerMapShifts];
  logic [31:0] ser_diff_wires[N_TILES];
  bit ser_diff_stray = 1'b0;
  int ser_total = 0;
  int ser_hits = 0;
  // Outward runs with several wire faults: the injected wires per pair.
  logic [31:0] casc_expect[N_TILES];
  bit trace = 1'b0;

  task automatic run_script();
    cmd_e op;
    logic [31:0] arg[4];
    logic [31:0] data;
    logic [31:0] data1;
    int value;
    string problem;
    bit found_end;
    found_end = 1'b0;
    for (cmd_index = 0; cmd_index < ScriptCmds; cmd_index++) begin
      if ($isunknown(script[5*cmd_index])) begin
        error("script ends without END");
        break;
      end
      op = cmd_e'(script[5*cmd_index]);
      for (int i = 0; i < 4; i++) arg[i] = script[5*cmd_index+1+i];
      if (trace) $display("INFO: clock %0d cmd %0d op %0d", edge_count, cmd_index, op);
      case (op)
        C_END: begin
          found_end = 1'b1;
          break;
        end
        C_CONFIG: begin
          if (arg[0] != N_TILES || arg[1] != TAM_W || arg[2] != CHAIN_LEN ||
              arg[3] != (TAM_LATENCY | (IN_W << 8) | (OUT_W << 16) | (CASC_W << 24))) begin
            $display("TEST FAILED: case parameters differ from the testbench parameters");
            $fatal(1, "parameter mismatch");
          end
        end
        C_TAMSPLIT: begin
          if (arg[0] > TAM_LATENCY) error("forward TAM latency beyond TAM_LATENCY");
          tam_fwd = 2'(arg[0]);
          tam_ret = 2'(TAM_LATENCY - int'(arg[0]));
        end
        C_CHAIN: begin
          if (arg[1] == 0) error("empty core chain");
          chain_len[arg[0]] = 16'(arg[1]);
        end
        C_WR: host_wr(arg[0][7:0], arg[1]);
        C_RD: host_check(arg[0][7:0], arg[1], arg[2]);
        C_RDERR: begin
          bit err;
          if (arg[1][0]) u_host.write(arg[0][7:0], arg[2], err);
          else u_host.read(arg[0][7:0], data, err);
          if (!err) error($sformatf("access to 0x%02h not answered with ERR", arg[0]));
        end
        C_WAIT: repeat (arg[0]) @(posedge clk);
        C_MEMCFG: begin
          u_mem.latency_min = int'(arg[0]);
          u_mem.latency_max = int'(arg[1]);
          stall_pct_cfg = int'(arg[2]);
          stall_after_first = arg[3][0];
          u_mem.stall_pct = stall_after_first ? 0 : stall_pct_cfg;
        end
        C_MEMERR: begin
          u_mem.err_en   = arg[0][0];
          u_mem.err_addr = arg[1];
        end
        C_MEMHANG: begin
          u_mem.hang_en   = arg[0][0];
          u_mem.hang_addr = arg[1];
        end
        C_FAULTCLR: u_tiles.clear_faults();
        C_FAULT: begin
          u_tiles.add_fault(int'(arg[0]), int'(arg[1]), int'(arg[2]), arg[3][0], problem);
          if (problem != "") error(problem);
        end
        C_ARM: begin
          e0_armed = 1'b1;
          // No STALL before the coming run's record 0 (the slave registers
          // its STALL, and the START write takes more than one clock).
          if (stall_after_first) u_mem.stall_pct = 0;
        end
        C_WAITIRQ: begin
          value = 0;
          while (irq !== 1'b1 && value < int'(arg[0])) begin
            @(negedge clk);
            value++;
          end
          if (irq !== 1'b1) begin
            $display("TEST FAILED: cmd %0d: no interrupt within %0d clocks", cmd_index, arg[0]);
            $fatal(1, "run did not end");
          end
          // Let the falling-edge monitor record the rising edge first.
          @(posedge clk);
        end
        C_RUNTIME: begin
          longint run_time;
          longint record0_wait;
          logic [31:0] stalls;
          string tag;
          string target;
          int mode;
          bit show;
          run_time = irq_rise_edge - start_edge;
          host_rd(REG_RUN_CYCLES, data);
          host_rd(REG_STALL_CYCLES, stalls);
          tag = $sformatf("latency%0d_stall%0d", arg[2], arg[3]);
          if (arg[1][3:0] == 1) tag = {tag, "_beyond_bound"};
          // Bits 5 and 6 of the mode name runs with stop on fail set: one
          // with no fail, one that stopped.
          if (arg[1][5]) tag = {tag, "_stop_on_fail"};
          if (arg[1][6]) tag = {tag, "_stopped"};
          if (arg[1][7]) tag = {tag, "_after_record0"};
          // Bit 8: STALL bursts; bits 10:9: a software abort one edge
          // before, at or one edge after the stop edge; bits 31:12: the
          // run's first failing slot plus one.
          if (arg[1][8]) tag = {tag, "_bursts"};
          case (arg[1][10:9])
            2'd1: tag = {tag, "_abort_before_stop"};
            2'd2: tag = {tag, "_abort_at_stop"};
            2'd3: tag = {tag, "_abort_after_stop"};
            default: ;
          endcase
          if (arg[1][31:12] != 0) tag = $sformatf("%s_first_fail_slot%0d", tag, arg[1][31:12] - 1);
          // Random STALL: inside the bound when record 0's ACK, counted from
          // the clock its request is first presented (E0 + 2), comes within
          // N_TILES - 2 clocks.
          record0_wait = first_ack_edge - start_edge - 2;
          mode = int'(arg[1][3:0]);
          show = arg[1][4];
          if (mode == 3 || mode == 4) begin
            if (show)
              $display("FIGURE: record0_wait_%s = %0d (bound %0d)", tag, record0_wait, N_TILES - 2);
            // Mode 4: the case promises a wait inside the bound.
            if (mode == 4 && record0_wait > N_TILES - 2)
              error($sformatf(
                    "record 0 waited %0d clocks, beyond the bound %0d", record0_wait, N_TILES - 2));
            mode = (record0_wait <= N_TILES - 2) ? 0 : 2;
          end
          // Mode 5: the run time is exact and STALL_CYCLES is checked on its
          // own (C_STALLS), for a stop whose lost slots do not all add.
          target = (mode == 0) ? "0" : (mode == 1) ? "> 0" : (mode == 5) ? "C_STALLS" : "any";
          if (show) begin
            $display("FIGURE: run_time_%s = %0d (target %0d)", tag, run_time,
                     (mode == 0 || mode == 5) ? longint'(arg[0]) :
                     longint'(arg[0]) + longint'(stalls));
            $display("FIGURE: stall_cycles_%s = %0d (target %s)", tag, stalls, target);
          end
          // STALL bursts: each must have held a presented request.
          if (arg[1][8]) begin
            int held;
            held = 0;
            for (int index = 0; index < burst_count; index++) begin
              held += burst_held[index];
              if (burst_held[index] == 0)
                error($sformatf("STALL burst %0d held no request", index));
            end
            if (show)
              $display(
                  "FIGURE: burst_held_request_clocks_%s = %0d (target > 0 in each of %0d)",
                  tag,
                  held,
                  burst_count
              );
          end
          if (arg[1][8] != (burst_count > 0)) error("STALL bursts differ from the run's tag");
          burst_count = 0;
          burst_live  = 1'b0;
          // STALL after record 0: the slave must have held some request.
          if (arg[1][7]) begin
            if (show)
              $display("FIGURE: slave_stall_clocks_%s = %0d (target > 0)", tag, slave_stall_count);
            if (slave_stall_count == 0) error("the slave never stalled a request after record 0");
          end
          if (longint'(data) != run_time)
            error($sformatf("RUN_CYCLES %0d differs from the measured %0d", data, run_time));
          if (mode == 0 && stalls != 0) error($sformatf("%0d stall cycles", stalls));
          if (mode == 1 && stalls == 0) error("no stall counted beyond the latency bound");
          if (run_time != longint'(arg[0]) + ((mode == 0 || mode == 5) ? 0 : longint'(stalls)))
            error($sformatf("run time %0d, expected %0d + %0d stalls", run_time, arg[0], stalls));
        end
        C_WAITIDLE: begin
          value = 0;
          do begin
            host_rd(REG_STATUS, data);
            value += 3;
          end while ((data[STATUS_RUN_BUSY] || data[STATUS_SER_BUSY]) && value < int'(arg[0]));
          if (data[STATUS_RUN_BUSY] || data[STATUS_SER_BUSY]) begin
            $display("TEST FAILED: cmd %0d: engine still busy after %0d clocks", cmd_index, arg[0]);
            $fatal(1, "engine busy");
          end
        end
        C_WAITEVENT: begin
          @(negedge clk);
          if (arg[0] == 0) pshift_seen = 1'b0;
          else sshift_seen = 1'b0;
          value = 0;
          while (!((arg[0] == 0) ? pshift_seen : sshift_seen) && value < int'(arg[1])) begin
            @(negedge clk);
            value++;
          end
          if (value >= int'(arg[1])) error("awaited shift never came");
        end
        C_PINRESET: begin
          @(negedge clk);
          rst_n = 1'b0;
          repeat (arg[0]) @(negedge clk);
          rst_n = 1'b1;
          repeat (4) @(posedge clk);
        end
        C_MODESET: mode_expected[arg[0]] = tile_mode_e'(arg[1]);
        C_MODECHK: check_modes(int'(arg[0]));
        C_FETCHMARK: fetch_mark = fetch_count;
        C_NOFETCH: begin
          if (fetch_count != fetch_mark)
            error($sformatf("%0d pattern fetches after a refused START", fetch_count - fetch_mark));
        end
        C_FAILMAP: begin
          logic [63:0] expected;
          host_rd(REG_FAIL_MAP0, data);
          host_rd(REG_FAIL_MAP1, data1);
          fail_map_dut = {data1, data};
          expected = {arg[1], arg[0]};
          run_false_report = |(fail_map_dut & ~expected);
          if (fail_map_dut !== expected)
            error($sformatf("FAIL_MAP 0x%016h, model 0x%016h", fail_map_dut, expected));
        end
        C_DIAGCHK: begin
          host_wr(REG_DIAG_INDEX, arg[0]);
          host_rd(REG_DIAG_CTX0, data);
          host_rd(REG_DIAG_CTX1, data1);
          if (data !== arg[1] || data1 !== arg[2])
            error($sformatf(
                  "tile %0d context 0x%08h 0x%08h, model 0x%08h 0x%08h",
                  arg[0],
                  data,
                  data1,
                  arg[1],
                  arg[2]
                  ));
          // arg3 bit 2: the tile's fail count as a FIGURE.
          if (arg[3][2])
            $display(
                "FIGURE: fail_count_tile%0d = %0d (target %0d)", arg[0], data1[31:16], arg[2][31:16]
            );
          // arg3 bit 3: the recorded fail's pattern and beat as FIGUREs.
          if (arg[3][3]) begin
            $display("FIGURE: recorded_fail_pattern_tile%0d = %0d (target %0d)", arg[0],
                     data[15:0], arg[1][15:0]);
            $display("FIGURE: recorded_fail_beat_tile%0d = %0d (target %0d)", arg[0], data[27:16],
                     arg[1][27:16]);
          end
          // arg3 bit 1: DIAG_CTX2 too, first_valid expected in bit 8. In a
          // fail walk every expected recorded fail is counted, and hit when
          // all three words equal the model's.
          if (arg[3][1]) begin
            logic [31:0] data2;
            host_rd(DiagCtx2Adr, data2);
            if (data2 !== {31'h0, arg[3][8]})
              error($sformatf(
                    "tile %0d DIAG_CTX2 0x%08h, model 0x%08h", arg[0], data2, {31'h0, arg[3][8]}));
            if (arg[3][3])
              $display(
                  "FIGURE: first_valid_tile%0d = %0d (target %0d)", arg[0], data2[0], arg[3][8]
              );
            if (walk_on && arg[3][8]) begin
              walk_total++;
              if (data === arg[1] && data1 === arg[2] && data2 === 32'h1) walk_hits++;
            end
          end
          if (arg[3][0]) begin
            campaign_total++;
            // Reported on the right tile with the model's first failing
            // pattern, beat and mask, and no report on a fault-free tile.
            if (arg[1][31] && fail_map_dut[arg[0]] && data === arg[1] &&
                data1[7:0] === arg[2][7:0] && !run_false_report)
              campaign_hits++;
          end
        end
        C_FIGURE: begin
          real share;
          share = (campaign_total == 0) ? 0.0 : 100.0 * campaign_hits / campaign_total;
          // arg1 bit 0: a count with no target, not the campaign's figure.
          if (!arg[1][0])
            $display("FIGURE: fault_campaign_located_pct = %0.1f (target %0d)", share, arg[0]);
          else
            $display(
                "FIGURE: campaign_run_located = %0d of %0d (no target)",
                campaign_hits,
                campaign_total
            );
          $display("INFO: %0d of %0d seeded faults located", campaign_hits, campaign_total);
          if (!arg[1][0] && (campaign_total == 0 || share < real'(arg[0])))
            error($sformatf("fault campaign figure %0.1f below %0d", share, arg[0]));
        end
        C_STROBECHK: begin
          logic [63:0] mask;
          mask = {arg[3], arg[2]};
          for (int tile = 0; tile < N_TILES; tile++) begin
            int want_shift;
            int want_capture;
            want_shift   = mask[tile] ? int'(arg[0] * arg[1]) : 0;
            want_capture = mask[tile] ? int'(arg[0]) : 0;
            if (strobe_shift[tile] != want_shift || strobe_capture[tile] != want_capture ||
                strobe_update[tile] != 0)
              error($sformatf(
                    "tile %0d strobes shift %0d capture %0d update %0d, expected %0d %0d 0",
                    tile,
                    strobe_shift[tile],
                    strobe_capture[tile],
                    strobe_update[tile],
                    want_shift,
                    want_capture
                    ));
          end
        end
        C_CASC: u_tiles.wire_fault(int'(arg[0]), int'(arg[1]), int'(arg[2]));
        C_PRINT: $display("INFO: cmd %0d at clock %0d", arg[0], edge_count);
        C_PISET: begin
          for (int tile = 0; tile < N_TILES; tile++) pi_val[tile] = PiW'(arg[0]);
          pi_fixed = arg[1][0];
        end
        C_STROBEOUT: begin
          logic [63:0] mask;
          mask = {arg[3], arg[2]};
          for (int tile = 0; tile < N_TILES; tile++) begin
            int want_shift;
            int want_other;
            want_shift = mask[tile] ? int'(arg[0] * arg[1]) : 0;
            want_other = mask[tile] ? int'(arg[0]) : 0;
            if (strobe_shift[tile] != want_shift || strobe_capture[tile] != want_other ||
                strobe_update[tile] != want_other)
              error($sformatf(
                    "tile %0d strobes shift %0d capture %0d update %0d, expected %0d %0d %0d",
                    tile,
                    strobe_shift[tile],
                    strobe_capture[tile],
                    strobe_update[tile],
                    want_shift,
                    want_other,
                    want_other
                    ));
          end
        end
        C_WIREMAP: begin
          if (arg[0] < WireMapBeats && arg[1] < 8) wire_map[8*arg[0]+arg[1]] = int'(arg[2]);
          else error("wire map entry out of range");
        end
        C_OUTCHK: begin
          logic [OUT_W-1:0] outs;
          outs = chip_out_bits[int'(arg[0])*OUT_W+:OUT_W];
          if ((outs & arg[2][OUT_W-1:0]) !== (arg[1][OUT_W-1:0] & arg[2][OUT_W-1:0]))
            error($sformatf(
                  "tile %0d outputs 0x%02h, model 0x%02h under mask 0x%02h",
                  arg[0],
                  outs,
                  arg[1][OUT_W-1:0],
                  arg[2][OUT_W-1:0]
                  ));
        end
        // Map the engine's report back to a wire: the one failing tile t in
        // FAIL_MAP receives pair (t - 1) mod N; its first failing beat and
        // mask name the input cells, hence the wires. Located when the pair
        // is arg0 and the wires are some of those in arg1 (a swap of two
        // wires can show one of them first).
        C_CASCLOC: begin
          int failing;
          int tile_hit;
          int pair;
          int beat;
          logic [31:0] wires;
          bit stray;
          bit located;
          failing = 0;
          tile_hit = -1;
          data = '0;
          data1 = '0;
          wires = '0;
          stray = 1'b0;
          located = 1'b0;
          pair = -1;
          beat = -1;
          for (int tile = 0; tile < N_TILES; tile++) begin
            if (fail_map_dut[tile]) begin
              failing++;
              tile_hit = tile;
            end
          end
          if (failing == 1) begin
            host_wr(REG_DIAG_INDEX, 32'(tile_hit));
            host_rd(REG_DIAG_CTX0, data);
            host_rd(REG_DIAG_CTX1, data1);
            beat = int'(data[27:16]);
            pair = (tile_hit + N_TILES - 1) % N_TILES;
            for (int lane = 0; lane < TAM_W; lane++) begin
              if (data1[lane]) begin
                if (beat >= WireMapBeats || wire_map[8*beat+lane] == 0) stray = 1'b1;
                else wires[wire_map[8*beat+lane]-1] = 1'b1;
              end
            end
            located = data[31] && !stray && pair == int'(arg[0]) && wires != 0 &&
                (wires & ~arg[1]) == 0;
          end
          casc_total++;
          if (located) casc_hits++;
          $display(
              "INFO: cascade fault on pair %0d->%0d wires 0x%0h: %0d failing tile(s), tile %0d first fail pattern %0d beat %0d mask 0x%02h -> pair %0d->%0d wires 0x%0h: %s",
              arg[0], (arg[0] + 1) % N_TILES, arg[1], failing, tile_hit, data[15:0], beat,
              data1[7:0], pair, (pair + 1) % N_TILES, wires, located ? "located" : "NOT located");
        end
        C_CASCFIG: begin
          // arg0: 0 the parallel (outward run) count, 1 the serial one.
          if (arg[0] == 0) begin
            $display("FIGURE: cascade_faults_located = %0d of %0d (target all)", casc_hits,
                     casc_total);
            if (casc_total == 0 || casc_hits != casc_total)
              error($sformatf("%0d of %0d cascade faults located", casc_hits, casc_total));
          end else begin
            $display("FIGURE: serial_cascade_faults_located = %0d of %0d (target all)", ser_hits,
                     ser_total);
            if (ser_total == 0 || ser_hits != ser_total)
              error($sformatf("%0d of %0d serial cascade faults located", ser_hits, ser_total));
          end
        end
        C_MEMSIZE: begin
          if (arg[0] != MEM_WORDS) begin
            $display("TEST FAILED: case memory of %0d words, testbench %0d", arg[0], MEM_WORDS);
            $fatal(1, "parameter mismatch");
          end
        end
        C_SERMAP: begin
          if (arg[0] < SerMapShifts && arg[1] < N_TILES) begin
            ser_map_tile[arg[0]] = int'(arg[1]);
            ser_map_wire[arg[0]] = int'(arg[2]);
          end else error("serial map entry out of range");
        end
        C_SERLOCCLR: begin
          for (int tile = 0; tile < N_TILES; tile++) ser_diff_wires[tile] = '0;
          ser_diff_stray = 1'b0;
        end
        // SER_DOUT of the scan part that began at shift arg0 of a chain-long
        // scan, arg1 bits, against the fault-free ring's bits arg2 on the
        // known bits arg3: each differing bit is a cascade input cell of a
        // tile, or a stray.
        C_SERDIFF: begin
          logic [31:0] diff;
          logic [31:0] wires;
          host_rd(REG_SER_DOUT, data);
          diff = (data ^ arg[2]) & arg[3];
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            if (diff[bit_index]) begin
              value = int'(arg[0]) + bit_index;
              if (bit_index >= int'(arg[1]) || value >= SerMapShifts || ser_map_wire[value] == 0)
                ser_diff_stray = 1'b1;
              else begin
                wires = ser_diff_wires[ser_map_tile[value]];
                wires[ser_map_wire[value]-1] = 1'b1;
                ser_diff_wires[ser_map_tile[value]] = wires;
              end
            end
          end
        end
        // Located when exactly one tile t received differing cascade bits,
        // nothing else differed, pair (t - 1) mod N is arg0 and the wires are
        // some of those in arg1.
        C_SERLOC: begin
          int failing;
          int tile_hit;
          int pair;
          bit located;
          string verdict;
          string strays;
          failing  = 0;
          tile_hit = -1;
          for (int tile = 0; tile < N_TILES; tile++) begin
            if (ser_diff_wires[tile] != 0) begin
              failing++;
              tile_hit = tile;
            end
          end
          pair = (tile_hit < 0) ? -1 : (tile_hit + N_TILES - 1) % N_TILES;
          located = failing == 1 && !ser_diff_stray && pair == int'(arg[0]) &&
              (ser_diff_wires[tile_hit] & ~arg[1]) == 0;
          ser_total++;
          verdict = "NOT located";
          if (located) begin
            ser_hits++;
            verdict = "located";
          end
          strays = "";
          if (ser_diff_stray) strays = " and other bits";
          $display(
              "INFO: serial: cascade fault on pair %0d->%0d wires 0x%0h: %0d tile(s) received wrong cascade bits%s, tile %0d wires 0x%0h -> pair %0d: %s",
              arg[0], (arg[0] + 1) % N_TILES, arg[1], failing, strays, tile_hit,
              (tile_hit < 0) ? 32'h0 : ser_diff_wires[tile_hit], pair, verdict);
        end
        // arg0: 1 starts the watch with every tile in mode arg1, 0 ends it
        // and checks that arg2 updates, arg3 clocks with a tile in an
        // intermediate clock and arg1 intermediate clocks summed over the
        // tiles were seen. The bypass registers are unknown until C_BYPASS.
        C_WATCH: begin
          if (arg[0][0]) begin
            for (int tile = 0; tile < N_TILES; tile++) begin
              watch_mode[tile] = tile_mode_e'(arg[1]);
              watch_transit_left[tile] = 0;
              bypass_known[tile] = 1'b0;
            end
            watch_clocks = 0;
            watch_transit_clocks = 0;
            watch_tile_transits = 0;
            watch_changes = 0;
            watch_q_count = 0;
            bypass_shifts = 0;
            chip_in_toggle = 1'b1;
            @(negedge clk);
            watch_on = 1'b1;
          end else begin
            @(negedge clk);
            watch_on = 1'b0;
            chip_in_toggle = 1'b0;
            value = 0;
            for (int tile = 0; tile < N_TILES; tile++) begin
              value += watch_transit_left[tile];
              bypass_known[tile] = 1'b0;
            end
            if (watch_q_count != 0 || value != 0) error("mode watch ended with a change pending");
            if (watch_changes != int'(arg[2]) || watch_transit_clocks != int'(arg[3]) ||
                watch_tile_transits != int'(arg[1]))
              error($sformatf(
                    "mode watch saw %0d updates, %0d intermediate clocks, %0d tile intermediate clocks, expected %0d, %0d and %0d",
                    watch_changes,
                    watch_transit_clocks,
                    watch_tile_transits,
                    arg[2],
                    arg[3],
                    arg[1]
                    ));
            $display(
                "INFO: mode watch: %0d clocks, %0d WIR updates, %0d intermediate clocks, %0d BYPASS shifts",
                watch_clocks, watch_changes, watch_transit_clocks, bypass_shifts);
            $display("FIGURE: mode_changes_watched = %0d (target %0d)", watch_changes, arg[2]);
            $display("FIGURE: intermediate_clocks = %0d (target %0d)", watch_transit_clocks,
                     arg[3]);
            $display("FIGURE: tile_intermediate_clocks = %0d (target %0d)", watch_tile_transits,
                     arg[1]);
            $display("FIGURE: mode_watch_clocks = %0d (every tile every clock)", watch_clocks);
          end
        end
        // A coming WIR update ends in mode arg0 after arg1 intermediate
        // clocks on every tile (queued in order).
        C_WATCHNEXT: begin
          if (watch_q_count == WatchQueue) error("mode watch queue full");
          else begin
            value = (watch_q_head + watch_q_count) % WatchQueue;
            for (int tile = 0; tile < N_TILES; tile++) begin
              watch_q_mode[value*N_TILES+tile]    = int'(arg[0]);
              watch_q_transit[value*N_TILES+tile] = int'(arg[1]);
            end
            watch_q_count++;
          end
        end
        // The last queued WIR update ends in mode arg1 after arg2
        // intermediate clocks on tile arg0.
        C_WATCHTILE: begin
          if (watch_q_count == 0) error("no queued WIR update to set a tile in");
          else if (arg[0] >= N_TILES) error("mode watch of a tile beyond N_TILES");
          else begin
            value = (watch_q_head + watch_q_count - 1) % WatchQueue;
            watch_q_mode[value*N_TILES+int'(arg[0])]    = int'(arg[1]);
            watch_q_transit[value*N_TILES+int'(arg[0])] = int'(arg[2]);
          end
        end
        // Tile arg0's bypass register holds arg1 (the model's value); with
        // arg2 bit 0 the watch's own tracking must already agree.
        C_BYPASS: begin
          if (!watch_on || arg[0] >= N_TILES) error("bypass register outside the mode watch");
          else begin
            value = int'(arg[0]);
            if (arg[2][0] && (!bypass_known[value] || bypass_expected[value] !== arg[1][TAM_W-1:0]))
              error($sformatf(
                    "tile %0d bypass register tracked as 0x%02h (known %0d), model 0x%02h",
                    value,
                    bypass_expected[value],
                    bypass_known[value],
                    arg[1][TAM_W-1:0]
                    ));
            bypass_expected[value] = arg[1][TAM_W-1:0];
            bypass_known[value] = 1'b1;
          end
        end
        // External WSC actions queued (arg0 the action, arg1 WSI, arg2 bit 0:
        // check WSO in that clock against arg3) and driven back to back.
        C_EXTPUSH: begin
          if (ext_q_count == ExtQueue) error("external action queue full");
          else begin
            ext_q_action[ext_q_count] = wsc_t'(arg[0][4:0]);
            ext_q_data[ext_q_count]   = arg[1][0];
            ext_q_check[ext_q_count]  = arg[2][0];
            ext_q_expect[ext_q_count] = arg[3][0];
            ext_q_count++;
          end
        end
        C_EXTRUN: begin
          int wrong;
          int first_wrong;
          wrong = 0;
          first_wrong = -1;
          for (int index = 0; index < ext_q_count; index++) begin
            ext_drive(ext_q_action[index], ext_q_data[index]);
            @(negedge clk);
            if (ext_q_check[index] && ext_wso !== ext_q_expect[index]) begin
              wrong++;
              if (first_wrong < 0) first_wrong = index;
            end
          end
          ext_idle();
          if (wrong != 0)
            error($sformatf(
                  "external sequence of %0d actions: %0d WSO bits differ from the model, first at action %0d",
                  ext_q_count,
                  wrong,
                  first_wrong
                  ));
          ext_q_count = 0;
        end
        C_WBRSET: begin
          if (arg[0] < N_TILES) begin
            upd_expected[arg[0]] = arg[1][OUT_W-1:0];
            incell_expected[arg[0]] = arg[2][IN_W-1:0];
          end else error("WBR values of a tile beyond N_TILES");
        end
        // One tile's shift, capture and update strobes since START.
        C_STROBETILE: begin
          value = int'(arg[0]);
          if (value >= N_TILES) error("strobe check of a tile beyond N_TILES");
          else if (strobe_shift[value] != int'(arg[1]) ||
                   strobe_capture[value] != int'(arg[2]) ||
                   strobe_update[value] != int'(arg[3]))
            error($sformatf(
                  "tile %0d strobes shift %0d capture %0d update %0d, expected %0d %0d %0d",
                  value,
                  strobe_shift[value],
                  strobe_capture[value],
                  strobe_update[value],
                  arg[1],
                  arg[2],
                  arg[3]
                  ));
        end
        C_CASCEXP: begin
          if (arg[0] < N_TILES) casc_expect[arg[0]] = arg[1];
          else error("cascade fault pair out of range");
        end
        // Several wire faults in one outward run: every failing tile t of
        // the tiles arg0/arg1 (low/high words) names pair (t - 1) mod N and
        // the wires of its first failing record. Each injected pair counts
        // as located when its receiving tile names exactly its wires or some
        // of them, and no considered tile names a pair without a fault.
        C_CASCLOCM: begin
          logic [63:0] consider;
          logic [N_TILES-1:0] hit;
          bit false_report;
          string verdict;
          consider = {arg[1], arg[0]};
          hit = '0;
          false_report = 1'b0;
          for (int tile = 0; tile < N_TILES; tile++) begin
            int pair;
            int beat;
            logic [31:0] wires;
            bit stray;
            pair = (tile + N_TILES - 1) % N_TILES;
            if (consider[tile] && fail_map_dut[tile]) begin
              host_wr(REG_DIAG_INDEX, 32'(tile));
              host_rd(REG_DIAG_CTX0, data);
              host_rd(REG_DIAG_CTX1, data1);
              beat  = int'(data[27:16]);
              wires = '0;
              stray = 1'b0;
              for (int lane = 0; lane < TAM_W; lane++) begin
                if (data1[lane]) begin
                  if (beat >= WireMapBeats || wire_map[8*beat+lane] == 0) stray = 1'b1;
                  else wires[wire_map[8*beat+lane]-1] = 1'b1;
                end
              end
              if (casc_expect[pair] == 0) false_report = 1'b1;
              else if (!stray && wires != 0 && (wires & ~casc_expect[pair]) == 0) hit[pair] = 1'b1;
              $display(
                  "INFO: tile %0d failed first in pattern %0d beat %0d mask 0x%02h -> pair %0d->%0d wires 0x%0h (injected 0x%0h)",
                  tile, data[15:0], beat, data1[7:0], pair, tile, wires, casc_expect[pair]);
            end
          end
          for (int pair = 0; pair < N_TILES; pair++) begin
            if (casc_expect[pair] != 0) begin
              casc_total++;
              verdict = "NOT located";
              if (hit[pair] && !false_report) begin
                casc_hits++;
                verdict = "located";
              end
              $display("INFO: cascade fault on pair %0d->%0d wires 0x%0h: %s", pair,
                       (pair + 1) % N_TILES, casc_expect[pair], verdict);
            end
          end
          if (false_report) $display("INFO: a tile named a pair without a fault");
          for (int pair = 0; pair < N_TILES; pair++) casc_expect[pair] = '0;
        end
        C_EXTACT: begin
          repeat (arg[2]) ext_drive(wsc_t'(arg[0][4:0]), arg[1][0]);
          ext_idle();
        end
        C_EXTSCAN: ext_scan(arg[0], int'(arg[1]), arg[2], arg[3]);
        // Fail walk: arg0 1 starts counting the recorded fails the contexts
        // list, 0 ends it, prints the figure and wants arg1 of them, all hit.
        C_WALKFIG: begin
          if (arg[0][0]) begin
            walk_on = 1'b1;
            walk_total = 0;
            walk_hits = 0;
          end else begin
            walk_on = 1'b0;
            $display("FIGURE: fail_walk_entries_listed = %0d of %0d (target %0d)", walk_hits,
                     walk_total, arg[1]);
            if (walk_total != int'(arg[1]) || walk_hits != walk_total)
              error($sformatf(
                    "fail walk listed %0d of %0d fails, the model has %0d",
                    walk_hits,
                    walk_total,
                    arg[1]
                    ));
          end
        end
        C_EXTWSOCHK: ext_wso_check = arg[0][0];
        C_SERMARK: serial_action_mark = serial_action_count;
        C_NOSER: begin
          if (serial_action_count != serial_action_mark)
            error($sformatf(
                  "%0d serial control clocks after a refused command",
                  serial_action_count - serial_action_mark
                  ));
        end
        C_WRSTNMARK: begin
          wrstn_low_clocks = 0;
          wrstn_first_edge = -1;
          wrstn_last_edge  = -1;
        end
        // WRSTN low for arg0 clocks in one pulse, starting no earlier than the
        // clock after the run's end edge (the rising edge of irq_o) and at most
        // arg1 clocks later: every slot in flight is sampled in INTEST.
        C_WRSTNCHK: begin
          if (wrstn_low_clocks != int'(arg[0]) ||
              wrstn_last_edge - wrstn_first_edge + 1 != longint'(arg[0]))
            error($sformatf(
                  "WRSTN low %0d clocks from edge %0d to %0d, expected one pulse of %0d",
                  wrstn_low_clocks,
                  wrstn_first_edge,
                  wrstn_last_edge,
                  arg[0]
                  ));
          if (wrstn_first_edge < irq_rise_edge)
            error($sformatf(
                  "WRSTN low from edge %0d, before the run's end edge %0d",
                  wrstn_first_edge,
                  irq_rise_edge
                  ));
          else if (wrstn_first_edge > irq_rise_edge + longint'(arg[1]))
            error($sformatf(
                  "WRSTN low from edge %0d, %0d clocks after the run's end edge",
                  wrstn_first_edge,
                  wrstn_first_edge - irq_rise_edge
                  ));
          $display("INFO: cmd %0d: run end edge %0d, WRSTN low from edge %0d for %0d clocks",
                   cmd_index, irq_rise_edge, wrstn_first_edge, wrstn_low_clocks);
        end
        // The last write went to offset arg0 and was accepted after the run's
        // end edge while the WRSTN pulse of the soft reset had not ended.
        C_AFTEREND: begin
          if (last_write_adr != arg[0][7:0])
            error($sformatf("last write to 0x%02h, expected 0x%02h", last_write_adr, arg[0]));
          if (last_write_edge <= irq_rise_edge || wrstn_first_edge < 0 ||
              last_write_edge > wrstn_last_edge + 1)
            error($sformatf(
                  "write of 0x%02h accepted at edge %0d: not between the end edge %0d and the end of WRSTN (edge %0d)",
                  arg[0][7:0],
                  last_write_edge,
                  irq_rise_edge,
                  wrstn_last_edge + 1
                  ));
          $display("INFO: cmd %0d: write of 0x%02h accepted %0d clocks after the run end edge",
                   cmd_index, arg[0][7:0], last_write_edge - irq_rise_edge);
        end
        C_STALLBURST: begin
          if (burst_count == MaxBursts) error("more STALL bursts than the testbench holds");
          else begin
            burst_edge[burst_count]   = longint'(arg[0]);
            burst_clocks[burst_count] = int'(arg[1]);
            burst_count++;
          end
        end
        // A write accepted at edge E0 + arg2 exactly: the host presents a
        // request in the clock after the next rising edge, and the control
        // slave does not stall during a run.
        C_WRAT: begin
          longint target;
          target = start_edge + longint'(arg[2]);
          @(negedge clk);
          if (edge_count > target - 2)
            error($sformatf("timed write to 0x%02h: edge %0d already past", arg[0], arg[2]));
          while (edge_count < target - 2) @(negedge clk);
          host_wr(arg[0][7:0], arg[1]);
          if (last_write_edge != target || last_write_adr != arg[0][7:0])
            error($sformatf(
                  "timed write to 0x%02h accepted at E0 + %0d, not E0 + %0d",
                  arg[0],
                  last_write_edge - start_edge,
                  arg[2]
                  ));
        end
        C_STALLS: begin
          host_rd(REG_STALL_CYCLES, data);
          if (data != arg[0]) error($sformatf("STALL_CYCLES %0d, expected %0d", data, arg[0]));
        end
        // The pattern memory holds back byte address arg0 in the next run and
        // releases it at the falling edge before edge E0 + arg1 (0: not
        // during the run), as an ERR with arg2 bit 0, else as an ACK.
        C_HOLD: begin
          hold_live = 1'b1;
          hold_start_count = start_count;
          hold_addr = arg[0];
          hold_release = longint'(arg[1]);
          hold_as_err = arg[2][0];
          hold_accept_edge = -1;
          hold_resp_edge = -1;
          hold_resp_cyc = 1'b0;
          u_mem.hang_en = 1'b1;
          u_mem.hang_addr = arg[0];
        end
        // Bench timing of the held record: with arg0 not 0, its request was
        // accepted by the release edge and the engine sampled its response at
        // edge E0 + arg0; with arg1 bit 0 a missing response passes where CYC
        // was already low in that clock (the specification lets CYC fall
        // there). Then the memory answers normally again.
        C_HOLDCHK: begin
          if (arg[0] != 0) begin
            if (hold_resp_edge < 0 && arg[1][0] && !hold_resp_cyc)
              $display(
                  "INFO: cmd %0d: CYC low in the clock ending at E0 + %0d: no response there",
                  cmd_index,
                  arg[0]
              );
            else if (hold_accept_edge < 0 || hold_accept_edge > start_edge + hold_release ||
                     hold_resp_edge != start_edge + longint'(arg[0]))
              error($sformatf(
                    "bench timing: held record 0x%08h accepted at E0 + %0d, response sampled at E0 + %0d, wanted by E0 + %0d and at E0 + %0d",
                    hold_addr,
                    hold_accept_edge - start_edge,
                    hold_resp_edge - start_edge,
                    hold_release,
                    arg[0]
                    ));
          end
          hold_live = 1'b0;
          u_mem.hang_en = 1'b0;
          u_mem.err_en = 1'b0;
        end
        // Pin reset asserted in the clock ending at edge E0 + arg0 (at the
        // falling edge before it) for arg1 clocks; the run must still be
        // busy then.
        C_PINRESETAT: begin
          longint target;
          target = start_edge + longint'(arg[0]);
          @(negedge clk);
          if (edge_count > target - 1)
            error($sformatf("timed pin reset: edge E0 + %0d already past", arg[0]));
          while (edge_count < target - 1) @(negedge clk);
          if (irq === 1'b1 || irq_rise_edge >= start_edge)
            error($sformatf("the run ended before the pin reset at E0 + %0d", arg[0]));
          rst_n = 1'b0;
          repeat (arg[1]) @(negedge clk);
          rst_n = 1'b1;
          repeat (4) @(posedge clk);
        end
        default: begin
          $display("TEST FAILED: cmd %0d: unknown command %0d", cmd_index, op);
          $fatal(1, "bad script");
        end
      endcase
    end
    if (!found_end) error("script has no END");
  endtask

  initial begin
    int seed;
    // Reset falls after time 0, so the asynchronous reset acts on the random
    // initial state before the first clock edge, as it would on silicon.
    rst_n = 1'b1;
    ext_wsc = WSC_IDLE;
    ext_wsi = 1'b0;
    tam_fwd = '0;
    tam_ret = 2'(TAM_LATENCY);
    chain_len = '0;
    excl_in = '0;
    pi_val = '0;
    fail_map_dut = '0;
    run_false_report = 1'b0;
    u_tiles.clear_faults();
    for (int tile = 0; tile < N_TILES; tile++) begin
      mode_expected[tile] = MODE_NORMAL;
      watch_mode[tile] = MODE_NORMAL;
      watch_next[tile] = MODE_NORMAL;
      watch_transit_left[tile] = 0;
      bypass_expected[tile] = '0;
      bypass_known[tile] = 1'b0;
      upd_expected[tile] = OutSafe;
      incell_expected[tile] = '0;
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("watchdog=%d", seed)) watchdog_edges = seed;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir=<folder> given");
      $fatal(1, "no rundir");
    end
    for (int i = 0; i < 5 * ScriptCmds; i++) script[i] = 'x;
    for (int i = 0; i < WireMapBeats * 8; i++) wire_map[i] = 0;
    for (int i = 0; i < SerMapShifts; i++) begin
      ser_map_wire[i] = 0;
      ser_map_tile[i] = 0;
    end
    for (int tile = 0; tile < N_TILES; tile++) begin
      ser_diff_wires[tile] = '0;
      casc_expect[tile] = '0;
    end
    $readmemh({rundir, "/script.hex"}, script);
    u_mem.base = 32'h0;
    u_mem.load({rundir, "/mem.hex"});
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run_script();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "top-level test failed");
    end
  end

endmodule

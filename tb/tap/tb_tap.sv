// Unit testbench of herd_tam_tap: a pin-level tester, the clock-accurate
// reference model compared at every clock, a behavioural wrapper chain on the
// WSC port, a pad boundary-scan register on the bsr port and a Wishbone slave
// behind the bridge. Directed phases, then random ones on the seed.
module tb_tap
  import herd_tam_pkg::*;
  import tap_tb_pkg::*;
#(
    parameter int          IR_W         = 4,
    parameter logic [31:0] IDCODE_VALUE = 32'h1485_4001,
    parameter int          CHAIN_BITS   = 12,
    parameter int          PAD_BITS     = 10
);

  localparam int MaxBits = 512;
  localparam int CtlDrW = 46;
  localparam int MaxErrors = 30;
  localparam logic [IR_W-1:0] OpExtest = IR_W'(8'h00);
  localparam logic [IR_W-1:0] OpSample = IR_W'(8'h01);
  localparam logic [IR_W-1:0] OpIdcode = IR_W'(8'h02);
  localparam logic [IR_W-1:0] OpWirScan = IR_W'(8'h04);
  localparam logic [IR_W-1:0] OpWdrScan = IR_W'(8'h05);
  localparam logic [IR_W-1:0] OpCtlAccess = IR_W'(8'h06);
  localparam logic [IR_W-1:0] OpBypass = '1;
  localparam logic [IR_W-1:0] IrCapture = IR_W'(8'h01);
  // Bridge status bits as CTL_ACCESS captures them.
  localparam int StDone = 1;
  localparam int StAck = 2;
  localparam int StErr = 3;
  localparam int StTimeout = 4;
  localparam int StBusy = 5;
  localparam int StRefused = 6;
  localparam int StShort = 7;

  logic clk;
  logic rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_oe;
  wsc_t wsc;
  logic wsi;
  logic wso;
  logic bsr_select;
  logic bsr_extest;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_si;
  logic bsr_so;
  logic ctl_cyc;
  logic ctl_stb;
  logic ctl_we;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_dat_w;
  logic [31:0] ctl_dat_r;
  logic [3:0] ctl_sel;
  logic ctl_ack;
  logic ctl_err;
  logic ctl_stall;
  // The slave's side of the bus; the bench can answer in its place (below).
  logic slave_cyc;
  logic slave_stb;
  logic [31:0] slave_dat;
  logic slave_ack;
  logic slave_err;
  logic slave_stall;
  // The TAP's inputs as it sees them: half a clock after the edge that
  // launched them, so that a path from an input to an output through logic
  // alone shows as an output change between clk edges (the chapter: every
  // output is a flop output). Sampled at the next edge, they are unchanged.
  localparam int InputDelay = 4;
  logic wso_late;
  logic bsr_so_late;
  logic [31:0] ctl_dat_late;
  logic ctl_ack_late;
  logic ctl_err_late;
  logic ctl_stall_late;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  herd_tam_tap #(
      .IR_W        (IR_W),
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tck_i        (tck),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .trst_n_i     (trst_n),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .wsc_o        (wsc),
      .wsi_o        (wsi),
      .wso_i        (wso_late),
      .bsr_select_o (bsr_select),
      .bsr_extest_o (bsr_extest),
      .bsr_capture_o(bsr_capture),
      .bsr_shift_o  (bsr_shift),
      .bsr_update_o (bsr_update),
      .bsr_si_o     (bsr_si),
      .bsr_so_i     (bsr_so_late),
      .ctl_cyc_o    (ctl_cyc),
      .ctl_stb_o    (ctl_stb),
      .ctl_we_o     (ctl_we),
      .ctl_adr_o    (ctl_adr),
      .ctl_dat_o    (ctl_dat_w),
      .ctl_sel_o    (ctl_sel),
      .ctl_dat_i    (ctl_dat_late),
      .ctl_ack_i    (ctl_ack_late),
      .ctl_err_i    (ctl_err_late),
      .ctl_stall_i  (ctl_stall_late)
  );

  assign #InputDelay wso_late = wso;
  assign #InputDelay bsr_so_late = bsr_so;
  assign #InputDelay ctl_dat_late = ctl_dat_r;
  assign #InputDelay ctl_ack_late = ctl_ack;
  assign #InputDelay ctl_err_late = ctl_err;
  assign #InputDelay ctl_stall_late = ctl_stall;

  tap_pin_driver #(
      .MAX_BITS(MaxBits)
  ) u_drv (
      .clk     (clk),
      .tck_o   (tck),
      .tms_o   (tms),
      .tdi_o   (tdi),
      .trst_n_o(trst_n),
      .tdo_i   (tdo),
      .tdo_en_i(tdo_oe)
  );

  tap_ref_model #(
      .IR_W        (IR_W),
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .tck_i        (tck),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .trst_n_i     (trst_n),
      .wso_i        (wso_late),
      .bsr_so_i     (bsr_so_late),
      .ctl_dat_i    (ctl_dat_late),
      .ctl_ack_i    (ctl_ack_late),
      .ctl_err_i    (ctl_err_late),
      .ctl_stall_i  (ctl_stall_late),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .wsc_o        (wsc),
      .wsi_o        (wsi),
      .bsr_select_o (bsr_select),
      .bsr_extest_o (bsr_extest),
      .bsr_capture_o(bsr_capture),
      .bsr_shift_o  (bsr_shift),
      .bsr_update_o (bsr_update),
      .bsr_si_o     (bsr_si),
      .ctl_cyc_o    (ctl_cyc),
      .ctl_stb_o    (ctl_stb),
      .ctl_we_o     (ctl_we),
      .ctl_adr_o    (ctl_adr),
      .ctl_dat_o    (ctl_dat_w),
      .ctl_sel_o    (ctl_sel),
      .dut_state_i  (u_dut.ctrl_state)
  );

  // The engine's control slave is 8-bit addressed; this slave holds 64 words.
  wb_pattern_mem #(
      .WORDS(64)
  ) u_slave (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_i  (slave_cyc),
      .stb_i  (slave_stb),
      .we_i   (ctl_we),
      .adr_i  ({24'h0, ctl_adr}),
      .sel_i  (ctl_sel),
      .dat_i  (ctl_dat_w),
      .dat_o  (slave_dat),
      .ack_o  (slave_ack),
      .err_o  (slave_err),
      .stall_o(slave_stall)
  );

  // The bench's own responder, for the answers a registered slave cannot
  // give: ACK or ERR in the clock that presents the request (accepted and
  // answered at one edge), stray ACK or ERR with CYC low, STALL held, and an
  // ACK at the very edge of a TAP step (the falling step in Update-DR or the
  // rising step that leaves Capture-DR, as the model decodes them from the
  // pins). While own_resp is set the slave sees no cycle. Switched only with
  // the bridge idle.
  bit own_resp = 1'b0;
  bit own_ack_at_request = 1'b0;
  bit own_err_at_request = 1'b0;
  bit own_ack_at_update = 1'b0;
  bit own_ack_at_capture = 1'b0;
  logic own_ack_force = 1'b0;
  logic own_err_force = 1'b0;
  logic own_stall_force = 1'b0;
  logic [31:0] own_rdata = 32'h0;
  logic own_update_step;
  logic own_capture_step;

  assign own_update_step = u_ref.fall && !u_ref.reset_cond && (u_ref.state == TAP_UPDATE_DR);
  assign own_capture_step = u_ref.rise && !u_ref.reset_cond && (u_ref.state == TAP_CAPTURE_DR);
  assign slave_cyc = ctl_cyc & ~own_resp;
  assign slave_stb = ctl_stb & ~own_resp;
  assign ctl_dat_r = own_resp ? own_rdata : slave_dat;
  assign ctl_ack = own_resp ? (own_ack_force | (own_ack_at_request & ctl_cyc & ctl_stb) |
                               (own_ack_at_update & own_update_step) |
                               (own_ack_at_capture & own_capture_step)) : slave_ack;
  assign ctl_err = own_resp ? (own_err_force | (own_err_at_request & ctl_cyc & ctl_stb)) : slave_err;
  assign ctl_stall = own_resp ? own_stall_force : slave_stall;

  // ---------------------------------------------------------------------------
  // Behavioural wrapper chain (WIR and data-register views) and pad register
  // ---------------------------------------------------------------------------
  // Bit CHAIN_BITS-1 is next to WSI, bit 0 drives WSO: the bit shifted in at
  // shift j of a chain-long scan ends in bit j.
  logic [CHAIN_BITS-1:0] chain_q;
  logic [CHAIN_BITS-1:0] chain_wir_upd;
  logic [CHAIN_BITS-1:0] chain_dr_upd;
  logic [CHAIN_BITS-1:0] chain_wir_cap;
  logic [CHAIN_BITS-1:0] chain_dr_cap;
  logic [PAD_BITS-1:0] pad_q;
  logic [PAD_BITS-1:0] pad_upd;
  logic [PAD_BITS-1:0] pad_cap;
  int chain_captures = 0;
  int chain_shifts = 0;
  int chain_updates = 0;
  int pad_captures = 0;
  int pad_shifts = 0;
  int pad_updates = 0;

  assign wso = chain_q[0];
  assign bsr_so = pad_q[0];

  always @(posedge clk) begin
    if (wsc.wrstn === 1'b0) begin
      chain_wir_upd <= '0;
    end else if (wsc.capture_wr === 1'b1) begin
      chain_q <= wsc.select_wir ? chain_wir_cap : chain_dr_cap;
      chain_captures++;
    end else if (wsc.shift_wr === 1'b1) begin
      chain_q <= {wsi, chain_q[CHAIN_BITS-1:1]};
      chain_shifts++;
    end else if (wsc.update_wr === 1'b1) begin
      if (wsc.select_wir) chain_wir_upd <= chain_q;
      else chain_dr_upd <= chain_q;
      chain_updates++;
    end
    if (bsr_capture === 1'b1) begin
      pad_q <= pad_cap;
      pad_captures++;
    end else if (bsr_shift === 1'b1) begin
      pad_q <= {bsr_si, pad_q[PAD_BITS-1:1]};
      pad_shifts++;
    end else if (bsr_update === 1'b1) begin
      pad_upd <= pad_q;
      pad_updates++;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors: enables one clock long and exclusive, outputs known, TDO 0
  // while disabled, the clock of each WSC strobe
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint clk_edges = 0;
  longint watchdog_edges = 2000000;
  logic [5:0] enables_prev = '0;
  longint last_capture_wr_edge = -1;
  longint last_shift_wr_edge = -1;
  longint last_update_wr_edge = -1;
  longint last_wsc_strobe_edge = -1;
  int min_wsc_gap = 1000;
  bit gap_check = 1'b0;
  // At the limit (2 clocks a phase) each WSC capture or shift strobe is high
  // in the clock after R = S + 2, S the first edge after the rising pin.
  bit timing_check = 1'b0;
  string phase_name = "reset";
  // Clocks with CYC high, for the length of one transfer.
  int cyc_clocks = 0;
  // The last 64 clocks of the serial-port outputs, indexed by clk edge, for
  // the clock-by-clock comparison with the chapter's scan example.
  localparam int TraceDepth = 64;
  logic [15:0] trace[TraceDepth];

  always @(negedge clk) begin
    trace[clk_edges%TraceDepth] = {
      wsc.capture_wr,
      wsc.shift_wr,
      wsc.update_wr,
      wsi,
      wso,
      bsr_capture,
      bsr_shift,
      bsr_update,
      bsr_si,
      bsr_so,
      tdo_oe,
      tdo,
      wsc.select_wir,
      wsc.wrstn,
      bsr_select,
      bsr_extest
    };
  end

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: %s: %s", phase_name, what);
  endtask

  always @(posedge clk) clk_edges <= clk_edges + 1;

  // The monitors start at the first reset: from a random initial state a
  // simulator may see a falling clk edge at time 0, before any reset.
  bit reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen = 1'b1;

  always @(negedge clk) begin
    logic [5:0] enables;
    if (clk_edges > watchdog_edges) begin
      $display("TEST FAILED: watchdog after %0d clocks in %s", clk_edges, phase_name);
      $fatal(1, "watchdog");
    end
    if (rst_n === 1'b1 && reset_seen) begin
      enables = {wsc.capture_wr, wsc.shift_wr, wsc.update_wr, bsr_capture, bsr_shift, bsr_update};
      if ($isunknown(
              tdo
          ) || $isunknown(
              tdo_oe
          ) || $isunknown(
              wsc
          ) || $isunknown(
              bsr_select
          ) || $isunknown(
              bsr_extest
          ) || $isunknown(
              bsr_capture
          ) || $isunknown(
              bsr_shift
          ) || $isunknown(
              bsr_update
          ) || $isunknown(
              ctl_cyc
          ) || $isunknown(
              ctl_stb
          ))
        error($sformatf(
              "an output of the TAP is unknown at clk edge %0d: tdo %b oe %b wsc %b bsr %b%b%b%b%b cyc %b stb %b",
              clk_edges,
              tdo,
              tdo_oe,
              wsc,
              bsr_select,
              bsr_extest,
              bsr_capture,
              bsr_shift,
              bsr_update,
              ctl_cyc,
              ctl_stb
              ));
      if ((enables & enables_prev) != 0)
        error($sformatf("an enable longer than one clock (0x%02h)", enables));
      if ($countones(enables[5:3]) > 1 || $countones(enables[2:0]) > 1)
        error($sformatf("capture, shift and update together (0x%02h)", enables));
      if (tdo_oe === 1'b0 && tdo !== 1'b0) error("TDO not 0 while disabled");
      if (ctl_stb && !ctl_cyc) error("STB without CYC");
      if (enables[5:3] != 0) begin
        if (gap_check && last_wsc_strobe_edge >= 0 &&
            clk_edges - last_wsc_strobe_edge - 1 < longint'(min_wsc_gap))
          min_wsc_gap = int'(clk_edges - last_wsc_strobe_edge - 1);
        last_wsc_strobe_edge = clk_edges;
      end
      if (wsc.capture_wr) begin
        last_capture_wr_edge = clk_edges;
        if (timing_check && last_capture_wr_edge != u_drv.last_rise_edge + 3)
          error($sformatf(
                "CaptureWR in the clock after edge %0d, expected %0d (rising TCK pin after edge %0d)",
                clk_edges,
                u_drv.last_rise_edge + 3,
                u_drv.last_rise_edge
                ));
      end
      if (wsc.shift_wr) begin
        last_shift_wr_edge = clk_edges;
        if (timing_check && last_shift_wr_edge != u_drv.last_rise_edge + 3)
          error($sformatf(
                "ShiftWR in the clock after edge %0d, expected %0d (rising TCK pin after edge %0d)",
                clk_edges,
                u_drv.last_rise_edge + 3,
                u_drv.last_rise_edge
                ));
      end
      if (wsc.update_wr) begin
        last_update_wr_edge = clk_edges;
        if (timing_check && last_update_wr_edge != u_drv.last_fall_edge + 3)
          error($sformatf(
                "UpdateWR in the clock after edge %0d, expected %0d (falling TCK pin after edge %0d)",
                clk_edges,
                u_drv.last_fall_edge + 3,
                u_drv.last_fall_edge
                ));
      end
      // The pad register's enables, with the same timing.
      if (timing_check && (bsr_capture || bsr_shift) && clk_edges != u_drv.last_rise_edge + 3)
        error($sformatf(
              "pad capture or shift in the clock after edge %0d, expected %0d",
              clk_edges,
              u_drv.last_rise_edge + 3
              ));
      if (timing_check && bsr_update && clk_edges != u_drv.last_fall_edge + 3)
        error($sformatf(
              "pad update in the clock after edge %0d, expected %0d",
              clk_edges,
              u_drv.last_fall_edge + 3
              ));
      if (ctl_cyc === 1'b1) cyc_clocks++;
      enables_prev = enables;
    end else begin
      enables_prev = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Step monitors, on from the first reset in every phase, also beyond the TCK
  // limit where the model comparison is off: they take the rising and falling
  // steps and the reset condition from the model, which decodes them from the
  // pins alone. TDO and its enable change only at a falling step or under the
  // reset condition; capture and shift enables follow a rising step, update
  // enables a falling one; WSI and the pad serial input change only with their
  // shift enable; the instruction's selects change only at a falling step or
  // in Test-Logic-Reset (WRSTN low); CYC rises only at a falling step and the
  // request fields change only at that issue edge; no output changes between
  // clk edges.
  // ---------------------------------------------------------------------------
  bit step_check = 1'b0;
  bit step_rst_prev = 1'b0;
  logic step_rise_before = 1'b0;
  logic step_fall_before = 1'b0;
  logic step_reset_before = 1'b0;
  logic step_wrstn_before = 1'b0;
  logic [1:0] step_tdo_prev = '0;
  logic step_wsi_prev = 1'b0;
  logic step_bsr_si_prev = 1'b0;
  logic [2:0] step_sel_prev = '0;
  logic step_cyc_prev = 1'b0;
  logic [44:0] step_req_prev = '0;
  int cyc_rises = 0;
  int stb_clocks = 0;
  time last_edge_time = 0;

  always @(posedge clk) last_edge_time = $time;

  always @(tdo, tdo_oe, wsc, wsi, bsr_select, bsr_extest, bsr_capture, bsr_shift, bsr_update,
           bsr_si, ctl_cyc, ctl_stb, ctl_we, ctl_adr, ctl_dat_w, ctl_sel) begin
    if (step_check && rst_n === 1'b1 && $time != last_edge_time)
      error($sformatf("an output changed between clk edges (time %0t)", $time));
  end

  always @(negedge clk) begin
    logic cyc_rise;
    cyc_rise = ctl_cyc === 1'b1 && step_cyc_prev === 1'b0;
    if (step_check && rst_n === 1'b1 && step_rst_prev) begin
      if ({tdo, tdo_oe} !== step_tdo_prev && !(step_fall_before || step_reset_before))
        error($sformatf(
              "TDO or its enable changed at clk edge %0d without a falling step", clk_edges));
      if ((wsc.capture_wr || wsc.shift_wr || bsr_capture || bsr_shift) && !step_rise_before)
        error($sformatf(
              "a capture or shift enable after clk edge %0d without a rising step", clk_edges));
      if ((wsc.update_wr || bsr_update) && !step_fall_before)
        error($sformatf("an update enable after clk edge %0d without a falling step", clk_edges));
      if (wsi !== step_wsi_prev && wsc.shift_wr !== 1'b1)
        error($sformatf("wsi_o changed at clk edge %0d without ShiftWR", clk_edges));
      if (bsr_si !== step_bsr_si_prev && bsr_shift !== 1'b1)
        error($sformatf("bsr_si_o changed at clk edge %0d without a pad shift", clk_edges));
      if ({wsc.select_wir, bsr_select, bsr_extest} !== step_sel_prev &&
          !(step_fall_before || !step_wrstn_before))
        error($sformatf(
              "an instruction select changed at clk edge %0d outside Update-IR and Test-Logic-Reset",
              clk_edges
              ));
      if (cyc_rise) begin
        cyc_rises++;
        if (!step_fall_before)
          error($sformatf("CYC rose at clk edge %0d without a falling step", clk_edges));
      end
      if ({ctl_we, ctl_adr, ctl_dat_w, ctl_sel} !== step_req_prev && !cyc_rise)
        error($sformatf("the request fields changed at clk edge %0d outside an issue", clk_edges));
    end
    if (ctl_stb === 1'b1) stb_clocks++;
    step_tdo_prev = {tdo, tdo_oe};
    step_wsi_prev = wsi;
    step_bsr_si_prev = bsr_si;
    step_sel_prev = {wsc.select_wir, bsr_select, bsr_extest};
    step_cyc_prev = ctl_cyc;
    step_req_prev = {ctl_we, ctl_adr, ctl_dat_w, ctl_sel};
    step_rise_before = u_ref.rise;
    step_fall_before = u_ref.fall;
    step_reset_before = u_ref.reset_cond;
    step_wrstn_before = wsc.wrstn;
    step_rst_prev = (rst_n === 1'b1);
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic pin_reset(input bit tck_high);
    u_ref.check_en = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    u_drv.tck_o = tck_high;
    u_drv.tms_o = 1'b1;
    u_drv.state = TAP_TEST_LOGIC_RESET;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    u_ref.check_en = 1'b1;
    // A TCK pin high at the release gives no rising strobe.
    repeat (6) @(posedge clk);
    u_drv.tck_o = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic set_phases(input int low, input int high);
    u_drv.phase_min = low;
    u_drv.phase_max = high;
  endtask

  task automatic load_ir(input logic [IR_W-1:0] opcode);
    u_drv.scan_ir(IR_W, MaxBits'(opcode));
    if (u_drv.scan_tdo[IR_W-1:0] !== IrCapture)
      error($sformatf("IR captured 0x%0h, expected 0x%0h", u_drv.scan_tdo[IR_W-1:0], IrCapture));
  endtask

  // IDCODE from Test-Logic-Reset or Run-Test/Idle with the IR at its reset
  // value, then eight bits of TDI behind it.
  task automatic check_idcode(input string route);
    logic [MaxBits-1:0] data_in;
    data_in = MaxBits'({$urandom, $urandom});
    u_drv.scan_dr(40, data_in);
    if (u_drv.scan_tdo[31:0] !== IDCODE_VALUE)
      error(
          $sformatf(
          "IDCODE after %s read 0x%08h, expected 0x%08h", route, u_drv.scan_tdo[31:0], IDCODE_VALUE
          ));
    if (u_drv.scan_tdo[39:32] !== data_in[7:0])
      error($sformatf("IDCODE register after %s does not pass TDI on", route));
    $display("INFO: IDCODE 0x%08h after %s", u_drv.scan_tdo[31:0], route);
  endtask

  // One CTL_ACCESS scan from Run-Test/Idle: 46 bits in, the captured status
  // and read data out.
  task automatic ctl_scan(input bit req, input bit write, input logic [3:0] sel,
                          input logic [7:0] adr, input logic [31:0] wdata,
                          output logic [CtlDrW-1:0] captured);
    logic [CtlDrW-1:0] request;
    request = {wdata, adr, sel, write, req};
    u_drv.scan_dr(CtlDrW, MaxBits'(request));
    captured = u_drv.scan_tdo[CtlDrW-1:0];
  endtask

  task automatic ctl_expect(input string what, input logic [CtlDrW-1:0] captured,
                            input logic [7:0] status, input logic [31:0] rdata);
    logic [CtlDrW-1:0] want;
    want = {rdata, 6'b0, status};
    if (captured !== want)
      error($sformatf(
            "%s: CTL_ACCESS captured status 0x%02h rdata 0x%08h, expected 0x%02h 0x%08h",
            what,
            captured[7:0],
            captured[45:14],
            status,
            rdata
            ));
  endtask

  function automatic logic [6:0] st(input bit done, input bit ack, input bit err, input bit timeout,
                                    input bit busy, input bit refused);
    logic [6:0] value;
    value = '0;
    value[StDone] = done;
    value[StAck] = ack;
    value[StErr] = err;
    value[StTimeout] = timeout;
    value[StBusy] = busy;
    value[StRefused] = refused;
    return value;
  endfunction

  // The captured status with SHORT.
  function automatic logic [7:0] st_short(input bit done, input bit ack, input bit err,
                                          input bit timeout, input bit busy, input bit refused,
                                          input bit short_scan);
    logic [7:0] value;
    value = {1'b0, st(done, ack, err, timeout, busy, refused)};
    value[StShort] = short_scan;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic phase_reset_routes();
    phase_name = "reset routes";
    if (tdo !== 1'b0 || tdo_oe !== 1'b0 || wsc.wrstn !== 1'b0 || ctl_cyc !== 1'b0)
      error("outputs after rst_n not at their reset values");
    check_idcode("rst_n");
    load_ir(OpBypass);
    u_drv.pulse_trst(3);
    repeat (4) @(posedge clk);
    if (wsc.wrstn !== 1'b0) error("WRSTN not low after TRST_N");
    check_idcode("TRST_N");
    load_ir(OpSample);
    u_drv.goto_state(TAP_PAUSE_DR);
    u_drv.reset_by_tms();
    repeat (4) @(posedge clk);
    if (wsc.wrstn !== 1'b0) error("WRSTN not low after five TMS-high TCKs");
    check_idcode("five TMS-high TCKs");
  endtask

  // IR capture value, then every opcode: its register's length and capture
  // value (BYPASS for every undefined one).
  task automatic phase_opcodes();
    logic [MaxBits-1:0] data_in;
    int length;
    phase_name = "opcodes";
    data_in = MaxBits'({$urandom, $urandom});
    u_drv.scan_ir(IR_W + 6, data_in);
    if (u_drv.scan_tdo[IR_W-1:0] !== IrCapture)
      error($sformatf("IR capture 0x%0h, expected 0x%0h", u_drv.scan_tdo[IR_W-1:0], IrCapture));
    if (u_drv.scan_tdo[IR_W+5:IR_W] !== data_in[5:0]) error("IR does not pass TDI on");
    for (int op = 0; op < (1 << IR_W); op++) begin
      logic [IR_W-1:0] opcode;
      logic [63:0] expected;
      opcode = IR_W'(op);
      load_ir(opcode);
      case (opcode)
        OpExtest, OpSample: length = PAD_BITS;
        OpIdcode: length = 32;
        OpWirScan, OpWdrScan: length = CHAIN_BITS;
        OpCtlAccess: length = CtlDrW;
        default: length = 1;
      endcase
      case (opcode)
        OpExtest, OpSample: expected = 64'(pad_cap);
        OpIdcode: expected = 64'(IDCODE_VALUE);
        OpWirScan: expected = 64'(chain_wir_cap);
        OpWdrScan: expected = 64'(chain_dr_cap);
        default: expected = 64'h0;
      endcase
      data_in = MaxBits'({$urandom, $urandom});
      // No CTL_ACCESS request: the bit that ends in REQ is 0.
      data_in[8] = 1'b0;
      u_drv.scan_dr(length + 8, data_in);
      if (opcode != OpCtlAccess && u_drv.scan_tdo[63:0] !== ((64'(data_in[7:0]) << length) |
                                                             (expected & ((64'd1 << length) - 1))))
        error($sformatf(
              "opcode 0x%0h: DR scan read 0x%0h, expected a %0d-bit register holding 0x%0h",
              opcode,
              u_drv.scan_tdo[63:0],
              length,
              expected
              ));
      if (opcode == OpCtlAccess && u_drv.scan_tdo[CtlDrW+7:CtlDrW] !== data_in[7:0])
        error("CTL_ACCESS register is not 46 bits long");
    end
    u_drv.goto_state(TAP_RUN_TEST_IDLE);
  endtask

  // Every transition of the controller, each followed by the TMS sequences
  // that tell its target state from the others (tour.hex from the model);
  // the reference model checks every output at every clock.
  task automatic phase_tour(input string rundir, input int low, input int high);
    logic [7:0] tour[8192];
    int count;
    logic tdo_bit;
    phase_name = $sformatf("transition tour, TCK phases %0d..%0d", low, high);
    for (int i = 0; i < 8192; i++) tour[i] = 8'hFF;
    $readmemh({rundir, "/tour.hex"}, tour);
    set_phases(low, high);
    count = 0;
    for (int i = 0; i < 8192 && tour[i] !== 8'hFF; i++) begin
      if ($isunknown(tour[i])) begin
        error("tour.hex unreadable");
        break;
      end
      u_drv.tck_cycle(tour[i][0], tour[i][1], tdo_bit);
      if (tour[i][4]) count++;
    end
    if (count == 0) error("empty transition tour (tour.hex missing?)");
    $display("INFO: %s: %0d replays", phase_name, count);
    u_drv.reset_by_tms();
    u_drv.goto_state(TAP_RUN_TEST_IDLE);
    set_phases(2, 2);
  endtask

  // WIR and data-register scans of the wrapper chain, with and without a
  // pause: one CaptureWR, one ShiftWR per bit and one UpdateWR per scan, the
  // chain updated with TDI, TDO showing the chain's capture.
  task automatic wsc_scans();
    logic [MaxBits-1:0] data_in;
    for (int pass = 0; pass < 4; pass++) begin
      bit wir;
      int pause_after;
      int captures;
      int shifts;
      int updates;
      wir = pass[0];
      pause_after = pass[1] ? 5 : 0;
      chain_wir_cap = CHAIN_BITS'({$urandom, $urandom});
      chain_dr_cap = CHAIN_BITS'({$urandom, $urandom});
      load_ir(wir ? OpWirScan : OpWdrScan);
      if (wsc.select_wir !== wir) error("select_wir does not follow the instruction");
      data_in = MaxBits'({$urandom, $urandom});
      captures = chain_captures;
      shifts = chain_shifts;
      updates = chain_updates;
      gap_check = 1'b1;
      min_wsc_gap = 1000;
      last_wsc_strobe_edge = -1;
      u_drv.scan(1'b0, CHAIN_BITS, data_in, pause_after, 3, TAP_RUN_TEST_IDLE);
      // The UpdateWR clock comes 3 clocks after the last falling TCK pin.
      u_drv.idle_clocks(4);
      gap_check = 1'b0;
      if (chain_captures - captures != 1 || chain_shifts - shifts != CHAIN_BITS ||
          chain_updates - updates != 1)
        error($sformatf(
              "%s scan gave %0d CaptureWR, %0d ShiftWR, %0d UpdateWR clocks, expected 1, %0d, 1",
              wir ? "WIR" : "data-register",
              chain_captures - captures,
              chain_shifts - shifts,
              chain_updates - updates,
              CHAIN_BITS
              ));
      if ((wir ? chain_wir_upd : chain_dr_upd) !== data_in[CHAIN_BITS-1:0])
        error("the chain did not update with the bits shifted in");
      if (u_drv.scan_tdo[CHAIN_BITS-1:0] !== (wir ? chain_wir_cap : chain_dr_cap))
        error("TDO did not show the bits the chain captured");
      if (min_wsc_gap < 3)
        error($sformatf("only %0d idle clocks between WSC strobes at clk / 4", min_wsc_gap));
    end
  endtask

  // WIR and data-register scans of the wrapper chain: the chain's update
  // stages get what TDI shifted, TDO shows what it captured, one capture,
  // one shift per bit and one update per scan, and, at the limit, the
  // strobes' clocks relative to the TCK pin edges.
  task automatic phase_wsc();
    phase_name   = "WSC hand-over";
    // TCK at the limit throughout: every strobe's clock is checked against
    // the pin edges.
    timing_check = 1'b1;
    wsc_scans();
    // Clock by clock at the limit (the specification's two-bit example): R =
    // S + 2 and F = S + 2, S the first clk edge after the TCK pin edge; each
    // strobe is high in the clock after its edge.
    load_ir(OpWirScan);
    timing_check = 1'b1;
    begin
      logic tdo_bit;
      longint capture_rise;
      longint shift_rise[2];
      longint update_fall;
      u_drv.goto_state(TAP_SELECT_DR_SCAN);
      u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // Select-DR-Scan -> Capture-DR
      u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // Capture-DR -> Shift-DR: capture
      capture_rise = u_drv.last_rise_edge;
      u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);  // shift, TDI 1
      shift_rise[0] = u_drv.last_rise_edge;
      u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // shift, TDI 0, -> Exit1-DR
      shift_rise[1] = u_drv.last_rise_edge;
      u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // Exit1-DR -> Update-DR
      u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // its falling edge updates
      update_fall = u_drv.last_fall_edge;
      u_drv.idle_clocks(6);
      if (last_update_wr_edge != update_fall + 3)
        error($sformatf(
              "UpdateWR in the clock after edge %0d, expected %0d (falling TCK pin after edge %0d)",
              last_update_wr_edge,
              update_fall + 3,
              update_fall
              ));
      if (last_shift_wr_edge != shift_rise[1] + 3)
        error($sformatf(
              "last ShiftWR in the clock after edge %0d, expected %0d",
              last_shift_wr_edge,
              shift_rise[1] + 3
              ));
      $display(
          "INFO: rising TCK pins after edges %0d, %0d, %0d: CaptureWR and ShiftWR expected in the clocks after %0d, %0d, %0d",
          capture_rise, shift_rise[0], shift_rise[1], capture_rise + 3, shift_rise[0] + 3,
          shift_rise[1] + 3);
      $display(
          "INFO: falling TCK pin after edge %0d: UpdateWR in the clock after %0d (expected %0d)",
          update_fall, last_update_wr_edge, update_fall + 3);
    end
    check_scan_example(0);
    check_scan_example(1);
    timing_check = 1'b0;
  endtask

  // The chapter's two-bit scan example (WSC hand-over), clock by clock, on
  // the port of this instruction: kind 0 WIR_SCAN, 1 WDR_SCAN, 2
  // SAMPLE/PRELOAD, 3 EXTEST (the pad port pulses and carries data exactly as
  // the WSC does). Edge 0 is the clk edge after which the TCK pin rises to
  // leave Capture-DR; character n of a row is the value in the clock after
  // edge n, as the chapter's waveform shows it ('-' where it shows a value
  // this bench's longer chain does not have).
  task automatic check_scan_example(input int kind);
    logic [IR_W-1:0] opcode;
    logic tdo_bit;
    longint base;
    bit pad;
    string row_capture;
    string row_shift;
    string row_update;
    string row_si;
    string row_so;
    string row_tdo_oe;
    string row_tdo;
    row_capture = "000100000000000000000";
    row_shift = "000000010001000000000";
    row_update = "000000000000000001000";
    row_si = "-------11110000000000";
    row_so = "----111100001111111111";
    row_tdo_oe = "000001111111100000000";
    row_tdo = "000001111000000000000";
    pad = (kind >= 2);
    case (kind)
      0: opcode = OpWirScan;
      1: opcode = OpWdrScan;
      2: opcode = OpSample;
      default: opcode = OpExtest;
    endcase
    // Bits 0 and 1 capture 1 and 0 as in the example; bit 2 captures 1, so
    // that the second shift brings a 1 to the tail, as the example's first
    // TDI bit does in its two-bit chain.
    chain_wir_cap[2:0] = 3'b101;
    chain_dr_cap[2:0] = 3'b101;
    pad_cap[2:0] = 3'b101;
    load_ir(opcode);
    u_drv.goto_state(TAP_SELECT_DR_SCAN);
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // Select-DR-Scan -> Capture-DR
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // Capture-DR -> Shift-DR
    base = u_drv.last_rise_edge;
    u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);  // shift, TDI 1
    u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // shift, TDI 0, -> Exit1-DR
    u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // Exit1-DR -> Update-DR
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // -> Run-Test/Idle
    u_drv.idle_clocks(4);
    if (clk_edges - base > TraceDepth - 2) error("scan example: trace overrun");
    for (int n = 0; n <= 20; n++) begin
      logic [15:0] seen;
      logic [ 4:0] port_seen;
      logic [ 2:0] other_enables;
      seen = trace[(base+n)%TraceDepth];
      port_seen = pad ? seen[10:6] : seen[15:11];
      other_enables = pad ? seen[15:13] : seen[10:8];
      if (example_bad(
              row_capture, n, port_seen[4]
          ) || example_bad(
              row_shift, n, port_seen[3]
          ) || example_bad(
              row_update, n, port_seen[2]
          ) || example_bad(
              row_si, n, port_seen[1]
          ) || example_bad(
              row_so, n, port_seen[0]
          ) || example_bad(
              row_tdo_oe, n, seen[5]
          ) || example_bad(
              row_tdo, n, seen[4]
          ) || other_enables !== 3'b000 || seen[3] !== (kind == 0) || seen[2] !== 1'b1 ||
              seen[1] !== pad || seen[0] !== (kind == 3))
        error($sformatf(
              "scan example, instruction 0x%0h, clock after edge %0d: capture %b shift %b update %b serial in %b tail %b, TDO enable %b TDO %b, other enables %b, select_wir %b WRSTN %b pad select %b extest %b",
              opcode,
              n,
              port_seen[4],
              port_seen[3],
              port_seen[2],
              port_seen[1],
              port_seen[0],
              seen[5],
              seen[4],
              other_enables,
              seen[3],
              seen[2],
              seen[1],
              seen[0]
              ));
    end
  endtask

  function automatic bit example_bad(input string row, input int index, input logic value);
    if (row[index] == "-") return 1'b0;
    return value !== ((row[index] == "1") ? 1'b1 : 1'b0);
  endfunction

  // SAMPLE/PRELOAD and EXTEST scans of the pad register with a pause: the
  // selects, one capture, one shift per bit, one update, TDO from the tail.
  task automatic pad_scans();
    logic [MaxBits-1:0] data_in;
    for (int pass = 0; pass < 2; pass++) begin
      int captures;
      int shifts;
      int updates;
      pad_cap = PAD_BITS'({$urandom, $urandom});
      load_ir(pass == 0 ? OpSample : OpExtest);
      if (bsr_select !== 1'b1 || bsr_extest !== (pass == 1)) error("bsr_select_o, bsr_extest_o");
      data_in  = MaxBits'({$urandom, $urandom});
      captures = pad_captures;
      shifts   = pad_shifts;
      updates  = pad_updates;
      u_drv.scan(1'b0, PAD_BITS, data_in, 4, 2, TAP_RUN_TEST_IDLE);
      u_drv.idle_clocks(4);
      if (pad_captures - captures != 1 || pad_shifts - shifts != PAD_BITS ||
          pad_updates - updates != 1)
        error("pad register enables per scan");
      if (pad_upd !== data_in[PAD_BITS-1:0]) error("pad register did not update with TDI");
      if (u_drv.scan_tdo[PAD_BITS-1:0] !== pad_cap) error("TDO did not show the pad capture");
    end
  endtask

  // Pad register port under SAMPLE/PRELOAD and EXTEST.
  task automatic phase_pad();
    phase_name   = "pad register port";
    timing_check = 1'b1;
    pad_scans();
    check_scan_example(2);
    check_scan_example(3);
    timing_check = 1'b0;
    load_ir(OpIdcode);
    if (bsr_select !== 1'b0 || bsr_extest !== 1'b0) error("pad selects under IDCODE");
  endtask

  // The bridge: write, read, byte enables, ERR, ACK at the limit, no
  // response, refused while busy, stall.
  task automatic phase_bridge();
    logic [CtlDrW-1:0] cap;
    logic [31:0] data;
    logic [31:0] merged;
    int issued;
    int accepted;
    phase_name = "bridge";
    u_slave.allow_write = 1'b1;
    u_slave.latency_min = 1;
    u_slave.latency_max = 1;
    u_slave.stall_pct = 0;
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status out of reset", cap, st(0, 0, 0, 0, 0, 0), 32'h0);
    data = $urandom;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h14, data, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("after a write", cap, st(1, 1, 0, 0, 0, 0), 32'h0);
    if (u_slave.read_word(32'h14) !== data) error("the write did not reach the slave");
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h14, 32'hFFFF_FFFF, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("after a read", cap, st(1, 1, 0, 0, 0, 0), data);
    // Byte enables 0101 and a read in the next scan, which also returns the
    // write's status.
    ctl_scan(1'b1, 1'b1, 4'h5, 8'h14, 32'hA5C3_3C5A, cap);
    merged = {data[31:24], 8'hC3, data[15:8], 8'h5A};
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h14, 32'h0, cap);
    ctl_expect("status of the byte-enable write", cap, st(1, 1, 0, 0, 0, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read after the byte-enable write", cap, st(1, 1, 0, 0, 0, 0), merged);
    // ERR
    u_slave.err_en   = 1'b1;
    u_slave.err_addr = 32'h20;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h20, 32'h0, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read answered with ERR", cap, st(1, 0, 1, 0, 0, 0), 32'h0);
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h20, 32'h1234, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("write answered with ERR", cap, st(1, 0, 1, 0, 0, 0), 32'h0);
    u_slave.err_en = 1'b0;
    // ACK at issue + 256 (accepted at issue + 1, latency 255) ends normally.
    u_slave.write_word(32'h24, 32'hC0DE_0024);
    u_slave.latency_min = 255;
    u_slave.latency_max = 255;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h24, 32'h0, cap);
    u_drv.idle_clocks(300);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("ACK at the limit", cap, st(1, 1, 0, 0, 0, 0), 32'hC0DE_0024);
    // Latency 256: no response within the limit; the late ACK is dropped by
    // the slave when CYC falls.
    u_slave.latency_min = 256;
    u_slave.latency_max = 256;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h24, 32'h0, cap);
    u_drv.idle_clocks(300);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("ACK one clock beyond the limit", cap, st(1, 0, 0, 1, 0, 0), 32'h0);
    // No response at all, and a request while the first is outstanding: the
    // second is refused and never reaches the bus.
    u_slave.latency_min = 1;
    u_slave.latency_max = 1;
    u_slave.hang_en = 1'b1;
    u_slave.hang_addr = 32'h30;
    issued = u_ref.issued_count;
    accepted = u_slave.accepted_count;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h30, 32'h5555_AAAA, cap);
    // At clk / 4 the next scan's capture comes 12 clocks after the issue and
    // its update 204 clocks after it: both inside the limit.
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h34, 32'h1111_2222, cap);
    ctl_expect("status while the slave does not answer", cap, st(0, 0, 0, 0, 1, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("a request refused while busy", cap, st(0, 0, 0, 0, 1, 1), 32'h0);
    u_drv.idle_clocks(300);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("no response: timeout, REFUSED cleared by the capture", cap, st(1, 0, 0, 1, 0, 0),
               32'h0);
    if (u_ref.issued_count - issued != 1 || u_slave.accepted_count - accepted != 1)
      error("a refused request reached the bus");
    if (u_slave.read_word(32'h34) === 32'h1111_2222) error("the refused write was performed");
    u_slave.hang_en = 1'b0;
    // Random STALL and latency: the request is held while stalled.
    u_slave.stall_pct = 60;
    u_slave.latency_min = 1;
    u_slave.latency_max = 12;
    for (int i = 0; i < 6; i++) begin
      logic [7:0] adr;
      adr  = 8'(4 * $urandom_range(15, 0));
      data = $urandom;
      ctl_scan(1'b1, 1'b1, 4'hF, adr, data, cap);
      u_drv.idle_clocks(40);
      ctl_scan(1'b1, 1'b0, 4'hF, adr, 32'h0, cap);
      ctl_expect("write with STALL", cap, st(1, 1, 0, 0, 0, 0), 32'h0);
      u_drv.idle_clocks(40);
      ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
      ctl_expect("read with STALL", cap, st(1, 1, 0, 0, 0, 0), data);
    end
    u_slave.stall_pct = 0;
    u_slave.latency_max = 1;
    // The bench answers in the slave's place: a read answered with ACK in
    // the clock that presents it (accepted and ended at one edge, CYC high
    // for one clock), then stray ACK and ERR with CYC low, which must leave
    // the status and read data of that read alone; then a write answered
    // with ERR in its request clock.
    own_resp = 1'b1;
    own_ack_at_request = 1'b1;
    own_rdata = $urandom;
    data = own_rdata;
    cyc_clocks = 0;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h18, 32'h0, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read answered in the clock of its request", cap, st(1, 1, 0, 0, 0, 0), data);
    if (cyc_clocks != 1)
      error($sformatf("CYC high for %0d clocks, expected 1 (ACK with the request)", cyc_clocks));
    own_ack_at_request = 1'b0;
    own_rdata = ~data;
    @(negedge clk);
    own_ack_force = 1'b1;
    repeat (3) @(negedge clk);
    own_ack_force = 1'b0;
    own_err_force = 1'b1;
    repeat (2) @(negedge clk);
    own_ack_force = 1'b1;
    repeat (2) @(negedge clk);
    own_ack_force = 1'b0;
    own_err_force = 1'b0;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("stray ACK and ERR with CYC low", cap, st(1, 1, 0, 0, 0, 0), data);
    own_err_at_request = 1'b1;
    cyc_clocks = 0;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h1C, $urandom, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("write answered with ERR in the clock of its request", cap, st(1, 0, 1, 0, 0, 0),
               32'h0);
    if (cyc_clocks != 1)
      error($sformatf("CYC high for %0d clocks, expected 1 (ERR with the request)", cyc_clocks));
    own_err_at_request = 1'b0;
    own_resp = 1'b0;
    // TRST_N and Test-Logic-Reset do not cut a transfer short.
    u_slave.latency_min = 120;
    u_slave.latency_max = 120;
    u_slave.write_word(32'h38, 32'h0BAD_F00D);
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h38, 32'h0, cap);
    u_drv.pulse_trst(4);
    u_drv.idle_clocks(200);
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("a read across TRST_N", cap, st(1, 1, 0, 0, 0, 0), 32'h0BAD_F00D);
    // rst_n in a transfer: the bridge idle with its status 0.
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h38, 32'h0, cap);
    u_drv.idle_clocks(30);
    if (ctl_cyc !== 1'b1) error("no transfer in progress before rst_n");
    pin_reset(1'b0);
    if (ctl_cyc !== 1'b0) error("CYC high after rst_n");
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status after rst_n in a transfer", cap, st(0, 0, 0, 0, 0, 0), 32'h0);
    u_slave.latency_min = 1;
    u_slave.latency_max = 1;
    u_drv.goto_state(TAP_RUN_TEST_IDLE);
  endtask

  // Resets in the middle of a shift.
  task automatic phase_mid_shift_resets();
    logic tdo_bit;
    phase_name = "resets in a shift";
    // TRST_N in an IDCODE shift.
    load_ir(OpIdcode);
    u_drv.goto_state(TAP_SHIFT_DR);
    repeat (9) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    u_drv.pulse_trst(2);
    u_drv.idle_clocks(3);
    check_idcode("TRST_N in a shift");
    // Five TMS-high TCKs in a WIR shift: Update-DR on the way out, as the
    // state graph says, then IDCODE.
    load_ir(OpWirScan);
    u_drv.goto_state(TAP_SHIFT_DR);
    repeat (5) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    u_drv.reset_by_tms();
    check_idcode("five TMS-high TCKs in a WIR shift");
    // TRST_N in an IR shift.
    u_drv.goto_state(TAP_SHIFT_IR);
    repeat (2) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    u_drv.pulse_trst(3);
    check_idcode("TRST_N in an IR shift");
    // rst_n in a data-register shift of the wrapper chain.
    load_ir(OpWdrScan);
    u_drv.goto_state(TAP_SHIFT_DR);
    repeat (3) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    pin_reset(1'b0);
    check_idcode("rst_n in a shift");
  endtask

  // Random TMS and TDI with random TCK phases from the limit to three times
  // it, and an occasional TRST_N; the reference model checks every clock.
  task automatic phase_random(input int tcks);
    logic tdo_bit;
    phase_name = "random walk";
    set_phases(2, 6);
    u_slave.latency_min = 1;
    u_slave.latency_max = 20;
    u_slave.stall_pct   = 20;
    for (int i = 0; i < tcks; i++) begin
      if ($urandom_range(399, 0) == 0) u_drv.pulse_trst(int'($urandom_range(5, 2)));
      // TMS biased towards staying, so that scans are long enough to load
      // opcodes and requests.
      u_drv.tck_cycle(($urandom_range(99, 0) < 30) ? 1'b1 : 1'b0, 1'($urandom), tdo_bit);
    end
    set_phases(2, 2);
    u_slave.latency_max = 1;
    u_slave.stall_pct   = 0;
    u_drv.reset_by_tms();
    u_drv.idle_clocks(300);
  endtask

  // TCK beyond the limit: phases of 1 clock, then a mix of 1 and 2. Outside
  // the limit the specification promises legal states, one-clock enables and
  // recovery; the model comparison is off, the monitors stay on.
  task automatic phase_beyond_limit();
    logic tdo_bit;
    phase_name = "TCK beyond the limit";
    u_ref.check_en = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      set_phases(1, pass == 0 ? 1 : 2);
      // TDI 0: any IR load gives EXTEST or SAMPLE/PRELOAD, never a bridge
      // request.
      for (int i = 0; i < 400; i++) u_drv.tck_cycle(1'($urandom), 1'b0, tdo_bit);
      set_phases(2, 2);
      if (pass == 0) u_drv.reset_by_tms();
      else u_drv.pulse_trst(3);
      u_drv.idle_clocks(4);
      if (wsc.wrstn !== 1'b0 || tdo_oe !== 1'b0)
        error($sformatf(
              "not in Test-Logic-Reset after %s", pass == 0 ? "five TMS-high TCKs" : "TRST_N"));
      u_ref.resync_request++;
      u_drv.idle_clocks(2);
      u_ref.check_en = 1'b1;
      check_idcode(
          pass == 0 ? "TCK beyond the limit and five TMS-high TCKs" :
                                 "TCK beyond the limit and TRST_N");
      u_ref.check_en = 1'b0;
    end
    u_ref.check_en = 1'b1;
  endtask

  // The bridge at the edges of its table, with the bench answering in the
  // slave's place: a request whose Update-DR falls on the edge that ends the
  // transfer before it (refused: BUSY is the value before the edge), a
  // capture on the edge that ends a transfer (BUSY, not DONE, captured),
  // STALL held for the whole limit (TIMEOUT, STB and CYC high for exactly 256
  // clocks), an ACK while the request is still stalled, an ACK held high from
  // before the issue (ignored at the issue edge, taken at the next), and
  // TRST_N falling with the TCK pin in Update-DR (no issue, the bridge
  // untouched).
  task automatic phase_bridge_edges();
    logic [CtlDrW-1:0] cap;
    logic [CtlDrW-1:0] request;
    logic [31:0] data;
    logic [31:0] last_data;
    logic tdo_bit;
    int issued;
    int refused;
    int rises;
    phase_name = "bridge edges";
    own_resp   = 1'b1;
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status out of reset", cap, st(0, 0, 0, 0, 0, 0), 32'h0);
    // A read left unanswered; the next scan's request is updated at the edge
    // of its ACK.
    data = $urandom;
    own_rdata = data;
    issued = u_ref.issued_count;
    refused = u_ref.refused_count;
    rises = cyc_rises;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h40, 32'h0, cap);
    own_ack_at_update = 1'b1;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h44, 32'h1234_5678, cap);
    own_ack_at_update = 1'b0;
    ctl_expect("status before the request at the ending edge", cap, st(0, 0, 0, 0, 1, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("a request updated at the edge that ends the transfer before it", cap, st(
               1, 1, 0, 0, 0, 1), data);
    if (u_ref.issued_count - issued != 1 || u_ref.refused_count - refused != 1 ||
        cyc_rises - rises != 1)
      error($sformatf(
            "request at the ending edge: %0d issued, %0d refused (model), %0d cycles on the bus, expected 1, 1, 1",
            u_ref.issued_count - issued,
            u_ref.refused_count - refused,
            cyc_rises - rises
            ));
    // A capture at the edge that ends a read: the status before that edge.
    data = $urandom;
    own_rdata = data;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h48, 32'h0, cap);
    own_ack_at_capture = 1'b1;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    own_ack_at_capture = 1'b0;
    ctl_expect("capture at the edge that ends the transfer", cap, st(0, 0, 0, 0, 1, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status after a transfer ended at a capture edge", cap, st(1, 1, 0, 0, 0, 0), data);
    // STALL for the whole limit.
    own_stall_force = 1'b1;
    cyc_clocks = 0;
    stb_clocks = 0;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h4C, $urandom, cap);
    u_drv.idle_clocks(300);
    own_stall_force = 1'b0;
    if (cyc_clocks != 256 || stb_clocks != 256)
      error($sformatf(
            "a request stalled for the whole limit: CYC high %0d clocks, STB %0d, expected 256 and 256",
            cyc_clocks,
            stb_clocks
            ));
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("timeout of a request stalled throughout", cap, st(1, 0, 0, 1, 0, 0), 32'h0);
    // ACK while the request is still stalled ends the transfer.
    data = $urandom;
    own_rdata = data;
    own_stall_force = 1'b1;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h50, 32'h0, cap);
    u_drv.idle_clocks(10);
    if (ctl_cyc !== 1'b1 || ctl_stb !== 1'b1) error("no stalled request before the ACK");
    @(negedge clk);
    own_ack_force = 1'b1;
    @(negedge clk);
    own_ack_force   = 1'b0;
    own_stall_force = 1'b0;
    @(negedge clk);
    if (ctl_cyc !== 1'b0 || ctl_stb !== 1'b0) error("CYC or STB high after an ACK while stalled");
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("ACK while stalled", cap, st(1, 1, 0, 0, 0, 0), data);
    // ACK held high from before the issue: ignored with CYC low, taken at
    // the first edge after the issue.
    last_data = data;
    data = $urandom;
    own_rdata = data;
    @(negedge clk);
    own_ack_force = 1'b1;
    cyc_clocks = 0;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h54, 32'h0, cap);
    ctl_expect("status with ACK held high and CYC low", cap, st(1, 1, 0, 0, 0, 0), last_data);
    @(negedge clk);
    own_ack_force = 1'b0;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read issued into a held ACK", cap, st(1, 1, 0, 0, 0, 0), data);
    if (cyc_clocks != 1)
      error($sformatf("read issued into a held ACK: CYC high %0d clocks, expected 1", cyc_clocks));
    // TRST_N falls with the TCK pin in Update-DR: the reset condition covers
    // the falling step, so nothing issues and the bridge keeps its status.
    own_ack_at_request = 1'b1;
    issued = u_ref.issued_count;
    rises = cyc_rises;
    request = {32'hFEED_0058, 8'h58, 4'hF, 1'b1, 1'b1};
    u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // Run-Test/Idle -> Select-DR-Scan
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // -> Capture-DR
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // -> Shift-DR: capture
    for (int bit_index = 0; bit_index < CtlDrW; bit_index++)
      u_drv.tck_cycle((bit_index == CtlDrW - 1) ? 1'b1 : 1'b0, request[bit_index], tdo_bit);
    u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // Exit1-DR -> Update-DR
    fork
      begin
        @(negedge tck);
        u_drv.trst_n_o = 1'b0;
      end
    join_none
    u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // the falling edge in Update-DR
    u_drv.state = TAP_TEST_LOGIC_RESET;
    u_drv.idle_clocks(3);
    u_drv.trst_n_o = 1'b1;
    u_drv.idle_clocks(40);
    if (u_ref.issued_count != issued || cyc_rises != rises)
      error("a request issued at a falling step under TRST_N");
    if (wsc.wrstn !== 1'b0) error("not in Test-Logic-Reset after TRST_N in Update-DR");
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status after TRST_N in Update-DR", cap, st(1, 1, 0, 0, 0, 0), data);
    own_ack_at_request = 1'b0;
    own_resp = 1'b0;
    u_drv.goto_state(TAP_RUN_TEST_IDLE);
  endtask

  // TDO taken just before the rising TCK edge, as the next device of a board
  // chain or a probe that samples at the rising edge takes it: the chapter
  // gives such a receiver a low phase of at least 4 clocks (TCK at clk / 6
  // with 2 clocks high). Every register's length and capture value, the
  // wrapper chain and the pad register, and a bridge write and read.
  task automatic phase_rise_strobe();
    logic [CtlDrW-1:0] cap;
    logic [31:0] data;
    u_drv.strobe_at_rise = 1'b1;
    u_drv.low_fixed = 4;
    u_drv.high_fixed = 2;
    phase_name = "TDO at the rising edge";
    check_idcode("rst_n, TDO taken at the rising edge");
    phase_opcodes();
    phase_name = "TDO at the rising edge";
    wsc_scans();
    pad_scans();
    u_slave.allow_write = 1'b1;
    load_ir(OpCtlAccess);
    data = $urandom;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h2C, data, cap);
    ctl_expect("status out of reset, TDO at the rising edge", cap, st(0, 0, 0, 0, 0, 0), 32'h0);
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h2C, 32'h0, cap);
    ctl_expect("write, TDO at the rising edge", cap, st(1, 1, 0, 0, 0, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read, TDO at the rising edge", cap, st(1, 1, 0, 0, 0, 0), data);
    u_drv.reset_by_tms();
    check_idcode("five TMS-high TCKs, TDO taken at the rising edge");
    u_drv.strobe_at_rise = 1'b0;
    u_drv.low_fixed = 0;
    u_drv.high_fixed = 0;
  endtask

  // TCK beyond the limit with the model compared at every clock: the
  // chapter's edges are defined per clk edge at any TCK rate, so phases of one
  // clock, and of one or two, give exactly the model's steps, registers,
  // enables, TDO (an external chain's tail as it stands at the falling step)
  // and bridge transfers. First a bridge write and read at phases of one
  // clock and of one or two, checked at the limit (status, read data, the
  // slave's memory); then random TMS and TDI, so that random opcodes occur,
  // and an occasional TRST_N.
  task automatic phase_beyond_model(input int tcks);
    logic tdo_bit;
    logic [CtlDrW-1:0] cap;
    logic [31:0] data;
    logic [7:0] adr;
    int issued;
    phase_name = "TCK beyond the limit, model compared";
    u_slave.allow_write = 1'b1;
    u_slave.latency_min = 1;
    u_slave.latency_max = 20;
    u_slave.stall_pct = 20;
    issued = u_ref.issued_count;
    for (int pass = 0; pass < 2; pass++) begin
      adr  = 8'(8'h20 + 4 * pass);
      data = $urandom;
      set_phases(1, pass + 1);
      // TDO comes late beyond the limit: no check of the IR capture here.
      u_drv.scan_ir(IR_W, MaxBits'(OpCtlAccess));
      ctl_scan(1'b1, 1'b1, 4'hF, adr, data, cap);
      u_drv.idle_clocks(40);
      ctl_scan(1'b1, 1'b0, 4'hF, adr, 32'h0, cap);
      u_drv.idle_clocks(40);
      set_phases(2, 2);
      ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
      ctl_expect($sformatf("read after a write, both at TCK phases of 1 to %0d clocks", pass + 1),
                 cap, st(1, 1, 0, 0, 0, 0), data);
      if (u_slave.read_word(32'(adr)) !== data)
        error($sformatf("a write at TCK phases of 1 to %0d clocks did not reach the slave", pass + 1
              ));
    end
    if (u_ref.issued_count - issued != 4)
      error($sformatf(
            "%0d transfers issued beyond the limit, expected 4", u_ref.issued_count - issued));
    for (int pass = 0; pass < 3; pass++) begin
      set_phases(1, pass + 1);
      for (int i = 0; i < tcks; i++) begin
        if ($urandom_range(299, 0) == 0) u_drv.pulse_trst(int'($urandom_range(4, 2)));
        u_drv.tck_cycle(($urandom_range(99, 0) < 30) ? 1'b1 : 1'b0, 1'($urandom), tdo_bit);
      end
    end
    set_phases(2, 2);
    u_slave.latency_max = 1;
    u_slave.stall_pct   = 0;
    u_drv.reset_by_tms();
    u_drv.idle_clocks(300);
    check_idcode("TCK beyond the limit with the model compared");
  endtask

  // ---------------------------------------------------------------------------
  // CTL_ACCESS scans shorter and longer than the register
  // ---------------------------------------------------------------------------
  // A CTL_ACCESS scan of `steps` shifting steps from Run-Test/Idle, TDI
  // data_in[i] at step i, through Pause-DR after pause_after steps when that
  // is nonzero; tdo_bits[i] is TDO in step i. Zero steps: Capture-DR straight
  // to Exit1-DR (through Pause-DR with pause_after nonzero), then Update-DR.
  task automatic ctl_scan_steps(input int steps, input logic [MaxBits-1:0] data_in,
                                input int pause_after, output logic [MaxBits-1:0] tdo_bits);
    logic tdo_bit;
    if (steps > 0) begin
      u_drv.scan(1'b0, steps, data_in, pause_after, 3, TAP_RUN_TEST_IDLE);
      tdo_bits = u_drv.scan_tdo;
    end else begin
      u_drv.goto_state(TAP_SELECT_DR_SCAN);
      u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // -> Capture-DR
      u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // capture, -> Exit1-DR
      if (pause_after > 0) begin
        u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // -> Pause-DR
        u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);
        u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // -> Exit2-DR
      end
      u_drv.tck_cycle(1'b1, 1'b0, tdo_bit);  // -> Update-DR
      u_drv.tck_cycle(1'b0, 1'b0, tdo_bit);  // its falling step, -> Run-Test/Idle
      tdo_bits = '0;
    end
  endtask

  // The first bits of a short scan are the captured status: a status read
  // may shift only the bits it needs.
  task automatic check_status_bits(input string what, input int steps,
                                   input logic [MaxBits-1:0] tdo_bits,
                                   input logic [CtlDrW-1:0] status);
    for (int bit_index = 0; bit_index < steps && bit_index < CtlDrW; bit_index++)
      if (tdo_bits[bit_index] !== status[bit_index])
        error($sformatf(
              "%s: TDO in step %0d is %b, the captured bit %0d is %b",
              what,
              bit_index,
              tdo_bits[bit_index],
              bit_index,
              status[bit_index]
              ));
  endtask

  // A scan of fewer than 46 steps with the bridge idle, whose capture loads
  // `status`. Its Update-DR finds captured bit `steps` in REQ's position
  // (TDI 1 in every step never reaches it): nothing issues, and SHORT is set
  // exactly when that bit is 1; the next status scan reads it, the one after
  // finds it cleared by that capture.
  task automatic short_scan_known(input string what, input int steps, input int pause_after,
                                  input logic [CtlDrW-1:0] status);
    logic [MaxBits-1:0] tdo_bits;
    logic [CtlDrW-1:0] cap;
    logic [CtlDrW-1:0] want;
    logic req;
    int rises;
    int accepted;
    int issued;
    int shorts;
    req = (steps == 0) ? 1'b0 : status[steps];
    rises = cyc_rises;
    accepted = u_slave.accepted_count;
    issued = u_ref.issued_count;
    shorts = u_ref.short_count;
    ctl_scan_steps(steps, '1, pause_after, tdo_bits);
    check_status_bits(what, steps, tdo_bits, status);
    u_drv.idle_clocks(20);
    if (cyc_rises != rises || u_slave.accepted_count != accepted)
      error($sformatf("%s: a scan of %0d steps put a transfer on the bus", what, steps));
    if (u_ref.issued_count != issued || u_ref.short_count - shorts != int'(req))
      error($sformatf(
            "%s: the model issued %0d and dropped %0d short requests, expected 0 and %0d",
            what,
            u_ref.issued_count - issued,
            u_ref.short_count - shorts,
            req
            ));
    want = status;
    want[StRefused] = 1'b0;
    want[StShort] = req;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect($sformatf("%s: status after a scan of %0d steps", what, steps), cap, want[7:0],
               want[45:14]);
    want[StShort] = 1'b0;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect($sformatf("%s: SHORT cleared by the next capture", what), cap, want[7:0],
               want[45:14]);
  endtask

  // The same after a status scan, which tells the status the short scan
  // captures (REFUSED and SHORT cleared by that scan's capture); want_req is
  // the bit the case is about, checked so that the case tests what it says.
  task automatic short_scan_idle(input string what, input int steps, input int pause_after,
                                 input bit want_req);
    logic [CtlDrW-1:0] cap;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    cap[StRefused] = 1'b0;
    cap[StShort]   = 1'b0;
    if (cap[StBusy] !== 1'b0) error({what, ": bridge busy before the short scan"});
    if (((steps == 0) ? 1'b0 : cap[steps]) !== want_req)
      error($sformatf(
            "%s: captured bit %0d is not %b: the case does not test what it says",
            what,
            steps,
            want_req
            ));
    short_scan_known(what, steps, pause_after, cap);
  endtask

  // A write in the last 46 of `steps` shifting steps, the first ones a board
  // chain's padding (bit 0 a decoy REQ of 1, so that a bridge taking the
  // first 46 bits would issue another request): it issues once and writes;
  // TDO shows the captured status in the first 46 steps and the padding 46
  // steps later; a read in a 46-step scan returns the data.
  task automatic long_request(input string what, input int steps, input int pause_after);
    logic [MaxBits-1:0] data_in;
    logic [MaxBits-1:0] tdo_bits;
    logic [CtlDrW-1:0] request;
    logic [CtlDrW-1:0] cap;
    logic [CtlDrW-1:0] status;
    logic [7:0] adr;
    logic [31:0] data;
    int rises;
    int accepted;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    status = cap;
    status[StRefused] = 1'b0;
    status[StShort] = 1'b0;
    adr = 8'(4 * $urandom_range(15, 0));
    data = $urandom;
    request = {data, adr, 4'hF, 1'b1, 1'b1};
    for (int word = 0; word < MaxBits / 32; word++) data_in[32*word+:32] = $urandom;
    data_in[0] = 1'b1;
    for (int bit_index = 0; bit_index < CtlDrW; bit_index++)
      data_in[steps-CtlDrW+bit_index] = request[bit_index];
    rises = cyc_rises;
    accepted = u_slave.accepted_count;
    ctl_scan_steps(steps, data_in, pause_after, tdo_bits);
    u_drv.idle_clocks(20);
    if (cyc_rises - rises != 1 || u_slave.accepted_count - accepted != 1)
      error($sformatf(
            "%s: a request in a scan of %0d steps gave %0d cycles on the bus, expected 1",
            what,
            steps,
            cyc_rises - rises
            ));
    check_status_bits(what, steps, tdo_bits, status);
    for (int bit_index = CtlDrW; bit_index < steps; bit_index++)
      if (tdo_bits[bit_index] !== data_in[bit_index-CtlDrW])
        error($sformatf(
              "%s: TDO in step %0d is %b, TDI of step %0d was %b",
              what,
              bit_index,
              tdo_bits[bit_index],
              bit_index - CtlDrW,
              data_in[bit_index-CtlDrW]
              ));
    if (u_slave.read_word(32'(adr)) !== data)
      error($sformatf("%s: the write of a scan of %0d steps did not reach the slave", what, steps));
    ctl_scan(1'b1, 1'b0, 4'hF, adr, 32'h0, cap);
    ctl_expect({what, ": status of the write"}, cap, st(1, 1, 0, 0, 0, 0), 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect({what, ": read back"}, cap, st(1, 1, 0, 0, 0, 0), data);
  endtask

  // A read or write through the slave with a 46-step scan, given time to end.
  task automatic ctl_transfer(input bit write, input logic [7:0] adr, input logic [31:0] data);
    logic [CtlDrW-1:0] cap;
    ctl_scan(1'b1, write, 4'hF, adr, data, cap);
    u_drv.idle_clocks(20);
  endtask

  // Every row of the chapter's table for a CTL_ACCESS Update-DR with REQ = 1
  // and the step count since Capture-DR: short scans of 0 to 45 steps (the
  // captured bit in REQ's position decides; SHORT, never a transfer, busy
  // or not, never REFUSED), requests of 46 steps and more (the last 46 bits,
  // through Pause-DR too, counts beyond any 6-bit wrap), five TMS-high TCKs
  // out of a CTL_ACCESS shift, resets in a scan, and ACK with ERR.
  task automatic phase_short_scans();
    logic [CtlDrW-1:0] cap;
    logic [CtlDrW-1:0] status;
    logic [CtlDrW-1:0] request;
    logic [MaxBits-1:0] tdo_bits;
    logic [31:0] data;
    logic tdo_bit;
    int rises;
    int accepted;
    int issued;
    int refused;
    phase_name = "short and long CTL_ACCESS scans";
    u_slave.allow_write = 1'b1;
    u_slave.latency_min = 1;
    u_slave.latency_max = 1;
    u_slave.stall_pct = 0;
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status out of reset", cap, st(0, 0, 0, 0, 0, 0), 32'h0);
    // Status 0: REQ's position holds 0 whatever the length.
    short_scan_idle("0 steps", 0, 0, 1'b0);
    short_scan_idle("0 steps through Pause-DR", 0, 1, 1'b0);
    short_scan_idle("1 step, DONE 0", 1, 0, 1'b0);
    short_scan_idle("45 steps, status 0", 45, 0, 1'b0);
    // A read with RDATA[31] and RDATA[0] 1: DONE, ACK and read data bits in
    // REQ's position.
    data = 32'h8000_00A5 | ($urandom & 32'h7FFF_FF00);
    u_slave.write_word(32'h10, data);
    ctl_transfer(1'b0, 8'h10, 32'h0);
    short_scan_idle("1 step, DONE 1", 1, 0, 1'b1);
    short_scan_idle("2 steps, ACK 1", 2, 0, 1'b1);
    short_scan_idle("3 steps, ERR 0", 3, 0, 1'b0);
    short_scan_idle("10 steps, a reserved 0", 10, 0, 1'b0);
    short_scan_idle("14 steps, RDATA[0] 1", 14, 0, 1'b1);
    short_scan_idle("45 steps, RDATA[31] 1", 45, 0, 1'b1);
    short_scan_idle("45 steps through Pause-DR, RDATA[31] 1", 45, 20, 1'b1);
    // SHORT captured by a 7-step scan is in REQ's position: SHORT again.
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    status = cap;
    status[StRefused] = 1'b0;
    status[StShort] = 1'b0;
    ctl_scan_steps(1, '1, 0, tdo_bits);
    check_status_bits("1 step, DONE 1", 1, tdo_bits, status);
    status[StShort] = 1'b1;
    short_scan_known("7 steps, SHORT 1", 7, 0, status);
    // RDATA[31] 0: a 45-step status read issues nothing.
    data = 32'h7FFF_FF5A & ($urandom | 32'h0000_005A);
    u_slave.write_word(32'h14, data);
    ctl_transfer(1'b0, 8'h14, 32'h0);
    short_scan_idle("45 steps, RDATA[31] 0", 45, 0, 1'b0);
    // ERR and TIMEOUT in REQ's position.
    u_slave.err_en   = 1'b1;
    u_slave.err_addr = 32'h20;
    ctl_transfer(1'b0, 8'h20, 32'h0);
    u_slave.err_en = 1'b0;
    short_scan_idle("3 steps, ERR 1", 3, 0, 1'b1);
    short_scan_idle("2 steps, ACK 0", 2, 0, 1'b0);
    u_slave.hang_en   = 1'b1;
    u_slave.hang_addr = 32'h24;
    ctl_transfer(1'b0, 8'h24, 32'h0);
    u_drv.idle_clocks(300);
    u_slave.hang_en = 1'b0;
    short_scan_idle("4 steps, TIMEOUT 1", 4, 0, 1'b1);

    // 46 steps and more: the last 46 bits are the request.
    phase_name = "long CTL_ACCESS scans";
    long_request("46 steps", 46, 0);
    long_request("47 steps", 47, 0);
    long_request("60 steps", 60, 0);
    long_request("46 steps through Pause-DR", 46, 20);
    long_request("60 steps through Pause-DR", 60, 5);
    long_request("100 steps", 100, 0);
    long_request("300 steps", 300, 0);

    // Short scans while a read is outstanding (slave latency 200): SHORT,
    // never REFUSED, the transfer goes on and returns its data.
    phase_name = "short scans while busy";
    data = $urandom;
    u_slave.write_word(32'h3C, data);
    u_slave.latency_min = 200;
    u_slave.latency_max = 200;
    rises = cyc_rises;
    accepted = u_slave.accepted_count;
    issued = u_ref.issued_count;
    refused = u_ref.refused_count;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h3C, 32'h0, cap);
    status = {32'h0, 6'b0, st_short(0, 0, 0, 0, 1, 0, 0)};
    // 5 steps: BUSY in REQ's position.
    ctl_scan_steps(5, '1, 0, tdo_bits);
    check_status_bits("5 steps while busy", 5, tdo_bits, status);
    status[StShort] = 1'b1;
    // 7 steps: SHORT in REQ's position.
    ctl_scan_steps(7, '1, 0, tdo_bits);
    check_status_bits("7 steps while busy", 7, tdo_bits, status);
    // 8 steps: a status read of BUSY and SHORT, a reserved 0 in REQ's
    // position.
    ctl_scan_steps(8, '1, 0, tdo_bits);
    check_status_bits("8-step status read while busy", 8, tdo_bits, status);
    if (ctl_cyc !== 1'b1) error("the transfer did not go on through the short scans");
    u_drv.idle_clocks(300);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("a read across three short scans", cap, st(1, 1, 0, 0, 0, 0), data);
    if (cyc_rises - rises != 1 || u_slave.accepted_count - accepted != 1 ||
        u_ref.issued_count - issued != 1 || u_ref.refused_count != refused)
      error($sformatf(
            "short scans while busy: %0d cycles on the bus, %0d issued and %0d refused (model), expected 1, 1, 0",
            cyc_rises - rises,
            u_ref.issued_count - issued,
            u_ref.refused_count - refused
            ));
    // A request refused while busy, then a 6-step scan: REFUSED in REQ's
    // position gives SHORT, not REFUSED again; the slave never answers, the
    // transfer ends at the limit.
    u_slave.latency_min = 1;
    u_slave.latency_max = 1;
    u_slave.hang_en = 1'b1;
    u_slave.hang_addr = 32'h30;
    rises = cyc_rises;
    accepted = u_slave.accepted_count;
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h30, $urandom, cap);
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h34, 32'h3333_4444, cap);
    ctl_expect("status while the slave does not answer", cap, st(0, 0, 0, 0, 1, 0), 32'h0);
    status = {32'h0, 6'b0, st_short(0, 0, 0, 0, 1, 1, 0)};
    ctl_scan_steps(6, '1, 0, tdo_bits);
    check_status_bits("6 steps after a refusal", 6, tdo_bits, status);
    u_drv.idle_clocks(300);
    u_slave.hang_en = 1'b0;
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("a 6-step scan with REFUSED in REQ's position", cap, st_short(1, 0, 0, 1, 0, 0, 1),
               32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("SHORT cleared by the next capture", cap, st(1, 0, 0, 1, 0, 0), 32'h0);
    if (cyc_rises - rises != 1 || u_slave.accepted_count - accepted != 1)
      error("a refused or short request reached the bus");
    if (u_slave.read_word(32'h34) === 32'h3333_4444) error("the refused write was performed");

    // Five TMS-high TCKs out of a CTL_ACCESS shift pass Update-DR: the TCK
    // that leaves Shift-DR is a shifting step. One step with DONE 1 in REQ's
    // position: SHORT; 46 steps: the request issues (its last bit the TDI 0
    // of that TCK).
    phase_name = "five TMS-high TCKs out of a CTL_ACCESS shift";
    ctl_transfer(1'b1, 8'h08, 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("status before one step and five TMS-high TCKs", cap, st(1, 1, 0, 0, 0, 0), 32'h0);
    rises = cyc_rises;
    u_drv.goto_state(TAP_SHIFT_DR);
    u_drv.reset_by_tms();
    u_drv.idle_clocks(10);
    if (cyc_rises != rises) error("a one-step scan left by five TMS-high TCKs issued");
    load_ir(OpCtlAccess);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("one step, then five TMS-high TCKs", cap, st_short(1, 1, 0, 0, 0, 0, 1), 32'h0);
    data = $urandom & 32'h7FFF_FFFF;
    request = {data, 8'h0C, 4'hF, 1'b1, 1'b1};
    u_drv.goto_state(TAP_SHIFT_DR);
    for (int bit_index = 0; bit_index < CtlDrW - 1; bit_index++)
      u_drv.tck_cycle(1'b0, request[bit_index], tdo_bit);
    u_drv.reset_by_tms();
    u_drv.idle_clocks(20);
    if (cyc_rises - rises != 1) error("a 46-step request left by five TMS-high TCKs did not issue");
    if (u_slave.read_word(32'h0C) !== data)
      error("a 46-step request left by five TMS-high TCKs did not write");

    // Resets in a CTL_ACCESS scan: the count restarts at the next capture.
    // Read data all ones, 30 steps, TRST_N, then a 20-step scan with
    // RDATA[6] in REQ's position: SHORT (30 + 20 steps would issue).
    phase_name = "resets in a CTL_ACCESS scan";
    load_ir(OpCtlAccess);
    u_slave.write_word(32'h28, 32'hFFFF_FFFF);
    ctl_transfer(1'b0, 8'h28, 32'h0);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    status = cap;
    status[StRefused] = 1'b0;
    status[StShort] = 1'b0;
    u_drv.goto_state(TAP_SHIFT_DR);
    for (int bit_index = 0; bit_index < 30; bit_index++) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    u_drv.pulse_trst(3);
    load_ir(OpCtlAccess);
    short_scan_known("TRST_N after 30 steps, then 20 steps", 20, 0, status);
    // rst_n after 30 steps: the status is 0 and a 20-step scan issues
    // nothing; a 46-step request after it does.
    u_drv.goto_state(TAP_SHIFT_DR);
    for (int bit_index = 0; bit_index < 30; bit_index++) u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    pin_reset(1'b0);
    load_ir(OpCtlAccess);
    short_scan_known("rst_n after 30 steps, then 20 steps", 20, 0, '0);
    long_request("46 steps after rst_n in a scan", 46, 0);

    // ACK and ERR together: both flags, RDATA as for an ACK (the read data
    // of a read, 0 after a write); in the clock of the request and after a
    // stall.
    phase_name = "ACK and ERR together";
    own_resp = 1'b1;
    own_ack_at_request = 1'b1;
    own_err_at_request = 1'b1;
    own_rdata = $urandom;
    data = own_rdata;
    cyc_clocks = 0;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h18, 32'h0, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("read answered with ACK and ERR together", cap, st(1, 1, 1, 0, 0, 0), data);
    if (cyc_clocks != 1)
      error($sformatf(
            "CYC high for %0d clocks, expected 1 (ACK and ERR with the request)", cyc_clocks));
    ctl_scan(1'b1, 1'b1, 4'hF, 8'h1C, $urandom, cap);
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("write answered with ACK and ERR together", cap, st(1, 1, 1, 0, 0, 0), 32'h0);
    own_ack_at_request = 1'b0;
    own_err_at_request = 1'b0;
    own_stall_force = 1'b1;
    own_rdata = $urandom;
    data = own_rdata;
    ctl_scan(1'b1, 1'b0, 4'hF, 8'h40, 32'h0, cap);
    u_drv.idle_clocks(10);
    if (ctl_cyc !== 1'b1 || ctl_stb !== 1'b1) error("no stalled request before ACK and ERR");
    @(negedge clk);
    own_ack_force = 1'b1;
    own_err_force = 1'b1;
    @(negedge clk);
    own_ack_force   = 1'b0;
    own_err_force   = 1'b0;
    own_stall_force = 1'b0;
    @(negedge clk);
    if (ctl_cyc !== 1'b0 || ctl_stb !== 1'b0) error("CYC or STB high after ACK and ERR");
    ctl_scan(1'b0, 1'b0, 4'h0, 8'h00, 32'h0, cap);
    ctl_expect("stalled read answered with ACK and ERR together", cap, st(1, 1, 1, 0, 0, 0), data);
    own_resp = 1'b0;
    u_drv.goto_state(TAP_RUN_TEST_IDLE);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    string rundir;
    string mode;
    rst_n = 1'b1;
    chain_q = '0;
    chain_wir_upd = '0;
    chain_dr_upd = '0;
    chain_wir_cap = CHAIN_BITS'(32'h0000_0A5C);
    chain_dr_cap = CHAIN_BITS'(32'h0000_0361);
    pad_q = '0;
    pad_upd = '0;
    pad_cap = PAD_BITS'(32'h0000_02D3);
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "standard";
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir=<folder> given");
      $fatal(1, "no rundir");
    end
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    u_ref.check_en = 1'b1;
    // The controller's state register against the model's state diagram at
    // every clock: this also tells apart the transitions whose wrong target
    // the pins cannot show (from Test-Logic-Reset to Run-Test/Idle or to
    // Update-DR under IDCODE, from Update-IR to Run-Test/Idle or back).
    u_ref.state_check_en = 1'b1;
    repeat (4) @(posedge clk);
    step_check = 1'b1;
    if (mode == "standard" || mode == "pin_window") begin
      // With pin_window, TMS and TDI are valid only in the chapter's window,
      // from each rising TCK edge to one clk period after it, throughout.
      u_drv.hold_noise  = (mode == "pin_window");
      u_drv.setup_noise = (mode == "pin_window");
      phase_reset_routes();
      phase_opcodes();
      phase_tour(rundir, 2, 2);
      phase_tour(rundir, 2, 5);
      phase_wsc();
      phase_pad();
      phase_bridge();
      phase_mid_shift_resets();
      pin_reset(1'b1);
      check_idcode("rst_n with TCK high at the release");
      phase_random(3000);
      phase_beyond_limit();
    end else if (mode == "bridge_edges") begin
      phase_bridge_edges();
    end else if (mode == "beyond_model") begin
      phase_beyond_model(800);
    end else if (mode == "rise_strobe") begin
      phase_rise_strobe();
    end else if (mode == "short_scan") begin
      phase_short_scans();
    end else begin
      error({"unknown +mode=", mode});
    end
    u_drv.idle_clocks(10);
    if (u_ref.mismatches != 0) error($sformatf("%0d mismatches with the model", u_ref.mismatches));
    $display(
        "INFO: %0d clocks, %0d TCK cycles, %0d transfers issued, %0d refused, %0d timed out, %0d short requests dropped",
        clk_edges, u_drv.tck_rise_count, u_ref.issued_count, u_ref.refused_count,
        u_ref.timeout_count, u_ref.short_count);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tap unit test failed");
    end
  end

endmodule

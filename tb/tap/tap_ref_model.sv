// Clock-accurate reference model of herd_tam_tap, written from its chapter of
// the specification (Clocking, The controller, Instruction register, Data
// registers, WSC hand-over, Pad boundary-scan register port, Control access,
// Reset behaviour). It takes the pins and the TAP's inputs, predicts every
// output at every clk edge and compares the TAP's outputs with it at the
// falling edge while check_en is set.
module tap_ref_model
  import herd_tam_pkg::*;
  import tap_tb_pkg::*;
#(
    parameter int          IR_W         = 4,
    parameter logic [31:0] IDCODE_VALUE = 32'h1485_4001
) (
    input logic        clk,
    input logic        rst_n,
    // Pins and the TAP's other inputs
    input logic        tck_i,
    input logic        tms_i,
    input logic        tdi_i,
    input logic        trst_n_i,
    input logic        wso_i,
    input logic        bsr_so_i,
    input logic [31:0] ctl_dat_i,
    input logic        ctl_ack_i,
    input logic        ctl_err_i,
    input logic        ctl_stall_i,
    // The TAP's outputs, compared with the model
    input logic        tdo_o,
    input logic        tdo_oe_o,
    input wsc_t        wsc_o,
    input logic        wsi_o,
    input logic        bsr_select_o,
    input logic        bsr_extest_o,
    input logic        bsr_capture_o,
    input logic        bsr_shift_o,
    input logic        bsr_update_o,
    input logic        bsr_si_o,
    input logic        ctl_cyc_o,
    input logic        ctl_stb_o,
    input logic        ctl_we_o,
    input logic [ 7:0] ctl_adr_o,
    input logic [31:0] ctl_dat_o,
    input logic [ 3:0] ctl_sel_o,
    // The design's controller state register, compared with the model's
    // state (through the chapter's state codes) while state_check_en is set
    input logic [ 3:0] dut_state_i
);

  localparam int CtlDrW = 46;
  localparam int TimeoutClocks = 256;
  localparam logic [IR_W-1:0] OpExtest = IR_W'(8'h00);
  localparam logic [IR_W-1:0] OpSample = IR_W'(8'h01);
  localparam logic [IR_W-1:0] OpIdcode = IR_W'(8'h02);
  localparam logic [IR_W-1:0] OpWirScan = IR_W'(8'h04);
  localparam logic [IR_W-1:0] OpWdrScan = IR_W'(8'h05);
  localparam logic [IR_W-1:0] OpCtlAccess = IR_W'(8'h06);
  localparam logic [IR_W-1:0] IrCapture = IR_W'(8'h01);

  // Comparison control and results (set and read by the bench).
  bit check_en = 1'b0;
  bit state_check_en = 1'b0;
  int mismatches = 0;
  int max_reports = 20;
  longint edge_count = 0;
  // Events the benches count: transfers issued, refused, ended by timeout,
  // and requests dropped from a scan of fewer than 46 shifting steps.
  int issued_count = 0;
  int refused_count = 0;
  int timeout_count = 0;
  int short_count = 0;
  // Resynchronisation after a stretch the model cannot follow (TCK beyond the
  // limit): the bench increments resync_request once the TAP is known to be in
  // Test-Logic-Reset with TDO released and no enable high; the model takes it
  // at the next edge.
  int resync_request = 0;
  int resync_done = 0;

  // Synchroniser (TCK, TMS, TDI, TRST_N), TCK and TRST_N of the clock before
  logic sync1_tck, sync1_tms, sync1_tdi, sync1_trst_n;
  logic sync2_tck, sync2_tms, sync2_tdi, sync2_trst_n;
  logic tck_prev;
  logic trst_prev;

  tap_model_state_e state;
  logic [IR_W-1:0] ir_shift;
  logic [IR_W-1:0] ir;
  logic bypass_dr;
  logic [31:0] idcode_dr;
  logic [CtlDrW-1:0] ctl_dr;

  logic tdo;
  logic tdo_oe;
  logic capture_wr;
  logic shift_wr;
  logic update_wr;
  logic wsi;
  logic wsi_loaded;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_si;
  logic bsr_si_loaded;

  // Bridge
  logic busy;
  logic cyc;
  logic stb;
  logic we;
  logic [7:0] adr;
  logic [31:0] wdata;
  logic [3:0] sel;
  logic done;
  logic ack;
  logic err;
  logic timeout;
  logic refused;
  logic short_scan;
  logic [31:0] rdata;
  int age;
  // Shifting steps since the last CTL_ACCESS Capture-DR, saturating at 46.
  int ctl_steps;
  // The request fields hold from one issue to the next; their value before
  // the first issue after a reset is not the chapter's, so they are compared
  // from that issue on.
  logic req_known;

  // Instruction decode
  logic is_bypass;
  logic is_idcode;
  logic is_bsr;
  logic is_extest;
  logic is_wsc;
  logic is_wir;
  logic is_ctl;
  logic rise;
  logic fall;
  logic reset_cond;

  always_comb begin
    is_extest = (ir == OpExtest);
    is_bsr = (ir == OpExtest) || (ir == OpSample);
    is_idcode = (ir == OpIdcode);
    is_wir = (ir == OpWirScan);
    is_wsc = (ir == OpWirScan) || (ir == OpWdrScan);
    is_ctl = (ir == OpCtlAccess);
    is_bypass = !(is_bsr || is_idcode || is_wsc || is_ctl);
    rise = sync2_tck && !tck_prev;
    fall = !sync2_tck && tck_prev;
    reset_cond = !sync2_trst_n || !trst_prev;
  end

  // Status as CTL_ACCESS captures it.
  function automatic logic [CtlDrW-1:0] status_word();
    return {rdata, 6'b0, short_scan, refused, busy, timeout, err, ack, done, 1'b0};
  endfunction

  always @(posedge clk) edge_count <= edge_count + 1;

  // The TAP's reset synchroniser: asynchronous assertion, release two edges
  // after rst_n rises.
  logic rst_sync1;
  logic rst_sync2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync1 <= 1'b0;
      rst_sync2 <= 1'b0;
    end else begin
      rst_sync1 <= 1'b1;
      rst_sync2 <= rst_sync1;
    end
  end

  always @(posedge clk or negedge rst_sync2) begin
    int next_age;
    if (!rst_sync2) begin
      sync1_tck <= 1'b0;
      sync1_tms <= 1'b1;
      sync1_tdi <= 1'b1;
      sync1_trst_n <= 1'b0;
      sync2_tck <= 1'b0;
      sync2_tms <= 1'b1;
      sync2_tdi <= 1'b1;
      sync2_trst_n <= 1'b0;
      tck_prev <= 1'b0;
      trst_prev <= 1'b0;
      state <= TAP_TEST_LOGIC_RESET;
      ir <= IR_W'(OpIdcode);
      ir_shift <= IrCapture;
      bypass_dr <= 1'b0;
      idcode_dr <= IDCODE_VALUE;
      ctl_dr <= '0;
      tdo <= 1'b0;
      tdo_oe <= 1'b0;
      capture_wr <= 1'b0;
      shift_wr <= 1'b0;
      update_wr <= 1'b0;
      wsi <= 1'b0;
      wsi_loaded <= 1'b0;
      bsr_capture <= 1'b0;
      bsr_shift <= 1'b0;
      bsr_update <= 1'b0;
      bsr_si <= 1'b0;
      bsr_si_loaded <= 1'b0;
      busy <= 1'b0;
      cyc <= 1'b0;
      stb <= 1'b0;
      we <= 1'b0;
      adr <= '0;
      wdata <= '0;
      sel <= '0;
      done <= 1'b0;
      ack <= 1'b0;
      err <= 1'b0;
      timeout <= 1'b0;
      refused <= 1'b0;
      short_scan <= 1'b0;
      rdata <= '0;
      age <= 0;
      ctl_steps <= 0;
      req_known <= 1'b0;
    end else begin
      sync1_tck <= tck_i;
      sync1_tms <= tms_i;
      sync1_tdi <= tdi_i;
      sync1_trst_n <= trst_n_i;
      sync2_tck <= sync1_tck;
      sync2_tms <= sync1_tms;
      sync2_tdi <= sync1_tdi;
      sync2_trst_n <= sync1_trst_n;
      tck_prev <= sync2_tck;
      trst_prev <= sync2_trst_n;
      // The enables last one clock.
      capture_wr <= 1'b0;
      shift_wr <= 1'b0;
      update_wr <= 1'b0;
      bsr_capture <= 1'b0;
      bsr_shift <= 1'b0;
      bsr_update <= 1'b0;
      // In Test-Logic-Reset the IR update stage loads IDCODE at every edge.
      if (state == TAP_TEST_LOGIC_RESET) ir <= OpIdcode;

      // Bridge: acceptance, end by ACK or ERR, or the limit.
      if (cyc) begin
        next_age = age + 1;
        age <= next_age;
        if (stb && !ctl_stall_i) stb <= 1'b0;
        if (ctl_ack_i || ctl_err_i) begin
          cyc   <= 1'b0;
          stb   <= 1'b0;
          busy  <= 1'b0;
          done  <= 1'b1;
          ack   <= ctl_ack_i;
          err   <= ctl_err_i;
          rdata <= (ctl_ack_i && !we) ? ctl_dat_i : 32'h0;
        end else if (next_age >= TimeoutClocks) begin
          cyc <= 1'b0;
          stb <= 1'b0;
          busy <= 1'b0;
          done <= 1'b1;
          timeout <= 1'b1;
          timeout_count++;
        end
      end

      if (resync_request != resync_done) begin
        resync_done <= resync_request;
        state <= TAP_TEST_LOGIC_RESET;
        ir <= OpIdcode;
        tdo <= 1'b0;
        tdo_oe <= 1'b0;
        // WSI and the pad serial input are unknown to the model until their
        // next load.
        wsi_loaded <= 1'b0;
        bsr_si_loaded <= 1'b0;
      end else if (reset_cond) begin
        state  <= TAP_TEST_LOGIC_RESET;
        tdo    <= 1'b0;
        tdo_oe <= 1'b0;
      end else if (rise) begin
        case (state)
          TAP_CAPTURE_IR: ir_shift <= IrCapture;
          TAP_SHIFT_IR: ir_shift <= {sync2_tdi, ir_shift[IR_W-1:1]};
          TAP_CAPTURE_DR: begin
            if (is_bypass) bypass_dr <= 1'b0;
            if (is_idcode) idcode_dr <= IDCODE_VALUE;
            if (is_ctl) begin
              ctl_dr <= status_word();
              refused <= 1'b0;
              short_scan <= 1'b0;
              ctl_steps <= 0;
            end
            capture_wr  <= is_wsc;
            bsr_capture <= is_bsr;
          end
          TAP_SHIFT_DR: begin
            if (is_bypass) bypass_dr <= sync2_tdi;
            if (is_idcode) idcode_dr <= {sync2_tdi, idcode_dr[31:1]};
            if (is_ctl) begin
              ctl_dr <= {sync2_tdi, ctl_dr[CtlDrW-1:1]};
              if (ctl_steps < CtlDrW) ctl_steps <= ctl_steps + 1;
            end
            shift_wr  <= is_wsc;
            bsr_shift <= is_bsr;
            // WSI loads under the wrapper-chain instructions only, the pad
            // serial input under the pad-register ones; otherwise each holds.
            if (is_wsc) begin
              wsi <= sync2_tdi;
              wsi_loaded <= 1'b1;
            end
            if (is_bsr) begin
              bsr_si <= sync2_tdi;
              bsr_si_loaded <= 1'b1;
            end
          end
          default: ;
        endcase
        state <= tap_next(state, sync2_tms);
      end else if (fall) begin
        case (state)
          TAP_UPDATE_IR: ir <= ir_shift;
          TAP_UPDATE_DR: begin
            update_wr  <= is_wsc;
            bsr_update <= is_bsr;
            if (is_ctl && ctl_dr[0]) begin
              // A scan shorter than the register leaves captured status bits
              // in the request fields: dropped, busy or not.
              if (ctl_steps < CtlDrW) begin
                short_scan <= 1'b1;
                short_count++;
              end else if (busy) begin
                refused <= 1'b1;
                refused_count++;
              end else begin
                busy <= 1'b1;
                cyc <= 1'b1;
                stb <= 1'b1;
                we <= ctl_dr[1];
                sel <= ctl_dr[5:2];
                adr <= ctl_dr[13:6];
                wdata <= ctl_dr[45:14];
                done <= 1'b0;
                ack <= 1'b0;
                err <= 1'b0;
                timeout <= 1'b0;
                rdata <= '0;
                age <= 0;
                req_known <= 1'b1;
                issued_count++;
              end
            end
          end
          default: ;
        endcase
        if (state == TAP_SHIFT_IR) begin
          tdo    <= ir_shift[0];
          tdo_oe <= 1'b1;
        end else if (state == TAP_SHIFT_DR) begin
          tdo_oe <= 1'b1;
          if (is_bsr) tdo <= bsr_so_i;
          else if (is_wsc) tdo <= wso_i;
          else if (is_idcode) tdo <= idcode_dr[0];
          else if (is_ctl) tdo <= ctl_dr[0];
          else tdo <= bypass_dr;
        end else begin
          tdo    <= 1'b0;
          tdo_oe <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison at the falling edge, when every output has settled
  // ---------------------------------------------------------------------------
  task automatic mismatch(input string what, input logic [63:0] got, input logic [63:0] want);
    mismatches++;
    if (mismatches <= max_reports)
      $display(
          "TEST FAILED: tap model: %s is 0x%0h, model 0x%0h at clk edge %0d (state %s, IR 0x%0h)",
          what,
          got,
          want,
          edge_count,
          state.name(),
          ir
      );
  endtask

  always @(negedge clk) begin
    if (check_en && rst_n === 1'b1) begin
      if (state_check_en && dut_state_i !== tap_state_code(state))
        mismatch("controller state code", 64'(dut_state_i), 64'(tap_state_code(state)));
      if (tdo_o !== tdo) mismatch("tdo_o", 64'(tdo_o), 64'(tdo));
      if (tdo_oe_o !== tdo_oe) mismatch("tdo_oe_o", 64'(tdo_oe_o), 64'(tdo_oe));
      if (wsc_o.select_wir !== is_wir)
        mismatch("wsc_o.select_wir", 64'(wsc_o.select_wir), 64'(is_wir));
      if (wsc_o.capture_wr !== capture_wr)
        mismatch("wsc_o.capture_wr", 64'(wsc_o.capture_wr), 64'(capture_wr));
      if (wsc_o.shift_wr !== shift_wr)
        mismatch("wsc_o.shift_wr", 64'(wsc_o.shift_wr), 64'(shift_wr));
      if (wsc_o.update_wr !== update_wr)
        mismatch("wsc_o.update_wr", 64'(wsc_o.update_wr), 64'(update_wr));
      if (wsc_o.wrstn !== (state != TAP_TEST_LOGIC_RESET))
        mismatch("wsc_o.wrstn", 64'(wsc_o.wrstn), 64'(state != TAP_TEST_LOGIC_RESET));
      // WSI and the pad serial input at every clock from their first load on
      // (they hold between loads).
      if (wsi_loaded && wsi_o !== wsi) mismatch("wsi_o", 64'(wsi_o), 64'(wsi));
      if (bsr_si_loaded && bsr_si_o !== bsr_si) mismatch("bsr_si_o", 64'(bsr_si_o), 64'(bsr_si));
      if (bsr_select_o !== is_bsr) mismatch("bsr_select_o", 64'(bsr_select_o), 64'(is_bsr));
      if (bsr_extest_o !== is_extest) mismatch("bsr_extest_o", 64'(bsr_extest_o), 64'(is_extest));
      if (bsr_capture_o !== bsr_capture)
        mismatch("bsr_capture_o", 64'(bsr_capture_o), 64'(bsr_capture));
      if (bsr_shift_o !== bsr_shift) mismatch("bsr_shift_o", 64'(bsr_shift_o), 64'(bsr_shift));
      if (bsr_update_o !== bsr_update) mismatch("bsr_update_o", 64'(bsr_update_o), 64'(bsr_update));
      if (ctl_cyc_o !== cyc) mismatch("ctl_cyc_o", 64'(ctl_cyc_o), 64'(cyc));
      if (ctl_stb_o !== stb) mismatch("ctl_stb_o", 64'(ctl_stb_o), 64'(stb));
      // The request fields at every clock from the first issue on: they load
      // at an issue, reads included, and hold until the next.
      if (req_known) begin
        if (ctl_we_o !== we) mismatch("ctl_we_o", 64'(ctl_we_o), 64'(we));
        if (ctl_adr_o !== adr) mismatch("ctl_adr_o", 64'(ctl_adr_o), 64'(adr));
        if (ctl_sel_o !== sel) mismatch("ctl_sel_o", 64'(ctl_sel_o), 64'(sel));
        if (ctl_dat_o !== wdata) mismatch("ctl_dat_o", 64'(ctl_dat_o), 64'(wdata));
      end
    end
  end

endmodule

// Wrapper boundary register (WBR): input and output cells on the non-excluded
// functional bits, spread over TAM_W segments. Segment s runs from WPI[s] to
// WPO[s] (with core chain s inside in INTEST); the serial WBR is the segments
// concatenated from WSI, segment 0 first, to WSO.
module herd_tam_wbr #(
    parameter int unsigned             TAM_W       = 8,
    parameter int unsigned             IN_W        = 8,
    parameter int unsigned             OUT_W       = 8,
    parameter logic        [ IN_W-1:0] IN_EXCLUDE  = '0,
    parameter logic        [OUT_W-1:0] OUT_EXCLUDE = '0,
    parameter logic        [ IN_W-1:0] IN_SAFE     = '0,
    parameter logic        [OUT_W-1:0] OUT_SAFE    = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             update_rst_n_i,    // WRSTN: update stages to safe
    input  logic             shift_en_i,        // every cell takes its predecessor
    input  logic             ser_shift_i,       // the shift runs on the serial path
    input  logic             in_capture_en_i,   // input cells take the tile inputs
    input  logic             out_capture_en_i,  // output cells take the core outputs
    input  logic             update_en_i,       // output update stages load
    input  logic             core_chain_i,      // wrp_ctrl_t.core_test: chain s in segment s
    input  logic             in_safe_i,         // wrp_ctrl_t.in_safe
    input  logic             in_cell_i,         // wrp_ctrl_t.in_cell
    input  logic             out_safe_i,        // wrp_ctrl_t.out_safe
    input  logic             out_update_i,      // wrp_ctrl_t.out_update
    input  logic             wsi_i,
    output logic             wbr_wso_o,         // tail of segment TAM_W-1
    input  logic [TAM_W-1:0] wpi_i,
    output logic [TAM_W-1:0] wbr_wpo_o,         // tail of each segment
    input  logic [ IN_W-1:0] chip_wrp_func_i,
    output logic [ IN_W-1:0] wbr_core_func_o,
    input  logic [OUT_W-1:0] core_wrp_func_i,
    output logic [OUT_W-1:0] wbr_chip_func_o,
    output logic [TAM_W-1:0] wbr_core_scan_o,   // scan-in of core chain s
    input  logic [TAM_W-1:0] core_wrp_scan_i    // scan-out of core chain s
);

  // ---------------------------------------------------------------------------
  // Placement, fixed at elaboration. Cells are numbered c = 0 .. N_CELLS-1:
  // input cell j is c = j, output cell k is c = N_IN + k. Cell c sits in
  // segment c mod TAM_W, so its predecessor in the segment is cell c - TAM_W,
  // and within a segment the input cells come first in ascending j, then the
  // output cells in ascending k, as the specification orders them.
  // ---------------------------------------------------------------------------
  function automatic int unsigned in_cells_below(int unsigned bit_idx);
    in_cells_below = 0;
    for (int unsigned i = 0; i < bit_idx; i++) begin
      in_cells_below += int'(!IN_EXCLUDE[i]);
    end
  endfunction

  function automatic int unsigned out_cells_below(int unsigned bit_idx);
    out_cells_below = 0;
    for (int unsigned i = 0; i < bit_idx; i++) begin
      out_cells_below += int'(!OUT_EXCLUDE[i]);
    end
  endfunction

  localparam int unsigned N_IN = in_cells_below(IN_W);
  localparam int unsigned N_OUT = out_cells_below(OUT_W);
  localparam int unsigned N_CELLS = N_IN + N_OUT;
  // Keeps the cell vectors legal while elaboration reports too few cells.
  localparam int unsigned CELL_VEC_W = (N_CELLS > 0) ? N_CELLS : 1;

  logic [CELL_VEC_W-1:0] cell_scan;  // shift stage of cell c
  logic [CELL_VEC_W-1:0] cell_pred;  // scan input of cell c
  logic [     TAM_W-1:0] seg_head;  // scan source of segment s's first cell

  // The specification needs at least TAM_W cells, so that no segment is empty.
  // $fatal names the reason; since Verilator under -Wno-fatal reports it only
  // as a warning, an instance of an undefined module also stops elaboration.
  if (N_CELLS < TAM_W) begin : g_too_few_cells
    $fatal(1, "herd_tam_wbr: fewer WBR cells (non-excluded bits) than TAM_W segments");
    herd_tam_wbr_needs_at_least_tam_w_cells u_stop ();
  end else begin : g_wbr

    // -------------------------------------------------------------------------
    // Segment ends
    // -------------------------------------------------------------------------
    for (genvar s = 0; s < TAM_W; s++) begin : g_seg
      localparam int unsigned SEG = s;
      // Last cell of the segment: the tail seen by WPO[s] and by the serial path.
      localparam int unsigned SEG_LAST = SEG + ((N_CELLS - 1 - SEG) / TAM_W) * TAM_W;

      // A serial shift (EXTEST only) chains segment s behind segment s-1; a
      // parallel shift takes WPI[s]. This mux feeds flop D inputs only.
      if (s == 0) begin : g_head_wsi
        assign seg_head[s] = ser_shift_i ? wsi_i : wpi_i[s];
      end else begin : g_head_chain
        localparam int unsigned PREV_LAST = (SEG - 1) + ((N_CELLS - SEG) / TAM_W) * TAM_W;
        assign seg_head[s] = ser_shift_i ? cell_scan[PREV_LAST] : wpi_i[s];
      end

      // The core chain's scan-in is the tail of the segment's input cells.
      if (SEG < N_IN) begin : g_core_scan_cell
        localparam int unsigned IN_LAST = SEG + ((N_IN - 1 - SEG) / TAM_W) * TAM_W;
        assign wbr_core_scan_o[s] = cell_scan[IN_LAST];
      end else begin : g_core_scan_wpi
        assign wbr_core_scan_o[s] = wpi_i[s];
      end

      // A segment without output cells ends in the core chain in INTEST.
      if (SEG_LAST >= N_IN) begin : g_tail_out_cell
        assign wbr_wpo_o[s] = cell_scan[SEG_LAST];
      end else begin : g_tail_core
        assign wbr_wpo_o[s] = core_chain_i ? core_wrp_scan_i[s] : cell_scan[SEG_LAST];
      end
    end

    // The serial WBR ends in the last cell of segment TAM_W-1 and never passes
    // through a core chain.
    localparam int unsigned WSO_CELL = (TAM_W - 1) + ((N_CELLS - TAM_W) / TAM_W) * TAM_W;
    assign wbr_wso_o = cell_scan[WSO_CELL];

    // -------------------------------------------------------------------------
    // Links between cells
    // -------------------------------------------------------------------------
    for (genvar c = 0; c < N_CELLS; c++) begin : g_link
      localparam int unsigned CELL = c;
      localparam int unsigned SEG = CELL % TAM_W;
      if (CELL < N_IN) begin : g_in
        if (CELL >= TAM_W) begin : g_prev
          assign cell_pred[CELL] = cell_scan[CELL-TAM_W];
        end else begin : g_first
          assign cell_pred[CELL] = seg_head[SEG];
        end
      end else begin : g_out
        if (CELL >= N_IN + TAM_W) begin : g_prev
          assign cell_pred[CELL] = cell_scan[CELL-TAM_W];
        end else if (CELL >= TAM_W) begin : g_first_after_in
          // First output cell behind the segment's input cells: in INTEST the
          // core chain sits between them.
          assign cell_pred[CELL] = core_chain_i ? core_wrp_scan_i[SEG] : cell_scan[CELL-TAM_W];
        end else begin : g_first_of_seg
          assign cell_pred[CELL] = core_chain_i ? core_wrp_scan_i[SEG] : seg_head[SEG];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Cells on the functional bits; excluded bits have no cell and no mux
    // -------------------------------------------------------------------------
    for (genvar i = 0; i < IN_W; i++) begin : g_in_bit
      if (IN_EXCLUDE[i]) begin : g_excluded
        assign wbr_core_func_o[i] = chip_wrp_func_i[i];
      end else begin : g_cell
        localparam int unsigned CELL = in_cells_below(i);
        herd_tam_wbr_in_cell #(
            .SAFE_VALUE(IN_SAFE[i])
        ) u_in_cell (
            .clk         (clk),
            .rst_n       (rst_n),
            .shift_en_i  (shift_en_i),
            .capture_en_i(in_capture_en_i),
            .scan_i      (cell_pred[CELL]),
            .scan_o      (cell_scan[CELL]),
            .func_i      (chip_wrp_func_i[i]),
            .func_o      (wbr_core_func_o[i]),
            .safe_sel_i  (in_safe_i),
            .cell_sel_i  (in_cell_i)
        );
      end
    end

    // With every bit of one side excluded, that side's strobes and selects have
    // nothing to drive.
    if (N_IN == 0) begin : g_no_in_cells
      logic unused_in_ctrl;
      assign unused_in_ctrl = ^{in_capture_en_i, in_safe_i, in_cell_i};
    end
    if (N_OUT == 0) begin : g_no_out_cells
      logic unused_out_ctrl;
      assign unused_out_ctrl = ^{update_rst_n_i, out_capture_en_i, update_en_i, out_safe_i,
                                 out_update_i};
    end

    for (genvar o = 0; o < OUT_W; o++) begin : g_out_bit
      if (OUT_EXCLUDE[o]) begin : g_excluded
        assign wbr_chip_func_o[o] = core_wrp_func_i[o];
      end else begin : g_cell
        localparam int unsigned CELL = N_IN + out_cells_below(o);
        herd_tam_wbr_out_cell #(
            .SAFE_VALUE(OUT_SAFE[o])
        ) u_out_cell (
            .clk           (clk),
            .rst_n         (rst_n),
            .update_rst_n_i(update_rst_n_i),
            .shift_en_i    (shift_en_i),
            .capture_en_i  (out_capture_en_i),
            .update_en_i   (update_en_i),
            .scan_i        (cell_pred[CELL]),
            .scan_o        (cell_scan[CELL]),
            .func_i        (core_wrp_func_i[o]),
            .func_o        (wbr_chip_func_o[o]),
            .safe_sel_i    (out_safe_i),
            .update_sel_i  (out_update_i)
        );
      end
    end
  end

endmodule

Coverage
========

``make coverage`` builds every Verilator test of ``unit_wrapper.tests``,
``unit_engine.tests``, ``top.tests`` and ``unit_cov.tests`` with line and
user coverage (``tests/run.py --coverage``, builds in
``build/sim/verilator-cov/``, which ``make test`` reuses while no file has
changed, runs in ``build/cov/``), merges the runs' data files with ``verilator_coverage`` and
measures each top over the files of its list, ``rtl/engine.f`` and
``rtl/wrapper.f``. Companion blocks' manifests measure their own tops and are
not part of it. The coverage runs start from zero initial state instead of a
random one: before the first reset edge a random state word would run a full
case statement's unreachable default once and count it.

.. list-table:: Rules
   :header-rows: 1
   :widths: 22 78

   * - item
     - rule
   * - line
     - a source line inside a statement block or a decision arm of the RTL;
       covered when every point on it ran in some test
   * - branch
     - every arm of an ``if`` (the implicit empty ``else`` included), every
       case item and both arms of a ``?:``
   * - target
     - at least 90 % of the lines and 90 % of the branches of each top;
       either figure below fails
   * - exclusion
     - only in ``tests/coverage.waive``, one line a point: file, point kind,
       source line text and reason; a waived point that ran, or a line that
       matches no point, fails
   * - cover points
     - every bin (crosses included) of the covergroups and every cover
       property of ``sva/herd_tam_engine_cov.sv`` and
       ``sva/herd_tam_wrapper_cov.sv``, bound to the tops in coverage builds
       only, hit at least once; each is printed with its count
   * - report
     - ``build/coverage/uncovered.txt``: the figures, lines and branches per
       file, every uncovered line and branch, every waived point and every
       cover point with its count; annotated sources and lcov info beside it
   * - failure
     - a failing test, a missing tool, data file or report output, an
       unparsable data line, a file of a list with processes and no point

Exclusions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - points
     - why no input reaches them
   * - ``herd_tam_seq``: default of the run-state case and of the beat-kind
       case; ``herd_tam_serial``: default of the state case
     - full case statements: the state is reset and only ever assigned the
       named values the items list
   * - ``herd_tam_wir``: ``mode.transit`` item and default of
       ``mode_ctrl``
     - the function is only called with ``op_mode``'s result and the NORMAL
       constant, both one-hot and never ``transit``
   * - ``herd_tam_wbr``: ``in_cells_below`` and ``out_cells_below``
     - constant functions of the cell placement, evaluated at elaboration
       only

Cover points of the engine
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - name
     - what it shows
     - hit by
   * - ``cg_eng_params``
     - a completed run at N_TILES 4, between and 64; every TAM_LATENCY; TAM_W
       1, between and 8; CHAIN_LEN a multiple of TAM_W or not
     - ``engine_seq*``, ``top_*``, ``cov_top_w1``
   * - ``cg_eng_start``
     - START of inward and outward runs, each with and without stop on fail
       (cross), FAIL_SKIP zero and not, fetch timeout off and on
     - ``engine_seq*``, ``top_stop*``
   * - ``cg_eng_end``
     - runs done, stopped, aborted by ERR, by the timeout and by software;
       inward and outward
     - ``engine_seq*``, ``top_corner_n4``
   * - ``cg_eng_slot``
     - shift, capture and update slots to active and inactive tiles (cross)
     - ``engine_seq*``, ``top_outward_multi*``
   * - ``cg_eng_ser``, ``cg_eng_scan``, ``cg_eng_bcast``
     - serial commands of each kind; scans of the WIR and the data registers
       with and without capture and update (crosses); broadcasts of every
       instruction and of undefined opcodes
     - ``top_wir``, ``top_modes*``, ``top_extest_serial*``,
       ``cov_serial_reset*``
   * - ``cg_eng_write``, ``cg_eng_read``
     - every writable register written, every register read
     - ``engine_seq*``
   * - ``c_stall``, ``c_stall_n4``, ``c_fetch_wait_state``,
       ``c_fetch_wait_state_n4``, ``c_prefetch_full``
     - lost slots and wait states of the pattern slave, also at N_TILES 4;
       a full prefetch FIFO
     - ``engine_seq*``, ``top_corner_*``, ``top_stop_n4``
   * - ``c_abort_in_prefill``, ``c_abort_in_issue``, ``c_abort_in_stall``,
       ``c_abort_after_last_issue``, ``c_abort_wins_over_stop``,
       ``c_fetch_err``, ``c_fetch_timeout``
     - aborts by where they land, the abort ignored once the last slot
       issued, an abort and a stop in one clock
     - ``engine_seq*``, ``top_corner_n4``, ``top_stop``
   * - ``c_stop``, ``c_stop_after_last_issue``
     - stop on fail, and a failing compare after the last issue
     - ``engine_seq*``, ``top_stop*``
   * - ``c_fail_recorded_first``, ``c_fail_recorded_skipped``,
       ``c_fail_before_record``, ``c_fail_after_record``,
       ``c_fail_count_saturated``
     - the fail walk at the context merge; the fail count saturated
     - ``engine_seq*``, ``top_fail_walk``, ``top_saturation``
   * - ``c_start_busy_run``, ``c_start_busy_serial``,
       ``c_start_empty_mask``, ``c_start_pat_count_zero``,
       ``c_start_shift_beats_zero``
     - START refused while busy, and with each bad configuration
     - ``engine_seq*``, ``top_corner_n4``
   * - ``c_ser_refused_run_busy``, ``c_ser_refused_ser_busy``,
       ``c_ser_refused_external``, ``c_ser_refused_reserved``
     - a serial command (a WIR write mid-run included) refused for each cause
     - ``top_corner_n4``, ``top_wir``, ``top_wsc_ext``
   * - ``c_wsc_sel_external``, ``c_wsc_sel_internal``, ``c_wsc_sel_refused``
     - the WSC source switched both ways, and refused while busy
     - ``top_wsc_ext``, ``top_wir``
   * - ``c_ctl_unmapped``, ``c_ctl_stalled_request``,
       ``c_diag_read_while_busy``, ``c_irq``
     - ERR on an unmapped address, a stalled control request, DIAG_CTX read
       while a run is busy, the interrupt
     - ``engine_seq*``, ``top_wir``
   * - ``c_soft_reset_in_run``, ``c_soft_reset_idle``,
       ``c_soft_reset_in_serial``, ``c_pin_reset_in_run``,
       ``c_pin_reset_in_serial``
     - soft and pin reset during a run, during a serial command, and idle
     - ``top_corner_n4``, ``top_wsc_ext``, ``cov_serial_reset*``,
       ``engine_seq*``

Cover points of the wrapper
---------------------------

These are the cover points of the wrapper unit tests' plan, counted here at
the wrapper's ports and flops in every test that has a wrapper.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - name
     - what it shows
     - hit by
   * - ``cg_wrp_change``
     - every change between two of the five instructions, same to same
       included (cross)
     - ``wrapper_*``, ``top_modes``
   * - ``cg_wrp_opcode``
     - every opcode 0x0 to 0xF loaded by UpdateWR
     - ``wrapper_*``
   * - ``cg_wrp_wpc``, ``cg_wrp_dr``
     - every WPC strobe and every data-register WSC strobe after the
       priority, alone, in each of the five instructions (crosses)
     - ``wrapper_*``, ``top_outward*``, ``top_extest_serial*``
   * - ``cg_wrp_vector``, ``cg_wrp_vector_wrstn``
     - in each of the five instructions every one of the 64 vectors of WPC
       and data-register WSC strobes with WRSTN high, and every one of the 8
       WPC vectors with WRSTN low (crosses)
     - ``wrapper_*``
   * - ``c_wsc_multi_strobe``, ``c_wrstn_with_strobe``,
       ``c_wrstn_in_serial_shift``, ``c_wrstn_in_parallel_shift``,
       ``c_wpc_ignored``
     - two or more WSC strobes in a clock, WRSTN with a WSC strobe and in a
       serial and a parallel shift, a WPC strobe ignored in NORMAL or
       ISOLATE
     - ``wrapper_*``
   * - ``c_change_to_undefined``, ``c_change_from_undefined``
     - a change to and from an undefined opcode
     - ``wrapper_*``, ``top_wir``, ``top_modes``
   * - ``c_transit``, ``c_transit_update``, ``c_transit_wir_capture``,
       ``c_transit_wir_shift``, ``c_transit_wrstn``, ``c_transit_wpc``,
       ``c_transit_dr_strobe``, ``c_pin_reset_in_transit``
     - an intermediate clock, and in it a second UpdateWR, CaptureWR and
       ShiftWR of the WIR, WRSTN, a WPC or data-register strobe, ``rst_n``
     - ``wrapper_*``, ``top_modes*``
   * - ``c_wir_capture``, ``c_wby_capture``, ``c_wby_shift``,
       ``c_wbr_serial_capture``, ``c_wbr_serial_shift``,
       ``c_wbr_serial_update``, ``c_wbr_in_capture``, ``c_wbr_out_capture``,
       ``c_wbr_update``, ``c_bypass_shift``
     - every register action: WIR readback, WBY, serial and parallel WBR
       capture, shift and update, INTEST capture, the parallel bypass
     - ``top_*``, ``wrapper_*``, ``cov_serial_reset*``
   * - ``c_wrstn_from_test_mode``, ``c_pin_reset_in_test_mode``,
       ``c_pin_reset_in_serial_shift``, ``c_pin_reset_in_parallel_shift``
     - WRSTN and ``rst_n`` from a test instruction and in a serial and a
       parallel shift
     - ``top_corner_n4``, ``wrapper_*``, ``cov_serial_reset*``

Tests added for coverage
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test (bench)
     - what it checks
     - configurations
   * - ``cov_serial_reset`` (``tb_cov_serial_reset``)
     - the engine with a daisy chain of wrappers: CTRL.SOFT_RESET in the
       middle of a WIR broadcast, a WIR scan and a WBR scan with update, in
       the WRSTN clocks of a wrapper reset command and while idle; no strobe
       after the pulse clock and no UpdateWR of the cut command, WRSTN low in
       exactly the two clocks after the pulse, SER_BUSY read every clock (1
       from the clock after the accept to the last WRSTN clock), no error
       bit, SER_CMD and PAT_BASE kept, every wrapper NORMAL (transparent
       ports, WPO 0, WIR readback), the next broadcast correct; INTEST,
       EXTEST and ISOLATE port values from the instruction table
     - N_TILES 4; 16 (two readback scans)
   * - ``cov_top_w1`` (``herd_tam_top_tb``)
     - WIR loading and inward runs with faults at TAM_W 1, N_TILES 5,
       CHAIN_LEN 20, TAM_LATENCY 2 split over both TAM directions
     - case ``cov_top_w1``
   * - ``cov_engine_seq_n5_w1`` (``tb_engine_seq``)
     - the sequencer bench at TAM_W 1, N_TILES 5, CHAIN_LEN 13,
       TAM_LATENCY 1; Icarus passes, the Verilator line is a known failure
       of the bench (its mid-run reset phase expects a fail that seed 5's
       random masks do not produce at one lane)
     - seed 5

Last run: 45 tests passed and one known failure; engine 100 % of 675 lines
and 335 branches, wrapper 100 % of 117 lines and 74 branches, after the 13
waived points above; all 677 cover points hit. From clean build folders it
took 32 CPU minutes (14 minutes on three jobs of a shared, loaded machine);
not measured: about 5 minutes on 8 free cores, about 17 on 2, estimated.

Mutants
=======

``make mutants`` runs the one-line faults of ``tests/mutants.tsv``: deliberate
test bugs, each applied by ``tests/mutants.py`` to a copy of the tree under
``build/mutants/<id>/`` (never to ``rtl/``), then the row's test is run there on
Verilator. A kill is that test failing on its checks, a bound assertion or its
cycle watchdog; a build error or a wall-clock time-out is an error, never a
kill. The runner also checks that the old text still stands on the row's line
(else the table is stale and the target fails) and that every killing test
passes on the unchanged tree.

The table's header gives the candidate-line filter and the ``shuf`` command
with its fixed seed that drew the lines (from the engine's and the wrapper's
file lists), and the rule that classed them: 15 in control logic, 15 in
datapath. Every drawn fault built, so no line was replaced; no row is waived.

.. list-table:: Tests written for the table (``tests/unit_mut.tests``)
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it checks, from the specification
   * - ``mut_engine_regs_runs``
     - the engine alone with a TAM responder: the reset value of every
       register, byte-lane writes to every read-write register, and inward,
       outward, slow-fetch and aborted runs that must end within the stated
       run time with the stated status, maps and counters (a hang fails at
       once instead of at the watchdog)
   * - ``mut_wrapper_reset``
     - the wrapper alone: update stages loaded over the serial port in
       EXTEST, then ``rst_n`` or WRSTN, then EXTEST loaded again with no
       data-register access: the tile outputs read their safe values

Before these two tests the suite killed 25 of the 30 faults: three survived
(a SER_CMD byte-lane select, the output cell's reset value, SER_DOUT's reset
value) and two only hung until ``engine_seq``'s watchdog after minutes.

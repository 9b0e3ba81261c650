==================
herd-tam test plan
==================

The test plan maps the specification to tests. Every test is a line of a
manifest in ``tests/`` (``unit_wrapper.tests``, ``unit_engine.tests``,
``top.tests``, and one per companion block, such as ``tap.tests``) and runs on Verilator and Icarus Verilog unless its line says
otherwise; ``make test`` runs them all. Every test is self-checking, with
expected values from a model written from the specification (the Python
reference model in ``model/``, or a model inside the testbench); it prints
``TEST PASSED`` or ``TEST FAILED: <reason>``, and ``FIGURE:`` lines for the
targets it measures. Verilator runs add the bound assertion checkers of
``sva/`` and start from random initial state; Icarus runs start from X.

The sections below are the wrapper's unit tests, the engine's unit tests and
the top-level tests, then those of each companion block.

.. include:: tp_wrapper.rst

.. include:: tp_engine.rst

.. include:: tp_top.rst

.. include:: tp_tap.rst

.. include:: tp_prpg.rst

.. include:: tp_misr.rst

.. include:: tp_coverage.rst

.. include:: tp_mutants.rst

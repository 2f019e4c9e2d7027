==========================
Reuss-FHC Test Plan
==========================

1 Testbench
===========

Reuss-FHC is verified by cocotb testbenches that drive the ports of
``fhc_top`` or of one unit and compare every result with the Python model
in ``dv/model``. The model is written from the interface specification and
never reads the RTL. Every suite runs on both simulators. Coverage is
measured under Verilator, where ``dv/cover/fhc_cover.sv`` is bound into
``fhc_top`` to count the cover points of Section 4. The bind module is part
of the coverage build only and never of ``rtl/fhc.f``.

Top-level tests start from a random two-state state on both simulators.
The environment holds rst_n low for exactly one rising edge of clk, at the
start of every test and in every reset test, and fails the test when a
reset lasts any other number of cycles. Only ``test_random`` draws longer
resets, of one to five cycles, to soak them as well.

Suites live in ``dv/tests`` and are run by ``dv/run_tests.py``. Top-level
tests end with a replay of every accepted transfer into the model, which
checks each packet byte, each inline check result, the error counters and
the statistics. In ``top_regs`` a bound checker also compares every
statistics read with the number of check results of its counter that came
at least three cycles before the first cycle of the read's access phase.

2 Features and tests
====================

The table below lists each feature with the suite and modules that
exercise it.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Feature
     - Suite
     - Modules
   * - Candidate encoding, expansion and selection
     - top, unit
     - ``test_traffic``, ``test_modcomp`` (top), ``unit/prb_exponent``,
       ``unit/mulaw``, ``unit/modcomp``, ``unit/inline_check``,
       ``unit/select_pack``
   * - Error budget and statistics categories
     - top, top_regs
     - ``test_traffic``, ``test_stats``
   * - Wire format, packing and flush timeout
     - top, unit
     - ``test_traffic``, ``test_modcomp``, ``test_limits``, ``unit/packer``
   * - Throughput, latency and flow control
     - top, unit
     - ``test_traffic``, ``test_modcomp``, ``test_framing``, ``test_limits``,
       ``unit/ingress``
   * - Longest section (273 PRBs)
     - top
     - ``test_limits``
   * - Ingress errors and section tags
     - top, unit
     - ``test_framing``, ``test_limits``, ``unit/ingress``
   * - Reset with traffic in flight
     - top, top_regs
     - ``test_framing``, ``test_idle_reset``
   * - Reset of two cycles with the egress FIFO and the descriptor port
       full, the pending descriptor offered again or dropped: own
       descriptor or orphan section for every later section, drain within
       117 cycles, at most 7 descriptors held
     - top
     - ``test_reset_window``
   * - Register map, strobes, counters and interrupt
     - top_regs, unit
     - ``test_registers``, ``test_stats``, ``unit/regs``
   * - Cycle from which a counter read includes its event
     - top_regs
     - ``test_registers``
   * - Boundary cases: sequence wrap, PRB limit, QAM widths, full queues,
       resets during zero fill and discard, register writes at a section
       start
     - top
     - ``test_review``
   * - Every traffic kind, error and reset mixed at random on fixed seeds
     - top
     - ``test_random``
   * - Enables and budgets taken at section start
     - top_regs, unit
     - ``test_stats``, ``unit/ingress``
   * - IDLE and the software reset sequence
     - top_regs
     - ``test_idle_reset``

3 Coverage
==========

3.1 Targets
-----------

At least 90% of the line points and 90% of the branch points of the RTL
must be hit, and every cover point of Section 4 must be hit. The figures
count the files of ``rtl/fhc.f`` except the package. Points of all suites
are merged, so a unit test and a top-level test both count toward a file.

3.2 Running
-----------

``make coverage`` runs every suite under Verilator with line, branch and
user coverage, merges the data with ``verilator_coverage`` and prints the
figures per file, per unit of ``fhc_top`` and in total, followed by every
cover point with its count and the modules that hit it. The run fails on a
failing test, on figures below the targets, on a missed cover point, and
on any data or exclusion line it cannot read.

3.3 Exclusions
--------------

Exclusions are listed in ``dv/cover/exclusions.txt``, each with its reason.
They are given by source text or region rather than by line number where
possible, so that they follow the RTL. An entry that no longer matches a
point fails the run. The exclusions in use are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Code
     - Reason
   * - ``ifndef SYNTHESIS`` regions of every RTL file
     - Assertion code, not part of the design
   * - Default item of the ingress state case
     - The case lists all four values of the 2-bit state enum
   * - Else of the last-entry test in the packer output buffer
     - The occupancy bound (``a_buffer_overflow``) keeps the last entry out
       of the shift
   * - ``format_width`` in the selector
     - Called with constant arguments only, so the simulator folds it and
       its statements never run

4 Cover points
==============

The cover points are ``cover property`` statements on the ports of
``fhc_top`` and on the nets that join its units. The chosen candidate is
the first one allowed by the section mask whose pass bit is set in
``check_res``, or passthrough when none is. Zero fill is the one point that
reads a net inside a unit (``u_ingress.emit_zero``), because a filled beat
cannot be told from a beat of zero samples on the unit outputs. The table
below lists each point with a module that hits it.

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - Name
     - Meaning
     - Hit by
   * - ``c_cand_mod``
     - Modulation compression chosen
     - ``test_modcomp``
   * - ``c_cand_bfp8``
     - BFP 8 chosen
     - ``test_traffic``
   * - ``c_cand_mu8``
     - Mu-law 8 chosen
     - ``test_traffic``
   * - ``c_cand_bfp9``
     - BFP 9 chosen
     - ``test_traffic``
   * - ``c_cand_mu10``
     - Mu-law 10 chosen
     - ``test_traffic``
   * - ``c_cand_bfp12``
     - BFP 12 chosen
     - ``test_traffic``
   * - ``c_cand_bfp14``
     - BFP 14 chosen
     - ``test_traffic``
   * - ``c_cand_pass``
     - Passthrough chosen
     - ``test_framing``
   * - ``c_stat_mod`` to ``c_stat_fallback``
     - Statistics event of each of the five categories
     - ``test_traffic``, ``test_stats``
   * - ``c_err_invalid``
     - Invalid descriptor event
     - ``test_framing``
   * - ``c_err_disabled``
     - Disabled stream event
     - ``test_framing``
   * - ``c_err_short``
     - Short section event
     - ``test_framing``
   * - ``c_err_long``
     - Long section event
     - ``test_framing``
   * - ``c_err_unmarked``
     - Unmarked beat event
     - ``test_framing``
   * - ``c_err_orphan_desc``
     - Orphan descriptor event
     - ``test_framing``
   * - ``c_err_orphan_sec``
     - Orphan section event
     - ``test_framing``, ``test_limits``
   * - ``c_flush_beat``
     - Partial egress beat without TLAST
     - ``test_modcomp``
   * - ``c_egress_fifo_full``
     - Egress FIFO level at 64 beats
     - ``test_limits``
   * - ``c_iq_held_by_credit``
     - Sample beat held while the FIFO level and the reserved beats leave no
       room for a PRB
     - ``test_traffic``, ``test_limits``
   * - ``c_egress_backpressure``
     - Egress TVALID high with TREADY low
     - ``test_traffic``
   * - ``c_reset_packet_open``
     - Reset asserted while an egress packet is open
     - ``test_framing``, ``test_idle_reset``
   * - ``c_zero_fill``
     - Ingress beat filled with zeros
     - ``test_traffic``, ``test_framing``
   * - ``c_section_1_prb``
     - Section of one PRB
     - ``test_framing``
   * - ``c_section_273_prb``
     - Section of 273 PRBs
     - ``test_limits``
   * - ``c_enable_cleared_open``
     - CTRL.ENABLE clear while the sample source is inside a section
     - ``test_stats``
   * - ``c_budget_0``
     - PRB checked with budget 0
     - ``test_traffic``
   * - ``c_budget_31``
     - PRB checked with budget 31
     - ``test_traffic``
   * - ``c_mulaw_shift_0``
     - Mu-law chosen with shift 0
     - ``test_traffic``
   * - ``c_mulaw_shift_15``
     - Mu-law chosen with shift 15
     - ``test_traffic``
   * - ``c_mod_k1``
     - Modulation compression chosen with k = 1
     - ``test_modcomp``
   * - ``c_mod_k5``
     - Modulation compression chosen with k = 5
     - ``test_modcomp``
   * - ``c_bfp8_exp_9``
     - BFP 8 chosen with exponent 9
     - ``test_traffic``

============
Known issues
============

1 Open items
============

Every failing test, missed target, surviving mutant and part of the
requirements not yet met is listed below with its reason. A failing test
stays in the regression, marked ``xfail`` in its list, and does not stop CI.
Figures name the make target that measured them.

1.1 Failing tests
-----------------

The table lists the tests that fail on the current design.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``commit_scrub`` seed 1, full build
     - A commit PREA of rank 0 is decided in the first cycles of the rank's
       scrub phase, before the scrub ACT (PREA in cycle 20478 of a phase
       that opened in cycle 20474, scrub ACT in cycle 20483). Section 15
       allows only the scrubber's commands from scrub_start until scrub_busy
       falls. No row is closed under a scrub read, and the device model sees
       no violation. The test also takes the phase to end at the REF, while
       the specification ends it when scrub_busy falls, so three of its
       seven flags (PREA in cycles 36890, 45082 and 61466) may be legal.
   * - ``scrub_xsdll`` seed 1, full build
     - The maintenance monitor flags a PHY master grant one cycle after its
       request or acknowledge in the second and third update slots (cycles
       29065 and 45065). Whether the design or the monitor's reading of
       section 14.3 is wrong is not yet settled. The slots that fall inside
       tXSDLL have no scrub phase and keep their REF and ZQCS, as section 15
       gives.
   * - ``scrub_sr_entry`` seed 1, full build
     - Since the scrub phase was closed to other commands, the test's set-up
       no longer makes the idle time end between a scrub ACT and its RD in
       any of its runs, so its own precondition fails. No device, monitor or
       design assertion error is reported.
   * - ``unit_ddr4_model`` seed 1, Verilator only
     - The read check of ``legal_cas`` reports wrong or missing read data at
       nCK 228 in the Verilator build. The bench passes in the simulator
       that CI runs. The split PHY model is not ruled out as the cause.

1.2 Missed targets
------------------

The table lists the requirements' figures that are not met or not measured.

.. list-table:: Targets
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Status
   * - 400 MHz, whole controller
     - Missed after two attempts. The last ``make synth`` of the whole
       controller reports WNS -215.5 ps at ideal clocks, with 247 failing
       endpoints. The worst path runs in vd_arb from the timing counters to
       the registered CAS candidates. The run before the last review fixes
       gave -381.9 ps at ideal clocks and +11.7 ps by the layout estimate.
       vd_arb with vd_timing alone meets 2.5 ns (+20.2 ps, ``make synth
       SYN_TOP=vd_arb SYN_SDC=syn/vd_arb.sdc``). The remaining paths are the
       registered decision and the registers loaded from it in vd_hcmd,
       vd_pwr, vd_ref and vd_dfi. Duplicating the decision per consumer was
       not done.
   * - Layout of the whole controller or of four ports
     - ``make pnr`` lays out each block alone, because the design has no
       reduced-port build. Its figures predate the soft scheduler, the
       scrubber and the last back-end changes.
   * - Coverage and formal in CI
     - Not CI gates. ``make coverage`` measured 99.7 % of Verilator's line
       points and 98.8 % of its branch points on the full build before the
       last review fixes, without the top-level tests of BUILD=min, and no
       cover points of a test plan are placed in the RTL. ``make formal``
       holds every property at its depth but took 137 minutes on the shared
       machine.
   * - Target 2 from a Verilator start
     - In the Verilator coverage run, ``target2_random`` seed 1 draws another
       random start than the simulator and measured 0.593 against 0.633. It
       was not measured again on the final design. The 18 random starts of
       the simulator reach 0.667 or more.

1.3 Parts not yet built
-----------------------

The table lists the parts of the requirements that this release lacks.

.. list-table:: Parts not built
   :header-rows: 1
   :widths: 26 74

   * - Part
     - Status
   * - Bound with scrubbing
     - ``make bound`` does not take SCRUB_EN or SCRUB_COUNT. The cost of one
       scrub line per hard slot (157 cycles on every complete bound with the
       DDR4-3200 set) is worked out in the specification from the slot
       formula and not printed by the bound.
   * - Scrub abort path test
     - The drop of a scrub read still undecided at the abort point has no
       bench case. It was run once with every scrub read forced to abort,
       outside the regression.
   * - Reduced build in coverage
     - The top-level tests of BUILD=min are not in the coverage figures,
       because the top-level bench took 31 minutes to build in Verilator on
       the shared machine.

1.4 Weaknesses
--------------

The table lists faults and limits found by review or by probes that no
failing test shows.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Reason
   * - Scrub walk
     - The walk covers all 2^17 rows whatever the device size, and it
       advances past a line whose read was lost to a loss of read
       synchronisation.
   * - Scrubbing on a soft rank
     - A refresh slot that the credit forces still scrubs while the rank's
       port traffic waits.
   * - Scrub and the idle count
     - Sections 14.4 and 14.5 do not say whether scrub commands restart a
       rank's idle count. The design restarts it.
   * - Target 3 margin
     - The CKE-low residency of 86.3 % is close to 85 %. A harder idle
       pattern (a 1 KiB burst per port every 352 cycles) gave about 76 %,
       partly because power-down is not entered during tRFC.
   * - Worst-case tests
     - The directed worst cases reach 0.39 to 0.48 of the bound and do not
       exercise the update-slot or power-down terms.
   * - Gaps with a soft rank
     - A soft rank's candidates cannot be seen at the DFI, so on map h3s1
       the target 2 tests count bus gaps while every rank has a candidate
       but do not fail on them.
   * - Level 2 reference in ``unit_arb``
     - The reference does not model scrub candidates, so its comparison is
       off during the bench's scrub phases. Its other checks run there.
   * - Hard rank left with CKE low
     - A hard rank whose CKE stays low under a configuration committed
       before init is held, and traffic to it waits without end.
   * - Own tFAW spacing
     - Keeping one requestor's ACTs tFAW apart also slows the first ACTs of
       a burst of bank openings. Target 2 is still met.
   * - File size
     - vd_timing.sv holds about 1,100 lines, above the split guide of about
       600 lines of logic.
   * - Formatting
     - The Verible flag file does not reproduce the committed formatting,
       so ``make format`` is not run.
   * - Ordering model run time
     - The pool model takes about 200 s of its 300 s limit with two threads,
       and ``make model`` does not limit rumur's threads.
   * - Top-level testbench under Verilator
     - Large testbench tasks are kept out of line in Verilator
       (``no_inline_task``), and the IMPURE warning this gives is waived.
       Verilator does not order such tasks against other processes for the
       state they write, so a difference between the two simulators in a
       testbench check should be read with this in mind.
   * - Latency bound
     - The bound is safe but large (140 cycles for an open read without
       maintenance, 1008 with refresh, ZQ and an update slot of 256 cycles,
       ``make bound``).

1.5 Surviving mutants
---------------------

The table lists the rows of ``dv/mutants/mutants.tsv`` that no test kills yet
and that are not waived. They are deliberate test bugs.

.. list-table:: Surviving mutants
   :header-rows: 1
   :widths: 26 74

   * - Mutant
     - Reason
   * - M02 (vd_csr_commit)
     - The overlap scan reaches fewer port pairs. ``commit_refused`` places
       overlaps on all 28 port pairs and every bank-entry pair and times each
       refusal, and still sees no difference. An input that reaches the
       changed commit code is not known.
   * - M08 (vd_axi_port)
     - The line is in assertion-only code that synthesis removes, so the
       design is unchanged. The equivalence run on the whole port did not
       finish within its 15-minute limit.
   * - M35 (vd_soft)
     - With WR_HIGH 0 the mutant holds reads while writes wait. No test
       checks that reads are not held behind writes without batching, and
       the order it gives is legal.

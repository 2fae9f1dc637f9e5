============
Known issues
============

1 Open items
============

Every failing test, missed target, surviving mutant and feature not yet built
is listed below with its reason. A failing test stays in the regression,
marked ``xfail`` in its list, and does not stop CI. Figures name the make
target that measured them.

1.1 Failing tests
-----------------

The table lists the tests that fail on the current design.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``target2_random`` seed 2
     - Data-bus utilization 0.593 against the target 0.633 (``make test``).
       With some random starts the rank in turn waits on its own
       write-to-read time while no other rank has a CAS ready, and the bus
       idles 8 nCK. Seed 1 and the in-phase start reach 0.667. The
       Verilator build draws other random starts from the same seeds, so
       there seed 1 misses (0.593) and seed 2 reaches 0.653.
   * - ``ecc_single_double`` seed 1
     - CE_LOG1 and UE_LOG1 show row 0 instead of the row of the failing line.
       The arbiter does not carry the row in its CAS decision, and the data
       path logs the row from it.
   * - ``unit_ddr4_model`` seed 1, Verilator only
     - The read check of ``legal_cas`` reports read data at nCK 228 wrong or
       missing. The bench passes in the simulator. It fails the same way in
       Verilator with the device model free of its no_inline_task hints, so
       those are not the cause. The split PHY model is not yet ruled out,
       because a Verilator build of the unsplit model did not finish
       compiling.
   * - ``pd_slot`` seed 1, full build
     - A PDE is decided in the first cycle of a hard rank's refresh slot
       (rank 2, cycle 3768) and undone by a PDX two cycles later. The
       specification keeps power-down out of the slot. The power unit
       decides its entry from the hold of the previous cycle.

1.2 Missed targets
------------------

The table lists the requirements' figures that are not met or not measured.

.. list-table:: Targets
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Status
   * - 400 MHz, whole controller
     - ``make synth`` reports WNS -284.1 ps at ideal clocks (vd_timing, from
       the registered CAS decision, which synthesis merges into one flop of
       high fan-out) and +106.8 ps by the layout estimate. Every block laid
       out alone by ``make pnr`` meets 2.5 ns at both corners. The whole
       controller (666,135 cells) is not laid out.
   * - Target 1 with soft saturation
     - Not measured: the soft scheduler is not connected, so the soft ports
       cannot load rank 3.
   * - Target 2
     - Met for the in-phase start and random-start seed 1, missed for
       random-start seed 2 (section 1.1).
   * - Target 3 (CKE-low residency, load enables)
     - Not measured at the top level. The power unit's own bench reached a
       self-refresh residency of 61 to 81 % with its idle settings.
   * - Target 4 (soft throughput)
     - Not measured: the soft scheduler is not connected.
   * - Coverage of 90 % of lines and branches
     - Met on the full build (99.7 % of lines, 98.8 % of branches, ``make
       coverage``), but not in CI. The top-level tests of the reduced build
       were not measured, and the test plan's cover points are not yet
       placed in the RTL.

1.3 Features not built or not connected
---------------------------------------

The table lists the parts of the specification that this release lacks.

.. list-table:: Features
   :header-rows: 1
   :widths: 26 74

   * - Feature
     - Status
   * - Soft-rank scheduler
     - Built with its own bench (``unit_soft``, in CI) but not connected in
       vd_ddrc. A line from a soft port is never accepted, so traffic to a
       soft port stalls.
   * - Patrol scrubber
     - Not built. The refresh slot is sized for no scrub lines and the
       ScrubFit commit check is absent.
   * - Coverage and formal in CI
     - Not yet in CI. ``make coverage`` and ``make formal`` run by hand, and
       their figures are in the README.
   * - Formal run time
     - ``make formal`` passed, but took 137 minutes on the shared machine
       (33 minutes of process time for its longest task), far above a CI
       step.
   * - Reduced build in the coverage figures
     - The top-level tests of BUILD=min were not measured. Their bench was
       not built, because the full top-level bench took 31 minutes to build on
       the shared machine. The unit benches of the reduced build were
       measured.

1.4 Weaknesses found by review
------------------------------

The table lists faults found by reading the design that no test shows yet.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Reason
   * - Refresh slot longer than its window
     - A timing set whose refresh slot exceeds W = tREFI / 32 is not refused
       at commit. vd_ref clips the slot and a REF or ZQCS can be lost; only
       a simulation assertion catches it.
   * - Update slot during DFI low power
     - The update slot does not wait for the DFI low-power exit. Firmware
       must keep LP_WAKEUP_CYCLES below 14 when LP_EN and UPD_SLOT are both
       set.
   * - Soft refresh credit in self-refresh
     - The soft-rank refresh credit drifts towards -8 while the rank is in
       self-refresh. Harmless while the soft scheduler is not connected.
   * - Rank without a CKE entry in the init table
     - Refresh and commit requests reach a rank whose CKE the table never
       raised, and a commit then hangs. The specification requires a CKE
       entry for every rank.
   * - Self-refresh entry REF of a soft rank
     - The REF that precedes SRE is not placed in the rank's refresh window,
       so it can fall within tRFC of another rank's slot REF (359 nCK apart
       in ``self_refresh`` seed 1, tRFC 560). The requirement says no two
       ranks refresh together. The maintenance monitor counts these overlaps
       instead of failing.
   * - Complete-bound table for writes
     - Section 12.6 of the specification lists open and close writes without
       the self-refresh PHY-master term X_sr (883 and 918 cycles), while its
       text adds X_sr to every type. The model and ``make bound`` follow the
       text (995 and 1030).
   * - Top-level testbench under Verilator
     - The testbench keeps its large tasks out of line in Verilator
       (``no_inline_task``), because inlined into one process they made a
       C++ function too large to compile. Those tasks use module state,
       which Verilator reports as IMPURE and the build waives. Verilator
       gives no guarantee on the order of such tasks against other processes
       for the state they write, so a difference between the simulator and
       Verilator in a testbench check should be read with this in mind.
   * - AXI bus-functional model warning
     - The 4 KB crossing warning measures an unaligned INCR burst from its
       unaligned start address and can warn on a legal burst. It is a
       warning only and changes no check.
   * - Latency bound
     - The bound is safe but large (134 cycles for an open read without
       maintenance, 1002 with refresh and the update slot, ``make bound``).
       Its largest part is a rank that keeps its turn while it waits on its
       own write-to-read time.

1.5 Surviving mutants
---------------------

The table lists the rows of ``dv/mutants/mutants.tsv`` that no test kills yet
and are not waived.

.. list-table:: Surviving mutants
   :header-rows: 1
   :widths: 26 74

   * - Mutant
     - Reason
   * - M01 (vd_pwr_rank)
     - The self-refresh idle counter never counts. No test enters
       self-refresh through SR_IDLE.
   * - M02 (vd_csr_commit)
     - The overlap check scans fewer port pairs. The refusal cases of
       ``commit_refused`` and ``unit_csr`` place their overlaps on pairs the
       reduced scan still reaches.
   * - M08 (vd_axi_port)
     - The line is in assertion-only code that synthesis removes, so the
       design is unchanged. The equivalence run on the whole port did not
       finish within its 15-minute limit.
   * - M12 (vd_ref_upd)
     - The controller-update timeout never counts. The PHY models always
       acknowledge a controller update, so the timeout path is not
       exercised.
   * - M29 (vd_arb)
     - The rank in turn no longer issues on its own turn when it can issue
       but not follow within tRTR. Other ranks then fill the bus and every
       check still passes, so no test shows the lost turn.
   * - M31 (vd_arb)
     - The turn bookkeeping for a CAS served in turn is inverted. The
       arbiter stays legal and ordered, and no test measures the turn
       order closely enough to show it.

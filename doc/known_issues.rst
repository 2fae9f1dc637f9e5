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
   * - ``pd_slot`` seed 1, full build
     - A PDE is decided in the first cycle of a hard rank's refresh slot
       (rank 2, cycle 3768) and undone by a PDX two cycles later. The
       specification keeps power-down out of the slot. The power unit
       decides its entry from the hold of the previous cycle. The test
       passes since hard ports take their next line right after the last
       CAS, which moved its traffic, but the power unit is unchanged.

1.2 Missed targets
------------------

The table lists the requirements' figures that are not met or not measured.

.. list-table:: Targets
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Status
   * - 400 MHz, whole controller
     - ``make synth`` reports WNS -381.9 ps at ideal clocks and +11.7 ps by
       the layout estimate. The timing counters no longer load from the
       decision, and vd_arb with vd_timing meets 2.5 ns on its own (+20.2 ps).
       In the whole controller the decision takes about 600 ps longer, and the
       failing paths all end at registers loaded from it (vd_hcmd heads, vd_pwr
       and vd_ref state, the vd_dfi pipeline and the decoded copy in
       vd_timing). Runs during these changes gave between -100.7 and
       -381.9 ps for small RTL differences. Some runs start these paths at
       the configuration registers, which reach the arbiter through the
       maintenance hold of vd_ref and vd_pwr. The whole controller is not
       laid out.
   * - Target 1 with soft saturation
     - Not measured: the soft scheduler is not connected, so the soft ports
       cannot load rank 3.
   * - Target 2
     - Met on the four-hard-rank map for the in-phase start and random starts
       1 to 8. Not measured on h3s1 with the soft rank backlogged, because the
       soft scheduler is not connected. No monitor checks the gap between
       bursts while every rank has a CAS candidate. Such gaps still occur
       (1 decision in 8 such cycles for random start 1, 2 in 1,604 for the
       in-phase start), because the rank in turn and every other rank can
       all be held by their own write-to-read times.
   * - Target 3 (CKE-low residency, load enables)
     - Not measured at the top level. The power unit's own bench reached a
       self-refresh residency of 61 to 81 % with its idle settings.
   * - Target 4 (soft throughput)
     - Not measured: the soft scheduler is not connected.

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
     - Not yet in CI, because the soft scheduler does not run at the top
       level. The SymbiYosys setup in ``formal/`` was run by hand: command
       legality, data-bus order and gap, one command per phase, no PRE/ACT
       to the CAS bank, FCFS order and backlogged bursts within tRTR hold to
       depth 24 with four hard ranks of two requestors and 3-bit counters,
       legality and FCFS to depth 18 with a soft rank. The wait bound of an
       active hard CAS is not proved; it is checked only in simulation.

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
     - The full Verilator build of the top-level testbench did not finish
       compiling (the PHY model's main block becomes one very large C++
       file), so no top-level test has run under Verilator and line and
       branch coverage is not measured.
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

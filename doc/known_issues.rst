============
Known issues
============

1 Open items
============

Version 1.0 has every feature of the requirements and no known data
corruption or hang. Under the constraints with clock uncertainty and real
minimum delays, ``make synth`` of the eight-port controller meets 2.5 ns
with a small margin, and ``make pnr`` of the four-port controller passes
at both corners.
Target 3 is missed under 1 KiB bursts in both
builds (``target3_burst``, ``target3_burst_bg``), and by 0.1 point with
idle batches in BUILD=min (``target3_idle``). The
items below are the tests that fail, the targets that are missed and the
weaknesses found by review or by probes, each with its reason. A failing
test of the regression lists stays in its list, marked ``xfail``, and does
not stop CI. A failing proof, and a failing run that no list holds, is
given with the make target that runs it, which CI does not run. Figures
name the make target that measured them.

1.1 Failing tests
-----------------

The table lists the tests that fail on this version.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``target3_burst`` seed 1, full build and BUILD=min
     - Target 3 is missed under this idle pattern, a 1 KiB burst per soft
       port every 352 cycles. CKE-low residency of rank 3 is 75.8 % in
       the full build and 71.3 % in BUILD=min against 85 %, with no
       wide-register load in an idle cycle (``make test
       TEST=target3_burst SEED=1``). The map of the test places the 16 lines
       of a burst in one bank, so a pair of bursts needs 40 to 83 awake
       cycles by the device timing alone, about 65 of 352 on average, which
       caps the residency near 81.5 % (section 13 of the specification).
   * - ``target3_burst_bg`` seed 1, full build and BUILD=min
     - The same burst pattern on a soft map that spreads consecutive lines
       over the four bank groups. CKE-low residency of rank 3 is 79.1 % in
       the full build and 72.4 % in BUILD=min against 85 %, with no
       wide-register load in an idle cycle (``make test
       TEST=target3_burst_bg SEED=1``). Section 13 of the specification
       gives the awake-time budget of a period on this map (203 to 225 nCK
       against 211 nCK allowed) and where the time goes. Power-down entry
       follows the last CAS by exactly tRDPDEN or tWRPDEN, and the loss is
       in the span of the CAS commands: the pool takes the two ports' lines
       in turn, so bursts that start in one bank group pair their CAS
       commands at tCCD_L, the write drain holds a write burst behind a read
       burst of the other port, and BUILD=min serves each rank in arrival
       order. Two changes of the soft intake order were tried and taken back
       (design review, sections 9 and 10). Neither reached 85 %, and both
       put failing paths into the intake of vd_soft. Of the second, only
       the BUILD=min PRE/ACT look-ahead and the write line placement in the
       AXI port were kept.
   * - ``unit_pwr`` seed 415, full build
     - The refresh stub of the power unit's bench opens a scrub phase on
       rank 1 after completing its PREA without a command, while the rank is
       in its own self-refresh. Section 14.2 gives such a rank no scrub
       phase, and the refresh unit of the design opens none. An SRX that the
       rank had chosen before the slot is then decided inside the phase, and
       the bench's check of commands in a scrub phase fails (``make test
       TEST=unit_pwr SEED=415``). The stub is at fault, not the RTL.
   * - ``soft_serve`` (``make formal-induction``)
     - The service lemma of the wait proof with rank 3 soft fails its
       induction step at k 22, and its base case holds to depth 22. The
       counterexample is the fault given under "Soft CAS to a closed bank"
       below, so ``p_cas_bound`` does not hold with soft candidates as free
       as the harness gives them, and the proof with a soft rank needs the
       rule of ``open_serve``. The task ran 1,185 s of wall time at a load
       average of 19 to 36 from other work.

1.2 Missed targets
------------------

The table lists the requirements' figures that are not met.

.. list-table:: Targets
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Status
   * - Target 3 under a 1 KiB burst pattern
     - See ``target3_burst`` and ``target3_burst_bg`` above.
   * - Target 3 with idle batches in BUILD=min
     - ``target3_idle`` measures 84.9 % CKE-low residency of rank 3 against
       85 %, with no load in an idle cycle (``make test TEST=target3_idle
       BUILD=min SEED=1``). Its soft ports are busy in 13.7 % of the cycles,
       over the 10 % of the target's idle pattern, so the test also fails
       that check and the pattern of the target is not met in this build.
       The test is in no regression list for BUILD=min. ``target3_single``
       meets target 3 in both builds.

1.3 Weaknesses
--------------

The table lists faults and limits found by review or by probes that no
failing test shows.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Reason
   * - Latency bound
     - The bound is safe but large (140 cycles for an open read without
       maintenance, 994 with refresh, ZQ and an update slot of 256 cycles,
       1179 with one scrub line and power-down, ``make bound``). At seed 1
       the worst-case tests reach 0.184 of the CAS wait term C_rd (79 of
       430 nCK, ``make test TEST=bound_cas_wait_rd SEED=1``) and 0.127 of
       C_wr (51 of 402 nCK, ``make test TEST=bound_cas_wait_wr SEED=1``).
       The derivation adds the own rank's hold after the turns of the other
       ranks and charges every other turn a full write-to-read hold, while
       these holds run side by side. A tighter term (356 nCK instead of 430
       and 402 for DDR4-3200, R = 4, M = 2) can be argued by hand but is not
       proved, so the present term is kept.
   * - Soft CAS to a closed bank
     - Level 2 counts a CAS candidate whose bank is closed as a usable CAS
       of its rank, so that rank would take the CAS turn and keep it while
       the candidate can never issue, and a hard CAS whose data cannot start
       within the current cycle could be passed over again and again by
       another hard rank that can follow. The rank holds (tXP, tRFC, tXS
       and the like) are kept from level 2 for this reason, and a closed
       bank is not. No source offers such a CAS: vd_soft and the scrubber
       offer a CAS only for a line whose row is open in their view, the
       hard front end only after the ACT of its request, and the drop rule
       covers the two decisions that those views may lag. The assertion
       ``a_cas_open`` of vd_arb checks in every simulation that each CAS
       slot that survives the drop rule names an open bank. Isolation of the
       hard ranks therefore rests on this rule of the sources, which the
       proofs assume (``VD_SOFT_OPEN_CAS``) rather than prove. The
       induction step of ``soft_serve`` fails on this case, and no task of
       the repository shows ``p_cas_bound`` failing from reset. Dropping
       such a candidate in vd_arb before level 2 would make the bound
       independent of the sources, and was not done in this version.
   * - Wait proof with a soft rank
     - ``make formal-induction`` proves ``p_cas_bound`` with no depth limit
       for four hard ranks, and for rank 3 soft only under the rule that a
       soft CAS goes to an open bank (``open_serve``, ``open_ind``). With
       free soft candidates the invariants hold (``soft_inv``, k 3) and
       ``p_cas_bound`` follows from the service lemma at k 2
       (``soft_ind``), but the lemma fails its induction step
       (``soft_serve`` above). No bounded task reaches a failure of
       ``p_cas_bound``, which needs depth 53 (first CAS at step 10 and a
       wait past 42 cycles), so the deepest bounded result with free
       candidates is the lemma's base case at depth 22. The invariants read
       the harness by its fixed layout (requestor p in rank p / 2 with its
       own two banks, soft candidates on bank addresses 0 and 1 of groups 0
       and 1).
   * - Formal depth in CI
     - ``p_cas_legal``, ``p_bus_legal``, ``p_pa_legal``,
       ``p_one_per_phase``, ``p_pa_not_cas_bank`` and ``p_backlog_gap``
       are bounded. ``make formal`` checks them at depth 12 with four hard
       ranks and 11 with rank 3 soft, ``make formal-deep`` at 24 and 18.
       The first CAS issues at step 10, so a full CAS wait at the 42-cycle
       limit needs depth 52, which no task reaches. Their checker keeps
       8-bit time stamps that wrap after 48 cycles, so an induction cannot
       prove them as written. It would need saturating ages per constraint,
       tied to the counters of vd_timing by invariants. The service lemmas
       (``wait_serve`` and ``open_serve``, k 22, 1,058 s and 822 s of
       wall time at a load average of 11 to 23) are over the CI budget, so
       ``make formal`` proves ``p_cas_bound`` only from the lemma of four hard
       ranks (``wait_ind``), and the lemmas run in ``make
       formal-induction``.
   * - Soft intake with partial writes
     - With three or more soft ports, each line taken while a waiting partial
       write is kept out by full RMW entries can let up to N - 2 more lines
       of other ports ahead of it (section 16.4 of the specification). The
       soft bench checks this bound.
   * - Woken rank after init
     - A used rank that the init table left with CKE low is woken with a PDX
       at the end of init but has had none of the table's mode-register
       writes. The firmware must still give every used rank its commands.
   * - Reset skew in the register handshake
     - Every flop of the register handshake is reset by its own domain's
       reset, and each domain learns of the other's reset only through
       synchronized lines. The race test of ``unit_csr`` draws reset times,
       pulse lengths and clock periods at random and lets a synchronizer
       resolve a cycle late, but a zero-delay simulation gives all flops on
       one reset net the same reset time, so it cannot show a reset that
       reaches two flops at different times. The absence of such paths
       rests on reading the RTL (design review, section 12). No tool here
       checks reset domain crossings.
   * - Postponed refresh past eight
     - Found by reading vd_ref, not reproduced. A soft rank takes no
       refresh slot while tXSDLL runs after an SRX, and its credit still
       counts. A busy soft rank at a credit of 8 whose tXSDLL after an
       update slot's SRX covers the start of its own window could reach a
       credit of 9, one REF more than DDR4 allows to be postponed. With the
       DDR4-3200 set this needs an update slot longer than about W - 108
       cycles.
   * - Wait of a held PHY master request
     - A PHY master request for self-refresh that the update slot holds
       back because a rank owes its REF is acknowledged at the latest in
       the second update slot after the first one that held it back
       (section 14.3 of the specification). The tests reach this with the
       owed REF taken in the rank's own refresh slot. The cases of a soft
       rank at a credit of -8 and of several soft ranks owing at once rest
       on reading the slot choice, not on a run.
   * - Scrub walk wrap
     - The wrap of the walk at 2^(28 - SCRUB_ROWS) lines is checked in
       ``unit_dp`` but is not reached in a top-level run. The maintenance
       monitor learns of a lost scrub read from the test rather than working
       it out itself.
   * - Work in the PDE decision cycle
     - Section 14.4 makes a power-down exit for work wait for tRFC when the
       work reaches the rank in power-down or in the cycle in which its PDE
       is decided. ``unit_pwr`` seeds 1 to 3 never bring work in exactly
       that cycle, and a copy of the power unit that skipped the wait there
       passed them, so that clause has no directed case.
   * - tREFPDEN
     - The timing set holds no tREFPDEN. The power unit keeps a PDE three
       cycles after its rank's REF, and the device model checks 2 nCK.
   * - Gaps with a soft rank
     - A soft rank's candidates cannot be seen at the DFI, so on map h3s1
       the target 2 tests count bus gaps while every rank has a candidate
       but do not fail on them.
   * - Soft bench in BUILD=min
     - In BUILD=min the bench's reopen case (a line to the row that a PRE
       closes in the cycle it enters the pool) cannot fail, and no case of
       this kind can. The PRE serves a line that entered the pool before
       the new one, and under FCFS the ACT of that older line comes before
       any offer to the new line. The full build and ``stage_soft_pre_reopen`` cover
       this form of the hazard. The form that BUILD=min can meet, a PREA
       with no older line in the pool, has a case of its own in
       ``unit_soft`` in both builds.
   * - Timing margin
     - ``make synth`` of the eight-port controller, with 50 ps of clock
       uncertainty, meets 2.5 ns with 22.0 ps to spare at ideal clocks and
       4.4 ps by its placement estimate. The paths from the copies of the
       issue register, whose bits load every soft pool entry, the bank table
       and the candidate filter, into the registered CAS candidates, and the
       PRE/ACT slot paths of vd_arb, have the least margin. Synthesis
       buffers these nets differently after small changes of the RTL around
       them: the previous RTL with the port delays on virtual clocks gave
       -146.1 ps at ideal clocks, and the four-port build of this revision
       gives -85.3 ps at ideal clocks (+30.8 ps by the estimate) before
       layout repairs it. Such a change can make the target fail again.
   * - Hold buffering
     - The 50 ps of hold uncertainty asks for padding on nearly every path
       between registers. In ``make pnr`` 93,836 endpoints missed hold after
       clock tree synthesis, and repair stopped at its buffer limit
       (127,011 buffers) with hold met but for under 1 ps, then added
       28,450 buffers after global routing. The hold buffers make up about
       a fifth of the cells of the layout.
   * - Equivalence guard
     - The equivalence check of ``make pnr`` runs with its guard against
       new pulses on clocks, clears and crossings switched off. With two
       clocks the checker runs the guard only on paired registers or in a
       best-effort crossing mode. With paired registers it gave no answer on
       a synthesized four-port netlist of an earlier revision, because
       synthesis merges and copies registers, so not every register has a
       partner.
       Synthesis that keeps every register was not run. The best-effort
       mode gave no proof on an earlier four-port netlist, and with the
       resets named it ended without an answer after 2,400 s on the routed
       four-port netlist of the previous layout (``tools/README.rst``).
   * - Checks of a dropped PHY master request
     - The top-level monitor leaves out of its order check a self-refresh
       request that drops at P - 2 or later without an SRE (section 14.3),
       because it cannot see whether the request waited for a REF, and it
       skips the SRE rule in a slot that has no PREA on the DFI. The unit
       checker of vd_ref checks both. No listed run reaches a self-refresh
       drop at P - 2 or later in which every SRE would come after c + 5
       (``doc/design_review.rst`` section 16, case 10). With its timing
       values drawn in another order, unit_ref seed 1004 places an SRX in
       the first cycle of a slot, and the checker's REF check at the slot
       start counts that SRX where the RTL does not. It then expects a
       controller update in slots that took the request and ran out of
       time for its PREA commands. No listed seed reaches the case.
   * - Own tFAW spacing
     - Keeping one requestor's ACTs tFAW apart also slows the first ACTs of
       a burst of bank openings. Target 2 is still met.
   * - File size
     - vd_timing_state.sv holds about 715 lines of logic, above the split
       guide of about 600. The counters and the views built from them are
       the natural seam, which the proofs' hierarchical names have kept
       together so far. vd_arb.sv holds about 620 lines since its level 2
       and level 1 moved to vd_arb_l2.
   * - Four-port build in coverage
     - ``make coverage`` runs the full:4 lines of ``dv/tests/ports4.list``.
       Its min:4 lines run in the simulator only (``COV_SKIP_BUILDS`` of
       ``dv/coverage.mk``), to save the compile time of a fifth top-level
       build. The ``unit_soft`` line of min:4 is left out with them. ``make
       coverage COV_SKIP_BUILDS=`` runs them too.
   * - Top-level testbench under Verilator
     - Verilator shares the arguments of a task among concurrent calls when
       it inlines the task, so every test task that is forked once per port
       is kept out of line (``no_inline_task``), and the IMPURE warning this
       gives is waived. Verilator does not order such tasks against other
       processes for the state they write, so the PHY model copies its
       inputs once per cycle. A difference between the two simulators in a
       bench check should be read with this in mind.

1.4 Surviving mutants
---------------------

Every row of ``dv/mutants/mutants.tsv`` is killed, proved equivalent (M02
and M08) or waived (M10 and M11). These are deliberate test bugs.

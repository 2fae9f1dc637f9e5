===========================
Vieste-DDRC design review
===========================

1 First review
==============

The plan was reviewed before design work began by working concrete cases
through it. The table below gives each failing case that was found, its
severity, the fix taken or the reason for none, and the test or run that
covers it.

.. list-table:: First review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - Four ranks alternating writes and reads with CL 22, CWL 16 and tRTR 2.
       A read of another rank would have to issue in the nCK of the write
       before it, slips a cycle, and the bus runs at 50 percent against
       63.3 percent.
     - high
     - Every timing set keeps CL - CWL <= tRTR, checked at commit. The
       DDR4-3200 set uses CWL 20. Level 2 reorders whenever the rank in turn
       cannot follow for any reason.
     - wrwr_rank4, target2_inphase, target2_random, commit_refused,
       random_timing, formal run of vd_arb
   * - 2
     - One rank writes then reads. tWTR_S + CL = 26 nCK (34 with tWTR_L)
       exceeds a round of the other three ranks (18 nCK). If each other rank
       may go ahead only once, the bus idles.
     - high
     - The waiting rank keeps its turn and the other ranks are served as
       often as they can follow. The bound is derived for this rule.
     - target2_inphase, target2_random, wtr_reorder, unit_arb
   * - 3
     - A backlog of row misses needs two PRE/ACT per burst but only one is
       decided per cycle.
     - medium
     - None needed. One request per requestor limits each requestor to one
       close request per tRP + tRCD + CL, far below the PRE/ACT rate.
     - target2_random reports the close-request figure, hard_random
   * - 4
     - The candidate registered for the cycle after a CAS is the entry that
       just issued, so a source can issue only every other cycle, or twice.
     - high
     - Every source registers its best two candidates, drops the one that
       issued and lets the second stand in.
     - unit_arb (two requestors of one rank back to back), soft_back_to_back,
       target4_stream, stage_b2b_cas
   * - 5
     - The decision loop with bypass maximum, window compare, arbitration,
       phase placement and timing update needs about 2.95 ns against 2.5 ns.
     - high
     - Limits are precomputed for every possible previous decision and per
       phase, so the loop holds only select, compare, arbitration and select.
     - Synthesis of vd_arb with vd_timing at 2.5 ns, make synth
   * - 6
     - A narrow write to an open row of an idle hard rank. The write becomes
       active before the old line reaches the data path and writes unmerged
       data. After an uncorrectable RMW read the write has issued and its B
       never comes.
     - high
     - The write becomes active only after the old line is stored. On an
       uncorrectable read it is withdrawn and the line completes with SLVERR.
       Withdrawn lines count for B, and the bound adds the store time.
     - narrow_idle, rmw_ue, hard_random
   * - 7
     - Both soft ports saturate rank 3 with narrow writes and hold every RMW
       entry until their drain, so a hard partial write waits outside its
       bound.
     - high
     - One RMW entry is reserved for each hard requestor, and soft requests
       share the rest.
     - target1_soft_sat (hard partial writes while both soft ports saturate
       rank 3 with narrow writes)
   * - 8
     - A soft row hit and an aged miss to one bank are offered together and
       placed on different phases, giving a read of a closed bank or a PRE
       that breaks tRTP or tWR.
     - high
     - Level 1 never issues a PRE or ACT to the bank of the same cycle's CAS,
       and a candidate whose bank was precharged or activated in the previous
       cycle is dropped.
     - unit_arb, soft_age_cap (row hits and an older miss to one bank),
       soft_random, stage_soft_pre_reopen (a line to the row that a PRE has
       just closed), the device model in every test
   * - 9
     - Two reads a cycle apart and the first one returns a cycle late. Its
       data lands in the second read's window, passes ECC and returns with
       OKAY, and every later read shifts.
     - high
     - A late, missing or extra beat is a loss of read synchronisation.
       Reads stop, every read in flight completes with SLVERR, RMW writes are
       withdrawn, and reads resume once rddata_valid has stayed low for
       tphy_rdlat and no read is still due. The next read learns the latency
       again.
     - rd_sync_loss, unit_dfi, unit_dp
   * - 10
     - Update grants tied to rank 0's refresh. With rank 0 in self-refresh no
       update is ever granted, paid-back refreshes grant several in one
       tREFI, and training has no window.
     - high
     - A dedicated update slot opens in window 1 of every refresh frame,
       which is at most tREFI long, whatever the rank roles, refresh credits
       and power states. The init player hands over to training before
       traffic starts.
     - Built in vd_ref and vd_init. unit_ref, unit_init, update_slot,
       init_table
   * - 11
     - A hard refresh window with two scrub lines, one corrected. The window
       grows by about 150 nCK with other ranks' traffic and a held hard
       request misses its bound.
     - high
     - The hard refresh slot has a fixed length, computed from the active
       timing set with the worst level 2 wait, and holds the rank for
       exactly that time, scrub lines included. A commit whose slot does not
       fit its window is refused with ScrubFit, and scrubbing stops at a
       fixed point of the slot.
     - unit_ref, refresh_hard, refresh_random, scrub_hard_bound,
       scrub_fit_boundary
   * - 12
     - A hard read arrives just after power-down entry and waits tCKE, then
       tXP, 18 nCK against the 10 counted, plus the DFI low-power wakeup.
     - high
     - The exit term counts an entry one cycle after the request, tCKE, the
       level 2 wait of the PDX and tXP, plus the PHY's wakeup when the
       low-power handshake may run. The commit checks the bound plus this
       term against the budget.
     - Built in vd_pwr, with the term in the bound. The commit check still
       adds only ceil((tCKE + tXP) / 4) plus LP_WAKEUP_CYCLES, which is
       less than the term. unit_pwr. pd_exit_cas
   * - 13
     - A short idle timer drops CKE during write recovery because tRDPDEN and
       tWRPDEN are not tracked.
     - medium
     - Both are tracked in vd_timing and checked by the device model.
     - Built in vd_timing and vd_pwr. unit_pwr. pd_exit_cas

2 Second review
===============

The revised plan was reviewed the same way. Its findings are below, with the
state of each fix.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 24 7 25 18 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Status
     - Covered by
   * - 1
     - A read after self-refresh exit waits only tXS and reaches the DRAM
       before its DLL has locked.
     - high
     - No read of the rank, whether normal, RMW or scrub, issues before
       tXSDLL after the exit.
     - Built in vd_timing. Self-refresh is entered by soft ranks and by a
       PHY master request that asks for it.
     - unit_arb, with self-refresh entry and exit driven as maintenance
       commands, unit_pwr, self_refresh, update_slot
   * - 2
     - The PHY master is granted while rows are open, and the rows are still
       counted as open afterwards.
     - high
     - Every rank is precharged, or put into self-refresh when the PHY asks
       for it, before the acknowledge, and every row is marked closed. The
       slot and the bound include entry, exit and re-activation.
     - Built in vd_ref, with the update term of the bound
     - unit_ref. update_slot
   * - 3
     - Round-robin with a waiting rank keeping its turn leaves all ranks in
       the same write or read phase, so their write-to-read waits line up and
       target 2 is missed.
     - high
     - A rank served in its turn keeps the turn for one more CAS, unless that
       would put a read behind a write, which staggers the waits of the
       ranks. The bound is derived for this rule.
     - Built in vd_arb
     - target2_inphase, target2_random, wtr_reorder, unit_arb
   * - 4
     - A hard requestor takes its next request before its previous data has
       finished, so the request's latency starts before the analysis allows.
     - high
     - The next request is accepted only in the cycle after the last data
       beat of the previous one, computed from the decision cycle and phase
       of its last CAS.
     - Built in vd_hcmd
     - unit_hcmd, hard_random, wrwr_rank1, wrwr_rank2, wrwr_rank4
   * - 5
     - A refresh falls while a hard request waits, closes its row, and the
       request waits in the CAS queue a second time.
     - high
     - The refresh term is one slot plus a complete ACT to data worst case
       with all interference, added to the full wait before the slot.
     - Built in vd_ref, with the refresh term of the bound
     - unit_ref. refresh_hard, refresh_random

3 Third review
==============

The changes that connect the soft scheduler, add the patrol scrubber and let a
hard port take its next line after its last CAS decision were reviewed the
same way, from the requirements and the revised plan alone. The findings and
the fixes taken are below.

.. list-table:: Third review
   :header-rows: 1
   :widths: 4 28 7 31 30

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - Four hard ports on one rank. A requestor whose next bank is already
       precharged issues ACT and CAS without a PRE, so its two ACTs can come
       31 nCK apart, under tFAW 34. With three other requestors' ACTs in the
       window its ACT is held by tFAW, which the ACT wait of the bound does
       not count.
     - high
     - A requestor's own ACTs are kept tFAW apart as part of its activeness,
       so no hard ACT waits on another requestor's tFAW. The cost lies
       inside the close term of the bound.
     - unit_arb, act_faw_m4
   * - 2
     - A soft rank leaving self-refresh offers a read held by tXSDLL for
       about 100 cycles and keeps the level 2 turn, while a saturated second
       soft rank takes every CAS. Hard ranks get no CAS far beyond the 14.5
       cycles a turn of another rank is allowed.
     - high
     - A rank whose CAS candidate is held by an exit time (tXSDLL, tXS,
       tRFC, tXP, tMOD, tZQCS) or by CKE low offers no CAS to level 2, so it
       neither takes nor keeps the turn.
     - unit_arb, soft_srx_starve
   * - 3
     - A soft port writes line X and reads X before its B. The write is held
       because a read waits, the read may not pass the older write to its
       line, nothing ages, and neither response ever comes. The write drain
       has a mirror case.
     - high
     - No change to the logic. A line counts as waiting for the hold and
       drain rules only when no older access to its line is in the pool, so
       the held write is not waited for by the read and is served. The
       specification now states this rule, and the pool model contains the
       holds, the drain and the pass count.
     - unit_soft (hold and drain cases, which hang with the rule removed),
       soft_hold_dep, make model
   * - 4
     - During a scrub phase the refresh unit shows only its hold, so a soft
       rank's self-refresh entry or a commit PREA can close the scrub row
       before its read or rewrite.
     - high
     - Power-down and self-refresh entries were already kept out of every
       slot hold, which the specification now states. Init and commit
       requests of a rank wait until its scrub phase has ended, and the
       refresh credit falls only for a REF placed on the DFI.
     - unit_ref, unit_pwr, scrub_sr_entry, commit_scrub (the first PREA it
       saw was a commit PREA decided before the slot, and it now checks that
       the slot's PREA is the rank's only one from w + 4 to the end of the
       scrub phase)
   * - 5
     - A scrub read held by tXSDLL after a PHY master self-refresh, or by a
       loss of read synchronisation, runs past the fixed hard slot. tRFC then
       ends after the slot and the ZQCS is dropped.
     - medium
     - The scrub phase is skipped while tXSDLL runs at the slot's PREA, and a
       scrub read not decided by a fixed point of the slot is dropped with its
       line left for the next slot, so REF, tRFC and ZQCS end in the slot.
     - unit_ref, scrub_xsdll
   * - 6
     - The requirements let the scrubber yield to hard traffic, while each
       hard slot grows by one scrub line (159 cycles with the DDR4-3200 set)
       and every complete hard bound with it.
     - medium
     - Scrub accesses run only inside the rank's own refresh slot, which the
       bound already holds. The specification states the cost per line,
       and make bound takes SCRUB_EN and SCRUB_COUNT and prints the bound
       with the scrub lines.
     - scrub_hard_bound, target1_soft_sat, scrub_fit_boundary
   * - 7
     - The microarchitecture still described vd_soft as absent and gave the
       old hard request rate.
     - low
     - Updated, with the rate of one read per 9 cycles and one write per 6.5
       cycles per requestor.
     - Document

4 Timing review
===============

The registered copy of the CAS decision that feeds the performance counters
was reviewed against the register and scheduling sections of the
specification, with the copy loaded from the decision every cycle and reset
with the arbiter. Back-to-back decisions, a CAS beside a PRE or ACT of its
bank, partial writes, scrub accesses at the end of a scrub phase, holds,
commits and resets were worked through, and in each the counters see every
CAS exactly once, one cycle late. The finding and the fix taken are below.

.. list-table:: Timing review
   :header-rows: 1
   :widths: 4 28 7 31 30

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A counter clear in cycle c with one CAS decided in c. Before the copy
       the CAS was lost in the clear, and with the copy it reaches the
       counters in c + 1 and is counted. A CAS decided in c - 1 is now the
       one cleared.
     - low
     - The counter delay of one cycle is stated in the fixed delays of the
       pipeline, which makes the CAS of the clearing cycle count for
       PERF_LINESp and PERF_BUSYr. The other counters, the logs and MAX_LAT
       are unchanged.
     - No test places a CAS in the clearing cycle. unit_csr drives the
       counters' input directly and runs as before.

5 Maintenance review
====================

The changes to the maintenance units were reviewed the same way before they
landed: a used rank left with CKE low is woken at the end of init, a soft
rank may enter power-down inside tRFC, the scrub walk covers the rows of the
programmed device and reads a lost line again, scrub commands no longer
restart the idle count, init and commit requests wait through a scrub slot,
the update slot states when each grant falls, and a credit-forced slot of a
busy soft rank scrubs less often. A later change keeps a soft rank out of
refresh slots while tXSDLL runs after its SRX, and had its own review. The
findings are below. The cases worked without a finding included power-down
requests and self-refresh entries inside tRFC, a lost scrub read in every
slot, the hard-slot budget with a commit PREA after the scrub phase, and a
self-refresh PHY master that makes every rank leave self-refresh in one
update slot.

.. list-table:: Maintenance review
   :header-rows: 1
   :widths: 4 28 7 31 30

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A commit is written while the init player runs. Its CKE-low check
       passes because no CKE_LOW bit is set yet, the player wakes only the
       ranks of the old configuration, and the new one, which uses a rank
       the table leaves low, is copied. Traffic to that rank waits for ever.
     - medium
     - A commit written while the player runs is refused with CkeLow once
       the player has ended, when it uses a rank left with CKE low.
     - unit_csr, cke_low_commit_init, cke_low_traffic
   * - 2
     - Both soft ports saturate rank 3. After eight frames every slot of
       rank 3 is forced on a busy rank, and with no scrub lines in forced
       slots the walk of rank 3 stops while the saturation lasts.
     - medium
     - Every fourth forced slot of a busy soft rank still carries its scrub
       lines, so a pass takes at most 4 N / SCRUB_COUNT frames.
     - unit_ref, soft_scrub_busy, target1_soft_sat
   * - 3
     - The grant rule of the update slot gave no fall for a controller
       update without an acknowledge, and did not allow a self-refresh PHY
       master grant withdrawn in the cycle in which the PHY drops its
       request.
     - low
     - Section 14.3 gives both cases: the unacknowledged request falls 9
       cycles after it rises, and a grant withdrawn at its deadline falls
       there, before the drop or up to two cycles after it.
     - update_slot, scrub_xsdll, ctrlupd_timeout
   * - 4
     - A commit lowers SCRUB_ROWS while a scrub phase runs with the walk
       past the new end. A scrub ACT decided in the next three cycles still
       carries a row out of range, while its RD and WR carry the masked row.
     - low
     - SCRUB_ROWS is taken only between scrub phases, so every command of a
       line uses the same row.
     - unit_dp
   * - 5
     - The power-down text allowed a PDE in the cycle after the slot's REF,
       which can be 1 nCK after it against tREFPDEN of 2 nCK.
     - low
     - A PDE comes no earlier than two cycles after the rank's REF, which
       an assertion of the power unit checks and which covers tREFPDEN.
     - pd_refresh, the device model's tREFPDEN check
   * - 6
     - A soft rank leaves self-refresh and takes a slot about 50 cycles
       later. Its REF waits out tXS, lands late in the window, and its tRFC
       runs into the next window, where another rank's slot REF falls
       within tRFC of it.
     - medium
     - A soft rank takes no slot while tXSDLL runs after its SRX, and its
       credit keeps counting. The credit still never passes eight, because
       the block lasts less than a frame.
     - self_refresh seeds 1 to 3, unit_ref
   * - 7
     - After the change of row 6 the refresh bench raised tXSDLL on soft
       ranks at random, where no SRX had happened, and kept urgent ranks out
       of every window.
     - medium
     - The bench raises tXSDLL on a soft rank only at its self-refresh exit,
       for the full tXSDLL.
     - unit_ref

6 Power-down entry review
=========================

The power-down change was reviewed before it landed by working cycle cases
through it: a soft rank that powers down inside tRFC of its REF keeps its
PDX for work until tXP can still end before tRFC. The review read the power
unit, the low-power handshake, level 2 of the arbiter and the timing
tracker, and ran the unit bench with added prints, with and without DFI low
power. It found the faults below. The first six are fixed in the change, and
the last was reviewed on its own. The cases worked without a finding
included the smallest and largest tRFC and tXP the fields allow, a REF in
each phase, REFs pulled in close together, a refresh request, a self-refresh
entry or a cleared PD_EN during the wait, a commit that changes tRFC, and
the slot REFs of hard ranks.

.. list-table:: Power-down entry review
   :header-rows: 1
   :widths: 6 47 47

   * - Item
     - Finding
     - Resolution
   * - Exit deferral, DFI low power
     - With LP_EN set and every rank low, work held back by the deferral
       showed no request, so the DFI low-power request stayed up until the
       count ended. The PDX then waited for the PHY's wakeup, and the first
       command came up to 48 nCK after tRFC of the REF.
     - A deferred exit counts as a wanted request for the low-power
       handshake, which then ends on the work as before. The directed case
       also runs with LP_EN set.
   * - Exit deferral, length
     - N = floor((tRFC - tXP) / 4) - 4 assumed that the PDX is decided in
       the cycle after it is shown. Level 2 can hold it for three more
       cycles, and tXP then ended up to 3 nCK after tRFC at DDR4-3200.
     - N = floor((tRFC - max(tXP, 7)) / 4) - 6, 131 at DDR4-3200. The bench
       checks in nCK that every deferred PDX plus tXP ends by REF + tRFC.
   * - Exit deferral, commit
     - A commit that raised tXP while the count ran let the PDX take the new
       tXP after a wait sized with the old one.
     - The count is cleared when the registered wait changes, which happens
       only at a commit.
   * - Exit deferral, hard ranks
     - After a REF of the init table a hard rank deferred its exit too, which
       the exit term of section 12.5 does not describe.
     - The deferral applies to soft ranks only.
   * - Exit deferral, unit bench
     - The directed case switched update slots off before its commit, and
       the commit could wait for an update slot's self-refresh, so
       unit_pwr seed 3 stopped on the watchdog.
     - The commit runs before update slots are switched off.
   * - Power-down text
     - The new text of section 14.4 bounds only the earliest decision of the
       deferred PDX and says that the deferral delays no command. Section
       14.6 does not mention the deferral.
     - Section 14.4 gives N_rfc with the level 2 wait and the bound for the
       latest PDX. Section 14.6 states that a deferred exit ends the
       low-power request.
   * - BUILD=min intake order
     - The branch also changes the intake of the BUILD=min pool (lines that
       follow the last taken line go first, bounded by 16 passes), with text
       in section 16.4. It changes the arrival order that FCFS serves and
       the fairness bound of the pool, and was not reviewed here.
     - Reviewed on its own, with the findings in the table below.

The BUILD=min intake order was reviewed on its own by reading the intake of
vd_soft and the text of sections 16.1 and 16.4, and by running the soft
bench with generators that keep chosen soft ports supplied with lines. It
found the faults below, both caused by a single count of lines taken ahead
that almost any grant cleared. Each finding and its resolution are listed
below.

.. list-table:: BUILD=min intake order review
   :header-rows: 1
   :widths: 6 47 47

   * - Item
     - Finding
     - Resolution
   * - Starved soft port
     - With three or more soft ports, a port whose line follows only after
       some of the lines taken kept clearing the count and was never chosen.
       With three writing ports, to bank 0/1 row 0, bank 0/0 row 0 and bank
       0/0 row 1, the third port waited 1500 lines, the whole run.
     - Each port counts the lines taken from other ports while its line
       waits, up to 16, and a port at 16 goes first, round-robin among such
       ports. The soft bench runs the case with three and with four soft
       ports.
   * - Partial write held back
     - A partial write that found RMW entries 8 to 15 all held did not count
       as waiting, and full writes taken meanwhile cleared the count. With
       two soft ports one port waited up to 402 lines and over 2000 cycles.
     - The count runs on the line being present, not on the line being
       pickable, so the partial write goes first once an entry frees. The
       soft bench runs the case with partial writes on both ports.
   * - Written bound
     - The bound of 17 lines per other soft port was exact only for two
       soft ports, and only while the line could be taken.
     - Section 16.4 gives 16 + max(N - 2, 0) + max(N - 1, 1) B. The form
       16 + (N - 2) + B holds only for B = 0 or two ports, because a line
       taken while the waiting line cannot be taken can move the
       round-robin pointer past it.
   * - Bench checks
     - The soft bench predicted the intake with the same single count as
       the RTL and measured no wait, so it could not find the two faults.
     - A check in the soft bench measures each wait from the handshakes and
       fails past the bound of section 16.4. The RTL asserts the per-port
       count and that a due port goes first.
   * - Commit
     - The counts and the last line taken survive a commit.
     - Section 16.4 states it. Only the choice of the next line changes.
   * - Blocks
     - Two bursts reach the pool as blocks only while their lines follow
       each other, otherwise in runs of 16.
     - Section 16.4 says blocks of up to 16 lines.
   * - Full build and ordering
     - No finding. The full build takes lines as before, and the order at
       one line, section 16.5 and the order per ID are unchanged.
     - None. The last-line registers remain in the full build, where they
       are unused.

7 Static configuration stages
=============================

The registered steps that the slot-length arithmetic of vd_csr_commit, vd_ref
and vd_dp_scrub takes for the 400 MHz clock were reviewed by working the
first use of each stage after reset, init and a commit through the RTL, and
by a formal comparison of the old and new slot-term functions over every
timing and DFI set. The registered window decode of vd_ref was read against
the expressions it replaces. The findings and their resolutions are below.

.. list-table:: Synthesis timing review, slot-length stages
   :header-rows: 1
   :widths: 6 47 47

   * - Item
     - Finding
     - Resolution
   * - Slot-length stages, vd_dp_scrub
     - Splitting T_turn in vd_ref and vd_csr_commit left vd_dp_scrub
       computing the gap and the turn in one cycle. Its turn_q no longer
       equals that of vd_ref, synthesis stops merging the two, and the
       old path ends at u_scrub.turn_q (-202.7 ps, the worst endpoint of
       the re-run).
     - vd_dp_scrub takes the same stages as the other two units, so its
       registers match those of vd_ref again. Its turn, read time and abort
       delay are 3, 4 and 5 cycles deep with the split of the first stage.
   * - Slot-length stages, first stage
     - The first-stage gap register of the commit check still misses the
       clock (-188.8 ps), so d, rtw_d and wtr_gap need a stage of their own.
       That makes ref_len_q seven cycles deep.
     - Sections 14.1 and 14.2 and the vd_ref comment move from six to seven
       cycles. a_slot_fits_window already waits seven cycles of a constant
       set and reads ref_nck_q, which is six deep. The commit check still reads
       slot_cycles_q with a margin of 30 cycles (eight ports) and 4 cycles
       (four ports) counted from the commit write, and the first slot
       after the first commit comes 8 cycles after ref_len_q settles.
   * - Slot-length arithmetic width
     - Differences of 8-bit fields and the decrement at 12 bits could change
       a value if a term passed its width.
     - None needed. Q_rd <= 768, Q_wr <= 764 and T_turn <= 1540 for every
       field value, and the old and new functions were proved equal over
       every timing and DFI set.
   * - Slot-length stages, abort point
     - With the gap split, vd_dp_scrub's abort delay follows a commit five
       cycles late, and section 14.2 gives no lag for D_abort.
     - Section 14.2 states that D_abort follows the active set as late as
       the slot lengths do.
   * - Slot-length stages, mutation list
     - The added stages moved the statements of three mutants in vd_ref and
       vd_dp_scrub, and their listed lines pointed at other text.
     - The entries are relocated, and each listed line is checked against
       the statement it mutates.
   * - Architecture text, vd_ref stages
     - The text gives three stages for the slot lengths, against six in
       the RTL (seven with the split first stage).
     - The text gives the lag of section 14.1.

8 Issue stage
=============

The plan for the issue stage (architecture, section 4.1) was reviewed before
design work by working concrete cases through the plan. The two findings are
below with the tests that cover them.

.. list-table:: Issue stage, plan review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 14
     - Soft bank B is open at row X. The PRE of a miss to B is decided in
       cycle c - 1, and a new line to row X of B enters the pool then. In c
       the pool still sees B open and registers the line as a row-hit CAS,
       which a drop rule of one cycle passes in c + 1. The same holds after
       the last PREA of an update slot, and for a hard head after a PREA.
     - high
     - Every source applies the command in its issue register copy to its
       next pick. The arbiter drops a candidate whose bank took a PRE or ACT,
       or whose rank took a maintenance command, in either of the two
       previous cycles. vd_hcmd compares a line accepted in cycle S against
       rows that include a PRE or PREA decided in S - 1.
     - stage_soft_pre_reopen, stage_upd_prea, stage_ref_prea,
       stage_hard_prea_accept, unit_soft (reopen case), unit_hcmd (PREA in
       the cycle before an acceptance), the device model in every test
   * - 15
     - A drop rule that drops every candidate of a rank after its CAS lets
       one soft rank issue a CAS only every other cycle (50 percent against
       the 70 percent of target 4), and hard PRE/ACT candidates lose the
       every-cycle eligibility that W_pa relies on.
     - medium
     - A candidate is dropped when it issued in the previous cycle, when its
       bank took a PRE or ACT in either of the two previous cycles, or when
       its rank took a maintenance command in either of them. A CAS to
       another bank of the rank is never dropped.
     - stage_b2b_cas, unit_arb, target4_stream (83.1 percent),
       target2_inphase and target2_random (0.667)

The RTL of the stage then had an independent review, which worked the same
cases cycle by cycle through vd_arb, vd_hcmd, vd_soft, the maintenance
units, vd_dp, the scrubber and vd_dfi, and ran the hazard tests on the
merged design. No path to a CAS on a closed bank, no command
issued twice, no acknowledged or lost maintenance request and no stale
scrubber candidate was found, and the write line still meets WrLineDelay 4.
The two findings are below.

.. list-table:: Issue stage, RTL review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A hard request is accepted in cycle S while its rank's PDE sits in the
       request register of vd_pwr. The PDE is decided in S + 2, acknowledged
       in S + 3, the PDX follows in S + 5 at the earliest and the first
       command three cycles after it. The exit term of section 12.5, derived
       for a PDE in S + 1, is exceeded by one cycle (10 against 9).
     - high
     - The term is derived again for the request register, the three-cycle
       maintenance gap and the two-cycle drop after the PDX:
       ceil((max(tCKE, 9) + max(tXP, 11) + W_pa + 3) / 4), 10 cycles at
       DDR4-3200. The commit's PdBudget check, the reference model and the
       register description use it. Withdrawing a registered PDE when work
       arrives was tried and dropped, because the power bench then saw a PDE
       decided inside a slot hold.
     - bound_pd_exit (PDE two cycles after the start, exit term reached
       7 of 10), commit_refused, unit_csr
   * - 2
     - The first request of a refresh slot now reaches the arbiter two cycles
       into the slot, so several frame origins fit the DFI trace and
       bound_refresh_scrub finds no request held by a whole slot.
     - medium
     - The maintenance monitor checks each slot against the configuration
       active when its window begins and follows a window change through
       the held window start, which pins the frame origin again.
     - bound_refresh_scrub, commit_slot_len, commit_window_len

9 Soft intake order for bursts
==============================

A change of the soft pool's intake order for target 3 under 1 KiB bursts
(lines that continue the last line's direction and spread over bank groups
taken first in both builds, a hold on lines that need another row of a
waiting bank, and the rank's first offered CAS as the bank-group reference
of the pool order) had an independent review. The
findings below led to the change being taken back, so none of them is in
this version. The test of the burst pattern on a spread map,
target3_burst_bg, stays in the suite and fails (known issues).

.. list-table:: Soft intake order review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - The unit bench counted the wait bound's RMW term from the pool's own
       busy flag, so a fault that releases shared RMW entries 40 cycles late
       passed the bench.
     - medium
     - Change taken back. A new attempt counts the term from the bench's own
       partial-write count only.
     - unit_soft
   * - 2
     - BUILD=min, pool stalled. Row-5 reads of port 5 and row-9 reads of
       port 7 to one bank, and one read of port 6 to another bank of the
       group. The port-6 line moves the group's reference bank, so all four
       row-9 lines are taken while a row-5 line waits, against the rule the
       change added to section 16.4.
     - medium
     - Change taken back. A new attempt keeps the reference per rank and
       bank, with a count of waiting lines.
     - none in this version
   * - 3
     - Full build. A QoS-15 read arriving behind 30 spread QoS-0 writes was
       taken as the 23rd line instead of the 7th, because the intake tiers
       ignore AxQOS and a line ages only in the pool.
     - medium
     - Change taken back. A new attempt limits the tiers to the ports at the
       highest QoS offered.
     - qos_aging covers the pool only
   * - 4
     - The intake loop through a search of 32 pool entries and the use of
       the offered candidate as the pool order's reference added failing
       paths to vd_soft (-45.6 ps alone at 2.5 ns).
     - medium
     - Change taken back.
     - make synth
   * - 5
     - The four-port build's wait bound is never checked, because the unit
       recipe passes no port count and the soft bench names ports 6 and 7.
     - low
     - Fixed. The unit recipe passes PORTS, the soft bench follows the port
       count, and ``dv/tests/ports4.list`` runs it in both four-port builds.
     - unit_soft

10 Soft intake order for bursts, second attempt
===============================================

A second change for target 3 under 1 KiB bursts had an independent review.
It had three parts: an intake order in both builds (due
lines, then lines that keep the direction and change bank group, then any
change of bank group in the full build, then lines that keep the direction,
then the rest, among the ports at the highest AxQOS, with a line held while
its bank holds another port's lines of another row), PRE/ACT candidates of
BUILD=min taken from the three oldest lines of a rank instead of two, and a
write line placed in the AXI port's write buffer while a fetch run holds
the buffer. The intake order reached 79.9 percent CKE-low residency in the
full build and 77.5 percent in BUILD=min on ``target3_burst_bg``, still
below 85 percent, and broke the clock (finding 1), so it was not taken.
The other two parts are in this version. The findings of section 9 were
checked against the change: 1 to 3 were fixed by it, 4 recurred as
finding 1 below, and 5 is fixed in this version by the four-port lines of
the soft bench.

.. list-table:: Soft intake order review, second attempt
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - The intake misses 2.5 ns in vd_soft alone. The new terms (a bank
       reference select per port, a row compare, the QoS rank and the
       tiers) lie between the map's line and the intake grant, and 119
       endpoints after the grant fail, worst -175.3 ps at the wait counters
       (``make synth SYN_TOP=vd_soft``).
     - medium
     - Intake order not taken. Registering the clash and the QoS rank per
       port would cost a cycle for each newly offered line.
     - make synth
   * - 2
     - A bank reference outlives the lines of its port. Pool stalled, port 6
       sends one read of row 5 to bank 0/0, port 7 four reads of row 5 and
       then four of row 9. After port 6's CAS the bank holds only port 7's
       lines, yet port 7's row-9 line waits at its map until the stall ends.
     - low
     - Intake order not taken, so none of this is in this version.
     - none in this version
   * - 3
     - ``target4_stream`` full build fell from 84.2 to 81.2 percent with the
       intake order.
     - low
     - Intake order not taken. This version measures 83.5 percent.
     - target4_stream
   * - 4
     - The write-buffer bypass (the fetch of a placed line before its
       buffer write) is hardly exercised: ``unit_axi_port`` seed 1 had 3
       bypasses in 14,715 placed lines, seed 2 none, and a fault that always
       takes the fetch data from the buffer passed seed 2.
     - low
     - Fixed. A directed case of the port bench fetches placed lines during
       fetch runs and fails when it produced no bypass.
     - unit_axi_port
   * - 5
     - An assertion of the intake order can never fire in BUILD=min and
       gives two lint warnings.
     - low
     - Intake order not taken.
     - make lint
   * - 6
     - The soft bench failed on a zero count of held clashing lines but not
       on a zero count of clashing lines taken when due.
     - low
     - Intake order not taken.
     - none in this version
   * - 7
     - The four-port wait bound is checked at unit level only in the
       eight-port build (finding 5 of section 9).
     - low
     - Fixed in this version, as in section 9.
     - unit_soft (ports4 lines)

The review found the BUILD=min look-ahead sound: the third line is kept
out of the banks of the head and the second line, the two candidates are in
different banks, and removing either bank compare fails an assertion of
``unit_soft`` in BUILD=min. The write line placement writes a placed line
either in the first cycle without a fetch or not at all when its own fetch
takes it from the line register, and never writes the buffer during a fetch.

11 REF after a self-refresh exit and the init wake order
========================================================

Two changes had an independent review. In the first,
vd_ref keeps a flag per rank that an SRX on the DFI sets and a REF on the
DFI clears. A soft rank with the flag set wants a refresh slot even while
busy, once tXSDLL has passed and while its credit is above -8, and goes
after the ranks at a credit of 8 or more and before the others. With
REF_EN set, a PHY master request that asks for self-refresh waits for a
later update slot while a rank whose STATUS.CKE_LOW bit is clear has the
flag set. In the second, the init player wakes the used ranks that the
table left with cke low one at a time in rank order. The cases were worked
through the RTL and run on probe benches of vd_ref and of the top level,
with map h3s1, the DDR4-3200 set, SR_REQ[3] set, REF_EN and ZQ_EN set and
UPD_SLOT 390. The findings and the cases that hold are below, with s the
cycle in which the update sequencer starts its slot.

.. list-table:: Post-exit REF and init wake review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - Rank 3 is in its own self-refresh and a PHY master request with
       dfi_phymstr_state_sel high is up from s - 24. A soft read wakes
       rank 3 so that its SRX is decided in cycle s - 1, s or s + 1. The
       wait is read from srx_owed_q in cycle s, which holds only the SRX
       commands decided up to s - 2, so the request is taken. The slot's
       PREA to rank 3 waits for tXS, and its SRE follows 144 to 150 cycles
       after the SRX with no REF in between. All three trials failed
       a_ref_before_update_sre and the maintenance monitor's check of a
       REF between SRX and SRE. An own SRX is not held back by announced
       holds, and one registered before the hold is still decided in
       s + 1.
     - high
     - Fixed. The update sequencer checks the wait again once every PREA is
       decided, before it offers the SRE. If a rank owes the REF then, the
       slot goes on to the PHY update and the controller update without
       acknowledging the PHY master. Every SRX decided in the first cycles
       of the slot is in srx_owed_q by then, because the PREA of its rank
       waits for tXS.
     - sr_ref_race (SRX decided from s - 3 to s + 4), unit_ref (SRX at
       and after the slot start), a_sre_after_ref
   * - 2
     - The PHY master request of finding 1 is held high. In every frame a
       soft read reaches rank 3 300 cycles before window 1, so its SRX is
       about 290 cycles before the slot. Rank 3 takes its REF in window 3
       to 6, and SR_REQ puts it back into self-refresh before the next
       read. The request was held back at all 12 update slots of 12 frames
       and taken at the first slot of a frame without a read. The wait has
       no bound, and section 14.3 gives the PHY none. Before the change the
       request was taken at the next slot.
     - medium
     - Fixed. While a self-refresh PHY master request is held back, soft
       ranks take no self-refresh entry, and a soft rank in its own
       self-refresh leaves it as soon as no slot holds it. No SRX then
       comes later than the end of the slot that held the request back,
       and its REF comes before the second slot after that one. Section
       14.3 states the bound that follows, which is an acknowledge at the
       latest in that second slot. Hard slots, T_slot(r), X_upd and the
       UPD_SLOT check are not changed.
     - sr_phymstr_wait and sr_phymstr_wait_s2 (taken in the next slot,
       checked against the bound), unit_pwr (entries blocked)
   * - 3
     - Credit limits. An owing soft rank is busy at a credit of 7 or 8, or
       idle at -8, and two soft ranks owe at once.
     - none
     - Holds. The new tier needs a credit above -8, so no REF takes a rank
       below -8, and ranks at 8 or more still go first, so none passes 8. A
       rank at -8 takes its REF in its own window, where the credit counts
       up (window 6 for rank 3 on the probe). Each owing rank has its REF
       within a frame.
     - unit_ref (busy and idle credit checks, a_credit_floor)
   * - 4
     - Power states and settings. The update slot's own SRX, a rank in its
       own self-refresh during that slot, a rank in power-down, a rank
       with STATUS.CKE_LOW set, REF_EN clear, and a commit that makes an
       owing rank hard.
     - none
     - Holds. The slot's SRX sets the flag of every rank that it woke. A
       rank in its own self-refresh takes the slot's SRE and SRX without a
       command and is never flagged, because vd_pwr enters only after the
       REF. The refresh slot wakes a rank in power-down for its REF. Ranks
       with STATUS.CKE_LOW set are left out of the wait. With REF_EN clear
       the request is taken, as section 14.9 states. A hard rank has the
       REF in its own slot within a frame. Hard slots, T_slot(r) and the
       sources of make bound are not changed.
     - unit_ref, soft_self_refresh, self_refresh
   * - 5
     - Init wake with 0, 1, 2 or 3 ranks left, an acknowledge in the cycle
       of the next offer, and a reset in mid-wake.
     - none
     - Holds. With no rank left the player ends in the first wake cycle.
       Otherwise the lowest rank is offered. In the cycle of its
       acknowledge the mask becomes empty and the next rank is offered, so
       only one PDX is outstanding at a time, and the player ends one cycle
       after the last acknowledge. A reset clears wake_q together with the
       rest of the player and the power unit's request register, so no PDX
       is left to be acknowledged.
     - unit_init (wake_rank1 with three ranks, wake_ranks02 with two)

12 Register handshake resets
============================

The register handshake between the APB and core domains was redesigned so
that no reset acts on a flop of the other domain, and it had an
independent review. After either reset the APB side holds link
low until the core's copy of it returns low through link_seen, and after a
core reset the core keeps alive low until it has seen link low. The review
worked resets of each domain through every state of vd_csr_apb and of the
core's access, at APB clock periods from 0.5 to 16 ns against the 2.5 ns core
clock. A copy of the ``unit_csr`` bench was also run, in which the two resets
overlap in either order and the master drops PSEL as presetn_i falls. The
findings and the cases that hold are listed in the table below.

.. list-table:: Register handshake reset review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - APB clock 16 ns. presetn_i is low from 247.0 to 249.0 ns. A write to
       SOFT has its setup phase sampled at 278 ns, the edge that releases the
       APB side's internal reset, and rst_ni pulses low from 279.0 to
       279.2 ns. The core leaves reset at 283.75 ns, finds link still low
       from the APB reset and raises alive at 291.25 ns, before the APB
       side's synchronizer takes its first sample at 294 ns. The APB side
       never reads alive low, restores the handshake and passes the held
       write, which the core executes at 401.25 ns. PREADY comes with
       PSLVERR clear and SOFT reads back the value written, although an
       access in flight at a core reset must never be executed after it
       (interface specification, section 2.1). The alive line is stretched
       only while link is high, so the APB side misses a core reset whenever
       link is already low and its synchronizer is held in reset or samples
       too rarely. The overlap bench hit the case in 3
       of 800 runs at APB clock periods of 8 to 15 ns.
     - medium
     - Fixed. The APB side returns down, its last reading of alive
       inverted, from a flop, and the core's synchronizer for it resets to
       clear. After a reset the core raises alive only once it has seen down
       high and link low, so the APB side reads alive low before the core
       comes up. The case above now ends with PSLVERR and SOFT reads zero.
       down falls when the APB side reads alive high rather than when it
       raises link, because a down left high from an earlier core reset
       would let a second short core reset go unseen. The bench's APB clock
       now runs at periods of 8 to 40 ns and at times up to 120 ns, its
       master abandons an access when presetn_i falls after PSEL rises, and
       ``test_reset_race`` resets both domains in either order, often the
       second while the handshake recovers from the first. Before the fix
       the bench failed the case above and 2 of 401 race writes at seed 1.
     - unit_csr (test_reset_recovery, test_reset_race)
   * - 2
     - APB clock 8 ns. rst_ni is held low for over 200 ns and presetn_i
       pulses low for 2 ns inside it. The first access after presetn_i rises
       is refused with PSLVERR after 3 wait states (10 of 10 runs), whereas
       sections 2.1 and 8.1 promise PREADY in the first access-phase cycle
       from the fourth pclk_i edge after the core reset. The APB side's copy
       of alive reads set until two edges after its own reset, as intended,
       so that an APB reset alone never refuses an access.
     - low
     - Fixed in the specification. Section 8.1 counts from the fourth
       pclk_i edge after the core reset is asserted or the fifth after
       presetn_i rises, whichever is later, and section 2.1 refers to it. An
       access whose setup phase is sampled on the fifth edge is refused with
       no wait states, and one on the fourth takes one wait state.
     - unit_csr (test_refusal_timing)
   * - 3
     - APB clock 8 ns, core reset 100 ns. An access presented in the first
       pclk_i cycle after the core leaves reset is refused with PSLVERR in
       20 of 20 runs. Section 2.1 says that such an access is handled
       normally, while its own list says that accesses are refused until the
       APB side has seen the core leave reset. The core raises alive three
       clk_i cycles after it leaves reset, and the APB side reads it two
       pclk_i edges later.
     - low
     - Fixed in the specification. Section 2.1 keeps the sentence for the
       AXI ports and states that an APB access gets PSLVERR until the APB
       side has seen the core come out of reset, and section 2.2 states that
       an access in the first cycle after an APB reset is handled normally.
     - unit_csr (test_apb_reset, test_core_reset)
   * - 4
     - The request word is loaded on the pclk_i edge that raises req, and the
       core takes it on the third clk_i edge after req first reaches the
       synchronizer. Its path to acc_q may therefore be at most about two
       clk_i periods (5 ns) longer than that of req, and the response word's
       path to prdata_q at most two pclk_i periods longer than that of ack.
       syn/vd_ddrc.sdc places the two clocks in asynchronous groups and sets
       no maximum delay, so neither path is timed. Its comment says that the
       word is loaded before the request rises, which the RTL no longer
       does.
     - low
     - Fixed. syn/vd_ddrc.sdc replaces the asynchronous clock groups by a
       maximum delay of one clk_i period (2.5 ns, clock latency excluded)
       on every path between the two clocks, and its comment describes the
       words as the RTL loads them. Sign-off reports the worst crossing path
       per direction and corner and fails when a path is not under the bound
       or no word register is found.
     - make pnr (crossing report)
   * - 5
     - APB reset alone, in each of ApbLink, ApbIdle, ApbWait and ApbRelease
       and each core state, with pulses from 0.05 ns. link stays low until
       link_seen reads low, so a pulse shorter than two clk_i edges still
       reaches the core. A request that the core takes before it sees link
       low runs to AccAck and leaves it as req reads low. Its ack falls at
       least one clk_i cycle before ready rises again, so it never answers a
       later access.
     - holds
     - No refusal, hang or lost write in 655 APB resets of the overlap
       bench.
     - unit_csr (test_apb_reset, test_reset_race), reset_apb
   * - 6
     - Core reset alone, in each of AccIdle, AccDecode, AccExec and AccAck
       and each APB state. While link is high, alive stays low until the APB
       side has dropped link, so a pulse of 0.05 ns is still seen. An access
       in ApbWait ends with PSLVERR, or with its response if ack was already
       in the synchronizer. req_sync and link_sync reset to one and ready
       waits until both have been seen, so the request is not taken again.
     - holds
     - No access executed twice or after its reset in 673 core resets of
       the overlap bench.
     - unit_csr (test_core_reset, test_core_reset_short, test_reset_race),
       reset_core
   * - 7
     - 'clear' rewrites the request word while the core might take it.
     - holds
     - clear follows a low link_seen. A take needs link_sync and ready set
       again, at least three clk_i edges after link rises, and a new req,
       whose word is loaded on its own edge. A stale word is never taken.
     - unit_csr (a_payload_held, test_reset_race)
   * - 8
     - Synthesis gives the APB state register another encoding.
     - holds
     - req and link are the flops of state bits 0 and 1, so neither can
       glitch. The synthesis script sets no state encoding, so the codes
       stay as written. A one-hot code would make link the OR of three
       flops, whose low glitch between ApbIdle and ApbWait would clear ready
       and end the access with PSLVERR.
     - none

13 Decoded fields of the issue register
=======================================

Each copy of the arbiter's issue register also carries the decision decoded
by rank: low_enter and low_exit (the acknowledged maintenance request was a
PDE or SRE, or a PDX or SRX) and soft_slot (the CAS slot a soft CAS was
taken from). vd_pwr_rank forms its hold from low_enter and low_exit. The soft
pool takes its CAS match from soft_slot, and the old key compare remains
only as the assertion a_slot_has_key. vd_timing_limit keeps one tRAS bound
register per rank. vd_timing_state registers the CAS decode by rank and bank
and by rank and group. The change must give the same behaviour, cycle for
cycle. The cases below were worked through the RTL cycle by cycle. The
decisions, acknowledges, holds, maintenance requests, soft candidates and
timing views of 45 top-level runs (full and min builds, eight and four
ports) were traced every cycle and compared with the same runs of the RTL
before the change. Every trace matched. No case fails. The table gives each
case, the reason it holds and the test or check that exercises it.

.. list-table:: Issue register decode review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - The line in CAS slot 0 of a soft rank was decided in cycle c - 1, so
       slot 0 is still valid in c but is dropped. cas_alt is set and the CAS
       of slot 1 is decided in c.
     - none
     - Holds. soft_slot[r][1] is set from the same cas_alt that selects the
       payload, so the CAS and the slot bit name one candidate. In c + 1 the
       pool's sent register holds the entry that vd_soft sent as candidate 1
       in c - 1, and the arbiter loaded it into slot 1 on the same edge. The
       old key compare also found only slot 1. Slot 0 carries the key of the
       line decided in c - 1, and no two entries share port, slot and
       direction.
     - soft_back_to_back (129 CAS from slot 1, each with slot 0 valid),
       stage_b2b_cas full and min, soft_random, a_slot_has_key,
       a_issued_line
   * - 2
     - A rank in its scrub phase offers the scrubber's candidate at index 0,
       while vd_soft still records its own candidates of that rank as sent.
       A scrub CAS is decided from that slot.
     - none
     - Holds. The slot is loaded with src SrcScrub, and soft_slot is set only
       for a SrcSoft slot. The pool therefore frees no entry. The old
       compare gave the same result, because it required the issued CAS to
       be SrcSoft. A soft CAS of another rank in the same cycle names only
       its own rank's slot.
     - unit_arb (scrub mode of rank 3 with candidates in both slots,
       a_soft_slot_cas, a_soft_slot_onehot), scrub_ce, soft_scrub_busy. In
       these top-level runs no scrub CAS meets a sent soft candidate of its
       rank.
   * - 3
     - Hard rank and soft rank. A hard CAS is decided from either slot of a
       hard rank, and a commit changes a rank's role while vd_soft still
       holds candidates sent under the old role.
     - none
     - Holds. Slots of a hard rank carry src SrcHard, so soft_slot stays
       clear. vd_soft sends no candidate for a hard rank. A slot loaded
       after the commit takes its source from the new role, and a candidate
       left in the sent register is never named.
     - hard_random (6919 hard CAS, no slot named), soft_random_h2s2,
       unit_arb (rank 3 hard or soft by phase), a_soft_slot_cas,
       a_soft_rank_only. No test changes a role while candidates are in
       flight, and commit_traffic commits the same roles.
   * - 4
     - A PDE or SRE is acknowledged while a refresh slot or the update slot
       holds the rank. The update slot's own SRE arrives through the refresh
       unit's request.
     - none
     - Holds. low_enter is decoded from the maintenance slot field that
       pa_issue.cmd carries for the acknowledged rank. enter_i is therefore
       maint_ack_i with ack_cmd_i a PDE or SRE, whichever unit asked for it.
       The hold is still own_hold or ref_hold_i or sys_hold_i.
     - pd_slot (4 entries inside a refresh hold), update_slot (SRE of the
       update slot), sr_ref_race (30 SRE in update slots),
       a_low_enter_cmd, a_low_hold_is_low
   * - 5
     - The hold in the cycle of an acknowledge. A PDE arrives in the cycle
       that work wakes the rank, a PDX or SRX is acknowledged, and an SRE is
       acknowledged with the target already up.
     - none
     - Holds. The old hold was low_now or (power_d up and target_q not up),
       which equals low_now or target_q not up. low_hold is enter_i, or
       power_q not up without exit_i, which is power_d not up in every
       case: up after a PDX or SRX, down after a PDE or SRE, power_q
       otherwise. When exit_i is removed from low_hold, a_low_hold_is_low
       fails in unit_pwr at seed 1.
     - pd_exit_cas full and min (39 PDE and 43 PDX in full), self_refresh,
       scrub_sr_entry (226 PDE, 7 SRE, 229 PDX, 7 SRX), unit_pwr (seeds 1
       and 7, and 1 in BUILD=min), a_low_hold_is_low
   * - 6
     - A PREA, REF, ZQCS or MRS is acknowledged, and a request is dropped
       without a command while the rank is in its own self-refresh.
     - none
     - Holds. low_enter and low_exit stay clear, and power_d keeps power_q.
       A dropped request never reaches the issue register, so neither the
       old nor the new hold sees it.
     - self_refresh, soft_self_refresh, unit_pwr (66 dropped requests at
       seed 1)
   * - 7
     - The first cycle after reset, and the first init PDX.
     - none
     - Holds. The issue register resets to zero and power_q resets to
       PowerDown, so low_hold is set, as low_now is, until the PDX of init
       sets low_exit. The per-rank read and write registers reset to zero,
       as cas_dec_q does, and each tRAS copy resets to zero, as the single
       register did.
     - smoke, init_wake_order (4 PDX), reset_core, a_low_hold_is_low
   * - 8
     - A core reset while the issue register holds a CAS or a PRE/ACT, and
       while the per-rank CAS decode is set.
     - none
     - Holds. Every new flop is cleared by the core reset, together with the
       flops that it copies and with the sent register of vd_soft. After
       the reset the decision sequence is the same as before the change.
     - reset_core full, min and PORTS=4 (the four-port run resets once with
       a decision in the register)
   * - 9
     - CAS commands of one rank in consecutive cycles: read after write in
       one bank group, and a CAS of another rank in c + 1 after one of rank
       r in c.
     - none
     - Holds. rd_bank_q, wr_bank_q, rd_group_q and wr_group_q of rank r load
       the read or write bit of r ANDed with the bank and group decode, on
       the edge that loads cas_dec_q. In c + 1 each bit equals the old
       product of rd_here or wr_here and the cas_dec_q field. A CAS of
       another rank clears rank r's bits as cas_dec_q.rd[r] falls. tCCD_L,
       tWTR_L, tRTP and tWR reload in the same cycle, and the rank views
       matched the earlier RTL in every traced cycle. A second CAS to the
       same bank in the next cycle needs tCCD_L of at most 7 nCK and
       occurred in no run.
     - random_timing (553 CAS pairs of one rank, 15 of one bank group),
       stage_b2b_cas, wtr_reorder, target4_stream, the device model
   * - 10
     - ACT in cycle c, and the PRE check of the bank in every later cycle
       up to tRAS, including a commit that changes tRAS.
     - none
     - Holds. Every tRAS copy loads within_of(ras_bound_d) each cycle, so
       all copies hold one value and a new bound reaches all of them on one
       edge. Rank r reads copy r in the PRE check, in the same cycle as the
       old register.
     - a_within_bound (copy r against ras_bound_i for every bank in every
       cycle), random_timing, commit_traffic, act_faw_m4
   * - 11
     - BUILD=min, and the four-port builds.
     - none
     - Holds. soft_slot has two bits per rank in every build. The FCFS pick
       of BUILD=min also takes slot 1 only when slot 0 was dropped.
       PORTS=4 narrows only the key, which soft_slot does not use.
     - stage_b2b_cas min (98 CAS from slot 1), soft_random min and
       PORTS=4, unit_soft (BUILD=min, PORTS=4), reset_core PORTS=4
   * - 12
     - Builds with VD_NO_ASSERT, in which the key registers of vd_soft and
       a_slot_has_key are left out.
     - none
     - Holds. The pool reads only soft_slot, sent_valid and sent_entry, and
       none of them comes from the key registers.
     - make elab (four builds), Verilator lint of the four builds

14 Rank of the decided PRE or ACT and the pool's issue copy
===========================================================

Each copy of the issue register also carries bank_cmd, the rank whose PRE,
ACT or PREA was decided, decoded in vd_arb from pa_grant and the command of
the rank's offer. The filter of the registered candidates in vd_soft reads
bank_cmd[r] in place of the rank compare of the decided PRE/ACT, and reads
a non-zero soft_slot[r] in place of the rank compare of the decided soft
CAS. The soft pool takes its decided CAS, decided PRE/ACT, ACT wait and CAS
match from a seventh copy (CopyPool, port pool_issued_i), while the filter
and the insertion path keep CopySoft. The new assertions are
a_bank_cmd_rank in vd_arb and vd_soft, a_soft_slot_rank and a_pool_copy.
The change must give the same behaviour, cycle for cycle. The cases below
were worked through the RTL cycle by cycle. The decisions, acknowledges,
the issue register, the candidates of vd_soft, its sent register and the
valid, ready, need, sent and wait state of the pool were traced every cycle
in 38 top-level runs (full and min builds, eight and four ports) and in
unit_soft at seed 1 (full, min and PORTS=4, stub and arbiter phases). Each
trace was compared with the same run of the RTL before the change. Every
trace matched, and every run passed in both. unit_pwr and unit_arb pass
at seed 1. Verilator lint of the four builds gives no warning. As a check
of the method, PREA was taken out of the bank_cmd decode in a scratch
copy. stage_upd_prea then failed a_bank_cmd_rank of vd_soft 24 times, and
its trace first differed at cycle 5078, where the PREA of a soft rank no
longer dropped the CAS candidates of that rank. No case fails. The table
gives each case, the reason it holds and the test or check that exercises
it. The counts are summed over the traced runs.

.. list-table:: Bank command rank and pool copy review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A PREA of soft rank r is decided in cycle c while vd_soft holds CAS
       candidates of r that it chose in c. The PREA reaches the filter in
       c + 1.
     - none
     - Holds. pa_grant is one-hot, and pa_issue is the offer of the granted
       rank, which carries rank r. bank_cmd[r] is therefore set exactly when
       the old test (a valid PRE, ACT or PREA with rank r) was true.
       pa_prev.all still comes from CopySoft, and every candidate of r is
       dropped.
     - stage_ref_prea, stage_upd_prea, sr_ref_busy and soft_scrub_busy (20
       PREA of a rank with registered CAS candidates), unit_soft (97 in its
       three runs), a_bank_cmd_rank
   * - 2
     - A soft PRE or ACT to the bank of a registered CAS candidate of the
       same rank, with an aged candidate ahead (full build) or in FCFS order
       (min build), where the dropped bank stops the rank.
     - none
     - Holds. rank_touched is the same bit as before, and the bank compare
       and the stop rule are unchanged.
     - soft_random, soft_random_h2s2, soft_random_s2, soft_age_cap and the
       stage tests (177 registered CAS candidates dropped by a PRE, ACT or
       PREA of their bank, none of them in a min build), unit_soft min
   * - 3
     - A maintenance command is decided on the PRE/ACT slot of a rank with
       soft candidates: the PREA of a refresh or update slot, and an MRS,
       REF, ZQCS, PDE, PDX, SRE or SRX.
     - none
     - Holds. bank_cmd is decoded from the command alone, as the old valid
       bit of pa_prev was, so a maintenance PREA touches the rank and the
       other commands do not. The source of the command plays no part in
       either version.
     - update_slot, pd_slot full and min, init_table, refresh_hard,
       stage_hard_prea_accept, cke_low_commit_init, soft_self_refresh (702
       maintenance ACT, PRE or PREA, 1087 other maintenance commands),
       a_bank_cmd_rank
   * - 4
     - A PRE or ACT of a hard rank, while soft ranks hold candidates.
     - none
     - Holds. bank_cmd is set for the hard rank only, as the old rank compare
       was. vd_soft holds no candidate of a hard rank, so nothing is dropped
       in either version.
     - hard_random full, min and PORTS=4, refresh_random, soft_self_refresh
       (20655 hard PRE or ACT), unit_soft (hard PRE and ACT of the stub)
   * - 5
     - A scrub CAS is decided on a soft rank whose own CAS candidates are
       registered in vd_soft.
     - none
     - Holds. soft_slot is set only for a SrcSoft slot, and the old test
       required a SrcSoft CAS. No candidate is dropped as issued in either
       version.
     - scrub_ce full and min, soft_scrub_busy, a_soft_slot_rank. No traced
       run decided a scrub CAS on a rank with registered soft CAS
       candidates.
   * - 6
     - A soft CAS of rank q is decided in cycle c while candidates of q and
       of another rank r are registered.
     - none
     - Holds. soft_slot[q] is non-zero and soft_slot[r] is zero, as the old
       rank compare gave. The port, slot, direction and RMW compare still
       reads the CAS from CopySoft, so only the candidate of the decided
       line is dropped.
     - soft_back_to_back, stage_b2b_cas, target4_stream, soft_random
       (55616 registered candidates dropped as issued), a_soft_slot_rank
   * - 7
     - Reset, and the first cycle after reset.
     - none
     - Holds. The core reset clears all seven copies, and the arbiter and
       vd_soft share it. bank_cmd and soft_slot are zero in the first cycle,
       as were the old valid bits.
     - reset_core full, min and PORTS=4, smoke. The reset runs carry no
       soft traffic, so no soft candidate is in flight at the reset.
   * - 8
     - The pool reads CopyPool while the filter and the insertion path read
       CopySoft.
     - none
     - Holds. Both copies load the same decision on the same edge from the
       same reset. The pool's inputs (cas_prev, pa_prev, act_wait and
       cas_match) are the functions of the old copy. The keep attribute
       holds the copies apart in synthesis.
     - every traced run (pool state matched in every cycle), a_pool_copy
   * - 9
     - BUILD=min, and the four-port builds.
     - none
     - Holds. bank_cmd has one bit per rank in every build. PORTS=4 narrows
       only the port of the key, which bank_cmd and soft_slot do not use.
     - soft_random min and PORTS=4, hard_random PORTS=4, reset_core
       PORTS=4, smoke min with PORTS=4, unit_soft (BUILD=min, PORTS=4)
   * - 10
     - The unit bench of vd_soft, with its stub and with the arbiter.
     - none
     - Holds. The stub decodes bank_cmd from the valid bit, command and rank
       of its PRE/ACT, the old test. It names a slot for every soft CAS and
       none for its hard CAS. The bench drives issued and pool_issued from
       one source in either phase, so a_pool_copy holds across a change of
       phase.
     - unit_soft full, min and PORTS=4 (about 16,000 stub cycles and 4,900
       arbiter cycles each, traces matched)
   * - 11
     - Builds with VD_NO_ASSERT, in which the rank compares of cas_prev and
       pa_prev are left out.
     - none
     - Holds. The filter reads only bank_cmd, soft_slot and the key and bank
       fields of the CopySoft copy. Verilator with VD_NO_ASSERT gives the
       same warnings before and after the change, none of them on the new
       signals.
     - Verilator lint of the four builds, with and without VD_NO_ASSERT

15 PHY master request dropped before its acknowledge
=====================================================

The update sequencer no longer grants a PHY master request that the PHY has
dropped since the slot took it. master_d is cleared in every cycle in which
the registered request is low, the drain step grants only when the request
is still high, and a slot whose ranks entered self-refresh without a grant
goes from the drain step to SRX. a_phymstr_on_request and
a_phyupd_on_request now read the request of the cycle before the grant
rises. Section 14.3 of the interface specification describes the new
behaviour, and the unit checker accepts a slot with an SRE and no grant. The
cases below were worked through vd_ref_upd before and after the change,
cycle by cycle. A directed bench of vd_ref_upd alone, with a power unit that
acknowledges after a set delay and the DFI output register added, was run
on 43 cases in a scratch copy, with both versions of the sequencer. It drops
the request during PREA, during SRE, during the drain, in the cycle before
the grant decision, in the decision cycle and in the first grant cycle, and
raises it again. unit_ref passed at seeds 1 to 60, 207, 211, 213, 215, 265
and 319 in both builds with probes on the drop paths. It was run again at
40 full seeds with the PHY timeout of the bench shortened to half a frame,
so that self-refresh requests are dropped. No assertion or checker rule
failed there, and 2 seeds missed only the bench's goal of a refused
self-refresh entry. update_slot (full and min),
sr_phymstr_wait, sr_phymstr_wait_s2 and bound_update_slot pass. Cases 2 and
3 fail in part, the specification text of case 8 was not exact, and case 9
lists gaps in the checks. The fixes of cases 2 and 3 were tried in a scratch
copy, where the directed cases, 11 unit_ref seeds, update_slot and
sr_phymstr_wait pass. Cases 3 and 8 are closed in the specification. The
fault of case 2 and the gaps of case 9 are closed by the change of section
16, which also changes the drops before the SRE that cases 2, 5, 6 and 8
describe.

.. list-table:: PHY master drop review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A request without self-refresh is dropped while PREA is pending,
       during the drain, or so that the registered request is low in the
       grant decision cycle.
     - none
     - Holds. master_q falls one cycle after the registered request, and the
       drain step also tests the registered request, so no grant is decided.
       The PREA still goes to every rank, then the slot serves the PHY update or
       the controller update. A drop in the decision cycle itself gives a
       one-cycle acknowledge in cycle c + 2 at the DFI, then the same steps.
       Before the change the acknowledge rose after any drop.
     - unit_ref min seeds 207 and 265 (drop during PREA) and 319 (during the
       drain), directed bench (all four points), unit_ref full with the
       short timeout (3 drops in the decision cycle), a_phymstr_on_request
   * - 2
     - A self-refresh request is dropped before its SRE, after its SRE but
       before the grant, or in the grant cycle.
     - low
     - Fails in one case. When the drop comes before every PREA is decided
       and a rank starts to owe a REF in the meantime, the REF wait branch
       of UpdPrea sets held_d and clears master_last_d. held_q is then high
       for one cycle with the request low, which fails a_held_on_request and
       blocks soft self-refresh entry for that cycle, and the request does
       not count as taken. Proposed fix: in that branch set held_d to
       master_q && pm_req_q && pm_sr_q and master_last_d to
       !(master_q && pm_req_q). Fixed in section 16 by acting only on a
       live request. The other cases hold. A drop before the SRE
       still takes the SRE, a drop after it goes from the drain step to SRX,
       and a drop in the grant cycle gives the one-cycle acknowledge, then
       SRX. The slot then runs to its full length.
     - Directed bench (a_held_on_request fails before and after the change,
       passes with the fix), unit_ref full with the short timeout (10 slots
       through the new SRX branch, 3 SREs after a drop). No listed test
       reaches a self-refresh drop.
   * - 3
     - A request is dropped and raised again in the same slot, with the same
       or the other dfi_phymstr_state_sel.
     - medium
     - Fails for a quick rise. A request raised again in cycle c + 3 or
       later is not granted in the slot, because only a slot start sets
       master_q, and the next slot reads the new state_sel. When the drop
       falls in the decision cycle or the one after, the acknowledge is high
       in c + 2, or in c + 1 and c + 2. A request raised again in c + 1 or
       c + 2 then sees an acknowledge in its first cycle, which falls at
       c + 3 while the request is still high, and the slot goes on to SRX or
       the controller update. Fixed in the specification, which now requires
       the PHY to keep a dropped request low until cycle c + 3. In addition the
       acknowledge output can be gated by the registered request until it
       has been shown once, which removes the acknowledge in c + 2 and
       leaves only the c + 1 case that the input register makes
       unavoidable.
     - Directed bench only (rise in c + 1 and c + 2 after a drop in and
       after the decision cycle, with both state_sel values)
   * - 4
     - A request that is never dropped.
     - none
     - Holds. The new clear of master_d is idle while the request is high,
       the added term of the grant is true, and the new SRX branch needs an
       SRE with master_q low, which only a drop gives. Every output of the
       directed bench matched the old sequencer in every cycle, with and
       without self-refresh and with a PHY update pending at the next slot.
       Only master_q differs, after the acknowledge has fallen.
     - update_slot full and min, sr_phymstr_wait, sr_phymstr_wait_s2,
       bound_update_slot, unit_ref regression seeds, directed bench
   * - 5
     - A dropped request and the order of the next slot.
     - none
     - Holds. master_last_q is set at the slot start and kept after the
       drop, so a PHY update that is pending at the next slot start goes
       first and the PHY master waits one slot. The exception is the REF
       wait branch of case 2.
     - Directed bench (next slot with both requests pending, with and
       without self-refresh)
   * - 6
     - The late deadline with a drop, the PHY update and controller update
       after a drop, the slot length and the bound of section 12.
     - none
     - Holds. The late test still comes first in the drain step. sr_q stays
       set after a self-refresh drop, so the deadline keeps X_upd and tXS
       ends inside the slot. The PHY update and the controller update follow
       the rules of a slot without a PHY master. A slot still ends at U
       cycles, and the SRX path after a drop ends as a granted self-refresh
       PHY master does, whose X_sr the bound already adds. BUILD=min cannot
       take a self-refresh request, so its bound is unchanged.
     - Directed bench (slot lengths 14 to 30 with a drop during SRE and the
       drain, late in the drain step), bound_update_slot,
       a_self_refresh_left
   * - 7
     - A hang of the slot, a rank left in self-refresh, or a command while
       the PHY owns the DFI.
     - none
     - Holds. Every state leaves at the late point or the last cycle, and
       the new branch goes to UpdSrx, which issues SRX to every rank in
       self-refresh. After a one-cycle acknowledge, the SRX request reaches
       the power unit no earlier than the cycle in which the acknowledge is
       low at the DFI, and the command follows CmdDelay cycles after its
       decision. A PHY that raises its request again at once is case 3.
     - a_self_refresh_left, a_grant_quiet, directed bench, unit_ref full
       with the short timeout
   * - 8
     - The text added to section 14.3.
     - low
     - Not exact. A request dropped in the decision cycle or the one after
       is still acknowledged briefly, and the timing rule names only the
       rise in c + 2, not the one in c + 1. A dropped self-refresh request
       takes no SRE when the REF wait of the slot applies, and it then does
       not count as taken. "Without a grant" does not hold for the
       acknowledge in c + 2. Fixed: the section now states that an
       acknowledge can still rise in c + 1 or c + 2 and falls in c + 3,
       that a request low at the DFI three cycles before its acknowledge
       would rise is not granted, with the REF wait as the exception to
       "counts as taken", and that the PHY keeps a dropped request low
       until c + 3.
     - Review of the text against the RTL and the directed bench
   * - 9
     - The checks of the new behaviour.
     - low
     - Gaps. The unit checker accepts every slot with an SRE and no grant,
       so a grant skipped for a request that stayed high would pass. No
       check fails a grant of a request raised again in the slot. The
       top-level monitor requires the request high in the two cycles before
       the acknowledge rises, which the rises in c + 1 and c + 2 break, but
       the PHY model never drops a request before its acknowledge. Proposed
       fix: accept a slot without a grant only when the request fell before
       any acknowledge, add a checker rule and cover points for the drop
       paths, align the top-level monitor with section 14.3, and add a
       unit_ref phase with a short PHY timeout in the full build. Closed in
       section 16 by directed drops in both benches instead of the short
       timeout.
     - unit_ref full with the short timeout, in a scratch copy of the bench

16 Update slot acting on a live PHY master request
==================================================

The update sequencer acts on a PHY master request only while it is live,
that is while the registered request has stayed high since the slot took
it. A self-refresh request that is gone by the time every PREA of the slot
is decided gets no SRE and sets no hold of soft self-refresh entry, and it
keeps its place as taken in the order of the next slot. A drop while SRE
requests are out withdraws them, and the slot leaves through SRX as at a
late cut. Section 14.3 of the interface specification gives the rule at the
DFI. The change was reviewed before it landed by working the cases below
through the RTL, and by a directed top-level test in a scratch copy of the
testbench that drops the request at every cycle from w - 2 to w + 29 and
across the tXS wait of a rank that left self-refresh in the slot. The listed
runs of update_slot, pd_slot, self_refresh, soft_self_refresh, sr_ref_race,
sr_phymstr_wait, sr_phymstr_wait_s2, bound_update_slot and unit_ref passed,
and unit_ref ran at 40 full and 4 min seeds with a PHY timeout of half a
frame, which drops 10 to 19 requests a seed. On the changed RTL, 781 runs
of the maintenance tests at seeds 130 to 140 failed only in the 44 runs of
the listed target 3 misses, and unit_ref with its final checker passed at
directed seeds 1000 to 1059 and at seeds 1 to 60 in both builds. P
below is the DFI cycle of the last PREA of the slot and c the first cycle in
which dfi_phymstr_req is low. The tests were then run against five faults
planted in copies of the sequencer (the previous version, an SRE after a
drop before it, the hold one cycle longer, PREA requests withdrawn at a
drop, and no acknowledge for a drop in the decision cycle). Each fault
fails the unit bench at seeds 1001 to 1003 through a rule of the bench, and
a top-level drop test, the longer hold there only through
a_held_on_request.

.. list-table:: Live PHY master review
   :header-rows: 1
   :widths: 4 30 8 32 26

   * - No.
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A self-refresh request dropped at w + 9 while the PREA of a rank
       waits out tXS after an SRX in the first cycles of the slot, with the
       REF of that SRX owed.
     - none
     - Holds. No SRE, no hold and no assertion. The PREA of the rank is at
       w + 146 and the controller update follows at w + 150. The request
       counts as taken, so a PHY update pending at the next slot goes first.
       Drops up to P - 3 behave the same. With c at P - 2 or later the
       request is still high at the second REF check, so it waits for the
       REF, the hold is high for c - P + 3 cycles and the request is not
       taken.
     - phymstr_drop_ref_wait seeds 1 and 2 (before P - 2) and 3 (at
       P - 2), unit_ref seeds 1001 to 1003 (four drops in the tXS wait
       each), scratch test
   * - 2
     - Drops before the slot, during PREA, at the acknowledge of the last
       PREA and one cycle later, during SRE, after all SREs, in the grant
       decision cycle and in the first grant cycle.
     - none
     - Holds. A request low at w - 1 is not taken. With c from w to P - 3
       every rank gets its PREA, no SRE follows and the controller update
       rises at w + 17, as in a slot without a PHY master. With c from
       P - 2 to P + 1 the slot issues 1 to 4 SREs, grants nothing and runs
       to w + U. A drop in the decision cycle or the first grant cycle gives
       an acknowledge that rises in c + 2 or c + 1 and falls in c + 3, then
       SRX and no further grant.
     - phymstr_drop_points in both builds (acknowledge for drops one and
       two cycles before it, none three cycles before), unit_ref seeds
       1001 to 1003 and 1001 min, scratch test (c from w - 2 to w + 29)
   * - 3
     - A withdrawn SRE request acknowledged one or two cycles after the
       withdrawal, the SRX ranks, the grant spacing and tXS.
     - none
     - Holds. The last SRE is decided in c + 2 and is on the DFI in c + 5.
       UpdSrx waits for both late acknowledges, so SRX goes to exactly the
       ranks that took an SRE. No command is on the DFI under a grant, and
       the slot still ends after tXS.
     - phymstr_drop_points, unit_ref seeds 1001 to 1003, maintenance
       monitor, unit_ref with the short timeout
   * - 4
     - The order of the next slot and the hold of soft self-refresh entry in
       every branch.
     - none
     - Holds. A request low before the slot is not taken. One dropped before
       or after its SRE, or raised again, is taken. One that waits for a REF
       is not. The hold follows only a live request (a_held_on_request).
     - phymstr_drop_ref_wait (next slot), unit_ref seeds 1001 to 1003
       (order and hold checks), a_held_on_request
   * - 5
     - The new assertion a_sre_on_request, the wider a_request_held and the
       two new cover points.
     - low
     - a_sre_on_request holds by construction and fires in every
       self-refresh PHY master slot, so it is not vacuous. a_request_held
       exempts only the withdrawal of SRE requests after a drop. The cover
       points need a drop in the full build, which the listed drop tests
       give.
     - unit_ref seed 1001 in ``make coverage`` (both cover points hit)
   * - 6
     - The unit checker of vd_ref and the top-level monitor against the
       withdrawal.
     - medium
     - Both failed legal cases. The unit checker failed withdrawn SRE
       requests ("withdrawn early"), and the monitor failed SREs in c to
       c + 5, slots that granted nothing after a drop, and the acknowledge
       rises in c + 1 and c + 2. Both now follow section 14.3.
     - unit_ref seeds 1001 to 1003, phymstr_drop_points
   * - 7
     - The sentence of section 14.3 on a dropped request.
     - medium
     - Not exact. It promised the PHY update and the controller update after
       every drop and gave no boundary at the DFI. Rewritten with P - 3 and
       c + 5.
     - Review of the text against the directed runs
   * - 8
     - BUILD=min, a re-raise at c + 3 (and an early one at c + 1), and a
       reset in the middle of a slot.
     - none
     - Holds. BUILD=min never takes a self-refresh request, and its other
       requests are unchanged. A re-raise never brings back an SRE or a
       grant in the same slot, because master_q clears on any low cycle.
       The change adds no register, so a reset acts as before (by reading
       the RTL only).
     - phymstr_drop_points and unit_ref seed 1001 in BUILD=min, scratch
       test (raised again in c + 1 and c + 3)
   * - 9
     - The hold of soft self-refresh entry after a drop, seen at the unit's
       ports.
     - none
     - The request is registered at the input and the hold is registered
       from it, so the hold is still high in c + 1 and low from c + 2. This
       is what a_held_on_request allows. Section 14.5 now gives c + 2.
     - unit_ref seeds 1001 to 1003 (hold check)
   * - 10
     - What the top-level monitor cannot decide after a drop.
     - low
     - It leaves out of its order check a self-refresh request that drops
       at P - 2 or later without an SRE, because such a request may have
       waited for a REF, and it skips the SRE rule when no PREA of the slot
       is on the DFI, where P is not defined. Listed in the known issues.
     - The unit checker, which sees the REF wait, checks both cases

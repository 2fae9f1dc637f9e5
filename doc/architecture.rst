=============================
Vieste-DDRC microarchitecture
=============================

1 Design
========

The controller is one core clock domain at 400 MHz with a small APB domain for
the register port. Eight AXI ports cut bursts into 64-byte lines and buffer
their data. Each line is decoded by its port's address map and handed to the
hard front end, which keeps one request per hard port and turns it into PRE,
ACT and CAS commands, or to the soft scheduler, whose pool serves the soft
ranks. The arbiter decides one CAS and one other command per
cycle, and the DFI block places both on their DRAM clock phases. The data path
fetches write lines from the port buffers, encodes ECC and merges partial
writes, and returns decoded read lines to the port buffers. Refresh, the DFI
update slot, power management and the init player reach the DRAM through
maintenance requests to the arbiter, and the patrol scrubber runs inside each
rank's refresh slot. The externally visible behaviour is
specified in the interface specification. This document describes how it is
built.

2 Units
=======

The units and their storage are listed below.

.. list-table:: Units
   :header-rows: 1
   :widths: 14 8 44 34

   * - Unit
     - Inst.
     - Job
     - Storage
   * - vd_axi_port
     - 8
     - AXI4 slave, line splitting, write and read buffers, per-ID order,
       partial-write marking
     - 32 read and 32 write trackers, 64-line write and read buffers in
       one-port RAMs used a line wide
   * - vd_map
     - 8
     - Line address to rank, bank group, bank, row and column, window and
       partition check
     - Output register and skid register
   * - vd_hcmd
     - 1
     - Hard front end, open-row policy, command queue and slot release per
       requestor, latency measurement
     - Open row per private bank, one request per requestor
   * - vd_timing
     - 1
     - Constraint state per bank, bank group, rank and data bus
       (vd_timing_state), limits and reload tables of the timing set
       (vd_timing_limit), activeness and earliest data start of every
       candidate
     - Counters in nCK
   * - vd_arb
     - 1
     - Candidate slots, level 3 (vd_arb_l3), levels 2 and 1 (vd_arb_l2),
       phase placement
     - FCFS queues per rank
   * - vd_dp
     - 1
     - Write fetch and ECC encode, RMW merge, read decode, error logs
     - 16 RMW lines, 64-entry read return FIFO
   * - vd_dfi
     - 1
     - DFI 1:4 command, write data and read data groups, CS and ODT, read
       latency alignment, loss of read synchronisation
     - Command pipeline, write line queue, read assembly
   * - vd_csr
     - 1
     - APB slave, shadow and active registers, commit, logs, counters,
       interrupt
     - Registers, init table RAM
   * - vd_soft
     - 1
     - Soft scheduler, candidates per soft rank
     - 32-entry pool
   * - vd_ref
     - 1
     - Refresh frame, refresh slots with ZQCS (vd_ref_slot), update slot
       with the DFI update and PHY master handshakes (vd_ref_upd)
     - Frame counter, slot lengths, refresh credit and ZQ count per rank
   * - vd_pwr
     - 1
     - Power-down and self-refresh per rank (vd_pwr_rank), DFI low power
       (vd_pwr_lp), forwarding of refresh, init and commit requests
     - Power state and idle counters per rank
   * - vd_init
     - 1
     - Init table player, DFI init handshake, PHY training handoff
     - None, the table is read from the RAM in vd_csr

RAMs and synchronizers sit behind the wrappers vd_ram_1rw, vd_sync and
vd_rst_sync in rtl/lib. Idle pipelines are held by load enables rather than
gated clocks. The clock gate wrapper vd_clkgate latches en_i or test_en_i
while clk_i is low and drives clk_i AND the latch, and no unit of the
controller instantiates it. Each reset reaches only the flops of its own
clock domain, and no gate sits on a reset net. The register handshake tells
each domain of a reset of the other through its synchronized lines (section
8.1 of the specification).

3 Request path
==============

A port splits a burst into line requests, at most one per cycle. A read line
leaves only with a reserved read buffer slot and a write line only once its
data is complete and has its write buffer slot. The buffer has one port, and
a fetch for a write CAS takes it first. A line completed during a run of
fetches takes its slot and is offered at once, is written in the first cycle
without a fetch, and is read from the line register when its own fetch comes
first. vd_map registers each line and either
passes the decoded request on or returns a rejection one cycle later, which the
port completes with DECERR. A skid register behind its output lets it take one
line per cycle while the back end holds the output, and its ready depends on
the skid alone. A disabled port runs as usual and its map rejects every line,
so each transfer still gets a response. Hard requests go to vd_hcmd and soft
requests to vd_soft, which takes one line per cycle into its 32-entry pool,
picked round-robin among the soft ports. The pool is shared by every soft
rank. Each soft rank offers its two best candidates per cycle, as a hard
rank's level 3 does, and an entry leaves the pool when its CAS issues.

vd_hcmd accepts a port's line when the port has no command left in the back
end, pulses the start trace, and looks up the open row of the target bank in
the port's table. It then presents the head of the port's command sequence
(PRE, ACT, CAS, or the RMW read and write) to vd_arb. vd_hcmd learns of each
decision from its copy of the issue register in the next cycle, and the
lookup and the requestors apply the register on top of their own state. Each
requestor keeps its head and the command that follows it in registers and
presents the second while its own command is in the issue register, so the
new head is still presented in the cycle after the decision, at the cost of
one select per requestor. vd_arb passes over a requestor for one cycle after
it issued, because its level 3 slots may still hold the old command, so the
requestor's next command can be decided three cycles after the previous one.
Because of that pass, vd_arb reads the head registers themselves rather than
the presented heads. Of the issue register it applies only a PREA of the
head's rank, which turns the head into an ACT, from a register of its own.
The decode of the front end's issue copy is then not in front of the
candidate evaluation, and every decision is the same as with the presented
heads.
A new request or a stored RMW line can have its command decided two cycles
later. The request ends at the last data beat of its last CAS. In the cycle
after that decision the latency is computed as the elapsed count plus
CmdDelay - 1 + floor((p + L + 3) / 4) from the phase in the issue register,
which keeps the decision off the adder, and the next line can be accepted in
the same cycle. The requestor's own constraints in vd_timing hold the new
request's CAS until the old data is through. A partial write presents its
write only after vd_dp reports the old line stored in the RMW entry of its
port.

The open row table follows every decided PRE, ACT and PREA from the issue
register, and a lookup applies the register itself, so it sees every decision
up to the previous cycle. The request type is taken from that view. A line
accepted in the cycle of a PREA decision has its command sequence rebuilt in
the next cycle, when the PREA reaches the issue register.

4 Command scheduling
====================

vd_timing counts every constraint in nCK relative to the start of the current
cycle. For each bank, bank group and rank it holds the earliest clock of each
command kind, and for the data bus the end of the last burst and its rank. A
command on phase p moves each limit it affects to p plus the constraint.

The decision loop closes in one cycle, so it holds only a select, a compare,
the arbitration and a select. The stages are:

1. Every candidate source (each hard rank's level 3 CAS queue and PRE/ACT
   scan, and each soft rank) registers its best two candidates one cycle
   ahead.
2. For each registered candidate vd_timing precomputes its legal phases and
   data start under every possible previous decision (no command, or the
   previous CAS or PRE/ACT on each phase), together with the limits it would
   leave behind on each phase. The legal phases are the AND of one mask per
   counter, each a compare with a constant, rather than a chain of maxima.
   The earliest data start is held the same way, as a thermometer of 31
   phases in which bit k is set once phase k is reached, so the latest of
   the waits is an AND and no adder or comparator chain follows a counter.
3. In the decision cycle the registered previous decision, kept decoded per
   rank with its effect values already selected by its phase, picks the right
   precomputed values, and levels 2 and 1 choose the CAS and the PRE/ACT.
   The outcome of level 2 is worked out for each rank that may hold the
   turn, side by side with the search for the rank in turn, and the PRE/ACT
   choice for every outcome of the CAS (each rank and phase, or none), which
   the CAS grant then selects. The decision is
   registered in vd_timing as one-hot selects, and the counters take it one
   cycle later. vd_arb hands it over by rank as well (the command each rank
   offers, with a one-hot grant and phase), so each rank's decode is ready
   before the grant and only ORed after it. The counters' values for the
   current cycle are the counters with that registered decision applied, so
   the late decision reaches only those few registers.
4. A candidate is dropped when it issued in the previous cycle, when its
   bank was precharged or activated in either of the two previous cycles, or
   when its rank took a maintenance command in either of them. The second
   candidate then stands in, so a source can issue in consecutive cycles. A
   CAS to another bank of the same rank is never dropped. A soft candidate is
   known by its tag, which is compared with the tags of the rank's two slots
   while the slots load. The decision cycle only selects that result by the
   slot the rank's previous CAS came from. The bank tests work the same way:
   while a slot loads, its bank is compared with the bank of every command
   its rank offers in that cycle (both PRE/ACT slots, the maintenance slot
   and both CAS slots) and with the PRE/ACT bank of the previous decision,
   which is the decision before last when the slot is read, and the matches
   are registered. The drop rule, the ACT-to-ACT
   group term and the CAS-to-PRE bank term then select a registered match
   by the one-hot grant of the previous decision instead of comparing its
   decoded bank.

4.1 Issue stage
---------------

Only vd_timing and the arbiter's own state (turn, pointers, copies of the
previous decision, level 3 queues) take the decision in the cycle it is
made. Every other unit takes it a cycle later from the issue register, which
holds the CAS, the PRE, ACT or maintenance command and the maintenance
acknowledge of each rank. vd_arb keeps one copy of the register per consumer
group (vd_hcmd, vd_soft, vd_dp with its scrubber, vd_ref, vd_pwr, vd_dfi),
so the decision drives only these flops and no decision logic reaches across
the die. The counters of vd_csr read a register of their own that holds only
the fields they count.

Each candidate source applies the command in its copy to what it offers as
if the command were already in its state. vd_hcmd presents the command after
the head of a requestor whose command is in the register, and its row lookup
applies a PRE or PREA in the register. The arbiter itself reads the hard
heads before that step (section 3). vd_soft and the scrubber drop an
entry whose CAS is in the register and apply its PRE, ACT or PREA to their
bank state. The timing of what each source offers is therefore unchanged,
and the two-cycle drop rule above is the net under a candidate that was
registered before its source saw the decision.

The maintenance request reaches the arbiter from a register per rank in
vd_pwr. That register loads the request of the source with the acknowledge
of the issue register already applied, and the acknowledge masks the copy it
still holds, so an acknowledged request is never offered twice. A
maintenance command decided in cycle c is acknowledged in c + 1, the next
request of the rank reaches the arbiter in c + 2 and can be decided in c + 3.

vd_dp and vd_dfi take their copies as the first stage of their pipelines, so
CmdDelay stays 3 cycles and the write data fetch still meets the smallest
write latency. vd_timing and vd_arb take the number of ranks, requestors per
rank and counter width as parameters, so the same RTL runs in the formal
proofs at four ranks, two requestors each and 3-bit counters.

5 Data path
===========

The write and read pipelines have the fixed delays below, counted in cycles
from the decision cycle t of the CAS. The write pipeline is listed first.

.. list-table:: Write pipeline
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - t
     - Write CAS decided
   * - t + 1
     - Write CAS in the issue register copies of vd_dp and vd_dfi. Line
       requested from the port's write buffer (wbuf_rd_o, port and slot) and
       write completion with OKAY to the port (wr_cpl_o[0])
   * - t + 2
     - Old line of an RMW write read from its RMW entry
   * - t + 3
     - Write command on the DFI (CmdDelay 3). Data and strobes back from the
       port (WbufRdDelay 2 after the request), merged with the old line
       under the strobes for an RMW write, and encoded
   * - t + 4
     - Encoded 576-bit line at vd_dfi (WrLineDelay 4), pushed into the
       8-line write queue or passed straight to the output register
   * - t + 5
     - Earliest cycle of the first data phase on the DFI, reached when
       tphy_wrlat + tphy_wrdata is 8 and the command is on phase 0

The issue register copy is the first stage of both pipelines, so taking the
decision from it adds no cycle. vd_dfi places the wrdata_en and data phases
of each write in a schedule while the command is in that stage, and pops the
queue at the last data phase of a line. A phase that starts the next line in
the cycle the previous one ends reads the entry behind the head.

A read CAS pushes its tag (port, slot, RMW entry, bank address) into the
64-entry return FIFO of vd_dp in cycle t + 1. vd_dfi drives rddata_en from its
own schedule, registers the PHY read data, and checks every valid phase one
cycle after its DFI cycle against the expected phases. The read pipeline is
listed below, with D the DFI cycle of the last data phase of the read.

.. list-table:: Read pipeline
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - t + 3
     - Read command on the DFI, rddata_en trddata_en clocks after it
   * - D + 1
     - Data phases checked and the line assembled from beat pairs
   * - D + 2
     - Line at vd_dp (D + 3 for the read that learns the latency, which
       waits for one idle DFI cycle)
   * - D + 3
     - Syndromes of the eight beats registered
   * - D + 4
     - Beats corrected, line written into the port's read buffer
       (rd_fill_o), or into the RMW entry with rmw_done (RmwStoreDelay 2)

The first read after reset or after a recovery runs alone and sets the PHY
latency that every later read must meet exactly, so a missing, late or extra
phase is caught before any line moves on. It raises rd_block in the cycle
after its decision, while it is in the issue register copy of vd_dfi, so no
second read is decided in that cycle. RMW entries 0 to 7 belong to the
hard ports and entries 8 to 15 are shared by soft requests. An RMW read
with an uncorrectable or lost line reports rmw_done with its uncorrectable
bit set, together with the withdrawal of its write on wr_cpl_o[1].

On a loss of read synchronisation vd_dfi pulses rd_sync_loss and raises
rd_block, which stops vd_arb from deciding read CAS commands. vd_dp registers
the pulse and then turns every read still in its FIFO into a lost read. Lost
reads drain one per cycle in which no line arrives from vd_dfi, each as an
SLVERR fill with zero data, because the last line in the pipeline may belong
to another port. New reads queue behind them.

The port buffers are one-port RAMs. The back-end side always wins, because it
cannot stall, and the AXI side waits in a two-beat skid register. A port moves
at most one line every two cycles on each AXI channel, so one access per cycle
is enough on average. A write slot is freed once its line has both been read
by vd_dp and completed, in either order, or has been withdrawn or rejected. A
read slot is freed when its line is read out to the R channel. Completions
reach the per-burst counters of a port one cycle after the event, which adds
one cycle before a B response and before a read burst can start. A read burst
then waits one more cycle in a queue of two picked bursts, so the pick among
the 32 trackers and the lookup of the burst's first slot fall in separate
cycles.

6 Maintenance
=============

Maintenance commands reach vd_arb as one request per rank (command, bank and
mode register value) with a hold, which stops the rank's normal commands. The
arbiter registers the request and acknowledges it in the cycle it decides the
command, so a source sees its acknowledge one cycle after showing the request
at the earliest and changes the request in the cycle after the acknowledge.
The sources are chained as the table below gives.

.. list-table:: Maintenance request chain
   :header-rows: 1
   :widths: 18 82

   * - Source
     - Path
   * - vd_init, vd_csr
     - Multiplexed in vd_ddrc, the player first, into the system input of
       vd_pwr. Only one of them runs at a time, and a commit PREA waits for
       the player or skip-init to end.
   * - vd_ref
     - Into the refresh input of vd_pwr. vd_ddrc clears REF_EN and UPD_SLOT
       in its copy of the configuration until the DRAM is initialised.
   * - vd_pwr
     - Passes the system request first, the refresh request next, and its
       own PDE, PDX, SRE, SRX and self-refresh PREA and REF last. A rank in
       power-down gets a PDX before any request it passes, and an exit asked
       by vd_ref for a low state it entered goes ahead of the system request.
       The request is registered per rank and masked by the acknowledge in
       the issue register. The holds of all sources are ORed.

vd_ref counts the frame position and registers the slot lengths from the
active configuration in seven stages, so no long sum sits in one cycle. It
reports itself quiet to the commit only while no slot is open and no window
begins within ten cycles, so every slot starts with settled lengths (section
14.1 of the interface specification).
vd_ref_slot runs one refresh slot at a time and vd_ref_upd the update slot,
and the two never overlap. Each withdraws its request for the last two
cycles of a slot, because the request reaches the arbiter through the
register of vd_pwr and its acknowledge returns from the issue register, and
every acknowledge must fall inside the slot.
vd_ref_upd counts a drain time before its first grant and after every
acknowledged command, and registers the PHY's update and PHY master inputs.
The window start, the start and rank of a refresh slot and the update
slot's late flag are registered from the next values of their inputs,
because they reach the holds and requests of vd_pwr and its DFI low-power
state in the same cycle.
vd_pwr therefore also gives vd_ref the self-refresh and tXSDLL flags of
every rank as they will be in the next cycle.
vd_ref keeps a flag per rank from the issue register that an SRX sets and a
REF clears. It makes a soft rank want a refresh slot, and it holds back a
PHY master request for self-refresh at the update slot's start and again
before its SRE. While such a request is held back, vd_ref raises
self_block_o, and vd_pwr takes the soft ranks out of their own self-refresh
and keeps them out until the PHY drops the request.
vd_ref_upd acts on a PHY master request only while its registered request
has stayed high since the slot took it. Once the request is seen low, no
further SRE, grant or hold is decided for it.

The patrol scrubber, vd_dp_scrub, is started by vd_ref_slot once the slot's
PREA is decided and works while the rank is held. It offers its own ACT, read,
rewrite and PRE through the rank's soft candidate inputs, which vd_ddrc
switches to it while its mode bit is set, and vd_arb issues them with source
SrcScrub past the hold. The corrected line waits in a register of the
scrubber, so it never takes an RMW entry, and vd_ref_slot decides the REF only
after the scrubber drops its busy bit.

vd_pwr_rank keeps the power state of its rank from the acknowledged
commands, whoever asked for them, and marks whether it entered the state
itself. Pending work is the OR of the rank's hard ports (a line at the map
output or a request in vd_hcmd) and of the soft lines of the rank (a line at
a soft port's map output or an entry in the pool), registered together with the decided
commands, so an entry can meet a request that arrives in the same cycle and
the exit term of the bound covers it. A rank in its own self-refresh
acknowledges the refresh and update slot requests for PREA, REF, ZQCS, SRE
and SRX without a command. vd_pwr_lp runs the DFI low-power handshake and
blocks every request to the arbiter from the rise of the request until four
cycles after its fall, and until the PHY has dropped its acknowledge.

vd_init reads the two words of an entry from the table RAM of vd_csr, one
per cycle, and then issues the entry's command to every rank of its mask in
parallel, each holding its request until its own acknowledge. vd_timing
tracks tCKE, tCKESR, tXP, tXS, tXSDLL, tRDPDEN, tWRPDEN, tMOD, tMRD, tZQCS
and tRFC per rank, so the arbiter places every maintenance command at its
first legal phase. The DFI status, update, PHY master and low-power outputs
pass one register in vd_dfi.

7 Budgets
=========

The figures below are the ones the units are sized against, for the
DDR4-3200 timing set.

.. list-table:: Budgets
   :header-rows: 1
   :widths: 36 64

   * - Item
     - Figure
   * - Controller clock
     - 2.5 ns at the ASAP7 slow corner, where a 32-bit add takes 1.1 ns
   * - Data bus peak
     - One line per cycle, 512 data bits
   * - AXI port peak
     - 256 bits per cycle on each of R and W
   * - CAS rate
     - One per cycle (tCCD_S is 4 nCK)
   * - Read return
     - One line per cycle into one read buffer
   * - Hard requestor rate
     - One read per 9 cycles and one write per 6.5 cycles (O_rd = 36 and
       O_wr = 26 nCK after the previous CAS), because the next line is taken
       once the previous CAS is decided. Eight requestors alternating reads
       and writes offer about 1.03 lines per cycle.
   * - Backlogged bursts, four ranks
     - One burst every 4 + tRTR nCK at best, 0.67 lines per cycle, against
       the target of 0.633
   * - Same-rank write-to-read data gap
     - tWTR_S + CL = 26 nCK (34 with tWTR_L), longer than one round of the
       other three ranks (18 nCK), which the level 2 rule must cover
   * - Close-request backlog
     - One request per tRP + tRCD + CL per requestor, well below one PRE/ACT
       per cycle
   * - Write line queue in vd_dfi
     - 8 lines, for tphy_wrlat + tphy_wrdata from 8 to 37 nCK
   * - Read return FIFO in vd_dp
     - 64 reads, against at most 56 in flight with trddata_en and
       tphy_rdlat at the largest values of their fields
   * - Hard refresh slot
     - 204 cycles with ZQ_EN, 220 with PD_EN as well, against a window of
       390 cycles
   * - Update slot drain
     - 14 cycles before the first grant
   * - Self-refresh exit in the update slot
     - 152 cycles reserved before the slot end for tXS
   * - DFI low-power entry
     - 17 cycles with every rank low before the request

====================================
Vieste-DDRC interface specification
====================================

1 Overview
==========

Vieste-DDRC is a DDR4-3200 memory controller for one 72-bit channel (64 data
bits and 8 ECC bits) of four ranks. Hosts reach it through eight 256-bit AXI4
ports, firmware through an APB4 register file and the PHY through a DFI 4.0
interface at the 1:4 frequency ratio. The DRAM is built from x8 devices with
16 banks in four bank groups, 17 row bits and 10 column bits.

Each rank has a hard or a soft role. A hard rank serves hard ports only, and
each hard port owns a private set of its banks, so no other port can close its
rows. Every hard request has a latency bound that depends on the number of
ranks, the number of ports in its rank and the timing set, and not on the
traffic of any other port (section 12). A soft rank is shared by soft ports
through a reordering scheduler.

The controller clock clk_i runs at 400 MHz, one quarter of the DRAM clock.
DRAM times are given in DRAM clocks (nCK, 0.625 ns at DDR4-3200) and times in
the controller in cycles of clk_i, each of 4 nCK. A line is 64 bytes, the data
of one BL8 burst, and fills the data bus for one cycle.

This release contains the hard path (the AXI ports, the address maps, the
hard front end, the arbiter with its timing tracker, the data path with ECC
and read-modify-write, the DFI block and the registers), refresh with ZQ
calibration and the DFI update slot, power management, the init table player
(section 14), the patrol scrubber (section 15) and the soft scheduler
(section 16).

1.1 Build options
-----------------

Two builds are shipped, and they differ as the table below shows.

.. list-table:: Build options
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Full build
     - BUILD=min
   * - SECDED ECC on the data path
     - Present, switched by ECC.ECC_EN
     - Absent, ECC.ECC_EN has no effect
   * - Read-modify-write of partial writes
     - Present
     - Present, on unprotected data
   * - Patrol scrubber
     - Present, switched by REF.SCRUB_EN
     - Absent, REF.SCRUB_EN has no effect
   * - Self-refresh
     - Soft ranks, and every rank for a PHY master request that asks for it
     - Absent. A PHY master request that asks for self-refresh is never
       acknowledged.
   * - Soft scheduler
     - Reordering pool
     - FCFS per soft rank

Without ECC (BUILD=min, or ECC.ECC_EN clear) the ECC lane of every write beat
is zero, read data is not checked and no ECC error is reported.

The number of AXI ports is a second option, independent of the first. The
default build has eight ports. PORTS=4 (file lists ``rtl/vd_ddrc_ports4.f`` and
``rtl/vd_ddrc_min_ports4.f``) builds the top level with ports 0 to 3 only, so
axi_req_i, axi_rsp_o and trace_hard_start_o of section 3 have four entries.
Everything else in this specification holds for ports 0 to 3. The registers of
ports 4 to 7 are unmapped in that build (register map, section 8.2), so no
commit can enable them, and the commit checks take ports 0 to 3 only. The
four-port address map ``map/h2s1.svh`` has two hard ranks of one port each and
a soft rank shared by ports 2 and 3.

2 Clocks and resets
===================

The controller has two clock domains, listed in the table below.

.. list-table:: Clock domains
   :header-rows: 1
   :widths: 12 28 14 46

   * - Domain
     - Clock
     - Reset
     - Contents
   * - Core
     - clk_i, 400 MHz
     - rst_ni
     - AXI ports, back end, data path, DFI block, all registers
   * - APB
     - pclk_i, up to 125 MHz, asynchronous to clk_i, may stop between
       accesses
     - presetn_i
     - APB slave and its side of the register handshake

Both resets are asserted asynchronously and released through a two-stage
synchronizer. The core leaves reset on the second rising edge of clk_i after
rst_ni rises. The AXI ports run on clk_i, and any clock crossing on the host
side belongs to the interconnect. No reset of one domain acts on a flop of the
other. Each domain learns of a reset of the other through the register
handshake, whose lines all cross through two-stage synchronizers (section
8.1).

2.1 Core reset
--------------

A core reset alone clears every request, buffer, register, log and counter.
All ports are disabled afterwards, so the controller is started by a commit
(section 8.4), and the DRAM must be initialised again (section 8.5). No port
accepts a transfer while the logic behind it is in reset:

- all AXI READY and VALID outputs are low while the core domain is in reset,
  and AWREADY, WREADY and ARREADY stay low in the first cycle after it,
- an APB access completes with PSLVERR and no wait states from the pclk_i
  edge given in section 8.1, until the APB side has seen the core come out of
  reset,
- an APB access in flight when the core reset is asserted completes with
  PSLVERR, unless the APB side had already sampled its acknowledge, and it is
  never executed after the reset.

AXI transactions outstanding when rst_ni is asserted are lost without a
response, so the AXI managers must be reset with the core domain or discard
them. An AXI access presented in the first cycle after the core leaves reset
waits for its READY, which rises in the next cycle, and is then handled
normally. The APB side sees the core come out of reset at least three clk_i
cycles and two pclk_i edges after it leaves reset, and later if the core reset
was too short for the APB side to sample it. An APB access presented before
then completes with PSLVERR. No upper limit is given for this, so after a
core reset, and after both resets, firmware reads ID until the read
completes without PSLVERR before it writes a register. Accesses presented afterwards are held with
PREADY low until the handshake has recovered and are then handled normally.
The DFI outputs take the values below while the core domain is in reset.
reset_n and cke keep them until skip-init or the init player changes them
(sections 8.5 and 8.9).

.. list-table:: DFI outputs in core reset
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Value
   * - reset_n
     - 0, the DRAM is held in reset
   * - cke, all ranks and phases
     - 0
   * - Command group, all phases
     - No-command encoding of section 9.1, cs_n 1 on every rank
   * - odt, wrdata_en, rddata_en
     - 0
   * - Status, update, PHY master and low-power outputs
     - 0

2.2 APB reset
-------------

A reset of the APB domain alone leaves the core domain, the registers, the
active configuration and all traffic untouched. While presetn_i is low,
pready_o and pslverr_o are low and no access is taken. An access in flight
when presetn_i is asserted is abandoned. If the core takes it before it has
seen the reset, it completes inside the core and its result is dropped, so an
interrupted write may or may not have taken effect. After the release the APB
side restores the register handshake before it takes an access. An access
presented in the first pclk_i cycle after presetn_i rises is held with PREADY
low until then and is handled normally, unless the core domain is in reset.
Section 8.1 lists the APB responses in each case.

3 Top-level ports
=================

The top level is module vd_ddrc. Its ports are listed in the table below.
Struct types come from the packages vd_axi_pkg and vd_dfi_pkg.

.. list-table:: vd_ddrc ports
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - clk_i
     - in
     - logic
     - Core clock, 400 MHz
   * - rst_ni
     - in
     - logic
     - Core reset, active low, asynchronous
   * - axi_req_i
     - in
     - axi_req_t [8]
     - AXI4 manager-to-subordinate signals of ports 0 to 7
   * - axi_rsp_o
     - out
     - axi_rsp_t [8]
     - AXI4 subordinate-to-manager signals of ports 0 to 7
   * - pclk_i
     - in
     - logic
     - APB clock
   * - presetn_i
     - in
     - logic
     - APB reset, active low, asynchronous
   * - psel_i, penable_i, pwrite_i
     - in
     - logic
     - APB4 control
   * - paddr_i
     - in
     - logic [15:0]
     - APB4 byte address
   * - pwdata_i
     - in
     - logic [31:0]
     - APB4 write data
   * - pstrb_i
     - in
     - logic [3:0]
     - APB4 write strobes
   * - pprot_i
     - in
     - logic [2:0]
     - APB4 protection, ignored
   * - pready_o
     - out
     - logic
     - APB4 ready
   * - prdata_o
     - out
     - logic [31:0]
     - APB4 read data
   * - pslverr_o
     - out
     - logic
     - APB4 error
   * - dfi_o
     - out
     - dfi_out_t
     - DFI controller outputs for one cycle (four DRAM clocks)
   * - dfi_i
     - in
     - dfi_in_t
     - DFI PHY outputs for one cycle
   * - irq_o
     - out
     - logic
     - Interrupt, level, core domain
   * - trace_hard_start_o
     - out
     - logic [8]
     - Bit p pulses for one cycle when hard port p's request is accepted,
       the start point of its latency (section 12.1)

3.1 AXI channels
----------------

Each port carries the AXI4 signals below, packed into axi_req_t and
axi_rsp_t. AW and AR share the struct ax_chan_t. There are no user, region or
write ID signals.

.. list-table:: AXI fields
   :header-rows: 1
   :widths: 26 10 64

   * - Field
     - Width
     - Use
   * - aw, ar .id
     - 8
     - Transaction ID
   * - aw, ar .addr
     - 40
     - Byte address
   * - aw, ar .len
     - 8
     - Beats minus one
   * - aw, ar .size
     - 3
     - Bytes per beat, 2^size, 0 to 5
   * - aw, ar .burst
     - 2
     - FIXED (0), INCR (1), WRAP (2)
   * - aw, ar .lock
     - 1
     - Exclusive access, answered as a normal access (section 4.5)
   * - aw, ar .cache, .prot
     - 4, 3
     - Ignored
   * - aw, ar .qos
     - 4
     - Ignored by hard ports, used by the soft scheduler
   * - w .data, .strb, .last
     - 256, 32, 1
     - Write data, byte strobes, last beat
   * - b .id, .resp
     - 8, 2
     - Write response
   * - r .id, .data, .resp, .last
     - 8, 256, 2, 1
     - Read data and response
   * - aw_valid, w_valid, ar_valid, b_ready, r_ready
     - 1
     - Handshakes from the manager
   * - aw_ready, w_ready, ar_ready, b_valid, r_valid
     - 1
     - Handshakes from the controller

3.2 DFI signals
---------------

dfi_out_t and dfi_in_t hold one controller cycle of a DFI 4.0 interface at
the 1:4 ratio. Per-phase groups are arrays indexed by phase, and phase 0 is
the first DRAM clock of the cycle. The table below maps each field to its DFI
signal and gives its use.

.. list-table:: DFI fields
   :header-rows: 1
   :widths: 30 18 12 40

   * - Field
     - DFI signal
     - Width
     - Use
   * - cmd[p].address
     - dfi_address
     - 17
     - Driven, A16 to A0
   * - cmd[p].bank, cmd[p].bg
     - dfi_bank, dfi_bg
     - 2, 2
     - Driven
   * - cmd[p].act_n, .ras_n, .cas_n, .we_n
     - dfi_act_n, dfi_ras_n, dfi_cas_n, dfi_we_n
     - 1 each
     - Driven
   * - cmd[p].cs_n
     - dfi_cs_n
     - 4
     - Driven, one bit per rank
   * - cmd[p].cke
     - dfi_cke
     - 4
     - Driven, one bit per rank
   * - cmd[p].odt
     - dfi_odt
     - 4
     - Driven, one bit per rank
   * - reset_n
     - dfi_reset_n
     - 1
     - Driven
   * - wr[p].wrdata_en
     - dfi_wrdata_en
     - 1
     - Driven
   * - wr[p].wrdata
     - dfi_wrdata
     - 144
     - Driven, two beats
   * - rden[p].rddata_en
     - dfi_rddata_en
     - 1
     - Driven
   * - init_start
     - dfi_init_start
     - 1
     - Driven by the init player (section 14.7)
   * - ctrlupd_req, phyupd_ack
     - dfi\_ and the field name
     - 1 each
     - Driven in the update slot (section 14.3)
   * - phymstr_ack
     - dfi_phymstr_ack
     - 1
     - Driven in the update slot and by the init player
   * - lp_ctrl_req, lp_ctrl_wakeup
     - dfi\_ and the field name
     - 1, 4
     - Driven (section 14.6)
   * - dram_clk_disable
     - dfi_dram_clk_disable
     - 1
     - Tied low
   * - rd[p].rddata_valid, rd[p].rddata
     - dfi_rddata_valid, dfi_rddata
     - 1, 144
     - Used
   * - init_complete
     - dfi_init_complete
     - 1
     - Used by the init player
   * - ctrlupd_ack, phyupd_req
     - dfi\_ and the field name
     - 1 each
     - Used in the update slot
   * - phymstr_req, phymstr_state_sel
     - dfi\_ and the field name
     - 1 each
     - Used in the update slot and by the init player
   * - lp_ctrl_ack
     - dfi_lp_ctrl_ack
     - 1
     - Used
   * - phyupd_type, phymstr_cs_state, phymstr_type
     - dfi\_ and the field name
     - 2, 4, 2
     - Ignored

The subset has no data mask, data bus inversion, parity, CRC, chip ID,
frequency change or per-rank data chip selects. Partial writes use
read-modify-write instead of a data mask. The status, update, PHY master and
low-power inputs are registered before use, and the matching outputs are
driven from registers. Their timing rules in section 14 are stated in DFI
cycles at the ports.

4 AXI behaviour
===============

Each port is an AXI4 subordinate. It accepts up to 32 read and 32 write
transactions, splits each burst into 64-byte line accesses and returns
responses in AXI order per ID. The R and W channels each sustain one beat per
cycle.

4.1 Transfers
-------------

The burst types and sizes below are supported.

.. list-table:: Supported bursts
   :header-rows: 1
   :widths: 12 16 54 18

   * - Burst
     - Beats
     - Addresses
     - Line accesses
   * - INCR
     - 1 to 256
     - Each beat at the next 2^size boundary. The first beat may be unaligned.
     - 1 to 64
   * - WRAP
     - 2, 4, 8 or 16
     - Start aligned to 2^size, wrapping at a boundary of beats x 2^size
     - 1 to 9
   * - FIXED
     - 1 to 16
     - All beats at the start address
     - 1

All sizes from 1 byte (size 0) to 32 bytes (size 5) are supported. Narrow and
unaligned beats use the byte lanes that AXI gives them. Write strobes are
applied within the byte lanes of each beat, and strobes outside them are
ignored.

The manager must keep the AXI rules. No INCR burst crosses a 4 KB boundary,
WRAP bursts are aligned to their size and of a legal length, size does not
exceed 5, the reserved burst type is not used and WLAST marks the last beat.
Because an INCR burst stays in one 4 KB page, a legal burst never needs more
than 64 line accesses, which is the size of each port buffer. The port relies
on these rules and its behaviour is not specified when they are broken. A
read burst that needs more than 64 line accesses never completes, because it
is returned only once all its lines are in the read buffer. In simulation the
port flags a size above 5, an illegal WRAP length or alignment and an INCR
burst across 4 KB with assertions.

4.2 Lines
---------

A burst is split into accesses of the 64-byte lines that its beats touch, in
the order they are first touched. Consecutive beats in one line form one
access. A FIXED burst touches one line. Its write beats are merged in beat
order, so a later beat wins on a byte written twice, and its read beats all
return data of one read of that line.

A WRAP burst of at most 64 bytes lies in one line and is one access. A longer
WRAP burst covers 2, 4 or 8 whole lines. If it starts at a line boundary, each
line is one access. If it starts inside a line, that line is accessed twice,
first for the beats from the start address to the end of the line and last
for the beats that wrap round to its beginning. For a write both accesses are
partial writes, so each becomes a read-modify-write.

A write line is sent to the DRAM only when all write data of that line has
arrived. A write line whose 64 byte strobes are all set is a full write. Any
other write line is a partial write, which is carried out as a read of the
line, a merge of the new bytes under their strobes, and a write of the whole
line (read-modify-write).

4.3 Flow control
----------------

A port holds AWREADY or ARREADY low while it has 32 write or 32 read
transactions outstanding. It accepts at most two W beats ahead of the AW of
their burst and then holds WREADY low until that AW has been accepted. Reads
and writes of a port are sent to the back end each in acceptance order, and a
read may pass a write that still waits for its data. While a commit runs
(section 8.4) a port keeps accepting transactions within these limits but
sends no new line to the back end.

A disabled port (PORTp_CFG.ENABLE clear) still accepts transactions and
answers each line with DECERR, without a DRAM access. A soft port's line
waits at its address map until the soft scheduler takes it (section 16.1).

4.4 Responses
-------------

Read data returns in whole bursts. The beats of one burst are sent in order
with RLAST on the last, and bursts are not interleaved. A burst is sent once
all its lines have their data and it is the oldest outstanding read of its ID.
Bursts of different IDs may overtake each other.

A write response is sent once each line of the burst has had its write CAS
issued, has been rejected by the address map, or has been withdrawn after a
failed RMW read (section 7). Write responses of one ID follow the order in
which their AWs were accepted, and those of different IDs may overtake each
other.

Each line access has a response code: DECERR when the address map rejects
it, SLVERR when its read found an uncorrectable error or was lost to a loss of
read synchronisation, and OKAY otherwise. Each R beat carries the code of the
line access it was taken from, so when one line of a burst fails, only the
beats taken from that line carry SLVERR or DECERR and the others carry OKAY.
For a full-width aligned burst these are the two beats of the line. Every R
beat with SLVERR or DECERR carries zero data. BRESP is the most severe code of
the burst's line accesses, DECERR over SLVERR over OKAY.

4.5 Exclusive accesses
----------------------

AxLOCK is ignored. An exclusive access is carried out as a normal access and
answered with OKAY, or with its error code, and never with EXOKAY. The manager
therefore sees each exclusive access fail. An exclusive write does update
memory.

4.6 Window end
--------------

A burst that crosses the end of its port's window is split into lines as
usual. Lines inside the window are accessed normally and lines outside get
DECERR. A read returns data with OKAY on the beats inside and DECERR on the
beats outside. A write updates the lines inside and its BRESP is DECERR. Each
rejected line is offered to the DECERR log (section 5.4).

5 Address map
=============

Each port has a window in the 40-bit address space. Each line address is
decoded by the port's own address map into rank, bank group, bank, row and
line column, or rejected. The DRAM column address of a line is its line
column followed by three zero bits.

5.1 Window
----------

A window must be aligned to its size. A port's window covers the byte
addresses A whose bits 39 down to SIZE_LOG2 equal those of B = BASE x 2^20
(PORTp_WIN and PORTp_CFG). Bits of B below SIZE_LOG2 are ignored, so a base
that is not aligned acts as if rounded down to a multiple of 2^SIZE_LOG2. The
commit does not check the alignment. An address in the window has the line
offset L = (A mod 2^SIZE_LOG2) / 64, and an address outside it is rejected.

5.2 Hard ports
--------------

A hard port decodes its line offset with the bank index in the lowest bits,
so that consecutive lines rotate over the banks of its private bank table and
stay in the rows they opened. With n = BANKS_LOG2 (2, 3 or 4, and a larger
value decodes as 4) the fields are:

::

   slot       = L mod 2^n
   {bg, ba}   = BANKS[slot]            private bank table entry
   line col   = (L / 2^n) mod 128
   row        = L / 2^(n + 7)
   rank       = PORTp_CFG.RANK

The line is rejected when the row does not fit in 17 bits or the rank is not
hard in the active configuration. As an example, the table below shows the
decoding of port 0 in the map h3s1 (window 0 to 8 GiB, n = 3).

.. list-table:: Hard decoding of port 0 in map h3s1
   :header-rows: 1
   :widths: 30 30 40

   * - Address
     - Line offset L
     - Rank, bg, ba, row, line col
   * - 0x0_0000_0000
     - 0
     - 0, 0, 0, 0, 0
   * - 0x0_0000_0040
     - 1
     - 0, 1, 0, 0, 0
   * - 0x0_0000_00C0
     - 3
     - 0, 3, 0, 0, 0
   * - 0x0_0000_0100
     - 4
     - 0, 0, 1, 0, 0
   * - 0x0_0000_0200
     - 8
     - 0, 0, 0, 0, 1
   * - 0x0_0001_0000
     - 1024
     - 0, 0, 0, 1, 0

5.3 Soft ports
--------------

A soft port takes each field from a programmable bit position of its line
offset (SOFT_MAP0 and SOFT_MAP1). Bits above the top of L read as zero.

::

   line col   = L[COL_POS  +: 7]
   bg         = L[BG_POS   +: 2]
   ba         = L[BA_POS   +: 2]
   row        = L[ROW_POS  +: 17]
   select     = L[RANK_POS +: RANK_BITS]     0 when RANK_BITS is 0
   rank       = RANK_TBL[select]

The line is rejected when the selected rank is hard in the active
configuration. A soft port has no check that the row fits, and bits of L that
no field takes are ignored. Firmware chooses positions that do not overlap
and that together cover the window. Otherwise several addresses reach one
DRAM location, which the controller does not detect.

5.4 Rejected lines
------------------

A rejected line causes no DRAM access and completes at once with DECERR. The
causes are listed below.

.. list-table:: DECERR causes
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - Ports
   * - Port disabled
     - All ports
   * - Line outside the window
     - All ports
   * - Row does not fit in 17 bits
     - Hard ports
   * - PORTp_CFG.RANK is a soft rank
     - Hard ports
   * - RANK_TBL selects a hard rank
     - Soft ports

Each rejected line sets IRQ_STATUS.DECERR. The DECERR log keeps the first
rejected line after it was last cleared, with its port, direction and line
address (section 8.7).

6 Ordering
==========

The table below gives the outcome wherever two requests can meet on one
address or resource, or states that the order is free.

.. list-table:: Ordering
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Two hard ports, one DRAM location
     - Cannot happen. Hard ports share no bank, which the commit enforces.
   * - A hard and a soft port, one DRAM location
     - Cannot happen. Soft ports reach only soft ranks.
   * - Two soft ports, one line
     - Served in the order the lines reach the soft scheduler's pool, and
       each line access is atomic. An access is ordered after every access of
       the other port to the line whose response (B, or the last R beat) was
       sent before its own AW or AR was accepted. The order of overlapping
       accesses is free (section 16.5).
   * - Write, then read of the same bytes, AR accepted after the write's B,
       any port
     - The read returns the written data.
   * - Read and write of the same bytes in flight together (AR accepted
       before the B)
     - Free. AXI orders nothing between the read and write channels. Each line
       of the read returns either all of the line before the write or all of
       it after.
   * - Two writes of one port to the same bytes
     - The write whose AW was accepted later leaves the final value, whatever
       their IDs.
   * - Two transactions of one ID
     - Responses in acceptance order (section 4.4).
   * - Transactions of different IDs
     - Response order is free.
   * - Partial write (read-modify-write)
     - Atomic. No other access to the line comes between its read and its
       write. When the write is withdrawn the line keeps its old value.
   * - Patrol scrub and normal traffic
     - Atomic. No normal command of the rank is decided between a scrub read
       and its rewrite (section 15.4).
   * - Commit during traffic
     - Every line sent to the back end before the commit completes under the
       old configuration, and every line sent after it uses the new one. One
       burst may have lines on both sides.
   * - Loss of read synchronisation
     - Each read decided before the recovery and not yet delivered to the
       data path ends with SLVERR. Reads decided after the recovery are
       normal (section 9.6).

6.1 Model-checked rules
-----------------------

The soft-rank rules of this section were model-checked in Murphi
(``make model``) before the soft scheduler was written. The message model has
two soft ports, each with two transactions on one AXI ID, on one line cut to
two bytes, with reads, full writes and partial writes whose RMW read may be
uncorrectable. It checks that every read returns, byte by byte, the last
write that reached the pool before it and was not withdrawn, that a withdrawn
write leaves no trace, and that responses of one ID leave in order. It covers
894,597 states. The pool model runs the pool one cycle per step with three
entries and two lines: insertion with the dependency vector, two candidates
registered from the pool as it stood at the start of the cycle, one CAS per
cycle, the RMW read, its data and the write. An age matrix kept apart from the
dependency vectors checks that no CAS overtakes an older access to its line and
that no access enters another entry's RMW. The pool model also holds one
rank's write drain (WR_HIGH 2, WR_LOW 0), its read and write holds, the pass
count (age after 2 passes) and the age block, and checks that a non-empty pool
always has a line it can offer or an RMW read on its way back. It covers
129,675 states. When a line behind an older access to its line is counted as
waiting, the model finds the write hold deadlock of section 16.3 within 34
states.

Neither model found an error in the rules as stated. Two rules came out of
writing them and are part of the specification: a candidate whose entry issued
in the previous cycle is dropped and the second candidate stands in (without
it the pool model issues a freed entry), and a candidate is never taken from
an entry that was free at the start of the cycle in which the candidates were
registered. Both are built into the soft scheduler (section 16.2), and
``soft_back_to_back`` is their test.

7 Error cases
=============

The error cases and their responses are listed below. The interrupt bits are
set only when the event occurs, and irq_o follows IRQ_STATUS and IRQ_ENABLE
(section 8.3).

.. list-table:: Error cases
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Response
     - Log, counter and interrupt
   * - Line rejected by the address map (section 5.4)
     - DECERR on the line, no DRAM access
     - DECERR log, IRQ_STATUS.DECERR
   * - Correctable ECC error in a read (section 9.4)
     - Data corrected, OKAY
     - CE log, CE_COUNT, IRQ_STATUS.ECC_CE if CE_IRQ_EN
   * - Uncorrectable ECC error in a read
     - SLVERR with zero data on every beat of the line
     - UE log, UE_COUNT, IRQ_STATUS.ECC_UE if UE_IRQ_EN
   * - Uncorrectable ECC error in an RMW read
     - Write withdrawn, the line counts as SLVERR for BRESP and keeps its
       old value
     - As above
   * - Correctable ECC error in a scrub read (section 15)
     - Line rewritten with the corrected data
     - CE log, CE_COUNT, IRQ_STATUS.ECC_CE if CE_IRQ_EN
   * - Uncorrectable ECC error in a scrub read
     - Line left as it is in the DRAM
     - UE log, UE_COUNT, IRQ_STATUS.ECC_UE if UE_IRQ_EN
   * - Loss of read synchronisation (section 9.6)
     - SLVERR with zero data on every lost read line. The RMW writes of lost
       RMW reads are withdrawn with SLVERR, and lost scrub reads are not
       rewritten and are read again (section 15.5).
     - RD_SYNC_COUNT, IRQ_STATUS.RD_SYNC, once per loss
   * - APB access to an unmapped address
     - PSLVERR, PRDATA zero, no effect
     - None
   * - APB write to a read-only register or field
     - Ignored, no error
     - None
   * - APB write to a configuration register during a commit
     - PSLVERR, no effect
     - None
   * - APB access while the core domain is in reset
     - PSLVERR (section 2.1)
     - None
   * - Commit with a failing check
     - Configuration unchanged, code in STATUS.CODE
     - IRQ_STATUS.COMMIT
   * - AXI access that breaks the AXI rules of section 4.1
     - Not specified
     - None

7.1 ECC events
--------------

Every line read with ECC enabled, by a normal, RMW or scrub read, gives at
most one ECC event. The event is uncorrectable when any of the eight beats is
uncorrectable, and correctable when no beat is uncorrectable and at least one
beat was corrected, including a beat with a single check-bit error. The CE
and UE counters count these events, so a line counts once whatever the number
of failing beats. A lost read gives no event.

The log of an uncorrectable event holds the lowest uncorrectable beat of the
line and its syndrome, and the log of a correctable event holds the lowest
corrected beat and its syndrome. Both hold the rank, bank group, bank, row and
line column of the line.

8 Registers
===========

Firmware configures the controller through shadow registers and makes them
active with a commit, which first quiesces the controller. Status, logs,
counters and the largest observed latency of each hard port and request type
are read-only. The largest latency registers use the latency of section 12.1
and count a partial write under its write type. The register file is
described below.

.. include:: registers.rst

9 DFI
=====

The DFI block places up to two commands in each controller cycle, one CAS and
one other command, each on its own phase. DFI times below are counted in DRAM
clocks (nCK). The DRAM clock of phase q in DFI cycle D is 4D + q, where DFI
cycle D is the controller cycle in which dfi_o drives that phase, or in which
dfi_i brings it to the controller.

9.1 Commands
------------

A command decided in cycle t on phase p is driven in cmd[p] of dfi_o in
cycle t + CmdDelay (3). Commands use the DDR4 encoding in the table below.
A16, A15 and A14 carry RAS_n, CAS_n and WE_n for every command but ACT.
ras_n, cas_n and we_n always repeat A16 to A14, so for an ACT they carry row
bits 16 to 14. Address, bank group and bank bits that the table does not name
are 0.

.. list-table:: Command encoding
   :header-rows: 1
   :widths: 18 8 16 34 24

   * - Command
     - act_n
     - A16 A15 A14
     - Address
     - bg and bank
   * - ACT
     - 0
     - Row bits 16:14
     - Row
     - Target bank
   * - PRE
     - 1
     - 0 1 0
     - A10 = 0
     - Target bank
   * - PREA
     - 1
     - 0 1 0
     - A10 = 1
     - 0
   * - RD
     - 1
     - 1 0 1
     - A12 = 1 (BL8), A10 = 0, A9:A0 = {line col, 000}
     - Target bank
   * - WR
     - 1
     - 1 0 0
     - As RD
     - Target bank
   * - REF, SRE
     - 1
     - 0 0 1
     - None
     - 0
   * - ZQCS, ZQCL
     - 1
     - 1 1 0
     - A10 = 0 for ZQCS, 1 for ZQCL
     - 0
   * - MRS
     - 1
     - 0 0 0
     - A13:A0 = mode register value
     - Mode register
   * - No command, PDE, PDX, SRX
     - 1
     - 1 1 1
     - None
     - 0

cs_n is low only for the target rank, and only on the phase of its command.
A phase without a command, and the phase of a PDE, PDX or SRX, has cs_n high
on every rank. The cke bit of each rank keeps its value from phase to phase
and is low after a core reset. A PDE or SRE (a REF with cke low) drives it
low from the phase of the command on, and a PDX or SRX drives it high from
the phase of the command on. cke changes only with these commands, which come
from skip-init, the init player, power management and the update slot
(section 14). reset_n is driven high by skip-init and follows the Reset
entries of the init player (sections 8.5 and 8.9).

9.2 ODT
-------

For a write to rank t, every rank whose bit is set in ODT_WR_MAP entry t
drives odt high for 6 DRAM clocks from the write command's clock. For a read
of rank t, every rank set in ODT_RD_MAP entry t drives odt high for 6 DRAM
clocks starting CL - CWL clocks after the read command's clock. Overlapping
windows merge. The read offset CL - CWL is supported up to 15 (section 10.2).

9.3 Write data
--------------

For a write command on DRAM clock n, wrdata_en is high on clocks
n + tphy_wrlat to n + tphy_wrlat + 3, and wrdata carries the line on clocks
n + tphy_wrlat + tphy_wrdata to n + tphy_wrlat + tphy_wrdata + 3. The k-th of
these clocks carries beats 2k in bits 71:0 and 2k + 1 in bits 143:72. Each
beat holds data bits 63:0 and ECC bits 71:64. Beat 0 holds line bytes 0 to 7.

9.4 ECC code
------------

Each beat is protected by the (72,64) SECDED code of M. Y. Hsiao (A Class of
Optimal Minimum Odd-weight-column SEC-DED Codes, IBM Journal of Research and
Development, 1970). Data bit j of a beat has the 8-bit column h(j), and ECC
bit 64 + i is the even parity of the data bits j whose column has bit i set.
The columns are the 56 bytes of weight 3 in ascending order, followed by the
eight rotations of 0x1F, so each ECC bit covers 26 data bits. They are listed
below in hexadecimal.

.. list-table:: Columns h(j) of data bits j
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10

   * - Data bits
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0 to 7
     - 07
     - 0B
     - 0D
     - 0E
     - 13
     - 15
     - 16
     - 19
   * - 8 to 15
     - 1A
     - 1C
     - 23
     - 25
     - 26
     - 29
     - 2A
     - 2C
   * - 16 to 23
     - 31
     - 32
     - 34
     - 38
     - 43
     - 45
     - 46
     - 49
   * - 24 to 31
     - 4A
     - 4C
     - 51
     - 52
     - 54
     - 58
     - 61
     - 62
   * - 32 to 39
     - 64
     - 68
     - 70
     - 83
     - 85
     - 86
     - 89
     - 8A
   * - 40 to 47
     - 8C
     - 91
     - 92
     - 94
     - 98
     - A1
     - A2
     - A4
   * - 48 to 55
     - A8
     - B0
     - C1
     - C2
     - C4
     - C8
     - D0
     - E0
   * - 56 to 63
     - 1F
     - 3E
     - 7C
     - F8
     - F1
     - E3
     - C7
     - 8F

On a read the syndrome of a beat is its ECC bits XOR the ECC bits computed
from its data bits. A zero syndrome means no error. A syndrome equal to h(j)
flips data bit j back, and a syndrome with one bit set marks an error in that
ECC bit and leaves the data as read. Both count as corrected. Every other
syndrome is uncorrectable, and the beat is passed on as read. A line with an
uncorrectable beat completes with SLVERR (section 4.4), and ECC events are
reported as section 7.1 gives.

9.5 Read data
-------------

For a read command on DRAM clock n, rddata_en is high on the clocks e0 to
e0 + 3, with e0 = n + trddata_en. The deadline of the read is clock
e0 + 3 + tphy_rdlat. The PHY returns each read as four valid phases of
rddata_valid on consecutive clocks, with beats in the same order and bit
positions as write data, and returns reads in command order.

Read data carries no tag, so the controller checks the clock of every valid
phase. It learns the read latency L of the PHY from one read, the learning
read, and then expects every read exactly L clocks after its rddata_en. The
check runs in the states below. In cycle c it looks at the valid phases of
DFI cycle c - 1. No read CAS is decided in a cycle whose state holds reads.

.. list-table:: Read synchronisation states
   :header-rows: 1
   :widths: 13 33 32 22

   * - State
     - Entered in cycle
     - Valid phases
     - Reads
   * - Idle
     - Core reset, or end of a recovery
     - None allowed
     - Allowed. The first one decided is the learning read.
   * - Learning
     - t + 1, with t the decision cycle of the learning read
     - Those of the learning read, by the rules below
     - Held
   * - Confirm
     - D + 2, with D the DFI cycle of the learning read's fourth phase
     - None allowed
     - Held
   * - Locked
     - D + 3
     - Exactly the phases expected at latency L
     - Allowed
   * - Recovery
     - X + 2 after a loss in DFI cycle X (section 9.6)
     - Any, discarded
     - Held

The valid phases of the learning read, with first rddata_en clock e0, must
meet the rules below.

- No valid phase comes before clock e0.
- Its four valid phases are on consecutive clocks, from e0 + L to e0 + L + 3,
  and the last is no later than its deadline, so L is at most tphy_rdlat.
- No other valid phase follows in DFI cycle D, the cycle of the fourth phase.

L becomes the learned latency, and the learning read's line goes to the data
path in cycle D + 3. A read decided in state Locked must have its valid phases
exactly on the clocks e0 + L to e0 + L + 3 of its own e0. In every DFI cycle
checked in state Locked, the valid phases must be exactly those expected of
all reads, and rddata_valid must be low on every other phase. The line of such
a read goes to the data path in cycle D + 2, with D the DFI cycle of its
fourth phase. A valid phase where none is allowed, a missing phase and a
phase on the wrong clock are each a loss of read synchronisation.

9.6 Loss of read synchronisation
--------------------------------

With X the DFI cycle in which the first rule of section 9.5 is broken, the
loss takes effect as follows:

- in cycle X + 2 the loss is counted in RD_SYNC_COUNT, IRQ_STATUS.RD_SYNC is
  set and the state becomes Recovery,
- every read decided in cycle X + 1 or earlier whose line has not gone to
  the data path by cycle X + 1 is lost, and no line of it goes there later,
- lost reads complete in CAS order with SLVERR and zero data, and the RMW
  write of a lost RMW read is withdrawn with SLVERR,
- valid phases that arrive in Recovery are discarded, and a rule broken in
  Recovery is not a further loss,
- writes continue throughout.

Recovery ends after N = max(1, ceil(tphy_rdlat / 4)) consecutive quiet cycles,
counted from cycle X + 2. A cycle c is quiet when DFI cycle c - 1 has no valid
phase and every read decided before cycle c has its deadline in a DFI cycle
before c. When cycles c to c + N - 1 are quiet, the state is Idle from cycle
c + N, and reads may be decided from that cycle. The next read learns the
latency again and queued reads follow it. A hard request held by a recovery
is not covered by the latency bound.

9.7 DFI timing values
---------------------

The DFI timing values are set in DFI0 in DRAM clocks. A commit whose write
latency values break the limits below is refused with TimingRel (code 4). The
read values need no limit beyond their field widths.

.. list-table:: Limits on DFI timing
   :header-rows: 1
   :widths: 36 64

   * - Limit
     - Reason
   * - tphy_wrlat + tphy_wrdata >= 8
     - The encoded line reaches the DFI block WrLineDelay (4) cycles after
       the CAS decision, one cycle after the write command is on the DFI.
       Its first beat can be driven from the next cycle, 8 clocks after a
       command on phase 0.
   * - tphy_wrlat + tphy_wrdata <= 37
     - The write line queue holds 8 lines, enough for a write command in
       every cycle on phase 3 up to this value.

10 DRAM timing
==============

10.1 Timing set
---------------

The timing set holds one value per register TIMINGk, all in nCK. The
controller tracks each constraint below for each bank, bank group and rank,
and for the data bus, and issues no command that breaks one.

.. list-table:: Timing set
   :header-rows: 1
   :widths: 7 11 82

   * - k
     - Name
     - Constraint
   * - 0
     - CL
     - Read command to read data on the DRAM bus
   * - 1
     - CWL
     - Write command to write data on the DRAM bus
   * - 2
     - tRCD
     - ACT to RD or WR of the same bank
   * - 3
     - tRP
     - PRE or PREA to ACT or REF of the bank
   * - 4
     - tRAS
     - ACT to PRE of the same bank
   * - 5
     - tRC
     - ACT to ACT of the same bank
   * - 6
     - tRTP
     - RD to PRE of the same bank
   * - 7
     - tWR
     - End of write data to PRE of the same bank
   * - 8
     - tCCD_S
     - CAS to CAS of the rank, other bank group
   * - 9
     - tCCD_L
     - CAS to CAS of the rank, same bank group
   * - 10
     - tRRD_S
     - ACT to ACT of the rank, other bank group
   * - 11
     - tRRD_L
     - ACT to ACT of the rank, same bank group
   * - 12
     - tFAW
     - Window holding at most four ACTs of the rank
   * - 13
     - tWTR_S
     - End of write data to RD of the rank, other bank group
   * - 14
     - tWTR_L
     - End of write data to RD of the rank, same bank group
   * - 15
     - tRTW
     - RD to WR of the rank
   * - 16
     - tRTR
     - Idle clocks on the data bus between bursts of two ranks
   * - 17
     - tRFC
     - REF to any command other than DES of the rank
   * - 18
     - tREFI
     - Average refresh interval
   * - 19
     - tXP
     - Power-down exit to any command
   * - 20
     - tCKE
     - Smallest time with cke at one level
   * - 21
     - tCKESR
     - Smallest time in self-refresh
   * - 22
     - tRDPDEN
     - RD to power-down entry
   * - 23
     - tWRPDEN
     - WR to power-down entry
   * - 24
     - tXS
     - Self-refresh exit to any command other than a read
   * - 25
     - tXSDLL
     - Self-refresh exit to RD, including RMW and scrub reads
   * - 26
     - tMOD
     - MRS to any other command
   * - 27
     - tMRD
     - MRS to MRS
   * - 28
     - tZQCS
     - ZQCS to any command of the rank

Besides these, data bursts keep CAS order on the bus. A CAS is issued only if
its burst starts no earlier than the end of the last burst, plus tRTR when the
two bursts belong to different ranks.

10.2 Relations
--------------

The scheduler and the latency bound rely on the relations below, and random
timing sets are drawn inside them. A commit refuses a timing set with CL
greater than CWL + tRTR with TimingRel (code 4). The commit does not check the
other relations, so firmware must keep to them.

.. list-table:: Timing relations
   :header-rows: 1
   :widths: 40 60

   * - Relation
     - Reason
   * - CWL <= CL <= CWL + tRTR
     - A read of one rank can follow a write of another rank one cycle later,
       so one CAS per cycle keeps the bus busy
   * - CL - CWL <= 15
     - Largest read ODT offset (section 9.2)
   * - tCCD_S = 4, tCCD_S <= tCCD_L
     - A line fills the data bus for one cycle
   * - tRRD_S <= tRRD_L <= 2 tRRD_S
     - ACT term of the bound (section 12.3)
   * - 4 tRRD_S <= tFAW <= tRCD + tRP + 9
     - A requestor's own tFAW spacing ends before its ACT is due
       (section 12.3)
   * - tWTR_S <= tWTR_L
     - Write-to-read spacing
   * - tRFC <= tXS <= tXSDLL, tCKE <= tCKESR
     - Order of the exit times
   * - Every value but tRFC, tREFI, tXS and tXSDLL, and CL + 4,
       CWL + 4 + tWR and CWL + 4 + tWTR_L, at most 128
     - The timing tracker loads each of them into a 7-bit counter
   * - tRTR + CL - CWL <= 28
     - The data bus wait after a burst saturates at 31 phases
   * - tRCD <= tRAS <= tRC
     - tRCD and tRAS are counted on the tRC counter of the bank
   * - tCCD_L <= CWL + 4 + tWTR_L
     - A RD after a WR of the same bank group waits for the write-to-read
       spacing only
   * - tCKE <= tXP
     - An SRE that follows a PDX waits for tXP only

11 Command scheduling
=====================

The back end follows the rank-switching, open-row arbitration of the
reference document (A Rank-Switching, Open-Row DRAM Controller for
Time-Predictable Systems, section on arbitration rules), carried over to DDR4
bank groups and the 1:4 DFI. This section gives the rules as they can be seen
at the DFI.

11.1 Hard requests
------------------

A requestor is a hard port. Requestor p accepts one line at a time, which
becomes its request in the cycle it is accepted, marked by a pulse on
trace_hard_start_o[p]. The front end compares the line's row with the open
row of its bank, which is private to the port, and queues the commands of the
open-row policy:

- row open: CAS,
- bank precharged: ACT, CAS,
- another row open: PRE, ACT, CAS.

Rows stay open after a request. A partial write queues an RMW read of the
line, then the write of the merged line to the same row. The write is offered
only once the data path has stored the old line (section 11.8), and it is
dropped when that read is uncorrectable or lost (section 7).

The next line of a port can be accepted from the cycle after the decision of
the current request's last CAS, while that CAS's data is still to come. The
requestor then has no command of the old request left, so each requestor has
at most one request with commands at the back end. The new request's commands
are held by the old request's constraints on the requestor (section 11.2),
which keep its data after the old data on the bus. The old request keeps its
own end E of section 12.1, and its latency is reported in the cycle after
that decision. A request whose RMW write is withdrawn ends when the
withdrawal is known and is not measured, and the next line may be accepted
from the following cycle.

The front end learns of each decision from the issue register, which holds
the commands decided in the previous cycle. It treats the commands held there
as already done, both for the heads it offers and for the row compare of a
line accepted in that cycle. A requestor therefore offers the head that
follows a decided command in the cycle after the decision, and never offers a
command that the issue register holds. The table below gives the effect of
each command.

.. list-table:: Commands of the issue register at the hard front end
   :header-rows: 1
   :widths: 34 66

   * - Command in the issue register
     - Effect in the cycle it is held
   * - CAS of requestor p
     - p offers no head. After the last CAS of the request p can accept a
       line in the same cycle, and after an RMW read it waits for the old
       line.
   * - PRE or ACT of requestor p
     - p offers its next command, an ACT after a PRE and the CAS after an
       ACT.
   * - PREA of rank r
     - Every head of rank r is an ACT.
   * - PRE or ACT of the scrubber in p's bank
     - p takes the new bank state, and its head follows from the next cycle
       (section 11.3).

A PREA closes all rows of its rank, and the next request to a closed bank
issues an ACT first. A line accepted in cycle S is compared with the rows
left open by every command decided up to cycle S - 1. When a PREA of its rank
is decided in cycle S itself, the line's commands are rebuilt in cycle S + 1,
once the PREA is in the issue register, and its head is an ACT from that
cycle on.

11.2 Decisions
--------------

Each cycle the arbiter decides at most one CAS and one PRE, ACT or
maintenance command, and places each on one of the four phases of the cycle,
never both on one phase. It has three levels, given in the next sections. A
requestor's head command is active once all constraints caused by earlier
commands of the same requestor are met and the pipeline of section 11.8
allows it. These are the bank constraints of its own banks (tRCD of its own
ACT for a CAS, tRP, tRAS, tRC, tRTP, tWR) and the spacing after its own
previous CAS and ACT given in the table below. Constraints caused by other
requestors (tRRD, tFAW, tCCD, tWTR, tRTW) and the data bus do not affect
activeness. For each active head the timing tracker knows the earliest DRAM
clock at which it is legal and, for a CAS, the earliest start of its data.
Every decided CAS carries the row it accesses in cas_issue_o.row, for hard,
soft and scrub CAS alike.

The spacing of a requestor's head after its own previous command is counted
in nCK from that command, as follows.

.. list-table:: Requestor spacing
   :header-rows: 1
   :widths: 22 22 56

   * - Head
     - Previous command
     - Spacing
   * - RD
     - RD
     - CL + 4
   * - RD
     - WR, same bank group
     - CWL + 4 + tWTR_L
   * - RD
     - WR, other bank group
     - CWL + 4 + tWTR_S
   * - WR
     - RD
     - max(CL + 4, tRTW)
   * - WR
     - WR
     - CWL + 4
   * - ACT
     - ACT, same bank group
     - max(tRRD_L, tFAW)
   * - ACT
     - ACT, other bank group
     - max(tRRD_S, tFAW)

The soft scheduler and the patrol scrubber offer two CAS and two PRE/ACT
candidates per rank in each cycle, and the arbiter decides from the pair
offered in the previous cycle. A candidate is dropped when it issued in the
previous cycle, when its bank took a PRE or ACT in either of the two previous
cycles, or when its rank took a maintenance command in either of them. The
sources learn of a decision a cycle after it is made, so a candidate built in
that cycle can still show the bank or rank state from before a PRE, ACT or
maintenance command. A CAS to another bank of the same rank is never dropped.
The second candidate then stands in for a dropped first one. The same drop
rules apply to the two entries at the head of a hard rank's CAS queue.

11.3 Level 3
------------

Each hard rank has two queues of its requestors:

- PRE/ACT queue. A requestor enters when its PRE or ACT becomes active and
  leaves when the command issues. Each cycle the first entry in queue order
  whose command is legal in this cycle is the rank's PRE/ACT candidate. An
  active PRE is always legal. An ACT can be held by tRRD and tFAW of other
  requestors' ACTs, and later entries then pass it.
- CAS queue. A requestor enters when its CAS becomes active and leaves when
  the CAS issues. The head is the rank's CAS candidate (plain FCFS).

Requestors that become active in the same cycle enter in port order. A soft
rank instead offers the CAS and PRE/ACT candidates chosen by the soft
scheduler (section 16.2).

While scrub_i of the arbiter is set for a rank, the rank takes its candidates
from the patrol scrubber (section 15.2) instead, whatever its role. The
maintenance hold of the refresh slot does not stop these candidates, and
every command issued from them carries source SrcScrub and the scrubber's
tag. Maintenance commands of the rank keep their place, and levels 2 and 1
treat the rank as any other. Hard requestors of the rank follow the
scrubber's PRE and ACT commands in their own banks, so their next command
matches the bank state after the scrub. A requestor's head reflects such a
command from the second cycle after its decision, which is always within the
hold of the refresh slot.

11.4 Level 2 CAS
----------------

Level 2 chooses one CAS among the ranks' candidates by round-robin with a
turn, reordered when the rank in turn cannot keep the data bus busy. A rank
has no CAS candidate at level 2 in the cycles below:

- its rank is held for maintenance, except for scrub candidates,
- the candidate is a read while reads are blocked (section 11.6),
- the candidate is held by a rank constraint that the CAS wait of section 12.3
  does not count. These are tRFC, tXP, tMOD, tZQCS, tXS for a write, tXSDLL
  for a read, and CKE low. The test is made for phase 3 of the cycle, and
  when the first candidate fails it the second is hidden as well, which keeps
  FCFS.

Such a rank is skipped when the rank in turn is found, and it keeps no turn.
For a rank q with a CAS candidate in cycle c, times are counted in DRAM clocks
of decision time, so cycle c covers clocks 4c to 4c + 3:

- L(q) is CL for a read and CWL for a write,
- own(q) is the earliest data start allowed by every constraint of rank q and
  of the candidate's own requestor, without the data bus,
- need(q) is the end of the last data burst, plus tRTR if that burst belongs
  to another rank,
- P is the end of the last data burst plus tRTR, the point at which a burst
  of any rank can follow it,
- q can follow when own(q) <= P and P - L(q) >= 4c, so a command in this or
  a later cycle can start its data at P,
- q can issue when max(own(q), need(q)) <= 4c + 3 + L(q), so its data can
  start with a command in this cycle.

The rank in turn T is the first rank with a candidate, starting from the turn
pointer. Each cycle exactly one of these cases applies, the first that fits:

1. T can follow. T's candidate issues if T can issue, and otherwise no CAS
   issues in this cycle.
2. Another rank can follow and can issue. The first such rank after T issues
   and the turn stays with T.
3. Another rank can follow in a later cycle. No CAS issues in this cycle.
4. T issues if it can, and otherwise the first rank after T that can issue,
   in which case the turn stays with T.

The turn pointer is rank 0 after reset. When T itself issues, it keeps the
turn for one more CAS if a second CAS of its rank is already offered in this
cycle, unless it already kept the turn once or the CAS just issued is a write
and the next one a read. Otherwise the turn pointer moves to the rank after
T. When another rank issues in place of T (cases 2 and 4), the pointer is set
to T. If that moves the pointer, T has not yet kept the turn. In a cycle with
no CAS the pointer stays where it is, even when T lies past it. A CAS issues
on the phase at which its data starts at max(own, need, 4c + L). Bursts are
therefore on the bus in CAS order, and bursts of two ranks are at least tRTR
clocks apart. Keeping the turn for a second CAS staggers the write-to-read
waits of the ranks, which otherwise line up under plain round-robin and idle
the bus.

11.5 Level 2 PRE/ACT
--------------------

A rank's PRE/ACT candidate is eligible in a cycle when it has a legal phase
that the cycle's CAS has not taken, and it is not to the bank of that CAS. A
maintenance command of a rank (refresh, update slot, power management, init
player, commit PREA, skip-init) takes the place of the rank's candidate. It is
eligible only when no command of its rank was decided in the previous cycle and
no CAS of its rank is decided in this cycle. The request comes from a register
and is withdrawn while its acknowledge is held in the issue register, so the
request that the arbiter still holds in the cycle after its acknowledge is
kept back by the first condition and is never acknowledged twice. Level 2 chooses the first eligible
rank from its pointer, and the pointer moves to the rank after the one served.

11.6 Level 1
------------

The CAS takes its phase first, and the PRE, ACT or maintenance command takes
its first legal phase that the CAS has not taken. While a rank is held for
maintenance none of its normal commands issue, and while the read latency is
learned or a loss of read synchronisation is recovered no read CAS issues.

11.7 Open-row policy per requestor
----------------------------------

A hard requestor keeps its rows open and precharges only on a row miss in
its own bank. Because the banks are private and each requestor has at most
one request in the back end, a requestor's row state depends only on its own
requests and on PREA.

11.8 Pipeline
-------------

The fixed delays below are part of the interface. The latency bound relies on
the upper limits, and the write latency limit on WrLineDelay.

.. list-table:: Fixed delays
   :header-rows: 1
   :widths: 26 10 64

   * - Delay
     - Cycles
     - From and to
   * - CmdDelay
     - 3
     - Decision to the command on the DFI
   * - Event gap
     - 2
     - Acceptance of a request, or the old line of its RMW read stored, to the
       first cycle its next command can be decided, at the latest
   * - Command gap
     - 3
     - Decision of a command to the first cycle the requestor's next command
       can be decided, at the latest
   * - WrLineDelay
     - 4
     - Write CAS decision to the encoded line at the DFI block
   * - Read line delay
     - 2 or 3
     - Cycle of the last data phase of a read on dfi_i to the line at the data
       path, 3 for the read that learns the latency (section 9.5)
   * - RmwStoreDelay
     - 2
     - Line of an RMW read at the data path to its old line stored
   * - Counter delay
     - 1
     - Decision of a CAS to its count in PERF_LINESp and PERF_BUSYr. A CAS
       decided in the cycle of a counter clear is therefore counted, and one
       decided in the cycle before it is not.

12 Latency bound
================

12.1 Definition
---------------

A hard request starts in the cycle S in which trace_hard_start_o pulses for
its port. It ends in the cycle E in which its last data beat is on the DRAM
bus, counted at the DFI command interface. With t the decision cycle of the
request's last CAS, p its phase and L = CL for a read or CWL for a write:

::

   E       = t + CmdDelay + floor((p + L + 3) / 4)
   latency = E - S

The CAS is on the DFI in cycle t + CmdDelay, so a testbench takes t + CmdDelay
and p from the DFI command stream. The last CAS of a partial write is its RMW
write. A partial write whose RMW write is withdrawn has no latency. The hard
front end computes the same value for the MAX_LAT registers.

The request type is open or close by the state of the target bank when the
request starts, after all commands decided before cycle S. At the DFI this
is the bank state after the commands of cycles up to S + CmdDelay - 1. The
request is a read, a write, or a partial write. A partial write is bounded as
an RMW read of its open or close type followed by a write.

12.2 Assumptions
----------------

The bound of a request of rank r depends on these inputs:

- R, the number of ranks that can issue commands, which is four when REF_EN
  or any PD_EN bit is set, and otherwise the number of ranks with at least
  one enabled port,
- M, the number of enabled hard ports of rank r (at most four, because a
  hard port needs a bank in each bank group),
- the timing set, inside the relations of section 10.2,
- trddata_en and tphy_rdlat,
- the delays of section 11.8, with K = CmdDelay = 3, V = event gap = 2 and
  G = command gap = 3.

The bound is the reference document's per-type analysis (its sections on
arbitration rules and worst-case analysis) carried over to the rules of
section 11. It adds the DDR4 bank-group constraints, 1:4 phase placement, the
fixed pipeline, the read latency learning, the level 2 CAS rule as built,
in which a rank that cannot follow keeps its turn, and the acceptance of a
port's next line right after its last CAS decision (section 11.1). It holds for any traffic
of the other ports and ranks, and does not hold while a loss of read
synchronisation is recovered. The bound holds for a request that starts once
STATUS.INIT_DONE is set and tXSDLL has passed after every SRX of the init
player's training handoff or of a commit that made a rank in self-refresh
hard. The SRX of the handoff comes right before STATUS.INIT_DONE is set, and
reads wait for tXSDLL after it.

12.3 Terms
----------

All terms are in nCK of decision time unless marked. They are listed in the
table below, and the reasoning behind them follows.

.. list-table:: Bound terms
   :header-rows: 1
   :widths: 13 49 38

   * - Term
     - Value
     - Meaning
   * - d
     - CL - CWL
     - Read and write latency difference
   * - G_rd
     - max(tCCD_L, 4 + tWTR_L + CL)
     - Longest wait of a read for its rank's earlier bursts
   * - G_wr
     - max(tCCD_L, tRTW - d)
     - Longest wait of a write for its rank's earlier bursts
   * - G_2
     - max(tCCD_L, tRTW - d, tWTR_L - tWTR_S)
     - Longest wait of a kept second CAS after the first
   * - Q_rd
     - G_rd + tRTR - 1
     - Turn of a rank ending with a read
   * - Q_wr
     - G_wr + d + tRTR - 1
     - Turn of a rank ending with a write
   * - T_turn
     - max(Q_rd, Q_wr) + G_2 + d + tRTR + 7
     - Longest turn of another rank, with a kept second CAS
   * - T_own
     - max(Q_rd, Q_wr) + 4
     - Turn of the request's rank serving another requestor
   * - C_x
     - M (R - 1) T_turn + (M - 1) T_own + Q_x
     - CAS wait, x = rd or wr
   * - W_pa
     - 4 R + 1
     - Level 2 PRE/ACT wait of one command of the rank
   * - W_pre
     - M W_pa
     - Wait of an active PRE
   * - W_act
     - M (tRRD_L + tRRD_S - 1 + W_pa)
     - Wait of an active ACT
   * - O_rd
     - max(CL + 4, CWL + 4 + tWTR_L)
     - Spacing of a read after the previous request's last CAS
   * - O_wr
     - max(CL + 4, tRTW, CWL + 4)
     - Spacing of a write after the previous request's last CAS
   * - P_rec
     - max(CWL + 4 + tWR, tRTP, tRAS - tRCD)
     - Bank recovery after the previous request's last CAS
   * - P_act
     - max(tRP, tRC - tRAS)
     - PRE to ACT of the bank
   * - T_rmw
     - K + floor((6 + trddata_en + tphy_rdlat) / 4) + 3 + RmwStoreDelay + V
     - RMW read decision to RMW write offered, cycles
   * - T_learn
     - K + floor((6 + trddata_en + tphy_rdlat) / 4) + 2
     - Longest time reads are held while the latency is learned, cycles

The CAS wait counts the data bus from a rank's turn. A rank's candidate is
held by its own earlier bursts for at most G_rd or G_wr after its last burst.
While the rank in turn cannot follow, another rank is served only with a
burst that starts no later than the follow point, or that can start in the
same cycle while the rank in turn is held by its own constraints. Either
burst ends at most 3 clocks after the held rank's own earliest data start, or
d + 3 clocks for a held write. A turn therefore ends at most Q_rd or Q_wr
after the bus end at its start, and a kept second CAS adds
G_2 + d + tRTR + 7 more. Up to R - 1 other turns come before each service of
the request's rank, and FCFS puts at most M - 1 requests of the same rank
ahead of it, so the request is served by the M-th service of its rank. The
chain starts from the bus end when the CAS is offered, which is at most
CL + 3 clocks after the start of that cycle.

The PRE/ACT waits count level 2 services. A candidate that is legal from
phase 3 of a cycle can lose that cycle to the CAS, and from the next cycle it
is eligible in every cycle, so it is served within R cycles, on phase 0 or 1,
which gives W_pa. An active PRE is always legal, so it waits only for the at
most M - 1 entries ahead of it. An active ACT is held at most M times by tRRD
windows, each at most tRRD_L + tRRD_S - 1 long because tRRD_L <= 2 tRRD_S
allows one passing ACT per window, and waits at most M times for level 2.
A requestor's own ACTs are at least tFAW apart, because that spacing is part
of activeness (section 11.2). Any tFAW window therefore holds at most one ACT
of each requestor, and with at most four requestors no fourth ACT can block
the ACT of the request. The spacing adds nothing to the bound. The previous
ACT came at least tRCD before the previous request's last CAS, which was
decided on clock 4 S - 1 at the latest, so the new ACT meets it by clock
4 S - 1 + tFAW - tRCD. With tFAW <= tRCD + tRP + 9 this is before the
earliest ACT of the close type, which follows max(4 V, A_pre) + W_pre +
max(P_act, 4 G). After an update slot, T_a2d of section 12.5 counts tFAW in
full, and after a refresh slot T_r2d counts what of it reaches past the slot.

The previous request of the same requestor decided its last CAS in cycle
S - 1 at the latest, so on clock 4 S - 1 or earlier. Its data may still be
ahead when the new request starts. The requestor's own constraints hold the
new CAS for O_rd or O_wr after that CAS, which keeps the new burst behind the
old one and covers the write-to-read time of the requestor's own write. A
PRE of the new request to the same bank waits P_rec after it for write
recovery, the read to precharge time and the tRAS of the ACT, which came at
least tRCD before that CAS. T_learn covers one read latency
learning (section 9.5), which holds every read, and through FCFS the writes
queued behind a read, once after each reset.

12.4 Bound per type
-------------------

The CAS of a request is offered at most A clocks after the start of cycle S,
and its data starts at most X clocks after the start of cycle S, both in
clocks of decision time. A CAS decided in cycle t on phase p starts its data
at clock 4t + p + L, so the E of section 12.1 is at most
S + K + floor((X + 3) / 4), which gives the bounds below. A command that
becomes legal d clocks after clock 4 S - 1 is active from a cycle that starts
at most 4 floor((d - 1) / 4) clocks after the start of cycle S, which gives
A_own and A_pre.

::

   A_own_x = 4 floor((O_x - 1) / 4)
   A_pre   = 4 floor((P_rec - 1) / 4)

   open:    A_x = max(4 V, A_own_x)
   close:   A_x = max(max(4 V, A_pre) + W_pre + max(P_act, 4 G)
                      + W_act + max(tRCD, 4 G), A_own_x)

   X_rd    = A_rd + CL + 3 + C_rd
   X_wr    = A_wr + CL + 3 + C_wr
   bound   = floor((X_x + 3) / 4) + K + T_learn          cycles

A partial write adds its write to the bound of its RMW read:

::

   t_rd    = floor((X_rd - CL) / 4)                      cycles
   X_pw    = 4 (t_rd + T_rmw) + CL + 3 + C_wr
   bound   = floor((X_pw + 3) / 4) + K + T_learn         cycles

Here X_rd uses the A_rd of the open or close type, and t_rd bounds the
decision cycle of the RMW read. The write is offered T_rmw cycles after that
read, once its data is stored, which is later than its own spacing O_wr after
the read. The bound in nanoseconds is the bound in cycles times 2.5.

12.5 Maintenance terms
----------------------

Refresh, the update slot and power-down add the terms below to the bound of
section 12.4. Each term is in cycles and is added when its condition holds.
They use T_a2d and T_r2d, the complete ACT to data worst case of a request
whose row has been closed, with all ACT, CAS and level 2 interference, after
an update slot and after a refresh slot:

::

   T_a2d = ceil((max(tRP, 4 G) + W_act + tFAW + max(tRCD, 4 G)
                 + CL + 3 + C_rd + 3) / 4)
   T_r2d = ceil((W_act + max(max(tRP, tRC, tFAW) - 4 T_slot(r), 0)
                 + max(tRCD, 4 G) + CL + 3 + C_rd + 3) / 4)

.. list-table:: Maintenance terms
   :header-rows: 1
   :widths: 20 48 32

   * - Term
     - Value in cycles
     - Added when
   * - T_ref, refresh
     - T_slot(r) + T_r2d
     - REF_EN is set, for a request of hard rank r
   * - T_upd, update slot
     - U + T_a2d + X_sr
     - U is not zero
   * - T_pd, power-down exit
     - ceil((max(tCKE, 9) + max(tXP, 11) + W_pa + 3) / 4), plus
       max(LP_WAKEUP_CYCLES + 2, 4) when LP_EN is set
     - PD_EN is set for rank r

T_slot(r) is the refresh slot length of section 14.2 and U = min(UPD_SLOT, W)
the longest update slot of section 14.3. X_sr = ceil((tXSDLL - tXS) / 4) when
a PHY master request may put the ranks into self-refresh, which only the full
build allows, and 0 otherwise.

A refresh slot holds rank r for exactly T_slot(r) cycles, and its PREA closes
every row of the rank. The wait of a request before the slot is covered by its
bound of section 12.4. After the slot the request may have to open its row
again and wait for its CAS as if it had just arrived, which T_r2d covers. Its
ACT is legal and active from the first cycle after the slot, for the reasons
below.

- Every command of the slot and its constraints end inside it. N_slot holds
  tRP after the PREA, tRFC after the REF and tZQCS after the ZQCS, and the
  scrub lines end with their PRE before the REF.
- The requestor's own PRE and ACT, and the ACT before its previous request,
  were decided before the slot, at least 4 T_slot(r) + 1 nCK before its end.
  Their tRP, tRC and requestor spacing of tFAW are therefore over, unless
  they are longer than the slot, which the second term of T_r2d covers.
- The PREA comes before tRP and tRFC of the slot, so it is decided more than
  the command gap G before the slot ends, and the requestor's head offers
  the ACT from the first cycle after the slot. After an update slot the PREA
  can come in the last cycle, which T_a2d covers with max(tRP, 4 G).
- The last maintenance command of the slot, its REF or ZQCS, is followed by
  max(tRFC, 12) or tZQCS inside the slot, which is at least three cycles.
  The two cycles in which the arbiter drops the rank's candidates after it
  (section 11.2) therefore end inside the slot.

T_r2d is therefore T_a2d without its first term and with tFAW replaced by
the part of the requestor's own constraints that reaches past the slot. That
part is 0 at every DDR4 speed, because N_slot holds tRFC, which is longer
than tRC and tFAW. The ACT then waits W_act for the ACTs of the rank's other
requestors after the slot, as in section 12.3. The term needs T_slot(r) to
be at most W (section 14.9). For a partial write the slot can fall before the
RMW read or before the write, and T_r2d of a read covers both. The refresh
slots of other ranks hold only those ranks, and their commands take part in
level 2 like any other, which W_pa already counts.

The update slot holds every rank for at most U cycles. When it serves a PHY
master request it closes every row, and its last PREA can be decided in the
last cycle of the slot, so T_a2d starts with max(tRP, 4 G). The arbiter drops
the rank's candidates in the two cycles after that PREA, so the ACT is
decided three cycles after it at the earliest, which 4 G covers. After a
self-refresh PHY master, tXS ends inside the slot, but a read may wait up to
X_sr cycles more for tXSDLL. Because a write can wait behind such a read in
its rank's CAS queue, X_sr is added for every request type. A rank offers no
read at level 2 while its tXSDLL runs (section 11.4), so it takes no turn
from the other ranks in that time.

A request meets at most one power-down exit, because a rank with a request
pending does not enter power-down. The worst case is a request accepted in
cycle S just as its rank is about to enter, and the steps below follow it.

1. The power unit registers the request's work, so its request register
   drops the PDE from cycle S + 2 on. The arbiter decides from the register's
   content of the cycle before, so the PDE is decided in cycle S + 2 at the
   latest, on clock 4 S + 11 at the latest.
2. The PDE is acknowledged in cycle S + 3, the PDX request reaches the
   arbiter in cycle S + 4, and the PDX is decided in cycle S + 5 at the
   earliest (section 14). That cycle begins 9 clocks after phase 3 of cycle
   S + 2, so the PDX becomes legal max(tCKE, 9) nCK after the PDE.
3. The PDX waits at most W_pa for level 2 and is decided in a cycle x, on
   phase 0 or 1 when it has waited.
4. The arbiter drops the rank's candidates in cycles x + 1 and x + 2
   (section 11.2), so the request's first command is decided in cycle
   x + 3 at the earliest, 11 clocks after phase 1 of cycle x, and once tXP
   has passed.

The first command is therefore decided by clock
4 S + 11 + max(tCKE, 9) + W_pa + max(tXP, 11), which is
3 + max(tCKE, 9) + W_pa + max(tXP, 11) clocks after the first decision of
section 12.4 in cycle S + V, and this gives T_pd. When every rank is in low
power, the DFI low-power request falls on the DFI in cycle S + 3 at the
latest, the PHY drops its acknowledge within LP_WAKEUP_CYCLES (section 14.6),
and the controller waits at least four cycles after the request falls before
it shows the PDX to the arbiter. This adds max(LP_WAKEUP_CYCLES + 2, 4).

The frame of section 14.1 is 8 W cycles long and holds one update slot and
one refresh slot of each hard rank, in different windows. A request that met
two slots of one kind would still be waiting 8 W - max(U, T_slot(r)) + 1
cycles after its start. The terms therefore hold when the complete bound,
the bound of section 12.4 plus every term that applies, is at most
8 W - max(U, T_slot(r)). A request can then meet one refresh slot and one
update slot, in either order, and both terms are added. Firmware must keep
to this condition, which the values of section 12.6 meet with a wide margin.

Firmware writes the bound of hard rank r without T_pd into
HARD_BOUNDr.BOUND, and the latency it allows into BUDGET. A commit refuses
PD_EN for a hard rank whose BOUND + T_pd exceeds BUDGET (PdBudget, section
8.4).

12.6 Values for DDR4-3200 and map h3s1
--------------------------------------

With the timing set tim/ddr4_3200.svh, the map map/h3s1.svh (R = 4, M = 2 on
each hard rank) and trddata_en = 20, tphy_rdlat = 16, the terms take the
values below, in nCK unless marked.

.. list-table:: Term values
   :header-rows: 1
   :widths: 13 12 13 12 13 12 13 12

   * - Term
     - Value
     - Term
     - Value
     - Term
     - Value
     - Term
     - Value
   * - d
     - 2
     - Q_wr
     - 11
     - W_pa
     - 17
     - P_act
     - 22
   * - G_rd
     - 38
     - T_turn
     - 58
     - W_pre
     - 34
     - T_rmw
     - 20 cycles
   * - G_wr, G_2
     - 8, 8
     - T_own
     - 43
     - W_act
     - 56
     - T_learn
     - 15 cycles
   * - Q_rd
     - 39
     - C_rd, C_wr
     - 430, 402
     - P_rec
     - 48
     - O_rd, O_wr
     - 36, 26
   * - A_own_rd, A_own_wr
     - 32, 24
     - A_pre
     - 44
     - A_rd, A_wr open
     - 32, 24
     - A_rd, A_wr close
     - 178, 178

The bounds of section 12.4 for ports 0 to 5 follow from them and are given
below. Ports 6 and 7 are soft and have no bound.

.. list-table:: Bound without maintenance of each hard port of map h3s1
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Request type
     - Open read
     - Close read
     - Open write
     - Close write
     - Open partial write
     - Close partial write
   * - Bound in cycles
     - 140
     - 177
     - 131
     - 170
     - 261
     - 297
   * - Bound in ns
     - 350.0
     - 442.5
     - 327.5
     - 425.0
     - 652.5
     - 742.5

The largest term is the CAS wait. A rank whose candidate cannot follow keeps
its turn for up to 4 + tWTR_L + CL after its last write, and each of the
other three ranks can do so once per service of the request's rank.

With REF_EN set, UPD_SLOT = 256, LP_EN clear and the full build, the
maintenance terms take the values below, in cycles.

.. list-table:: Maintenance term values
   :header-rows: 1
   :widths: 40 30 30

   * - Term
     - ZQ_EN set
     - ZQ_EN clear
   * - T_slot(r) with PD_EN clear, set
     - 204, 220
     - 168, 184
   * - T_ref with PD_EN clear, set
     - 338, 354
     - 302, 318
   * - T_r2d
     - 134
     - 134
   * - T_a2d
     - 148
     - 148
   * - U, X_sr, T_upd
     - 256, 112, 516
     - 256, 112, 516
   * - T_pd
     - 10
     - 10

The complete bounds of ports 0 to 5 are then as follows, in cycles. The
largest, 1177 cycles, is far below 8 W - max(U, T_slot(r)) = 2864 with
W = 390. make bound prints them for the settings given as make variables
(REF_EN, ZQ_EN, UPD_SLOT, SCRUB_EN, SCRUB_COUNT, PD_EN, PD_IDLE, LP_EN,
LP_WAKEUP_CYCLES, PHYMSTR_SR and WINDOW), with the same functions that the
bound monitor of the testbench uses. PD_IDLE does not enter the bound.

.. list-table:: Complete bound of each hard port of map h3s1
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Request type
     - ZQ_EN set, PD_EN clear
     - ZQ_EN set, PD_EN set
     - ZQ_EN clear, PD_EN clear
     - ZQ_EN clear, PD_EN set
   * - Open read
     - 994
     - 1020
     - 958
     - 984
   * - Close read
     - 1031
     - 1057
     - 995
     - 1021
   * - Open write
     - 985
     - 1011
     - 949
     - 975
   * - Close write
     - 1024
     - 1050
     - 988
     - 1014
   * - Open partial write
     - 1115
     - 1141
     - 1079
     - 1105
   * - Close partial write
     - 1151
     - 1177
     - 1115
     - 1141

With SCRUB_EN set and SCRUB_COUNT 1, T_slot(r) grows by 159 cycles
(section 15.2) and every complete bound with it, to the values below.

.. list-table:: Complete bound with one scrub line per refresh slot
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Request type
     - ZQ_EN set, PD_EN clear
     - ZQ_EN set, PD_EN set
     - ZQ_EN clear, PD_EN clear
     - ZQ_EN clear, PD_EN set
   * - Open read
     - 1153
     - 1179
     - 1117
     - 1143
   * - Close read
     - 1190
     - 1216
     - 1154
     - 1180
   * - Open write
     - 1144
     - 1170
     - 1108
     - 1134
   * - Close write
     - 1183
     - 1209
     - 1147
     - 1173
   * - Open partial write
     - 1274
     - 1300
     - 1238
     - 1264
   * - Close partial write
     - 1310
     - 1336
     - 1274
     - 1300

With LP_EN set, T_pd grows by max(LP_WAKEUP_CYCLES + 2, 4) and T_slot(r) by
LP_WAKEUP_CYCLES for every rank with PD_EN set. When the PHY never asks for
self-refresh, and in BUILD=min, X_sr is 0 and every bound is 112 cycles
lower.

12.7 Worst-case alignment
-------------------------

The tests bound_open_rd, bound_close_rd, bound_open_wr, bound_close_wr,
bound_open_pw and bound_close_pw place the traffic as the derivation of
section 12.3 assumes, on map h4 with maintenance off (R = 4, M = 2). Each
request follows a line of its own port that sets its longest own spacing
(O_rd, O_wr or P_rec) and is waiting when that line's CAS is decided. The
other requestor of its rank posts the same pair up to three cycles earlier
and is ahead of it in FCFS order. Every other rank holds reads behind writes
in the same bank group while the request waits, in half of the trials behind
writes of the other requestor, which activeness does not count.

The maintenance terms have tests of their own. bound_refresh_scrub starts
requests in the cycles around the start of a refresh slot with a ZQCS and a
scrub line, while the other ranks hold such reads. bound_update_slot starts
them around the start of an update slot that serves a self-refresh PHY
master request held as long as the slot allows. bound_pd_exit starts them
from three cycles before to two cycles after the PDE decision, and while the
DFI low-power request is up. Each test prints its observed worst case over
the bound per term.

The terms below are not reached by these tests, for the reasons given.

.. list-table:: Terms not reached
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Reason
   * - T_learn
     - Reads are held while the latency is learned, once after a reset. The
       first trial of each test of the request types meets the hold and
       checks its CAS wait against the wait plus T_learn, but the hold is
       not measured apart from the CAS wait.
   * - C_rd, C_wr
     - The term charges each of the M (R - 1) turns of other ranks with the
       longest write-to-read wait and a kept second CAS. A rank's read waits
       G_rd at the start of its turn only when the rank's own write is the
       last burst on the bus, and while that rank cannot follow, another
       rank that can follow and issue fills the bus (case 2 of section
       11.4). The
       tests do not bring every turn to this state at once. Whether all
       turns can reach it together is not settled, and the term is kept.
   * - W_pre, W_act, the W_pa of T_pd
     - Each assumes that every other rank offers an eligible PRE, ACT or
       maintenance command in the same cycles, ahead in the level 2
       rotation. Ranks that hold reads for the CAS wait offer few such
       commands at those times.
   * - X_sr
     - The term assumes an SRX decided as late as tXS allows. The slot
       withdraws its grant X_upd cycles before its end, which leaves room
       for a level 2 wait of the SRX that the held ranks do not cause.

The slot holds of T_slot(r) and U and the own spacing A_own_x are reached
exactly.

13 Performance targets
======================

The targets below are measured by the top-level tests. Utilization is the
number of data bursts times 4 nCK over the nCK of the measurement window.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 30 30 40

   * - Target
     - Figure
     - Measurement
   * - 1 Hard latency
     - No hard request over its bound
     - Each hard request of each test is checked against its type's bound
       (section 12), with refresh, the update slot and power-down active,
       and with both soft ports saturating rank 3.
   * - 2 Backlogged ranks
     - Utilization at least 0.95 x 4 / (4 + tRTR), 0.633 with tRTR = 2
     - Four hard ranks of two ports, every port issuing open requests that
       alternate read and write with a new line always waiting. Measured over
       at least 2000 cycles after the first 200, with all ports starting on
       a write and with random start times.
   * - 3 Idle soft ports
     - CKE-low residency of the soft rank at least 85 percent, wide data
       registers loaded in at most 10 percent of idle cycles
     - Soft ports idle 90 percent of the time. Residency is the share of nCK
       with cke low on the soft rank. Register loads and idle cycles are
       counted as section 13.1 gives. The soft rank uses the settings of
       section 16.6.
   * - 4 Soft streams
     - At least 70 percent of rank-3 peak
     - Both soft ports streaming sequential bursts with 30 percent writes.
       Peak is one line per cycle. Map h3s1 (soft map COL_POS 0, BG_POS 7,
       BA_POS 9 and ROW_POS 11) with REF_EN set, hard ports idle and the
       settings of section 16.6. Each of ports 6 and 7 streams sequential
       INCR bursts of eight lines, with up to 16 bursts outstanding, the two
       streams starting two bank groups apart in rank 3. Each burst of each
       stream is a write with probability 0.3, drawn independently for every
       burst and stream. Utilization is the number of rank-3 bursts over
       3000 cycles after the first 300.

Targets 1 to 3 bind both builds. Target 4 binds the full build only, because
BUILD=min drops the soft reordering scheduler and serves the soft rank in
arrival order (section 16.4). The streams of target 4 reach 0.26 to 0.37 of
peak in BUILD=min (``make test TEST=target4_stream BUILD=min``, seeds 1 to 4).
The test fails its 70 percent check there, so no CI list holds it in
BUILD=min.

Under bursts the device timing bounds the residency of target 3. In
``target3_burst`` each soft port posts one 1 KiB INCR burst every 352
cycles, and the map of the test places the 16 lines of a burst in one bank.
Each burst starts at line column 0 of bank 0 in one of the four bank groups
and in one of two rows, and is a read or a write with equal probability.
Bank group, row and direction are drawn independently for each burst of
each port. From PDX to PDE a pair of bursts then needs at least 40 cycles
for two reads in two banks, 46 for two writes in two banks, 77 for a read
and a write, and 71 to 83 for two bursts in one bank, with tCCD_L, the bus
turnaround, tXP and tRDPDEN or tWRPDEN of tim/ddr4_3200.svh. With these
draws this is about 65 of the 352 cycles on average, which caps the
residency near 81.5 percent. The target is therefore missed under this
pattern in both builds.

``target3_burst_bg`` posts the same bursts on a soft map with BG_POS 0,
COL_POS 2, BA_POS 9 and ROW_POS 11, which firmware chooses for such bursts.
Consecutive lines then go to the four bank groups in turn, and a burst takes
four lines in one bank of each group. Its start is drawn as in
``target3_burst``, at line column 0 of bank group 0 in one of banks 0 to 3
and in one of two rows. At 85 percent residency a period of 352 cycles
(1408 nCK) may be awake for at most 211 nCK. The parts of the awake
time from PDX to PDE are given below for tim/ddr4_3200.svh.

.. list-table:: Awake time of a pair of 1 KiB bursts on the spread map
   :header-rows: 1
   :widths: 50 15 35

   * - Part
     - nCK
     - Applies
   * - tXP, PDX to the first command
     - 10
     - Always
   * - tRCD, ACT to the first CAS
     - 22
     - Rows of the bursts not open
   * - 31 x tCCD_S, first to last of the 32 CAS commands
     - 124
     - Always
   * - tRTW - tCCD_S, read burst followed by the write burst
     - 4
     - One read and one write burst
   * - tRDPDEN, last RD to PDE
     - 27
     - Last CAS a read
   * - tWRPDEN, last WR to PDE
     - 48
     - Last CAS a write

A pair of reads then needs 161 nCK with its rows open and 183 with them
closed, a pair of writes 182 and 204, and a read and a write 186 and 208.
The directions are drawn at random, so the mean is 179 nCK per period when
every burst finds its rows open and 201 nCK when none does. Refresh adds
about 24 nCK per period (44 nCK for a slot with REF, 720 nCK for a slot with
REF and ZQCS, one slot in four). The budget is therefore 203 to 225 nCK, a
residency of 85.6 to 84.0 percent, which leaves between 8 nCK and -14 nCK of
margin per period. The test measures 79.1 percent in the full build and
72.4 percent in BUILD=min (``make test TEST=target3_burst_bg SEED=1``), an
awake time of about 294 and 389 nCK per period, 69 to 186 nCK over the
budget. PDE follows the last CAS by exactly tRDPDEN or tWRPDEN, and the
soft order stretches the span from the first to the last CAS beyond the
124 to 128 nCK of the budget. The pool takes the two ports' lines in turn,
so two bursts that start in one bank group pair their CAS commands at
tCCD_L, the write drain holds a write burst behind a read burst of the
other port, and BUILD=min serves each rank in arrival order.

13.1 Data register loads
------------------------

Every wide data register loads only in a cycle in which its input carries
valid data, and holds its value otherwise. Each has a one-bit load signal,
high in exactly the cycles in which the register takes new data, which a
testbench may observe under the hierarchical names below, relative to the
vd_ddrc instance. Port registers exist once per port p, in
``g_port[p].u_axi_port``.

.. list-table:: Wide data registers and their load signals
   :header-rows: 1
   :widths: 30 44 26

   * - Register
     - Load signal
     - Width in bits
   * - W skid, two beats
     - ``g_port[p].u_axi_port.u_wr.u_wdata.skid_load``
     - 2 x 289
   * - Write line assembly
     - ``g_port[p].u_axi_port.u_wr.u_wdata.asm_load``
     - 512
   * - Write buffer output
     - ``g_port[p].u_axi_port.u_wr.u_wdata.fetch_load``
     - 512 + 64
   * - Read line held for the R channel
     - ``g_port[p].u_axi_port.u_rd.held_load``
     - 512
   * - R data
     - ``g_port[p].u_axi_port.u_rd.r_load``
     - 256
   * - Encoded write line
     - ``u_dp.u_wr.line_load``
     - 576
   * - Read line and syndromes
     - ``u_dp.u_rd.s1_load``
     - 512 + 64
   * - Corrected read line to the port
     - ``u_dp.u_rd.fill_load``
     - 512
   * - RMW entries, one entry per load
     - ``u_dp.u_rmw.store_load``
     - 16 x 512
   * - RMW line to the merge
     - ``u_dp.u_rmw.fetch_load``
     - 512
   * - Scrub line (full build only)
     - ``u_dp.g_scrub.u_scrub.line_load``
     - 512
   * - DFI write line queue, one entry per load
     - ``u_dfi.u_wr.line_load``
     - 8 x 576
   * - DFI write data
     - ``u_dfi.u_wr.data_load``
     - 4 x 144
   * - DFI read data input
     - ``u_dfi.u_rd.in_load``
     - 4 x 144
   * - DFI read line assembly
     - ``u_dfi.u_rd.asm_load``
     - 4 x 144
   * - DFI read line
     - ``u_dfi.u_rd.line_load``
     - 576

The port write and read buffers are RAMs and are not counted. A cycle c is
idle when no AXI handshake (AW, W, B, AR or R) completes on any port in
cycles c - 4 to c, and no CAS, normal or scrub, is decided in cycles
c - D_idle to c, with D_idle = D_upd + 8 and D_upd of section 14.3
(22 cycles at DDR4-3200). A load on an idle cycle is a cycle in which it is
idle and at least one load signal of the table is high. Target 3 counts
these cycles against the idle cycles.

14 Refresh, power and initialisation
====================================

Refresh, the update slot and power management issue their commands through
the maintenance requests of section 11.5. Requests of the init player,
skip-init and the commit go ahead of refresh requests, and a rank in
power-down takes a PDX before any of them. While a rank is held for one of
these units, none of its normal commands is decided. Refresh, the update slot
and power management run only once STATUS.INIT_DONE is set. A slot whose
window begins before STATUS.INIT_DONE is set does not run. The constants of
this section take the DDR4-3200 values of section 14.8.

The maintenance request of each rank reaches the arbiter from a register of
the power unit, and its acknowledge returns from the issue register a cycle
after the decision. Each unit shows its next request in the cycle of that
acknowledge, and the register masks the acknowledged one, so a request is
never offered twice. A command decided in cycle c is acknowledged in cycle
c + 1, the next request of its rank reaches the arbiter in cycle c + 2, and
the next maintenance command of the rank is decided in cycle c + 3 at the
earliest. Announced holds (hold_next) cover the two cycles before a hold, so
that no entry or commit request in the register is decided in the first
cycle of a hold.

14.1 Refresh frame
------------------

Refresh and the update slot follow a frame of eight windows of
W = floor(tREFI / 32) cycles each, so the frame of 8 W cycles is never longer
than tREFI. The windows are used as the table below gives.

.. list-table:: Windows of the frame
   :header-rows: 1
   :widths: 20 80

   * - Window
     - Use
   * - 0, 2, 4, 6
     - Window 2k holds the refresh slot of rank k. When rank k is soft, the
       slot goes to a soft rank that wants a refresh (section 14.2).
   * - 1
     - Update slot (section 14.3)
   * - 3, 5, 7
     - Refresh slot of a soft rank that wants a refresh

The frame runs whenever W is not zero in the active configuration. Window 7
begins in the cycle after the first cycle in which a commit makes W nonzero,
so window 0 begins W + 1 cycles after that cycle. A later commit that changes
W changes the length of the current and later windows without restarting
the frame. Every slot begins in the cycle after its window begins, lasts at
most W cycles and ends before the next slot begins. The frame and its slots
have no port of their own, and sections 14.2 and 14.3 give what is seen of
them at the DFI. Slot lengths follow the active configuration seven cycles
late. A commit therefore copies its configuration only while no slot is open
and no window begins within the next ten cycles, and a commit that changes a
nonzero W holds the next window start until seven cycles after the copy.
Every slot has the length of the configuration that is active when it
begins.

14.2 Refresh slots
------------------

With REF_EN set, a refresh slot runs the steps below on its rank, each
command as soon as the timing set allows:

1. PREA, which closes every row of the rank,
2. the scrub phase, in the full build when SCRUB_EN is set and SCRUB_COUNT
   is not zero, except in three of every four slots of a soft rank that
   begin while the rank is busy (section 15.4),
3. REF,
4. ZQCS, in every ZQ_INTERVAL-th slot of the rank when ZQ_EN is set.

ZQ_INTERVAL 0 acts as 1. The slots of each rank are counted from reset, or from
the commit that last set ZQ_EN after it was clear, so with ZQ_INTERVAL 4 the
fourth, eighth and every later fourth slot of the rank carry a ZQCS. A rank in
power-down takes a PDX first (section 14.4). A slot that meets a soft rank
in its own self-refresh completes its commands without a command on the DFI
(section 14.5). A rank whose STATUS.CKE_LOW bit is set takes no slot, and its
window stays empty.

The scrub phase hands the rank to the patrol scrubber, which reads and
rewrites up to SCRUB_COUNT lines (section 15.2) while the rank stays held for
normal traffic. The refresh unit and the scrubber exchange the three signals
per rank below.

.. list-table:: Scrub phase signals
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Driver
     - Behaviour
   * - scrub_start[r]
     - refresh unit
     - One-cycle pulse two cycles after the slot's PREA is decided
   * - scrub_busy[r]
     - scrubber
     - High from the cycle after scrub_start[r] until the cycle after the
       scrubber's last command of the slot is decided, and low again before
       the slot ends
   * - scrub_stop[r]
     - refresh unit
     - High in the last S_stop cycles of the slot, during which the
       scrubber starts no new line

The REF request follows in the cycle after scrub_busy[r] is first seen low
after the start. A rank in its own self-refresh when its PREA is completed
has no scrub phase. Neither has a rank whose tXSDLL after its last SRX still
runs in the cycle after the PREA is decided, because T_line does not include
a read held for tXSDLL. The controller counts ceil(tXSDLL / 4) + 1 cycles
from the cycle after the decision of every SRX of the rank for this purpose.

From scrub_start[r] until scrub_busy[r] falls, only the scrubber's commands
are decided on the rank. The rank stays held and its refresh request shows
no command, so power-down and self-refresh entries stay out of the phase
like out of any other hold (sections 14.4 and 14.5). Requests of the init
player and the commit for a rank whose slot has a scrub phase are not
decided from the first cycle of the slot until the phase has ended, so a
commit PREA never closes a row between a scrub ACT and its RD and never
comes between the slot's PREA and the phase. For a window that begins in
cycle w, the first PREA of the rank on the DFI in cycle w + 4 or later is
then the slot's own PREA, and only scrub commands follow it until the phase
ends. A commit PREA decided before the slot is on the DFI in cycle w + 3 or
earlier.

The slot of a hard rank r lasts exactly T_slot(r) cycles, whether or not it
carries a ZQCS or scrub lines. None of the rank's normal commands is decided
in these cycles, and its maintenance commands are decided in them or not at
all. For a window that begins in cycle w, the rank therefore has no normal
command on the DFI in cycles w + 4 to w + T_slot(r) + 3. The length is

::

   T_close   = max(max(tRAS, tRTP, CWL + 4 + tWR) + 3, 8)           nCK
   N_slot    = T_close + 2 W_pa + max(tRP, 12) + max(tRFC, 12)
               + ZQ_EN (tZQCS + W_pa)
               + SCRUB_EN (SCRUB_COUNT T_line + 24)                  nCK
   T_wake    = ceil((tCKE + tXP) / 4) + 11
               + LP_EN LP_WAKEUP_CYCLES                              cycles
   T_slot(r) = min(ceil(N_slot / 4) + PD_EN[r] T_wake, W)            cycles
   S_stop    = ceil((T_line + max(tRFC, 12)
                     + ZQ_EN (tZQCS + W_pa)) / 4) + 3                cycles
   D_abort   = floor((max(tRCD, 8) + (R - 1) T_turn + Q_rd) / 4)    cycles

with W_pa = 17 nCK, its value for four ranks (section 12.3), and T_line the
time of one scrub line of section 15.2 with R = 4. SCRUB_EN counts as 0 in
BUILD=min, and as 0 when SCRUB_COUNT is 0. T_close covers the last command
before the slot and the two cycles from the slot's first cycle to its first
decision. T_wake covers a rank that must leave power-down first, with the
request and acknowledge pipeline of the PDX. The lower limits of 12 nCK on
tRP and tRFC are the three cycles between two decisions of a slot. The 24
nCK of the scrub term cover the request pipeline from the PREA to the first
ACT and from the last PRE to the REF. A line whose ACT is decided in the first
cycle of scrub_stop still has its PRE, the REF, tRFC and the ZQCS inside the
slot, so every programmed line starts even when the PREA waits the whole
T_close. A read that is held longer than T_line allows is dropped at the
abort point, D_abort cycles after scrub_stop[r] rises (section 15.1). A read
decided by then still has its data, rewrite, PRE, REF, tRFC and ZQCS inside
the slot. D_abort follows the active configuration five cycles late, so it
has settled with the slot lengths before a slot begins (section 14.1). A
commit for which ceil(N_slot / 4) + PD_EN[r] T_wake exceeds W for some rank
is refused with ScrubFit (section 8.4), so no slot is cut to W.

The slot of a soft rank has the same length and the same scrub phase, but it
holds the rank only from its first cycle until its last command is decided.
Each soft rank has a refresh credit, which is zero while REF_EN is clear, the
rank is hard or its CKE_LOW bit is set. The credit rises by one at the start
of the rank's own window (2k for rank k) and falls by one with every REF of
its refresh slots that is placed on the DFI. A REF completed without a
command leaves the credit unchanged. A soft rank in its own self-refresh
refreshes itself, so its credit stands still there and it takes no slot. It
takes no slot either while tXSDLL runs after its SRX, because the slot has no
room for the tXS that its REF must wait, and its credit keeps counting then.
Otherwise a soft rank wants a refresh in a window when its credit, counting
this window, is at least 8. It also wants one when the credit is above -8 and
either the rank is not busy or an SRX of the rank has been placed on the DFI
since its last REF on the DFI. A soft rank is busy while the soft scheduler
holds a request of it. Ranks with a credit of 8 or more go first, then ranks
with such an SRX, and the slot goes to the first wanting rank from rank
floor(n / 2) upward for window n, wrapping from rank 3 to rank 0. A soft rank
therefore never has more than eight refreshes postponed, and runs up to eight
ahead while it is not busy, across any number of self-refresh periods.

14.3 Update slot
----------------

Controller updates, PHY updates and PHY master requests are served in the
update slot only. It opens in window 1 of every frame when
U = min(UPD_SLOT, W) is not zero, whatever the rank roles, refresh credits,
power states and REF_EN. For a window that begins in cycle w, the slot holds
every rank from cycle w + 1 for at most U cycles, and it ends earlier once
its work is done. No normal command is decided while it is open. The slot
serves the requests below, in this order.

.. list-table:: Update slot sequence
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Action
   * - PHY master
     - Taken when dfi_phymstr_req is high in cycle w - 1, except when the
       previous slot took a PHY master request and dfi_phyupd_req is also
       high in cycle w - 1. The PHY update then goes first and the PHY master
       waits for the next slot. PREA is issued to every rank, then SRE to
       every rank if dfi_phymstr_state_sel asks for self-refresh.
       dfi_phymstr_ack then rises and stays high until the PHY drops its
       request. In self-refresh, SRX then goes to every rank, no further
       request is served and the slot runs to its full length.
   * - PHY update
     - When dfi_phyupd_req is high as the slot reaches this step,
       dfi_phyupd_ack rises and stays high until the PHY drops its request.
   * - Controller update
     - dfi_ctrlupd_req rises. It stays high while dfi_ctrlupd_ack is high
       and falls once the acknowledge falls. Without an acknowledge it is
       high for 9 cycles.

A PHY master request that asks for self-refresh is never taken in BUILD=min.
With REF_EN set, such a request also waits for a later slot while a rank whose
STATUS.CKE_LOW bit is clear has had an SRX and no REF since (section 14.5).
The slot checks this at its start and again once every PREA of the slot is
decided, before the SRE. An SRX decided in the first cycles of the slot is
found by the second check, because the PREA of its rank waits for tXS. The
slot then goes on to the PHY update and the controller update without
acknowledging the PHY master, and the request does not count as taken for
the order of the next slot. The REF comes from the rank's refresh slots
(section 14.2). While the request waits, soft ranks stay out of self-refresh
(section 14.5), so it is acknowledged at the latest in the second slot after
the first one in which it waited. A commit that takes a rank out of
self-refresh in the meantime can delay it further. When its PREA and SRE
commands are not all decided by the time 3 cycles of the slot remain
(X_upd + 3 in self-refresh), the request is not acknowledged in this slot.
Nor is a request that is low at the DFI three or more cycles before its
acknowledge would rise, even when the PHY raises it again in the same slot.
Such a request counts as taken for the order of the next slot. Let c be the
first cycle in which dfi_phymstr_req is low at the DFI and P the cycle in
which the last PREA of the slot is on the DFI. A request without
self-refresh, and a self-refresh request with c no later than P - 3, gets no
SRE and does not wait for a REF, and the slot goes on to the PHY update and
the controller update. A self-refresh request keeps its deadline of
X_upd + 3 cycles while its PREA commands are pending, also after it drops,
so when they end later the rest of the slot has no grant. A self-refresh
request with c at P - 2 or later is
treated as one that is still high when its PREA commands end, so it waits
for a REF as above when a rank owes one. Otherwise SRE commands can still
follow, none of them on the DFI later than cycle c + 5. SRX then goes to
every rank that took an SRE in the slot, no further request is served, and
the slot runs to its full length.
After a PHY master every row is closed. The timing rules below hold at the
DFI, with the acknowledges of the first two steps and dfi_ctrlupd_req called
grants.

- No grant is high on the DFI earlier than 5 cycles after dfi_lp_ctrl_req
  falls, or 4 cycles after the last cycle with dfi_lp_ctrl_ack high, so the
  PHY has left its low-power state first.
- No grant rises before cycle w + D_upd + 3, so the data of every command
  decided before the slot is off the DFI first, with
  D_upd = CmdDelay + ceil((max(tphy_wrlat + tphy_wrdata,
  trddata_en + tphy_rdlat) + 8) / 4).
- A grant rises no earlier than 3 cycles after the last PREA or SRE of the
  slot is on the DFI, and no command is on the DFI while a grant is high.
- At most one grant is high at a time. The next grant may rise in the first
  cycle in which the previous one is low.
- dfi_phymstr_ack and dfi_phyupd_ack rise no earlier than 2 cycles after the
  first cycle in which their request is high.
- A grant falls in cycle c + 3, with c the first cycle in which the PHY's
  request, or dfi_ctrlupd_ack for the controller update, is low again. An
  acknowledge can still rise in cycle c + 1 or c + 2, after its request has
  dropped, and it then falls in cycle c + 3. A PHY that drops a request
  before its acknowledge must keep it low until cycle c + 3. A
  dfi_ctrlupd_req that is never acknowledged falls 9 cycles after it rises.
  The slot withdraws a grant that is still high at its deadline, which is
  cycle w + U for every grant and cycle w + U - X_upd for dfi_phymstr_ack in
  self-refresh. A withdrawn grant falls exactly at its deadline, which can
  be before the PHY drops its request or 0 to 2 cycles after it. No grant
  falls fewer than 3 cycles after such a drop otherwise.
- Every grant is low from cycle w + U on. When the slot runs to its full
  length, the first normal command after it is on the DFI in cycle
  w + U + 4 or later. When it ends early after the controller update, the
  first normal command is on the DFI no earlier than 5 cycles after
  dfi_ctrlupd_req falls.
- In self-refresh, dfi_phymstr_ack is low from cycle w + U - X_upd on,
  with X_upd = ceil((W_pa + tXS) / 4) + 3, so that tXS after every SRX ends
  inside the slot.

A grant is withdrawn at the end of the slot even if the PHY has not
finished. The PHY must drop its request within the slot, and UPD_SLOT must
be set for its longest update or PHY master request, plus X_upd + 3 for a
PHY master request in self-refresh and LP_WAKEUP_CYCLES when LP_EN is set.
A PHY master request whose PREA and SRE commands do not fit leaves the rest
of the slot without a grant, after SRX to any rank that it put into
self-refresh. Ranks in power-down stay there through a slot without a PHY
master request, and an opening slot ends the DFI low-power handshake
(section 14.6).

14.4 Power-down
---------------

With PD_EN[r] set, rank r enters power-down once it has been idle for
PD_IDLE cycles, and the DRAM takes precharge or active power-down from its
bank state. The rank is idle while no line of the rank waits at a port's
address map, no request of the rank is in the hard front end or the soft
scheduler, and none of its normal commands is decided. Maintenance and
scrub commands are not normal commands and do not restart the idle count of
PD_IDLE or SR_IDLE. A PDE is decided no earlier than PD_IDLE + 4 cycles after
the last normal command of the rank, and never while a refresh or update
slot, the init player or a commit holds the rank or has a command for it,
the first cycle of such a hold included. Holds are announced two cycles
ahead (section 14), so a PDE can still be decided in the cycle before a hold
begins. The PDX that the slot then needs waits for tCKE, which T_wake of
section 14.2 includes. When a commit changes PD_IDLE after
that command, the smallest value in force since the command applies, because
an entry that has become due is not withdrawn.
The timing set also keeps tRDPDEN after a read, tWRPDEN after a write and
tCKE after a PDX.

The refresh slot of a soft rank holds the rank only until its last command
is decided (section 14.2), so a soft rank can enter power-down while the
slot's REF is still being completed. The rules below apply at the DFI, for a
REF of rank r in cycle f.

- A PDE of rank r is no earlier than cycle f + 3, because the next
  maintenance command of a rank is decided three cycles after the previous
  one at the earliest (section 14). This
  meets tREFPDEN (2 nCK at DDR4-3200), which the timing set does not hold.
  The PDE does not wait for tRFC to end, so with PD_IDLE already elapsed it
  falls inside tRFC. It is never within tZQCS after a ZQCS, tXS after an SRX
  or tMOD after an MRS of the rank.
- A PDX may follow that PDE after tCKE, also inside tRFC, except as the
  next rule gives.
- On a soft rank, a PDX that only serves work of the rank waits until its
  tXP can still end before tRFC does. This holds for work that reaches the
  rank in power-down, or in the cycle in which its PDE is decided. Work that
  reaches it in the two cycles before that decision ends the entry, so its
  PDX is shown as soon as the PDE is acknowledged. The PDX
  is shown no earlier than cycle f + N_rfc + 1 and, with the work still
  pending, in that cycle, where

  ::

     N_rfc = floor((tRFC - max(tXP, 7)) / 4) - 6,   or 0 when negative

  (131 cycles at DDR4-3200). The work must have reached the rank two cycles
  before that, because the power unit registers both the work and its
  request. Level 2 decides it at most three cycles after
  the first cycle in which it could (section 12.3), so it is on the DFI at
  most 4 N_rfc + 21 nCK after the REF, and its tXP ends at least 3 nCK
  before tRFC. Every other command of the rank waits for tRFC anyway, so
  the wait delays none of them. A PDX for a refresh or update slot, the
  init player, a commit, a self-refresh entry or a cleared PD_EN[r] does not
  wait. Work held back in this way ends the DFI low-power request as a shown
  PDX does (section 14.6). A commit that changes N_rfc ends the wait. Hard
  ranks leave at once, as section 12.5 assumes.
- Every other command of rank r is at least tRFC after the REF and, after a
  PDX, at least tXP after the PDX.
- No SRE of rank r is within tRFC after the REF.

A hard rank is held for the whole of its slot, whose T_slot(r) includes
tRFC, so no PDE of a hard rank is on the DFI in cycles w + 4 to
w + T_slot(r) + 3 of a slot that begins in cycle w. Its slot length and its
bound (section 12.5) do not change.

While cke is low the rank takes no command but the PDX, which comes no
earlier than tCKE after the PDE. The rank leaves power-down when a request of
the rank arrives, when a maintenance command must go to it, or when PD_EN is
cleared. While a slot, the init player or a commit holds the rank, only
their own commands wake it. Commands follow the PDX after tXP. Section 12.5
bounds the latency that power-down adds to a hard request.

14.5 Self-refresh
-----------------

In the full build a soft rank enters self-refresh when SR_REQ[r] is set, or
when SR_EN[r] is set and the rank has been idle for SR_IDLE cycles, with idle
as in section 14.4. Self-refresh is preferred when power-down is also due,
and a rank in power-down leaves it first. The entry runs:

1. PREA, when a bank may be open, that is after an ACT of the rank since its
   last PREA, REF or SRE,
2. REF, when the rank has left self-refresh since its last REF, because
   DDR4 needs one REF between a self-refresh exit and the next entry,
3. SRE.

While refresh slots run (REF_EN set and W not zero), the REF of step 2 is the
REF of the rank's next refresh slot, so it never falls within tRFC of another
rank's REF. The rank does not start the entry until that REF is decided, and
may take power-down in the meantime. With REF_EN clear the entry issues the
REF itself.

The rank stays in self-refresh for at least tCKESR and while SR_REQ[r] or
SR_EN[r] is set. It leaves with SRX when both are clear, when the rank
becomes hard, or when work or a command other than PREA, REF, ZQCS, SRE or
SRX must go to it. Like the PDE, no command of the entry is decided while a
slot, the init player or a commit holds the rank, nor in the first cycle of
such a hold. A refresh slot holds the rank through its scrub phase.
Requests of refresh and update slots for these five commands are completed
without a command while the rank is in its own self-refresh. After an SRX
no read of the rank, normal or RMW, is on the DFI before tXSDLL, and no
other command before tXS. Hard ranks enter
self-refresh only for a PHY master request (section 14.3).

While a PHY master request that asks for self-refresh waits for the REF of
an SRX (section 14.3), no soft rank starts an entry of its own, and a soft
rank in its own self-refresh leaves it with SRX once no slot holds it. Each
such exit therefore comes right after a slot in which the request waited,
and its REF comes from the rank's refresh slots in the frames that follow.
The ranks return to their own settings once the PHY drops its request, and
an entry of their own can start from cycle c + 2 on, with c the first cycle
in which the request is low at the DFI.

The CKE-low residency of target 3 (section 13) is meant to be reached with
the soft rank set to PD_EN = 1 and PD_IDLE = 0, so that CKE is high only
around the rank's own bursts, and SR_EN = 1 with SR_IDLE = 4096, so that
self-refresh and its tXSDLL exit are kept for long idle periods. LP_EN does
not change the residency.

14.6 DFI low power
------------------

With LP_EN set, dfi_lp_ctrl_req rises when every rank has cke low and has had
nothing to issue for D_lp cycles, no hard request is waiting, no update slot
is open and dfi_lp_ctrl_ack is low, with

::

   D_lp = CmdDelay + 1 + ceil((max(tphy_wrlat + tphy_wrdata,
                                   trddata_en + tphy_rdlat) + 16) / 4)

On the DFI the request rises no earlier than D_lp cycles after the last PDE
or SRE. dfi_lp_ctrl_wakeup carries LP_WAKEUP, taken when the request rises and
stable while it is high. The request falls when a rank has a command to
issue or must leave its low state, when LP_EN is cleared and when an update
slot opens. A soft rank whose work waits out tRFC of a REF (section 14.4)
counts as one that must leave its low state. The PHY may
acknowledge the request or not. Once the request has fallen, the controller
waits until dfi_lp_ctrl_ack is low and at least four cycles have passed
before it issues anything. No command is on the DFI while dfi_lp_ctrl_req is
high, nor earlier than 8 cycles after it falls or 7 cycles after the last
cycle with dfi_lp_ctrl_ack high.

The bound of section 12.5 assumes that dfi_lp_ctrl_ack is low from cycle
f + LP_WAKEUP_CYCLES on, with f the first cycle in which dfi_lp_ctrl_req is
low. Firmware sets LP_WAKEUP_CYCLES to the PHY's wakeup time for the
LP_WAKEUP value it programs.

14.7 Initialisation
-------------------

The DRAM is brought up by the init player (CTRL.INIT_START, section 8.9), or
declared ready by skip-init (CTRL.SKIP_INIT, section 8.5). Section 8.9 gives
the table and the sequence, with the DFI init handshake on dfi_init_start and
dfi_init_complete and the PHY training handoff on dfi_phymstr_req and
dfi_phymstr_ack. The handoff is the only PHY master request served outside
an update slot. The player holds every rank while it runs and spaces its
commands by the active timing set, which must be committed first. The table
must raise cke on every rank with a Cke entry.

A configuration committed before CTRL.INIT_START can use a rank that the
table leaves with cke low, which the commit cannot know. The player
therefore ends with a PDX to every such rank, one rank at a time in rank
order, after the training handoff and before STATUS.INIT_DONE is set. A rank
is used when its RANK_HARD bit is set, an enabled hard port names it, or a
soft port is enabled and one of RANK_TBL entries 0 to 2^RANK_BITS - 1 names
it. The woken rank has taken none of the table's commands, so its mode
registers and contents are those of its power-up. The wake only keeps its
traffic from waiting without end, and the table must still bring up every
used rank.

A rank that the player leaves with cke low has its STATUS.CKE_LOW bit set. It
takes no refresh slot and no normal command, the PREA step of a commit passes
it by, and a commit whose configuration uses it is refused with CkeLow
(section 8.4).

14.8 Values for DDR4-3200
-------------------------

With the timing set tim/ddr4_3200.svh and its DFI values, the constants of
this section are as follows.

.. list-table:: Maintenance constants at DDR4-3200
   :header-rows: 1
   :widths: 30 20 50

   * - Constant
     - Value
     - Use
   * - W
     - 390 cycles
     - Window, a frame of 3120 cycles equals tREFI
   * - T_close
     - 55 nCK
     - Refresh slot
   * - T_wake
     - 16 cycles
     - Refresh slot of a rank with PD_EN set, LP_EN clear
   * - T_line
     - 612 nCK
     - One scrub line (section 15.2)
   * - S_stop
     - 333 cycles
     - Scrub stop with ZQ_EN set (296 with ZQ_EN clear)
   * - D_abort
     - 58 cycles
     - Scrub read abort after the stop point
   * - D_upd
     - 14 cycles
     - Update slot drain
   * - X_upd
     - 152 cycles
     - Self-refresh exit in the update slot
   * - D_lp
     - 17 cycles
     - DFI low-power entry

Section 12.6 gives T_slot(r) for DDR4-3200 without scrub lines. One scrub
line makes it 363 cycles with ZQ_EN set and 327 with ZQ_EN clear (PD_EN
clear), and two lines exceed W, which a commit refuses.

14.9 Limitations
----------------

This release has the limitations below.

- UPD_SLOT above W acts as W.
- The update slot issues no REF of its own. With REF_EN clear it takes a PHY
  master request that asks for self-refresh even when a rank has had no REF
  since its last SRX, so REF_EN must be set whenever the PHY may ask for
  self-refresh. With REF_EN set, such a request can wait two frames, during
  which the soft ranks stay out of self-refresh.
- The player wakes only the ranks of the configuration that is active when
  it ends. A commit written while the player runs, whose configuration uses
  a rank that the table leaves with cke low, is refused with CkeLow once the
  player has ended (section 8.4), and is not woken for.

15 Patrol scrub
===============

The patrol scrubber reads the lines of each rank in turn inside the rank's
refresh slots (section 14.2) and writes back every line in which it corrected
an error, so a single-bit error is removed before a second error in the same
beat makes the line uncorrectable. It runs in the full build while REF.REF_EN
and REF.SCRUB_EN are set and SCRUB_COUNT is not zero. In each refresh slot of
a rank it reads up to SCRUB_COUNT lines between the slot's PREA and its REF,
while every normal command of the rank is held. Scrub commands take the
rank's place at level 2 like the rank's own candidates, and they follow every
timing rule of section 10.

15.1 Line sequence
------------------

Each line is scrubbed by the commands below, in this order, all to one bank
and row of the rank. The table also gives when each command is offered to
the arbiter.

.. list-table:: Commands of one scrub line
   :header-rows: 1
   :widths: 12 48 40

   * - Command
     - Offered
     - Note
   * - ACT
     - From the second cycle after the slot's PREA or the previous line's PRE
       is decided
     - Not offered once the slot's stop point is reached
   * - RD
     - From cycle t + max(2, floor((p + tRCD) / 4) - 1), with t the decision
       cycle and p the phase of the ACT
     - Held like any read during read latency learning and recovery
       (section 9.5), and dropped at the abort point
   * - WR
     - Once the read's line has been decoded with at least one corrected beat
       and no uncorrectable beat
     - Data is the corrected line with its ECC computed afresh
   * - PRE
     - From the second cycle after the WR is decided, or once the read's
       outcome needs no rewrite
     - Closes the bank, so the slot ends with every bank precharged

A slot reads SCRUB_COUNT lines unless it reaches its stop point first, which
the refresh slot sets at the latest cycle in which a line can start and
still end inside the slot. A line starts when its ACT is decided, and the ACT
of the last line can be decided in the cycle in which the stop point is
reached. A started line always runs to its PRE. The REF of the slot follows
the PRE of the last line.

A line whose read is lost to a loss of read synchronisation offers its PRE
once the loss is known. That PRE ends the scrub phase like a dropped read,
because the reads that follow wait for the recovery of section 9.5.

The abort point comes D_abort cycles after scrub_stop[r] rises (section 14.2).
A line whose RD has not been decided by then, because the read is held for
read latency learning, a recovery or tXSDLL, drops its RD and offers its PRE
at once. That PRE ends the scrub phase, and the line is read again in the
rank's next slot. Note that a line whose ACT is decided late in the stop
window and whose read meets the longest level 2 wait can also lose its RD.

Scrub CAS commands carry no port. They count in PERF_BUSYr and not in
PERF_LINESp (section 8.8).

15.2 Slot term
--------------

Each scrub line adds at most T_line to N_slot of section 14.2. T_line runs
from the decision of the command before the line (the slot's PREA or the
previous line's PRE) to the decision of the line's PRE. It covers a line with
a rewrite, which is the longest case, and uses the terms of section 12.3:

::

   T_line = max(tRP, 12) + max(tRCD, 12) + CL + tWR + 4 T_rmw + 2 W_pa
            + 2 (R - 1) T_turn + Q_rd + Q_wr + 10                      nCK

The ACT and the PRE each wait at most W_pa at level 2. The read's data starts
at most CL + 3 + (R - 1) T_turn + Q_rd after the read is offered, as for a
single requestor in section 12.3. The rewrite is offered at most T_rmw cycles
after the read is decided, the same delay as an RMW write, and its data starts
at most CL + 3 + (R - 1) T_turn + Q_wr after that. The PRE becomes legal
4 + tWR after the rewrite's data starts. For DDR4-3200 with R = 4 and the DFI
values of section 12.6, T_line is 612 nCK (153 cycles).

T_line does not cover a scrub read held by read latency learning, by a
recovery from a loss of read synchronisation (section 9.5) or by tXSDLL.
Such a read is dropped at the abort point of section 15.1, and a slot that
begins while tXSDLL runs has no scrub phase, so the REF, tRFC and the ZQCS
still end inside the slot.

15.3 Outcomes
-------------

The outcome of a scrub line depends on its read as the table below gives.
The ECC event is the one of section 7.1, so the log holds the rank, bank
group, bank, row and line column of the line, and the beat and syndrome of
the event.

.. list-table:: Scrub read outcomes
   :header-rows: 1
   :widths: 26 34 40

   * - Read
     - Line in the DRAM
     - Log, counter and interrupt
   * - No error
     - Unchanged, no WR
     - None
   * - Correctable error
     - Rewritten corrected before the PRE
     - CE log, CE_COUNT, IRQ_STATUS.ECC_CE if CE_IRQ_EN
   * - Uncorrectable error
     - Left as it is, no WR
     - UE log, UE_COUNT, IRQ_STATUS.ECC_UE if UE_IRQ_EN
   * - Lost to a loss of read synchronisation (section 9.6)
     - Unchanged, no WR, read again in the next slot
     - None beyond the loss itself
   * - Dropped at the abort point (section 15.1)
     - Unchanged, no RD and no WR
     - None

With ECC.ECC_EN clear no error is found and no line is rewritten.

15.4 Rewrite hazard
-------------------

A port write to a scrubbed line never falls between the scrub read and its
rewrite, so the rewrite never replaces newer data with the old corrected
line. Every normal command of the rank is held from the first cycle of its
refresh slot until after the scrub. On a hard rank the slot holds the rank
for its full length T_slot(r), and on a soft rank until its last command, the
REF, is decided (section 14.2). On both, the scrub commands lie between the
slot's PREA and its REF. A port write decided before the slot has its data
in the DRAM before the PREA, because the PREA waits for tWR. A port write
decided after the slot overwrites the rewritten line like any later write.

On a hard rank the scrub runs inside the fixed slot, which T_line sizes. The
scrub term of N_slot (section 14.2) adds SCRUB_COUNT T_line + 24 nCK to the
slot, and the refresh term T_ref of section 12.5 and every complete hard
bound grow with it. With the DDR4-3200 set and ZQ_EN set, one line makes
T_slot(r) 363 cycles instead of 204, or 379 instead of 220 with PD_EN set, so
every complete hard bound of section 12.6 grows by 159 cycles. The
requirement that the patrol scrubber yields to hard traffic is met in the
sense that scrub commands of a hard rank run only inside that rank's own
refresh slot, and those of other ranks take part in level 2 like their
normal commands.

On a soft rank the slot, and the scrub with it, is postponed while the rank
is busy (section 14.2). Each soft rank counts the slots that begin while it
is busy, which the refresh credit forces, and only every fourth of them
carries scrub lines (the fourth, eighth and so on since the core reset). Busy
is taken in the cycle before the window begins. Scrub reads therefore hold a
busy soft rank for at most SCRUB_COUNT times T_line in one forced slot of
four, and the walk still moves while port traffic keeps the rank busy. At
saturation the credit forces one slot per frame, so one pass over the rank
takes at most 4 N / SCRUB_COUNT frames, with N of section 15.5.

15.5 Walk order
---------------

Each rank has its own walk position, a 28-bit line index that a core reset
sets to zero and a commit leaves unchanged. The index holds the bank group in
bits 1:0, the bank in bits 3:2, the line column in bits 10:4 and the row in
bits 27:11, so consecutive lines of a slot are in different bank groups. The
walk covers the 2^(17 - SCRUB_ROWS) rows of the device (REF, section 8.6.6),
which hold N = 2^(28 - SCRUB_ROWS) lines. The scrubber takes SCRUB_ROWS
between scrub phases, so a commit that changes it during a phase takes
effect at the next phase, and a position that the change leaves at N or
above is taken modulo N from then on.

The index advances by one with the PRE of every line whose read returned
data, and wraps from line N - 1 to line 0. It stays on a line whose RD was
dropped at the abort point, and on a line whose read was lost to a loss of
read synchronisation (section 9.6). The PRE of such a line ends the scrub
phase, and the line is read again in the rank's next scrub slot. A full pass
over a rank takes at least N / SCRUB_COUNT of its scrub slots.

16 Soft scheduler
=================

Every soft rank is served by one soft scheduler, which holds a single pool of
32 line requests shared by all soft ranks. The pool chooses the commands of
each soft rank and offers them to level 2 in place of the level 3 queues of a
hard rank (section 11.3). Rank 3 of map h3s1 and ranks 2 and 3 of a map with
two soft ranks are served alike. The full build reorders the pool, and
BUILD=min serves each soft rank in arrival order from the same pool
(section 16.4). Settings are taken from the SOFT register (section 8.6.9).

16.1 Pool
---------

The address maps of the soft ports offer their lines to the pool, which
takes at most one line per cycle, round-robin over the soft ports with a line
waiting, starting after the port it took last. BUILD=min narrows the ports it
chooses from (section 16.4). A line is taken only when the
pool has a free entry for it besides the line taken in the previous cycle. A
partial write is taken only when one of the shared RMW entries 8 to 15 is
free, and it holds that entry until its write is decided or withdrawn, so
soft partial writes cannot delay a hard one. A line that is not taken waits
at its map and does not stop the other soft ports.

An entry leaves the pool when its CAS is decided, or for a partial write when
its write is decided or its RMW read is found uncorrectable or lost (section
7). A partial write issues its RMW read, waits until the data path has stored
the old line and then issues its write. A decided CAS reaches the pool in the
cycle after its decision (section 16.2), so its entry, and the shared RMW
entry of a partial write, count as free from the second cycle after the
decision.

A soft rank has work while the pool holds a line of it or a soft port's line
for it waits at an address map. Work keeps the rank out of power-down and
brings it out of power-down or self-refresh (sections 14.4 and 14.5). A soft
rank with a line in the pool is busy for its refresh credit (section 14.2). A
commit waits until the pool is empty (section 8.4).

16.2 Candidates
---------------

Each cycle the scheduler offers each soft rank up to two CAS candidates and
two PRE or ACT candidates, all of them active (section 11.2), in priority
order. They are chosen one cycle ahead from the pool as it stood at the start
of that cycle. A CAS candidate is a line whose row is open and whose tRCD has
passed. A line whose bank is precharged offers an ACT, and one whose bank has
another row open offers a PRE.

The scheduler takes every decision from its own copy of the issue register,
in the cycle after the decision. The candidates it chooses in that cycle are
chosen as if the command were already in the pool. A decided CAS removes its
line, or moves a partial write on to the wait for its old line, so that line
is not chosen again. A PRE closes its bank, a PREA closes every bank of its
rank, and an ACT opens its bank on its row. A line taken from a map in cycle
t is compared with the open rows after every command decided up to cycle t,
and later commands reach it in the pool like any other line.

The candidates offered in the cycle after a decision were chosen before the
decision reached the pool. The scheduler drops a candidate whose own CAS was
decided, or whose bank took a PRE, ACT or PREA, and the next candidate stands
in. Every candidate offered in a cycle therefore matches the lines and open
rows after all commands decided before that cycle, and only the commands
decided in the cycle of the offer are left to the arbiter's drop rule
(section 11.2). A candidate is never taken from an entry that was free at the
start of the cycle in which the candidates were chosen. A soft rank can
therefore have CAS commands decided in consecutive cycles, tCCD_S apart when
the two lines are in different bank groups. When a soft rank keeps its turn
(section 11.4), its next CAS is the candidate it offered second, which is not
a read behind a write.

The scheduler recognises its own CAS commands by rank, port, buffer slot and
direction. A CAS of a hard requestor or of the patrol scrubber does not change
the pool, while every PRE, ACT and PREA of a soft rank, whatever its source,
updates the open rows the pool sees.

16.3 Order of service
---------------------

In the full build the candidates of a soft rank follow the priority below,
from first to last. Each step decides only between lines that the previous
steps leave equal.

.. list-table:: Soft priority
   :header-rows: 1
   :widths: 10 90

   * - Step
     - Rule
   * - 1
     - Aged lines go first, oldest first.
   * - 2
     - The write of a partial write whose old line is stored goes next.
   * - 3
     - A line in another bank group than the rank's CAS decided in the
       previous cycle goes first, so consecutive CAS commands meet tCCD_S.
   * - 4
     - The higher QoS level goes first.
   * - 5
     - The older line goes first.

Row hits go first because only a line whose row is open can offer a CAS. A
PRE is offered only when no line that hits the open row of its bank can go on,
where a younger hit counts only while the line asking for the PRE is not
aged.

A line waiting for its first CAS (the RMW read of a partial write) is passed
when a younger line of its rank has a CAS decided. A line is never passed more
than AGE_CAP times. It becomes aged once it has been passed AGE_CAP - 4 times,
or on arrival when AGE_CAP is 4 or less, because up to four younger CAS
commands may already be on their way. While an aged line cannot take its CAS,
no younger line of its rank is offered a CAS, PRE or ACT. With AGE_CAP 0, the
reset value, no line is passed, and the first CAS commands of each soft rank
are decided in arrival order.

A line starts with the AxQOS value of its burst. One counter for the whole
pool ticks every QOS_AGE cycles, and at each tick every line in the pool gains
one level, up to level 15. With QOS_AGE 0 the levels stay.

With WR_HIGH above zero each soft rank batches its writes. A drain starts
when the pool holds WR_HIGH or more writes of the rank and ends when it holds
WR_LOW or fewer, where a partial write counts as a write from its arrival to
its write. Outside a drain the writes of the rank are held while one of its
reads waits, and during a drain its reads are held while one of its writes
waits. The RMW read of a partial write is held as a write. Aged lines and the
write of a partial write whose old line is stored are never held. WR_LOW must
be below WR_HIGH. With WR_HIGH 0 nothing is held.

A line waits, for these rules, only while it still needs its first CAS and
no older access to its line is in the pool. A line behind an older access to
its line cannot take its CAS if not held, so it never holds the other
direction. Without this rule a write followed by a read of the same line
would hold the write for the read, which waits for the write, and neither
would ever issue.

16.4 BUILD=min
--------------

BUILD=min uses the same pool without reordering. The CAS commands of each
soft rank are decided in the order in which its lines reached the pool, and
no CAS of a younger line is decided between the RMW read and the write of a
partial write. The three oldest lines of a rank are the candidates for its
PRE and ACT commands. The rank offers the first two of them that need one,
each in a bank that no older line of the three uses, so the second and third
lines can open their rows while the oldest waits. The SOFT register has no
effect.

Because the pool is served in arrival order, BUILD=min takes first the
lines that follow the line it took last. A waiting line follows when it has
the same direction and does not need another row in the bank of that line.
The pool chooses round-robin among the ports whose line follows, and among
all waiting ports only when no line follows. Two bursts posted together then
reach the pool in blocks of up to 16 lines, not line by line with a
turnaround or a row miss between lines.

Each soft port counts the lines taken from other ports while its line waits,
up to 16. The count runs whether or not the line can be taken, and it is
cleared when the port's line is taken. A line whose count has reached 16 is
due, and while any line is due the pool chooses round-robin among the due
lines only. A waiting line is therefore taken after at most

::

   16 + max(N - 2, 0) + max(N - 1, 1) * B

lines of other ports, where N is the number of soft ports with a line
during its wait and B is the number of lines taken while it could not be
taken itself (a partial write while RMW entries 8 to 15 are all held). The
16 lines count up to its due point and the N - 2 lines are the other due
lines that round-robin places ahead of it. A line taken while it cannot be
taken can move the round-robin pointer past it, so each such line can add
N - 2 more. With B = 0 at most 16 + (N - 2) lines go ahead, and with two soft
ports at most 16 + B, which makes the line the 17th when B = 0. Cycles in
which the pool takes no line do not count. The counts and the last line
taken are kept through a commit, which changes only which line goes first
afterwards. Accesses to one line keep the order in which they reach the
pool, so section 16.5 applies unchanged.

16.5 Ordering at the ports
--------------------------

Accesses to one line are performed in the order in which they reached the
pool, in both builds. A partial write is atomic, and no access to its line
comes between its RMW read and its write. The rules that follow at the ports
are given below. Responses of one ID keep acceptance order (section 4.4).

.. list-table:: Soft ordering at the ports
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - One port, two writes to one line
     - The write whose AW was accepted later leaves the final value.
   * - One port, a read and a write of one line
     - The read sees the write when the write's B was sent before the AR
       was accepted. Otherwise it sees all of the line before the write or
       all of it after.
   * - Two ports, two accesses to one line
     - An access sees, or overwrites, every access of the other port whose
       response (B, or the last R beat) was sent before its own AW or AR was
       accepted.
   * - Two ports, overlapping writes to one line
     - Free. The write that reached the pool later leaves the final value,
       and a later read returns all of one of them for each line.
   * - Lines at different addresses
     - Free, across ports, IDs and directions.

The message and pool models of section 6.1 check these rules with two ports.

16.6 Settings
-------------

SOFT resets to zero, which serves each soft rank in arrival order without
write batching. Targets 3 and 4 (section 13) are measured with the settings
below.

.. list-table:: SOFT settings of the targets
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Value
     - Effect
   * - AGE_CAP
     - 128
     - A line may be passed by 128 younger lines
   * - WR_HIGH
     - 24
     - Drain starts at 24 writes of the rank
   * - WR_LOW
     - 8
     - Drain ends at 8 writes of the rank
   * - QOS_AGE
     - 64
     - One QoS level gained every 64 cycles

A sequential stream of target 4 keeps its lines in one bank group, so a
drain of one stream's writes runs at tCCD_L, half the rate of a drain that
alternates between the writes of both streams. WR_HIGH 24 and AGE_CAP 128
keep the writes of one stream waiting until a write burst of the other
stream arrives, rather than letting them age and leave a few at a time with
a bus turnaround each.

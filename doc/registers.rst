8.1 Register access
-------------------

The registers sit in the core clock domain. The APB4 slave runs on pclk_i and
passes each access to the core through a four-phase request and acknowledge
handshake, one access at a time, so every access has wait states. An access
that is not refused at once completes within 10 pclk_i cycles plus 10 clk_i
cycles, counted from the pclk_i edge that samples its setup phase to the edge
that samples PREADY.

Every register is 32 bits wide and word aligned. PADDR bits 1:0 and PPROT are
ignored. PSTRB applies to every write: a byte whose strobe is low keeps its
value, and the W1C and WO bits in it have no effect. Reserved bits read as
zero and ignore writes. The access types used in the tables are listed below.

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RW
     - Read and write. A write takes effect in one core cycle.
   * - RO
     - Read only. A write is ignored and completes without error.
   * - W1C
     - Read a status bit. Writing 1 clears it, writing 0 has no effect.
   * - WO
     - Writing 1 starts an action. Reads return 0.

The response to an access depends on the address and the state of the core
domain, as the following table gives. PRDATA is zero whenever PSLVERR is set.

.. list-table:: APB responses
   :header-rows: 1
   :widths: 45 15 40

   * - Case
     - PSLVERR
     - Effect
   * - Mapped address, core domain running
     - 0
     - Read or write as the register's access type says
   * - Address not in the address map
     - 1
     - None
   * - Write to a configuration register (0x020 to 0x1FC) while STATUS.BUSY
       is set
     - 1
     - None
   * - Access to the init table (0x400 to 0x5FC) while the init player runs
     - 1
     - None
   * - Any access whose setup phase is sampled from the fourth pclk_i edge
       after the core reset is asserted, or from the fifth after presetn_i
       rises if that is later, until the APB side has seen the core come out
       of reset
     - 1
     - None, PREADY is asserted in the first access-phase cycle
   * - Access whose acknowledge the APB side has not sampled when the core
       reset is asserted
     - 1
     - Never executed after the reset
   * - Access in flight when presetn_i is asserted
     - No response
     - The transfer is abandoned. If the core takes the request before it
       has seen the reset, it completes inside the core and its response is
       dropped.

The registers are reset with the core domain only. A reset of the APB domain
alone leaves every register, the active configuration and traffic untouched.
No reset of one domain acts on a flop of the other. Each line of the handshake
leaves its domain from a flop and enters the other through a two-stage
synchronizer. The lines are listed in the table below.

.. list-table:: Handshake lines
   :header-rows: 1
   :widths: 14 16 70

   * - Line
     - Direction
     - Meaning
   * - req
     - APB to core
     - An access is waiting, and its request word is held
   * - link
     - APB to core
     - The APB side has restored the handshake after the last reset of
       either domain
   * - down
     - APB to core
     - The APB side last read alive low
   * - alive
     - Core to APB
     - The core is out of reset and has seen link low and down high since
   * - ready
     - Core to APB
     - The core has seen link high and req low while idle, and has seen no
       reset or low link since
   * - link_seen
     - Core to APB
     - The core's synchronised copy of link
   * - ack
     - Core to APB
     - The response word is valid

After either reset the APB side holds link low until link_seen reads low, then
clears the request word, raises link and waits until ready and link_seen are
set and ack is clear before it takes an access. A core reset clears alive,
which stays low until the core has seen link low and down high. down is the
APB side's last reading of alive, inverted, so the core raises alive again
only once the APB side has read it low. The APB side therefore sees every core
reset however short, also while its own synchronizer is held in reset or
pclk_i runs slowly. down cannot change while pclk_i is stopped, so a core
reset then keeps alive low until pclk_i runs again, unless down was already
high. The APB side refuses accesses while alive is low, answers an access in
flight with PSLVERR and drops link in turn. The core takes a request only while ready and link are
set, and ready falls with link. An access from before a core reset is
therefore never executed after it, and an access from before an APB reset is
executed, if at all, before the core has seen link low. Neither answers a
later access. Accesses that arrive while the handshake recovers are held with
PREADY low, and the bound above applies again once it has recovered.

8.2 Address map
---------------

The table below lists every register. Offsets are in bytes from the APB base.
Any other offset is unmapped. Index ``p`` is a port (0 to 7), ``r`` a rank
(0 to 3), ``k`` a timing register (0 to 28), ``t`` a request type (0 to 3)
and ``e`` an init table entry (0 to 63).

.. list-table:: Address map
   :header-rows: 1
   :widths: 22 22 10 46

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - Block identifier
   * - 0x004
     - CTRL
     - WO
     - Commit, init and counter actions
   * - 0x008
     - STATUS
     - RO
     - Commit and init state, last commit result
   * - 0x010
     - IRQ_STATUS
     - W1C
     - Interrupt causes
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Interrupt enables
   * - 0x020
     - RANK_ROLE
     - RW
     - Hard or soft role of each rank
   * - 0x024
     - SOFT_MAP0
     - RW
     - Soft address map, bit positions
   * - 0x028
     - SOFT_MAP1
     - RW
     - Soft address map, row and rank select
   * - 0x040 + 0x20 p
     - PORTp_CFG
     - RW
     - Port enable, role, rank, table and window sizes
   * - 0x044 + 0x20 p
     - PORTp_WIN
     - RW
     - Port window base
   * - 0x048 + 0x20 p
     - PORTp_BANKS0
     - RW
     - Private bank table, entries 0 to 7
   * - 0x04C + 0x20 p
     - PORTp_BANKS1
     - RW
     - Private bank table, entries 8 to 15
   * - 0x140 + 4 k
     - TIMINGk
     - RW
     - Timing set, one value per register
   * - 0x1C0
     - DFI0
     - RW
     - DFI write and read latencies
   * - 0x1C4
     - DFI1
     - RW
     - ODT maps
   * - 0x1D0
     - REF
     - RW
     - Refresh, ZQ, scrub and update slot
   * - 0x1D4
     - PWR0
     - RW
     - Power-down and self-refresh enables, DFI low power
   * - 0x1D8
     - PWR1
     - RW
     - Power-down idle time
   * - 0x1DC
     - PWR2
     - RW
     - Self-refresh idle time
   * - 0x1E0 + 4 r
     - HARD_BOUNDr
     - RW
     - Latency bound and budget of a hard rank
   * - 0x1F0
     - ECC
     - RW
     - ECC and its interrupt sources
   * - 0x1F4
     - SOFT
     - RW
     - Soft scheduler settings
   * - 0x200
     - DECERR_LOG0
     - W1C, RO
     - First rejected line, port and direction
   * - 0x204
     - DECERR_LOG1
     - RO
     - First rejected line, address bits 31:0
   * - 0x208
     - DECERR_LOG2
     - RO
     - First rejected line, address bits 39:32
   * - 0x210
     - CE_LOG0
     - W1C, RO
     - First correctable error, location and syndrome
   * - 0x214
     - CE_LOG1
     - RO
     - First correctable error, row and column
   * - 0x218
     - CE_COUNT
     - RO
     - Correctable errors
   * - 0x220
     - UE_LOG0
     - W1C, RO
     - First uncorrectable error, location and syndrome
   * - 0x224
     - UE_LOG1
     - RO
     - First uncorrectable error, row and column
   * - 0x228
     - UE_COUNT
     - RO
     - Uncorrectable errors
   * - 0x230
     - RD_SYNC_COUNT
     - RO
     - Losses of read synchronisation
   * - 0x300 + 8 p
     - PERF_LINESp
     - RO
     - Lines transferred by a port
   * - 0x304 + 8 p
     - PERF_HITSp
     - RO
     - Row hits of a hard port
   * - 0x340 + 4 r
     - PERF_BUSYr
     - RO
     - Data bus cycles used by a rank
   * - 0x350
     - PERF_CYCLES
     - RO
     - Core clock cycles
   * - 0x380 + 16 p + 4 t
     - MAX_LATp_t
     - RO
     - Largest latency of a hard port by request type
   * - 0x400 + 8 e
     - INITe_0
     - RW
     - Init table entry, word 0
   * - 0x404 + 8 e
     - INITe_1
     - RW
     - Init table entry, word 1

Offsets 0x050 to 0x05C within each port block, 0x00C, 0x018 to 0x01C,
0x02C to 0x03C, 0x1B4 to 0x1BC, 0x1C8 to 0x1CC, 0x1F8 to 0x1FC, 0x20C,
0x21C, 0x22C, 0x234 to 0x2FC, 0x354 to 0x37C and 0x600 upwards are unmapped.

The four-port build (PORTS=4, interface specification, section 1.1) has ports
0 to 3 only. The registers of ports 4 to 7 are unmapped in it: PORTp_CFG,
PORTp_WIN, PORTp_BANKS0 and PORTp_BANKS1 at 0x0C0 to 0x13C, PERF_LINESp and
PERF_HITSp at 0x320 to 0x33C, and MAX_LATp_t at 0x3C0 to 0x3FC. An access to
them completes with PSLVERR, a read returns zero and a write has no effect.
Ports 4 to 7 are therefore never enabled, and the commit checks of section 8.4
take ports 0 to 3 only. DECERR_LOG0.PORT bit 6 reads as zero.

8.3 Control and status
----------------------

8.3.1 ID (0x000)
~~~~~~~~~~~~~~~~

ID holds a constant that identifies the block and the version of its
register layout. This release is version 1.0.

.. list-table:: ID
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Bits
     - Name
     - Access
     - Reset
     - Description
   * - 31:16
     - BLOCK
     - RO
     - 0x5644
     - Block identifier, the characters "VD"
   * - 15:8
     - MAJOR
     - RO
     - 0x01
     - Major version
   * - 7:0
     - MINOR
     - RO
     - 0x00
     - Minor version

8.3.2 CTRL (0x004)
~~~~~~~~~~~~~~~~~~

CTRL starts the actions below. Several bits may be set in one write. SKIP_INIT
is then taken before COMMIT.

.. list-table:: CTRL
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Bits
     - Name
     - Access
     - Reset
     - Description
   * - 0
     - COMMIT
     - WO
     - 0
     - Start a commit of the shadow configuration (section 8.4). Ignored
       while STATUS.BUSY is set.
   * - 1
     - INIT_START
     - WO
     - 0
     - Start the init table player (section 8.9). Ignored while STATUS.BUSY,
       STATUS.INIT_BUSY or STATUS.INIT_DONE is set, and when SKIP_INIT is set
       in the same write.
   * - 2
     - SKIP_INIT
     - WO
     - 0
     - Declare the DRAM initialised (section 8.5). Ignored while STATUS.BUSY,
       STATUS.INIT_BUSY or STATUS.INIT_DONE is set.
   * - 3
     - CNT_CLEAR
     - WO
     - 0
     - Clear every counter and maximum latency register (section 8.8)
   * - 31:4
     - Reserved
     - RO
     - 0
     -

8.3.3 STATUS (0x008)
~~~~~~~~~~~~~~~~~~~~

STATUS shows the commit and init sequencers and the ranks that init left
with CKE low.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Bits
     - Name
     - Access
     - Reset
     - Description
   * - 0
     - BUSY
     - RO
     - 0
     - A commit is running, from the COMMIT write to its end
   * - 1
     - INIT_BUSY
     - RO
     - 0
     - The init player or the skip-init sequence is running
   * - 2
     - INIT_DONE
     - RO
     - 0
     - The DRAM is initialised, by the init player or by skip-init. Cleared
       only by a core reset.
   * - 3
     - STOP
     - RO
     - 0
     - The ports are stopped for a commit
   * - 7:4
     - CODE
     - RO
     - 0
     - Commit result (table in section 8.4). Reads 7 (busy) while BUSY is
       set, then the result of the commit that ended last.
   * - 11:8
     - CKE_LOW
     - RO
     - 0
     - Bit r is set once the init player has ended without raising CKE on
       rank r. Such a rank takes no refresh slot and no commit PREA.
       Skip-init raises CKE on every rank and leaves these bits clear.
       Cleared only by a core reset.
   * - 31:12
     - Reserved
     - RO
     - 0
     -

8.3.4 IRQ_STATUS (0x010) and IRQ_ENABLE (0x014)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

IRQ_STATUS records interrupt causes and IRQ_ENABLE has one enable per cause at
the same bit. irq_o is asserted one core cycle after any bit is set in both,
and stays asserted until every such bit is cleared or disabled. A cause that
occurs in the cycle of its W1C write stays set.

.. list-table:: IRQ_STATUS (W1C) and IRQ_ENABLE (RW)
   :header-rows: 1
   :widths: 12 16 10 14 48

   * - Bits
     - Name
     - Access
     - Reset
     - Set by
   * - 0
     - DECERR
     - W1C / RW
     - 0
     - A line rejected by an address map
   * - 1
     - ECC_CE
     - W1C / RW
     - 0
     - A correctable error while ECC.CE_IRQ_EN is set in the active
       configuration
   * - 2
     - ECC_UE
     - W1C / RW
     - 0
     - An uncorrectable error while ECC.UE_IRQ_EN is set in the active
       configuration
   * - 3
     - RD_SYNC
     - W1C / RW
     - 0
     - A loss of read synchronisation
   * - 4
     - COMMIT
     - W1C / RW
     - 0
     - The end of a commit, applied or refused
   * - 5
     - INIT
     - W1C / RW
     - 0
     - The end of the init player or of the skip-init sequence
   * - 31:6
     - Reserved
     - RO
     - 0
     -

8.4 Commit
----------

Every configuration register (offsets 0x020 to 0x1FC) has a shadow copy,
which is read and written over APB, and an active copy, which the controller
uses.
Both copies reset to zero, so every port is disabled until the first commit,
which is the normal way to start the controller. A write of CTRL.COMMIT runs
the steps below.

1. STATUS.BUSY is set and STATUS.CODE reads 7. Writes to configuration
   registers are refused with PSLVERR until BUSY clears, so the checked
   values are the ones that become active.
2. The shadow copy is checked. The check takes fewer than 50 core cycles.
   On a failure the commit ends with the code of the failing check and
   nothing else changes.
3. The ports are stopped (STATUS.STOP) and the controller waits until every
   port, the hard front end and the data path are idle. There is no time
   limit on this wait.
4. A commit written while the init player runs waits here for the player
   to end. If the player then leaves with cke low a rank that the shadow
   copy uses, the commit ends with CkeLow, the ports are released and
   nothing else changes.
5. If STATUS.INIT_DONE is set, a PREA is issued to every rank that is hard in
   the active configuration and whose STATUS.CKE_LOW bit is clear, one rank
   at a time in rank order, each waiting for the previous one to issue. A
   rank in a refresh slot with a scrub phase takes its PREA only after the
   phase ends (section 14.2).
6. The shadow copy is copied to the active copy in one core cycle and the
   ports are released in the same cycle.
7. STATUS.BUSY clears, STATUS.CODE reads 0 and IRQ_STATUS.COMMIT is set.

The checks are listed below. When several fail, the lowest code is reported.
Only enabled ports take part. The used entries of a hard port's bank table are
entries 0 to 2^BANKS_LOG2 - 1 (all 16 when BANKS_LOG2 is above 4). A port's
window is the aligned block of 2^SIZE_LOG2 bytes that section 5.1 decodes, so
two windows overlap when one holds the other. Window alignment is not
checked.

.. list-table:: Commit checks
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Refused when
   * - 1
     - Overlap
     - Two hard ports on the same rank have a bank in common among their used
       entries, the used entries of one hard port repeat a bank, or the
       windows of two hard ports overlap
   * - 2
     - BankGroups
     - A hard port has BANKS_LOG2 outside 2 to 4, or its used entries miss a
       bank group
   * - 3
     - RoleMismatch
     - A hard port names a rank whose RANK_HARD bit is clear, or a soft port
       is enabled and either RANK_BITS is 3 or one of RANK_TBL entries 0 to
       2^RANK_BITS - 1 names a rank whose RANK_HARD bit is set
   * - 4
     - TimingRel
     - CL is greater than CWL + RTR, or TPHY_WRLAT + TPHY_WRDATA is below 8
       or above 37 (section 9.7)
   * - 5
     - ScrubFit
     - REF_EN is set and, for some rank r, the refresh slot
       ceil(N_slot / 4) + PD_EN[r] T_wake of the interface specification,
       section 14.2, scrub lines included, is longer than W = floor(tREFI /
       32)
   * - 6
     - PdBudget
     - A rank with its RANK_HARD and PD_EN bits set has BOUND + E greater than
       BUDGET, where E is the power-down exit term T_pd of the interface
       specification, section 12.5: ceil((max(CKE, 9) + max(XP, 11) + 20) / 4),
       plus max(LP_WAKEUP_CYCLES + 2, 4) if LP_EN is set
   * - 7
     - Busy
     - Shown while a commit runs. A COMMIT write in that time is ignored.
   * - 8
     - CkeLow
     - A rank whose STATUS.CKE_LOW bit is set is used: its RANK_HARD bit is
       set, an enabled hard port names it, or a soft port is enabled and one
       of RANK_TBL entries 0 to 2^RANK_BITS - 1 names it

8.5 Skip-init
-------------

Firmware that finds the DRAM already initialised starts the controller with
CTRL.SKIP_INIT instead of the init player. The write sets STATUS.INIT_BUSY and
drives the DFI reset output high. A CKE-high command (power-down exit) is then
issued to every rank, one rank at a time from rank 0.
After the last one STATUS.INIT_BUSY clears, STATUS.INIT_DONE is set and
IRQ_STATUS.INIT is set. While the sequence issues a command to a rank, normal
traffic to that rank is held. A commit written during the sequence waits for
its end before its PREA step.

8.6 Configuration registers
---------------------------

Every field in this section is RW and resets to zero. A read returns the
shadow copy. Timing values are in nCK, bound and budget values in core
cycles.

8.6.1 RANK_ROLE (0x020)
~~~~~~~~~~~~~~~~~~~~~~~

RANK_ROLE gives each rank its role.

.. list-table:: RANK_ROLE
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 3:0
     - RANK_HARD
     - Bit r set: rank r is hard, clear: soft

8.6.2 SOFT_MAP0 (0x024) and SOFT_MAP1 (0x028)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft map gives the position of each DRAM address field within the line
offset of a soft port's address.

.. list-table:: SOFT_MAP0
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 5:0
     - COL_POS
     - Lowest line offset bit of the 7-bit line column
   * - 13:8
     - BG_POS
     - Lowest line offset bit of the bank group
   * - 21:16
     - BA_POS
     - Lowest line offset bit of the bank
   * - 29:24
     - RANK_POS
     - Lowest line offset bit of the rank select

.. list-table:: SOFT_MAP1
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 5:0
     - ROW_POS
     - Lowest line offset bit of the 17-bit row
   * - 9:8
     - RANK_BITS
     - Width of the rank select, 0 to 2
   * - 23:16
     - RANK_TBL
     - Soft rank for each rank select value n, in bits 2n + 17:2n + 16

8.6.3 Port registers (0x040 + 0x20 p)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has four registers. PORTp_CFG is given first.

.. list-table:: PORTp_CFG (0x040 + 0x20 p)
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 0
     - ENABLE
     - The port accepts traffic
   * - 1
     - HARD
     - The port is a hard requestor
   * - 5:4
     - RANK
     - Rank of a hard port
   * - 10:8
     - BANKS_LOG2
     - Used bank table entries of a hard port, 2^BANKS_LOG2
   * - 21:16
     - SIZE_LOG2
     - Window size, 2^SIZE_LOG2 bytes

The window base and the private bank table follow.

.. list-table:: PORTp_WIN, PORTp_BANKS0 and PORTp_BANKS1
   :header-rows: 1
   :widths: 22 12 20 46

   * - Register
     - Bits
     - Name
     - Description
   * - PORTp_WIN (0x044 + 0x20 p)
     - 19:0
     - BASE
     - Window base, address bits 39:20
   * - PORTp_BANKS0 (0x048 + 0x20 p)
     - 4n + 3:4n
     - BANKn
     - Table entry n (0 to 7) as {bank group, bank}
   * - PORTp_BANKS1 (0x04C + 0x20 p)
     - 4n + 3:4n
     - BANKn+8
     - Table entry n + 8 (n = 0 to 7) as {bank group, bank}

8.6.4 Timing set (0x140 + 4 k)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each timing value has its own register with the value in the low bits. The
index and width of each are given below. RTR is the number of idle nCK on the
data bus between bursts of two ranks, and RTW the read to write delay within a
rank.

.. list-table:: Timing registers
   :header-rows: 1
   :widths: 10 12 14 10 10 12 14 10

   * - k
     - Offset
     - Name
     - Bits
     - k
     - Offset
     - Name
     - Bits
   * - 0
     - 0x140
     - CL
     - 7:0
     - 15
     - 0x17C
     - RTW
     - 7:0
   * - 1
     - 0x144
     - CWL
     - 7:0
     - 16
     - 0x180
     - RTR
     - 7:0
   * - 2
     - 0x148
     - RCD
     - 7:0
     - 17
     - 0x184
     - RFC
     - 9:0
   * - 3
     - 0x14C
     - RP
     - 7:0
     - 18
     - 0x188
     - REFI
     - 15:0
   * - 4
     - 0x150
     - RAS
     - 7:0
     - 19
     - 0x18C
     - XP
     - 7:0
   * - 5
     - 0x154
     - RC
     - 7:0
     - 20
     - 0x190
     - CKE
     - 7:0
   * - 6
     - 0x158
     - RTP
     - 7:0
     - 21
     - 0x194
     - CKESR
     - 7:0
   * - 7
     - 0x15C
     - WR
     - 7:0
     - 22
     - 0x198
     - RDPDEN
     - 7:0
   * - 8
     - 0x160
     - CCD_S
     - 7:0
     - 23
     - 0x19C
     - WRPDEN
     - 7:0
   * - 9
     - 0x164
     - CCD_L
     - 7:0
     - 24
     - 0x1A0
     - XS
     - 10:0
   * - 10
     - 0x168
     - RRD_S
     - 7:0
     - 25
     - 0x1A4
     - XSDLL
     - 10:0
   * - 11
     - 0x16C
     - RRD_L
     - 7:0
     - 26
     - 0x1A8
     - MOD
     - 7:0
   * - 12
     - 0x170
     - FAW
     - 7:0
     - 27
     - 0x1AC
     - MRD
     - 7:0
   * - 13
     - 0x174
     - WTR_S
     - 7:0
     - 28
     - 0x1B0
     - ZQCS
     - 7:0
   * - 14
     - 0x178
     - WTR_L
     - 7:0
     -
     -
     -
     -

8.6.5 DFI0 (0x1C0) and DFI1 (0x1C4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DFI0 holds the PHY latencies in DFI PHY clocks and DFI1 the ODT maps.

.. list-table:: DFI0 and DFI1
   :header-rows: 1
   :widths: 12 12 20 56

   * - Register
     - Bits
     - Name
     - Description
   * - DFI0
     - 5:0
     - TPHY_WRLAT
     - Write command to dfi_wrdata_en
   * - DFI0
     - 11:8
     - TPHY_WRDATA
     - dfi_wrdata_en to dfi_wrdata
   * - DFI0
     - 21:16
     - TRDDATA_EN
     - Read command to dfi_rddata_en
   * - DFI0
     - 30:24
     - TPHY_RDLAT
     - Largest dfi_rddata_en to dfi_rddata_valid
   * - DFI1
     - 15:0
     - ODT_RD_MAP
     - Bits 4t + 3:4t give the ODT of each rank for a read of rank t
   * - DFI1
     - 31:16
     - ODT_WR_MAP
     - Bits 4t + 19:4t + 16 give the ODT of each rank for a write of rank t

8.6.6 REF (0x1D0)
~~~~~~~~~~~~~~~~~

REF holds the refresh, ZQ, scrub and update slot settings. SCRUB_EN and
SCRUB_COUNT lengthen the refresh slot of every rank and take part in the
ScrubFit check. In BUILD=min they have no effect.

.. list-table:: REF
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 0
     - REF_EN
     - Refresh enable
   * - 1
     - ZQ_EN
     - ZQCS enable
   * - 2
     - SCRUB_EN
     - Patrol scrub enable
   * - 7:4
     - SCRUB_COUNT
     - Lines scrubbed per refresh window
   * - 15:8
     - ZQ_INTERVAL
     - Refresh windows between two ZQCS
   * - 25:16
     - UPD_SLOT
     - Update slot length in core cycles
   * - 27:26
     - SCRUB_ROWS
     - Rows of the device walked by the scrubber, 2^(17 - SCRUB_ROWS)

8.6.7 PWR0 (0x1D4), PWR1 (0x1D8) and PWR2 (0x1DC)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The power registers hold the power-down, self-refresh and DFI low-power
settings. PD_EN, LP_EN and LP_WAKEUP_CYCLES also take part in the PdBudget
and ScrubFit checks.

.. list-table:: PWR0, PWR1 and PWR2
   :header-rows: 1
   :widths: 12 12 22 54

   * - Register
     - Bits
     - Name
     - Description
   * - PWR0
     - 3:0
     - PD_EN
     - Power-down enable per rank
   * - PWR0
     - 7:4
     - SR_EN
     - Self-refresh enable per rank
   * - PWR0
     - 11:8
     - SR_REQ
     - Self-refresh request per rank
   * - PWR0
     - 12
     - LP_EN
     - DFI low-power handshake enable
   * - PWR0
     - 19:16
     - LP_WAKEUP
     - dfi_lp_ctrl_wakeup value
   * - PWR0
     - 31:24
     - LP_WAKEUP_CYCLES
     - DFI low-power wakeup time in core cycles
   * - PWR1
     - 15:0
     - PD_IDLE
     - Idle cycles before power-down entry
   * - PWR2
     - 19:0
     - SR_IDLE
     - Idle cycles before self-refresh entry

8.6.8 HARD_BOUNDr (0x1E0 + 4 r)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

HARD_BOUNDr holds the firmware's latency bound of hard rank r and the budget
that the bound plus the power-down exit time must fit in.

.. list-table:: HARD_BOUNDr
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Description
   * - 15:0
     - BOUND
     - Latency bound in core cycles
   * - 31:16
     - BUDGET
     - Latency budget in core cycles

8.6.9 ECC (0x1F0) and SOFT (0x1F4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ECC selects the code and its interrupt sources. SOFT holds the soft scheduler
settings of section 16.3, which BUILD=min ignores.

.. list-table:: ECC and SOFT
   :header-rows: 1
   :widths: 12 12 20 56

   * - Register
     - Bits
     - Name
     - Description
   * - ECC
     - 0
     - ECC_EN
     - Check and correct read data
   * - ECC
     - 1
     - CE_IRQ_EN
     - Correctable errors set IRQ_STATUS.ECC_CE
   * - ECC
     - 2
     - UE_IRQ_EN
     - Uncorrectable errors set IRQ_STATUS.ECC_UE
   * - SOFT
     - 7:0
     - AGE_CAP
     - Younger lines that may take their first CAS before a waiting line
   * - SOFT
     - 12:8
     - WR_HIGH
     - Writes of a soft rank in the pool that start a drain, 0 for no
       write batching
   * - SOFT
     - 20:16
     - WR_LOW
     - Writes of a soft rank in the pool at which a drain ends
   * - SOFT
     - 31:24
     - QOS_AGE
     - Cycles after which a line gains one QoS level, 0 for no aging

8.7 Logs
--------

Each log holds the first event after it was last cleared. Writing 1 to its
VALID bit clears the log, and the next event is then captured. When several
address maps reject a line in the same cycle, the lowest port is logged. An
event in the cycle of the clearing write is captured.

.. list-table:: DECERR_LOG0 (0x200), DECERR_LOG1 (0x204) and DECERR_LOG2 (0x208)
   :header-rows: 1
   :widths: 14 10 14 10 52

   * - Register
     - Bits
     - Name
     - Access
     - Description
   * - DECERR_LOG0
     - 0
     - VALID
     - W1C
     - A rejection is logged
   * - DECERR_LOG0
     - 1
     - WRITE
     - RO
     - The line was a write
   * - DECERR_LOG0
     - 6:4
     - PORT
     - RO
     - Port of the line
   * - DECERR_LOG1
     - 31:0
     - ADDR_LO
     - RO
     - Byte address bits 31:0 of the line
   * - DECERR_LOG2
     - 7:0
     - ADDR_HI
     - RO
     - Byte address bits 39:32 of the line

The correctable error log (CE_LOG0 at 0x210, CE_LOG1 at 0x214) and the
uncorrectable error log (UE_LOG0 at 0x220, UE_LOG1 at 0x224) have the layout
below. The beat and syndrome are those of the event as section 7.1 gives.

.. list-table:: CE_LOG0, CE_LOG1, UE_LOG0 and UE_LOG1
   :header-rows: 1
   :widths: 14 10 14 10 52

   * - Register
     - Bits
     - Name
     - Access
     - Description
   * - LOG0
     - 0
     - VALID
     - W1C
     - An error is logged
   * - LOG0
     - 5:4
     - RANK
     - RO
     - Rank
   * - LOG0
     - 9:8
     - BG
     - RO
     - Bank group
   * - LOG0
     - 13:12
     - BA
     - RO
     - Bank
   * - LOG0
     - 18:16
     - BEAT
     - RO
     - Beat of the burst
   * - LOG0
     - 31:24
     - SYNDROME
     - RO
     - ECC syndrome
   * - LOG1
     - 16:0
     - ROW
     - RO
     - Row
   * - LOG1
     - 26:20
     - COL
     - RO
     - Column address bits 9:3

8.8 Counters
------------

Every counter is 32 bits wide, counts up by one per event, stops at
0xFFFFFFFF and is cleared by CTRL.CNT_CLEAR. An event in the clearing cycle is
not counted. PERF_LINESp and PERF_BUSYr count a CAS one cycle after its
decision (section 11.8), so for them the CAS decided in the cycle before the
clear is the one not counted. The counters and the events they count are
listed below.

.. list-table:: Counters
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Counts
   * - CE_COUNT (0x218)
     - Correctable error events
   * - UE_COUNT (0x228)
     - Uncorrectable error events
   * - RD_SYNC_COUNT (0x230)
     - Losses of read synchronisation
   * - PERF_LINESp (0x300 + 8 p)
     - Read and write CAS commands of port p, scrub accesses excluded. A
       partial write counts twice, for its read and its write.
   * - PERF_HITSp (0x304 + 8 p)
     - Completed hard requests of port p that found their row open (open
       read, open write and open partial write). A partial write whose RMW
       write is withdrawn is not counted.
   * - PERF_BUSYr (0x340 + 4 r)
     - Read and write CAS commands of rank r, scrub included. Each fills the
       data bus for one core cycle.
   * - PERF_CYCLES (0x350)
     - Core clock cycles

MAX_LATp_t holds, in bits 15:0, the largest latency of a completed hard
request of port p and type t, in core cycles as section 12.1 defines it. Types
are 0 for an open read, 1 for a close read, 2 for an open write and 3 for a
close write. Bits 31:16 read as zero. CTRL.CNT_CLEAR sets every MAX_LAT
register to zero.

8.9 Init table
--------------

The init table has 64 entries of two 32-bit words, at 0x400 + 8 e for word 0
and 0x404 + 8 e for word 1. It is stored in a RAM with no reset, so an entry
reads back undefined until it has been written. CTRL.INIT_START plays it, so
no mode register value is fixed in the controller.

8.9.1 Entry layout
~~~~~~~~~~~~~~~~~~

The fields of an entry are given below. Bits not listed are stored and read
back, and the player ignores them.

.. list-table:: INITe_0 (0x400 + 8 e) and INITe_1 (0x404 + 8 e)
   :header-rows: 1
   :widths: 14 10 14 62

   * - Register
     - Bits
     - Name
     - Description
   * - INITe_0
     - 2:0
     - OP
     - Operation of the entry (table below)
   * - INITe_0
     - 7:4
     - RANKS
     - Ranks that take the command, bit r for rank r
   * - INITe_0
     - 8
     - LEVEL
     - Value of the DFI reset output after a Reset entry
   * - INITe_0
     - 18:16
     - MR
     - Mode register of an MRS entry, 0 to 6
   * - INITe_1
     - 23:0
     - WAIT
     - Cycles of a Wait entry
   * - INITe_1
     - 13:0
     - VALUE
     - Mode register value of an MRS entry, driven on A13 to A0

The operations are listed below. A command entry with RANKS zero issues
nothing and is passed over.

.. list-table:: Operations
   :header-rows: 1
   :widths: 8 12 80

   * - OP
     - Name
     - Action
   * - 0
     - End
     - The table ends here
   * - 1
     - Wait
     - The next entry starts at least WAIT cycles later
   * - 2
     - Reset
     - The DFI reset output takes LEVEL
   * - 3
     - Cke
     - CKE rises on the ranks of RANKS (a power-down exit command)
   * - 4
     - Mrs
     - MRS to mode register MR with VALUE, BG0, BA1 and BA0 carrying MR
   * - 5
     - Zqcl
     - ZQCL
   * - 6
     - Prea
     - PREA
   * - 7
     - Ref
     - REF

8.9.2 Sequence
~~~~~~~~~~~~~~

The player first waits until dfi_init_complete is high, which ends the PHY's
own power-up initialisation. It then raises dfi_init_start and holds it until
dfi_init_complete has fallen and risen again. The PHY must answer
dfi_init_start in this way.

The entries are then played from entry 0, one at a time, up to the first End
entry or to the end of entry 63. A command entry issues its command to every
rank of RANKS, each through that rank's maintenance request, and the next
entry starts once every one of them has been issued. The arbiter spaces the
commands by the active timing set (tMRD, tMOD, tXP, tRFC), so the timing set
must be committed before CTRL.INIT_START. Intervals that the timing set does
not hold, such as the reset and CKE waits, tXPR, tZQinit and tDLLK, need Wait
entries. Every rank is held from INIT_START to the end of the sequence.

After the table the player lets its last command reach the DFI and samples
dfi_phymstr_req five cycles after the last entry ends. A PHY that trains the DRAM must
raise the request before this point, and the table should end with a Wait
entry long enough for it. When the request is up, the player issues PREA to
every rank that took a Cke entry. When dfi_phymstr_state_sel asks for
self-refresh, it then issues SRE to the same ranks. Once these commands are on
the DFI it raises dfi_phymstr_ack and holds it until the PHY drops its
request, and then issues SRX to the ranks it put into self-refresh. A request that asks for
self-refresh in BUILD=min is not acknowledged, and the sequence ends as if the
PHY had not asked. When the request is down, the handoff is left out. The
sequence ends with a PDX to every rank that the active configuration uses
and that no Cke entry raised (interface specification, section 14.7).

At the end STATUS.INIT_BUSY clears, STATUS.INIT_DONE is set and
IRQ_STATUS.INIT is set. While the player runs it reads the table itself, and
an APB access to the table is refused with PSLVERR. A commit written during
the sequence waits for its end before its PREA step.

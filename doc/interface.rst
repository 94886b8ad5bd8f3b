Quakertown-DDRC interface specification
=======================================

The controller drives one DDR5 RDIMM subchannel of 40 data-bus bits (32 data, 8 check) built from ten x4 devices
per rank, with two ranks of 32 banks each (8 bank groups of 4 banks). The core clock ``clk`` runs at exactly one
eighth of the DRAM command clock, so one core cycle holds eight DRAM clocks, called slots 0 to 7, and one BL16
burst. Every port except the APB port is synchronous to ``clk``. The APB port is synchronous to ``pclk``, which is
asynchronous to ``clk``.

This note states what is seen at the ports and registers. Where two requests can meet on one line, bank or
resource, it states the outcome, or states that the order is free. Timing figures are in DRAM clocks unless a
cycle count is named. A cycle is a ``clk`` cycle.

Ports
-----

Clocks and resets
~~~~~~~~~~~~~~~~~

========== ===== ===== ==============================================================
port       dir   width meaning
========== ===== ===== ==============================================================
clk        in    1     core clock, 1:8 to the DRAM command clock
rst_ni     in    1     core reset, active low, asynchronous assert
pclk       in    1     APB clock
prst_ni    in    1     APB reset, active low, asynchronous assert
========== ===== ===== ==============================================================

AXI4 slave
~~~~~~~~~~

Signal names are ``s_axi_`` followed by the AXI name. Only the signals below exist. AxLOCK, AxCACHE, AxPROT, AxQOS
and AxREGION are not present, and the controller behaves as if they were zero.

=============================================== ===== ===================================================
port                                            width meaning
=============================================== ===== ===================================================
awid, arid, bid, rid                            8     transaction ID
awaddr, araddr                                  40    byte address
awlen, arlen                                    8     beats minus one, must be 0
awsize, arsize                                  3     must be 6 (64 bytes)
awburst, arburst                                2     INCR or FIXED
awuser, aruser                                  4     partition ID
wdata, rdata                                    512   one 64-byte line
wstrb                                           64    byte enables
wlast, rlast                                    1     last beat
bresp, rresp                                    2     OKAY, SLVERR or DECERR
valid and ready of each channel                 1
=============================================== ===== ===================================================

ARREADY, AWREADY and WREADY are driven from flops, gated only by the core's copy of CTRL.ENABLE, so no path runs
from an input port to them. They are low while the core is in reset, until STATUS.INIT_DONE is set after
CTRL.ENABLE, and while ENABLE is clear (see Enable and bring-up).

Partition ready outputs
~~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ==========================================================================
port            width meaning
=============== ===== ==========================================================================
rd_part_ready   16    bit p set: the next AR of partition p will be accepted
wr_part_ready   16    bit p set: the next AW and W of partition p will be accepted
=============== ===== ==========================================================================

Both vectors come from flops. A set bit is a promise. If bit p is set in cycle n and the master presents a request
of partition p in cycle n, the request is accepted in cycle n and takes its queue entry in the same cycle, so it
never waits at the head of its channel. For a write, the request is AW together with its first W beat. The promise
covers exactly one request per channel per cycle. A set bit in either vector means that the channel's ready
outputs are high in that cycle.

A request presented while its partition's bit is clear is still accepted whenever the channel's ready outputs are
high. It is then held at the head of its channel until its partition has room, and the channel accepts no other
request until it has left. The held request takes its entry in the first cycle in which its partition's bit could
have been set, and the channel's ready outputs rise again in the next cycle. The mesh is expected to present only
requests whose bit is set, so that a full or capped partition cannot block the others.

APB4 slave
~~~~~~~~~~

Signal names are ``s_apb_`` followed by the APB name: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12 bits),
``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3, ignored), ``prdata`` (32), ``pready`` and ``pslverr``. Every access
takes several ``pclk`` cycles, because it crosses to the core domain and back.

PHY slot interface
~~~~~~~~~~~~~~~~~~

================= ===== ====================================================================
port              width meaning
================= ===== ====================================================================
phy_ready         1     input; commands may go out in cycle n only if it was high in cycle n-1
phy_cmd_valid     4     one bit per lane
phy_cmd_slot      12    3 bits per lane, the DRAM clock of the command within the cycle
phy_cmd_code      16    4 bits per lane, command code
phy_cmd_rank      4     1 bit per lane
phy_cmd_bg        12    3 bits per lane, bank group
phy_cmd_ba        8     2 bits per lane, bank within the group
phy_cmd_row       64    16 bits per lane
phy_cmd_col       44    11 bits per lane, DRAM column address, low 4 bits zero
phy_cmd_ap        4     1 bit per lane, auto-precharge on RD or WR
phy_wrdata_valid  1     a write burst is launched in this cycle
phy_wrdata_slot   3     DRAM clock within the cycle at which the burst starts
phy_wrdata        640   16 beats of 40 bits
phy_rddata_valid  1     input; a read burst arrives in this cycle
phy_rddata        640   input; 16 beats of 40 bits
irq               1     level interrupt, high while any enabled interrupt status bit is set
================= ===== ====================================================================

Field k of a lane vector is bits ``[k*W +: W]`` for a field of width W. Lane 0 carries column commands, lanes 1 and
2 carry ACT and PRE, and lane 3 carries PREab, PREsb, REF and RFM. Every output comes from a flop.

Command codes:

===== ======= ===============================================
code  name    meaning
===== ======= ===============================================
0     NOP     no command (valid is low)
1     ACT     activate row of rank, bank group, bank
2     RD      read a burst, auto-precharge when ap is set
3     WR      write a burst, auto-precharge when ap is set
4     PRE     precharge one bank
5     PREab   precharge every bank of the rank
6     PREsb   precharge bank ba in every bank group of the rank
7     REFab   all-bank refresh of the rank
8     REFsb   refresh bank ba in every bank group of the rank
9     RFMab   all-bank refresh management
10    RFMsb   same-bank refresh management
===== ======= ===============================================

Command and data timing
-----------------------

A command with slot s shown in cycle n is at DRAM clock 8n + s. ACT, RD and WR occupy two clocks, 8n + s and
8n + s + 1, so a command at slot 7 also occupies slot 0 of cycle n + 1. PRE, PREab, PREsb, REF and RFM occupy one
clock. No two commands ever occupy the same clock.

The burst of a WR at clock c starts at clock c + CWL. Its data is presented with ``phy_wrdata_valid`` in the cycle
holding that clock, cycle n + floor((s + CWL) / 8), with ``phy_wrdata_slot`` = (s + CWL) mod 8.

The burst of an RD at clock c starts on the DRAM pins at c + CL. The PHY returns it with ``phy_rddata_valid`` in
cycle n + floor((s + CL) / 8) + PHY_RD_LAT exactly, and bursts return in RD order. A burst that arrives in a cycle
where none is due, or a due cycle that passes without one, is a fatal PHY error.

Burst layout and code
~~~~~~~~~~~~~~~~~~~~~

Beat b (0 to 15) is bits ``[40b+39:40b]`` of a burst. Within a beat, device d (0 to 7) drives bits
``[4d+3:4d]`` (DQ), device 8 drives ``[35:32]`` and device 9 drives ``[39:36]`` (CB). Line byte j (bits
``[8j+7:8j]`` of ``wdata`` and ``rdata``) is written as j = 8k + d, the data symbol of device d in codeword k. Its low
nibble is carried in beat 2k and its high nibble in beat 2k + 1. A line is therefore eight codewords, and each
codeword takes exactly one symbol from each device.

Each codeword is RS(10,8) over GF(2^8) with primitive polynomial x^8 + x^4 + x^3 + x^2 + 1 and alpha = 0x02. The
code is systematic with roots alpha^1 and alpha^2. Written as c(x) = sum of c_i x^i, the symbol of data device d is
c_(9-d), device 8 holds c_1 and device 9 holds c_0. The generator polynomial is x^2 + 0x06 x + 0x08. This is
``galois.ReedSolomon(255, 253)`` shortened to ten symbols: encoding the message [device 0, ..., device 7] gives the
codeword [device 0, ..., device 9].

We decode with S1 = c(alpha) and S2 = c(alpha^2). A codeword with both syndromes zero is clean. Position p matches
when S1 is nonzero and S2 = S1 alpha^p. The error is then in device 9 - p with value S1 alpha^-p. A line is
uncorrectable when any codeword has a nonzero syndrome that matches no position, or when two codewords correct
different devices. A line is corrected when at least one codeword was corrected and the line is not uncorrectable.
Any single-device error, whatever its pattern, is therefore corrected and reported with that device.

A poisoned line is written with every codeword's device 8 symbol XORed with 0x01 and its device 9 symbol XORed
with 0x02. Its syndromes are S1 = 0 and S2 nonzero in every codeword, so it always reads as uncorrectable.

Address map
-----------

A request addresses one 64-byte line. The line address la is ``axaddr[34:6]``. With R = ADDR_MAP.ROW_BITS (10 to
16) and T = ADDR_MAP.TWO_RANKS, the raw fields are:

================ =========================================
field            bits of la
================ =========================================
bank group       la[2:0]
column           la[9:3]
bank             la[11:10]
row              la[11+R:12], upper row bits zero
rank             la[12+R] when T is 1, else 0
================ =========================================

Each bank-group bit, bank bit and the rank bit is then XORed with the parity of the row ANDed with its hash mask
(HASH registers). The rank hash applies only when T is 1. The map is one to one. The capacity is 2^(12 + R + T)
lines, and an address at or past it, or with any of ``axaddr[39:35]`` set, is out of range. The DRAM column address
on ``phy_cmd_col`` is the column field shifted left by 4.

Transactions
------------

Reads
~~~~~

An AR is accepted in every cycle in which ARREADY is high. ARREADY is high while the core is enabled and no read is
held at the head of the channel. A read takes a return-buffer entry, and a read entry of its partition, when its
partition's bit of ``rd_part_ready`` allows it, and is otherwise held as described under the partition ready
outputs. An error read takes a return-buffer entry like any other read, but it needs no DRAM time, so a capped or
ACT-limited partition may still place one (see Partition reserves). A read returns one R beat with RLAST set.
Reads with the same ID return in AR order. Reads with different IDs may return in any order.

Writes
~~~~~~

AWREADY and WREADY rise together. When the master presents AW and the first W beat of a write in the same cycle
while they are high, both are accepted in that cycle. If only one of them is presented, it is accepted and held, its
own ready output falls, and the other channel stays ready until the partner arrives. The two then form one write,
which takes its entry or is held as described under the partition ready outputs. During the remaining W beats of
an error write with AxLEN above 0, WREADY is high and AWREADY is low.

A write whose WSTRB is all ones replaces the line. A write with any other nonzero WSTRB replaces only the enabled
bytes. A write with an all-zero WSTRB has no memory effect and completes with OKAY. Writes are posted. The B
response of a write is sent once the write is visible to every later read. B responses are sent in acceptance
order, whatever their IDs.

Outcome where requests meet on one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A read returns the line as it stands after every write whose B handshake happened before the read's AR
  handshake.
- For each write accepted after the read's AR handshake, the read returns the line either with or without that
  write, never with part of it. The choice is free for each such write.
- Two reads with the same ID to one line never see the line go back in time. The later read returns every write
  that the earlier one returned.
- Writes to one line take effect in acceptance order. Partial writes merge byte by byte.
- Every accepted write reaches the DRAM or is overwritten in full by a later write to the same line. No write is
  lost and none is applied twice. The only exception is a fatal PHY error (see Errors).

Errors
~~~~~~

=============================================== =========================================================
case                                            outcome
=============================================== =========================================================
AxLEN not 0, AxSIZE not 6, AxBURST WRAP,        SLVERR. A write takes AxLEN + 1 W beats and gives one B.
address not 64-byte aligned                     A read gives AxLEN + 1 R beats, RLAST on the last. No
                                                memory access.
address out of range                            DECERR with the same beat counts. No memory access.
uncorrectable host read                         SLVERR, with the data as read, uncorrected
uncorrectable read-modify-write fill            the line is written poisoned, and later reads of it give
                                                SLVERR until one write, or writes merged into one queue
                                                entry, cover every byte of the line. Partial writes that
                                                land in separate entries leave it poisoned.
                                                INT_STATUS.POISONED_FILL is set. A fill whose entry was
                                                covered by host bytes before it returned poisons nothing
                                                and does not set POISONED_FILL.
fatal PHY error                                 STATUS.PHY_FATAL set until core reset, and
                                                INT_STATUS.PHY_FATAL set. No further command is issued,
                                                but a WR issued before the error still has its data
                                                launched at CWL.
                                                Every R beat from then on carries SLVERR. Reads in flight
                                                complete, and so does every read without an issued RD,
                                                every read waiting on a write entry and every read
                                                accepted later, in AR order per ID. Writes not yet
                                                written to the DRAM are lost, and their queue entries are
                                                freed without a WR, so the ready bits keep working. A
                                                write accepted after the error, or waiting at the head of
                                                the write channel when it occurs, completes with SLVERR
                                                and takes no queue entry. Fills cut short by the error do
                                                not set INT_STATUS.POISONED_FILL.
APB unmapped address, pstrb not 4'b1111 on a    PSLVERR, no effect
write, timing or address-map write while
CTRL.ENABLE or STATUS.INIT_DONE is set, CL or
CWL out of range, SCHED_WM field out of range,
ROW_BITS outside 10 to 16, PART_CFG with
CEIL_PCT or ACT_LIMIT 0
APB access while the core stays in reset for    PSLVERR
16 ``pclk`` cycles
=============================================== =========================================================

Every uncorrectable read, host or fill, raises INT_STATUS.UE and is counted and logged as described under the
error log. A corrected read is counted and logged, and it raises INT_STATUS.CE_THRESHOLD when its count reaches
ECC_CE_THRESHOLD.

Registers
---------

Registers are 32 bits wide at word-aligned offsets. Reserved bits read as zero and ignore writes. Unlisted offsets
give PSLVERR. The C header ``sw/qdc_regs.h`` gives the same offsets and fields.

========== ================= ====== ===============================================================
offset     name              access fields
========== ================= ====== ===============================================================
0x000      CTRL              RW     [0] ENABLE, [1] AUTO_PRECHARGE, [2] REF_SAME_BANK, [3] RFM_ALL_BANK
0x004      STATUS            RO     [0] INIT_DONE, [1] PHY_FATAL, [2] COMMIT_REFUSED, [3] COMMIT_PENDING
0x008      VERSION           RO     0x00010000
0x00C      INT_STATUS        W1C    [0] UE, [1] CE_THRESHOLD, [2] POISONED_FILL, [3] PHY_FATAL
0x010      INT_ENABLE        RW     same bits as INT_STATUS
0x020      TIM_ACT           RW*    [7:0] tRCD, [15:8] tRP, [23:16] tRAS, [31:24] tRC
0x024      TIM_CAS           RW*    [7:0] CL, [15:8] CWL, [23:16] tWR, [31:24] tRTP
0x028      TIM_CCD           RW*    [7:0] tCCD_S, [15:8] tCCD_L, [23:16] tRRD_S, [31:24] tRRD_L
0x02C      TIM_TURN          RW*    [7:0] tFAW, [15:8] tWTR_S, [23:16] tWTR_L, [31:24] tRTW
0x030      TIM_MISC          RW*    [7:0] tRTRS, [15:8] tPPD, [19:16] PHY_RD_LAT (cycles)
0x034      TIM_RFC           RW*    [11:0] tRFC, [27:16] tRFCsb
0x038      TIM_REFI          RW*    [15:0] tREFI
0x040      ADDR_MAP          RW*    [4:0] ROW_BITS, [8] TWO_RANKS
0x044      HASH_BG01         RW*    [15:0] bank-group bit 0 mask, [31:16] bank-group bit 1 mask
0x048      HASH_BG2_BA0      RW*    [15:0] bank-group bit 2 mask, [31:16] bank bit 0 mask
0x04C      HASH_BA1_RANK     RW*    [15:0] bank bit 1 mask, [31:16] rank mask
0x050      SCHED_WM          RW     [6:0] WM_HIGH, [14:8] WM_LOW, [22:16] MIN_WR_BATCH
0x054      SCHED_PAGE        RW     [5:0] HIT_CAP, [15:8] IDLE_TIMEOUT (cycles)
0x060      REF_CFG           RW     [2:0] POSTPONE_MAX, [6:4] PULLIN_MAX
0x064      RH_CFG            RW*    [13:0] RH_THRESHOLD
0x06C      ACCT_LAG          RW     [15:0] LAG (4,096 virtual-time units), 0 turns the hold off
0x070      ACCT_WINDOW       RW     [19:0] WINDOW_LEN (cycles)
0x074      ACCT_ACT_WINDOW   RW     [19:0] ACT window (cycles)
0x078      ACCT_COST         RW     [7:0] ACT_COST, [15:8] PRE_COST
0x07C      PART_COMMIT       RW     [0] COMMIT, reads 1 while a commit is pending
0x080+4p   PART_CFG[p]       RW     [3:0] WEIGHT, [10:4] FLOOR_PCT, [17:11] CEIL_PCT, [23:18] RESERVE,
                                    [31:24] ACT_LIMIT
0x100      ECC_CE_COUNT      RO     [15:0] corrected reads, saturating at 65,535
0x104      ECC_UE_COUNT      RO     [15:0] uncorrectable reads, saturating at 65,535
0x108      ECC_CE_THRESHOLD  RW     [15:0] THRESHOLD, 0 disables INT_STATUS.CE_THRESHOLD
0x10C      ECC_LOG_CLEAR     WO     [0] CE_COUNT, [1] UE_COUNT, [2] CE_LOG, [3] UE_LOG, write 1 to clear
0x110      ECC_CE_ADDR       RO     DRAM address of the last corrected line (see below)
0x114      ECC_CE_INFO       RO     [0] VALID, [2:1] SOURCE, [7:4] DEVICE, [31:16] SYNDROME
0x118      ECC_UE_ADDR       RO     DRAM address of the first uncorrectable line
0x11C      ECC_UE_INFO       RO     [0] VALID, [2:1] SOURCE, [3] OVERFLOW, [4] LOST, [31:16] SYNDROME
0x120      SCRUB_CTRL        RW     [0] ENABLE
0x124      SCRUB_INTERVAL    RW     [23:0] INTERVAL (cycles)
0x128      SCRUB_POS         RW     [28:0] LINE, line address of the next scrub read
0x12C      SCRUB_PASSES      RO     [15:0] walks wrapped to line 0, wrapping at 65,536
0x200      PERF_CTRL         WO     [0] CLEAR, write 1 to clear every counter
0x400+64p  PERF[p][c]        RW     counter c (0 to 4) of partition p, low half at +8c, high half at +8c+4
0x428+64p  PERF[p][5]        RO     MAX_RD_LAT of partition p, low half at +0x28, high half at +0x2C
========== ================= ====== ===============================================================

RW* registers take writes only while CTRL.ENABLE and STATUS.INIT_DONE are both low. CL must lie in 32 to 80 and CWL in 32 to 72.

A SCHED_WM write is legal only when WM_HIGH lies in 1 to 63 (the write side's host entries), WM_LOW is below
WM_HIGH and MIN_WR_BATCH is at most WM_HIGH - WM_LOW, the longest batch the watermarks allow. A larger WM_HIGH
could never be reached, and a larger MIN_WR_BATCH could never be met.

Reset values are the DDR5-5200 timing of a 16 Gb x4 device (CL 42, CWL 40, tRCD 42, tRP 42, tRAS 84, tRC 126,
tWR 78, tRTP 20, tCCD_S 8, tCCD_L 13, tRRD_S 8, tRRD_L 13, tFAW 32, tWTR_S 7, tWTR_L 26, tRFC 767, tRFCsb 338,
tREFI 10140) with tRTW 14, tRTRS 2, tPPD 2 and PHY_RD_LAT 2. ROW_BITS resets to 16 and TWO_RANKS to 1, with every
hash mask zero. WM_HIGH resets to 40, WM_LOW to 16, MIN_WR_BATCH to 8, HIT_CAP to 16 and IDLE_TIMEOUT to 32.
POSTPONE_MAX resets to 4, PULLIN_MAX to 0 and RH_THRESHOLD to 4096. WINDOW_LEN resets to 20,000 cycles, the ACT
window to 128 cycles, ACT_COST and PRE_COST to 8, and LAG to 512. Each PART_CFG resets to weight 1, floor 0, ceiling 100, reserve
0 and ACT limit 255.

WO registers read as zero. Every register above 0x0FC resets to zero. Writes to RO registers, MAX_RD_LAT words
included, give PSLVERR. Counter words with c above 5 and offsets 0x130 to 0x1FC, 0x204 to 0x3FC and from 0x800 give
PSLVERR on any access.

PART_CFG writes go to staged copies. CEIL_PCT must lie in 1 to 127 and ACT_LIMIT in 1 to 255. A PART_CFG write with
either field 0 gives PSLVERR with no effect, and the staged copy keeps its value. Writing 1 to PART_COMMIT applies
every staged value together at the next accounting-window boundary, as the staged copies stand at that boundary, so
writes made after the PART_COMMIT write and before the boundary are applied too. Values written before the first
window starts apply at its start without a commit, which is how the bring-up sequence configures the partitions. A
commit whose reserves add up to more than 60, or in which any partition's FLOOR_PCT is above its CEIL_PCT, is
discarded and sets STATUS.COMMIT_REFUSED, which the next successful commit clears.

Partition reserves
~~~~~~~~~~~~~~~~~~

The read side has 60 host entries and the write side 63. For each side, partition p holds occ(p) entries: a read
from the cycle it takes its entry to its R handshake, a write from the cycle it takes its entry until that entry is
freed, or until it has merged into an older entry of the same line. A write entry is freed once its data has been
read for the WR and every read forwarded from it has taken its data, and at most one write entry is freed a cycle.
After a fatal PHY error a write also leaves when its entry is freed without a WR. The shared pool is the entry count
less the sum over every partition of max(occ(p), RESERVE(p)). It is a signed count, and a commit that raises a
reserve under full occupancy can drive it negative. Requests taken in the cycle a commit takes effect and in the next
one were granted on the old reserves, and they count as occupancy at the commit. Apart from such a commit, the pool
never goes negative. Bit p of the ready vector is set when an entry is free and either occ(p) < RESERVE(p), or the
pool is positive and partition p is neither capped nor ACT-limited. A capped or ACT-limited partition therefore
lives on its reserve alone. Every bit of ``wr_part_ready`` is also clear while every B response slot is taken,
while a write waits in the front end's two-entry install stage (the write queue takes no install in a cycle in which
it merges a fill), and during the remaining W beats of an error write.

An error read (SLVERR or DECERR) counts in occ(p) like any other read, from the cycle it takes its entry to its R
handshake. Because it needs no DRAM time, it is taken when occ(p) < RESERVE(p) or the pool is positive, whether or
not partition p is capped or ACT-limited. Error reads of one partition therefore cannot take the entries that other
partitions' reserves hold, even while they wait behind a stuck read of their ID. An error write takes no write entry
and needs only a B response slot.

The bits are registered. Bit p in cycle n + 1 counts the request taken in cycle n. A request taken when occ(p) is
at least RESERVE(p) raises max(occ(p), RESERVE(p)) and counts against the pool, so a bit set by the pool stays set
only while one more request still fits. A request taken below its partition's reserve leaves the pool as it was
and clears no other partition's bit. An entry freed in cycle n shows in the bits by cycle n + 3. After a
fatal PHY error, writes take no entries, and every bit of ``wr_part_ready`` is set while a B response slot is free and
the write channel is ready. Reads still take entries and count in occ(p) until their R handshake, but none needs the
DRAM, so bit p of ``rd_part_ready`` is set when an entry is free and either occ(p) < RESERVE(p) or the pool is
positive, whatever the cap and ACT limit of partition p. Every read completes within a bounded time after the
error, so the bits keep working.

Timing rules
------------

The controller never issues a command that breaks one of these rules, for the values in the timing registers.
Clocks are DRAM clocks, and a command's clock is its first clock. The command phases behind the rules (row active,
column read and write, precharge, refresh and read with auto-precharge) are those of the article "Detailed timing
analysis of SDRAM operations", sections 3 to 9. Its DDR3-era figures and additive latency do not apply here.

Per bank:

- ACT to RD or WR at least tRCD. ACT to PRE at least tRAS. ACT to ACT at least tRC. PRE to ACT at least tRP.
- RD to PRE at least tRTP. WR to PRE at least CWL + 8 + tWR.
- RD with auto-precharge precharges at max(RD + tRTP, ACT + tRAS, W + CWL + 8 + tWR), where W is the last WR to the
  open row, if any. WR with auto-precharge precharges at max(WR + CWL + 8 + tWR, ACT + tRAS). The next ACT to the
  bank follows at least tRP later.
- RD and WR go only to an open bank and name its open row. ACT goes only to a closed bank.

Per rank:

- ACT to ACT of another bank at least tRRD_L in the same bank group, tRRD_S otherwise.
- At most four ACTs in any window of tFAW clocks.
- RD to RD and WR to WR at least tCCD_L in the same bank group, tCCD_S otherwise.
- WR to RD at least CWL + 8 + tWTR_L in the same bank group, CWL + 8 + tWTR_S otherwise.
- RD to WR at least tRTW.
- PRE, PREab and PREsb to the next of them at least tPPD.
- REFab only when every bank of the rank has been closed for tRP. Nothing is issued to the rank for tRFC after it.
- REFsb only when bank ba of every bank group has been closed for tRP. Nothing is issued to those banks for tRFCsb.
- RFMab and RFMsb follow the rules of REFab and REFsb.
- PREab and PREsb respect tRAS, tRTP and write recovery of every bank they close.

Data bus, across ranks:

- A read burst occupies clocks RD + CL to RD + CL + 7, a write burst WR + CWL to WR + CWL + 7.
- Bursts never overlap. Two consecutive bursts of different ranks leave at least tRTRS idle clocks between them.

Refresh:

- Each rank or bank set receives its refreshes within the bounds given under Refresh and row hammer.
- No row is activated more than RH_THRESHOLD times between two mitigations of its bank.

Order at the interface
~~~~~~~~~~~~~~~~~~~~~~

Commands to different banks may be issued in any order. Read and write bursts follow their commands in command
order. The controller may reorder requests of different lines freely, within the outcome rules above.

Scheduling
----------

Requests are served first-ready and oldest-first within the partition order of Partition accounting. The rules below
are visible at the slot interface, and tests may rely on them.

- In open-page mode (CTRL.AUTO_PRECHARGE clear) a bank's row is closed once IDLE_TIMEOUT cycles pass with no column
  command to it and no queued request for that row or, unless the cap or ACT limit holds it (see Partition accounting),
  for another row of the bank. Such a request closes the row with its own PRE, in its own direction, and that PRE is
  charged to it (see Partition accounting). The precharge is decided from the queues a few cycles before it issues, so a
  request accepted in the 6 cycles before the PRE does not keep the row open. A read counts from its AR handshake and a
  write from the later of its AW and first W handshakes. A request held at the head of its channel counts from the cycle
  it takes its entry. In auto-precharge mode a RD or WR carries auto-precharge when no other queued request targets the
  same row.
- Two kinds of write are seen later. A write that waits in the front end's install stage, which happens only in
  cycles in which the write queue merges a fill, adds one cycle to the 6 for each cycle it waits there. A partial
  write that takes a new entry is seen only through its fill read. Its figure is 7 cycles when the fill is queued at
  once, and it grows by each cycle the fill waits behind other fills or while its partition is capped or ACT-limited.
- Once HIT_CAP column commands in a row have gone to a bank's open row while an older request for another row of
  that bank waited, the bank takes no further column command until it has been precharged. A column command that
  was chosen but could not issue in its cycle counts as well, so a streak can end before HIT_CAP. A request that
  the cap or ACT limit holds cannot take its PRE, so it does not count as a waiting request here. HIT_CAP must lie
  in 1 to 63.
- Writes drain in batches. A batch starts when the writes that can make progress reach WM_HIGH, when no read can be
  served, or when a read waits on a write entry whose older entry of the same line has not yet sent its WR. A read that
  depends on an unsent write therefore never waits behind read traffic. While reads wait, a batch at WM_HIGH starts only
  once WM_HIGH - WM_LOW RDs have gone since CTRL.ENABLE was set or since the last batch ended, so a saturating write
  stream still leaves the reads a share of the bus. Writes below WM_HIGH start a batch once 2 x WM_HIGH RDs have gone
  since then, so they never wait for good behind a saturating read stream. A read or write that the cap or ACT limit
  holds cannot be served and keeps neither direction. A write can make progress unless an older write to its line has
  not yet sent its WR, its partition is capped, or its partition is ACT-limited while the write's row is not open or its
  data is not yet complete.
- While reads wait, a batch ends at WM_LOW or after WM_HIGH - WM_LOW WRs. A batch started after 2 x WM_HIGH RDs
  does not end at WM_LOW. A batch also ends when no write can be picked, or when a read of an urgent partition
  waits once the batch has sent its minimum.
- The minimum is MIN_WR_BATCH WRs for a batch started at WM_HIGH or after 2 x WM_HIGH RDs, and one WR for any other
  batch or when MIN_WR_BATCH is 0. A waiting read of an urgent partition neither ends a batch nor holds back its
  WRs before the minimum has gone.
- While a read waits on a write entry whose older entry of the same line has not yet sent its WR, the batch does
  not end for an urgent read, so it sends the WR that the read needs.
- During a write batch the reads of urgent partitions still take their PREs and ACTs, so that such a read's row is
  open when the batch ends. Such a PRE waits while write hits to the bank's open row are queued, as a write's PRE
  does.
- A write whose WR was chosen before its partition was capped still gets that WR, even if it could not issue at
  once. A read that waits on the write's line therefore never waits for the end of the window.

Row misses
~~~~~~~~~~

A row miss is granted to one request as a whole, so that its PRE, ACT and column command serve that request. We
call the request the owner of the grant.

- When the PRE of a request's row miss issues, the bank's next ACT is reserved for that request. No other request's
  ACT and no scrub ACT goes to a reserved bank. The reserved ACT may go in either direction, and the lag hold of
  Partition accounting does not hold it. While it waits it goes ahead of every unreserved ACT in at least every
  second cycle.
- When a request's ACT issues, its row is protected. No other request's PRE and no idle-timeout precharge closes a
  protected row before a column command goes to the bank.

A reservation ends when the first of these occurs:

- its ACT issues,
- the request stops waiting for a DRAM command (a withdrawn fill, or an entry completed without commands after a
  fatal PHY error),
- a refresh or RFM stops ACTs to the bank,
- the scheduler is in read mode, for a write's reservation,
- 48 to 64 cycles have passed since the PRE issued.

A protection ends when the first of these occurs:

- a column command issues to the bank,
- the bank is precharged, by a PRE, PREab or PREsb,
- the request stops waiting for a DRAM command,
- a refresh or RFM stops column commands to the bank,
- the scheduler is in read mode, for a write's row,
- 48 to 64 cycles have passed since the ACT issued.

A cap or ACT limit ends no grant. The charge of the owner's own PRE or ACT can reach its partition's ceiling, and
the owner's ACT and column command then still issue and are charged, so a row miss once started always completes
(see Partition accounting for the bounds).

A request's PRE may close a protected row in three cases, because nothing else could then drain the queues or
serve the bank: while write mode is forced, while every request of the current direction that is not capped is a
row miss on a protected bank, and once the bank's hit streak has reached HIT_CAP. A read of an urgent partition
(see Partition accounting) may also close a row protected for a read of a partition that is not urgent. The PREab,
PREsb, REFab, REFsb, RFMab and RFMsb of the maintenance lane never wait on a grant.

Every grant therefore ends within 64 cycles of the command that started it, and a request waits on grants of other
requests to its bank for at most 64 cycles at a time. Clearing CTRL.ENABLE ends no grant, because accepted
requests are still scheduled until they complete. Scrub requests and idle-timeout precharges take no grants.


Partition accounting
--------------------

Every command on the column and row lanes is charged to the partition of the request behind it. A RD or WR costs
8 DRAM clocks, an ACT costs ACCT_COST.ACT_COST and a PRE that a request's row miss forces costs ACCT_COST.PRE_COST.
The PRE is charged when it issues, to the request whose row it closes the bank for. That request owns the bank's
next ACT under Row misses of Scheduling, so the PRE, the ACT and the first column command of the new row go to one
partition unless the reservation ends first.
A fill read is charged to the partition of the write it fills. Idle-timeout precharges, the commands of scrub reads
and of the scrub write-back, and every command on the maintenance lane are charged to no partition. A partition's
DRAM time over a stretch of cycles is the sum of its charges.

Accounting runs in windows of ACCT_WINDOW.WINDOW_LEN cycles. The first window starts in the cycle after
STATUS.INIT_DONE rises, and windows follow back to back. A partition's usage is its DRAM time since the start of the
current window. Staged PART_CFG values, WINDOW_LEN, the ACT window, both costs and LAG take effect together at a
window boundary, so a window always runs under one configuration. WINDOW_LEN must lie in 256 to 1,048,575 and the ACT
window in 16 to 1,048,575, and a write outside these ranges gives PSLVERR with no effect.

A partition is backlogged while at least one of its requests waits for a DRAM command. The partitions are served in
this order:

#. Urgent partitions. Partition p is urgent while it is backlogged, neither capped nor activation-limited, and
   100 x usage < FLOOR_PCT(p) x 8 x c, where c is the number of cycles elapsed in the window.
#. Every other partition that is not capped.

Requests that the cap and the ACT limit do not hold (see below) are served in their partition's place. Within each
class, partitions are served in proportion to WEIGHT (a weight of 0 counts as 1). We keep a virtual time per
partition that advances by each charge times round(4096 / WEIGHT), and serve the smallest virtual time first, with
ties going to the lower partition number.

A partition is contending while it is neither capped nor activation-limited and has a request that waits for a DRAM
command in the current direction of Scheduling: a read in read mode, a write in write mode, or a fill read in either.
Requests that wait on an older request of their line have no DRAM command to wait for and do not count, and neither
do requests to a bank set that is closed for a refresh or an RFM. Vmin is the smallest virtual time among contending
partitions, and it keeps its value while no partition is contending. A virtual time below Vmin is raised to Vmin,
except that of a partition that is backlogged and neither capped nor activation-limited, which is raised only to
Vmin - min(2 x LAG x 4096, 2^28). A partition that was idle, capped or activation-limited therefore rejoins level
with the contending partitions, so it neither banks credit nor is starved afterwards, however long the spell. A
backlogged partition that drops out of the contending set for a while, because its work is all in the other
direction or in bank sets closed for a refresh or an RFM, keeps its place against partitions up to 2 x LAG ahead of
it, which is as far as the hold lets them run. It never rejoins more than 2 x LAG below Vmin.

The order decides only between commands that are ready in the same cycle, so a partition whose requests wait on bank
timing would leave its cycles to the others, and shares would follow queue occupancy rather than weight. A
partition that runs ahead is therefore held, and one that runs far ahead is stopped. Partition p is held when LAG is
not zero, some partition is contending, p is neither urgent nor the contending partition at Vmin, and VT(p) - Vmin >
LAG x 4096. A held partition is also stopped when VT(p) - Vmin > 2 x LAG x 4096. One LAG unit is thus one DRAM
clock charged at weight 1.

- A stopped partition gets no ACT and no PRE for its host reads and writes.
- A held partition that is not stopped gets an ACT only in a cycle that follows one in which no partition that is
  not held had an ACT to offer from the same queue, and a PRE only in a cycle that follows one without such a PRE.
  The hold therefore moves its row commands behind those of the other partitions but does not leave a row lane idle
  that it could use.
- A PRE to a bank that the HIT_CAP rule has closed to column commands while hits to its row are queued is never held
  or stopped.

The column commands of held and stopped partitions, including those to a row that another partition opened, and the
commands already picked still issue. These never wait on the hold:

- fill reads,
- the ACT of a request whose PRE has issued, while the bank is reserved for it (see Row misses),
- every write while write mode is forced because a read waits on a write entry whose older entry of the same line
  has not yet sent its WR,
- every write while a read of an urgent partition waits on a batch that has not yet sent its minimum (see
  Scheduling),
- the scrub read and the scrub write-back,
- commands on the maintenance lane and idle-timeout precharges.

The partition at Vmin is never held, and a request that counts as contending waits on no command that the hold stops, so
whenever a partition is contending at least one contending partition can make progress. Requests of held and stopped
partitions still count for the write-batch rules of Scheduling, so the hold never changes the direction. They do not
count as row work for the scrub read, which may take a row lane while every row candidate is held. Between LAG and 2 x
LAG a partition uses only row-lane cycles that the others leave, so a queue filled with the requests of partitions that
ran ahead still keeps the data bus busy. Only a stop can leave a lane idle.

A partition is capped once 100 x usage >= CEIL_PCT(p) x 8 x WINDOW_LEN, and it stays capped until the window ends. A
capped partition gets no column or row command except those listed below, and its ready bits rely on its reserve
alone. A CEIL_PCT of 100 or more never caps. Because CEIL_PCT is at least 1, every window starts with every partition
uncapped, and the cap flag follows the rule from a window's first cycle.

Activation limits run in their own ACT windows of ACCT_ACT_WINDOW cycles, which start with the first accounting window
and follow back to back. Once a partition's ACTs in the current ACT window reach ACT_LIMIT(p), it gets no further ACT
and no PRE for a row miss until that window ends, except those listed below, while commands to rows it already has
open still issue. Because ACT_LIMIT is at least 1, every ACT window starts with every partition below its limit, and
the flag follows the rule from the window's first cycle. An activation-limited partition's ready bits rely on its
reserve alone.

The cap and the ACT limit do not hold these commands:

- a WR picked before the cap was reached (see Scheduling),
- the ACT and the column command of a request that owns a row-miss grant, so that a row miss whose PRE or ACT has
  issued completes even when that charge reaches the ceiling or the ACTs reach the limit (see Row misses),
- a fill read that a read of another partition waits on, with its PRE and ACT, so that a read forwarded from another
  partition's partial write never waits on that partition's cap or ACT limit. The fill is charged to the writing
  partition as usual.

Any other request of a capped partition, and any other row miss of an activation-limited partition, is held until
its window ends. A held request is no waiting work for the rules of Scheduling: it ends no hit streak, keeps no idle
row open, and keeps neither the read nor the write direction, so it never stops the other partitions' commands.

Every accepted request of a capped or activation-limited partition therefore completes, either under one of these
exceptions or after the window ends. The usage at a window's end is at most the ceiling plus these charges:

- 8 x (8 + 2 x max(ACT_COST, PRE_COST)) DRAM clocks for commands already picked when the cap is reached,
- ACT_COST + 8 for every bank reserved for the partition, and 8 for every bank protected for it, when the cap is
  reached,
- PRE_COST + ACT_COST + 8 for every fill that a read of another partition waits on.

The ACTs in an ACT window are at most ACT_LIMIT(p) plus 12 already picked when the limit is reached, plus one for
every bank reserved for the partition at that point, plus one for every fill that a read of another partition waits
on.

These rules give the following guarantees while a partition keeps requests queued. They assume that partitions do
not share read IDs, because reads of one ID return in AR order, so one tenant's completed reads would otherwise wait
behind another's and hold their entries. A partition's DRAM time per window is at least its floor share, FLOOR_PCT
x 8 x WINDOW_LEN / 100 clocks, less the charges of 6 cycles and less FLOOR_PCT x 8 / 100 clocks for each cycle in
which a refresh or RFM, with the precharge before it, keeps one of its banks closed. This holds provided the floors
of all partitions add up to no more than 60 and its requests are not all row misses. Among saturating partitions that are
neither urgent nor capped, DRAM time over any 20,000 cycles divides in proportion to the weights within 5% of each
share at the reset LAG, provided every one of them has row misses queued. A partition whose requests are all row hits
is never held and can take more than its share. A partition held back by a slow partition at Vmin runs at that
partition's pace in virtual time, and a partition whose demand exceeds its weighted share is held to that share
unless its floor covers the demand.

A floor protects a latency-sensitive tenant only when it covers the tenant's own demand in charged DRAM time, so
firmware sizes FLOOR_PCT from that demand rather than from the share it wants. For a tenant that sends r requests
per cycle (1 is the peak of one line per cycle), of which a fraction m are row misses, FLOOR_PCT is at least
100 x r x (8 + m x (ACT_COST + PRE_COST)) / 8, rounded up. Random reads at 10% of peak with both costs at 8 are all
row misses and need a floor of 30. With a smaller floor the tenant stops being urgent whenever its usage passes the
floor, and it is then served by weight alone, so its tail latency follows the load of the others.

Such a tenant also needs a RESERVE that covers its reads in flight. With RESERVE 0 its entries come from the shared
pool, first come first served, so how soon its reads are taken depends on the order in which the masters present
their requests. Reads that wait at its master while its ready bit is clear then enter together and queue behind one
another. Its reads in flight are about its request rate times its latency, and random reads at 10% of peak need a
RESERVE of 8.

Refresh and row hammer
----------------------

Refresh runs per rank in all-bank mode and per bank set in same-bank mode, chosen by CTRL.REF_SAME_BANK. A bank set
is bank ba of every bank group of one rank, so each rank has four. The refresh unit samples REF_SAME_BANK and
RFM_ALL_BANK when CTRL.ENABLE rises.

Each rank (all-bank mode) or bank set (same-bank mode) owes one refresh every tREFI. A refresh is a REFab of the rank,
or a REFsb of the set. Owed refreshes are postponed while requests are queued for that rank or set, up to
REF_CFG.POSTPONE_MAX, and refreshes are pulled in ahead of time while nothing is queued for it, up to
REF_CFG.PULLIN_MAX. Requests of a capped partition and row misses of an ACT-limited partition do not count as queued
here, whatever exception lets them issue. Refresh never waits past its budget, whatever the load. The device-side rule,
checked from the first command after CTRL.ENABLE is set (clock t0), is that at every clock t each rank or bank set has
received at least floor((t - t0) / tREFI) - POSTPONE_MAX refreshes and at most floor((t - t0) / tREFI) + 1 + PULLIN_MAX.
A REFab counts as a refresh of each of its rank's bank sets. Before a refresh, the controller closes the banks concerned
with PREab or PREsb (unless they are already closed), and no column command or ACT goes to them from the moment the
refresh falls due at its budget until it has issued. A refresh falls due at its budget at the tREFI boundary at which
the rank or bank set would owe POSTPONE_MAX + 1 refreshes. ACTs and column commands picked before that boundary can
still issue up to 80 DRAM clocks after it. After a REF_CFG write, the bounds of the larger of the old and new budgets
hold until the refreshes owed or pulled in under the old values have been made up. A refresh or RFM that is not yet due
lets the reads of urgent partitions (see Partition accounting) queued for its banks when it starts go first, for at most
32 cycles, and only then stops column commands and ACTs to them. A sequence starts when its refresh is at its budget,
when it may be pulled in, or when an RFM is pending. No column command or ACT to its banks is picked from 34 cycles
after the start, and its PREab or PREsb, or its REF or RFM when the banks are already closed, issues as soon as the
tRAS, tRTP and tWR of the last commands to those banks allow and the maintenance lane is free. Sequences waiting for the
lane take it in turn, those without a queued read of an urgent partition first. Refreshes and RFMs of different ranks
and bank sets may be under way at the same time.

Row hammer is tracked per bank with a space-saving table of 16 entries, numbered 0 to 15, each a row and a count. An
entry whose count is zero is empty and matches no row. An ACT of a row held in the table raises that entry's count by
one. An ACT of any other row replaces the entry with the smallest count, the lowest-numbered one among equals, and
takes that count plus one. A cleared table has every count zero.
The table's count for a row is therefore never below the true number of ACTs of that row since the table was last
cleared. When an ACT brings a row's count to RH_CFG.RH_THRESHOLD, the bank becomes RFM-pending. From the sixth cycle
after that ACT's cycle, no ACT or column command goes to the bank until it has been mitigated. The controller then
precharges the bank set and sends
RFMsb to it, or, with CTRL.RFM_ALL_BANK set, precharges the rank and sends RFMab. An RFMsb mitigates each bank of its
set and an RFMab each bank of its rank, and every mitigated bank's table is cleared. REFab and REFsb are not
mitigations.

The resulting rule, checked by the device model, is that between two mitigations of a bank, and before its first,
no row of the bank receives more than RH_THRESHOLD ACTs. It holds for any access pattern provided tRC is longer than
the tracker latency, 48 DRAM clocks. RH_THRESHOLD must lie in 2 to 16,383, and a write outside gives PSLVERR.
RH_CFG, like the timing registers, takes writes only while CTRL.ENABLE and STATUS.INIT_DONE are low. A threshold of 1 is refused because
the ACT that opens a row would then make its bank pending before the row's column command could issue, and no
request to the bank would ever complete.

After a fatal PHY error no command is issued, so refresh and RFM obligations end with it.


Error log, interrupts and counters
----------------------------------

Error log
~~~~~~~~~

Every read burst that reaches the decoder is classified once, as clean, corrected or uncorrectable. A host read and
a read-modify-write fill are both logged, and their SOURCE field tells them apart:

====== ==========================================
SOURCE meaning
====== ==========================================
0      host read
1      fill read of a partial write
2      scrub read, or fill read of a scrub write-back
3      not used
====== ==========================================

A corrected read adds one to ECC_CE_COUNT and overwrites the CE log (ECC_CE_ADDR and ECC_CE_INFO) with its own
line, so the CE log always holds the last corrected read. DEVICE is the device corrected (0 to 9, as in the burst
layout) and SYNDROME is {S2, S1} of the lowest-numbered codeword with a nonzero syndrome.

An uncorrectable read adds one to ECC_UE_COUNT. The first one after reset or after a UE_LOG clear fills the UE log
(ECC_UE_ADDR and ECC_UE_INFO) and sets VALID. While VALID is set, further uncorrectable reads leave the log as it is
and set OVERFLOW. A read whose burst was missing under a fatal PHY error counts as uncorrectable. When it is the one
logged, LOST is set and SYNDROME is zero. Otherwise SYNDROME is {S2, S1} of the lowest-numbered codeword with a
nonzero syndrome. A poisoned line therefore logs the S2 of its codeword 0 with S1 zero.

Both counts stop at 65,535. The log holds the DRAM address of the line, as sent with its RD:

========= =====================================
bits      field
========= =====================================
[6:0]     column (the line column, DRAM column >> 4)
[22:7]    row
[24:23]   bank
[27:25]   bank group
[28]      rank
[31:29]   zero
========= =====================================

Software gets the line address back by undoing the hash. The row and column fields are the raw fields of the address
map. Each bank-group bit, bank bit and (with TWO_RANKS) the rank bit is XORed with the parity of the row ANDed with
its hash mask, which gives the raw field. The line address is then assembled as in the address map, and the AXI
byte address is the line address shifted left by 6. The hash masks must be those in force when the line was read.

Writing ECC_LOG_CLEAR clears the parts whose bits are set. CE_COUNT and UE_COUNT zero their count. CE_LOG zeroes
ECC_CE_ADDR and ECC_CE_INFO. UE_LOG zeroes ECC_UE_ADDR and ECC_UE_INFO, OVERFLOW included. A clear lands within a
few cycles of the APB write, and a decoder result in the same cycle is applied after it, so it is counted and logged.
A core reset clears the whole log.

Interrupts
~~~~~~~~~~

Every INT_STATUS bit is set by its event and cleared by writing 1 to it. An event in the cycle of the clear leaves
the bit set. ``irq`` is high while any bit of INT_STATUS AND INT_ENABLE is set, one cycle after that condition.

============== ====================================================================================
bit            event
============== ====================================================================================
UE             an uncorrectable read, host or fill, including a read lost to a fatal PHY error
CE_THRESHOLD   a corrected read that brings ECC_CE_COUNT to exactly a nonzero ECC_CE_THRESHOLD
POISONED_FILL  an uncorrectable fill, whose line is written poisoned
PHY_FATAL      the rise of STATUS.PHY_FATAL
============== ====================================================================================

CE_THRESHOLD fires once per crossing. A threshold written at or below the current count does not fire until the
count is cleared and reaches it again, and a saturated count never fires again. A threshold of 0 never fires.

Counters
~~~~~~~~

Each partition has five 48-bit counters, which wrap at 2^48, and a 16-bit maximum. All reset to zero. The events of
one cycle are counted two cycles later, and a read's latency reaches MAX_RD_LAT three cycles after its last R
handshake.

=== =========== ============================================================================================
c   name        adds
=== =========== ============================================================================================
0   READS       1 for each AR handshake with ARUSER = p, error reads included
1   WRITES      1 for each AW handshake with AWUSER = p, error writes included
2   DRAM_TIME   the charge of every command on the column and row lanes for partition p (below)
3   ACTS        1 for each ACT on a row lane charged to partition p
4   CAPPED      1 for each cycle in which partition p is capped
5   MAX_RD_LAT  nothing, but holds the largest number of cycles from the AR handshake to the last R handshake of
                any read with ARUSER = p, error reads included, saturating at 65,535
=== =========== ============================================================================================

DRAM_TIME follows the charge rule of partition accounting. A RD or WR adds 8, an ACT adds ACT_COST, and a PRE
forced by a request's row miss adds PRE_COST. An idle-timeout PRE adds nothing, and nothing on the maintenance lane
is charged. The commands of scrub reads and of the scrub write-back (write-queue entry 63) are not charged. The costs are taken from
ACCT_COST at each accounting-window boundary, like the accounting unit's own copy. A fill RD is charged to the
partition of the write it fills.

A counter is read in two halves. Reading the low half returns bits [31:0] and latches bits [47:32] of the same
sample. Reading any high half returns the value latched by the most recent low-half read, of any counter, in bits
[15:0]. Software reads the low half and then the high half of one counter, with no other counter read between them,
to get one consistent 48-bit value. Writing 1 to PERF_CTRL.CLEAR zeroes every counter, MAX_RD_LAT included. Events within two cycles of
the clear may be counted or lost. MAX_RD_LAT reads as a low half whose bits [15:0] hold the maximum, and reading it
latches zero as the high half.

Counters 0 to 4 can be preset, for example to restore a saved value:

- Writing a high half stages bits [15:0] of the data as bits [47:32] of the next preset. One staged half serves
  every counter, and it resets to zero.
- Writing a low half loads the counter with the staged half in bits [47:32] and the written data in bits [31:0], and
  returns the staged half to zero. Software writes the high half and then the low half of one counter, or the low
  half alone for a value below 2^32.
- The load happens in one cycle, a few cycles after the APB write. Events counted in that cycle are added to the
  loaded value, and events counted before it are overwritten, so every event after the load is counted. Seen from
  the ports, events within two cycles of the load may be counted or overwritten, as at a clear.
- Counting goes on from the loaded value and wraps at 2^48 as usual.
- A write changes neither the value latched for high-half reads nor any other counter. PERF_CTRL.CLEAR leaves the
  staged half as it is.

Patrol scrub
~~~~~~~~~~~~

While SCRUB_CTRL.ENABLE is set and STATUS.INIT_DONE is set, the controller reads the line at SCRUB_POS.LINE and
then adds one to SCRUB_POS.LINE. When a scrub read is due and LINE is at or past the capacity, 2^(12 + R + T)
lines, the walk wraps to line 0 first and SCRUB_PASSES adds one. With the largest capacity, 2^29 lines, LINE reads
0 once the last line has been read, and the next scrub read still counts the pass. At most one scrub read and its
write-back are in progress at a time. The next scrub read is requested INTERVAL cycles after the previous one's
result was decoded, or after its write-back was installed when it has one, so INTERVAL 0 scrubs back to back.
Writing SCRUB_POS sets the line of the next scrub read and leaves one already requested to complete. SCRUB_POS and
SCRUB_PASSES reset to zero.

Scrub is a requester of its own, beside the 16 partitions. It owns the scrub read, the write-back in write-queue
entry 63 and the fill of entry 63, and none of them belongs to a partition. They are never charged or counted, no
partition's cap, ACT limit or reserve holds them, and refresh does not count them as queued or urgent work when it
decides to postpone or pull in. They are scheduled as follows:

- Scrub has the lowest priority. Its column command is picked only in a cycle in which no request of a partition
  that is not capped has a column command to pick, and its ACT or PRE only when no request of a partition that is
  neither capped nor ACT-limited has a row command to pick. Under saturating traffic the walk can therefore stop.
- Of its own requests, the write-back goes first, then the fill of entry 63, then the next scrub read.
- A scrub RD goes only in read mode and the write-back WR only in write mode. The fill of entry 63 goes in either,
  like every fill. The write-back counts as a pending write, so a write batch can start for it when no read can be
  served.
- Its requests count in the row-hit rules of Scheduling. The idle timeout does not close a row that one of them
  will hit, and another request's RD or WR to that row carries no auto-precharge. A scrub RD or WR itself carries
  auto-precharge under the same rule as any other.

In every other way a scrub read is a read. It goes through the address map and waits for refresh, row-hammer
mitigation and every timing rule.

The result of a scrub read is logged with SOURCE 2 and counted like any read, and an uncorrectable one raises
INT_STATUS.UE. An uncorrectable line is left as it is. A corrected line is written back by a write of the line with
an all-zero byte mask, which the controller installs in write-queue entry 63 in a cycle without a host install.
Under the queue rules it merges into a mergeable entry of the line if there is one, since that entry's own fill
rewrites the line corrected, and otherwise entry 63 takes it. Like any partial write, entry 63 is filled and then
written.

Until the fill of entry 63 has returned, the entry holds no host byte, and host requests to the line behave as if it
were not there:

- A host read of the line does not match entry 63. It is forwarded from an older write entry of the line if there
  is one and otherwise reads the DRAM, whose decoder corrects the line as the fill would. The WR of entry 63 is not
  sent before the RD of such a read.
- A host write to the line does not merge into entry 63. It takes a write entry of its own, whose fill rewrites the
  line corrected under the host bytes. Entry 63 is then dropped without a WR. Its fill is withdrawn if it has not
  been sent, and one already sent is still logged but sets no INT_STATUS.POISONED_FILL.

Once the fill has returned, host writes to the line merge into entry 63, so the WR carries the corrected line under
every host byte written since, and host reads of the line are forwarded from it at once. A host write is therefore
never overwritten by old data, and a host read of the line never waits for the fill of entry 63. A host write merged
into entry 63 is written with the write-back, at the priority of scrub. The fill of entry 63 is logged with SOURCE 2
as well, so a scrubbed single-device error normally adds two to ECC_CE_COUNT. If that fill is uncorrectable, entry
63 is written poisoned like any fill and INT_STATUS.POISONED_FILL is set.

After a fatal PHY error no scrub read is requested, and a scrub read or write-back in progress ends as any read or
write does.

Enable and bring-up
-------------------

After reset, firmware writes the timing registers, the address map and the partition configuration, and then sets
CTRL.ENABLE. No AXI request is accepted while CTRL.ENABLE is low. After ENABLE is set the controller waits tRC, sends
PREab to each rank, sets STATUS.INIT_DONE and starts taking requests. One refresh is owed on each rank from that
point. Clearing ENABLE before INIT_DONE is set abandons the bring-up, and it starts again with the tRC wait when
ENABLE is next set.

STATUS.INIT_DONE stays set from then on until a core reset. Refresh, row-hammer tracking and RFM, accounting
windows and idle-timeout precharges keep running whatever ENABLE is, so the refresh rule of Refresh and row hammer
holds from t0 of the first bring-up without a break. For the same reason the RW* registers (timing, address map and
RH_CFG) refuse writes once INIT_DONE is set, and REF_SAME_BANK and RFM_ALL_BANK keep the values sampled at the first
bring-up until a core reset.

Clearing CTRL.ENABLE under traffic stops new requests, and everything already accepted completes:

- ARREADY, AWREADY, WREADY, ``rd_part_ready`` and ``wr_part_ready`` are low in every cycle in which the core's copy
  of ENABLE is low. The core's copy changes before the APB write that clears ENABLE completes, so the ready outputs
  are already low when that write's PREADY is seen.
- A write that is half accepted still gets its partner. If its AW was accepted alone, WREADY stays high until its
  first W beat is accepted, and an error write's remaining W beats are accepted as usual. If its first W beat was
  accepted alone, AWREADY stays high until its AW is accepted. No other request is accepted.
- A request held at the head of its channel takes its entry when its partition has room, as usual. Every accepted
  read returns its R beats and every accepted write reaches the DRAM and gives its B response.
- Patrol scrub requests no new scrub read while ENABLE is low. A scrub read already requested completes, together
  with its write-back.
- Once all of this has completed, the only commands are refreshes, RFMs and the precharges that go with them or with
  the idle timeout.

Setting ENABLE again resumes service at once. The bring-up does not repeat. No PREab is sent, INIT_DONE stays set,
and the ready outputs and partition ready bits follow their usual rules from the first cycle in which the core's copy
of ENABLE is high, so a request presented in that cycle can be accepted.

Resets
------

A core reset alone (``rst_ni``) clears every queue, the return buffer, all registers and every sticky status. A read
burst that arrives after the reset ends and before the first RD issued after it is dropped without an error, because
it belongs to a read that the reset discarded.
While it is asserted and until CTRL.ENABLE is set again, no AXI channel is ready and ``rd_part_ready`` and
``wr_part_ready`` are zero. Transactions in flight are lost, so the AXI master must be reset with the core. An APB
access started while the core is in reset completes normally if the reset ends within 16 ``pclk`` cycles, and with
PSLVERR otherwise. An access that the core took before its reset may complete with OKAY, its effect then cleared by
the reset.

An APB reset alone (``prst_ni``) resets only the APB side of the register crossing. A transfer in progress is
abandoned. A write already handed to the core completes there and its answer is discarded. Core registers keep
their values, and AXI traffic goes on. The first access after either reset ends completes normally, and no access
is ever replayed or invented by a reset.


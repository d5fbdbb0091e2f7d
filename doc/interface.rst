=========================
Banff-HBMC interface
=========================

Banff-HBMC controls one HBM channel made of two 32-bit pseudo channels (PC0 and
PC1) at burst length 8. A host reaches it through one AXI4 slave with 512-bit
data and 64-byte lines, and software configures it through APB4. On the memory
side it ends at a decoded command interface to the PHY, one lane per pseudo
channel. This document specifies everything that can be seen at those ports
and in the registers. It is the reference for the testbench and the reference
model, and where the RTL disagrees with it, the RTL is wrong unless this
document is changed.

Everything runs on one clock, ``clk_i``, at 400 MHz (2.5 ns). Times in this
document are in cycles of ``clk_i`` unless a unit is given.

.. contents::
   :local:
   :depth: 1

Parameters
==========

.. list-table::
   :header-rows: 1

   * - Parameter
     - Legal values
     - Default
     - Meaning
   * - ``NUM_BANKS``
     - 8, 16, 32
     - 16
     - banks per pseudo channel, in groups of four
   * - ``ROW_BITS``
     - 13 to 16
     - 14
     - rows per bank is 2\ :sup:`ROW_BITS`
   * - ``QUEUE_DEPTH``
     - 32, 64
     - 64
     - host entries in each pseudo channel's transaction queue

An illegal value stops elaboration. The default stack holds 512 MB per pseudo
channel, of which seven eighths are addressable data.

Ports
=====

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - controller clock, also clocks APB4 and the PHY interface
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, asserted asynchronously, released synchronously to
       ``clk_i`` by the system

AXI4 slave
----------

The slave follows AMBA AXI4 with the widths below. The cache, protection and
QoS attributes are accepted and have no effect.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axi_aw{id,addr,len,size,burst,lock,cache,prot,qos}_i``
     - in
     - 16, 40, 8, 3, 2, 1, 4, 3, 4
     - write address channel
   * - ``s_axi_awvalid_i`` / ``s_axi_awready_o``
     - in / out
     - 1
     - write address handshake
   * - ``s_axi_w{data,strb,last}_i``
     - in
     - 512, 64, 1
     - write data channel
   * - ``s_axi_wvalid_i`` / ``s_axi_wready_o``
     - in / out
     - 1
     - write data handshake
   * - ``s_axi_b{id,resp}_o``
     - out
     - 16, 2
     - write response channel
   * - ``s_axi_bvalid_o`` / ``s_axi_bready_i``
     - out / in
     - 1
     - write response handshake
   * - ``s_axi_ar{id,addr,len,size,burst,lock,cache,prot,qos}_i``
     - in
     - 16, 40, 8, 3, 2, 1, 4, 3, 4
     - read address channel
   * - ``s_axi_arvalid_i`` / ``s_axi_arready_o``
     - in / out
     - 1
     - read address handshake
   * - ``s_axi_r{id,data,resp,last}_o``
     - out
     - 16, 512, 2, 1
     - read data channel
   * - ``s_axi_ruser_o``
     - out
     - 1
     - poison: set on every beat of a line whose data is uncorrectable
   * - ``s_axi_rvalid_o`` / ``s_axi_rready_i``
     - out / in
     - 1
     - read data handshake

APB4 slave
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_paddr_i``
     - in
     - 12
     - byte address of a 32-bit register
   * - ``apb_pprot_i``
     - in
     - 3
     - ignored
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``apb_pwdata_i`` / ``apb_pstrb_i``
     - in
     - 32 / 4
     - write data and byte strobes
   * - ``apb_pready_o``, ``apb_prdata_o``, ``apb_pslverr_o``
     - out
     - 1, 32, 1
     - APB4 completion

PHY command interface
---------------------

Every signal in this group is a packed array with one lane per pseudo channel
(index 0 is PC0). The record types are defined in ``bhm_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width per lane
     - Description
   * - ``phy_row_cmd_o``
     - out
     - 26
     - row command record ``row_cmd_t``: ``op`` (4), ``bank`` (5), ``row``
       (16), ``par`` (1)
   * - ``phy_col_cmd_o``
     - out
     - 15
     - column command record ``col_cmd_t``: ``op`` (3), ``bank`` (5), ``col``
       (6), ``par`` (1)
   * - ``phy_wdata_o``
     - out
     - 256
     - write burst, in the cycle of its WR or WRA record
   * - ``phy_wben_o``
     - out
     - 32
     - byte enables of the write burst, bit *i* for byte *i*
   * - ``phy_rdata_i``
     - in
     - 256
     - read burst
   * - ``phy_rvalid_i``
     - in
     - 1
     - ``phy_rdata_i`` holds the next read burst in command order
   * - ``phy_par_err_i``
     - in
     - 1
     - parity report, ``PAR_LAT`` cycles after the command cycle it reports
   * - ``phy_par_clear_o``
     - out
     - 1
     - one-cycle pulse that makes the device accept commands again after a
       parity error

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``phy_init_done_i``
     - in
     - 1
     - the PHY is trained; rises once after reset and stays high
   * - ``phy_upd_req_i`` / ``phy_upd_ack_o``
     - in / out
     - 1
     - PHY-initiated update window
   * - ``ctl_upd_req_o`` / ``ctl_upd_ack_i``
     - out / in
     - 1
     - controller-initiated update window

Base die, temperature and interrupt
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``sb_data_i``
     - in
     - 4 per lane
     - sideband nibble from the base die, synchronous to ``clk_i``
   * - ``sb_strobe_i``
     - in
     - 1 per lane
     - ``sb_data_i`` holds the next nibble of a frame
   * - ``dev_busy_i``
     - in
     - 1 per lane
     - the device is still refreshing; extends the current REF or REFpb
   * - ``temp_rate_i``
     - in
     - 2
     - refresh rate code, asynchronous: 0 is 1X, 1 is 2X, 2 and 3 are 4X
   * - ``irq_o``
     - out
     - 1
     - level interrupt, the OR of every enabled interrupt status bit

Device geometry
===============

A column command moves one BL8 burst of 32 bytes, so one controller cycle
carries one burst per pseudo channel. A row holds 64 bursts (columns 0 to 63),
which is 2 KB. A 64-byte host line is the two bursts at columns 2\ *s* and
2\ *s* + 1 of one row, where *s* is the line's slot, so a row has 32 slots.
Bytes 0 to 31 of the line are in column 2\ *s* and bytes 32 to 63 in column
2\ *s* + 1.
Slots 0 to 27 hold data. Slots 28 to 31 (columns 56 to 63) are reserved for
check bytes: column 56 + *s*/4 holds the eight check bytes of slot *s* at byte
offset 8·(*s* mod 4), one check byte per 64-bit word, and column 63 is unused.
Banks come in groups of four, and the bank group of bank *b* is *b*/4.

Address map
===========

The line address *la* is AXI address bits [39:6], 34 bits. Every field bit of
a line's location takes one bit of *la*, named by a select register:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Select registers
   * - pseudo channel
     - 1
     - ``pc_sel``
   * - bank
     - log2(``NUM_BANKS``)
     - ``bank_sel[i]``
   * - row
     - ``ROW_BITS``
     - ``row_sel[j]``
   * - slot
     - 5
     - ``slot_sel[k]``

A select of 34 or above reads a zero. After the selection, each bank bit is
folded with the row: bank[*i*] is XORed with the parity of (row AND
``bank_xor[i]``). This hashes rows across banks and bank groups.

A line address is a hole when its slot is 28 or above, and it is out of range
when a bit of *la* that no used select names is set. Selects of bank bits at or
above log2(``NUM_BANKS``) and of row bits at or above ``ROW_BITS`` are unused.
Software must program distinct selects for the used bits; a map that names one
bit twice aliases lines and is not checked.

The reset map places *la*\ [0] on the pseudo channel, *la*\ [2:1] on slot[1:0],
the next log2(``NUM_BANKS``) bits on the bank, the next ``ROW_BITS`` bits on
the row, and the three bits above those on slot[4:2], with no XOR folding. So
consecutive lines alternate pseudo channels, then walk four slots of a row,
then the banks, and the holes form the top eighth of the space. At the default
parameters the map uses *la*\ [23:0] (a 1 GB space) and the holes are the
addresses from 0x3800_0000 to 0x3FFF_FFFF.

Transactions
============

Bursts and lines
----------------

INCR, WRAP and FIXED bursts of every AXI4 length are supported, with every
transfer size from 1 to 64 bytes and any start address. A burst is split into
lines, one line per cycle. The R data bus carries the whole 64-byte line on
every beat, and a narrow beat's data is on the byte lanes its address selects.
The W beats that fall on one line are merged by their strobes into one line
write, so a FIXED burst reads or writes its line once. Bursts that cross a
4 KB boundary are illegal in AXI4 and are not checked.

Throughput is one line per cycle into the queues, one R beat and one W beat per
cycle. A 4 KB burst is 64 lines.

Ordering
--------

Read bursts are split in AR order and write bursts in AW order. A read line
waits to be inserted once it has taken its reorder-buffer entry, and a write
line once all of its W beats have arrived and it holds a write-buffer slot. A read is never held behind a write that waits for its W
data or for a slot, so a master may issue AW, then AR, and drive W from the
returned R data. A write is never held behind a read that waits for a
reorder-buffer entry.

Each pseudo channel has its own insert path, and both can insert a line in the
same cycle. Within one pseudo channel, read lines are inserted in split order
and write lines in AW order. When a read line and a write line of one channel
are both waiting, they are inserted in turn, one line per cycle, and requests
to one line execute in insertion order. Lines of different pseudo channels
have no order between them, and the lines of one burst can reach the two
queues in either order.

A queue that takes no line holds back only the lines of its own channel, of
which the host port absorbs four read lines and four complete write lines. The
read splitter stops at the fifth read line for that channel and W at the fifth
write line for it, so the lines of the other channel that follow in split
order wait as well. While W is stopped at that line, AW takes no burst once
four or more write lines accepted on AW wait for their data, counting the
stopped line and the lines accepted before W stopped, and a burst taken while
fewer wait brings all of its lines. AW also stops when 16 write bursts are
open, and otherwise it takes bursts ahead of their W data. A burst with a line
that waits for the held channel stays open, and so does every later burst of
its ID, but bursts of other IDs are answered and close. Lines of the other
channel ahead of these points are inserted at one line per cycle.

.. list-table::
   :header-rows: 1

   * - Where requests meet
     - Outcome
   * - read and write to one line from different IDs, overlapping in time
     - either order; each line is atomic, so the read returns either all of
       the write's bytes or none of them
   * - read whose AR handshake follows the B handshake of a write to its line
     - the read returns the write's data
   * - AR and AW handshakes in the same cycle
     - either order, because the read is ordered when it is inserted after
       taking its reorder-buffer entry, and the write when it is inserted
       after its data is complete
   * - read line and write line of one pseudo channel waiting to be inserted
     - inserted in turn, and the one inserted first executes first
   * - two writes to one line
     - applied in AW order, byte by byte, because W data arrives in that
       order
   * - read of a line with a queued full-line write
     - the read returns the write's data, forwarded from the write buffer
       without a device access
   * - read of a line with a queued partial write
     - the read waits until the write has been issued, then reads the device
   * - a later write to a line with a read in flight
     - the write waits until the read's data has returned
   * - scrub entry and host write to one line
     - same-line order; the scrub never overwrites newer host data
   * - weak-row entry and an ACT of its row from any source
     - the acknowledged ACT retires the entry
   * - weak row pushed while its row is open
     - retired at once, without a command
   * - urgent weak-row entry and queued hits to another row of its bank
     - the entry precharges the bank, and host ACTs to that bank wait until
       the entry's ACT has been issued
   * - weak-row entries and host misses
     - a weak-row ACT takes an ACT slot only when no host request waits for
       its bank, until more than 32 entries are in use or the oldest turns
       urgent; it never passes an urgent refresh
   * - weak-row PRE and a column command to its bank
     - the PRE is granted only after it has been requested for a cycle, and
       the bank takes no column command in the cycle of the PRE
   * - REFpb and queued row hits
     - a REFpb goes to a bank with no queued hits unless refresh is at its
       postponement limit
   * - parity replay and reads in flight
     - reads ignored by the device are reissued by replay and return once, in
       command order
   * - parity error and a shadow timing commit
     - the new set takes effect when the REF that commits it is chosen; a
       parity error on that REF does not undo it

Responses are ordered per ID: R returns the lines of each ID in AR order, and
different IDs interleave at line granularity. B is returned in AW order per
ID, once every line of the burst is in a queue, has been dropped as a hole or
has been completed as an empty line (see Inline ECC, Writes), in whatever order
the lines reached their queues. That is the global visibility point of the
write. B responses of different IDs have no order between them, so a burst can
be answered before an older burst of another ID.

Starvation
----------

An entry starves once it has been queued for ``SCHED_AGE.AGE_CAP`` cycles. The
oldest entry of a queue, when it starves, is ready and is not blocked by the
check-burst cache, takes the read or write direction in the first cycle that
allows a turn, and its row command ranks above those of every other host entry
and of a refresh that is not urgent. Its first burst then follows within the
time to finish the bursts already chosen, close its bank (tRAS, tRTP or the
write recovery of the last burst to the bank, then tRP), open it under tRRD and
tFAW, and meet tRCD and the turnaround (tWTR or tRTW), which is about 60 cycles
at the reference timing. An entry with older entries in its queue waits for
them as well, so its wait past the cap is bounded by that time for itself and
each older entry, although the older entries usually issue side by side.

These events add to the wait, each for its own duration:

- a refresh, and the pay-down of an urgent all-bank refresh (about 400 cycles
  at 16X and the reference timing)
- weak-row requests that are urgent or made while the deadline queue holds more
  than 32 entries
- a PHY or controller update window with its drain
- a parity recovery and its replay
- a wait for a check-burst cache entry, during which a blocked entry does not
  count as the starving head

Responses
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - normal read or write
     - OKAY
   * - read line that is a hole or out of range
     - DECERR on each of its beats, zero data
   * - write burst with a hole or out-of-range line
     - all W beats are consumed, the other lines are written, B is DECERR
   * - read of data that stays uncorrectable after one re-read
     - SLVERR with ``s_axi_ruser_o`` set on every beat of the line
   * - read whose data was corrected
     - OKAY with the corrected data
   * - exclusive access (AxLOCK set)
     - performed as a normal access and answered OKAY, so the master sees the
       exclusive access fail; EXOKAY is never returned

Reset
=====

``rst_ni`` clears all control state, discards every queued or in-flight
transaction and drops every pending supplemental refresh. While it is low,
``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_arready_o``, ``s_axi_bvalid_o``,
``s_axi_rvalid_o`` and ``apb_pready_o`` are low, and every command record is a
NOP. Registers return to their reset values.

The device is not reset. Its contents survive, except that writes answered with
B but not yet performed on the device are lost. A REF or REFpb that it runs at
the reset, with its busy extension, runs on, and initialization waits for it. After a reset a test may expect
only data written after the reset; other lines return a response but
undefined data. A line that held such a lost write may answer SLVERR with
poison (see Inline ECC), and so may a read-modify-write after the reset that
merges its old bytes.

AXI requests are accepted from the first cycle after reset. They wait in the
queues until initialization has finished and then execute normally.

Initialization
==============

After reset the controller waits for ``phy_init_done_i``, then pulses
``phy_par_clear_o`` on both lanes so that a device left ignoring commands by an
earlier parity error listens again. It issues no command until a refresh that
the device may still run from before the reset has ended: the larger of tRFC
and tRFCpb must have passed since the first cycle with ``rst_ni`` high, and
then ``dev_busy_i`` must be low on both lanes. Busy still high ``busy_limit``
cycles after that point ends the wait; this is not logged as a busy timeout.
It then issues PDX and SRX on both pseudo channels, because a reset can find
the device in power-down or self-refresh, and waits the larger of tXP and tXS.
The device ignores either exit outside its low-power state. Then the
programmed sequence runs: up to 16 steps, each an MRS, a PREA, a REF or a
wait. The wait of an MRS, PREA or REF step counts from the cycle after both
pseudo channels have taken its command, and the next step starts when it has
run out. Every command also obeys the timing rules. When the last step has
finished, scheduling starts.

The waits read the timing registers as written (the shadow set), which after a
reset hold their reset values unless software writes them before
``phy_init_done_i`` rises. The wait for a running refresh counts from the end
of the reset, so it covers a REF or REFpb issued before the reset with a longer
programmed tRFC or tRFCpb only if the reset lasted at least the difference. A
system that programs tRFC or tRFCpb above its reset value must therefore
write it again before ``phy_init_done_i`` rises after a reset, or, if
``phy_init_done_i`` stays high across the reset, hold ``rst_ni`` low for at
least the programmed value less the reset value.

The reset sequence is PREA, REF, REF and a wait of 16 cycles.

PHY command interface
=====================

Records
-------

Per pseudo channel and cycle the controller issues at most one row command and
one column command. Within a cycle the row command is executed before the
column command. A record whose ``op`` is NOP issues nothing.

.. list-table::
   :header-rows: 1

   * - Row ``op``
     - Code
     - Fields used
   * - NOP
     - 0
     -
   * - ACT
     - 1
     - bank, row
   * - PRE
     - 2
     - bank
   * - PREA
     - 3
     -
   * - REF (all-bank)
     - 4
     -
   * - REFpb
     - 5
     - bank
   * - MRS
     - 6
     - mode register in bank[3:0], value in row[7:0]
   * - PDE, PDX
     - 7, 8
     -
   * - SRE, SRX
     - 9, 10
     -

.. list-table::
   :header-rows: 1

   * - Column ``op``
     - Code
     - Fields used
   * - NOP
     - 0
     -
   * - RD, RDA
     - 1, 2
     - bank, col; RDA precharges the bank afterwards
   * - WR, WRA
     - 3, 4
     - bank, col; WRA precharges the bank afterwards

Code 5 of the column ``op`` is internal and never appears on the port. Unused
fields are zero. ``par`` is the XOR of every other bit of the record, so the
XOR of a whole record is zero. NOP records carry correct parity too.

Data
----

Write data and byte enables are on ``phy_wdata_o`` and ``phy_wben_o`` in the
cycle of the WR or WRA record, and zero in every other cycle. Bytes whose
enable is low are zero. The device puts
the burst on its pins from WL cycles after the record for one cycle, so write
data ends WL + 1 cycles after the record.

The device returns read bursts in command order with ``phy_rvalid_i``, exactly
RL cycles after the RD or RDA record. The controller matches bursts to reads in
order, and it relies on the fixed latency to slot a forwarded read, which
takes a column cycle without a device burst, between the device bursts.
Read data that arrives while no read is outstanding is discarded and counted
(STATS_PAR_ERR bits 31:16).

Parity and replay
-----------------

The PHY reports the parity status of every command cycle exactly ``PAR_LAT``
cycles after it (register, 1 to 8). A high ``phy_par_err_i`` reports that the
cycle failed. The device ignores the failing cycle's commands and every later
command until it sees ``phy_par_clear_o``.

The device accepts commands again from the cycle after the clear pulse. A
command issued in the cycle of the pulse is ignored.

Every cycle that carries a row record, a column record or a forwarded read
burst is unacknowledged until its report. A clean report acknowledges its
cycle. From an error report until the clear pulse, reports acknowledge nothing,
and the set of unacknowledged cycles is frozen at the error. Only cycles issued
after the clear can be acknowledged again. The same holds at every later error,
including one during recovery or replay. ``PAR_LAT`` must not be changed while
a cycle is unacknowledged.

An error report that falls in a cycle issued before the last clear, or after an
earlier error that has not been cleared yet, starts nothing, because the
device ignored that cycle anyway. It is counted in STATS_PAR_ERR and raises the
parity-error event like every other error. Each error report that starts a
recovery is counted in PAR_REPLAY.

On an error the controller stops scheduling. Commands already chosen still
reach the pins and join the unacknowledged set. Then the controller recovers
in this order:

1. It drops the read-return tags of the ignored reads, and pulses the clear in
   a cycle without a command, after the last ignored command.
2. If the acknowledged commands leave the device in power-down or self-refresh,
   it replays the first unacknowledged cycle, which is the exit, and waits
   until that exit is acknowledged.
3. If the tracker counted a PDE or SRE that the device ignored, it issues PDX
   or SRX. The device ignores an exit outside its low-power state.
4. It waits until every bank may be precharged and issues PREA.
5. It re-activates, in ascending bank order, the rows that the open-row table
   shows open.
6. It replays the unacknowledged cycles in order, each with its row and column
   records together, once the tracker allows both.

Every recovery and replayed command obeys the timing rules. The open-row table
is updated only by acknowledged commands of the original stream and of replay
(ACT opens a bank, PRE, PREA, RDA and WRA close it), never by the recovery's
own PREA, ACT, PDX and SRX, so a second error during recovery restarts from
the same table. An acknowledged write is never replayed, and a write ignored by
the device is always replayed with the data and byte enables it first carried.
A write-buffer slot is freed only when the last burst of its write is
acknowledged. A replayed REF or REFpb is not counted again by the refresh
engine, and a replayed column command does not advance its queue entry.

A forwarded read burst has no record on the pins, but it keeps its place in
the read order, so it is replayed like a read. When its data was already
returned before the error, its cycle is replayed without it.

``recovering_o`` (to the power unit) is high from the error report until the
last recovery or replayed cycle has been on the pins. ``idle_o`` is high when
no command is in the launch, alignment or output stages, no read is
outstanding, no cycle is unacknowledged and no recovery is in progress.
``ack_row_cmd_o`` carries the row record of each acknowledged cycle, with its
parity, in the cycle of the acknowledgement.

Timing
======

Default timing
--------------

The defaults are the reference timing table rounded up to whole 2.5 ns cycles.
Every value is a register of the shadow timing set.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Reference
     - Default cycles
     - Rule
   * - tRCD
     - 29 ns
     - 12
     - ACT to RD or WR, same bank
   * - tRP
     - 18 ns
     - 8
     - PRE to ACT, same bank
   * - tRAS
     - 42 ns
     - 17
     - ACT to PRE, same bank
   * - tRC
     - 60 ns
     - 24
     - ACT to ACT, same bank (tRAS + tRP)
   * - tRRD_L, tRRD_S
     - 10 ns
     - 4, 4
     - ACT to ACT, other bank in the same group, or in another group
   * - tFAW
     - 50 ns
     - 20
     - at most four ACTs in any window of this length
   * - tCCD_L, tCCD_S
     - one burst
     - 1, 1
     - RD to RD or WR to WR, same group, or another group
   * - tWTR
     - 10 ns
     - 4
     - end of write data to RD, any bank
   * - tWR
     - 20 ns
     - 8
     - end of write data to PRE, same bank
   * - tRTP
     - 7.5 ns
     - 3
     - RD to PRE, same bank
   * - tRTW
     -
     - 7
     - RD to WR, any bank: RL - WL + 1 plus one cycle of bus turnaround
   * - RL, WL
     - 30, 12 device clocks
     - 8, 3
     - read and write latency
   * - tMRD
     -
     - 4
     - MRS to any command
   * - tRFC
     - 180 ns
     - 72
     - REF to any command but NOP, PDE and SRE
   * - tRFCpb
     - 90 ns
     - 36
     - REFpb to ACT of its bank; half of tRFC by assumption
   * - tREFI
     - 32 ms / 8,192
     - 1,562
     - all-bank refresh interval at 1X
   * - tXP, tPD
     -
     - 3, 2
     - PDX to any command, PDE to PDX
   * - tXS, tCKSRE
     -
     - 76, 2
     - SRX to any command, SRE to SRX
   * - retention
     - 32 ms
     - 12,800,000
     - nominal row retention at 1X; weak rows a quarter of it

tRCD and tRP must be at least 2 cycles. The transaction queue updates its
row-hit bits a cycle after the ACT, PRE, PREA or REF that changes them, and
this minimum keeps a column command from acting on a hit bit that is one cycle
out of date. tRFC and tRFCpb must be at least 4 cycles, the earliest point at which the
device can raise ``dev_busy_i`` to extend a refresh (see Rules).

Rules
-----

In the rules, "A to B ≥ t" means that B may be issued t cycles after A or
later. The rules apply to commands as the device executes them.

- ACT to RD or WR, same bank ≥ tRCD. ACT to PRE, same bank ≥ tRAS. PRE to ACT,
  same bank ≥ tRP. ACT to ACT, same bank ≥ tRC.
- ACT to ACT in another bank ≥ tRRD_L in the same bank group and ≥ tRRD_S
  otherwise. A fifth ACT must be at least tFAW after the first of the previous
  four. A REFpb counts as an ACT for tRRD and tFAW.
- RD to RD and WR to WR ≥ tCCD_L in the same bank group and ≥ tCCD_S otherwise.
- RD to PRE, same bank ≥ tRTP. WR to PRE, same bank ≥ WL + 1 + tWR. WR to RD,
  any bank ≥ WL + 1 + tWTR. RD to WR, any bank ≥ tRTW, so read and write bursts
  never meet on the data pins.
- RDA and WRA precharge their bank at the first cycle a PRE would be legal,
  and tRP runs from that cycle.
- PREA needs the PRE timing of every open bank, and tRP then runs for every
  bank, open or not, because a reset can leave banks open that the controller
  does not know of. A PRE to a closed bank is legal and does nothing. REF needs
  every bank closed for at least tRP and every REFpb ended. REF to ACT, REF,
  REFpb or MRS ≥ tRFC. REFpb needs its bank closed for at least tRP, and REFpb
  to ACT of that bank ≥ tRFCpb.
- A refresh ends when its tRFC or tRFCpb has passed and ``dev_busy_i`` is low.
  To extend a refresh, the device must raise ``dev_busy_i`` no later than
  tRFC - 4 (or tRFCpb - 4) cycles after the REF or REFpb record is on the
  port.
- MRS needs every bank closed for at least tRP and every refresh ended, and
  MRS to any command ≥ tMRD.
- PDE needs no burst in flight and every refresh ended, PDE to PDX ≥ tPD and
  PDX to any command ≥ tXP. SRE needs every bank closed for at least tRP, every
  refresh ended and no burst in flight, SRE to
  SRX ≥ tCKSRE and SRX to any command ≥ tXS.
  In power-down and self-refresh only PDX and SRX are accepted.

Timing sets
-----------

Timing registers are written to a shadow set and committed with the commit
register. Each pseudo channel loads the shadow set when it next chooses an
all-bank REF with every bank closed. In per-bank mode a commit makes the
refresh engine issue such a REF. The commit-pending status of a pseudo channel
clears when its set has been loaded. The REFs of the initialization sequence
load a set committed before them. The loading REF, and every rule whose time
started before it (tRC across the REF, for example), keep the old set. Rules
started by later commands use the new one.

Refresh
=======

Each pseudo channel owes refreshes at the rate set by the temperature input
(1X, 2X or 4X), multiplied by four while the retention unit raises its rate
boost for a fallback or a mode change, so rates up to 16X occur. The
accounting unit is the bank interval, tREFI / (``NUM_BANKS`` · rate). Every
cycle the engine adds ``NUM_BANKS`` · rate to a remainder and counts one bank
interval each time the remainder reaches tREFI, so the count has no drift and
a change of rate keeps the part of an interval already elapsed. tREFI must be
at least ``NUM_BANKS`` · rate cycles at the highest rate in use, because at
most one bank interval is counted per cycle.

The balance is the number of bank intervals counted less the refreshes
issued, where a REFpb pays one and an all-bank REF pays ``NUM_BANKS`` in either
mode. A bank interval is the same amount of row age at every rate, so the
balance needs no conversion when the rate changes. Software sees it in
commands of the mode in use: in per-bank mode the owed (positive) or pulled-in
(negative) count is the balance, and in all-bank mode it is the balance divided
by ``NUM_BANKS`` and rounded up. At most ``postpone_max`` may be owed and at
most ``pullin_max`` pulled in. A refresh is pulled in only while no request is
queued for the pseudo channel and its deadline queue is empty, and in
all-bank mode a REF that is owed but not urgent waits for the same. Refresh is urgent when the owed count reaches
``postpone_max``, or is one below it and the next bank interval ends within 16
cycles. One below the limit, the banks are claimed and closed ahead, but the
refresh itself is issued only once it is owed or may be pulled in. With a limit
of 0 the refresh that has just come due is owed while its banks close, so the
count reads 1 for that time, and a limit of 0 behaves as a limit of 1.

A REFpb is steered to a bank of the current round that has no queued row hits.
When every remaining bank of the round has hits and refresh is urgent, one is
forced, which may close a row with queued hits. While a refresh is forced, no
ACT is issued for host requests and the banks it needs take no column
commands, so the owed count never grows past the limit while the refresh
commands fit in the interval. At 16X an all-bank REF is due every 97 cycles at
the reference timing, which leaves 25 cycles beside tRFC for PREA and tRP, so
a busy extension at that rate lets the owed count grow. At any rate, a REF or
REFpb that busy keeps running, or a parity recovery that stops scheduling, for
longer than the slack of the interval lets the owed count pass
``postpone_max``, and the count is then worked off as after a lowered limit.
In per-bank refresh at 4X with a limit of 3 the slack is 73 cycles, less than
one recovery with its reopening ACTs. Apart from these cases and a lowered
limit, the count never passes the limit.

In all-bank refresh, refresh stays urgent from the urgent point until the
balance is at most the limit less 2 · ``NUM_BANKS`` bank intervals, or until
nothing is owed. For that time every bank is held against host ACTs, also
while a REF runs, so the REFs follow each other at tRFC and the balance falls
by the interval less tRFC with each of them. Host traffic runs again after
the pay-down, until refresh is next urgent. The pay-down is needed at high
rates. At 16X only about a quarter of each interval is left beside tRFC, and
a host row opened after each REF would delay the next one by tRAS and tRP, so
the owed count would stay at the limit and queued reads would never be
served. At 16X and the reference timing, a queue that never empties sees
six REFs in about 585 cycles, five of them back to back, and about 120
cycles of host commands between the pay-downs.

The engine reports urgency to the power unit also in power-down and while a
refresh runs, where the tracker allows no refresh. The channel does not enter
power-down while refresh is urgent on either pseudo channel, and it leaves
power-down when refresh turns urgent, also while nothing is owed (see
Power-down). Refreshes pulled in by an idle channel keep its command port busy
but do not restart the power-down count, so the channel reaches power-down at
every rate. With a limit of 1 or less, and wherever pulled-in refreshes are
kept by the retention window, refresh is urgent in the last 16 cycles of every
interval of the mode and restarts the count. The channel then reaches
power-down only where the refresh of the interval has ended (PDE waits for
it) and ``PWR_PD_IDLE`` cycles have passed more than 16 cycles before the
interval ends. At the reference timing (tRFCpb 36) a bank interval shorter
than about 60 cycles, such as the 48.8 cycles of 16 banks at 2X, therefore
never reaches power-down.

Retention window
----------------

A pulled-in refresh visits its rows early, and the device visits them again a
sweep later. The postponement allowance of the device rules must therefore
cover a pull-in and a later postponement together. The engine records the
reach of every refresh it issues: the balance before it, plus in per-bank mode
the banks already refreshed in the current round (less ``NUM_BANKS`` for an
all-bank REF issued in the middle of a round). A refresh must then be issued
while its reach is below the lowest reach recorded in the window plus
max(``postpone_max``, 1) · ``NUM_BANKS``. The window is the current and the
previous epoch of 2\ :sup:`14` all-bank intervals, which holds any sweep of
8,192 refreshes with its postponement.

In effect the limit in bank intervals is the smaller of the count limit and
the lowest reach plus (max(``postpone_max``, 1) − 1) · ``NUM_BANKS``. Refresh is
urgent at that limit, by the same rule as above, even where nothing is owed.
So after *k* all-bank intervals have been pulled in (*k* REFs, or *k* ·
``NUM_BANKS`` REFpb), at most ``postpone_max`` − *k* REFs may be owed until the
epoch of the pull-in has left the window, and where *k* is larger the engine
keeps refreshes pulled in by issuing them as urgent. In per-bank mode with the
usual limits the count limit is the smaller one.

Changes of limit, rate and mode
-------------------------------

.. list-table::
   :header-rows: 1

   * - Change
     - Owed refreshes
     - Pulled-in refreshes
   * - ``postpone_max`` lowered
     - kept, and urgent until the owed count is within the new limit
     - kept
   * - ``pullin_max`` lowered
     - kept
     - the excess is dropped at once
   * - a raised limit
     - new limit applies at once
     - new limit applies at once
   * - rate (temperature or rate boost)
     - kept in bank intervals, so a rise can call for a burst of refreshes
     - kept in bank intervals
   * - per-bank to all-bank
     - the banks already refreshed in the round are added, and a new round
       starts
     - kept
   * - all-bank to per-bank
     - taken only once the balance is below max(``postpone_max``, 1)
     - the excess over ``pullin_max`` REFpb is dropped
   * - timing commit REF in per-bank mode
     - pays ``NUM_BANKS``
     - the excess over ``pullin_max`` is dropped

A REFpb chosen in the cycle that per-bank refresh is given up is issued
after the switch. It belongs to the round whose banks the switch has added
back, so it pays nothing and the new round starts with every bank.

A dropped refresh has already been done, so dropping it raises the recorded
lowest reaches by the same amount. A switch to per-bank refresh also waits
until no REF is running and the balance is below the per-bank limit, because
the REFpb that follows could not start before the next bank interval. Until
the switch is taken, the engine stays in all-bank refresh and asks for a REF
whenever one is owed, whether or not requests are queued. At or above a
lowered limit, and after a switch to all-bank refresh, the owed count may
still rise by one while a refresh is running, and it is back within the limit
once the refreshes owed beyond it have been issued.

Per-bank refresh in use
-----------------------

Per-bank refresh is used while ``REF_CTRL.PER_BANK`` is set and the bank
interval is long enough to force a REFpb within it: tREFI must be at least
16 · ``NUM_BANKS`` · rate cycles, or 24 · ``NUM_BANKS`` · rate cycles with a
postponement limit of 0 or 1. Otherwise the engine refreshes as in all-bank
mode, and its status counts REFs. At the reference tREFI both rules give the
highest rates below, so per-bank refresh is never used at 16X.

.. list-table::
   :header-rows: 1

   * - ``NUM_BANKS``
     - Per-bank refresh up to
     - Shortest bank interval
   * - 8
     - 8X
     - 24 cycles
   * - 16
     - 4X
     - 24 cycles
   * - 32
     - 2X
     - 24 cycles

Self-refresh
------------

While the power unit holds the pseudo channel in self-refresh
(``self_refresh_i`` of the refresh engine high), the device refreshes itself
and its rows do not age. The engine counts no bank intervals, keeps its
remainder, balance, round and recorded reaches, and raises no request and no
hold. It continues from the same state when self-refresh ends.

Temperature and busy
--------------------

``temp_rate_i`` passes a two-stage synchronizer, and a new code takes effect
only after it has been stable for ``temp_stable`` cycles.

A busy input that is still high ``busy_limit`` cycles after tRFC or tRFCpb has
passed is logged as a busy timeout, raises its interrupt, and the refresh is
taken as ended. Every refresh is measured from its own tRFC or tRFCpb. Because
``dev_busy_i`` is shared by the pseudo channel, it extends every REFpb that is
running, and an earlier REFpb can time out while a later one continues. A REFpb
runs until its tRFCpb has passed with ``dev_busy_i`` low, so busy raised for a
later REFpb extends it whenever busy is high at that point, also where busy
rises more than tRFCpb − 4 cycles after the earlier record. Each
busy extension is counted and the longest is kept. Refreshes that end in the
same cycle are counted as one extension with the longest length among them,
and as one busy timeout if any of them reached the limit. A refresh that runs
at a reset is awaited by initialization with the same limit (see
Initialization).

Device rules
============

The testbench's device model follows these rules, and the controller must keep
the invariants they imply.

- A row's age is the time since it was last refreshed or last closed by a
  precharge. An open row does not age, and no row ages in self-refresh.
- Each bank has a refresh row counter. An all-bank REF refreshes the next *R*
  rows of every bank, and a REFpb the next *R* rows of its own bank, with
  *R* = 2\ :sup:`ROW_BITS` / 8,192. One sweep is 8,192 refresh commands per
  bank.
- Normal rows retain data for the nominal retention and weak rows for a quarter
  of it. At 2X and 4X the retention is halved and quartered, for weak rows too.
  A row may exceed its retention by the postponement allowance,
  ``postpone_max`` all-bank intervals (tREFI / rate), in both refresh modes. A
  row that outlives its retention is corrupted.
- Long runs divide the retention and the sweep length by one factor *F*, so
  *R* becomes *F* · 2\ :sup:`ROW_BITS` / 8,192 and tREFI is kept.
- A parity error makes the device ignore the failing command and all later
  ones until the clear pulse.
- The base die sends each weak-row message early enough that a controller that
  meets the message's deadline window keeps the row within its retention. In
  busy mode it appends its refreshes of weak rows to REF and REFpb under
  ``dev_busy_i`` by the same rule. It sends no frames in self-refresh.

Inline ECC
==========

Code
----

Each 64-bit word of a line is protected by a Hsiao (72,64) code with one check
byte. Word *w* of a line is bytes 8\ *w* to 8\ *w* + 7, so words 0 to 3 are in
the first burst of the line and words 4 to 7 in the second. Data bit *j* of a
word is bit *j* mod 8 of its byte *j*/8.

The parity-check matrix has one 8-bit column per code bit. Check bit *i* has
the column with bit *i* alone. Data bits 0 to 55 have the 56 columns of weight
three in lexicographic order of their bit sets, so bit 0 is {0,1,2}, bit 1 is
{0,1,3}, bit 5 is {0,1,7}, bit 6 is {0,2,3} and bit 55 is {5,6,7}. Data bit
56 + *k* (*k* = 0 to 7) has the five bits *k* to *k* + 4, taken modulo 8. Bit
*i* of the check byte is the XOR of the data bits whose column contains bit
*i*. A word and check byte of all zeros are therefore a code word.

The syndrome is the stored check byte XOR the check byte computed from the
data as read. A zero syndrome is clean. A syndrome equal to a data column
names the flipped data bit, which is corrected, and one of weight one names a
flipped check bit, so the data is correct as read. Both are correctable. Any
other syndrome is uncorrectable. A poisoned check byte is the computed check
byte XOR 0xFF, whose syndrome of weight eight is uncorrectable.

Layout
------

The check bytes of slot *s* are in column 56 + *s*/4 of the same row, at byte
8 · (*s* mod 4) + *w* for word *w*. Each such column holds the check bytes of
four lines, a check group, and is called a check burst. Column 63 is unused.
The check columns are ordinary columns for the device and are written and read
with WR and RD.

Reads
-----

A read line is decoded word by word. A clean line returns OKAY. A line whose
words are clean or correctable returns the corrected data with OKAY, and it is
logged as correctable. A line with an uncorrectable word is read once more by
the same queue entry, with its clean check bytes read again from the device.
If a word stays uncorrectable, every beat of the line returns SLVERR with
``s_axi_ruser_o`` set and the data as read, and the line is logged as
uncorrectable. A read that is clean or correctable on the second read is
answered and logged by that read alone. A read forwarded from a queued
full-line write is not decoded.

Writes
------

A word with all eight strobes set is written together with its check byte. A
word with no strobe is not written, and neither is its check byte. A write
whose strobes cover whole words only is done without a read. A write with a
partly strobed word is a read-modify-write of the whole line: the queue entry
reads and decodes the line (with the same single re-read), fills every byte
without a strobe from the corrected old data, and writes all eight words and
their check bytes. Because B was returned when the line was queued, a word
that is not fully strobed and whose old data stays uncorrectable is written
with a poisoned check byte, and the line is logged as uncorrectable and
raises ECC_UE. Every later read of that word answers SLVERR with poison until
a write covers the whole word.

A write line with no strobe on any of its beats is an empty line. Like every
write line it takes a write-buffer slot at its first beat, because its strobes
are known only at its last, so it waits for a free slot like any other. When
its last beat has arrived the slot is free again from the next cycle, and the
line enters no queue. It issues no command, reads and changes no check byte and
takes no entry of the check-burst cache. It retires at its last beat without
waiting for a queue, B stays in AW order per ID, and a burst is answered OKAY unless
another of its lines is a hole or out of range.
An empty line changes nothing, so it needs no place in the order of requests to
its line, and a later read returns the data of the writes to the line that came
before it. A line that is a hole or out of range is dropped as such, with or
without strobes.

Check-burst cache
-----------------

Each pseudo channel caches 16 check bursts, each with a valid and a dirty bit
per byte. A read that misses allocates an entry and issues the fill ahead of
its data bursts, so the in-order return brings the check burst first. A write
deposits the check bytes of the words it writes as dirty bytes, allocating an
entry without a fill if needed. A read that hits an entry but needs a byte that
is not valid issues a fill on that entry. A fill writes only the bytes that
are not valid when it returns and were not dirty at any time since it was
issued, because a write-back acknowledged in between has made such a byte
clean with its newest value (MC-2). A read whose bytes a pending fill would
skip issues a fill of its own. An entry has at most seven fills in flight,
and a read that would issue an eighth waits until one of them has returned.
A dirty entry
is written back as an internal queue entry, a WR of its check burst whose byte
enables are the bytes dirty when it is chosen. It is queued once no write to
its group is waiting in the queue, or earlier when a read or write needs an
entry and none is free. The entry stays in the cache, still matched by
lookups, until the write-back is acknowledged. A new entry replaces one that
is not dirty, not being written back and not in use by a read or write in
flight. While a read or write waits for an entry, queued write-backs are
issued whatever the write watermarks say.

The cache is cleared by reset. Check bytes still dirty in it are lost with
the writes that are not yet performed, so a line whose data reached the device
before a reset and whose check bytes did not can read as correctable or
uncorrectable afterwards.

A flush puts every accepted write and its check bytes on the device before a
planned reset. Writing 1 to CBC_CTRL.FLUSH starts a flush on both pseudo
channels, and CBC_CTRL.BUSY reads 1 from the next access until the flush has
ended. It ends in the first cycle in which, on each pseudo channel, the queue
holds no host write, read-modify-write or scrub entry, every write burst
issued has deposited its check bytes, and the cache holds no dirty byte and
no write-back that is requested, queued or in flight. Every write whose B
response was returned before the write of FLUSH is then on the device with
its check bytes, and a reset after BUSY reads 0 loses none of them, provided
no write was accepted in between. A flush does not change how writes and
write-backs are scheduled, and a write of FLUSH while BUSY is 1 has no
further effect. Writes accepted during a flush, scrub entries included,
extend it, so BUSY can stay 1 under continuous write traffic. Software
therefore stops issuing writes and waits for their B responses before it
writes FLUSH.

Patrol scrub
------------

With SCRUB_CTRL.ENABLE set, a scrub entry is queued every SCRUB_INTERVAL
cycles (0 acts as 1), counted from the cycle the previous one was queued. The
walk alternates the pseudo channels and, within one, steps through slots 0 to
27, then the banks, then the rows, and wraps at the end. A scrub entry needs a
write-buffer slot and waits for one, and a pseudo channel holds at most one
scrub entry at a time. It is a read-modify-write with no strobes, ordered with
host requests to its line like any write. It reads and decodes the line with
the same single re-read. When a word was corrected it writes the whole line
back, corrected, with uncorrectable words poisoned. Otherwise it writes
nothing. Its errors are logged like those of a host read. SCRUB_COUNT counts
the scrub entries queued and SCRUB_FIXED the lines written back.

The walker is held while self-refresh is pending and from the start of a
self-refresh entry to the end of its exit (see Self-refresh). A held walker
queues no new scrub entry and asks for no write-buffer slot, and its interval
count stands still, so the cycles in which it is held do not count towards the
interval. An entry already on offer when the hold starts is still queued, and a
slot granted before it is kept. After the exit the next entry is queued once
the rest of its interval has passed. Outside these periods the walker runs, in
power-down too, and a scrub entry wakes the channel from power-down like any
other queue entry.

Error log
---------

Every final decode of a line, by a read, a read-modify-write or a scrub entry,
gives at most one correctable and one uncorrectable event: the uncorrectable
event names the lowest word that stays uncorrectable, the correctable event
the lowest word that was corrected, each with its syndrome. The log takes the
events of both pseudo channels in arrival order, PC0 first in the same cycle.

ERR_COUNT counts each class and saturates. The FIRST record of a class is
written by its first event after reset or ERR_CLEAR, and the LAST record by
every event. A correctable event sets ECC_CE and an uncorrectable one ECC_UE.

A table of 16 leaky buckets counts correctable events per row (pseudo channel,
bank and row). An event for a row not in the table takes an entry whose count
is zero, or if there is none, replaces the entry with the lowest count, the
lowest index among equals, and the new row's count starts at one. A row
already in the table adds one, saturating at 255.
Every ERR_LEAK.INTERVAL cycles (0 disables the leak) each count above zero
falls by one. When a count reaches ERR_BUCKET.THRESHOLD, ERR_BUCKET_ROW
records the row and ECC_BUCKET is set. A threshold of zero never raises it.
ERR_CLEAR empties the counts, the records and the table.

Retention
=========

Modes
-----

The retention method is set at run time in RET_CTRL.MODE.

.. list-table::
   :header-rows: 1

   * - Code
     - Method
     - Weak rows are refreshed by
   * - 0
     - none
     - the normal sweep only
   * - 1
     - busy
     - the base die, appended to REF and REFpb under ``dev_busy_i``
   * - 2
     - address messages
     - the controller, from sideband frames through the deadline queues
   * - 3
     - controller-held table
     - the controller, from the timing wheel through the deadline queues

The base die takes its method from mode register 15 (MRS with bank[3:0] = 15
and row[7:0] = the mode code). After reset the method in effect is none, and
MR15 is written only during a mode change. The base die ignores frames and
appends until it sees MR15 = 1 or 2. ``dev_busy_i`` is honoured in every mode.

A write of RET_CTRL.MODE that differs from the method being moved to starts a
change in three steps.

1. Both pseudo channels refresh at four times the temperature rate while the
   old method stays in effect, with its deadline entries still served, for one
   4X sweep.
2. MR15 is written with the new code. The MRS needs every bank closed and every
   refresh ended, so the power unit stops both schedulers, issues PREA and then
   MRS on both pseudo channels and enables them again. The new method takes
   effect in the cycle after the MRS is done.
3. The channel stays at 4X for one period of the new method, which is one
   wheel revolution in table mode and one 4X sweep otherwise. It then returns
   to the temperature rate unless fallback is active.

RET_STATUS.CHANGING is high from the write to the end of step 3, and
RET_STATUS.MODE gives the method in effect. A write during a change does not
alter it. When the change ends and RET_CTRL.MODE differs from the method in
effect, the next change starts, so only the last value written counts.

One 4X sweep is RET_SWEEP.INTERVALS (0 acts as 1) intervals of
tREFI >> (temperature shift + 2) cycles, at least one cycle each. Each interval
takes tREFI and the temperature shift at its start, and each sweep takes
INTERVALS at its start. A step that lasts a sweep counts from the cycle after
it begins, and cycles before initialization has finished are not counted, so a
mode written before then waits for it. Long test runs divide RET_SWEEP.INTERVALS
by the same factor as the retention.

Sideband frames
---------------

Each pseudo channel has four data wires and a strobe. A nibble moves in each
cycle with ``sb_strobe_i`` high, and a frame is 12 nibbles (48 bits), most
significant nibble first. The link carries at most one frame per 12 cycles.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - sync, 4'b1010
   * - 43:40
     - type, 4'b0001 for a weak-row message; other values are errors
   * - 39:32
     - sequence number, one more than the previous frame modulo 256
   * - 31:27
     - bank
   * - 26:24
     - zero, ignored by the receiver
   * - 23:8
     - row
   * - 7:0
     - CRC-8 of bits 47:8, polynomial x\ :sup:`8` + x\ :sup:`2` + x + 1,
       initial value zero, most significant bit first

A frame starts at a strobe while the receiver is idle, and every cycle with the
strobe high takes the next nibble. The receiver is idle from reset, after the
12th nibble and after a discard. Inside a frame, up to four consecutive cycles
without a strobe are allowed. The fifth discards the frame as a CRC error, and
the next strobe starts a new frame.

A frame is good when its sync, type and CRC are correct, and a CRC error
otherwise. A good frame is delivered with its bank and row. Its sequence number
is compared with the expected one, which is the previous good frame's number
plus one. A mismatch is a sequence gap, and the frame is still delivered. The
first good frame after reset or after self-refresh exit sets the expected
number without a gap. A bad frame leaves the expected number unchanged.

Each outcome is a one-cycle event in the cycle after the 12th nibble or after
the fifth cycle without a strobe. The bank field uses the low
log2(``NUM_BANKS``) bits and the row field the low ``ROW_BITS`` bits.

Deadlines
---------

Each pseudo channel has a deadline queue of 64 entries. Good frames enter it
while address messages are the method in effect, and so do the entries of the
timing wheel, one per cycle at most. An entry holds the bank, the row and a deadline, which is the push cycle
plus ``RET_WINDOW``. Entries are allocated in arrival order and retire in any
order. An entry is in use from its push until it and every older entry have
retired, so entries are freed in arrival order a cycle after they become the
oldest retired ones. The queue accepts a push while fewer than 64 entries are
in use. A good frame that finds all 64 in use is dropped as an overflow.

An entry retires when an acknowledged ACT of its bank and row is seen, whatever
the ACT's source. A row that is open when it is pushed needs no entry. The
queue offers one entry at a time to the scheduler's row slot, among the
entries that have not retired and have not been issued. While the queue is
urgent it offers the oldest of them. Otherwise it offers the oldest whose bank
is closed, past tRP and tRC, and neither held for nor in a per-bank refresh.
Without such an entry it offers the oldest whose bank is neither held for nor
in a per-bank refresh, and without one of those the oldest of them. The offer is an ACT when the entry's bank is
closed, a PRE when the bank is open on another row, and nothing while its own
row is open. A granted ACT marks the entry issued, and an issued entry is
never offered again, even when its ACT is replayed after a parity error. The
row stays open after the ACT, and the page policy closes it.

Deadlines are in arrival order, so only the oldest entry that has not retired
is compared with the clock. The queue is urgent while that entry's slack (its
deadline minus the current cycle) is below ``RET_URGENT.SLACK``. Its requests
rank above host misses while more than 32 entries are in use. When the oldest
entry reaches its deadline before it retires, a missed-deadline event is
raised once for that entry, and the entry stays and is still served. A
younger entry that passed its deadline meanwhile is reported when it becomes
the oldest. The slack follows the oldest entry two cycles late.

For the update window, a soon flag is raised while the oldest entry's slack is
below ``RET_URGENT.SLACK`` plus the update window. The queue is empty when no
entry is in use. ``RET_DLQ0`` and ``RET_DLQ1`` show the entries in use and the
peak since reset. Deadlines are kept to 25 bits, so an entry must retire
within 2\ :sup:`24` cycles of its deadline.

At a fraction *p* of weak rows, a pseudo channel receives about
3 · *p* · ``NUM_BANKS`` · 2\ :sup:`ROW_BITS` / 8,192 frames per tREFI, because
each weak row needs three extra refreshes per nominal retention. The window
must not exceed 64 · tREFI divided by that rate, so that the queue cannot
overflow at the steady message rate. The table under Budgets gives the bound
at 10 % weak rows. The bound assumes that the frames are spread over the
banks, and the limit for the frames of one bank follows.

Frames of one bank
------------------

The controller guarantees service to an entry only while the queue is urgent.
Before that, weak-row requests rank below host misses until more than 32
entries are in use, and an entry whose bank is open on another row waits for
that bank to close. An urgent queue offers only its oldest entry, so the
entries of one bank are then served one per tRC while the other entries wait.
The frames of one bank must therefore fit into the urgent part of the window.
The base die must send at most *N* = *U* / tRC frames for one bank (rounded
down) in any span of *W* cycles, where *W* is ``RET_WINDOW`` and *U* is
``RET_URGENT.SLACK``, and *N* is never more than the 64 frames that one window
holds at the steady rate. *U* must also exceed the time for which refresh stays
urgent in one pay-down at the highest rate in use (see Refresh), about 400
cycles at 16X and the reference timing, because an urgent entry never passes an
urgent refresh. The table gives *N* with the window at its bound for
10 % weak rows, *U* at a quarter of the window as in the reset values (25,000
and 6,250 cycles), and tRC at its default of 24 cycles.

.. list-table::
   :header-rows: 1

   * - Banks
     - Rows per bank
     - *W*
     - *U*
     - *U* / tRC
     - Frames of one bank per window
   * - 8
     - 8,192
     - 41,653
     - 10,413
     - 433
     - 64
   * - 8
     - 16,384
     - 20,826
     - 5,206
     - 216
     - 64
   * - 8
     - 32,768
     - 10,413
     - 2,603
     - 108
     - 64
   * - 8
     - 65,536
     - 5,206
     - 1,301
     - 54
     - 54
   * - 16
     - 8,192
     - 20,826
     - 5,206
     - 216
     - 64
   * - 16
     - 16,384
     - 10,413
     - 2,603
     - 108
     - 64
   * - 16
     - 32,768
     - 5,206
     - 1,301
     - 54
     - 54
   * - 16
     - 65,536
     - 2,603
     - 650
     - 27
     - 27
   * - 32
     - 8,192
     - 10,413
     - 2,603
     - 108
     - 64
   * - 32
     - 16,384
     - 5,206
     - 1,301
     - 54
     - 54
   * - 32
     - 32,768
     - 2,603
     - 650
     - 27
     - 27
   * - 32
     - 65,536
     - 1,301
     - 325
     - 13
     - 13

A threshold *U* at or above the window makes every entry urgent from its push,
so entries are served strictly in arrival order and the table does not hold.

Beyond the limit the controller serves the entries as usual. An entry that
reaches its deadline first is a missed deadline, and a good frame that finds 64
entries in use is dropped as an overflow, both as described above. Either event
is counted and enters fallback (see Fallback), which raises RET_FALLBACK. The
row of a dropped frame is never refreshed for its message.

Controller-held table
---------------------

The weak-row table holds 8,192 entries of 39 bits in an SRAM. RET_TABLE_LEN
gives the number of valid entries, which must be sorted by slot in ascending
order. The table covers at most 8,192 weak rows per channel, which is 1.56 % of
the default stack, and a stack with more weak rows must use a device-initiated
mode.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 38:33
     - reserved, stored and read back
   * - 32
     - pseudo channel
   * - 31:27
     - bank
   * - 26:11
     - row
   * - 10:0
     - wheel slot

Software reaches the table through WR_ADDR, WR_DATA0 and WR_DATA1 while the
wheel is stopped, that is while the method in effect is not table mode. An
access while the wheel runs answers PSLVERR. The table is not cleared by reset.

The timing wheel has 2,048 slots. It starts at slot 0, with the scan at entry
0, in the cycle after table mode takes effect. A slot lasts
RET_WHEEL.SLOT_PERIOD >> temperature shift cycles (at least one), taken in the
cycle before the slot begins, so a revolution keeps pace with the shortened
retention at 2X and 4X. The wheel stops when another method takes effect and
starts again from slot 0 at the next change to table mode.

The scan reads one entry per cycle in table order. An entry whose slot is at or
before the current slot is pushed into the deadline queue of its pseudo
channel. While that queue is full the scan waits, even if the other queue has
room. An entry is late when a slot starts while it is still unscanned and its
slot is an earlier one. Each slot start that finds a late entry is one overflow
event, and the scan goes on with the late entries. When the wheel returns to
slot 0 the scan goes back to entry 0, and entries of the last revolution that
are still unscanned are dropped with one overflow event.

Software must choose SLOT_PERIOD and RET_WINDOW so that
2,048 · SLOT_PERIOD + RET_WINDOW does not exceed the weak-row retention at 1X,
and should place no more entries in a slot than it has cycles.

Fallback
--------

Fallback raises the whole channel to four times the temperature rate. It is
entered on any of the cause events below.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Event
   * - 1
     - CRC error
     - a frame with a bad CRC, sync or type, or a strobe gap, in message mode
   * - 2
     - sequence gap
     - a good frame with an unexpected sequence number, in message mode
   * - 3
     - queue overflow
     - a good frame while its deadline queue is full (the frame is dropped),
       or a wheel overflow event
   * - 4
     - missed deadline
     - a deadline reached by an entry that is still pending
   * - 5
     - busy timeout
     - ``dev_busy_i`` held past ``busy_limit``, in busy mode

Outside message mode every frame, good or bad, is counted as stray and causes
no fallback. Outside busy mode a busy timeout is logged in the refresh status
and raises BUSY_TIMEOUT, but it causes no fallback, because the refresh it
ends carries no appended weak-row refreshes. Each event increments its 16-bit saturating count, and events of
both pseudo channels in one cycle count separately. RET_STATUS.FIRST_CAUSE
holds the code of the first event after reset or after a write of
RET_STATUS.CLEAR, the lowest code when several come in one cycle. CLEAR sets
the counts and FIRST_CAUSE to zero and leaves the fallback state alone. An
event in the cycle of a CLEAR is counted after it.

An event outside fallback enters it and sets the interrupt RET_FALLBACK
(bit 4). Fallback ends after RET_EXIT.SWEEPS (0 acts as 1) consecutive clean
4X sweeps, timed from the last cause event, and every further event starts the
count again. The deadline queues keep being served in fallback. A lost message
cannot be recovered, so its row may decay, and ECC then reports the row when
it is read.

Budgets
=======

Random reads are bounded by tFAW at four ACTs per 20 cycles per pseudo
channel, 312 ACT slots per tREFI. Sequential reads are bounded by the check
bursts at 8/9 of the column slots, 88.9 % of 64 bytes per cycle. The table
gives the share of the tFAW bound that per-bank refresh and weak-row ACTs
take at each geometry. Only the default geometry carries the targets. At 32
banks per-bank refresh alone leaves less than 90 % of the tFAW bound, so
random-read workloads there use all-bank refresh.

.. list-table::
   :header-rows: 1

   * - Banks
     - Rows per bank
     - REFpb share
     - Weak ACTs at 1 %
     - Weak ACTs at 10 %
     - Frames per tREFI at 10 %
     - Window bound at 10 %
     - Table coverage
   * - 8
     - 8,192
     - 2.6 %
     - 0.08 %
     - 0.8 %
     - 2.4
     - 41,653
     - 6.25 %
   * - 8
     - 16,384
     - 2.6 %
     - 0.15 %
     - 1.5 %
     - 4.8
     - 20,826
     - 3.12 %
   * - 8
     - 65,536
     - 2.6 %
     - 0.61 %
     - 6.1 %
     - 19.2
     - 5,206
     - 0.78 %
   * - 16
     - 8,192
     - 5.1 %
     - 0.15 %
     - 1.5 %
     - 4.8
     - 20,826
     - 3.12 %
   * - 16
     - 16,384
     - 5.1 %
     - 0.31 %
     - 3.1 %
     - 9.6
     - 10,413
     - 1.56 %
   * - 16
     - 65,536
     - 5.1 %
     - 1.23 %
     - 12.3 %
     - 38.4
     - 2,603
     - 0.39 %
   * - 32
     - 8,192
     - 10.2 %
     - 0.31 %
     - 3.1 %
     - 9.6
     - 10,413
     - 1.56 %
   * - 32
     - 16,384
     - 10.2 %
     - 0.61 %
     - 6.1 %
     - 19.2
     - 5,206
     - 0.78 %
   * - 32
     - 65,536
     - 10.2 %
     - 2.46 %
     - 24.6 %
     - 76.8
     - 1,301
     - 0.20 %

The idle row-hit read takes RL plus 12 cycles from the AR handshake to the
first R beat when its check burst is cached, and RL plus 13 when the check
burst is read first, against a target of RL + 14.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - AR handshake to map and reorder-buffer allocation
     - 1
   * - queue insert
     - 1
   * - scheduler stages
     - 2
   * - scheduler command register (the PHY port's launch stage), write-buffer read,
       output register
     - 3
   * - check burst, when it is not cached
     - 1
   * - second data burst
     - 1
   * - device read latency
     - RL
   * - read data register, decode, line assembly, reorder buffer bypass to R
     - 4

Power and updates
=================

Power management, the update windows and the retention mode-register write
share one rule: the controller first stops choosing host commands, then stops
scheduling, and then issues its own row commands on both pseudo channels under
the usual timing rules. Scheduling resumes when both pseudo channels have taken
the last of them. No power step, update or mode-register write starts while a
parity recovery runs on either pseudo channel.

Power-down
----------

With ``PWR_CTRL.PD_ENABLE`` set, the channel enters power-down after
``PWR_PD_IDLE`` idle cycles (0 acts as 1). A cycle is idle when, on both pseudo
channels, the transaction queue is empty, no refresh is owed, the deadline
queue is empty, the PHY command port has no command in flight and no read
outstanding, and no recovery runs, and when no update, mode-register write or
wheel wake is pending. A refresh that is urgent while nothing is owed (see
Retention window) counts as owed here. A cycle that is not idle only because a
command port is busy neither counts nor restarts the count. Every other cycle
that is not idle restarts it. An idle channel pulls in a refresh every bank
interval, which at 2X and above is shorter than the reset ``PWR_PD_IDLE``, and
these refreshes do not keep it out of power-down unless refresh turns urgent
in every interval (see Refresh). Scrub entries and
check-burst write-backs are queue entries here, so each restarts the count. No
power-down entry starts while self-refresh is pending (see Self-refresh).
Scheduling stops in the cycle after the last idle cycle of the count, and PDE
is issued on both pseudo channels. Banks may stay open in power-down.

The channel leaves power-down with PDX on both pseudo channels when a queue
receives a request, a refresh becomes owed or urgent, a deadline queue receives
an entry, an update or a mode-register write is requested, the wheel wakes, or
``PD_ENABLE`` is cleared. Scheduling resumes once both have taken PDX, and the
tracker holds every command for tXP. An exit condition that appears before
either pseudo channel has taken PDE abandons the entry, and no PDE is issued.
Once one pseudo channel has taken PDE, both complete the entry and then exit.

No refresh is issued in power-down. An idle channel therefore stays there
until the refreshes pulled in before the entry are used up and one is owed or
urgent. It then leaves power-down, issues the owed refreshes, pulls in again
and enters power-down after the count.

Self-refresh
------------

With ``PWR_CTRL.SR_ENABLE`` set, self-refresh is due when no host line has
been queued on either pseudo channel for ``PWR_SR_IDLE`` consecutive cycles (0
acts as 1). Only a host line in a queue restarts this count. Scrub entries and
check-burst write-backs do not restart it, and neither do refreshes, deadline
entries, updates and the wheel, because they recur in an idle channel. These
hold off the entry instead.

Self-refresh is pending in a cycle, in the active state or in power-down, in
which it is due and, in addition, no host line is queued, both deadline queues
are empty, both sideband receivers have been idle for three cycles, no update,
mode-register write or wheel wake is pending and no recovery runs. The patrol
scrub walker is held in every cycle that follows a pending cycle (see Patrol
scrub). The entry starts in a pending cycle that follows a pending cycle, in
which both transaction queues are empty (scrub entries and write-backs
included) and the walker has no scrub entry on offer. So the entry waits for
the scrub entries already on offer or queued to complete. From power-down the
channel first issues PDX. Scheduling stops, and PREA and then SRE are issued on
both pseudo channels. A refresh owed at the entry stays owed. The walker stays
held from the start of the entry to the cycle in which both pseudo channels
have taken SRX, and runs again from the next cycle. After an abandoned entry it
runs again from the first cycle in the active state, until self-refresh is
pending again.

Pending supplemental refreshes delay the entry: while a deadline queue holds an
entry, the scheduler keeps running and serves it, and the entry starts only
once both queues are empty. A frame that arrives during the entry, or any exit
condition below, abandons the entry as long as neither pseudo channel has taken
the PREA or the SRE that is currently issued.

Each refresh engine is told of self-refresh from its SRE to its SRX. It keeps
its owed and pulled-in counts and its round, and accrues nothing while the
device refreshes itself. The channel leaves self-refresh with SRX on both
pseudo channels when a queue receives a request, a deadline queue receives an
entry, an update or a mode-register write is requested, the wheel wakes, or
``SR_ENABLE`` is cleared. A refresh that falls due does not end self-refresh.
In table mode the wheel keeps running in self-refresh, so its wake ends it.
After SRX the tracker holds every command for tXS, and the sideband receivers
resynchronize, so that the first good frame sets the expected sequence number.

``PWR_STATE`` reads 1 from the cycle after the last PDE is taken to the cycle
in which the last PDX is taken, and 2 likewise from SRE to SRX. When several
actions are due in the active state, they are taken in this order: the
mode-register write, a PHY update, a controller update, self-refresh entry,
power-down entry.

.. list-table::
   :header-rows: 1

   * - Action
     - Commands on each pseudo channel
   * - power-down
     - PDE, then PDX at the exit
   * - self-refresh from the active state
     - PREA, SRE, then SRX at the exit
   * - self-refresh from power-down
     - PDX, PREA, SRE, then SRX at the exit
   * - retention mode-register write
     - PREA, MRS with bank[3:0] = 15 and row[7:0] = value

A reset in power-down or self-refresh leaves the device there, and
initialization issues PDX and SRX once a refresh running at the reset has
ended (see Initialization).

PHY update
----------

When ``phy_upd_req_i`` rises, the controller stops choosing host row and column
commands on both pseudo channels, while refresh, weak-row and idle-close
commands continue. It waits until no refresh is owed or urgent and no deadline
entry is soon on either pseudo channel. An entry is soon when its slack is
below ``RET_URGENT.SLACK`` + ``UPD_WINDOW.MAX``. The margin is counted from this
check, before scheduling stops and the ports drain, so the drain time comes off
it, and an entry can turn urgent in the last cycles of a window of full length,
at most the drain time before the window ends. Scheduling then stops, and once both PHY command ports have
no command in flight and no read outstanding, ``phy_upd_ack_o`` rises. The
urgency of refresh reaches the power controller one cycle after refresh turns
urgent. A refresh that turns urgent at least two cycles before the
acknowledgement would rise resumes scheduling until it has been issued. One
that turns urgent in the cycle before lets the window open, and the window then
closes as an overrun. The acknowledgement therefore follows the request within
the time needed to issue at most ``postpone_max`` owed refreshes, serve the
soon deadline entries and return the reads in flight.

The acknowledgement stays high while the request is held, for at most
``UPD_WINDOW.MAX`` cycles (0 acts as 1), and it falls in the cycle after the
request falls, after which scheduling resumes. Refreshes fall due during the
window and can only be issued after it, so the acknowledgement also falls two
cycles after refresh turns urgent on either pseudo channel (see Refresh). A
request still high when either limit is reached is an overrun: the
acknowledgement falls, ``UPD_OVERRUN.COUNT`` counts it, interrupt bit 8
(UPD_OVERRUN) is set, and scheduling resumes. That request gets no second
window, so the PHY must lower it before it asks again. A request that falls
before the acknowledgement ends the drain.

A running refresh does not hold off the window, also one that ``dev_busy_i``
holds past tRFC or tRFCpb, because it has already been issued. Such a window
opens under the same conditions as any other, with no refresh owed or urgent,
and the refresh may end inside it. While an all-bank REF runs, refresh does
not turn urgent for the window, because no refresh can be issued before that
REF ends. A window opened over a REF held by busy therefore stays open until
busy falls, and it closes two cycles after the REF ends if refresh is urgent
by then. A REFpb held by busy does not delay the urgent point, because REFpb of
other banks can be issued beside it.

The refresh limit keeps the owed count within ``postpone_max`` and the
retention window at every rate, including the four times higher rate of a
retention fallback, in both refresh modes and for every value of
``UPD_WINDOW.MAX``. Only a busy extension lets the count grow further, as it
does outside a window. A window opened with nothing owed or pulled in lasts fewer
than max(``postpone_max``, 1) refresh intervals of the mode at the current rate,
where the interval is tREFI / rate for all-bank refresh and
tREFI / (``NUM_BANKS`` · rate) for per-bank refresh. With the default timing,
16 banks and ``postpone_max`` of 8, per-bank refresh allows a window of at most
780 cycles at 1X, 390 at 2X and 195 at 4X, and all-bank refresh at most 3,123
cycles at 4X. A PHY that needs a longer window must be served at a lower
rate or with a higher ``postpone_max``.

Controller update
-----------------

With ``UPD_INTERVAL`` not 0, a controller update falls due every
``UPD_INTERVAL`` cycles, counted without pause from the end of initialization.
The controller drains as for a PHY update, raises ``ctl_upd_req_o`` and holds
it until ``ctl_upd_ack_i`` has risen and fallen. It lowers the request earlier
after ``UPD_WINDOW.MAX`` cycles or two cycles after refresh turns urgent, as
for a PHY update, and either counts as an overrun. An interval that ends
while a controller update is pending or in progress is merged into it. A
pending PHY request is served first.

Mode-register write
-------------------

The retention unit's write of mode register 15 is issued as PREA and then MRS
on both pseudo channels. In the active state the controller first stops host
commands and waits until both PHY command ports are idle, so that no second
burst of a line is left waiting for a bank that PREA closes. This relies on
the second burst following the first within the three cycles of the port, so
tCCD_L and tCCD_S must not be programmed above 3 while a retention mode change
can take place.

.. include:: registers.rst

============================
Banff-HBMC microarchitecture
============================

Banff-HBMC is one top level, ``bhm_top``, that holds the channel units and two
instances of the pseudo-channel wrapper ``bhm_pc``. The channel units are the
host port, the reorder buffer, the register block, the initialization
sequencer, the power unit and the temperature filter. Each ``bhm_pc`` contains
the transaction queue, the scheduler, the bank and timing tracker, the refresh
engine, the deadline queue and the PHY command port with its read return. The
pins, the registers and the rules seen from outside are specified in
``interface.rst`` and ``registers.rst``.

::

           AXI4 AW, W, AR, B                                AXI4 R
                  |                                            ^
      +-----------v---------------+  allocate  +---------------+--+
      | bhm_host_port             |----------->| bhm_rob          |
      |   bhm_axi_split  AR, AW   |            |   bhm_rob_wr     |
      |   bhm_addr_map   AR, AW   |            |   128 x 512 RAM  |
      |   bhm_wdb  2 x 64 x 576   |            +--------^---------+
      |   bhm_bresp               |                     |
      +-----+-----------------^---+                     | decoded lines
            | line requests   | write buffer reads      |
      +-----v-----------------+-------------------------+---------------+
      | bhm_pc, one per pseudo channel                  |               |
      |   bhm_txq <-------- read done ------------ bhm_rd_return <------+--- PHY
      |      |                                          ^               |
      |      | queue state                              | tags          |
      |      v                                          |               |
      |   bhm_sched --------- commands ----------> bhm_phy_port --------+--> PHY
      |      ^    ^        |                                            |
      |      |    |        | chosen commands to bhm_txq,                |
      |      |    |        v bhm_timing and bhm_refresh                 |
      |      |    +---- bhm_timing <--- dev_busy_i                      |
      |      |              | readiness                                 |
      |      |              v                                           |
      |      +---------- bhm_refresh <--- temperature shift             |
      +-----------------------------------------------------------------+

      bhm_init offers initialization commands to both schedulers, and
      bhm_regs (APB4) drives the settings of all units and collects status.

A command chosen by the scheduler in cycle *t* is held in the scheduler's
command register in cycle *t* + 1, where the tracker, the queue, the check-burst
cache, the refresh engine, the deadline queue and the PHY command port take it.
It shows in the tracker's state at *t* + 2 and in the queue state at *t* + 2.
The register is the PHY port's launch stage, so the command is on the pins at
*t* + 3. No path runs from the tracker's readiness through a pick into another
unit in one cycle.

The shared modules are ``bhm_fifo`` (registered count, no push when full),
``bhm_rr_arb``, ``bhm_age_matrix``, ``bhm_sync`` and ``bhm_ram_1r1w``. The RAM
wrapper keeps arrays of up to 4,096 bits in flops and maps larger ones onto
64-bit wide one-read one-write register files of 64 or 128 words, whose
behavioural models are in ``rtl/macros/``. Its read is registered, and a read
of the word being written in the same cycle returns undefined data.
The single-port wrapper ``bhm_ram_sp`` keeps the same flop limit and maps
larger arrays of 39-bit words onto 2048 × 39 single-port RAMs. Its read data
appears in the cycle after the read and is undefined after a write.

Host port
=========

Each address channel has a ``bhm_axi_split``. At the handshake the splitter
decodes the burst into its beat count, the beats per line, the beat cap of the
first line and the wrap window, and stores it in a two-entry burst FIFO. The
AW splitter also has a 16-entry queue ahead of that FIFO, which takes the
bursts that find the FIFO full or the queue not empty and moves its oldest
burst into the FIFO whenever the FIFO has room. The splitter thus reads its
burst through a two-way selection only, and the queue fills only with more
than 16 bursts stored. The splitter presents one line per cycle with its ID,
line address, beat count and a last-line flag, stepping the address inside
the 4 KB page or inside the wrap window. The line address is held in a
register of its own, so the address map sees no selection ahead of it. When
the head burst finishes, the register takes the address of the burst behind
it, which is the one last pushed into the two-entry FIFO or the one entering
the FIFO in that cycle. FIXED bursts and WRAP bursts of up
to 64 bytes are a single line. A longer WRAP burst that starts in the middle
of a line visits that line twice.

Each splitter output feeds a combinational ``bhm_addr_map``. Each field bit is
a 34-to-1 selection from the line address, and each bank bit is then XORed
with the parity of the row ANDed with its mask. A line is a hole when
slot[4:2] is all ones, and out of range when it has a set bit outside the
selected bits.

A read line allocates a reorder-buffer entry in the cycle it leaves the
splitter. The buffer offers its next free index a cycle ahead, and the line
carries that index into the queue. A hole or out-of-range read line is marked
as a decode error in the reorder buffer and does not enter a queue.

A write line waits in a four-entry line FIFO for its data. ``bhm_wdb`` accepts
W beats only for the line at the head of that FIFO, so W is held until its AW
has been split. The first beat of a line takes the lowest free slot of a
64-bit free map, and each beat is written into the slot under its strobes.
The index of the lowest free slot and a flag that any slot is free are
registered from the map's next value, so the search over the map is not on
an output path. The search runs on the map with the released slots, once
with the current lowest slot taken and once without, and the W handshake,
which decides whether that slot is taken, and an empty line's slot are
applied after it.
The strobe field of the slot is cleared by the first beat and accumulated by
the later ones. At the last beat the request, with a full-word and a
partial-word bit for each 64-bit word, goes to the four-entry write FIFO of its
pseudo channel, and W is held while that FIFO is full. A dropped write line
consumes its beats, takes no slot and needs no room in a write FIFO. A line
whose accumulated strobes are all clear at its last beat is marked empty, and
its slot is set free in the free map in the same edge. It enters no write FIFO,
but its beats wait for room in one like those of any line, because it is known
to be empty only at its last beat. A one-beat empty line thus
allocates and frees the slot together and leaves it free. The buffer keeps one
copy per pseudo channel, so that each can read a 256-bit half in each cycle,
and both copies are written together.

Besides the RAM, every slot holds its strobes and a poison bit per word in
flops. The strobe copy follows the W beats and lets a merge find the bytes
without a strobe without a RAM read. A merge carries the corrected old line of
a read-modify-write or scrub entry. It is written under the bytes without a
strobe, sets the strobe field of the slot to all ones in the RAM, and sets the
poison bit of every word that the merge marks as poisoned and that is not
fully strobed. The buffer takes one merge per cycle, alternating between the
pseudo channels when both wait, and W is held in that cycle. The poison bits
of a half are read out with its data, one cycle after the read.

A scrub slot is the lowest free slot and is granted only in a cycle in which
W allocates none. Its strobes and poison bits start clear, so a scrub merge
fills the whole line. Each pseudo channel frees up to two slots per cycle, one
for a write whose last burst was acknowledged and one for a scrub entry that
wrote nothing.

Each pseudo channel has its own insert path after the address map, made of a
four-entry read FIFO and a four-entry write FIFO. A read line enters the read
FIFO of its channel in the cycle it takes its reorder-buffer entry, and its
allocation request waits only for room in that FIFO, so it never waits for a
write. A hole or out-of-range read line enters no FIFO, but it also waits for
room in the read FIFO of the channel its address selects, to keep the map's
range check off the allocation request. A complete write line enters the write FIFO of its channel at its last
beat and never waits for a read. Each channel offers the head of one of its two
FIFOs to its queue through an output register, so the queue sees a request and
a valid flag straight from flops. The register is loaded from the head of a
FIFO whenever it is empty or its line is taken. A line that arrives at an
empty FIFO while the register can be loaded goes straight into the register,
so a read line still reaches its queue in the cycle after its allocation and
a write line in the cycle after its last beat. The request register has no
reset, because the flops with one are too weak for the queue's same-line
compare, and it is read only behind the valid flag. When both kinds wait they are
loaded in turn, and a loaded line stays offered until the queue takes it, so
the request is stable. Both channels can insert in the same cycle. A dropped
or empty write line enters no FIFO.

A line in the output register counts against the FIFO of its kind, so the
room of a channel is four read lines and four write lines in all, of which
the register holds at most one. The full flags are formed from the FIFO
counts and the register's kind, all of them flops.

The splitters stay in order per direction, so a channel whose queue takes
nothing holds back the other channel only once its own FIFOs are full. The
read splitter stops when its next line goes to a channel without read room,
so a held channel absorbs four read lines. W stops when the line at the
head of the write-line FIFO goes to a channel without write room, so a held
channel absorbs four complete write lines. AW stops behind that line once
four lines wait for their data (below). Write responses stay in AW order per
ID, so a burst with a held write line keeps its entry of the response table,
and so does every later burst of its ID. AW also stops once 16 bursts are
open. Up to those limits, and whenever the lines of a direction do not
alternate between the channels, the other channel keeps its rate of one line
per cycle.

The host port counts the write lines accepted on AW whose last beat has not
arrived. The AW splitter registers the offset, length, size and burst type on
the address channel in every cycle and gives from them the line count of
the burst taken in the cycle before, one more than the line offset of the
last beat from the first beat's line. The counter adds that count a cycle
after the handshake, which keeps the AW ports off the counter, and loses one
at every line's last beat. A flag registered with the counter tells whether it
is four or more. AW is held while the head of the write-line FIFO is a line
without room in its channel, which is the line that stops W, and either the
flag is set or a burst was taken in the cycle before, whose lines the flag
does not hold yet. Behind a stopped W, AW thus takes at most one burst in
two cycles.
The count includes the lines of bursts not yet split, so a burst taken while
fewer than four lines wait is taken whole. The AW splitter stores more
bursts than the response table opens, so it never stops AW by itself, and a
master may send AW up to 16 bursts ahead of W.

``bhm_bresp`` opens the lowest free entry at each AW handshake and holds
``s_axi_awready_o`` low while all 16 entries are open. The entry index is
queued in AW order, and a write line takes the index at the head of that queue
as its tag when it leaves the splitter. The head moves on at the last line of
the burst. Each entry counts the lines of its burst that have left the
splitter and not yet retired, and it records that the last line has been split
and whether a line was dropped. A line retires when its queue takes it, or in
the cycle after its last beat when it is dropped or empty. Up to three lines
retire in one cycle, one per channel and one dropped or empty line, from any
bursts and in any order. A burst is finished once its last line has been split
and its count is zero.

Each entry also takes its ID at the AW handshake, with a mask of the open
entries of the same ID, which are the older bursts of that ID. A response
clears its entry's bit in every mask. A finished entry whose mask is clear may
answer, and a round-robin arbiter over the entries picks one of them into the
response register, so B is in AW order per ID although the lines of a burst
can reach the two queues in either order, and bursts of different IDs answer
in any order. The register holds the response until ``s_axi_bready_i``, and
the next pick is formed meanwhile with the shown entry left out and removed
from the masks, so a later burst of the same ID can follow in the next cycle.
``s_axi_bready_i`` only selects whether the pick is loaded. The response is
DECERR when any line of the burst was dropped.
At most 13 lines of a burst are between the splitter and retirement (four in
the write-line FIFO, four in the write FIFO and output register of each
channel, and one dropped or empty line), so the count has four bits.

Reorder buffer
==============

Each of the 128 entries holds an ID, the beat count, the last-line flag,
decode-error and poison flags, and a successor index. Entries of one ID form a
chain. At allocation a lookup of the chain tails by ID links the new entry
behind the tail of its ID. The entry becomes a new head when there is no such
tail or the tail is picked in the same cycle.

The allocated ID goes only to the tail compares and to one register, from
which it is written into the entry in the next cycle. Until then the lookup
and the pick read the ID from that register. The new entry's head flag is likewise
held in registers of its own for one cycle and then merged into the head
flags. It is kept in four copies, each of which serves 32 entries, so the
flag does not drive all 128 candidates of the arbiter. The copies carry the
keep attribute, because synthesis otherwise joins equal registers. Otherwise the hold buffers on the short path from ``alloc_id_i`` to
the ID store, and the fan-out of one head decision to 128 flags, would fall
on the path through the tail lookup. The head decision itself does not wait
for the 128-bit pick. Because at most one tail matches, the match is looked up
under the grant and under the line being written, and the pick's two causes,
a grant or a bypass, only select between the two.

``bhm_rob_wr`` merges the decoded lines of both pseudo channels into one write
port. The oldest of two skid entries and the two arriving lines is written,
and the rest go to the skid in order. A pseudo channel delivers at most one
line every two cycles, so two skid entries are enough. The skid keeps a valid
flag per entry and a copy of the first entry's index in a register of its
own, because that index addresses a lookup of every entry field.

R is served by a round-robin arbiter over the chain heads and the latched
successor whose data is present. The arbiter finds its grant and its next
mask from an OR of the requests below in log steps, because the borrow chain
of a subtraction across 128 requests is too slow. When an entry is picked, its successor index
and link are latched for the next cycle, so one ID can return a line in each
cycle without walking the chain. A line that arrives for a head while no
stored line waits bypasses the RAM into the output register. Otherwise the
line is read from the RAM at the pick, and the RAM output holds it while R
stalls. The output stage repeats the line on each of its beats, sets RLAST on
the last beat of the last line, and answers DECERR with zero data for a decode
error and SLVERR when the poison flag is set. The final beat frees the entry.

The output register holds the picked entry as a one-hot vector, a beat index
that counts up from the pick, and a final-beat flag. The ID and the last,
decode-error and poison flags are copied into registers of their own at the
pick, so R's sideband leaves the unit straight from flops. A bypassed line
gives its own poison flag, and a decode-error entry never receives a line, so
it is never bypassed. The beat count is needed only for the final-beat flag
and is read from the output entry after the register. This is safe because an
entry's fields do not change between its allocation and its free.

Transaction queue
=================

``bhm_txq`` holds ``QUEUE_DEPTH`` host entries and 8 internal entries above
them, all in flops. A host line takes the lowest free host entry, and the ready
output is registered from the next-state valid bits. A read becomes a READ
entry, a write whose strobes cover whole words only (no partly strobed word,
no strobes at all included) a WRITE entry, and any other write an RMW entry.
The full flag marks a write with every byte strobed, the only kind of entry a
read may be forwarded from.

The internal entries take check-burst write-backs (CHECK_WB) and scrub lines
(SCRUB) from a second insert port, at the lowest free internal entry. A
write-back needs one free internal entry. It has no place in the line order,
never matches a host line, and can be inserted in the same cycle as a host
line, in which case the age matrix takes it as the older of the two. A scrub
line needs two free internal entries, so that it can never take the last one
from a write-back, and the queue holds at most one. It goes through the line
compare like a host write, so it takes the insert cycle, and the host ready is
low in the cycle a scrub line is accepted. Both readiness flags of the
internal port are registered from the next state.

At insert the line is compared with all live entries on bank, row and slot.
The new entry records the current tail of its line as its predecessor and
becomes the tail, and it is ready once that predecessor has retired. Two reads
of one line therefore run one after the other unless both are forwarded. The
same compare on slot[4:2] sets the check-shared flag for the ECC datapath.

A read attaches to the last write of its line when that write is full and has
issued no burst. The read is ready at once, takes the buffer slot of the write
and issues two forwarded bursts. The write counts its attached reads and is
not ready until each has issued its last forwarded burst. Because a line has
at most one last write, the attach is decided per entry from that entry's own
flags. The attach is held in a flag of the write for one cycle and added to
the count in the next, so it goes straight to a register, and the write is
ready only when both the flag and the count are clear. The queue sees a
burst a cycle after its choice, so the write may already have a burst chosen
when the read attaches. The attach is therefore checked against the write's
first burst in the command register in the cycle of the insert and in the
cycle after it, which holds the burst chosen in the insert cycle. In either
case the attach is undone and the read waits behind the write like any other.
The first compare is made before a register that holds the undone read
one-hot, so the forward and ready flags that the picks read stay one gate from
a flop, and the second clears the read's forward flag before stage 1 first
offers the read. A read that meets any other write waits behind it.

An entry advances on each burst the scheduler itself issues (phase DATA1, or
DONE on the last burst). RMW and SCRUB entries start in a read phase, which is
issued like a read but never with RDA. The read return answers each device
line with one of three results:

==============  ==========================================================
Result          Effect on the entry
==============  ==========================================================
``RD_FINAL``    a READ is done, a SCRUB retires
``RD_RETRY``    back to phase DATA0 with the retried flag set
``RD_MERGE``    an RMW or SCRUB entry waits for its merge (``RMW_MERGE``)
==============  ==========================================================

When the write buffer has taken the merged line, ``merge_done`` turns the
entry into a write (``RMW_WRITE``, write set, phase DATA0), and it issues two
write bursts. A write-direction entry (WRITE, CHECK_WB, or RMW and SCRUB in
their write phase) retires in the cycle after its last burst reaches the queue. A READ
or SCRUB entry that is done retires once its predecessor has retired, so a
later write to the line waits while a read of it is in flight. The pending
write count follows the write-direction entries with a burst left: WRITE and
CHECK_WB from their insert, RMW and SCRUB from their merge, each until its
last write burst.

The row-hit flag of an entry is set at insert from the open-row table when its
bank is open on its row with no auto-precharge pending. After that it follows
the ACT, PRE, PREA, REF, RDA and WRA commands of the command register one cycle
late, which keeps the update off the path of the tracker's state. The stale
cycles are harmless because a column command also needs the bank open with
tRCD met in the tracker. The per-bank hit summary is patched for the lagging
command, and stage 1 gives a bank activated in either of the two previous
cycles no PRE candidate.

A 12-bit saturating age counter marks an entry starving once it reaches
``age_cap``. A starving entry still yields the row slot to weak-row
requests while the deadline queue is more than half full, so its wait is
bounded by the age cap plus the time the queue takes to fall to half, which
the window rule of the specification bounds. ``bhm_age_matrix`` keeps the insertion order as one flop per
entry pair for the oldest-first picks. The queue also
provides the pending write count, per-bank summaries of queued requests and
queued hits for the refresh engine, and a registered insert event (bank, row,
and whether the bank was open on another row) for the page policy.

Scheduler
=========

``bhm_sched_stage1`` reads the registered queue state and registers candidate
flags for stage 2. Only ready entries that have issued no burst take part. An
entry whose burst is in the command register is left out, because the queue
has not seen it yet, and so is an entry that the check-burst cache reports as
blocked, so
that its row hits cannot keep the write-back that would free an entry from
opening its own row. The blocked flags arrive a cycle behind the queue state,
which is harmless because the column pick checks them again. In each bank it
marks the oldest read that hits or forwards, the oldest write that hits, and
the oldest miss. The miss is taken from the current direction, or from the
other one when the bank has no miss of the current direction. It is an ACT
candidate when its bank is closed, and a PRE candidate when the bank is open
and has no hits that block it. Hits of the current direction block a miss of
the current direction, and any hit blocks a miss of the other direction. A
starving miss of the current direction is not blocked unless a hit of either
direction is older. Counting only the hits of the current direction let a
starving write and an older read of another row of one bank close and reopen
the bank in turn while the direction changed every cycle, and no column command
issued. The open banks that stage 1 uses are the tracker's with the row
command in the register applied, so a bank precharged in cycle *t* has an ACT
candidate in cycle *t* + 2, at the minimum tRP. Stage 1 also prepares the
opcodes of both bursts of each entry, with
RDA or WRA when the entry may close its row, never for the read phase of an
RMW or SCRUB entry or for a write-back. It marks the write-back entries,
registers each entry's bank as a one-hot vector, and summarizes the banks with
a PRE candidate, the banks with hits and the state of each direction,
including whether a write-back is ready. The banks with a PRE candidate are
formed from the bank summaries rather than from the candidates, which saves a
reduction over the queue. An open bank with a miss of the current direction
wants a PRE when it has no hit of that direction, or when its oldest such miss
is starving with no older hit. An open bank with only misses
of the other direction wants one when it has no open hit. The read and write
hit flags of a direction are taken from the requests, because a bank with a
request also has an oldest one. A candidate is still the same entry a cycle
later, so the picks take its bank from that register and the bank decode of
the queue entries stays off their paths.

Stage 2 in ``bhm_sched`` makes the choice against the live readiness. The
column pick takes the oldest candidate of the current direction whose bank is
ready for WR, or ready for RD with a tag credit. A forwarded read needs only a
forward credit, which the read return grants only with a tag credit to spare.
The terms that every request shares (enable, hold, host block, a waiting
burst and, in the read direction, the tag credit) gate the one-hot pick
instead of each request, so they stay off the age compare. The same holds for
the row pick. Banks that may take a precharge (a PRE candidate, an idle
close, or a refresh PRE or PREA) are left out, and so are the banks held by an
urgent refresh. All of these come from registers, so a refresh PRE or PREA is
granted only after it has been shown for a cycle. The entry picked in the
previous cycle is masked because stage 1 has not yet seen it, and the live
ready flag is checked again because a read can attach to a write after stage 1
has chosen that write. An entry whose check-burst cache lookup is blocked is
not picked, unless it is a forwarded read.

The picks are built so that each register reaches the age compare through as
few gates as possible. Every source of the bank mask except stage 1 is
registered together in one vector, and so are an urgent refresh and the banks
held by urgent weak-row entries for the ACT readiness. The bank of a waiting
burst is held one-hot. The column requests of both directions are formed
before the direction register selects one of them. The batch count and the
row slot take a pick as certain once any request passes, because the age
compare always finds an oldest request.

The cache lookup (hit, fill, block and entry index of every queue entry)
arrives from ``bhm_cbc`` registered, in step with the stage 1 flags. From these
registers alone, each entry's first burst, its next burst and its burst count
are prepared ahead of the pick, so that the command fields stay an AND-OR over
the one-hot pick. A pick issues one of these sequences:

====================================  ============================================
Entry                                 Bursts, in order
====================================  ============================================
read direction, fill needed           RD of column 56 + slot/4 (check), RD of
                                      column 2s, RD or RDA of column 2s + 1
read direction, no fill               RD of column 2s, RD or RDA of column 2s + 1
write direction                       WR of column 2s, WR or WRA of column 2s + 1
CHECK_WB                              WR of column 56 + slot/4 (check), alone
forwarded READ                        FWD, FWD
====================================  ============================================

The read direction covers READ entries and RMW and SCRUB entries in their read
phase, the write direction WRITE entries and RMW and SCRUB entries in their
write phase. Every burst carries the first flag (set on the first burst only),
the check flag, the alloc flag (the lookup missed), the retry flag (the
entry's retried flag), the entry type, the cache index and the row. The half
bit is 0 for the check burst and the first data burst. The later bursts wait
in a two-deep continuation register, and each issues in the next cycle in
which its bank is ready, checked against the live readiness like the first.
No new line starts while one waits, so a stream issues a column command in
every cycle, and the bursts of one entry stay together and in order.

The row pick takes the oldest ACT candidate whose bank may be activated and is
not held by refresh, or PRE candidate whose bank may be precharged. A PRE of
any source avoids the bank of a waiting burst. While refresh is urgent
no entry ACT is chosen, so that tRTP, tWR and tFAW cannot hold the refresh
past its postponement limit. The row slot is granted
in this order:

#. an initialization or maintenance command, only while scheduling is disabled
#. an urgent refresh request
#. a weak-row request that is urgent or made while the deadline queue is more
   than half full
#. the row command of a starving entry
#. a refresh request
#. the row command of any other entry
#. a weak-row ACT into a closed bank for which no host request waits
#. an idle close, round-robin over the banks that want one

A weak-row request comes from the deadline queue's register and is checked
against the live readiness like a refresh request. A weak-row ACT needs its
bank ready for ACT and not held by refresh, and it waits while refresh is
urgent. A weak-row PRE is taken only when the entry is urgent, or when the
queue is more than half full and the bank has no queued hits. Like a refresh
PRE, it is granted only after it has been requested for a cycle, and its bank
is left out of the column pick from a register in between. An urgent entry
holds its bank against host ACTs, and it may close a row that still has queued
hits. Stage 1 provides the banks with any host request, which gate the
normal-priority weak-row ACT.

The scheduler switches to writes when writes are ready and the pending write
count has reached ``wr_high``, or no read is ready. A drain that started at
``wr_high`` runs down to ``wr_low``, and writes taken only because no read was
ready give way to the next read. A direction keeps at least ``min_batch``
column commands unless the current one has nothing ready or only the other
direction has hits. The direction does not change while a burst of the picked
entry waits.

Two rules keep the direction from turning in every cycle. Stage 1 forms its
candidates and precharge wants for the direction of the previous cycle, so a
new direction is kept for a second cycle, in which they match it. The queue
head is the oldest entry of either direction, so at most one direction has a
starving head (a ready entry past ``age_cap`` that has issued no burst and is
not blocked by the cache). That direction is taken in the first cycle that
allows a turn and kept until the head issues, and the watermarks,
``min_batch``, the hand-over to the direction with hits and a forced
write-back are not consulted meanwhile. Without these rules a starving write
head turned the direction to writes while only reads had row hits, the
hand-over turned it back in the next cycle, and each pick met the precharge
wants of the other direction. Rows were then opened for reads and closed for
writes with no column command issued.

The scheduler's assertions state the resulting bounds. A column request that
passes every check of the current direction issues in the same cycle. The
direction never turns in two consecutive cycles, and a starving head of the
other direction turns it in the first cycle after that minimum stay in which
no burst of the previous pick waits. ``make formal`` proves these with free
inputs at 2 banks and 10 entries to a depth of 12 cycles (``sched_bmc``).

While the cache reports a stall (a queued line waits for a cache entry) and a
write-back is ready, writes are served as if the pending count had reached
``wr_high``. The scheduler then turns to writes without waiting for
``min_batch``, because blocked reads issue nothing, and stays with writes
until the stall or the ready write-back has gone, or a starving read head
takes the direction.

The page policy counts idle cycles of each open bank without queued hits, and
the bank wants to close when the count reaches its limit. The limit halves when
an insert finds the bank open on another row, and doubles when an insert asks
for the row just closed by an idle close or an auto-precharge. It stays
between ``idle_min`` and ``idle_max``, and only banks whose limit is at
``idle_min`` use auto-precharge. The policy follows the chosen commands one
cycle late, which keeps it off the pick path.

Command register
----------------

The row command, the column choice with its one-hot queue entry, the grants of
refresh and weak-row requests and the take of an initialization or power
command are registered before any other unit sees them. While the replay unit
is active, the register takes its commands instead of the scheduler's, so
recovery, replay, initialization and power commands pass the same register and
the same readiness correction. The refresh engine and the queue's burst and
write-count updates take only the scheduler's own commands, so a replayed REF
is not counted twice and a replayed burst does not advance its entry. These own
commands have registers of their own beside the command register, loaded with
no command while the replay unit is active, so no replay flag gates them after
the flops.

Beside the commands, the register holds them decoded for the tracker: the
one-hot bank of an ACT, PRE or REFpb, flags for an activation (ACT or REFpb), a
channel command and a PREA, and the one-hot bank of an RD or WR with its read,
write and auto-precharge flags. The decode is taken from each source of the
choice ahead of its mux, from the entries' registers for the picks, so it adds
no gate after the choice. The tracker masks its readiness from these flags,
and it asserts in every cycle that they agree with the commands it receives.

The tracker counts a command in the cycle after its choice, while it is in the
register, and its state shows it a cycle later. A pick therefore meets exactly
one command of each slot in flight, the one in the register. The tracker masks
its readiness outputs for it, so that the scheduler, the replay unit, the
refresh engine and the deadline queue all read corrected readiness. A rule
from the command in flight to one chosen now would be one cycle long, so only
the rules of two cycles or more mask anything. A rule of one cycle, such as
tCCD between consecutive bursts, never does, and streams keep a command in
every cycle.

========================  ==================================================
Command in flight         Readiness masked in the cycle it is in flight
========================  ==================================================
ACT or REFpb, bank *b*    every command to bank *b*, ACT and REFpb to banks of
                          its group when tRRD_L > 1 and to the other groups
                          when tRRD_S > 1, every ACT and REFpb when the
                          window of the fourth activation back is not done
PRE, bank *b*             every command to bank *b*
RD or RDA, bank *b*       RD to its group when tCCD_L > 1 and to the other
                          groups when tCCD_S > 1, every WR when tRTW > 1, PRE
                          of bank *b* when tRTP > 1
WR or WRA, bank *b*       WR to its group when tCCD_L > 1 and to the other
                          groups when tCCD_S > 1, every RD when WL + 1 + tWTR
                          > 1, PRE of bank *b* when WL + 1 + tWR > 1
RDA or WRA, bank *b*      also RD, WR and PRE of bank *b*
PREA, REF, MRS, PDE,      every command
PDX, SRE or SRX
any command               PREA, REF, MRS, PDE, PDX, SRE and SRX
========================  ==================================================

The last row is stricter than the device rules. It costs at most one cycle
before a channel command, because the column pick already leaves out every
bank once a PREA or REF is requested. The banks of a row command in flight are
also taken out of the idle and ACT-ready outputs that the refresh engine and
the deadline queue use to choose their offers.

Sideband receiver
=================

``bhm_sb_rx`` is placed once per pseudo channel in the retention unit. A
nibble counter, a strobe-gap counter, a 40-bit header shift register and a
CRC register follow the link. The CRC register takes one nibble per strobe
cycle over all 12 nibbles, and a frame whose CRC field is correct leaves it at
zero, so the check is a compare with zero in the cycle of the last nibble. The
sync, type and sequence compares use the header register in the same cycle.
The events, the frame fields and the expected sequence number are registered,
and ``idle_o`` is the inverted busy flag.

=================  ======  ==================================================
Port               Dir     Description
=================  ======  ==================================================
``sb_data_i``      in      nibble of the link
``sb_strobe_i``    in      the nibble is valid
``resync_i``       in      the next good frame sets the expected number
``frame_*_o``      out     good frame and its bank and row, one cycle
``crc_err_o``      out     CRC, sync or type error, or strobe gap, one cycle
``seq_gap_o``      out     good frame with an unexpected number, one cycle
``idle_o``         out     no frame in progress
=================  ======  ==================================================

Deadline queue
==============

``bhm_dlq`` is placed once per pseudo channel in ``bhm_pc``. Its 64 entries
are a ring of flops with a head and a tail pointer. A push writes the tail
entry (bank, row and a 25-bit deadline from a free-running cycle counter plus
the window) and sets its pending flag, unless the tracker shows the row open
or the acknowledged command of the same cycle is an ACT of it. The tail entry
is free whenever a push can be taken, and its fields are written in every
such cycle, so that only the pending flag and the tail pointer wait for the
push and the row compare. The window is
registered ahead of the adder, so a new ``RET_WINDOW`` applies to pushes from
the cycle after the write. Each
acknowledged ACT is compared with all 64 entries and clears the pending flag
of every match. The count of entries in use is the pointer difference.

Four rotating priority encoders start at the head. Each finds the lowest set
bit from an OR of the bits below it, formed in log steps, so no borrow chain
runs across the ring, and the mask of entries at or after the head is a register that is loaded with the
next head. Each bit of the mask compares its position with the next head's
index, so no decrement runs across the ring. The first encoder finds the oldest pending entry. Its index moves
the head over the retired entries ahead of it in the next cycle, and its
deadline is registered. The slack (the registered deadline minus the counter)
then sets the urgent and soon flags and the missed-deadline event, each from a
register. A per-entry missed flag keeps the event to one per entry. The flags
hold their value in the cycle in which the entry they follow retires, so that
they do not drop while the head moves on.

The other encoders choose the offer among the candidates, which are the
entries that are pending and not issued. A closed flag per entry is set when
the tracker shows the entry's bank closed, past tRP and tRC, and refresh neither
holds the bank nor has a REFpb running in it. The flag is registered, and a
push takes it from the pushed bank. Without the refresh and timer terms, the
offer would stay for tens of cycles on a bank that cannot take the ACT while
other closed banks wait, and under a host load that fills every tFAW window
the queue would lose most ACT slots to host misses. A free flag
per entry is set when refresh neither holds the entry's bank nor has a REFpb
running in it. Three encoders find the oldest candidate, the oldest whose
closed flag is set and the oldest whose free flag is set. While the queue is
urgent the first is taken, and otherwise the second, or the third when no
candidate bank is closed, or the first when none is free. The chosen entry's
index, bank and row are registered with a flag that tells whether it is also
the oldest candidate. That flag is the closed or free flag of the oldest
candidate, whichever kind the choice looked for, so the three encoders and
their select stay off its path. In the next cycle the tracker's open flag and row of that
bank choose ACT, PRE or no request, which is registered as the request to the
scheduler. A stale closed flag can therefore only change which entry is
offered, never the command. The scheduler checks the ACT against the live
readiness of the bank.

While the queue is urgent, an offer that is not the oldest candidate (picked
before the urgency reached the encoders) is dropped, and the urgency of a
request is registered with it, so an urgent request always names the oldest
candidate. The grant comes from the scheduler's command register and names the
request of the previous cycle, whose index is kept for it. A grant of an ACT
sets that entry's issued flag. Because the registered offer is a cycle old, no
request is shown in the cycle after a grant arrives, and in the cycle between
the choice and the grant the tracker masks the ACT of the entry's bank.

==================  ======  ==================================================
Port                Dir     Description
==================  ======  ==================================================
``window_i``        in      ``RET_WINDOW``
``urgent_i``        in      ``RET_URGENT.SLACK``
``soon_i``          in      slack limit of the soon flag
``push_*``          in      new weak row, with ``push_ready_o``
``bank_open_i``     in      open flags of the tracker
``open_row_i``      in      open rows of the tracker
``bank_busy_i``     in      banks held for or in a per-bank refresh
``ack_row_cmd_i``   in      row command acknowledged by the PHY port
``req_*_o``         out     row-slot request, urgency and high level
``req_gnt_i``       in      the scheduler took the request
``empty_o``         out     no entry in use
``soon_o``          out     the oldest entry's slack is below ``soon_i``
``missed_o``        out     the oldest entry reached its deadline, one cycle
``status_o``        out     entries in use and peak
==================  ======  ==================================================

Bank and timing tracker
=======================

``bhm_timing`` keeps the open-row table (open flag, row and a pending
auto-precharge flag per bank) and all timing counters of the pseudo channel.
It takes the commands from the scheduler's register and produces per-bank
readiness for ACT, PRE, RD, WR and REFpb, and per-PC readiness for PREA, REF,
MRS, PDE, PDX, SRE and SRX, masked for the commands in flight as described for
the command register. Forwarded bursts do not reach it.

Each counter is a ``bhm_timing_timer``, a down counter. Every rule is timed
from the cycle of choice, as the commands reach the pins a fixed three cycles
later. A command arrives a cycle after its choice, so it loads its time minus
two, and a rule of one or two cycles loads nothing. An auto-precharge fires in
the tracker's own cycle, so it loads tRP minus one. When several commands load
a timer in one cycle the largest value wins, and a load does not shorten the
running count. The done flag is a register, and the timer also gives the value
that the flag takes at the next edge. The sums WL + 1 + tWR, WL + 1 + tWTR,
RL + 1 and WL + 1 are registered from the active set. A new set is loaded
only with an all-bank REF and every bank closed, so no RD or WR loads a timer
before the registers follow.

The per-bank readiness for ACT, PRE, RD and WR, which the scheduler's picks
read, is itself a register. It is loaded with the same terms taken from the
next state (the open and auto-precharge flags, the next done flags, the busy
flags and the FAW pointer), so it equals the readiness of the current state,
and an assertion checks that. The picks then start from flops, and the loop
from a command back to the next choice closes through the timers' next state
instead of through their outputs. The other readiness signals are formed from
the current state. The FAW slot after the one the next activation loads is
registered the same way, because an activation in flight makes the fourth
activation back the one loaded three activations before it.

========================  ==========================  ==================================
Timer                     Instances                   Loaded by, with
========================  ==========================  ==================================
RCD, RC                   per bank                    ACT, tRCD and tRC
RP                        per bank                    PRE, PREA or auto-precharge, tRP
precharge                 per bank                    ACT tRAS, RD tRTP, WR WL + 1 + tWR
RRD_L, RRD_S              per bank group              ACT or REFpb in the group, or in another group
CCD_L, CCD_S              per bank group, RD and WR   RD or WR in the group, or in another group
FAW                       four, used in turn          ACT or REFpb, tFAW
WTR, RTW                  per PC                      WR WL + 1 + tWTR, RD tRTW
flight                    per PC                      RD RL + 1, WR WL + 1
MRD, XP, XS, PD, CKSRE    per PC                      MRS, PDX, SRX, PDE, SRE
========================  ==========================  ==================================

An RDA or WRA sets the auto-precharge flag of its bank. The bank closes, and
tRP starts, at the first cycle its precharge timer allows, and the bank takes
no PRE or column command in between. The FAW check reads the timer that was
loaded by the fourth ACT back.

A REF marks the pseudo channel busy for tRFC, and a REFpb marks its bank busy
for tRFCpb, both counted from the choice. A refresh becomes due one cycle
before its time has passed and
ends at the next edge if ``dev_busy_i`` is low or its own extension has
reached ``busy_limit`` cycles. The due flags are registers, loaded from the
next count. The all-bank REF and every bank have an extension counter that
runs while that refresh is due. The count starts one cycle before tRFC has
passed, counted from the cycle of choice, while ``dev_busy_i`` follows the
command on the pins PHY_PORT_LATENCY cycles later, so the counter is compared
with ``busy_limit`` + PHY_PORT_LATENCY + 1. The compare is made on the next
count and registered. When busy falls, every due refresh ends in the same
cycle, except a held REFpb as described below. When one counter reaches the
limit, only its refresh ends, and an overlapping REFpb that became due later
keeps its bank busy.

Busy raised for a later REFpb can rise after an earlier REFpb is due and still
extend it, because the earlier tRFCpb has not yet passed at the pins. A REFpb
of another bank that the tracker sees while a REFpb runs therefore holds that
REFpb until its extension counter reaches PHY_PORT_LATENCY + 1, the cycle in
which tRFCpb has passed at the pins. No
REFpb is ready in the first due cycle of any REFpb, because one picked then
would reach the pins before that point without the tracker seeing it in time.

The refresh engine receives one report for each cycle in which refreshes end.
It holds the longest extension among them and a timeout flag that is set when
any of them ended at the limit with busy still high. The report and the
timeout follow the end by two cycles.

The longest extension is found without comparing counts. Every counter runs
by one a cycle from its last restart and saturates, so two counters never
change order while both run. A matrix of one bit per pair of counters records
which restarted first, with the lower index taken as first when both restart
in the same cycle. The longest count of a set is the one of its oldest member,
which a one-hot pick over the matrix finds, and an AND-OR of the picked count
gives the value. The first stage picks from both the set of due refreshes and
the set of those at the limit, and ``dev_busy_i`` is registered beside them
and selects one in the second stage, because the pin arrives late. The offset
to the pins is taken off each count before the pick.

The tracker is stricter than the device rules in three places. No command is
ready during an all-bank REF, PRE is ready only for an open bank, and no
channel command is ready while any command is in flight.

Refresh engine
==============

``bhm_refresh`` owns the active timing set. A commit from the register block
sets a pending flag, and the shadow set is loaded when an all-bank REF is
chosen with all banks closed, which includes a REF of the initialization
sequence. The engine then pulses its commit-done output.

The interval counter adds ``NUM_BANKS`` shifted left by the rate shift to a
16-bit remainder each cycle and subtracts tREFI when the sum reaches it, which
marks one bank interval. The rate shift comes from the temperature filter, plus
two while the fallback input is high, and the step is registered before the
counter uses it, so a change of rate counts from one cycle later. The
remainder is cleared while the engine is disabled. While ``self_refresh_i`` is
high the remainder and every count are held, and no request or hold is
raised. A second register notes that the next bank interval ends within 16
cycles.

The balance is an 11-bit signed count of bank intervals. It rises by one at
each bank interval, falls by one for a REFpb and by ``NUM_BANKS`` for a REF,
and is clamped from below at the pull-in limit of the mode in use. Both
outcomes of the interval compare are added and clamped in parallel, and the
compare, which is the latest signal, only selects between them. A counter
beside the round mask holds the number of banks already refreshed in the
round. The status converts the balance to commands of the mode, with a
rounding-up shift in all-bank mode.

Two registers keep the lowest reach of a refresh in the current and the
previous epoch of 2\ :sup:`14` all-bank intervals, and an epoch counter of 14 +
log2(``NUM_BANKS``) bits counts bank intervals. Whenever the clamp drops
credit, both are raised by the amount dropped. The reach of a granted refresh
and the dropped credit are registered before they reach the low points, which
keeps the grant off a long adder path. The urgent limit is registered from the
low points, so it follows a refresh two cycles later. That lag is safe, because
the refresh has already lowered the balance by at least one. The limit is
the smaller of the count limit and the lower reach plus (max(``postpone_max``,
1) − 1) · ``NUM_BANKS``. Refresh is urgent at that limit, or one below it when
the near-end register is set. Below the limit the engine claims and closes
banks, but the REF or REFpb itself waits until one is owed or may be pulled in.

A register holds whether per-bank refresh is in use. It is cleared in the cycle
the per-bank setting drops or the bank interval falls below its minimum, and
the balance then takes the banks already refreshed and the round restarts. It
is set again once the balance is below max(``postpone_max``, 1) and no REF
is running, because the REFpb that follows could otherwise not start before
the next bank interval.

A REFpb chosen in the cycle the register is cleared has its grant a cycle
later, in all-bank refresh. Such a grant changes neither the round nor the
balance, so the round is always full in all-bank refresh. Without that rule
the grant would take its bank out of the new round and pay one interval that
the other banks of the old round still owe. The request is not withdrawn in
that cycle instead, because the mode compare would then lie on the request
path into the scheduler's pick.

In all-bank refresh the engine asks for a REF when it is urgent, when it is
owed or may pull in and the queue is empty, and whenever one is owed while a
switch to per-bank refresh waits. It asks for PREA first when a bank is open,
and holds all banks against ACT while it waits.

A pay-down register is set whenever refresh is urgent in all-bank mode. It
stays set while a REF is owed and the balance is above the registered limit
less 2 · ``NUM_BANKS``, and it is cleared in per-bank mode and while the
engine is stopped. While it is set the engine asks for REF as urgent and
holds all banks, also while a REF runs. The hold from the wants starts a
cycle late and no REF is wanted while one runs, so without the register a
host ACT would take the first cycle after tRFC and hold the next REF for tRAS.

In per-bank refresh the engine keeps a round mask of banks not yet refreshed
and claims one bank of the round by the first matching tier below. It asks for
PRE while the claimed bank is open and for REFpb once it is closed, and holds
the claimed bank against ACT. The REFpb is chosen on the bank's own state
(closed, past tRP, no REFpb running) and is shown while the tracker allows it.
Choosing it only when tRRD and tFAW also allowed it would show it a cycle
after the slot opened, and under a host load that fills every tFAW window a
host ACT would take each slot first while the claimed bank stayed held, with
the weak-row entries of that bank. A claim is given up when its bank is open with
queued hits, unless refresh is urgent. The hold is formed from the claim
register and the wants of the previous cycle, which keeps the queue summaries
off the scheduler's row pick. A new claim holds its bank at once, because
claims are only made while per-bank refresh is wanted. An all-bank hold starts
a cycle late, every hold ends a cycle late, and a claim given up for hits is
still held in the cycle it is given up, while its bank is open. When urgent
the engine claims up to three banks, so that some precharge while another
refreshes. A commit in per-bank refresh makes the engine issue one all-bank
REF, which pays for a full round of the balance.

====  ==========================================================
Tier  Bank of the round, not busy and not claimed, that is
====  ==========================================================
0     closed, with no queued request
1     open, with no queued request
2     closed, with no queued row hit
3     open, with no queued row hit
4     any, only while urgent
====  ==========================================================

The next request is chosen from the readiness of the current cycle and shown
from a register in the next cycle, where it is checked again against the live
readiness. The grant comes from the scheduler's command register and names the
request shown in the previous cycle, which the engine keeps beside it. A
granted request is not shown again after the grant arrives, and while it is
still shown the tracker's mask for the command in flight keeps it from being
granted twice.

``bhm_temp_filter`` synchronizes ``temp_rate_i`` and accepts a new code once
it has been stable for ``temp_stable`` cycles. It outputs a shift of 0, 1 or
2, and codes 2 and 3 both give 2.

PHY command port and read return
================================

``bhm_phy_port`` has three register stages after the choice. The launch
stage is the scheduler's command register, which keeps the write buffer's RAM
address off the pick path, and the port registers beside it whether the
command came from replay or from the recovery. A write-back (a WR of a
check column) reads its data and byte enables from the check-burst cache
instead, also when it is replayed. Both reads are registered, so the alignment
stage holds the commands level with the write data. The output stage registers
the records with their parity, and the write data and byte enables of a WR or
WRA. Data bytes whose enable is low go out as zero, because the buffer never
wrote them. All other records and data words are zero. Each stage also
carries whether its commands came from the scheduler, from replay or from the
recovery itself.

The alignment stage encodes the four words of every data write burst, original
or replayed, and inverts the check byte of each word whose poison bit the
buffer returns. The check bytes, the words whose eight enables are all set,
the cache entry and the byte position 8 · (*s* mod 4) + 4 · *half* are
registered with the output stage, so the deposit reaches the cache in the
cycle the WR is on the pins. The last burst of an original write also ends the
write's pin on the entry. A data write burst never carries a word with only
some of its enables set.

=====================  ======================================================
Cycle                  Action
=====================  ======================================================
*t*                    choice, replay or recovery command selected ahead of
                       the command register
*t* + 1                command register as the launch stage, tracker,
                       queue and cache update, write buffer read
*t* + 2                alignment register, write data ready, read-return tag
                       pushed
*t* + 3                records with parity, write data and byte enables on
                       the pins
*t* + 4                cycle written into the replay buffer
*t* + ``PAR_LAT`` + 3  parity report on ``phy_par_err_i``
*t* + ``PAR_LAT`` + 4  report registered, cycle acknowledged or recovery
                       started, write slot freed after the last burst, or
                       the cache entry of a write-back released
=====================  ======================================================

Recovery commands
-----------------

While the port's replay unit is active, the scheduler's command register takes
the replay unit's row command and column choice, and the port's ``hold_o``
stops the scheduler. The tracker, the PHY port and the queue's row-hit
tracking take every registered command. The deadline queue sees the replayed
and recovery commands through the tracker's open-row state and the
acknowledged row commands. Because the register is the launch stage, a command
chosen in the cycle before ``hold_o`` rises is waited for by the drain, counted
in the port's idle output and in the read-tag count, and held in the replay
buffer like any other.

Replay buffer
-------------

``bhm_replay`` keeps the unacknowledged cycles in a 16-entry circular buffer
of flops. An entry holds the row command and the full column choice, with the
queue index, reorder-buffer index, half and write-buffer slot. The write data
is not copied. A replayed write reads its slot again through the launch stage,
which is possible because the slot is freed only at the acknowledgement of its
last burst. Each scheduler cycle with a row command, a column command or a
forwarded burst is written at the tail one cycle after the pins.

A 16-entry shift register records for each pin cycle whether it is an entry
(original or replayed) and whether the device was listening. The report
registered in the port reads the record ``PAR_LAT`` positions back. A clean
report of a listening entry acknowledges the head of the buffer. It updates
the acknowledged open-row table, the acknowledged power state, frees the write
slot after the last burst and drives ``ack_row_cmd_o``. An error report of a
listening cycle clears the listening flag of every recorded cycle, so no later
report acknowledges anything until the clear, and starts a recovery with the
replay pointer at the head. A clear on the pins clears the flags too, so
cycles issued before it are never acknowledged.

An error leaves at most ``PAR_LAT`` + 1 reported cycles and the four cycles in
the stages and the hold register unacknowledged, 13 at ``PAR_LAT`` = 8. During
recovery no new cycle enters, so 16 entries are enough.

Recovery states
---------------

The state is registered, and ``hold_o`` is high in every state but IDLE. A
command of the replay unit is formed in the same cycle from the live readiness
of the tracker and the read credits, like a choice of the scheduler. An error
report in any state moves to DRAIN and issues nothing in that cycle.

===========  ================================================================
State        Action
===========  ================================================================
IDLE         scheduler commands pass
DRAIN        wait until the launch, alignment and output stages are empty,
             then pulse the clear and drop the read tags of the unacknowledged
             cycles
EXIT         replay the exit that the acknowledged power state needs
EXIT_WAIT    wait until that exit is acknowledged
WAKE         issue PDX or SRX when the tracker counted an ignored PDE or SRE
PREA         issue PREA when the tracker allows it
REOPEN       issue one ACT per cycle for the lowest bank still to reopen in
             the acknowledged open-row table, when ``act_ok`` allows it
REPLAY       issue the entry at the replay pointer when the tracker allows
             both its records, and move the pointer
===========  ================================================================

The tracker's own power state is followed in two flops from every command of
the launch stage, in step with the tracker, because the tracker counts ignored
commands as issued.

Read tags at a replay
---------------------

``bhm_rd_return`` counts the tags, forwarded bursts and device reads that were
pushed for unacknowledged cycles. At the clear it removes that many of the
newest tags and forwarded bursts from its FIFOs and lowers the count of reads
that owe data. A forwarded burst of an unacknowledged cycle may already have
left the FIFO, when every older tag had been served. Its line is already
complete, so the count of such bursts goes to the replay unit, which replays
the next that many tagged cycles with their column choice cleared. Because
the tags of a line are consecutive and the replay keeps their order, the line
register pairs the two halves of every line also across a replay.

The tag FIFO holds 20 tags of 57 bits, the largest supported RL (16) plus four
for the bursts in the pipeline. A device read may be chosen only while the
committed tags, including those in the launch and alignment stages, leave room
for it. A forwarded burst also needs at most two committed forward entries and
two free tags. Both FIFOs are built from flops with a read pointer and a
count, so that dropping entries only lowers the count.

``bhm_rd_return`` pushes a tag for each RD, RDA or forwarded burst at the
alignment stage, and the forwarded data into a four-entry burst FIFO. The tag
holds the forward and check flags, the retry flag, the entry type, the queue,
reorder-buffer, write-buffer and cache indices, bank, row, slot and half.

The head tag is popped in the cycle its device data arrives. A check burst is
written into the cache as a fill in that cycle and ends there. A data burst
reads its four check bytes from the cache in the same cycle, and they are
registered with the data in the read data register. A forwarded burst at the
head is taken at once, because device data never arrives while a forwarded
tag is at the head. The decode register
follows the read data register and holds the four decoded words with their
correctable and uncorrectable flags and syndromes. Forwarded bursts pass it
unchanged and clean. Two decoded bursts are assembled into the line register,
and the line's result is registered beside it.

==========================  ==========================================================
Line                        Outputs at its end
==========================  ==========================================================
forwarded                   reorder-buffer line, FINAL
uncorrectable, first read   RETRY, unpin, invalidate the line's eight check bytes
READ                        reorder-buffer line poisoned when uncorrectable, FINAL
read-modify-write           merge with the uncorrectable words as poison, MERGE
scrub, a word corrected     merge with scrub set, MERGE
scrub, nothing corrected    write-buffer slot freed, FINAL
==========================  ==========================================================

Every device line unpins its cache entry, and every device line that is not
retried gives a decode event when a word was correctable or uncorrectable. The
event names the lowest word of each class with its syndrome, and the word and
syndrome of an absent class are zero. A check-bit error counts as corrected,
so a scrub writes its line back. Merges wait in a two-entry FIFO in the PHY
port for the write buffer. A line ends at most every second cycle and the
buffer serves each pseudo channel at least every second cycle, so the FIFO
never overflows. ``idle_o`` also needs it empty, and it stays low for WL + 1
cycles after a WR or WRA on the pins, until the write data has left them.

Note that the merge of forwarded and device bursts relies on read data
returning at a fixed latency. Each forwarded burst takes a column slot, so
under a fixed RL its turn falls in a gap of the device data. A PHY with a
varying read latency could close that gap, and a device burst would then meet
a forwarded tag at the head.

Initialization
==============

``bhm_init`` offers one row command at a time to both pseudo channels. Each
scheduler takes it in its row slot while scheduling is disabled and the
tracker allows it, and the sequencer moves on when both have taken it.

=========  ==============================================================
State      Action
=========  ==============================================================
PHY_WAIT   wait for ``phy_init_done_i``
PAR_CLEAR  pulse the parity clear for one cycle
REF_END    wait for tRFC and tRFCpb since reset, then for busy or its limit
ISSUE      offer PDX, then SRX, then each MRS, PREA or REF step
WAIT       count the larger of tXP and tXS after SRX, a command step's
           wait after its command, or a wait step
STEP       load the next step, or finish after ``step_count`` steps
DONE       ``init_done`` high, scheduling and refresh enabled
=========  ==============================================================

The waits read tXP, tXS, tRFC and tRFCpb from the shadow set, while the
tracker enforces the active set. The tracker clears its refresh state at reset
and needs no busy term for a refresh it did not see, because REF_END keeps
every command from it until such a refresh has ended or reached the busy
limit, which the tracker also takes as an end. Every later refresh passes
through the tracker. The done flag is decoded from the next state into a
register, and into one more register per pseudo channel that enables that
channel's refresh engine, because the refresh engine's enable reaches the
scheduler's command choice in the same cycle. The copies carry the keep
attribute. ``bhm_pc`` registers that enable once more before the refresh
engine, so the engine starts counting intervals a cycle after the done
flag and its input port does not reach the command register in one cycle.

Power and updates
=================

``bhm_power`` sequences power-down, self-refresh, the PHY and controller update
windows and the retention mode-register write for the whole channel. It drives
the enable and the host block of both schedulers and offers one row command at
a time to both on the maintenance path. In ``bhm_top`` that path belongs to
``bhm_init`` until initialization is done and to ``bhm_power`` afterwards.
The sequencer clears its command when it finishes, and the power unit's
command is clear until then, so the two offers are merged by an OR and the
done flag does not reach the scheduler's command choice. Both units also take
the ready of the path unmasked. The schedulers report the take of the last
initialization command two cycles before the done flag, and the power unit
clears its taken flags when it leaves its initial state. Each
scheduler takes the offered PREA, MRS, PDE, PDX, SRE or SRX in its row slot
while it is disabled and the tracker allows it, and the unit moves on when
both have taken it. The offer and the taken flags are registers, and the ready
of a scheduler returns into the taken flags in the same cycle.

=========  ========  ============  ========================================================
State      Enable    Host block    Action
=========  ========  ============  ========================================================
INIT       low       low           wait for the end of initialization
ACTIVE     high      low           count idle cycles, start the next action
PDE        low       low           offer PDE, withdrawn on an exit condition while untaken
PD         low       low           wait for an exit condition or self-refresh
PDX        low       low           offer PDX, then go to SR_PREA or ACTIVE
SR_PREA    low       low           offer PREA, withdrawn while untaken
SRE        low       low           offer SRE, withdrawn while untaken
SR         low       low           wait for an exit condition
SRX        low       low           offer SRX, then pulse the sideband resync
DRAIN      high      high          wait for no owed or urgent refresh and no soon deadline
                                   entry, or for idle ports before the mode-register write
QUIESCE    low       high          wait for idle ports, back to DRAIN on urgent refresh
UPD_PHY    low       high          ``phy_upd_ack_o`` high until the request falls, the
                                   maximum or urgent refresh
UPD_CTL    low       high          ``ctl_upd_req_o`` high until the acknowledgement ends,
                                   the maximum or urgent refresh
MRS_PREA   low       low           offer PREA
MRS        low       low           offer MRS of mode register 15, then pulse done
=========  ========  ============  ========================================================

Each pseudo channel reports refresh in two flags. The due flag is set while
its refresh engine owes a refresh, decoded from the balance register, or when
the engine made an urgent request in the previous cycle. The urgent flag is
the urgent request of the previous cycle. ``bhm_pc`` registers the request
because it is formed from the hit summaries of the queue, a path too long to
leave the pseudo channel, so the unit reacts to urgent refresh one cycle after
the engine raises it.

The power-down count is 16 bits and runs only in ACTIVE. Any cycle that is not
idle clears it. The self-refresh count is 32 bits and is cleared only while a
host entry of a queue is valid (``host_empty_i`` low), so that it keeps
counting through power-down, refreshes, updates, scrub entries and cache
write-backs. The window count restarts in each update window, and
the interval count restarts at each controller update interval. All counts
saturate. The thresholds are registered from the settings, one less than each
setting, so a setting of 0 acts as 1 and a new setting takes effect a cycle
later.

A scheduler reports its take from its command register, a cycle after the
offer it took. On an exit condition with nothing taken, the offer is therefore
paused for a cycle, in which the takes of the last offer arrive. The entry is
withdrawn when none arrives, and otherwise it is completed on both pseudo
channels and left by the usual exit. Withdrawal applies only to PDE and to the
PREA and SRE of a self-refresh entry. The
self-refresh entry also requires the sideband idle inputs of the two previous
cycles, because a frame that has just ended reaches its deadline queue a cycle
or two after its receiver turns idle.

Self-refresh is pending when the count is complete and every entry condition
holds, except that scrub entries and write-backs may still be queued. From the
next cycle the ``scrub_hold_o``
register holds the scrub walker, and the entry starts once the queues are
empty and ``scrub_idle_i`` reports no offer, because an entry loaded in the
cycle before the hold is still offered. Pending self-refresh takes priority
over power-down in ACTIVE, so no PDE is offered while the scrub entries drain.
The hold stays set through PDX on the way to self-refresh, PREA, SRE, SR and
SRX, and it falls in the cycle after the last SRX is taken or an entry is
withdrawn.

The overrun, resync and done outputs are one-cycle pulses from registers. The
retention unit lowers its request in the cycle after the done pulse, and the
unit ignores the request in the cycle of the pulse. After an overrun of a PHY
window a flag ignores the request until it falls.

Before the mode-register write in the active state, the host block lets the
scheduler issue a waiting second burst, and the wait for idle ports makes sure
it has. Because the second burst of a read or write follows the first within
tCCD, and the first keeps the port busy for three cycles, the ports cannot be
idle while a second burst waits as long as tCCD_L and tCCD_S are at most 3.
A PHY or controller update does not need this, because no bank is closed for
it, and a second burst left waiting is issued after the window.

Weak-row table and timing wheel
===============================

``bhm_wrt`` holds the weak-row table in a ``bhm_ram_sp`` of 8,192 × 39 bits,
four 2048 × 39 RAMs selected by index bits 12:11. The RAM select of the output
is registered with each read. The single port belongs to the register window
while the wheel is stopped and to the scan while it runs.

The wheel keeps the current slot and a slot timer that counts down from the
period minus one, loaded at the start of the wheel and at every slot start
from ``slot_period`` >> temperature shift. The scan keeps a pointer to the
next unscanned entry and reads that entry ahead of its use. A flag registered
with the pointer tells that the pointer has reached ``table_len``, which keeps
the length compare off the push. A new table length therefore takes effect in
the cycle after it arrives. The start of the wheel and each return to slot 0
read entry 0, and each push reads the next entry, so the head is the RAM
output in the cycle after a read and a held copy of it after that. The head is
pushed in the cycle its slot is at or before the current slot and the queue of
its pseudo channel is ready, and the same decision selects the next RAM
address. This gives one push per cycle with a RAM latency of one, at the cost
of a path from the RAM output to the RAM address.

=================  ==============================================================
Cycle              Action
=================  ==============================================================
*s*                last cycle of a slot, timer at zero
*s* + 1            new slot, head compared with it for the overflow check
*s* + 2            overflow event registered, counted by the control
=================  ==============================================================

At the return to slot 0 the pointer is reset and entry 0 is read in the last
cycle of slot 2047, so the overflow check of that slot is made in the same
cycle, on the pointer after its push.
The revolution event is registered from the same cycle and shows in the first
cycle of slot 0. ``wake_o`` is the push condition without the queue ready.

Retention control
=================

``bhm_ret_ctrl`` runs the mode change, the fallback and the cause log. The
mode change is a four-state machine.

=======  ==============================================================
State    Action
=======  ==============================================================
IDLE     start a change when RET_CTRL.MODE differs from the method in
         effect, latching it as the target
DRAIN    old method at 4X until the change timer ends a sweep
MRS      ``mrs_valid_o`` with the target until ``mrs_done_i``, then
         switch the method in effect
SETTLE   new method at 4X until a revolution (table mode) or the end
         of a sweep
=======  ==============================================================

Two ``bhm_sweep_timer`` instances time the sweeps, one for the change and one
for the clean sweeps of the fallback. Each counts an interval of
tREFI >> (temperature shift + 2) cycles down and counts the intervals of a
sweep in a second counter, so the sweep length needs neither a multiplier nor
a divider. Both count only after initialization. The change timer restarts
when a change starts and at the switch, and the fallback timer restarts at
every cause event.

The cause events are reduced to one per cause and a lowest code in the cycle
they arrive. CRC errors and sequence gaps are masked outside message mode, and
bad frames there are added to the stray count. Each count is a 16-bit
saturating adder with an increment of up to four, because both pseudo channels
and the wheel can report in one cycle. A clear loads the increment of its own
cycle behind the adder, so the clear input does not pass through the carry
chain. The rate boost is registered from the next fallback state and the next
change state.

Registers
=========

``bhm_regs`` decodes and checks an APB4 transfer in its setup phase and
answers in the access phase without wait states, except for a read of the
weak-row table, which takes one wait state for the RAM. The timing registers
form the shadow set. The commit register pulses the commit to both refresh
engines and sets a pending bit per pseudo channel, which its commit-done pulse
clears.

Three sub-blocks decode their own addresses from the registered address and
return a hit and a read word to the main read mux: ``bhm_regs_map`` holds the
address map, ``bhm_regs_status`` forms the read-only status views, and
``bhm_regs_ecc`` holds the error log and scrub registers with the clear pulse.
The map and ECC sub-blocks take the merged write word and the access-phase
write strobe of the main block, so strobes and refused writes behave the same
everywhere.

Patrol scrub walker
===================

``bhm_scrub`` serves both pseudo channels. Its position (pseudo channel, slot,
bank, row) advances when the channel takes the entry on offer, with the
channel as the fastest digit. A request flop asks the write buffer for a slot,
and a granted slot is kept in a one-entry buffer until it can be offered. The
elapsed count restarts at each take and saturates, and it starts saturated, so
the first entry after reset or an enable is asked for at once. The request is
raised so that, with an immediate grant, the slot arrives in the cycle its
entry may be loaded, which is the cycle before the interval ends. Only an
interval of 1 asks while an entry is still on offer, so the walker holds at
most one spare slot. A pause (``run_i`` low) stops new requests and loads, and
a request already raised stays up until granted. The elapsed count stands
still in a pause, so a pause shifts the next entry by its length. The offer
flops hold the entry until it is taken, also through a pause or a disable. In
``bhm_top`` the walker runs from the end of initialization whenever the power
unit does not hold it.

Error log
=========

``bhm_errlog`` takes events from a four-entry queue that both channels can
write in one cycle, PC0 first, and drains one event per cycle into an event
register. The counts, records and bucket table act on that register in the
next cycle, so with the queue empty the pulses of an event follow its arrival
by three cycles. Each channel delivers at most one event every two cycles, so the
queue never holds more than two.

The bucket table is 16 entries of row and 8-bit count in flops. An entry holds
a row while its count is above zero. The entry for a new row is found in one
cycle by comparing every pair of counts: an entry is the lowest when it is
below every entry before it and not above any entry after it. The new row
starts at a count of one, whatever the entry it takes had counted. The leak
timer's pulse is
registered, and a leak in the cycle of an event for the same entry leaves its
count unchanged, so it cannot reach the threshold. A clear empties the queue,
the event register, the counts, the records and the table, and leaves the leak
timer running.

Latency
=======

The table traces an idle read that hits an open row and finds its check burst
in the cache, from the AR handshake in cycle 0 to the first R beat in cycle
RL + 12. When the check burst is not cached, the fill goes out first and every
step from the first RD on is one cycle later, RL + 13.

=======  ==============================================================
Cycle    Step
=======  ==============================================================
0        AR handshake, burst stored in the splitter
1        line split and mapped, reorder-buffer entry allocated
2        line inserted into the queue
3        scheduler stage 1 and cache lookup on the new entry
4        stage 2 chooses the first RD
5        stage 2 issues the second RD
7, 8     RD records on the pins
RL + 8   second burst returned, its check bytes taken from the cache
RL + 9   read data register
RL + 10  decode, burst taken into the line register
RL + 11  line written to the reorder buffer and bypassed
RL + 12  first R beat
=======  ==============================================================

A write whose W data is waiting gets its B in cycle 5 after the AW handshake.
It is split in cycle 1, its W beat is taken in cycle 2, it is inserted from
the write FIFO of its channel in cycle 3, and its entry is finished in cycle 4
and picked into the response register.

Storage
=======

==============================  ===============================  ====================================
Array                           Size                             Implementation
==============================  ===============================  ====================================
deadline queue, per PC          64 × (bank, row, 25-bit stamp)   flops
reorder-buffer data             128 × 512 bits                   eight 128 × 64 register files
write data buffer               2 × 64 × 576 bits                nine 64 × 64 register files per copy
reorder-buffer entries          128                              flops
transaction queue               ``QUEUE_DEPTH`` + 8 per PC       flops
age matrix                      N(N − 1)/2 bits, N entries       flops
AR burst FIFO                   2 bursts                         flops
AW burst queue and FIFO         16 + 2 bursts                    flops
write-line FIFO                 4 lines                          flops
read and write FIFOs, per PC    4 lines each                     flops
output register, per PC         1 line, within the FIFOs' room   flops
ROB skid                        2 lines                          flops
B table                         16 bursts                        flops
read return, per PC             20 tags, 4 bursts, 2 lines       flops
write buffer strobes, poison    64 × 72 bits                     flops
merge FIFO, per PC              2 × 534 bits                     flops
replay buffer, per PC           16 × 62 bits                     flops
weak-row table                  8,192 × 39 bits                  four 2048 × 39 single-port RAMs
error log event queue           4 events                         flops
leaky-bucket table              16 × (row, 8-bit count)          flops
==============================  ===============================  ====================================

Cross-unit timing paths
=======================

These paths start in one unit and end in another in the same cycle, and they
are the ones to watch in synthesis at 2.5 ns.

====================================  ==============================================================
Path                                  Logic
====================================  ==============================================================
command register to write buffer      out of ``bhm_pc`` to the read port of the buffer copy in the
                                      host port, wire delay only
write buffer to PHY port              RAM read data and half select in the host port, into the
                                      output register or the forward FIFO of the PHY port
command register to tracker           registered commands into the timers, the open-row table and
                                      the masks for commands in flight
tracker to replay unit                masked readiness of the entry's banks into the replay command
                                      and the command register
command register to queue             registered commands and the one-hot entry of the column
                                      command into burst phase, row hits, write count and the attach
                                      check
queue to scheduler                    ready flags, formed from registered dependencies and the
                                      attach check, into the stage 2 column request
command register to refresh engine    registered REF into the active timing set, registered grant into
                                      the balance
command register to cache             registered pick into the lookup of every queue entry and the
                                      choice of the entry to replace
tracker to scheduler                  masked readiness qualifies the registered refresh request
read return to scheduler              tag and forward credits into the column request
output register to queue              registered request into the same-line compare over all queue
                                      entries
splitter to reorder buffer            map into the decode-error flag, ID into the 128-entry tail
                                      lookup
``dev_busy_i`` to tracker             input ends a due refresh at the next edge
wheel to deadline queues              RAM read data through the slot compare and the queue ready
                                      into the push and the next RAM address
====================================  ==============================================================

Special cases
=============

The device is not reset with the controller, so data of reads issued before a
reset can still arrive after it. The read return drops data that arrives while
no read is outstanding and counts it as stray. This relies on the exit wait of
initialization outlasting the read latency, so tXP and tXS must not be
programmed below RL + 2.

The tracker samples ``dev_busy_i`` against a count that starts in the choice
cycle, three cycles before the REF reaches the pins. The device must therefore
raise busy no later than tRFC − 4 cycles after the REF or REFpb appears on the
pins, or the extension is missed.

The tracker counts the commands that the device ignored after a parity error
as issued, so after an error its timers are at least as strict as the device
needs, and the recovery waits for them like the scheduler would. Ignored REF
and REFpb commands keep the tracker busy for tRFC or tRFCpb before PREA, since
the device raises no busy for them.

The queue's row hits take the recovery's ACTs and the replayed row commands,
but its burst updates take only the scheduler's choice, so the auto-precharge
of a replayed RDA or WRA does not clear the hits of its bank. A line inserted
between the original RDA or WRA and the recovery can then keep a hit on a bank
that the tracker has closed. Closing that gap needs an input of the queue for
the auto-precharges of replayed bursts, which the command mux can drive.

Check-burst cache
=================

``bhm_cbc`` sits in each pseudo channel beside the queue. It holds 16 check
bursts in flops, each with a tag of bank, row and check group, a valid and a
dirty bit per byte, the mask of its write-back in flight, a count of the reads
and writes that use it (the pin count), a count of fills in flight, and flags
for a write-back that is queued or in flight.

The cache keeps, for every queue entry, whether its group is cached and in
which entry. The queue reports the slots that its host and internal inserts
take, and each insert is compared with the 16 tags in its cycle. The cache
takes the pick from the scheduler's command register, a cycle after its
choice. The lookup registered in that cycle serves the next choice, so it
counts the registered pick as already applied. Its allocation is compared with
every queue entry and with both inserts, and the entries that pointed at the
evicted group lose their hit. Its entry is not offered for replacement,
because a hit pins it and an allocation takes it, and an allocated entry is
covered only by the pick's own fill. This costs one compare per insert port
and one per queue entry instead of one per queue entry and tag, and it keeps
the pick off the lookup. From the index the cache registers, per entry,
whether its group is cached, whether it must issue a fill, whether it is
blocked, and the entry index it uses (the hit, or the entry that an allocation
would take). These bits are one cycle behind the queue, like the scheduler's
stage 1. An entry pick that allocates or pins is always followed by at least
one continuation burst, so the next pick sees it in the registered lookup.
Only picks take entries away, so the registered lookup never names an entry
that has gone. The stall register is loaded from one of three sums chosen by
the kind of the registered pick (none, a pin without allocation, an
allocation). Each sum is formed from the pick's fields and the registered
lookup alone, so the alloc bit selects once at the end instead of reaching
every queue entry ahead of the sum.

The cache acts on the scheduler's first burst of each pick. A read pins its
entry and, when the pick issues a fill, counts the fill. A write pins its
entry until its last burst has deposited. A write-back moves the dirty bytes
into its write-back mask and marks the entry in flight until the PHY port's
acknowledgement. The launch stage reads a write-back in the cycle its pick
reaches the cache, so the read takes the mask that the pick sets. Each byte
counts the pending fills that must skip it because it was dirty while they
were in flight, and a fill writes only the bytes that are not valid and not
skipped. Deposits come from the port's alignment stage, replays included, and
only the original write's last burst releases the pin.

A write-back is requested for the lowest dirty entry that is neither queued nor
in flight once no write to its group waits in the queue, or at once while an
entry is blocked. The request enters the queue's internal pool as a
single-burst write of the check column. While an entry is blocked, the
scheduler serves write-backs whatever the watermarks say.

The fill count of an entry is three bits wide. A read that needs a fill on an
entry with seven fills in flight is reported as blocked until one returns,
without raising the stall, because a write-back cannot help it. A fill pick
issues three bursts, so the next pick comes after the registered lookup has
seen the count.

A flush sets a busy flag that stays set until the cycle in which the queue
shows no write entry with a burst left, no write pick is in the command
register, a counter of write picks whose last deposit has not arrived is zero, no byte is dirty and no write-back is
offered, queued or in flight. The flush only watches the drain, so it adds no
path to the scheduler. The hit, miss, fill and write-back counters register
the pick's events first and count a cycle later.

ECC datapath
============

The write path encodes at the PHY port's alignment stage, where the write
buffer's data and byte enables arrive. Each fully enabled word deposits its
check byte, XOR 0xFF when the write buffer marks the word poisoned. A
write-back reads the cache instead of the write buffer at the launch stage and
goes out with its write-back mask as byte enables.

The read path registers the device burst together with its tag and the four
check bytes that the cache holds for it, in the cycle the data arrives. A
check burst is written into the cache in that cycle instead. The decode stage
follows the read data register and produces the corrected words, the
syndromes and the correctable and uncorrectable flags. The line is assembled
from two decoded bursts and its result goes to the reorder buffer (reads), to
the merge fifo (read-modify-write and scrub entries), and to the queue as
final, retry or merge.

A read-modify-write merge writes the corrected old line into the entry's
write-buffer slot under the bytes whose strobe is clear, so every byte of the
slot is then enabled. The write buffer keeps a flop copy of each slot's
strobes for this mask and a poison bit per word, set by a merge for a word
that is not fully strobed and whose old data stayed uncorrectable. The two
pseudo channels' merges share the write port with AXI W, one per cycle in
round-robin order, and W waits in that cycle.

Scrub and power
===============

Scrub entries are queue entries for power-down, so they restart its count and
wake the channel from it. The self-refresh count sees only the host entries of
the queues. The power unit holds the walker while self-refresh is pending and
from the entry to the exit, and the entry waits for the scrub entries already
queued.

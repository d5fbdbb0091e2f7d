Registers
=========

The register block is an APB4 slave on ``clk_i``. It holds the configuration
of every unit, the shadow timing set, the interrupt status and enable, and
read-only views of the status and statistics that the pseudo channels report.
The block decodes 4 KB (12 address bits). Every register is 32 bits wide and
word aligned, and bits that no field names read as zero.

The map covers every feature of the controller.

Bus interface
-------------

Every access completes with zero wait states, except a read of WR_DATA0 that
reaches the weak-row table, which takes exactly one. ``apb_pready_o`` is
therefore high in the access phase of every other transfer, and low in the
first access cycle of a table read. It is low while ``rst_ni`` is low and
rises at the first clock edge after reset is released, so a transfer whose
setup phase falls in the first cycle after reset completes normally.

The block decodes the address, checks the write and captures the read data
in the setup phase, so a status register returns the value that its source
had in the setup phase. It also keeps the address and the merged write data
of the setup phase, and at the end of the access phase it writes the register
that the kept address names. The address must therefore stay stable from the
setup phase to the end of the transfer, as APB4 requires. A table read
drives ``wrt_en_o`` with ``wrt_we_o`` low in its setup phase and takes the
entry from ``wrt_rdata_i`` in the wait cycle. A table write drives
``wrt_en_o`` and ``wrt_we_o`` in its access phase.

``apb_pstrb_i`` selects the byte lanes of a write. Bits of a writable field in
a lane whose strobe is low keep their value. ``apb_pprot_i`` is ignored.

.. list-table:: Access responses
   :header-rows: 1
   :widths: 40 15 45

   * - Access
     - ``apb_pslverr_o``
     - Effect
   * - Read or write of a listed register, aligned
     - 0
     - Normal, read data as described below
   * - Write to a read-only register or read-only field
     - 0
     - The write is ignored
   * - Address with no register, or ``apb_paddr_i[1:0]`` not zero
     - 1
     - Nothing changes, read data is zero
   * - Write to TIM0 to TIM7 while a commit is pending
     - 1
     - Nothing changes
   * - Write that would leave PAR_CTRL.PAR_LAT outside 1 to 8
     - 1
     - Nothing changes
   * - Write that would leave INIT_CTRL.STEP_COUNT above 16
     - 1
     - Nothing changes
   * - Write that would leave RET_TABLE_LEN.LEN above 8192
     - 1
     - Nothing changes
   * - Read or write of WR_ADDR, WR_DATA0 or WR_DATA1 while RET_CTRL.MODE
       or RET_STATUS.MODE is 3
     - 1
     - Nothing changes, read data is zero, the table is not accessed

The value checked for PAR_LAT, STEP_COUNT and LEN is the one the register
would hold after the write, with the strobes applied. A refused access ends
without a wait state. Outside the access phase
``apb_prdata_o`` and ``apb_pslverr_o`` are zero.

Access types
------------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only. Writes are ignored.
   * - W1C
     - Writing 1 clears the bit, writing 0 has no effect.
   * - W1S
     - Writing 1 sets the matching bit of another register. Reads return zero.
   * - W1P
     - Writing 1 starts an action for one cycle. Reads return zero.

Register map
------------

Per pseudo channel registers are given for PC0. The PC1 copy is placed at
the offset shown plus the stride.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x48424D43
     - Identification constant
   * - 0x004
     - VERSION
     - RO
     - 0x00000300
     - Register map version
   * - 0x008
     - PARAMS
     - RO
     - see below
     - Instance parameters
   * - 0x00C
     - STATUS
     - RO
     - 0x00000000
     - Initialization and temperature status
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - Interrupt status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - Interrupt enable
   * - 0x018
     - IRQ_SET
     - W1S
     - 0x00000000
     - Interrupt test set
   * - 0x040
     - TIM0
     - RW
     - 0x1811080C
     - tRCD, tRP, tRAS, tRC
   * - 0x044
     - TIM1
     - RW
     - 0x04140404
     - tRRD_L, tRRD_S, tFAW, tWTR
   * - 0x048
     - TIM2
     - RW
     - 0x01010308
     - tWR, tRTP, tCCD_L, tCCD_S
   * - 0x04C
     - TIM3
     - RW
     - 0x04030807
     - tRTW, RL, WL, tMRD
   * - 0x050
     - TIM4
     - RW
     - 0x00240048
     - tRFC, tRFCpb
   * - 0x054
     - TIM5
     - RW
     - 0x0000061A
     - tREFI
   * - 0x058
     - TIM6
     - RW
     - 0x00020203
     - tXP, tPD, tCKSRE
   * - 0x05C
     - TIM7
     - RW
     - 0x0000004C
     - tXS
   * - 0x070
     - TIM_COMMIT
     - W1P, RO
     - 0x00000000
     - Timing commit and pending status
   * - 0x080
     - MAP_PC
     - RW
     - 0x00000000
     - Pseudo channel select
   * - 0x084
     - MAP_BANK0
     - RW
     - see below
     - Bank bits 3 to 0
   * - 0x088
     - MAP_BANK1
     - RW
     - see below
     - Bank bit 4
   * - 0x090
     - MAP_ROW0 to MAP_ROW3
     - RW
     - see below
     - Row bits, four per register, stride 0x4
   * - 0x0A0
     - MAP_SLOT0
     - RW
     - see below
     - Slot bits 3 to 0
   * - 0x0A4
     - MAP_SLOT1
     - RW
     - see below
     - Slot bit 4
   * - 0x0A8
     - MAP_XOR0 to MAP_XOR2
     - RW
     - 0x00000000
     - Bank XOR masks, two per register, stride 0x4
   * - 0x0C0
     - REF_CTRL
     - RW
     - 0x00080801
     - Refresh mode and limits
   * - 0x0C4
     - REF_LIMIT
     - RW
     - 0x01900190
     - Temperature filter and busy limit
   * - 0x0E0
     - REF_STAT0 to REF_STAT3
     - RO
     - 0x00000000
     - Refresh status of PC0, stride 0x4, PC1 at +0x10
   * - 0x100
     - SCHED_WM
     - RW
     - 0x00080818
     - Write watermarks and minimum batch
   * - 0x104
     - SCHED_AGE
     - RW
     - 0x00000200
     - Age cap
   * - 0x108
     - SCHED_PAGE
     - RW
     - 0x81000008
     - Page closing
   * - 0x140
     - PAR_CTRL
     - RW
     - 0x00000004
     - Parity report latency
   * - 0x148
     - PAR_REPLAY
     - RO
     - 0x00000000
     - Parity replay count of PC0, PC1 at +0x4
   * - 0x160
     - STATS_ACT
     - RO
     - 0x00000000
     - ACT count of PC0, PC1 at +0x10
   * - 0x164
     - STATS_RD
     - RO
     - 0x00000000
     - RD and RDA command count of PC0, PC1 at +0x10
   * - 0x168
     - STATS_WR
     - RO
     - 0x00000000
     - WR and WRA command count of PC0, PC1 at +0x10
   * - 0x16C
     - STATS_PAR_ERR
     - RO
     - 0x00000000
     - Parity error and stray read counts of PC0, PC1 at +0x10
   * - 0x180
     - INIT_CTRL
     - RW
     - 0x00000004
     - Number of initialization steps
   * - 0x1C0
     - INIT_STEP0 to INIT_STEP15
     - RW
     - see below
     - Initialization steps, stride 0x4
   * - 0x200
     - RET_CTRL
     - RW
     - 0x00000000
     - Retention mode
   * - 0x204
     - RET_WINDOW
     - RW
     - 0x000061A8
     - Deadline window
   * - 0x208
     - RET_URGENT
     - RW
     - 0x0000186A
     - Urgent slack threshold
   * - 0x20C
     - RET_EXIT
     - RW
     - 0x00000002
     - Clean sweeps before fallback exit
   * - 0x210
     - RET_WHEEL
     - RW
     - 0x0000061A
     - Timing wheel slot period
   * - 0x214
     - RET_STATUS
     - RO, W1P
     - 0x00000000
     - Fallback, mode change, first cause and method in effect; cause clear
   * - 0x218
     - RET_COUNT0
     - RO
     - 0x00000000
     - CRC error and sequence gap counts
   * - 0x21C
     - RET_COUNT1
     - RO
     - 0x00000000
     - Queue overflow and missed deadline counts
   * - 0x220
     - RET_COUNT2
     - RO
     - 0x00000000
     - Busy timeout and stray frame counts
   * - 0x224
     - RET_SWEEP
     - RW
     - 0x00002000
     - All-bank refresh intervals per sweep
   * - 0x228
     - RET_DLQ0, RET_DLQ1
     - RO
     - 0x00000000
     - Deadline queue fill of PC0, PC1 at +0x4
   * - 0x230
     - WR_ADDR
     - RW
     - 0x00000000
     - Weak-row table index
   * - 0x234
     - WR_DATA0
     - RW
     - 0x00000000
     - Weak-row entry bits 31 to 0
   * - 0x238
     - WR_DATA1
     - RW
     - 0x00000000
     - Weak-row entry bits 38 to 32
   * - 0x23C
     - RET_TABLE_LEN
     - RW
     - 0x00000000
     - Valid weak-row table entries
   * - 0x240
     - ERR_COUNT
     - RO
     - 0x00000000
     - Correctable and uncorrectable error counts
   * - 0x244
     - ERR_BUCKET
     - RW
     - 0x00000008
     - Leaky-bucket threshold
   * - 0x248
     - ERR_LEAK
     - RW
     - 0x17D78400
     - Leak interval
   * - 0x24C
     - ERR_CLEAR
     - W1P
     - 0x00000000
     - Error log clear
   * - 0x250
     - ERR_CE_FIRST_ADDR, ERR_CE_FIRST_SYND
     - RO
     - 0x00000000
     - First correctable error, syndrome at +0x4
   * - 0x258
     - ERR_CE_LAST_ADDR, ERR_CE_LAST_SYND
     - RO
     - 0x00000000
     - Last correctable error, syndrome at +0x4
   * - 0x260
     - ERR_UE_FIRST_ADDR, ERR_UE_FIRST_SYND
     - RO
     - 0x00000000
     - First uncorrectable error, syndrome at +0x4
   * - 0x268
     - ERR_UE_LAST_ADDR, ERR_UE_LAST_SYND
     - RO
     - 0x00000000
     - Last uncorrectable error, syndrome at +0x4
   * - 0x270
     - ERR_BUCKET_ROW
     - RO
     - 0x00000000
     - Last row whose bucket reached the threshold
   * - 0x280
     - SCRUB_CTRL
     - RW
     - 0x00000000
     - Patrol scrub enable
   * - 0x284
     - SCRUB_INTERVAL
     - RW
     - 0x00000400
     - Patrol scrub interval
   * - 0x288
     - SCRUB_COUNT
     - RO
     - 0x00000000
     - Scrub entries queued
   * - 0x28C
     - SCRUB_FIXED
     - RO
     - 0x00000000
     - Scrubbed lines written back
   * - 0x290
     - CBC_CTRL
     - W1P, RO
     - 0x00000000
     - Check-burst cache flush and counter clear, flush busy
   * - 0x2A0
     - CBC_HIT
     - RO
     - 0x00000000
     - Cache hits of PC0, PC1 at +0x10
   * - 0x2A4
     - CBC_MISS
     - RO
     - 0x00000000
     - Cache allocations of PC0, PC1 at +0x10
   * - 0x2A8
     - CBC_FILL
     - RO
     - 0x00000000
     - Fills of PC0, PC1 at +0x10
   * - 0x2AC
     - CBC_WB
     - RO
     - 0x00000000
     - Write-backs of PC0, PC1 at +0x10
   * - 0x2C0
     - PWR_CTRL
     - RW
     - 0x00000000
     - Power-down and self-refresh enables
   * - 0x2C4
     - PWR_PD_IDLE
     - RW
     - 0x00000040
     - Idle time before power-down
   * - 0x2C8
     - PWR_SR_IDLE
     - RW
     - 0x00061A80
     - Idle time before self-refresh
   * - 0x2CC
     - PWR_STATE
     - RO
     - 0x00000000
     - Power state
   * - 0x300
     - UPD_WINDOW
     - RW
     - 0x00000190
     - Maximum PHY update window
   * - 0x304
     - UPD_INTERVAL
     - RW
     - 0x00000000
     - Controller update interval
   * - 0x308
     - UPD_OVERRUN
     - RO
     - 0x00000000
     - Update window overrun count

Every offset not in this table answers with ``apb_pslverr_o``. The gaps
between groups are kept free for later registers.

Identification and status
-------------------------

ID reads the constant 0x48424D43. VERSION holds the major version in bits
15:8 and the minor version in bits 7:0. This map is version 3.0, so VERSION
reads 0x300.

.. list-table:: PARAMS (0x008, RO)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Value
   * - NUM_BANKS
     - 5:0
     - Banks per pseudo channel (8, 16 or 32)
   * - ROW_BITS
     - 12:8
     - Row address bits (13 to 16)
   * - QUEUE_DEPTH
     - 22:16
     - Host entries per transaction queue (32 or 64)
   * - NUM_PC
     - 27:24
     - Pseudo channels, always 2

The default instance (16 banks, 14 row bits, queue depth 64) reads
0x02400E10.

.. list-table:: STATUS (0x00C, RO)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Description
   * - INIT_DONE
     - 0
     - The initialization sequence has finished and the schedulers run.
   * - TEMP_SHIFT
     - 5:4
     - Filtered refresh rate in use, 0 for 1X, 1 for 2X and 2 for 4X.

Interrupts
----------

IRQ_STATUS, IRQ_ENABLE and IRQ_SET share one bit layout. A status bit is set
by the clock edge that samples its event and stays set until software clears
it. If an event and a clear of the same bit fall in one cycle, the bit stays
set. Writing 1 to a bit of IRQ_SET sets the status bit, which lets software
test its handler. ``irq_o`` is a register that takes the OR of IRQ_STATUS AND
IRQ_ENABLE, so it follows a change of either register by one cycle.

.. list-table:: Interrupt bits
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Source
   * - 0
     - PAR_ERR_PC0
     - A command parity error was reported on PC0.
   * - 1
     - PAR_ERR_PC1
     - A command parity error was reported on PC1.
   * - 2
     - BUSY_TIMEOUT_PC0
     - A refresh on PC0 saw busy for more than REF_LIMIT.BUSY_LIMIT cycles
       past its tRFC.
   * - 3
     - BUSY_TIMEOUT_PC1
     - The same for PC1.
   * - 4
     - RET_FALLBACK
     - The channel entered retention fallback.
   * - 5
     - ECC_CE
     - A correctable error was logged.
   * - 6
     - ECC_UE
     - An uncorrectable error was logged.
   * - 7
     - ECC_BUCKET
     - A row's leaky bucket reached ERR_BUCKET.THRESHOLD.
   * - 8
     - UPD_OVERRUN
     - A PHY or controller update window ended with the request still high.

Bits 31:9 are reserved.

Timing set
----------

TIM0 to TIM7 form the shadow timing set, in controller cycles. The pseudo
channels do not use these values until they are committed. Writing 1 to
TIM_COMMIT.COMMIT (bit 0 with lane 0 strobed) pulses ``tim_commit_o`` for one
cycle, starting in the cycle after the access phase, and sets both PENDING
bits in that cycle. Each pseudo channel loads the shadow set at its next
all-bank REF with every bank closed and then clears its PENDING bit. In
per-bank refresh mode the commit makes the refresh engine issue that REF. A
new commit in the same cycle as a channel's completion leaves that bit set.

While either PENDING bit is set, every write to TIM0 to TIM7 fails with
``apb_pslverr_o`` and changes nothing. This keeps a channel from loading a set
that is half written. A commit while PENDING is set is accepted and pulses
``tim_commit_o`` again.

.. list-table:: Timing fields (reset values from the timing table rounded up to cycles)
   :header-rows: 1
   :widths: 14 14 12 12 48

   * - Register
     - Field
     - Bits
     - Reset
     - Rule
   * - TIM0
     - TRCD
     - 7:0
     - 12
     - ACT to RD or WR, same bank
   * - TIM0
     - TRP
     - 15:8
     - 8
     - PRE to ACT, same bank
   * - TIM0
     - TRAS
     - 23:16
     - 17
     - ACT to PRE, same bank
   * - TIM0
     - TRC
     - 31:24
     - 24
     - ACT to ACT, same bank
   * - TIM1
     - TRRD_L
     - 7:0
     - 4
     - ACT to ACT, same bank group
   * - TIM1
     - TRRD_S
     - 15:8
     - 4
     - ACT to ACT, other bank group
   * - TIM1
     - TFAW
     - 23:16
     - 20
     - Window of four ACTs
   * - TIM1
     - TWTR
     - 31:24
     - 4
     - End of write data to RD
   * - TIM2
     - TWR
     - 7:0
     - 8
     - End of write data to PRE
   * - TIM2
     - TRTP
     - 15:8
     - 3
     - RD to PRE
   * - TIM2
     - TCCD_L
     - 23:16
     - 1
     - Column to column, same bank group
   * - TIM2
     - TCCD_S
     - 31:24
     - 1
     - Column to column, other bank group
   * - TIM3
     - TRTW
     - 7:0
     - 7
     - RD to WR
   * - TIM3
     - RL
     - 15:8
     - 8
     - Read latency
   * - TIM3
     - WL
     - 23:16
     - 3
     - Write latency
   * - TIM3
     - TMRD
     - 31:24
     - 4
     - MRS to any command
   * - TIM4
     - TRFC
     - 9:0
     - 72
     - All-bank refresh cycle, at least 4
   * - TIM4
     - TRFCPB
     - 25:16
     - 36
     - Per-bank refresh cycle, at least 4
   * - TIM5
     - TREFI
     - 15:0
     - 1562
     - All-bank refresh interval at 1X
   * - TIM6
     - TXP
     - 7:0
     - 3
     - PDX to any command
   * - TIM6
     - TPD
     - 15:8
     - 2
     - PDE to PDX
   * - TIM6
     - TCKSRE
     - 23:16
     - 2
     - SRE to SRX
   * - TIM7
     - TXS
     - 9:0
     - 76
     - SRX to any command

.. list-table:: TIM_COMMIT (0x070)
   :header-rows: 1
   :widths: 16 12 12 60

   * - Field
     - Bits
     - Access
     - Description
   * - COMMIT
     - 0
     - W1P
     - Commit the shadow timing set.
   * - PENDING
     - 9:8
     - RO
     - Bit 8 for PC0 and bit 9 for PC1. Set by a commit and cleared when
       the channel has loaded the set.

Address map
-----------

Each select field is 6 bits wide and names the host line-address bit (AXI
address bit 6 + n for select value n) that feeds one bit of the pseudo
channel, bank, row or slot. A select of 34 or more reads as 0. Four selects
share a register, select k of the register in bits 8k+5:8k. MAP_BANK0 holds
bank bits 3 to 0, MAP_BANK1 bank bit 4, MAP_ROWm row bits 4m+3 to 4m,
MAP_SLOT0 slot bits 3 to 0 and MAP_SLOT1 slot bit 4.

Each XOR mask is 16 bits wide. MAP_XORm holds the mask of bank bit 2m in bits
15:0 and of bank bit 2m+1 in bits 31:16. The host port XORs the parity of
``row & mask`` into the bank bit.

Only the fields the instance uses are implemented. The select and XOR mask of
bank bit i exist for i below log2(NUM_BANKS), the select of row bit j exists
for j below ROW_BITS, and XOR mask bits at or above ROW_BITS do not exist.
Fields and bits that do not exist read zero and ignore writes, without error.

The reset map, with BANK_W = log2(NUM_BANKS), is:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Field
     - Reset select
     - Default instance
   * - pseudo channel
     - 0
     - 0
   * - slot bits 1:0
     - 1, 2
     - 1, 2
   * - bank bit i
     - 3 + i
     - 3 to 6
   * - row bit j
     - 3 + BANK_W + j
     - 7 to 20
   * - slot bits 4:2
     - 3 + BANK_W + ROW_BITS, then +1, +2
     - 21, 22, 23
   * - XOR masks
     - 0
     - 0

The default instance therefore reads MAP_BANK0 0x06050403, MAP_BANK1 0,
MAP_ROW0 0x0A090807, MAP_ROW1 0x0E0D0C0B, MAP_ROW2 0x1211100F, MAP_ROW3
0x00001413, MAP_SLOT0 0x16150201 and MAP_SLOT1 0x00000017.

The map is used directly by the host port, so it must be written while no
AXI traffic is in flight.

Refresh
-------

.. list-table:: Refresh control fields
   :header-rows: 1
   :widths: 16 18 10 10 46

   * - Register
     - Field
     - Bits
     - Reset
     - Description
   * - REF_CTRL
     - PER_BANK
     - 0
     - 1
     - 1 selects per-bank refresh, 0 all-bank refresh.
   * - REF_CTRL
     - POSTPONE_MAX
     - 11:8
     - 8
     - Most refreshes that may be owed.
   * - REF_CTRL
     - PULLIN_MAX
     - 19:16
     - 8
     - Most refreshes that may be done ahead.
   * - REF_LIMIT
     - TEMP_STABLE
     - 15:0
     - 400
     - Cycles the temperature code must be stable before use.
   * - REF_LIMIT
     - BUSY_LIMIT
     - 31:16
     - 400
     - Cycles of busy past tRFC before a busy timeout.

The refresh status registers are read only. REF_STAT0 to REF_STAT3 of PC0 are
at 0x0E0 to 0x0EC and those of PC1 at 0x0F0 to 0x0FC.

.. list-table:: Refresh status fields
   :header-rows: 1
   :widths: 16 24 10 50

   * - Register
     - Field
     - Bits
     - Description
   * - REF_STAT0
     - OWED
     - 4:0
     - Refreshes owed, in commands of the mode in use
   * - REF_STAT0
     - PULLED_IN
     - 12:8
     - Refreshes done ahead
   * - REF_STAT0
     - RATE_SHIFT
     - 18:16
     - Refresh rate in use as a power of two of 1X
   * - REF_STAT1
     - BUSY_EXT_COUNT
     - 15:0
     - Refreshes extended by busy
   * - REF_STAT1
     - BUSY_EXT_MAX
     - 31:16
     - Longest busy extension in cycles
   * - REF_STAT2
     - BUSY_TIMEOUT_COUNT
     - 15:0
     - Busy timeouts
   * - REF_STAT3
     - REF_COUNT
     - 31:0
     - REF and REFpb commands chosen, those of the initialization sequence
       included and replays not, saturating

Scheduler
---------

.. list-table:: Scheduler fields
   :header-rows: 1
   :widths: 16 14 10 10 50

   * - Register
     - Field
     - Bits
     - Reset
     - Description
   * - SCHED_WM
     - WR_HIGH
     - 6:0
     - 24
     - Queued writes that start a write drain
   * - SCHED_WM
     - WR_LOW
     - 14:8
     - 8
     - Queued writes that end a write drain
   * - SCHED_WM
     - MIN_BATCH
     - 21:16
     - 8
     - Column commands kept in one direction before a turnaround; 0 acts
       as 1
   * - SCHED_AGE
     - AGE_CAP
     - 11:0
     - 512
     - Age in cycles after which an entry is starving. The oldest entry then
       issues within about 60 cycles at the reference timing, plus refresh,
       weak-row, update and recovery delays (interface specification,
       Starvation)
   * - SCHED_PAGE
     - IDLE_MIN
     - 9:0
     - 8
     - Lower bound of the idle limit before a row is closed
   * - SCHED_PAGE
     - IDLE_MAX
     - 25:16
     - 256
     - Upper bound of the idle limit
   * - SCHED_PAGE
     - AUTO_PRE
     - 31
     - 1
     - 1 lets the last hit close the row with auto-precharge

Parity and statistics
---------------------

PAR_CTRL.PAR_LAT (bits 3:0, reset 4) is the number of cycles from a command
cycle on the PHY port to its parity report on ``phy_par_err_i``. The legal
range is 1 to 8, and a write outside it fails as described under the bus
interface.

PAR_REPLAY at 0x148 (PC0) and 0x14C (PC1) is read only and holds in bits
15:0 the number of parity recoveries of the pseudo channel.

The statistics registers are read only and count from reset. They count the
commands on the PHY command interface, so the PREA, ACTs and bursts of a parity
recovery and its replay are counted. The counters wrap and are not cleared by
software.

.. list-table:: Statistics of PC0 (PC1 at +0x10)
   :header-rows: 1
   :widths: 12 24 12 52

   * - Offset
     - Register
     - Bits
     - Count
   * - 0x160
     - STATS_ACT
     - 31:0
     - ACT commands
   * - 0x164
     - STATS_RD
     - 31:0
     - RD and RDA commands
   * - 0x168
     - STATS_WR
     - 31:0
     - WR and WRA commands
   * - 0x16C
     - STATS_PAR_ERR
     - 15:0
     - Parity errors reported
   * - 0x16C
     - STATS_PAR_ERR
     - 31:16
     - Read bursts that arrived while no read was outstanding and were
       discarded

Initialization sequence
-----------------------

After ``phy_init_done_i`` the controller runs INIT_STEP0 to
INIT_STEP(STEP_COUNT - 1) in order. INIT_CTRL.STEP_COUNT (bits 4:0, reset 4)
accepts 0 to 16, and a write above 16 fails as described under the bus
interface. The sequence runs once per reset, so these registers must be
written before ``phy_init_done_i`` rises.

.. list-table:: INIT_STEPn (0x1C0 + 4n)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Description
   * - WAIT
     - 15:0
     - Cycles to wait after the step's command, or the wait of a WAIT step
   * - VALUE
     - 23:16
     - Mode-register value of an MRS step
   * - MR
     - 27:24
     - Mode-register number of an MRS step
   * - OP
     - 29:28
     - 0 MRS, 1 PREA, 2 REF, 3 WAIT

The reset sequence is PREA, REF, REF and a wait of 16 cycles, so INIT_STEP0
to INIT_STEP3 reset to 0x10000000, 0x20000000, 0x20000000 and 0x30000010.
INIT_STEP4 to INIT_STEP15 reset to 0x30000000 (WAIT of 0 cycles).

Retention
---------

The retention registers set the method by which weak rows are kept alive and
report the state of the retention unit. A write of RET_CTRL.MODE that differs
from the method in effect starts a mode change, and RET_STATUS.MODE shows the
method in effect.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 8 12 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - RET_CTRL
     - MODE
     - 1:0
     - RW
     - 0
     - 0 none, 1 busy, 2 address message, 3 controller-held table
   * - RET_WINDOW
     - WINDOW
     - 23:0
     - RW
     - 25000
     - Cycles from a message to its deadline
   * - RET_URGENT
     - SLACK
     - 23:0
     - RW
     - 6250
     - Slack in cycles below which an entry is urgent
   * - RET_EXIT
     - SWEEPS
     - 7:0
     - RW
     - 2
     - Clean 4X sweeps before fallback ends, 0 acts as 1
   * - RET_WHEEL
     - SLOT_PERIOD
     - 23:0
     - RW
     - 1562
     - Cycles per timing wheel slot at 1X
   * - RET_STATUS
     - FALLBACK
     - 0
     - RO
     - 0
     - The channel is in fallback
   * - RET_STATUS
     - CHANGING
     - 1
     - RO
     - 0
     - A mode change is in progress
   * - RET_STATUS
     - FIRST_CAUSE
     - 6:4
     - RO
     - 0
     - First cause since reset or the last clear: 0 none, 1 CRC error,
       2 sequence gap, 3 queue overflow, 4 missed deadline, 5 busy timeout
   * - RET_STATUS
     - MODE
     - 9:8
     - RO
     - 0
     - Method in effect, coded as RET_CTRL.MODE
   * - RET_STATUS
     - CLEAR
     - 31
     - W1P
     - 0
     - Clears FIRST_CAUSE and the cause counts, not the fallback state
   * - RET_COUNT0
     - CRC
     - 15:0
     - RO
     - 0
     - CRC errors
   * - RET_COUNT0
     - SEQ_GAP
     - 31:16
     - RO
     - 0
     - Sequence gaps
   * - RET_COUNT1
     - OVERFLOW
     - 15:0
     - RO
     - 0
     - Deadline queue and timing wheel overflows
   * - RET_COUNT1
     - MISSED
     - 31:16
     - RO
     - 0
     - Missed deadlines
   * - RET_COUNT2
     - BUSY_TIMEOUT
     - 15:0
     - RO
     - 0
     - Busy timeouts
   * - RET_COUNT2
     - STRAY
     - 31:16
     - RO
     - 0
     - Frames received while the message method is not in effect
   * - RET_SWEEP
     - INTERVALS
     - 15:0
     - RW
     - 8192
     - All-bank refresh intervals in one sweep, 0 acts as 1
   * - RET_DLQ0
     - COUNT
     - 6:0
     - RO
     - 0
     - Deadline queue entries in use
   * - RET_DLQ0
     - PEAK
     - 14:8
     - RO
     - 0
     - Most entries in use since reset
   * - RET_TABLE_LEN
     - LEN
     - 13:0
     - RW
     - 0
     - Valid weak-row table entries, 0 to 8192

The cause counts are 16 bits wide and saturate. RET_DLQ0 describes the
deadline queue of PC0, and RET_DLQ1 at 0x22C holds the same fields for PC1.

Writing 1 to RET_STATUS.CLEAR (bit 31 with lane 3 strobed) pulses
``ret_clear_o`` for one cycle, starting in the cycle after the access phase.

Weak-row table window
^^^^^^^^^^^^^^^^^^^^^

The weak-row table of 8,192 entries is reached through an indirect window of
three registers. An entry is 39 bits, held as entry bits 31:0 in WR_DATA0 and
entry bits 38:32 in WR_DATA1. The first RET_TABLE_LEN entries are valid and
must be sorted by slot in ascending order.

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 8 12 42

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - WR_ADDR
     - INDEX
     - 12:0
     - RW
     - 0
     - Entry reached by the next table access
   * - WR_ADDR
     - AUTO_INC
     - 31
     - RW
     - 0
     - Advance INDEX by one after each access to WR_DATA1
   * - WR_DATA0
     - DATA
     - 31:0
     - RW
     - 0
     - Entry bits 31:0
   * - WR_DATA1
     - DATA
     - 6:0
     - RW
     - 0
     - Entry bits 38:32

WR_DATA0 and WR_DATA1 are holding registers. A write of WR_DATA0 only loads
it. A write of WR_DATA1 loads it and then writes the entry at INDEX with both
holding registers, so software writes WR_DATA0 first. A read of WR_DATA0 reads
the entry at INDEX, returns entry bits 31:0 and loads both holding registers
from the entry. It takes one wait state. A read of WR_DATA1 returns its
holding register and does not reach the table, so software reads WR_DATA0
first. With AUTO_INC set, a read or write of WR_DATA1 advances INDEX by one,
and INDEX wraps from 8191 to 0. Accesses of WR_ADDR and WR_DATA0 never move
INDEX.

The timing wheel owns the table while the table method is asked for or in
effect. While RET_CTRL.MODE or RET_STATUS.MODE is 3, every access of WR_ADDR,
WR_DATA0 or WR_DATA1 fails with ``apb_pslverr_o``, reads zero, changes no
register and does not reach the table. Software therefore loads the table,
then writes RET_TABLE_LEN and RET_CTRL.MODE. The table is not reset.

.. list-table:: Weak-row table entry
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Entry bits
     - Description
   * - SLOT
     - 10:0
     - Timing wheel slot
   * - ROW
     - 26:11
     - Row
   * - BANK
     - 31:27
     - Bank
   * - PC
     - 32
     - Pseudo channel
   * - reserved
     - 38:33
     - Must be written as zero

ECC error log
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 14 44

   * - Register
     - Field
     - Bits
     - Reset
     - Description
   * - ERR_COUNT
     - CE
     - 15:0
     - 0
     - Correctable events, saturating (RO)
   * - ERR_COUNT
     - UE
     - 31:16
     - 0
     - Uncorrectable events, saturating (RO)
   * - ERR_BUCKET
     - THRESHOLD
     - 7:0
     - 8
     - Bucket count that raises ECC_BUCKET, 0 never raises it
   * - ERR_LEAK
     - INTERVAL
     - 31:0
     - 400000000
     - Cycles per leak of one count (1 s), 0 disables the leak
   * - ERR_CLEAR
     - CLEAR
     - 0
     - 0
     - Writing 1 empties the counts, the records and the bucket table (W1P)

Each record is a pair of read-only registers. The ADDR register holds WORD
(bits 2:0, the 64-bit word of the line), SLOT (7:3), ROW (23:8), BANK (28:24),
PC (29) and VALID (31). The SYND register holds the syndrome in bits 7:0.
ERR_BUCKET_ROW has the layout of an ADDR register with WORD and SLOT zero.

Writing 1 to ERR_CLEAR.CLEAR (bit 0 with lane 0 strobed) clears the log in
the cycle after the access phase. An event that reaches the log in that cycle
or earlier and is not yet counted is dropped with the rest.

Power and updates
-----------------

.. list-table::
   :header-rows: 1
   :widths: 16 14 10 8 12 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - PWR_CTRL
     - PD_ENABLE
     - 0
     - RW
     - 0
     - Power-down on idle
   * - PWR_CTRL
     - SR_ENABLE
     - 1
     - RW
     - 0
     - Self-refresh on idle
   * - PWR_PD_IDLE
     - CYCLES
     - 15:0
     - RW
     - 64
     - Idle cycles before power-down
   * - PWR_SR_IDLE
     - CYCLES
     - 31:0
     - RW
     - 400000
     - Idle cycles before self-refresh
   * - PWR_STATE
     - STATE
     - 1:0
     - RO
     - 0
     - 0 active, 1 power-down, 2 self-refresh
   * - UPD_WINDOW
     - MAX
     - 15:0
     - RW
     - 400
     - Longest update window in cycles, shorter when refresh turns urgent
   * - UPD_INTERVAL
     - INTERVAL
     - 31:0
     - RW
     - 0
     - Cycles between controller updates, 0 disables them
   * - UPD_OVERRUN
     - COUNT
     - 15:0
     - RO
     - 0
     - Update windows that ran past MAX

An update window ends after UPD_WINDOW.MAX cycles or in the cycle after
refresh turns urgent on either pseudo channel, whichever comes first, so no
value of MAX can make the owed refreshes pass POSTPONE_MAX, except by a busy
extension (see PHY update). Either end with the
request still high is an overrun. UPD_OVERRUN counts from reset, saturates at
65535 and is not cleared by software. Each overrun also sets interrupt bit 8.

Patrol scrub
------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 8 12 38

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - SCRUB_CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - Patrol scrub enable
   * - SCRUB_INTERVAL
     - INTERVAL
     - 31:0
     - RW
     - 1024
     - Cycles between scrub entries, 0 acts as 1
   * - SCRUB_COUNT
     - COUNT
     - 31:0
     - RO
     - 0
     - Scrub entries queued, wrapping
   * - SCRUB_FIXED
     - COUNT
     - 31:0
     - RO
     - 0
     - Scrubbed lines written back, wrapping

Check-burst caches
------------------

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 10 8 44

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Description
   * - CBC_CTRL
     - FLUSH
     - 0
     - W1P
     - 0
     - Writing 1 starts a flush of both caches
   * - CBC_CTRL
     - CLEAR
     - 1
     - W1P
     - 0
     - Writing 1 clears the eight counters
   * - CBC_CTRL
     - BUSY
     - 8
     - RO
     - 0
     - A flush has been started and has not ended
   * - CBC_HIT
     - COUNT
     - 31:0
     - RO
     - 0
     - Reads and writes whose check group was cached
   * - CBC_MISS
     - COUNT
     - 31:0
     - RO
     - 0
     - Reads and writes that took a new cache entry
   * - CBC_FILL
     - COUNT
     - 31:0
     - RO
     - 0
     - Fills, reads of a check burst
   * - CBC_WB
     - COUNT
     - 31:0
     - RO
     - 0
     - Write-backs, writes of a check burst

FLUSH and CLEAR act when written as 1 with lane 0 strobed, in the cycle after
the access phase, and read as zero. The flush is described under Inline ECC in
the interface specification. BUSY also reads 1 in the access that directly
follows the write of FLUSH.

The counters of PC0 are at 0x2A0 to 0x2AC and those of PC1 at 0x2B0 to
0x2BC. Each pick of a line by the scheduler counts once in CBC_HIT or
CBC_MISS by its first burst, a re-read after an uncorrectable result
included, and forwarded reads are not counted. Fills and write-backs count
when the scheduler chooses them, and replays after a parity error are not
counted. A count reaches its register two cycles after the burst is chosen.
The counters saturate at 0xFFFFFFFF. They are cleared by reset and by
CBC_CTRL.CLEAR, and a count that falls in the cycle of a clear is lost.

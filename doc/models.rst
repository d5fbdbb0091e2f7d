===============
Protocol models
===============

Command-parity replay and same-line ordering with the check-burst cache are
checked as Murphi models in ``model/``. ``make model`` runs both with rumur,
whose C output is compiled with ``-O2 -mcx16``. Each model fails on a broken
invariant, a failed assertion or a state from which no rule makes progress. The
run is not part of CI.

Replay
======

``model/replay.m`` describes one pseudo channel at the message level, one
command per cycle. The controller issues a fixed program of six commands over
two banks (ACT, WR, ACT, WR, PRE, RD). Every command may fail parity, up to two
errors in a run. The PHY reports each cycle two cycles later. The device
ignores the failing command and every later one until the clear pulse. The
controller freezes the unacknowledged set at an error report, pulses the clear,
issues PREA, re-activates the rows that acknowledged commands left open, and
replays in order. Reports of cycles issued before the last clear acknowledge
nothing.

The model checks that every program command is executed exactly once and in
program order, that no write is executed twice, that every column command
meets an open bank with the right row, that an acknowledgement always names
the oldest unacknowledged command, and that no state is stuck. It explores 405
states in well under a second (``make model`` on the final tree).

Two faults were planted in copies of the model to show that it finds them:
reports that acknowledge across the clear (the DR-6 case) break the
acknowledgement order, and a recovery PREA that clears the open-row table (the
RC-5 case) makes a replayed WR meet a closed bank.

The model leaves out timing, refresh, read data and the command pair of one
cycle. Timing only delays commands, and the tracker counts ignored commands as
issued, so it cannot make the order wrong.

Pipeline
========

``model/pipeline.m`` describes one pseudo channel's queue, check-burst cache
and in-order read return cycle by cycle, at the smallest size at which requests
collide: three lines, two of which share a check group, two 64-bit words a
line, three queue entries, one cache entry, and four host requests of any mix
of reads, full writes, whole-word writes and partial writes. Data is a version
number per word, and a check byte is the version it was computed for, so a
decode fails exactly when they differ.

The model checks that every read returns the data of the last write before it
in same-line order, that every decode finds a valid check byte equal to its
data, that a dirty byte always holds the newest value, that a clean byte
matches the device, and that no check byte is lost when its entry leaves the
cache. It explores 5,117,383 states, which took 61 s on 8 threads in
``make model`` on the final tree.

Writing the model forced two decisions, which the specification now states:

- A write allocates a cache entry without a fill, so the other bytes of the
  group are not valid. A read that hits such an entry and needs one of those
  bytes issues a fill on the entry (MC-1).
- A fill never overwrites a byte that is dirty when the fill returns or was
  dirty when the fill was issued. Without the second rule a fill issued before
  a write-back's write, and returning after its acknowledgement, replaces the
  written bytes with their old values (MC-2).

Faults planted in copies of the model were found: a read that gives up its
place once its data burst has issued (DR-3), a write that deposits the check
bytes of words it does not write (DR-4), an entry that leaves the cache when
its write-back is queued (DR-5), a fill that overwrites dirty bytes, and a fill
without the second rule above.

The model leaves out parity replay, retries of uncorrectable reads and scrub
entries. A read-modify-write is modelled as a read of the line followed by a
write of both words, which is how it reaches the device.

Tychy-FPS design
================

Tychy-FPS is built from eight units in ``rtl/fps``, with the FIFOs, skid
buffers, AXI4-Lite slave and RAM wrappers of ``rtl/common``. Types, widths
and register offsets are in ``ty_fps_pkg``. The file list ``rtl/ty_fps.f``
builds the block alone.

=====================  ==============================
Unit                   Top module
=====================  ==============================
Registers              ``ty_fps_regs``
Control                ``ty_fps_ctl``
Input reader           ``ty_fps_rd``
Voxel pass             ``ty_fps_vox``
Accumulation, finish   ``ty_fps_accum``
Point store            ``ty_fps_store``
Distance lanes         ``ty_fps_lanes``
Record writer          ``ty_fps_wr``
=====================  ==============================

.. code-block:: text

   AXI4-Lite ◄──► ty_fps_regs ──► ty_fps_ctl (phases, checks, drain)
                                     │ start, stop, phase handshakes
   AXI4 read ──► ty_fps_rd ──► ty_fps_vox (key, hash table, slots) ──► ty_fps_accum (sums, finish)
                    │ SAMPLE mode: appends                                 │ appends   │ voxel records
                    └──────────────────► ty_fps_store (32 banks) ◄────────┘           │
                                            ▲ │ 64 entries every other cycle          │
                                            │ ▼                                       │
                                         ty_fps_lanes (32 lanes, argmax) ──► ty_fps_wr ◄┘ ──► AXI4 write

Unit interfaces
---------------

Every stream between units is a valid/ready handshake, and a transfer takes
place in a cycle in which both are high. ``stop`` is high from the cycle in
which a job enters ``DRAIN`` until it leaves it. Every unit acts on ``stop``
at the clock edge. In the first cycle of ``stop`` a unit may still offer a
point or record, or make a store access, that it had prepared. A point or
record taken in that cycle is dropped by its receiver, and a store access is
harmless, because the store is rewritten before it is read. An AR or AW whose
valid rose before the stop is completed, because AXI does not let a valid
fall before its handshake, and the drain collects its responses. From the
next cycle until ``stop`` falls every unit drops its stream inputs (taking
them with ready high), issues nothing, and returns to idle. The job configuration ``job`` (``job_t``) is static
while ``BUSY`` is 1, because the registers refuse writes to it, so units read
their fields from it directly.

.. list-table:: Control and the units
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Meaning
   * - ``start``, ``abort``
     - One cycle each, from a flop of ``ty_fps_regs`` in the cycle after the
       CTRL write. ``start`` only while not busy
   * - ``job_end``
     - One cycle, from a flop of ``ty_fps_ctl`` in the first cycle in which
       ``busy`` is 0, with the error code, the abort flag and the results
       held in flops beside it
   * - ``rd_start``
     - One cycle. The reader fetches ``job.count`` points from
       ``job.in_addr`` and delivers them as pairs, the last pair flagged
   * - ``rd_idle``
     - No read is outstanding and no point is waiting to be delivered
   * - ``rd_error``, ``wr_error``
     - One cycle, at a response other than OKAY
   * - ``vox_start``
     - One cycle, at the start of a voxel pass, only while ``clearing`` is
       low. The pass counts slots from 0
   * - ``vox_done``
     - One cycle, when the point flagged last has been handed to the
       accumulation unit. ``voxels`` then holds V and ``start_slot`` the slot
       of point ``job.start_index``. The clear starts in the next cycle
   * - ``vox_full``
     - One cycle, at the point that found no room. Nothing of that point
       goes on. The clear starts once ``stop`` has dropped the pass
   * - ``clearing``
     - The table clear runs
   * - ``acc_idle``
     - The accumulation pipeline holds no point and no write
   * - ``finish_start``, ``finish_done``
     - The finish pass over ``voxels`` slots. Done when the last voxel
       record has been taken by the writer and the last entry by the store
   * - ``capture_index``
     - The entry whose point the store keeps for the lanes as the first
       sample (S in ``SAMPLE`` mode, ``start_slot`` otherwise)
   * - ``smp_start``, ``smp_entries``, ``smp_count``, ``smp_first``
     - One cycle, with C, T and s_0. The lanes write T sample records
   * - ``smp_done``, ``smp_idle``
     - The last sample record has been taken by the writer. The lanes hold
       nothing
   * - ``wr_idle``
     - The writer holds no record and no burst is outstanding

Points reach the voxel pass, or in ``SAMPLE`` mode the store, as pairs
(``pair_t``). Lane 0 of a pair is point ``index`` and lane 1 point
``index + 1``. At 8-byte stride a pair is one beat and both lanes are valid
except perhaps in the last beat. At 16-byte stride only lane 0 is valid.

The voxel pass hands the accumulation unit one point a cycle
(``vox_point_t``) with its slot and a flag for the point that opened the
voxel.

The store takes appended entries (``append_t``), one or two a cycle, in
index order from 0. An appended entry gets the distance 2^34 - 1 and a clear
taken flag. The append flagged last ends the run, and the next append starts
again from index 0.

The store has three ports, each used in its own phases:

* The accumulation port (voxel pass and finish): one read of a bank word
  with its data two cycles later, held until the data of the next read
  replaces it, and one write of a bank word, in the same cycle only to
  different banks.
* The append port (load and finish): described above. Its ready falls for
  a cycle after an append that had to wait for a bank.
* The wide port (sampling): a read of one row of every bank, 64 entries,
  with its data one cycle later, and a write of one row with an enable for
  each bank. A read and a write never share a cycle.

Records reach the writer as 128-bit beats (``rec_t``) from the finish pass
(voxel records) and from the lanes (sample records). The record flagged last
closes its array, so the writer sends what it holds.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Memory
     - Shape
     - Mapping
   * - Hash table
     - 2 tables x 16 banks x 256 rows x 252 bits
     - One fakeram7_256x256 a bank through ``ty_ram_sp``. A row holds one
       bucket of four entries (valid, 48-bit key, 14-bit slot)
   * - Point store
     - 32 banks x 256 rows x 256 bits
     - One fakeram7_256x256 a bank. A row holds two entries, i and i + 32
   * - First-index array
     - 16,384 x 20 bits
     - fakeram7_2048x39 macros through ``ty_ram_sp``
   * - Reader landing buffer
     - 128 x 96 bits
     - Four fakeregfile_64x64 through ``ty_ram_2p`` (``ty_fifo_2p``). A
       word holds the two points of a beat
   * - Writer record buffer
     - 32 x 128 bits
     - Flops (``ty_fifo``), 4,096 bits

Every memory reads with one cycle of latency, and its wrapper holds the word
of the last read until the next read (Tychy-PTA design, section Memories).
The lanes take the upper half of a store row a cycle after its read, so they
rely on this hold, which the wrapper and not the macro provides. The finish
pass waits with its read data, and relies on the hold of the store's
accumulation read register and of the first-index array's wrapper.

Entry i of the store sits in bank i mod 32, row i / 64, and in the upper half
of the row when bit 5 of i is set. A store entry holds either the sampling
entry (``fps_entry_t``: point, 34-bit distance, taken flag) or during the
voxel pass the accumulation entry (``acc_entry_t``: 20-bit count and three
36-bit sums, or in ``FIRST`` mode the count and the first point).

Voxel pass
----------

``ty_fps_vox`` takes one point a cycle and runs it through three stages
after a pair register, which hands out lane 0 and then lane 1. The key and
its bucket in each choice table are formed on the way into the issue stage,
from the edge exponent registered on every cycle. The job is static for
several cycles before the first point arrives, so the register needs no
enable.
Each bucket bit is the XOR of the key bits whose hash row sets it, with the
rows computed from the package's ``hash_row`` at elaboration. In the issue
stage the point reads its bucket row in one bank of each choice table
(``ty_fps_vox_table``). In the read stage the rows arrive and the key is
compared with the 16 stash entries. In the decision stage the key is found,
or placed by the rule of the specification, and the point leaves with its
slot through an eight-entry output queue.

Each choice table has a write buffer of six bucket rows. An insert puts the
whole new row in the buffer, and the row is written to its bank in a later
cycle in which that bank is not read, one row a table a cycle. A lookup of
a bucket whose row is waiting lets that row be written in place of the
read. The read stage replaces the row from the RAM with the buffer's row of
the same bucket, and the decision stage replaces it again with the row
inserted in the previous cycle, so the fill counts include every earlier
insert. A key put in the stash in the previous cycle is matched by key. A
second insert into a bucket whose row is waiting merges into that entry, so
the buffer never holds two rows of one bucket. The issue waits while either
buffer or the output queue lacks room for every point in flight.
``vox_stall`` is registered, so it is high in the cycle after each cycle in
which a buffer holds the issue. A hold in the first cycle of a ``stop`` is
not counted.

The clear writes an empty row to one bucket of each table a cycle, buckets
0 to 4,095, and empties the stash and both buffers as it starts. It starts
in the first cycle after reset, in the cycle after ``vox_done``, and in the
cycle after a ``stop`` that ends a running pass. A ``stop`` during a clear
does not restart it. After ``vox_full`` no point inserts or leaves until
``stop`` drops the pass.

The pass acts on ``stop`` at the clock edge, and no output depends on
``stop`` or on the reset in the same cycle. In the first cycle of a
``stop`` the outputs still show the state before it. A point offered in
that cycle is dropped from the output queue at the edge, whether or not the
accumulation unit takes it, and no pair is taken. From the second cycle of
a ``stop`` the pass offers no point, and ``pair_ready`` is high until one
cycle after ``stop`` falls, so the reader's head pair is taken and dropped.
``pt_valid`` comes from a flop that is set whenever the output queue holds
a point.

.. list-table:: Voxel pass rate in the voxel testbench (make test-fps-unit, commit e0e679e), output always ready, seed 1
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Scene
     - Points
     - Voxels
     - Points a cycle
     - Stall cycles
   * - Scan rows at E = 4
     - 4,792
     - 991
     - 0.999
     - 0
   * - Raster of new voxels at E = 0
     - 16,384
     - 16,384
     - 1.000
     - 0
   * - Every key in one bank of both tables
     - 1,500
     - 1,357
     - 0.66
     - 775

The rate counts cycles from the first pair taken to ``vox_done``, and the
target is 0.95 points a cycle on scan-ordered scenes. The last scene is the
worst case for the banks, and it is not a target.

Accumulation and finish pass
----------------------------

``ty_fps_accum`` runs each point through five stages. Stage A issues the
read of the point's store row, and in stage B the store selects the row
from its bank and registers it. Stage C takes the row, stage D adds the
point to its half of the row, and stage E writes the whole row back. A row
written in stage E is seen by every read issued from the next cycle on.

.. list-table:: Stages of a point that enters stage A in cycle t
   :header-rows: 1
   :widths: 12 12 76

   * - Stage
     - Cycle
     - Work
   * - A
     - t
     - Compare the row with stages B to E, and read it if none of them
       holds it
   * - B
     - t + 1
     - The bank returns the row, and the store registers it
   * - C
     - t + 2
     - Take the row from the store, or the newer copy in E, W1 or W2
   * - D
     - t + 3
     - Add the point, taking the row from E when the point just ahead
       wrote it
   * - E
     - t + 4
     - Write the row

A point whose row (its own slot or the row partner) is in stage B, C, D or
E when it reaches A does not read, and takes the newest copy on its way. A
copy that was in B is the row that E holds when the point adds, so stage D
takes it. A copy that was in C, D or E is in E, W1 or W2 (the rows written
one and two cycles before) when the point reaches C, and stage C takes the
youngest of these. Only E's row is new in D's own cycle, so the add loop
keeps a single multiplexer. A run of one voxel or of a row pair therefore
adds up without a stall.

A read in A that falls in the bank that E writes in the same cycle (a
different row, because the same row is forwarded) holds the point in A for
that cycle, since a bank has one port, and ``acc_stall`` is high one cycle
later for each such cycle. A run that moves to another row of the bank
just written loses up to four cycles. A point that opened its voxel starts
its half from zero, and its index is written to the first-index array by
slot.

The store registers the row because the path from the bank macros through
their read hold and the 32-to-1 bank select leaves too little of the cycle
for a port between two units, which has half the cycle. The register costs
the pipeline one stage, one more stage of forwarding (W2 keeps its row),
and one cycle of the finish pass.

In ``FIRST`` mode an accumulation entry holds the count in bits 127:108, as
in ``acc_entry_t``, and the first point in bits 47:0. The finish pass treats
it as a mean of one point with the sum x + 32,768, so both modes share the
dividers.

The finish pass reads slot v from the store, and the first-index array one
cycle later, so both words arrive together two cycles after the store read.
It forms 2 S + c and 2 c, and divides the three axes by one 16-stage
restoring divider with a shared divisor, one quotient bit a stage. Records and
appends leave through two four-entry FIFOs, and the pass moves only while
both have room, so neither ready reaches the read port. Both memories hold
their data until their next read, so a word waits on the bus while the pass
stops. A read issued in the cycle before the pass stops replaces the bus a
cycle later, so a word still on the bus then moves to a one-word hold
register, which the pass empties before the bus. Every read comes with a
step of the pass, which empties the hold register, so one word is enough. A
slot is appended at least 20 cycles after its read, so every row that an
append completes has been read before. With both readies high the pass
takes V + 23 cycles from ``finish_start`` to ``finish_done`` in the
accumulation testbench (make test-fps-unit, commit ce7679d).

The outputs of the unit come from registers, or from logic of registers
only. A stop clears the stage registers and the FIFOs at the edge, so its
effect reaches the outputs one cycle later. In the first cycle of a stop
the unit can still issue a read or a write, offer a record or an append, and
hold a point with ready low. Each of these belongs to the stopped job and is
complete, and the store and the writer drop what they take under a stop.
Point ready can be high in reset, and a point taken in reset is dropped,
because every stage valid is reset with priority.

Point store and distance lanes
------------------------------

``ty_fps_store`` steers each of its 32 banks to one port a cycle. The wide
port comes first, then an accumulation read, an accumulation write, and last
an append or flush write. The row of an accumulation read is selected from
its bank in the next cycle and registered, and the register holds it until
the row of the next accumulation read replaces it.

Appends enter through a one-entry skid buffer, and append ready is high
while the skid buffer is empty and no flush runs, so it comes from
registers only. An append whose upper-half entry falls in a bank that the
accumulation port uses in that cycle waits in the skid buffer, and ready is
low in the next cycle, so you can drive both ports in the finish pass and
the accumulation port always wins. The write word of each bank is formed
from the position of the append run alone, which keeps the accumulation
port's bank decode off the macros' data pins. A waiting append is placed
later with the same entries at the same position, so the half-row buffer
and the first sample take its entries as they arrive, and the accumulation
port's wait reaches only the bank writes and the run state. The store
captures the point of entry ``capture_index`` in this way, so the lanes can
use it from the next cycle.

Append ready can be high in reset. An append taken in reset is dropped,
because the run position, the half-row state and the skid buffer are reset
with priority. A bank write of such an append does no harm, because each
load or voxel pass rewrites the store before it is read. The same holds for
an append taken in a stop.

``ty_fps_lanes`` reads row r of every bank in one cycle and presents the
lower halves (entries 64r to 64r + 31) to the 32 lanes in the next cycle and
the upper halves in the cycle after, while the bank wrappers still hold the
read data. Each lane has three stages: the differences to the newest sample, the
three 17 x 17 squares, and the sum of the squares together with its order
against the stored distance, taken from one carry chain. The minimum leaves
the third stage through a 2:1 multiplexer, both to the write-back and to the
argmax tree. The lower half waits one cycle in a register and the row is
written back with its upper half, five cycles after its read, which is odd,
so writes and reads never meet. Only banks whose lower entry lies below C
are written.

The argmax tree has one level of 34-bit comparisons a stage (five stages)
and carries each node's distance, lane and point. The lower lane wins a tie
in the tree, and the running best of the iteration takes a later group only
on a strictly larger distance, so the lowest index wins. The best entry
moves to a two-record queue and becomes the newest sample in the same cycle,
and the next iteration's first read is issued in that cycle. An iteration
therefore takes 2 ceil(C / 64) + 9 cycles, which is ceil(C / 32) + 9, or
ceil(C / 32) + 10 when the last row holds no upper-half entry. The lanes
stall only when both queued records are still waiting for the writer.

The lanes act on ``stop`` at the clock edge, as the voxel pass does, and no
output depends on ``stop`` or on the reset in the same cycle. In the first
cycle of a ``stop`` a read, a write-back or a record that was due is still
presented. The read and the write-back carry the same rows and distances as
without the ``stop``, and the store is rewritten before its next read. The
record queue is emptied at the edge whether or not the writer takes the
record. From the second cycle of a ``stop`` the lanes neither access the
store nor offer a record, and no iteration starts.

.. list-table:: Sampling rate in the lanes testbench (make test-fps-unit, commit e0e679e), writer always ready
   :header-rows: 1
   :widths: 20 20 30 30

   * - C
     - T
     - Cycles a sample
     - Target
   * - 1,024
     - 24
     - 39.4
     - 48
   * - 2,080
     - 12
     - 69.0
     - 81
   * - 16,384
     - 4
     - 391.5
     - 528

The testbench counts cycles from ``smp_start`` to ``smp_done``, so record 0,
which needs no iteration, lowers the figure for a small T. At T = 4 and
C = 16,384 it takes 1,566 cycles, three iterations of 521 cycles and three
more.

Control, reader and writer
--------------------------

Every output of these four units that another unit takes comes from flops,
so no path runs from an input of one of them to an output in the same cycle.
The AXI valid and ready outputs and ``o_irq`` are the exception, because the
interface specification holds them low while ``i_rst_n`` is low.

``ty_fps_regs`` decodes the register port behind ``ty_axil_slave`` and
registers ``start`` and ``abort``, so they reach ``ty_fps_ctl`` in the cycle
after the CTRL write. In that cycle the registers count themselves busy, so
BUSY is 1 from the cycle in which the START write takes effect. The outcome
of a job arrives with ``job_end`` in the cycle in which ``busy`` has fallen.
The registers store it at the end of that cycle and pass it straight to a
read in that cycle, and the interrupt flop takes it from the same inputs, so
STATUS, the result registers and ``IRQ_STATUS`` change in the cycle in which
BUSY falls and ``o_irq`` rises one cycle later. The bits that the outcome
sets count as set at the edge before that cycle: a write of 1 in that cycle
clears them, and one in the cycle before leaves them set. The counter events
are registered once, and a counter reads as its flops plus the registered
events, so a read in the first cycle after BUSY falls sees the whole job.

``ty_fps_ctl`` checks the job in the cycle of ``start`` and moves from idle
straight to ``CLEAR`` or ``READ``, so the first phase begins two cycles
after the START write. A job that fails a check ends in that cycle and never
sets ``busy``, so BUSY is 1 for the one cycle of the registers' own flag.
The other phases follow the interface specification. Each unit's done pulse
is held in a flop until the phase moves on, which costs one cycle a phase. A
phase that waits for an idle unit ignores it in the phase's first cycle,
because a unit reports idle in the cycle of its start pulse. The drain holds
``stop`` for at least one cycle, and ends when the reader, the writer, the
accumulation unit and the lanes are all idle and no error arrives in that
cycle. C, T, s_0, the results and ``capture_index`` are registered on every
cycle, T one cycle after the comparison of M with C. Their sources settle by
the end of the voxel pass, and the finish pass lies between that and their
first use. The job check is registered on every cycle too, and is read with
``start``, because the CTRL write follows the last job register write by at
least two cycles.

``abort`` reaches the phases one cycle after the ABORT write, so ``stop`` is
high from the second cycle after the cycle in which the write is taken. Two
cases keep the outcome that the interface specification gives to the write
itself. An ``abort`` that arrives in the cycle in which the job would end as
done takes the job to the drain instead, and one that arrives in the first
cycle of a drain started by an error sets ``ABORTED`` as well. An ``abort``
that arrives in a later drain cycle, or once ``busy`` has fallen, does
nothing.

``ty_fps_rd`` issues a burst only when the landing buffer has a credit for
each of its beats, so R never waits. The 128 credits cover eight bursts of
16 beats, or 64 cycles of memory latency at one beat a cycle. A beat is
registered, stripped to its one or two points and written to the landing
buffer, whose head moves into a ``ty_skid`` slice that hands out the pair,
so the consumer's ready stays off the buffer. A credit returns when the
consumer takes the pair. The pair index and the last flag come from a count
of beats moved into the slice. On a stop or a non-OKAY beat the reader
zeroes the beats left to request, keeps its pair valid for one more cycle
(the consumer takes it with ready high), and then flushes the buffer and the
slice and discards every beat until the outstanding bursts have returned. A
non-OKAY beat also blocks a request in its own cycle. ``o_beat`` is the
registered R handshake, one cycle after the beat.

``ty_fps_wr`` buffers up to 32 records and counts those not yet given to a
burst. It issues a burst of 16 records, fewer at a 4 KiB boundary, or what
waits once a record flagged last has arrived. It takes no record behind a
record flagged last until that record is in a burst, so a burst never spans
the voxel and sample arrays. The array address advances in the cycle after
the issue, from the registered burst length. W beats start only after their
burst's AW has been taken. On a stop or a non-OKAY response the writer drops
the records that no burst holds, sends the W beats of every issued burst and
collects their responses. The record readies come from flops, so a stop
opens them in its second cycle. The producers offer nothing in the cycle of
a stop, and a record that the writer takes in that cycle is dropped. The
readies can be high in reset, and a record taken there is lost with the
buffer, whose count is reset first. ``o_beat`` is the registered W
handshake.

Changes since the design review
-------------------------------

The Tychy-FPS review of the Design review worked failing cases through an
earlier description of the block. The points below depart from that
description, mostly because of the memories at hand.

* A new voxel's slot is read before it is written. A store row holds two
  entries (slots s and s xor 32) and the macros have no write mask, so
  writing a new slot without a read would destroy its row partner. Every
  point therefore takes the read-modify-write path, and a new slot starts
  from zero in the modify stage. The row partner's half is written back as
  it was read or forwarded.
* Loads and the finish pass append entries through a half-row buffer in the
  store, for the same reason. The store keeps the lower-half entries of the
  current 64-entry stripe (32 entries) and writes a bank's row when its
  upper-half entry arrives, then writes the rows that hold only a lower half
  after the last entry. The rate stays two entries a cycle.
* Each choice table of the hash table is split into 16 banks by the low four
  bits of the bucket, so that an insert's write meets the next lookup only
  when both fall in one bank of one table.
* The bucket hash is a fixed XOR matrix (Tychy-FPS interface specification,
  Hash table placement), so that a test model can place keys exactly and
  predict ``VOXEL_FULL``.
* An abort sets ``STATUS.ABORTED`` and no interrupt, and the first sample
  record carries the distance 0xFFFFFFFF.

Hazards and their handling
--------------------------

The design review of these departures (Tychy-FPS design changes in the design
review) found the hazards below, and the units handle them as stated.

* Runs of one voxel (FPS-D1). A point whose store row, its own slot or the
  row partner, is still in the accumulation pipeline takes the row from the
  pipeline and does not read, so a run holds no bank for reads and the pass
  keeps one point a cycle.
* Inserts in flight (FPS-D2). Every lookup is compared with the key and the
  bucket word of each insert that lies between its bucket read and its
  write, including the inserts waiting in the write queues. A key match
  takes that insert's slot, and the bucket fill counts that choose the table
  and the bucket word that is written both include the inserts in flight.
* Insert writes meeting lookups (FPS-D3). With the specified hash, a lookup
  meets the previous insert's bank in about one point in thirteen on a
  scan-ordered raster. Each choice table therefore queues its inserts and
  retires one in a cycle in which its bank is not read, and lookups search
  the queue. The pass stalls only when a queue is full, and ``CNT_VOX_STALL``
  counts those cycles.
* The last append (FPS-D4). The store writes every row that holds only a
  lower-half entry in the cycle after the append flagged last is placed,
  every pending bank at once. The accumulation port is idle by then, so
  that append never waits in the skid buffer and is placed as it is
  taken. Control starts sampling at least one cycle
  after that append, and the lanes read one cycle after their start, so the
  flush is always complete before the first wide read. An assertion in the
  store checks it.
* The clear after an early end (FPS-D6). Whatever ends a voxel pass, the
  clear starts only once no lookup or insert is in flight, and an insert
  caught by ``stop`` is dropped before its write, so no write of the old
  pass lands behind the clear.

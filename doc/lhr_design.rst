Tychy-LHR design
================

Tychy-LHR is built from six units in ``rtl/lhr``, with the FIFOs, skid
buffers, AXI4-Lite slave and RAM wrappers of ``rtl/common``. Types, widths and register
offsets are in ``ty_lhr_pkg``. The file list ``rtl/ty_lhr.f`` builds the
block alone.

=====================  ==============================
Unit                   Top module
=====================  ==============================
Registers              ``ty_lhr_regs``
Ingest                 ``ty_lhr_ingest``
Histogram buffers      ``ty_lhr_hist``
Peak detection         ``ty_lhr_peak`` (one a lane)
Ranging                ``ty_lhr_range``
Output writer          ``ty_lhr_wr``
=====================  ==============================

.. code-block:: text

   events ──► ty_lhr_ingest ──► ty_lhr_hist (4 lanes x 2 buffers)
                  │ metadata        │ words of the process pass
                  ▼                 ▼
   AXI4-Lite ◄──► ty_lhr_regs    ty_lhr_peak x 4 ──► ty_lhr_range ──► ty_lhr_wr ──► AXI4 write
                  │ o_irq

Unit interfaces
---------------

Every stream between units is a valid/ready handshake. The control signals
that ``ty_lhr_regs`` drives are registered, and every output of a unit that
another unit reads comes from registers, with no combinational path from an
input of the unit. Valid outputs between units are low from the first reset
edge on, because they come from reset registers. A ready between units may be
high in reset, and the receiving unit's reset then wins over the transfer, so
nothing taken in reset is kept. The reset gates only the outputs that are
ports of the block (``o_evt_ready``, the AXI ready and valid outputs and
``o_irq``), as the interface specification requires.

.. list-table:: Control from the registers
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Meaning
   * - ``cfg`` (``cfg_t``)
     - Configuration and channel table, static while ``ENABLE`` is set
   * - ``enable``
     - ``CTRL.ENABLE``
   * - ``start``
     - One cycle, in the first cycle that sees ``ENABLE`` set by a write.
       Ingest starts the clear pass, the writer zeroes its indices
   * - ``stop``
     - One cycle, in the first cycle that sees ``ENABLE`` cleared. Ingest,
       peak and ranging discard their work and the writer drops every
       record not yet issued
   * - ``halted``
     - ``STATUS.HALTED``. Ingest discards, peak and ranging stall, the
       writer issues nothing new
   * - ``rd_index``
     - ``RING_RD``

.. list-table:: Ingest to histogram, per lane
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Meaning
   * - ``inc_valid``, ``inc_buf``, ``inc_bin``
     - One increment of bin ``inc_bin`` ({channel in lane, bin}) in buffer
       ``inc_buf``. No ready: the histogram takes one a cycle
   * - ``accum_start``, ``accum_buf``
     - The buffer becomes ACCUM. Its saturation flags are cleared
   * - ``accum_idle[buffer]``
     - No increment of that buffer is in the read-modify-write pipeline
   * - ``sat[buffer][channel]``
     - A bin of that channel saturated since the buffer became ACCUM
   * - ``clear_start``, ``clearing``
     - Clear pass of both buffers of every lane, and its busy flag
   * - ``pass_start``, ``pass_buf``, ``pass_done``
     - Start the process pass of a buffer in all four lanes. ``pass_done``
       pulses when the last zero of every lane has been written
   * - ``pass_abort``
     - Stop a pass, one cycle after ``stop``. The buffer is left with counts

The histogram streams each lane's words to its peak unit in address order
(``word_valid``, ``word_ready``, ``word``), 1,024 words a pass. Word address
{channel, bin[9:2]} holds bins 4 w to 4 w + 3 of the channel, bin j of the
word in bits 10 j + 9 to 10 j.

Ingest offers the column's metadata (``col_meta_t``) with ``meta_valid``.
The handshake completes when every peak lane and the ranging unit are ready,
and ingest starts the pass in the next cycle. Each peak lane takes its four
totals, ranging queues the whole metadata for the column record.

Each peak lane gives ``ret_t`` entries (returns and one end mark a column) to
ranging with ``ret_valid`` and ``ret_ready``. Ranging gives ``rec_t`` records
to the writer with ``rec_valid`` and ``rec_ready``. The writer reports
``wr_stat_t`` to the registers. Every unit gives its counter increments in a
``cnt_evt_t`` field and a ``busy`` flag, and ``STATUS.BUSY`` is their OR with
the clear pass.

Registers, writer and top
-------------------------

Registers
~~~~~~~~~

``ty_lhr_regs`` decodes the register map behind ``ty_axil_slave``, the
AXI4-Lite slave of ``rtl/common`` that Tychy-PTA uses as well. The slave
takes AW and W in either order, holds whichever arrives first, and presents
the write in the cycle in which it has both. ``ty_lhr_regs`` performs it at
the end of that cycle and returns OKAY or SLVERR in the same cycle. ``bvalid``
rises in the next cycle, which is the first cycle to see the new value. AW
and W are not taken while a response is pending. ``arready`` is low while a
write is open, and a read taken beside an AW or W is held until that write's
B has been taken, so the write goes first and ``arready`` comes from
registers alone. The read multiplexer decodes the address in the cycle in
which the read is made, and the slave registers its data and
response. Every ready and valid output of the slave is low in reset. Address
bits 1:0 are not decoded, so an unaligned address reaches the word that
contains it.

A write answers SLVERR and changes nothing when its word is outside the map,
when it targets configuration or the channel table while ``ENABLE`` is set,
when it leaves an illegal ``NUM_RETURNS`` or ``RING_SIZE``, or when it sets
``ENABLE`` while ``BUSY`` reads 1. Legality is judged on the value after the
byte strobes, so a write with the strobe of byte 0 clear keeps the old legal
value and answers OKAY.

.. list-table:: Control signals, cycles counted from the write's handshake cycle (cycle 0)
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Timing
   * - ``enable``
     - Changes at the end of cycle 0
   * - ``start``, ``stop``
     - High in cycle 1 only, for a write that sets or clears ``ENABLE``
   * - ``halted``
     - Set three cycles after the B handshake of the first response other
       than OKAY (the writer registers the response, then pulses ``error``).
       Cleared at the end of cycle 0 of a write that sets ``ENABLE``
   * - ``rd_index``
     - ``RING_RD``, changed at the end of cycle 0 and zeroed by a write that
       sets ``ENABLE``

``STATUS.BUSY`` is the OR of the busy flags of ingest, the four peak lanes,
ranging and the writer, the clear pass and the ``start`` pulse. The pulse is
included so that the cycle between the write and the first cycle of the clear
pass never reads idle.

The nine counters add the ``cnt_evt_t`` increments of every cycle (up to four
events of a kind, up to 16 saturated channels). ``CNT_CLEAR`` zeroes them at
the end of cycle 0, and the increment of that cycle is lost, as the
specification requires. ``IRQ_STATUS.COL_DONE`` is set by the writer's
``col_done`` pulse, ``COL_DROP`` by the dropped-column increment and
``ERROR`` by the writer's first ``error`` pulse. ``o_irq`` is registered from
the next values of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it changes at the
same edge as they do.

Writer
~~~~~~

``ty_lhr_wr`` buffers records in a ``ty_fifo`` of 16 records (two bursts,
2,048 bits of flops). A 16-bit vector beside it, indexed by slot, marks the
column records that are not yet in a burst. Two counts divide the buffer into
records waiting for a burst and records in an issued burst whose beats have
not all been presented.

A burst is issued when the AW register is empty, fewer than four bursts await
their response, the writer is neither halted nor frozen, no ``start`` or
``stop`` is present, and eight records wait or a column flag is set. It takes
N records, the smallest of eight, the waiting records, the room and the slots
before the next 4 KiB boundary. The room is registered from the issued index
and a registered copy of ``rd_index``. A burst waits until ``rd_index`` has
been stable for two cycles, so its size uses ``RING_RD`` as it stands. A
burst held in the AW register keeps the next one out for at least a cycle, so
the registered room always includes the last burst. The address is
``RING_BASE`` plus 16 times the issued index modulo 2^n. A burst never wraps
the ring, because the ring is a whole number of 4 KiB pages.

At the AW handshake the burst's record count enters two four-entry queues,
one that paces the W beats and one that matches the responses. The beats pass
through a ``ty_skid`` so that the W outputs come from flops. Each record gives
its low word and then its high word, and leaves the buffer with the high
word.

``bready`` is high out of reset. Each response is registered and handled in
the next cycle. An OKAY response adds the burst's records to ``RING_WR`` and
pulses ``col_done`` when the burst holds a column record. The first other
response freezes the writer and pulses ``error`` with the response, and the
registers copy ``RING_WR`` into ``ERR_INDEX`` in that cycle. Responses are
counted but publish nothing while frozen. ``RING_WR`` moves two cycles after
the B handshake, and ``COL_DONE`` is set one cycle later. ``start`` zeroes
both indices and leaves the freeze.

``stop`` clears the waiting count and the column flags and holds
``rec_ready`` low. Once the beats of every issued burst have been presented,
the buffer is flushed. Issued bursts complete and their responses are handled
as usual. ``rec_ready`` comes from registers alone and may be high in reset,
where the reset of the buffer and its counts wins over the push.

The writer is busy while it holds a record, an AW, an outstanding burst, a
flush, a registered response or a status pulse. ``RING_WAIT`` counts the
cycles in which a record waits and the ring is full, judged with the
registered read index, so a count ends one cycle after ``RING_RD`` moves.

Top
~~~

``ty_lhr_top`` connects the units by name with the ports of the
specification. The column metadata reach the four peak lanes and ranging
together. Each of them sees ``meta_valid`` only when all of them are ready,
and ingest sees the AND of their readies. Each unit drives only its own
fields of ``cnt_evt_t`` and leaves the rest zero, so the top ORs them, and an
assertion checks that no two units drive one bit in the same cycle. The
AXI4-Lite protection inputs and ``i_m_axi_bid`` are not used.

The synthesis figures of the whole block and the layout figures of each
unit are given in the Results section of Synthesis and layout.

The testbench in ``dv/lhr/unit/wr`` runs the registers and the writer
together against a memory with random ready and response delays, on six
seeds (``make test-lhr-unit``). It checks the reset values, unmapped and
illegal writes, byte strobes, the records in every published slot, burst
sizes, addresses and the 4 KiB rule, the W order and the four-burst limit,
``COL_DONE``, ``RING_WAIT`` and ``CNT_CLEAR``, a stop with bursts in flight,
and a bus error with ``ERR_INDEX`` against the records of the OKAY bursts
before it. Resets in mid-traffic are left to the top-level tests.

Ingest and histogram
--------------------

Ingest
~~~~~~

``ty_lhr_ingest`` registers each beat together with the state that judges it
(``ENABLE``, ``HALTED``, the start pulse and the clear pass), so every beat
is judged by the state of the cycle in which it was on the port. One cycle
later the beat meets the column state, which holds every earlier beat, and
the unit classifies the four slots, counts the channel totals and shot count
of the open column, and opens, closes or drops columns. Taken events leave
through a second register as increments, one a lane.

.. list-table:: Ingest timing, in cycles after the beat is on the port
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 0
     - Beat and its judging state registered. ``o_evt_ready`` is
       ``i_rst_n``, so the port takes a beat in every cycle out of reset.
       This combinational path from the reset to a port of the block is
       the one the interface specification requires, and it is kept
   * - 1
     - Gate and bin of each slot, taken, gated or lost, channel totals,
       column open, close or drop, buffer state
   * - 2
     - Increments, ``accum_start`` and counter increments (``cnt_evt_t``)
       at the outputs

The start and stop pulses act on the cycle in which they arrive and win over
the beat that is then in cycle 1. A beat on the port in the cycle of a start
or stop is lost, because it sees the clear pass or ``ENABLE`` cleared.
``o_clearing`` is set from the cycle after the start to the cycle after the
histogram's clear pass ends, and ``o_busy`` is ``o_clearing`` or any buffer
FULL or PROC. The registers add their own start pulse to ``STATUS.CLEARING``
and ``STATUS.BUSY``, so both read 1 from the start cycle on as before.
The reset sets ``o_clearing``, because a clear pass follows every reset, so
both bits also read 1 from the first cycle after reset.
``GATE_START``, ``BIN_SHIFT`` and the channel enable mask are copied into
registers every cycle. The copies are exact, because the configuration is
static while ``ENABLE`` is set and a beat is lost until the start.

The buffers take turns. A column accumulates in the buffer after the one
that accumulated last, and the column is dropped when that buffer is not
FREE. The other buffer cannot be FREE then, because it holds an earlier
column, whose pass runs first. Each buffer keeps the metadata of its column:
the number, the azimuth, the shot count, the drop count taken when the column
opened, and the 16 in-gate totals. The saturation flags are copied from
the histogram every cycle, and the copy of a drained buffer is final when the
offer is set.

.. list-table:: Buffer states
   :header-rows: 1
   :widths: 20 80

   * - Change
     - When
   * - FREE to ACCUM
     - A column opens and this buffer is next in turn. ``accum_start``
       clears its saturation flags
   * - ACCUM to FULL
     - The column's COLUMN beat, which adds one to ``COLUMNS`` and marks
       the buffer for ``SAT_CHANNELS``
   * - FULL to PROC
     - The cycle after the metadata handshake of the oldest FULL buffer, in
       which ``pass_start`` is high. The offer is registered. It is set in
       the cycle after the histogram reports the buffer drained
       (``accum_idle``) and the previous pass has ended (it may end in that
       same cycle), and it is withdrawn in the cycle after a halt or stop
       rises. A handshake in the cycle in which a halt rises starts its pass
       as usual, and one in the stop cycle starts none
   * - PROC to FREE
     - ``pass_done``. A beat in the ``pass_done`` cycle sees the buffer
       FREE
   * - Any to FREE
     - ``start``, or the cycle after ``stop``, in which ``pass_abort``
       aborts the histogram's pass. In the stop cycle every buffer but the
       one in its pass, or the one whose pass starts in that cycle, becomes
       FREE, so PROC always matches the pass of the histogram

``SAT_CHANNELS`` counts a closed column's saturated channels once its
buffer has drained, so the flags of its last increments are included, and a
stop after the close does not lose the count.

Histogram lanes
~~~~~~~~~~~~~~~

``ty_lhr_hist`` holds four ``ty_lhr_hist_lane`` instances and the clear pass
counter. Each lane has one ``ty_ram_2p`` a buffer, 1,024 words of 40 bits
(four 10-bit bins of one channel, word address {channel, bin[9:2]}). In
simulation and synthesis the wrapper builds each RAM from sixteen
``fakeregfile_64x64`` macros in rows of 64 words, with 24 bits of every word
unused, so the unit has 128 macros. The wrapper does not use
``fakeregfile_128x64``, because the router could not reach that macro's pins
beside its supply straps (Synthesis and layout, Layout). The RAM reads with one cycle of latency, and the wrapper holds the
word of the last read until the next read (Tychy-PTA design, section
Memories). Each buffer's read and write ports are switched between the
increment pipeline, the process pass and the clear pass.

.. list-table:: Increment pipeline of a lane
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A
     - Increment registered from ingest, RAM read of its word
   * - B
     - Read data at the RAM output. The word and buffer are compared with
       the increments in C and in W1
   * - C
     - Read data registered. The newest matching word is selected, the bin
       is incremented or found at 1,023 (which sets the channel's
       saturation flag), and the word is written back
   * - W1, W2
     - The words written one and two cycles earlier, with their address and
       buffer

A younger increment on the same word and buffer misses in the RAM the
writes of the one or two increments ahead of it, so C takes the word from W1
when the increment one cycle ahead matched, else from W2 when the one two
cycles ahead matched, else from the RAM. Increments three or more cycles
apart meet in the RAM. When A reads the word that C writes in the same cycle,
the read is not issued, because the macros leave that read undefined and the
wrapper asserts against it. The increment then takes the word from W2. The
compare includes the buffer, so the last increments of one column never
reach the first of the next. A lane takes one increment every cycle and
never stalls.

``accum_idle[b]`` is a register that is set when neither A, B nor C holds an
increment of buffer b, so every write and saturation flag of the buffer has
landed by the cycle in which it reads 1.

Process and clear passes
~~~~~~~~~~~~~~~~~~~~~~~~

The process pass reads the words of its buffer in address order, writes zero
to each word in the cycle after its read, and passes the read data through a
register into a four-word FIFO in front of ``word_valid`` and
``word_ready``. A read is issued only while the FIFO has room for it and for
every read still in flight, so backpressure stops the reads and never loses
a word. A lane is done when its last zero has been written, and
``pass_done`` is one cycle long when all four lanes are done. The last few
words may still sit in the FIFOs at that point. ``pass_abort`` flushes the
FIFOs and stops the pass at the end of its cycle. ``word_valid`` comes from
the FIFO alone, so a word may still be offered in the abort cycle. The peak
lanes saw the stop one cycle earlier, hold no pass and take nothing then.

The clear pass writes zero to one word of all eight buffers a cycle and
takes 1,024 cycles. Ingest starts it in the cycle after reset and after each
start, and no increment or process pass runs meanwhile. A stop followed
quickly by a start can leave increments of the discarded column in the
pipeline, so ``clear_start`` empties the pipeline to keep them from landing
behind the clear.

Hand-over
~~~~~~~~~

A buffer changes hands only when the pipelines that use it have drained:

* A FULL buffer's pass starts only when ``accum_idle`` shows no increment
  of it in flight, so the pass reads every count of the column.
* A buffer becomes FREE only at ``pass_done``, after its last zero has been
  written, so the first increment of the next column reads a clean word.

The last event of a column reaches the histogram two cycles after its beat
and drains four cycles later. With the peak lanes taking one word every four
cycles, the unit testbench measures at most 4,091 cycles from a COLUMN beat
to the buffer being FREE, against the limit of 4,160 (``make
test-lhr-unit``).

Testbenches
~~~~~~~~~~~

Two testbenches in ``dv/lhr/unit/hist`` run in ``make test-lhr-unit``, each
on two seeds and from a random start state. ``tb_ty_lhr_hist`` drives the
histogram alone against its own reference counts: the same bin and the same
word at distances of 0 to 6 cycles on every lane and both buffers, random
increments on a few words, saturation with exactly 1,023 events and with
more, hand-over with the first and last increments of each column on the
first words of each lane, random and heavy backpressure on the words, columns
of 4,160 cycles with the peak lanes taking one word every four cycles, a pass
abort, a clear pass with increments in flight and a reset mid-pass.

``tb_ty_lhr_ingest`` drives the event port of ingest and the histogram
together against a reference of the column flow, and checks every column's
metadata and words, the counter increments, and that columns of 4,160 cycles
or more never drop. It covers disabled
channels, both gate edges, reserved beats, runs of short columns that drop,
halt, stop mid-column and mid-pass, and reset mid-column with a beat in the
first cycle after it. Neither testbench reaches the saturation of a 20-bit
total, of a shot or drop count, or the wrap of the column number.
``tb_ty_lhr_hist`` starts a pass as soon as a buffer has drained, so it adds
ingest's two cycles from the drain report to the pass start to every column
it measures. It does not score a word offered in the cycle of an abort.

Timing
~~~~~~

Both units were synthesized alone at the slow corner with ``make synth
UNIT=ty_lhr_hist`` and ``make synth UNIT=ty_lhr_ingest``, with the port
budgets of 1,302 ps (Synthesis and layout, Constraints). The figures below
were recorded at commit 85c66cd. Neither unit has a combinational path from
a data input to an output. Ingest's ``o_evt_ready`` is ``i_rst_n`` itself, as
the interface specification requires, so the layout times it as a path from
an input straight to an output (README, Known issues).

.. list-table:: Slow corner, 2,604 ps period
   :header-rows: 1
   :widths: 20 14 16 50

   * - Unit
     - Worst slack
     - Layout estimate
     - Worst path
   * - ``ty_lhr_hist``
     - 435.2 ps
     - 506.9 ps
     - The forward select (``c_fwd2_r``) to the RAM write data
   * - ``ty_lhr_ingest``
     - 335.5 ps
     - 251.5 ps
     - ``accum_idle`` through the saturation count to the counter
       increments

Peak detection
--------------

``ty_lhr_peak`` finds the returns of one lane, and the top has one instance
for each of the four lanes. It takes the lane's words of the process pass,
filters each channel one bin a cycle, keeps the strongest peaks and hands
them to ranging through a 4-entry ``ty_fifo``. The unit is split into four
modules with their types in ``ty_lhr_peak_pkg``.

.. list-table:: Modules of the peak unit
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Work
   * - ``ty_lhr_peak``
     - Configuration copies, pass control, word buffer
   * - ``ty_lhr_peak_thr``
     - Threshold sequencer with the square root
   * - ``ty_lhr_peak_filter``
     - Delay line, products, sums and the candidate window
   * - ``ty_lhr_peak_keep``
     - Peak test, strongest-four list, out buffer, return FIFO

.. list-table:: Ports of ``ty_lhr_peak``
   :header-rows: 1
   :widths: 35 65

   * - Port
     - Meaning
   * - ``i_weight``, ``i_thr_k``, ``i_thr_floor``, ``i_num_returns``
     - Configuration fields, copied into the lane's own flops every cycle
   * - ``i_stop``
     - Discards the pass, the thresholds, the kept returns and the FIFO. The
       lane is idle in the next cycle
   * - ``i_halted``
     - Stalls the lane from the cycle after it rises
   * - ``i_meta_valid``, ``o_meta_ready``, ``i_total``
     - The four totals of the lane's channels. ``o_meta_ready`` depends only
       on the lane's registers, so the top can AND every unit's ready into
       ``i_meta_valid``. It may be high in reset, where the reset of the
       pass state wins over the handshake
   * - ``i_word_valid``, ``o_word_ready``, ``i_word``
     - The 1,024 words of the pass in address order
   * - ``o_ret_valid``, ``i_ret_ready``, ``o_ret``
     - Returns, then one end mark a pass
   * - ``o_busy``
     - A pass is held, or returns wait in the out buffer or the FIFO

Pass control
~~~~~~~~~~~~

An idle lane holds ``o_meta_ready`` high unless it is halted. The
handshake takes the ambient a = total >> 4 of all four channels and starts
the threshold sequencer. The lane holds one word and feeds its four bins to
the filter in four cycles, and it takes the next word in the cycle in which
the last bin of the held one enters. A word stream of one word every four
cycles therefore keeps the filter busy in every cycle. A word is taken only
once the threshold of its channel is ready, which stalls the first word of a
pass for 17 cycles after the handshake. After the last bin of the pass the
lane pushes four bubbles into the filter to bring out f[1024] of channel 3.
The pass ends when that channel's last bin reaches the list stage, and
``o_meta_ready`` rises in the next cycle, 15 cycles after the last word was
taken.

Thresholds
~~~~~~~~~~

``ty_lhr_peak_thr`` works through the four channels in turn, 16 cycles each,
and keeps the four thresholds in flops until the next handshake. Channel 0's
is ready 17 cycles after the handshake and channel 3's after 65, long before
channel 1's first bin. Holding all four costs three more 23-bit registers
than computing each channel's threshold while the previous one streams, and
it needs no second set of totals, because every total arrives at the
handshake anyway.

.. list-table:: Steps of one channel's threshold
   :header-rows: 1
   :widths: 20 10 70

   * - State
     - Cycles
     - Work
   * - ``ST_SELECT``
     - 1
     - The channel's a selected into a register
   * - ``ST_SCALE``
     - 1
     - a x S[5:0] and a x S[10:6], two short multiplies
   * - ``ST_FILTER``
     - 1
     - A = a x S[10:6] + ((a x S[5:0]) >> 6)
   * - ``ST_ROOT``
     - 11
     - One bit of r a step, restoring, from the top two bits of the 22-bit
       radicand
   * - ``ST_NOISE``
     - 1
     - THR_K x r
   * - ``ST_SUM``
     - 1
     - thr = A + ((THR_K x r) >> 4) + THR_FLOOR

The split gives exactly (a x S) >> 6, because the high half, a x S[10:6] x
64, is a whole multiple of 64 and passes the shift unchanged.

Filter and candidates
~~~~~~~~~~~~~~~~~~~~~

The filter holds a 7-entry delay line of counts, each with a tag of valid,
channel and bin. The line shifts only when a bin or a bubble enters, so a gap
in the word stream leaves no hole in it. Entry 3 is the centre. Its f sums
the taps whose bin, centre bin + i - 3, lies in 0 to 1,023, so the taps that
hold the neighbouring channel or a bubble are masked by position alone.

A channel edge needs two more values, f[-1] of the channel that starts and
f[1024] of the one that ends. Each uses one side of the window only. f[-1]
is the sum of taps 4 to 6 when entry 4 holds bin 0, and f[1024] the sum of
taps 0 to 2 when entry 2 holds bin 1,023. The filter computes this edge sum
beside the centre sum. The two cases never meet in one window, because bins
of one pass are contiguous and a pass ends with four bubbles.

Every window in which entry 2 holds bin b gives the candidate of b: f[b] is
the previous window's centre, f[b+1] this window's centre (the edge sum when
b is 1,023), and f[b-1] the centre two windows back (the edge sum two windows
back when b is 0). The tail of one channel and the start of the next
therefore overlap, and a channel edge costs no cycle.

Strongest returns
~~~~~~~~~~~~~~~~~

The list stage keeps the four strongest peaks of the channel, sorted by f.
A new peak goes behind every entry of equal or greater f, which gives the
bin order among equal values because bins arrive in ascending order. The list
always holds four, and ``NUM_RETURNS`` decides how many of them leave. At bin
1,023 the list, with that bin's peak already inserted, moves to the out
buffer and is cleared in the same cycle, so bin 0 of the next channel follows
without a gap.

The out buffer sends one return a cycle into the FIFO. It picks the entry
whose count of smaller bins equals the number already sent, so returns leave
in ascending bin order, and each carries its position in the list as its
rank. After channel 3 it sends the end mark, a ``ret_t`` with ``end_mark``
set and every other field zero. When a channel's last bin reaches the list
stage while the out buffer still holds the previous channel's returns, the
whole lane stalls, ``o_word_ready`` included, until the buffer is empty. A
full FIFO therefore stalls the pass and never drops a return.

Pipeline
~~~~~~~~

All stages from the line to the list advance on one enable, which is low
while the lane is halted and while a channel's last bin waits for the out
buffer. A bin entering the line reaches the list stage six cycles later.

.. list-table:: Stages of a lane
   :header-rows: 1
   :widths: 15 30 55

   * - Stage
     - Registers
     - Work
   * - Line
     - ``count_r``, ``tag_r``
     - Shift in a bin or a bubble
   * - Products
     - ``product_r``, ``mask_r``
     - Seven 8 x 10 multiplies, the tap masks and the edge selects
   * - Half sums
     - ``low_sum_r``, ``high_sum_r``, ``edge_sum_r``
     - Four and three masked products, and the edge sum of three
   * - Filter
     - ``centre_r``, ``edge_r``
     - The 21-bit sum of the two halves
   * - Window
     - ``cand_r``
     - f[b-1], f[b] and f[b+1] of the candidate
   * - Test
     - ``test_peak_r``, ``test_cand_r``
     - Compares with both neighbours and with the channel's threshold
   * - List
     - ``keep_r``
     - Insert, and hand over at bin 1,023
   * - Out
     - ``out_r``
     - Send in bin order, then the end mark

Stop and halt
~~~~~~~~~~~~~

``i_stop`` clears every valid bit, the pass, the thresholds, the list, the
out buffer and the FIFO in one cycle. The delay line keeps its counts, which
the position masks hide from the next pass. The histogram aborts its pass one
cycle after the stop and may offer a word in that cycle, which the lane does
not take because it holds no pass. ``i_halted`` is registered
before it reaches the enable, so the lane takes no word and pushes no return
from the cycle after it rises. The FIFO keeps offering its head, and ranging
stalls on its own.

Pass time
~~~~~~~~~

The lane is given 4,160 cycles from the histogram's first word to the last
word taken, the process pass limit of the Tychy-LHR interface specification
(Column flow). With words offered in every cycle and a FIFO with room, the
lane needs the times below.

.. list-table:: Pass time of one lane
   :header-rows: 1
   :widths: 70 30

   * - Interval
     - Cycles
   * - Handshake to the first word taken
     - 17
   * - First word taken to the last word taken
     - 4,092
   * - First word offered to the last word taken
     - 4,109
   * - Last word taken to ``o_meta_ready`` high
     - 15

The unit testbench measures 4,109 cycles on every pass it runs at full rate,
with the first word offered in the cycle after the handshake, and fails a
pass over 4,160 (``make test-lhr-unit``).

Testbench
~~~~~~~~~

``tb_ty_lhr_peak`` in ``dv/lhr/unit/peak`` drives one lane against its own
reference, written from the arithmetic of the specification: the filter
over b = -1 to 1,024, the threshold with a square root taken in floating
point and corrected to the integer root, the peak rule, the order by f and
bin, and the end mark. Every return and end mark is compared field by field.
The directed passes cover peaks at bins 0 and 1,023 (through the matched
filter and through a one-tap filter), more peaks than ``NUM_RETURNS`` for R
of 1 to 4 with equal peaks, plateaus, an empty channel, a threshold above
every peak, saturated counts with the largest weights, the largest
threshold, and spikes one below, at and one above each channel's threshold.
Random passes mix Poisson ambient with Gaussian pulses (some at the edges),
uniform counts and random weights, with random gaps in the words and random
backpressure on the returns, and some of them halt the lane at random. The
testbench also blocks the returns for 5,000 cycles, halts the lane in
mid-pass, stops it at six points of a pass (while the first threshold is
computed, in mid-pass, on the last words, and after them with the returns
blocked) and resets it in mid-pass with the totals offered in the first
cycle after reset. It checks the pass time above, that no word or totals are
taken while halted, and that the lane is quiet in reset and after a stop.

``python3 dv/lhr/unit/peak/run_peak.py`` runs it on four seeds from a random
start state. The same testbench also builds and passes in Verilator
(``verilator --binary --timing``), and ``make coverage`` measures its line
and branch coverage with the rest of the block (Coverage, Results).

The configuration copies reach the threshold sequencer two cycles after the
configuration ports change. Configuration is static while ``ENABLE`` is set,
and the testbench waits four cycles after each change.

Timing
~~~~~~

``make synth UNIT=ty_lhr_peak SYNTH_F=rtl/lhr/ty_lhr_peak.f`` synthesizes
one lane alone at the slow corner. The figures below were recorded at commit
502c187, with an input and output delay of 900 ps on every port. The port
budgets are now 1,302 ps (Synthesis and layout, Constraints).

.. list-table:: Slow corner, 2,604 ps period
   :header-rows: 1
   :widths: 25 25 50

   * - Worst slack
     - Size
     - Worst path
   * - 545.3 ps
     - 9,370 cells, 2,194 registers, 1,417.8 um2
     - The edge sum of three 18-bit products behind its select

The synthesis report's estimate of the layout (wires, clock tree and port
buffers) left 432.3 ps, on the path from the peak test stage to
``o_word_ready``. The ambient multiply is split in two because as
one 16 x 11 multiply it left 169 ps.

Ranging
-------

``ty_lhr_range`` turns the returns of the four peak lanes into point
records and closes every column with its column record. It is one pipeline
that takes one return a cycle and gives one record a cycle. The unit is
split into the modules below, and ``ty_lhr_range_pkg`` holds its widths,
its side-band types and the field positions of the records.

.. list-table:: Modules of the ranging unit
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Work
   * - ``ty_lhr_range``
     - Metadata queue, lane arbitration, p and q, the divider's operands,
       the three segment buffers, the azimuth code, packing of both records,
       output buffer
   * - ``ty_lhr_range_div``
     - Pipelined restoring divider that gives u
   * - ``ty_lhr_range_tof``
     - Time of flight, scaled range, channel offset and clamp
   * - ``ty_lhr_range_coord``
     - hz, x, y and z, their shift and saturation
   * - ``ty_lhr_range_sine``
     - Sine of an azimuth code from the quarter-wave table, used twice
   * - ``ty_lhr_sine_pkg``
     - The table, generated by ``rtl/lhr/gen_sine_table.py``

.. list-table:: Ports of ``ty_lhr_range``
   :header-rows: 1
   :widths: 35 65

   * - Port
     - Meaning
   * - ``i_cfg``
     - Configuration. Only ``GATE_START``, ``BIN_SHIFT``, ``RANGE_SCALE``,
       ``OUT_SHIFT`` and the channel table are read
   * - ``i_stop``, ``i_halted``
     - Discard all work in this cycle, and hold the pipeline from the
       cycle after the halt rises
   * - ``i_meta_valid``, ``o_meta_ready``, ``i_meta``
     - Column metadata at the start of its process pass
   * - ``i_ret_valid[4]``, ``o_ret_ready[4]``, ``i_ret[4]``
     - Returns and end marks of the four peak lanes
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - Records to the writer
   * - ``o_cnt``, ``o_busy``
     - ``point`` pulses in the cycle after the writer takes a point record.
       Busy flag

Columns and lanes
~~~~~~~~~~~~~~~~~

The metadata of each column is pushed into a four-entry ``ty_fifo`` at the
metadata handshake, and ``o_meta_ready`` is the FIFO's ready. It may be high
in reset, where the FIFO's reset wins over the push. The head of the FIFO is the column being ranged. The azimuth code at
stage 16 and the packing of both records read that column's azimuth, channel
totals and saturation mask at the head, so the pipeline never holds returns
of two columns at once.

The unit chooses from lane heads that it has seen in the previous cycle. A
register notes each lane that offered a head and was not served, and
another notes whether that head is an end mark. The valid/ready rule holds
such a head in place, so the choice and ``o_ret_ready`` come from registers
alone and no input reaches a ready. In every cycle in which the front
segment moves and the registered halt is low, the unit takes one noted
return in round-robin order, starting at the lane after the one served last.
A lane whose head is an end mark is passed over, so a noted return waits at
most three takes. When all four lanes have noted end marks, the four marks
are taken together and a column token enters the pipeline behind the
column's last return. A lane served in one cycle is noted again one cycle
later, so the unit takes one return a cycle while two lanes or more have
returns waiting, and one every two cycles from a lane served alone. A column
holds at most 64 returns, which is small against the process pass. The records of a lane
leave in the order the lane gave them, which keeps each channel's returns in
ascending bin.

The column token builds the column record from the FIFO head and the number
of returns taken for the column, and pops the head as it leaves the last
stage. No return is taken while the FIFO is empty, nor between the end marks
and that pop. With the writer always ready, the unit testbench measures the
column record 24 cycles after the end marks, and the next column's first
return is taken 24 cycles after them. This gap comes once a column and is
small against the process pass of 4,096 cycles, during which the next
column's returns are found.

Pipeline
~~~~~~~~

Three skid buffers (``ty_skid``, two entries each) cut the pipeline into
four segments, and the output buffer, a fourth ``ty_skid``, closes it. All
registers of a segment share one enable. While the segment moves, the buffer
behind it takes the segment's last stage.

.. list-table:: Segments and their enables
   :header-rows: 1
   :widths: 20 20 60

   * - Segment
     - Stages
     - Moves while
   * - Front
     - Take, 0, 1
     - The divider buffer (stage 2) has room
   * - Divider
     - 3 to 9
     - The time-of-flight buffer (stage 10) has room
   * - Time of flight
     - 11 to 15
     - The coordinate buffer (stage 16) has room
   * - Coordinates
     - 17 to 22
     - The output buffer has room and the registered halt is low

A buffer has room while its skid entry is empty. Each enable therefore comes
from one register and reaches only its own segment, at most about 1,000
registers in the coordinate segment. With one enable for the whole pipeline,
the tree from the output buffer's full flag reached about 2,100 registers,
and the layout estimate of synthesis left only 3.3 ps on it. Copies of one
registered enable, one per stage group, would not have helped, because
synthesis joins registers that are equal from reset on, and the copies would
have become one register with the whole fan-out again.

Two entries are the least that keep one return a cycle behind a registered
ready. When the segment after a buffer stops, the buffer's ready falls one
cycle later, and the skid entry keeps the return that moved in that cycle. A
deeper buffer would only let the segments before a stall run on for longer,
which gains nothing at one return a cycle. The buffers at stages 10 and 16
are stages of their own and add two cycles of latency, while the one at
stage 2 takes the place of the dividend and divisor registers. A writer
stall holds the returns in place, segment by segment, and no record is lost
or repeated.

``i_halted`` reaches the enables and the readies only through a register. No
return is taken while the register is high, so none from the cycle after the
halt rises. The output buffer takes no record from the next cycle on, so
at most its two entries leave during a halt. The segments before it keep
moving until their buffers are full, and then hold.

The record is packed from the last stage and the metadata head and written
into the output buffer, whose output register drives ``o_rec``.

.. list-table:: Pipeline, stages counted from the take
   :header-rows: 1
   :widths: 12 22 66

   * - Stage
     - Module
     - Work
   * - 0
     - ``ty_lhr_range``
     - The chosen return, its lane, and whether it is the column token
   * - 1
     - ``ty_lhr_range``
     - p = f[b] - f[b-1] and q = f[b] - f[b+1], both zero for the token
   * - 2
     - ``ty_lhr_range``
     - Divider buffer: dividend 129 p + q (29 bits) and divisor 2 p + 2 q
       (23 bits)
   * - 3 to 9
     - ``ty_lhr_range_div``
     - Quotient bits 6 down to 0, which give u
   * - 10
     - ``ty_lhr_range``
     - Time-of-flight buffer: u and the return's fields
   * - 11
     - ``ty_lhr_range_tof``
     - t = (``GATE_START`` << 6) + ((64 b + u) << ``BIN_SHIFT``), 21 bits
   * - 12
     - ``ty_lhr_range_tof``
     - Four partial products of t and ``RANGE_SCALE``
   * - 13
     - ``ty_lhr_range_tof``
     - The products of each half of t joined
   * - 14
     - ``ty_lhr_range_tof``
     - Both halves joined, bits 44 to 22 kept, the channel's
       ``RANGE_OFFSET`` selected
   * - 15
     - ``ty_lhr_range_tof``
     - Offset subtracted, clamp to 0 to 262,143, range-clipped flag
   * - 16
     - ``ty_lhr_range``
     - Coordinate buffer: range, flags and the azimuth code (column azimuth
       + the channel's ``AZ_OFFSET``)
   * - 17
     - ``ty_lhr_range_coord``
     - The channel's ``COS_EL`` and ``SIN_EL`` selected, azimuth code copied
   * - 18
     - ``ty_lhr_range_coord``
     - Partial products of the range with ``COS_EL`` and ``SIN_EL``, table
       index of the azimuth code and of the code plus 1,024
   * - 19
     - ``ty_lhr_range_coord``
     - hz = (range x ``COS_EL``) >> 15 and the z product joined, cos and
       sin of the azimuth read from the table with their sign
   * - 20
     - ``ty_lhr_range_coord``
     - Partial products of hz with cos and sin, z shifted and saturated
   * - 21
     - ``ty_lhr_range_coord``
     - x and y products joined
   * - 22
     - ``ty_lhr_range_coord``
     - x and y shifted and saturated, coordinate-clipped flag
   * - Out
     - ``ty_lhr_range``
     - Ambient and intensity from the head's channel total, saturated
       flag, packing, output buffer

``i_stop`` clears the FIFO, every stage's valid bit, the four buffers, the
column token's flag and the point count in its own cycle, and ``o_busy``
reads 0 in the next cycle. ``o_busy`` is set while the FIFO holds metadata,
any stage or buffer holds a return or the token, or the output buffer holds a
record.

Divider
~~~~~~~

u = floor((129 p + q) / (2 p + 2 q)) comes from a restoring divider of seven
stages, one quotient bit each, most significant first. A stage subtracts the
divisor shifted left by its bit position from the remainder (a 30-bit
subtraction) and keeps the difference when it is not negative. Because p is
at least 1, the dividend is at most 64.5 times the divisor and u is 0 to 64,
which seven bits hold. The column token has a divisor of 0, which gives 127
and is never used. The divider carries the return's other fields beside the
remainder, so it takes one return every cycle.

Multipliers
~~~~~~~~~~~

No stage holds a product wider than 11 x 12 or 10 x 16 bits. Each product is
split into partial products in one stage and joined by adds in the next.

.. list-table:: Products and their split
   :header-rows: 1
   :widths: 28 30 30 12

   * - Product
     - Operands
     - Split
     - Stages
   * - t x ``RANGE_SCALE``
     - 21 bits x 24 bits, unsigned
     - t into 11 and 10 bits, the scale into two 12-bit halves, four
       products joined over two stages
     - 12 to 14
   * - range x ``COS_EL``, range x ``SIN_EL``
     - 18 bits unsigned x 16 bits signed
     - The range into two 9-bit halves
     - 18, 19
   * - hz x cos, hz x sin
     - 19 bits signed x 16 bits signed
     - The low 9 bits of hz unsigned, the high 10 bits signed
     - 20, 21

``GATE_START``, ``BIN_SHIFT``, ``RANGE_SCALE`` and ``OUT_SHIFT`` are copied
into registers in every cycle, and the channel's ``RANGE_OFFSET``,
``COS_EL`` and ``SIN_EL`` are selected into registers one stage before their
use. ``AZ_OFFSET`` is the exception. The channel's entry is selected straight
from the configuration register and added to the column azimuth at the input
of the coordinate buffer. That keeps the select and the add off the
coordinate segment's enable, which has the largest fan-out. The copies are
exact because the configuration is static while ``ENABLE`` is set.

Sine table
~~~~~~~~~~

``ty_lhr_sine_pkg`` holds ``SINE_TABLE``, the 1,025 entries SIN[0] to
SIN[1024] of 15 bits. ``python3 rtl/lhr/gen_sine_table.py`` writes it from
the definition in double precision, and stops if any entry but SIN[0] and
SIN[1024] lies within 10^-6 of a rounding tie, so the rounding is exact.
The first stage of a lookup keeps the index i in quadrants 0 and 2 and takes
1,024 - i in quadrants 1 and 3, and notes the sign of quadrants 2 and 3. The
second reads the entry and negates it. Entry 1,024 is selected apart from
the other 1,024 entries, so no read can pass the end of the table. The
coordinate stage looks up sin(az) with one copy and cos(az), the sine of
az + 1,024 mod 4,096, with another.

Assertions
~~~~~~~~~~

The unit asserts that metadata, returns and records are held while they
wait, that end marks are taken only all four together, that at most one
return is taken a cycle and none while the FIFO is empty, a column token is
on its way or the halt or its register is high, that a segment holds its last
stage while the buffer behind it is full, that every taken return has
p >= 1 and q >= 0, that u is at
most 64, that the divider's dividend fits its quotient and its remainder
ends below the divisor, that a clipped range is 0 or 262,143, that every
table index is at most 1,024, and that hz fits 19 bits.

Timing and testbench
~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=ty_lhr_range SYNTH_F=rtl/lhr/ty_lhr_range.f``
synthesizes the unit alone at the slow corner (``rtl/lhr/ty_lhr_range.f``
lists the packages, ``ty_fifo``, ``ty_skid`` and the unit's own files). The
figures below were recorded at commit 8709ef8, with an input and output
delay of 900 ps on every port. The port budgets are now 1,302 ps (Synthesis
and layout, Constraints).

.. list-table:: Slow corner, 2,604 ps period
   :header-rows: 1
   :widths: 25 25 50

   * - Worst slack
     - Size
     - Worst path
   * - 89.9 ps
     - 18,326 cells, 3,910 registers, 2,680.6 um2
     - t to a partial product of t and ``RANGE_SCALE`` (stage 12)

The synthesis report's estimate of the layout (wires, clock tree and port
buffers) left 158.9 ps, on the same path. In the whole block (``make synth
UNIT=ty_lhr_top``) the estimate's worst ranging path, hz to a partial
product of x (stage 20), left 140.0 ps, and none of the worst paths that
the estimate listed ran through a segment enable.

The unit testbench (``dv/lhr/unit/range``) computes every record from its
own reference arithmetic and its own sine values, checks the generated
table entry by entry, and runs random returns and the corner cases: p = q,
q = 0, the largest filtered values, exact divisions, both clamp limits of
the range and of every coordinate hit exactly, every quadrant and its edges,
heavy backpressure and halts, lanes that finish in different orders, empty
lanes and columns, stops and resets in mid-traffic with metadata offered in
the first cycle after reset, and random metadata offered in reset. It also
checks the round-robin bound over the noted returns, one take a cycle while
a return is noted, and at most two cycles a return over each column. ``python3 dv/lhr/unit/range/run_range.py`` runs it on eight
seeds from a random start state.

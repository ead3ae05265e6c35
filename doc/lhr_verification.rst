Tychy-LHR verification
======================

Tychy-LHR is verified against the Tychy-LHR interface specification by a
NumPy transaction-level model and by top-level tests that drive the block
through its ports alone. The model and the top-level tests were written from
the specification, without reading the RTL below the top's port list.
Expected records, counters and register values come from the model, peak
positions are checked again by SciPy's ``find_peaks``, and the detection
figures are scored against the truth of the synthetic scenes. None of them
comes from the design.

Reference model
---------------

The reference model in ``dv/lhr/model`` is a transaction-level model of the
column flow, written from the Tychy-LHR interface specification alone. It
works in Python integers and int64 NumPy arrays, and it follows the
specification's Processing and Records sections step by step, so its point
and column records are the expected values bit for bit. The range product
needs 45 bits and is kept in Python integers.

The model sees a stream of event beats as ``(kind, data)`` pairs, with
``data`` the 68-bit value of ``i_evt_data``. It assumes that the engine runs
from the first beat and that no column is dropped. Beats before the first
COLUMN beat are lost, and every later COLUMN beat closes a column. The
testbench glue applies drops, stops and resets, and passes the number of
columns dropped before a column to the model.

.. list-table:: Model entry points (``lhr_model.py``)
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Result
   * - ``Config``
     - Every configuration register and the channel table, by field name.
       ``register_writes()`` gives the register writes that program it
   * - ``pack_events(slots)``
     - The data of an EVENTS beat from four ``(valid, channel, code)`` slots
   * - ``split_columns(beats)``
     - The columns of a beat stream, each with its number, azimuth, shot
       count and events in arrival order
   * - ``process_column(cfg, column, dropped_before)``
     - Point records in channel and bin order, the column record, and the
       histogram, filter output, thresholds, totals, saturation mask and
       event counts behind them
   * - ``sine_table()``, ``decode_point()``, ``decode_column()``
     - The 1,025-entry sine table and the record fields by name

For each column the model counts the taken and gated events, builds the
saturating histograms and totals, runs the seven-tap filter over bins -1 to
1,024 as one vectorized sum, and takes the threshold with an exact integer
square root. It then finds the peaks by the first-bin rule, keeps the
``NUM_RETURNS`` strongest, and computes the sub-bin value, range,
coordinates and intensity of each return.

Independent checks
~~~~~~~~~~~~~~~~~~

``detect.find_peaks_check`` checks one column of the model by other means.

* The filter is recomputed with SciPy's ``correlate``.
* The threshold is recomputed with a floating-point square root.
* The peaks come from SciPy's ``find_peaks`` at the left edge of each
  plateau. The specification's rule also accepts a plateau that rises again
  after it (f = 1, 4, 4, 6 gives a peak at the first 4), which ``find_peaks``
  skips, so such plateaus are found separately from runs of equal values.
  The strongest ``NUM_RETURNS`` of these, and their ranks, must equal the
  model's returns.
* The sub-bin value of each return is recomputed as the vertex of the
  parabola in exact fractions, rounded half up, rather than from the
  specification's integer formula.

The model's own self-tests (``dv/lhr/model/test_lhr_model.py``) check every
formula against values worked out by hand: bin and gate edges, saturation of
counts and totals, the threshold at and next to an exact square, the
first-bin rule with plateaus, rising plateaus and ties, the order and rank of
the strongest returns, the sub-bin value at p = q and q = 0, both range
clamps, the four quadrants of the sine table, coordinate saturation and the
packing of both records. They also show that ``find_peaks_check`` and the
scoring report a planted error. ``make test-lhr-model`` runs them and prints
the detection figures below.

Scenes
~~~~~~

``scenes.render`` draws a scan of a 16-channel sensor and returns its event
beats, each with the idle cycles before it, and the true returns of every
column and channel. ``scenes.sensor_config`` gives a matching configuration.

.. list-table:: Sensor of the scenes
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Channel elevations
     - -15 to +15 degrees in steps of 2, channel 0 lowest
   * - Mounting height
     - 1.8 m above the ground
   * - TDC unit, bin
     - 125 ps (18.74 mm of range), ``BIN_SHIFT`` = 2, so 74.9 mm a bin
   * - Gate
     - ``GATE_START`` = 64, bins 0 to 1,023 cover 1.2 m to 77.9 m
   * - Azimuth offsets
     - 0, 2, 4 and 6 codes, repeating across the channels
   * - Weights
     - The Gaussian pulse integrated over each bin, scaled to a peak of 8
   * - Threshold
     - ``THR_K`` puts the threshold six standard deviations of the filtered
       ambient above it, and ``THR_FLOOR`` is eight peak weights

Each column is one azimuth step (2 codes by default), over which the shots
(100 by default) sweep evenly. Every shot's ray is traced to the nearest
surface. The scene kinds are the following.

* ``ground`` has the ground plane alone. Channels 0 to 6 see it, and the
  others see nothing in the gate.
* ``boxes`` adds boxes standing on the ground, each facing the sensor and
  taller than it.
* ``walls`` adds short walls in front of a far wall that covers the scan.

Every vertical edge of a box or wall falls between 0.4 and 0.6 of a column's
sweep, so a beam that straddles it gives two returns with at least 40 % of its
photons each. Each surface has a signal strength per channel drawn from a
range that grows with the pulse width, at least 600 photons for the whole
beam and no more than keeps the mean peak bin under 900 counts. The photons
of each shot are Poisson, their times Gaussian with sigma 0.5 to 2 bins
about the time that the inverse of the specification's range formula gives,
and their codes the floor of that time. Ambient photons are Poisson with a
set mean a bin over the column (at most 2 in the detection runs), uniform
over the gate and 64 codes either side of it, so some are gated.

A shot is a SHOT beat followed by its event beats. Each lane's slot carries
the events of its four channels in time order, one an EVENTS beat. Shots
start at even shares of the column, and the COLUMN beat with the azimuth ends
it. A column lasts at least 4,160 cycles and at least its beats, or a fixed
budget that you give, and ``render`` refuses a column whose beats do not fit
it. With ``dense=True`` the beats follow each other with no idle cycle and
the COLUMN beat comes right after the last event.

Detection scoring
~~~~~~~~~~~~~~~~~

``detect.score`` matches each channel's point records to its true returns.
A record's position is b + (u - 32) / 64 bins, and it matches the nearest
unmatched true return within 3 bins. A target is a true return of at least
200 signal photons that no other return of the channel comes within
max(8, 6 sigma) bins of, and whose range varies across the sweep with a
standard deviation of no more than 1/8 bin. A channel has a false return when a record matches no true
return. A column with no records delivered fails the score.

.. list-table:: Detection on scenes through the model alone (``make test-lhr-model``, 12 columns, ambient 2 photons a bin)
   :header-rows: 1
   :widths: 14 10 12 14 16 16

   * - Scene
     - Sigma
     - Targets
     - Detected
     - Within 1/4 bin
     - False channels
   * - ground
     - 0.5, 1, 2
     - 84 each
     - 100 %
     - 100 %
     - 0 of 192
   * - boxes
     - 0.5, 1, 2
     - 108, 107, 110
     - 100 %
     - 100 %
     - 0 of 192
   * - walls
     - 0.5, 1, 2
     - 177, 179, 198
     - 100 %
     - 100 %
     - 0 of 192
   * - ground, 220 photons
     - 2
     - 76
     - 100 %
     - 86.8 %
     - 0 of 192

The last row is a known issue. The spread of any range estimate is at least
sigma over the square root of the photon count, which is 0.14 bin at sigma 2
and 200 photons, so no estimator puts 99 % of ranges within 1/4 bin there.
The test stays in the suite as a known failure. It passes only when the 1/4
bin figure alone misses and every other figure of the scene meets its target,
and it fails once that figure is met, so that its listing is then cleared.

``python3 -m dv.lhr.model.photon_sweep`` finds the signal photons a return
with which the target is met. For each sigma it renders the ground, boxes and
walls scenes at 8 seeds of 12 columns, with ambient 2 photons a bin and every
surface giving a beam a mean of 200, 250, 300, 400, 500, 600, 700, 800,
1,000, 1,200, 1,400, 2,000, 2,800 or 4,000 photons, up to the count that
keeps the mean peak bin under 900. It scores each scene over its seeds (311
to 956 targets), counting only returns that take a whole beam (at least 0.8
of the count), because the parts of a split beam carry fewer photons. The
table gives the smallest count from which all three scenes meet the target at
every larger count. Every target was detected, and at most 1 of 1,536
channels had a false return. The run takes 13 minutes with two jobs on a
shared machine and is not part of CI.

.. list-table:: Signal photons a return with which the model meets the detection target (ambient 2 photons a bin)
   :header-rows: 1
   :widths: 12 22 33 33

   * - Sigma
     - Photons a return
     - Within 1/4 bin, worst scene
     - One count lower, worst scene
   * - 0.5
     - 200
     - 100 %
     - 200 is the fewest a target has
   * - 1
     - 200
     - 99.0 %
     - 200 is the fewest a target has
   * - 1.5
     - 600
     - 99.5 %
     - 98.8 % at 500
   * - 2
     - 700
     - 99.2 %
     - 97.3 % at 600

Near these counts the share within 1/4 bin is barely above 99 %, so a run of
a few dozen ranges can miss the target by chance. The scenes of the tests
draw a mean of at least max(600, 850 sigma^2) photons a beam, so even the
weaker part of a split beam, with 40 % of them, is inside these figures at
every sigma measured.

Top-level testbench
-------------------

``dv/lhr/tb/tb_lhr_top.sv`` holds ``ty_lhr_top`` and four behavioural models,
written as plain modules, tasks and package state so that Verilator can run
the same testbench. The file list is ``dv/lhr/tb/tb_lhr.f``, which includes
``rtl/ty_lhr.f``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - Host (``tb_lhr_host``)
     - AXI4-Lite master driven by a script. Each write presents AW and W
       together or either one first, each channel after a random delay of 0
       to 3 cycles, and ``bready`` and ``rready`` after 0 to 2 cycles.
       ``awprot`` and ``arprot`` are random. Every response is checked against
       the one the script expects, and every read against its expected value
       and mask. The host also drives the reset.
   * - Ring reader (in ``tb_lhr_host``)
     - Shares the register port with the script. It polls ``RING_WR`` at a
       set interval, collects up to a set batch of records from the memory
       image, logs each with the cycle of the ``RING_WR`` read that first
       showed it and the cycle of its burst's write response, and writes
       ``RING_RD``. The script can pause it, resume it
       and change its speed.
   * - Memory (``tb_lhr_mem``)
     - AXI4 write slave with a sparse memory image. ``awready`` and
       ``wready`` drop at random (``+aw_bp``, ``+w_bp`` percent), and each
       response waits a random ``+b_lat_min`` to ``+b_lat_max`` cycles after
       the last W beat. ``bid`` is random. The script can hold every response,
       or answer an error on a chosen burst of the run, on the burst that holds
       a chosen column record, or on the next response. An error can be held
       until a later burst has been accepted. Everything in flight is dropped
       at reset.
   * - Sensor (``tb_lhr_sensor``)
     - Plays a run's beats from its beat file, each after its gap, and checks
       that ``o_evt_ready`` equals ``i_rst_n`` in every cycle.
   * - Port checks (``tb_lhr_check``)
     - Concurrent assertions on both AXI interfaces and the event port.

The memory model fails a test when a burst is not INCR, not of size 8, not
``awid`` 0, longer than 16 beats, not a whole number of records, not on a
record boundary, across 4 KiB or outside the ring, when ``wstrb`` is not all
ones or ``wlast`` is misplaced, when W is presented before its AW has been
accepted, when more than four bursts wait for their response, when a burst
writes a slot that is published and not yet read, and when a burst is issued
after a reset before ``ENABLE`` has been set. The port checks fail
a test when a valid or ready output or ``o_irq`` is high in a cycle with
``i_rst_n`` low (at every such edge, the first edge of the first reset
included), when a handshake of either AXI interface or of the event port
completes in a reset cycle, when ``bready`` is low out of reset, when a
control output is unknown out of reset, and when a request or response is
dropped or changed before it is taken. In the first cycle after a reset they
also require ``o_evt_ready``, ``bready`` and ``arready`` of the register port
high, and ``awready`` and ``wready`` high for a write half presented in that
cycle. They fail a test when an AW is first presented after the ``OKAY``
write that clears ``ENABLE`` has been answered, or more than four cycles after
the first response other than OKAY, until a write sets ``ENABLE`` again, and
when ``STATUS.BUSY`` reads 0 in a cycle in which a burst is presented or
waits for its response. The reader fails a test when ``RING_WR`` moves back, runs
more than the ring ahead of ``RING_RD``, or passes a slot that no burst with
an OKAY response has written since the reader last collected it. A cycle
watchdog (``+max_cycles``, 3,000,000 by default) ends a hung test.

The host checks the register port's timing as the specification gives it.
A write's ``bvalid`` must rise in the cycle after its address and data have
both been taken, and an access presented in the first cycle after a reset
must be taken in that cycle.

A register access can carry a beat: the host places one event or COLUMN beat
on the event port in the cycle that a write is taken, in the cycle its
``bvalid`` first rises, in the cycle a read is taken, or a set number of
cycles before an access. This is how the cases of the specification's table
"Where requests meet" are built.

Reset is driven by the script, either at once or when the memory has taken
part of a burst. It lasts a set number of cycles, and the next script
command presents its access in the first cycle after it. A reset aborts the
reader and the sensor.

Running a test
--------------

A test is a case file in ``dv/lhr/tests/cases/`` with a seed and a memory
profile in ``dv/lhr/tests/tests.txt``. ``dv/lhr/run_tests.py`` runs each one
in three steps, from the random start state that the Verification
document's section Start state describes:

#. ``dv/lhr/gen_case.py`` writes a beat file for each run, the host script
   and the model's expected records of every column the beats close.
#. The simulator runs ``tb_lhr_top``. It writes the records it read in ring
   order with the cycle each was seen, the register writes and reads, the
   counters, the bursts with their cycles and responses, and the cycles of
   resets, errors and sensor runs. ``sim.log`` ends with ``SIM PASS`` or
   ``SIM FAIL`` and the first failure.
#. ``dv/lhr/check_case.py`` compares all of it with the model and prints
   ``CHECK PASS`` or each error, the first wrong record first.

You run the suite, a subset or one test with these commands:

.. code-block:: text

   python3 dv/lhr/run_tests.py -j 8
   python3 dv/lhr/run_tests.py -k 'scene|target'
   python3 dv/lhr/run_tests.py -k '^ring_full$' --build build/lhr_tests/mine

``make test-lhr-top`` runs the first command. In a clean clone of commit
e0e679e, on an 8-core machine that other work shared,
``time python3 dv/lhr/run_tests.py -j 2`` passed all 53 tests in 364 s of
wall time and 13.0 minutes of CPU time (7.2 in the simulator, 3.1 in the
checks and 2.7 in case generation). The longest test, ``total_saturate``,
took 48 s. The runner ends with ``N passed, N failed``.

With the reset, halt and stop checks of the port checks and the test
reset_random added, the same command passed all 54 tests on a heavily loaded
machine. Two later changes of the testbench (the register access point of
``reset_pick`` and the cycle in which a ``STATUS`` read behind a write is
taken) were followed by reset_random and the register, bus error, stop and
reset tests only. reset_random also passed under Verilator with
``python3 dv/coverage/run_coverage.py --block lhr -k '^reset_random$'``.

A line of the test list that ends in ``# known[TARGET; TARGET]: REASON`` is
a known failure, judged as the Verification document's section Known failures
describes. The list holds no known failure. Runs of the same test from two
shells wait for each other, because they share the test's folder.

A case has one or more runs. Each run programs the configuration, clears the
counters and the interrupt status, sets ``ENABLE``, waits for
``STATUS.CLEARING`` to fall within 1,100 cycles, starts the reader and the
sensor, and at the end waits for ``STATUS.BUSY`` to fall, collects the ring,
clears ``ENABLE`` and reads the counters, ``IRQ_STATUS``, ``STATUS``,
``RING_WR``, ``ERR_INDEX`` and ``o_irq``. Script lines of the case are placed
before the configuration, after the start, while the sensor plays, and after
the run.

Checks
------

For every delivered column the checker compares the column record and every
point record with the model bit for bit. It compares the records of each
channel in order, because the order across channels is free. The column
numbers must follow each other with exactly the reported drop count between
them (numbers wrap at 2^16 and the count saturates at 65,535), and every
column the beats close must be delivered, counted in the next delivered
column's drop count, or counted by ``DROPPED`` at the end. Point records
after the last column record fail a run that ended normally.

For a run that ends normally the checker also requires the following.

- Every counter equals the model's figure, given the set of dropped columns.
  ``EVT_LOST`` holds the events before the first COLUMN beat and those of
  dropped columns. The column that the last COLUMN beat opens is empty and may
  itself drop, once.
- When ``RING_WAIT`` is 0, no column whose COLUMN beat came 4,160 or more
  cycles after the previous one was dropped.
- ``IRQ_STATUS`` has ``COL_DONE`` if a column was delivered and ``COL_DROP``
  if one was dropped, ``STATUS`` and ``ERR_INDEX`` are 0, ``RING_WR`` equals
  the records read, and ``o_irq`` is the OR of the enabled pending bits.

A run that ENABLE stops, a reset ends or a bus error halts is cut at the
cycle the engine stops seeing beats: the ``bvalid`` cycle of the write that
clears ``ENABLE``, the first cycle of the reset, or the cycle of the error
response. Its delivered columns must be closed before that cycle and match
the model, the records after its last column record must match the start of
each channel's records of a later column, and no burst may be presented after
the stop. Its counters must account for every event exactly once, and
``COLUMNS`` and ``DROPPED`` must fit the COLUMN beats before the stop. After a
bus error the host checks ``STATUS.HALTED``, ``STATUS.ERR_RESP``, and that
``ERR_INDEX`` and ``RING_WR`` equal the records of the bursts that had an OKAY
response before the first error.

Writing a case
--------------

A case file holds a description, optional ``prologue`` and ``epilogue``
script lines around its runs, and a list of runs. A run takes these keys.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Key
     - Meaning
   * - ``beats``
     - The run's beats: ``scene`` (a scene of ``scenes.render`` with its
       options), ``directed`` (columns of one content generator of
       ``gen_case.py``), ``one_bin``, ``last_event``, ``short_columns``,
       ``train`` or ``shots``
   * - ``config``, ``sensor``, ``random_config``
     - Configuration fields over the directed set-up, the scenes' set-up
       with its options, or every field drawn at random
   * - ``reader``
     - ``poll`` interval and ``batch`` of the ring reader
   * - ``before_config``, ``before``, ``after_start``, ``during``,
       ``after_sensor``, ``after``
     - Script lines placed before the configuration, before ``ENABLE``,
       after the clear pass, while the sensor plays, after it, and after the
       run
   * - ``start_sync``, ``stop_sync``
     - A beat placed on the write that sets or clears ``ENABLE``
   * - ``mode``
     - ``full`` (default), ``stop``, ``reset`` or ``error``
   * - ``extra_counts``, ``expect_counts``
     - Counter changes made by placed beats, and counter values that replace
       the checker's own
   * - ``checks``
     - ``detection``, ``find_peaks``, ``rate``, ``process``, ``publish``,
       ``min_dropped``, ``drop_reports``, ``drop_before_report``,
       ``ring_wait``, ``reach_outstanding``, ``irq_status``, ``race``,
       ``meet``, ``clear_time``
   * - ``clear_wait``, ``irq_enable``, ``limit``
     - Start the sensor without waiting for the clear pass, the
       ``IRQ_ENABLE`` value, and the cycle limit of the run's waits

Script lines name registers as ``{CTRL}``, configuration values as
``{cfg.gate_start}``, the value the configuration writes to a register as
``{reg:GATE_START}``, a beat of four events on a bin as ``{events:BIN}`` and
a COLUMN beat as ``{column:AZIMUTH}``. ``@reset_checks`` stands for the reads
that follow a reset. The host takes these commands.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Command
     - Action
   * - ``write A D RESP``, ``write_strb A D STRB RESP``
     - A register write with the response it must get
   * - ``read A VALUE MASK RESP``, ``read_log TAG A``
     - A read checked against a value under a mask, or logged for the
       checker
   * - ``write_read A D RA VALUE``
     - A write and a read presented in the same cycle, then a write of no
       bytes to A. The read must be taken no earlier than the write and
       answered with VALUE after the write's B, and the second write must
       wait for the read's R
   * - ``poll A VALUE MASK LIMIT``
     - Reads until the masked value matches, failing after a cycle limit
   * - ``wait N``, ``wait_columns N LIMIT``
     - Waits cycles, or until the sensor has played N COLUMN beats
   * - ``sensor RUN``, ``sensor_wait LIMIT``
     - Starts a run's beats, or waits for their end
   * - ``reader_start POLL BATCH``, ``reader_pause``, ``reader_resume``
     - Controls the ring reader
   * - ``drain LIMIT``
     - Waits for ``STATUS.BUSY`` to fall and collects every record
   * - ``reset N``, ``reset_beats N``, ``reset_mid_burst LIMIT N``
     - A reset of N cycles, with events on the port through it, or once a
       burst is part written
   * - ``reset_pick POINT DELAY N LIMIT``
     - A reset of N cycles at the first cycle in which POINT holds, no earlier
       than a delay of 0 to DELAY cycles drawn from the seed. POINT is
       ``column`` (the cycle after a COLUMN beat), ``aw`` (an AW presented),
       ``w_mid`` (a burst part written), ``b`` (a response presented),
       ``reg`` (a register access in flight) or ``any``. Reset is driven at
       the falling edge, so the block samples it at the end of that cycle
   * - ``wait_mid_burst LIMIT``
     - Waits until the memory has taken part of a burst
   * - ``pub_probe K LIMIT``
     - Releases the oldest held response, reads ``RING_WR`` K cycles after
       its handshake and then back to back until it moves
   * - ``meet D LIMIT``
     - Collects the published records, presents the ``RING_RD`` write that
       gives them back in a set cycle, releases the oldest held response D
       cycles before that cycle, and reads ``RING_RD`` and ``RING_WR`` back
   * - ``clear_time enable|reset LIMIT``
     - Sets ``ENABLE`` or resets the block, then reads ``STATUS`` back to
       back until ``CLEARING`` falls. Once earlier passes have bounded the
       length, the first read goes to the shortest length still open
   * - ``sync POINT KIND DATA``
     - A beat on the next access: ``write_taken``, ``bvalid`` or
       ``read_taken``
   * - ``race_read D A TAG``, ``race_clear D``
     - A read, or a ``CNT_CLEAR`` write, presented D cycles after a beat of
       four events
   * - ``mem_error burst|column|next N RESP HOLD``, ``mem_hold 0|1``,
       ``mem_set NAME VALUE``
     - Error responses, holding every response, and the memory's settings
   * - ``wait_outstanding N LIMIT``, ``wait_error LIMIT``, ``check_error RESP``
     - Waits on the memory, and checks the halt after a bus error
   * - ``counters TAG``, ``irq LEVEL``, ``irq_log TAG``, ``end``
     - Logs the counters, checks or logs ``o_irq``, and ends the test

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 20 66 14

   * - Test
     - What it checks
     - Seed
   * - basic
     - Three columns of two pulses a channel with ambient and out-of-gate
       events, memory backpressure
     - 1
   * - scene_ground
     - Scanned ground plane, pulses of sigma 1 bin, 20 columns: records,
       ``find_peaks``, detection figures
     - 2
   * - scene_boxes
     - Boxes, sigma 0.5 bin, 20 columns
     - 3
   * - scene_walls
     - Walls with two returns at their edges, sigma 2 bins, 20 columns, slow
       memory
     - 4
   * - scene_walls_narrow
     - Walls, sigma 0.75 bin, 16 columns
     - 5
   * - scene_boxes_wide
     - Boxes, sigma 1.5 bins, 16 columns
     - 6
   * - one_bin
     - Every event of a lane on one bin for whole columns: 700 to 1,022
       events (counts show in intensity and ambient), then 1,023 to 2,600
       (saturating)
     - 7
   * - saturated
     - Bins past 1,023 counts in half the channels, the saturated flags and
       mask, ``SAT_CHANNELS``
     - 8
   * - edges
     - Peaks at bins 0, 1, 1,022 and 1,023, at two bin shifts
     - 9
   * - many_peaks
     - Nine peaks a channel at ``NUM_RETURNS`` 4, 2, 1 and 3
     - 10
   * - no_peak
     - Channels with no event, with ambient alone, and with one pulse
     - 11
   * - equal_peaks
     - Six equal peaks a channel, ranked by bin
     - 12
   * - mix
     - Bin shifts 1 to 3, gate starts, disabled channels, reserved beats,
       spread beats, zero threshold, coordinate shifts, ``IRQ_ENABLE`` 1, 2
       and 0
     - 13
   * - random_1 to random_4
     - Four runs in a row, each with every configuration field drawn at
       random and channels of random ambient, pulses and spikes
     - 42 to 45
   * - clip
     - Ranges past 262,143 mm, negative ranges and coordinates past int16
     - 14
   * - short_columns
     - Columns shorter than the process pass: drops, each reported by the
       next delivered column
     - 15
   * - ring_full
     - A 256-slot ring and a reader that stalls twice: ring waits, drops, and
       a second run of drops that starts before the response of the burst
       reporting the first run (LHR-03)
     - 16
   * - last_event
     - Events on words 0 and 255 of every lane in the cycles right before and
       after each COLUMN beat (LHR-01)
     - 17
   * - bus_error_column
     - SLVERR on the burst holding a column record, held until a later burst
       is in flight, then a fresh start (LHR-02)
     - 18
   * - bus_error_burst
     - DECERR on a burst in mid-column, the halt, then a fresh start
     - 19
   * - bus_error_drain
     - ENABLE cleared with bursts held (``STATUS.BUSY`` stays set while they
       wait), SLVERR while the block drains, then ENABLE set and a full run
       (LHR-04)
     - 20
   * - bus_error_exokay
     - EXOKAY counts as a bus error
     - 38
   * - stress_memory
     - Memory taking one AW or W beat in five and answering after 50 to 300
       cycles, four returns a channel
     - 40
   * - outstanding_cap
     - Responses 300 to 400 cycles late: four bursts wait for their
       responses (the test fails unless four are seen) and no fifth is issued
     - 46
   * - ring_slow
     - A reader taking one record every 400 cycles from a 256-slot ring: ring
       waits and drops with every column delivered or counted
     - 41
   * - stop_mid_column
     - ENABLE cleared in mid-column after the previous pass, then a fresh
       start
     - 21
   * - stop_mid_pass
     - ENABLE cleared in mid-pass, then a fresh start
     - 22
   * - reset_mid_column
     - Reset in mid-column, register values after it with the first read in
       the first cycle after reset, then a full run
     - 23
   * - reset_mid_pass
     - The same with the reset in mid-pass, and events on the port in every
       reset cycle and in the first cycle after it: only the last are
       counted, as lost
     - 24
   * - reset_mid_burst
     - The same with the reset while the memory has taken part of a burst
     - 25
   * - reset_random
     - Six runs cut by resets of 2 to 4 cycles at ``reset_pick`` points
       (the first cycle of a column, an AW waiting, a burst part written, a
       response arriving, a register access in flight, any cycle), each after
       a delay drawn from the seed and followed by the register checks with
       the first read in the first cycle after reset, then a full run
     - 54
   * - stop_many
     - ``ENABLE`` cleared at five points of a column and its pass, run after
       run, then a full run
     - 47
   * - reset_many
     - Resets right after a COLUMN beat, late in a pass, while a burst is
       part written and again during the clear pass that follows, each with
       an access in its first cycle, then a full run
     - 48
   * - config_enabled
     - Configuration and channel table writes while enabled answer SLVERR
       and change nothing, and writing 1 to ``ENABLE`` again changes nothing
     - 26
   * - regs
     - Reset values, ``ENABLE`` while the clear pass runs, illegal
       ``NUM_RETURNS`` and ``RING_SIZE``, byte strobes, unnamed bits,
       read-only and unmapped addresses, a write and a read presented together
     - 27
   * - regs_meet
     - Event and COLUMN beats in the handshake cycle and in the ``bvalid``
       cycle of writes that set and clear ``ENABLE``
     - 28
   * - regs_race
     - Reads of ``EVT_LOST`` 0 to 6 cycles after an increment's beat, and
       ``CNT_CLEAR`` taken 0 to 6 cycles after it: the read in the beat's
       cycle sees the old value, and a clear in the cycle of the increment
       leaves 0
     - 29
   * - irq_race
     - A write of 1 to ``COL_DROP`` in the cycle a COLUMN beat drops a
       column, 20 cycles after the previous drop, read back once the bit has
       had time to be set, with the accesses at fixed timing
     - 30
   * - irq_follow
     - ``o_irq`` following ``IRQ_STATUS`` and ``IRQ_ENABLE``, within one
       cycle of writes at fixed timing, and a write of 1 clearing
       ``COL_DROP``
     - 49
   * - clear_pass
     - ``ENABLE`` cleared and set during the clear pass, a reset during it,
       and runs whose first beats arrive during it
     - 34
   * - ring_edge
     - Rings of 2^20 and 2^8 slots ending at the top of the 40-bit address
       space
     - 35
   * - drop_saturate
     - 70,000 back-to-back COLUMN beats behind a stalled ring: the drop
       count saturates and column numbers wrap
     - 36
   * - many_shots
     - Columns of 65,600 and 65,535 SHOT beats: the shot count saturates
     - 37
   * - total_saturate
     - 1,048,700 events on one bin of a channel a lane in one column: the
       in-gate total saturates, so the ambient keeps every bin under the
       threshold (a total that wrapped would give returns)
     - 39
   * - target_rate
     - Event intake figure, with every slot of every beat on one bin a lane
     - 31
   * - target_process
     - Process pass figure, ground scene in columns of exactly 4,160 cycles
     - 32
   * - target_publish
     - Publication figure, boxes scene in columns of 4,160 cycles, memory
       answering within 64 cycles, a reader polling without pause
     - 33
   * - ring_meet
     - A ``RING_RD`` write in the cycle of a publication, and six writes
       from 1 cycle before to 5 cycles after one: ``RING_RD`` reads the
       written value and ``RING_WR`` moves over the published burst
     - 50
   * - clear_length
     - Clear pass length after three ``ENABLE`` writes and three resets,
       against the 1,100-cycle limit, then a run
     - 51
   * - stop_mid_burst
     - ``ENABLE`` cleared while the memory has taken part of a burst, then a
       fresh start
     - 52
   * - regs_strobes
     - Byte strobes on every configuration register and on the four fields
       of a channel table entry: the bytes whose strobe is clear keep their
       value, and an illegal ``NUM_RETURNS`` or ``RING_SIZE`` byte whose
       strobe is clear leaves the write legal
     - 53

The scene tests at sigma 0.5, 0.75, 1, 1.5 and 2 bins are the detection
measurement over the range of widths of LHR-05.

Publication and RING_RD in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ring_meet first finds the latency from a write response to the publication at
the ports. While the sensor plays, the reader pauses and the memory holds
every response. Seven probes then release the oldest held response each and
read ``RING_WR`` K = 0 to 6 cycles after its handshake, and back to back after
that. A read that still shows the old index puts the publication (the last
cycle of the old value) at or after the read, and one that shows the new index
puts it before. The checker takes the intersection of these bounds over all
probes and fails unless it is exactly one cycle. With the seed of the test
list the publication comes 1 cycle after the response's handshake, so a read
sees the records from the second cycle after it, as the specification gives.
The checker requires only that the probes agree, not that value.

Seven ``meet`` steps follow, each with a response released D = 0 to 6 cycles
before the cycle in which the ``RING_RD`` write is presented. The write gives
back every record published so far, so ``RING_RD`` moves in each step. The
checker finds the response of each step in the memory's log, places its
publication with the probes' latency, and compares that cycle with the
write's handshake cycle from the register log. It fails unless one write was
taken in the cycle of its publication, and for every step it checks that
``RING_RD`` reads the written value and ``RING_WR`` reads the old index plus
the records of the released burst. The rest of the run then checks every
record against the model, and the memory model refuses a burst onto an
unread slot, which a lost ``RING_RD`` update would allow.

Clear pass length
~~~~~~~~~~~~~~~~~

``STATUS.CLEARING`` is seen only through register reads. clear_length sets
``ENABLE`` (or resets the block) and reads ``STATUS`` back to back, 2 to 4
cycles apart, until ``CLEARING`` falls. The pass starts in the cycle after
the write's handshake (the first cycle after reset), and its length runs to
the last cycle in which a read returns ``CLEARING`` set, so each pass bounds
the length between the last read that saw the bit and the first that did
not. Later passes place their first read at the shortest length still open,
so three passes of each kind pin the length to one cycle. The checker
intersects the bounds, fails when they cannot be judged against 1,100
cycles, and prints the figure as a target.

Cover points
------------

``dv/lhr/tb/tb_lhr_cover.sv`` binds the cover points below into
``ty_lhr_top``, and ``make coverage`` fails when one of them is never hit.
Most of them watch the ports. The buffer changes, the drops, the stops and
the open column and pass use unit signals named in the Tychy-LHR design
description: ``accum_start``, ``accum_buf``, ``pass_start``, ``pass_buf``,
``pass_abort``, ``pass_done`` and the ``column``, ``dropped`` and
``evt_taken`` fields of the ingest unit's ``cnt_evt_t``, and ``start``,
``stop``, ``enable``, ``cfg`` and ``rd_index`` of the registers. The
count of peaks in a channel applies the specification's peak rule to the
candidates (f[b-1], f[b], f[b+1] and the channel's threshold) that the
strongest-returns stage of each peak lane (``ty_lhr_peak_keep``) takes, and
counts a candidate once however long it is held.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Event
     - Test
   * - c_free_to_accum_0, _1
     - A column opens in a FREE buffer 0 or 1
     - basic
   * - c_accum_to_full_0, _1
     - A COLUMN beat closes the column of buffer 0 or 1
     - basic
   * - c_full_to_proc_0, _1
     - The process pass of buffer 0 or 1 starts
     - basic
   * - c_proc_to_free_0, _1
     - The process pass of buffer 0 or 1 ends
     - basic
   * - c_column_dropped, c_drop_run
     - A column is dropped for want of a FREE buffer, and a drop right after
       another
     - short_columns
   * - c_drop_count_saturated
     - A column record reports 65,535 columns dropped before it
     - drop_saturate
   * - c_more_peaks_than_1 to _4
     - A channel ends with more peaks than ``NUM_RETURNS`` at 1, 2, 3 and 4
     - many_peaks
   * - c_saturated_point, c_saturated_column
     - A point record with the saturated flag, and a column record with a
       saturated channel
     - saturated
   * - c_peak_bin_first, c_peak_bin_last
     - A point record at bin 0 and at bin 1,023
     - edges
   * - c_cut_at_page
     - A burst of fewer than eight records, without a column record and with
       room in the ring, ends at a 4 KiB boundary inside the ring
     - ring_meet
   * - c_cut_at_ring_end
     - The same burst ends at the end of the ring, so the 4 KiB cut and the
       ring end meet in one burst
     - ring_edge
   * - c_ring_wrap
     - A burst starts at ``RING_BASE`` after one that ended at the ring end
     - ring_full
   * - c_error_exokay, c_error_slverr, c_error_decerr
     - ``STATUS`` reads halted with each response code in ``ERR_RESP``
     - bus_error_exokay, bus_error_column, bus_error_burst
   * - c_slverr_config_locked, c_slverr_table_locked
     - A configuration or channel table write while ``ENABLE`` is set answers
       SLVERR
     - config_enabled
   * - c_slverr_num_returns, c_slverr_ring_size
     - An illegal ``NUM_RETURNS`` or ``RING_SIZE`` answers SLVERR
     - regs
   * - c_slverr_enable_busy
     - A write that sets ``ENABLE`` while ``BUSY`` reads 1 answers SLVERR
     - regs, clear_pass
   * - c_slverr_unmapped_write, c_slverr_unmapped_read
     - A write and a read outside the register map answer SLVERR
     - regs
   * - c_stop_in_column, c_stop_in_pass, c_stop_in_burst
     - ``ENABLE`` cleared while a column holds events, while a process pass
       runs, and while the memory has taken part of a burst
     - stop_mid_column, stop_mid_pass, stop_mid_burst
   * - c_reset_in_column, c_reset_in_pass, c_reset_in_burst
     - A reset at the same three points. The reset that starts the
       simulation is left out, because the state before it is random
     - reset_mid_column, reset_mid_pass, reset_mid_burst

Targets
-------

Each target test prints its figure against the requirement and fails when it
misses it. The figures below were measured by ``make test-lhr-top`` at
commit e0e679e.

.. list-table::
   :header-rows: 1
   :widths: 18 32 32 18

   * - Figure
     - Target
     - Measured
     - Test
   * - Event intake
     - 4 events a cycle, ready high in every cycle, no increment lost
     - 4.00 events a cycle over 24,954 beats, ready high throughout,
       ``EVT_TAKEN`` and every record as the model
     - target_rate
   * - Process pass
     - no drop with columns of 4,160 cycles
     - 0 of 16 columns dropped
     - target_process, target_publish
   * - Publication
     - within 4,160 + 256 cycles of the COLUMN beat
     - 4,240 cycles at most, as seen by a reader polling ``RING_WR``, with
       the write response of that record's burst after 4,235
     - target_publish
   * - Clear pass
     - ends within 1,100 cycles
     - 1,027 cycles after an ``ENABLE`` write and 1,026 after a reset, each
       pinned to one cycle over three passes
     - clear_length
   * - Detection
     - 99 % of targets detected, 99 % of ranges within 1/4 bin, at most 1 %
       of channels with a false return
     - 100 % detected, 100 % within 1/4 bin, no false returns, in each of the
       five scene tests
     - scene_*

The publication figure is an upper bound: the reader sees a record a few
cycles after the block publishes it, and the block cannot publish it before
the write response of its burst, so the true figure lies between the two.

Coverage
--------

``make coverage-lhr`` (``python3 dv/coverage/run_coverage.py --block lhr``)
runs every top-level test and the unit testbenches under Verilator with
line, branch and cover point coverage. The Coverage guide gives the figures
of the last coverage run (Results, Tychy-LHR), the one exclusion and the
points left open. All 38 cover points of the Cover points section were hit in that
run.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily:
exclusive ownership of the histogram buffers, exact counts at every spacing
of the increments, the order of the records, and the publication rules of
the ring writer. The harnesses, their assumptions, the reduced sizes and the
depth of every bounded proof are listed in the Formal proofs guide.
``make formal`` runs them with the Tychy-PTA proofs, and you run the
Tychy-LHR checks alone with this command:

.. code-block:: text

   python3 dv/formal/run_formal.py -k lhr -j 2

.. list-table:: Tychy-LHR proofs
   :header-rows: 1
   :widths: 22 28 50

   * - Check
     - Unit and size
     - Properties
   * - ``lhr_own``
     - ``ty_lhr_ingest`` with ``ty_lhr_hist``, 2 lanes, 8 bins
     - Buffer states and ownership, pass start on a drained buffer, ACCUM
       only on a clean buffer. Unbounded
   * - ``lhr_count``
     - ``ty_lhr_hist_lane``, 8 bins
     - Count of a freely chosen bin equal to a shadow counter saturating at
       1,023, for increments at any spacing. Unbounded
   * - ``lhr_wr``, ``lhr_wr_beats``
     - ``ty_lhr_wr``, full size
     - Publication only over OKAY responses and frozen at the first other
       one, index bounds, ring room, burst address, form and 4 KiB rule,
       W beats and WLAST. Unbounded
   * - ``lhr_own_progress``
     - ``ty_lhr_ingest`` with ``ty_lhr_hist``, 2 lanes, 8 bins
     - A closed column's buffer FREE again within the process pass
       allowance scaled to 8 bins (96 cycles). Bounded, depth 112
   * - ``lhr_range_order``
     - ``ty_lhr_range`` at its ports, full size
     - Column records after their points and in metadata order, each
       channel's records in the order taken. Bounded, depth 28, which
       covers the first column only
   * - ``lhr_range_progress``
     - ``ty_lhr_range`` at its ports, full size
     - A column record within 48 cycles of its four end marks, with the
       writer ready. Bounded, depth 60

The same properties are written as concurrent SVA in
``dv/lhr/tb/tb_lhr_props.sv``, which is bound to ``ty_lhr_top`` and runs in
every top-level test. There they check the full design: every bin of every
lane against a shadow histogram counted at the histogram's input, every
channel's records against the returns taken, every column record against
the metadata and its point count, and every burst and published index of
the writer. Two progress checks are added there. A column record leaves
ranging within 48 cycles of its four end marks, as in the proof, and the
writer publishes a column record within 256 cycles of taking it, the
publication figure of the specification applied to the writer alone. Each wait is checked only
while its conditions hold throughout (the writer ready, no halt or stop, no
cycle with the ring full, and every response within 64 cycles of its last
beat), so tests with slow memory or a slow reader check it rarely.

The register port is the AXI4-Lite slave that Tychy-PTA shares, and its
own properties (``dv/common/tb_axil_props.sv``, proved as ``axil``) are bound
to it in the Tychy-LHR top-level testbench as well, so they run in every
top-level test. With the slave's AW address not held (A02 of
``dv/mutants/axil_faults.txt``), ``regs`` failed on ``p_write_due`` and
``s_write_due``.

The proofs do not cover the peak lanes, so the end-to-end time from a COLUMN
beat to its column record is not proved, and the process pass and
publication figures rest on the target tests. The writer's publication bound
was attempted with PDR and with BMC and neither finished, so it is checked in
simulation only.

These assertions are bound in every top-level test, so the run of commit
e0e679e above (53 passed) ran them all. In a run with the ranging bound set
to 10 cycles, a change that is not kept in the repository, ``basic`` failed
on ``s_range_bound``.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the tests follow these readings.

- "While ``i_rst_n`` is low" the valid and ready outputs and ``o_irq`` are
  low in every such cycle, including the first cycle of a reset, as for
  Tychy-PTA.
- "The register port takes a transaction in" the first cycle after reset is
  read as: an access presented in that cycle is accepted in it.
- "Within four cycles of its handshake ... From then on no burst is issued"
  is read as: no AW is first presented later than four cycles after the
  handshake of the first response other than OKAY. The checker's cut of a
  halted run is stricter and allows one cycle.
- "Bursts already issued complete" is read as: an AW presented before the
  write that clears ``ENABLE`` is answered may still be taken, and none is
  presented after it.
- ``STATUS.BUSY`` reads 0 only in a cycle in which no AW or W is presented
  and every accepted burst has its response.
- "The cycle in which ``bvalid`` first rises is the first cycle that sees the
  new value" is read as: ``bvalid`` rises in the cycle after the write is
  taken.
- A write whose named field holds a legal value is legal, whatever the
  unnamed bits hold (``NUM_RETURNS`` written 0xFFFFFFF9 sets 1).
- A response of EXOKAY is a bus error, because it is not OKAY.
- The clear pass has no shortest length, so no test places a COLUMN beat where
  only the clear pass would keep it from opening a column.
- "It ends within 1,100 cycles" is read as: counted from the first cycle of
  the pass (the cycle after the write's handshake, or the first cycle after
  reset) to the last cycle in which ``STATUS.CLEARING`` reads 1, the pass
  takes at most 1,100 cycles.
- A publication is the clock edge at which ``RING_WR`` takes its new value,
  and a ``RING_RD`` write with it in the same cycle is a write whose address
  and data are both taken in the last cycle that reads the old ``RING_WR``.

Known failures
--------------

The top-level test list holds no known failure. The model self-test of
sigma 2 and 200 photons (Detection scoring above) is a known failure. The
known issues of the block are given in the Known issues of the Tychy-LHR
section of the README.

Not covered
-----------

- The publication figure is measured on one scene and one memory profile.
- ring_meet finds one publication latency at its seed and memory profile and
  forces the same-cycle case with it. A design whose latency depended on the
  traffic would make the probes disagree, and the test would fail rather than
  pass unaligned.
- The clear pass is timed from idle only, not while events arrive, and after
  a reset of two cycles only.
- The suite has been timed at two jobs only, not at eight.

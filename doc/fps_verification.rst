Tychy-FPS verification
======================

Tychy-FPS is verified at the top level against the Tychy-FPS interface
specification. The testbench drives ``ty_fps_top`` through its two AXI ports
alone, and every expected record, result register and exact counter comes
from the NumPy transaction model in ``dv/fps/model``. The voxel records are
checked again by an independent NumPy grouping, and the sample indices by
fpsample or by an independent float64 farthest-point sampling. The tests and
the testbench were written from the specification and the top's port list,
without reading the RTL of the units.

Top-level testbench
-------------------

``dv/fps/tb/tb_fps_top.sv`` holds the block and three behavioural models,
written as plain modules, tasks and package state so that Verilator can run
the same testbench. The file list is ``dv/fps/tb/tb_fps.f``, which includes
``rtl/ty_fps.f``. The register host is the shared AXI4-Lite host in
``dv/common``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - Host (``tb_fps_host``)
     - Runs the case's script on the register port and drives the reset.
       Each write presents AW and W together or either one first, after a
       random delay of 0 to 3 cycles, and the responses are taken after 0 to
       2 cycles. It waits for a job by polling ``STATUS.BUSY`` or by waiting
       for ``o_irq``, and then logs ``STATUS``, ``IRQ_STATUS``, the result
       registers and the eleven counters.
   * - Memory (``tb_fps_mem``)
     - AXI4 slave with a sparse image of 16-byte beats. The first R beat of a
       burst comes ``+lat_min`` to ``+lat_max`` cycles after its AR, and B
       comes ``+b_lat_min`` to ``+b_lat_max`` cycles after the last W beat.
       ``arready``, ``awready`` and ``wready`` drop at random (``+ar_bp``,
       ``+aw_bp``, ``+w_bp`` percent) and R beats have random gaps
       (``+r_gap``). An error response can be planned on a given read or
       write burst of the job, or on the burst that holds a given beat of
       the job. Everything in flight is dropped at reset.
   * - Port checks (``tb_fps_check``)
     - Concurrent assertions on both AXI interfaces. The register port's
       own properties (``dv/common/tb_axil_props.sv``, the same as in the
       other two blocks' testbenches) are bound to the AXI4-Lite slave.

The memory fails a test on any breach of the memory master's rules: a burst
that is not INCR, not of size 16 bytes, not ID 0, longer than 16 beats, off a
16-byte boundary or across 4 KiB, more than 8 reads or 8 writes outstanding,
W before its AW, a strobe that is not set, a misplaced ``wlast``, and a read
of an address outside the job's input. The port checks fail a test when a
valid or ready output or ``o_irq`` is high at any edge in reset (the first
edge of the first reset included), when a handshake of either interface
completes in a reset cycle, when ``rready`` or ``bready`` is low out of
reset, when a control output is unknown, and when AR, AW or W, or a register
response, is dropped or changed before it is taken. In the first cycle after
a reset they also require ``rready``, ``bready`` and the register port's
``arready`` high, and ``awready`` and ``wready`` high for a write half
presented in that cycle. Two checks follow ``STATUS`` reads at the cycle in
which the register is read: ``BUSY`` at 0 fails the test while an AR, AW or W
is presented or a burst waits for its data or response, and once a read has
shown phase ``DRAIN`` or ``BUSY`` at 0, a new AR or AW before the next
``START`` fails it. The host fails a test when a register write's ``bvalid`` does not rise
in the cycle after the write is taken, when an access presented in the first
cycle after a reset is not taken in that cycle, and when a response or read
value differs from the one the script expects. A cycle watchdog
(``+max_cycles``, 2,000,000 by default) ends a hung test as a failure.

Running the tests
-----------------

``make test-fps-top`` runs every test in ``dv/fps/tests/tests.txt``. You can
run a selection with ``python3 dv/fps/run_tests.py -j 2 -k NAME``. Each line
of the list gives a name, a case in ``dv/fps/tests/cases/``, a seed and the
memory's plusargs. A line that ends in ``# known[TARGET; TARGET]: REASON`` is
a known failure, judged as the Verification document's section Known
failures describes. The list holds no known failure.

Each test runs in three steps, in ``build/fps_tests/NAME``, from the random
start state that the Verification document's section Start state
describes:

#. ``dv/fps/gen_case.py`` builds the scene of every job, lays the points into
   the memory image with random filler after x, y and z, runs the model, and
   writes the host script, the image and the expected results.
#. The simulator runs ``tb_fps_top``. The log ends with ``SIM PASS`` or
   ``SIM FAIL`` and the reason. The testbench writes every register access,
   every burst and W beat with its cycle, and every interrupt edge.
#. ``dv/fps/check_case.py`` compares what was seen with the model and prints
   ``CHECK PASS`` or the errors, the first wrong record with its fields by
   name. It also prints a ``TARGET`` line for each measured target.

A test passes only with both verdicts. The runner prints each test's time and
the CPU time of the run.

Checks
------

For every job the checker compares the following with the model.

* Records. Every W beat must land on a record address of its job and hold the
  model's record bit for bit. No record is written twice. A job that is done
  writes every record and gets OKAY on every burst. A job that ends in the
  voxel pass or at START writes nothing. In ``VOXEL_SAMPLE`` mode every voxel
  record comes before the first sample record. A job that is cut by an error,
  an abort or a reset may leave any record unwritten, but each record it
  wrote must be the final one.
* Reads. Every read burst lies inside the job's input. A job that is done
  reads every input beat exactly once, and a BAD_JOB issues no burst.
* Registers. ``STATUS`` (without ``CLEARING``) holds the expected error code
  and ``ABORTED``, with ``BUSY`` and ``PHASE`` zero. ``IRQ_STATUS`` is DONE,
  ERROR or zero. The result registers hold V, T and SHORT for a job that is
  done and zero otherwise.
* Counters. ``CNT_POINTS``, ``CNT_RD_BEATS`` and ``CNT_WR_BEATS`` are exact for
  a job that is done. For a job that is cut, ``CNT_RD_BEATS`` and
  ``CNT_WR_BEATS`` equal the beats the memory moved, and ``CNT_POINTS`` lies
  in the model's bounds after ``VOXEL_FULL``. Phases a mode does not run count
  zero, a job that is done has no drain cycles, and the phase counters add up
  to no more than the job's cycles. A voxel job started after a reset waits in
  ``CLEAR`` until the 4,096-cycle clear ends, within 16 cycles. A voxel job
  that follows a voxel job waits, within 16 cycles, for the clear that starts
  when the earlier pass ends by completion, error or abort, at the earlier
  job's START plus its ``CNT_CLEAR_WAIT`` and ``CNT_READ``. A BAD_JOB leaves every counter at zero,
  and a job cut short counts at most N points.
* Phases. Every ``STATUS`` read while ``BUSY`` is set shows a phase of the
  job's mode, in the mode's order, and ``DRAIN`` only in a job that is cut. A
  planned write error must come back in its planned phase, found from the
  phase counters.
* Independent checks. For a job that is done, the voxel records must equal
  the NumPy grouping by unique key in count, first index and representative.
  The sample indices must equal fpsample's where its float32 distances are
  exact (per-axis span under 2,048 and distinct top two distances at every
  iteration), and the float64 FPS's indices and distances elsewhere.

A check that cannot run fails the test, for example when the model or the
independent checks cannot be imported, a log is missing, a planned abort or
reset finds the job already ended, a planned error is never given, or a race
never meets its cycle. The case generator refuses a case in which a job's
input overlaps the records of an earlier job, because the model would not see
the records the block wrote over it.

Two races are built from the interrupt, which rises two cycles after the
edge that sets ``IRQ_STATUS``. In race_w1c the host clears DONE with
back-to-back writes while a job ends, and the check requires that a write
taken in the cycle DONE is set leaves it set, in at least one job. In
abort_race a reference job gives the cycle in which the job ends as done, and
the same job then runs again with ABORT taken from three cycles before to two
cycles after that cycle. The memory answers with fixed delays, so the runs
take the same cycles, and the check requires the same interrupt cycle in
every run that ends as done. An ABORT taken before that cycle must abort the
job, and one taken in it or later must leave it done.

Writing a case
--------------

A case is a JSON file with a description and a list of steps, which run in
order after the first reset.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Fields
   * - ``job``
     - ``mode``, ``mean``, ``edge``, ``stride``, ``start`` (or ``random``),
       ``samples`` (or ``all``), ``count`` to override N, addresses to
       override the job's own regions, ``scene`` (or ``same`` for the last
       job's points), ``wait`` (``poll`` or ``irq``, alternating by default),
       ``targets``, ``after_clear`` and ``plan``
   * - ``reset``
     - ``cycles`` and ``first``, the register read in the first cycle after
       it. Every register is then read against its reset value
   * - ``reset_points``
     - ``job``, the fields of every job, and ``points``, one job for each,
       with ``port`` (``job_first``, ``ar``, ``r_mid``, ``aw``, ``w_mid``,
       ``b`` or ``reg``), ``delay_max`` and fields over ``job``. Each job is cut
       by a reset of 2 to 5 cycles, drawn here, at the first cycle in which its
       point holds after a delay of 0 to ``delay_max`` cycles that the
       testbench draws from the seed, while the host polls ``STATUS``
   * - ``regmap``, ``abort_idle``, ``race``, ``abort_race``, ``random``
     - The register map rules, ABORT while idle, the DONE race over several
       small jobs, the ABORT race at the end of a job, and jobs drawn at
       random
   * - ``wait``, ``read``, ``read_reset``
     - A pause, a register read, and a read a given number of cycles after
       the last reset

A scene is one of the Tychy-PTA generators (``sweep``, ``ground``,
``boxes``, ``cluster``) or ``uniform``, ``identical``, ``one_voxel``,
``corners``, ``random_voxels``, ``mean_halves``, ``collide`` (keys that share
both buckets, found in the kernel of the two bucket hashes), ``one_bank``
(keys in one bank of both choice tables) and ``list``. A
plan holds ``error`` (channel ``rd``, ``wr``, ``rd_beat`` or ``wr_beat``,
the burst or beat, the response), ``abort`` or ``reset`` (at a phase, after
a number of read or write beats, or in mid-burst), ``start_while_busy`` and
``write_while_busy``.

Test plan
---------

Every test below passed at commit e0e679e with the seed of the list, from a
random start state, except reset_random, which was added later (see What was
run).

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - Test
     - Covers
     - Status
   * - smoke
     - One job of each mode with backpressure on every channel
     - Pass
   * - regmap
     - Reset values, SLVERR and zero data at unmapped addresses, writes to
       read-only registers, CTRL reading zero, ignored address bits, byte
       strobes that leave out byte 0, a write and a read presented together,
       W1C of ERROR, the interrupt level against ``IRQ_ENABLE``, a START left
       out by the strobes, ABORT while idle, all again after a reset
     - Pass
   * - race_w1c
     - A write of one to ``IRQ_STATUS.DONE`` in the cycle DONE is set, which
       must leave it set. The check fails unless at least one write meets
       that cycle
     - Pass
   * - scene_sweep, scene_ground, scene_boxes, scene_clusters
     - VOXEL FIRST, VOXEL MEAN at 16-byte stride, VOXEL_SAMPLE and SAMPLE on
       the four scene kinds, with the voxel pass, finish and sampling targets
     - Pass
   * - big_frame
     - VOXEL_SAMPLE MEAN on a 120,000-point sweep, the only frame of that size
     - Pass
   * - big_full
     - The same sweep at E = 5, which ends with ``VOXEL_FULL``
     - Pass
   * - one_point, one_voxel, identical
     - N = 1 in each mode, every point in one voxel with a SHORT result, and
       identical points sampled to distinct indices at distance 0
     - Pass
   * - odd_count, full_sample, sample_rate
     - N = 31, 33 and 1,001, N = 16,384 with M = N, and the sampling rate at
       C = 1,024 and 16,384
     - Pass
   * - fps02
     - VOXEL_SAMPLE with S inside a voxel of 1,000 points and V much smaller
       than N
     - Pass
   * - corners, mean_halves
     - Voxels at the int16 corners with E = 0 and 15, and MEAN rounding at
       halves and with negative coordinates
     - Pass
   * - capacity, voxel_full, collide
     - 16,384 random voxels without ``VOXEL_FULL``, the 16,385th voxel, and
       a key that overflows both buckets and the stash, each followed by a
       clean job
     - Pass
   * - fps01
     - 1,048,575 points in one voxel in MEAN mode
     - Pass
   * - bad_job
     - Each job check, ``BUSY`` low five cycles after START, and misaligned
       addresses that the mode does not use
     - Pass
   * - start_busy
     - START and START with ABORT while BUSY, and job-register writes while
       BUSY, which answer SLVERR and change nothing
     - Pass
   * - abort_clear, abort_read, abort_finish, abort_sample, abort_flush,
       abort_drain
     - ABORT in each phase, in the voxel pass and in the load, and in the
       drain of a read error, where it does nothing
     - Pass
   * - abort_error
     - Read and write errors on bursts still outstanding when ABORT lands,
       reported beside ``ABORTED``
     - Pass
   * - read_error, write_error, write_exokay
     - SLVERR, DECERR and EXOKAY on reads in the voxel pass and in the load,
       and on writes in the finish pass, in sampling and in the flush, each
       followed by a clean job
     - Pass
   * - vox_stall
     - Every key in one bank of both choice tables, so the voxel pass loses
       cycles to meets on the hash table's RAM ports
     - Pass
   * - back_to_back
     - Ten jobs back to back over all nine pairs of modes, at strides 8 and
       16, FIRST and MEAN
     - Pass
   * - high_address
     - Arrays at the top and bottom of the 40-bit space and across bit 32 and
       bit 39, and START written together with ABORT while idle, which starts
       the job
     - Pass
   * - abort_race
     - ABORT taken before, in and after the cycle in which a SAMPLE and a
       VOXEL_SAMPLE job end as done
     - Pass
   * - random_a, random_b, random_c
     - Twelve jobs each with mode, representative, edge, stride, scene, N, S
       and M drawn from the seed, under three memory profiles
     - Pass
   * - random_plans_a, random_plans_b
     - Sixteen random jobs each, most with an abort, a reset or a read error
       at a random read beat, or a write error on a random record
     - Pass
   * - irq_sticky
     - ``IRQ_STATUS`` left alone by START, so DONE and ERROR of earlier jobs
       stay set, and ``o_irq`` low in every job run with ``IRQ_ENABLE`` at
       zero
     - Pass
   * - clear_wait
     - A voxel job right after reset and after a reset between jobs, which
       wait for the clear, jobs started while the clear after a voxel pass
       runs, and one after it ends, which waits zero cycles
     - Pass
   * - reset_idle
     - Resets alone, each followed by a register access in the first cycle
       after it, and ``CLEARING`` read 16 cycles before and after the end of
       the clear that follows a reset, also after a reset that cuts a clear
     - Pass
   * - reset_read, reset_voxel, reset_sample, reset_burst
     - Resets in mid-read of the voxel pass and of the load, in mid voxel
       pass, in mid-sampling and in mid-burst, each followed by an access in
       the first cycle after it and by a job on the same points
     - Pass
   * - reset_random
     - Seven jobs cut by resets at the first read of a voxel job, an AR
       waiting, a read burst half received, an AW waiting, a write burst half
       sent, a response arriving and a register access in flight, each after
       a delay drawn from the seed, with the reset values read from the first
       cycle after it, then a VOXEL_SAMPLE job on the same points
     - Pass

Targets
-------

The targets are the specification's Performance figures, measured from the
counters by ``make test-fps-top``. A missed target fails its test.

.. list-table::
   :header-rows: 1
   :widths: 16 34 24 26

   * - Figure
     - Measured as
     - Test
     - Measured at 033c39c
   * - Voxel pass
     - N / ``CNT_READ`` at 8-byte stride, reads answered within 64 cycles,
       at least 0.95
     - scene_sweep, big_frame
     - 0.990 and 0.997
   * - Finish
     - ``CNT_FINISH`` at most V + 64, writes answered within 64 cycles
     - scene_sweep, big_frame, capacity
     - V + 24 in each
   * - Sampling
     - ``CNT_SAMPLE`` / T at most ceil(C / 32) + 16
     - scene_boxes, scene_clusters, big_frame, sample_rate, full_sample
     - 40.96 against 48 at C = 1,024, 519.99 and 520.97 against 528 at
       C = 16,384
   * - Capacity
     - 16,384 random voxels end as done
     - capacity
     - Met

What was run
------------

The whole list was run with ``python3 dv/fps/run_tests.py -j 2`` in a clean
clone of commit e0e679e. All 50 tests passed in 262 s of wall time on a
shared machine, with 6.6 minutes of CPU time in simulation, 1.2 in the checks
and 0.8 in case generation. Case generation is done once and then taken from
``build/cases``.

With the reset, handshake and drain checks of Port checks and the test
reset_random added, the whole list (51 tests) passed with the same command
on a heavily loaded machine, in 986 s of wall time and 6.1 minutes of CPU
time in simulation. reset_random also passed under Verilator with
``python3 dv/coverage/run_coverage.py --block fps -k '^reset_random$'``,
which runs it alone and so reports the coverage targets as missed. In the
CI run of commit 033c39c, after the unit outputs were registered, all 51
tests passed with 5.8 minutes of CPU time in simulation, 1.3 in the checks
and 1.0 in case generation.

Five tests (smoke, regmap, reset_idle, back_to_back and abort_race) also
passed from unknown start values, with ``python3 dv/fps/run_tests.py -j 2
--x-start`` on the same clone.

The same testbench runs under Verilator with assertions on in ``make
coverage``, which the Coverage guide reports. The runs above include neither
that coverage, nor the gate-level runs of the synthesized netlist, nor the
mutants. The repository holds no run that feeds the checker a changed
record. The mutants whose test is a top-level test (smoke, scene_sweep and
fps02 in the Tychy-FPS table of Mutation testing) show the checks failing on
faulty RTL.

Readings of the specification
-----------------------------

A job enters ``DRAIN`` with no latency stated after the error response or
the ``ABORT`` write, so the rule that the drain issues no new AR or AW is
checked from the first ``STATUS`` read that shows the drain.

The rule that an AW is issued only when every beat of its burst is ready
inside the block cannot be seen at the ports, so no check stands for it
beyond the order of AW and W.

Known issues
------------

No test of the list failed at commit e0e679e. The known issues of the block
are given in the Known issues of the Tychy-FPS section of the README.

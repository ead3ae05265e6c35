Verification
============

The block is verified against the specification by a NumPy transaction-level
model and by unit testbenches for the hardest units. The model and the
top-level tests were written from the specification alone. Expected values
come from the model, from SciPy's cKDTree for the nearest-neighbor sets, and
from float64 arithmetic for the attention outputs, never from the design.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` holds the block, an AXI4 memory model and an AXI4-Lite
host model. The host runs the test's script through the register port
driver that Tychy-LHR uses too (``dv/common/tb_axil_host.sv``). Each write
presents AW and W together or either one first, each after a random delay
of 0 to 3 cycles, ``bready`` and ``rready`` follow by 0 to 2 cycles, and an
access in the first cycle after a reset must be taken in that cycle. The
memory model gives random read latency, responses out of
order across IDs and interleaved beat by beat, random backpressure on every
channel, error responses in address ranges that the host script sets, and
drops every outstanding transaction on a reset. On request it also holds W
or AW ready low for a set number of cycles once a set number of record
bursts has been taken. Protocol checks cover both interfaces: no burst
crosses 4 KiB, lengths and sizes are legal, payloads are held until
accepted, W bursts are never paused once started, every valid and ready
output of the block is low at every rising edge in reset, and no handshake
of either interface completes in a reset cycle. In the first cycle after a
reset the register port's ``arready`` must be high, a write half presented
in that cycle must be taken, and ``rready`` and ``bready`` must be high. A
status write's AW (ID 0) must not be presented while a read lacks its last
beat or a write of another ID lacks its response. A cycle watchdog ends a hung test. The memory model also logs the
record write responses counted so far at every status write and reset, and
for each build the cycle of its first point read, its last slot map write
before the first rank read, and that rank read. The host can wait until a
given number of output records are open, for example to abort with records
in flight.

A reset trigger watches the memory ports and resets the block in the cycle
that a condition first holds. The reset is driven at the falling edge of
that cycle, so the block samples it at the next rising edge and the memory
takes nothing from that cycle. The conditions are the following.

- Fills: at least a given number of fill IDs (16 to 31) with a read burst
  open, while an output record is in flight (a record AW without its B, or
  a W burst that has started).
- Write stall: a record W beat or AW has waited on ready for at least a
  given number of cycles.
- Status write: the AW of a given address is presented.

Each condition can also wait until a given number of record AWs has been
taken. A condition that is not reached within the job's cycle budget fails
the test.

The host's ``reset_pick`` command aims a reset at a point of the running
job instead, no earlier than a delay of 0 to a given number of cycles that
the host draws from the seed. The points are the first cycle of the job's
first data read (the AR after the descriptor fetch), an AR presented, an R
beat of a burst that has already delivered one, an AW presented, a W burst
part sent, a B presented, and a register access in flight. RING_HEAD is
polled meanwhile, so most of these resets also cut a register access. The
test fails when the job presents its status write before the point.

A test is a case file in ``dv/tests/cases/`` with a seed and a memory profile
in ``dv/tests/tests.txt``. ``dv/run_tests.py`` runs each one in three steps:

#. ``dv/model/gen_case.py`` generates the scene, the memory image and the
   host script from the case and the seed.
#. The simulator runs ``tb_top`` on them and dumps the memory regions the
   checker needs.
#. ``dv/model/check_case.py`` compares every dumped word, register read and
   status word with the model and prints one line per check.

You run a subset with ``python3 dv/run_tests.py -k PATTERN``.

Known failures
--------------

A test that fails for a reason not yet fixed stays in ``dv/tests/tests.txt``
with the check lines it fails and its reason, for example::

   accuracy  accuracy  42 +lat_min=1 +lat_max=10 # known[attn_k16_max_ulp; attn_k32_max_ulp]: REASON

A name in the brackets is the name of one check line: the word after
``TARGET``, or the text between ``PASS`` or ``FAIL`` and the first colon.
The Tychy-LHR and Tychy-FPS lists use the same form, but their checkers
print every failed check other than a target as an ``ERROR`` line with no
stable name, so only ``TARGET`` lines (the text before ``: measured``) can be
named there, and any ``ERROR`` line fails the test. The
runner reports the test as KNOWN-FAIL, which does not fail the run, only when
all of these hold:

- The simulation ended with ``SIM PASS`` and exit status 0, so there was no
  time-out, watchdog, assertion failure or simulator error.
- The checker ran to its closing ``CHECK FAIL N errors`` line, every verdict
  line parsed, and N equals the number of failed lines it printed.
- Every named line was printed and failed, and no other line failed.

Anything else is a FAIL, and the run exits non-zero. The lines ``checker``,
``inputs``, ``simulation`` and ``sim.log`` cannot be named, because they say
that the check could not run. A checker that cannot import its packages or
read its inputs prints ``FAIL checker``. A known test that passes every check
is reported as KNOWN-PASS and fails the run, as does a named line that passes
while the others fail. The known-issues list must hold a true line and a
reason for each issue, so the change that fixes a test also removes or
narrows its listing. The tests listed as known failures, and why they fail,
are given in the Known issues of the README.

Unit tests list known failures in the ``KNOWN`` table of
``dv/unit/run_units.py``, with the start of each ``FAIL`` line the testbench
may print. A listed unit runs with ``SIM_MAX_ERRORS=1``, so the simulation
stops at its first error, and the failure is accepted only when the
testbench's closing ``TOP: FAIL`` error is reached and every other ``FAIL``
line starts with a named line. The table is empty. The coverage run judges
known failures the same way and merges no failed run.

Start state
-----------

Every top-level test, unit test and formal harness simulation of the three
blocks starts the design's flops and memories from random two-state values,
drawn from the test's own seed, so a failing run repeats exactly. The
testbench itself stays in four states. The runners name the design modules
of each testbench (``ty_pta_top``, ``ty_lhr_top`` or ``ty_fps_top`` at the
top level), and everything below them starts random. Give ``--x-start`` to a
test runner (``dv/run_tests.py``, ``dv/unit/run_units.py``, or their
Tychy-LHR and Tychy-FPS forms) to start the design from unknown values
instead. The coverage run also starts from
random values drawn from each test's seed, in the testbench as well as in the
design.

No test of the suite checks the start values themselves. A probe that
printed the unreset register ``u_out.scale_exp_r`` and word 0 of every RAM
at time 1 was run once, on seeds 26 and 27, and is not kept in the
repository.

Control state must be reset, and no logic may depend on a start value. The
RAM wrappers check that no enabled access has an address out of range, and
they have no reset, so the FIFOs on them hold their reads off during reset.

Gate level
----------

Two make targets run the whole design's synthesized netlist (from
``make synth``) with the PDK's standard-cell models and the project's macro
models, with zero delay and from unknown values. They are not part of CI.

``make gate-test`` runs one top-level test (``attn_k8_single_page`` unless
``GATE_TEST`` names another) through the same testbench, memory dumps and
model checks as the RTL. A test with parameters other than the defaults
cannot run, because the netlist is synthesized with BIAS_EN = 1 and
RADIUS_EN = 1. The results go to ``build/gate/``.

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv``. It holds reset for 8
cycles and fails when any control output (every valid and ready of both
interfaces, and ``o_irq``) is unknown or high in the last reset cycle, or
unknown in any of the 64 idle cycles after reset. It then reads ``ID`` and
checks the value.

The last runs of both targets are given in the Results section of
Synthesis and layout. They were made on netlists of RTL from before the RAM
wrappers held their read data, and neither target has run on the current
RTL. Only ``attn_k8_single_page`` has run on a netlist, and no netlist has
run with timing.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Object
     - Check
   * - Build outputs
     - Slot map and coordinate blocks word for word, areas that must stay
       untouched, status words, TABLE_OCCUPANCY
   * - Selected points
     - Equal to the model's exact kNN over the 27-voxel candidates with index
       tie-break, and equal to cKDTree's result whenever the k-th distance is
       within one voxel edge
   * - Weights
     - Each head's weight sum within k of 2^16, or 0 when nothing is selected
   * - Records
     - Exactly one record per query, in order, header fields and flags, index
       padding, nothing written past the job's count
   * - Outputs
     - Within one BF16 ulp plus the weight rounding of the spec-exact weight
       model. The share within 1 ulp of float64 is printed with every miss
   * - Ring
     - RING_HEAD, STATUS, IRQ_STATUS, ERR_INFO and ERR_HEAD as the model's
       ring says, and no write after an error status
   * - Record responses
     - Status word 25 and PERF_QUERIES of an attention job against the record
       write responses that the memory model counted for that job, OKAY or
       not. The model counts them from one status write or reset to the next
   * - Memory of a dump_all case
     - The whole memory against the initial image. Only the outputs that the
       model's outcomes allow may change
   * - Memory after a reset
     - The whole memory, dumped right after a reset under traffic, against
       the table of the Reset section of the interface specification. Every
       beat outside the interrupted job's outputs equals the initial image
       with the outputs of the builds completed before the reset. Each
       record beat of an interrupted attention job holds its old contents or
       the contents that the job writes when it runs again, whose header
       fields and index lists must also match the model. Each slot map word
       of an interrupted build holds its old value, the model's rank or the
       model's slot, and each coordinate record its old or final contents.
       The interrupted descriptor's status words keep their old, nonzero
       marker values

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Descriptor ring
     - ring_multi, ring_doorbell, ring_regs, ring_enable, ring_perf_clear
       (PERF_CLEAR zeroes every performance counter, and the other CTRL
       bits leave them counting)
   * - WAIT barrier
     - ring_wait (release before and after the fetch, two in a row, over
       several laps of a two-entry ring)
   * - Validation and errors
     - ring_invalid (every invalid descriptor and legal values at the
       limits), ring_invalid_slow (the same with slow reads, so that page
       fetches come before the bias check fails), ring_no_table, build_table_full, build_pool_full,
       build_bus_errors (one per pass), ring_status_slverr
   * - Abort and resume
     - ring_abort, build_abort_count, build_abort_walk, build_abort_place,
       ring_resume
   * - Reset
     - ring_reset (in the middle of a build) and ring_reset_write (while
       idle), each followed by a register access in the first cycle after
       reset. In an attention job: reset_fills (at least 8 fill IDs open and
       a record in flight, after 80 records, with 200 to 700 cycles of read
       latency), reset_backpressure (W ready held low for 3,000 cycles after
       60 records, reset after 600 cycles of waiting) and reset_status_write
       (in the cycle the status write's AW is first presented). In a build:
       reset_build (14,000 cycles after the doorbell, in the placement pass
       of this scene). Each of these four presents a register write and a
       read together in the first cycle after reset, expects the write to be
       taken in that cycle and the read to be answered after the write's B
       with the value the write left, reads every register,
       compares memory with the reset rule, then runs the build and the
       attention job again and checks them against the model. ring_reset
       does not compare memory with the rule. reset_random resets a build at
       its first point read and six attention jobs at ``reset_pick`` points
       (an R burst half received, an AR, an AW, a W burst half sent, a B,
       a register access), each after a delay drawn from the seed, compares
       memory with the reset rule after each, presents a write and a read in
       the first cycle after each, rebuilds, and checks the last build and
       attention job against the model. With these checks the whole list passed
       (76 tests, and the 8 known failures failed only on their named lines),
       and reset_random also passed under Verilator with
       ``python3 dv/coverage/run_coverage.py --block pta -k '^reset_random$'``
   * - Build job
     - build_sweep, build_ground, build_boxes, build_cluster (above 4 GiB),
       build_edges (every edge exponent and the limit coordinates),
       build_hash_stash, build_insert_rate, build_large, build_sweep_slow
       (the sweep with slow, out-of-order reads and backpressure on every
       channel)
   * - Attention job
     - attn_k8_single_page, attn_k8_slow, attn_k16, attn_k32, attn_shapes,
       attn_isolated, attn_equal, attn_grid_edge, attn_cap, attn_dominant,
       attn_near_equal, attn_two_kv, attn_split, attn_radius
   * - Reduced builds
     - attn_no_bias (BIAS_EN = 0), attn_no_radius (RADIUS_EN = 0),
       attn_minimal (both 0)
   * - Targets
     - target_rate (lidar sweep) and target_rate_sweep, target_rate_ground,
       target_rate_boxes, target_rate_cluster, target_rate_cluster_all,
       target_rate_sparse for the query rate and page fetches at k = 16. target_mac (ground plane) and
       target_mac_sweep, target_mac_ground, target_mac_boxes,
       target_mac_cluster for MAC lane use at k = 32. accuracy (boxes) and
       accuracy_sweep, accuracy_ground, accuracy_boxes, accuracy_cluster for
       the share of outputs within 1 ulp
   * - Capped and uncapped queries on one page (DR-05)
     - attn_shared_page (slow, out-of-order reads), attn_shared_page_fast
   * - Build job, Passes: page count of a large voxel
     - build_pool_pile: 65,535 points in voxel (0, 0, 0) at edge exponent 15
       and a pool of 1 page end with POOL_FULL, the status words of a failed
       build, ranks in the slot map and no other write anywhere in memory
   * - Build job, Passes: page count of a large voxel
     - build_pile_exact: the same voxel with a pool of exactly 8,192 pages
       completes, reports 8,192 pages and writes only its slot map and
       coordinate records
   * - Build job, Hash placement: capacity on a wall
     - build_wall_x: a wall along x of 200 x 12 voxels at edge exponent 8,
       one point a voxel, places all 2,400 voxels, word for word
   * - Build job, Hash placement: capacity on a wall
     - build_wall_wide: a wall of 400 x 20 voxels at edge exponent 7 (the
       same wall length, since 400 voxels do not fit the int16 range at edge
       exponent 8) places all 8,000 voxels
   * - Build job, Hash placement: capacity on a surface
     - build_box_shell: the shell of a box of voxels 0 to 39 on each axis
       places all 9,128 voxels
   * - Build job, Hash placement: capacity on a solid
     - build_cube_solid: a solid cube of voxels 0 to 19 on each axis places
       all 8,000 voxels
   * - Build job, Hash placement: capacity on a plane
     - build_plane_z0: 64 x 64 voxels in the layers z = -1 and 0 (8,192
       voxels) place word for word
   * - Build job, Hash placement: capacity on random keys
     - build_random_half: 8,192 random distinct voxels place word for word
   * - Build job, Hash placement: capacity on a facade
     - build_facade_yz: a square facade facing the x axis, voxels (0, vy, vz)
       with vy from -30 to 55 and vz from 100 to 185 at edge exponent 0, one
       point a voxel in y then z order (7,396 voxels, 45 % of the entries),
       must place every voxel, word for word as the model
   * - Status words of a failed build
     - build_table_full, ring_no_table and build_facade_yz compare words 25
       to 27 after TABLE_FULL exactly (0, the voxels placed before the
       failing point, 0). build_bus_errors checks them after a bus error in
       each pass. After one in the count pass, word 27 must be 0 and word 26
       must lie between the voxels of the points whose slot map words were
       written and the model's voxels. After one in the placement pass, both
       words equal the model's voxels and pages. build_abort_count,
       build_abort_walk, build_abort_place and ring_abort bound word 26 the
       same way after ABORTED, with word 27 either 0 or the model's total,
       once slot map words show that the build had started. Word 25 must be 0
       after every failed build that has started
   * - Build job, Passes: one insert a cycle
     - build_count_line: the count pass of a vertical line of 1,024 voxels
       (0, 0, z) at edge exponent 0, memory answering in one cycle, within
       the count pass budget of Target measurements
   * - Build job, Passes: one insert a cycle
     - build_count_random: the same on 9,000 random distinct voxels
   * - Status words and PERF_QUERIES of an attention job
     - attn_flush_records: 24 queries (k = 8, C = 4, H = 1), write responses
       200 cycles after each burst, SLVERR on the third record. Word 25 and
       the PERF_QUERIES increase equal the record responses of the job
   * - Status words and PERF_QUERIES of an attention job
     - attn_abort_records: ABORT once 4 records are open, with the same
       memory. Word 25 and PERF_QUERIES equal the record responses of the job
   * - Performance: page fetches on a plane at z = 0
     - target_rate_plane_z0: query rate and page fetches at k = 16, C = 64 on
       a ground plane that crosses z = 0

Target measurements
-------------------

Each target test builds one scene, clears the performance counters and runs
one attention job, then reads the counters over the register port. The
figures are taken from them and from the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Computed as
   * - Cycles a query
     - ``PERF_BUSY / PERF_QUERIES``, with ``PERF_QUERIES`` equal to the
       job's query count. target_rate and target_mac use the host's cycle
       marks around the job instead
   * - Page fetches a distinct page
     - ``PERF_PAGE_FETCH`` over the pages that the model's candidate lists
       touch
   * - MAC lane use
     - ``PERF_MAC_BUSY / PERF_BUSY``
   * - Count pass cycles
     - From the first point read (AR of ID 1) to the last slot map write before
       the first rank read (AR of ID 2), at the bus, against N + 64 cycles, of
       which 64 allow for the pipeline's latency

Every scene is thinned to at most 8 points a voxel, and its queries are
sorted by Morton code. The checker prints from the model, never from the
design, the histogram of points per voxel, the histogram of candidates per
query, the share of queries with 216 candidates, the number of voxel groups,
and a read floor. The read floor is the number of read beats a query that the
job needs when every distinct page is fetched exactly once, at four beats a
point plus its coordinate beats, and the query and Q row beats. Because the
master reads one beat a cycle, a workload whose floor is above 16 cannot meet
the rate target.

.. list-table:: Target scenes
   :header-rows: 1
   :widths: 18 52 30

   * - Scene
     - Contents
     - Queries
   * - sweep
     - 24 lidar rings of 3,000 points, edge exponent 6
     - every point (rate), 1,500 (MAC)
   * - ground
     - 3,000 points on 800 x 800 units, edge exponent 5
     - every point (rate), 1,500 (MAC)
   * - boxes
     - faces of six boxes, 3,000 points, edge exponent 6
     - every point (rate), 1,500 (MAC)
   * - cluster
     - two cubes of 8 x 8 x 8 voxels filled at about 20 points a voxel and
       thinned, so every voxel holds 8 points, edge exponent 5
     - 3,456 points in the interior voxels, which see 27 full voxels
   * - cluster_all
     - the cluster scene
     - every point (8,190), so border voxels see fewer than 27 full voxels
   * - sparse
     - ground plane of 5,000 points on 1,000 x 1,000 units
     - 1,200, one for every four points
   * - plane_z0
     - 45 x 45 points 100 units apart from -2,200, z within 20 units of 0,
       edge exponent 8, so the plane lies in the voxel layers z = -1 and 0
     - every point (2,025)

A scene check fails the test when a voxel holds more than 8 points, or when
fewer than 90 % of the cluster queries have 216 candidates. The accuracy
tests print the share of outputs within 1 BF16 ulp of the float64 reference,
the largest error, and how many of the misses the spec-exact weight model
does not share.

attn_shared_page builds a 40-point voxel whose neighbors before offset 7 bring
its candidates to 253, and a 7-point voxel at offset 7. The first queries, in
the 40-point voxel, keep 3 points of that page. The later queries sit two
voxels away in x, see only that page and select all 7 of its points. The
checker confirms this pairing from the model before it compares the records.

Cover points
------------

``dv/tb/tb_cover.sv`` binds these cover points into the top level. The
coverage run (make coverage) fails when any of them is never hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - c_build_job, c_attn_job
     - A build job and an attention job start
   * - c_interrupt, c_error_flush
     - The interrupt rises, an error flushes the units
   * - c_abort_busy, c_resume_halted
     - ABORT during a job, RESUME of a halted ring
   * - c_status_write_failed
     - A status write gets an error response
   * - c_register_slverr
     - A register read answers SLVERR
   * - c_table_full, c_pool_full, c_insert_stall
     - TABLE_FULL, POOL_FULL, a hash request refused for a cycle
   * - c_capped_query, c_mac_busy
     - A query cut at 256 candidates, the MAC lanes at work
   * - c_full_page_fill, c_longest_record
     - A 32-beat page fill, a 7-beat record (k = 32, C = 64)
   * - c_read_interleaved, c_write_stalled
     - Read bursts of two IDs interleaved, W backpressure
   * - c_read_error, c_write_error
     - Error responses on R and B
   * - c_reset_after_run
     - A reset after the block has run
   * - c_reset_fills_outstanding
     - A reset while at least 8 fill IDs have a read burst open and a record
       is in flight
   * - c_reset_write_backpressure
     - A reset after a record write has waited on ready for 256 cycles
   * - c_reset_status_write
     - A reset in the cycle the status write's AW is first presented

Unit testbenches
----------------

``dv/unit/run_units.py`` runs the unit testbenches. Each has its own
reference written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - What the testbench does
   * - ty_hash
     - Adversarial insert streams, every entry and count against a
       reference of the placement rules, the walk, place lookups and the
       expansion's page lists, insert and expansion rates
   * - ty_kvc
     - Random groups and selections against a memory model with long and
       out-of-order latency, flush and reset in mid-traffic, fills during
       k = 32 gathers. kvc_dr01 plants the DR-01 fault on a copy, runs it
       with the seeds of the three cache runs (1, 7 and 11) and expects
       corrupted rows in at least one of them
   * - ty_topk
     - Random blocks at k = 8, 16 and 32 against a NumPy sort, with ties,
       fewer than k valid keys and queries of up to 30 blocks, output
       backpressure, flushes in mid-query and k changing between jobs. Runs
       with the input always valid and the outputs always ready fail when
       they exceed B + 2 cycles a query
   * - ty_attn, FP units
     - Random queries against a float64 reference for every (C, H) pair.
       Exp and reciprocal over their input range against float64
   * - ty_out
     - BF16 conversion against ml_dtypes, record layout
   * - ty_build, ty_qry
     - Stand-ins for the hash table and memory, slot map and records word
       for word
   * - ty_axi_rd, ty_axi_wr
     - Random clients against a random-latency memory with out-of-order
       responses and flushes
   * - ty_cmd, ty_regs
     - Directed register and ring sequences with stub units
   * - ty_cmd with ty_out and both masters
     - Attention jobs of 24 records whose write responses come 200 cycles
       after each burst, with SLVERR on the third record and with ABORT
       while records are in flight. Status word 25 and the rise of
       PERF_QUERIES must equal the record responses that the memory sent
   * - RAM wrapper, RAM FIFO
     - Macro tiling against a reference array, ordering under random rates.
       ram_hold checks that single-port and two-port wrappers over the
       macro models hold their read data through idle cycles and writes

Formal
------

SymbiYosys proves the units where simulation most easily misses a fault:
ordering, exclusive ownership of cache slots, and nothing lost or duplicated
on the memory master. Each proof runs on a harness in ``dv/formal`` that
wraps one unit, drives it from free inputs and keeps its own reference of
what the unit must do. Every property is also written as concurrent SVA, and
a harness testbench runs it in the simulator under random legal traffic,
which also checks the proof's assumptions against that traffic.
The Formal proofs guide lists each property, its meaning and its
assumptions.

You run the proofs and the harness simulations with ``make formal``. A
check passes only on a decided proof or a passing simulation. An undecided
proof, a counterexample, a tool error or a check that runs past its limit of
480 s fails the target. The script writes reduced copies of the package to
``build/formal/gen``: 4 or 8 slots for the cache proofs and 16-bit data for
the write master's counting proof.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Check
     - Unit and properties
     - Result
   * - ``fifo4``, ``fifo3``, ``skid``
     - ``ty_fifo`` at depths 4 and 3 and ``ty_skid``: order, occupancy,
       ready and valid, hold
     - Proved, unbounded
   * - ``cmd``, ``cmd_ready_early``
     - ``ty_cmd``: WAIT barrier, one job at a time, one status write a
       descriptor after the drain, quiet halt, head step
     - Proved, unbounded
   * - ``axi_rd``
     - ``ty_axi_rd``: R beats routed by ID range to the issuing client, a
       tracked burst's AR and beats in order and delivered once, no AR across
       4 KiB, AR held until accepted, ``o_idle`` against outstanding bursts
     - Proved, unbounded (k-induction)
   * - ``axi_wr_order``
     - ``ty_axi_wr``: a tracked burst's AW after all its beats, in order,
       W beats in order with WLAST on the last
     - Bounded, depth 11
   * - ``axi_wr_account``
     - ``ty_axi_wr``: no AW or W without its burst, W never idle while owed,
       pending, idle and B routing against accepted bursts
     - Bounded, depth 12
   * - ``axi_wr_count``
     - ``ty_axi_wr`` with 16-bit data: no AW without its burst, pending, idle
       and B routing against accepted bursts
     - Proved, unbounded (k-induction)
   * - ``kvc_tags``
     - ``ty_kvc_tags`` with ``ty_kvc_lru``, 4 slots: a victim has no pin and
       no fill in flight, two lanes never take one victim, a hit names the
       slot that holds its page, a released slot is appended exactly once
     - Proved, unbounded (k-induction), 4 slots
   * - ``lru``, ``lru_8``
     - ``ty_kvc_lru``: an offered victim is never pinned, free slots are
       exactly the unpinned ones, the list is one ring of the linked slots
     - Proved, unbounded at 4 slots. Bounded, depth 10, at 8 slots
   * - ``axil``
     - ``ty_axil_slave``, shared with Tychy-LHR: nothing taken in reset,
       responses held until taken, exactly one response a request, a write
       to the register file once and only with both halves in, an idle
       slave ready
     - Proved, unbounded (abc pdr)
   * - ``sel_store``
     - ``ty_fifo`` at the depth of the cache's selection store (11): from
       reset, both indices stay inside the entries and the count never
       passes 11. This backs the don't care of the cache's proof by
       hierarchy
     - Proved, unbounded (k-induction)
   * - ``sim_*``
     - The eight Tychy-PTA harness testbenches, 20,000 to 40,000 cycles each
       with a reset in mid-traffic
     - Pass

The properties of the AXI4-Lite slave also run in every top-level test of
the three blocks, because their top-level testbenches bind
``dv/common/tb_axil_props.sv`` to every instance of ``ty_axil_slave``.
With the slave's AW address not held (A02 of ``dv/mutants/axil_faults.txt``),
``ring_regs`` failed on ``p_write_due`` and ``s_write_due``.

The write master's ordering and W-channel proofs are bounded because neither
PDR nor k-induction with invariants on its buffer layout finished within the
time limit. The harness simulation covers its longer bursts. The cache proofs
are unbounded only at 4 slots.

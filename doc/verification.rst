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
host model. The memory model gives random read latency, responses out of
order across IDs and interleaved beat by beat, random backpressure on every
channel, error responses in address ranges that the host script sets, and
drops every outstanding transaction on a reset. Protocol checks cover both
interfaces: no burst crosses 4 KiB, lengths and sizes are legal, payloads are
held until accepted, W bursts are never paused once started, and every valid
and ready output of the block is low in reset. A cycle watchdog ends a hung
test.

A test is a case file in ``dv/tests/cases/`` with a seed and a memory profile
in ``dv/tests/tests.txt``. ``dv/run_tests.py`` runs each one in three steps:

#. ``dv/model/gen_case.py`` generates the scene, the memory image and the
   host script from the case and the seed.
#. The simulator runs ``tb_top`` on them and dumps the memory regions the
   checker needs.
#. ``dv/model/check_case.py`` compares every dumped word, register read and
   status word with the model and prints one line per check.

You run a subset with ``python3 dv/run_tests.py -k PATTERN``.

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

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Descriptor ring
     - ring_multi, ring_doorbell, ring_regs, ring_enable
   * - WAIT barrier
     - ring_wait (release before and after the fetch, two in a row, over
       several laps of a two-entry ring)
   * - Validation and errors
     - ring_invalid (every invalid descriptor and legal values at the
       limits), ring_no_table, build_table_full, build_pool_full,
       build_bus_errors (one per pass), ring_status_slverr
   * - Abort and resume
     - ring_abort, build_abort_count, build_abort_walk, build_abort_place,
       ring_resume
   * - Reset
     - ring_reset (in the middle of a build), ring_reset_write, each followed
       by a register access in the first cycle after reset
   * - Build job
     - build_sweep, build_ground, build_boxes, build_cluster (above 4 GiB),
       build_edges (every edge exponent and the limit coordinates),
       build_hash_stash, build_insert_rate, build_large
   * - Attention job
     - attn_k8_single_page, attn_k8_slow, attn_k16, attn_k32, attn_shapes,
       attn_isolated, attn_equal, attn_grid_edge, attn_cap, attn_dominant,
       attn_near_equal, attn_two_kv, attn_split, attn_radius
   * - Reduced builds
     - attn_no_bias (BIAS_EN = 0), attn_no_radius (RADIUS_EN = 0),
       attn_minimal (both 0)
   * - Targets
     - target_rate, target_mac, accuracy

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
       k = 32 gathers. kvc_dr01 plants the DR-01 fault on a copy and expects
       corrupted rows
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
   * - RAM wrapper, RAM FIFO
     - Macro tiling against a reference array, ordering under random rates

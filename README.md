# Tychy-PTA

Tychy-PTA is a k-nearest-neighbor point-transformer attention engine for
automotive lidar, written in SystemVerilog. A build job hashes a frame's
points into voxels and lays out 8-point KV pages in external memory. An
attention job gathers each query's 27 neighboring voxels, selects the exact k
nearest points and computes multi-head attention with 256 INT8 MAC lanes,
writing one BF16 record per query. The block has an AXI4-Lite register port,
a descriptor ring with an interrupt, and one 256-bit AXI4 master. It targets
ASAP7 at 384 MHz with one clock.

```
 AXI4-Lite --> ty_regs <--> ty_cmd --------------------------+ job start, config, flush
                  | o_irq      | descriptors, status           |
                               v                               v
                        ty_axi_rd / ty_axi_wr <------ read and write clients of every unit
                               (one 256-bit AXI4 master)
 build:   ty_build --> ty_hash (insert, allocation walk, placement lookup)
 attend:  ty_qry --> ty_hash (27-neighbor expansion, voxel groups)
              --> ty_kvc (tags, pins, fills, coordinate store, KV banks)
              --> ty_dist (16 lanes) --> ty_topk (bitonic sort and merge) --> ty_kvc gather
              --> ty_attn (256 MAC lanes, four-pass softmax) --> ty_out (BF16 records)
```

## Features

- Descriptor ring with free-running head, tail and release counts, the WAIT
  barrier between a build and its attention jobs, validation, error codes,
  status write-back, halt and resume, done and error interrupts.
- Build job: arithmetic-shift quantization with an edge exponent of 0 to 15,
  a 16,384-entry hash table of two-choice 4-way buckets with a 16-entry
  stash, one insert a cycle, contiguous page runs from an allocation walk,
  slot map and coordinate blocks.
- Attention job: 27-neighbor expansion with the 256-candidate cap, a
  128-page KV cache with 16 outstanding fills, 16 distance lanes, a bitonic
  top-k selector for k of 8, 16 or 32, attention over up to 64 channels in
  1 to 8 heads, an optional relative-position bias and radius mask, and BF16
  records in query order.
- Builds without the bias (BIAS_EN = 0), the radius mask (RADIUS_EN = 0) or
  both lint and pass their tests.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, registers, descriptors, memory layouts, numerics |
| doc/design_review.rst | Failing cases found in review, their fixes and the tests that cover them |
| doc/verification.rst | Testbench, checks and test plan |
| syn/README.rst | Synthesis and layout runs |
| sw/ty_pta_regs.h | Register header for software |
| tools/README.rst | The tools behind each make target and their versions |

## Running the checks

```
make lint test elab formal mutants coverage
```

`make lint` runs Verilator and slang on all four builds (BIAS_EN and
RADIUS_EN each 0 or 1). `make test` runs the unit testbenches and the
top-level tests. `make elab` reads the whole design through synthesis and
refuses latches, combinational loops, and undriven or multiply driven nets.
`make formal` runs the SymbiYosys proofs, `make mutants` runs each row of the
mutant table against its test, and `make coverage` reruns the tests under
Verilator for line, branch and cover-point coverage. The Python packages the
tests import are listed in dv/requirements.txt.
`make synth` synthesizes the whole design (or one unit with UNIT=ty_hash) at
the slow corner. The tools behind each step are listed in tools/README.rst.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Query rate at k = 16, C = 64 | 16 cycles a query | 15.56 | make test (target_rate) |
| Page fetches over distinct pages | at most 1.5 | 1.07 | make test (target_rate) |
| MAC lanes busy at k = 32, C = 64 | at least 75 % | 81.5 % | make test (target_mac) |
| Outputs within 1 BF16 ulp | at least 99.5 % | 99.60 % (k = 16), 99.58 % (k = 32) | make test (accuracy) |
| Largest output error | 2 ulp | 43.5 ulp | make test (accuracy) |
| Hash inserts a cycle, random and single-bank streams | 1 | 1.000 and 1.000 | make test (unit hash) |
| Expansion with a new 27-voxel group every query | | 15.1 cycles | make test (unit hash) |
| Selector, 14 blocks a query | 16 cycles | 14.00 | make test (unit topk) |
| Exp and reciprocal, worst error | 2 ulp | 0.52 and 0.61 ulp | make test (unit fp) |
| Line and branch coverage of the RTL | 90 % | 99.5 % and 99.3 % | make coverage |
| Mutants killed or shown equivalent | 30, at most 2 waived | 27 killed, 1 proved equivalent, 2 waived | make mutants |
| Formal proofs | | 6 proved unbounded, 3 bounded at depth 9 to 11 | make formal |
| Worst slack, whole design, slow corner, before layout | 0 ps or more | +9.2 ps | make synth |

## Known issues

- Near-zero outputs reach 43.5 BF16 ulp from the float64 reference. The
  spec-exact weight model shows the same error, because UQ0.16 weights carry
  a rounding error that float64 does not. The accuracy test stays in the
  suite as a known failure.
- The whole design meets 384 MHz before layout with only 9.2 ps to spare,
  and it has not been laid out. Layout ran on ty_qry and its stream reader
  only.
- With random keys the model places about 11,450 voxels (70 % of the
  entries) before a build ends with TABLE_FULL.
- The write-master and release-list proofs are bounded (depth 9 to 11), and
  the read master has no formal harness.
- No gate-level simulation has been run, and the hash table's 208 small
  macros have not been through layout.
- A capped and an uncapped query that share a partly used page (DR-05) have
  no directed test of their own.

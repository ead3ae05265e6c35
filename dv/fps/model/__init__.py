"""Tychy-FPS reference model.

fps_model (import as fm) gives every record and result register of a job:

* ``fm.FpsJob(mode, mean, edge, stride, count, start_index, samples, in_addr,
  vox_addr, smp_addr)`` holds raw register values. ``job.held()`` cuts them
  to the register widths, ``job.register_writes()`` lists (offset, value)
  pairs without START, ``job.mode_word()`` is the MODE register.
* ``fm.check_job(job)`` is False for BAD_JOB, ``fm.job_failures(job)`` names
  the failed checks (mode, stride, count, start_index, samples, in_addr,
  vox_addr, smp_addr).
* ``fm.run_job(points, job)`` takes the (N, 3) int16 points the block reads
  and returns an ``FpsResult`` with ``error`` (0, 1 BAD_JOB, 2 VOXEL_FULL),
  ``full_index``, ``voxels`` (V), ``samples`` (T), ``short``,
  ``vox_records`` (V, 16) and ``smp_records`` (T, 16) as uint8, ``counters``
  (CNT_POINTS, CNT_RD_BEATS, CNT_WR_BEATS, None where the job ends early)
  with ``counter_bounds``, ``registers`` ({offset: value} of RES_VOXELS,
  RES_SAMPLES, RES_FLAGS), ``register_checks()`` ((offset, expected,
  mask) of STATUS, the results and the exact counters), ``status_error``,
  ``status()`` with
  ``status_mask()`` (CLEARING is left out), ``irq_status``, and the
  intermediate ``slots``, ``start_slot``, ``first_sample``,
  ``voxel_counts``, ``voxel_first``, ``voxel_keys``, ``representatives``,
  ``placement``, ``entries``, ``sample_indices`` and ``sample_distances``
  (exact, the first one 2^34 - 1).
* ``fm.stop_job(points, job, error, aborted)`` gives the same for a job
  that the testbench ends with a bus error (READ_ERROR, WRITE_ERROR) or
  ABORT: zero results, STATUS with ERROR and ABORTED, ``irq_status`` with
  ERROR for any error code, and counter bounds only.
* Memory images are dicts {16-byte aligned address: 16 bytes}.
  ``fm.lay_points(memory, points, job, rng)`` writes the input with random
  filler, ``fm.read_points(memory, job)`` reads it back,
  ``result.record_writes()`` gives the records of a finished job,
  ``result.record_addresses()`` those a stopped job may have written, and
  ``fm.check_memory(before, after, result, complete=None)`` lists what is
  wrong in memory after a job (empty when right). For a job stopped by a bus
  error, ABORT or reset, pass the run_job result with complete=False.
* ``fm.buckets(voxels)``, ``fm.place(keys)``, ``fm.voxel_pass``,
  ``fm.sample``, ``fm.unpack_voxel_records`` and ``fm.unpack_sample_records``
  expose the steps.

independent shares no code with the model: ``group(points, edge)`` (NumPy
unique), ``fps_float64(points, start, count)``, ``fpsample_applies(points,
start, count)`` and ``fpsample_indices(points, start, count)``
(fpsample.fps_sampling with start_idx), and ``table_overflow(points,
edge)``, a bit-by-bit hash placement giving the VOXEL_FULL point, the voxels
placed and the stash fill.

scenes gives ``Scene(name, points, job)`` objects: ``frame(rng, points)``,
``small_scene``, the directed scenes (``directed(rng)`` lists them) and
``one_voxel_full_count``, and ``colliding_keys`` for hash overflow.
"""

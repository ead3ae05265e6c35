Tychy-LHR design
================

Tychy-LHR is built from six units in ``rtl/lhr``, with the FIFOs, skid
buffers and RAM wrappers of ``rtl/common``. Types, widths and register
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
that ``ty_lhr_regs`` drives are registered.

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
     - Stop a pass (``stop``). The buffer is left with counts

The histogram streams each lane's words to its peak unit in address order
(``word_valid``, ``word_ready``, ``word``), 1,024 words a pass. Word address
{channel, bin[9:2]} holds bins 4 w to 4 w + 3 of the channel, bin j of the
word in bits 10 j + 9 to 10 j.

Ingest offers the column's metadata (``col_meta_t``) with ``meta_valid``.
The handshake completes when every peak lane and the ranging unit are ready,
and ingest starts the pass in the same cycle. Each peak lane takes its four
totals, ranging queues the whole metadata for the column record.

Each peak lane gives ``ret_t`` entries (returns and one end mark a column) to
ranging with ``ret_valid`` and ``ret_ready``. Ranging gives ``rec_t`` records
to the writer with ``rec_valid`` and ``rec_ready``. The writer reports
``wr_stat_t`` to the registers. Every unit gives its counter increments in a
``cnt_evt_t`` field and a ``busy`` flag, and ``STATUS.BUSY`` is their OR with
the clear pass.

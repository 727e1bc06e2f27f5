Test Plan
=========

The top-level testbench drives ``hum_top`` through a harness
(``dv/top/hum_tb_top.sv``) that picks the large or the small build and flattens
the per-host and per-port buses into separately named signals, so that
cocotbext-axi can bind to them. The receive sideband travels in ``tuser``: the
harness packs error, port, bitmap, class and length into ``s_rx_tuser``, and
function, class, length and ECN into ``m_host<h>_tuser``. Everything else is
written from the interface specification and the register map. The testbench
never reads a design signal that those documents do not name.

Testbench
---------

* **MAC.** An ``AxiStreamSource`` sends each frame with its sideband on the
  first beat. Later beats carry random sideband bits, and ``tuser`` is random
  on every beat but the last, because the specification samples them only on
  the first and the last beat. A pause pattern sets the offered beat rate.
* **Hosts.** One ``AxiStreamSink`` per host, with random ``tready``. The sink
  reads a 1024-bit beat once rather than once per byte lane, and it flags a
  ``tkeep`` that is not contiguous, a short beat before the last, and
  sideband that changes inside a frame.
* **DMA engine.** A Python model returns descriptors per function and PCIe
  credit per host, each a fixed number of cycles after the frame that used it
  has left the host link. It keeps its own saturating count of both and fails
  the test when a function or host receives more than it was given.
* **APB.** The cocotbext-apb ``ApbHost`` drives the APB4 port (``pstrb`` and
  ``pprot`` included) and fails the test on an unexpected PSLVERR. It fits
  APB4 as it is, so no driver of our own was needed.
* **Reference model.** ``dv/model`` holds the transaction-level model of
  admission, accounting and the host scheduler. Admission decides each copy in
  bitmap order against the accounts and the active configuration, charges
  headroom once per frame and releases a copy when its last beat has left the
  host. The scheduler model runs WFQ with virtual time in exact fractions, the
  fixed charge of 2,048 bytes, a carried byte credit and strict then DWRR
  classes. The model has its own unit tests (``dv/model/test_model.py``), which
  check the alpha closed form at every code, the pool order, host quota,
  headroom per frame, ECN and the fairness bound on the model's own sequences.
* **Scoreboard.** Every delivered frame is matched by the identifier in its
  first bytes. Data, length, function, class and ECN must equal the model's
  copy, and the frame must be the oldest expected copy of its queue. In exact
  mode every copy the model admits must arrive and nothing else may. Loose mode,
  used only around a reset, accepts the delivered frames of a queue as a
  subsequence of those offered.

The model decides a frame when it is handed to the MAC, so tests keep the MAC
queue short (``feed``) and hold the hosts while an account fills. Because a
copy holds its charges until its last cell has left the host link, a host held
by ``tready`` releases nothing, and the model's decisions are then exact.

End-of-test checks
------------------

* Every admitted copy delivered once, in queue order, with equal data and
  sideband. No copy the model refused, and no copy of a frame with an error,
  reaches a host.
* ``CNT_ADMIT``, ``CNT_DROP_LOSSY``, ``CNT_DROP_LOSSLESS``, ``CNT_MARK`` and
  ``CNT_ERROR`` equal the model's totals.
* The model's accounts are all zero after the drain, so every copy was
  released exactly once.
* No function or host received more than its descriptors or PCIe credit.
* While ``rst_n`` is low and in the first cycle after it rises, no ``tready``
  or ``s_db_ready`` is high and no output is valid. ``pready``, ``irq`` and
  ``xoff_req`` are low in reset.

The specification exposes no free-cell or occupancy register, so cell
conservation is checked through the ports. The ``errors`` test fills the whole
small-build buffer after a run of faulty frames, with ``SHARED_SIZE`` equal to
the buffer and the hosts held. Every cell must still be admitted, which fails
if a fault leaked a cell or an account.

Tests
-----

The large build runs the rate and fairness tests. The small build runs the long
or exacting ones, because its 4,096-cell buffer fills in a few thousand cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Build
     - Stimulus and pass condition
   * - ``smoke``
     - large
     - One unicast frame to a function of each host (60, 129, 1,500 and 9,216
       bytes, the last to a PF). All delivered, counters equal the model.
   * - ``throughput_64``
     - large
     - 3,000 64-byte frames offered at 0.83 per cycle over all 260 functions,
       hosts always ready. Nothing lost, and accepted at no less than 99% of
       0.83 frames per cycle.
   * - ``throughput_129``
     - large
     - 1,500 129-byte frames offered at 0.932 beats per cycle (200 Gb/s).
       Nothing lost, accepted at no less than 99% of the offered rate.
   * - ``throughput_jumbo``
     - large
     - 500 frames of 60 to 9,216 bytes at 0.95 beats per cycle. Nothing lost,
       frames per cycle reported.
   * - ``fairness_mixed``
     - large
     - Five functions of host 2 with weights 3, 5, 7, 11 and 19, backlog in
       proportion to the weight, frames of 60 to 9,216 bytes, host ``tready``
       70%. The host gets PCIe credit once the whole backlog is in. The bound
       ``|S_i/w_i - S_j/w_j| <= G/w_i + G/w_j`` holds for every pair over every
       interval until the first function runs empty.
   * - ``fairness_pcie_limited``
     - large
     - As above with 64- and 9,216-byte frames and 120 cells of PCIe credit
       returned 300 cycles after use, so that credit limits the host.
   * - ``replication``
     - large
     - 400 frames, 40% replicated to 2 to 8 functions (on one host or across
       hosts), and one frame to all 260 functions. Host ``tready`` 80%. Every
       copy delivered whole.
   * - ``isolation``
     - small
     - Host 0 never gets PCIe credit, and its host quota is 600 cells. One
       function of host 1 has no descriptors. The others, weights 2, 3 and 4,
       are preloaded and then fed above what host 1 takes at 85% ``tready``.
       Over 20,000 cycles each gets at least 98% of its weighted share of the
       beats host 1 accepted. The stalled host and the function without
       descriptors send nothing. Both drain afterwards.
   * - ``admission_min``
     - small
     - Three functions with MIN of 50, 0 and 100 cells and ``S`` of 200.
       Outcomes reach MIN, SHARED and refusal and equal the model.
   * - ``admission_alpha``
     - small
     - One function per alpha code 0 to 9, each filled alone from empty until
       three refusals, then all codes at once.
   * - ``admission_alpha_lowered``
     - small
     - A function holding 300 shared cells at alpha 8 is committed to alpha
       1/64. Its new copies are refused while another function is admitted,
       and after the drain it admits the few cells the new alpha allows.
   * - ``admission_host_quota``
     - small
     - Host 0 quota of 100 cells with one function holding a MIN of 20.
       Host 0 is refused at its quota, host 1 is not.
   * - ``admission_ecn``
     - small
     - ECN on classes 1 and 3 with thresholds 10 and 3, and on lossless class
       2 with threshold 0, which must never mark.
   * - ``admission_headroom``
     - small
     - Class 3 lossless with 40 cells of headroom and ``S`` of 50. Replicated
       lossless frames charge headroom once. Lossy and lossless drops counted
       apart.
   * - ``errors``
     - small
     - 240 frames, one in three with a data error (error flag, long,
       unterminated, short, length mismatch, ``tkeep`` hole, bad last
       ``tkeep``) and some with descriptor errors (empty bitmap, class or port
       out of range, length 59 or 9,217). Only good frames arrive and
       ``CNT_ERROR`` counts each bad frame once. Then the buffer is filled to
       two cells short, an unterminated frame is sent, and the last two cells
       must still be admitted.
   * - ``credit_overflow``
     - small
     - 65,835 descriptors to one function and 70,000 cells of PCIe credit to
       host 1. ``DESC_OVF`` and ``PCIE_OVF[1]`` set, not ``PCIE_OVF[0]``,
       copies in ``STATUS``, cleared by writing 1, and traffic still flows.
   * - ``reset_mid_traffic``
     - small
     - Reset asserted in mid-cycle under replicated traffic with host
       backpressure. In the first cycle after it a frame's only beat is
       offered and an APB write starts. The write holds, a register written
       before reset is back at its reset value, ``tready`` waits for
       ``INIT_DONE``, the frame is delivered, no frame from before the reset
       appears, and later traffic checks exactly.
   * - ``reset_ports_idle``
     - small
     - Every stream input and the doorbell port offered through reset and
       initialization. No transfer is taken, ``tready`` does not rise while
       ``STATUS.INIT_DONE`` reads 0, and the frame offered is delivered after.

Cover points
------------

The cover points are sampled with cocotb-coverage and exported per test to
``build/verif/coverage``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Bins
   * - ``rx.admission.pool``
     - MIN, SHARED, HEADROOM, lossy drop, lossless drop
   * - ``rx.admission.alpha`` and its cross with the pool
     - Alpha codes 0 to 9
   * - ``rx.admission.ecn``
     - Marked, not marked
   * - ``rx.frame.size``
     - 60 to 64, 65 to 128, 129, 130 to 1,518, 1,519 to 9,215, 9,216 bytes
   * - ``rx.frame.copies``
     - 0 to 8 copies, and 9 or more
   * - ``rx.ingress.fault``
     - Error flag, long, unterminated, short, length mismatch, ``tkeep`` hole,
       bad last ``tkeep``, descriptor error
   * - ``rx.host.delivered`` and ``rx.host.backpressure``
     - Each host, with and without ``tready`` backpressure

Not covered yet
---------------

* The TX path, PFC, the watchdog and FLR are held idle in the current build,
  and there are no tests for them here.
* The fairness runs are a few thousand decisions long. The drift of a rounded
  reciprocal would cross the bound only after about 1.45 million decisions with
  16 fraction bits, which no simulation here reaches.
* Physical PD exhaustion is not driven, because the register rules keep the
  accounts below it.

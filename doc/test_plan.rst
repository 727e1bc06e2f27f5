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
   * - ``admission_credit_hold``
     - small
     - Every rule above at once (MIN, each alpha code on two functions, a
       host quota, ECN, lossless headroom, 15% replicated frames), with the
       hosts held by withholding PCIe credit, so that nothing is dequeued
       while the accounts fill. The counters must equal the model before the
       drain as well as after.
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

Design review cases
-------------------

Every row of the design review that concerns the receive path has a top-level
test named after it in ``dv/top/tests_review.py``, run by
``dv/top/test_review.py`` into its own build folders. The tests use the
testbench above, with the model deciding every copy, so the end-of-test checks
apply to each of them as well.

A test for a listed known issue raises ``KnownIssue`` from the one check that
the issue breaks, and only after the other checks have passed. Pytest marks it
``xfail(strict=True, raises=KnownIssue)`` with the issue as its reason. It
therefore runs and is reported, and it fails CI if it passes or if it fails in
any other way.

.. list-table::
   :header-rows: 1
   :widths: 24 7 6 63

   * - Test
     - Build
     - Row
     - Stimulus and pass condition
   * - ``review_headroom_cells``
     - small
     - 1
     - ``PC_HEADROOM`` reads 416 after reset. With ``S`` of 0, class 3 lossless
       frames of 9,216, 129 and 64 bytes, ten of them replicated to six
       functions, fill the headroom to exactly 416 cells with the hosts held.
       The next four frames are refused as seven lossless drops, and after a
       drain the headroom takes exactly 416 cells again.
   * - ``review_replicated_stalled``
     - small
     - 2
     - Host 0 gets no PCIe credit while 1,200 frames replicated to host 0 and
       host 1 arrive, then 300 frames of another tenant replicated within
       host 1. Every host 1 copy is delivered while host 0 is stalled, and
       host 0 drains whole once it gets credit.
   * - ``review_release_at_read``
     - small
     - 3
     - Function A has ``MIN`` of 72 and ``S`` is 0. A's jumbo frame is held in
       the output of a stalled host, then part streamed. A probe frame for A
       is refused in both states and admitted after the last beat. A frame
       replicated to A and a function of host 1 keeps A's charge after host
       1's copy is read, and A's copy arrives intact after 40 jumbo frames
       have been written into the buffer.
   * - ``review_length_mismatch``
     - small
     - 4
     - The ``MIN`` pools cover the whole buffer and are filled to 72 cells
       short. A long frame (descriptor 60 bytes, 72 beats), a short frame
       (9,216 bytes, 10 beats) and an unterminated frame (128 bytes, 200
       beats) are dropped. The last 72 cells are then admitted and nothing
       more. The three bad frames are sent again into the full buffer.
       ``CNT_ERROR`` reads 6.
   * - ``review_pcie_fairness``
     - small
     - 6
     - Functions of host 1 with weights 2, 3, 1 and 5 send 9,216-byte,
       64-byte, mixed and 1,500-byte frames, 250 cells per unit of weight. The
       host starts with 120 cells of PCIe credit, each returned 300 cycles
       after use. The fairness bound holds for every pair until the first
       function runs empty.
   * - ``review_same_cycle_enqueue``
     - small
     - 7
     - 2,000 64-byte frames at 0.83 per cycle over all 136 queues are accepted
       at no less than 99% of that rate and all delivered. One queue then gets
       64-byte frames at every spacing from 0 to 47 cycles, and two queues of
       one function get pairs at spacings of 0 to 23 cycles, so that an
       enqueue meets the dequeue that empties its queue. Every frame arrives.
   * - ``review_egress_fifo``
     - large
     - 8
     - 800 64-byte frames at the line rate of both ports (0.827 per cycle) to
       the functions of one host, then of each other host in turn. Each host
       delivers them at no less than 99% of that rate.
   * - ``review_fixed_quantum``
     - small
     - 10
     - Two functions with weights 230 and 255 stay backlogged with frames of
       1,024 to 2,048 bytes for 3,600 decisions' worth of bytes. A reciprocal
       rounded to 4 fraction bits would cross the bound after about 3,100
       decisions with these weights. The bound is checked in exact fractions,
       and the reference scheduler's spread on the same frames is logged.
   * - ``review_broadcast``
     - large
     - 11
     - Expected failure. Port 0 carries 64-byte lossy frames replicated to all
       256 VFs at 1.5 Gb/s, and port 1 lossless unicast at 40 Gb/s, for 8,000
       cycles. Each port is a MAC that cannot stop its wire, with a FIFO of
       4,096 bytes that loses a frame arriving when it is full. The test logs
       the cycles with ``tready`` low, the longest such stretch, whether XOFF
       rose and the counted drops. It fails as the known issue when a
       lossless unicast frame is lost in the MAC.
   * - ``review_byte_credit``
     - small
     - 12
     - Function A gets 150 single 64-byte frames, each sent after the last
       one arrived, so each has its own decision. A and B, weight 1, then get
       100 frames of 1,024 bytes each with the host held. From the release,
       the bound of 22,528 bytes holds until the first runs empty.
   * - ``review_lossless_pds``
     - small
     - 16
     - Expected failure. The ``MIN`` pools of the VFs and the ``SHARED`` pool
       are filled with one-cell frames, leaving the 416 headroom cells and as
       many PDs. Then 300 64-byte lossless frames are replicated to all 32
       VFs. The counters must account for every copy and the delivered copies
       must equal ``CNT_ADMIT``. It fails as the known issue when a lossless
       copy is dropped, because at most 300 headroom cells are then in use.

The number of PDs is not given in the interface specification. The model
assumes one per cell, so ``review_lossless_pds`` compares its decisions
exactly only while PDs are plentiful.

Cases for parts not built
~~~~~~~~~~~~~~~~~~~~~~~~~

These cases are written for the TX path, PFC, the watchdog and FLR, and will
become tests when those parts are in the build.

.. list-table::
   :header-rows: 1
   :widths: 18 6 40 36

   * - Case
     - Row
     - Stimulus
     - Expected result
   * - Lossless at the response limit
     - 1
     - Class 3 lossless on both ports with the default thresholds. A partner
       model stops class 3 exactly 1.5 us (540 cycles) after ``xoff_req``
       rises, sending 64-, 129- and 9,216-byte frames back to back, with the
       hosts held. Repeated with one replicated lossless frame per XOFF.
     - No lossless drop, ``headroom_used`` never above 416 cells, XOFF within
       4 cycles of the crossing charge.
   * - Replicated frame and FLR
     - 2
     - A frame replicated to A and B. An FLR of A is started while the frame
       is still arriving, and again while B's copy is being read.
     - B's copy is delivered whole, A's is not, the FLR completes, and a fill
       of the buffer afterwards admits every cell exactly once.
   * - FLR with a stalled host
     - 3
     - A's jumbo frame is held in the output of a host with ``tready`` low.
       An FLR of A is started.
     - The FLR does not complete while the frame is held. The frame is
       finished or discarded, never delivered after ``DONE``.
   * - TX length mismatch
     - 4
     - Fetched frames longer, shorter and unterminated against their fetch
       length, with the TX buffer two frames short of full.
     - Each is dropped and counted in ``CNT_TX_ERROR``, its reservation is
       released, and the buffer then fills to exactly its size.
   * - Watchdog against a trickle
     - 5, 13
     - Class 3 lossless, ``WDOG_TICK`` 4,096, ``WDOG_LIMIT`` 4,
       ``WDOG_RECOVERY`` 8, ``XOFF`` 100 and ``XON`` 50 cells. The host of
       function A drains one frame per half tick, so A's queue stays above
       ``XOFF`` with no headroom held and is never empty. Repeated with
       headroom held.
     - The queue enters drop mode before the end of tick 5 of held XOFF,
       ``WDOG`` is set, the queue is flushed, XON follows, later copies count
       in ``CNT_WDOG_DROP``, and after 8 ticks it admits again.
   * - TX port line rate and pause
     - 8
     - 64-byte doorbells at 0.413 frames per cycle per port. Then
       ``pause_rx`` rises for class 2 while it is sending 9,216-byte frames.
     - Line rate on both ports. At most 18,432 bytes of class 2 start after
       the pause, and frames already started finish.
   * - Paused class and the other port
     - 9
     - Port 0 class 3 paused while function f rings class 3 and class 0
       doorbells alternately, and functions on port 1 ring class 3.
     - f's class 0 and port 1 keep their rate, and f's class 3 stops at its
       class cap.
   * - TX token debt
     - 14
     - Function R with ``TX_RATE.RATE`` of 256 bytes per period and a burst of
       9,216, a large quota, and a backlog of 9,216-byte doorbells. Functions
       U1 and U2 on the same port without a limit.
     - No fetch for R while its tokens less its fetched but unsent bytes are
       negative, R holds at most one burst and one frame of TX buffer, and U1
       and U2 share the rest of the port.
   * - TX cap starvation
     - 15
     - ``TX_PC_CAP`` of port 0 class 0 at 144 cells. Queue J rings 9,216-byte
       doorbells while four queues ring 64-byte doorbells against the same
       cap, port ``tready`` at 50%.
     - J's head claims the cap, no other fetch against it is issued until J's
       fetch is, and J gets its weighted share of the port.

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
* **Link partners and wire MAC.** For line-rate and lossless tests each network
  port has a link partner that sends frames back to back at 100 Gb/s, with 20
  bytes of preamble and gap per frame, the oldest first among the classes it may
  send. It honors PFC: once ``xoff_req`` of a class has been high for 540
  cycles (1.5 us) it starts no frame of that class until ``xoff_req`` falls,
  and it finishes a frame already started. The tests keep it backlogged, so it
  sends for as long as it is allowed. The MAC puts arriving frames into a FIFO
  per port and offers the oldest to the ingress, one beat per cycle. It records
  how many cycles the ingress falls behind one that is always ready (the
  *lag*). Where a port cannot stop its wire, the FIFO holds 4,096 bytes and a
  frame that arrives at a full FIFO is lost and counted.
* **Held copies.** Copies taken whole by the ingress less copies delivered, per
  host, averaged over windows of 512 cycles.
* **APB.** The cocotbext-apb ``ApbHost`` drives the APB4 port (``pstrb`` and
  ``pprot`` included) and fails the test on an unexpected PSLVERR. It fits
  APB4 as it is, so no driver of our own was needed.
* **Reference model.** ``dv/model`` holds the transaction-level model of
  admission, accounting and the host scheduler. Admission decides each copy in
  bitmap order against the accounts and the active configuration, charges
  headroom once per frame and releases a copy when its last beat has left the
  host. The scheduler model runs WFQ with virtual time in exact fractions, the
  fixed charge of 2,048 bytes, a carried byte credit and strict then DWRR
  classes. The admission model keeps the headroom PD reserve (a PD per
  headroom cell of each lossless port and priority, for single-copy frames
  only). A single-copy lossless frame that finds no unreserved PD goes on to
  HEADROOM, a lossy one is refused, and a replicated copy waits, so the model
  admits it. Replicated copies in HEADROOM are counted apart, against their
  limit of ``REP_CELLS / (ports * classes)`` PDs per pair. A lossless
  replicated copy that no pool takes waits at the head until the read side
  returns room, which the model cannot time, so the model flags it and the
  tests leave such frames out of model runs and check the wait by its rules. Copies refused in watchdog drop mode count as lossy and as
  watchdog drops. Which replicated frames the replication queue drops, and
  when a queue enters drop mode, depend on timing, so the tests tell the
  model. The model has its own unit tests (``dv/model/test_model.py``), which
  check the alpha closed form at every code, the pool order, host quota,
  headroom per frame, ECN, the PD reserve, watchdog drop counts and the
  fairness bound on the model's own sequences.
* **Scoreboard.** Every delivered frame is matched by the identifier in its
  first bytes. Data, length, function, class and ECN must equal the model's
  copy, and the frame must be the oldest expected copy of its queue. In exact
  mode every copy the model admits must arrive and nothing else may. Loose mode,
  used only around a reset, accepts the delivered frames of a queue as a
  subsequence of those offered. A queue can also be made loose on its own, for
  a queue that the watchdog flushes. Copies of replicated frames are decided
  after later unicast frames may have been enqueued, so a single-copy frame may
  overtake replicated copies sent before it to the same queue. Each kind keeps
  its own order, and a replicated copy never overtakes anything.

The model decides a frame when it is handed to the MAC, so tests keep the MAC
queue short (``feed``) and hold the hosts while an account fills. The design
decides a replicated frame's copies later, in cycles that no unicast frame
needs, so ``feed`` waits after a replicated frame until the MAC is empty and
admission has had a cycle for each copy plus 16. A replicated frame that ends
with a data error has no copies decided and adds only the ingress error. Because a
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

Measurements
------------

* **Line rate.** The targets ask for 297.6 Mpps of 64-byte frames, which is
  0.8267 frames per cycle (62 per 75 cycles). Both partners send 64-byte frames
  back to back, which is 0.82672 frames per cycle. The ingress must take every
  frame with a lag of 0. The delivery rate over the second half of the run is
  the number of frames that arrived in it, less the growth of the held copies
  (each end averaged over 2,048 cycles), divided by its span between exact wire
  arrival times. It must be at least 62/75. An estimate from delivery times
  alone would move by the latency of the frames at its ends, which is more
  than the margin between the offered and the required rate.
* **Held buffer.** The held copies of a host level off when their mean at the
  end of the offered run is at most one copy per function of the host above
  their mean at three quarters of it.
* **Backlogged windows.** A function is backlogged at delivery ``k`` of its
  host link when one of its frames delivered later was taken by the ingress at
  least 64 cycles before delivery ``k - egress_frames`` ended. Delivery ``k``
  cannot have been dequeued before that, because the host's output holds
  ``egress_frames`` frames, and the later frame was then already queued. The
  fairness bound is checked in exact fractions for every pair over every run
  of deliveries in which both were backlogged.
* **Watchdog timing.** A commit of ``WDOG_TICK`` can move the tick ends, and
  the commit's cycle is not seen at the ports, so the testbench checks the
  requirement's window: ``WDOG`` must be seen within one tick of
  ``WDOG_LIMIT`` ticks after the stall began (the rise of XOFF, or the last
  possible dequeue), with 4 cycles of doubt at each edge and 8 cycles for the
  ``INT_STATUS`` reads. ``WDOG_END`` must follow after ``WDOG_RECOVERY`` ticks,
  within one tick. Trickled descriptors arrive in the middle of each tick, so
  every tick has exactly one dequeue.
* **XOFF latency.** A unicast copy is charged 7 cycles after its frame's first
  beat is accepted and the accounts hold it from the cycle after, so
  ``xoff_req`` must rise within 8 + 4 cycles of the first beat of the unicast
  frame that the model puts first into headroom. Replicated copies have no
  bound on their charge time and are not timed.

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
     - 3,000 64-byte frames from both partners at line rate over all 260
       functions and 8 classes, hosts always ready. Lag 0 and nothing lost.
   * - ``throughput_129``
     - large
     - 1,500 129-byte frames the same way, 0.9321 beats per cycle (at least
       0.932). Lag 0 and nothing lost.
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

Scheduler, lossless and replication tests
-----------------------------------------

``dv/top/tests_sched.py`` and ``dv/top/tests_lossless.py`` are run by
``test_sched.py`` and ``test_lossless.py``, each build in one simulation. The
end-of-test checks above apply to every test. Lossless tests use class 3,
lossless on every port with the default headroom of 416 cells and the default
thresholds, so XOFF follows the headroom charge.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68
Transmit path
-------------

The transmit tests live in ``dv/top/tests_tx.py`` and run through
``dv/top/test_tx.py`` into their own build folders. They reuse the receive
testbench for reset, APB and the port checks in reset, and add the following.

* **DMA engine.** It holds 4 doorbell credits per TX queue after reset and
  rings a doorbell only with a credit, unless a test sends one to a full FIFO on
  purpose. A credit returned to a queue that already holds 4 fails the test.
  Each fetch must carry the handle, function, class and length of the oldest
  unfetched doorbell of its queue. Fetches are answered in fetch order on
  ``s_txd`` a fixed 24 cycles later, with the frame or with one data fault.
  ``m_fetch_ready``, doorbell spacing and gaps between data beats are random in
  the backpressure test.
* **MACs.** Each port is always ready, ready at random, held, or paced at
  100 Gb/s. The paced MAC keeps a credit of wire bytes (34.72 per cycle, 20
  bytes of overhead per frame) with one beat of lead. It checks ``tkeep`` and
  a sideband that stays constant over the frame.
* **Pause.** ``pause_rx`` changes are applied between edges and logged with the
  first edge that samples them.
* **Scoreboard.** A frame on a port is named by the identifier in its first
  bytes. It must have been fetched and answered good, start after its last data
  beat, leave on the port its function is bound to, carry the doorbell's
  function, class and length, equal the answered data, and be the oldest
  unsent frame of its queue.
* **Model.** ``dv/model/tx.py`` holds the doorbell checks, the TX accounts with
  the four caps, the token allowances and a port scheduler (strict classes,
  WFQ on class tags, WFQ on function tags inside a class, byte credit per
  queue) with exact fractions. Its own checks run in ``test_tx.py``.

Every test ends with these checks.

* Every doorbell taken was fetched and sent, dropped for a data fault,
  refused as a bad doorbell, discarded for a disabled function, or counted as
  an overflow. Nothing else reaches a port.
* Every queue holds its 4 credits again, and every bad doorbell of a real
  queue returned its credit. One that names no queue (function or class out
  of range) returns none.
* ``CNT_TX_ERROR`` equals the bad doorbells plus the faulty fetched frames, and
  ``INT_STATUS.DB_OVF`` is set exactly when a doorbell went to a full FIFO.
* The model's TX accounts are empty.

Every fetch must fit the model's accounts. The model releases a sent frame at
its last beat on the port, which is no later than the block, and a faulty frame
at its first data beat, which is no later than any beat where the block can
find the fault. The block's accounts therefore never hold less than the
model's. The TX buffer has no occupancy register, so cell conservation is
checked by filling it. With every class of a port paused nothing is dequeued,
so the model's accounts equal the block's, and the fill must reach the caps
exactly.

A few figures are derived from the specification rather than stated in it.

* The ETS check uses the pair bound with class weights and ``G = 2048 + 9216``,
  with one queue per class. Each class decision then works like a function
  decision of the host scheduler.
* Before each fetch, a limited function's fetched bytes, not counting drops,
  stay within its rate times the refills since its limit took effect, because
  tokens start at zero and a fetch needs tokens less unsent bytes not
  negative. Its sent bytes may pass that by one maximum frame, because a frame
  is dequeued while the tokens are not negative. The refills in ``t`` cycles
  are at most ``t / TX_TOKEN_PERIOD + 1``. A window that starts later gets that
  allowance less what the function sent before the window.
* A port at 100 Gb/s carries 34.72 wire bytes per cycle. Where a test checks
  that the other traffic kept the port busy, it allows one maximum frame at
  each end of the window.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Build
     - Stimulus and pass condition
   * - ``line_rate_all_hosts``
     - large
     - 20,000 64-byte frames at line rate spread over every queue of every
       host. Lag 0, nothing lost, delivery rate at least 0.8267 and every
       host's held buffer levelling off.
   * - ``fairness_turn_ahead``
     - small
     - Function i (weight 1) has a turn of 2,048 bytes held in the stalled
       host's output and a next turn of 2,047 and 9,216 bytes waiting for PCIe
       credit when function j (weight 8) becomes backlogged. i sends at most
       12,672 bytes before j's first byte, and the bound holds until one of
       them runs empty.
   * - ``fairness_join_leave``
     - small
     - Six functions of host 1 with weights of 1 to 255 (1 and 255 among them)
       are switched on and off every 2,000 to 9,000 cycles for 60,000 cycles,
       with frames of 60 to 9,216 bytes and the host ready 60% of cycles. The
       bound holds over every backlogged window of every pair, and each pair
       shares at least 20 deliveries.
   * - ``weight_commit_load``
     - small
     - Every function of host 0 kept backlogged with the link always ready.
       Weights drawn from 4 to 40 are replaced by weights from 1 to 12 in one
       commit. No idle gap on the link around the commit is longer than the
       longest before it, and the bound holds with the old weights before the
       request and with the new ones after ``STATUS.COMMIT_DONE``.
   * - ``lossless_64``, ``lossless_129``, ``lossless_jumbo``
     - large
     - Both partners send lossless frames of one size to 8 functions of host
       0, stalled for 8,000 cycles, and 8 of host 1, held for 4,000 cycles and
       then ready 40%. Host 0 is then released for 8,000 cycles. XOFF rises on
       both ports, no lossless drop, and counters equal the model. The XOFF
       latency is checked on the crossings made while both hosts are held,
       where the model times them exactly. The jumbo run also needs an XOFF
       that rises while the crossing frame is still arriving.
   * - ``lossless_mix``
     - large
     - As above with 64-, 129-, 1,500- and 9,216-byte frames, 30% replicated
       to two functions of host 0 and one or two of host 1, and the alpha of
       host 1's functions lowered to 1/64 below their occupancy when host 0 is
       released. The model charges replicated copies before the design does,
       so here the XOFF latency is only logged.
   * - ``wdog_stalled_host``
     - small
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 4, ``WDOG_RECOVERY`` 8. A lossless
       queue of host 0 with ``tready`` low stops draining. ``WDOG`` is seen
       within the watchdog timing, ``WDOG_STATUS`` names the queue, five new
       copies are refused and counted in ``CNT_WDOG_DROP`` and as lossy drops,
       ``WDOG_END`` follows after at least 7 ticks, and the queue then admits
       and delivers again.
   * - ``wdog_trickle_headroom``
     - small
     - ``SHARED_SIZE`` of 40 cells. 512-byte lossless frames for one function
       that gets one descriptor per tick, so XOFF is held by headroom while the
       queue drains. As above, timed from the rise of XOFF, and XON follows the
       flush within a tick.
   * - ``wdog_trickle_occupancy``
     - small
     - As above with XOFF held by occupancy alone (``XOFF`` 100 and ``XON`` 50
       cells) and no headroom charged.
   * - ``wdog_broadcast_headroom``
     - small
     - Function F of host 1 holds 500 lossless frames in its MIN pool and
       drains one per tick. A lossless 9,216-byte frame replicated to four
       functions of host 0 and to F charges headroom through host 0's copy.
       Queue (F, 3) enters drop mode and XON follows.
   * - ``rep_broadcast_lossless``
     - large
     - Port 0 sends lossless 64-byte broadcast to every VF, honoring XOFF,
       while port 1 sends unicast at line rate for 2,000 cycles.
       ``REP_LIMIT.XOFF`` is 8 frames. Both MAC FIFOs hold 4,096 bytes. Every
       broadcast copy is delivered, counted apart from the model, no lossless
       drop, no frame lost at the MAC and unicast lag 0.
   * - ``rep_stalled_pds``
     - small
     - Every cell and PD outside the headroom in use, hosts
       held and XOFF up on port 0 priority 3. Lossless broadcasts to host 0's
       functions, then 216 lossless unicast frames for them. The design review
       case has seven broadcasts of 65 copies. A small-build host has 17
       functions, so the test sends 15 (255 copies), which with the unicast
       frames again needs more PDs than the 416 the headroom keeps. The copies
       wait for PDs in the replication queue, which the model cannot time, so
       they are counted apart from the model. No lossless drop, and every queue
       in order.
   * - ``rep_headroom_last_copy``
     - small
     - A lossless 4,000-byte frame replicated to a function of stalled host 0
       and one of host 1 is put in headroom. XOFF stays up after host 1's copy
       is read and falls within 20 cycles of the read of host 0's copy, not
       before it.
   * - ``rep_wait_headroom``
     - small
     - Port 0 sends 64-byte lossless frames replicated to function 5 of
       stalled host 0 and to 15 functions of host 1, honoring XOFF, with
       ``REP_CELLS`` at 2,048. Copies are decided more slowly than frames
       arrive, and the replication queue raises XOFF. Function 5 has a MIN of
       40 cells and no host quota, so more of its copies need headroom than
       the 416 cells hold. The head waits with frames queued, no copy is
       dropped, and every copy arrives once host 0 reads.
   * - ``tx_smoke``
     - both
     - Doorbells of 60, 129, 1,500 and 9,216 bytes on every port, with
       functions bound to alternate ports. All sent.
   * - ``tx_throughput_64``
     - large
     - 6,000 64-byte doorbells over every function and class, alternating
       between the ports, MACs always ready. Over the second half of the
       fetches each port sends at least 31/75 (0.4133) frames per cycle and
       both together at least 62/75 (0.8267), the requirement's figures
       exactly. Nothing lost, FIFO order per queue.
   * - ``tx_throughput_129``
     - large
     - As above with 3,000 129-byte doorbells, at least 0.2330 frames per
       cycle per port (100 Gb/s).
   * - ``tx_throughput_jumbo``
     - large
     - 800 doorbells of 60 to 9,216 bytes, at least 34.72 wire bytes per cycle
       per port.
   * - ``tx_fairness``
     - small
     - Five functions of class 0 with weights 3, 5, 7, 11 and 19, 12,000 bytes
       of 60- to 9,216-byte frames per unit of weight, class paused until the
       buffer holds a backlog of each, MAC at 100 Gb/s. The pair bound holds
       from the release until the first function runs empty. The reference
       scheduler's spread on the same backlog is logged.
   * - ``tx_ets``
     - large
     - Port 0 with strict classes 7 and 6 and weighted classes 0 to 3 (weights
       1, 2, 3 and 5), one function each, all paused until the buffer holds a
       backlog, then released together. Every class 7 frame buffered at the
       release starts before any frame of a lower class, then likewise class
       6. The weighted classes keep the pair bound.
   * - ``tx_token_bucket``
     - small
     - R limited to 2,048 bytes per 1,024 cycles with a burst of 9,216 and
       jumbo doorbells, U1 and U2 unlimited on the same port and class, MAC at
       100 Gb/s. R keeps its token allowances at every fetch and frame. U1
       and U2 keep the pair bound, and over the second half they fill the
       port less R's allowance.
   * - ``tx_token_many``
     - large
     - 113 functions limited to 10 Mb/s (10 bytes every 2,880 cycles, burst
       9,216) ring 9,216-byte doorbells beside unlimited U on port 0 class 0.
       Each limited function gets one fetch. Once their frames are out, U
       fills the port for 12,000 cycles, less the limited allowances.
   * - ``tx_cap_claim``
     - small
     - ``TX_PC_CAP`` of port 0 class 0 at 144 cells, filled exactly with four
       functions' 64-byte frames while the class is paused. J rings 9,216-byte
       doorbells and the class is let out 16 frames at a time. No other fetch
       against the cap is issued until J's is. Then, with the port ready half
       the time, J sends no less than each 64-byte function less ``2G``
       until J runs empty.
   * - ``tx_paused_class``
     - large
     - Port 0 class 3 paused from the start, class cap shift 1. F rings class 3
       and class 0 doorbells, eight more port 0 functions ring class 3, and 16
       port 1 functions ring 64-byte class 3 doorbells. F's class 3 stays
       within its class cap and port 0 class 3 fills its cap to within one
       frame. F's class 0 is all sent, and port 1 sends at least 0.4133
       frames per cycle over the second half.
   * - ``tx_pfc``
     - large
     - Port 0 carries class 2 (9,216-byte frames) and classes 0 and 1, port 1
       class 2, MACs at 100 Gb/s. ``pause_rx[0][2]`` rises five times, the first
       while a class 2 frame is on the wire. At most 18,432 bytes of class 2
       start after each rise, port 1 keeps sending class 2, and classes 0 and
       1 fill port 0 while class 2 is paused and keep the pair bound.
   * - ``tx_backpressure``
     - small
     - Port 0 paused on every class, caps adding up to the buffer, doorbells
       for three times the buffer, with ``m_fetch_ready`` at 60%, doorbell
       gaps and data gaps. Every fetch fits the model, and a head that fits
       every cap waits only behind another queue's claim. Bad length, class
       and function doorbells count as TX errors. A disabled function's
       doorbells return credits and do not count. A doorbell to a full FIFO
       sets ``DB_OVF``. Nothing is lost after the release.
   * - ``tx_data_errors``
     - small
     - 120 fetched frames, one in three with a data fault (error flag, long,
       unterminated, short, length mismatch, ``tkeep`` hole, bad last
       ``tkeep``). Then, paused, the buffer is filled to 18 cells short of
       each cap, two faulty 9-cell frames per class are fetched into it, and
       64-byte frames fill it again. Each class ends exactly at its cap.
   * - ``tx_reset``
     - small
     - Reset in mid-traffic with a doorbell, a data beat, ``m_fetch_ready``
       and port ``tready`` offered through reset. Nothing is taken in reset
       or before the RX ingress is ready again, the doorbell is served after,
       no frame from before the reset appears, and later traffic checks
       exactly.

Tests that fail on a listed known issue are marked in ``KNOWN`` of
``test_tx.py`` with the strict ``KnownIssue`` mechanism described under
Design review cases.

Cover points
------------

The cover points are sampled with cocotb-coverage and exported per test to
``build/verif/coverage``, and those of the transmit tests per build to
``build/verif_tx/coverage``.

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
   * - ``tx.doorbell.outcome``
     - Queued, TX error, disabled function, full FIFO
   * - ``tx.fetch.fault``
     - None, error flag, long, unterminated, short, length mismatch, ``tkeep``
       hole, bad last ``tkeep``
   * - ``tx.frame.size`` and ``tx.port.mode``
     - The RX size bins, and a MAC always ready, ready at random or paced at
       100 Gb/s
   * - ``tx.pause.rise``
     - ``pause_rx`` rising during a frame on the port, and between frames

Not covered yet
---------------

* FLR is not built, and there are no tests for it here.
* The transmit tests marked as known issues in ``test_tx.py`` fail on the
  TX path as built. The port scheduler's ``a_pend_room`` assertion stops the
  simulation under 64-byte traffic (``tx_throughput_64``, ``tx_paused_class``)
  and after a fully paused port is released (``tx_backpressure``,
  ``tx_data_errors``, ``tx_reset``), and every later test of the build
  fails with it. The cap claim has no effect (``tx_cap_claim``), a limited
  function is fetched beyond its token allowance right after its limit takes
  effect (``tx_token_bucket``), and four maximum frames of a paused class
  start after ``pause_rx`` rises (``tx_pfc``, run alone). ``tx_ets`` and
  ``tx_throughput_jumbo`` pass when run alone. The checks after each failure
  point have not run.
* The fairness runs are a few thousand decisions long. The drift of a rounded
  reciprocal would cross the bound only after about 1.45 million decisions with
  16 fraction bits, which no simulation here reaches.
* Physical PD exhaustion is driven only by ``review_lossless_pds`` and
  ``rep_stalled_pds``, because elsewhere the register rules keep the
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
     - Expected failure. 20,000 64-byte frames at line rate to the 520 queues
       of one host, then of each other host in turn. Lag 0, nothing lost,
       delivery rate at least 0.8267 and the held buffer levelling off. It
       fails as the known issue on the delivery rate or the levelling.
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
     - Port 0 sends 64-byte lossy broadcast to every VF at line rate and port
       1 unicast at line rate, for 8,000 cycles, with ``REP_LIMIT.LOSSY`` of 8
       frames. Each port is a MAC with a FIFO of 4,096 bytes that cannot stop
       its wire. Every unicast frame must be delivered with a lag of 0 and
       none lost at the MAC, ``CNT_ADMIT`` and ``CNT_DROP_LOSSY`` must account
       for every broadcast copy delivered or not, and no lossless drop is
       counted.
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

These cases are written for FLR and will become tests when it is in the
build. The lossless and watchdog cases of rows 1, 5 and 13 are tests in
``tests_lossless.py``. The transmit rows are tests now: ``tx_data_errors``
(row 4), ``tx_throughput_64`` and ``tx_pfc`` (row 8), ``tx_paused_class``
(row 9), ``tx_token_bucket`` and ``tx_token_many`` (row 14) and
``tx_cap_claim`` (row 15), listed under Transmit path.

.. list-table::
   :header-rows: 1
   :widths: 18 6 40 36

   * - Case
     - Row
     - Stimulus
     - Expected result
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

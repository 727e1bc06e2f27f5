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

* **MAC.** An ``AxiStreamSource`` that builds each 1,024-bit beat at once
  (``MacSource``) sends each frame with its sideband on the first beat. Later beats carry random sideband bits, and ``tuser`` is random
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
  classes. It selects the function whose next turn has the smallest finish tag
  (its tag plus the charge of the next decision). A second scheduler model
  decides turns ahead of service, and a turn adds its 2,048 bytes to the credit
  when its service begins, so no decision grants more. A function that joins
  starts at ``max(T, Vs)``, and every decided turn whose finish tag is above
  the joiner's is named. A named turn that has sent a frame is kept whole, the
  others are withdrawn and refunded, and a turn of a function whose FLR has
  marked it gives nothing back. Its unit tests give the findings of the design
  review in the model: one turn ahead costs 13,311 bytes against 12,672 without
  the withdraw and 2,048 with it, and in the search-window case i sends 13,247
  bytes before j with start tags and 1,984 with finish tags. They also show two
  cases in which the specification's rules still exceed the bound, described
  under Closure review tests. The admission model keeps the headroom PD reserve (a PD per
  headroom cell of each lossless port and priority, for single-copy frames
  only). A single-copy lossless frame that finds no unreserved PD goes on to
  HEADROOM, a lossy one is refused, and a replicated copy waits, so the model
  admits it. Replicated copies in HEADROOM are counted apart, against their
  limit of ``REP_CELLS / (ports * classes)`` PDs per pair. The model keeps a
  replication queue. A lossless replicated copy that no pool takes waits at its
  head with every later replicated copy behind it, and unicast frames pass it.
  The testbench decides one waiting copy per cycle against the accounts of that
  cycle, so a copy that waits while the hosts are held is admitted once a read
  returns room. The wait bound of one watchdog tick runs from the cycle the copy
  first waited. A waiting copy is decided with the class lossless or lossy as
  the active configuration has it at that time. A replicated frame accepted
  while a function is in FLR loses that function's copy with no event, and the
  sweep clears the function from every entry behind a waiting head, while the
  copies of the head entry are refused as lossy drops. Which later copies go
  back to the head with a waiting copy is not specified, so tests do not sweep
  their functions. A copy decided while
  the hosts read may be decided a few cycles apart from the design, so tests
  check its outcome by the rules only (see ``admission_credit_hold``). Copies refused in watchdog drop mode count as lossy and as
  watchdog drops. Which replicated frames the replication queue drops, and
  when a queue enters drop mode, depend on timing, so the tests tell the
  model. The model has its own unit tests (``dv/model/test_model.py``), which
  check the alpha closed form at every code, the pool order, host quota,
  headroom per frame, ECN, the PD reserve, watchdog drop counts, the waiting
  head and its bound, FLR and commits at a waiting head, and the fairness bound
  on the model's own sequences. The admission unit's random run
  ``test_wait_model_random`` checks the waiting head against the model (see
  the design review, row 48).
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
* The statistics window and every ``XOFF_TIME`` and ``PAUSE_TIME`` equal the
  expected values (see `Statistics window`_).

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
* **Host scheduler line rate.** The host scheduler's unit tests
  ``host_line_rate`` and ``host_line_rate_dominant`` offer 24,000 64-byte
  frames of both ports to one host of the large build (8,000 at the small
  build's one port), against a grant engine model that takes one frame per
  cycle. The first spreads the frames over every queue of the host. The second
  sends three quarters of them to one function, at equal weights, and the rest
  to random functions of the host, each to a random class. Both pass when the
  frames held for the host come back, in the last quarter, to their level at
  the middle frame, with every frame that arrived in between taken. Each
  cycle without a frame while frames arrive is counted by its cause: grants
  held that send nothing, the head of the turn queue waiting for its
  function's entry, a turn being picked with no grant out, an empty turn queue
  while a search runs, or a withdraw. The grant engine model ends the grants
  behind an ending grant that cannot send in the same cycle, as the queue
  manager does, and sends their results one per cycle.
  ``host_line_rate_dominant`` is a listed known issue of the large build.
  There the host takes 0.6787 frames per cycle. The dominant function wins 496
  of 5,725 decisions and takes 28.0 frames with each, and the cycles without a
  frame are 14.6% with grants held, 6.3% waiting for a search, 4.3% with the
  head of the turn queue waiting and 5.3% picking.
  ``host_line_rate_one_function`` sends every frame to one function, each to a
  random class of weight 1, behind a backlog of 48 frames a class, and passes
  when the backlog has drained by the middle frame and the function is
  delivered at the line rate over the second half. Each turn spends its credit
  in one or two classes, and the function's next turn must not wait for the
  results of the grants picked ahead that end with no frame.
* **Held buffer.** In ``line_rate_all_hosts`` the held copies of a host level
  off when their mean at the end of the offered run is at most one copy per
  function of the host above their mean at three quarters of it. The one-host
  runs (``review_egress_fifo``, ``line_rate_heavy_joins``,
  ``line_rate_dominant`` and ``line_rate_dominant_seed``) use a stricter
  judge. The held copies are averaged over the third quarter and over the
  last quarter of the run, cut at the arrivals of its frames, and the last
  mean must be no higher than the third.
* **Rate windows.** Each rate is measured over the shortest run that decides
  it, and the held copies are judged over the same run.
  ``line_rate_all_hosts`` and ``review_egress_fifo`` send 20,000 frames (about
  24,300 cycles, the rate over the last 12,100). The first delivered 0.82672
  frames per cycle and the second 0.82659 and 0.82661 (hosts 0 and 1), each
  within 0.0001 of 62/75, and one held copy more or less at an end of the half
  moves the estimate by 0.00008, so a shorter run would not decide either.
  ``line_rate_heavy_joins`` sends 5,000 frames (about 6,000 cycles): its host
  falls 0.12 frames a cycle behind, which any run of a few thousand cycles
  shows. ``line_rate_dominant`` sends 20,000 frames like
  ``review_egress_fifo``, because a host that keeps up with its dominant
  function has to be judged to the same 0.0001. The commit tests
  (``fairness_weight_commits`` and its mix) run 5,000 cycles before the first
  request and 6,000 after each of six commits, which at one cell every
  other cycle is about 440 deliveries per interval. ``tx_throughput_64`` and
  ``tx_throughput_129`` ring 1,500 and 1,000 doorbells, and the rate is taken
  over the second half of the fetches (about 750 cycles), where each port
  sends 6 to 18% above its figure.
  ``tx_throughput_jumbo`` keeps 800 doorbells, because with fewer the buffer
  takes nearly all of them at once and the fetches end within a few hundred
  cycles. The isolation windows (20,000 cycles in ``isolation``, 60,000 in
  ``flr_shares``) and those of the requirement tests are set by the pair
  bound, as their rows say.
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

Simulation time
---------------

A test's time is its simulated cycles times the cost of a cycle. We measured
both per test, before and after the changes below, on the shared 8-core
machine (load about 30), where a wall time is two to four times the CPU time.
The "before" runs are the suite at commit ``cd55115`` with 6 workers, the
"after" runs this branch with 5 workers and ``--no-public-flat-rw`` (see
below). The times in the table are each simulation's own wall time, as
cocotb reports it. Cycles do not depend on the load.

* **The model.** ``hum_tb_top.sv`` copies every input but ``clk`` and
  ``rst_n`` at the falling edge and gives the copies to the design. The
  testbench drives the inputs just after a rising edge, so the design sees the
  same values at the same edges. The clock is written at once in its time step
  instead of deposited, which cost a first evaluation of each step that changed
  nothing. ``hum_tb_top.vlt`` lists what VPI may read (everything) and write
  (the harness ports). With the runner's ``--public-flat-rw`` Verilator has to
  assume any variable may be written between two evaluations and reevaluated
  the design's combinational logic at each of them, five times a cycle: on the
  large build that was about 55% of the time. Built with
  ``--no-public-flat-rw`` (asked of ``dv/common/sim.py``) that logic runs once a
  cycle.
* **The testbench.** The statistics monitor, cycle count, DMA engine, ready and
  ingress counts, replicated copy decisions, TX step and FLR irq watch run as
  one task at each rising edge, in their old order. The port watch sleeps
  between resets, the DMA engine writes its inputs only when they change, hot
  signals are read straight into integers, the MAC builds a 1,024-bit beat at
  once, and the TX drain counts waiting doorbells as they change instead of
  summing 4,160 deque lengths a cycle.
* **The tests.** The FLR tests, ``stats_pause_time`` and ``fairness_join_flr``
  read the statistics window once at the end, not twice. The end read is now
  the largest part of most tests: about 22,000 cycles on the small build and
  15,700 on the large one (see `Statistics window`_). The rate windows are
  those of `Measurements`_.

.. list-table::
   :header-rows: 1
   :widths: 34 8 14 14 14 14

   * - Test
     - Build
     - Before, s
     - Before, cycles
     - After, s
     - After, cycles
   * - ``flr_smoke``
     - large
     - 2,361
     - 121,272
     - 184
     - 105,432
   * - ``tx_token_many``
     - large
     - 1,585
     - 81,660
     - 112
     - 81,660
   * - ``reset_both_directions``
     - large
     - 1,248
     - 54,344
     - 66
     - 38,504
   * - ``review_egress_fifo`` host 1
     - large
     - 1,226
     - 49,713
     - 43
     - 49,713
   * - ``review_broadcast``
     - large
     - 1,161
     - 45,994
     - 93
     - 45,994
   * - ``lossless_129``
     - large
     - 1,039
     - 35,220
     - 39
     - 35,220
   * - ``line_rate_all_hosts``
     - large
     - 1,033
     - 44,466
     - 113
     - 44,466
   * - ``flr_shares``
     - small
     - 903
     - 121,069
     - 61
     - 98,965
   * - ``tx_throughput_64``
     - large
     - 615
     - 31,454
     - 50
     - 26,848
   * - ``stats_latch_rules``
     - large
     - 291
     - 15,488
     - 11 (alone)
     - 15,488
   * - ``line_rate_heavy_joins``
     - large
     - -
     - 56,691
     - 50
     - 33,326
   * - ``fairness_pcie_limited``
     - large
     - 983 (8 workers)
     - 64,286
     - 56
     - 64,286
   * - ``admission_min``
     - small
     - 169
     - 24,571
     - 7
     - 24,571
   * - The 108 simulations both runs had
     -
     - 33,470
     - 4,608,870
     - 3,060
     - 4,038,088

A dash is a test the before run had not reached when we took its figures; the
wall time of ``fairness_pcie_limited`` is the one given for the 8-worker run.
One test's CPU time, measured alone: ``flr_smoke`` on the large build 334 s
before and 89 s after, on the small build 44 s and 12 s, ``stats_latch_rules``
on the large build 39 s and 12.5 s, ``admission_min`` 16.2 s and 6.7 s.
Without ``--no-public-flat-rw`` the same four took 182, 18, 24 and 10.9 s.
The whole of ``dv/top`` (135 tests, 128 simulations) took 2,431 CPU seconds
after, builds aside, against about 7,000 before (its cycles times the CPU per
cycle measured above).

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
       lossless frames charge headroom once. A replicated lossless copy that
       finds the headroom full waits at the head of the replication queue while
       the hosts are held, and it and the copies behind it are admitted once the
       hosts read. Lossy and lossless drops counted apart.
   * - ``admission_credit_hold``
     - small
     - Every rule above at once (MIN, each alpha code on two functions, a
       host quota, ECN, lossless headroom, 15% replicated frames), with the
       hosts held by withholding PCIe credit, so that nothing is dequeued
       while the accounts fill. A lossless replicated copy waits at the head
       with the later replicated frames behind it. The counters must equal the
       model before the drain. The copies still waiting are decided while the
       hosts read, so every lossless one must be delivered and each lossy one
       may be admitted or refused. After the drain the counters must equal the
       model for every other copy and the deliveries for the waiting ones.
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
   * - ``credit_return_range``
     - both
     - Right after the initialization sweep, descriptor returns of 255 for
       every value from ``functions`` to 511, one per cycle, starting with
       260, 511, 472 and 261 (93, 155, 350 and 511 in the small build). Every
       host is ready and holds PCIe credit, and one 64-byte frame goes to each
       function. Returns at or above ``functions`` are ignored, so no frame
       may arrive before 4,000 cycles pass without one. Then each function
       gets one descriptor and every frame must arrive.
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
``test_sched.py`` and ``test_lossless.py``, each test in its own simulation. The
end-of-test checks above apply to every test. Lossless tests use class 3,
lossless on every port with the default headroom of 416 cells and the default
thresholds, so XOFF follows the headroom charge.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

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
   * - ``fairness_join_at_vtime``
     - small
     - Function j (weight 8) is served once and then idle for 2,000 cycles, so
       its tag sits at virtual time. Function i (weight 1) has sent the first
       1,024-byte frame of the turn in service, whose second frame waits for
       PCIe credit, and a turn of 2,047 and 9,216 bytes is decided after it
       when j joins. i sends at most 12,672 bytes before j's first byte, and
       the bound holds until one of them runs empty.
   * - ``fairness_join_sweep``
     - small
     - 20 episodes. Function i (weight 1) is queued with a turn of 2,048 bytes
       (32 frames of 64 bytes), a turn of 2,047 and 9,216 bytes and 32 more
       small frames while the host is held. The host is then released to
       every other cycle, so that queues build, and 32 frames of 1,024 bytes
       of function j (weight 8) arrive 12 to 31 cycles after the release, one
       cycle apart. This puts a join in 20 consecutive cycles, more than one
       decision interval, and before, in and after the cycle of the first
       dequeue of i's second turn. That dequeue falls between arrivals 20 and
       21 cycles after the release in the design as built. The bound holds
       over every backlogged window, and over the span from the cycle j was
       surely queued to its first frame, in which i may receive no more than
       12,672 bytes.
   * - ``fairness_join_commit``
     - small
     - 9 episodes as in ``fairness_join_sweep`` with j arriving 16 cycles
       after the release. Each episode commits weights for i and j that are
       doubled or halved together, with a new weight for an idle function.
       The request is timed from the length of the commit before, so that
       ``STATUS.COMMIT_DONE`` is seen from 24 cycles before to 24 cycles after
       j's arrival in steps of 6. The ratio stays 1 to 8, so the bound reads
       the same with either set of weights, and it holds over every
       backlogged window.
   * - ``fairness_join_flr``
     - small
     - 7 episodes as in ``fairness_join_sweep`` with j arriving 16 cycles
       after the release. An FLR of i takes effect 4 to 28 cycles after j's
       first frame arrives, in steps of 4, so that it meets the withdraw of
       i's turn. Every FLR completes, no frame of i leaves after its
       completion, all 32 frames of j arrive, and the bound holds over every
       backlogged window before the FLR.
   * - ``fairness_weight_commits``
     - small
     - Functions 1, 6 and 11 of host 0 with weights 1, 25 and 148 and a
       ``MIN`` of 1,200 cells each, so that no copy is refused. Each has 24
       frames of 60 to 1,500 bytes sent and not yet delivered at all times,
       the link is paced by one cell of PCIe credit every other cycle and
       descriptors are plentiful. 5,000 cycles after the release the weight
       of function 1 is committed to 255, and six commits alternate 255 and 1,
       6,000 cycles apart. An interval of constant weights starts at the
       frames surely dequeued after ``STATUS.COMMIT_DONE`` was seen (the
       first ``egress_frames`` delivered after it are skipped) and ends at the
       last frame delivered before the next request. The bound holds for
       every pair over every backlogged window of every interval, and over
       the interval before the first request, and each pair shares at least
       100 deliveries in each.
   * - ``fairness_weight_commits_mix``
     - small
     - As ``fairness_weight_commits`` with weights 2, 150 and 173, the weight
       of function 1 committed to 200 and back to 2.
   * - ``turn_credit_cleared``
     - small
     - Function 17 (weight 1) and function 22 of the same host (weight 8),
       which is kept with 48 frames of 60 to 1,518 bytes waiting. In each of
       8 cases, with the link always ready, function 17 gets frames in class
       3 that leave a debt, then frames in classes 0 and 2. Its first turn
       leaves class 0 a positive deficit below the next turn's credit, and
       the next grants class 0 its deficit with class 2 behind it, both
       running empty. In the first case the credit is -20, the deficit
       1,975 and 838 bytes of credit are left at the close. The link is
       then held while function 22 fills up, function 17 gets 40 frames of
       60 bytes in class 1, and the link is released at 40% of cycles. Each
       run of function 17's frames between frames of function 22, with
       function 22 surely backlogged, is one turn, and it sends less than
       2,048 bytes ahead of its last frame. The bound holds over every
       backlogged window.
   * - ``line_rate_heavy_joins``
     - large
     - 5,000 64-byte frames at line rate to host 0, half to the queues of one
       function and half to the other 64 functions of the host at random, so
       that they keep joining and leaving while the first stays backlogged.
       Lag 0, nothing lost, delivery rate at least 0.8267 with the held buffer
       levelling off, and the bound holds for every pair over every backlogged
       window. Expected failure on the delivery rate and the levelling.
   * - ``line_rate_dominant``
     - large
     - 20,000 64-byte frames at line rate to host 0, each to function 3 with
       probability 3/4 and otherwise to a function of the host at random, in
       a random class at the reset class weights. Descriptors are returned
       one pulse a cycle, round robin over the host's functions, each pulse
       filling the next function below 255 back to 255. PCIe credit stays
       near 16,000 cells and the link is always ready. Lag 0, no copy
       dropped, delivery rate at least 0.8267 and the held buffer levelling
       off as in ``review_egress_fifo``. Expected failure on the delivery
       rate and the levelling.
   * - ``line_rate_dominant_seed``
     - large
     - As ``line_rate_dominant`` with the seed that ``HUM_DOMINANT_SEED``
       gives and a dominant function of host 0 drawn from that seed.
       ``make test`` runs seed 501, and ``HUM_DOMINANT_SEEDS=all`` runs seeds
       501 to 508, each in its own simulation. Expected failure on the
       delivery rate and the levelling.
   * - ``line_rate_dominant_classes``
     - large
     - The traffic and credits of ``line_rate_dominant`` with another seed
       and function 0 dominant. Lag 0, no copy dropped, every frame delivered
       exactly once in the order of its queue, and a delivery rate of at
       least 0.8267. Unlike ``line_rate_dominant`` it does not judge the held
       buffer. Expected failure on the delivery rate.
   * - ``line_rate_one_function_classes``
     - large
     - As ``line_rate_dominant_classes`` with every frame to function 3 of
       host 0, each in a random class. Expected failure on the delivery rate.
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
       ``REP_CELLS`` at 1,664, so that the pair's share of replicated PDs is
       416 like its headroom. Copies are decided more slowly than frames
       arrive, and the replication queue raises XOFF. Function 5 has a MIN of
       40 cells and no host quota, so more of its copies need the HEADROOM
       pool than the 416 hold. The head waits with frames queued, no copy is
       dropped, and every copy arrives once host 0 reads.
   * - ``rep_wait_stalled_host``
     - small
     - As ``rep_wait_headroom`` with host 0 not reading until the end,
       ``WDOG_LIMIT`` at reset and ``WDOG_TICK`` at 8,192. The waiting copy is
       refused within ``T + 8`` cycles of its first wait, the queue then
       empties with later copies for function 5 refused as lossless drops, and
       lossy unicast frames for host 1 sent during the wait are delivered.
   * - ``lossless_rep_headroom``
     - small
     - Design review row 46. Classes 2 and 3 are lossless on port 0,
       ``SHARED_SIZE`` is 0 and ``REP_CELLS`` 1,200. Class 2 64-byte
       broadcasts to 15 functions of stalled host 0 take all 300 PDs that
       replicated copies of the pair may hold in HEADROOM, so the next copy
       waits at the head of the replication queue. Ten class 3 jumbo frames
       replicated to two functions of stalled host 1 queue behind it, and
       XOFF of priority 3 must stay low. Host 0 then reads, the jumbo frames'
       copies go to the HEADROOM pool of priority 3, and from the XOFF edge
       that follows the partner sends 129-byte unicast frames to host 1 until
       it has honored XOFF for 1.5 us. No lossless drop is allowed, and every
       copy must arrive once host 1 reads. Before replicated frames charged
       their own share, 98 of the 126 unicast frames were dropped.
   * - ``rep_limit_over``
     - small
     - Design review finding on the broadcast limit, scaled to the small
       build. Port 0 sends 129-byte frames at line rate for 20,000 cycles,
       every tenth copied to 16 functions (8 on each host) and the others to
       8 unicast tenants of lossy classes 0 and 1 within their MIN pools. The
       copies need 0.745 cells per cycle against the 0.581 that unicast
       leaves, so reads run at 1.16 cells per cycle, as the 1.21 of the large
       build with one copy on each of four hosts. ``REP_LIMIT.LOSSY`` is set
       to 32 entries, because the backlog grows by about one entry every 190
       cycles and would reach the reset value of 128 only after about 25,000
       cycles. The replication queue must reach the limit, and at least one
       replicated frame must be dropped whole. Unicast is taken with lag 0
       and delivered as the model decides. Each replicated frame reaches all
       its functions or none, and the counters add the copies of every frame
       dropped whole as lossy drops.
   * - ``rep_limit_under``
     - small
     - As above with 12 copies, 0.559 cells per cycle or 96% of the
       allowance. Every copy is delivered.
   * - ``rep_limit_lossless``
     - small
     - As ``rep_limit_over`` with the broadcast in lossless class 3 and a
       partner that honors XOFF. The replication queue pauses the partner, no
       replicated frame is dropped and no lossless drop is counted.

``rep_limit_over`` reaches 32 entries and drops 70 of its 466 replicated
frames whole, with no unicast frame refused and a unicast lag of 0.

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
* The statistics window and the pause times, as on the receive side.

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
   * - ``tx_smoke``
     - both
     - Doorbells of 60, 129, 1,500 and 9,216 bytes on every port, with
       functions bound to alternate ports. All sent.
   * - ``tx_throughput_64``
     - large
     - 1,500 64-byte doorbells over every function and class, alternating
       between the ports, MACs always ready. Over the second half of the
       fetches (about 750 cycles) each port sends at least 31/75 (0.4133)
       frames per cycle and both together at least 62/75 (0.8267), the
       requirement's figures exactly. Nothing lost, FIFO order per queue.
   * - ``tx_throughput_129``
     - large
     - As above with 1,000 129-byte doorbells (about 760 cycles measured), at
       least 0.2330 frames per cycle per port (100 Gb/s).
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
       doorbells and the class is let out 16 frames at a time. Apart from the
       fetch of the claim that stands when J rings, no other fetch against the
       cap is issued until J's is. Then, with the port ready half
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
   * - ``tx_budget_discard``
     - small
     - Port 0 held. Frame A of class 1 (8 cells) fills the port FIFO, and a
       64-byte frame B of function G waits behind it in the read context. An
       FLR of G discards B, whose slot returns before A leaves. C (9,216 bytes)
       and D (9,088 bytes) of class 1 follow, so A, C and D hold 151 cells
       together, and D must wait for A. Then ``pause_rx[0][1]`` rises and the
       port is released. At most 18,432 bytes of class 1 start after the
       rise, and B is never sent.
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

Statistics window
-----------------

Every top-level test ends by reading the statistics window over APB and
comparing it with counts the testbench keeps itself. The check runs from the
common teardown (``check_counters`` on the receive side and ``tx_check`` on the
transmit side), and the few tests that end without either call it directly.
Every count is cleared when ``rst_n`` is low.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Counter
     - Expected value
   * - RX packets, bytes
     - Frames whose last beat the host sinks took, by the function, class and
       length of their sideband.
   * - RX lossy, lossless and watchdog drops, ECN marks
     - The admission model's events per queue. A replicated frame dropped whole
       counts in no queue.
   * - TX packets, bytes
     - Frames whose last beat a port MAC took, by their sideband.
   * - TX drops
     - Fetched frames the DMA model answered with a data fault.
   * - ``XOFF_TIME``, ``PAUSE_TIME``
     - Edges at which the monitor sampled ``xoff_req`` or ``pause_rx`` high.
   * - RX and TX pause time (``STAT[9]``, ``STAT[10]``)
     - Edges at which the queue's bit in the non-empty bitmap of its queue
       manager was set and its pair was paused: ``xoff_req`` of its class on
       any port for an RX queue, and ``pause_rx`` of its class on the port
       its function was bound to when the bit rose for a TX queue.

Some copies are not decided by the model: the replicated copies that a test
counts apart from it, and every copy offered while the scoreboard is loose.
For a queue that has any, its drop counters must lie between the model's count
for its other copies and that count plus the undecided copies that never
arrived. Its marks must be at least the undecided copies that arrived with
their ECN bit set, and at most that plus the ones that never arrived.

The pause times are read and written in the first cycle of the access phase,
so the monitor takes the APB edges of each access and expects exactly the
cycles up to its setup cycle. They count from the first cycle after ``rst_n``
rises, the initialization sweep included. A per-queue counter is served in a
cycle that its sources leave free, which the ports do not show, so a read while
its queue takes events must lie between the counts before and after the
access.

The specification takes a queue's state from the non-empty bitmaps of the RX
and TX queue managers, so the monitor samples both bitmaps at every edge
beside ``xoff_req`` and ``pause_rx`` and counts each queue's paused edges. It
keeps the counts of every queue at the setup edge of each pause-time read,
and a read must return exactly the count up to that edge, in mid-backlog as
after it. A block whose ``STAT[9]`` ends with PSLVERR has no per-queue pause
times, and the end-of-test read then leaves them out with a warning. Only the
directed test below fails on that.

Drop mode of a host link discards frames that the scoreboard then gives up.
Each admitted copy that a test gives up can be such a discard, so the upper
bound of ``STAT[4]`` of its queue grows by one for it. A test that knows its
discards counts them in the model, which gives the exact value.

The small build reads all 136 queues. Reading one queue takes a ``STAT_INDEX``
write and 18 reads, and its two pause times another two writes and four reads:
about 160 cycles, because the low word of a counter takes 9 cycles to read (7
wait states) and every other access 3 or 4. So the large build reads the queues
that the test touched (a frame or doorbell offered to it, or any event
counted), a fixed random sample of 64 of them when there are more, and a fixed
random sample of 32 others, both seeded by the test's seed. The end read takes
about 22,000 cycles on the small build and 15,700 on the large one, the largest
part of most tests (see `Simulation time`_).

The directed tests live in ``dv/top/tests_window.py`` and run through
``dv/top/test_window.py``, each test in its own simulation. All but
``stats_tx_rebind``, which needs two ports, run on both builds, and each ends
with the checks above.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and pass condition
   * - ``stats_latch``
     - RX and TX traffic runs on other queues throughout. A queue's RX byte
       counter is written to 4,095 below ``2^32`` and takes two 1,500-byte
       frames. Its low word is read, a third frame carries it past ``2^32``,
       and the high word must still read 0. Pairs read while 40 more frames
       arrive must lie between the counts before and after the access. The
       same is done with a ``PAUSE_TIME`` written to 255 below ``2^32`` and
       ``pause_rx`` held high for 400 cycles between the two words.
   * - ``stats_carry``
     - ``0xFFFFFFFF`` is written to the low word of all nine counters of five
       queues and of every pause time. Two frames, a lossy drop of a disabled
       function, two ECN-marked frames, a lossless frame held in the buffer
       (with an XOFF threshold of one cell), two TX frames, a faulty fetched
       frame and 300 cycles of ``pause_rx`` must each carry into the high word,
       and counters without events must still read ``0xFFFFFFFF``. A high
       word written alone leaves the low word.
   * - ``stats_clear``
     - After traffic, two reads without events agree. Writing zero to both
       words clears every counter of three queues and two pause times, they
       stay zero for 500 cycles and then count one new frame from zero. A
       ``PAUSE_TIME`` cleared while ``pause_rx`` is high counts exactly the
       cycles after the first access cycle of its low-word write. With
       the low word at ``0xFFFFFFFF``, a clear that writes the high word first
       keeps the carry of a frame between the two writes (``2^32``), and one
       that writes the low word first keeps only that frame.
   * - ``stats_latch_rules``
     - A high word read before any low word reads zero. After a low-word read,
       high words of other queues and of the pause times return the latched
       word across ``STAT_INDEX`` writes and counter writes. A ``PAUSE_TIME``
       low-word read loads the latch too, and a high word written since
       does not change what its read returns.
   * - ``stats_whole_drop``
     - ``REP_LIMIT.LOSSY`` of zero. Two lossy replicated frames, one of them
       with a data error, are dropped whole, and so is a lossless replicated
       frame with a data error. ``CNT_DROP_LOSSY`` rises by their copies, and
       the queues of the copies count nothing but the lossless frame sent
       after them.
   * - ``stats_tx_rebind``
     - Large build. Eight 64-byte frames of one queue wait in held port 0
       when a commit binds the function to port 1, and eight more wait in held
       port 1. Both ports are released together. The window shows 16 frames
       and 1,024 bytes. The specification gives no order between the frames
       left on port 0 and the new ones on port 1, so the queue's order is
       checked on each port alone.
   * - ``stats_access_flood``
     - Every source counts in every cycle: 1,500 one-beat frames for a
       disabled function back to back, a host link draining 300 one-beat
       frames, back-to-back faulty fetched frames, and ``pause_rx`` held high.
       Every window access read meanwhile ends within the specification's 32
       cycles of access phase, and the host link's packet count lies between
       the counts before and after its access.
   * - ``stats_errors``
     - ``STAT_INDEX`` written with the number of queues, one more and 0xFFF
       fails and keeps its value. Every unlisted word of 0x0600 to 0x07FF
       fails on read (returning zero) and on write.
   * - ``stats_pause_time``
     - Runs from ``dv/top/tests_lossless.py``, small build. Class 3 lossless
       with ``XOFF`` 16 and ``XON`` 8 cells, raised and lowered three times by
       jumbo frames that H holds in its MIN pool, while queues (A, 3) and
       (B, 3) hold frames with no descriptors. Both are read in mid-backlog
       before, during and after each XOFF. A's queue is then emptied nine
       times with reads back to back from 0, 1 and 2 idle cycles, and at least
       one read must be accepted in the first cycle the queue is empty. 240
       frames then stream through both queues, so that they empty and refill
       in consecutive cycles and in the same cycles, with reads in between.
       TX queue (T, 1) holds 30 doorbells on a held port while ``pause_rx``
       of class 1 is toggled, and is read in mid-backlog and after it has
       drained. Every read must equal the monitor's count. Listed in
       ``KNOWN`` of ``test_lossless.py`` while ``STAT[9]`` ends with PSLVERR.
   * - ``reg_map_sweep``
     - Every listed address of the build reads without PSLVERR. Every unlisted
       word below 0x3000, and 512 words drawn with a fixed seed above it, read
       with PSLVERR and zero.

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per unit from ``formal/``, two at a
time, and fails on any result but PASS (FAIL, ERROR, UNKNOWN or a timeout). The
solver is Boolector through ``yosys-smtbmc``. Each proof reads the RTL with
``SYNTHESIS`` and ``FORMAL`` defined, instantiates the unit at a small size
with free inputs, and binds a check module (``hum_*_check``) that holds the
auxiliary state: a pipeline shadow, an ownership bitmap, a shadow queue or
shadow sums. The configurations are in ``formal/hum_formal_pkg.sv``, not in
the product package. The first cycle is reset and reset stays released after
it.

Every check module is written twice in one file. Under ``FORMAL`` its
properties are immediate assertions in a clocked block, the form that ``sby``
reads. Otherwise they are concurrent SVA, and the same module is instantiated
in the unit testbench, so every property also runs in Verilator on the unit
tests' traffic:

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Check module
     - Unit testbench
     - Properties
   * - ``hum_sel_check``
     - ``hum_sel_tb`` (all six sizes)
     - ``a_latency``, ``a_found``, ``a_minimum``, ``a_first_after_pointer``
   * - ``hum_acct_check``
     - ``hum_adm_tb`` (small build)
     - ``a_func_counters``, ``a_pool_counters``, ``a_port_counters``,
       ``a_pair_counters``, ``a_depth``
   * - ``hum_cb_check``
     - ``hum_cb_tb_top`` (every size)
     - ``a_alloc_free``, ``a_read_release_owned``, ``a_walker_release_owned``,
       ``a_conservation``, ``a_read_release_handed``,
       ``a_walker_release_handed``
   * - ``hum_qm_check``
     - ``hum_qm_tb`` (one instance for each of the first 16 queues)
     - ``a_fifo_order``, ``a_shadow_room``, ``a_pd_conservation``

Only the accounts proof's four lemmas (``a_charged_read``,
``a_released_read``, ``a_charged_written``, ``a_released_kept``) sit in the
proof top and do not run in simulation. They read internal signals and only
help the solver to the depth check.

In simulation the accounts check compares a different function, host, port
and class in every cycle, so a run visits every counter. The proof takes the
compared indices as free inputs held from the first cycle, which covers every
choice.

The proofs:

.. list-table::
   :header-rows: 1
   :widths: 16 40 22 22

   * - Proof (task)
     - Properties
     - Configuration
     - Mode and depth
   * - ``selector`` (``three``, ``two``, ``wide``)
     - The result is a candidate with the lowest key, no candidate with that
       key lies between the pointer and it, found is set exactly when a
       candidate was offered, and each search answers after the latency.
       A pointer at or past N counts as 0.
     - N = 5 with 6-bit keys and 3 slices per stage, N = 5 with 7-bit keys
       and 2 slices per stage (short last stage), N = 9 with 8-bit keys and
       3 slices per stage
     - k-induction, depth 8
   * - ``acct`` (``funcs``, ``pools``, ``ports``, ``pairs``)
     - Each counter equals the sum of its charges less its returns and
       releases, with a charge and a release of any counter in the same cycle
       allowed.
     - ``FORMAL_CFG``: 2 hosts of 1 function, 2 ports, 2 classes, 4 queues
     - k-induction, depth 3
   * - ``acct`` (``depth``)
     - The depth returned for a charge equals the queue's charges up to and
       including it less the releases offered two or more cycles earlier.
       Four lemmas tie the RAM reads and writes to the shadow sums.
     - as above
     - BMC, depth 16 (reset, the 4-cycle sweep, then 11 cycles of traffic)
   * - ``cell_buffer`` (``bmc``)
     - A written cell was free and is not released in the same cycle, every
       released cell was owned, a read and the walker never release one cell
       together, the free count equals the cells less those owned, and every
       cell released belongs to a frame whose release was handed over. The
       check links the cells in write order itself and counts the copy ends
       of each head cell, so it knows every chain without the unit.
     - 16 cells in 2 banks of 8 rows, free caches of 4. The environment
       reserves and writes frames of 1 to 4 cells into 4 slots, and releases
       each by data reads, by a chain on either reclaim port, or by two copy
       ends (one at a time or both at once), with link walks on held frames.
     - BMC, depth 19 (reset, the 8-cycle sweep, then 10 cycles of traffic)
   * - ``cell_buffer_full`` (``bmc``)
     - The properties of ``cell_buffer``, at a size that traffic fills, so
       that the last free cell is written in the cycle a read or the walker
       releases another.
     - 8 cells in 2 banks of 4 rows (``FULL`` set on the proof top), the same
       environment.
     - BMC, depth 16 (reset, the 4-cycle sweep, then 11 cycles of traffic,
       with the last free cell meeting a release at cycle 15)
   * - ``queue_mgr`` (``bmc``)
     - The watched queue (any one, chosen freely) delivers its PDs in enqueue
       order, flushed PDs included, with nothing lost or repeated, and the
       free PD count equals the spare PDs less those taken and not freed.
     - ``FORMAL_QM``: 4 queues of 2 functions and 2 classes, 16 PDs, 1 output,
       2 egress frames. Grants carry 8,192 bytes of credit and 1 to 3 frames,
       frames are 64 bytes, PCIe credit never runs out.
     - BMC, depth 13 (reset, the 4-cycle sweep, then 8 cycles of traffic,
       with the first dequeue possible at cycle 10)

Each BMC proof has a ``cover`` task of the same depth, which fails unless it
reaches every cover statement, so the depth is shown to hold these events:

* accounts: a charge and a release of one queue in the same cycle, and a
  charge that takes both of its counts from forwarding;
* cell buffer: a cell freed by a read, one freed by the reclaim walker, the
  last copy of a replicated frame ending, and a release in the cycle of a
  write (all by cycle 15); in ``cell_buffer_full`` also the write of the last
  free cell in the cycle of a release (``c_last_free_meets_release``, cycle 15);
* queue manager: a dequeue, a dequeue with a second PD of the queue behind it,
  and a flushed PD (all at cycle 10).

We ran the target on a machine shared with other builds (load about 25 on 8
cores), so the times below are upper figures and vary by a factor of two or
more from run to run. The whole target took 4 minutes 4 seconds with two jobs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Wall-clock time of its tasks
   * - ``selector``
     - 5 s (``three``), 8 s (``two``) and 125 s (``wide``)
   * - ``acct``
     - 10 s, 5 s, 11 s and 15 s for the four counter groups, 115 s for the
       depth, 1 s for the cover
   * - ``cell_buffer``
     - 22 s for the BMC, 6 s for the cover
   * - ``cell_buffer_full``
     - 150 s for the BMC and 15 s for the cover, run alone on the same loaded
       machine (``make formal-cell_buffer_full``)
   * - ``queue_mgr``
     - 51 s for the BMC, 30 s for the cover

We tried k-induction on the full cell buffer (``mode prove``, depth 12). The
base case passed and the induction step failed on
``a_walker_release_handed`` from a state that traffic cannot reach, so the
check module needs invariants that tie the walker's chain to the frames
handed over before the proof can close. Until then the cell buffer proofs stay
bounded, and conservation beyond their depth rests on simulation.

To see that the proofs can fail, each was run once against a fault planted by
hand in a scratch copy of the RTL, and each reported FAIL: the selector with
the slice test not complemented (``a_minimum``) and with the find-first
window starting one past the pointer (``a_first_after_pointer``), the cell
buffer with the reclaim walker releasing its stale pointer
(``a_walker_release_owned``) and walking one cell past the chain
(``a_walker_release_handed``), and the queue manager with a flush that does not
advance its pointer (``a_fifo_order``).

What the proofs leave out:

* Reset in mid-operation. Reset is applied once, in the first cycle.
* The BMC depths are short. The cell buffer proof does not reach a full
  buffer (16 writes after the sweep), so the last free cell released and
  claimed in one cycle is checked only in simulation, by the unit test
  ``last_free_cell`` with ``hum_cb_check`` bound in. Deeper free-list states (the list refilling the
  cache after many pushes) are likewise beyond the depth.
* The queue manager depth holds the first two or three dequeues only. An
  enqueue in the cycle that the dequeue empties the same queue is not
  reached in it, and rests on ``test_same_cycle_enqueue`` with the queue
  check bound in.
* The cell buffer proof returns no reservation (``rsv_ret_valid`` is low) and
  does not read cells without freeing them.
* The queue manager proof ties withdraw, pause and the function stops low and
  gives unlimited PCIe credit, so grants end only on their frame budget or an
  empty queue. It has one output, so two outputs never meet on one queue.
* The accounts proofs of the counters are unbounded, but they say nothing
  about admission choosing the right pool. That is the model's job in the
  admission tests.
* Progress within a bound is not proved. The grant engine's and the reclaim
  walker's progress rest on the simulation tests.

Function-level reset, reset and commit tests
--------------------------------------------

``dv/top/tests_flr.py`` is run by ``dv/top/test_flr_top.py``, each build in one
simulation. The testbench is the transmit one, with the function-level reset
added in ``dv/top/hum_flr.py``, so the receive and transmit end-of-test checks
both apply to every test. An FLR is started by a write of ``FLR_CTRL``, and
its completion is the first ``FLR_STATUS`` read that shows ``DONE``, or the
rise of ``irq`` with only ``INT_ENABLE.FLR`` set if that came first.

A frame of ``f`` that a read context has begun to read is still sent and
holds the FLR open, while frames of ``f`` waiting behind another function's
frame on a stalled link are discarded. ``flr_stalled_host`` checks both on a
stalled host. The other tests treat what ``f`` holds as
follows.

* From the start of the FLR, every copy and frame of ``f`` not yet delivered
  may arrive or be missing, but one that arrives must be whole and in queue
  order. The model refuses new copies of ``f`` as lossy drops, and the DMA
  engine model discards its doorbells, expecting their credits back.
* The model releases ``f``'s TX reservations at the start, which is no later
  than the block, so every fetch must still fit the model's accounts. A fetch
  of ``f`` that was not on offer in the 4 cycles after the ``FLR_CTRL`` write
  returned breaks the rule that a function in FLR is not fetched. Fetches of
  ``f`` that are answered in the FLR are expected to be dropped, and counted
  only if they carry a data error.
* At completion the model releases every copy of ``f`` still held. A frame of
  ``f`` whose last beat is taken at or after the completion fails the test, and
  so does any later arrival of a frame from before the FLR.
* The DMA engine model stops returning ``f``'s descriptors at the start and
  counts ``f``'s descriptors as zero at completion. A function that is then
  given more frames than descriptors fails the test.
* A copy that the FLR sweep clears from the replication queue is not an event,
  so the model takes back the decision it made for it at arrival. Where the
  copy may instead be decided before the sweep reaches it, a lossy drop is
  accepted in its place.
* Where the specification's duration rule applies, the time from the
  ``FLR_CTRL`` write to the rise of ``irq`` must be within it: ``2 *
  rep_entries + 80`` cycles for a function holding nothing, and ``2 *
  rep_entries + 16 * n + 600`` cycles with ``n`` frames queued and none
  started.

After each FLR the tests check that the function's accounts are empty and that
no cell was lost.

* **RX cells.** With the hosts held, MIN pools that add up to the buffer less
  two cells are filled exactly, two more one-cell frames take the last two
  cells, and a third is refused. A leaked cell or account refuses a frame
  that the model admits, and the scoreboard then fails.
* **TX account.** With the function's port paused, one-cell doorbells are
  fetched exactly up to the smallest of its quota, class cap and (port, class)
  cap, and no further.
* **Order and counters.** The scoreboards check queue order on every
  delivery, and the counters must equal the model at the end.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - Stimulus and pass condition
   * - ``flr_smoke``
     - both
     - F holds RX frames on held host 1, and TX frames and doorbells behind a
       paused port, beside G. ``FLR_STATUS`` is zero before, ``BUSY`` and
       ``ANY`` right after the start, and ``DONE`` with ``LAST`` equal to F
       after. A start with ``FUNC`` naming no function, and a second start of
       F in its FLR, end with PSLVERR. An FLR of an idle function first must
       meet the idle duration bound. Frames and doorbells for F during the
       FLR are refused. After it, F gets 2 descriptors and 4 frames, and
       exactly 2 arrive. Then the TX and RX checks above.
   * - ``flr_replicated_arrival``
     - small
     - The MAC at 0.2 beats per cycle. FLR of A after 8 beats of a unicast
       jumbo frame for A, then after 8 beats of a jumbo frame replicated to A
       and B. A receives neither, B's copy arrives whole, A's copy is swept
       without an event or refused as a lossy drop, and A takes traffic
       again.
   * - ``flr_replicated_read``
     - small
     - A jumbo frame replicated to A (host 0) and B (host 1). FLR of A while
       A's copy is on the link of host 0 at 5% ``tready`` with host 1 held.
       Then, with new A and B, while B's copy is on host 1 at 5% ``tready``
       and A's copy is queued without descriptors. Each time 40 jumbo frames
       of other functions pass through the buffer before B's copy is read,
       and B's copy must arrive intact.
   * - ``flr_stalled_host``
     - small
     - A's jumbo frame in A's MIN pool of 72 cells, with ``SHARED_SIZE`` 0,
       has started on host 0 when the host stalls. ``FLR_STATUS`` must read
       ``BUSY`` for 5,000 cycles, the frame is finished once the host is
       released, and A's MIN pool then takes exactly 72 cells and refuses one
       more. Then G's jumbo frame has started on stalled host 0 with a frame
       of A queued behind it. The FLR of A must complete within the duration
       bound with the host still stalled, and A's frame must never be sent.
   * - ``flr_first_cycle``
     - small
     - F holds RX frames without descriptors and TX frames behind a paused
       port. In the cycle after ``irq`` rises for its completion, a return of
       2 descriptors, three frames and a doorbell for F are offered. The
       descriptors are kept, so exactly two frames arrive until more are
       returned, and the doorbell is fetched and sent.
   * - ``flr_doorbells_fetches``
     - small
     - F and G ring 10 doorbells per class, the DMA engine answers fetches
       after 300 cycles and takes half of them, and the port is paused. F is
       reset with fetches outstanding and doorbells queued. F's credits all
       return, no frame of F leaves after ``DONE``, G loses nothing, and F's
       TX account is empty.
   * - ``flr_token_debt``
     - small
     - F is limited to 2,048 bytes per refill with a burst of 9,216. Two
       9,216-byte frames of F are fetched behind a paused class, so its unsent
       bytes are twice its burst. After the FLR a doorbell of F must be
       fetched within one refill period.
   * - ``flr_xoff``
     - small
     - Class 3 lossless, ``SHARED_SIZE`` 40. F, without descriptors, holds 17
       frames in headroom with XOFF up, and G holds 10 in its MIN. After the
       FLR of F, ``xoff_req`` is low within 12 cycles of ``DONE``, the FLR
       meets the duration bound for 20 queued frames, and G's frames arrive
       with no lossless drop.
   * - ``flr_watchdog``
     - small
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 4, ``WDOG_RECOVERY`` 8. Queue (F, 3)
       stalls behind held host 0 and enters drop mode, and F is reset in drop
       mode while G's traffic runs. The host is released 2,000 cycles later.
       When the FLR completes, ``WDOG_END`` is set and ``WDOG_STATUS.COUNT``
       is 0, well before the 8 ticks of recovery, and F admits and delivers
       again. Host 0 is then held again, and drop mode must not come back
       before 4 full ticks after the queue began to fill.
   * - ``flr_flush_yields``
     - small
     - ``WDOG_TICK`` 512, ``WDOG_LIMIT`` 4. F holds 40 queued jumbo frames in
       class 0, and its FLR starts 1,200 cycles after queue (W, 3) stalls
       behind held host 0, so the FLR flush of (F, 0), which holds the port
       until the release path holds the last 13 frames (about 1,940 cycles at
       the walker's pace), is running when W's queue enters drop mode. The FLR
       flush must yield, the watchdog's flush must be taken within one take
       bound of the yield, the FLR must complete, and ``WDOG_END`` must follow
       once host 0 reads.
   * - ``flr_replicated_min_stalled``
     - small
     - A jumbo frame copied to F (host 0, MIN pool, no descriptors) and G
       (host 1). Host 1 stops inside G's copy and F is reset. The FLR must be
       done within the duration bound for one queued frame while host 1 stays
       stopped, and G's copy then arrives whole.
   * - ``flr_copy_in_flight``
     - small
     - A one-beat frame of lossless class 3 copied to F and G, where F's copy
       takes the HEADROOM pool and so holds no account of F. F gets one
       descriptor, and its FLR starts 2 cycles earlier in each of 10 rounds,
       which moves the push of the copy into F's read context from before the
       FLR start to after it, and then out (the copy flushed). Some round must
       push the copy at or after the start, every FLR must complete, and no
       copy may reach F after its FLR completed.
   * - ``flr_two_functions``
     - small
     - FLRs of F1 (host 0) and F2 (host 1) started back to back, both holding
       RX frames without descriptors and TX frames behind a paused port, while
       G's traffic runs. Both show ``BUSY`` and ``ANY``, both complete, ``ANY``
       then reads 0, and both TX accounts are empty.
   * - ``flr_replication_queue``
     - small
     - ``REP_CELLS`` 64, no lossy limit. 80 one-cell frames replicated to F and
       G among back-to-back one-beat unicast frames, which take every admission
       cycle, so the replication queue fills and its copies wait. F, without
       descriptors, is disabled by a commit, reset with copies pending and
       enabled again while the stream still runs. No copy of those frames
       reaches F, G receives copies that were pending at the start, the
       counters account for between one and two events per replicated frame,
       and F's new frames arrive.
   * - ``flr_shares``
     - small
     - Functions of host 1 with weights 2, 3 and 4 backlogged at 85% ``tready``,
       offered 0.87 beats per cycle, and X, weight 5, backlogged too. X is
       reset at the start of a window of 60,000 cycles. Each of the others
       gets at least 98% of its weighted share of the beats host 1 accepted,
       less X's beats in the window, and host 0's traffic loses nothing. The
       pair bound lets the weight-2 function start a window up to about 146
       beats behind its share, which is under 2% only past about 7,300 beats,
       so a window of 20,000 cycles would be too short.
   * - ``reset_both_directions``
     - both
     - Reset asserted in mid-cycle with frames on the ingress, the host links,
       the fetched-data port and the network port, and fetches outstanding. In
       the first cycle after it an APB write, an ingress beat, a descriptor
       return and one cell of PCIe credit, a doorbell and the fetched data for
       it are offered. The write and the credit returns are taken. The beat
       and the doorbell wait for the initialization sweep, and the data waits
       for the fetch. Then the fetch carries the doorbell's handle, its credit
       returns, the frame leaves the port whole, the ingress frame arrives on
       the descriptor and credit of the first cycle, nothing from before the
       reset appears, and later traffic checks exactly.
   * - ``commit_under_load``
     - small
     - Eight functions of host 0 and six functions of port 0 class 0 stay
       backlogged, the link always ready and the port at 100 Gb/s. One commit
       replaces every weight of both. No gap on either output around the
       commit is longer than the longest before it, and the pair bound holds
       with the old weights before the request and with the new ones after
       ``COMMIT_DONE`` (the port's first 16 frames after it left out, since
       they were already in its output).
   * - ``alpha_lowered_traffic``
     - small
     - F holds 300 SHARED cells at alpha 8 on held host 0 while G and H run on
       host 1. A commit in mid-traffic lowers F's alpha to 1/64. F's next ten
       copies are refused and G and H lose nothing. Once F has drained it
       admits again. ``admission_alpha_lowered`` covers the same rule with
       the hosts held.
   * - ``txflr_grant_queue_a`` to ``_c`` (``dv/top/tests_txflr.py``, run by
       ``test_txflr_top.py``)
     - small
     - Six functions ring 3 frames on each of classes 1 to 3 of port 0, which
       is ready in 2% to 40% of cycles, so more grants are decided than the
       queue manager's eight slots hold. F rings 4 frames on class 0 and is
       reset 0 to 300 cycles after they are queued, with the port at 2% until
       ``DONE``. The port is then held and class 0 paused while F, as a new
       tenant with weight 3 and quota 100, has frames of 400 and 9,216 bytes
       fetched unlimited. A commit then limits F to 64 bytes per refill with a
       burst of 9,216, and the port runs free. F may send at most ``64 * (4 +
       1) + 9,216`` bytes in the 4 refill periods after the commit, which a
       grant decided before the FLR would break by sending both frames. At
       most 12 frames of the old F begin after the write, none after
       ``DONE``, and the other functions lose nothing. Three seeds, 17 FLRs.
   * - ``txflr_grant_stall`` (``dv/top/tests_txflr.py``)
     - small
     - Six functions ring 8 frames of 1,000 to 2,000 bytes on each of classes
       1 to 3 of port 0, which is ready in 5% of cycles, and F rings 12 frames
       on class 0. Once a grant of F is on offer with every grant slot full
       and the port is inside another function's frame, the port is held and
       F is reset. The port stays held until ``DONE``, which must come within
       ``2 * rep_entries + 16 * n + c + 600`` cycles for F's ``n`` queued
       frames of ``c`` cells, and no grant of F reaches the queue manager
       after it.

Tests that fail on a listed known issue are marked in ``KNOWN`` of
``test_flr_top.py`` in the way described under Design review cases.

Stalled-host tests
------------------

``dv/top/tests_stall.py`` is run by ``dv/top/test_stall_top.py`` on the small
build, each test in its own simulation. These tests cover the design review
rows in which a stalled host or an FLR costs other tenants. They use the FLR
testbench above, so its end-of-test checks apply, and each ends with the RX
fill check. A check that a listed known issue breaks is recorded and raised
as ``KnownIssue`` only after every other check has passed.

The specification gives no figure for some of these outcomes, so we take them
as follows:

* An FLR that runs beside a watchdog flush waits for that flush on the shared
  port. We count the watchdog queue's frames and cells into ``n`` and ``c``
  of the duration bound, in the same way as further FLRs add their own time.
* The specification bounds when a flush is taken, not how long a watchdog
  flush takes. Drop mode ends at the end of the ``WDOG_RECOVERY``-th tick only
  if the queue is empty and no flush of it runs, so ``WDOG_END`` within
  ``WDOG_RECOVERY + 1`` ticks of ``WDOG`` shows that the flush has finished,
  and XON must come before it.
* A host link has no stated longest gap. We compare the longest run of ready
  cycles without a beat in the FLR window with the longest one in an equal
  window before it.
* A stopped output that holds the pair's headroom falls under the watchdog's
  host link rule. We check the requirements' rule on it: drop mode within one
  tick of the limit, and XON one tick later.

.. list-table::
   :header-rows: 1
   :widths: 24 6 70

   * - Test
     - Row
     - Stimulus and pass condition
   * - ``stall_flr_watchdog``
     - 54
     - Class 3 lossless on port 0, ``WDOG_TICK`` 256, ``WDOG_LIMIT`` 4,
       ``WDOG_RECOVERY`` 8. Host 0 is stalled with 40 64-byte frames of G, so
       G's grant waits for output room with credit left, and ten 1,500-byte
       frames of F are queued behind it. Host 1 is stalled with 16 frames of
       H in its output and 10 in queue (H, 3), five of them in headroom. F is
       reset 64 cycles before the queue can first reach its limit. ``WDOG``
       must come within one tick of the limit, XON and ``WDOG_END`` within
       nine ticks of it, and the FLR within the duration bound for 20 frames
       and 160 cells (2,106 cycles), all with both hosts still stalled.
   * - ``stall_flr_jumbo_isolation``
     - 57
     - Host 0 is stalled inside Z's jumbo frame with 20 jumbo frames of X
       behind it, up to 15 of them in its output. Three functions of host 1 with
       weights 2, 3 and 4 stay backlogged with 1,024-byte frames at 85%
       ``tready``. Over 12,000 cycles from the FLR start of X, host 1 must
       take 98% of the beats it was ready for, as it does over 12,000 cycles
       before, with no gap longer than the longest before. The FLR must meet
       the duration bound (3,386 cycles). The share of each function is
       logged but not checked, because over so short a window the fairness
       bound allows more than 2% (the weight-3 function took 95% of its
       share before the FLR).
   * - ``stall_headroom_output``
     - 51
     - Class 3 lossless on port 0, ``SHARED_SIZE`` 40, ``WDOG_TICK`` 1,024,
       ``WDOG_LIMIT`` 4. Host 0 stops reading with six 1,024-byte frames of H
       in its output, three in headroom, and queue (H, 3) empty. XOFF of port 0
       class 3 must fall within six ticks of the stop (by the end of the tick
       after the latest drop mode entry), and within 20,000 cycles of the host
       reading again.
   * - ``stall_flr_pcie_credit``
     - 55
     - Host 0 has 216 cells of PCIe credit. 20 jumbo frames of G run first.
       Then host 0 stalls inside Z's jumbo frame with twelve 12-cell frames of
       F behind it, which take the rest of the credit, and F is reset. The FLR
       must meet the duration bound. With the DMA engine's returns held, the
       144 cells refunded for F's discarded frames must carry exactly two of
       four jumbo frames of G. Then 20 more jumbo frames run, and the rates
       before and after are logged.
   * - ``stall_link_descriptors``
     - 70
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2. F has posted 10 descriptors and
       the DMA engine returns none. Host 0 stops inside Z's jumbo frame with
       six 1,500-byte frames of F granted behind it, and its link enters drop
       mode, which must discard all six. After the host reads again and the
       link has left drop mode, exactly 10 of 12 new frames of F must reach
       the host, and the last two only after two more descriptors.

   * - ``stall_link_drop_descriptor``
     - 70
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2. Host 0 stops inside G's jumbo
       frame with six 512-byte frames of F (lossy, in its MIN pool) granted
       behind it, and F holds exactly 12 descriptors with none returned. The
       link enters drop mode and discards F's frames. Once the host reads
       again and the link has left drop mode, F's descriptor count is read
       back at the ports: with 12 less the frames of F sent, exactly that many
       new frames are sent and one more waits for the next descriptor.
   * - ``stall_link_drop_status``
     - 66
     - As above. ``WDOG_STATUS.LINK_DROP`` shows host 0 64 cycles into drop
       mode and not after the host has read again, and each discarded frame of
       F counts once in ``STAT[4]`` of its queue and in no global counter.
   * - ``stall_link_replicated_headroom``
     - 61
     - Class 3 lossless on port 0, ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2. A
       lossless jumbo frame copied to A (host 0) and B (host 1), both with
       alpha 1/64, takes the pair's replicated share. Host 1 reads B's copy
       and host 0 stops inside A's, the last copy. XOFF must fall within
       the specification's bound for a stopped host, ``(L + 2) T`` plus the
       72 cells of A's copy, after which co-tenant C (host 1, class 3, MIN
       400 cells) takes at least 98% of the beats its partner sends at wire
       rate over 12,000 cycles, with host 0 still stopped.

   * - ``stall_slow_host_lossy_ahead_1`` to ``_4``
     -
     - ``SHARED_SIZE`` 200, class 3 lossless on port 0 with the default
       headroom and thresholds, class 1 lossy, ``WDOG_TICK`` 600,
       ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 255, all in one commit, and
       descriptors and PCIe credit for every function. Host 0 takes the first
       beats of G's 9,216-byte frame of class 1 and then takes one beat in
       every 200 cycles. Four frames of 300 to 1,500 bytes of F (MIN 0, alpha
       1/64) take headroom on class 3 and are granted behind G's frame. Every
       change of XOFF of port 0 class 3 must come within ``D = (L + 2) T + F``
       of the start of the slow reading. ``F`` is taken from the settings for
       isolation: the cells of G's and F's frames, one scan of 136 cycles for
       F's queue and ``E - T`` (``E`` is 1,838 cycles for this one lossless
       pair), so ``D`` is 3,846 cycles plus the cells of F's frames. No
       lossless copy may be dropped. The frames of F that the link discards
       are counted in ``STAT[4]`` of F's queue. The four tests differ only in
       their seed, which draws the lengths of F's frames.
   * - ``stall_rep_copy_behind_lossy``
     -
     - As above, with MIN 72 cells for A and G (host 0) and alpha 1/64 for C
       (host 1). R, a 9,216-byte frame of class 3, is copied to A and C.
       A's copy is decided first and fits A's MIN pool, and C's copy takes
       R's replicated headroom charge. Host 1 reads C's copy at once. Host 0
       reads G's lossy jumbo frame at one beat in 200 cycles with A's copy
       behind it. XOFF of port 0 class 3 must change for the last time, to
       low, within ``D = (L + 2) T + F`` of the start of the slow reading,
       with ``F`` the 144 cells of G's and A's frames and 22 cycles for A's
       wait behind G's frame (2,566 cycles). A's copy, sent or discarded, is
       counted as above.
   * - ``stall_rep_copy_stopped``
     -
     - The same R with host 0 stopped from the start. After host 1 has read
       C's copy, host 0 takes the first beats of A's copy and stops. XOFF
       must change for the last time, to low, within ``D`` of the stop, with
       ``F`` the 72 cells of R and ``E - T`` for the early return (3,710
       cycles).
   * - ``stall_rep_copy_slow_then_stopped``
     -
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 255. R is
       copied to A (host 0, MIN 100 cells) and C (host 1, MIN 0,
       ``HOST_QUOTA[1]`` 0), so A's copy takes MIN and C's copy takes R's
       replicated charge. Host 1 reads C's copy at once. Host 0 takes one
       beat in 16 cycles until it has begun A's copy and then stops. XOFF must
       change for the last time, to low, within ``D`` of the stop, with ``F``
       the 72 cells of R and ``E - T`` (4,982 cycles).
   * - ``stall_full_rate_not_judged_0`` and ``_1``
     -
     - ``WDOG_TICK`` 1,024 with ``WDOG_LIMIT`` 0, ``SHARED_SIZE`` 0, class 3
       lossless on port 0 with the default headroom and thresholds. Eight
       functions of host 0 (host 1 in ``_1``), MIN 360 cells each, have no
       descriptors and host 0 is always ready with 8,192 cells of PCIe
       credit. Five lossless 9,216-byte frames copied to all eight arrive back
       to back at wire rate, and the model puts all 40 copies in MIN. Once
       XOFF is low again, each function gets 255 descriptors 300 cycles
       before a tick start ``B``, and ``WDOG_LIMIT`` 2 is committed at
       ``B + 156``. The link must never show drop mode in ``WDOG_STATUS``, all
       40 copies must reach the host, and no copy is a lossless or watchdog
       drop.
   * - ``stall_shared_slow_host``
     -
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 255,
       ``SHARED_SIZE`` 1,500, class 3 lossless on port 0 with ``PC_THRESH``
       XOFF 200 and XON 100. F (host 0, MIN 0, alpha 8) takes 288 SHARED cells
       with four 9,216-byte frames while host 0 is held, so XOFF rises on
       occupancy. Host 0 then reads one beat in 200 cycles, and the partner
       of co-tenant C (host 1, MIN 600 cells) sends 1,024-byte frames of
       class 3 at wire rate and honors XOFF. Every change of XOFF must come
       within ``D`` of the start of the slow reading, the last to low, with
       ``F`` the 288 cells, 22 cycles for each of the three frames behind the
       one being read and one scan of F's queue (4,586 cycles). C must then
       take 98% of its partner's wire rate over 12,000 cycles, and no
       lossless copy may be dropped.
   * - ``stall_shared_stopped_host``
     -
     - As above with XON 50, and host 0 stops once F's first frame has begun.
       The bound is counted from the stop.
   * - ``stall_last_beats_1`` to ``_3``
     -
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 255,
       ``SHARED_SIZE`` 1,500, pair XOFF 200 and XON 50. Four lossless jumbo
       frames of F (host 0, ``FUNC.MIN`` 0) take 288 cells of SHARED while host
       0 reads one beat in 200 cycles. Host 0 then takes every beat until 1, 2
       or 3 beats of the first frame are left and stops, so the frame's cells
       have all been read and its last beats wait in the egress FIFO. XOFF
       must change for the last time within ``D`` of the stop (4,586 cycles),
       C on host 1 must then get its share, and the accounts must hold
       exactly the cells fed once host 0 reads again.
   * - ``stall_last_beats_short``
     -
     - As above with three jumbo frames and eight one-beat frames behind
       them, XON 4, and the stop after the last beat of the third jumbo
       frame, so the one-beat frames wait in the egress FIFO together
       (``D`` 4,488 cycles).
   * - ``stall_last_beats_min``
     -
     - As ``stall_last_beats_2`` with ``FUNC.MIN`` of F at 288 cells, so the
       frames are charged to MIN.
   * - ``stall_last_beats_replicated``
     -
     - As ``stall_last_beats_2`` with the first frame copied to F and C. Host
       1 reads its copy at once, and host 0 stops 2 beats from the end of F's.
   * - ``stall_last_beats_resume``
     -
     - As ``stall_last_beats_2``, with host 0 reading again once ``D`` has
       passed. The frame it stopped in is sent whole, the link leaves drop
       mode, and a second stop in the same place meets the same bound.
   * - ``stall_last_beats_frame_end``
     -
     - As ``stall_last_beats_1`` with the stop right after the first frame's
       last beat, so no fully read frame waits in the egress FIFO.
   * - ``stall_owed_return_second_stop``
     -
     - ``WDOG_TICK`` 1,024, ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 8. R, a
       9,216-byte lossless frame copied to A (host 0) and B (host 1), takes
       the pair's replicated share. Host 1 stops inside B's copy and host 0
       inside A's, and XOFF must fall once one link has returned R's charge
       early. Host 0 then reads A's copy and its link leaves drop mode, with
       host 1 still stopped. A's next jumbo frame U takes headroom and host 0
       stops inside it. XOFF must change for the last time, to low, within
       ``D`` of the second stop, with ``F`` the 72 cells of U and ``E - T``
       (4,986 cycles).

``stall_flr_watchdog``, ``stall_flr_jumbo_isolation`` and
``stall_headroom_output`` failed before the fixes of rows 54, 57 and 51.
``stall_link_descriptors`` was added with the fix of row 70 and has not been
run on the design before it. The last three link drop tests were written
before the fixes of rows 61, 66 and 70 and failed on them. They skip the RX
fill check to stay under three minutes each.
Tests that fail on a listed known issue are marked in ``KNOWN`` of
``test_stall_top.py`` in the way described under Design review cases.

Closure review tests
--------------------

``dv/top/tests_closure.py`` is run by ``dv/top/test_closure_top.py`` on the
small build, each test in its own simulation. These tests cover the rules
that the architecture decided after the closure review: selection on finish
tags, withdraws of whole turns, refunds across an FLR, one XOFF episode per
stalled host, the free-cell test of MIN and SHARED copies, replicated MIN
discards and the turns of the RX flush port. They were written from those
rules before the RTL took them in. A test that fails on a rule the design
does not yet follow is listed in ``KNOWN`` of the runner with that rule.

Fairness is judged on the deliveries of one host link. A pair is checked over
every window in which both functions were surely backlogged
(``fairness.sure_backlog``, which allows for the frames held in the host
output), against the requirements' bound ``G / w_i + G / w_j`` in exact
fractions. The window of each test below is its simulated length in cycles.

.. list-table::
   :header-rows: 1
   :widths: 24 10 9 57

   * - Test
     - Case
     - Window
     - Stimulus and pass condition
   * - ``closure_search_window``
     - Finding 23
     - 88,600
     - Weights 1 (i), 8 (j) and 3 (k, jumbo frames, whose turns put j's tags
       off the grid of i's). First j, idle since reset, joins beside i's
       turns of one 2,048-byte frame, and 16 frames of 1,024 bytes (eight
       turns) must reach the link before i's next frame. Then, in 24 episodes,
       i (turns of 64 and 1,984 bytes and of 2,047 and 9,216 bytes), k and a
       first burst of one to twelve turns of j are loaded while the host is
       held, the host then takes half of its cycles, and j's second burst
       arrives as the first leaves the link. The bound holds for every pair in
       every window, and i and j share a window in most episodes.
   * - ``closure_flr_refund``
     - Row 94
     - 6,000
     - f (weight 1) has a turn of one-cell frames in service at a host ready
       5% of cycles. g's jumbo frame arrives next and waits for PCIe credit,
       and f's jumbo frames arrive 200 cycles later. p (weight 255) joins, so
       that f's turn decided behind g's grant is named. f is
       reset, and its FLR must complete with the credit still held. Its next
       tenant, committed to weight 255, is then backlogged beside p, and the
       credit returns. f and p keep the bound over their backlogged window.
   * - ``closure_heavy_joins``
     - Row 95
     - 23,400
     - i (weight 1) stays backlogged with jumbo frames in class 1 and gets one
       64-byte frame at a time in class 0, so that a turn sends the small
       frame and its class 1 grant waits for PCIe credit. m (weight 1,
       1,024-byte frames) stays backlogged beside it, and the host has 96
       cells of credit returned 300 cycles after use. k (weight 255) joins 24
       times with two 64-byte frames. The bound holds for every pair in every
       window.
   * - ``closure_stall_episodes``
     - Row 84
     - 28,600
     - Class 3 lossless on port 0 with the default headroom, ``WDOG_TICK``
       1,024, ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 4. A partner that honors
       XOFF sends class 3 frames to one of three functions of host 0 (MIN 40
       cells each) at a time and moves to the next each time XOFF falls. Host
       0 stops inside a frame, reads again and stops again once its queues
       have recovered. Each stop makes exactly one episode within the window
       ``P = (R + L + 1) T`` from the stop, no longer than ``(L + 2) T + F``,
       with ``F`` taken as the headroom, the tenants' MIN pools, the link's
       frames and one scan per tenant queue. No lossless copy is dropped.
   * - ``closure_min_commit``
     - Finding 26
     - 14,300
     - Classes 2 and 3 lossless with the default headroom, ``REP_CELLS`` 0 and
       the pools adding up to the buffer less the stall reserve (``hosts *
       72`` cells). With the hosts held every MIN pool
       is filled, f holding 200 cells, and SHARED is filled. A commit moves
       160 cells of MIN from f to g, g is offered 160 cells, and each
       lossless pair then receives exactly its 416 headroom cells. XOFF of
       each pair rises once and no lossless copy is dropped.
   * - ``closure_replicated_min_flr``
     - Finding 25
     - 2,200
     - A jumbo frame is copied to f (host 0, no descriptors, MIN) and g (host
       1). Host 1 stops inside g's copy and f is reset. The FLR must complete
       within the specification's duration for one frame of 72 cells with
       host 1 still stopped, and g's copy arrives whole afterwards.
   * - ``closure_flush_turns``
     - Row 89
     - 16,900
     - Class 3 lossless on port 0. Queue (W, 3) holds four frames in headroom
       and W has no descriptors, so the watchdog puts it in drop mode. The
       cycles from ``WDOG`` to XON are measured alone and then while the FLR
       of F flushes three queues of eight jumbo frames. The second may exceed
       the first by at most ``2 (hosts + 2) - 1 + 312`` cycles, the
       specification's wait of a watchdog flush behind an FLR flush.

On the design as it is, ``closure_stall_episodes`` passes with one XOFF
episode after each stop (2,182 and 2,185 cycles against a bound of 5,078) and
no lossless drop. ``closure_min_commit`` passes: with every pool full the
model holds 3,120 cells (the buffer less 832 cells of headroom and 144 of
stall reserve), XOFF of each pair rises once, and no lossless copy is dropped
(none of 66 lossless frames lost, 2 of g's 20 frames admitted).
``closure_flr_refund`` passes with the worst pair at 0.09 of the bound over
110 deliveries and no byte of p ahead of the new tenant's first frame, but it
does not reach the case of row 94. The scheduler decides one turn ahead, and
g's next turn, on the queue that g's stalled grant holds, waits in that place
until p's join names it. f's turn is then never decided before the FLR, and
the only withdraw with a done behind g's grant comes from the new tenant's
join after the FLR.
``closure_search_window`` (0.75 of the bound), ``closure_heavy_joins``
(0.85), ``closure_replicated_min_flr`` and ``closure_flush_turns`` passed on
the design before the finish-tag selection, whole-turn withdraw and stall
reserve were taken in. The fairness tests did not reach the faults of
finding 23 and rows 94 and 95 on the design. Those cases are reproduced
exactly in the model's tests, and the host scheduler's unit testbench, which
can time a join against a search, is the place to show them in RTL.

The model's own tests show two further cases in which the rules as decided
still exceed the bound, so a design that follows them exactly can fail
``closure_search_window`` and ``closure_heavy_joins``:

* With finish-tag selection, ``Vs`` as the start tag of the oldest unfinished
  turn lets a joiner start below the finish tags of the functions that stay
  backlogged. A weight-1 turn [0, 2,048] is in service beside a backlogged
  weight-255 function whose finish tags are near 2,048, and a weight-8
  function that joins at 0 receives 14,336 bytes before the weight-255
  function's next frame: a spread of 1,792 against 1,452. With the finish tag
  of the oldest unfinished turn as ``Vs``, as in self-clocked fair queuing,
  the case stays within the bound.
* A turn that ends with no frame because its function's queues ran empty
  keeps its charge. With several turns decided ahead, a function that runs
  empty and joins again starts above ``Vs`` by those charges. Weights 255 and
  144 with three turns ahead reach 1.10 of the bound in random joins. With
  such turns refunded, and ``Vs`` as above, no window exceeds 0.99 of the
  bound at one to six turns ahead.


Unit and top-level tests of the closure revisions
-------------------------------------------------

The designers' tests of the same rules are listed here by unit. Each was run
on the design before its change, and the table says where it did not fail
there.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it shows
     - Before the change
   * - host_sched ``join_inside_a_search``
     - a join while a decision's search runs drops that decision when its
       finish tag is above the joiner's (44 joins checked)
     - fails
   * - host_sched ``refund_after_flr``
     - a refund after an FLR gives back nothing, and the next tenant starts
       at the service virtual time
     - fails
   * - host_sched ``kept_turns_beside_joins``
     - a weight-255 function joining 24 times beside a backlogged weight-1
       function, against the bound
     - passes
   * - host_sched ``withdraw_at_first_dequeue``
     - a withdraw before, in and after the cycle of a turn's first dequeue
     - passes (the case after is a known issue)
   * - host_sched ``join_at_equal_virtual_times``
     - a join with the two virtual times equal (row 99)
     - passes (known issue)
   * - queue_mgr ``test_withdraw_whole_turn``
     - withdraws from 3 cycles before to 3 after a turn's first dequeue,
       withdrawn or kept as the model says
     - fails
   * - queue_mgr ``test_deep_queue_turns``
     - one deep queue with turns back to back: order, PD conservation, 0.9237
       frames per cycle
     - fails
   * - queue_mgr ``test_flush_waiting_grant``
     - a flush of a queue whose two grants wait for PCIe credit
     - fails
   * - queue_mgr ``test_one_frame_grants``
     - no dequeue cycle lost when every grant sends one frame
     - passes
   * - tx_port_sched ``finish_tag_order``
     - 45 decisions in the finish-tag model's order
     - fails
   * - tx_port_sched ``join_with_debt_functions``, ``join_with_debt_classes``
     - a join beside a queue with byte-credit debt, against the bound and the
       model's grant count
     - fails (the class level passes, 11,647.9 bytes against 12,672)
   * - tx_port_sched ``commit_backlogged_functions``,
       ``commit_backlogged_classes``
     - weights 1 and 49, both backlogged on a port ready in 35% of cycles, the
       first committed to 255, 1, 255 and 1, against the bound on the 8,000
       cycles after each commit
     - fails (4.78 and 4.76 times the bound)
   * - tx_port_sched ``refill_during_decision``
     - a queue that refills between a decision's search and its write, then
       pause, FLR of the other queue's function, a commit and the release,
       against the model's decisions ahead and the bound
     - fails (222 decisions ahead, the model gives 2)
   * - tx_port_sched ``credit_hold_repick``
     - a decision with no grant, dones back to back holding its credit write,
       and the same queue picked again, against the byte credit rule
     - fails (``a_credit_no_meet``)
   * - tx_port_sched ``flr_grant_end``, top-level ``txflr_grant_stall``
     - grants of a function entering FLR end with no frame while the port is
       held mid-frame
     - fails
   * - pfc_wdog ``test_wdog_host_judged_as_one``, admission
       ``test_link_drop_events``, top-level ``stall_host_one_episode``
     - one XOFF episode per stall of a host with several queues on a pair
     - fail
   * - pfc_wdog ``test_wdog_link_flush_ends_first``
     - a link stays in drop mode until the flushes it caused end
     - fails
   * - pfc_wdog ``test_wdog_early_bound_restop``
     - the early cells stay within one frame per host over three stops
     - passes
   * - pfc_wdog ``test_wdog_owed_then_stop_again``, top-level
       ``stall_owed_return_second_stop``
     - a link that owes a replicated frame's return, whose last copy is on
       another stopped link, returns the headroom of the next frame it stops
       inside, and both own returns are dropped
     - fail
   * - pfc_wdog ``test_wdog_slow_link_behind_lossy``
     - a link read at one beat in 200 cycles is judged while headroom frames
       wait behind its lossy frame, and XOFF ends within ``D``
     - passes
   * - top-level ``stall_rep_copy_behind_lossy``
     - a slow link is judged on a replicated copy decided ahead of its
       frame's charge, waiting behind a lossy frame
     - passes
   * - top-level ``stall_rep_copy_stopped``, read_engine
       ``stopped_copy_charge_counted``, ``stopped_copy_charge_later`` and
       ``stopped_copy_without_charge``
     - a stopped link returns the charge of such a copy early once the copy
       count shows that its frame holds it, and never for a frame without one
     - fail (the unit tests do not build)
   * - admission ``test_min_lowered_below_use``
     - MIN lowered below use, then the free-cell test
     - fails
   * - admission ``test_early_headroom_in_stall_reserve``, top-level
       ``stall_reserve_refill``
     - a stopped link's early return refilled by the partner with every pool
       full, no lossless drop
     - the unit test fails
   * - top-level ``stall_link_shared_frame``, pfc_wdog ``test_stall_occupancy``
     - row 86's case, and the accounts take a stopped frame's occupancy out
       once
     - fail (the unit test does not build)
   * - read_engine ``replicated_last_discard_waits_for_walker``,
       cell_buffer ``held_last_chains``
     - only the discard that ends a replicated frame waits for the walker
     - fails
   * - read_engine ``replicated_headroom_last_discard``
     - a HEADROOM discard that ends a replicated frame stays counted in
       ``reclaim``
     - fails
   * - top-level ``flr_replicated_min_stalled``, read_engine
       ``replicated_discard_behind_stalled_copy``
     - an FLR completes while another host holds a copy of a discarded frame
     - pass
   * - flr ``test_flush_turns``, top-level ``flr_flush_yields``
     - the flush port alternates between the watchdog and the FLR
     - the unit test fails
   * - top-level ``flr_copy_in_flight``
     - FLRs around a replicated HEADROOM copy entering its read context
     - passes
   * - read_engine ``two_hosts_stop_together``
     - two links enter drop mode in one cycle. Their frames leave the
       lossless occupancy lowest host first, oldest first
     - passes
   * - read_engine ``link_drop_random_episodes``
     - random stops and slow phases on every host, drop mode entered and left
       at random on several seeds. Every held frame leaves the occupancy in
       order within 80 cycles, and marked releases equal the takes
     - passes
   * - read_engine ``reset_in_link_drop``, ``flr_in_link_drop``
     - a reset and an FLR while a link is in drop mode with frames held
     - passes
   * - pfc_wdog ``test_wdog_link_refusals``, top-level
       ``stall_full_rate_not_judged_0`` and ``_1``
     - a link that takes every beat it is offered is not judged while a
       lossless copy stays in it through a tick, and one that refuses the
       beat in half of each tick's cycles is
     - fail
   * - admission ``test_lossless_mark``, top-level ``stall_shared_slow_host``
     - every lossless copy is marked in its PD whatever its pool, and a slow
       link holding only lossless SHARED frames is judged
     - fail

Unit tests of out-of-range port values
--------------------------------------

A value from a port that names no function must change nothing. Each test
below was run on the design before its change.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it shows
     - Before the change
   * - host_sched ``desc_beyond_functions`` (both builds)
     - returns of 255 descriptors for every function number from
       ``functions`` to 511, on the last host, change no count, so no
       function of the host is granted. Three descriptors for one function
       then give it exactly three frames.
     - fails

Host scheduler weight changes and class grants
----------------------------------------------

The host scheduler's and the queue manager's testbenches check these rules of
the specification against the model. Each test failed on the design before the
change, except ``commit_at_name``, a case of the naming cycle that a tag
ceiling taken at ``V`` alone would break.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it shows
     - Before the change
   * - host_sched ``commit_behind_tag``
     - functions of weights 1, 25 and 148 backlogged with frames of 60 to
       1,500 bytes, the link paced at one PCIe cell every other cycle, and
       the first weight committed to 255 and 1 in turn, three times each.
       The bound holds, in exact fractions, over the 6,000 cycles after each
       commit
     - fails (11.5 times the bound after the first commit)
   * - host_sched ``dwrr_grant_size``
     - one function alone with class weights (3, 1, 6, 2), (1, 2) and
       (5, 4, 1) and frames of 60 to 4,000 bytes. Every frame is in the class
       that the model gives, which grants ``min(C[f], D[q])``
     - fails (185 of 745 frames differ)
   * - host_sched ``dwrr_class_refills``
     - one function alone with class weights (1, 1), (1, 3) and (2, 1). Class
       0 stays backlogged with frames of 60 to 4,000 bytes, and class 1 holds
       one burst of 2 to 12 frames of 60 to 300 bytes and gets the next in the
       cycle its grant runs it empty. Every frame is in the class that the
       model gives, so after a capped grant that stops with credit left, or a
       class passed over for lack of deficit, the next backlogged class at the
       pointer is visited
     - fails (3,176 of 3,299 frames differ, the first at a pass-over. With
       only the pass-over restarting the round, 2,185 of 3,726 differ, the
       first at a capped grant)
   * - host_sched ``class_commit_cycle``
     - one function with two classes always backlogged, and a commit every 3
       to 9 cycles that moves the strict bit from one class to the other. The
       first grant of every turn follows the strict bit in force in the cycle
       of its pick, which is the new one only from the cycle after
       ``cfg_commit``
     - fails (the 17 turns picked in the cycle of ``cfg_commit`` follow the
       new bit)
   * - host_sched ``commit_at_name``
     - a weight-1 function's turn is named after its first frame and kept, and
       its weight is committed to 255 in the naming cycle, while ``V`` sits at
       the joiner's finish one weight-1 charge below every backlogged tag. The
       bound holds, in exact fractions, for it and a weight-255 function over
       the 6,000 cycles after the commit
     - passes. With a tag ceiling taken at ``V`` alone it fails (15 times
       the bound)
   * - host_sched ``join_as_service_moves``
     - a weight-255 function becomes backlogged in the cycle in which a turn
       of a weight-1 function enters service, four times. Its first turn
       starts at the finish tag of that turn
     - fails (starts one weight-1 charge, 32,768 units, lower)
   * - host_sched ``dwrr_capped_back_to_back`` (both builds)
     - one function alone with every weighted class of weight 1 backlogged
       with 64-byte frames behind a first class of 8 frames, so each turn
       grants the class at the pointer its 512 bytes of deficit left and the
       next class the rest of the credit. The frames of every turn leave one
       per cycle
     - fails (139 gaps of 6 cycles in 140 turns, each after the capped grant)
   * - host_sched ``host_line_rate_one_function`` (large)
     - one function alone at 64-byte line rate, every frame to a random class
       of weight 1, behind a backlog of 48 frames a class: the backlog drains
       and the function is delivered at the line rate over the second half
     - fails (0.7438 frames per cycle, 20.9% of the cycles with the head of
       the turn queue waiting for the results of grants with no frame)
   * - host_sched ``flush_abort_mid_turn``
     - a flush ends the first of three uncapped grants of a turn with
       ``GRANT_ABORT`` after 768 bytes. The credit is passed on, the other
       two classes take 1,412 bytes, and the next turn starts with 1,916
     - fails (the grant behind a done that seemed to spend the credit is
       marked dead and takes frames)
   * - host_sched ``flr_in_a_chain``
     - the results of a turn's grants come back while its function is in FLR,
       one with frames taken before the FLR behind another with frames. No
       grant is marked dead, and the next turn starts with 2,048
     - fails (``a_dead_no_frame``)
   * - host_sched ``dwrr_passed_class_restarts``
     - a class left with a deficit of -952 and an empty queue is passed by
       the pointer and restarts from zero, checked against the class model
     - fails (the class is granted 1,096 instead of 2,048)
   * - host_sched ``withdraw_kept_after_flush``
     - a named turn is kept by a grant ended by a flush with no frame while
       its other two grants are withdrawn. It goes on from its 2,048 bytes
       with no new decision, under a new turn number, and the next frame of
       the function is of the first withdrawn class
     - fails (the pointer stays past the withdrawn classes). With the kept
       turn's credit cleared at its write-back, the first grant after the
       flush comes from the function's next decision
   * - host_sched ``close_at_last_done``
     - a turn closes in the cycle of its last done, with both of its grants
       having run their queues empty and 772 bytes left. The next turn of the
       function starts with 2,048
     - fails (``a_turn_quantum``, the next turn starts with 2,820)
   * - host_sched ``late_arrival_keeps_credit``
     - a frame of another class arrives after a turn has closed and before
       its only grant ends with 1,984 bytes left. The turn goes on, and the
       grant for that frame carries 1,984
     - fails (the credit is cleared, and the grant of a new turn carries
       2,048)
   * - host_sched ``late_arrivals_fairness``
     - a function that always receives a frame of its other class while its
       grant waits for PCIe credit, beside a backlogged function, on a host
       given one cell every 30 cycles. The spread of the two stays within the
       bound
     - fails (77,440 against 22,528)
   * - host_sched ``kept_turn_keeps_credit``
     - the case of ``withdraw_kept_after_flush``. The kept turn's entry is
       not written back with its 2,048 bytes cleared while classes it never
       served are queued
     - fails (written back with 2,048 cleared)
   * - host_sched ``turn_numbers_behind_turns_going_on``
     - 64-byte frames at 0.8 a cycle, half to one function and half to the
       others at random. Turns of that function go on over more than 16 turn
       numbers taken by the others, and no grant shares its number with a
       grant held for another turn
     - fails (``a_turn_number_free``, a new turn takes the number that a turn
       going on still holds)
   * - host_sched ``round_behind_grant_takes_last_descriptor``
     - a round started behind a grant in flight that takes the function's
       last descriptor. No grant is issued until a descriptor returns
     - fails (``a_grant_desc``, a grant with no descriptor)
   * - host_sched ``late_arrival_last_descriptor``, ``resume_stress``
     - ``late_arrival_keeps_credit`` with one descriptor, which the grant
       takes, and a random run of late arrivals. The credit is cleared and
       no grant goes out without a descriptor
     - fails (``a_grant_desc``)
   * - host_sched ``desc_zero_then_return``, ``desc_zero_then_late_return``
     - a grant ends on its last descriptor with 1,984 bytes left, and a
       descriptor returns 0 or 1 cycles after the done. The next grant is a
       new decision's 2,048 bytes
     - fails (the next grant carries 1,984)
   * - host_sched ``arrival_in_emptied_queue``,
       ``arrival_in_emptied_queue_fairness``
     - a frame arrives in the cycle its queue's grant ends. The turn keeps
       its 1,920 bytes, and repeated beside a backlogged function the spread
       stays within 22,528
     - fails (the credit is cleared; spread 2,259,968)
   * - queue_mgr ``test_capped_grants``, ``test_random_caps``
     - a capped grant stops once its bytes reach its cap and passes on the
       credit it left, and a capped grant that continues a spent turn ends
       with no frame and costs no cycle. Random traffic with half of the
       grants capped, every result checked by the model
     - the grant has no cap before the change

Cover points
------------

The cover points are sampled with cocotb-coverage and exported per test to
``build/verif/coverage``, and those of the transmit tests per build to
``build/verif_tx/coverage``. Each export also replaces one file per simulation
in ``build/coverage/functional``, and ``make coverage`` adds these up and
reports the hits of every bin. It fails when a cover point in the table below
was never sampled, or when a bin was never hit and is not listed in
``dv/coverage/not_reached.csv`` with its reason.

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

Cover properties in the RTL are counted by ``make coverage`` as well, and each
must be hit. The queue manager's withdraw covers are hit by the join sweeps of
the host scheduler:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover property
     - Hit by
   * - ``c_withdraw_first_deq_same``
     - ``fairness_join_sweep``, a withdraw in the cycle of a grant's first
       dequeue
   * - ``c_withdraw_first_deq_before``
     - ``fairness_join_sweep``, a withdraw one cycle before it
   * - ``c_withdraw_first_deq_after``
     - ``fairness_join_sweep``, a withdraw one cycle after it

Not covered yet
---------------

* ``flr_first_cycle`` offers its accesses in the cycle after ``irq`` rises,
  which is the first cycle in which the ports show the completion. That is
  one cycle after ``flr_active`` falls, so the cycle of the fall itself is not
  driven.
* A ``START`` in the cycle of completion is tested in the FLR unit bench only,
  not at the top level.
* The fairness runs are a few thousand decisions long. The drift of a rounded
  reciprocal would cross the bound only after about 1.45 million decisions with
  16 fraction bits, which no simulation here reaches.
* No test gives a function both a ``MIN`` pool and an alpha code other than
  6 or 9, so eight ``min`` bins of ``rx.admission.alpha_x_pool`` are not
  reached. They are listed in ``dv/coverage/not_reached.csv``.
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
       unicast frames of 9,216, 129 and 64 bytes fill the headroom to exactly
       416 cells with the hosts held, and ten 64-byte frames replicated to six
       functions charge the pair's replicated share instead. Of the next four
       frames, the three unicast ones are refused as lossless drops and the
       four copies of the replicated one are admitted on the share, which
       then holds 11 cells. Every admitted copy is delivered once the hosts
       read, and after a drain the headroom takes exactly 416 cells again.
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
       of one host. Lag 0, nothing lost, delivery rate at least 0.8267 over
       the second half, and the mean held copies over the last quarter no
       higher than over the third. The runner measures host 0 and one other
       host, chosen by ``HUM_RATE_SEED`` (host 1 by default), each in its own
       simulation of the shared large build. A simulation for every host would
       add about half an hour of CI time. It fails as the known issue on the
       delivery rate or the levelling.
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

FLR cases
~~~~~~~~~

The FLR cases of rows 2 and 3 are tests of ``test_flr_top.py``:
``flr_replicated_arrival`` and ``flr_replicated_read`` (row 2) and
``flr_stalled_host`` (row 3). The lossless and watchdog cases of rows 1, 5 and
13 are tests in ``tests_lossless.py``. The transmit rows are tests too:
``tx_data_errors`` (row 4), ``tx_throughput_64``, ``tx_pfc`` and
``tx_budget_discard`` (row 8),
``tx_paused_class`` (row 9), ``tx_token_bucket`` and ``tx_token_many`` (row
14) and ``tx_cap_claim`` (row 15), listed under Transmit path.

Requirements traceability
-------------------------

We went through the requirements clause by clause and read the test that
covers each one. The last column says whether the test checks the
requirement's own figure exactly, only approximately (a weaker stimulus, a
smaller build or an indirect measure), or not at all.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Requirement clause
     - Tests
     - Figure checked
   * - Sizes of both builds (hosts, functions, classes, queues)
     - ``smoke``, ``throughput_64`` (every function and class),
       ``tx_smoke``, ``reg_map_sweep``
     - Exactly
   * - Cell buffers of 4 MiB (RX) and 1 MiB (TX)
     - ``errors``, ``review_length_mismatch`` and the FLR fill checks fill
       the small RX buffer to its last cell. ``tx_data_errors`` and
       ``tx_backpressure`` fill the TX caps.
     - Approximately. Only the small build is filled to the last cell.
   * - Guaranteed minimum and alpha from 1/64 to 8
     - ``admission_min``, ``admission_alpha`` (every code),
       ``admission_host_quota``, ``admission_credit_hold``
     - Exactly, against the model with the hosts held
   * - Alpha lowered below a function's occupancy
     - ``admission_alpha_lowered``, ``alpha_lowered_traffic``
     - Exactly
   * - Default headroom of 40 KiB (416 cells)
     - ``review_headroom_cells``
     - Exactly
   * - ECN marking of lossy classes
     - ``admission_ecn``
     - Exactly
   * - Replication copies admitted one by one
     - ``replication``, ``review_broadcast``, ``rep_*`` tests
     - Exactly for unicast and delivered copies. Copies that wait at the
       head are counted apart from the model.
   * - RX throughput, 64-byte frames at full rate on both ports
     - ``throughput_64``, ``line_rate_all_hosts``,
       ``review_same_cycle_enqueue``
     - Exactly (lag 0, 62/75 frames per cycle). One host alone is
       ``review_egress_fifo`` (host 0 and one other),
       ``line_rate_heavy_joins``, ``line_rate_dominant``,
       ``line_rate_dominant_seed`` and ``line_rate_dominant_classes`` (one
       host with a dominant function),
       ``line_rate_one_function_classes`` (one function of one host) and the
       host scheduler unit test ``host_line_rate_dominant``, expected
       failures. One function alone behind a backlog is the host scheduler's
       ``host_line_rate_one_function``.
   * - TX throughput at full rate
     - ``tx_throughput_64``, ``tx_throughput_129``, ``tx_throughput_jumbo``
     - Exactly (31/75 per port)
   * - Fairness bound ``G/w_i + G/w_j``
     - ``fairness_mixed``, ``fairness_pcie_limited``, ``fairness_join_leave``,
       ``fairness_join_at_vtime``, ``fairness_join_sweep``,
       ``fairness_join_commit``, ``fairness_join_flr``,
       ``fairness_weight_commits``, ``fairness_weight_commits_mix``,
       ``turn_credit_cleared``, ``line_rate_heavy_joins``,
       ``review_fixed_quantum``, ``review_pcie_fairness``,
       ``review_byte_credit``, ``tx_fairness``, ``tx_ets``
     - Exactly, in exact fractions over backlogged windows.
       ``fairness_turn_ahead`` is an expected failure.
   * - A decision grants up to 2,048 bytes
     - ``review_byte_credit``, ``turn_credit_cleared``
     - Approximately. ``review_byte_credit`` checks it through the pair
       bound. ``turn_credit_cleared`` sees each turn as a run of one
       function's frames between frames of a backlogged function, and
       checks that it sends less than 2,048 bytes ahead of its last frame.
   * - Isolation: one host stalled, 98% of the weighted share
     - ``isolation``, ``flr_shares``, ``req_isolation_flood``,
       ``req_isolation_flood_backlogged``, ``req_isolation_line_rate``
     - Exactly in the new tests. ``isolation`` stalls the host by PCIe
       credit only, and it offers each function traffic in proportion to
       its weight, so a scheduler that ignored the weights could pass it.
   * - Isolation: a tenant that floods one class
     - ``req_isolation_flood``, ``req_isolation_flood_backlogged``
     - Exactly (98%). No earlier test had a flooding tenant.
   * - Isolation: a pause of one priority leaves the others running
     - ``req_isolation_lossless``, ``tx_paused_class``, ``req_tx_port_stall``
     - Exactly for the pairs seen
   * - Isolation: a co-tenant on the stalled tenant's lossless priority
     - ``req_isolation_lossless_cotenant``
     - Exactly (watchdog limit plus one tick, then XON within a tick). It
       failed before the watchdog judged host links (design review row 51).
   * - Lossless: no drop with XOFF honored within the response time
     - ``lossless_64``, ``lossless_129``, ``lossless_jumbo``,
       ``lossless_mix``, ``rep_broadcast_lossless``, ``lossless_rep_headroom``
     - Exactly at the 1.5 us response. Other headroom settings are not
       tested.
   * - XOFF crossed while a jumbo frame arrives
     - ``lossless_jumbo``
     - Exactly (XOFF within 8 + 4 cycles of the first beat)
   * - Watchdog within one tick of its limit
     - ``wdog_stalled_host``, ``wdog_trickle_headroom``,
       ``wdog_trickle_occupancy``, ``wdog_broadcast_headroom``,
       ``flr_watchdog``
     - Exactly, with 4 cycles of doubt at each edge and 8 for the reads
   * - TX quota reserved before each fetch, hosts held back when full
     - ``tx_backpressure``, ``tx_data_errors``, ``tx_paused_class``,
       ``tx_cap_claim``
     - Exactly (fills end at the caps)
   * - ETS, token buckets and received PFC on TX
     - ``tx_ets``, ``tx_token_bucket``, ``tx_token_many``, ``tx_pfc``
     - Exactly (at most 18,432 bytes after a pause)
   * - FLR while traffic runs
     - ``flr_*`` tests
     - Exactly, with the duration bounds and fill checks
   * - FLR of a function holding part of a replicated frame
     - ``flr_replicated_read``, ``flr_replicated_arrival``
     - Exactly
   * - Shadowed weights and quotas applied at decision boundaries
     - ``commit_under_load``, ``weight_commit_load``, ``commit_behind_tag``
     - Approximately. No gap longer than before the commit, and the bound
       holds before and after it.
   * - Packet, byte, drop and mark counters, 64 bits
     - ``stats_*``, and the window check at the end of every test
     - Exactly
   * - Pause-time counters
     - ``stats_latch``, ``stats_carry``, ``stats_clear``
     - Exactly per port and class. The requirements ask for them per
       function, which the specification does not provide.
   * - APB registers and PSLVERR
     - ``reg_map_sweep``, ``stats_errors``. Bad values (weight 0, alpha
       above 9, port) only in the CSR unit test.
     - Exactly for addresses. Values are checked at unit level only.
   * - Each reset alone, in mid-traffic, with an access in the first cycle
     - ``reset_mid_traffic``, ``reset_ports_idle``,
       ``reset_both_directions``, ``tx_reset``, ``flr_first_cycle``
     - Exactly, except that the cycle in which ``flr_active`` falls is not
       driven
   * - Cells conserved, no cell freed twice
     - Fills after faults and FLRs, the ``cell_buffer`` proof
     - Approximately. There is no occupancy register, so a leak shows only
       at a fill.
   * - Each queue is FIFO
     - The scoreboards of every test, the ``queue_mgr`` proof
     - Exactly
   * - Counters equal the cells held
     - The model's accounts at the end of every test, the ``acct`` proofs
     - Approximately. The ports show the accounts only through admission
       outcomes.
   * - Finish-tag wraparound
     - ``req_tag_wrap_rejoin``. Every fairness run also wraps the 16 integer
       bits of a tag every 32 decisions of weight 1, and
       ``fairness_join_leave`` rejoins functions after random idle spans.
     - Exactly (the pair bound around rejoins at many phases of the wrap)
   * - Last free cell released and claimed in the same cycle
     - Unit test ``last_free_cell``
     - Not at the top level

Requirement tests
~~~~~~~~~~~~~~~~~

The tests below close the largest of these gaps. They live in
``dv/top/tests_req.py`` and run through ``dv/top/test_req_top.py``, each in
its own simulation. A stalled host stops its ``tready`` inside a jumbo frame,
as a DMA engine that stops accepting would, rather than through withheld PCIe
credit. The end-of-test checks of the receive or transmit testbench apply to
each test.

The flooding tenant of ``req_isolation_flood`` meets its buffer limits while
its host reads, which the model cannot time. Its copies are therefore sent as
optional, and the counters expect each of them as admitted when it was
delivered and as a lossy drop otherwise. The victims' copies stay in their MIN
pools, so the model decides them exactly. In the same way the design decides
the copies of the stalled tenant in ``req_isolation_lossless_cotenant``,
because the model cannot time drop mode. The stalled-host tests wait for
their optional copies in the same way before giving up the missing ones.

A test that fails on a listed known issue is marked in ``KNOWN`` of
``test_req_top.py`` in the way described under Design review cases.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - Stimulus and pass condition
   * - ``req_isolation_flood``
     - small
     - Host 0 stalls inside a jumbo frame and still receives a tenth of the
       traffic up to its host quota of 600 cells. On host 1, at 50%
       ``tready``, victims of weights 2, 3 and 4 with MIN pools of 250 cells
       per unit of weight are preloaded and offered 4% above their share,
       and tenant F (weight 1) takes the rest of the ingress, about eight
       times its share. Over 24,000 cycles each victim gets at least 98% of
       its weighted share of the beats host 1 accepted, with F counted as
       backlogged, and no victim copy is lost.
   * - ``req_isolation_flood_backlogged``
     - small
     - As ``req_isolation_flood``, with host 1 at 40% ``tready``, the victims
       offered 1.5 times their share and F about nine times its share, over
       36,000 cycles. The victims reach their buffer limits too, so their
       service is set by the scheduler and not by what admission lets in.
       Every copy is decided by the design, and the counters must match the
       deliveries.
   * - ``req_isolation_line_rate``
     - large
     - Host 0 stalls inside a jumbo frame. The two ports send 4,000 64-byte
       frames at line rate, 30% to host 0, which reaches its host quota of
       400 cells and drops the rest, and 70% over every queue of hosts 1 to
       3. The ingress lag is 0, the held copies of hosts 1 to 3 level off,
       and every copy of theirs arrives while host 0 is still stalled.
   * - ``req_isolation_lossless``
     - small
     - Classes 2 and 3 lossless. Tenant A on host 0 receives class 3, and
       host 0 stalls inside a frame, so A fills its host quota of 300 cells
       and then headroom. Tenant B on host 1 receives class 2 and class 0
       from the same partner within a MIN pool of 600 cells. XOFF rises for
       class 3 only, no lossless copy is dropped, and every copy of B
       arrives while host 0 is stalled.
   * - ``req_tx_port_stall``
     - large
     - Port 0's MAC holds ``tready`` low inside a jumbo frame while eight
       port 0 functions ring 64 1,500-byte doorbells. Sixteen port 1 functions
       ring 3,000 64-byte doorbells over every class. Port 1 sends at least
       31/75 frames per cycle over the second half, port 0 sends nothing,
       and everything is sent once port 0 is released.
   * - ``req_isolation_lossless_cotenant``
     - small
     - Class 3 lossless, ``WDOG_TICK`` 1,024,
       ``WDOG_LIMIT`` 2, ``WDOG_RECOVERY`` 16. Host 0 stalls inside a jumbo
       frame of G. One partner that honors XOFF sends class 3 to A (host 0,
       alpha 1/64, so its frames soon take headroom) and to C (host 1, within
       a MIN pool of 400 cells). XOFF must fall within ``WDOG_LIMIT`` + 2
       ticks of A's last frame, since A's queue enters drop mode within one
       tick of the limit and XON follows the flush, and C must get every
       frame while host 0 stays stalled. A's copies are decided by the
       design and must add up to its frames, with no lossless drop. Before
       the watchdog judged host links, XOFF stayed up because all of A's
       frames waited in the stalled host's output.
   * - ``req_isolation_lossless_mixed``
     - small
     - Class 3 lossless and strict on port 0, classes 0 and 1 lossy, and the
       watchdog set by the specification's rule for isolation with
       ``WDOG_TICK`` 256, ``WDOG_LIMIT`` 2 and ``WDOG_RECOVERY`` 255, so the
       window ``P`` is 66,048 cycles. The headroom of class 3 is 64 cells,
       host 0 has no host quota and its tenants get 256-byte frames, which
       keeps ``F`` at 238 cycles and ``D`` at 1,262, under 2% of ``P``. Host
       0 stops inside G's frame while A (class 3, alpha 1/64) and D (lossy)
       keep receiving a tenth of the traffic. On host 1 at 20% ``tready``,
       victims of weights 3 and 4 are offered 4% above their share over
       classes 0, 1 and 3 within their MIN pools, and F (weight 2, lossy) the
       rest of the wire. Over ``P`` cycles from the stop, XOFF of class 3 is
       high for at most ``D`` cycles and never rises for another pair, each
       function of host 1 takes 98% of its weighted share of the cycles host
       1 was ready, and no lossless copy is dropped. Every copy is decided by
       the design and counted as in ``req_isolation_lossless_cotenant``. The
       test fails as a listed known issue: XOFF is high for 1,074 cycles, but
       the watchdog's second rule puts the victims' backlogged class 3 queues
       in drop mode while it is held, and the weight-3 victim gets 66% of its
       share.
   * - ``req_tag_wrap_rejoin``
     - small
     - Y and Z of weight 1 stay backlogged on host 1 at 60% ``tready``, so
       virtual time wraps the 20-bit tag about every 850 cycles. X, also of
       weight 1, is idle for 16 spans of 300 to 2,100 cycles and rejoins
       after each. The pair bound holds in exact fractions over every window
       in which both functions were backlogged.

Design Review
=============

The architecture was checked by working concrete cases through it: operations
that meet on the same state, full queues, errors and resets in mid-operation,
and a recount of its budgets. Each row below gives a failing case that was
shown, its severity, the fix taken into the design or the reason for none, and
the test or run that covers it. Rows 11 to 16 came from a later pass over the
fixed plan. The rules they led to are stated in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A 40 KiB headroom (320 cells) is too small in cells. At a 1.5 us
       response the partner can still send 252 cells of 129-byte frames on
       top of two jumbo frames (144 cells), so lossless frames are dropped.
       Copies of one lossless frame also charged headroom once each.
     - Critical
     - Headroom is counted in cells at the worst fill: 396 cells plus 20 for
       the skid FIFO and XOFF latency, a default of 416. It is taken out of
       the shared pool and charged once per frame.
     - ``review_headroom_cells``: passes. ``admission_headroom`` covers the
       pool rules. The lossless
       run at a 1.5 us response: not yet run (PFC not built).
   * - 2
     - An FLR flushes one copy of a two-copy frame and frees the whole chain
       while the other copy is still queued, so another tenant's host reads
       reused cells. Separately, a small shared pool of replication entries
       is filled by one stalled host and blocks every other tenant's
       multicast.
     - Critical
     - A copy counter per head cell (32,768 x 9 bits) cannot run out. Every
       end of a copy counts on it, and only the last copy frees the chain.
     - ``review_replicated_stalled``, 1,200 replicated frames held by a
       stalled host: passes. ``replication`` for delivery and freeing. FLR
       mid-arrival and mid-read: not yet run (FLR not built).
   * - 3
     - Accounts released at dequeue let an FLR complete while the function's
       jumbo frame still sits in a stalled host's read context, and the old
       tenant's frame then reaches the new one. The reserved pools could also
       promise more cells than are physically free.
     - Critical
     - A copy's accounts are released when its last cell is read or it is
       discarded. FLR discards frames not yet started and waits for every
       account of the function to reach zero.
     - ``review_release_at_read``: passes. Counters equal to cells held:
       checked in every top-level test. FLR with a stalled host: not yet run
       (FLR not built).
   * - 4
     - A descriptor of 60 bytes reserves one cell and 72 beats arrive.
       Ingress takes 71 cells that belong to other frames' reservations, and
       a later reserved frame finds no cell.
     - Critical
     - Ingress counts beats against the reservation, stops writing at the
       first surplus beat, discards up to ``tlast`` and drops the frame. A
       short frame returns its unused cells. TX ingress checks against the
       fetch length the same way.
     - ``review_length_mismatch`` near a full buffer: passes. ``errors`` for
       RX. TX: not yet run (TX not built).
   * - 5
     - A lossless function drains one frame every ``limit - 1`` ticks while it
       holds headroom. The queue is never idle for ``limit`` ticks, so XOFF
       pauses the whole port priority for every tenant indefinitely.
     - Major
     - A tick also counts as stalled when the class is in XOFF through the
       whole tick. Row 13 widens the rule.
     - ``test_wdog_trickle_under_xoff`` in the PFC and watchdog unit test:
       passes, the queue fires within one tick of the limit and XON follows
       its flush. The top-level case of the test plan is not yet run.
   * - 6
     - With slow PCIe credit returns, a function sending jumbo frames wins
       WFQ and is charged, but its grant ends for lack of 72 cells of credit.
       A function with 64-byte frames takes the credit meanwhile, and the
       fairness bound fails without limit.
     - Critical
     - PCIe credit is not part of eligibility. A grant waits for enough
       credit for its next frame, which holds up only that host.
     - ``review_pcie_fairness``: passes, worst pair at 0.80 of the bound.
       Top-level ``fairness_pcie_limited``. Queue manager unit test
       ``test_pcie_wait``.
   * - 7
     - At 0.83 enqueues and dequeues per cycle, the queue depth needs two
       read-modify-writes per cycle and the tail table two reads, so each
       side runs at half rate. An enqueue in the cycle of the dequeue that
       empties its queue strands the new frame.
     - Critical
     - Depth is a charged count and a released count in their own 1R1W RAMs,
       with a second copy of the released count for admission. The tail
       table is duplicated, and a same-cycle enqueue is forwarded into the
       empty test.
     - ``review_same_cycle_enqueue``: passes, 0.830 frames per cycle
       accepted. Queue manager unit tests ``test_same_cycle_enqueue`` and
       ``test_full_rate``. Top-level ``throughput_64``.
   * - 8
     - Two frames in flight per TX port against a 5 to 7 cycle refill give
       0.29 to 0.40 frames per cycle, below the 0.413 a port needs for
       64-byte frames.
     - Critical
     - Port and host frame FIFOs hold at least 8 frames, port FIFOs at most
       144 cells. Received pause is applied at each dequeue, so at most two
       maximum frames leave after pause rises.
     - ``review_egress_fifo``: fails as a listed known issue. 64-byte
       frames at the line rate of both ports (0.827 per cycle) to the
       functions of one host leave it at 0.807 per cycle, below the test's
       99% line. It was 0.191 before grants were pipelined in the queue
       manager and the host scheduler. Top-level ``throughput_64`` for the
       hosts together: passes. Port line rate and bytes after pause: not yet run (TX
       not built).
   * - 9
     - Priority 3 is paused on port 0. Held class 3 frames fill the
       function's TX quota and stop its class 0, and with oversubscribed
       quotas port 0's paused frames fill the pool so port 1 cannot fetch.
     - Major
     - Doorbell FIFOs are per TX queue with per-queue credits. Fetches check
       a class cap inside the function quota and a (port, class) cap on the
       pool.
     - Not yet run (TX not built). Written as a case in the test plan.
   * - 10
     - A rounded reciprocal of the weight drifts in one direction. With
       weights 3 and 1 and 16 fraction bits, the fairness bound of 15,019
       bytes is crossed after about 1.45 million decisions, and after 5,600
       with 8 bits.
     - Critical
     - Each function keeps the quotient and remainder of ``2048 * 2^F / w``,
       from a shift-subtract divider at commit, and a residue accumulator, so
       the charge is exact to one unit over any run.
     - ``review_fixed_quantum``, weights 230 and 255 over 3,600 decisions in
       exact fractions: passes, worst pair at 0.330 of the bound (the model
       reaches 0.316). Top-level ``fairness_mixed``.
   * - 11
     - Broadcast to many functions takes one admission cycle per copy, so
       above about ``360M / copies`` frames per second (about 1 Gb/s of
       64-byte broadcast) ingress ``tready`` stays low without XOFF, and the
       MAC loses lossless frames.
     - Major
     - None yet. Listed as a known issue in the interface specification, and
       the throughput target applies to unicast traffic.
     - ``review_broadcast``: fails as a known issue. Ingress ``tready`` was
       low in 12,573 of the 14,422 cycles of the run, in stretches of up to
       255, and XOFF never rose. The MAC lost 105 of 192 lossless unicast frames, unicast
       got 19% of its bytes, and the block counted no drop.
   * - 12
     - Byte credit left unused when a function's queues run empty builds up
       over many decisions and later lets one VF hold its host link for a
       long burst, beyond the fairness bound.
     - Critical
     - A positive byte credit is cleared when all of the function's queues
       run empty or its descriptors run out, and a negative credit is
       carried. On TX the same holds per queue.
     - ``review_byte_credit``: passes, worst pair at 0.23 of the bound.
   * - 13
     - A slow lossless queue keeps XOFF raised by occupancy alone, with no
       headroom held. Its dequeues continue, so the watchdog never fires and
       the port priority stays paused.
     - Major
     - A tick is stalled when the queue is non-empty and either had no
       dequeue, or its class was in XOFF through the whole tick and the queue
       was never empty during it.
     - ``test_wdog_occupancy_only`` in the PFC and watchdog unit test:
       passes with XOFF held by occupancy on the second port. The top-level
       case of the test plan is not yet run.
   * - 14
     - Rate-limited VFs keep fetching while their tokens are spent. Their
       frames wait in the TX buffer, fill it and stop fetches for unlimited
       VFs.
     - Major
     - A function's fetched but unsent bytes are subtracted from its tokens,
       and no fetch is issued for it while the result is negative. The token
       check at the port stays.
     - Not yet run (TX not built). Written as the token debt case in the test
       plan.
   * - 15
     - When a shared (port, class) cap is full, small frames of other queues
       keep taking each released cell, and a queue with a jumbo frame at its
       head never fits.
     - Major
     - A head doorbell that fits its function's caps but not the (port,
       class) cap claims it, and other fetches against that cap wait until
       it fits. The caps must sum to no more than the pool.
     - Not yet run (TX not built). Written as the cap starvation case in the
       test plan.
   * - 16
     - Replicated lossless frames use one PD per copy but charge headroom
       once per frame, so PDs run out before headroom does and lossless
       copies are dropped.
     - Major
     - None yet. Listed as a known issue in the interface specification.
     - ``review_lossless_pds``: fails as a known issue. Of 9,600 lossless
       copies, 8,710 were dropped for lack of PDs with at most 300 of 416
       headroom cells in use.

The review tests run from ``dv/top/test_review.py``, on the small build except
``review_broadcast``, which needs both ports, and ``review_egress_fifo``, whose
line rate is that of both ports. These two run on the large build. The results
above are from runs of the current design. A test of a listed known issue is an
expected failure that CI reports without failing, and every failing test stays
in the suite.

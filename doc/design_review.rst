Design Review
=============

The architecture was checked by working concrete cases through it: operations
that meet on the same state, full queues, errors and resets in mid-operation,
and a recount of its budgets. Each row below gives a failing case that was
shown, its severity, the fix taken into the design or the reason for none, and
the test or run that covers it. Rows 11 to 16 came from a later pass over the
fixed plan, rows 17 to 21 from a pass over the revisions made after the
receive path was built, rows 22 to 30 from a review of the replication queue
as built, rows 31 to 35 from a review of the reworked receive scheduling, rows 36 to
45 from a review of the function-level reset and statistics contracts, rows
46 to 49 from a review of the waiting replication head, rows 50 to 53 from a
review of the fix of row 46, rows 54 to 59 from a review of the
read-context discards, and rows 61 to 68 from a review of the fixes of rows
51, 54 and 57. The last seven passes read only the specification and the
change. Row 60 was found after replicated headroom charges moved to a per-pair
share, and rows 69 and 70 while rows 54 and 51 were fixed. Row 63 came from a review of the
release unit as changed by row 57. Rows 71 to 76 came from a review of the plan's revisions
for closure, rows 77 to 83 from tests and fixes of the closure work, rows 84 to 93 from a
review of the changed isolation contracts (watchdog, admission, statistics and FLR), rows 94
to 102 from a review of the reworked receive scheduling, and row 103 from the fix of row 83.
Rows 104 to 108 came from a review of the plan's revisions after the closure review, rows
109 to 112 from the reference model and the designers' tests of that work, and rows 113 to
124 from three reviews of the changes it made (TX scheduling and replicated discards,
isolation and admission, receive scheduling and the queue manager). Row 125 came from a
unit test of a fix. Rows 126 to 140 came from the tests, fixes and layouts of the
following round, and rows 141 to 149 from three reviews of its changes (the watchdog's
link rule, the receive and transmit scheduling changes, and tied decisions). Rows 163
to 166 came from a review of the byte credit at a turn's end, and rows 167 to 169 from a
review of the occupancy of a stopped link's frames. Rows 170 to 174 came from a review of
the turn engine's next round behind grants in flight and of closed turns that go on, and
row 175 from a top-level test of that change. Row 176 came from a review of the
registered commit and joiner test in the WFQ. The last twelve passes read only the
specification and the change. The rules the rows led to are
stated in the interface specification.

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
       pool rules. The lossless runs at a 1.5 us response with a partner that
       honors XOFF (``lossless_64``, ``lossless_129``, ``lossless_jumbo`` and
       ``lossless_mix``, unicast and replicated): pass, zero lossless drops.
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
       mid-read, ``flr_replicated_read``: passes. FLR mid-arrival,
       ``flr_replicated_arrival``: passes.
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
       checked in every top-level test. FLR with a stalled host,
       ``flr_stalled_host``: passes. The function's own started frame holds
       the FLR and is finished, and a frame of another function started on
       the stalled link no longer holds it (row 40).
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
       RX. TX: ``tx_data_errors`` at the top and the TX ingress unit test with
       every data error: pass.
   * - 5
     - A lossless function drains one frame every ``limit - 1`` ticks while it
       holds headroom. The queue is never idle for ``limit`` ticks, so XOFF
       pauses the whole port priority for every tenant indefinitely.
     - Major
     - A tick also counts as stalled when the class is in XOFF through the
       whole tick. Row 13 widens the rule.
     - ``test_wdog_trickle_under_xoff`` in the PFC and watchdog unit test:
       passes, the queue fires within one tick of the limit and XON follows
       its flush. Top-level ``wdog_trickle_headroom``: passes.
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
     - ``review_same_cycle_enqueue``: passes, 64-byte frames over every queue
       offered and accepted at 297.6 Mpps (62/75 frames per cycle). Queue
       manager unit tests ``test_same_cycle_enqueue`` and ``test_full_rate``.
       Top-level ``throughput_64``.
   * - 8
     - Two frames in flight per TX port against a 5 to 7 cycle refill give
       0.29 to 0.40 frames per cycle, below the 0.413 a port needs for
       64-byte frames.
     - Critical
     - Port and host frame FIFOs hold at least 8 frames, port FIFOs at most
       144 cells. Received pause is applied at each dequeue, so at most two
       maximum frames leave after pause rises.
     - ``review_egress_fifo``: fails as a listed known issue at 0.82630 frames
       per cycle (0.807 before the grant rework). ``line_rate_all_hosts`` and
       ``throughput_64`` for the hosts together: pass. TX: ``tx_throughput_64``
       at the line rate of both ports and ``tx_pfc`` (at most two maximum
       frames after pause): pass. ``tx_budget_discard`` (a frame discarded in
       the read engine ahead of an earlier frame's end): pass.
   * - 9
     - Priority 3 is paused on port 0. Held class 3 frames fill the
       function's TX quota and stop its class 0, and with oversubscribed
       quotas port 0's paused frames fill the pool so port 1 cannot fetch.
     - Major
     - Doorbell FIFOs are per TX queue with per-queue credits. Fetches check
       a class cap inside the function quota and a (port, class) cap on the
       pool.
     - ``tx_paused_class`` (large): passes.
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
     - Replicated frames wait in a replication queue and their copies are
       decided in admission slots that unicast leaves free (rows 19 and 22 to
       30).
     - ``review_broadcast`` (large): passes. Before the replication queue,
       ingress ``tready`` was low in 12,573 of the 14,422 cycles of the run and
       the MAC lost 105 of 192 lossless unicast frames. ``rep_broadcast_lossless``
       with a partner that honors XOFF: passes, no lossless drop.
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
       passes with XOFF held by occupancy on the second port. Top-level
       ``wdog_trickle_occupancy``: passes.
   * - 14
     - Rate-limited VFs keep fetching while their tokens are spent. Their
       frames wait in the TX buffer, fill it and stop fetches for unlimited
       VFs.
     - Major
     - A function's fetched but unsent bytes are subtracted from its tokens,
       and no fetch is issued for it while the result is negative. The token
       check at the port stays.
     - ``tx_token_bucket`` (small) and ``tx_token_many`` (large, 113
       functions at 10 Mb/s beside an unlimited one): pass.
   * - 15
     - When a shared (port, class) cap is full, small frames of other queues
       keep taking each released cell, and a queue with a jumbo frame at its
       head never fits.
     - Major
     - A head doorbell that fits its function's caps but not the (port,
       class) cap claims it, and other fetches against that cap wait until
       it fits. An ended claim passes to the next waiting queue in
       round-robin order before a queue that fits can take the freed cells.
       The caps must sum to no more than the pool.
     - Fetch scheduler unit tests ``test_cap_claim``,
       ``test_cap_claim_standing`` (a standing claim of a 64-byte queue,
       9,216-byte doorbells rung behind it) and ``test_cap_claim_over_quota``:
       pass. Top-level ``tx_cap_claim``: passes.
   * - 16
     - Replicated lossless frames use one PD per copy but charge headroom
       once per frame, so PDs run out before headroom does and lossless
       copies are dropped.
     - Major
     - Each lossless port and priority keeps a reserve of PDs equal to its
       headroom, counted in PDs (rows 19 and 27).
     - ``review_lossless_pds``: passes. Before the reserve, 8,710 of 9,600
       lossless copies were dropped for lack of PDs.
   * - 17
     - One host link takes 64-byte frames spread over its 520 queues. With a
       selector latency of about 9 cycles, searches issued before a winner is
       known see the same keys and return the same function, so overlapping
       them gives about 0.11 decisions per cycle.
     - Major
     - Searches are not overlapped. Functions at virtual time are taken
       without a search, lightly loaded queues deepen until each decision
       yields several frames, and the grant engine holds eight grants per
       output and takes one frame per cycle across grant boundaries and grants
       that send nothing.
     - ``review_egress_fifo`` (20,000 frames to one host): fails as a listed
       known issue at 0.82630 frames per cycle. ``line_rate_all_hosts``:
       passes. Queue manager unit test ``test_turn_rate`` with eight classes:
       0.7056, listed as a known issue. The cause is measured in row 81.
   * - 18
     - Weights 1 and 8. Turn A of function i is in service and turn B of i is
       already decided when j becomes backlogged. A sends 2,048 bytes, B sends
       2,047 and then a 9,216-byte frame, so i sends 13,311 bytes before j's
       first byte against a bound of 12,672.
     - Major
     - A decided turn that has not started is withdrawn and refunded when a
       function becomes eligible with a smaller start tag. At the top level
       only turns that have issued no grant are withdrawn (row 31).
     - Host scheduler unit tests ``turn_ahead_join`` (2,048 bytes before j's
       first byte), ``join_leave_random`` and ``join_leave_slow_link``: pass.
       Top-level ``fairness_join_leave``: passes. ``fairness_turn_ahead``:
       fails as a listed known issue, 13,311 bytes.
   * - 19
     - Host 0 stalled and XOFF up on port 0 priority 3. Seven lossless
       broadcasts put 455 copies into headroom and take 455 PDs of a 416
       reserve, and 216 lossless unicast frames then find no PD.
     - Critical
     - The PD reserve serves single-copy frames only. Replicated copies never
       take reserved PDs and wait in the replication queue for a free one.
       Unicast never waits there, so unicast queues stay in order.
     - Admission unit test ``test_reserve_for_unicast`` (the seven broadcasts
       and 216 unicast frames): passes. Top-level ``rep_stalled_pds``: passes.
   * - 20
     - 100 queued broadcasts take about 150,000 cycles to decide at the 0.17
       slots per cycle that line-rate unicast leaves. An FLR of function 5
       completes, the function is given to a new tenant, and old broadcasts'
       copies are then admitted to it.
     - Major
     - The FLR clears the function's bit in every replication entry by a sweep
       and completes only after it (row 25 adds the mask at acceptance).
     - Admission unit tests ``test_flr_sweep`` and
       ``test_flr_sweep_under_arrivals``: pass. Top-level
       ``flr_replication_queue``, an FLR with 64 copies pending in a full
       replication queue and the function enabled again: passes.
   * - 21
     - A lossless jumbo broadcast charges 72 headroom cells through one copy.
       Its copy for function 70 waits behind 500 frames, and function 70 posts
       one descriptor per tick, so XOFF holds port 0 priority 3 for about
       360 us and the watchdog rule that needs the queue to hold headroom never
       fires.
     - Major
     - A tick is stalled when the class is in XOFF on a port through the tick
       and the queue was never empty during it, whatever the queue holds.
     - Top-level ``wdog_broadcast_headroom``: passes, drop mode within one
       tick of the limit and XON after the flush.
   * - 22
     - The replication queue holds 511 lossless 64-byte frames with a copy for
       function 5, below the XOFF level. Function 5 then fails its SHARED test
       and its copy charges headroom, so XOFF rises. The partner still sends
       223 frames in 1.5 us, and 750 frames meet 416 headroom cells.
     - Critical
     - A lossless replicated copy that no pool takes goes back to the head of
       the replication queue through a four-slot replay window, with the
       copies decided after it, and is decided again until a pool takes it or
       step 1 refuses it. Later replicated frames wait behind it, unicast never
       does, and ``rep_xoff`` covers the wait. A stalled host would then stop
       all replication and hold ``rep_xoff`` for good with the watchdog off, so
       the wait is bounded by one watchdog tick ``T``. The copy is then refused
       as a lossless drop, and copies that find no room are refused at once
       until ``T`` cycles pass without such a refusal. An entry counts for
       ``rep_xoff`` until its last copy is decided, not until it leaves the
       head.
     - Admission unit test ``test_rep_wait_for_headroom``, the case at the
       small build's levels (255 frames below ``REP_LIMIT.XOFF`` of 256, then
       227 frames at line rate up to 540 cycles after XOFF): passes. 416
       copies are admitted into headroom, 64 frames wait, no copy is dropped,
       and both queues are in order after the host reads. The design before
       the fix dropped 66 copies as lossless drops in the same test.
       Top-level ``rep_wait_headroom`` (small, 16 copies per frame, 509 frames
       sent before XOFF stops the partner): passes, 53 frames wait and none is
       dropped, where the design before the fix dropped 53 copies.
       Admission unit test ``test_rep_wait_bound`` (host of the last copy
       never reads, ``T`` of 1,000 cycles, eight frames held at the XOFF
       level of 8): passes. The waiting copy is refused 1,008 cycles after
       its first wait, the seven later copies for that host at once, every
       entry is decided, ``rep_xoff`` is high during the wait, and a copy
       waits and is admitted again after a quiet tick. The frame count before
       the fix left ``rep_xoff`` low in the same test. Top-level
       ``rep_wait_stalled_host`` (small, host 0 reads only at the end, ``T``
       of 8,192 cycles, watchdog off): passes. The copy is refused 8,195
       cycles after its first wait, the queue empties with 53 copies for
       function 5 counted as lossless drops, and host 1 receives its frames.
   * - 23
     - The replication queue reaches its XOFF level with frames of port 0
       class 3 only, so only that pair is paused. Port 1 class 3 and class 4 of
       both ports go on, and 908 frames meet 512 entries of room.
     - Critical
     - At either level the queue raises XOFF for every lossless pair on every
       port.
     - Admission unit test ``test_rep_xoff_levels``: passes.
   * - 24
     - 512 frames of 400 bytes fill ``REP_CELLS`` (2,048 cells) before the
       frame-count XOFF level, and jumbo frames fill it at 28 frames, so
       lossless replicated frames are dropped whole with no XOFF.
     - Critical
     - XOFF also rises when the cells held reach ``REP_CELLS`` less the room
       for what the ports deliver within the response time (735 cells large,
       411 small). ``REP_CELLS`` resets to an eighth of the buffer.
     - Admission unit tests ``test_rep_xoff_one_cell_line_rate``,
       ``test_rep_xoff_two_cell_line_rate`` and ``test_rep_xoff_jumbo_line_rate``
       with a partner that stops 540 cycles after XOFF: zero lossless drops.
   * - 25
     - An FLR's sweep ends, and a replicated frame with the function's bit is
       accepted right after. Its copy is decided after the FLR completed and
       reaches the function's next tenant.
     - Major
     - Every frame accepted while the function is in FLR loses its copy for it
       at acceptance.
     - Admission unit test ``test_flr_accept_mask``: passes.
   * - 26
     - Copies that ride on a frame's headroom charge take a PD each without
       limit. With the shared pool full, lossless broadcasts take every PD
       outside the reserve, and another function's copy within its ``min``
       is refused.
     - Major
     - Replicated copies in the HEADROOM pool take PDs outside the reserve and
       hold at most ``REP_CELLS / (ports * classes)`` PDs per port and
       priority. Further ones wait at the head. The cells that ``REP_CELLS``
       keeps out of the pools hold no PD, so within the register rule a copy
       within its ``min`` always finds a PD.
     - Admission unit test ``test_ride_limit_keeps_min`` (shared pool full, 32
       lossless broadcasts of 33 copies, 971 PDs): passes. The broadcasts stop
       at 128 copies with 810 PDs free, and ten copies within function 1's
       ``min`` and a lossless unicast frame are admitted. The design before the
       fix admitted 938 copies, left no PD free and refused all 11 unicast
       frames.
   * - 27
     - The PD reserve was kept in cells and repaid in PDs. Five jumbo frames
       in headroom lower the reserve by 360 while holding 5 PDs, and when they
       leave the reserve is back at 416 with only 56 PDs free.
     - Major
     - The reserve is counted in PDs, headroom less the PDs held by headroom
       copies of the pair.
     - Admission unit tests ``test_reserve_in_pds`` and
       ``test_reserve_after_drop``: pass.
   * - 28
     - XOFF raised by the replication queue can last several ticks while every
       queue drains, and the watchdog's held-XOFF rule would put healthy
       lossless queues into drop mode.
     - Major
     - The held-XOFF rule counts only XOFF raised by occupancy or headroom.
     - Not tested on its own. The watchdog unit and top-level tests run with
       the rule.
   * - 29
     - Sustained lossless broadcast costs unicast tenants of the same classes
       pause time, because the replication queue's XOFF pauses every lossless
       pair. 300 kpps of broadcast to 260 functions pauses them about 20% of
       the time.
     - Major
     - Replicated copies are admitted within the cell reads that unicast and
       flushes leave (row 75), so overload stays in the replication queue.
       Sustained lossless broadcast above that limit still pauses the unicast
       tenants of its pairs, which the interface specification states as the
       block's limit in cells per cycle.
     - ``rep_limit_lossless`` (lossless broadcast above the limit, no lossless
       drop): passes.
   * - 30
     - The specification counted the copies of a replicated frame with a data
       error in two different ways.
     - Minor
     - Its copies are never decided, and the text now says so in every place.
     - Top-level ``errors``.
   * - 31
     - The queue manager protects only the oldest grant that has not ended,
       and the scheduler counts a turn as in service until its done, which can
       come up to eight cycles later. A withdraw in that window refunds a turn
       that the queue manager sends, and 11,196 bytes go uncharged.
     - Critical
     - Grants carry their turn number. The scheduler names turns in a
       registered mask, the queue manager takes back in the same cycle every
       held grant of a named turn that has dequeued no frame, and a turn is
       refunded only when every grant came back withdrawn. The top wires the
       withdraw.
     - Queue manager unit tests ``test_withdraw``, ``test_withdraw_at_commit``
       and ``test_random_stops`` (fail on the old engine). Top-level
       ``fairness_join_sweep`` sweeps a join across the first dequeue of a
       turn, and the covers ``c_withdraw_first_deq_same``, ``_before`` and
       ``_after`` are hit in the queue manager unit tests.
       ``fairness_turn_ahead`` still fails, now on row 80.
   * - 32
     - A newly eligible function can be decided in the cycle that should
       trigger its own withdraw, and the refund then restores the decision's
       start tag rather than the one before it.
     - Major
     - The trigger and the start tag of a withdraw are taken from the state
       before the decision of the same cycle, asserted in
       ``a_joiner_decided_at_join_tag``.
     - No case was found that fails on the old design: a joiner decided in its
       own detect cycle looked unreachable there. Covered by the assertion
       only.
   * - 33
     - The scheduler was specified for four outstanding grants while the grant
       engine needs eight to take a frame per cycle with short queues.
     - Major
     - Both schedulers keep eight grants outstanding, and the grant contract
       says so.
     - Host scheduler unit test ``host_line_rate`` and top-level
       ``review_egress_fifo``.
   * - 34
     - A residue in units of the old weight survives a commit through a
       withdraw or a pending write-back, and adds up to 254 extra units.
     - Minor
     - Each turn record keeps its divisor, and a refunded residue restarts from
       zero when a commit changed the divisor, instead of being scaled to the
       new weight. This loses less than one unit of 2^-4 per commit, which the
       microarchitecture note states.
     - Host scheduler unit test ``residue_across_commit``: residues [1, 0, 2]
       before the fix, [0, 0, 0] after.
   * - 35
     - Admission held its charges while a commit waited for the schedulers to
       divide the new weights, about 1,170 cycles per host, so ingress held off
       about 967 minimum-size frames.
     - Major
     - Admission is asked to acknowledge a commit only once every other
       consumer has, so it stops for a few cycles.
     - Host scheduler unit test ``commit_under_load``. Top-level
       ``weight_commit_load``: passes.
   * - 36
     - Admission records an event in every cycle (one-beat frames to a
       disabled function, or line-rate unicast beside a replication backlog),
       and a statistics access that waits for a cycle with no event of its
       source holds ``pready`` low for 1 ms or for ever.
     - Critical
     - After an access has waited 8 cycles, the statistics unit holds its
       source: admission skips a decision slot, an output link offers no new
       last beat, and TX ingress ends no frame. An access completes within 32
       cycles. Pause times are in flops and readable in any cycle.
     - Statistics unit test ``test_access_wait`` (every source counting in
       every cycle, worst 31 cycles to the response). Top-level
       ``stats_access_flood``.
   * - 37
     - A commit moves a function to the other port while frames of its queue
       wait in the first port's output, and both ports end a frame of one
       queue in the same cycle. With one counter per source, one event is
       lost or the count is split.
     - Major
     - TX packets and bytes keep one copy per port over every queue, and a
       read returns the sum. A write sets port 0's copy and clears the others.
     - Statistics unit test ``test_random_sources``. Top-level
       ``stats_tx_rebind``.
   * - 38
     - A rate-limited function with two 9,216-byte frames fetched and paused
       is reset. The flushed frames never leave its unsent bytes, so with a
       burst of 9,216 the next tenant's doorbells are never fetched.
     - Critical
     - Every fetched frame of the function is dequeued, flushed or dropped
       before the FLR completes, and each takes its length off the unsent
       bytes, so they are zero at completion, as the specification states.
     - Top-level ``flr_token_debt``: a doorbell after the FLR is fetched 8
       cycles after it is rung.
   * - 39
     - A lossless queue of the function in drop mode, or with stalled ticks
       counted, keeps that state across the FLR, so the next tenant's frames
       are refused for up to ``WDOG_RECOVERY`` ticks or its queue enters drop
       mode within one tick of its own.
     - Major
     - The watchdog does not judge a function's queues during its FLR. Drop
       mode ends once the queue is flushed, the FLR waits for that, and stall
       counts start again from zero.
     - Watchdog unit test ``test_wdog_flr``. Top-level ``flr_watchdog``: drop
       mode again 4,835 cycles after a new stall with a limit of 4,096.
   * - 40
     - Host 0 is stalled inside another function's frame, with frames of
       ``f`` waiting behind it, and ``f`` is reset. The specification
       discarded them and the contract waited for them.
     - Major
     - Frames of ``f`` not yet started are discarded, and only a started frame
       of ``f`` holds the FLR open. A read context now discards a frame of
       ``f`` wherever it waits, loaded or not, without waiting for the frames
       ahead of it. The entry is released at once and leaves the context in
       order later. A frame of ``f`` that a read context has begun to read
       still holds the FLR until its last beat has left.
     - Top-level ``flr_stalled_host``: passes. The function's own started
       frame holds the FLR and is finished, and with host 0 stalled inside
       G's frame the FLR completes 540 cycles after its start (bound 1,642)
       and A's frame is never sent. Read engine unit test
       ``flr_discards_behind_stalled_frame`` (unicast and replicated copies
       behind a stopped host).
   * - 41
     - A ``START`` for ``f`` is written in the cycle in which the FLR of ``f``
       completes, so the new FLR can be lost or ``DONE`` reported falsely.
     - Major
     - ``flr_active`` falls in the cycle after the done, so such a ``START``
       fails with PSLVERR.
     - FLR unit bench (checks that the done comes with the active bit still
       high and that it falls in the next cycle) and register block unit test
       ``test_flr_registers`` (a start of a function in FLR fails). A start in
       the done cycle itself is not run at the top level.
   * - 42
     - A lossy replicated frame dropped whole at the replication queue is one
       event for the lowest function of its bitmap, so that queue's
       statistics would count every copy.
     - Minor
     - The event carries a whole-frame flag, and the statistics ignore it.
     - Top-level ``stats_whole_drop``.
   * - 43
     - Software clears a busy byte counter high word first, and a carry from
       the old low word lands between the two writes, leaving ``2^32``.
     - Minor
     - The specification orders 64-bit writes low word first.
     - Top-level ``stats_clear`` and ``stats_carry``.
   * - 44
     - A replicated entry with a copy for ``f`` reaches the head before the
       FLR's sweep reaches it, and the specification did not say when the
       sweep starts or how that copy is counted.
     - Minor
     - The sweep starts as soon as the sweep engine is free, beside the
       flushes. A copy decided before the sweep reaches its entry is refused
       and counted as a lossy drop.
     - Top-level ``flr_replication_queue`` (either outcome per copy).
   * - 45
     - Outcomes left open: whether a headroom charge made through ``f``'s copy
       holds ``f``'s FLR while another function's copy waits, which request a
       flush done answers when the watchdog and the FLR flush one queue, the
       latch rules, the cycle from which an access includes events, and a
       bound on FLR duration.
     - Minor
     - Each is now specified. A function's headroom account is released when
       its own copy ends, one flush is outstanding per queue manager and its
       done goes to the requester, one latch serves the window, and the
       duration bounds are stated.
     - FLR unit tests ``test_watchdog_turns`` and ``test_accounts_gate``.
       Top-level ``stats_latch_rules`` and ``flr_smoke`` (idle FLR within its
       bound).
   * - 46
     - Ten lossless two-copy jumbo frames wait in the replication queue below
       both XOFF levels. When they are decided, five charge 360 of the 416
       headroom cells, and the unicast frames the partner sends before it
       stops find no headroom: 98 lossless drops.
     - Critical
     - Headroom serves unicast frames only. The first HEADROOM copy of a
       replicated frame charges the pair's replicated share instead
       (``REP_CELLS / (ports * classes)`` cells, reserved by the register
       rule), and the charge holds XOFF of the pair as headroom does. A first
       copy that finds the share full waits at the head under the bound of
       row 47. The unicast frames find all 416 cells.
     - Admission unit test ``test_rep_headroom_unicast`` (a unicast frame,
       the ten jumbo frames, then 147 unicast frames of 415 cells): passes
       with zero lossless drops. Run against the design before the change, it
       saw 10 of the 20 copies decided, 361 headroom cells taken and 119 of
       the 147 unicast frames dropped. Top-level ``lossless_rep_headroom``
       (small build, the partner at a 1.5 us response): passes with zero
       lossless drops. It dropped 98 of 126 unicast frames before the change.
   * - 47
     - A waiting replication head behind a stalled host, with the watchdog
       off at reset, never moves, so replication stops for every tenant and
       the queue's XOFF holds every lossless pair.
     - Critical
     - A waiting copy is refused as a lossless drop once it has waited one
       watchdog tick, and the head then does not wait again until a tick
       passes with no such refusal.
     - Admission unit test ``test_rep_wait_bound`` (refused 1,008 cycles
       after its first wait at a tick of 1,000). Top-level
       ``rep_wait_stalled_host``.
   * - 48
     - The admission unit's random runs and the model leave out exactly the
       replicated frames whose copies wait, so the rewind is never checked
       against the model, nor combined with FLR, drop mode, a commit or reset.
     - Major
     - The model decides a waiting copy in every cycle against the accounts
       and configuration of that cycle, with the wait bound, the FLR mask and
       sweep, drop mode and commits. The admission unit's random run takes one
       action at a time (a frame, a read, an FLR with or without its sweep,
       drop mode, a commit, a reset) and compares every decision, enqueue,
       refused-copy report and account with the model. Which copies decided
       after a waiting copy are rewound with it, and so refused rather than
       swept, is not specified, so sweeps leave them out. The model counts an
       entry for the acceptance limits until its last copy leaves the head,
       as a range while the head waits, and the run sends a frame whose
       acceptance hangs on that range lossless or to one function.
     - Admission unit test ``test_wait_model_random``: before the replicated
       share it passed 1,200 actions (704 frames, 81 refusals at the bound,
       17 copies admitted after waiting, 47 copies cleared by 68 sweeps, 69
       commits, 12 resets). With the share it reported a refused copy of a
       frame accepted while its class was lossy and decided after a commit
       made it lossless, because stage 1 still took the state of acceptance
       (fixed, ``test_rep_lossless_at_decision``). It then stopped at
       ``REP_LIMIT.LOSSY`` while the head waited, because the model counted
       entries whose last copies the head had issued (fixed in the model).
       It now passes 1,200 actions (667 frames, 23 waits, 33 refusals at the
       bound, 9 copies admitted after waiting, 27 copies cleared by 47
       sweeps, 73 commits, 10 resets, 2 frames moved off an uncertain
       count). Model tests ``test_flr_clears_waiting_copies``,
       ``test_waiting_copy_after_commit`` and
       ``test_entry_count_of_a_waiting_head``.
   * - 49
     - The replication queue's XOFF frame count fell when an entry's last copy
       was rewound, so it read up to two frames low.
     - Minor
     - The count falls when the entry closes.
     - Admission unit test ``test_rep_wait_bound``.
   * - 50
     - The first form of the row 46 fix kept a charged frame's cells in the
       replication queue's count until they were freed. A host reading one
       beat in 100 held four class 3 jumbo frames there, and the queue's cell
       level paused class 2 of every tenant for 73% of the time. A host that
       stopped paused every lossless pair for good.
     - Critical
     - Replicated charges have a share per pair outside the queue's count,
       and a held frame's cells leave the count when its entry closes, as
       before. A slow reader holds at most its pair's share and pauses only
       its pair.
     - Admission unit tests ``test_rep_headroom_unicast`` (the eleventh
       jumbo frame waits for the share, and the queue count falls at each
       close) and ``test_rep_wait_bound`` (a full share).
   * - 51
     - A stopped host takes a frame with a headroom charge into its output,
       so its queue is empty. The watchdog judges only non-empty queues, and
       XOFF of the pair stays up until the host reads.
     - Critical
     - The watchdog also judges each host link, which needs no per-frame
       account. A tick in which the link offers a beat and takes none in
       every cycle is stalled, and so is one through which a headroom frame
       is being read, and after ``WDOG_LIMIT`` such ticks the output
       enters drop mode. Its frames not yet started are discarded through the
       read context's FLR discard path, and their slots are kept until drop
       mode ends, so the host's queues stall and the queue rules flush them
       and count their refused copies. The frame being read is sent whole
       when the host reads again, and its headroom charge goes back at once
       and not again at its last cell. The output leaves drop mode when the
       link's tick is no longer stalled. A replicated charge is not moved,
       and a frame discarded this way keeps the RX descriptor its grant took.
       Both are left as known issues.
     - PFC and watchdog unit tests ``test_wdog_stopped_output`` (a unicast
       frame of 72 headroom cells and a replicated frame of 40 on two stopped
       links, every queue empty: drop mode 1,110 cycles after the stall at a
       limit of 3 ticks of 300, XON 4 cycles later, each frame's own return
       dropped and the accounts whole afterwards) and
       ``test_wdog_output_rules`` (limit zero, a link that takes one beat a
       tick, a return of the same size from another frame): pass. They do
       not build against the design before the change, which has no link
       judgement. Read engine unit tests check the report of the started
       headroom frame against the model. Top-level
       ``stall_headroom_output`` (host 0 stopped with six 1,024-byte frames in
       its output, three in headroom): passes, XON 4,597 cycles after the
       stop against 6,710 allowed. Before the change XOFF was still up after
       13,420 cycles. ``stall_flr_watchdog`` still fails only on row 54, now
       with its fill check run with the watchdog off.
   * - 52
     - Statements left stale by the first form of the row 46 fix: the
       ``rep_xoff`` sentence of the wait bound, the ``REP_CELLS`` field and
       the first known issue.
     - Minor
     - Reworded for the share.
     - None (text).
   * - 53
     - Admission called only unicast refusals at step 5 lossless drops, while
       the wait bound counted replicated refusals at step 5 as lossless.
     - Minor
     - The lossless-drop list names both.
     - Admission unit test ``test_rep_wait_bound``.
   * - 54
     - A grant of ``f`` is held in the grant engine behind another
       function's grant that waits on a stalled host. The held grant keeps its
       queue, so the FLR's flush of that queue is never taken, and the untaken
       offer keeps the shared RX flush port. Watchdog flushes and the flushes
       of other FLRs then wait as long as the host is stalled.
     - Critical
     - A grant stopped by ``func_stop`` or by a flush of its queue gives the
       queue up in the next cycle wherever it waits, and ends with no frame
       and ``GRANT_ABORT`` when its turn comes, so its done stays in grant
       order. A flush is therefore taken within ``outputs + 2`` cycles of its
       offer (``a_flush_taken``). The RX flush arbiter passes the turn at
       every offer, so a refused offer never holds the port. The done can
       come after the FLR has completed, so the host scheduler drops the row
       write-back of a turn whose function entered FLR.
     - Queue manager unit test ``test_held_grant_flush`` (a stop and two
       flushes behind a grant waiting for PCIe credit: all three flushes done
       in 21 cycles against a bound of 39, the stopped grants then end empty
       in order). FLR unit test ``test_stalled_grant_watchdog`` (the FLR's
       flush refused: five watchdog flushes each taken within 2 cycles and
       done within 8, and another FLR started meanwhile completes in time).
       Both fail on the design before the fix. Top-level
       ``stall_flr_watchdog`` (both hosts stalled: FLR done 532 cycles after
       its start against a bound of 2,106, XON 75 cycles after ``WDOG``,
       ``WDOG_END`` after 8 ticks).
   * - 55
     - A frame discarded from a read context keeps the PCIe credit that the
       grant engine took at commit, and no DMA return follows, so every such
       FLR shrinks the host's credit for good until large frames never fit.
     - Critical
     - The read engine sends the discarded frame's cells on ``pcie_refund``
       to the host scheduler, which adds them like a DMA return, in the same
       cycle as one if both come.
     - Read engine unit tests check that the refunds equal the cells of the
       frames discarded in the contexts, in every case
       (``flr_discards_behind_stalled_frame``: 35 and 58 cells). At the top
       level, ``stall_flr_pcie_credit`` passes: after an FLR discards 144
       cells of frames held on a stalled host with DMA returns held, exactly
       two of four jumbo frames of another function are sent on the refund.
   * - 56
     - A PD pushed into an entry in the cycle the discard scan looks the entry
       up is checked against the old PD's function, so another function's
       frame can be discarded.
     - Major
     - Such an entry is not checked in that lap (the RTL had the guard, and
       the note now states it).
     - Read engine unit test ``flr_push_in_lookup_cycle``.
   * - 57
     - A unicast discard that waits for room in the reclaim walker holds the
       release unit's event stage, and retires of every context wait behind
       it, so other hosts stop for hundreds of cycles per FLR of a function
       with jumbo frames. Flushes had the same effect before.
     - Major
     - A discard releases its accounts as it leaves the event stage, and its
       chain waits for the walker in an eight-entry chain queue in the release
       unit. A slot is taken when a discard enters the unit, and three stay
       spare for flushed PDs already read, so a discard never waits in the
       event stage and a flushed PD never holds the dequeue port. Only the
       context discards and the flush reads wait for slots. Discard releases
       and retires take turns on the account port, so a retire waits at most
       ``2 * hosts - 1`` cycles.
     - Read engine unit tests ``flr_jumbo_discards_retire_wait`` (seven jumbo
       frames discarded on a stalled host) and ``flush_jumbo_retire_wait``
       (40 jumbo frames flushed), both against a walker model that frees one
       cell per cycle, with 64-byte frames back to back on host 0: longest
       retire wait 1 cycle and 0.98 frames per cycle or more in both builds.
       Before the fix (small build) a retire waited 71 cycles in the first,
       and 1,048 in the second with host 0 at 0.081 frames per cycle.
       Assertions ``a_chain_slot``, ``a_chain_bound``,
       ``a_chain_conservation``, ``a_flush_taken`` and ``a_retire_turn`` in
       every read engine test. At the top, ``stall_flr_jumbo_isolation``:
       host 1 took 10,177 beats in 10,178 ready cycles from the FLR start,
       longest gap 0, and the FLR completed in 832 cycles (before the fix
       91.9%, a 277-cycle gap and 1,100 cycles).
   * - 58
     - The FLR duration bound leaves out the reclaim walker, which frees one
       cell per cycle, so 60 jumbo frames of ``f`` take longer than the bound.
     - Minor
     - The bound adds the cells of the frames of ``f``.
     - Specification only. ``flr_stalled_host`` checks the bound for one
       frame (540 cycles).
   * - 59
     - Which frames of ``f`` are still sent depends on the internal first-cell
       read, so a testbench cannot check it at the ports.
     - Minor
     - The specification makes the outcome free per frame, bounds the frames
       of ``f`` that can still begin on a link after the ``FLR_CTRL`` write
       (12), and gives the rule for a link stalled through the FLR.
     - Specification only. ``flr_stalled_host`` checks the stalled-link rule.
   * - 60
     - A replicated copy of ``f`` in the HEADROOM pool holds no account of
       ``f``, since its headroom charge is on the pair's replicated share.
       Once its first cell is read it is sent whole, so it is not discarded.
       If its host stalls mid-frame, every account of ``f`` is zero, the FLR
       completes and the function goes to its next tenant while the rest of
       the old tenant's frame still goes out to it.
     - Critical
     - Shown at the top level: FLRs started 4 and 2 cycles before and 0 and 2
       cycles after a replicated HEADROOM copy was pushed into its read context
       all completed, and nothing reached the function afterwards.
     - Top-level ``flr_copy_in_flight``, besides the unit tests
       ``test_inflight_gate``, ``test_copy_dequeue_window`` and
       ``inflight_headroom_copy``.
   * - 61
     - The first form of the row 51 fix moved the headroom return of a
       replicated frame on every stopped link that was reading a copy of it.
       A lossless broadcast with started copies on two stopped hosts returned
       its one charge twice, the pair's replicated count wrapped, and XOFF of
       the pair then stayed up.
     - Critical
     - A replicated charge is returned early by one stopped link only. A link
       does not move a replicated frame while another link holds a moved,
       owed or unsent return of the same head cell, and the lower link wins in
       one cycle. The frame's one own return is dropped later, after which
       the frame is back in its pair's count and may be moved again.
     - Watchdog unit tests ``test_wdog_shared_replicated`` (two returns for
       one frame in the first form of the fix, none before this one),
       ``test_wdog_replicated_last_copy`` (a co-tenant queue of the pair
       drains while a stopped link reads the last copy: XON must follow drop
       mode within the PFC latency and the co-tenant never enters drop mode)
       and ``test_wdog_stopped_output``. Before this fix XOFF of the pair
       stayed up for the whole stall in the second test.
   * - 62
     - A host that takes one beat per tick is never judged by the first link
       rule, so headroom frames in its output hold XOFF of their pair for
       hundreds of ticks.
     - Critical
     - A link tick is also stalled when one headroom frame was read through
       all of it.
     - Watchdog unit test ``test_wdog_trickling_output`` (never entered drop
       mode before the fix; now 847 cycles, XON 4 cycles later).
   * - 63
     - A discard releases its accounts as it leaves the release unit's event
       stage, while its chain waits in the 8-entry chain queue and then in the
       walker, so the accounts run up to 936 cells ahead of the free cells.
       With the pools at the register rule, lossy tenants of host 1 keep
       SHARED full and a watchdog flush returns 40 jumbo frames of another
       queue. Lossy copies pass step 3 and take each cell the walker frees,
       and the partner's frames for pair (0, 3), at XOFF with an empty
       headroom, find no physical cell within the 1.5 us response.
     - Critical
     - Admission's SHARED test adds ``reclaim`` to ``shared_total``. It counts
       the cells of chains in the release unit, of replicated discards waiting
       for their copy count, of the dropped frame at the ingress output and of
       the walker's backlog. It rises before the accounts fall and falls one
       cycle after each cell is freed. MIN and HEADROOM are handled in row 83.
     - ``test_reclaim_counts_as_shared`` in the admission unit testbench
       (40 cells in reclaim refuse lossy copies, a lossless copy still takes
       headroom, and SHARED takes exactly the cells freed).
   * - 64
     - A stopped link's frame whose headroom charge went back early keeps up
       to 72 cells outside every pool, four links up to 288, while the
       partner refills the pair's headroom. With the pools at the register
       rule only the physical-cell check of step 1 stops an overrun, and it
       counts a lossless drop.
     - Critical
     - The watchdog counts the cells of frames whose headroom it returned
       early in ``hr_early_cells``, from the cycle the charge leaves the pool
       until each cell is back in the free count (a replicated frame until its
       own return), and admission's SHARED test adds it like ``reclaim``.
     - Watchdog unit test ``test_wdog_early_cells`` checks in every cycle that
       no cell is in a pool and in the count at once and that none is out of
       both before it is free, for a unicast frame read cell by cell and a
       replicated last copy. With the count held at zero, as before the fix,
       it fails in the first cycle after the unicast return leaves its pool
       (0 counted, 50 cells of the frame in no pool and not free).
   * - 65
     - The flush assertion restarts its count whenever the offered queue
       changes, which is every cycle while the watchdog and an FLR both ask,
       so the bound is not checked where the offers alternate. A new grant of
       the first queue can enter the ring in the cycles the other is offered.
     - Minor
     - An RX flush offer stays on the port for ``hosts + 2`` cycles or until it
       is taken, then the turn passes. Each requester is taken within ``2 *
       (hosts + 2) - 1`` free cycles and one flush of the other, counted from
       its first offer (``a_wd_flush_bound``, ``a_pass_flush_bound``).
     - FLR unit test ``test_flush_windows`` (worst wait 7 free cycles and one
       FLR flush). With the old alternation the watchdog flush was never taken
       and the test fails at cycle 9.
   * - 66
     - Frames discarded by a host link's drop mode, of tenants not in FLR,
       are counted by no statistics event, and no register shows the link's
       drop mode.
     - Minor
     - The watchdog brings out ``link_drop`` per host, and the read engine
       reports each such discard with its queue and length
       (``link_discard``), for the statistics to count as a watchdog drop and
       for ``WDOG_STATUS`` to show.
     - Read engine unit test ``link_drop_discards`` (every discard of a
       stopped link in drop mode reported once, on its host, with its queue
       and length, against the model; none before the fix).
   * - 67
     - A watchdog flush waits for the FLR flush in progress, which reads at
       the walker's pace through the chain slots. An FLR flush of 40 jumbo
       frames holds the port for at least 2,880 cycles, and another tenant's
       queue in drop mode keeps XOFF of its pair for that long.
     - Minor
     - An FLR flush yields to a waiting watchdog flush after its next PD and
       its queue is offered again after the watchdog's take. The watchdog's
       wait is stated in cycles and asserted in ``a_wd_flush_bound``.
     - ``test_watchdog_behind_jumbo_flush`` (FLR unit, 2,383 cycles before,
       3 after) and ``test_flush_yield`` (queue manager unit).
   * - 68
     - The three fixes of rows 51, 54 and 57 each rewrote the Known issues
       and the FLR duration text of the others.
     - Minor
     - The texts were rewritten once after the three were merged.
     - None (text).
   * - 69
     - Found while fixing row 54 by reading the TX port scheduler: a grant
       of ``f`` can wait in the port scheduler's grant FIFO while every grant
       slot of the queue manager is full. If the FLR completes first, the
       grant could be taken for the next tenant of ``f`` on the old tenant's
       decision.
     - Major
     - Each TX port scheduler reports the functions with a decision the queue
       manager has not taken (``unsent``), and the FLR completion check needs
       it low. Asserted in ``a_flr_grant_before_done``, with the cover
       ``c_flr_grant_waiting``.
     - Top-level ``txflr_grant_fifo``: the grant waited 4,000 cycles in the
       FIFO behind full grant slots and was taken 36 cycles before the FLR
       completed. FLR unit ``test_unsent_grant_gate`` (fails without the gate)
       and TX port scheduler unit ``flr_grant_wait``.
   * - 70
     - Found while fixing row 51: a frame discarded by a host link's drop
       mode keeps the RX descriptor its grant took, so the function's
       descriptor count stays one low per such frame until its next FLR.
     - Major
     - The ``link_discard`` event of a function not in FLR returns one
       descriptor to that function's count in its host scheduler
       (``desc_refund``), like a return pulse of one.
     - Read engine unit test ``link_drop_discards`` (one event per discard,
       which carries the refund). At the top, ``stall_link_descriptors``
       passes: drop mode discards six frames of F granted behind a stopped
       frame, and afterwards exactly 10 of 12 frames of F are sent on its 10
       descriptors. It was not run on the design before the fix.
   * - 71
     - A function joining at the decision virtual time withdraws nothing,
       because that time is the start tag of the latest turn decided ahead.
       Weights 1 and 8: turn k of i in service, turn k+1 decided, j joins and i
       sends 13,311 bytes first against a bound of 12,672.
     - Critical
     - The host keeps a service virtual time, the start tag of the oldest
       unfinished turn. A joiner starts at the larger of its tag and that time,
       and the idle sweep raises idle tags to it. After refunds the decision
       virtual time goes back to the largest start tag kept.
     - Host scheduler unit test ``join_behind_granted_turns`` (worst pair 0.889
       of the bound). Top-level ``fairness_join_at_vtime``: passes, 2,048 bytes
       of i before j. The case where the turn in service has already finished
       is row 80.
   * - 72
     - A search already running escapes the withdraw. Decisions at 100, 109 and
       118, the search for 118 issued at 112, j joins at 115 and withdraws i's
       turn of 109, and the decision at 118, which never saw j, gives i another
       turn above j.
     - Major
     - The joiner's start tag is held for the search latency plus the decision
       pipeline, and a decision of that window whose start tag is above it is
       dropped before its grants are issued and searched again.
     - Host scheduler unit test ``join_every_cycle_of_decision`` (a join in
       each of the 37 cycles of a 36-cycle interval, at most 9,216 bytes of i
       before j). Top-level ``fairness_join_sweep``: passes, worst pair 0.727
       of the bound.
   * - 73
     - TX per-queue accounts are updated by the fetch, the read side and TX
       ingress, and doorbell state by push and pop. In one 1R1W RAM each,
       64-byte line rate needs 1.65 reads and 1.65 writes per cycle on one
       port, which caps TX near 0.5 frames per cycle.
     - Major
     - Proposed with the move of these tables into RAM: one writer per RAM
       (reserved and released counts with a read copy for the cap test,
       doorbell tail and head tables). The tables are still in flops, so the
       fault cannot occur yet.
     - None yet. ``tx_throughput_64`` must pass after the move.
   * - 74
     - Two bank copies of a configuration table. Commit 1 changes the weight of
       function 5 from 1 to 4 into bank B and flips. Commit 2 changes only
       function 9, and bank A gets weight 4 for function 5 with the charge of
       weight 1, so function 5 gets a fifth of the service instead of half
       against a weight-4 peer. Both banks also start as RAM contents at
       random.
     - Major
     - Proposed with the move of the configuration tables into RAM: every
       commit recomputes every charge into the inactive bank and flips only
       when the copy and the divider are done, and the initialization sweep
       writes defaults and their charges into both banks and the shadow. The
       tables are still in flops.
     - None yet. Two commits in a row, the second not touching the first's
       function, then fairness against the model.
   * - 75
     - The replication limit is set by cell reads, not admission slots. Both
       ports at 129-byte line rate with 10% of frames copied to one function on
       each of 4 hosts need 0.605 admission slots but 1.21 cell reads per
       cycle, so the buffer fills in about 0.43 ms and every tenant is hit.
     - Major
     - A read allowance gains one cell per cycle and loses the unicast cells
       admitted, one cell per flushed PD and the cells of each copy issued. A
       copy issues only while it holds at least 72 cells, so overload stays in
       the replication queue. The limit is stated in cells per cycle.
     - Admission unit tests ``test_rep_read_limit_overload`` (5,000 cells
       admitted in 3,256 cycles before, 3,580 in 3,514 after, every unicast
       frame admitted) and ``test_rep_read_limit_below``. Top-level
       ``rep_limit_under`` and ``rep_limit_lossless`` pass. ``rep_limit_over``
       fails as a listed known issue: no replicated frame is dropped whole
       within its run, which is not yet diagnosed.
   * - 76
     - A pause-time read that adds the running difference counts it twice.
       Queue non-empty at pair count 1,000, read at 11,000, empty at 21,000:
       30,000 against 20,000.
     - Minor
     - A read of a non-empty queue's counter returns the counter plus the
       running difference and writes nothing.
     - Statistics unit tests ``test_pause_backlog`` (the case above gives
       20,000), ``test_pause_read_edges`` and ``test_pause_random``. Top-level
       ``stats_pause_time``: passes.
   * - 77
     - Found by ``req_isolation_lossless_mixed``: host 0 stalls with XOFF of
       (0, 3) held, and the held-XOFF rule of the watchdog also puts the co-
       tenant queue (17, 3) on host 1, backlogged within its MIN pool and
       served, into drop mode for 255 ticks. The weight-3 victim received 72%
       of its weighted share.
     - Critical
     - The held-XOFF rule judges a served queue only while it holds a charged
       frame (a frame not in MIN, or holding a headroom charge), counted by the
       watchdog from the enqueue port with a saturating count per queue.
     - Watchdog unit test ``test_wdog_cotenant_min`` (two co-tenant queues
       entered drop mode before the fix and never after, and a slowly served
       queue behind a replicated charge still fires within one tick of the
       limit).
   * - 78
     - The no-dequeue rule of the watchdog catches a co-tenant served less
       often than once a tick. At 20% tready and a tick of 256 cycles a
       weight-3 victim was served about every 240 cycles and was caught.
     - Major
     - The settings for isolation state that the tick must be longer than the
       longest interval between dequeues of a backlogged co-tenant queue, and
       the small-build example uses a tick of 1,024.
     - ``req_isolation_lossless_mixed`` at a tick of 1,024: every host-1
       function receives its 98% (98.4% for the weight-3 victim in the
       designer's run).
   * - 79
     - The episode bound ``D = (L + 2) T + F`` of the settings for isolation is
       too low. A queue starts to stall only once its link is in drop mode and
       takes no more frames, so XOFF can last about ``(2L + 3) T + F``: 4,834
       cycles against 4,334 at a tick of 1,024. With ``WDOG_RECOVERY`` at most
       255, a limit of 2 cannot then meet ``D <= 0.02 P``.
     - Critical
     - Fixed. While a host link is in drop mode, admission refuses every copy
       for a function of that host as a watchdog drop and none of its queues is
       judged on its own, and the episode bound is restated as D = (L + 2) T +
       F with each build's figures.
     - ``req_isolation_lossless_mixed`` passes: XOFF high 2,343 cycles against
       4,334, shares 99.5% to 100.4%.
   * - 80
     - A turn is finished for the scheduler once its last done returns, while
       its frame still waits in the host output. Weights 1 and 8: A finished, B
       granted and waiting for PCIe credit, then j joins. B ties with j at the
       service virtual time and is withdrawn, but after its refund it is
       decided again right after j's first turn, and in the host's receive
       order A still counts: a spread of 13,055 bytes against 12,672.
     - Major
     - Selection on finish tags is built, and the service virtual time is the
       finish tag of the turn in service (row 109). Not fixed: when that turn
       has been granted but has sent nothing, the joiner names it, it is
       refunded, and it is decided again ahead of the joiner, so i sends 13,311
       bytes before j. Starting the joiner at the turn's start tag instead
       breaks the bound between weights 255 and 243 (359 against 90.5).
       Proposed: take the service virtual time over turns that have sent a
       frame, which needs the queue manager to report each turn's first
       dequeue.
     - Top-level ``fairness_turn_ahead`` and host scheduler unit tests
       ``turn_ahead_granted_join`` and ``withdraw_at_first_dequeue`` (one cycle
       after): fail as listed known issues.
   * - 81
     - One output with eight classes, turns of eight class grants and queues of
       0 to 3 frames (``test_turn_rate``): 0.7056 frames per cycle against
       0.8267. Of 20,000 cycles, 5,702 are lost to grant start and 185 to no
       grant held, with 0.846 frames per grant, and in 3,318 cycles all eight
       slots are held and the offered grant is refused. A change that let a
       grant read its first frame one cycle after it is taken raised the case
       to 0.7269 (then every refused grant met eight held grants not yet ended,
       the oldest sending), but it reordered a queue in the top-level
       ``reset_both_directions`` and was taken out.
     - Major
     - A grant's slot is now freed when the grant ends and results wait in a
       done FIFO. The figure does not move, because in every cycle in which a
       grant is refused all eight slots hold grants that have not ended (3,318
       cycles). With 16 slots the case reached 0.7931, and the one done per
       cycle then limits it. Not fixed.
     - Queue manager unit test ``rx_large_turn``: 0.7056 frames per cycle, a
       listed known issue. ``test_one_frame_grants``: no dequeue cycle lost
       (3,998 frames in 4,000 cycles).
   * - 82
     - One host at line rate with half of 20,000 64-byte frames to one function
       and light functions joining: 0.587 frames per cycle, with the held
       copies growing from 3,637 to 5,080.
     - Major
     - Measured at host 0's grant engine over 31,425 cycles: 20,000 with a
       frame, 4,936 with no grant held and none offered, 657 with none held and
       one offered, 4,316 with one grant waiting on its head read. The
       scheduler does not start a function's next turn while its previous turn
       has grants in flight, so the queue manager is starved. Not fixed.
     - Top-level ``line_rate_heavy_joins``: 0.61884 frames per cycle, a listed
       known issue.
   * - 83
     - The first fix of the MIN hole counted the cells beyond SHARED's room
       against every function's MIN test and REP_CELLS. A flush of a stalled
       host's 3,120 MIN cells then closed MIN to every co-tenant for about
       3,000 cycles, and a lossless replicated frame could fail REP_CELLS below
       the queue's XOFF level and be dropped.
     - Critical
     - Discards from MIN and HEADROOM keep their account and headroom charges
       until the walker reports their chain freed, those chains leave the
       reclaim count, and the excess term is gone from the MIN and REP_CELLS
       tests. A replicated copy discarded from MIN still releases at once (row
       103).
     - Admission unit test ``test_returning_cells_spare_min`` (the co-tenant's
       frame within its MIN refused before, admitted after) and read engine
       unit test ``held_discards_wait_for_walker`` (MIN and HEADROOM releases
       before any cell was freed before the fix, after the walker's reports
       with it).
   * - 84
     - A stalled host with several queues on one pair. Queue a of host 0 fills,
       enters drop mode and XOFF ends. Queue b of the same host then gets its
       first frame on the pair, was never judged, and holds XOFF for about
       another 4 ticks, so the window P holds about 8T of XOFF (524,000 cycles
       against 0.02 P = 338,166 at the recommended values). A queue that stalls
       again after recovery does the same.
     - Critical
     - Fixed as proposed. The watchdog also skips every queue of a host whose
       link is in drop mode and flushes them with the link.
     - Top-level ``stall_host_one_episode`` (two stops),
       ``closure_stall_episodes``, pfc_wdog ``test_wdog_host_judged_as_one``,
       admission ``test_link_drop_events``.
   * - 85
     - The early headroom return reopens a pair's headroom with no cells behind
       it. With every pool full, a stopped link's 72-cell frame of (0, 3) has
       64 cells unread, its charge goes back, XOFF falls, and the partner
       refills 416 headroom cells of which only 352 are free. A HEADROOM flush
       did the same while the walker lagged.
     - Critical
     - The register rule sets aside hosts x 72 cells, and the cells of a frame
       whose headroom a stopped link returned early are held in that stall
       reserve instead of SHARED. The early return itself is kept.
     - Admission ``test_early_headroom_in_stall_reserve``, top-level
       ``stall_reserve_refill`` (52 of 52 frames admitted, no lossless drop).
   * - 86
     - A stopped link holds XOFF through ``lossless_used``. With an XOFF
       threshold of 64 cells and XON of 32, a host that stops while reading a
       72-cell SHARED frame of (0, 3) keeps that frame and its egress FIFO
       frames charged, XOFF cannot fall, and co-tenants of the pair get
       nothing.
     - Critical
     - Fixed. In link drop mode every MIN or SHARED frame the link holds
       leaves ``lossless_used`` of its pair once, oldest first (a stall port
       of the accounts), and its release does not take it out again. This
       covers the frame being read and every fully read frame whose beats
       wait in the 8-beat egress FIFO. The frames waiting behind it are
       discarded.
     - Top-level ``stall_link_shared_frame`` (XON 2,964 cycles after the stop
       against 4,172) and ``stall_shared_stopped_host``, both failing before;
       ``stall_last_beats_1`` to ``_3``, ``_short``, ``_min``,
       ``_replicated`` and ``_resume``, which failed with only the frame being
       read taken out; pfc_wdog ``test_stall_occupancy``; read engine unit
       cases of a host stopped in the last beats.
   * - 87
     - A commit lowers a function's MIN below its use and raises SHARED_SIZE by
       the same amount. The rule holds for the new values, SHARED fills, and
       the function's old MIN cells belong to no pool, so a lossless copy that
       fits another function's MIN fails the physical check.
     - Major
     - Fixed. The excess over a lowered MIN counts against SHARED, and a MIN or
       SHARED copy is admitted only while the free cells stay above the unused
       headroom plus the unused stall reserve.
     - Admission ``test_min_lowered_below_use``, top-level
       ``closure_min_commit``.
   * - 88
     - A TX grant of a function in FLR waits in the port scheduler while the
       MAC holds that port mid-frame and the grant slots are full, so the FLR
       holds open for as long as the port is stalled, against the FLR duration
       rule for a link stalled inside another function's frame.
     - Major
     - Fixed. A function's grants and decisions still in the port scheduler end
       with no frame when its FLR starts.
     - TX port scheduler ``flr_grant_end``, top-level ``txflr_grant_stall``
       (FLR done in 532 cycles against 1,933).
   * - 89
     - The flush port's wait bound is not a bound. FLR flush F1 runs when the
       watchdog first offers, the watchdog's window is refused, the FLR offers
       F2 and F2 is taken once F1 ends, so the watchdog waits for F1 and F2,
       and the same can repeat.
     - Major
     - Fixed. With both waiting, the requester that did not own the last flush
       is taken, an offer is held until taken, and the wait bound counts a
       flush of the other requester already running.
     - FLR unit ``test_flush_turns``, top-level ``flr_flush_yields`` and
       ``closure_flush_turns``.
   * - 90
     - The early-headroom count is specified two ways: admission says it counts
       unicast frames and never a cell in both counts, the watchdog that it
       also counts replicated frames and counts them twice for a few cycles.
       Whether a frame enters with all its cells or only the unread ones is not
       stated.
     - Major
     - Text fixed: one rule, unicast and replicated frames both enter
       ``hr_early``, and the overlap is stated.
     - None (text).
   * - 91
     - A frame of a function in FLR discarded by link drop mode is counted in
       ``STAT[4]`` by the register description and not reported by the watchdog
       section.
     - Major
     - Text fixed: a link-drop discard of a function in FLR is not counted in
       ``STAT[4]``. The statistics RTL was not read against it.
     - None (text).
   * - 92
     - The 62,043-cycle bound on early returns leaves out the replication
       queue's frames and the skid FIFO, which add charges during a run of
       returns (68,078 cycles, more than a tick), and the small-build example
       uses the rate of both ports.
     - Major
     - Text fixed: the early-return bound per build (68,079 cycles large, 4,620
       small), and max(0, E - T) added to F.
     - None (text).
   * - 93
     - Minor points of the same review: whether a later copy of a frame whose
       replicated charge went back early makes a new charge, whether an early
       return still owed when its frame ends is cancelled, 19 queues where 20
       fit the stated figure, and an 8-cycle answer for STAT[9] and STAT[10]
       that the initialization sweep contradicts.
     - Minor
     - Text fixed: later copies ride on the charge, an owed early return is
       still sent, the queue count is gone and STAT[9] and STAT[10] are
       qualified by the initialization sweep.
     - None (text).
   * - 94
     - A refund that lands after an FLR has completed puts the old tenant's tag
       back. A named turn of f waits withdrawn behind another function's grant
       stalled for PCIe credit, the FLR of f completes and sets its tags to V,
       and the withdrawn done then restores the turn's start tag, so the next
       tenant of f starts far above V (about 456,960 bytes of a weight-255 peer
       first).
     - Critical
     - Fixed. An FLR marks every turn record of its function, and a marked
       turn's refund gives back nothing.
     - Host scheduler ``refund_after_flr`` (fails before: the tag fell from
       32,896 to 32,768 at the refund), top-level ``closure_flr_refund``.
   * - 95
     - A kept named turn's positive byte credit is cleared. A weight-1
       function's class 0 sends one 64-byte frame and its continuing grant is
       withdrawn while waiting for PCIe credit, the turn is charged 2,048 bytes
       in full and the 1,984 bytes left are cleared. A weight-255 function that
       joins at will repeats this, and the drift exceeds the bound after 12
       joins.
     - Critical
     - Fixed. A named turn issues no further grant until its dones decide it, a
       kept turn goes on charged and credited as never named, and no credit is
       cleared. Every decision granting at most 2,048 bytes is asserted.
     - Host scheduler ``kept_turns_beside_joins`` (0.216 of the bound, 24
       joins), which also passes on the old design, so it does not separate the
       two. Top-level ``closure_heavy_joins``, queue manager ``test_withdraw``.
   * - 96
     - The spread of row 80 grows with the frames waiting in the host output:
       with E of a weight-1 function's jumbo frames waiting, a joiner of weight
       8 can see (E + 1) x 9,216 - 1,152 bytes, 17,280 with one frame waiting,
       against 12,672.
     - Critical
     - As row 80.
     - As row 80.
   * - 97
     - After a refund the round-robin pointer need not favour the joiner. Two
       turns decided at s and s' move the pointer past the joiner, both are
       refunded, and the weight-1 function wins the tie at key 0 and sends
       2,047 + 9,216 bytes first.
     - Major
     - The round-robin pointer moves to the joiner at a name, and ties at key 0
       no longer occur with finish keys.
     - None of its own.
   * - 98
     - The interface ended every named grant that had dequeued no frame before
       the withdraw cycle, while the contract keeps a grant whose first frame
       commits in that cycle. Followed literally, the frame is sent with a done
       of 0 bytes and its turn refunded.
     - Major
     - Text fixed: whole turns only, and a dequeue in the withdraw cycle keeps
       the turn.
     - None (text).
   * - 99
     - No withdraw happens when the service virtual time equals the decision
       virtual time: a weight-1 function's only unfinished turn is granted and
       waiting, a weight-8 function returns at that time, is not a joiner, and
       is decided behind it (13,311 bytes first).
     - Major
     - The detect no longer needs the decision virtual time above the service
       virtual time. The case still gives 11,263 bytes of i before j's first
       byte, for the cause of row 80.
     - Host scheduler ``join_at_equal_virtual_times``: a listed known issue (it
       also passes on the old design).
   * - 100
     - The number of grants the scheduler keeps outstanding is stated as four,
       as nine row entries and as eight slots in three places.
     - Major
     - Text fixed: eight grant slots, nine row entries and four turn-queue
       records.
     - None (text).
   * - 101
     - Whether a named grant that already ended with no frame, its done still
       waiting, is reported withdrawn, and two outcomes of a withdrawn grant's
       done (the class quantum given at pick, a refund in the cycle of a
       commit), are not stated.
     - Minor
     - Text fixed: a grant that ended before the withdraw counts as kept, a
       withdrawn done gives back the class quantum its pick added, and a refund
       in a commit cycle is stated.
     - None (text).
   * - 102
     - Tag wrap in the withdraw comparisons, when a withdraw is done for the
       joiners found after it, whether a function with a pending named entry
       can be detected on its old tag, and whether a dropped search's pointer
       move is undone, are too vague to verify from.
     - Minor
     - Text fixed: the modulo 2^20 sign compare, no pointer move for a dropped
       decision, and a function waiting on a named turn is not a joiner.
     - None (text).

   * - 103
     - A replicated copy discarded from MIN releases its account at once,
       even when it is the frame's last copy, so that MIN room reopens
       before the walker frees its cells.
     - Major
     - Fixed. A replicated discard whose end leaves other copies holding the
       frame releases at once, and only the discard that drops the last hold
       waits for the walker.
     - Read engine ``replicated_last_discard_waits_for_walker`` (fails before:
       two MIN releases with the last chain at the walker), cell buffer
       ``held_last_chains``.
   * - 104
     - A grant started ahead reads a stale head. Turn n's grant of one deep
       queue is at its sixth frame when turn n+1's start reads head h6 of the
       same queue, so both send from h6, cells are freed twice and FIFO order
       breaks. A grant waiting for PCIe credit also keeps a first PD that a
       flush then releases.
     - Critical
     - A later grant of a queue its output already holds follows the earlier
       one and takes its PD pointer, tail and empty flag when it ends. A flush
       ends the holder and every follower. The follower reads one cycle after
       the grant ahead ends, because a hand-over in the same cycle missed 2,777
       ps.
     - Queue manager ``test_deep_queue_turns`` (0.9237 frames per cycle, order
       and PD conservation), ``test_flush_waiting_grant``, and the queue
       manager proof with grants of held queues.
   * - 105
     - The search-window drop compares start tags while naming compares finish
       tags. Weights 1 and 8, i's turn [0, 2,048] in service, j idle at 2,148,
       the search for i's turn [2,048, 4,096] running when j joins at [2,148,
       2,404]: the turn is kept and i sends at least 12,971 bytes before j,
       against 12,672.
     - Major
     - Fixed. A decision made in the window is dropped when its key is above
       the joiner's, the same test as naming.
     - Host scheduler ``join_inside_a_search`` (fails before), top-level
       ``closure_search_window``.
   * - 106
     - A withdraw meets a turn's first dequeue in the same cycle. The started
       bit set by that dequeue is still clear when the withdraw reads it, so
       the turn ends withdrawn with a frame sent and is refunded.
     - Major
     - Fixed. The queue manager decides a withdraw one cycle later, so a
       dequeue chosen in the withdraw cycle keeps its turn, and the order is
       stated.
     - Queue manager ``test_withdraw_whole_turn`` (withdraws from 3 cycles
       before to 3 after the first dequeue, against the model), host scheduler
       ``withdraw_at_first_dequeue``.
   * - 107
     - Replicated MIN discards hold an FLR open behind another host's stall,
       once row 103's fix holds every last discard. A 72-cell frame copied to f
       (host 0, MIN) and g (host 1); host 1 stops while reading g's copy and f
       is reset, and f's discard waits for the walker, which waits for host 1.
     - Major
     - Fixed with row 103: a discard that leaves another copy holding the frame
       releases at once.
     - Top-level ``flr_replicated_min_stalled`` and
       ``closure_replicated_min_flr`` (FLR done 540 cycles after its start with
       host 1 stopped), read engine ``replicated_discard_behind_stalled_copy``.
   * - 108
     - MIN excess counted in SHARED still overcommits when SHARED is full.
       Every MIN full, f holds 200 in MIN, a commit moves 160 cells of
       guarantee from f to g, and g's 160 cells come out of the headroom and
       stall reserves.
     - Major
     - Fixed with row 87: the cell reserve test.
     - Admission ``test_min_lowered_below_use``, top-level
       ``closure_min_commit``.
   * - 109
     - A service virtual time taken as the start tag of the oldest unfinished
       turn breaks the bound once selection uses finish tags. A weight-1 turn
       [0, 2,048] in service, a weight-255 function backlogged with finish tags
       near 2,048, and a weight-8 function joining from idle at 0 gets 14,336
       bytes before the weight-255 function's next frame, a spread of 1,792
       against 1,452.
     - Major
     - Fixed. The service virtual time is the finish tag of the turn in
       service, as in self-clocked fair queuing. This leaves row 80.
     - Model ``test_service_start_tag_breaks_bound``, host scheduler
       ``join_leave_random`` (0.946 of the bound).
   * - 110
     - A turn that ends with no frame keeps its charge. Weights 255 and 144
       with three turns decided ahead and random joins: a function that runs
       empty with turns decided ahead rejoins above the service virtual time by
       their charges, 1.10 of the bound in the model.
     - Major
     - Not changed in the design. Proposed: refund turns that end empty because
       the function's queues ran out. With that and row 109 the model stays
       within 0.99 of the bound at one to six turns ahead.
     - Model ``test_turns_ahead_rules_as_specified_break_bound`` and
       ``test_turns_ahead_bound_with_joins``. No RTL test yet.
   * - 111
     - A named turn whose earlier grant already ended with no frame (an empty
       done) is kept under the all-withdrawn rule although it sent nothing, so
       its charge stands.
     - Minor
     - Not changed.
     - None.
   * - 112
     - The class level of the TX port scheduler with finish keys: one 8-cycle
       selector search per class pick would cap class picks near one per ten
       cycles, and a class that wins while its previous pick is unwritten gave
       1.031 of the bound between weights 3 and 7.
     - Major
     - The class keys (at most 8) are compared pairwise in one cycle instead of
       the selector, and a class that wins while its previous pick is unwritten
       is held until it is written. This departs from the plan's selector for
       the ETS classes.
     - TX port scheduler ``ets_classes`` (0.978 of the bound small, 0.925
       large).
   * - 113
     - The TX fairness bound fails when a queue joins, at both WFQ levels,
       because V took the winner's start tag under finish-tag selection.
       Weights 8 and 1 in one weighted class, the weight-1 function's credit at
       -2,047 when it sends a 9,216-byte frame, PFC pausing the class while the
       other fills: 47 grants of the weight-8 function go before the weight-1
       function's next, a spread of 13,183.9 against 12,672.
     - Major
     - Not fixed. A fix was built (V takes the winner's finish tag when it is
       ahead, at both levels) and made the case pass (11,135.9), but it broke
       the class bound of the large top-level ``tx_pfc`` (classes 0 and 1 at
       22,767 against 22,528) and left the port idle 27 cycles with frames
       queued in the large unit case ``decision_rate`` (row 125), so it was
       taken back.
     - TX port scheduler ``join_with_debt_functions``: a listed known issue
       (13,183.9 against 12,672).
   * - 114
     - A replicated HEADROOM discard that ends its frame was held out of
       ``reclaim`` while its headroom charge went back at the count, so its 72
       cells were in no pool until the walker freed them, and a lossless frame
       of another pair could fail the physical check with the rule met.
     - Major
     - Fixed. Only a MIN discard that ends its frame waits for the walker. A
       HEADROOM last discard is counted in ``reclaim`` from the count, as the
       last read of such a frame is.
     - Read engine ``replicated_headroom_last_discard`` (fails before: a
       headroom return while the frame was held out of reclaim), and a check of
       the same in every read engine test.
   * - 115
     - The specification's text on replicated discards no longer matched the
       design: the register rule's exceptions, when the replicated headroom
       charge is returned, and which discards release at once.
     - Minor
     - Text fixed.
     - None (text).
   * - 116
     - A TX class that wins while its previous pick is unwritten holds the
       other weighted classes, which the eligibility text said go on.
     - Minor
     - Text fixed. The hold is stated, and strict classes and decisions already
       picked go on.
     - None (text). A unit measurement with weights 255 and 1 found no idle
       cycle with frames queued over 6,000 cycles, but it was taken back with
       row 113's fix.
   * - 117
     - The live ``pause_rx`` input fed the TX class compare at its front, about
       1,965 ps from the port before any input delay.
     - Minor
     - A fix (the compare on the registered eligibility, the live pause on the
       result) was taken back with row 113's. Not changed.
     - None.
   * - 118
     - The specification defines the turn in service as the oldest unfinished
       turn not waiting as a named turn, while the turn engine looks only at
       the first pending entry and then the current turn. After a second
       withdraw a kept named turn A waits in the first entry, a one-class turn
       B closes behind it and the joiner's turn C becomes current: the service
       virtual time is taken from C (36,864 in 1/16 bytes) instead of B
       (34,816), and a later joiner starts one charge high.
     - Minor
     - Not changed. Proposed: take the service times from the first pending
       entry that is not waiting.
     - None yet.
   * - 119
     - The specification said that V takes the joiner's finish e, which no kept
       turn exceeds. A turn is named only when its finish is above e, so every
       kept named turn exceeds it.
     - Minor
     - Text fixed.
     - None (text).
   * - 120
     - A flush started by a host link's drop mode outlived the drop mode: the
       link left drop mode at the end of the first tick that was not stalled
       while a flush it caused was still offered or running, admission stopped
       refusing the host's copies, and a lossless frame admitted after recovery
       was enqueued behind the flushed PDs and discarded (small build, tick
       1,024, limit 2: flush running to about cycle 4,700, link out of drop
       mode at 4,096, frame at 4,110).
     - Critical
     - Fixed. A link stays in drop mode while a flush its drop mode caused is
       offered or running and until the scan has passed once with no hit, and
       an offer goes out only while its queue or its link is in drop mode
       (asserted).
     - pfc_wdog ``test_wdog_link_flush_ends_first`` (fails before: a frame
       enqueued after the leave was flushed).
   * - 121
     - A frame dropped at the end of its arrival returns its headroom charge at
       once while its cells wait in ``reclaim``, counted against SHARED. With
       SHARED full the register rule is broken until the walker frees the
       chain, and a later headroom copy can fail the physical check.
     - Major
     - Not changed. Proposed: hold the charge until the walker has freed the
       chain, which needs a held flag and a done on the walker's ingress input.
       Listed as a known issue in the specification.
     - None yet.
   * - 122
     - The stall reserve could be exceeded if a link stopped, recovered and
       stopped again while an earlier replicated frame whose charge it returned
       early was still held by a copy on another host.
     - Major
     - Fixed by row 150's table. Every frame whose charge went back early holds
       one of ``hosts`` slots until its own return is dropped, and a link that
       finds no free slot keeps its frame's charge until one frees, so the
       early cells never pass ``hosts`` maximum frames.
     - pfc_wdog ``test_wdog_early_bound_restop`` (three stops inside replicated
       frames, early cells peak at 144 against 144), assertions
       ``a_early_bound`` and ``a_slots_bound``.
   * - 123
     - The cell reserve test errs towards admitting in normal operation: the
       cells of a headroom frame being read are freed before its charge
       returns, so up to n - 1 of them count as free while the unused headroom
       still leaves them out (a 64-cell MIN copy admitted with the pools 4
       cells over, 68 over once the charge returns).
     - Major
     - Not changed. Proposed: count the cells freed from chains whose headroom
       charge is still held and add them to the reserve side. Listed as a known
       issue in the specification.
     - None yet.
   * - 124
     - The sentence on what the physical check does when the register rule is
       broken was cut off.
     - Minor
     - Text fixed: a copy refused there for lack of cells is a lossless drop if
       its class is lossless on its port.
     - None (text).
   * - 125
     - After V took the winner's finish tag in the TX port scheduler (row 113),
       the large unit case ``decision_rate`` (64-byte frames over every TX
       queue at line rate) leaves the port idle for 27 cycles with frames
       queued over 160,000 cycles, with 1.02 frames per decision (0.405
       decisions per cycle).
     - Major
     - The change of row 113 was taken back, and the case passes as before.
     - TX port scheduler ``rate`` group, large build.
   * - 126
     - An RX descriptor return naming a function at or above ``functions``
       (472 in the large build, 93 in the small one) was credited to a
       function of the last host, because the host decode gave the last host
       every number from its first function up and kept only the low bits as
       the local index. A tenant then received frames for descriptors it never
       posted.
     - Major
     - Fixed. The host scheduler compares the return with ``functions`` and
       the host's range, registers the decoded return and adds it one cycle
       later. The other ports that carry a function or queue number were
       checked and already range-checked.
     - host_sched ``desc_beyond_functions`` (both builds) and top-level
       ``credit_return_range`` (both builds), each failing before.
   * - 127
     - A host taking one beat in 200 cycles reads a lossy 9,216-byte frame
       with four headroom frames of a lossless pair behind it in its link.
       XOFF stayed high 13,736 to 16,690 cycles against an episode bound near
       3,900 (small build), because the second link rule judged only the frame
       being read.
     - Critical
     - Fixed. A tick is stalled when a frame admitted with a headroom charge
       stays in the link through the whole tick, being read or waiting. Each
       read context keeps one flop per entry of its frame queue
       (``hr_entries``).
     - pfc_wdog ``test_wdog_slow_link_behind_lossy`` and top-level
       ``stall_slow_host_lossy_ahead_1`` to ``_4``, each failing before.
   * - 128
     - The episode bound's ``F`` counted one cell per cycle for the frames a
       link in drop mode discards, but a discard can miss the entry right
       after it and need another scan pass, so small frames waiting in a link
       are discarded more slowly than the walker frees cells.
     - Major
     - Text fixed. ``F`` adds ``egress_frames + hosts + 4`` cycles per waiting
       frame, and the early-return term applies only when the frame being read
       was admitted with a headroom charge. The figures for the recommended
       settings changed with it.
     - None (text). The top-level tests that compute ``F`` still use the
       tighter figure without that term.
   * - 129
     - Functions of weights 1, 25 and 148 stay backlogged and the first one's
       weight is committed to 255. Its tag trails the virtual time by up to one
       charge at the old weight, so with the small new charge it won every
       decision until it caught up (11.5 times the bound at unit level, 11.08
       at the top).
     - Major
     - Fixed. In the cycle a function's charge changes, an eligible function
       that is not a joiner has its tag raised to the decision virtual time
       less its new quotient if it lies below that, and the search in flight is
       voided. A refund decided at another weight is raised the same way.
     - host_sched ``commit_behind_tag``, top-level ``fairness_weight_commits``
       and ``fairness_weight_commits_mix``, each failing before.
   * - 130
     - A function that becomes eligible in the cycle in which the service
       virtual time moves took the value before the move, so its start could
       sit one charge of another function (32,768 units at weight 1) too low.
     - Minor
     - Fixed. It takes the service virtual time after that cycle.
     - host_sched ``join_as_service_moves`` (fails before).
   * - 131
     - A weighted class with deficit 663 visited with the function's credit at
       1,007 was granted 1,007 instead of ``min(C[f], D[q])``, so it overdrew
       its deficit and the next class got nothing (36 to 114 of about 1,240
       frames in another class than the rule gives).
     - Major
     - Fixed. A weighted class whose deficit is below the credit gets a grant
       of its deficit, issued only when the credit is exact. Nothing is issued
       behind such a capped grant until its done, and a capped grant is never
       the last grant of its turn.
     - host_sched ``dwrr_grant_size`` (fails before: 185 of 745 frames
       differ).
   * - 132
     - Two TX queues of weights 1 and 49 stay backlogged while the first is
       committed to 255, 1, 255 and 1. A tag left up to one old charge behind
       or ahead of V broke the bound 4.78 times at the function level and 4.76
       times at the class level.
     - Major
     - Fixed. At both WFQ levels the start tag is held to
       ``min(max(T, V - c), V + q + 1)``.
     - tx_port_sched ``commit_backlogged_functions`` and
       ``commit_backlogged_classes`` (both builds), failing before.
   * - 133
     - A TX queue that refills between the search of a decision and its write
       keeps a tag one winner's charge behind V, and took 222 decisions ahead
       of a queue at V where the model gives 2 (18.15 times the bound).
     - Major
     - Fixed by the start-tag bounds of row 132.
     - tx_port_sched ``refill_during_decision`` (fails before).
   * - 134
     - ``a_credit_no_meet`` fired on legal traffic: a decision with no grant
       put the credit into the hold, the same queue was picked again, the pick
       forwarded the held value and the hold wrote that value in the pick's
       read cycle.
     - Minor
     - Fixed. The assertion allows that write and still fires on any other
       write that meets a read.
     - tx_port_sched ``credit_hold_repick`` (fails before), cover
       ``c_credit_hold_forwarded``.
   * - 135
     - With dones back to back, the TX credit hold could later overwrite a
       newer credit written by a done of its own queue (found by reading the
       hold while fixing row 134).
     - Minor
     - Fixed. A done of the held queue drops the hold.
     - None. No test reaches the case.
   * - 136
     - The layout SDC took every port delay from a neighbour's edge 450 ps
       after the clock at both corners, while the TX port scheduler's own tree
       reaches its flops after 129 to 179 ps at the fast corner, so input hold
       there was checked with about 270 ps of margin that two units on one
       balanced tree do not have.
     - Major
     - Fixed. The virtual clock has a late latency (450 ps) and an early one
       per unit, at most the unit's fast-corner tree. The check reads the
       built tree's least insertion delay at each corner and fails a unit
       whose early value is above it.
     - ``make pnr-port_sched`` (third run): the check failed it for an early
       value of 150 ps against a 129.2 ps tree.
   * - 137
     - In the TX port scheduler's third layout, hold repair met hold after the
       clock tree (+0.19 ps) and global route (+0.95 ps), and detailed routing
       then left outputs at -40.3 ps at the fast corner (``grant[29]``).
     - Major
     - Hold repair takes a margin of 60 ps, and the unit's early latency is
       125 ps.
     - ``make pnr-port_sched`` (fourth run).
   * - 138
     - Small build, 64-byte frames over all 136 TX queues of the port at 0.4134
       frames per cycle. After the start-tag bounds of row 132 the port idles
       10 cycles with frames queued on the test's seed, where it idled none
       before (it idled 10 and 29 cycles on two other seeds before the change,
       2 and 24 after). Each class has one decision in flight, one per 14
       cycles, so four classes make at most 0.286 decisions per cycle, below
       the line rate whenever a grant sends one frame.
     - Major
     - None yet. A fix needs a second decision of a class in flight or a
       change of the one-pick-per-class rule, both architecture changes. The
       large build makes 0.395 decisions per cycle and passes on its seed.
     - tx_port_sched small ``rate`` group (known issue).
   * - 139
     - One host at 64-byte line rate with three quarters of its frames to one
       function was delivered at 0.288 frames per cycle (0.2945 in the unit
       bench). Measured: a search every ten cycles or so, of which the
       dominant function wins only its weighted share, while each decision of
       a light function carries one or two frames. Starting a function's next
       turn while its previous turn has grants in flight alone changed
       nothing.
     - Major
     - Improved, target not met. Functions tied with a search's winner are
       decided from the same search, one per cycle, with the next tied
       function and its key registered a cycle ahead. A function's next turn
       started at its last grant's done was also built, and taken back
       because its path from the done to the tags missed 2,777 ps.
     - top-level ``line_rate_dominant`` and ``line_rate_heavy_joins``, host
       scheduler ``host_line_rate_dominant`` (large), all known issues.
   * - 140
     - The tied decisions as first built had a find-first from the
       round-robin pointer, a 65-way key select and 65 compares in series
       before the tag write: the host scheduler missed 2,777 ps by 525 ps
       on the small build (``make synth-small-hum_rx_host_sched``).
     - Major
     - Fixed. The next tied function, its index and its key are registered
       a cycle ahead, its finish is tested by a match vector in parallel, and
       the lower-key test compares every key with the registered one. The
       unit meets 2,777 ps with 105.8 ps to spare.
     - ``make synth-small-hum_rx_host_sched``, assertions that the
       registered function and key equal a find-first over the tie.
   * - 141
     - A replicated 72-cell frame goes to VF a on host 0 and VF b on host 1.
       Copy A fits MIN and carries no headroom mark, copy B takes the
       replicated headroom charge, and host 1 reads B at once, so A holds the
       charge alone. A host 0 that reads a lossy frame ahead of A one beat per
       tick was never judged (XOFF up about 144 ticks), and a host 0 that stops
       while reading A made no early return (XOFF up for the whole stop).
     - Critical
     - Fixed. Admission marks every lossless copy (``lossless`` in the PD), so
       the slow case is judged. In link drop mode a started copy with the mark
       and no ``hr_frame`` asks the copy counter whether its frame still holds
       the charge, and the link returns it early if so.
     - top-level ``stall_rep_copy_behind_lossy``, ``stall_rep_copy_stopped``
       (XOFF low 1,594 cycles after the stop against 3,710) and
       ``stall_rep_copy_slow_then_stopped``, the last two failing before;
       read_engine tests of the question.
   * - 142
     - The link rule, the leave sentence and the term of ``F`` spoke of a frame
       that holds a headroom charge, while the design judges frames admitted
       with one, also after an early return, so a model written from the text
       disagreed on the cycle a link leaves drop mode.
     - Minor
     - Text fixed to the built terms.
     - None (text).
   * - 143
     - The episode bound was stated for every XOFF a host's frames cause, but
       XOFF held by occupancy on a slowly read link (16 SHARED jumbo frames of
       the pair in the link, one beat per 4,096 cycles) lasts about 4.7 million
       cycles, far past it.
     - Minor
     - Fixed. Every lossless copy counts in the link rule, so such a link is
       judged, its waiting frames are discarded and the frame being read leaves
       ``lossless_used`` (row 86). The bound is stated again for XOFF held by
       occupancy.
     - Top-level ``stall_shared_slow_host`` (fails before, passes).
   * - 144
     - The test plan listed ``test_wdog_slow_link_behind_lossy`` as failing
       after the fix of row 127 had made it pass.
     - Minor
     - Row fixed.
     - pfc_wdog ``test_wdog_slow_link_behind_lossy``.
   * - 145
     - A capped DWRR grant that stopped on its deficit with credit left cleared
       only its own class from the round, so it was visited again ahead of a
       backlogged class already served (classes c and B of weight 1: c 3,200
       and B 256 bytes instead of 1,408 and 2,048). A class passed over for
       lack of deficit had the same effect.
     - Major
     - Fixed. The whole round restarts once the non-empty bits have settled.
     - host_sched ``dwrr_class_refills`` (fails before: 3,176 of 3,299 frames
       in another class than the rule gives).
   * - 146
     - The floor of row 129 only raised tags. A kept turn of a weight-1
       function can leave its tag far above V, and a commit to 255 then makes
       the others take about 255 decisions each first (about 23 times the
       bound, worked through by hand, not reached by a test).
     - Minor
     - Not fixed. A ceiling at the later of V and Vs plus the new quotient and
       one unit was built and passed the tests, but its path from the
       decision to the tags missed 2,777 ps beside the tied decisions
       (-684 ps), so it was taken back. V alone as the ceiling fails the bound
       when the commit falls in a naming cycle.
     - host_sched ``commit_at_name`` (passes, guards the choice of ceiling).
   * - 147
     - The port scheduler's text said the start-tag limits act only after a
       commit and on a refill between search and write. They also act when a
       queue refills before the tag sweep reaches its class.
     - Minor
     - Text fixed.
     - None (text).
   * - 148
     - An FLR of any function of a host, held for the whole flush, ended every
       tie in each of its cycles, so one tenant's reset took the host back to
       one decision per search for the others.
     - Major
     - Fixed. An FLR no longer ends a tie. A function in FLR is not eligible
       and fails the tied test on its own.
     - None. No test runs an FLR beside a dominant function.
   * - 149
     - A function that becomes eligible in the cycle of a decision keeps a
       name finish computed from its tag before the raise to the service
       virtual time, so in the next cycle it can be taken as a joiner whose
       withdraw names nothing, and decisions wait two cycles for it. With the
       follow-on turn of row 139 this happened at every start from idle.
     - Minor
     - Not fixed. The proposed fix computes the name finish from the raised
       tag, which puts an adder behind the service virtual time of the same
       cycle on a path with little slack. No fairness break is shown.
     - None.
   * - 150
     - The second link case judged a tick stalled when a lossless copy stayed
       in the link through it, whatever beats the link took. A copy behind 15
       maximum frames waits about 1,100 cycles at full rate, so with 1,024-cycle
       ticks a host that took every beat it was offered entered drop mode and
       lost 8 of 40 lossless copies.
     - Critical
     - Fixed. The second case also needs the link to have refused an offered
       beat in at least half of the tick's cycles (a count up on a refusal and
       down on every other cycle, its sign read at the tick end).
     - Top-level ``stall_full_rate_not_judged_0`` and ``_1`` (fail before,
       pass), pfc_wdog ``test_wdog_link_refusals``.
   * - 151
     - A link that owed a replicated frame's dropped return, because a copy
       on another stopped host still held the frame, made no early return
       for its next frame when it stopped again, so XOFF of that frame's pair
       stayed up for as long as the other host was stopped.
     - Major
     - Fixed. An owed replicated return moves into a table shared by the
       links, keyed by head cell, so the link is free for its next frame, and
       the early cells move with it.
     - Top-level ``stall_owed_return_second_stop`` (XOFF low 2,931 cycles after
       the second stop against 4,986; fails before), pfc_wdog
       ``test_wdog_owed_then_stop_again`` (fails before).
   * - 152
     - The rule for leaving link drop mode said the link must take the offered
       beat in more than half of the tick's cycles, while the count goes down
       in every cycle without a refusal, also with no beat offered. The stall
       rule also named the tick's ``T`` cycles where a commit can change the
       tick in progress.
     - Minor
     - Text fixed to the built rule: fewer than half of the tick's cycles
       refused.
     - None (text).
   * - 153
     - The early return of a copy decided before its frame's charging copy
       waited for "a few cycles" of the copy counter's answer, with no number,
       and ``D`` was claimed while the charging copy is still queued or read
       on another link, which ``D`` does not bound.
     - Minor
     - Text fixed. The wait is stated as built, and the case is an exception
       of the ``D`` bullet.
     - None (text).
   * - 154
     - The occupancy of a stopped link's frame was said to leave within
       ``hosts + 2`` cycles of the entry, but a frame can start after the
       entry, and each further frame that a lower host starts in drop mode
       adds a cycle.
     - Minor
     - Text fixed: ``hosts + 2`` cycles from the entry or ``hosts + 3`` from
       the frame's first read in drop mode, plus one cycle for each such
       frame of a lower host.
     - None (text).
   * - 155
     - Headroom returns carry no head cell, so a return of the same pair and
       size can be matched to another frame's owed entry. That frees the
       guard against a second early return while the owed frame is still
       read on another stopped link. Worked through, the accounts still
       balance, because returns of one pair and size are interchangeable, but
       the early cells count can be off until the later return comes.
     - Minor
     - Not fixed. The exact match needs the head cell carried with each
       headroom return through the read engine and the top.
     - None. Found by reasoning, not shown by a test.
   * - 156
     - With grants of ``min(C, D)``, a weighted class whose deficit could be
       below the credit waited for the exact credit, nothing went on behind a
       capped grant and the round restart waited for the turn to settle, so
       with eight classes of weight 1 a function's grants went one round trip
       at a time (one function alone: 0.7438 frames per cycle on the unit
       bench, 139 gaps of 6 cycles in 140 turns).
     - Major
     - Fixed. Each grant carries a class cap of its own beside the credit it
       inherits, so a capped class is issued at once as a continuing grant
       and the next class is visited behind it. The dones settle the
       deficits and the pointer, and grants left behind a done that spent the
       credit are dead and retire with the turn. The one-host figures are in
       the README.
     - host_sched ``dwrr_capped_back_to_back`` (both builds) and
       ``host_line_rate_one_function`` (0.82693), both failing before;
       queue_mgr ``test_capped_grants``, ``test_random_caps``.
   * - 157
     - The turn engine cleared the turn's credit at a done ended by a queue
       flush, while the queue manager still passed the real credit to the
       next grant of the turn, so the engine marked a grant dead that went on
       to send frames, its bytes were never charged and the next turn
       overlapped it. A grant dead from an entry in FLR could likewise have
       sent frames.
     - Major
     - Fixed. A flush end keeps the credit and counts as a queue that ran
       empty (deficit zero, pointer past the class), and no grant is marked
       dead from an entry in FLR.
     - host_sched ``flush_abort_mid_turn`` and ``flr_in_a_chain`` (both
       failing before).
   * - 158
     - A named turn kept by a grant that ended before the withdraw left the
       pointer past the classes whose grants were withdrawn, so they lost
       their place in the round unserved.
     - Minor
     - Fixed. The first withdrawn done of a kept turn puts the pointer back
       where its pick found it.
     - host_sched ``withdraw_kept_after_flush`` (fails before).
   * - 159
     - Only the class at the pointer restarted from zero when passed, so a
       class emptied by a flush and passed further on kept a negative deficit.
     - Minor
     - Fixed. A pick zeroes the deficit of every weighted class from the
       pointer up to the class it finds.
     - host_sched ``dwrr_passed_class_restarts`` (fails before).
   * - 160
     - The class rules did not say where the pointer goes when the
       descriptors run out, or when the credit and the deficit run out on the
       same frame, what a flush of a weighted queue does, or how far a
       deficit can fall below zero.
     - Minor
     - Text fixed.
     - None (text).
   * - 161
     - A dead grant still on offer, held by a flush, represented no turn, so
       the service virtual time moved on to the next turn for a few cycles.
     - Minor
     - Fixed. The spent turn's copy gives the service virtual time then.
     - None. No test holds a dead grant on offer.
   * - 162
     - A kept turn whose last grant was withdrawn has its positive credit
       cleared by that grant's done, so the turn is charged a whole quantum
       with less sent.
     - Minor
     - Fixed with row 165. The kept turn goes on from its own credit.
     - host_sched ``kept_turn_keeps_credit`` and ``withdraw_kept_after_flush``
       (both fail before).
   * - 163
     - A frame of another class arrives after a turn has closed on its only
       backlogged class and before that grant ends. The done leaves 1,984
       bytes, and the entry's write-back cleared them with the class queued,
       so the class waited for a new, charged decision whose grant carried
       2,048 bytes.
     - Major
     - Fixed. A done records whether its function can still send on the
       credit it leaves. A closed turn whose entry retires with that record
       set is not written back, and goes on from its credit with no new
       decision once the turn being picked ends, ahead of the next turn in
       the queue.
     - host_sched ``late_arrival_keeps_credit`` (fails before).
   * - 164
     - The case of row 163 kept up on a host with PCIe credit of one cell in
       30 cycles: functions 2 and 5 at weight 1, function 2 never empty, a
       frame of its other class arriving during each grant. Function 2 sent
       2,496 bytes and function 5 79,872, a spread of 77,440 against the
       bound of 22,528.
     - Critical
     - Fixed with row 163.
     - host_sched ``late_arrivals_fairness``: spread 4,032 (fails before).
   * - 165
     - A turn kept by a withdraw after all its grants were issued was written
       back with its 2,048 bytes cleared while its classes held frames, so it
       sent nothing and its function was charged again. The specification
       says a kept turn goes on as one never named.
     - Minor
     - Fixed with row 163. ``withdraw_kept_after_flush`` had asserted that
       the kept turn sends nothing and now checks that it goes on.
     - host_sched ``kept_turn_keeps_credit`` and ``withdraw_kept_after_flush``
       (both fail before).
   * - 166
     - The turn engine notes said that a turn ends with credit left only when
       its function has nothing left to send, which rows 163 to 165 disprove.
     - Minor
     - Text fixed.
     - None (text).
   * - 167
     - The accounts section still named the frame being read as the one
       exception to charges held until the last cell is read, while a link in
       drop mode now takes every fully read frame in its egress FIFO out of
       ``lossless_used`` too. A model written from that section would flag
       the block.
     - Minor
     - Text fixed.
     - None (text); read engine ``stopped_output_frames_leave_occupancy``
       shows the behaviour.
   * - 168
     - The read context notes said every waiting entry is marked by the cycle
       of its last beat. An entry of a second link in drop mode can depart
       before its request is taken, and is then released as usual.
     - Minor
     - Text fixed. The behaviour was right.
     - read engine ``two_hosts_stop_together`` and
       ``link_drop_random_episodes``.
   * - 169
     - The meeting row for an FLR in drop mode named only the frame being
       read as holding the FLR, not the frames in the egress FIFO.
     - Minor
     - Text fixed.
     - read engine ``flr_in_link_drop``.
   * - 170
     - A turn's next round started behind a grant in flight that then took
       the function's last descriptor. With no grant left in flight and the
       flags not settled, the round's pick of a class stopped on its cap
       issued a grant with a descriptor count of zero.
     - Major
     - Fixed. A done whose frames use the last descriptor ends the turn's
       credit, as a done with ``GRANT_DESC`` does.
     - host_sched ``round_behind_grant_takes_last_descriptor`` (stopped on
       ``a_grant_desc`` before).
   * - 171
     - A done that took the last descriptor judged its function able to send
       on the count before its own frames, so the closed turn went on and
       issued a grant with no descriptor.
     - Major
     - Fixed. The count less the done's frames must not be zero.
     - host_sched ``late_arrival_last_descriptor`` and ``resume_stress``
       (stopped on ``a_grant_desc`` before).
   * - 172
     - A grant that ended on its last descriptor with 1,984 bytes left, and a
       descriptor returned 0 or 1 cycles after that done: the next grant went
       on from the 1,984 bytes instead of a new decision's 2,048.
     - Minor
     - Fixed with row 171.
     - host_sched ``desc_zero_then_return`` and
       ``desc_zero_then_late_return`` (fail before).
   * - 173
     - A frame arriving in the cycle its queue's grant ends was taken as an
       empty queue by the two-cycle mask of the done, so the write-back
       cleared the turn's credit. Repeated against a backlogged function of
       the same weight, the spread was 2,259,968 bytes against the bound of
       22,528, with the function never empty.
     - Critical
     - Fixed. A done that leaves credit and a descriptor holds its entry
       until the fourth cycle after the done, and the entry goes on or is
       written back on the flags of the third, which have settled.
     - host_sched ``arrival_in_emptied_queue`` and
       ``arrival_in_emptied_queue_fairness`` (fail before).
   * - 174
     - The interface specification had no turn that goes on, so its finish,
       the service virtual time while it waits and a withdraw that names it
       could not be checked from it.
     - Minor
     - Text fixed (Byte credit, Turns decided ahead, Withdraw).
     - None (text).
   * - 175
     - A closed turn that went on kept its turn number, and while it went on
       again and again other turns took numbers until the counter came round
       to it, so two turns in flight had one number.
     - Major
     - Fixed. A turn gives up its number when it waits to go on and takes a
       new one with its next grant.
     - host_sched ``turn_numbers_behind_turns_going_on`` (stopped on
       ``a_turn_number_free`` before) and top-level
       ``line_rate_heavy_joins`` (stopped on it before).
   * - 176
     - The weight commit rule said new weights take effect from the second
       cycle after the copy, while class weights are read from the active
       copy and take effect a cycle earlier. A shadow weight written two
       cycles before the copy can now reach the active copy before its charge
       is ready, which the rule allows.
     - Minor
     - Text fixed. The class weights' cycle is stated.
     - None (text). No fault was shown in the registered commit or the
       registered joiner test, whose assertion ``a_below_ahead`` compares it
       with the compare it replaced in every simulation.
   * - 177
     - The TX fetch scheduler's reservations now leave from registers a cycle
       after the decision, so the claimant's own last reservation reaches the
       cap's account a cycle later. The claim hand-on search still read the
       account as if it were there: with a full cap, one cell released and
       the claimant issuing, it read a room of 1 where the room was 0, and
       handed the claim past three queues whose heads fitted to one that
       needed 72 cells.
     - Critical
     - Fixed. The search takes the issues of the two previous cycles against
       its cap off the room.
     - tx_fetch ``test_cap_claim_hand_on_room`` (fails before).
   * - 178
     - The FLR unit's flush arbiter now registers the watchdog's request. A
       pass request rising a cycle after the watchdog's, on a free port with
       nothing on offer, took the turn, and the watchdog waited 8 free-port
       cycles against the specification's 7 in the small build.
     - Major
     - Fixed. A pass request that rises the cycle after the watchdog's
       waits behind it, and the watchdog is taken after 4 free-port cycles.
     - flr ``test_watchdog_before_later_pass`` (``a_wd_flush_bound`` fires
       before) and the assertion ``a_rx_wd_first``.
   * - 179
     - With the watchdog's request registered, a watchdog request and a pass
       request raised in the same cycle, after a pass owned the last flush,
       gave the port to the pass, against the rule that it goes to the
       requester that did not own the last flush. The bound still held.
     - Minor
     - Text fixed. The specification states that the watchdog's request
       takes part in the turns from the cycle after it is raised, which keeps
       every bound. Holding back a pass instead would break the pass's bound.
     - flr ``test_same_cycle_requests``.
   * - 180
     - The egress adapters, the fetch scheduler and the FLR arbiter were
       changed to drive their outputs from flops. The review worked holds
       that rise and fall in consecutive cycles, ``m_tready`` low under a
       last beat, issues at the pool limit, refused issues, reset, FLR in the
       cycle of a decision and a doorbell in the first cycle of
       ``init_done``, and found no other fault. The specification's sentence
       that an offer stays on the flush port until taken holds only for an
       offer on a free port.
     - Minor
     - Text fixed with row 178.
     - egress ``test_random_links``, tx_fetch ``test_registered_outputs``,
       flr ``test_no_feedthrough`` (each fails before).
   * - 181
     - The host scheduler now takes the class fields from registers, so they
       apply to class picks a cycle later than row 176 stated, together with
       the function weights. The review found the restructured visit tests,
       turn queue and descriptor counts equal to the old ones in every case
       worked, and no fault.
     - Minor
     - Text fixed (Weight commit).
     - host_sched ``class_commit_cycle`` (fails before).

The review tests run from ``dv/top/test_review.py``, on the small build except
``review_broadcast``, which needs both ports, and ``review_egress_fifo``, whose
line rate is that of both ports. These two run on the large build. The results
above are from runs of the current design. A test of a listed known issue is an
expected failure that CI reports without failing, and every failing test stays
in the suite.

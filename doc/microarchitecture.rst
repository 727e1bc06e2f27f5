Microarchitecture
=================

This note gives the units of the block and the contracts between them. What is
seen at the block's own ports is in the interface specification. The records
named here are defined in ``hum_pkg`` and are passed to each unit as type
parameters, and every unit takes the one configuration struct ``hum_cfg_t``.

Conventions
-----------

* A *handshake* port has ``*_valid`` and ``*_ready``. A transfer happens in a
  cycle where both are high. Valid never waits for ready, and the payload holds
  while valid is high and ready is low.
* A *pulse* port has ``*_valid`` only. The receiver takes one transfer in every
  cycle where valid is high.
* Every unit leaves reset with its outputs idle. A unit with a RAM to clear runs
  its own initialization sweep and raises ``init_done``. The top level holds
  every stream input off until all of them are done.
* Indices are those of the large build. The small build uses their low bits.
* ``func = host * funcs_per_host + local``, and ``queue = func * classes + class``.
  ``hum_pkg::func_host`` maps a function to its host without a divider.

Receive data flow
-----------------

.. code-block:: text

   s_rx --> rx_ingress --frame--> rx_admission --enq--> queue_mgr --deq--> read_engine --> host_egress --> m_host[h]
                |    ^                 |    |               ^   |              |    |
                |    +----decision-----+    |charge         |   |grant/done    |    |release
                |                           v            grant  v              |    v
                +--write/reclaim--> cell_buffer <--reserve  rx_host_sched[h]   |   acct
                                        ^                                      |
                                        +------walk/read/copy done-------------+

Unit contracts
--------------

Ingress and admission
~~~~~~~~~~~~~~~~~~~~~

``frm`` (handshake, ``rx_frame_t``)
  One per frame, in arrival order, sent when the frame's first beat is taken
  into the skid FIFO. Ingress may run ahead of the beats it still holds.
  ``bad`` is set for an empty bitmap or a class at or above the configured
  number of classes, and admission then tries no copy.

``dec`` (pulse, ``dec_keep``)
  One per frame, in frame order, when its ``ncells`` cells are reserved or the
  frame is refused. A unicast frame is kept when its copy is admitted, and a
  replicated frame when the replication queue accepts it, before any of its
  copies is decided. Ingress holds the frame's beats until then, and discards
  them unwritten on a low ``dec_keep``.

``eop`` (pulse, ``rx_eop_t``)
  One per kept frame, after its last beat. ``drop`` is set when the frame must
  be dropped whole (error flag, tkeep fault, length mismatch in either
  direction). Ingress itself returns the unused reservation and hands the
  written chain to the reclaim walker. For a unicast frame admission then
  releases the charges of the copy, or enqueues it when ``drop`` is clear. For a
  replicated frame the end marks its replication entry ready, or dead when
  ``drop`` is set.

Admission is two modules. ``hum_rx_admission`` issues the slots at stage 0,
keeps the end-of-frame queues and does the account operation, enqueue and
events of stages 4 to 6. ``hum_rx_adm_decide`` holds stages 1 to 3 (account
reads, limit checks with forwarding, decision) and the slot registers of
stages 4 and 5. The slot and decision types are in ``hum_rx_adm_pkg``.

Replication queue
~~~~~~~~~~~~~~~~~

``hum_rx_rep_queue`` sits inside admission. Entries are written at
acceptance, from stage 4 of the decision pipeline, into three 1R1W RAMs of
``rep_entries`` rows: the bitmap, the frame record and, at the frame's end,
the head cell with a drop flag. Up to two entries are read ahead of the head,
and the head keeps its remaining bitmap in flops with a prefix-OR find-first,
so a copy can leave every cycle. A read is issued from registered counts, so
the head pop does not reach the RAM read enables, and the second entry covers
the cycle that this costs.

* Stage 0 gives the slot to a release at end of frame first, then to the
  loaded frame, then to the head of the queue. Acceptance costs a frame one
  slot whatever its number of copies.
* A copy leaves the head only while ``pd_avail`` exceeds the admitted copies
  not yet enqueued, the headroom reserve, the copy slots in stages 1 to 4 and
  one more slot. The test is registered, and the extra slot covers the copy
  that stage 0 may issue in the cycle the test is made. The reserve keeps a
  count of headroom PDs per lossless pair, raised by a HEADROOM copy at stage
  4 and lowered by its release at stage 4 or by the queue manager's dequeue
  handshake (``pd_deq``), which the top connects to admission. The unused
  headroom is summed over three registered steps, and the takes and returns
  of the last three cycles are applied to the sum.
* Decided copies wait in an 8-entry FIFO and take the enqueue port in cycles
  that unicast copies leave free. An offer that was not taken keeps the port.
* Stage 4 closes an entry with its last copy, or with a slot of its own when
  the sweep emptied its bitmap or the frame was dropped at its end.
* The sweep reads and writes back one row per cycle. The prefetch has the read
  port and acceptance the write port first. While the sweep runs, stage 0
  issues an acceptance at most every other cycle, so the sweep is never
  starved of the write port and advances at least one row every two cycles.
  A row that acceptance writes between the sweep's read and its write-back is
  not written back, because acceptance applies the mask itself. The mask also
  applies to the flop copies of the bitmap from the start cycle to the done
  pulse.
* The entry counts rise at acceptance. The frame count falls when the entry
  leaves the head, and the cell count falls when stage 4 closes the entry.
  ``rep_xoff`` is registered from them.

``end`` (admission output, handshake, ``cb_copy_t`` and ``acct_hr_t``)
  The copies of one replication entry that were refused or swept, as one copy
  end with ``count`` set to their number and ``hr`` set when the frame holds a
  headroom charge. Sent when the entry's last copy is decided and at least one
  copy was not admitted. The read engine's release unit passes it to the
  copy counters.

``rep_xoff[p][c]`` (admission output, level)
  High for every lossless pair while the queue holds at least ``rep_xoff``
  frames, or holds cells and they reach ``rep_cells`` less the room of
  735 cells (411 in the small build), one cycle after the count that
  crosses.

``flr_sweep`` (admission input, pulse ``flr_sweep_valid`` with ``flr_sweep_func``) and ``flr_sweep_done`` (pulse)
  Starts the sweep of one function. One sweep runs at a time, and a start
  while one runs is not allowed. Done comes when every row has been written
  back, within ``2 * rep_entries + 16`` cycles.

Admission, queue manager and cell buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cb_avail`` (cell buffer output)
  Free cells not reserved, registered. A reservation made in cycle ``t`` is
  seen in ``t + 1``.

``rsv`` (pulse, ``rsv_cells``)
  Reserves cells. Admission issues it only from the stage that read
  ``cb_avail``, so a reservation never exceeds what is free.

``rsv_ret`` (pulse, ``rsv_ret_cells``)
  Returns reserved cells that were never written.

``pd_avail`` (queue manager output)
  Free PDs, dummies excluded, registered, with the same one-cycle rule.

``enq`` (handshake, ``qm_enq_t``)
  Appends a PD to a queue. An enqueue is visible to a dequeue of the same queue
  from the next cycle, and a same-cycle enqueue is forwarded into the empty test.

Ingress and cell buffer
~~~~~~~~~~~~~~~~~~~~~~~

``wr`` (handshake, ``cb_wr_t``) and ``wr_ptr``
  One cell write. ``wr_ptr`` is the cell allocated, valid in the handshake
  cycle. Writes with ``sop`` clear start a chain link from the previous write.
  Ingress writes only cells that were reserved.

``rcl_in`` (handshake, ``cb_chain_t``)
  A chain of ``ncells`` cells from ``head`` to return to the free lists.

Read engine and cell buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``walk`` (handshake, ``cb_walk_t``) and ``walk_rsp`` (pulse, ``cb_walk_rsp_t``)
  A link read. The response comes exactly one cycle after the handshake, so a
  context can follow a chain at one cell per cycle.

``rd`` (handshake, ``cb_rd_t``) and ``rd_rsp`` (pulse, ``cb_rd_rsp_t``)
  A data read. The response comes ``CB_RD_LAT`` cycles after the handshake.
  ``rd_ready`` is low only before ``init_done``. ``free`` returns the cell to
  its bank once read, so a cell released in cycle ``t`` can be claimed in
  ``t + 1``.

``copy`` (handshake, ``cb_copy_t``) and ``copy_rsp`` (pulse, ``copy_rsp_last``, ``copy_rsp_hr``)
  The end of ``count`` copies of a replicated frame: one read, flushed or
  discarded copy, or the copies that admission refused. Responses come in
  request order. ``copy_rsp_last`` is high for the end that completes the count,
  whose chain then goes to the reclaim walker, and ``copy_rsp_hr`` is then high
  if any end of the frame had ``hr`` set. The counter RAM keeps that flag beside
  the count, so copies enqueued before the frame's headroom charge need not
  carry it.

``rcl_rd`` (handshake, ``cb_chain_t``)
  A discarded unicast chain to return.

Schedulers and queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``q_nonempty`` (queue manager output)
  One flop per queue.

``grant[o]`` (handshake, ``qm_grant_t``) and ``done[o]`` (pulse, ``qm_grant_done_t``)
  The grant engine holds four grants per output, the active one and three
  queued, and accepts a grant whenever one of its four slots is free. Queued
  grants read their head and tail while the active one streams, and when the
  active grant's last frame is committed, the read slot that would have fetched
  its successor fetches the next grant's first PD instead. Queues can then
  change at one frame per cycle. A queue is held by at most one grant, so a
  grant of a queue that is already held waits for its predecessor to end.

  The active grant dequeues frames of its queue while the remaining credit is
  positive, the queue is not empty and fewer than ``desc`` frames were taken,
  and only while the output has a free slot. It then reports the bytes and
  frames taken and why it stopped. Dones come in grant order, one per grant.

  A grant with ``cont`` set ignores its own ``credit`` and ``desc`` and takes
  the credit and descriptor count that the previous grant of the output left at
  its end. A continuing grant whose inherited credit is not positive or whose
  count is zero ends with no frame (``GRANT_CREDIT`` or ``GRANT_DESC``), as does
  any grant whose queue is empty when it becomes active (``GRANT_EMPTY``).

  The host scheduler keeps up to four grants outstanding and issues the class
  grants of one function turn back to back. The first grant issued while no
  grant of the turn is in flight carries the function's credit and descriptor
  count, and every later one continues. Each class that is backlogged at a pick
  is granted once per round, and a new round starts only when every grant of the
  turn is done and ``q_nonempty`` has settled. When a done reports that the
  credit or the descriptors ran out, no further grant of the turn is issued, and
  those already queued end empty. A turn with nothing left to grant is closed
  while its last grants run, and the next turn, of another function, can start
  in the same cycle. Credit can still be positive after the closed turn's last
  done only if each of its grants ran its queue empty, and it is then cleared.
  The DWRR pointer stays on a class whose done spent the credit with deficit
  left. A pick ahead of the dones can give a class its quantum before the turn is
  known to reach it, so a grant that ends with no frame for lack of credit or
  descriptors takes that quantum back. A class whose deficit would still not be
  positive after its quantum is passed over only while no grant of the turn is in
  flight.

  A WFQ decision needs no search when some candidate's key is zero (its tag at or
  behind virtual time), because zero is then the minimum and the search would
  return the first such candidate from the round-robin pointer. The scheduler
  takes that candidate directly. Such a decision leaves virtual time unchanged,
  so in the next cycle the registered keys still hold for every function except
  the winner, which is masked, and decisions can come every cycle.

``pcie_credit[o]`` (scheduler output) and ``pcie_take[o]`` (pulse)
  Host credit in cells, registered. The grant engine commits a frame only when
  its cells fit ``pcie_credit[o]``, and takes them in the same cycle. The
  grant waits, without ending, until they fit.

``deq`` (handshake, ``qm_deq_t``) and ``slot_free[o]`` (pulse)
  One PD per cycle at most. A PD for output ``o`` is sent only against a slot
  credit, of which there are ``egress_frames`` per output. A slot returns when
  the frame's last beat leaves the host link. PDs with ``discard`` need no slot.

Read engine and accounts
~~~~~~~~~~~~~~~~~~~~~~~~

``rel`` (pulse, ``acct_copy_t``)
  A copy's charges, released when its last beat has left the host link, or
  when it has been discarded. Cells are still freed as they are read, so the
  accounts also cover frames waiting in a host's output.

``hr_rel`` (pulse, ``acct_hr_t``)
  A frame's port headroom charge, released when its cells are freed: for a
  unicast frame when its last cell is read or its chain is discarded, and for a
  replicated frame at the copy count response that completes the count. A
  frame waiting in a host's output no longer holds headroom.

Registers
~~~~~~~~~

``hum_csr`` drives the active configurations ``rx_cfg_t`` and ``tx_cfg_t``. A
commit copies the shadow tables into both in one cycle, once every consumer
has raised its ``commit_ack`` at a decision boundary, and pulses
``cfg_commit`` in that cycle. The acknowledge bits are admission (0), the host
schedulers (1 to 4), PFC and watchdog (5), the TX fetch scheduler (6) and the
TX port schedulers (7). The top ties unused bits high.

``tx_err_valid[1:0]`` (pulses)
  A bad doorbell (bit 0) and a bad fetched frame (bit 1), counted in
  ``CNT_TX_ERROR``. Both can come in one cycle.

PFC and watchdog
~~~~~~~~~~~~~~~~

``hum_pfc_wdog`` compares ``lossless_used`` and ``port_hr_used`` from the RX
accounts with the thresholds every cycle and registers ``xoff_req``, so a
charge shows one cycle and a release two cycles after the edge that takes it.
``rep_xoff[p][c]`` from the replication queue is ORed in for lossless pairs.
It acknowledges a commit in the cycle after the request.

The watchdog keeps three flags per queue in flops (dequeued, seen empty, in
drop mode), because events set them in any cycle. A run counter per port and
priority gives the cycles for which XOFF has been held. The stalled-tick or
drop-mode count of each queue (8 bits) is in a 1R1W RAM that only the sweep
reads and writes. The sweep reads queue ``q`` when the tick count equals ``q``
and writes it back one cycle later, so a read never meets a write to its own
address.

``deq`` (observed, ``qm_deq_t``)
  A handshake of the queue manager's dequeue port whose PD is not a discard is
  a dequeue of ``qid``.

``q_nonempty`` (queue manager output)
  Sampled by the sweep and by the flush scan.

``flush`` (handshake, ``flush_qid``) and ``flush_done`` (pulse, ``flush_done_qid``)
  A scan pointer walks the queues one per cycle and requests a flush of any
  queue in drop mode that holds frames. One flush is outstanding at a time,
  and the next is requested after its done.

``wd_drop[q]`` (level, to admission)
  Queue ``q`` is in drop mode. Admission refuses its copies as ``EV_DROP_WDOG``.

``wd_enter``, ``wd_end`` (pulses), ``wd_last_qid``, ``wd_drop_count``
  Drop mode entries and exits for ``INT_STATUS``, and the fields of
  ``WDOG_STATUS``.

Contracts added with the lossless and transmit paths
----------------------------------------------------

These contracts are shared by units that are built side by side. Each unit's
own section gives the detail.

``withdraw[o]`` (queue manager input, pulse)
  Takes back the turns decided ahead of service on output ``o``. A turn is a
  grant with ``cont`` clear and the grants with ``cont`` set that follow it.
  Every grant of the output behind the oldest one, from the first grant that
  starts a turn onward, ends with no frame and reason ``GRANT_WITHDRAWN``.
  The turn of the oldest grant is in service and is never withdrawn. Dones of
  withdrawn grants come in grant order like any other done, so the scheduler
  refunds exactly the turns that report ``GRANT_WITHDRAWN``.

``pause[o][c]`` (queue manager input, level)
  Received PFC on the transmit side, tied low on the receive side. An active
  grant of a paused class ends at its next frame boundary with
  ``GRANT_PAUSED``, and a grant of a paused class that becomes active ends
  with no frame. A frame already committed is always sent whole.

``func_stop[f]`` (queue manager input, level)
  Function-level reset. Grants of ``f`` end at their next frame boundary with
  ``GRANT_ABORT``.

``rx_event_t.count``
  The number of copies an event stands for. Every decision of one copy counts
  one, and a replicated frame dropped whole at the replication queue is one
  event with its number of copies.

``tx_fetch_t`` (fetch scheduler to TX ingress, handshake)
  One per fetch issued on ``m_fetch``, in fetch order. TX ingress checks the
  fetched frame against it and enqueues the frame on queue ``(func, tclass)``.

Transmit token buckets
  A function's tokens are debited by each frame dequeued for a port. Its
  fetched but unsent bytes grow at each fetch and shrink when the frame is
  dequeued or dropped. The port scheduler takes a function only while its
  tokens are not negative, and the fetch scheduler fetches for it only while
  its tokens less its unsent bytes are not negative. A rate of zero means no
  limit and both flags stay high.

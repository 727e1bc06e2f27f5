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

Admission is split by stage. ``hum_rx_admission`` connects the units below
and does the account operation and reservation of stage 4, with the copy
credits that stage 0 reads.

* ``hum_rx_adm_issue`` gives the stage 0 slot to a release, to the loaded
  frame or to the replication head, and holds the head's PD wait and the
  replay window.
* ``hum_rx_adm_reserve`` keeps two running sums outside the slot pipeline.
  The MIN excess (use above a lowered MIN) is summed in four stages, over
  pairs of functions, groups of eight twice, and the subtraction from
  ``SHARED_SIZE`` that stage 1 reads as ``shared_room``. The unused headroom
  of the lossless pairs is summed in three stages (each pair, groups of four,
  total), and the headroom returns of the last seven cycles and the stall
  reserve (``hosts * MAX_FRAME_CELLS``) are added to it as ``keep_cells``.
  The lags and why each errs towards refusing are given in the
  specification. Admission issues no slot for six cycles after a commit
  acknowledge, so the MIN excess sees the new MIN values first.
* ``hum_rx_adm_decide`` holds stages 1 to 3 (account reads, limit checks with
  forwarding, decision) and the slot registers of stages 4 and 5. Stage 2
  adds the copy's cells, and the cells of the copy one ahead, to
  ``keep_cells``. Stage 3 compares that with ``cb_avail + hr_early_cells``,
  one add and one compare, and a unicast MIN or SHARED take needs it to
  pass.
* ``hum_rx_adm_mark`` registers stage 6, marks ECN and pushes the admitted
  copy, the frame record and the event.
* ``hum_rx_adm_eop`` keeps the end-of-frame queues and the pending unicast
  copies, enqueues or releases each unicast copy at the end of its frame,
  and shares the enqueue port with the decided replicated copies.
* ``hum_rx_rep_close`` opens and closes replication entries at stage 4 and
  queues the report of their refused copies.

The slot and decision types are in ``hum_rx_adm_pkg``.

Replication queue
~~~~~~~~~~~~~~~~~

``hum_rx_rep_queue`` sits inside admission. Entries are written at
acceptance, from stage 4 of the decision pipeline, into three 1R1W RAMs of
``rep_entries`` rows (1,024, or 512 in the small build).

.. list-table::
   :header-rows: 1

   * - RAM
     - Row
     - Bits (large / small)
     - Written
   * - Bitmap
     - Functions still to get a copy
     - 260 / 34
     - At acceptance, and by the FLR sweep
   * - Frame record (``rx_rep_rec_t``)
     - Port, class, length, cells and copies
     - 34 / 34
     - At acceptance
   * - End
     - Head cell and drop flag
     - 16 / 16
     - At the frame's end

The record holds no lossless flag, because stage 1 reads a copy's lossless
state from the active configuration.

Up to two entries are read ahead of the head, and the head keeps its
remaining bitmap in flops, so a copy can leave every cycle. A read is issued from registered counts, so the head pop does not reach
the RAM read enables, and the second entry covers the cycle that this costs.

The head's lowest function, its any and single flags and the bits above that
function are registered together. A balanced priority tree picks the lowest
function and both flags from the entry being loaded and from the bits left
after the head function, both masked by any FLR sweep, and the load, take and
pop only select the result. The decision therefore starts from flops. A sweep
that starts in the same cycle is tested against the head function by comparing
function numbers, so the sweep request does not pass through a mask select.

* Stage 0 gives the slot to a release at end of frame first, then to the
  loaded frame, then to the head of the queue. Acceptance costs a frame one
  slot whatever its number of copies.
* A copy leaves the head only while ``pd_avail`` exceeds the admitted copies
  not yet enqueued, the headroom reserve, the copy slots in stages 1 to 4 and
  one more slot. The test is registered, and the extra slot covers the copy
  that stage 0 may issue in the cycle the test is made. The reserve keeps a
  count of unicast headroom PDs per lossless pair, raised by a HEADROOM copy at
  stage 4 and lowered by its release at stage 3 or by the queue manager's
  dequeue handshake (``pd_deq``), which the top connects to admission. The unused
  headroom is summed over three registered steps, and the takes and returns
  of the last three cycles are applied to the sum.
* A copy also leaves the head only while the read allowance of
  ``hum_rx_adm_credit`` allows it. The allowance is an 11-bit signed count
  that gains one cell per cycle and is kept between -512 and 144. It loses
  the cells of the unicast copy admitted at stage 4, one cell for each flushed
  PD (``pd_deq`` with ``discard``) and the cells of the copy that stage 0
  issued. The flush and the issue are registered before they are spent, so
  the adder hangs off no slot choice and no dequeue handshake, and the issue
  of the last cycle is subtracted in the test so that it counts at once. The
  test compares with 72 cells whatever the copy's length, so the copy's own
  length stays off the path. A replayed slot spends nothing.
* Every slot that the head issues is also written into a replay window of
  four slots (``hum_rx_rep_replay``), which covers stages 0 to 3. A slot
  leaves the window when stage 3 decides it. A lossless copy that no pool
  takes raises ``rewind`` at stage 3 instead. The replicated slots in stages
  0 to 2 are then cleared as they move on, the copy itself goes no further,
  and stage 0 issues the window's slots again from the waiting copy before
  the head moves on. Replayed slots keep the enqueue and end credits of their
  first issue. The rewind reaches only the valid bits of stages 1 to 4, the
  entry state of stage 3 and the window pointers, so stage 0 still issues
  from registered state.
* The start of an FLR sweep marks the window's slots of its function, and a
  marked slot is refused whenever it is decided again, because the sweep
  cannot reach copies that have left the queue.
* The reserve unit also counts the PDs of replicated copies in the HEADROOM
  pool per lossless pair (``rep_held``), raised at stage 4 and lowered by
  ``pd_deq`` for a PD with more than one copy. These PDs are not in the
  reserve. Stage 1 reads the count against ``rep_cells`` shifted right by
  ``log2(ports * classes)``, and stages 2 and 3 forward the replicated
  headroom copies ahead, as for the headroom charge.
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
* ``hum_rx_rep_hold`` keeps ``rep_hr_cells`` per lossless pair in flops.
  Stage 4 adds ``n`` for the first HEADROOM copy of a replicated frame
  (``rep_hr_charge`` in the decision), and an ``hr_rel`` with ``rep`` set
  takes it off again one registered cycle later, as the accounts do with
  their returns. ``rep_hr_charged[p][c]`` is high while the pair's count is
  not zero.
* Stage 3 checks ``port_hr_used`` against the headroom for unicast copies
  only. A replicated copy that fails MIN and SHARED is placed in HEADROOM when
  its class is lossless, the pair's replicated PDs are below the share, and
  the frame already holds a charge or ``rep_hr_cells`` has room for it within
  the share. Stage 1 reads the count against ``rep_cells`` shifted right by
  ``log2(ports * classes)``, and stages 2 and 3 forward the replicated charges
  ahead as for the headroom charge. ``hr_charge`` and its forwarding are for
  unicast copies only, so a replicated frame never moves ``port_hr_used``.
* Stage 1 reads the lossless state of the copy's class from the active
  configuration, for replicated copies too. A frame accepted while its class
  was lossy is decided as lossless once a commit has made the class lossless,
  and the reverse also holds.

We moved the per-frame charge of replicated frames off the headroom because of
design review row 46. Ten two-copy lossless jumbo frames wait in the
replication queue (720 cells, below the levels of 512 frames and 3,361
cells), and XOFF of their pair is already up for unicast. When their copies
are decided they fail MIN and SHARED. Before the change five of them charged
360 of the 416 headroom cells, and the unicast frames that the partner sent in
its response found 56 cells: 98 lossless drops. Now the first three frames
charge 216 cells of the pair's share of 256, ``port_hr_used`` does not move,
and the fourth frame's first copy waits at the head, under the wait bound,
until the host reads. The partner's unicast frames find the whole 416 cells.

The budgets after the change:

* Headroom is 144 + 252 + 20 = 416 cells per pair for unicast frames alone.
  XOFF falls only with ``port_hr_used`` at zero, so each XOFF starts with
  empty headroom.
* The queue counts only undecided frames, as before, so its levels keep
  their room of 735 cells (411) and 512 frames.
* Replicated charges and PDs are each held to one share per pair, 256 cells
  and 256 PDs (128 in the small build). The register rule reserves a share
  for each lossless pair, at most ``rep_cells`` in all. A reader that stops
  holds at most its pair's share, and its charges raise XOFF of that pair
  only, as when they took headroom.
* The replicated PDs, at most ``rep_cells`` in all, are outside the reserve
  of design review row 19. Every PD in use is then either a pool copy with
  its cells in a pool account or a replicated PD, which within the register
  rule is at most ``rx_cells`` of the 34,848 PDs (4,232).

``end`` (admission output, handshake, ``cb_copy_t`` and ``acct_hr_t``)
  The copies of one replication entry that were refused or swept, as one copy
  end with ``count`` set to their number and ``hr`` set when the frame holds a
  replicated headroom charge. Sent when the entry's last copy is decided and at
  least one copy was not admitted. The read engine's release unit passes it to
  the copy counters.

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

``rcl_rd`` (handshake, ``cb_chain_t``, ``rcl_rd_held``)
  A discarded unicast chain to return, from the release unit's chain queue.
  ``rcl_rd_held`` is set for a chain whose accounts wait for its cells (a copy
  from the MIN pool or with a headroom charge).

``rcl_held_done`` (pulse, cell buffer to release unit)
  The walker freed the last cell of a held chain from ``rcl_rd``. Held chains
  are freed in the order they were handed over.

``copy.held`` and ``rcl_last_held_done`` (pulse, cell buffer to release unit)
  ``held`` is set on the copy end of a discarded replicated copy from the MIN
  pool. If that end completes the count, the chain enters the walker's queue
  of last chains marked held, and the walker pulses ``rcl_last_held_done`` when
  it frees its last cell. These chains are freed in count order.

``reclaim_held`` (registered count, cell buffer output)
  Cells of held chains in the walker's backlog, queued or being walked, from
  both queues. It falls with each freed cell of a held chain.

Schedulers and queue manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``q_nonempty`` (queue manager output)
  One flop per queue.

``grant[o]`` (handshake, ``qm_grant_t``) and ``done[o]`` (pulse, ``qm_grant_done_t``)
  The grant engine holds eight grants per output, in grant order, in slots that
  are freed when the grant ends. Results wait in a done FIFO of their own. The
  engine accepts a grant while a slot is free and fewer than ``GRANTS`` grants
  are outstanding (taken and not reported), where ``GRANTS`` is a parameter of
  ``hum_queue_mgr`` (8 by default). A scheduler keeps at most ``GRANTS``
  grants outstanding. Held grants read their head and tail while the active one
  streams, and when the active grant ends, the first held grant behind it that
  can send takes the next PD read in the same cycle. Grants between them that
  cannot send (empty queue, no credit or descriptors, stopped or withdrawn) end
  in that cycle with no frame, so queues change at one frame per cycle.

  A queue is walked by one holder at a time. A grant of a queue that another
  output or a flush holds waits for it. A grant of a queue that its own output
  holds is taken and *follows* the newest grant of that queue, with no head
  read. As that grant ends, the follower takes its PD pointer, tail and empty
  flag, and it reads its first PD in the next cycle. Back-to-back turns of one
  queue therefore lose one cycle each and never read a stale head. Reading the
  follower's first PD in the same cycle, from the last frame's next pointer,
  lost no cycle but cost about 200 ps on the PD read address, which is the
  engine's critical path. A grant that ends before its head read is known
  passes nothing, and its follower then reads the head itself. A held grant that ``func_stop``
  or a flush of its queue stops gives the queue up in the next cycle, together
  with every grant that follows it, and only waits for its turn to end with no
  frame (``GRANT_ABORT``), so it no longer counts as a holder. Its done still
  comes in grant order, so it can come after the FLR of its function has
  completed.

  The active grant dequeues frames of its queue while the remaining credit is
  positive, the queue is not empty and fewer than ``desc`` frames were taken,
  and only while the output has a free slot. It then reports the bytes and
  frames taken and why it stopped. Dones come in grant order, one per grant and
  at most one per cycle. A done follows its grant's end by one cycle unless the
  dones of earlier grants are still waiting in the done FIFO, so several grants
  that end in one cycle report in the cycles after.

  A grant with ``cont`` set ignores its own ``credit`` and ``desc`` and takes
  the credit and descriptor count that the previous grant of the output left at
  its end. A grant with a non-zero ``cap`` also stops once its own bytes reach
  the cap, and passes on the credit it left like any other grant. The cap is
  the grant's alone and is never passed on. A zero ``cap`` sets no limit, as on
  every TX grant. A continuing grant whose inherited credit is not positive or whose
  count is zero ends with no frame (``GRANT_CREDIT`` or ``GRANT_DESC``), as does
  any grant whose queue is empty when it becomes active (``GRANT_EMPTY``). An
  enqueue is seen by this test from the cycle after its handshake. A grant that
  ends with no frame passes on the credit and count that it would have used,
  its own when ``cont`` is clear. When several reasons hold for a grant with no
  frame, the first of these is reported: ``GRANT_WITHDRAWN``, ``GRANT_ABORT`` or
  ``GRANT_PAUSED``, ``GRANT_EMPTY``, ``GRANT_DESC``, ``GRANT_CREDIT``. Every done
  carries the ``turn`` of its grant.

  .. list-table::
     :header-rows: 1

     * - Done reason
       - The grant ended because
     * - ``GRANT_CREDIT``
       - the credit left or its own cap left was not positive after its last
         frame, or the credit was not positive when it became active
     * - ``GRANT_EMPTY``
       - its queue held no frame
     * - ``GRANT_DESC``
       - no descriptor was left
     * - ``GRANT_ABORT``
       - ``func_stop`` of its function or a flush of its queue
     * - ``GRANT_WITHDRAWN``
       - a withdraw named its turn before it had taken a frame (no frame,
         no bytes)
     * - ``GRANT_PAUSED``
       - ``pause`` of its class

  The host scheduler keeps up to eight grants outstanding, one per slot of the
  grant engine, and issues the class grants of one function turn back to back. The first grant issued while no
  grant of the turn is in flight carries the function's credit and descriptor
  count, and every later one continues. A weighted class whose deficit is
  below the credit (as of the last done, an upper bound while grants are in
  flight) carries its deficit as the cap, so it takes ``min(C[f], D[q])`` and
  the grants behind it go on with the credit it left.

  Picks run ahead of the dones as if every grant in flight ends on its cap or
  runs its queue empty, so each pick moves the DWRR pointer past its class. A
  done that took frames and spent the credit or the descriptors sets the
  pointer from its own outcome: on its class with deficit left, past it
  otherwise, and for a strict class back to where its pick found the pointer.
  No further grant of the turn is issued then, and those already queued end
  with no frame and leave the pointer alone. This does not hold for a function
  in FLR, whose grants can still take frames committed before ``func_stop``
  while its entry reads zero credit. A done with ``GRANT_ABORT`` counts as one
  that ran its queue empty. The first withdrawn done of a kept turn sets the
  pointer back to where its pick found it, because the withdrawn classes were
  not served. A pick ahead of the dones can give a class its quantum before
  the turn is known to reach it, so the quantum reaches the class deficit only
  with the done of a grant that took a frame.

  Each class is granted once per round. The visit goes to the first weighted
  class at or after the pointer that is backlogged or granted in the round, and
  a granted class found first ends the round, because its deficit and queue
  are known only from its done. Every weighted class that the visit skips
  restarts from a zero deficit. A new round starts when every grant of the
  turn is done and ``q_nonempty`` has settled, or earlier after a capped grant
  as below. A class whose deficit would
  still not be positive after its quantum is passed over, or served alone, only
  then too, because whether it is the only backlogged class depends on the
  grants in flight. A turn with nothing left to grant is closed while its last
  grants run, and the next turn, of another function, can start in the same
  cycle. A capped grant in flight, or one that stopped on its cap with credit
  left, holds the close of a turn whose credit is not spent, since its queue is
  then still backlogged and the next round serves it. Once no capped grant is
  in flight and the flags have settled, that next round starts behind the
  grants still in flight, which count as granted in it, so the class left
  backlogged is granted again at once and the turn can close while the grants
  ahead of it run. That grant takes a frame only if they leave credit.

  Frames can arrive after the close, so a closed turn can end its last grant
  with credit left while its function can still send. A done that leaves
  credit and a descriptor (the count less the done's frames is not zero), of
  a function that is enabled and not in FLR, marks its entry, which then
  does not retire before the fourth cycle after the done. A queue that the
  done ran empty can still read as backlogged for two cycles, and one that a
  frame refilled in the cycle of the done reads so throughout, so only the
  flags of the third cycle tell them apart. Each entry samples into a flop
  whether its function is eligible (a queue not empty, a descriptor left,
  enabled and not in FLR), and the retirement reads that flop, which holds
  the flags of the cycle before. A marked entry that retires with it set is not written back.
  It waits until the turn being picked ends and then takes the place of the
  next turn from the queue, with no new decision or charge, takes a new turn
  number with its next grant and ends as any other turn. A turn that ends while picked has read
  the settled flags itself and clears the mark. While marked or waiting, the
  entry counts as unfinished for naming and is already kept, but gives
  ``vserve`` only once it is picked again, so the service times take no input
  from it. Every other entry that ends with credit left found its function
  unable to send, and its write-back clears the positive credit. A named turn
  that was kept goes on in the same way, so the withdraw clears no credit,
  and a refunded one retires without the wait.

  A class is granted only while its queue is not empty at the pick, and the
  turn engine waits two cycles after a done of the turn before it reads
  ``q_nonempty`` again, so a class that a grant in flight may empty is not
  granted twice.

``pcie_credit[o]`` (scheduler output) and ``pcie_take[o]`` (pulse)
  Host credit in cells, registered. The grant engine commits a frame only when
  its cells fit ``pcie_credit[o]``, and takes them in the same cycle. The
  grant waits, without ending, until they fit.

``deq`` (handshake, ``qm_deq_t``) and ``slot_free[o]`` (pulse)
  One PD per cycle at most. A PD for output ``o`` is sent only against a slot
  credit, of which there are ``egress_frames`` per output. A slot returns when
  the frame's last beat leaves the host link. PDs with ``discard`` need no slot.

``flush_room`` (read engine output, level)
  The queue manager reads a flushed PD only while it is high, and it never has
  more than three flushed PDs read and not yet handed over. A flushed PD is
  then always taken in the cycle it is offered, so it never holds the ``deq``
  port against the frames of other outputs.

Read engine and host schedulers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pcie_refund`` (pulse, ``pcie_refund_host``, ``pcie_refund_cells``)
  The cells of a PD that a read context discarded, registered one cycle after
  the discard handshake, at most one per cycle over all outputs. The top level
  routes it to the host scheduler of ``pcie_refund_host``, which adds it to its
  PCIe credit together with a return from the DMA engine in the same cycle. On
  TX the same pulse returns the cells to the budget of port
  ``pcie_refund_host`` (see ``pcie_credit[p]`` under Transmit contracts).

``link_discard[h]`` (pulse, ``link_discard_qid[h]``, ``link_discard_len[h]``)
  The queue and length of a PD that a read context discarded while its host
  link was in drop mode, registered like ``pcie_refund``, when the PD's
  function is not in the read engine's ``flr``. The top routes it to the host
  scheduler of ``h`` as ``desc_refund`` with the queue's function, which adds
  one descriptor to that function's count in the cycle after, and to the
  statistics as a watchdog drop of the queue. The TX read engine ties
  ``link_drop`` low and leaves these outputs open.

Read engine and accounts
~~~~~~~~~~~~~~~~~~~~~~~~

``rel`` (pulse, ``acct_copy_t``)
  A copy's charges, released when its last beat has left the host link, or
  when it has been discarded. A discarded unicast copy from the SHARED pool is
  released before the walker has freed its chain, and one from the MIN pool or
  with a headroom charge after the walker reports its chain freed. Cells are still freed as they are read, so the
  accounts also cover frames waiting in a host's output.

``hr_rel`` (pulse, ``acct_hr_t``)
  A frame's headroom charge, released when its cells are freed: for a unicast
  frame when its last cell is read or the walker has freed its discarded
  chain, and for a
  replicated frame at the copy count response that completes the count, with
  ``rep`` set. A frame waiting in a host's output no longer holds headroom.
  The returns pass through ``hum_pfc_wdog``, which sends early the return of
  a frame held by a stopped link and drops that frame's own return later. The
  top passes its returns with ``rep`` clear to the accounts and every return
  to admission, which takes those with ``rep`` set.

``stall`` (pulse, ``acct_hr_t``) and ``rel_stall_out`` (level with ``rel``)
  While its link is in drop mode, a context takes the lossless occupancy of
  each MIN or SHARED frame it holds out once: the frame it has begun to read
  and every link entry whose last beat has not yet been taken. It asks for
  the oldest such frame first, the entries ahead of the frame being read,
  and the requests of the contexts go out one per cycle, lowest host first,
  registered. The accounts lower ``lossless_used`` of the pair by the frame's
  cells and touch no pool count. The context reads no last cell while the
  request of the frame being read waits, so that frame's link entry is
  written with the mark. A waiting entry whose request is taken before its
  last beat leaves sets its mark then, before its retire, and its release
  carries ``rel_stall_out``, which keeps it out of ``lossless_used``. An
  entry whose last beat leaves first is no longer asked for and is released
  as usual, so its cells leave ``lossless_used`` once either way.

Registers
~~~~~~~~~

``hum_csr`` drives the active configurations ``rx_cfg_t`` and ``tx_cfg_t``. A
commit copies the shadow tables into both in one cycle, once every consumer
has raised its ``commit_ack`` at a decision boundary, and pulses
``cfg_commit`` in that cycle. The acknowledge bits are admission (0), the host
schedulers (1 to 4), PFC and watchdog (5), the TX fetch scheduler (6) and the
TX port schedulers (7). The top ties unused bits high. The shadow tables are
driven out too (``cfg_shadow``, ``tx_cfg_shadow``), so that the host schedulers
can divide new weights before they acknowledge.

The register block is built from four parts, which share the register selects
of ``hum_csr_pkg``:

* ``hum_csr_decode`` decodes the address, checks the access, muxes the read
  data, drives the APB response and forwards the statistics window.
* ``hum_csr_shadow`` holds the shadow and active tables and runs the commit.
* ``hum_csr_events`` holds the interrupt status and enable and the global event
  counters.
* ``hum_csr_flr`` holds the FLR control and status registers.

``tx_err_valid[1:0]`` (pulses)
  A bad doorbell (bit 0) and a bad fetched frame (bit 1), counted in
  ``CNT_TX_ERROR``. Both can come in one cycle. ``hum_tx_path`` gives the
  function, class and length of the bad fetched frame with bit 1
  (``drop_func``, ``drop_class``, ``drop_len``) for the statistics.

``wdog_link_drop[h]`` (level)
  The output of host link ``h`` is in watchdog drop mode, shown in
  ``WDOG_STATUS.LINK_DROP``.

Statistics
~~~~~~~~~~

``hum_stats`` keeps the per-queue counters in 1R1W RAMs, each behind its own
read-modify-write pipeline (``hum_stats_rmw``). An entry holds the 64-bit
counters that one event moves together, so one event is one read and one write
of one entry. Admission has two RAMs, split by event kind, because one entry of
all four counters (256 bits) put too large a fanout on the registered read
address that selects among the register file tiles.

.. list-table::
   :header-rows: 1

   * - Source
     - Entries (large, small)
     - Counters in an entry
   * - Admission (``rx_ev``), lossy and watchdog drops
     - 2,080, 136
     - ``STAT[2]``, ``STAT[4]``
   * - Admission, lossless drops and marks
     - 2,080, 136
     - ``STAT[3]``, ``STAT[5]``
   * - Host link ``h``
     - 520, 68 (the host's queues)
     - ``STAT[0]``, ``STAT[1]``
   * - Port ``p``
     - 2,080, 136
     - port ``p``'s copies of ``STAT[6]``, ``STAT[7]``
   * - TX ingress
     - 2,080, 136
     - ``STAT[8]``
   * - Host link ``h`` in drop mode (``link_discard``)
     - 520, 68 (the host's queues)
     - the link's copy of ``STAT[4]``

The events are registered once at the input. The pipeline then reads the
entry (stage 0), registers the data that returns (stage 1), adds the event
(stage 2) and writes the entry back (stage 3). The read data is registered
first because the select among the register file tiles of a 2,080-entry RAM
drives every bit of the entry. Stage 2 takes its base from the newest of the
entries in stage 3 (written at the end of that cycle), stage 4 and stage 5
(written at the edge that took the read) that has its address. The addresses
are compared in stage 1, so that stage 2 is a three-way select and the add. The
ASAP7
register file does not say what a read returns at such an edge, so nothing
relies on it. A source can therefore count on one entry in every cycle. Two
ports counting one queue in the same cycle use two RAMs.

A window access becomes one operation in the slot of its source, taken in a
cycle with no event of that source. The operation adds nothing, returns the
counter from stage 3, and for a write replaces the bytes of the counter before
the write-back. The window's own registers, the latch and the pause-time
counters answer in the cycle after the request. A counter kept in two copies
(a TX counter on every port, and ``STAT[4]`` at admission and at the host
link) is read from every copy and summed, and a write then writes the first
copy with the new total and clears the others in a second pass. Link discards
are not held, because a link in drop mode discards only the frames it already
holds.

After 8 cycles of waiting the access raises a hold to its source (``adm_hold``,
``host_hold_next``, ``port_hold_next``, ``drop_hold``). Admission treats a hold
like a commit request and issues no decision in that cycle, which empties its event
slot eight cycles later. The hold pulses once per 8 cycles of waiting, so it
costs admission at most one slot in 8 while software reads. The output
adapters keep a last beat that is not yet offered off the link while the hold
is high, and never lower ``tvalid`` once raised. TX ingress keeps the last
beat of a frame in its skid buffer. The worst case we measured in the unit
testbench with every source counting in every cycle is 31 cycles from the
first access cycle to the response, for a TX write.

Synthesized on its own onto the ASAP7 cells of the slow corner and timed
register to register at 2,780 ps (``make synth``), ``hum_stats`` has 100 ps of
slack after fanout buffering in the large build and 336 ps in the small one.
Before the admission split, the registered read data and the early address
compare, the large build missed by 259 ps. With the pause-time pipelines and the link
copies of ``STAT[4]``, the small build has 107 ps of slack after buffering
(457 ps before), on the pair counters' increment. The large build has not been
run again with them.

``XOFF_TIME`` and ``PAUSE_TIME`` are 32 flop counters in the large build,
because every pair can count in every cycle and software reads them at any
time.

``hum_stats`` takes these inputs besides the event sources:

.. list-table::
   :header-rows: 1

   * - Input
     - From
     - Use
   * - ``rx_nonempty``, ``tx_nonempty``
     - the RX and TX queue managers' non-empty bitmaps
     - pause time per queue
   * - ``tx_func_port``
     - active ``TX_FUNC.PORT`` of every function
     - the pair a TX queue follows
   * - ``link_discard_valid[h]``, ``link_discard_qid[h]``, ``link_discard_len[h]``
     - the unit that discards the frames of a host link in drop mode, at most
       one per host and cycle
     - the link's copy of ``STAT[4]`` (the length is not counted)

``hum_stats_pause`` keeps ``STAT[9]`` (RX) and ``STAT[10]`` (TX), one instance
per direction. Each pair has a free-running 64-bit count in flops. The RX
instance has one pair per class (``xoff_req`` ORed over the ports), and the TX
instance one per port and class (``pause_rx``). The unit keeps a copy of the
queue manager's non-empty bitmap from the cycle before, and the set and cleared
bits of the difference are the queues that turned non-empty and empty. The
queue manager sets at most one bit (an enqueue) and clears at most one (a
dequeue or flush) per cycle, so each vector is one-hot, an assertion checks
it, and the queue number is an OR tree per bit with no search. Both changes of
a cycle are taken in the same cycle, each on its own RAM port, so there is no
transition FIFO and no change is ever dropped or merged.

.. list-table::
   :header-rows: 1

   * - RAM (1R1W, one entry per queue)
     - Written by
     - Read by
   * - start, falls' copy (pair and pair count)
     - turn non-empty
     - turn empty
   * - start, accesses' copy
     - turn non-empty
     - window access
   * - counter, falls' copy
     - turn empty
     - turn empty
   * - counter, accesses' copy
     - turn empty
     - window access
   * - offset
     - window write
     - window access

A change seen in cycle ``t`` reads the RAMs in ``t + 1`` (stage E), registers
the read data (D), takes the difference against the pair counts captured in
stage E (X) and adds it to the counter (A). The sum is registered in a
three-entry write history and written to both copies from there in
``t + 5``, so no adder drives the write data of the RAM tiles. The pair counts
run one cycle behind the levels, so stage E sees the count of the cycles
before ``t``. A counter read in stage E misses the sums of the four
operations ahead of it. Stage X takes the older three from the history, and
stage A takes the newest from the history entry written at its own edge, so
that stage A is a two-way select and a carry-select add. A queue can turn
empty again two cycles after it did, so every entry is needed.
A start written in ``t + 1`` is read by a change of ``t + 1`` in ``t + 2``, so
the start needs no forwarding.

A window access enters in the cycle it is accepted, as if it were a change of
that cycle, with the queue's bit from the cycle before, and runs two stages
more: A2 adds counter, offset and running difference, and R answers. A write
never touches the counter. It moves the offset by the difference between the
value written and the value it replaces (stage R), so the counter keeps a
single writer and an access never waits for a change or holds a source. The
offset is read in stage E and written in stage R, and accesses come one at a
time, so it needs no forwarding. The merged value of a write is registered
after stage R, and the new offset is computed from it and written two cycles
after stage R. The response leaves ``hum_stats`` seven cycles after
acceptance. Each RAM has its own clearing sweep of one entry per cycle after
``rst_n``, 2,080 cycles in the large build, and ``init_done`` is their AND.
The pause-time sweep clears the counters and offsets. The starts are written
before they are read, at the first change of each queue.

PFC and watchdog
~~~~~~~~~~~~~~~~

``hum_pfc_wdog`` compares ``lossless_used`` and ``port_hr_used`` from the RX
accounts with the thresholds every cycle, treats ``rep_hr_charged`` from
admission like headroom, and registers ``xoff_req``, so a charge shows one
cycle and a release two cycles after the edge that takes it.
``rep_xoff[p][c]`` from the replication queue is ORed in for lossless pairs.
It acknowledges a commit in the cycle after the request.

The watchdog keeps three flags per queue in flops (dequeued, seen empty, in
drop mode), because events set them in any cycle, and a 2-bit count of the
queue's charged frames for the same reason. A run counter per port and
priority gives the cycles for which XOFF has been held. The stalled-tick or
drop-mode count of each queue (8 bits) is in a 1R1W RAM that only the sweep
reads and writes. The sweep reads queue ``q`` when the tick count equals ``q``
and writes it back one cycle later, so a read never meets a write to its own
address.

``deq`` (observed, ``qm_deq_t``)
  A handshake of the queue manager's dequeue port whose PD is not a discard is
  a dequeue of ``qid``.

``enq`` (observed, ``qm_enq_t``)
  A handshake of the queue manager's enqueue port whose PD has ``pool`` other
  than MIN or ``hr_frame`` set adds a charged frame to ``qid``. Such a PD
  leaving on ``deq``, as a dequeue or a flush discard, takes one away. The
  count sticks at 3 and is cleared in every cycle in which ``q_nonempty[q]``
  is low, unless a charged enqueue of ``q`` is registered in that cycle.
  ``q_nonempty`` rises two cycles after the enqueue handshake, so the
  enqueue is counted first. The sweep samples whether the count is non-zero.

``q_nonempty`` (queue manager output)
  Sampled by the sweep and by the flush scan.

``flush`` (handshake, ``flush_qid``) and ``flush_done`` (pulse, ``flush_done_qid``)
  A scan pointer walks the queues one per cycle and requests a flush of any
  queue that holds frames and is in drop mode or belongs to a host whose
  link is in drop mode. One flush is outstanding at a time,
  and the next is requested after its done. A hit is offered only if its
  queue or link is still in drop mode in the cycle of the offer.

  ``link_hold[h]`` (to ``hum_pfc_link``) is high while a flush of a queue of
  host ``h`` that is not in its own drop mode is offered or running, while the
  scan hits such a queue, and during the scan pass in which that happened and
  the whole pass after it (two flops per host, turned over when the pointer
  wraps). A link due to leave drop mode at a tick end waits while it is high
  and leaves in the first cycle it is low, unless a stalled tick ends first.
  The assertion ``a_flush_allowed`` checks that an offered or running flush
  has its queue or link in drop mode.

  In the queue manager a requested flush goes ahead of grants. While
  ``flush_valid`` names a queue, no new grant of it is taken, and every grant
  of it gives the queue up in the next cycle with ``GRANT_ABORT``, the active
  one at its frame boundary and those waiting behind it with no frame, whether
  or not its output has a free slot or PCIe credit. The flush is therefore
  taken within ``outputs + 2`` cycles of its offer while no other flush runs
  (``a_flush_taken``). It takes every PD the queue holds at its start
  and those enqueued until it reaches the tail, and sends them to the release
  path with ``discard``. A frame already committed to an output is sent whole.

``wd_drop[q]`` (level, to admission and ``hum_flr``)
  Queue ``q`` is in drop mode. Admission refuses its copies as ``EV_DROP_WDOG``.
  A visit of a queue whose host link is in drop mode (sampled with the visit)
  writes a count of zero and does not enter drop mode, so the host is judged
  as one. A queue already in drop mode counts its recovery as usual.

``flr[f]`` (level, from ``hum_flr``)
  A flag per queue in flops records that the queue's function has been in FLR
  since the queue's last visit. Such a visit writes a count of zero and
  neither enters nor leaves drop mode. The flush scan ends drop mode of a
  queue whose function is in FLR once the queue is empty and no flush of it is
  outstanding, so the FLR does not wait for a visit, which can be a tick away.

``wd_enter``, ``wd_end`` (pulses), ``wd_last_qid``, ``wd_drop_count``
  Drop mode entries and exits for ``INT_STATUS``, and the fields of
  ``WDOG_STATUS``.

``out_stall[h]`` (level, from the top)
  ``m_host_tvalid & ~m_host_tready`` of each host link. Per host, one flop
  records that some cycle of the tick was not a stall, and a kept mask of
  ``egress_frames`` flops records the output entries whose ``hr_entries`` bit
  has been set in every cycle of the tick. The mask is set to all ones at
  each tick end and ANDed with ``hr_entries`` in every other cycle. A 25-bit
  refusal count goes up in each stall cycle and down in every other cycle,
  and is cleared at each tick end. The tick end (``tick_last``, the same
  cycle for every host) judges the tick stalled if the first flop is still
  clear with a stall in that cycle, or if the mask ANDed with that cycle's
  ``hr_entries`` is not zero and the count, with that cycle's step, is not
  negative, which means a stall in at least half of the tick's cycles. The
  count's step is folded into two compares of the registered count with
  constants (at least -1 with a stall, at least 1 without), so no adder is
  on the path to the drop flag. It counts the stalled ticks in a row and sets
  the output's drop flag at the limit. The flag falls at the first tick end
  that is not stalled. With the slot and return handling below, each host has
  four flags, the kept mask, the refusal count, an 8-bit tick count, a slot
  count and one kept return in flops, and no RAM.

``out_drop[h]``, ``link_drop[h]`` (levels, to the top)
  The same flag. Admission refuses every copy for a function of host ``h``
  while it is set, as ``EV_DROP_WDOG``, reading it at stage 1 with the queue's
  ``wd_drop``. ``out_drop`` goes to the RX read engine's ``link_drop``,
  which ORs it into the ``flr`` of every context ``h`` sees for the functions
  of host ``h``, so the context's FLR scan discards the host's PDs that have
  not started and its cursor loads none. The read engine keeps the real
  ``flr`` apart to tell link discards from FLR discards. ``link_drop`` goes to
  the statistics for ``WDOG_STATUS``.

``slot_free_in[h]`` (pulse, from the read engine) and ``slot_free_out[h]`` (pulse, to the queue manager)
  A discarded PD at the head of a stopped context pops at once and returns its
  slot, which would let the grant engine drain the host's queues into
  discards that no counter sees. While the output is in drop mode the
  watchdog keeps these slots in a count per host (at most ``egress_frames``),
  so the host's queues stall and the flush scan empties them. After drop mode
  the kept slots go back one per cycle, in cycles with no slot from the read
  engine.

``held_valid[h]``, ``held_hr[h]``, ``held_left[h]``, ``held_head[h]`` (from the RX read engine)
  The PD at the context's read index has started and holds a headroom charge,
  the headroom return that its last cell will bring (``acct_hr_t``, with
  ``rep`` set for a replicated copy), its cells not yet read (zero when no PD
  has started) and its head cell, which names a replicated frame across
  contexts. A PD holds a charge when it carries ``hr_frame``, or when it
  is a replicated copy that carries ``lossless`` and its frame is known to hold its replicated
  charge.

  Only the copy counter knows the latter. A context in link drop mode asks it
  once about a started replicated copy with ``lossless`` and no ``hr_frame``. The
  release unit sends the question as a copy end with a count of zero, ahead
  of other ends, and the counter writes the entry back unchanged and answers
  with its headroom flag. Every answer with the flag that does not complete
  a count, a question's or an end's, is registered and broadcast with its
  head cell (``charge_valid``, ``charge_head``), and the started copy with
  that head holds the charge from then until its last cell is read. The
  counter handles ends in order, so the ends counted before the question are
  in its answer, and later ones reach the broadcast.

``hr_entries[h]`` (from the RX read engine)
  One bit per PD queue entry of the context, set from the cycle after the
  push of a PD that carries ``hr_frame`` or ``lossless`` until the cycle
  after its last cell read or its discard. Admission sets ``lossless`` on
  every copy whose class is lossless on its port, unicast or replicated and
  in any pool, from the decision's ``lossless`` flag (a unicast copy carries
  it in its pending copy entry to the end of its frame). A MIN or SHARED copy
  holds ``lossless_used`` of its pair, and a replicated copy decided ahead of
  the copy that took the frame's replicated charge has no ``hr_frame`` but
  can be the frame's last copy, so the link must be judged on both. The
  early return follows ``held_valid``, which such a copy raises once the
  copy counter shows that its frame holds the charge. The bits are the context's own flops, so the watchdog
  judges them with no added cycle. An entry is always clear in the cycle it is
  filled (``a_hr_entry_filled``), so a frame that follows another in the same
  entry never continues its bit in the kept mask. The frame being read is
  among them whenever ``held_valid`` is set (``a_held_in_entries``).

``hr_in`` (pulse, from the read engine) and ``hr_out`` (pulse, to the accounts and admission)
  Headroom returns pass through the watchdog combinationally, so their timing
  is unchanged. When an output in drop mode reports a held unicast frame, the
  watchdog keeps its return, sends it in the next cycle in which ``hr_in`` is
  idle or dropped (lowest host first), and marks it as moved. When
  ``held_valid`` falls, which only the last cell read can cause, the moved
  return becomes owed, and the first ``hr_in`` equal to it (pair, cells and
  ``rep``) is dropped. A return of equal pair and size from another frame is
  interchangeable with it, so the accounts end the same whichever is dropped,
  and a return read before the frame ended is never taken for it. A host
  takes no new move while its previous one is moved, owed or unsent.

  A held replicated copy is moved like a unicast frame, except when another
  host holds a moved, owed or unsent return with ``rep`` set and the same head
  cell, when the owed table holds that head cell, or when a lower host moves
  the same frame in the same cycle. Copies of one frame on several stopped
  outputs therefore return its one charge once. Once the owed return is
  dropped, the frame's charge is back in its pair's count by the interchange
  argument, and another output still holding a copy may move it again. A head
  cell reused by a later frame while such a return is owed only delays that
  frame's move.

  An owed replicated return whose early return has been sent leaves its host
  for the owed table (``hosts`` entries, lowest host into the lowest free
  entry, one a cycle), so the host can move its next frame while the frame's
  last copy is held elsewhere. The table's entries are matched against
  ``hr_in`` with the hosts' owed returns, the hosts first, and a match frees
  its entry. Each host record and each table entry takes one of ``hosts``
  early slots, and a move needs a free slot, lower hosts first. A record
  waiting for the table holds a slot, so the table always has a free entry
  for it (``a_table_room``), and ``hr_early_cells`` stays within ``hosts``
  maximum frames (``a_early_bound``).

  The host links, the slots and the early returns are in ``hum_pfc_link``,
  which ``hum_pfc_wdog`` instantiates with its ``tick_last``.

``hr_early_cells`` (registered count, to admission)
  The cells of frames whose return went early and that are not yet free,
  which admission holds in the stall reserve. Per
  host a flag is set when the early return is sent, if the frame is still
  being read (unicast) or its return is still held (replicated), and it moves
  with the return into the owed table. A unicast
  frame counts ``held_left`` registered once, so with the sum's register a
  cell read in cycle ``t`` leaves the count in cycle ``t + 3``, when the cell
  buffer's free count has it. The flag falls when ``held_valid`` falls. A
  replicated frame counts its ``ncells`` until its owed return is dropped.
  The count rises two cycles after the send, in the cycle the accounts and
  admission's replicated count show the return. Returns that wait for an
  idle ``hr_in`` are bounded in the specification.

Receive host scheduler
~~~~~~~~~~~~~~~~~~~~~~

The scheduler of one host link is three units under ``hum_rx_host_sched``,
which itself keeps the configuration view, eligibility, descriptor counts and
PCIe credit.

* ``hum_rx_sched_wfq`` holds the tags, the finish array, residues, virtual
  times and charge tables, makes the decisions and keeps up to four decided
  turns in a queue.
* ``hum_rx_sched_turn`` takes turns from that queue, issues their class grants,
  keeps byte credits and DWRR deficits, numbers the turns and names them for
  a withdraw. Under it, ``hum_rx_sched_class`` chooses the class of each pick,
  ``hum_rx_sched_pend`` keeps the grants in flight and ``hum_rx_sched_rows``
  holds the function rows.
* ``hum_rx_sched_div`` is the shift-subtract divider of the charges.

Each decided turn carries a record (``sched_turn_t``) with its start and
finish tags and the residue before its charge. The turn engine keeps the record in the turn's
row entry until the entry retires.

**Function rows.** Byte credit, class deficits and class pointer of each
function form one row of a 1R1W RAM (``hum_ram_1r1w``). The RAM is read at the
address of the turn queue's head, and a turn starts only on the row read for
it in the previous cycle. The turn engine copies the row into one of nine
entries (the turn being picked and one for each of the eight grant slots), and picks and dones work on the entry, found through the slot that
each grant carries. An entry is written back once its turn is no longer picked
or waiting to go on and none of its grants is in flight, one per cycle. A done that spends the
credit, of a function not in FLR, marks the turn's grants still held as dead,
because they inherit no credit and take no frame, and their dones change
nothing. The entry then
retires without them, so the function's next turn waits only for the done
that spent the credit and not for one done a cycle of every grant picked
ahead. A turn does not start
while its function holds an entry, so a row is never in the RAM and in an
entry at once. A write-back in the cycle of the
head's read is forwarded,
because the register file's result for a read and write of one address in a
cycle is not defined. A flag per function makes a row read as zero after reset
and while an FLR holds the function. An entry whose function enters FLR is
dropped at its retirement instead of written back, so the flag stays set and a
done that reaches the entry after the FLR has completed changes nothing.

A class is granted once per round and nothing else writes its deficit until
its done, so the grant carries the deficit its pick gave it and the done writes
that less the bytes taken. A pick writes no deficit of a class it grants, so a
grant with no frame leaves the deficit as it was, unless its queue was flushed.

**Decision rate.** We keep one search in flight, because a search issued
before the previous winner is known returns the same winner. A search takes
the selector latency plus two cycles. Under load the rate comes from the
frames per turn instead: lightly loaded functions' queues deepen until a turn
takes enough frames, and the turn queue and the eight grant slots cover the
search time. A grant is issued only into a slot that the queue manager has
free, so it is accepted in the cycle it is offered.

**Tied functions.** The selector also returns its final mask, every candidate
at the minimum key. The functions tied with the winner are kept in ``tied_q``
and decided after it, one per cycle, from the round-robin pointer. Each is
decided while its next finish still equals the winner's (``tied_finish``) and
no other eligible function has a lower key in the current snapshot. A tied
function that fails this clears ``tied_q``, and so do a joiner's detect, a
withdraw, a refund, the take of a commit and a division. An FLR ends the tie
only when the function in FLR is the next one tied, because it is then not
eligible. The next tied function
and its key are found in the cycle before its decision and registered, from
the pointer that the load or the previous tied decision leaves, so the test
starts from flops and compares every key against one register. At a load
both pointers it can leave are searched, and the winner's eligibility picks
one late. The next search is launched two cycles after the last tied
decision, when its key has landed. At equal weights, functions that join at
the service virtual time have equal finish tags, so one search decides all of
them.

Tied decisions matter most when one function takes most of a host's frames.
That function wins only its weighted share of the decisions, while each of the
others' decisions carries a frame or two, so with one decision per search the
host falls far behind however early each turn starts. The functions that join
beside it tie at the service virtual time, and one search then decides them
all. Such a host still falls short of the line rate (see the test plan's
measurements).

**Keys.** The selector's key is the finish tag of each function's next turn,
``max(T, vserve)`` plus its charge and residue unit, less ``vserve``. Adding
the charge in the key path would put a subtract, a mux, an add and a second
subtract in one cycle, so the finish tags are kept in a register array
(``fin_q``) next to the tags. Each cycle ``fin_q`` takes every function's next
finish, computed in parallel from its own state, and ``vref`` takes ``vserve``.
The keys are ``fin_q - vref``, registered, so they are one snapshot of both.
A winner's own entry is written in its decision cycle with the finish of the
turn after next, the start plus twice the quotient plus the units that the
residue and twice the remainder reach (``floor((r + 2 rem) / w)``, at most
two). Its key is then ready when the next search is launched, two cycles after
the result. A function enters the search two cycles after it becomes
eligible, with the key of that cycle. Keys are never below zero, because every
start is at or above ``vserve``, and a difference that reads negative is
clamped to zero.

**Turn numbers.** A turn gets its number when its first grant is issued, from
a counter modulo 16, and keeps it in its entry until the entry retires. A turn
with no grant never takes a number. Every entry that has a number is being
picked, has grants in flight or is retiring, and there are at most nine, with
the grants marked dead of at most one retired turn ahead of them, so numbers
never repeat in flight. Each grant carries its turn's number and each done
must return it.

A closed turn that goes on gives up its number when its entry retires and
takes a new one with its next grant. Such a turn can wait and go on many times
while the turns between take numbers, so a number it kept would come round to
a new turn with the old one still in flight. The grant engine takes its grants
for a new turn, and a withdraw that names it again takes back those that have
not taken a frame. The turn is already kept and grants those classes again in
its next round.

**Virtual times.** ``vfin`` is the finish tag of the latest decision and is
the decision virtual time of the specification. ``vserve`` is the service
virtual time, the finish tag of the oldest turn that has not finished and is
not waiting as a named turn or to go on: the turn of the oldest grant in flight (for a
grant marked dead, in flight or on offer, from a copy of its retired turn's
tags), else the turn being picked, else the head of the turn queue, else the turn decided in
that cycle. ``vname`` is the start tag
of the same turn. Both hold while nothing is unfinished and while a withdraw is
pending. Tags of functions that are not eligible and are behind ``vname`` are
raised to it, and a function that has just become eligible has its tag raised
to ``vserve`` in the next cycle, so it starts at ``max(T, vserve)``. A
function's tag plus its next charge, without the raise to ``vserve``, is the
finish a joiner names from. The register ``below`` holds, for each function,
whether that finish (or, in the cycle the function is decided, the finish of
the turn after) lies below the ``vfin`` that the cycle leaves. It is compared
a cycle ahead against each value ``vfin`` can take, and the decision picks
one, so the compare stays off the path into the take. A function that stays
eligible keeps its tag, because
raising it each time a turn finishes would move its finish away and starve a
light function beside heavy ones. Tags of functions that are not
eligible and are behind ``vserve`` are raised to it, and a function that has
just become eligible starts at ``max(T, vserve)``. A function that stays
eligible keeps its tag, because raising it each time a turn finishes would
move its finish away and starve a light function beside heavy ones.

A joiner starts at the finish tag of the turn in service but names from its
start tag. Turns are served in finish order, so a weight-1 turn in service has
a start up to 2,048 bytes (in the units of weight 1) below the tags of heavier
functions that run beside it. A heavy function that joined at that start tag
began that far below a heavy peer that had left with its tag ahead, and the
pair missed the bound by a factor of four in ``join_leave_random``. Naming from
the finish tag instead would leave a turn that is granted and has not sent a
frame (one that waits for PCIe credit) out of the naming, and
``turn_ahead_granted_join`` then shows the weight-1 function sending 13,311
bytes before a weight-8 joiner. A joiner's own turn decided in its detect cycle
finishes above its naming finish and is taken back and decided again.

**Withdraw.** A *joiner* is an eligible function whose ``below`` bit is set
while some turn is unfinished. The detect takes the lowest-numbered
joiner and registers its tag and next charge. In the next cycle its naming
finish, ``max(T, vname)`` plus the charge (``T`` plus the charge if it was
already eligible), is registered as ``join_finish``. Grant issue and turn
starts hold from the cycle after the detect, and once ``join_finish`` is
registered and no grant is on offer the scheduler names, in one cycle, every
turn decided and not finished whose finish tag is above ``join_finish``. In the
naming cycle:

* named turns still in the turn queue are dropped and the kept ones packed to
  its head, and each function with one gets back the tag and residue of its
  oldest, unless the record is marked by an FLR,
* the turn being picked stops issuing grants, and if it has issued none it is
  dropped,
* each named entry is flagged, and the numbers of named turns that issued a
  grant are registered into ``withdraw_turns``, which is high for the next
  cycle only,
* ``vfin`` takes ``join_finish``, and the round-robin pointer moves to the
  joiner, and
* a search in flight is marked void.

A named entry stays flagged until a done of its turn comes back other than
``GRANT_WITHDRAWN``. That done keeps the turn: the flag clears, a turn being
picked picks again from where it stopped, and the entry is later written back
like any other, positive credit included. While the flag is set the function
is masked from the decisions, the entry does not give ``vserve``, and the turn
being picked issues nothing and does not end. Once a flagged turn being picked
has no grant in flight, every done of it came back withdrawn, and it is
dropped. A flagged entry that retires is refunded: the tag and residue go back
to the record, and the entry is dropped, so the row RAM keeps the credit,
deficits and class pointer from before the turn. No decision is charged on a
tag that a refund will still rewind. Decisions resume three cycles after the
naming cycle, once ``fin_q`` and the keys follow the refunded tags.

**Search window.** A function that becomes eligible while a search runs is
not among its candidates. The scheduler keeps the candidates of the search in
flight and ORs every eligible vector into a second register until the result.
A result is dropped uncharged, and searched again, when any function that is
eligible now or was during the search, and was not a candidate, has a key
below the winner's key. Both keys are read in the result cycle from the same
snapshot. A joiner whose next turn finishes below a decision pushed just
before it became eligible is found by the detect in the next cycle, before the
turn engine can issue that turn's first grant.

**FLR mark.** Each turn record in the queue and each entry of the turn engine
carries a flag set while its function is in FLR, and a turn popped from a
marked record, or popped while its function is in FLR, starts marked. A marked
turn that is refunded gives back no tag or residue, and its entry is never
written back, so the function's next tenant starts from ``vserve`` and a zero
row, as the FLR left them. The refund of a record in the cycle its function
enters FLR gives nothing back either.

We name by finish tag alone. With start-tag keys, a refunded turn of a
weight-1 function that started at the joiner's tag won again right after the
joiner's first turn. With finish-tag keys, a weight-8 joiner's eight turns go
first, and the same rule decides naming, the search window and selection, so a
refund never leaves a turn that the next search would pick ahead of the joiner.
A named turn can start below the joiner, which is why a kept one stays in the
``vserve`` computation once its done has kept it.

**Weight commit.** The charge tables are kept twice, for the active and for
the shadow weights. The divider works through every function whose shadow
charge does not match its shadow weight, and ``commit_ack`` is high while a
commit is requested and none is left. The commit is taken in the cycle after
``cfg_commit``, from a register of it (``commit_q``). That cycle copies each
shadow charge whose weight is the new active weight into the active table,
and clears the residue of each function whose divisor changed. A turn record also keeps the divisor its residue counts
in, and a refund of a record whose divisor a commit has since replaced
restarts the residue from zero, as the commit did for the live residue. The
residue is therefore never read in units of an old weight. What is dropped is
less than one unit of ``2^-4`` per commit, where the plan would scale it to the
new weight. An active entry whose divisor does not match its
active weight, as after reset, is divided again and written straight into the
active table. Decisions never wait on the divider.

The weight ports and ``cfg_commit`` reach only registers. The compares read
the registered copies of the active and shadow weights, and the registered
active copy is the weight in force in every cycle, because the active weights
change only at a commit and the take comes one cycle after they change. In
the ``cfg_commit`` cycle the old weights and charges therefore still hold
together. A shadow weight is seen by the divider and by ``commit_ack`` one
cycle after it is written, which the register block covers, because a commit
request is written in a later access than the weights. In the taking cycle
the shadow charges are still those of the copied weights, since a division
that lands there writes them only at its end.

**Descriptor returns.** A return from ``rx_desc_valid`` is checked against
the build's ``functions`` and the host's range of functions, decoded to a
local function and registered before it is added, so the port drives only the
compares. The count therefore moves one cycle after the pulse. The FLR bits
are registered beside it, so a return made while its function was in FLR is
dropped even when the FLR has ended by the time the return is added.

In the cycle in which a function's divisor changes, by the take of a commit or
by such a division, its tag is raised to ``vfin`` less its new quotient when it
is eligible and was in the cycle before, lies below that, and its
``below`` bit is clear (a joiner is left for the withdraw). The refund of a record whose divisor
differs from the function's new divisor is raised the same way, against
``join_finish`` in the naming cycle. A change of divisor also voids the search
in flight, drops a result in that cycle and blocks launches for two more
cycles, as a naming does, because the keys in flight hold the old tags and
charges. A commit therefore costs one search, not a stop.

A function that becomes eligible takes ``vserve`` as it will be after that
cycle (``vserve_next``), so a move of ``vserve`` in the same cycle cannot
leave its tag up to one charge of another function behind.

Contracts added with the lossless and transmit paths
----------------------------------------------------

These contracts are shared by units that are built side by side. Each unit's
own section gives the detail.

``withdraw_turns[o]`` (queue manager input, ``TURNS`` bits, pulse)
  Names turns of output ``o`` to take back. Every grant carries the number of
  its turn (``grant.turn``), and numbers are distinct among the turns in flight
  on one output. The scheduler drives the mask from a flop and never names the
  turn of the grant it offers in the same cycle, nor issues a further grant of a
  named turn. A nonzero mask is one withdraw, one cycle long.

  The grant engine keeps a started bit per turn number, set when a frame of
  the turn commits. A grant whose number differs from the grant taken before
  it starts a new turn and clears its number's bit, so a new turn must take a
  number other than that of the turn before it. A withdraw takes back whole
  turns. Each grant of a named turn whose bit is clear at the end of the
  withdraw cycle ends with reason ``GRANT_WITHDRAWN``, no bytes and no frames,
  and each grant of a named turn with a frame committed up to that point,
  the withdraw cycle included, goes on as if the turn had not been named. A
  grant that has already ended, its result still waiting in the done FIFO,
  keeps the reason it ended with.

  The decision is taken in the cycle after the withdraw, from the started bits,
  which by then hold the frame committed in the withdraw cycle. In the withdraw
  cycle itself a grant of a named turn whose bit is clear neither reads a PD
  nor ends, so no frame of a withdrawn turn commits after the withdraw cycle.
  The frame committed in cycle ``t`` was read in ``t - 1``, so a withdraw in
  the cycle of a turn's first read withdraws the turn, and one in the cycle of
  its first commit keeps it. A kept turn whose read was held back loses that
  cycle. Dones come in grant order, withdrawn or not, and a withdrawn grant
  passes no credit on, so the grant after it sees the credit from before it.
  The three cases (withdraw in the cycle of the turn's first commit, one cycle
  before it and one cycle after it) are the cover properties
  ``c_withdraw_first_deq_same``, ``_before`` and ``_after`` of the grant
  engine, and the unit test ``test_withdraw_whole_turn`` checks each against
  the testbench model.

``pause[o][c]`` (queue manager input, level)
  Received PFC on the transmit side, tied low on the receive side. No frame of a
  paused class commits from the cycle after ``pause`` is high, so an active
  grant of that class ends at that frame boundary with ``GRANT_PAUSED``, and a
  grant of a paused class that becomes active ends with no frame. A frame
  already committed is always sent whole. The turn's next class continues with
  the credit left.

``func_stop[f]`` (queue manager input, level)
  Function-level reset. The function of a queue is ``qid >> log2(classes)``.
  From the cycle after ``func_stop[f]`` is high, no frame of ``f`` commits, and
  its grants end at their next frame boundary with ``GRANT_ABORT``.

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

Transmit fetch path
-------------------

.. code-block:: text

   s_db --> tx_fetch_sched --m_fetch--> DMA engine --s_txd--> tx_ingress --enq--> queue_mgr (TX)
              |  |   |  ^                                       ^  |  |
              |  |   |  +--fetch_ok-- tx_tokens <--tok_drop-----|--+  +--wr/rcl_in/rsv_ret--> cell_buffer (TX)
              |  |   +--ofs (outstanding fetches, in order)-----+  |
              |  +--rsv--> tx_acct <--rel (read engine)            |
              |             ^  +--accounts, freed-->fetch_sched    |
              |             +--drop--------------------------------+
              +--cb_rsv--> cell_buffer (TX), cb_avail back

The fetch scheduler takes one doorbell and issues one fetch per cycle. It
reserves the frame's cells in the TX accounts and in the TX cell buffer in the
cycle it issues, so TX ingress always finds its cells. TX ingress writes the
fetched frame and enqueues it, or drops it and gives everything back.

Fetch scheduler
~~~~~~~~~~~~~~~

Doorbells are registered and checked in the next cycle. A doorbell that passes
is written into the FIFO of its queue. Each queue keeps a count and a head
slot in flops. The entries (length and handle) sit in a 1R1W RAM of
``queues x 4``, and a second 1R1W RAM holds each entry's cell count. The head
entry's cell count is kept in flops with a head-valid bit per queue. A pop
reads the popped entry for the fetch and, in the same cycle, the next entry's
cell count from the second RAM, so a popped queue has a valid head again two
cycles later. A push in the same cycle as the pop that empties the queue
supplies the new head directly.

A decision takes three stages.

#. **Pick.** A function is a candidate when it may fetch (enabled, not in
   FLR, ``fetch_ok``) and one of its queues is ready: its head is valid, its
   over-cap flag is clear, and no other queue holds the claim on its (port,
   class) cap. A claimant is ready once its claimed cells fit under the cap.
   A disabled or stopped function is a candidate while it holds a doorbell.
   A round-robin find-first over functions picks one per cycle.
#. **Row read.** The picked function's head cell counts, claimant flags and
   class pointer are registered, with the room that each class's head leaves
   under the quota, the class cap and the (port, class) cap. The accounts show
   a reservation two cycles after its issue, so the room takes off the issue
   of the previous cycle.
#. **Evaluate.** The stage takes off the issue of its own previous cycle and
   masks the queue popped then. A find-first from the function's class
   pointer picks among the classes whose room is not negative. The chosen
   frame issues when it also fits the pool and ``cb_avail`` and the fetch
   outputs and credit return have room. Otherwise the stage holds, with the
   forwarded issue folded into the held row, and the earlier stages wait.

The evaluation also maintains the flags that keep the pick from choosing
queues that cannot go. A class that fails its quota or class cap sets the
queue's over-cap flag, which clears when a release of the function reaches the
accounts (the ``freed`` pulse), when the head changes or at a commit. A class
that fits its function but not its (port, class) cap claims that cap if it is
free. The claim ends when the claimant issues, when its function is stopped
and when the claimant is found over its quota or class cap. A commit clears
every claim. No search runs over a RAM: the candidate bits are flops, and each
cycle needs one find-first over functions and one over classes.

The doorbell checks and both credit return FIFOs sit in
``hum_tx_fetch_sched_check``, the doorbell FIFOs in
``hum_tx_fetch_sched_db``, and the pick and row read stages, with the class
pointers, in ``hum_tx_fetch_sched_pick``. The evaluation, the over-cap flags
and the reservation stay in ``hum_tx_fetch_sched``.

The claims sit in ``hum_tx_fetch_sched_claim``, one per (port, class) cap with
its owner and the owner's head cells. An ended claim is not cleared. It stays
set with no owner, which keeps every fetch against the cap held, and it is
handed on in three cycles, one cap at a time:

#. A find-first over the caps with a claim to hand on picks one.
#. The room left under that cap is read from the accounts and registered as a
   full flag, a flag for room beyond any frame, and a 7-bit cell count.
#. A find-first over functions, from the one after the last owner, picks the
   first function bound to the port whose head on that class is valid, is not
   flagged over cap, does not fit the room, and whose function may fetch. The
   last owner itself is left out. The new owner's flag and head cells are
   written, or the claim is cleared when no function qualifies.

No fetch against the cap issues while the claim is handed on, so the room read
in the second cycle already holds the last owner's reservation. A release that
lands later only leaves more room than was read. A queue that waits behind a standing claim is never picked and
never evaluated, and the hand-on is what lets it claim before queues whose
heads fit take the cells freed under the claim. Over-cap flags are only set by
an evaluation, so a new owner is a candidate once before its claim fits. If
its evaluation finds the head over its quota or class cap, the claim is handed
on at once instead of blocking the cap until the room for that head is free.

A function that is disabled or in FLR drains one doorbell per evaluation
without a fetch and returns its credit. Issued fetches and discards return
credits through two small FIFOs that alternate onto ``m_dbc``. Each issued
fetch is pushed, one cycle after its decision, into the fetch command FIFO
towards ``m_fetch`` and into the outstanding-fetch queue towards TX ingress.
Both sit in ``hum_tx_fetch_sched_out`` with the void marks of the ``ofs``
contract.

A commit is taken at any cycle, so ``commit_ack`` follows ``commit_req`` by one
cycle. The row read uses the configuration of its cycle, so the evaluation in
the cycle after ``cfg_commit`` is dropped, and over-cap flags and claims are
cleared with ``cfg_commit``.

A rate-limited function (``TX_RATE.RATE`` not zero) is not fetched in the two
cycles after its last fetch. The token unit then has seen the ``fetched``
pulse of that fetch in ``fetch_ok`` even when ``fetch_ok`` is registered, so the
function overshoots its tokens by one frame at most.

.. list-table:: Fetch scheduler sizes
   :header-rows: 1

   * - Item
     - Size
   * - Doorbell entry RAM
     - ``queues x 4`` of 30 bits, 1R1W
   * - Doorbell cell-count RAM
     - ``queues x 4`` of 7 bits, 1R1W
   * - Outstanding-fetch queue
     - 256 fetches, 1R1W RAM with a 3-entry output buffer
   * - Fetch command FIFO
     - 4 entries
   * - Per-queue flops
     - count, head slot, head cells, head valid, over-cap, claimant
   * - Per-cap claim flops
     - valid, handed on, new owner not yet evaluated, owner, owner's head cells
   * - Claim hand-on
     - 3 cycles, one cap at a time
   * - Decision latency
     - doorbell handshake to the earliest decision 4 cycles, decision to
       ``m_fetch_valid`` 2 cycles

TX accounts
~~~~~~~~~~~

``hum_tx_acct`` keeps the cells reserved per function, per queue (which is the
class cap account of a function), per (port, class) and in the pool, all in
flops. Its three inputs (reservation, read-side release and ingress drop) are
registered, and each account array is then written at up to three entries
with the net change of every operation that hits that entry. A reservation is
therefore visible one cycle after the cycle it was issued in, and the fetch
scheduler adds that cycle's issue itself. Releases are not forwarded, which
only delays the room they free by two cycles.

TX ingress
~~~~~~~~~~

TX ingress takes the next outstanding fetch with the first beat of each frame
and checks the beats against it with ``hum_frame_check``, the beat checks it
shares with RX ingress. Beats pass a 4-entry skid FIFO and are written one
cell each while they fall within the reservation. At a good end the frame is
enqueued with ``copies`` of 1. At a bad end the written chain goes to the
reclaim walker, the unwritten cells go back to the cell buffer, and the drop
is reported to the accounts, the token unit and the error count. A frame whose
function is in FLR at its last beat (``flr`` input) is dropped the same way,
and it is counted as an error only if it also failed a check.

Transmit contracts
~~~~~~~~~~~~~~~~~~

``ofs`` (handshake, ``tx_fetch_t``) and ``ofs_void`` (level, with ``ofs``)
  From the fetch scheduler to TX ingress, one per fetch in fetch order. TX
  ingress takes one with the first beat of each frame. A fetch command of a
  stopped function that is waiting for ``m_fetch_ready`` and not yet on offer
  is dropped at the head of the command FIFO and its entry is marked void. TX
  ingress takes a void entry without data once its skid FIFO is empty, and
  reports it as a drop of the whole reservation to the accounts, the token
  unit and the cell buffer, with no error. Only an entry still in the queue is
  marked, by its position, so a mark never outlives its entry.

``fetched`` (pulse, ``tx_fetch_t``)
  From the fetch scheduler to the token unit, one per fetch, in the cycle the
  record is pushed towards ``m_fetch``. The token unit adds its length to the
  function's unsent bytes.

``fetch_ok[f]`` (fetch scheduler input, level)
  From the token unit, sampled in the cycle of the decision. It must include
  every ``fetched`` pulse up to the cycle before, so it may be registered.
  The ``fetched`` pulse comes one cycle after its decision, and a limited
  function is not decided again in the two cycles after a fetch. The token
  unit's counts show a pulse two cycles late, so it holds ``fetch_ok`` of a
  limited function low from the cycle after the pulse until then.

``rsv`` (pulse, ``acct_copy_t``) and ``cb_rsv`` (pulse, cells)
  One per fetch, from registers in the cycle after the decision (with
  ``fetched``), so that no input of the fetch scheduler reaches them within a
  cycle. ``pool`` is unused on TX. ``cb_avail`` must show a reservation from
  the next cycle, as the cell buffer does. The accounts then show it three
  cycles after the decision, so the fetch scheduler takes the issues of the
  two cycles before off the room it reads, and those of the cycle before off
  ``cb_avail``.

``rel`` (pulse, ``acct_copy_t``)
  From the read engine, a frame's cells released once its last beat has left
  the port link, with the function, class and port of its fetch.

``drop`` (pulse, ``acct_copy_t``) and ``tok_drop`` (pulse, function and length)
  From TX ingress at the end of a dropped frame, with the fetched cell count.

``freed[k]`` (pulse, function)
  From the TX accounts to the fetch scheduler, in the cycle a release or drop
  is written into the accounts, so over-cap flags clear only once the room is
  visible.

``func_enable[f]``, ``func_stop[f]`` (fetch scheduler inputs, level)
  ``FUNC.ENABLE`` and the FLR stop of the function. ``db_pending[f]`` tells
  the FLR unit that the function still holds doorbells.

``enq`` (handshake, ``qm_enq_t``)
  From TX ingress to the TX queue manager, with ``head``, ``len``, ``port``
  and ``copies = 1``. The pool, headroom and ECN fields are zero.

``pcie_credit[p]`` (TX queue manager input, cells)
  The port's cell budget of two maximum frames (144 cells). The TX path
  charges the cells of every committed frame. Each frame returns its own
  cells, computed from ``m_port_len`` in the cycle its last beat leaves the
  port, or taken from ``pcie_refund`` when a read context discards it. The
  grant engine commits a frame only when its cells fit, so frames committed
  and not yet finished hold at most 144 cells, which is what bounds the class
  bytes that start after ``pause_rx`` rises. The slot returns are not used for
  the budget, because the slot of a discarded frame returns once the frames
  ahead of it have been read, which can be before they leave the port.

Transmit port scheduler
-----------------------

``hum_tx_port_sched`` is instantiated once per port with the port number on
``port_id``. It issues ``qm_grant_t`` grants to the TX queue manager output of
its port, with ``desc`` all ones and ``cont`` clear, and takes the dones back.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg``, ``cfg_shadow``
     - in
     - Active and shadow ``tx_cfg_t``. Port binding, weights and strict flags
       are read.
   * - ``commit_req``, ``commit_ack``, ``cfg_commit``
     - in, out, in
     - Commit handshake of the registers.
   * - ``init_done``
     - out
     - The charge table is filled and the per-queue RAMs are cleared.
   * - ``q_nonempty``
     - in
     - Non-empty flags of every TX queue.
   * - ``func_on``
     - in
     - Function enabled and not stopped.
   * - ``send_ok``, ``send_full``
     - in
     - From ``hum_tx_tokens``: tokens not negative, and tokens for a whole
       quantum.
   * - ``flr``
     - in
     - Function in FLR. Its tags are raised to virtual time, the byte
       credits and residues of its queues read as zero at their next decision,
       and its decisions and grants not yet taken by the queue manager end.
   * - ``pause_rx``
     - in
     - Received pause of the port's classes.
   * - ``grant``, ``done``
     - out, in
     - Grant handshake and done pulse of the port's queue manager output.
   * - ``unsent``
     - out
     - Per function, a decision picked and not yet taken by the queue manager
       (in the write stage, the write queue or the grant queue), to the FLR.

The scheduler is built from these parts:

* ``hum_tx_port_sched`` keeps the eligibility, tags, virtual times and class
  states, the residue RAM and the write stage, and checks each result against
  the live flags.
* ``hum_tx_port_sched_class`` makes the class picks.
* ``hum_tx_port_sched_search`` registers the function keys of a class, runs the
  function selector and holds the result of each class.
* ``hum_tx_port_sched_grant`` holds the byte credit RAM, the grant queue, the
  dones, the busy flags and the per-queue flags of decisions not yet taken.
* ``hum_tx_port_sched_charge`` runs the divider ``hum_tx_port_sched_div`` and
  holds the function charge RAM and the flop copy of its quotients, the bank
  swap and the commit handshake.
* ``hum_tx_start_bound`` holds a start tag within one charge of virtual time
  and gives the finish tag relative to it. The function keys, the class keys
  and both charged tags take it from this one module, so a key always orders
  a queue by the tag its decision will charge.

Decisions run in stages that overlap, and the function searches of different
classes overlap as well:

* **Class picks.** ``hum_tx_port_sched_class`` picks the highest backlogged
  strict class, or the weighted class with the smallest finish key. The key
  of a class is its tag less the class virtual time plus the charge of its
  next pick, residue unit included, moved up a quarter of the tag range. The
  keys of at most eight classes are registered every cycle and every pair is
  compared in the next, so the pick needs no selector search. With start tags
  a class at virtual time could be taken at once, but with finish keys it is
  not the minimum when weights differ, and one 8-cycle class search at a time
  would cap the picks near one in ten cycles. A weighted class is charged at
  its pick, and the next pick waits one cycle for the keys to follow, unless
  it is the only weighted class. Every class's charged tag and residue are
  formed beside the compare, so the pick only selects them. Up to two picks
  wait in a FIFO. A pick whose function search finds no live queue keeps its
  charge, which only a class that stopped being backlogged can meet.
* **One pick per class ahead.** A weighted class that wins while a pick of it
  waits in the FIFO or is open at the function side is not picked until that
  pick's write leaves, and nothing is picked meanwhile. Otherwise the charges
  of a class that wins several times in a row run ahead of its grants, which
  wait for each other's dones, while later picks of other classes are granted
  first. In the unit test ``ets_classes`` that put classes of weights 3 and 7
  at 1.031 of their bound with finish keys (0.994 with start keys and the same
  picks), and 0.978 with the wait.
* **Function search.** Each class has at most one pick open at a time, which
  is taken from the FIFO once the class's last pick is closed. An open class
  has its keys registered in one cycle, and the function selector
  (``sel_cfg_tx_func``) runs over the backlogged queues of the class in the
  next. The key is the finish tag of the queue's next decision relative to
  ``V``: ``T - V`` plus the function's charge quotient, plus one when the
  queue's residue adds a unit at that decision, plus a quarter of the tag
  range, so that tags a little behind ``V`` keep their order. The start tag
  is held within one charge of ``V`` first, as described below. The quotients of the active bank are kept
  in flops beside the charge RAM, because every search reads them all, and
  the residue's unit is a flag per queue, set by each decision's write from
  its new residue and the charge. An FLR clears the flag with the residue,
  and a commit clears every flag, so after a commit a queue's first key can
  be one unit below its finish tag. A lone queue is taken without a search.
  A queue at ``V`` is not, because its finish key depends on its weight.
  The selector takes a new search every cycle, so up to ``classes``
  searches are in flight, each over its own class. Each result waits in a
  register of its class, and one result per cycle is checked against the live
  flags. A winner whose grant is still in flight holds its class until the
  done has come, and the class is then searched again. Queues that lost
  eligibility are retried a few times before the pick is dropped.
* **Write.** The winner's charge, residue and byte credit are read from RAM,
  and the new tag, residue, virtual time and credit are computed in the next
  cycle into a two-entry write queue. The head of the queue writes them and
  sends the grant to a two-entry grant queue, which keeps the queue manager's
  ready off the write path. A winner is taken only while the write queue has room
  for it, so the RAM outputs never have to be held, and a decision can be
  written every cycle. Decisions in the write queue belong to different
  classes, because a class stays open until its write. A write therefore never
  changes what a later decision read, and the next search of the class always
  sees the new tag. The queue is marked busy until its done, so up to ten
  grants (eight at the queue manager and two in the grant queue) are
  outstanding. A second flag marks the queue from its pick until the queue
  manager takes the grant, and the OR of a function's flags goes to the FLR
  on ``unsent``.
* **FLR.** A decision at the head of the write queue whose function is in
  FLR leaves it unwritten. A grant in the two-entry grant queue whose
  function is in FLR leaves it in the next cycle with no frame, also when it
  is on offer and the queue manager has no slot for it, and the grants behind
  it move up. Its queue's busy and decision flags clear at once, and a class
  waiting for that grant is searched again. Such a grant never reaches the
  queue manager, so it has no done, and its credit and residue are cleared by
  the FLR flag below. The function's flags on ``unsent`` therefore clear
  within 4 cycles of ``flr`` (unit test ``flr_grant_end``), however long the
  port is stalled. A grant taken in the cycle ``flr`` rises goes to the
  queue manager, which ends it as a grant of a stopped function. The queue
  manager's ``a_grant_hold`` allows a grant on offer to be taken back only
  when its function is stopped. ``a_no_grant_in_flr`` checks that no grant of
  a function already in FLR the cycle before is on offer, and
  ``c_flr_grant_end_offered`` and ``c_flr_grant_end_behind`` cover a grant
  ended on offer with no slot free while the grant behind it moves up, and one
  ended behind a grant that stays on offer.

Tags are flops (``queues x tag_w``), because the keys of a whole class are read
at once. Per-queue byte credits and residues are ``hum_ram_1r1w``. A credit is
written by a done (registered first) or by a decision that issues no grant,
which waits in a hold register for a cycle without a done. The credit read is
forwarded from a write of the same cycle and from the hold register. The hold
can still write in the read cycle of a pick that took its value, which
``a_credit_no_meet`` allows because the value is the one the pick uses
(``c_credit_hold_forwarded`` covers it). A done
of the held queue drops the hold, because that done carries the newer credit.
A residue
is written only by the write stage, and the class being written is never
searched, so its read and write cannot meet. A flag per queue is set while its
function is in FLR, and the queue's next decision reads its credit and residue
as zero and clears the flag. The FLR therefore needs no sweep of the RAMs. The sweep raises one class column
of tags per cycle. It raises a tag behind ``V`` when its queue is empty or not
eligible, and any tag more than a quarter of the range behind, so tags never
wrap.

The key and the write stage take the same start tag, the queue's tag held
within one charge of ``V`` at the active weight. A finish tag below ``V``
counts as ``V``, and a start tag more than the quotient and one unit ahead
counts as that far ahead. Each limit is the sign of one adder beside the key
or the charged tag, so the bounds add a three-way select to both stages. The
charged tag is selected from ``V``, ``V`` plus the held charge, and the tag
plus the charge, so no adder follows the select. A
queue that stays backlogged at one weight never reaches either limit. The
upper one acts only after a commit. The lower one acts for a queue that went
idle and was backlogged again before the sweep reached its class, and for a
queue that refilled between a search and the write that moved ``V``, because
the sweep raises only the tags of queues that are empty or not eligible. The class picks hold the class tags the same way.

The function charges (quotient, remainder and divisor) sit in a 1R1W RAM of two
banks of ``functions`` entries, with the quotients of both banks also in flops
for the keys, and the class charges in flops. The divider
``hum_tx_port_sched_div`` takes 17 cycles per entry. After reset it fills the
active bank from the active weights. A commit request fills the other bank from
``cfg_shadow``, ``commit_ack`` rises when it is done, and the banks swap at
``cfg_commit``. Each function's quotient pair and each class's charge select
their bank with a copy of the bank flag of their own, because one flag driving
every key bit was the unit's longest path in synthesis. A decision whose
stored divisor differs from its active weight
is dropped and the active bank is divided again. A residue not below its
divisor is taken as zero, which costs at most one unit.

A class makes at most one decision every 14 cycles: keys, launch, the 8-cycle
search, the result register, the pick, the read and the write, with the next
pick in the cycle of the write. Weighted class picks come at most every other
cycle. Up to ``classes`` searches overlap, so the small build's four classes
make at most 0.286 decisions per cycle, and the class picks hold the large
build's eight to 0.5. The large build made 0.395 in the run below, so both
builds are below the line rate when each decision sends one frame. Queues
then deepen until decisions take enough frames. With arrivals at exactly the line rate, the queued frames grow
only through cycles in which the port idles, so the port keeps idling now and
then, more rarely as the queued frames grow. Whether the second half of a run
is free of idle cycles therefore depends on the seed. A shorter class loop
lowers the level at which the queued frames settle, but it does not remove
the idle cycles.

We measured the rate in the unit testbench with 64-byte frames arriving at the
port's line rate (0.4134 frames per cycle), spread at random over every queue
of the port, over the second half of a 100,000-cycle run (160,000 cycles in
the large build). The queue manager model holds eight grants and loses a
cycle at the end of each grant.

.. list-table::
   :header-rows: 1

   * - Build
     - Queues
     - Frames per cycle
     - Decisions per cycle
     - Frames per decision
     - Queued frames by quarter
     - Idle cycles with frames queued
   * - small
     - 136
     - 0.4133
     - 0.240
     - 1.72
     - 89, 114, 102, 103
     - 10
   * - large
     - 2,080
     - 0.4134
     - 0.395
     - 1.05
     - 55, 98, 99, 98
     - 0

The figures are with finish keys, where a queue at ``V`` is no longer taken
without a search. With start keys and that shortcut the small build made 0.273
decisions per cycle at 1.51 frames per decision and levelled off at 73 queued
frames, and the large build made 0.394 at 1.05 with 114. Before the searches
of different classes overlapped, one decision at a time
went through keys, launch, the 8-cycle search and a two-cycle write, and the
large build reached only 0.195 decisions per cycle. The queued frames then
kept growing and the port idled 941 cycles of the second half. The large
build's queued frames still step up once, from about 55 to about 100, between
40,000 and 80,000 cycles, so the large run is kept at 160,000 cycles and its
second half starts after the step.

Token bucket unit
-----------------

``hum_tx_tokens`` is one unit for the block. It keeps per function a signed
token count (``TOKEN_W``) and the unsent bytes in flops, because every
function's flags are outputs in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Dir
     - Meaning
   * - ``cfg``
     - in
     - ``func_rate``, ``func_burst`` and ``token_period``.
   * - ``flr``
     - in
     - Function in FLR. Its tokens are held at zero.
   * - ``deq``
     - in
     - Pulse with ``qm_deq_t`` of the TX queue manager. Debits the frame unless
       ``discard`` is set, and removes it from the unsent bytes.
   * - ``fetch``, ``drop``
     - in
     - Pulses with ``tx_fetch_t``: a fetch issued, and a fetched frame dropped
       by TX ingress.
   * - ``send_ok``, ``send_full``, ``fetch_ok``
     - out
     - Registered flags per function: tokens not negative, tokens at least
       2,048, and tokens not below the unsent bytes. ``fetch_ok`` is also low
       in the two cycles after a ``fetch`` pulse of the function. All are high
       for a function with rate zero.

The events are registered, and the refill sweep visits one function per cycle
once per period. Up to four events (refill, dequeue, fetch and drop) can meet
on one function in a cycle. Each event's function gets its new counts from all
of them, refill before debit, and the debit saturates at the most negative
count. Both flags follow the counts one cycle later.
Queue manager
-------------

The queue manager is split into ``hum_qm_tables`` (head and tail tables, the
enqueue pipeline, free PDs, the PD store and the non-empty flags), one
``hum_qm_grant_engine`` per output, and ``hum_queue_mgr``, which shares the
head read port and the PD read port among the engines and the flush and
commits at most one PD per cycle.

Grant engine
~~~~~~~~~~~~

Each engine keeps its eight grants in a ring of slots with two pointers, the
active grant and the next free slot. A grant is taken into a free slot and
reads its head and tail (in the same cycle when no older grant waits for the
port), so it is ready two cycles after it was taken. From then on its slot
tracks the queue's tail through every enqueue, and so knows at all times
whether the queue holds a frame. A follower keeps the slot of the grant it
follows, and its state changes to ready, or to waiting for its own head read,
in the cycle that grant ends.

The grants that end in one cycle are the active one and those right behind it,
so their results are written into the done FIFO at consecutive places in grant
order, and the slots are free from the next cycle. The FIFO holds ``GRANTS``
results, and a grant is taken only while the results already waiting and those
of every held grant fit. The done port sends the oldest result each cycle.

The output streams one PD read at a time. The read issued in cycle ``t``
returns in ``t + 1``, where the frame is committed if the PCIe credit covers
it and no stop is set (a read is issued only against a free output slot). In
the same cycle the next read address is chosen from three candidates: the
returned PD's next pointer when the grant goes on, or the head of the first
held grant that can send, for either value of the credit the grant passes on.
The successor search runs over the ring from registered state for both values
and selects the head pointer along with the grant. The address of a cycle
without a commit is chosen beforehand as well, so the compares of the returned
PD (PCIe fit, credit, cap and queue end) drive only the last selects of the read
address and enable. The grants skipped on the way end in that cycle. The search
terms and the active grant's end and read terms are formed for every slot first
and then rotated or selected by a one-hot copy of the active pointer, and the
credit each held grant sees is found as a sum of products rather than a chain
along the ring.

* The running credit and descriptor count of the output hold what the last
  grant to commit or end left. A grant with ``cont`` set, and any grant after
  its first frame, works on them. The active grant's cap left is kept beside
  them from its first frame, and the frame's commit compares the cap with the
  length in parallel with the credit.
* A PD that fails the PCIe check is not committed. Its length is kept, and the
  PD is read again once the credit covers it.
* ``pause``, ``func_stop`` and a waiting flush of the slot's queue are
  sampled into a per-slot stop flag every cycle, so they act from the cycle
  after they are seen.
* ``func_stop`` and a waiting flush also set a per-slot abort flag that stays
  until the slot is reused. An aborted slot drops its hold on the queue at
  once, wherever it sits in the ring, reads neither its head nor a PD, and
  ends as dead when the successor search or the active pointer reaches it. Its
  ``ptr``, ``tail`` and ``filled`` go stale once a flush walks the queue, which
  is why the flag must stay set. Its result is the one a stopped grant always
  had (no frame, ``GRANT_ABORT``, the credit passed on as for any grant that
  ends with no frame), and it still goes out in grant order. Without the flag
  a grant of a function in FLR, waiting behind a grant that waits for a
  stalled host's PCIe credit or slots, kept its queue for as long as the host
  stalled, and the flush of that queue was never taken.
* Each slot keeps the turn of its grant. In the withdraw cycle a slot of a
  named turn that has not started is held back: the successor search stops at
  it and it issues no PD read. In the next cycle the registered mask is
  compared against every slot's turn and the started bits. A named slot of a
  turn not started behind the active one is marked withdrawn and ends, like a
  dead grant, when the successor search reaches it, and the active slot ends at
  once. The PD read of that cycle goes to the grant the search finds behind
  them.
* The engine's results go out in grant order from the done FIFO, one per
  cycle.
* ``hum_qm_grant_search`` holds the successor search and the end reasons of the
  grants it skips. The rest of the slot ring, the PD read and the results stay in
  ``hum_qm_grant_engine``.

A ready active grant that can send (queue not empty, credit and descriptors
left, a free output slot and the PCIe credit it waited for, if any) requests
the PD read in the same cycle (``a_send_progress``). The read port is shared
with the other outputs and the flush. A held grant behind the active one is
served only after every grant ahead of it has ended, so its wait is bounded by
the frames those grants may still send, not by a fixed count of cycles.

Memories
~~~~~~~~

The ASAP7 register file does not state what it returns when one address is
read and written in the same cycle, so nothing here relies on it.

.. list-table::
   :header-rows: 1

   * - RAM
     - Read and write of one address in one cycle
   * - Head table
     - Cannot happen. Only the holder of a queue writes its head (at each
       commit), and a head is read only when no grant or flush holds the queue.
       ``a_head_no_collision`` checks it.
   * - Tail tables
     - Happens on back-to-back enqueues to one queue and on a grant start during
       an enqueue. The last write is forwarded in logic.
   * - Free PD FIFO
     - Cannot happen, because an entry is read only after the cycle it was
       written in. ``a_ram_no_collision`` checks it.
   * - PD store
     - Single-port banks. A write waiting in a bank buffer, or written in the
       read cycle, is forwarded to the read.

Measured rate
~~~~~~~~~~~~~

The unit test ``test_turn_rate`` gives one output turns over every function it
owns. Each turn grants every class of the function back to back, the first with
a credit of 128, 256 or 2,048 bytes and the rest continuing it. The queues are
topped up to fixed depths of zero to three 64-byte frames, so many class grants
find their queue empty and many continuing grants find the credit spent. Other
outputs are idle, the output's slots return in one or two cycles and the
stand-in scheduler offers a grant in every cycle. The figures are over 20,000
cycles after 2,000 cycles of warm-up, on the 34 queues of one output out of
136, with four classes, unless noted.

.. list-table::
   :header-rows: 1

   * - Engine
     - Frames per cycle
     - Cycles lost to grants with no frame
     - Cycles lost to grant start
     - Cycles lost to PD reads, slots or the read port
   * - Previous (four grants)
     - 0.7189
     - 5,622 (2,370 empty, 3,252 no credit)
     - 0
     - 0
   * - Four grants held
     - 0.7412
     - 0
     - 5,175 (1,197 with no grant held)
     - 0
   * - Eight grants held
     - 0.9308
     - 0
     - 1,384
     - 0
   * - Sixteen grants held
     - 0.9858
     - 0
     - 285
     - 0
   * - Eight grants, 520 of 2,080 queues, eight classes
     - 0.7056
     - 0
     - 5,887 (185 with no grant held)
     - 0

Grants that send nothing no longer cost a cycle. What is left is the supply of
grants. With one grant per cycle at the port, this stimulus yields at most the
share of grants that send (55 % with four classes, 42 % with eight) times
about two frames each. Skipping several dead grants in one cycle drains the
held grants faster than the scheduler refills them, and the engine then waits
two cycles for the next grant to read its head. With eight classes and small
credits the bound is 0.84 frames per cycle, and the engine reaches 0.71 with
eight slots and 0.80 with sixteen. The host scheduler must therefore keep the
engine's eight slots filled and avoid class grants that cannot send, which it
can tell from ``q_nonempty`` and from the dones of its turn.

The eight-class case was measured again after the grant slots were freed at
the end of the grant, with the results in the done FIFO. The figures did not
move: 0.7056 frames per cycle, 5,702 cycles lost to grant start and 185 with
no grant held, with ``GRANTS`` at 8 or 16. In the 3,318 cycles in which the
offered grant was refused, all eight slots held grants that had not ended, so
the done order was never what held a slot. The refusals come while the active
grants stream, and they cost supply that the engine misses later, when 58 %
of the grants end with no frame at one grant per cycle (0.846 frames per
grant). With sixteen slots the case reaches 0.7931 with 16 grants
outstanding and 0.8010 with 32. The done port, one result per cycle, is then
the limit, with about eight results waiting on average. The case stays a listed
known issue.

.. list-table::
   :header-rows: 1

   * - Unit test (window)
     - Figure
   * - ``test_deep_queue_turns``: one deep queue of one function, turns of 128
       to 2,048 bytes back to back (3,000 cycles after 500)
     - 0.9237 frames per cycle (229 grants, 12.1 frames each, one cycle lost
       at each hand-over), against 0.7930 when a second grant of a held queue
       had to wait for the first to end
   * - ``test_one_frame_grants``: every grant sends exactly one frame (4,000
       cycles after 500)
     - 3,998 frames, no cycle lost while a grant taken three cycles before
       still owed its frame
   * - ``test_turn_rate``, four classes, 34 queues (20,000 cycles after 2,000)
     - 0.9308 frames per cycle, 1,384 cycles lost to grant start

Function-level reset unit
-------------------------

``hum_flr`` sequences every FLR of the block. It keeps four flags per
function in flops: in FLR (``flr_active``), swept, a flush pass due, and
waiting for the retry tick. A start sets the first and third and clears the
others. Two engines work from these flags, each picking its next function
with a rotating find-first, so several FLRs share them without starving.

* The sweep engine runs one replication sweep at a time, as admission
  requires. It starts the sweep of the next function in FLR that is not swept,
  waits for ``flr_sweep_done``, then marks the function swept and its pass
  due. The first sweep starts two cycles after the ``FLR_CTRL`` write.
* The pass engine takes the next function with a pass due. It flushes the
  function's RX and TX queues, class 0 first, with the two directions in
  parallel, and waits for every done. It then registers the function's four
  accounts, its ``db_pending`` bit, the OR of its queues' ``wd_drop`` bits,
  its ``tx_grant_unsent`` bit (the mux over every function has a cycle of its
  own) and the OR of the read contexts' ``inflight_hit`` bits, and checks them
  in the next cycle.
* The pass engine drives its function on ``inflight_func`` for the whole
  pass. Each RX read context compares it with the function of every PD it
  holds that is not discarded and of every link entry not yet retired, and
  registers the result on ``inflight_hit[h]``. The answer seen at the check
  is therefore two cycles old, from a cycle in the same pass. We need this
  because a replicated copy in the HEADROOM pool holds no account of its
  function, and a started frame of it on a stalled link would otherwise let
  the FLR complete while the rest of the frame still goes out to the next
  tenant. Waiting PDs count as well, so a PD that the discard scan has not
  reached yet cannot start unseen between two checks. The sample misses only
  a PD granted after it, and grants of the function stop within a few cycles
  of the start, long before its sweep ends. A replicated HEADROOM copy that
  the queue manager dequeued just before the start can still wait in the
  queue manager's dequeue FIFO behind flushed PDs, where nothing shows it,
  until the release path takes them. The first check that can complete
  follows the sweep, at least ``rep_entries`` cycles after the start, so the
  copy is seen if it reaches its context by then. The unit testbench holds
  such a copy out of its context for up to ``rep_entries`` cycles, with the
  sweep at its shortest, and the FLR waits for it every time.
* A check with everything zero on a swept function completes the FLR. The
  done pulse follows the check, and ``flr_active`` falls one cycle later, so
  nothing restarts the function in between. A check with anything not zero
  marks the function waiting, and a free-running tick moves every waiting
  function back to a due pass every 256 cycles. A function that only waits
  for its sweep gets its next pass from the sweep's end instead.

A TX grant of the function can be decided just before the start and then wait
in the port scheduler's two-entry grant FIFO, or in its write queue, while the
queue manager holds eight grants of that port. The queue manager stops only
the grants it holds, so such a grant would reach it after the FLR and serve
the next tenant on the old tenant's decision. Each port scheduler therefore
marks a queue from its pick until the queue manager takes its grant, or until
the decision leaves without one, and reports per function whether any queue
is marked (``tx_grant_unsent``, the OR over the ports). No grant of a function
in FLR is picked, so once the bit is seen low at a check it stays low, and the
grant that left reaches a queue manager that still stops the function. We
chose to wait rather than to purge the FIFO, because the grant at its head is
on offer and the grant handshake does not let an offer be taken back.

The RX flush port of the queue manager is shared with the watchdog. One flush
is outstanding at a time. When both requesters wait, the port is offered to
the one that did not own the last flush, and an offer is held until the queue
manager takes it, which it does within ``hosts + 2`` cycles while no other
flush runs. A request that rises while the other one is on offer waits for
that take. Each requester is therefore taken within two take bounds of free
port (at most ``2 * (hosts + 2) - 1`` cycles) and one flush of the other,
counted from its first offer, where a flush of the other that is running at
the first offer counts as that one. An earlier form passed the turn at the end
of a refused offer window. A watchdog flush then waited for the FLR flush
running at its first offer and for the next FLR flush, which was taken after
the watchdog's window was refused, and the same could repeat.
``a_wd_flush_bound`` and ``a_pass_flush_bound`` check the bound per
requester, each as one clocked expression, ``a_rx_offer_held`` that an offer
is held and ``a_rx_turns`` the turn. A new flush can be taken in the cycle of
the previous done.

Every output of the arbiter comes from a flop, because the watchdog and the
queue manager are laid out as units of their own and a path from one port to
another could not meet hold and setup together. The watchdog's request is
registered before it is offered, and its ready and its done reach it one
cycle after the queue manager's take and done. The yield follows the
registered request. The arbiter puts its next offer on the port while a flush
runs, so that the queue manager can take it in the cycle of the done, and it
may still change that offer until the port is free. The queue manager takes
no flush while one runs, so only an offer on the free port counts and is
held. The bound above is counted from the watchdog's own request to the
queue manager's take. The extra cycle of the request is spent while the other
requester's offer or flush holds the port, or on a free port with nothing on
offer. In the last case a pass request may rise in the cycle in which the
registered request first shows, and the turn would then give the port to the
pass whenever the watchdog owned the last flush. The watchdog would wait for
two take bounds and a pass flush on top of its own registration cycle (eight
free-port cycles in the small build, against seven). ``rx_req_asked_q`` holds
the pass request of the cycle before, and a pass request in its first cycle
goes behind a registered watchdog request, which asked first. The watchdog is
then taken after at most four free-port cycles. ``a_rx_wd_first`` checks this
case and ``a_rx_turns`` the turn in every other one. A watchdog request raised
in the same cycle as a pass request on a free port with nothing on offer still
goes second, because the pass offer is on the port before the registered
request shows. The bound holds there, and the specification states the order.
``test_watchdog_before_later_pass`` and ``test_same_cycle_requests`` run the
two cases with every offer taken only at the take bound.
``test_no_feedthrough`` drives every input to random values before each clock
edge and checks that no output moves.

A pass flush yields to the watchdog. While the watchdog offers a flush and a
pass flush is outstanding, ``hum_flr`` raises ``flush_yield`` to the queue
manager. The queue manager then reads no further PD once the flush has
committed one, returns to idle and sends the done with ``flush_done_more``
set. The queue's head already follows each commit, so the next flush of the
queue starts at the PD after the last one flushed. ``hum_flr`` steps its
queue count back, counts no done for the queue and holds its own offers until
the watchdog's flush has been taken, and it then offers the same queue again.
The first PD of a flush is always read, so that a watchdog asking without
pause cannot stall an FLR. The watchdog's wait behind a pass flush is counted
in ``a_wd_flush_bound`` as well, against 312 cycles: the release path's room
for a flushed PD after four maximum chains at one cell per cycle, and 24
cycles for the PD read port and the done. The formal harness of the queue
manager drives ``flush_yield`` as a free input, and its unit test
``test_flush_yield`` yields a flush of 40 jumbo frames part way and then at
every PD before the rest is flushed.

In the unit testbench an FLR pass flushes a queue of 40 jumbo frames, one PD
every 72 cycles, when the watchdog asks for a flush of another function's
queue. Without the yield the first watchdog flush waited 2,383 cycles (one of
free port and 2,382 behind the FLR flush). With it each of three watchdog
flushes waited four cycles (one of free port and three behind the FLR flush),
the queue yielded three times and was flushed whole, and the FLR completed.

A grant of the function that waits behind another function's grant on a
stalled link gives up its queue at once, but its done follows the grant ahead
and can come after the FLR has completed. The RX host scheduler therefore
drops the row write-back of any turn whose function entered FLR, so that the
late done cannot restore a class deficit of the old tenant. The TX port
scheduler writes a zero byte credit for such a done, because the grant ends
with credit left and not for lack of it.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Dir
     - Meaning
   * - ``start_valid``, ``start_func``
     - in
     - A START write of ``FLR_CTRL``, for a function not in FLR.
   * - ``flr_active``
     - out
     - Functions in FLR, to every unit with an FLR input.
   * - ``done_valid``, ``done_func``
     - out
     - Completion pulse, to the register block.
   * - ``sweep_valid``, ``sweep_func``, ``sweep_done``
     - out, in
     - Replication sweep of one function in admission.
   * - ``wd_flush_*``
     - in, out
     - The watchdog's flush requests and dones, passed through.
   * - ``rx_flush_*``, ``tx_flush_*``
     - out, in
     - Flush ports of the RX and TX queue managers.
   * - ``func_min_used``, ``func_shared_used``, ``func_headroom_used``, ``tx_func_used``
     - in
     - Accounts of every function.
   * - ``tx_db_pending``, ``wd_drop``
     - in
     - Functions with doorbells in the FIFOs, and queues in drop mode.
   * - ``tx_grant_unsent``
     - in
     - Functions with a TX port scheduler decision whose grant the queue
       manager has not taken yet.
   * - ``inflight_func``, ``inflight_hit``
     - out, in
     - Function of the pass, and per host whether the RX read context holds a
       frame of it. The TX path's read engine output is left open, because
       every TX frame holds its TX account until it leaves.

**Rates.** A flush of an empty queue takes two cycles, and the next flush
is taken in the cycle of its done, so a pass over a function that holds
nothing takes ``2 * classes + 3`` cycles (19 in the large build). A flush
walks one PD in every dequeue cycle that no grant wants, which is one PD per
cycle on an idle link and at least one PD every 16 cycles under full load.
The watchdog and the passes take turns flush by flush. An FLR of a function that holds
nothing is bounded by its sweep: ``rep_entries`` cycles and a few more when no
replicated frame arrives, and ``2 * rep_entries + 16`` at most, then one pass
and the check. We measured 531 cycles from the ``FLR_CTRL`` write to
``DONE`` read back in the small build, with APB polling, and 1,064 cycles in
the unit testbench against a sweep held for its full 1,040-cycle bound.

Discards in the read contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each read context holds the PDs granted to its link in a PD queue of
``egress_frames`` entries, oldest first. The cursor loads a PD when the chain
before it has been walked, and the read stage reads cells in order from a
four-entry pointer queue. A PD therefore passes three points: it waits, it is
loaded (its head is in the pointer queue), and it starts (its first cell is
read). A stalled link stops the read stage, and with it every PD behind the
frame being read.

We discard a PD of a function in FLR at any point before it starts, without
waiting for the PDs ahead of it:

* A scan visits one queue entry per cycle. It looks up the entry's function in
  ``flr`` in one cycle and checks the entry in the next. A hit is an entry
  that is held, not yet discarded and not started. A read that starts the
  entry at the read index in the check cycle cancels the hit. An entry that a
  push writes in its lookup cycle was looked up with its old PD, so it is not
  checked in that lap, and the scan takes it up again in the next one.
* The hit becomes a discard request on the context's read arbiter port, the
  same port that reads use, so it takes one read arbitration cycle and no cell
  buffer cycle. It is granted only while the release unit has a chain slot to
  spare (``discard_room``). While it is pending the context starts no read and
  loads nothing into that entry, so the entry cannot start before the
  handshake.
* At the handshake the PD goes to the release unit as a discard, and the
  entry is marked and its ``hr_entries`` bit cleared. The release unit
  handles it exactly as a flushed PD: a unicast chain is queued for the
  reclaim walker and its headroom returned, a replicated copy sends one copy
  end (count 1) to the head cell's counter, and the copy's accounts are
  released as it leaves the event stage. Nothing is counted in the
  statistics. The read engine also sends the PD's cells on ``pcie_refund``
  to the host scheduler of its output, because the grant engine took them
  from the host's PCIe credit when it committed the frame.
* The marked entry stays in place. A marked entry that was never loaded passes
  the load stage in any cycle. One that was loaded leaves its pointers in the
  pointer queue, and when the read index reaches it they leave one per cycle
  without a read, egress credit or link entry. The entry then pops and returns
  its slot to the queue manager. Slots of discarded PDs behind a stalled frame
  are therefore held until the link moves, which costs only the stalled link.
* If the discarded PD is the one being walked, the walk stops at the
  handshake, and the newest pointer queue slot is marked as the PD's last. To
  keep a held walk offer intact, the cursor offers no new walk while such a
  discard is pending, and the discard waits while an offer is being repeated.
  No link of a discarded chain is read after its discard, so the reclaim walker
  owns the chain.

A hit stays valid until its handshake, because nothing but the discard can
change the entry meanwhile, even if ``flr`` falls. A scan lap is
``egress_frames`` cycles, and a context has at most one discard pending, so a
context with ``k`` PDs of functions in FLR discards them within about
``k * (egress_frames + 4)`` cycles plus the read arbitration wait, and the
wait for chain slots while the reclaim walker is behind. The read rate is
unchanged while no function is in FLR. Each discard takes one read arbitration
cycle from the other links, and the context's own reads wait while its
discard is pending. Retires of the other contexts are not held (see the
release unit below).

Each context also tells ``hum_flr`` whether it holds a frame of one function,
the one on ``inflight_func``. A bit per PD queue entry marks it pushed and not
popped, and a bit per link queue entry marks it read and not retired. Every
marked entry that is not discarded is compared with ``inflight_func``
(``egress_frames`` PD entries and 12 link entries), and the OR is registered on
``inflight_hit``. A PD is therefore reported from its push, through its first
cell read, until its entry retires after the last beat has left the link, and
a discard ends the report in the cycle after it.

Release unit and reclaim walker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hum_re_release`` takes every end of a copy on the read side and turns it
into copy counts, chains to free and account releases. It has four inputs:

* read ends, in a four-entry queue: the last cell read of a replicated or
  headroom copy, and the discards of the read contexts,
* flushed PDs from the queue manager, in a four-entry discard queue,
* copies that admission refused, sent straight to the copy counter,
* retires from the contexts' link queues, one per cycle through a
  round-robin over the contexts.

An event stage holds one read end or discard at a time and alternates between
the two queues. A replicated event sends one copy end to the head cell's
counter and waits in a pending queue for its response. A unicast read returns
the frame's headroom. A unicast discard pushes its chain (head and cells) into
the chain queue and its headroom into the headroom queue in one cycle, and
puts its account release into a two-entry release queue as it leaves the
stage. A replicated discard carries its release in the pending queue to its
copy count.

**Chain queue.** Eight entries of head and cell count sit in front of the
walker's ``rcl_rd`` port. A slot is taken when a PD with at most one copy
enters the unit as a discard, at the flush port or at a context's discard
handshake, and it is given back when the walker takes the chain. A unicast
discard therefore always finds its slot, and the event stage never waits for
the walker. The queue manager can have read three flushed PDs that have not
reached the read engine: one in its commit stage and two in its dequeue FIFO,
because a flush reads only while that FIFO holds at most one PD. Both room
signals therefore keep three slots spare:

* ``discard_room`` is high while at most four slots are taken, and gates the
  discard requests of the contexts,
* ``flush_room`` is high while at most four slots are taken and the discard
  queue holds at most one PD, and gates the flush reads in the queue manager.

A flush read or a context discard takes a slot only when four are free and at
most two flushed PDs are on their way, so the free slots never fall below the
flushed PDs still to arrive. The queue needs at least four entries for a flush
to run at all. A full queue holds only the flushes and the discards of the
contexts, and only for as long as the walker needs for the chains ahead.

**Account port.** The release queue, the turn between discards and retires
and the output registers of ``rel`` and ``hr_rel`` are in ``hum_re_accounts``.
Discard releases and retires share ``rel``. When both wait they take turns, and a retire that lost its turn goes first in the next cycle.
A retire therefore waits at most one cycle for discards. The retire arbiter
puts at most ``hosts - 1`` retires of other contexts ahead of it, so an
offered retire is taken within ``2 * hosts - 1`` cycles (7 in the large build,
3 in the small), against ``hosts - 1`` with no discard. Discards get at least
every other cycle of the port, and every dequeued PD ends in exactly one
release, so neither side is starved at one dequeue per cycle.

Replicated discards still wait in the event stage for the copy counter, whose
room depends on the walker's queue of last chains, as replicated read ends
always have.

**Replicated discards.** A discarded replicated copy keeps its charge until
its copy count answers. If the count is not complete, the cells are not freed
yet, so the release goes to a four-entry queue and takes the release queue at
once. A MIN discard that completes the count has dropped the frame's last
hold. Its copy end carries ``held``, and its release waits in a second
four-entry queue until ``rcl_last_held_done`` reports the chain freed, as a
held unicast discard does. A SHARED or HEADROOM discard that completes the
count releases at once, and its chain is then in the walker's backlog and
counted in ``reclaim``. A HEADROOM copy holds no pool account of its own, and
the frame's replicated headroom charge goes back at the count as for a read,
so holding its chain out of ``reclaim`` would leave the cells in no pool. A
discard offers its copy end only while the pending replicated discards and
either queue together stay within four entries, so a count never waits for
room. An FLR therefore never waits for another host's copy. Only the last hold
waits, and only for the walker.

**Held releases.** A unicast discard from the MIN pool or with a headroom
charge pushes its chain with ``held`` set and its account and headroom
releases into a 16-entry held queue, and sends nothing to the account port.
The walker carries the flag with the chain and pulses ``rcl_held_done`` when it
frees the chain's last cell. Chains reach the walker in queue order and leave
it in that order, so each pulse completes the oldest held entry, and a count
of completed entries lets the head go. A completed entry takes the release
queue ahead of the event stage, with its headroom in the headroom queue in the
same cycle. Completed replicated releases come next, and the event stage
last. The chain queue and the walker hold at most 13 chains, so three entries are
left for releases waiting for the account port. The held queue sits beside the
chain queue and adds no stage to the event path. The pool's room therefore
reopens only after its cells are in the free count, and XOFF of the pair stays
up meanwhile.

**Walker.** ``hum_cb_reclaim`` queues chains from outside (ingress drops and
``rcl_rd``) in one four-entry queue and the chains of replicated frames whose
last copy ended in another, and walks one of them at a time, alternating
between the queues. It frees one cell per cycle and gives way to a data read
that frees a cell in the same bank. A chain in the release unit's chain queue
holds cells but no account, so it counts as cells in flight, like the walker's
own backlog, unless it is held. The ``reclaim_backlog`` output counts only the
chains inside the walker, and ``reclaim_held`` the held part of it.

**Reclaim count.** Admission adds ``reclaim`` and ``hr_early`` to
``shared_total`` in its SHARED test (see the interface specification,
Admission). ``reclaim`` is the registered sum of three parts in ``hum_top``:

* ``reclaim_cells`` of the release unit, the cells of the chain queue,
* the chain of a dropped frame at the ingress output (``rcl_in``), until the
  walker takes it,
* ``reclaim_backlog - reclaim_held`` of the walker, which falls as each cell
  of a chain that is not held is freed.

Held chains stay in their accounts and are counted in no part. The release unit
raises its count in the cycle a unicast discard that is not held pushes its
chain, which is the cycle its release enters the release queue. A chain moves
from one part to the next at one clock edge, so the sum neither drops nor
doubles it. A replicated discard stays in its accounts until its count has
answered, and a SHARED or HEADROOM one that completed the count is by then in
the walker's backlog.

The sum costs one register stage. It reaches admission's stage 1 two cycles
after the push, while the account release takes the release queue, the
registered ``rel`` port and the accounts' input register, so ``shared_total``
falls at least four cycles after the push. On the way down the walker's freed
cell is in ``cb_avail`` one cycle before the sum falls, so the lag only holds
SHARED back for a cycle. The SHARED test takes the count in stage 1 of
``hum_rx_adm_decide`` as a third operand of the subtraction that forms
``S - shared_total``, and ``hr_early`` as a fourth. Every input of that
subtraction comes from a register. Only the SHARED test reads the difference.
The MIN slack, the replication queue's acceptance and the HEADROOM slack do
not take a part of it that is below zero, so cells on their way back never
refuse a function within its MIN.

Contracts added with FLR and statistics
---------------------------------------

``flr_active[f]`` (``hum_flr`` output, level)
  High from the cycle after software starts an FLR of ``f`` up to and
  including the cycle of its ``flr_done_valid`` pulse. It falls in the next
  cycle. Several functions can be in FLR at once. It drives every FLR input:
  admission ``flr``, the host schedulers' ``flr``, the read engines' ``flr``,
  the queue managers' ``func_stop``, the TX path's ``func_stop`` and the
  watchdog's ``flr``. A unit that clears per-function state (tags, byte
  credits, deficits, descriptor counts, tokens) holds it cleared while the bit
  is high, so the function starts from zero when the bit falls.

``flr_start_valid``, ``flr_start_func`` (``hum_csr`` to ``hum_flr``, pulse)
  A write of ``FLR_CTRL`` with ``START`` set. The register block ends the write
  with PSLVERR, and sends nothing, when ``FUNC`` names no function or
  ``flr_active[FUNC]`` is already high.

``flr_done_valid``, ``flr_done_func`` (``hum_flr`` to ``hum_csr``, pulse)
  An FLR completed, in the last cycle of its ``flr_active`` bit. The register
  block sets ``FLR_STATUS.DONE`` for the function, ``FLR_STATUS.LAST`` and
  ``INT_STATUS.FLR``. A START for the function in that cycle fails.

RX flush port
  ``hum_flr`` owns the RX queue manager's flush port and passes the watchdog's
  flush requests on to it from a register, taking turns with its own. An
  offer on the free port holds ``flush_valid`` and ``flush_qid`` until it is
  taken. The watchdog's ready and done follow the queue manager's take and
  done by one cycle. ``hum_flr``
  keeps at most one flush outstanding on each queue manager and routes the
  done to the requester of that flush, so a queue asked for by both is
  flushed twice. ``flush_yield`` and ``flush_done_more`` connect only the RX
  queue manager and ``hum_flr``. The TX queue manager's flush port is brought
  out of ``hum_tx_path`` to ``hum_flr`` with ``flush_yield`` tied low, because
  no watchdog shares it.

FLR completion
  ``hum_flr`` flushes the function's RX and TX queues, runs the replication
  sweep (``flr_sweep_valid``, ``flr_sweep_func``, ``flr_sweep_done``), and
  then waits until the function's RX accounts (``func_min_used``,
  ``func_shared_used``, ``func_headroom_used``, each charged and released per
  copy) and TX account (``func_used``) read zero, its doorbell FIFOs are empty
  (``db_pending``) and none of its queues is in drop mode (``wd_drop``).
  While they do not, it flushes the queues again every 256 cycles, so a frame
  enqueued while the first flush ran cannot keep the FLR open. A frame of the
  function that a read context has begun to read keeps it open until its last
  beat has left, even if its first beat is still in the egress FIFO. Every
  other frame of the function in a read context is discarded as described
  under Discards in the read contexts, whatever waits ahead of it.
  The RX read engine reports the frames of the function it holds on
  ``inflight_hit[h]`` for ``inflight_func``, registered, and the check also
  needs every bit low. A PD counts from its push into the context until it is
  discarded or its link entry retires, which is after its last beat has left
  the link and its copy count is known.

``stat_req_valid``, ``stat_req``, ``stat_rsp_valid``, ``stat_rsp`` (``hum_csr`` to ``hum_stats``)
  The register block raises ``stat_req_valid`` in the access phase of an APB
  access to 0x0600 to 0x07FF and holds it, with ``stat_req`` stable, until
  ``stat_rsp_valid`` is high for one cycle. It then completes the APB access
  with ``stat_rsp.rdata`` and ``stat_rsp.err``. ``stat_req.addr`` is the byte
  offset from 0x0600.

Statistics events (inputs of ``hum_stats``)
  * ``rx_ev_valid``, ``rx_ev``: the admission events that the register block
    also counts.
  * ``host_frame_valid[h]``, ``host_frame[h]``: the last beat of a frame taken
    on host link ``h`` (``m_host_tvalid``, ``m_host_tready``, ``m_host_tlast``),
    with the link's sideband.
  * ``port_frame_valid[p]``, ``port_frame[p]``: the same on port ``p``.
  * ``tx_drop_valid``, ``tx_drop``: a fetched frame dropped by TX ingress for
    an error, with its function, class and length.
  * ``xoff_req``, ``pause_rx``: the block's ports, sampled every cycle.

  Each source has its own read-modify-write pipeline over its own RAM, with
  forwarding, so every source can count in every cycle. ``hum_stats`` has its
  own initialization sweep, and its ``init_done`` joins the block's.
  ``rx_ev.whole`` marks a replicated frame dropped whole, which the statistics
  leave out.

Statistics holds (outputs of ``hum_stats``)
  * ``adm_hold`` (pulse): admission issues no decision in that cycle.
  * ``host_hold_next[h]``, ``port_hold_next[p]`` (level): the output adapter
    offers no new last beat from the next cycle. A beat already offered stays
    offered. The adapter registers the hold, so that its link outputs come
    from flops only, and the hold takes effect in the same cycle as the
    statistics unit's own copy.
  * ``drop_hold`` (level): TX ingress ends no frame.

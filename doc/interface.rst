Interface Specification
=======================

Humidity-TM is the shared-buffer traffic manager of a multi-host 2x100GbE NIC.
On the receive side (RX) it takes frames from the MAC and steering logic,
admits one copy per destination function into a shared cell buffer and
schedules the copies onto one AXI4-Stream per PCIe host. On the transmit side
(TX) it takes doorbells from the DMA engine, fetches each frame once buffer
space is reserved for it and schedules the frames onto the network ports. This
note specifies everything seen at the ports of ``hum_top`` and in its
registers. Where the reference model or a test and the RTL disagree, this note
decides which one is fixed.

Figures are given for the large build, with the small build in parentheses
where it differs.

.. list-table:: Build sizes
   :header-rows: 1
   :widths: 40 20 20

   * - Figure
     - Large
     - Small
   * - Hosts
     - 4
     - 2
   * - Network ports
     - 2
     - 1
   * - Functions per host (VFs plus one PF)
     - 65
     - 17
   * - Functions
     - 260
     - 34
   * - Traffic classes
     - 8
     - 4
   * - Queues per direction
     - 2,080
     - 136
   * - RX cells of 128 bytes
     - 32,768
     - 4,096
   * - TX cells of 128 bytes
     - 8,192
     - 2,048

Function ``f = host * funcs_per_host + local``. Locals below
``funcs_per_host - 1`` are the host's VFs and the last local is its PF. The
queue of function ``f`` and class ``c`` is ``q = f * classes + c`` in each
direction. A frame of ``len`` bytes occupies ``n = ceil(len / 128)`` cells.
Frame lengths run from 60 to 9,216 bytes, so ``n`` runs from 1 to 72.

Conventions
-----------

* Everything runs on ``clk`` at 360 MHz. All inputs are sampled and all
  outputs change at the rising edge.
* A stream transfer (a *beat*) takes place in a cycle where ``tvalid`` and
  ``tready`` are both high. ``tvalid`` never waits for ``tready``, and data,
  ``tkeep``, ``tlast``, ``tuser`` and sideband hold while ``tvalid`` is high
  and ``tready`` is low. The same holds for ``valid``/``ready`` handshakes.
* A *pulse* port has a ``valid`` and no ready. The block takes one transfer in
  every cycle where ``valid`` is high.
* The first beat of a frame is the first beat after ``rst_n`` rises and every
  beat after a ``tlast`` beat.
* Byte 0 of a beat is ``tdata[7:0]``, qualified by ``tkeep[0]``. Bytes are in
  frame order from byte 0 upward.
* Cycle counts are in ``clk`` cycles. Counts of cells are in 128-byte cells.

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``clk``
     - 1
     - in
     - Clock, 360 MHz.
   * - ``rst_n``
     - 1
     - in
     - Reset, active low. Asserted asynchronously, released synchronously to
       ``clk`` by logic outside the block.
   * - ``irq``
     - 1
     - out
     - Interrupt, high while any enabled bit of ``INT_STATUS`` is set. Level,
       registered.

RX ingress stream
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning and sampling
   * - ``s_rx_tdata``
     - 1024
     - in
     - Frame data, 128 bytes per beat.
   * - ``s_rx_tkeep``
     - 128
     - in
     - Byte enables. All ones on every beat except the last, and contiguous
       from byte 0 on the last beat.
   * - ``s_rx_tlast``
     - 1
     - in
     - Last beat of the frame.
   * - ``s_rx_tuser``
     - 1
     - in
     - Frame error from the MAC. Sampled with the ``tlast`` beat only.
   * - ``s_rx_tvalid``
     - 1
     - in
     - Beat valid.
   * - ``s_rx_tready``
     - 1
     - out
     - Beat accepted. Low during reset and the initialization sweep, and
       whenever the skid FIFO is full.
   * - ``s_rx_port``
     - 1
     - in
     - Network port of arrival, 0 to ``ports - 1``. Sampled with the first beat.
   * - ``s_rx_bitmap``
     - ``functions``
     - in
     - Destination functions, one bit per function. Sampled with the first
       beat.
   * - ``s_rx_class``
     - 3
     - in
     - Traffic class (PFC priority), 0 to ``classes - 1``. Sampled with the
       first beat.
   * - ``s_rx_len``
     - 14
     - in
     - Frame length in bytes, 60 to 9,216. Sampled with the first beat.

RX host links
~~~~~~~~~~~~~

There is one stream per host ``h``. The sideband of a frame is valid and
constant on every beat of the frame.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``m_host_tdata[h]``
     - 1024
     - out
     - Frame data.
   * - ``m_host_tkeep[h]``
     - 128
     - out
     - Byte enables, with the same rules as ingress.
   * - ``m_host_tlast[h]``
     - 1
     - out
     - Last beat of the frame.
   * - ``m_host_tvalid[h]``
     - 1
     - out
     - Beat valid. It may fall between beats of a frame.
   * - ``m_host_tready[h]``
     - 1
     - in
     - Beat accepted by the DMA engine. It may stay low for any time, which
       holds up this host only.
   * - ``m_host_func[h]``
     - 9
     - out
     - Destination function of the copy.
   * - ``m_host_class[h]``
     - 3
     - out
     - Traffic class.
   * - ``m_host_len[h]``
     - 14
     - out
     - Frame length in bytes.
   * - ``m_host_ecn[h]``
     - 1
     - out
     - The copy was ECN-marked at admission. The frame bytes are never
       modified.

RX credit returns
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``rx_desc_valid``
     - 1
     - in
     - Pulse. Adds ``rx_desc_count`` receive descriptors to function
       ``rx_desc_func``.
   * - ``rx_desc_func``
     - 9
     - in
     - Function, sampled with ``rx_desc_valid``. Values at or above
       ``functions`` are ignored.
   * - ``rx_desc_count``
     - 8
     - in
     - Descriptors added, 0 to 255.
   * - ``pcie_cred_valid[h]``
     - 1
     - in
     - Pulse per host. Adds ``pcie_cred_cells[h]`` cells of PCIe posted-write
       credit to host ``h``.
   * - ``pcie_cred_cells[h]``
     - 8
     - in
     - Credit added, in 128-byte cells, 0 to 255.

TX doorbells and fetches
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``s_db_valid``
     - 1
     - in
     - Doorbell valid.
   * - ``s_db_ready``
     - 1
     - out
     - Doorbell accepted. Low during reset and the initialization sweep.
   * - ``s_db_func``
     - 9
     - in
     - Function that owns the frame.
   * - ``s_db_class``
     - 3
     - in
     - Traffic class.
   * - ``s_db_len``
     - 14
     - in
     - Frame length in bytes, 60 to 9,216.
   * - ``s_db_handle``
     - 16
     - in
     - Opaque handle, returned with the fetch.
   * - ``m_dbc_valid``
     - 1
     - out
     - Pulse. Returns one doorbell credit of queue ``m_dbc_queue``.
   * - ``m_dbc_queue``
     - 12
     - out
     - TX queue ``f * classes + c`` of the returned credit.
   * - ``m_fetch_valid``
     - 1
     - out
     - Fetch command valid.
   * - ``m_fetch_ready``
     - 1
     - in
     - Fetch command accepted by the DMA engine.
   * - ``m_fetch_func``, ``m_fetch_class``, ``m_fetch_len``, ``m_fetch_handle``
     - 9, 3, 14, 16
     - out
     - The doorbell being fetched.

TX fetched data
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``s_txd_tdata``, ``s_txd_tkeep``, ``s_txd_tlast``
     - 1024, 128, 1
     - in
     - Fetched frame, with the same beat rules as RX ingress.
   * - ``s_txd_tuser``
     - 1
     - in
     - Fetch error. Sampled with the ``tlast`` beat only.
   * - ``s_txd_tvalid``
     - 1
     - in
     - Beat valid.
   * - ``s_txd_tready``
     - 1
     - out
     - Beat accepted. Low during reset and the initialization sweep.

TX network ports
~~~~~~~~~~~~~~~~

There is one stream per port ``p``. The sideband is valid and constant on
every beat of the frame.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``m_port_tdata[p]``, ``m_port_tkeep[p]``, ``m_port_tlast[p]``
     - 1024, 128, 1
     - out
     - Frame data, with the same beat rules as RX ingress.
   * - ``m_port_tvalid[p]``
     - 1
     - out
     - Beat valid. It may fall between beats of a frame.
   * - ``m_port_tready[p]``
     - 1
     - in
     - Beat accepted by the MAC.
   * - ``m_port_func[p]``, ``m_port_class[p]``, ``m_port_len[p]``
     - 9, 3, 14
     - out
     - Source function, class and length of the frame.

Priority flow control
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``xoff_req[p][c]``
     - ``ports`` x ``classes``
     - out
     - Level, registered. High asks the MAC to send XOFF for priority ``c`` on
       port ``p``, low asks for XON.
   * - ``pause_rx[p][c]``
     - ``ports`` x ``classes``
     - in
     - Level. High while the link partner has paused priority ``c`` on port
       ``p``. Sampled every cycle.

APB
~~~

APB4 slave with a 16-bit byte address and 32-bit data. The registers are
specified under `Registers`_.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 58

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``paddr``
     - 16
     - in
     - Byte address. Bits 1:0 are ignored.
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - in
     - APB4 control.
   * - ``pwdata``
     - 32
     - in
     - Write data.
   * - ``pstrb``
     - 4
     - in
     - Write byte strobes. A byte lane with its strobe low is not written.
   * - ``pprot``
     - 3
     - in
     - Ignored.
   * - ``prdata``
     - 32
     - out
     - Read data, valid in the cycle ``pready`` is high. Zero on an error.
   * - ``pready``
     - 1
     - out
     - Transfer done. Low while ``rst_n`` is low.
   * - ``pslverr``
     - 1
     - out
     - Transfer failed, valid in the cycle ``pready`` is high.

Receive path
------------

RX ingress
~~~~~~~~~~

A frame is a run of beats ending with ``tlast``. Its sideband (port, bitmap,
class and length) is sampled with the first beat and ignored on later beats.
The frame is stored whole before any copy is sent to a host. A well-formed
frame of ``len`` bytes has exactly ``n = ceil(len / 128)`` beats, every beat
but the last has all 128 ``tkeep`` bits set, and the last beat has
``len - 128 * (n - 1)`` bits set, contiguous from byte 0.

Ingress checks each frame as below. A frame that fails any check is dropped
whole, no copy of it reaches a host, and it adds exactly one to the ingress
error counter, whatever the number of faults it has. The count is made when
the frame's ``tlast`` beat is accepted.

.. list-table:: Ingress checks
   :header-rows: 1
   :widths: 26 22 52

   * - Fault
     - Found at
     - Action
   * - Length outside 60 to 9,216
     - First beat
     - Descriptor error. No copy is tried.
   * - Empty bitmap
     - First beat
     - Descriptor error. No copy is tried.
   * - Class at or above ``classes``
     - First beat
     - Descriptor error. No copy is tried.
   * - Port at or above ``ports``
     - First beat
     - Descriptor error. No copy is tried.
   * - Long frame: beat ``n + 1`` arrives without ``tlast`` having been seen
     - First surplus beat
     - Data error. Nothing more is written, and every beat up to and
       including the next ``tlast`` is accepted and discarded.
   * - Short frame: ``tlast`` on a beat before beat ``n``
     - ``tlast`` beat
     - Data error.
   * - Length mismatch on beat ``n``: ``tlast`` with the wrong number of
       ``tkeep`` bits
     - ``tlast`` beat
     - Data error.
   * - ``tkeep`` fault: a beat other than the last not all ones, or a last
       beat whose ones are not contiguous from byte 0 or are all zero
     - That beat
     - Data error.
   * - ``tuser`` high with ``tlast``
     - ``tlast`` beat
     - Data error.

An *unterminated* frame is a long frame whose ``tlast`` is late or missing. It
is handled as a long frame. Ingress keeps accepting and discarding beats until
``tlast`` arrives, so the source must end every frame. There is no timeout.

A frame with a descriptor error never reaches admission. For a unicast frame
with a data error, admission decides and counts its copy as usual at the first
beat, and the copy is dropped when the frame ends. Its charges are then
released. A replicated frame with a data error is handled as described in
`Replication and queues`_.

``s_rx_tready`` is low during reset and the initialization sweep, and whenever
the skid FIFO is full. The skid FIFO holds ``skid_beats`` (16) beats. Beats
leave it once admission has decided whether the frame is kept, which takes one
admission cycle per frame, unicast or replicated.

Admission
~~~~~~~~~

Admission makes one decision per cycle. A frame with exactly one bit set in
its bitmap is a *unicast* frame, and its one copy is decided when the frame
arrives, in arrival order. A frame with more bits set is a *replicated* frame.
It is accepted into the replication queue or dropped whole in one cycle, and
its copies are decided later, one per cycle, in cycles that no unicast frame
needs and within the cell reads that unicast leaves (see `Replication and
queues`_). Unicast frames never wait for copies.

A copy for function ``f`` (host ``h``), class ``c``, arrival port ``p`` and
``n`` cells goes through these steps in order and stops at the first that
applies.

1. **Refused** if ``f`` is disabled or in FLR, if queue ``(f, c)`` is in
   watchdog drop mode, if the link of host ``h`` is in drop mode, if no packet
   descriptor (PD) is free, or if the frame is unicast and fewer than ``n``
   physical cells are free and unreserved.
2. **MIN pool** if ``min_used[f] + n <= min[f]``, a PD outside the headroom
   reserve is free and the cell reserve test below passes.
3. **SHARED pool** if all of ``shared_used[f] + n <= alpha(f) * (S -
   shared_total - reclaim - min_excess)``, ``shared_total + reclaim +
   min_excess + n <= S`` and ``host_used[h] + n <= host_quota[h]`` hold, a PD
   outside the headroom reserve is free and the cell reserve test below
   passes.
4. **HEADROOM pool** if class ``c`` is lossless on port ``p`` and, for a
   unicast copy, ``headroom_used[p][c] + n <= headroom[p][c]``. A copy of a
   replicated frame takes no headroom. It needs ``rep_hr_pds[p][c] <
   share``, and either the frame already holds a replicated headroom charge
   from an earlier copy or ``rep_hr_cells[p][c] + n <= share``, where the
   *replicated share* is ``share = REP_CELLS / (ports * classes)`` (256 in the
   large build and 128 in the small one at reset).
5. **Refused** otherwise. A copy of a lossless replicated frame is not refused
   here at first. It waits at the head of the replication queue instead, for
   at most one watchdog tick (see `Replication and queues`_).

**Free PDs.** The queue manager holds ``rx_cells + queues`` PDs (34,848 in
the large build and 4,232 in the small one). A PD counts as free for admission
when the queue manager reports it free and no copy that admission has admitted
and not yet enqueued or released claims it. A copy is admitted only against a
free PD, so every admitted copy finds a PD at enqueue.

**Headroom reserve.** The reserve is ``R = sum(max(0, headroom[p][c] -
hr_pds[p][c]))`` over the lossless pairs, where ``hr_pds[p][c]`` counts the
PDs held by unicast copies of port ``p`` and class ``c`` in the HEADROOM pool.
A copy adds its PD when it is admitted to the HEADROOM pool, and removes it
when the queue manager dequeues or flushes it or when it is dropped at the end
of its frame. A frame that fits its headroom needs at least one cell of it, so ``R``
covers every lossless frame that still fits. A PD outside the reserve is free
when more than ``R`` PDs are free. A unicast copy of a lossless class that
finds no such PD goes on to step 4 as if MIN and SHARED had failed, and a
unicast copy of a lossy class is then refused as a lossy drop. A unicast copy
in the HEADROOM pool may take any free PD. Taking or returning a headroom PD
therefore moves the free PDs and ``R`` together, so the PDs outside the
reserve never leak to headroom frames that have been read. The reserve sees
each take and return in the cycle it happens. Copies of replicated frames
never take reserved PDs (see `Replication and queues`_), so the check in steps
2 and 3 always passes for them. Their PDs in the HEADROOM pool are counted
apart, in ``rep_hr_pds[p][c]``, and never lower the reserve.

``alpha(f) = 2^(code - 6)`` for the function's alpha code 0 to 9, so alpha runs
from 1/64 to 8. The product is computed as a shift of ``S - shared_total -
reclaim - min_excess``, and a right shift rounds down. A negative difference leaves no
room. ``S`` is the ``SHARED_SIZE`` register.

**Cells on their way back.** A discarded or flushed unicast copy from the MIN
pool, or one that holds a headroom charge, keeps its accounts and its headroom
charge until the reclaim walker has freed the last cell of its chain. Its room
therefore never reopens ahead of its cells, and XOFF of its pair stays up
meanwhile. A discarded or flushed copy of a replicated frame releases its
accounts once the cell buffer has counted its end, unless its end completes
the copy count and the copy is in the MIN pool. An FLR therefore never waits
for a copy of its frame on another host. A MIN copy whose discard completes
the count keeps its accounts until the walker has freed the chain, as a
unicast MIN discard does. A SHARED or HEADROOM copy whose discard completes
the count releases its accounts at the count, and the frame's replicated
headroom charge goes back at the count, as after a read of the last copy.
Its chain is then counted in ``reclaim``. Other discards release their
accounts as soon as the read engine takes them, while their chains can wait
behind several maximum frames in the read engine and the walker.

``reclaim`` counts the cells that have left the accounts but are not yet back
in the free cells. These are the chains of discarded or flushed unicast copies
from the SHARED pool, of replicated frames whose last copy was read, refused
or discarded from the SHARED or HEADROOM pool, and of frames dropped at the
end of their arrival. Each is counted from no later than the release of its
accounts until the walker frees each cell. Without the count, lossy copies in
the SHARED pool could take cells that the rule keeps for the other pools
whenever arrivals outpace the walker, and a lossless copy could then be
refused at step 1. ``reclaim`` rises no later than the accounts fall, and it
falls one cycle after the walker frees a cell, so SHARED never counts a cell
as room while it is still in a chain. A cell still in its accounts is not in
``reclaim``.

**Stall reserve.** The register rule sets aside ``hosts * 72`` cells, one
maximum frame for each host link (144 in the small build and 288 in the large
one). ``hr_early`` counts the cells of frames whose headroom charge a host
link in drop mode returned early and that are not yet freed (see `PFC and
watchdog`_). These cells have left every pool and are held in the stall
reserve, so a stopped link's frame reopens its pair's headroom with free
cells behind it. At most ``hosts`` such frames are held at once, so
``hr_early`` never passes the reserve. When the frame ends, its own return is
dropped and its cells leave ``hr_early`` as they are freed, so nothing is
returned twice.

**MIN lowered below use.** A commit can lower ``min[f]`` below
``min_used[f]``. The cells above the new guarantee then count against SHARED
until they are released, as ``min_excess = sum(max(0, min_used[f] -
min[f]))`` over the functions, so no held cell belongs to no pool. A copy of
``f`` goes to the MIN pool again only once ``min_used[f] + n <= min[f]``.
The sum is taken from the accounts and the MIN values of 6 cycles before the
decision. Between commits it can only fall, because a MIN charge never passes
``min[f]``, so the lag errs towards refusing. Admission issues no slot for 6
cycles after it acknowledges a commit, so that no copy is decided against
the new values before ``min_excess`` includes them.

**Cell reserve test.** A unicast copy placed in the MIN or SHARED pool also
needs ``free_cells + hr_early >= n + hr_unused + hosts * 72``, where
``free_cells`` is the count of physical cells free and unreserved that step 1
reads and ``hr_unused = sum(max(0, headroom[p][c] - headroom_used[p][c]))``
over the lossless pairs. The right side less ``n`` is the unused headroom
plus the unused stall reserve. A short overcommit of the pools, after a
commit that lowered a MIN or while discarded chains wait for the walker,
therefore delays a MIN or SHARED copy instead of costing a later headroom
copy its cell. A copy that fails the test goes on to step 4 as if MIN and
SHARED had failed. Copies of replicated frames hold cells reserved within
``REP_CELLS`` and do not take the test.

``hr_unused`` is summed from the accounts of 5 cycles before the decision. A
charge in those cycles only lowers the true sum. A headroom return raises it
as its cells come back, so the cells of every headroom return that reached
admission in the 7 cycles before the decision are added to the right side,
and a return can count twice for a cycle or two. ``free_cells`` and
``hr_early`` are taken in the cycle of the decision. The test therefore errs
towards refusing.

The last end of a replicated frame moves its cells from the MIN pool, a
replicated share or ``REP_CELLS`` into ``reclaim``, except for a MIN discard.
Where SHARED has room left, the counts take it from SHARED and the rule holds.
Cells beyond SHARED's room are not counted against any other pool, so a
lossless replicated frame is never refused at ``REP_CELLS`` because another
function's cells are on their way back, and the cell reserve test delays MIN
and SHARED copies meanwhile. Such cells can still meet a headroom copy at the
physical check of step 1 until the walker has freed them.

The limits in these rules are register fields:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Name in the rules
     - Register field
   * - ``min[f]``, ``w[f]``, alpha code, enable
     - ``FUNC[f]``: ``MIN``, ``WEIGHT``, ``ALPHA``, ``ENABLE``
   * - ``S``, ``host_quota[h]``
     - ``SHARED_SIZE``, ``HOST_QUOTA[h]``
   * - lossless, ``headroom[p][c]``
     - ``PC_HEADROOM[p][c]``: ``LOSSLESS``, ``HEADROOM``
   * - ``xoff_thr[p][c]``, ``xon_thr[p][c]``
     - ``PC_THRESH[p][c]``: ``XOFF``, ``XON``
   * - ECN enable, mark threshold, strict, ``class_weight[c]``
     - ``CLASS[c]``: ``ECN_EN``, ``ECN_THR``, ``STRICT``, ``WEIGHT``

The accounts are in cells and are charged per copy, except the headroom of a
port and priority, which is charged per frame.

.. list-table:: Accounts
   :header-rows: 1
   :widths: 28 72

   * - Account
     - Holds
   * - ``min_used[f]``
     - Cells of ``f``'s copies in the MIN pool.
   * - ``shared_used[f]``
     - Cells of ``f``'s copies in the SHARED pool.
   * - ``shared_total``
     - Cells of all copies in the SHARED pool.
   * - ``host_used[h]``
     - Cells of all copies of ``h``'s functions, in every pool.
   * - ``depth[q]``
     - Cells of the copies held for queue ``q``, in every pool.
   * - ``lossless_used[p][c]``
     - Cells of the copies of class ``c`` from port ``p`` in the MIN and SHARED
       pools. PFC uses it only while ``c`` is lossless on ``p``.
   * - ``headroom_used[p][c]``
     - ``n`` for each unicast frame from port ``p`` with class ``c`` in the
       HEADROOM pool.
   * - ``rep_hr_cells[p][c]``
     - ``n`` for each replicated frame from port ``p`` with class ``c`` that
       holds a replicated headroom charge.

A unicast copy placed in the HEADROOM pool charges ``n`` to
``headroom_used[p][c]``. The first copy of a replicated frame placed in the
HEADROOM pool gives the frame a *replicated headroom charge* instead, of ``n``
to ``rep_hr_cells[p][c]``. Later copies of that frame that reach step 4 ride
on the charge, whatever the share left. A unicast charge is returned when the
copy's last cell has been read, or when the walker has freed the chain of a
discarded copy. A replicated charge is returned when the cell buffer counts
the end of the frame's last copy, whether that copy was read, refused or
discarded. The frame's cells are then counted in ``reclaim`` until the walker
has freed them, unless a MIN discard ended the frame and keeps its accounts
(see `Admission`_).

The headroom of a pair therefore serves unicast frames only. A replicated
frame can wait in the replication queue long after XOFF stopped the partner,
and if its copies took headroom when they were decided, the partner's last
unicast frames would find none. Replicated charges have their own room of one
share per lossless pair, which the register rule keeps out of the pools. A
host that reads slowly or not at all therefore holds at most one share of its
pair, and its charges pause only that pair (see `PFC and watchdog`_). A first
copy that finds the share full waits at the head like any lossless copy that
no pool takes.

A copy holds its charges until its last cell has been read onto the host link,
or until it is discarded by a drop at end of frame, a flush, an FLR or the
drop mode of its host link. A unicast copy discarded from the MIN pool or
with a headroom charge holds them until its cells are free (see
`Admission`_). Frames waiting in a host's output and frames being
streamed therefore count. The exceptions are the frames that a host link in
drop mode holds. The frame it has begun to read returns its headroom charge
while its cells move to the stall reserve, and that frame and every frame
whose beats wait in the link's egress FIFO leave ``lossless_used`` while
their MIN or SHARED cells stay in their pool (see `PFC and watchdog`_).

A copy is refused as a **lossless drop** when its class is lossless on its
port and it was refused at step 1 for lack of a PD or of cells, when it is
refused at step 5 (a unicast copy at once, a replicated copy at its wait
bound), or when its replicated frame was dropped whole on arrival. Every other
refused copy is a **lossy drop**, including copies refused because the
function is disabled or in FLR. Copies refused in watchdog drop mode are
watchdog drop events, which the registers count as lossy drops and as watchdog
drops.

An admitted copy of a lossy class is **ECN-marked** if ECN is enabled for its
class and ``depth[q]`` after the copy's charge is greater than the class mark
threshold. Lossless copies are never marked.

**Charge time.** The copy of a unicast frame is charged in cycle ``t + 7``,
where ``t`` is the cycle in which the frame's first beat is accepted, and the
accounts hold the charge from ``t + 8``. This holds for back-to-back frames.
The charge comes one cycle later for each frame ahead of it that ended with a
data error, waits for the few cycles in which admission acknowledges a
configuration commit, waits one cycle for each slot that a statistics access
holds (see `Statistics`_), and waits while the
queue manager holds off enqueues for long enough to fill admission's queue of
decided copies. The copies of a replicated frame are charged when they are
decided, in cycles that unicast frames leave free, so their charge time has no
bound. Tests check the outcome of such a copy only where no unicast charge can
fall between the frame's arrival and the copy's decision, or against the
rules with the accounts at either end of that span.

A copy read onto its host link releases its accounts, other than a headroom
charge, in cycle ``b + 3``, where ``b`` is the cycle in which its last beat is
taken on the link, and a copy charged in cycle ``b + 7`` or later sees the
room. The release comes one cycle later for each release that takes the
account port ahead of it, and that of a replicated copy also waits for its
copy count.

A copy sees the watchdog drop mode of its queue and of its host link, the FLR
state and the enable of its function as they are three cycles before its
charge (cycle ``t + 4``
for a unicast copy). A copy decided in the cycle its queue enters or leaves
drop mode therefore follows the mode of that earlier cycle.

Each copy decision is one event for the counters with a count of one:
admitted, admitted and marked, lossy drop, lossless drop or watchdog drop. A
replicated frame dropped whole on arrival is one lossy or lossless drop event
whose count is its number of copies, reported for the lowest function of its
bitmap. An admitted unicast copy later dropped for a data error stays counted
as admitted.

Software keeps the pools within the buffer (see `Register rules`_), and with
the replication queue and the stall reserve the rule reads ``sum(FUNC.MIN) +
SHARED_SIZE + sum(HEADROOM + share of lossless pairs) + REP_CELLS + hosts *
72 <= rx_cells``. Cells in ``reclaim`` and ``min_excess`` count against
``SHARED_SIZE``, cells in ``hr_early`` against the stall reserve, and the
chains of unicast MIN and headroom discards and of replicated MIN discards
that end their frame stay in their own pools. The rule therefore holds with
every pool full while discarded chains wait for the walker, except for the
last ends of replicated frames described above. The physical check in step 1
stops an overrun when the rule is broken, and in those cases. A copy refused
there for lack of cells is a lossless drop if its class is lossless on its
port, so a broken rule shows in the lossless drop counter rather than as a
corrupted buffer.

Replication and queues
~~~~~~~~~~~~~~~~~~~~~~

The frame is stored once. Every admitted copy becomes a PD on the tail of
queue ``(f, c)``. A unicast copy is enqueued at the end of its frame. The
cells are freed once, after the last copy has been read or discarded.

A replicated frame of ``n`` cells that arrives is dropped whole if any of
these holds, and accepted otherwise:

* the replication queue holds ``rep_entries`` frames (1,024 in the large build
  and 512 in the small one),
* the cells held by the queue plus ``n`` would pass ``REP_CELLS``,
* fewer than ``n`` physical cells are free and unreserved,
* the class is lossy on the arrival port and the queue holds
  ``REP_LIMIT.LOSSY`` frames or more.

An accepted frame reserves its ``n`` cells and is written as it arrives. Its
entry keeps the frame and the functions whose copies are still to be decided.
The copies of the entry at the head of the queue are decided one per free
cycle, lowest function first, once the frame's last beat has arrived. The
cells held by the queue are those of the frames whose copies are not all
decided. They belong to no account, so ``REP_CELLS`` keeps them out of the
MIN guarantees and the headroom.

A copy leaves the queue only while the free PDs outside the headroom reserve
cover it and every copy already being decided. Otherwise the head of the queue
waits. Its copies are never refused for lack of a PD, and unicast frames keep
taking the reserve meanwhile.

**Read limit.** Every copy is dequeued and read on its own, and the RX buffer
reads one cell per cycle in all. Copies therefore compete with unicast frames
for cell reads as well as for admission slots, and a copy also leaves the
queue only while a read allowance covers it. The allowance gains one cell in
every cycle and loses

* the cells of every unicast copy admitted,
* one cell for every PD that the queue manager flushes, for the dequeue cycle
  it takes,
* the cells of every copy that the head issues, whether the copy is then
  admitted or refused.

A copy issues while the allowance holds at least 72 cells, whatever its own
length. The allowance is 144 cells at reset and never rises above 144, and it
stops falling at -512. A copy that goes back to the head in a wait keeps what
it spent and issues again at no cost.

The block's broadcast limit is therefore given in cells per cycle. Copies of
replicated frames take on average at most ``1 - u - d`` cells per cycle, where
``u`` is the unicast cells admitted per cycle and ``d`` the PDs flushed per
cycle. Over any span of ``t`` cycles that ends with the issue of a copy, and
in which the allowance does not reach -512, the cells of the copies issued,
the unicast cells admitted and the PDs flushed add up to at most ``t + 144``.
At 64-byte line rate on both ports unicast takes 0.83 cells per cycle, which
leaves about 0.17 one-cell copies per cycle. At 129-byte line rate it takes
0.93, which leaves about 0.03 two-cell copies per cycle.

Replicated frames above the limit stay in the replication queue. Lossy frames
that arrive while it holds ``REP_LIMIT.LOSSY`` entries are dropped whole, and
lossless frames raise ``rep_xoff`` at ``REP_LIMIT.XOFF`` entries or at the
cell level. Sustained lossless broadcast above the limit therefore pauses the
unicast tenants of its pairs, and of every other lossless pair, for as long
as it lasts. A copy held back by the allowance is not refused and is not
counted. The copies of a frame dropped whole are counted as one lossy or
lossless drop event whose count is the frame's number of copies, reported
for the lowest function of its bitmap (see `Admission`_). Unicast frames are
never held back by the allowance.

**Waiting head.** A copy of a lossless replicated frame that no pool takes at
step 4 is not refused. It goes back to the head of the queue with every copy
decided after it, and the head waits. The frame's charge comes only when its
copies are decided, which can be long after XOFF would have stopped the link
partner, so the copy must not be dropped. We use these rules:

* The waiting copy is decided again, with the accounts of that later cycle,
  in every free admission cycle in which the PD test above passes. It is
  admitted once MIN or SHARED room returns, or once the pair's replicated
  headroom charges and PDs leave room within the share.
* It is refused as step 1 says once its function is disabled or in FLR or
  its queue is in watchdog drop mode. Once its class is no longer lossless on
  its port, a refusal at step 5 is a lossy drop.
* Later copies of the same frame and every later replicated frame wait behind
  it, so the copies of each queue stay in arrival order. The queue keeps
  accepting frames up to its limits, and ``rep_xoff`` covers the wait.
* Unicast frames never wait behind it. They are decided on arrival as before,
  and they can pass the waiting copy in its own queue, as other unicast frames
  can.
* A waiting head retries only in cycles that unicast leaves free.

**Wait bound.** A host that stops reading would otherwise hold the head, and
with it every replicated frame of every function, for as long as it stays
stalled. The watchdog is off at reset, so the wait has a bound of its own. It
uses the watchdog tick ``T = max(WDOG_TICK, queues)`` whatever ``WDOG_LIMIT``
is:

* The wait timer starts when a copy first goes back to the head. It stops
  when that copy is decided, whether admitted or refused.
* A waiting copy decided again ``T`` cycles or more after it first went back
  is refused at step 5 and counted as a lossless drop. The head then moves on
  as after any refusal, and the copy ends with its entry as other refused
  copies do.
* After such a refusal the head does not wait until ``T`` cycles have passed
  with no copy refused this way. Until then a lossless replicated copy that no
  pool takes is refused at once as a lossless drop, and each such refusal
  starts the ``T`` cycles again.

The copy is refused within ``T + 8`` cycles of its first wait when unicast and
the PD test leave the slot free. A stalled host therefore costs the other
functions one wait of ``T`` cycles (182 us at the reset value), not one for
each frame, and ``rep_xoff`` rises only if the frames that arrive in that time
reach a level. Note that the refusals after a bound apply to every function,
so in the tick after a stalled host is found, a copy whose host would return
room a little later is refused too. Outside that tick a host that returns room
within a tick loses no copy.

**Replicated headroom PDs.** Copies of replicated frames in the HEADROOM pool
of pair ``(p, c)``, the one that made the frame's replicated charge and those
that ride on it, hold ``rep_hr_pds[p][c]`` PDs, all taken from outside the
reserve. A copy adds its PD when it is admitted and removes it when the queue
manager dequeues or flushes it. At ``REP_CELLS / (ports * classes)`` PDs (256
in the large build and 128 in the small one at reset) a further copy for the
HEADROOM pool of the pair waits as above. The cells that ``REP_CELLS`` keeps
out of the pools hold no PD, so within the register rule these PDs never take
one that the pools need. A copy that fits its MIN pool, and a unicast copy
that fits its headroom, then always find a PD, whatever broadcasts other
functions receive.

The first copy of a replicated frame placed in the HEADROOM pool gives the
frame its replicated headroom charge, and later copies ride on it (see
`Admission`_). The charge is returned when the frame's cells are freed. Copies
that are refused, or cleared by an FLR, end together when the entry's last
copy is decided, and the cells are freed by the copy that ends last, whether
it was read, discarded or refused. A replicated
frame that ends with a data error is dropped whole at its end. None of its
copies is decided or counted, and it adds only the ingress error.

**Replication XOFF.** ``rep_xoff[p][c]`` is high for every pair ``(p, c)``
that is lossless while the queue holds at least ``REP_LIMIT.XOFF`` frames, or
while it holds cells and they reach ``REP_CELLS - ROOM``. The ports and
classes of the frames held do not matter, because a port can switch to
another lossless class within its response. ``ROOM`` is ``ports * (252 +
72) + 87`` cells, 735 in the large build and 411 in the small one. The PFC unit
ORs ``rep_xoff`` into ``xoff_req[p][c]``. It follows the counts two cycles
late, so it rises in cycle ``t + 9`` for a frame whose first beat was taken in
cycle ``t`` and whose acceptance crosses a level. Both counts fall when the
entry's last copy is decided, so an entry whose last copy waits at the head
still counts. An entry dropped at its end counts until it reaches the head.
The entry limits of acceptance (``rep_entries`` and ``REP_LIMIT.LOSSY``)
count an entry only until its last copy leaves the head.

The reset values are ``rep_entries / 4`` for ``REP_LIMIT.LOSSY``,
``rep_entries / 2`` for ``REP_LIMIT.XOFF`` and ``rx_cells / 8`` for
``REP_CELLS``. The room above each level must hold what the ports deliver
within the 1.5 us response, because a lossless frame that finds a limit
reached is dropped whole. One port delivers 223 64-byte frames in 540 cycles,
the skid FIFO holds 16 more and about 6 are in the pipeline. In cells, one
port delivers 252 cells of 129-byte frames and a jumbo frame that had already
started (72 cells), and the skid FIFO holds 87 cells (15 one-beat frames and a
jumbo frame).

.. list-table:: Replication XOFF levels at reset
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Build
     - Frame level
     - Frame room
     - Frames needed
     - Cell level
     - Cell room
     - Cells needed
   * - Large (2 ports)
     - 512
     - 512
     - 468
     - 3,361
     - 735
     - 735
   * - Small (1 port)
     - 256
     - 256
     - 245
     - 101
     - 411
     - 411

The cell level of the small build is conservative, and software can raise
``REP_CELLS`` within the register rule.

**FLR sweep.** An FLR of function ``f`` clears ``f`` from every entry of the
queue in one pass. The pass takes ``rep_entries`` cycles and a few more while
no replicated frame arrives, and at most ``2 * rep_entries + 16`` cycles in
any case, because replicated frames are accepted at most every other cycle
while it runs. A copy of ``f`` that is cleared is never decided and is not
counted as an event. A copy of ``f`` already leaving the queue when the sweep
starts, or waiting to be decided again, is refused as a lossy drop, even if it
is decided after the sweep has ended. A copy leaves the queue when the head
issues it, three cycles before it is decided. When a copy waits, the copies
issued after it go back with it, at most three and possibly of later entries,
and they are issued again after it. The waiting copy and these copies count as
leaving the queue until they are decided, and the sweep clears only copies
that the head has not issued. The sweep starts as soon as no other FLR's sweep
runs, in parallel with the flushes, and a copy of ``f`` decided before the
sweep reaches its entry is refused and counted as a lossy drop. Every frame
accepted while ``f`` is in FLR, from the start of the FLR until it completes,
loses its copy for ``f`` at acceptance. Such a copy is never decided, is not
counted as an event and ends with its entry like a swept copy, so no frame
accepted during the FLR can reach the function's next tenant.

Order:

* Every queue is FIFO.
* Unicast frames enter their queues in arrival order. Copies of replicated
  frames enter their queues in the arrival order of their frames and, within a
  frame, in bitmap order. A copy can enter a queue after a unicast frame of
  the same queue that arrived later. A copy never enters a queue ahead of a
  unicast frame of that queue that arrived earlier.
* A host receives its frames in grant order (see below), and every frame is
  sent whole, with no beats of another frame between its first and last beat.
* The order of frames on different host links is free.

Host scheduler
~~~~~~~~~~~~~~

Each host link has its own scheduler. It picks a function by weighted fair
queuing (WFQ) and serves classes inside the function.

**Eligibility.** Function ``f`` is eligible when it is enabled, not in FLR,
has at least one non-empty queue and has a non-zero descriptor count. PCIe
credit is not part of eligibility.

**WFQ.** Each function has a finish tag ``T[f]`` and a weight ``w[f]`` of 1 to
255. Tags have ``tag_frac`` (4) fraction bits. The charge of a decision is the
integer part of ``2048 * 16 / w[f]``, plus one unit when a residue of the
remainders reaches ``w[f]``, so the charge is exact over any run of decisions to
within one unit of ``2^-4``. The next turn of ``f`` starts at ``T[f]``, or at
``max(T[f], Vs)`` when ``f`` has just become eligible (``Vs`` is defined
below, and taken after any move in the cycle in which ``f`` became eligible),
and finishes one charge later, its residue unit included. Among
eligible functions the scheduler picks the smallest finish tag of the next
turn, taken relative to ``Vs``. Ties go to the first function at or after a
round-robin pointer, which then moves past the winner. ``T[f]`` takes the
winner's finish tag, and the decision virtual time ``V`` takes it too. One
search can decide several functions. Each function tied with the winner whose
next turn finishes at the winner's finish tag is decided after it, one per
cycle, in round-robin order from the pointer, which is the order in which
further searches would decide them.

**Turns decided ahead.** A decision starts a *turn* of its function, which
is served by one or more grants. Turns can be decided before the grant engine
reaches them. A turn *finishes* when the done of its last grant reaches the
scheduler, or when it ends without a grant. A turn whose last done leaves
credit to be judged (Byte credit) finishes only when the judgment clears the
credit, and one that goes on finishes when it ends again. The oldest turn
that has not finished, is not waiting as a named turn (below) and is not
waiting to be judged or to go on is the turn in service. A turn that goes on
counts as younger than every turn with a grant issued before it went on.
The host keeps a service virtual time ``Vs``, the finish tag of the turn in
service, as self-clocked fair queuing takes the finish tag of the frame in
service, and ``Vn``, the start tag of the turn in service. With no turn
unfinished both hold. ``Vs`` and ``Vn`` therefore pass a turn while it waits
to be judged or to go on, and return to its tags once it goes on and the
turns ahead of it have finished. The tag of a function that is not eligible
is raised to ``Vn``. The tag of an eligible function is not, so a function
that stays eligible keeps its place when ``Vs`` passes its tag.

**Withdraw.** A function that is eligible while some turn is unfinished, and
whose next turn would finish below ``V``, has joined behind turns decided
ahead. Its finish tag for the withdraw is ``e = max(T[f], Vn)`` plus its next
charge, or ``T[f]`` plus its next charge for a function that was already
eligible, with ``T[f]`` and the charge taken before any decision in the same
cycle. ``Vn`` is used rather than ``Vs`` because the scheduler cannot tell
whether the turn in service has sent a frame, and one that has not is taken
back. A joiner found after the cycle in which it became eligible names from
``Vs``, because its tag has been raised there. When several functions join in
one cycle, the lowest-numbered is taken, and the others are found again once
this withdraw is done. The scheduler offers no new grant until it has named
every turn decided and not finished whose finish tag is above ``e``, which it
does in one cycle. Tags are compared modulo ``2^20``, as differences whose top
bit gives the sign. Then:

* a named turn that has issued no grant is refunded at once,
* ``withdraw_turns`` carries the numbers of the named turns that have issued a
  grant, for one cycle (the withdraw cycle),
* the grant engine takes back whole turns only. A named turn that has
  dequeued a frame in or before the withdraw cycle is kept, a frame dequeued in
  the withdraw cycle included, and each of its grants ends as usual. Each grant
  of a named turn with no frame dequeued by then ends with reason
  ``GRANT_WITHDRAWN``, bytes 0 and frames 0, and no frame of that turn is
  dequeued afterwards. Dones stay in grant order,
* a named turn issues no further grant until its dones decide it. A turn with
  a done other than ``GRANT_WITHDRAWN`` is kept. It goes on, and is charged
  and credited, exactly as a turn never named, so the withdraw clears no
  credit. A grant that had already ended before the withdraw cycle counts as
  such a done, whatever its frames,
* a turn waiting to be judged or to go on (Byte credit) is already kept, so
  naming it changes nothing. A turn that has gone on takes a new number with
  its next grant, and its grants after it went on count for the grant engine
  as those of a new turn. A withdraw that names that number takes back each
  of those grants that has dequeued no frame, and the turn goes on from the
  same credit and grants those classes again,
* a named turn whose grants all end ``GRANT_WITHDRAWN`` is refunded: the tag,
  residue, byte credit, class deficits and class pointer of its function
  return to their values before the turn, except that a tag is raised as
  under Weight commit when the function's weight has changed since the turn
  was decided. A withdrawn done gives back the class quantum its pick added,
* ``V`` takes ``e`` (a kept named turn finishes above it), the round-robin
  pointer moves to the joiner, and a function with a named turn not yet refunded or kept is
  not decided. The joiner keeps its start at ``Vs`` even when the turn in
  service is among those refunded, so that turn can be decided again ahead of
  it.

A search that was running when a function became eligible did not see it. A
decision from such a search is dropped uncharged and made again when its finish
tag is above the finish tag of a function that became eligible during the
search, the same test as naming. A search running in the naming cycle is always
dropped and made again. A tied function is decided only while it is still
eligible and no other eligible function has a lower key, and only until a
joiner is found or a tag moves by a refund or a weight commit. Otherwise it
and the rest of the tie are searched again. An FLR of another function does
not end a tie. A dropped
decision charges nothing and moves no pointer. A function with a named turn
not yet refunded or kept is neither decided nor found as a joiner.

A refund never crosses an FLR. The FLR of ``f`` marks every
turn of ``f`` that is decided and not finished, and a marked turn that is
refunded leaves the tag, residue, credit, deficits and class pointer as the FLR
set them, so the next tenant of ``f`` starts at ``Vs``.

A function that becomes backlogged therefore waits only for turns that finish
no later than its own next turn would, and for named turns that had already sent
a frame. A refund in the cycle of a weight commit that changes the function's
weight counts as one after it, so the tag is raised and the residue restarts
from zero. The order of decisions after a withdraw is not specified.

**Weight commit.** Decisions go on while a commit is pending. Each host
scheduler divides the charges of the changed shadow weights, one function in
about 18 cycles, and acknowledges the commit when all are ready. The new
function weights and charges take effect together from the second cycle after
the copy, and every decision before that uses the old ones. Class weights and
strict bits are read from the active copy and apply to class picks from the
second cycle after the copy. A shadow weight written while a commit is pending can reach the active copy
before its charge is ready. That function is then charged at its previous
weight until the scheduler has divided the new one.

A change of charge never leaves the tag of a backlogged function more than one
charge, at the weight in force, behind ``V``. Such a tag trails ``V`` by up to
one charge at the old weight, so in the cycle in which its charge changes, an
eligible function whose next turn finishes at or above ``V`` (one that has not
joined behind turns decided ahead) has its tag raised to ``V`` less the
integer part of its new charge, if it is below that. Its next turn then
finishes no earlier than ``V``. A joiner keeps its tag
for the withdraw. A refund of a turn decided at another weight raises the
tag it gives back in the same way, against ``V`` at the refund
(``e`` in the naming cycle). The search
running when a charge changes is dropped and made again, and no decision is
made in that cycle or the two after it, so every later decision sees the new
charges and tags.

**Byte credit.** Each decision adds 2,048 bytes to the function's signed byte
credit ``C[f]``. The function is then served while ``C[f] > 0``. A grant
passes the queue and the credit to the grant engine, which dequeues frames of
that queue while the credit left is positive, the queue is not empty and the
function's descriptor count is not zero. A grant of a weighted class also stops
once it has taken the class deficit it was given (below). The bytes taken are subtracted, so
``C[f]`` can go negative by up to one frame less one byte, and a negative
credit is carried into the next decision, which may then issue no grant.
A positive credit is cleared to zero when all of the function's queues have
run empty (for a closed turn, as judged below) or its descriptor count reaches
zero, so a decision never grants more than 2,048 bytes.

A turn can close while its last grants run, once it has nothing left to grant,
and frames can arrive before they end. When the last done of a closed turn
leaves ``C[f] > 0`` and a descriptor (the count less that done's frames is not
zero), the credit is judged from the function's eligibility no earlier than the
third cycle after that done. A frame that has arrived by then keeps the
credit, even in a queue that a grant of the turn ran empty. If the function is
eligible, the turn *goes on*: it is served again from ``C[f]`` by the rules
below, ahead of the decided turns that have issued no grant, with no new
decision, so nothing is charged or added to ``C[f]``. Otherwise the credit is
cleared. A turn that goes on can close and go on again in the same way.

**Classes.** While ``C[f] > 0``, the highest backlogged strict class of ``f``
is served first, with a grant of ``C[f]``. When no strict class is
backlogged, the weighted classes are served by deficit round robin with a
quantum of ``2048 * class_weight[c]`` bytes:

* Each weighted queue keeps a signed deficit ``D[q]``, and each function a
  class pointer.
* The first backlogged weighted class at or after the pointer is visited. If
  its deficit is not positive, the quantum is added. If the deficit is still
  not positive, the pointer moves on without a grant, except when the class is
  the only backlogged weighted class, whose deficit is then set to the quantum.
* A visited class with a positive deficit is granted ``min(C[f], D[q])``.
  The bytes taken come off both ``D[q]`` and ``C[f]``.
* The pointer moves to the next class when the queue runs empty or ``D[q]`` is
  no longer positive, also when ``C[f]`` runs out on the same frame. It stays
  when ``C[f]`` or the descriptor count runs out with ``D[q]`` still positive.
* A queue that runs empty restarts from a deficit of zero, and so does a class
  that the pointer passes because it is no longer backlogged. Otherwise a
  negative deficit is carried. A grant takes at most one frame less one byte
  past ``D[q]``.
* A flush of a weighted queue counts as the queue running empty, so its
  deficit restarts from zero and the pointer moves past it.

The fairness target is the bound of self-clocked fair queuing: two
continuously backlogged functions ``i`` and ``j`` on one host link receive
bytes ``S_i`` and ``S_j`` with ``|S_i / w_i - S_j / w_j| <= L_i / w_i + L_j /
w_j``, where ``L_i = L_j = 2048 + 9216`` (one decision's grant plus one maximum
frame). The exact grant sequence depends on pipeline timing and is not
specified. Tests check the bound with exact fractions.

**PCIe credit.** One frame takes ``n`` cells of its host's PCIe credit and one
descriptor of its function. A grant whose next frame needs more credit than
the host has waits, without ending, until enough credit has returned. This
holds up only that host.

Credit returns
~~~~~~~~~~~~~~

* Descriptor counts are per function and PCIe credits are per host. Both are
  zero after reset and after an FLR of the function (descriptors only).
* A PCIe credit return counts from the cycle after its pulse, and a
  descriptor return from the second cycle after its pulse. A frame dequeued
  while a return is added subtracts its own at the same time, and both take
  effect.
* A count that would pass 65,535 saturates at 65,535 and sets the overflow
  flag of its kind (``DESC_OVF`` for any function, ``PCIE_OVF[h]`` per host)
  in ``INT_STATUS``.
* A frame of a function in FLR that is discarded after it was granted to
  host ``h`` returns its ``ceil(len/128)`` cells of PCIe credit to ``h``. The
  return is added like a return pulse, one to four cycles after the discard,
  and a return pulse in the same cycle is added as well. A flushed frame took
  no credit and returns none. A frame that a link's drop mode discards
  returns its PCIe credit in the same way.
* A frame that a link's drop mode discards, of a function not in FLR, also
  returns the one RX descriptor its grant took. The descriptor is added to
  the function's count two cycles after the discard, in the cycle after its
  ``link_discard_valid`` event, like a return pulse of one, and a return
  added or a grant's dequeues in the same cycle also take effect. A frame of a
  function in FLR returns no descriptor, because the FLR clears the count.
  No register shows the count. A testbench reads it back at the ports as the
  frames the function can still be sent: after the link leaves drop mode, a
  function that has posted ``n`` descriptors receives ``n`` frames less those
  delivered to its host, the discarded ones not counted. In simulation the
  count is ``g_host[h].u_sched.desc_cnt[l]`` in ``hum_top``, for local
  function ``l`` of host ``h``.
* Returns are taken from the first cycle after ``rst_n`` rises, including the
  initialization sweep. A descriptor return for a function in FLR is counted
  and then cleared when the FLR completes. A return in the cycle in which
  the FLR's ``flr_active`` bit falls, the cycle after its completion, is
  kept.

PFC and watchdog
~~~~~~~~~~~~~~~~

Only a (port, priority) pair whose class is lossless on that port takes part.
For every other pair ``xoff_req`` is low.

**XOFF.** ``xoff_req[p][c]`` rises when ``lossless_used[p][c] >=
xoff_thr[p][c]``, ``headroom_used[p][c] > 0`` or ``rep_hr_cells[p][c] > 0``.
It falls when ``lossless_used[p][c] <= xon_thr[p][c]`` and both
``headroom_used[p][c]`` and ``rep_hr_cells[p][c]`` are zero. When both
conditions hold, ``xoff_req`` is high. It changes within 4 cycles of the
charge or release that crossed the threshold. The defaults (both thresholds
0xFFFF) raise XOFF on headroom alone. The replication queue also raises XOFF
for a lossless pair while it holds ``REP_LIMIT.XOFF`` entries or more, or
cells at its cell level (see `Replication and queues`_), independently of the
thresholds.

A replicated headroom charge takes no headroom, but it holds XOFF of its pair
like headroom, so that the watchdog's second rule finds a queue that reads such
a copy slowly, as it did when these copies took headroom.

**Headroom.** The default headroom of 416 cells per lossless port and priority
covers two 9,216-byte frames (144 cells), 1.5 us at 100 Gb/s of 129-byte
frames (252 cells) and 20 cells of skid FIFO and XOFF latency. Only unicast
frames use it. XOFF falls only when ``headroom_used`` is zero, so the headroom
is empty whenever XOFF rises, and every unicast frame that it takes before XOFF
falls again arrived at most 20 cells before XOFF rose or within the response.
Lossless operation is guaranteed when the link partner stops within 1.5 us of
the XOFF request leaving the block.

**Watchdog.** A lossless queue is a queue whose class is lossless on at least
one port. The watchdog divides time into ticks of ``T = max(WDOG_TICK,
queues)`` cycles, counted from the first cycle after ``rst_n`` rises. The
ticks of queue ``q`` end ``q`` cycles after each multiple of ``T``, so every
queue is judged on exactly ``T`` cycles, and the first, shorter tick after
reset is not judged. A commit that changes ``WDOG_TICK`` can shorten or
lengthen the tick in progress. A tick is *stalled* for a lossless queue when the queue
is non-empty at the end of the tick and either

* no frame was dequeued from it during the tick, or
* XOFF was held by occupancy, headroom or a replicated headroom charge for
  its class ``c`` on some port ``p`` through the whole tick, the queue was
  never empty during the tick, and its count of charged frames is not zero at
  the end of the tick.

A frame is *charged* when its PD takes cells from the SHARED or the headroom
pool (``pool`` is not MIN) or carries ``hr_frame``. Admission sets
``hr_frame`` on a unicast frame with a headroom charge and on every copy of a
replicated frame decided at or after the copy that took its replicated
charge. The watchdog counts the charged frames of each queue from the
enqueues and dequeues it sees, flush discards included. The count stops at 3,
a count of 3 is not lowered by dequeues, and the count returns to zero
whenever the queue is empty. It is therefore exact while a queue holds at most
two charged frames, and otherwise errs towards judging the queue.

The second case catches a queue that drains slowly while XOFF is held, by
occupancy or by headroom, and that holds SHARED cells, headroom or a copy of
a frame with a replicated charge. A queue that is served and holds only MIN
frames holds no headroom and stays within the guarantee of its function, so
it is not judged by this case. A co-tenant backlogged within its MIN pool
therefore keeps its share while another tenant's stall holds XOFF. XOFF raised by the replication queue's
levels alone does not count, because it can last several ticks while every
queue still drains. Flushed frames are not dequeues. After
``WDOG_LIMIT`` consecutive stalled ticks the queue enters drop mode, and it
does so before the end of the next tick. A tick that is not stalled, or a
queue that is not lossless, starts the count again. A limit of zero turns the
watchdog off, and queues already in drop mode still return.

In drop mode:

* the queue is flushed while other traffic runs, and its cells and headroom
  are returned as for any discarded copy, so XON follows,
* new copies for it are refused, counted as lossy drops and as watchdog drops
  (``CNT_WDOG_DROP``),
* ``WDOG`` is set in ``INT_STATUS`` when it enters, and ``WDOG_STATUS`` gives
  the queue that entered last and the number of queues in drop mode.

A copy admitted before the queue entered drop mode can still be enqueued after
the first flush, and it is flushed in turn. The queue returns to lossless
operation at the end of its ``WDOG_RECOVERY``-th tick in drop mode (a
recovery of zero acts as one), or at the end of the first tick after that in
which it is empty and no flush of it is running. ``WDOG_END`` is then set in
``INT_STATUS``. The stalled count starts from zero.

**Host links.** A frame that a host link has taken from its queue leaves the
queue empty while the frame still holds its charges, so the watchdog also
judges every host link. A tick is *stalled* for link ``h`` when either

* ``m_host_tvalid[h]`` is high and ``m_host_tready[h]`` is low in every cycle
  of the tick, or
* one lossless copy is in the link through the whole tick, being read or
  waiting behind the frame being read, and ``m_host_tvalid[h]`` is high and
  ``m_host_tready[h]`` low in at least half of the tick's cycles. A
  frame is in the link from the cycle after its dequeue through the cycle in
  which its last cell is read or it is discarded, also after an early return
  of its charge. This catches a host that takes a beat now and then, whatever
  frame it is reading.

A copy is a *lossless copy* when its class is lossless on the frame's arrival
port at the copy's decision, whatever pool it took. Until it ends, each such
copy holds lossless occupancy of its pair, headroom, or a part in its
replicated frame's charge, which goes back only with the frame's last copy,
including copies decided before the copy that took it. A link that takes every
beat it is offered can still hold a copy for longer than a tick, since a copy
behind 15 maximum frames waits about 1,100 cycles at full rate, so the second
case also needs the refused beats. Such a link is never judged by it.

The ticks of the links are the ticks of ``T`` cycles counted from the
first cycle after ``rst_n`` rises, with no offset. After ``WDOG_LIMIT``
consecutive stalled ticks the link's output enters drop mode in the cycle
after the last of them, so a link that stops is caught within one tick of the
limit. A tick that is not stalled starts the count again, and a limit of zero
judges no link. FLR does not change these rules.

In drop mode of link ``h``:

* the host is judged as one. Every copy for a function of ``h`` is refused
  as a watchdog drop, whatever the mode of its queue. No queue of ``h`` is
  judged on its own, and the stalled count of each starts again from zero
  when the link leaves drop mode. The flush scan flushes every queue of
  ``h`` that holds frames, as it flushes a queue in drop mode, so the host's
  lossless occupancy and headroom are returned within ``F`` cycles (see the
  settings for isolation below). A queue of ``h`` already in drop mode keeps
  counting its ticks and leaves by the queue rules,
* every frame granted to the link whose first cell has not been read is
  discarded as an FLR discards it, and so is every frame granted to the link
  later while it stays in drop mode. Its charges and cells are returned, and
  its PCIe credit is returned to the host as for an FLR discard. If its
  function is not in FLR, the discard is reported (see below) and its RX
  descriptor is returned,
* the frame whose cells the link has begun to read is sent whole when the
  host reads again, because its first beats are already on the link. That
  frame and every frame whose beats wait in the link's 8-beat egress FIFO,
  unicast or a replicated copy, leave ``lossless_used`` of their pair once if
  they are charged to MIN or SHARED, and the release of each when it leaves
  the link does not take its cells out again. A link asks for its frames one
  a cycle, oldest first, and the links' requests are taken one a cycle,
  lowest host first. A frame leaves within ``hosts + 2`` cycles of the entry
  or ``hosts + 3`` of its first read in drop mode, and each frame asked for
  ahead of it by its own link, and each further frame of a lower host, adds
  a cycle to that bound. A frame whose last beat is taken in the cycle of the
  entry leaves either early or with its own release, never both. If the
  frame being read holds a headroom charge, the charge is returned in the
  first cycle of drop mode in which no other headroom return is made, and
  XON of its pair follows within 4 cycles of that unless another charge
  holds it. A unicast frame holds a charge when it carries ``hr_frame``. A
  copy of a lossless replicated frame holds its frame's charge when it
  carries ``hr_frame``, and a copy decided before the copy that took the
  charge holds it once an end of a copy that carries it has been counted,
  because the frame keeps its charge until its last copy ends. The link asks
  the copy count at the entry, or after the frame's first read in drop mode.
  The question waits up to ``hosts - 1`` cycles to be taken, lowest host
  first, and then for the copy count port, which it takes ahead of copy
  ends. If the answer finds the charge, the copy holds it from 4 cycles
  after the question is taken plus that wait. Otherwise it holds it once
  such an end is counted later. The frame's own return, when its last cell
  is read (unicast) or its last copy ends (replicated), is then dropped.
  Returns of equal size for one pair are interchangeable, so the first such
  return after the frame's end is the one dropped,
* a replicated frame can be read by several stopped links at once. Only one
  of them returns its charge, and no link returns it again until the frame's
  dropped return has put the frame back in its pair's count, so a charge
  never goes back twice. A link whose copy has ended while the frame's own
  return is still owed can return the charge of its next frame. A link that
  owes a unicast frame's return makes no other early return until that
  return is dropped,
* at most ``hosts`` frames whose charge went back early are held at once,
  from the early return until the frame's own return is dropped. A link
  that finds ``hosts`` such frames keeps its frame's charge until one of
  them is dropped, and free places go to the lower hosts first,
* frames whose cells have all been read hold no headroom and are sent whole
  when the host reads again.

**Early cells.** The cells of a frame whose headroom charge went back early
stay in the buffer, outside every pool, until the host reads them, at most
``hosts`` frames of 72 cells. The watchdog counts them in ``hr_early_cells``,
and admission holds them in the stall reserve (see `Admission`_). Unicast and
replicated frames both enter the count. A frame enters the count
in the cycle its charge leaves ``headroom_used`` or ``rep_hr_cells``, two
cycles after the return. A unicast cell leaves the count in the cycle it is
back in the cell buffer's free count, three cycles after its read, so no cell
is counted in a pool and in ``hr_early_cells`` at once, and none is out of
both before it is free. A replicated frame's cells are freed only when its
last copy ends, and they leave the count two cycles after the frame's own
return reaches the watchdog. The reclaim walker takes the chain a few cycles
before that return and frees one cell per cycle, so the few cells freed in
those cycles count both as free and in ``hr_early_cells``, and admission's
cell reserve test can pass with that many cells too few. The output keeps
the slots of its discarded frames until it leaves drop mode, so no further
frame is taken from the host's queues, and the flush scan empties them.

The output leaves drop mode at the end of the first tick that is not stalled,
which needs the host to take a beat and, while a lossless copy stays in the
link through the tick, to refuse the offered beat in fewer than half of the
tick's cycles or the copy to end. If
a flush of a queue of the host that is not in drop mode of its own is offered
or running then, or the scan has not yet made one whole pass with no such
queue to flush, the output stays in drop mode until both hold. A flush started
by the link's drop mode takes every frame enqueued until it reaches the tail,
so it must not outlive the refusal of the host's copies. A flush is offered
only if its queue or its link is in drop mode in the cycle of the offer. A frame
granted while it was in drop mode that has not been discarded by then is sent
as usual, so each such frame is either discarded or sent whole, and which is
free. Drop mode of a link is shown in ``WDOG_STATUS.LINK_DROP`` and not in
``INT_STATUS``, and each frame that it discards counts as a watchdog drop of
its queue in the statistics.

**Link drop mode and its discards.** ``link_drop[h]`` is high while link ``h``
is in drop mode. Each frame that the link's drop mode discards, of a function
not in FLR, is reported once, one cycle after its discard, with its queue and
length (``link_discard_valid[h]``, ``link_discard_qid[h]``,
``link_discard_len[h]``), at most one in any cycle. The statistics count it as
a watchdog drop of its queue. A frame of a function in FLR is discarded as
the FLR discards it and is not reported. The same event returns the frame's
RX descriptor to its function, as described in `Credit returns`_.

**Early returns under load.** An early return waits for a cycle in which no
other headroom return is made. Headroom returns come one per frame that holds
a charge, and frames arrive at most at the build's frame rate ``r``, 0.8267
frames per cycle for both ports of the large build and 0.4133 for the one
port of the small build. Returns can therefore be back to back only while
charges taken earlier are returned. These are at most the ``H`` headroom
cells and ``S`` replicated share cells over all lossless pairs, each charge
holding at least one cell, one charge for each of the ``rep_entries`` frames
of the replication queue, and 22 frames in the skid FIFO and the admission
pipeline. A run of back-to-back returns therefore lasts at most ``E = (H + S
+ rep_entries + 22) / (1 - r)`` cycles, and the early returns of all stopped
links are made within ``E`` cycles plus one per link. At the defaults with
every pair lossless, ``E`` is 68,079 cycles (189 us) in the large build (16
pairs of 416 and 256 cells, 1,024 entries) and 4,620 cycles in the small
build (4 pairs of 416 and 128 cells, 512 entries).

An early return still waiting when its frame ends is sent, and the frame's
own return is then dropped. A copy of a replicated frame decided after the
frame's charge went back early rides on that charge, as every later copy of
the frame does, and makes no new one.

**Settings for isolation.** Isolation on a lossless priority needs the
watchdog. With ``WDOG_LIMIT`` at zero a stalled host keeps its headroom
frames, and so XOFF of their pairs, for as long as it stays stalled. A host
*stops* when its link takes no beat. From then on the link offers a beat in
every cycle (the frame it had begun, or one granted later), so the link is
judged stalled on every tick. We bound the XOFF that a stop causes as follows,
in cycles of the 360 MHz clock, with ``T = max(WDOG_TICK, queues)`` and ``L =
WDOG_LIMIT``:

* The link enters drop mode within ``(L + 1) T`` cycles of the stop. A queue
  of the host that holds frames from the stop on can enter drop mode by the
  queue rules up to one tick earlier, because its first stalled tick may be
  a partial one.
* The link's drop mode then refuses every copy for the host, and the flush
  scan and the link's discards return every charge of the host's queues
  within ``F`` cycles. ``F`` is the number of cells in the host's queues and
  in the frames its link had taken (at most ``egress_frames`` = 16 frames, so
  1,152 cells), plus ``egress_frames + hosts + 4`` cycles for each frame
  waiting in the link behind the frame being read, plus ``queues`` cycles of
  scan for each of the host's queues that holds frames, plus ``max(0, E -
  T)`` for the early return of the frame the link is reading if it holds a
  headroom charge (see above). The reclaim walker frees one cell per cycle,
  and the link's discards find a waiting frame within one pass over the
  link's frames, so small frames are paced by the discards. The frames that
  the link holds leave their lossless occupancy within a tick of the entry,
  as described above.
* XOFF that the stop holds through headroom charges, replicated headroom
  charges or the lossless occupancy of the host's frames therefore changes
  for the last time within ``D = (L + 2) T + F`` cycles of the stop. This
  does not hold while the link reads a copy decided before its frame's
  charging copy and the charging copy is still queued or read on another
  link, because the early return waits for that copy's end, or while
  ``hosts`` frames whose charge went back early are held. The link stays in
  drop mode until the host reads again, and none of the host's queues is
  judged meanwhile, so a stop makes one XOFF episode on each pair, however
  long it lasts and however many queues of the host hold frames of the pair.
  A queue caught by the queue rules before the link can end XOFF briefly,
  and a copy admitted before the link entered drop mode can raise it again,
  but both fall within the same ``D`` cycles. A host that reads again and
  stops a second time makes one more episode.

A host that reads slowly, and refuses the beat its link offers in at least
half of the cycles of every tick, is held to the same bound. A lossless copy
leaves its host link, or the link enters drop mode, within ``(L + 1) T``
cycles of entering it, whatever frame the link is reading. In
drop mode the frames waiting behind the frame being read are discarded as
above, within ``F``. XOFF that a host's frames of the pair hold through
headroom and replicated headroom charges therefore changes for the last time
within ``D`` cycles of the cycle in which the last of them leaves the host's
queues. Their occupancy leaves with drop mode only, so XOFF that it holds is
bounded only once the link enters drop mode. While they are in the queues, the
queue rules judge them.

A function on another host that shares the pair loses at most ``D`` cycles
of its weighted share for each stop, so its 98% holds over every window of at
least ``50 D`` cycles that begins at or after the stop. This assumes that its
own backlog on the pair stays within its MIN pool, and that no FLR flush holds
the flush port. A queue of the function that holds a charged frame while the
stop holds XOFF is judged by the second case of the queue rules. A host whose
link offers nothing (its functions are out of descriptors or PCIe credit) is
not stopped in this sense, and its queues are judged one by one.

The first case of the queue rules judges a queue by its dequeues alone, so
``T`` must also be longer than the longest interval between two dequeues of a
backlogged lossless queue of a co-tenant that receives its weighted share.
Otherwise such a queue enters drop mode after ``L`` ticks without a dequeue,
and loses its copies for ``WDOG_RECOVERY`` ticks. A host link that is ready
in a fraction ``r`` of its cycles serves a function of weight ``w``, out of
the total weight ``W`` of the backlogged functions on the link, one frame of
``B`` beats every ``W B / (w r)`` cycles on average. The longest interval is
longer by the frames that the scheduler serves for the other functions in one
round. We recommend the following values.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Time at 360 MHz
   * - ``WDOG_TICK``
     - 65,536 cycles (the reset value)
     - 182 us
   * - ``WDOG_LIMIT``
     - 2
     - stop detected within 546 us
   * - ``WDOG_RECOVERY``
     - 255
     - 46.4 ms in drop mode for a queue

The figures of ``D`` and of the window ``50 D`` at these values are below for
a stopped host with one queue holding frames of the pair, filled to its
headroom at the reset value (416 cells), with its link holding
``egress_frames`` maximum frames, 15 of them waiting, and every pair lossless
at the default headroom. The large build's ``F`` includes the 2,543 cycles by
which ``E`` passes a tick.

.. list-table::
   :header-rows: 1

   * - Build
     - ``T``
     - ``F``
     - ``D``
     - Window ``50 D``
   * - Large
     - 65,536
     - 416 + 1,152 + 360 + 2,080 + 2,543 = 6,551
     - 268,695 (746 us)
     - 13,434,750 (37.3 ms)
   * - Small
     - 65,536
     - 416 + 1,152 + 330 + 136 = 2,034
     - 264,178 (734 us)
     - 13,208,900 (36.7 ms)

A stopped host that holds the whole buffer (32,768 cells in the large build)
in ``k`` queues adds those cells and ``2,080 k`` cycles to ``F``. A testbench
on the small build can use the same rule with a shorter tick. For example
``WDOG_TICK`` 1,024 and ``WDOG_LIMIT`` 2 give ``(L + 2) T = 4,096`` cycles. A
co-tenant of weight 3 out of 9 on a host link that is ready in a fifth of its
cycles, with frames of 16 beats, is then served every 240 cycles on average,
about four times a tick. A tick of 256 cycles would catch it by the first
case. A test keeps the co-tenants within their MIN pools, so that they raise
no XOFF themselves, counts from the cycle the host stops the cycles in which
``xoff_req`` of the pair is high, and checks that they are at most ``D``.

Transmit path
-------------

Doorbells
~~~~~~~~~

Each TX queue ``(f, c)`` has a doorbell FIFO of 4 entries. The DMA engine
holds 4 doorbell credits per queue after reset and spends one per doorbell.
When a doorbell leaves its FIFO (its fetch is issued, or it is discarded), the
credit is returned on ``m_dbc_valid`` with the queue number, at most one per
cycle. A fetch is issued into a queue of 4 commands ahead of ``m_fetch``, so a
credit can return before its command is offered. ``s_db_ready`` is low during
reset and the initialization sweep, and
for short stalls while credit returns of discarded doorbells wait, so one full
queue never blocks another.

A doorbell is checked in this order, and the first rule that applies decides:

#. A class at or above ``classes`` or a function at or above
   ``functions``. The doorbell names no queue, so it is discarded and counted
   as a TX error, and no credit is returned (``f * classes + c`` could name
   another queue).
#. A length outside 60 to 9,216. The doorbell is discarded, its credit is
   returned on its queue, and one TX error is counted.
#. A function that is disabled (``FUNC.ENABLE`` clear) or in FLR. The
   doorbell is discarded and its credit returned.
#. A full FIFO. The doorbell was sent without a credit. It is discarded
   without a credit return and sets ``DB_OVF`` in ``INT_STATUS``.
#. Otherwise the doorbell enters the FIFO of queue ``(f, c)``.

Doorbells already in the FIFOs of a function that is disabled or enters FLR
are discarded, one per cycle at most, and their credits are returned. None of
them is fetched once the function is disabled.

Fetches
~~~~~~~

Before it fetches a frame of ``n`` cells for queue ``(f, c)`` on port ``p``
(the port that ``f`` is bound to), the fetch scheduler reserves the cells
against all of these:

* the function quota ``tx_quota[f]`` (``TX_FUNC.QUOTA``),
* the class cap ``tx_quota[f] >> tx_cap_shift[c]`` (``TX_CLASS.CAP_SHIFT``) on
  ``f``'s cells of class ``c``,
* the (port, class) cap ``tx_pc_cap[p][c]`` (``TX_PC_CAP``) on all cells of
  port ``p`` and class ``c``,
* the TX buffer of ``tx_cells`` cells, and the cells of the TX buffer that
  are free and not reserved.

A reservation becomes held cells when the frame arrives. It is released when
the frame's last beat has left the port link, so frames waiting in a port
output still count, or when the frame is dropped. The TX buffer therefore
never drops for lack of space. Each check uses the active configuration of the
cycle in which the fetch is decided, and a release is returned to the
accounts it was reserved against, even if a commit has changed the function's
port since.

Fetches go round-robin over functions, then over the classes of a function,
among queues whose head doorbell fits. Each queue is fetched in doorbell
order, and the fetch carries the doorbell's handle. A queue at a cap is
skipped until room is released. Up to one fetch is issued per cycle. While
the TX buffer is short of cells, or the DMA engine holds ``m_fetch_ready``
low, fetches wait and nothing is dropped. The hosts are then held back by
their doorbell credits.

Two rules keep rate-limited and large frames from being starved:

* **Token debt.** A function's fetched but not yet sent bytes are subtracted
  from its tokens, and no fetch is issued for it while the result is negative.
  The token check at the port scheduler also applies. A function with a
  non-zero ``TX_RATE.RATE`` can therefore fetch at most one frame beyond its
  tokens.
* **Cap claim.** When the head doorbell of a queue fits its function's quota
  and class cap but not its (port, class) cap, that queue claims the cap. A cap
  has at most one claim. Other fetches against the same (port, class) cap are
  held until the claiming fetch fits and is issued. The (port, class) caps must
  sum to no more than the TX buffer, so a claim is always met once enough
  frames have left. A queue held by token debt does not claim. A claim has no
  effect while its function is held by token debt, disabled or in FLR. It
  lapses when that function's doorbells are discarded, and when the claiming
  head no longer fits its function's quota or class cap.

  When a claim is met or lapses, it passes to the next queue on the same cap,
  in function order after the claimant, whose head fits its function's quota
  and class cap but not the cap. Fetches against the cap stay held until the
  claim has passed, so cells freed under a claim never go to a head that
  fits. The queue whose claim ended is left out of the pass, and its next head
  can claim only once the cap has no claim. A claim that finds no such queue
  is released. A queue that is waiting in this way at every pass
  therefore gets the claim after at most one claim of each other function
  bound to the port.

Fetched data
~~~~~~~~~~~~

The DMA engine answers every fetch exactly once, in fetch order, with one
frame on ``s_txd`` of the fetched length, or with a frame that has ``tuser``
high with ``tlast``. ``s_txd_tready`` stays low at the first beat of a frame
until that frame's fetch has been issued. The data checks of RX ingress apply
against the fetch length:

* a frame with more beats than ``ceil(len / 128)`` (long, or with no ``tlast``
  where the fetch ends),
* a frame that ends early (short),
* ``tkeep`` other than all ones on a beat before the last, or other than the
  ``((len - 1) mod 128) + 1`` low bytes on the last beat,
* ``tuser`` high on the last beat.

A frame that fails any of them is dropped whole at its last beat, its
reservation is released, its function's unsent bytes are reduced by its
length, and it is counted as a TX error. Beats past the reservation are taken
and discarded. A good frame is enqueued on TX queue ``(f, c)``.

Port scheduler
~~~~~~~~~~~~~~

Every function is bound to one port by ``TX_FUNC.PORT``. Each port has its own
scheduler, which makes one decision at a time: it picks a class, then a queue
of that class, and grants the queue a byte credit. The queue manager then sends
frames of the queue on the port while the credit lasts.

**Eligibility.** Queue ``(f, c)`` takes part on port ``p`` when ``f`` is bound
to ``p``, enabled and not in FLR, the queue is not empty, ``f`` has no negative
tokens and ``pause_rx[p][c]`` is low. A class takes part when one of its queues
does. A queue whose grant is still at the queue manager keeps its place. When
it wins, its class waits for that grant to end and is decided again, so a
queue never has two grants at once. While the class waits, the other weighted
classes are held as described under Classes, and strict classes and decisions
already picked go on.

**Classes.** Strict classes (``TX_CLASS.STRICT``) are served first, the highest
class first. The weighted classes are then served by WFQ on class tags, with
one tag per port and class and a class virtual time per port, by the same
rules as the queues below. A decision charges the class it picks ``2048 /
TX_CLASS.WEIGHT``, whichever queue it grants. Ties go to the first class at or
after a round-robin pointer. A weighted class that wins while its previous
decision has not yet been written (its queue chosen and charged, which waits
for the end of that queue's grant still at the queue manager) is taken only
once it has, and no other weighted class is taken meanwhile.

**Queues.** Within the class, WFQ runs over the class's queues on the port with
a tag per queue and a virtual time per port and class. The charge of a decision
is ``2048 / TX_FUNC.WEIGHT``. Tags have 4 fraction bits, and both charges are
exact over any run of decisions to within one unit of ``2^-4`` (quotient,
remainder and residue as in the host scheduler). A queue's tag ``T`` is the
start tag of its next decision. The scheduler selects on finish tags: the queue
with the smallest ``S + charge`` wins, where ``S`` is the start tag below and
the charge is the one its next decision adds (the residue's extra unit
included), taken relative to ``V``. Ties go to the first function at or after
the class's round-robin pointer, which then moves past the winner. The winner's
tag becomes ``S`` plus the charge, and ``V`` takes ``max(V, S)``.

The start tag is the queue's tag held within one charge of ``V`` at the weight
in force, ``S = min(max(T, V - c), V + q + 1)`` in units of ``2^-4``, where
``c`` is the charge of the decision and ``q`` its quotient. A queue that stays
backlogged at one weight is always within these limits, and its tag stays put.
The upper limit acts only on a tag written at another weight, after a commit.
The lower limit acts on a tag that has fallen behind ``V`` by more than one
charge while nothing raised it. The tags of an empty or ineligible queue are
raised to ``V`` by a sweep that visits one class per cycle, so a queue that
goes idle and is backlogged again before the sweep reaches its class keeps its
tag, and so does a queue that refilled between the search of a decision and its
write. A queue that returns from idle therefore starts at ``max(T, V)`` when the
sweep has visited its class while it was idle, and otherwise at ``max(T, V -
c)``, in both cases no higher than ``V + q + 1``. Any tag more than a quarter of
the tag range behind ``V`` is raised to ``V``. After a commit, a queue's first
key can be one unit below its finish tag, because whether the residue adds a
unit at the new weight is known only at that decision.

**Byte credit.** Each queue has a signed byte credit, zero after reset. Each
decision adds 2,048 bytes, and the queue is granted the result when it is
positive. A decision whose result is not positive issues no grant and keeps the
result. The grant sends frames while its remaining credit is positive, so a
grant ends at most one frame less one byte below zero, and that debt is
carried to the next decision. A grant that ends with credit left, because the
queue ran empty, the class was paused or the function was stopped, leaves the
queue a credit of zero.

**Fairness.** Two queues ``i`` and ``j`` of one class on one port that stay
backlogged receive bytes ``S_i`` and ``S_j`` with ``|S_i / w_i - S_j / w_j| <=
L_i / w_i + L_j / w_j``, the bound of self-clocked fair queuing, where ``L_i =
L_j = G = 2048 + 9216`` is the most one decision sends and ``w`` is
``TX_FUNC.WEIGHT``.
Two weighted classes with one backlogged queue each meet the same bound with
``TX_CLASS.WEIGHT``. The exact grant sequence depends on pipeline timing and
is not specified.

**Token buckets.** Each function with a non-zero ``TX_RATE.RATE`` has a token
bucket of signed bytes, empty after reset. A refill sweep visits every function
once every ``TX_TOKEN_PERIOD`` cycles (``functions`` cycles when the register
is smaller) and adds ``RATE`` bytes, but not beyond ``BURST``. Each frame
dequeued for a port takes its length from the tokens, and a flushed frame
takes nothing. A function with negative tokens is not eligible at the port. A
function with fewer than 2,048 tokens is granted one frame per decision, so a
grant started at zero tokens or more sends at most one frame beyond them.
Grants of several classes of one function can be in flight together, and each
of them can send one such frame. With ``RATE`` zero the bucket is held empty
and never limits. An FLR holds its function's tokens at zero.

The fetch scheduler also counts each function's unsent bytes: the length of a
fetch is added when it is issued and removed when the frame is dequeued or
dropped at TX ingress. It fetches for a limited function only while the
tokens less the unsent bytes are not negative. Over any run from the time a
limit took effect, a function with one class sends at most ``RATE x refills +
9,216`` bytes, where ``refills`` in ``t`` cycles is at most ``t / period + 1``.
A window that starts later may add ``BURST``.

**Received PFC.** While ``pause_rx[p][c]`` is high, class ``c`` is not chosen
on port ``p``. A grant of class ``c`` stops at the next frame boundary, and one
that reaches the head of the queue manager while the class is paused sends
nothing. After ``pause_rx[p][c]`` rises, at most two maximum frames (18,432
bytes) of class ``c`` still start on port ``p``. A frame already started is
always finished.

**Weight changes.** A commit changes ``TX_FUNC.WEIGHT`` and
``TX_CLASS.WEIGHT`` without pausing the port. The port acknowledges a commit
once the charges of the shadow weights are computed, which takes 17 cycles per
function and class (4,556 cycles in the large build, 646 in the small), and
decisions after the commit use the new weights. Up to 10 grants of a port (8
held by the queue manager and 2 in the scheduler's grant queue) are decided
ahead of its frames, so the grants decided before the commit are still sent
at the old weights, and the fairness bound at the new weights holds over
intervals that begin after them. A shadow weight written while
the commit is pending stalls the port's decisions until its charge is computed
again after the commit. After reset the first grant is issued once the charges
of the reset weights are computed, the same number of cycles.
A commit requested before the reset charges are computed waits for them, so
the first commit after reset can take up to twice as long.

Function-level reset
--------------------

Software starts an FLR of function ``f`` by writing ``FLR_CTRL``. The FLR
starts in the cycle in which the ``FLR_CTRL`` write completes (``pready``
high). FLRs of several functions can run at once, and each completes on its
own. While the FLR of ``f`` runs:

* ``f`` is disabled at once. Admission refuses its copies, the schedulers
  mask it, its active grants end at the next frame boundary, its grants that
  have not started end with no frame, and its doorbells are discarded with
  their credits returned. Its TX grants that a port scheduler has decided and
  the queue manager has not taken end with no frame as the FLR starts, also
  while one is on offer and every grant slot of the port is full, so a stalled
  port never holds the FLR open through them.
* Its RX and TX queues are flushed while other traffic runs.
* A frame of ``f`` that has started is finished. A frame has started once
  the read context of its host link or port has read its first cell, even if
  that cell still waits in the 8-beat egress FIFO. Every other frame of ``f``
  that was granted to a link is discarded while the link runs or is stalled,
  whatever frames of other functions wait ahead of it. A discarded frame never
  appears on the link. Its cells and accounts are released as a read would
  release them (a replicated copy ends its count on the head cell like a read
  copy), and it is counted nowhere. A discarded RX frame also returns the
  ``ceil(len/128)`` cells of PCIe credit that its host gave it, as if the DMA
  engine had returned them (see Credit returns). The frames that remain on the
  link keep their order. While the cells of discarded and flushed frames wait
  for the reclaim walker, only further flushes and discards wait. Frames of
  other functions on the other links lose at most one cell read cycle for each
  frame that a read context discards.
* At the ports, each frame of ``f`` that has not begun on its link at the
  ``FLR_CTRL`` write is either sent whole or not sent, and which is free. At
  most 12 of them begin on each link after the write: up to 8 whose beats
  are already in the egress FIFO, and up to 4 whose cells the read context
  had begun to fetch. The frames of ``f`` that are sent need not be the first
  ones granted. On a link whose ``tready`` stays low from the write until the
  FLR completes, the frames of ``f`` sent after the FLR are at most the frame
  in progress on the link and the frames whose beats are held in its 8-beat
  egress FIFO.
* An RX frame still arriving loses its copy for ``f`` at the end of the
  frame, and its other copies proceed. Cells shared with other functions stay
  until their last copy is done.
* Outstanding fetches of ``f`` are answered by the DMA engine as usual and
  dropped. A fetched frame of ``f`` without a data error is not counted
  anywhere. One with a data error is counted as a TX error. A fetch command
  of ``f`` that is on offer on ``m_fetch`` when the FLR starts stays on offer
  until it is taken. No other fetch of ``f`` is offered after the start.
* The watchdog does not judge the queues of ``f``. A queue of ``f`` in drop
  mode returns to lossless operation once it has been flushed, which sets
  ``WDOG_END`` and lowers ``WDOG_STATUS.COUNT``.

The FLR completes after the replication sweep for ``f`` has ended, once all
of these are zero at one check:

* the RX cells charged to the copies of ``f`` in the MIN, SHARED and
  HEADROOM pools, frames in flight included (a unicast copy's headroom charge
  is released when that copy ends, and a replicated headroom charge belongs
  to the frame, not to any function, so it never holds an FLR),
* the RX frames of ``f`` held by the read context of a host link, waiting or
  started, until they are discarded or their copy ends after the last beat
  has left the link (beats in the egress FIFO included). A replicated copy in
  the HEADROOM pool holds no account of ``f``, so for such a copy only this
  item holds the FLR.
* the TX cells reserved or held by ``f``,
* the doorbells of ``f`` in the doorbell FIFOs,
* the TX grants of ``f`` that a port scheduler decided and the queue manager
  has not taken yet (they end as the FLR starts, see above),
* the queues of ``f`` in watchdog drop mode.

No TX grant of ``f`` decided before the completion of its FLR reaches the
queue manager after it.

A grant of ``f`` that waits behind another function's grant on a stalled link
ends with no frame and gives up its queue at once, so the flush of that queue
goes ahead. Grants end in the order in which they were issued on a link, so
the end of such a grant can reach its scheduler after the FLR has completed.
The scheduler then leaves the state of ``f`` as the FLR cleared it.

The queues are flushed again every 256 cycles while a check fails. At
completion the tags of ``f`` are at ``V`` of the host and port it is bound to
at that time, and its byte credits, deficits, descriptor count, tokens and
unsent bytes are zero. The stall counts of its queues start again from zero,
so a queue needs ``WDOG_LIMIT`` full stalled ticks after the FLR to enter drop
mode. ``FLR_STATUS.BUSY`` falls for ``f``, ``DONE`` rises for ``f``, ``LAST``
takes ``f`` and ``FLR`` is set in ``INT_STATUS``. The function's statistics are
left as they were. It takes traffic again if ``FUNC.ENABLE`` is set.

**Duration.** An FLR of a function that holds nothing completes within
``2 * rep_entries + 80`` cycles of the ``FLR_CTRL`` write (2,128 in the large
build, 1,104 in the small), because the replication sweep dominates. While no
frame of ``f`` has started on a link, no other FLR runs and the watchdog
flushes nothing, it completes within ``2 * rep_entries + 16 * n + c + 600``
cycles. Here ``n`` is the larger of the numbers of RX and TX frames of ``f``
queued at the start, in the queues or granted to a link, and ``c`` is the
number of cells of those frames, because the reclaim walker returns one cell
per cycle and a unicast copy's accounts are released only when its chain can
be queued for the walker, or once the walker has freed it for a copy from the
MIN pool or with a headroom charge. This holds when a link is stalled inside a frame of
another function, also while grants of ``f`` wait behind that function's grant
and while a TX grant of ``f`` waits in the port scheduler with every grant slot
of the port full.
FLRs of several functions share one flush port per direction and one sweep at
a time, so each further FLR running at once can add its own time. A frame of
``f`` that has started on a stalled link holds the FLR open, with no timeout,
until its last beat has left.

**Flushes never wait on a link.** A queue manager takes every flush it is
offered within ``outputs + 2`` cycles while no other flush of it runs (6 on
RX and 4 on TX in the large build, 4 and 3 in the small), whatever its links
are doing, because every grant of the flushed queue gives the queue up in the
cycle after the offer.

The watchdog and the FLR passes take turns on the shared RX flush port. When
both wait, the port is offered to the requester that did not own the last
flush. An offer made while the port is free stays on the port, with its queue
unchanged, until it is taken, while an offer made during a flush can still
change before the port is free. The turns therefore alternate after every
flush for as long as both wait. The watchdog's request takes part in the turn
from the cycle after it is raised, so a pass request raised in the same cycle
on a free port with nothing on offer is offered first. A pass request raised
in the next cycle waits behind the watchdog's, whichever requester owned the
last flush. Counted from a requester's first offer to its take, with the
watchdog's counted from the cycle in which it is raised, each requester waits
for at most:

* ``2 * (hosts + 2) - 1`` cycles in which no flush runs (11 in the large
  build, 7 in the small), and
* one flush of the other requester, the one in progress at the first offer or
  one taken during the wait.

An FLR flush reads the PDs of its queue as fast as the release path takes
them, and the release path frees the queue's cells at the reclaim walker's
pace of one cell per cycle, so the whole flush of a queue of ``c`` cells
would keep the port for at least ``c`` cycles. An FLR flush therefore yields
to a waiting watchdog flush. It stops after its next PD, or at once when it
has already committed one, and gives the port to the watchdog. Its queue is
offered again once the watchdog's flush has been taken, and the flush goes on
from the PD where it stopped. Every turn of an FLR flush commits at least one
PD, so an FLR still completes while the watchdog asks without pause.

The wait of a watchdog flush behind an FLR flush is therefore at most one PD
of that flush. With a PD committed, the FLR flush ends within two cycles.
Otherwise its first PD waits for room in the release path, which the walker
makes by freeing at most four maximum chains at one cell per cycle (288
cycles), and then for at most 16 cycles of the PD read port. Counted from its first offer to its take,
a watchdog flush thus waits for at most:

* ``2 * (hosts + 2) - 1`` cycles in which no flush runs, as above, and
* 312 cycles (``4 * 72 + 24``) behind an FLR flush.

From the take, XON of the watchdog's pair follows, unless another charge holds
it, within ``864 + c + 24 * (k + 1)`` cycles for a flush of ``k`` frames and
``c`` cells. Its PDs wait behind at most 12 maximum chains that the release
path and the walker already hold (864 cells), the walker frees those and the
queue's own chains at one cell per cycle, and each PD adds at most 24 cycles
of PD read port and release path. Chains that reach the walker meanwhile from
elsewhere (discards of the read contexts, frames dropped at the end of their
arrival and replicated frames whose last copy ended) add their cells.

Behind an FLR flush of 40 jumbo frames the XOFF of the watchdog's pair no
longer waits for the 2,880 cycles of that flush. No flush waits for a stalled
link.

Configuration commit
--------------------

Writes to configuration registers go to a shadow copy, and reads return the
shadow. The block runs on an active copy. A write of 1 to ``COMMIT.REQ``
raises a commit request. Each consumer of the configuration (admission, host
schedulers, PFC and the TX units) acknowledges at its next decision boundary.
The schedulers first divide the new weights into charges while they go on
deciding at the old ones, which takes up to about 1,200 cycles per host and
about 4,600 per TX port in the large build. Admission is asked only once every
other consumer has acknowledged, because it takes no frame while it
acknowledges. At the end of the first cycle in which all of them acknowledge,
the whole shadow is copied to the active copy at once. ``COMMIT.REQ`` then reads 0,
``STATUS.COMMIT_DONE`` is set and ``COMMIT`` is set in ``INT_STATUS``.

* A shadow write that completes in the cycle of the copy reaches the active
  copy at the next commit.
* A write to ``COMMIT`` while a request is pending has no further effect.
* ``STATUS.COMMIT_DONE`` is cleared by the next request.
* A commit can change any field while traffic runs. Frames already admitted
  keep the pools they were charged to. When a commit lowers ``min`` or
  ``alpha`` below a function's current use, nothing is released, and its new
  copies fall through to the next pool until its use is back under the limit.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Admission charge and release of one account in one cycle
     - The account moves by the difference.
   * - Consecutive copies of one frame, or of back-to-back frames, for one
       account
     - Each decision sees the charges of every earlier decision.
   * - Last free cell released and a frame needing it
     - A cell freed in cycle ``t`` can be reserved from cycle ``t + 1``.
   * - Enqueue and dequeue on one queue in one cycle
     - The enqueued frame is never lost. If the dequeue empties the queue,
       the new frame is its next head.
   * - Credit return and frame dequeue on one count in one cycle
     - Both apply. Saturation is applied to the result.
   * - Copies of one frame to several functions of one host
     - Each copy is scheduled on its own queue. Their order on the host link
       is free.
   * - XOFF set and clear conditions true together
     - ``xoff_req`` is high.
   * - XOFF threshold crossed while a jumbo frame is arriving
     - The frame was charged whole at its first beat and is never cut off.
       XOFF follows within 4 cycles of that charge.
   * - ``pause_rx`` rising during a frame
     - The frame is finished.
   * - Two TX queues whose head doorbells fit in one cycle
     - The order of their fetches is free, subject to the round-robin and cap
       claim rules.
   * - Doorbell credit returns of different queues
     - Their order is free.
   * - Shadow write and commit copy at the same edge
     - The copy takes the value from before the write.
   * - ``INT_STATUS`` write-1-to-clear and a new event on the same bit
     - The bit stays set.
   * - Counter event in the cycles just before a counter read
     - The value read includes the events counted before its first access
       cycle, which lag the events by the delays given under `Counters`_, and
       no later ones.
   * - Statistics event and a window access to its counter
     - The access is served in a cycle in which no source records an event
       for the counter. Earlier events are included and later ones are not.
   * - Queue turning empty, or non-empty, in the cycle a read of its pause
       time is accepted
     - The read returns the cycles before that cycle. Each cycle of the
       backlog is counted exactly once, before or after the read.
   * - Queue turning empty and non-empty in consecutive cycles, and several
       queues changing in one cycle
     - Each queue counts exactly the cycles in which its bit is set.
   * - Pair paused or released while a queue is backlogged
     - Only the cycles with the pair paused count.
   * - FLR of a function holding one copy of a replicated frame
     - The other copies are delivered whole and the cells are freed once.
   * - Replicated frame and a later unicast frame for one queue
     - The unicast frame can be enqueued first. Copies keep their order among
       themselves.
   * - FLR sweep start and a copy of that function leaving the replication
       queue
     - The copy is refused as a lossy drop.
   * - Descriptor return for a function in FLR
     - Counted, then cleared at FLR completion.
   * - ``FLR_CTRL`` write with ``START`` for ``f`` in the cycle of ``f``'s
       completion
     - PSLVERR. ``f`` is still in FLR in that cycle, and the write changes
       nothing.
   * - Flushes of one queue asked for by an FLR and by the watchdog
     - The queue is flushed twice, which is harmless.
   * - FLR of ``f`` or a watchdog flush of a queue of ``f``, while a grant of
       that queue waits behind another function's grant on a stalled link
     - The waiting grant ends with no frame and the flush goes ahead at once.
       The end of the grant is reported after the grant ahead of it.
   * - FLR of ``f`` while the host link of ``f`` is in watchdog drop mode
     - Each waiting frame of ``f`` is discarded once. The frame being read
       and the frames in the link's egress FIFO hold the FLR until they have
       left, as in any FLR.
   * - A host link takes a beat at the end of its last stalled tick, or in
       the cycle its output enters drop mode
     - A beat in the last cycle of the last stalled tick keeps the output out
       of drop mode, unless a lossless copy stayed in the link through the
       tick and half of its cycles were refused. A beat in the cycle of entry
       does not.

Errors
------

Every error is handled without stopping the block. Frames are dropped whole,
never truncated.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Error
     - Result
   * - RX descriptor error (length, bitmap, class, port)
     - Frame dropped, no copy tried, one ingress error counted.
   * - RX data error (long, short, unterminated, length mismatch, ``tkeep``,
       ``tuser``)
     - Frame dropped at its end, charges released, one ingress error counted.
       The copy of a unicast frame stays counted as admitted, marked or
       dropped, and so does a replicated frame dropped whole on arrival. The
       copies of an accepted replicated frame are not decided or counted.
   * - Copy refused at admission
     - That copy dropped and counted as a lossy or lossless drop. The other
       copies proceed.
   * - Descriptor count or PCIe credit past 65,535
     - Saturates. ``DESC_OVF`` or ``PCIE_OVF[h]`` set.
   * - Doorbell with a bad length
     - Discarded, credit returned, one TX error counted.
   * - Doorbell with a class or function that names no queue
     - Discarded without a credit return, one TX error counted.
   * - Doorbell to a full FIFO
     - Discarded without a credit return. ``DB_OVF`` set.
   * - Fetched frame with a data error
     - Dropped, reservation released, one TX error counted.
   * - APB access to an unlisted address, write to a read-only register or a
       bad value
     - PSLVERR, nothing changed.

Reset
-----

``rst_n`` resets the whole block, which has one clock and no other reset. The
function-level reset is specified above.

While ``rst_n`` is low, every stream output has ``tvalid`` low, every
``tready`` and ``s_db_ready`` are low, ``m_fetch_valid``, ``m_dbc_valid``,
``xoff_req``, ``pready`` and ``irq`` are low, and no input is taken. A frame
in progress on any stream is abandoned. The sinks must discard a partial
frame, and a source must start again with a first beat.

After ``rst_n`` rises, an initialization sweep builds the free lists and
clears the queue tables and statistics. It takes about 2,100 cycles. During
the sweep every stream input holds ``tready`` low and doorbells are refused.
Tests wait for ``tready`` and treat more than 4,096 cycles as a hang.
``STATUS.INIT_DONE`` rises when the sweep ends. APB accesses work from the
first cycle after ``rst_n`` rises. An access to the statistics block (0x0600
to 0x07FF) holds ``pready`` low until the statistics RAMs are cleared (see
`Statistics`_).

Reset leaves the following state.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - After reset
   * - Cell buffers, queues, accounts, headroom charges
     - Empty and zero.
   * - Descriptor counts and PCIe credits
     - Zero.
   * - Doorbell credits held by the DMA engine
     - 4 per TX queue.
   * - Tags, virtual times, byte credits, deficits, tokens
     - Zero. Token buckets start empty.
   * - Watchdog
     - Every queue in lossless operation.
   * - Shadow and active configuration
     - The reset values in the register tables, in both copies.
   * - Counters, statistics, ``INT_STATUS``, ``INT_ENABLE``
     - Zero.

Registers
---------

.. include:: registers.rst

Known issues
------------

* Replicated copies are decided in admission slots and cell reads that
  unicast leaves free, within the read limit of `Replication and queues`_.
  Sustained lossless broadcast above it fills the replication queue and
  raises XOFF for every lossless pair, which pauses unicast tenants of those
  classes too. A head that waits for a full replicated share or for PDs holds
  every replicated frame behind it for up to one watchdog tick.
* A frame of a function that enters FLR is sent whole if a read context has
  already begun to read it, even when its first beat has not yet left on the
  link. These are the frame being read on each host link and port and the
  frames whose beats wait in its 8-beat egress FIFO. Such a frame holds the
  FLR open until it has left, for as long as its link is stalled.
* A unicast frame with a headroom charge that is dropped at its end returns
  the charge at once, while its chain waits for the reclaim walker and counts
  in ``reclaim`` against ``SHARED_SIZE``. With ``SHARED_SIZE`` full the
  register rule then does not hold until the walker has freed the chain, and
  a later headroom copy can be refused at the physical check. Holding the
  charge as for a headroom discard needs a held mark and a done on the
  walker's ingress input, which the cell buffer does not have.
* The cells of a headroom frame being read go back to the free count as they
  are read, while its charge stays in ``headroom_used`` until its last cell.
  Up to ``n - 1`` such cells are therefore both free and kept out of
  ``hr_unused``, and the cell reserve test can pass with that many cells too
  few.
* A turn is finished for the scheduler once its last done has returned, even
  while its frames still wait in the host output. A function that becomes
  backlogged then starts at the start tag of the next turn of the function in
  service. That turn is named if it finishes later and has sent nothing, but
  after its refund it is decided again right after the joiner's first turn. In
  the order the host receives frames, the turn that had finished then counts
  against the joiner, and the fairness bound can be exceeded (weights 1 and 8:
  a spread of 13,055 bytes against 12,672, with 2,048 bytes before the
  joiner's first byte). A function that becomes backlogged also waits behind
  every named turn that the grant engine had already started.

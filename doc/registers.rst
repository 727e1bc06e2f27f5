The registers sit on the APB4 slave. Every access, read or write, takes one
wait state: ``pready`` is low in the first cycle of the access phase and high
in the second. Accesses to 0x0600 to 0x07FF take longer. ``STAT_INDEX`` and a
failing access to an unlisted address there take two wait states, and the
statistics window takes the time given under `Statistics`_. ``pprot`` is
ignored and bits 1:0 of ``paddr`` are ignored.

An access ends with ``pslverr`` high, and changes nothing, when:

* the address is not listed for the build (an index at or above the build's
  number of hosts, ports, classes or functions is not listed),
* it writes a read-only register,
* it writes a weight of zero, an alpha code above 9 or a TX port at or above
  the build's number of ports (the value checked is the one that would result
  after the byte strobes are applied).

A failed read returns zero. Register names and fields are also given in the C
header ``sw/hum_regs.h``.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Type
     - Meaning
   * - RO
     - Read only. A write fails.
   * - RW
     - Read and write, taking effect at once.
   * - RWS
     - Read and write to the shadow copy. The block uses the value after the
       next commit. Reads return the shadow.
   * - W1C
     - Read, and write 1 to clear a bit.
   * - CNT
     - 64-bit event counter in two words, read only. Reading the low word
       latches the high word of the same counter, and reading the high word
       returns the latched value. Counters wrap at ``2^64``.
   * - STA
     - 64-bit statistics counter in two words, read as CNT. A write sets the
       word written and leaves the other word. A 64-bit value is written low
       word first.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 52

   * - Address
     - Name
     - Type
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x48554D54.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000 (major 1, minor 0).
   * - 0x0008
     - ``BUILD``
     - RO
     - Sizes of the build.
   * - 0x0010
     - ``STATUS``
     - RO
     - Initialization, commit and overflow state.
   * - 0x0014
     - ``INT_STATUS``
     - W1C
     - Sticky event flags.
   * - 0x0018
     - ``INT_ENABLE``
     - RW
     - Interrupt enables, same layout as ``INT_STATUS``.
   * - 0x001C
     - ``COMMIT``
     - RW
     - Commit request.
   * - 0x0020
     - ``SHARED_SIZE``
     - RWS
     - Shared pool size ``S`` in cells.
   * - 0x0030 + 4h
     - ``HOST_QUOTA[h]``
     - RWS
     - Host quota in cells.
   * - 0x0040
     - ``WDOG_TICK``
     - RWS
     - Watchdog tick in cycles.
   * - 0x0044
     - ``WDOG_LIMIT``
     - RWS
     - Stalled ticks before drop mode.
   * - 0x0048
     - ``WDOG_RECOVERY``
     - RWS
     - Ticks in drop mode.
   * - 0x004C
     - ``WDOG_STATUS``
     - RO
     - Queues in drop mode.
   * - 0x0050
     - ``FLR_CTRL``
     - RW
     - FLR start and status selection.
   * - 0x0054
     - ``FLR_STATUS``
     - RO
     - FLR state.
   * - 0x0058
     - ``REP_LIMIT``
     - RWS
     - Replication queue levels.
   * - 0x005C
     - ``REP_CELLS``
     - RWS
     - Cells the replication queue may hold.
   * - 0x0060
     - ``TX_TOKEN_PERIOD``
     - RWS
     - Token refill period in cycles.
   * - 0x0100
     - ``CNT_ADMIT``
     - CNT
     - Admitted copies, marked ones included.
   * - 0x0108
     - ``CNT_DROP_LOSSY``
     - CNT
     - Lossy drops.
   * - 0x0110
     - ``CNT_DROP_LOSSLESS``
     - CNT
     - Lossless drops.
   * - 0x0118
     - ``CNT_MARK``
     - CNT
     - ECN-marked copies.
   * - 0x0120
     - ``CNT_ERROR``
     - CNT
     - RX frames with an ingress error.
   * - 0x0128
     - ``CNT_WDOG_DROP``
     - CNT
     - Copies refused in watchdog drop mode.
   * - 0x0130
     - ``CNT_TX_ERROR``
     - CNT
     - Bad doorbells and bad fetched frames.
   * - 0x0200 + 4c
     - ``CLASS[c]``
     - RWS
     - RX class settings.
   * - 0x0300 + 4c
     - ``TX_CLASS[c]``
     - RWS
     - TX class settings.
   * - 0x0400 + 0x40p + 8c
     - ``PC_HEADROOM[p][c]``
     - RWS
     - Lossless enable and headroom.
   * - 0x0404 + 0x40p + 8c
     - ``PC_THRESH[p][c]``
     - RWS
     - XOFF and XON thresholds.
   * - 0x0480 + 0x20p + 4c
     - ``TX_PC_CAP[p][c]``
     - RWS
     - TX (port, class) cap in cells.
   * - 0x0600
     - ``STAT_INDEX``
     - RW
     - Queue shown in the statistics window.
   * - 0x0640 + 8k
     - ``STAT[k]``
     - STA
     - Statistics of the indexed queue, ``k`` = 0 to 10.
   * - 0x0700 + 0x80p + 0x10c
     - ``XOFF_TIME[p][c]``
     - STA
     - Cycles with ``xoff_req[p][c]`` high.
   * - 0x0708 + 0x80p + 0x10c
     - ``PAUSE_TIME[p][c]``
     - STA
     - Cycles with ``pause_rx[p][c]`` high.
   * - 0x1000 + 4f
     - ``FUNC[f]``
     - RWS
     - RX function settings.
   * - 0x2000 + 8f
     - ``TX_FUNC[f]``
     - RWS
     - TX quota, weight and port.
   * - 0x2004 + 8f
     - ``TX_RATE[f]``
     - RWS
     - TX token rate and burst.

Fields
~~~~~~

Unlisted bits read as zero and ignore writes. Reset values apply to the shadow
and to the active copy. ``rx_cells`` is 32,768 (4,096), ``tx_cells`` is 8,192
(2,048), ``rep_entries`` is 1,024 (512), and the default headroom is 416.

.. list-table::
   :header-rows: 1
   :widths: 24 12 20 44

   * - Register
     - Bits
     - Reset
     - Field
   * - ``BUILD``
     - 3:0
     - 4 (2)
     - ``HOSTS``
   * -
     - 7:4
     - 2 (1)
     - ``PORTS``
   * -
     - 11:8
     - 8 (4)
     - ``CLASSES``
   * -
     - 24:16
     - 260 (34)
     - ``FUNCTIONS``
   * - ``STATUS``
     - 0
     - 0
     - ``INIT_DONE``: the initialization sweep has finished.
   * -
     - 1
     - 0
     - ``COMMIT_PENDING``: a commit request is waiting.
   * -
     - 2
     - 0
     - ``COMMIT_DONE``: the last commit request has been applied.
   * -
     - 8
     - 0
     - ``DESC_OVF``: copy of ``INT_STATUS.DESC_OVF``.
   * -
     - 15:12
     - 0
     - ``PCIE_OVF``: copy of ``INT_STATUS.PCIE_OVF``.
   * - ``INT_STATUS``
     - 0
     - 0
     - ``COMMIT``: a commit was applied.
   * -
     - 2
     - 0
     - ``DB_OVF``: a doorbell arrived for a full FIFO.
   * -
     - 3
     - 0
     - ``WDOG``: a queue entered watchdog drop mode.
   * -
     - 4
     - 0
     - ``FLR``: an FLR completed.
   * -
     - 5
     - 0
     - ``WDOG_END``: a queue returned from watchdog drop mode to lossless
       operation.
   * -
     - 8
     - 0
     - ``DESC_OVF``: a descriptor count saturated.
   * -
     - 15:12
     - 0
     - ``PCIE_OVF``: the PCIe credit of host ``h`` (bit ``12 + h``) saturated.
       Four bits in every build, and the bits of hosts that the build lacks
       are never set.
   * - ``COMMIT``
     - 0
     - 0
     - ``REQ``: write 1 to request a commit. Reads 1 until it is applied.
   * - ``SHARED_SIZE``
     - 15:0
     - ``rx_cells``
     - ``S`` in cells.
   * - ``HOST_QUOTA[h]``
     - 15:0
     - ``rx_cells``
     - Cells that host ``h``'s functions may hold when taking the SHARED pool.
   * - ``CLASS[c]``
     - 15:0
     - 0xFFFF
     - ``ECN_THR``: ECN mark threshold, queue depth in cells.
   * -
     - 23:16
     - 1
     - ``WEIGHT``: DWRR weight, 1 to 255. The quantum is ``2048 * WEIGHT``
       bytes.
   * -
     - 24
     - 0
     - ``ECN_EN``: mark admitted lossy copies of this class.
   * -
     - 25
     - 0
     - ``STRICT``: serve the class ahead of the weighted classes.
   * - ``PC_HEADROOM[p][c]``
     - 15:0
     - 416
     - ``HEADROOM``: headroom in cells.
   * -
     - 31
     - 0
     - ``LOSSLESS``: class ``c`` is lossless on port ``p``.
   * - ``PC_THRESH[p][c]``
     - 15:0
     - 0xFFFF
     - ``XOFF``: XOFF threshold on ``lossless_used[p][c]``.
   * -
     - 31:16
     - 0xFFFF
     - ``XON``: XON threshold.
   * - ``FUNC[f]``
     - 15:0
     - 0
     - ``MIN``: guaranteed minimum in cells.
   * -
     - 23:16
     - 1
     - ``WEIGHT``: WFQ weight, 1 to 255.
   * -
     - 27:24
     - 6
     - ``ALPHA``: alpha code 0 to 9, alpha ``= 2^(ALPHA - 6)``.
   * -
     - 31
     - 1
     - ``ENABLE``: the function takes traffic. Clearing it stops new
       decisions for the function, and frames already granted are sent.
   * - ``WDOG_TICK``
     - 23:0
     - 0x10000
     - Tick length in cycles. Values below ``queues`` act as ``queues``.
   * - ``WDOG_LIMIT``
     - 7:0
     - 0
     - Stalled ticks before drop mode. Zero turns the watchdog off. Isolation
       on a lossless priority needs the watchdog on (see the settings for
       isolation in `PFC and watchdog`_).
   * - ``WDOG_RECOVERY``
     - 7:0
     - 16
     - Ticks in drop mode before lossless operation resumes. Zero acts as one.
   * - ``WDOG_STATUS``
     - 11:0
     - 0
     - ``QUEUE``: the queue that entered drop mode last.
   * -
     - 27:16
     - 0
     - ``COUNT``: queues in drop mode now.
   * -
     - 31:28
     - 0
     - ``LINK_DROP``: the output of host link ``h`` (bit ``28 + h``) is in
       watchdog drop mode.
   * - ``REP_LIMIT``
     - 15:0
     - ``rep_entries / 4``
     - ``LOSSY``: a new lossy replicated frame is dropped whole while the
       replication queue holds this many entries or more.
   * -
     - 31:16
     - ``rep_entries / 2``
     - ``XOFF``: entries from which the replication queue raises XOFF for
       every lossless port and priority.
   * - ``REP_CELLS``
     - 15:0
     - ``rx_cells / 8``
     - Cells that frames in the replication queue may hold. The queue raises
       XOFF for every lossless port and priority from this value less 735
       cells (411 in the small build). Replicated copies in the HEADROOM pool
       of one port and priority hold at most this value divided by
       ``ports * classes`` PDs, and their frames at most as many cells.
   * - ``FLR_CTRL``
     - 8:0
     - 0
     - ``FUNC``: function to reset, and the function that ``FLR_STATUS``
       shows. A value that names no function fails.
   * -
     - 31
     - 0
     - ``START``: write 1 to start an FLR of ``FUNC``. Fails while ``FUNC`` is
       in FLR. Reads 0.
   * - ``FLR_STATUS``
     - 0
     - 0
     - ``BUSY``: ``FLR_CTRL.FUNC`` is in FLR.
   * -
     - 1
     - 0
     - ``DONE``: an FLR of ``FLR_CTRL.FUNC`` has completed since its last
       start.
   * -
     - 2
     - 0
     - ``ANY``: some function is in FLR.
   * -
     - 24:16
     - 0
     - ``LAST``: function of the FLR that completed last.
   * - ``TX_TOKEN_PERIOD``
     - 15:0
     - 1024
     - Cycles between refills. Values below ``functions`` act as
       ``functions``.
   * - ``TX_CLASS[c]``
     - 7:0
     - 1
     - ``WEIGHT``: ETS weight, 1 to 255.
   * -
     - 8
     - 0
     - ``STRICT``
   * -
     - 19:16
     - 0
     - ``CAP_SHIFT``: class cap is the function quota shifted right by this.
   * - ``TX_PC_CAP[p][c]``
     - 15:0
     - ``tx_cells / (ports * classes)``
     - Cap in cells.
   * - ``TX_FUNC[f]``
     - 15:0
     - 144
     - ``QUOTA`` in cells.
   * -
     - 23:16
     - 1
     - ``WEIGHT``: WFQ weight, 1 to 255.
   * -
     - 24
     - 0
     - ``PORT``: port the function sends on.
   * - ``TX_RATE[f]``
     - 15:0
     - 0
     - ``RATE``: bytes added per refill. Zero means no limit.
   * -
     - 31:16
     - 0xFFFF
     - ``BURST``: bucket limit in bytes.
   * - ``STAT_INDEX``
     - 11:0
     - 0
     - ``QUEUE``
   * - ``STAT[k]``
     - 63:0
     - 0
     - ``k`` = 0 RX packets, 1 RX bytes, 2 RX lossy drops, 3 RX lossless
       drops, 4 RX watchdog drops, 5 RX ECN marks, 6 TX packets, 7 TX bytes,
       8 TX drops, 9 RX pause time, 10 TX pause time.

Counters
~~~~~~~~

The global counters count the admission decisions and ingress errors of the
RX path as specified under Admission and RX ingress, and the TX errors of
Doorbells and Fetched data. A decision counts the copies it stands for, so a
replicated frame dropped whole at the replication queue adds its number of
copies. A watchdog drop adds to both ``CNT_DROP_LOSSY`` and
``CNT_WDOG_DROP``. A bad doorbell and a bad fetched frame can both be counted
in one cycle. Several counters can count in one cycle. A read returns every
count made before the first cycle of its access phase, and the low and high
words come from the same cycle when the low word is read first. An admission
decision is counted 3 cycles after its charge and an ingress error 2 cycles
after its ``tlast`` beat, so a read whose access phase begins 4 (respectively
3) or more cycles after the event includes it, and an earlier one does not.
Writes to counters fail.

Statistics
~~~~~~~~~~

The statistics window shows the eleven counters of the queue ``(f, c)`` named
by ``STAT_INDEX`` (``f * classes + c``). An index at or above the build's
number of queues fails. The counters count these events of the queue:

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - ``k``
     - Counter
     - Event
   * - 0, 1
     - RX packets, bytes
     - A frame taken on its host link, counted at its last beat with the
       length of its sideband.
   * - 2
     - RX lossy drops
     - A copy refused as a lossy drop at admission, watchdog drops included.
   * - 3
     - RX lossless drops
     - A copy refused as a lossless drop at admission.
   * - 4
     - RX watchdog drops
     - A copy refused in watchdog drop mode, or a frame of the queue that
       drop mode of its host link discards.
   * - 5
     - RX ECN marks
     - A copy admitted with its ECN mark set.
   * - 6, 7
     - TX packets, bytes
     - A frame taken on a port, counted at its last beat.
   * - 8
     - TX drops
     - A fetched frame dropped by TX ingress for an error, as counted in
       ``CNT_TX_ERROR``. A fetched frame of a function in FLR is counted here
       when it has an error, and is an uncounted FLR discard otherwise.
   * - 9
     - RX pause time
     - A cycle in which the RX queue is not empty and its class is in XOFF,
       as given under `Pause time`_.
   * - 10
     - TX pause time
     - A cycle in which the TX queue is not empty and its class is paused on
       its port, as given under `Pause time`_.

A replicated frame dropped whole at the replication queue, or on arrival with
an error, has no single queue and is counted in the global counters only.
Admission flags its event as a whole-frame drop, and the statistics leave
flagged events out.
Frames that an FLR discards, and doorbells, are not counted here. A frame
of a function not in FLR that drop mode of a host link discards is counted
once in ``STAT[4]`` of its queue, and in no global counter and no other
``STAT[k]``. A frame of a function in FLR is discarded as the FLR discards it
and is not counted. Frames flushed from a queue, by its own drop mode or by
the drop mode of its host link, are not counted.
``XOFF_TIME[p][c]`` and ``PAUSE_TIME[p][c]`` count the cycles in which
``xoff_req[p][c]`` and ``pause_rx[p][c]`` are high.

Reads and writes follow the STA type. One latch serves the whole window
(``STAT[k]``, ``XOFF_TIME`` and ``PAUSE_TIME``). A low-word read loads it with
the high word of the value it returns, and a high-word read returns the latch,
whatever counter it names. The latch is zero after reset, and writes, those of
``STAT_INDEX`` included, leave it. Software therefore reads the low word of a
counter and then its high word, with no other low-word read in between. A
counter is not cleared by a read. Software clears it by writing zero to the low
word and then to the high word, and it can write ``0xFFFFFFFF`` to the low word
to see the carry into the high word at the next event.

The counters of a queue are kept per event source: admission (``k`` = 2 to 5),
the host link of the queue's function (0 and 1, and the link's discards in 4),
TX ingress (8) and each port (6 and 7). A queue has a copy of ``STAT[6]`` and
``STAT[7]`` on every port, because a commit can bind its function to the other
port while frames of the old binding are still leaving. ``STAT[4]`` has a copy
at admission and one at the host link. A read returns the sum of the copies,
and a write sets the first copy (port 0, or admission) to the value that
results and clears the others.

An access to a per-queue counter of ``k`` = 0 to 8 is served in a cycle in
which none of its sources records an event for that counter. Events before
that cycle are included in what the access reads or overwrites, and later
events are not. Each copy of a counter kept in two copies is read in a served
cycle of its own source, so the sum lies between the totals at the first and
the last of them. A write of such a counter reads every copy and then writes
them, so an event between the two passes is lost. A read of ``XOFF_TIME`` or ``PAUSE_TIME`` includes the
cycles before the first cycle of its access phase. A write replaces the count
of the cycles up to and including that cycle, and later cycles count on top of
the value written.

An access that has waited 8 cycles for its source holds it. Admission skips one
decision slot for every 8 cycles of waiting, a host link or port offers no new
last beat until the access is served, and TX ingress ends no frame. A frame that
a hold delays is sent or dropped later and counted then. Discards of a host
link in drop mode are not held. A window access therefore ends with ``pready``
within 32 cycles of the first cycle of its access phase, plus the cycles in
which a held host link or port keeps an offered last beat waiting for
``tready``, and for ``STAT[4]`` plus the cycles in which the host link
discards frames back to back.

The initialization sweep clears every per-queue counter, ``STAT[9]`` and
``STAT[10]`` included, in its first ``queues`` cycles (2,080 in the large
build, 136 in the small). Accesses to 0x0600 to 0x07FF wait for the end of
this statistics clear, not for the end of the sweep. ``rst_n``
clears ``XOFF_TIME`` and ``PAUSE_TIME``, which count in every cycle after it
rises, the sweep included. An FLR leaves
the function's counters as they are, so that software can read them before it
clears them.

Pause time
~~~~~~~~~~

``STAT[9]`` and ``STAT[10]`` give the pause time of each function and class.
The count of a queue grows by one for every cycle in which the queue is not
empty and its pair is paused. A queue is not empty in a cycle when its bit in
the non-empty bitmap of its queue manager (``q_nonempty``, the bitmap the
schedulers read) is set in that cycle. The bit rises shortly after the
enqueue that finds the queue empty and falls shortly after the dequeue or
flush of its last frame, and testbenches take it from the queue manager. The
pair of a queue and its paused cycles are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Queue
     - Paused in cycle ``u`` when
   * - RX queue ``(f, c)``
     - ``xoff_req[p][c]`` is high in cycle ``u`` for at least one port ``p``.
       An RX queue holds frames of every port, so it follows class ``c`` on
       all of them together.
   * - TX queue ``(f, c)``
     - ``pause_rx[p][c]`` is high in cycle ``u``, where ``p`` is the port
       that the active ``TX_FUNC[f].PORT`` names in the first cycle in which
       the queue is not empty. The queue keeps that port until it is empty
       again, even if a commit binds ``f`` to the other port meanwhile.

A change of the pair's level in mid-backlog therefore counts exactly the cycles
in which the level is high, and a queue that is empty in one cycle and not
empty in the next counts from that next cycle. A cycle counts for a queue only
through its bit in that cycle, so the order of the queue manager's enqueues,
dequeues and flushes inside the cycle does not matter, and several queues
changing in one cycle each count on their own.

The block counts by differences. Each pair keeps a free-running count of its
paused cycles. When a queue turns non-empty its entry records the pair's
count, and when it turns empty the difference is added to the queue's counter.
A read of a queue that is not empty returns the counter plus the running
difference and writes nothing, so no cycle is counted twice. For example, a
queue that turns non-empty at a pair count of 1,000, is read at 11,000 and
turns empty at 21,000 reads 10,000, and then 20,000 once it is empty.

Software sees these rules:

* A read accepted in cycle ``a`` returns the count of the cycles before ``a``.
  The access is accepted in the first cycle of its access phase, or in the
  first cycle after the statistics clear for an access that waited on it.
  A read in the cycle the queue empties, or in any cycle of a backlog, returns
  the cycles of the backlog before ``a``, and the cycles from ``a`` on are
  added later, each exactly once.
* A write accepted in cycle ``a`` sets the word written of the count of the
  cycles before ``a``, and the cycles from ``a`` on count on top of the
  result. This holds for a queue that is empty or not.
* Reads and writes of ``STAT[9]`` and ``STAT[10]`` wait for no event source
  and hold none. Once the statistics clear has ended, they end with
  ``pready`` within 8 cycles of the first cycle of the access phase. During
  the clear they are held off with every window access. The high word is latched as for every counter of the
  window.
* The count wraps at ``2^64``. The pairs' counts also wrap at ``2^64`` and
  the differences are taken modulo ``2^64``, so a backlog shorter than
  ``2^64`` cycles is counted exactly.
* ``rst_n`` empties every queue, clears the pairs' counts, and the
  initialization sweep clears the counters. No queue is non-empty before the
  sweep ends, so no cycle counts before it.
* An FLR leaves the counts of its function. Its flushes empty the queues like
  dequeues, which ends their counting, and the queues count again when they
  next hold frames.
* ``XOFF_TIME`` and ``PAUSE_TIME`` are separate counters, and writes to them
  do not change the per-queue counts.

Register rules
~~~~~~~~~~~~~~

Software must keep these rules. The block does not check them.

* ``sum(FUNC.MIN) + SHARED_SIZE + sum(HEADROOM + REP_CELLS / (ports *
  classes) of lossless pairs) + REP_CELLS + hosts * 72 <= rx_cells``. A
  lossless class needs its headroom and its share of replicated frames taken
  out of ``SHARED_SIZE``, and so does the replication queue. The last term is
  the stall reserve, one maximum frame per host link (144 cells in the small
  build and 288 in the large one), which holds the frames whose headroom
  charge a stopped link has returned early, at most ``hosts`` at once. The
  reset values break this rule by ``REP_CELLS + hosts * 72`` cells (4,384 in
  the large build, 656 in the small), so software sets ``SHARED_SIZE`` to
  meet it before traffic.
* ``XON < XOFF`` for hysteresis. With ``XON >= XOFF`` the pair still works,
  but ``xoff_req`` is high while both conditions hold.
* ``sum(TX_PC_CAP) <= tx_cells``.
* ``TX_PC_CAP`` and ``TX_FUNC.QUOTA >> TX_CLASS.CAP_SHIFT`` are at least 72,
  so that a maximum frame fits.
* ``TX_RATE.BURST`` of a limited function is at least 9,216.

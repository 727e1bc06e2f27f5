# Humidity-TM

Humidity-TM is the shared-buffer traffic manager of a multi-host 2x100GbE NIC.
It serves 4 PCIe hosts, 256 SR-IOV virtual functions plus 4 physical functions
and 8 traffic classes, with a 4 MiB receive and a 1 MiB transmit cell buffer,
per-function buffer quotas, lossless classes and weighted fair queuing onto
every host link and network port. A small build serves a single-port adapter
with 2 hosts, 32 VFs, 2 PFs and 4 classes.

Every unit is built and wired into `hum_top` for both builds: the receive
path with PFC, the stall watchdog and the replication queue, the transmit
path, function-level reset and the statistics block. What is missed or not
yet done is listed under Known issues.

## Block diagram

```text
                 +---------------------------------- hum_top -----------------------------------+
 s_rx (1024b --> | rx_ingress -> rx_admission ----enq----> queue_mgr --deq--> read_engine       |--> m_host[h]
 AXIS + port,    |  skid FIFO    unicast first,            (RX)               contexts,         |    (1024b AXIS
 bitmap, class,  |  checks       replication queue,          ^ grants         egress per host   |     + func, class,
 len)            |    |          PD reserve, pools, ECN      |                                  |     len, ECN)
                 |    v              | charge          rx_host_sched per host                   |<-- rx_desc,
                 |  cell_buffer  <---+--> acct         WFQ selector, turns,                     |    pcie_cred
                 |  (RX, 4 MiB)           |            byte credit, DWRR                        |
                 |                        v                                                     |
                 |                   pfc_wdog: XOFF/XON, watchdog -> flush                      |--> xoff_req
                 |                                                                              |
                 |  flr: FLR masks to every unit, flushes (RX shared with the watchdog, TX),    |
                 |       replication sweep, completion on zero accounts                         |
 s_db, s_txd --> | tx_fetch_sched -> m_fetch   tx_ingress --enq--> queue_mgr --> read_engine    |--> m_port[p]
 m_fetch,   <--  |  doorbell FIFOs, caps,      checks,            (TX)          egress per port |
 m_dbc           |  cap claim, token debt      cell_buffer (TX)     ^ grants                    |
                 |  tx_acct, tx_tokens                  tx_port_sched per port                  |<-- pause_rx
                 |                                      ETS, WFQ, token buckets                 |
 APB4 -------->  | csr: shadowed configuration, commit, event counters, FLR registers, irq      |--> irq
                 |  stats: per-queue 64-bit counters in RAM, one read-modify-write pipeline     |
                 |         per source (admission, each host, each port, TX drops), pause times  |
                 +------------------------------------------------------------------------------+
```

## Features

- 1024-bit AXI4-Stream ingress with a sideband descriptor (port, function
  bitmap, class, length), length, tkeep and error checks, and whole-frame drop.
- Admission of unicast frames first, one per cycle: guaranteed minimum,
  dynamic threshold of alpha times the free shared pool (alpha 1/64 to 8 by
  shifting), host quota, lossless headroom charged once per frame, ECN marking
  above a per-class queue depth, lossy, lossless and watchdog drop counting.
  Cells of SHARED discards not yet freed by the reclaim walker, and MIN use
  above a MIN that a commit lowered, count against the shared pool. The
  cells of frames whose headroom a stopped host link returned early are held
  in a stall reserve of one maximum frame per host, and a MIN or SHARED copy
  is admitted only while the free cells stay above the unused headroom and
  stall reserve. Discards from MIN and HEADROOM keep their charges until the
  walker has freed their cells, and of a replicated frame's discards only the
  MIN discard that ends the frame waits. Every copy for a host whose link is
  in drop mode is refused as a watchdog drop.
- Replication queue in RAM (1,024 frames, 512 in the small build) whose copies
  are decided in admission slots and cell reads that unicast and flushes leave
  free, with a lossy limit, an XOFF level on frames and on cells for every lossless pair, a PD reserve
  for unicast headroom copies counted in PDs, a per-pair limit on the PDs of
  replicated headroom copies and a per-pair share that their frames charge
  instead of the headroom, a head that waits, through a replay window, for
  a lossless copy that no pool takes, and an FLR sweep.
- PFC: XOFF/XON hysteresis per port and priority on lossless occupancy and
  headroom, the request within 4 cycles of the charge. Stall watchdog with a
  sweep over the lossless queues, a programmable tick, limit and recovery,
  drop mode with a flush through the queue manager, status and interrupts.
  It also judges each host link: a link stopped for the limit discards its
  frames not yet started, returning their RX descriptors, takes the frame it
  is reading and every frame whose beats wait in its egress FIFO out of their
  pairs' lossless occupancy and returns the read frame's headroom, replicated or not, also when the frame is a copy decided before
  the copy that took the charge. While the link is in drop mode its host's
  queues are judged with it, so one stall makes one XOFF episode per pair. A
  link that keeps a lossless copy through a whole tick while refusing the
  offered beat in at least half of its cycles is judged stalled whatever
  frame it is reading, so a host that takes a beat now and then is caught
  too, and a host that takes every beat it is offered never is. Link drop mode is
  shown in `WDOG_STATUS`, and its discards count as watchdog drops. The
  held-XOFF rule judges a served queue only while it holds a charged frame,
  so co-tenants within MIN on a paused pair keep their service.
- Banked single-port cell buffers of 128-byte cells (RX and TX) with per-bank
  linked free lists and prefetch caches, physical reservation, copy counters
  that count several copy ends at once, and a reclaim walker fed through a
  chain queue, so that discards and flushes never hold another link's
  releases.
- Queue manager (RX and TX) with per-queue PD lists, one enqueue and one
  dequeue per cycle, a grant engine that holds eight grants per output and
  takes one frame per cycle across grant boundaries, a class cap of each
  grant beside the credit it passes on to the next grant of its turn, slots
  freed as grants end with the results in a done FIFO, a later grant of a held queue that
  follows the earlier one, a withdraw that takes back whole turns only (a turn
  with a frame dequeued, in the withdraw's own cycle included, is kept),
  received pause and function stop inputs, and flushes that every
  grant of their queue gives way to in the next cycle, even behind a stalled
  host. The watchdog and the FLRs take the flush port in turn.
- One WFQ scheduler per host link: associative minimum search with responder
  resolution on finish tags taken relative to the virtual time, the
  functions tied with a search's winner decided from the same search, exact
  fixed-quantum charges (quotient, remainder and residue), turns decided
  ahead and numbered, a service virtual time for functions that join,
  withdraw of the turns that finish above a joiner, refunds that never cross
  an FLR, a byte credit per
  function that a closed turn goes on from while its function can still
  send, judged on settled queue flags, strict then DWRR classes with grants
  of `min(C, D)` issued one behind another within a turn and the next round
  started behind the grants in flight, weight
  commits divided in the background without stopping decisions, tags held
  within one charge of the virtual time across a commit, descriptor returns
  beyond the build ignored, and per-function state in 1R1W RAM.
- TX fetch scheduler: doorbell FIFOs of 4 per queue in RAM with per-queue
  credits, reservation against function quota, class cap, (port, class) cap
  and pool before each fetch, cap claim for large frames, token debt, one
  doorbell and one fetch per cycle. TX ingress checks fetched frames against
  their fetch.
- One TX port scheduler per port: strict classes, then WFQ on class finish
  tags, then WFQ on finish tags among the port's functions with a byte credit
  per queue, token buckets per function, and received PFC. At both WFQ
  levels a start tag is held within one charge of V, so a weight commit or a
  queue that refills during a decision cannot break the bound. Grants of a
  function entering FLR end there with no frame.
- Function-level reset of any number of functions at once: the function is
  disabled at once, its RX and TX queues are flushed under traffic, its
  doorbells are discarded with their credits returned, outstanding fetches are
  answered and dropped, its copies are swept out of the replication queue,
  its frames not yet started in a read context are discarded with their PCIe
  credit refunded, and the FLR completes when every account of the function is
  zero, no read context holds a frame of it and no TX port scheduler holds a
  decision of it that the queue manager has not taken. The watchdog and the
  FLRs take turns on the RX flush port, each within a stated bound, and no
  flush waits on a stalled link. Tags, byte credits, deficits, descriptor
  counts, tokens and watchdog state are cleared.
- Statistics in 1R1W RAM: per queue, 64-bit RX packets, bytes, lossy,
  lossless and watchdog drops and ECN marks, TX packets, bytes and drops, and
  RX and TX pause time, and per port and priority the cycles with XOFF
  requested and with pause received. Every source counts in every cycle, a 64-bit read latches the
  high word, words can be written, and an access completes within 32 cycles.
- APB4 registers with wait states and PSLVERR, shadowed configuration applied
  by a commit at decision boundaries, 64-bit event counters and a C register
  header (`sw/hum_regs.h`).

The specification is `doc/interface.rst` (ports, rules, registers in
`doc/registers.rst`). The units and their contracts are in
`doc/microarchitecture.rst`, the design review table in
`doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

## Build and test

The EDA tools are expected on the machine: Verilator 5, slang, Yosys with
`read_slang`, Verible and the OpenROAD flow scripts (`FLOW_HOME`) for the ASAP7
libraries. The Python environment is made in `.venv` by `make venv`. The test
command, which CI runs through `bash .ci/run` on a clean clone, is

```sh
make lint test elab coverage formal
make mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the large and small builds, and slang on the layout wrappers |
| `make test` | pytest over `dv/`: unit tests and top-level tests on Verilator, assertions on, random RAM contents, with line, branch and cover property counts (`COVERAGE=0` turns them off) |
| `make elab` | Yosys `read_slang` of each build, with behavioural and ASAP7 macro RAM views, failing on latches and undriven variables in both builds, and on combinational loops, undriven or multiply driven nets in the flattened small build |
| `make coverage` | report of the last `make test`: line and branch coverage per RTL file and in total, failing below 90% or on missing data, and the hits of every cover point of the test plan, failing on a bin never hit that is not listed as not yet reached |
| `make formal` | SymbiYosys proofs of the selector, accounts, cell buffer and queue manager at small sizes (k-induction, or BMC of a stated depth), failing on any result but PASS |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.csv` (deliberate test bugs), each applied to a copy and run against its test |
| `make synth` | per-unit ASAP7 slow-corner synthesis and register-to-register timing (outside CI) |
| `make pnr` | every unit through the OpenROAD flow on ASAP7 at a reduced size, the layout check, the gate-level reset check of each routed unit and `make pnr-gate-top` (outside CI) |

`.ci/run` installs `ccache` when it is missing, runs `make lint`, then `make
test` niced on every core beside `make elab`, `make formal` and the mutant
table's equivalence proofs, which run one after another on a quarter of the
cores, then `make coverage` and `make mutants`, and prints each stage's time.
Every job count follows the cores the run may use (`nproc`, which honours
`taskset`). The top-level testbench is built without public write access to
the design's variables and drives its inputs once a cycle, which runs it two
to three times faster than before, the host scheduler's unit tests run on the
large build only where they depend on its sizes, and the equivalence proofs
take minutes instead of over an hour (`doc/flow.rst`).

The last rehearsal of `.ci/run`, on a clean clone of commit `64250f4` with an
empty HOME on an 8-core machine that was also running two layouts, passed in
about 49 minutes: lint 39 s, `make test` 2,420 s (246 passed, 12 expected
failures) beside elab 836 s, formal 210 s and the equivalence proofs 365 s,
then coverage 20 s and mutants 483 s (54 killed, 3 proved equivalent, 2
waived survivors). Later commits change documents only. A rehearsal held to
two cores took 72 minutes several rounds ago and was not repeated.

## Measured results

Figures come from the runs named in the first column. Cycle figures are at
the block clock and do not depend on the machine. Rates are offered at exactly
the requirement's figure (297.6 Mpps of 64-byte frames at 360 MHz is 62/75 =
0.8267 frames per cycle over both ports), and every offered frame must be
accepted at it.

| target and test | figure | requirement |
|---|---|---|
| `make test`, `dv/top/test_top.py` `throughput_64`, `throughput_129`, `throughput_jumbo` (large) | 64-, 129- and 9,216-byte frames at the wire rate of both ports accepted with no lag and delivered, no loss | 0.8267 frames and 0.932 beats per cycle, no loss |
| `make test`, `dv/top/test_sched.py` `line_rate_all_hosts` (large) | 20,000 64-byte frames over every host: 0.82668 frames per cycle delivered over the second half, lag 0, held copies levelling off | 0.8267 frames per cycle |
| `make test`, `dv/top/test_review.py` `review_egress_fifo` (large; host 0 and, by `HUM_RATE_SEED`, one of hosts 1 to 3) | 20,000 64-byte frames to the 520 queues of one host: hosts 1, 2 and 3 delivered at 0.82674, 0.82702 and 0.82672 frames per cycle over the second half with the held copies levelling off; host 0 at 0.82627 (Known issues) | 0.8267 frames per cycle to one host, held buffer levelling off |
| `make test`, `dv/unit/host_sched` `host_line_rate` (large, grant engine model) | 0.8339 frames per cycle over the second half of 24,000 frames, 387 frames held at the middle frame and at most 400 after | 0.8267 frames per cycle |
| `make test`, `dv/top/test_sched.py` `line_rate_dominant`, `line_rate_heavy_joins`, `line_rate_dominant_classes`, `line_rate_one_function_classes` (large) and `dv/unit/host_sched` `host_line_rate_dominant` (large) | one host with three quarters of its 64-byte frames to one function, in random classes: delivered at 0.63076 frames per cycle (0.62571 before the capped grants went out back to back, 0.288 before tied decisions); the same traffic with another seed and function 0 dominant (`line_rate_dominant_classes`): 0.62378; seeds 501 to 508 (`line_rate_dominant_seed`, `HUM_DOMINANT_SEEDS=all`): 0.62454, 0.62454, 0.61600, 0.62809, 0.62228, 0.62331, 0.62427 and 0.62019; every frame to one function in random classes: 0.81661; half to one function with joins: 0.69766; unit bench, three quarters: 0.6787; held copies growing in each (Known issues) | 0.8267 frames per cycle |
| `make test`, `dv/unit/host_sched` `host_line_rate_one_function` (large) and `dwrr_capped_back_to_back` (both builds) | one function alone in eight weighted classes behind a backlog: 0.82686 frames per cycle delivered over the second half (0.7438 before the capped grants went out back to back); capped class grants of one turn issued with no gap (139 gaps of 6 cycles in 140 turns before) | 0.8267 frames per cycle |
| `make test`, `dv/unit/queue_mgr` | one enqueue and one dequeue per cycle; one output with four classes and queues of 0 to 3 frames: 0.9308 frames per cycle with eight grants held; one deep queue with turns back to back (`test_deep_queue_turns`): 0.9237 with order and PD conservation; every grant one frame (`test_one_frame_grants`): no dequeue cycle lost; eight classes with short turns (`rx_large_turn`): 0.7056 (Known issues) | one enqueue and one dequeue per cycle |
| `make test`, `dv/unit/host_sched` `join_inside_a_search`, `kept_turns_beside_joins`, `join_behind_granted_turns`, `join_leave_random`, `join_leave_slow_link`, `fairness_long_mixed` (small) | selection on finish tags: 44 joins inside a search, none decided above the joiner; a weight-255 function joining 24 times beside a weight-1 function: 0.216 of the bound; joins and leaves with weights 1 to 255 and frames of 60 to 9,216 bytes: worst pairs at 0.946, 0.889 and 0.890 of the bound, 0.975 in the long mixed run; `turn_ahead_granted_join` fails (Known issues) | at most 1.0 of the bound |
| `make test`, `dv/top/test_sched.py` `fairness_join_at_vtime`, `fairness_join_sweep`, `fairness_join_commit`, `fairness_join_flr`, `fairness_join_leave` and `dv/top/test_closure_top.py` `closure_search_window`, `closure_heavy_joins` (small) | joins behind turns decided ahead, swept across the first dequeue of a turn, against a weight commit and an FLR, inside a running search and repeated 24 times: within the bound (0.75 and 0.85 of it in the closure cases); `fairness_turn_ahead` fails at 13,311 bytes (Known issues) | at most 1.0 of the bound |
| `make test`, `dv/unit/host_sched` `commit_behind_tag`, `dwrr_grant_size`, `dwrr_class_refills`, `commit_at_name` (small) and `dv/top/test_sched.py` `fairness_weight_commits`, `fairness_weight_commits_mix` (small) | six weight commits between 1 and 255 (and 2 and 200) with every function backlogged: within the bound, in exact fractions, on every interval after each commit (11.5 times the bound before the tag floor); every frame in the class that `min(C, D)` and the round rule give | at most 1.0 of the bound |
| `make test`, `dv/unit/tx_port_sched` `commit_backlogged_functions`, `commit_backlogged_classes`, `refill_during_decision` (both builds) | commits of weights 1 and 49 to 255 and back: at most 0.421 of the bound at the function level and 0.489 at the class level (4.78 and 4.76 before the start-tag bounds); a queue refilling during a decision takes 2 decisions ahead as the model gives (222 before); `join_with_debt_classes`: 11,647.9 bytes against 12,672 | at most 1.0 of the bound |
| `make test`, `dv/unit/host_sched` `desc_beyond_functions` and `dv/top/test_top.py` `credit_return_range` (both builds) | returns of 255 descriptors for every function number from `functions` to 511: no frame delivered, then every frame delivered once in-range descriptors come | returns at or above `functions` ignored |
| `make test`, `dv/unit/host_sched` `commit_under_load` (large) | new weights for all 65 functions acknowledged after 1,089 cycles with decisions going on, longest gap 24 cycles as in steady state | no decision stops |
| `make test`, `fairness_mixed`, `fairness_pcie_limited` (large), `review_fixed_quantum`, `review_pcie_fairness`, `review_byte_credit` (small) | worst pairs at or below 0.94 of the bound | at most 1.0 of the bound |
| `make test`, `isolation` (small, one host stalled) | other functions received 99.6% to 100.4% of their weighted share | at least 98% |
| `make test`, `dv/top/test_req_top.py` `req_isolation_lossless_mixed` (small, lossless and lossy classes, host 0 stalled, watchdog at the specification's small-build settings) | host-1 functions at 99.5% to 100.4% of their weighted share, no lossless drop, XOFF of the stalled pair high 2,343 cycles against the episode bound of 4,334; `stall_host_one_episode` and `closure_stall_episodes`: one XOFF episode per stall | at least 98%, zero lossless drops |
| `make test`, `dv/top/test_lossless.py` `rep_limit_under`, `rep_limit_over`, `rep_limit_lossless` (small) | replicated copies just below the read limit all delivered; above it with the lossy limit at 32 entries, 70 of 466 replicated frames dropped whole and counted with no unicast frame lost and no lag; lossless broadcast above it: zero lossless drops, the partner paused | unicast unaffected, zero lossless drops |
| `make test`, `dv/unit/stats` pause-time cases and `dv/top/test_lossless.py` `stats_pause_time` | per-queue RX and TX pause time equal to the model's count, with transitions in consecutive cycles, pause changing mid-backlog and reads in the cycle a queue empties | pause time per function and class |
| `make test`, `dv/top/test_stall_top.py` link drop cases (small) | a stopped link's discards return their descriptors and count in `STAT[4]`, `WDOG_STATUS` shows link drop mode, and a stopped link reading the last copy of a replicated headroom frame lets XOFF fall within the bound (XON 2,962 cycles after the stop against 4,172) | as specified |
| `make test`, `dv/top/test_stall_top.py` `stall_link_shared_frame`, `stall_shared_stopped_host`, `stall_shared_slow_host`, `stall_rep_copy_stopped`, `stall_rep_copy_slow_then_stopped`, `stall_owed_return_second_stop` (small) | XOFF held by a stopped or slow link's SHARED frames, by a replicated copy decided before its frame's charging copy, and by a headroom frame of a link that stops again while it owes a replicated return: the last XOFF change 2,964, 2,547, 2,733, 1,594, 2,944 and 2,931 cycles after the stop or the slow start, against `D` of 4,172, 4,586, 4,586, 3,710, 4,982 and 4,986; the co-tenant of the pair then takes its partner's wire rate (3,195 beats in 12,000 cycles against 3,193) | within `D = (L + 2) T + F` |
| `make test`, `dv/top/test_stall_top.py` `stall_last_beats_1` to `_3`, `_short`, `_min`, `_replicated`, `_resume`, `_frame_end` (small) | a host that stops with 1 to 3 beats of a lossless frame left, with one-beat frames waiting in its egress FIFO, with `FUNC.MIN` cells, with a replicated frame, twice, and at a frame's end: the last XOFF change 2,569 to 2,806 cycles after the stop against `D` of 4,488 and 4,586 (8,682 and more, with XOFF still high, before fully read frames in the egress FIFO left the occupancy); the co-tenant then takes 3,192 to 3,195 beats against a wire rate of 3,193 | within `D = (L + 2) T + F` |
| `make test`, `dv/top/test_stall_top.py` `stall_full_rate_not_judged_0` and `_1` and `dv/unit/pfc_wdog` `test_wdog_link_refusals` (small) | a host that takes every beat it is offered, with 40 lossless copies waiting in its link longer than a 1,024-cycle tick: never in drop mode, 40 of 40 copies delivered | no drop while the partner honours XOFF |
| `make test`, `dv/unit/pfc_wdog` | `xoff_req` changes 1 cycle after a charge and 2 after a release | within 4 cycles |
| `make test`, `dv/top/test_stall_top.py` `stall_slow_host_lossy_ahead_1` to `_4`, `stall_rep_copy_behind_lossy` and `dv/unit/pfc_wdog` `test_wdog_slow_link_behind_lossy` (small) | a host taking one beat in 200 cycles with a lossy jumbo frame ahead of four headroom frames, or of a replicated copy holding its frame's charge: the last XOFF change 1,736 to 1,739 cycles after the slow reading began against `D` of 3,870 to 3,881, and 1,701 against 2,566 for the replicated copy | within `D = (L + 2) T + F` |
| `make test`, `dv/top/test_lossless.py` `lossless_64`, `lossless_129`, `lossless_jumbo`, `lossless_mix` (large) | zero lossless drops with a partner that stops 540 cycles (1.5 us) after XOFF, unicast and replicated | zero lossless drops |
| `make test`, `dv/top/test_lossless.py` `lossless_rep_headroom` (small) | ten two-copy lossless jumbo frames waiting in the replication queue, then 126 partner unicast frames of 129 bytes until it honours XOFF: zero lossless drops | zero lossless drops |
| `make test`, `wdog_*` (small) and `dv/unit/pfc_wdog` | drop mode within one tick of the limit in every case; recovery after the programmed ticks; a stopped host link in drop mode 1,110 cycles after it stopped at a limit of 3 ticks of 300, XON 4 cycles later; `stall_headroom_output` (small): XON 4,597 cycles after host 0 stopped with headroom frames in its output, at a limit of 4 ticks of 1,024 | within one tick of the limit |
| `make test`, `review_broadcast` (large) | 64-byte broadcast to every VF at line rate on port 0 beside line-rate unicast on port 1: every unicast frame accepted with no lag and delivered, the refused broadcast copies counted | unicast unaffected |
| `make test`, `dv/unit/admission` `test_rep_xoff_*_line_rate` | one port at line rate of one-cell, two-cell and jumbo lossless broadcasts with a partner stopping 540 cycles after XOFF: zero lossless drops | zero lossless drops |
| `make test`, `dv/unit/tx_fetch` | one doorbell and one fetch per cycle sustained | 0.8267 fetches per cycle |
| `make test`, `dv/unit/tx_port_sched` rate group | 64-byte frames over every TX queue at 0.4134 frames per cycle per port: large build no idle cycle with frames queued in the second half of 160,000 cycles (0.3954 decisions per cycle); small build 10 idle cycles (Known issues) | 0.4133 frames per cycle per port |
| `make test`, `dv/top/test_tx.py` `tx_throughput_64`, `tx_ets`, `tx_token_many`, `tx_pfc`, `tx_fairness` | line rate on both ports, ETS and WFQ shares within the bound (worst 0.784 and 0.754), 113 functions at 10 Mb/s do not hold back an unlimited function, at most two maximum frames of a class after pause | as stated |
| `make test`, `dv/top/test_tx.py` `tx_budget_discard` (small) | a frame discarded in the read engine ahead of an earlier frame's end: 10,216 bytes of the class start after pause (19,304 with the budget returned in slot order) | at most 18,432 bytes |
| `make test` and `make coverage` in the 8-core rehearsal of `.ci/run` on a clean clone (both builds, unit and top level) | 99.54% of lines (5,814 of 5,841) and 98.71% of branches (2,140 of 2,168) over `rtl/`, every cover point bin of the test plan hit or listed | 90% of lines and of branches |
| `make synth` (ASAP7 slow corner, no placement, fanout buffered, 600 s per tool step) | fails: four large units and the whole small `hum_top` give no figure within the limit; see the table below | 2,777 ps (360 MHz) |
| `make pnr` (ORFS on ASAP7, every unit at one reduced configuration, WC and BC corners) | fails: no unit of the current code has passed; see the second table below | every net routed, no router DRC violation, no negative setup or hold slack at 2,777 ps at either corner |

`make synth` times every unit on its own register to register at 2,777 ps,
and the small build also whole, with 600 s for each tool step. In a full
`make synth` of commit `9d30d5a` from a clean checkout on 8 cores, every unit
of both builds that finished met 2,777 ps except the small
`hum_tx_port_sched` (-67 ps from the bank flag to the search keys). The units
changed since were run again on the small build only.

| `make synth` build | meet 2,777 ps | misses | no figure within 600 s |
|---|---|---|---|
| small | 20 units in the `9d30d5a` run; since then `hum_tx_port_sched` 416.8 ps (bank flag copies, `make synth-small-hum_tx_port_sched`), `hum_rx_host_sched` 476 ps, `hum_tx_fetch_sched` 307.5 ps, `hum_egress` 2,110 ps, `hum_flr` 1,428.7 ps, `hum_stats` 107.5 ps (each `make synth-small-<unit>`) | none | whole `hum_top` |
| large | 17 units in the `9d30d5a` run, least 31 ps (`hum_stats`) | none | `hum_tx_fetch_sched`, `hum_tx_acct`, `hum_tx_port_sched`, `hum_rx_host_sched` |

`make pnr` lays out every unit of the block on its own, from one ORFS
configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/hum.sdc`), because
the block is far past 40,000 cells. Every unit runs at one reduced
configuration: 2 hosts of 8 functions, 2 classes, 32 queues, one port, 512
cells on each side and a 4-beat ingress skid FIFO, and the queue managers with
1,056 PDs (one output for the TX instance, two for the RX instance). A unit
whose ports the top ties, or which reads a few fields of the configuration
struct, is laid out inside a wrapper `syn/pnr/hum_pnr_<unit>.sv`. Up to
`PNR_JOBS` of the smaller units run at once, then the schedulers and queue
managers one at a time. The run fails on any unrouted net, router DRC
violation, negative setup or hold slack at either corner, an early I/O
latency above the unit's own fast-corner clock tree, or a failed gate-level
reset check, and `make pnr-gate-top` runs the synthesized netlist of the
whole small build (Known issues). Plain `make pnr` has not been run end to end. The
latest run of each unit is below, each from `make pnr-<unit>
pnr-gate-<unit> PNR_CORES=2`, slack in ps. Earlier runs are in the timing
note.

| `make pnr` unit | code laid out | cells (synthesis / final) | last stage | setup WC / BC | hold WC / BC | result |
|---|---|---|---|---|---|---|
| `port_sched` | `dcb8fa5`, early latency 115 ps | 40,355 / not final | detailed route (running when this was written) | +91.76 at WC after global route | 80 endpoints repaired after global route | not finished |
| `host_sched` | `d92f5a0` | not final | detailed route (stopped to free memory) | -16.45 at WC after global route (`flr` port to the WFQ tags) | not read | misses setup |
| `queue_mgr` | `9d30d5a` | 55,851 final, 24 macros | finished, no DRC violation | -31.8 / +450.9 | +88.9 / -109.7 | fails setup and hold |
| `flr` | `64250f4`, early latency 40 ps | 7,600 final | finished, no DRC violation | -40.8 / +1,037.4 (a register to `rx_flush_qid`, padded for hold) | +87.8 / +52.1 | fails setup at WC; tree 57.5 ps at BC; gate-level check passes. Before the registered arbiter: hold -101.6 / -256.5 on the pass-through |
| `tx_acct` | current | 10,586 | clock tree | met | -188.3 after 12,262 hold buffers | stopped at the repair buffer limit |
| `acct` | current | 21,200 | clock tree | met | -20.8 after 23,623 hold buffers | stopped at the repair buffer limit |
| `pfc_wdog` | current | 6,359 | detailed route (not finished) | not read | -295.2 after clock tree (`hr_in` to `hr_out`) | fails hold so far |
| `csr` | current | 22,592 | global route (not finished) | not read | -334.5 after clock tree (APB inputs to `stat_req`) | fails hold so far |
| `read_engine` | current | 35,993 | global route (not finished) | +2.5 after global route | -334.5 after clock tree (`rd_rsp` to `egress_beat`) | fails hold so far |
| `fetch_sched` | before its registered reservations | 38,476, 7 macros | global route (stopped) | -76.1 after global route (`rsv_valid`) | -245.4 after clock tree | fails |
| `egress` | before its registered outputs | 51,094 | clock tree (stopped) | not read | -196.3 after clock tree (`frame_end`) | fails |
| `cell_buffer` | current | 101,622, 296 macros | macro placement (stopped) | not read | not read | not finished |
| `read_engine_tx`, `tokens`, `stats`, `tx_ingress`, `rx_ingress`, `admission`, `queue_mgr_rx` | | | not run | | | not run |

## Known issues

Each line is a test that fails as a listed known issue, a target that is
missed, a fault found by review and not yet fixed, or a part that is not built
yet. Rows refer to the design review table.

- Fairness with a turn granted ahead (`fairness_turn_ahead` at the top level,
  host scheduler `turn_ahead_granted_join`, `withdraw_at_first_dequeue` one
  cycle after and `join_at_equal_virtual_times`, known issues). Selection is
  on finish tags and the service virtual time is the finish tag of the turn
  in service. When that turn has been granted but has sent nothing, a joiner
  names it, it is refunded and decided again ahead of the joiner, so weights 1
  and 8 give 13,311 bytes of i before j against 12,672 (13,055 with the
  earlier start-tag selection, the best figure). Starting the joiner at the
  start tag of that turn breaks the bound between weights 255 and 243 (359
  against 90.5). The service virtual time should be taken over turns that
  have sent a frame, which needs the queue manager to report each turn's first
  dequeue (rows 80, 96, 99). This is the fourth attempt at this target.
- One host at line rate. The queue manager's unit case with eight classes and
  short turns (`rx_large_turn`) stays at 0.7056 frames per cycle: slots are
  now freed as grants end, but in every refused cycle all eight slots hold
  grants that have not ended (row 81). One host with a dominant function
  stays below the line rate: `line_rate_dominant` (three quarters of the
  frames to one function, in random classes) at 0.63076 frames per cycle,
  `line_rate_dominant_classes` (the same traffic with another seed and
  function 0 dominant) at 0.62378, and `line_rate_heavy_joins` (half, with
  joins) at 0.69766, and the held copies grow in each and in the unit case
  `host_line_rate_dominant` (0.6787). One function alone in random classes
  (`line_rate_one_function_classes`) reaches 0.81661, where the unit case of
  one function behind a backlog passes. The rate given before the capped
  grants went out back to back, 0.62571, is reached by one of the eight
  seeds of `line_rate_dominant_seed` (0.62809). The others give 0.61600 to
  0.62454, and the mean of the eight is 0.62290 (`HUM_DOMINANT_SEEDS=all make
  test` runs them all). Starting a turn's next round behind the grants in flight and letting
  a closed turn go on from its own credit raised the mean from 0.618. Judging
  that credit on settled queue flags, which the fairness bound needs, costs
  part of it. A search runs about every ten cycles and the dominant function
  wins only its weighted share of them, so a higher rate needs more than one
  search result per search interval for untied functions. This is the second
  attempt at the 0.62571 figure. `review_egress_fifo` (large build, 64-byte
  frames of both ports to the 520 queues of one host) is delivered at 0.82627
  frames per cycle on host 0 over the second half, against 0.82667, while
  hosts 1 to 3 reach the line rate. This is the sixth attempt at this target.
- The early return of a replicated copy decided before its frame's charging copy
  waits while the charging copy is still queued or read on another link, and
  a link finds no free slot for an early return while `hosts` earlier frames
  hold theirs. Both are exceptions of the episode bound in the
  specification. Headroom returns carry no head cell, so a return can be
  matched to another frame's owed entry of the same pair and size; worked
  through, the accounts balance, but the early cells count can be off until
  the later return comes (row 155, found by reasoning, no test). A host
  ready less than half of the time whose link keeps a lossless copy through
  a tick is judged, which at 1,024-cycle ticks includes moderately slow
  hosts.
- A frame dropped at the end of its arrival returns its headroom charge
  before its cells are freed (row 121), and the cell reserve test counts cells
  of a headroom frame being read as free before its charge returns (row 123).
  Both are stated in the specification, with no test yet.
- A turn that ends with no frame keeps its charge, which the model shows
  breaking the bound (1.10 of it) with three turns ahead and weights 255 and
  144 (row 110, model only). A named turn whose earlier grant ended empty is
  kept although it sent nothing (row 111). After a second withdraw the
  service virtual time can be taken one turn late (row 118).
- TX port scheduler: V takes the winner's start tag while selection is on
  finish tags, so a queue joining beside a queue in byte-credit debt gets one
  charge too many, 13,183.9 bytes against 12,672 (`join_with_debt_functions`,
  known issue, row 113). `join_with_debt_classes` meets the bound in the
  same case at the class level (11,647.9 bytes). Taking the finish tag
  instead fixed the case but broke the class bound of `tx_pfc` and the large
  decision rate, so it was taken back. The live `pause_rx` input still feeds the front of the class compare
  (row 117). The class level compares its keys pairwise instead of using the
  selector (row 112).
- TX port scheduler, small build: at 64-byte line rate over every queue the
  port idles 10 cycles with frames queued in the second half (`decision_rate`
  of the `rate` group, known issue, row 138). It passed before the start-tag
  bounds on its seed, and idled 10 and 29 cycles on two other seeds then. Each
  class has one decision in flight, one per 14 cycles, so four classes make at
  most 0.286 decisions per cycle, below the line rate when each grant sends
  one frame. The large build makes 0.395 decisions per cycle and passes on its
  seed with little margin. This is the first attempt at this target.
- `closure_flr_refund` passes but does not reach row 94's case at the top
  level (no turn of the function is named while its done waits behind the
  stalled grant). Row 94 is shown by the host scheduler's `refund_after_flr`.
- A top-level test that holds every host with the watchdog armed sees link
  drop mode discard frames that the scoreboard does not expect, so
  `flr_flush_yields` turns the watchdog off before its final fill. The
  scoreboard does not model link drop mode discards.
- Sustained lossless broadcast above the replication limit pauses unicast
  tenants of its pairs (row 29, the block's stated limit).
- The configuration tables (about 32,000 flops in the register block with
  the TX tables), the TX per-queue accounts and doorbell state, and the TX
  port schedulers' tags (2,080 x 20 per port) are in flops (rows 73 and 74
  give the rules for the move). Several RTL files are still past the split
  size (`hum_top.sv`, `hum_rx_sched_turn.sv`, `hum_rx_sched_wfq.sv`,
  `hum_stats.sv`, `hum_tx_port_sched.sv`), and the top-level runners in `dv/top`
  repeat one runner.
- `make synth` fails within its 600 s step limit. The large
  `hum_tx_acct` keeps 2,080 x 16-bit queue accounts in flops with three write
  ports, and abc gets it as one network of about a million nodes (its first
  step alone took 1,471 s). The large `hum_tx_fetch_sched` keeps doorbell
  state for 2,080 queues in flops and ran 2,139 s in the generic passes
  before abc. The large `hum_tx_port_sched` and `hum_rx_host_sched` also run
  past the limit (3,000 s runs timed out on a loaded machine; the host
  scheduler had met 2,777 ps with 109.8 ps in an earlier 3,000 s run). The
  mend is the architecture's move of these tables into RAM (rows 73 and 74),
  not done. Keeping heavy submodules apart in synthesis and a cheaper abc
  script were tried and did not bring them under the limit, and cost the
  small host scheduler 200 ps, so they were not taken. The whole small
  `hum_top` (1,355,689 cells) synthesized in 3,498 s with a longer limit, and
  its timing step ran out of memory, so paths between units are not timed.
- `make pnr` fails, and no unit of the current code has passed it (table
  under Measured results). Two causes come from the SDC, whose neighbour
  clock is 450 ps late and at most the unit's own fast-corner tree early at
  both corners. A path from an input port straight to an output port must
  then take at least 450 ps less the early latency at the fast corner and at
  most 661 ps plus it at the slow corner, which no unit with a tree under
  about 100 ps can meet. And every output must be held about 400 ps at the
  fast corner, so units with hundreds of output bits (`tx_acct`, `acct`) need
  more hold buffers than the repair limit of 100% of their cells allows. A
  unit with a small tree has too little room left for setup on a padded
  output: the FLR unit, with no pass-through path left and hold met, misses
  setup by 40.8 ps on a register-to-output path padded by 40 hold buffers. The
  SDC and the hold margin were left as they are. The pass-through paths of
  the egress adapters, the FLR flush arbiter and most of the fetch
  scheduler's were moved behind flops. The egress and fetch scheduler layouts
  were not run again since. Pass-through paths remain in the read engine (`rd_rsp` to
  `egress_beat`, `walk_rsp` to `walk`, `deq` to `deq_ready` and others; a
  rework that removed all but one broke `stall_flr_jumbo_isolation` and was
  not taken), the watchdog (`hr_in` to `hr_out`, `slot_free_in` to
  `slot_free_out`), the register block (APB write to `stat_req` and
  `flr_start`) and the fetch scheduler (`func_stop` to `m_fetch_valid`,
  which the FLR start rule needs until the register block sends a registered
  start). The host scheduler misses setup by 16.45 ps after global route from
  the `flr` port (a registered eligibility was written but not tested, so it
  was not taken). The queue manager misses 31.8 ps of setup and 109.7 ps of
  hold at `9d30d5a`; a registered grant ready and PCIe take was written but
  not finished or laid out, so it was not taken. The reduced cell buffer
  tiles its 64-row banks into 296 narrow macros (101,622 cells) and needs
  another reduced size, and the egress adapter is 51,094 cells at any size
  from its flop FIFO. `read_engine_tx`, `tokens`, `stats`, `tx_ingress`,
  `rx_ingress`, `admission` and `queue_mgr_rx` have not been laid out, and the
  little logic of `hum_top` and `hum_tx_path` outside their units is in no
  layout. The host scheduler has had eight runs, the best final figure -15.6 ps at
  `9d30d5a`, and the queue manager four.
- `make pnr-gate-top` (the whole small build's netlist from `make synth`
  through the top-level smoke tests of both directions in Verilator, then the
  reset check in Icarus) has not passed. At 1,355,689 cells the Verilator
  builds needed more than 10 GB and the Icarus compile more than 8 GB, more
  than the shared 24 GB machine could give, so neither the tests nor the
  reset check has run on the netlist. The target also needs a netlist that
  `make synth` does not yet produce within its limit.
- Receive scheduling faults found by review and not fixed: a kept turn of a
  light function can leave its tag far above V, so a commit to a high weight
  makes it wait for a whole old charge (row 146; a ceiling built for it missed
  2,777 ps beside the tied decisions and was taken back), and a function
  that becomes eligible in the cycle of a decision can start a withdraw that
  names nothing, two cycles of decisions lost (row 149).
- Proofs: the cell buffer is proved by BMC at 16 cells to depth 19 and at 8
  cells to depth 16, where the last free cell meets a release. k-induction on
  it did not close. The queue manager proof is bounded at 13 cycles and does
  not yet show an enqueue in the cycle that a dequeue empties the queue.
- The macro view of the 1R1W RAM assumes that the ASAP7 register file returns
  the old word when one address is read and written in the same cycle. The
  units read and write one address in one cycle only where they forward in
  logic or assert that it cannot happen.
- Mutants: M019 (a reset value in the accounts) and M030 (a reset value that
  only orders two release queues once) survive under their waivers. M048 is listed as proved equivalent, and its proof
  passes, but its unit test also fails on it (`a_deq_returned`), not yet
  explained. No mutant rows were drawn for the lines added by the closure
  work or this round.
- Yosys's check pass (combinational loops, undriven and multiply driven nets)
  runs on the small build only. On the large build it ran for over an hour in
  its cell edge database without finishing, so the large build is read and
  searched for latches and undriven variables but not checked for loops and
  drivers.
- CI time: 49 minutes on 8 cores in the last rehearsal, with two layouts
  running beside it (30 minutes on an otherwise quiet machine the round
  before; see Build and test). On two cores it was last measured several
  rounds ago (72 minutes).

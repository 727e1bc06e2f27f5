# Humidity-TM

Humidity-TM is the shared-buffer traffic manager of a multi-host 2x100GbE NIC.
It serves 4 PCIe hosts, 256 SR-IOV virtual functions plus 4 physical functions
and 8 traffic classes, with a 4 MiB receive and a 1 MiB transmit cell buffer,
per-function buffer quotas, lossless classes and weighted fair queuing onto
every host link and network port. A small build serves a single-port adapter
with 2 hosts, 32 VFs, 2 PFs and 4 classes.

The receive path is built end to end. The transmit path, PFC and the stall
watchdog, function-level reset and the statistics block are specified but not
built yet, and their ports are held idle (see Known issues).

## Block diagram

```text
                     +-------------------------------- hum_top ---------------------------------+
 s_rx (1024b AXIS    |  rx_ingress --frame--> rx_admission --enq--> queue_mgr --deq--> read_engine|
 + port, bitmap,  -->|   skid FIFO    <--dec--   min/shared/      PD lists,     ^       contexts  |
   class, len)       |   checks            headroom, ECN      grant engine     |       per host  |
                     |      |  write          |  charge          ^  |           |          |      |
                     |      v                 v                  |  | done      | walk,    v      |
                     |   cell_buffer <--rsv- acct <--release-----+--+-----------+ read  host_egress|--> m_host[h]
                     |   banked data + link,                   rx_host_sched[h]            x hosts |    (1024b AXIS
                     |   free lists, copy counts,              WFQ selector, byte credit,         |     + func, class,
                     |   reclaim walker                        strict + DWRR classes              |     len, ECN)
                     |                                                 ^ descriptor and PCIe      |
 APB4 ------------->|  csr: shadowed configuration, commit, event counters, interrupt           |<-- rx_desc, pcie_cred
                     +--------------------------------------------------------------------------+
```

## Features

- 1024-bit AXI4-Stream ingress with a sideband descriptor (port, function
  bitmap, class, length), length, tkeep and error checks, and whole-frame drop.
- Admission per copy in bitmap order: guaranteed minimum, dynamic threshold of
  alpha times the free shared pool (alpha 1/64 to 8 by shifting), host quota,
  lossless headroom charged once per frame, ECN marking above a per-class queue
  depth, lossy and lossless drop counting.
- Banked single-port cell buffer of 128-byte cells with per-bank linked free
  lists and prefetch caches, physical reservation, one write and one read per
  cycle in different banks, copy counters for replicated frames and a reclaim
  walker.
- Queue manager with per-queue PD lists behind a dummy tail, duplicated tail
  table, read-after-write forwarding, one enqueue and one dequeue per cycle,
  a grant engine that holds a grant waiting for PCIe credit without blocking
  other hosts, and flushes.
- One WFQ scheduler per host link: pipelined associative minimum search with
  responder resolution, exact fixed-quantum charges (quotient, remainder and
  residue), a byte credit per function across its classes, strict then DWRR
  class selection, descriptor and PCIe credit counters with overflow events.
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
make lint test elab
make mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the large and small builds |
| `make test` | pytest over `dv/`: unit tests and top-level tests on Verilator, assertions on, random RAM contents |
| `make elab` | Yosys `read_slang` of each build, with behavioural and ASAP7 macro RAM views, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.csv`, each run against its test |
| `make synth` | per-unit ASAP7 slow-corner synthesis and register-to-register timing (outside CI) |

## Measured results

Figures come from the runs named in the first column. Cycle figures are at
the block clock and do not depend on the machine.

| target and test | figure | requirement |
|---|---|---|
| `make test`, `dv/top/test_top.py` `throughput_64` (large) | 0.830 frames per cycle accepted and delivered over all hosts, no loss (3,000 frames in 3,614 cycles) | 0.83 frames per cycle, no loss |
| `make test`, `throughput_129` (large) | 0.932 beats per cycle, no loss | 0.93 beats per cycle |
| `make test`, `throughput_jumbo` (large) | 0.95 beats per cycle, no loss | |
| `make test`, `dv/top/test_review.py` `review_egress_fifo` (large) | 0.807 frames per cycle delivered to one host, 0.827 offered and accepted | 0.819 frames per cycle, 99% of line rate (Known issues) |
| `make test`, `fairness_mixed`, `fairness_pcie_limited` (large) | worst pair at 0.937 and 0.899 of the bound | at most 1.0 of the bound |
| `make test`, `review_fixed_quantum`, `review_pcie_fairness`, `review_byte_credit` (small) | worst pair at 0.330, 0.800 and 0.227 of the bound | at most 1.0 of the bound |
| `make test`, `isolation` (small, one host stalled) | other functions received 99.6% to 100.4% of their weighted share | at least 98% |
| `make test`, `dv/unit/queue_mgr` | 1.0 enqueue per cycle; 1.0 dequeue per cycle to one output taking one frame from each of 136 queues | one enqueue and one dequeue per cycle |
| `make test`, `dv/unit/cell_buffer` | 1.0 write and 1.0 read per cycle saturated | one of each per cycle |
| `make test`, `dv/unit/host_sched` | one decision per 10 cycles when a search is needed, one per cycle while functions sit at virtual time | 128 bytes per cycle |
| `make test`, `dv/unit/host_sched` `host_line_rate` (large, grant engine model taking one frame per cycle) | 64-byte frames over the 520 queues of one host, eight grants held: 0.8271 frames per cycle over the second half of 24,000 frames (11,831 taken, 11,825 arrived), held frames back to 325 after a peak of 411 | 0.8267 frames per cycle, held buffer levelling off |
| `make test`, `dv/unit/host_sched` `turn_ahead_join` (small) | weights 1 and 8: S_i before j's first byte 2,048 bytes (13,311 with withdrawals switched off) | at most 12,672 |
| `make test`, `dv/unit/host_sched` `join_leave_random`, `join_leave_slow_link` (small) | worst pair at 0.948 and 0.880 of the bound over every stretch in which both were backlogged | at most 1.0 of the bound |
| `make test`, `dv/unit/host_sched` `commit_under_load` (large) | new weights for all 65 functions acknowledged after 1,089 cycles with 68 decisions meanwhile, longest gap between decisions 24 cycles, as in steady state; worst pair 0.18 of the bound before and 0.40 after | no decision stops, bound holds |
| `make synth` (ASAP7 slow corner, no placement, fanout buffered) | every unit meets 2,780 ps register to register in both builds; least slack 422 ps (`hum_rx_host_sched`, large build) | 360 MHz |
| `make synth SYN_UNITS="hum_wfq_selector hum_rx_host_sched"` (both builds, after the scheduler rework, four grants held per output) | `hum_rx_host_sched` large: 161,203 cells, 130 ps slack on the pick to tag write path, synthesis 289 s; small: 594 ps; `hum_wfq_selector` large: 957 ps | 360 MHz, each step within 600 s |

The timing probe is described, with what it leaves out, in the timing note
(*Timing probe*). Its figures were taken before the grant pipelining of the
queue manager and host scheduler. The host scheduler and selector were timed
again after the scheduler rework (row above), the queue manager was not.
`make pnr` has not been run.

## Known issues

Each line is a test that fails as a listed known issue, a target that is
missed, or a part that is not built yet.

- The transmit path (doorbells, fetch scheduler, TX ingress, port
  schedulers), PFC and the stall watchdog, function-level reset and the
  statistics block are not built. Their ports are held idle: `s_db_ready`,
  `m_dbc_valid`, `m_fetch_valid`, `s_txd_tready`, `m_port_tvalid` and
  `xoff_req` are low, and their registers answer with PSLVERR. The FLR
  inputs of admission, the read engine and the schedulers are tied off.
- One host receives 64-byte frames spread over many queues at 0.807 frames
  per cycle against 0.827 offered (`review_egress_fifo`, expected to fail
  below 99% of line rate). The frames are buffered, not lost, in that test.
  In the scheduler's unit bench the old scheduler already took 0.830 frames
  per cycle over the second half of 24,000 frames when the grant engine model
  ends a grant with its last frame, but only 0.730 when every grant end costs
  a cycle, and 0.63 over the second half of an 800-frame run. The top-level
  figure therefore depends on the grant engine and on the length of the run;
  it has not been measured again with the reworked scheduler.
- Sustained replicated traffic above about 360M / copies frames per second
  holds off the whole ingress without raising XOFF, because each copy takes
  one admission cycle (`review_broadcast`, expected to fail).
- Replicated lossless frames use one PD per copy but charge headroom once per
  frame, so PDs can run out before headroom does and lossless copies are
  dropped (`review_lossless_pds`, expected to fail).
- The queue manager has no `withdraw` input yet, so the top level builds the
  host schedulers with `WITHDRAW_GRANTS` clear: a turn counts as in service
  from its first grant, and only turns that have issued no grant are taken
  back when a function joins. A function can then wait behind up to four
  grants of other turns, and the fairness bound is not guaranteed at the top
  level. The unit bench runs the scheduler with withdrawals of held grants.
- A replicated frame's headroom is returned when the copy counted last has
  left its link, while another copy of the frame may still wait in a
  different host's output.
- `hum_queue_mgr.sv` (about 1,000 lines) is past the size at which a module
  is split.
- Timing of the queue manager's pipelined grant path is not known: its PD
  read feeds the credit subtract, the empty compare and the PCIe fit that pick
  the next read address in one cycle.
- The configuration tables (about 17,700 flops in the register block) are in
  flops. In the host schedulers, byte credits, class deficits and DWRR
  pointers are in a 1R1W RAM, but residues, descriptor counts and the two
  charge tables are still flops (about 5,800 per large-build host besides the
  tags). Residues are read by every decision in the cycle of the pick, and
  descriptor counts take a return and a done of different functions in one
  cycle, so each would need a second port or a pipelined decision.
- The macro view of the 1R1W RAM assumes that the ASAP7 register file returns
  the old word when one address is read and written in the same cycle. Its
  library does not state this.
- One planted fault (M019, a reset value in the accounts) is waived as
  equivalent at every valid output; eqy cannot prove it because the
  difference is visible on unqualified internal nets for one cycle.
- Sized for eight grants held per output, the large host scheduler's
  synthesis ran past the probe's 600 s step limit in the one run made, on a
  machine busy with other builds, so that version has no timing figure. The
  figure in the results is for four grants held.
- Coverage and formal targets of the sign-off are not built, and `make pnr`
  has not been run.

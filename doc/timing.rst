Timing probe
============

We synthesize every unit of the block on its own onto ASAP7 and time it
register to register at the requirement's 360 MHz. The probe shows which paths
need another pipeline stage long before a layout exists. There are no wires and
no clock skew in these figures, so the slack left here is the margin that wire
delay and skew will take.

The clock period is 2,777 ps. 360 MHz is 2,777.8 ps, and the ASAP7 libraries
and the SDC work in whole picoseconds, so the period is rounded down and never
up. No tolerance is added anywhere.

What is run
-----------

``make synth`` runs the probe on both builds and prints one table. Each unit
goes through the same steps.

* Yosys 0.69 reads ``rtl/hum.f`` and ``syn/hum_macros.f`` with ``read_slang``,
  ``-D HUM_RAM_MACROS`` and the unit as top. The build is chosen with
  ``-G``, for example ``-G CFG=hum_pkg::HUM_CFG_SMALL``, so no wrapper is
  needed. RAMs over 4,096 bits become ``fakeram7_*`` and ``fakeregfile_*``
  macros, read as black boxes from their Liberty files.
* The steps of ``synth -flatten -booth -noabc``, then ``dfflibmap`` and
  ``abc -D 2777`` on the ASAP7 7.5-track RVT libraries of the slow corner (SS,
  0.63 V, 100 C, NLDM): ``AO``, ``OA`` and ``SIMPLE`` of 2021-11-20, ``INVBUF``
  of 2022-01-22 and ``SEQ`` of 2022-01-23. These are the files the ASAP7
  platform uses at its WC corner. The cells the platform never places
  (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are kept out. abc sees a ``BUFx2``
  driver and a 3.9 fF load on every output.
* OpenSTA, inside OpenROAD 26Q2, times the netlist with an ideal 2,777 ps
  clock and no input or output delays, so only paths from a register or a
  macro to a register or a macro are checked. The reset port is a false path.
* The netlist is timed twice. The raw figure is the Yosys netlist as it
  stands. The buffered figure follows ``repair_design -pre_placement``, which
  adds gain-based buffer trees with no wire load, because nothing is placed.

The two early ``check`` passes of Yosys's ``synth`` script are left out, and
the mapped netlist is checked once with ``check -assert``. On the unflattened
TX port scheduler of the large build those early checks ran for over 20
minutes without finishing.

The units that both directions share are run once per direction. A unit name
with a ``.tx`` suffix is its TX instance: ``hum_cell_buffer.tx`` with
``cb_cfg_tx``, ``hum_queue_mgr.tx`` with ``qm_cfg_tx`` and
``hum_read_engine.tx`` with ``cfg_tx_view``. ``hum_egress`` is run once,
because only an assertion reads the host count, so both sides map to the same
netlist. The TX port scheduler holds its own selectors, so ``hum_wfq_selector``
is run alone only at the RX size. The small build is also run whole as
``hum_top``, which times the paths between units.

The buffered figure decides the result. abc sees each output net as a single
light load, so a net that feeds the same pin of 256 macros (the write data of
a tiled RAM, for example) keeps one small driver and shows several
nanoseconds of slew in the raw figure. Any layout flow buffers such a net.
Gain buffering also adds buffers on nets that abc had already buffered, which
costs up to about 320 ps on some units, so the buffered figure is slightly
pessimistic where the raw figure is close to it.

The macro Liberty files have one nominal corner with a fixed 218 ps clock to
read data and 50 ps of setup. These were used as they are, without derating
to the slow corner.

What is not run
---------------

* No floorplan, placement, clock tree or routing, and so no wire load,
  parasitics or clock skew.
* No hold, recovery or removal checks. The reset is unbuffered before
  placement.
* No paths through unit ports, except in the whole-top run, so paths between
  units are seen only there.
* No timing-driven resizing (``repair_timing``) and no other corner.

Results
-------

The figures below come from ``make synth-<build>-<unit> SYNTH_LIMIT=3000``,
with at most three units at once on a shared 8-core machine, collected by
``syn/timing_table.py``. This is what ``make synth SYN_BUILDS="small large"
SYNTH_JOBS=3 SYNTH_LIMIT=3000`` runs. Cells counts the mapped cells and macros
before gain buffering. Slack is in picoseconds, raw and after buffering. The
worst path after buffering is given by its start and end registers, or by the
RAM wrapper that holds the macro.

``hum_flr`` was timed on its own RTL before it joined the rest of the block,
with the same scripts. ``hum_stats`` was timed again after the merge, with its
timing fixes and with the TX total taken when the port results are in, by
``make synth-small-hum_stats synth-large-hum_stats SYNTH_LIMIT=3000``. The other rows and the whole-top run are of the block
without the two units.

The large ``hum_rx_host_sched``, ``hum_queue_mgr``, ``hum_cell_buffer``,
``hum_acct``, ``hum_pfc_wdog``, ``hum_rx_ingress`` and ``hum_queue_mgr.tx``
were run later, on the
whole block with both units, one ``make synth-large-<unit>`` at a time with
``SYNTH_LIMIT=5400`` for the host scheduler, the queue manager and the fetch
scheduler, ``SYNTH_LIMIT=2400`` for the rest and ``SYNTH_LIMIT=1800`` for a
last try of ``hum_tx_acct``, never more than three heavy
jobs of ours at once (one of them a layout).

Units changed by the host-link rule and the capped class grants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below changed with the host-link rule on refused beats, the stopped
link's occupancy and owed return table, and the class cap of each grant. Each
was run with ``make synth-small-<unit>`` or ``make SYNTH_LIMIT=2400
synth-large-<unit>`` on the commit named, and the whole top was not run.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Slack after buffering (ps)
     - Cells
     - Worst path
   * - ``hum_rx_host_sched``, small, after the review fixes
     - 317.9
     - not noted
     - ``u_wfq.vserve`` to ``turn_head``
   * - ``hum_rx_host_sched``, large, at ``95d0b94``
     - -267 (328 endpoints, total -10,500)
     - 218,391
     - ``u_wfq.vfin`` to ``u_wfq.turn_q[192]`` and ``turn_head``, and
       ``u_turn.ent_func`` to ``u_wfq.tied_key`` (-184)
   * - ``hum_rx_host_sched``, large, at ``437d815``, before these changes
     - -288 (1,513 endpoints)
     - not noted
     - ``u_turn.turn_func`` to ``turn_head``
   * - ``hum_queue_mgr``, small, with the late PD read select
     - 371
     - not noted
     - ``g_out[0].u_engine.turn`` to ``u_tables.u_pd_store.fwd_data_q``
   * - ``hum_queue_mgr``, large, with the late PD read select
     - 303 (-4 with the class cap before it)
     - not noted
     - PD store read data to ``g_out[2].u_engine.ptr``
   * - ``hum_pfc_wdog``, small, with the owed return table
     - 1,517
     - 14,938
     - ``count_rdata`` to ``wd_drop_count``
   * - ``hum_read_engine``, small, at ``95d0b94``
     - 1,574
     - 28,558
     - ``g_context[1].u_context.pdq_read_idx`` to ``u_release.u_read_ends.slots``
   * - ``hum_rx_admission``, small, with the lossless mark
     - 303
     - 47,741
     - ``u_reserve.return_flight`` to ``u_decide.wait_timer``
   * - ``hum_acct``, small, with the stall port
     - 1,402
     - 43,009
     - ``rel_q_valid`` to ``func_headroom_used``

Units changed by the byte credit rework and the stopped link's frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host scheduler changed with registered weight copies and a registered
commit in the WFQ, tied searches from both pointers, a decoded turn function,
rounds started behind grants in flight and closed turns that go on from their
credit. The read engine changed with the stall requests of every frame a
stopped link holds. Each row was run with ``make SYNTH_LIMIT=3000
synth-<build>-<unit>`` on the commit named, and judged with
``syn/timing_table.py``.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Slack after buffering (ps)
     - Cells
     - Worst path
   * - ``hum_rx_host_sched``, large, at ``c4317e4``, before the closed turns'
       review fixes
     - 256 (491 before buffering)
     - 226,717
     - ``u_turn.cur[0]`` to ``u_wfq.turn_q[229]``
   * - ``hum_rx_host_sched``, large, at ``dda0689``, with them
     - -12.7 (8 endpoints, total -44; 287 before buffering)
     - 225,672
     - ``u_wfq.vfin[1]`` to ``u_wfq.residue[496]``, and to ``u_wfq.fin_q``
       (-6.9)
   * - ``hum_rx_host_sched``, large, at ``7a52d5b``, with the joiner test
       registered
     - 109.8 (428.5 before buffering)
     - 226,593
     - ``u_turn.ent_valid[6]`` to ``u_wfq.tag[27]``
   * - ``hum_rx_host_sched``, small, at ``7a52d5b``
     - 522 (647 before buffering)
     - 79,130
     - ``u_wfq.vserve[1]`` to ``u_wfq.tag[233]``
   * - ``hum_read_engine``, small, with the stall requests
     - 1,526.8
     - 29,451
     - ``remaining`` to ``u_release.u_read_ends.slots``
   * - ``hum_read_engine``, large, with the stall requests
     - 1,324
     - 54,994
     - ``pdq_read_idx`` to ``u_release.u_read_ends.slots``

The buffered figure of the large host scheduler moves by up to about 200 ps
between netlists that differ by one term, because abc does not see its
high-fanout nets, so a margin of tens of picoseconds is not a stable result.

TX port scheduler with copies of the bank flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the start-tag bounds taken from one module, the small TX port scheduler
missed the period. Its worst path ran from the charge tables' bank flag, which
selected every function quotient of the search keys, through about 2.2 ns of
buffers to ``u_search.func_key_q``. Each function's quotients and each class's
charge now select their bank with a copy of the flag of their own, and the
charged tags are selected from sums formed beside the bounds. Both rows were
run with ``make synth-small-hum_tx_port_sched``.

.. list-table::
   :header-rows: 1

   * - Commit
     - Slack after buffering (ps)
     - Cells
     - Worst path
   * - ``7f290b7``, before
     - -67.4 (35 endpoints, total -972.7; +114.2 before buffering)
     - 94,588
     - ``bank`` to ``u_search.func_key_q[194]``
   * - ``dcb8fa5``, with the copies
     - 416.8 (711.9 before buffering)
     - 95,085
     - ``u_search.keys_ptr[1]`` to ``u_search.func_key_q[95]``

The large unit has no figure. ``make SYNTH_LIMIT=3000
synth-large-hum_tx_port_sched`` timed out in the Yosys ``memory`` pass, and
the search alone, run with ``make SYN_UNITS=hum_tx_port_sched_search
SYN_BUILDS=large SYNTH_LIMIT=3000 synth-large-hum_tx_port_sched_search``,
timed out in abc. In the
large build the one flag drove 4,160 quotient selects against 544 in the small
one, and each copy now drives 16 in both, so the path can only have become
shorter there.

Units changed by the closure revisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below changed again with selection on finish tags, the whole-turn
withdraw, the stall reserve and the replicated discards. Each was run with
``make synth-small-<unit>`` on the commit of its own change, before the
merge. The large builds of these units and the whole top were not run again.

.. list-table::
   :header-rows: 1

   * - Unit (small build)
     - Slack after buffering (ps)
     - Cells
     - Worst path
   * - ``hum_rx_host_sched``
     - 439.3 (run before its last change, which moves the key subtract into
       logic, and not repeated)
     - 77,222
     - ``u_turn.cur[0]`` to ``u_wfq.turn_q[64]``
   * - ``hum_queue_mgr``
     - 71.0
     - not noted
     - the follower's PD read (a hand-over in the same cycle gave -139)
   * - ``hum_tx_port_sched``
     - 427.2
     - about 90,000
     - ``read_dec`` to the write queue slots, the read stage that also takes V
   * - ``hum_rx_admission``
     - 334
     - 47,386
     - ``acct[10]`` to ``u_decide.rep_admitted[8]``
   * - ``hum_pfc_wdog``
     - 1,497.8 (before the link hold)
     - 13,767
     - ``count_rdata`` to ``wd_drop_count``
   * - ``hum_flr``
     - 1,387.4
     - 4,994
     - not noted
   * - ``hum_read_engine``
     - 1,553.7
     - 29,997
     - not noted

Units changed by the closure work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below changed after the tables that follow were made. Each was run
again with ``make synth-small-<unit>`` on the commit of its own change, before
the changes were merged, and the whole small top was not run again. The
tables keep the older rows of these units for comparison.

.. list-table::
   :header-rows: 1

   * - Unit (small build)
     - Slack after buffering (ps)
     - Cells
     - Change timed
   * - ``hum_rx_host_sched``
     - 562
     - 59,636
     - turn numbers, service virtual time, withdraw naming
   * - ``hum_queue_mgr``
     - 320
     - not noted
     - withdraw by turn
   * - ``hum_queue_mgr.tx``
     - 419
     - not noted
     - as above
   * - ``hum_stats``
     - 108
     - not noted
     - per-queue pause time (it missed by 303 ps and then 234 ps before two
       pipeline fixes)
   * - ``hum_csr``
     - 522
     - not noted
     - link drop mode in ``WDOG_STATUS``
   * - ``hum_pfc_wdog``
     - 1,606
     - 13,764
     - held-XOFF rule with the charged count
   * - ``hum_flr``
     - 1,344
     - 4,968
     - unsent TX grants, offer windows, flush yield
   * - ``hum_tx_port_sched``
     - 535
     - 87,993
     - unsent decisions per function
   * - ``hum_read_engine``
     - 1,486
     - 25,931
     - held releases of MIN and HEADROOM discards (18,320 cells before, not
       yet explained)

The large ``hum_rx_admission`` with the read allowance met with 339 ps after
buffering (``make synth-large-hum_rx_admission SYNTH_LIMIT=2400``). The large
``hum_queue_mgr`` with the withdraw by turn finished synthesis in 4,808 s and
its timing after buffering was stopped, so it has no new figure.

Small build
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Raw slack
     - Slack
     - Worst path
   * - ``hum_wfq_selector``
     - 4,821
     - 0
     - 1,835
     - 1,800
     - ``g_stage[1].g_keys.key_q[181]`` to ``g_stage[2].mask_q[14]``
   * - ``hum_rx_ingress``
     - 85,030
     - 0
     - 1,826
     - 1,776
     - ``in_last`` to ``u_skid.slots[4][8]``
   * - ``hum_rx_admission``
     - 38,798
     - 12
     - 569
     - 389
     - ``u_reserve.return_flight[0]`` to ``u_decide.wait_timer[10]``
   * - ``hum_acct``
     - 42,753
     - 0
     - 1,580
     - 1,464
     - ``rel_q[19]`` to ``func_headroom_used[127]``
   * - ``hum_cell_buffer``
     - 65,291
     - 112
     - 746
     - 726
     - ``g_bank[1].u_link_bank.u_link.macro`` to ``g_bank[3].u_link_bank.buf_next[15]``
   * - ``hum_queue_mgr``
     - 63,619
     - 72
     - 494
     - 320
     - ``g_out[1].u_engine.turn[1][2]`` to ``u_tables.u_pd_store.fwd_data_q[25]``
   * - ``hum_read_engine``
     - 18,320
     - 0
     - 1,838
     - 1,769
     - ``g_context[0].u_context.ptrq_rd_idx[0]`` to ``u_release.u_read_ends.slots[2][57]``
   * - ``hum_rx_host_sched``
     - 58,350
     - 0
     - 883
     - 675
     - ``u_turn.turn_func[2]`` to ``u_turn.ent_row[209]``
   * - ``hum_egress``
     - 40,914
     - 0
     - 2,215
     - 2,124
     - ``count[0]`` to ``u_beats.slots[2][1000]``
   * - ``hum_pfc_wdog``
     - 9,162
     - 0
     - 1,480
     - 1,417
     - ``count_rdata[1]`` to ``wd_drop_count[10]``
   * - ``hum_tx_fetch_sched``
     - 41,620
     - 7
     - 682
     - 467
     - ``fetched[38]`` to ``u_db.head_slot[91]``
   * - ``hum_tx_acct``
     - 30,323
     - 0
     - 1,339
     - 1,168
     - ``rsv_func[1]`` to ``queue_used[1087]``
   * - ``hum_tx_ingress``
     - 25,600
     - 0
     - 2,018
     - 1,988
     - ``in_last`` to ``u_skid.slots[1][34]``
   * - ``hum_tx_tokens``
     - 25,855
     - 0
     - 713
     - 555
     - ``ev_rate[0]`` to ``fetch_fits[30]``
   * - ``hum_tx_port_sched``
     - 95,587
     - 0
     - 692
     - 582
     - ``class_state[11]`` to ``u_search.func_key_q[53]``
   * - ``hum_cell_buffer.tx``
     - 261,019
     - 32
     - 1,002
     - 916
     - ``g_bank[5].u_link_bank.fwd_hit`` to ``g_bank[1].u_link_bank.buf_next[3]``
   * - ``hum_queue_mgr.tx``
     - 49,679
     - 40
     - 648
     - 419
     - ``g_out[0].u_engine.turn[7][2]`` to ``u_tables.u_pd_store.fwd_data_q[0]``
   * - ``hum_read_engine.tx``
     - 10,764
     - 0
     - 1,854
     - 1,744
     - ``g_context[0].u_context.pdq_load_idx[0]`` to ``g_context[0].u_context.ptrq_count[2]``
   * - ``hum_csr``
     - 208,650
     - 0
     - 799
     - 466
     - ``count_q[0]`` to ``count_q[63]``
   * - ``hum_flr``
     - 4,522
     - 0
     - 1,553
     - 1,470
     - ``pass_ptr_q[5]`` to ``todo_q[0]``
   * - ``hum_stats``
     - 29,952
     - 18
     - 701
     - 365
     - ``timer_q[2]`` to ``time_count[319]``

Large build
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Raw slack
     - Slack
     - Worst path
   * - ``hum_wfq_selector``
     - 16,349
     - 0
     - 1,116
     - 954
     - ``g_stage[6].ptr_q[6]`` to ``out_index[3]``
   * - ``hum_rx_host_sched``
     - 160,685
     - 3
     - 573
     - 293
     - ``u_turn.turn_func[2]`` to ``u_wfq.turn_q[131]``
   * - ``hum_rx_admission``
     - 73,850
     - 60
     - 160
     - 26
     - ``remaining[2]`` to ``head_slot[60]``
   * - ``hum_read_engine``
     - 35,577
     - 0
     - 1,586
     - 1,481
     - ``g_context[2].u_context.ptrq_rd_idx[1]`` to ``u_release.u_read_ends.wr_ptr[1]``
   * - ``hum_egress``
     - 40,914
     - 0
     - 2,215
     - 2,124
     - ``count[0]`` to ``u_beats.slots[2][1000]``
   * - ``hum_tx_ingress``
     - 25,595
     - 0
     - 2,042
     - 2,050
     - ``in_last`` to ``u_skid.slots[1][34]``
   * - ``hum_tx_tokens``
     - 163,225
     - 0
     - 571
     - 416
     - ``ev_func[26]`` to ``fetch_fits[103]``
   * - ``hum_cell_buffer.tx``
     - 98,927
     - 224
     - -369
     - 751
     - ``g_bank[0].u_link_bank.u_link.macro`` to ``g_bank[4].u_link_bank.buf_next[16]``
   * - ``hum_read_engine.tx``
     - 19,657
     - 0
     - 1,669
     - 1,502
     - ``g_context[1].u_context.pdq_load_idx[0]`` to ``g_context[1].u_context.pdq_waiting[4]``
   * - ``hum_csr``
     - 234,564
     - 0
     - 802
     - 474
     - ``count_q[0]`` to ``count_q[63]``
   * - ``hum_flr``
     - 32,465
     - 0
     - 462
     - 187
     - ``sweep_ptr_q[8]`` to ``sweep_ptr_q[5]``
   * - ``hum_stats``
     - 73,147
     - 193
     - 419
     - 156
     - ``timer_q[4]`` to ``time_count[255]``
   * - ``hum_queue_mgr``
     - 115,335
     - 587
     - -7,769
     - 179
     - ``u_tables.u_pd_store.g_bank[0].u_ram.g_macro.u_tiles.row_q[0]`` to ``u_tables.u_pd_store.fwd_data_q[48]``
   * - ``hum_cell_buffer``
     - 307,502
     - 784
     - -6,500
     - 625
     - ``g_bank[0].u_link_bank.u_link.macro`` to ``g_bank[5].u_link_bank.buf_next[29]``
   * - ``hum_acct``
     - 146,633
     - 51
     - 632
     - 1,329
     - ``rel_q[21]`` to ``func_headroom_used[4095]``
   * - ``hum_pfc_wdog``
     - 58,403
     - 17
     - 1,075
     - 1,328
     - ``u_counts.macro`` to ``wd_drop_count[11]``
   * - ``hum_rx_ingress``
     - 103,367
     - 0
     - 1,842
     - 1,785
     - ``u_skid.rd_ptr[0]`` to ``skid_count[4]``
   * - ``hum_queue_mgr.tx``
     - 65,505
     - 203
     - -624
     - 327
     - ``u_tables.u_pd_store.g_bank[1].u_ram.g_macro.u_tiles.row_q[0]`` to ``u_tables.u_pd_store.g_bank[3].u_ram.macro``

Misses and runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these counts as a failure of ``make synth``, never as a pass.

.. list-table::
   :header-rows: 1

   * - Build
     - Unit
     - Result
   * - small
     - ``hum_top``
     - Synthesis timed out after 3,000 s, in abc, and was not run again.
       There is no whole-top figure, so paths between units are still
       untimed.
   * - large
     - ``hum_tx_fetch_sched``
     - Synthesis timed out after 3,000 s, in abc, and again after 5,400 s.
       The second time abc had run for 62 minutes (40 minutes of processor
       time) on a 45 MB input without finishing.
   * - large
     - ``hum_tx_acct``
     - Synthesis timed out after 3,000 s, in abc. A second run reached abc
       after about 3 minutes, with a 43 MB input, and was stopped after
       18 minutes in abc to end the session.
   * - large
     - ``hum_rx_host_sched``
     - Missed by 36 ps after buffering (raw slack 265 ps), on 64 endpoints,
       from ``u_wfq.rr_ptr[2]`` to ``u_wfq.tag[516]``, with 159,128 cells and
       3 macros. After the fast pick was taken as a one-hot it meets with
       293 ps (the large table above).
   * - large
     - ``hum_tx_port_sched``
     - Stopped after 1,216 s in the early check pass that the script no
       longer runs, and not run again

The units that did not finish or were not run have no figure at 2,777 ps.

Run time
~~~~~~~~

The step limit is wall-clock time, and the machine is shared. In the later
runs a job got about half a core under a load average of 20 to 35, so the
large queue manager needed 2,226 s for about 1,160 s of processor time. The
earlier timeouts at 3,000 s came from runs with four units side by side. Most
of the time goes to two passes.

.. list-table::
   :header-rows: 1

   * - Unit (large)
     - Wall time of synthesis
     - ``share``
     - ``abc``
   * - ``hum_queue_mgr``
     - 2,226 s
     - 476 s
     - 351 s
   * - ``hum_cell_buffer``
     - 333 s
     - below 27 s
     - 173 s
   * - ``hum_rx_host_sched``
     - 251 s
     - below 28 s
     - 173 s

The fetch scheduler and the TX accounts did not finish in abc. Their flattened
netlists give abc inputs of 45 MB and 43 MB, against 13 MB for the queue
manager, which took 351 s. In both units the per-queue state is a flop table of
2,080 entries read at a computed index (the doorbell counts and head slots, and
the queue accounts with three read ports), which Yosys turns into a mux tree
per read port. We did not find which abc step takes the time, because the
binary is stripped and abc reports only when it ends.

We kept both passes as they are, because the options that make them faster
change the netlist that is timed rather than only the run time.

* ``share -fast`` or a lower ``-pattern-limit`` gives the SAT solver smaller
  problems, but may leave two exclusive reads of one table unmerged.
* ``abc -fast`` maps with the older ``map`` command in place of ``&nf``, and
  drops the ``&dch`` choices that give the delay-oriented mapping its quality.
* The ``upsize`` and ``dnsize`` steps at the end of the abc script run only
  when the mapped delay is above the 2,777 ps target. In every large unit that
  finished here, abc reported a delay below it and skipped upsizing, so they
  cost nothing.

A longer limit with fewer jobs at once was enough for every large unit we
ran, except as listed above.

Critical paths
--------------

Every unit of the small build meets 2,777 ps after buffering. Of the
eighteen large units with a figure, every one meets after the host
scheduler's fast pick was reworked. The tightest paths are these.

* Host scheduler, large build (first -36 ps, raw 265 ps). A function whose key is
  zero is taken at once without a search. The round-robin pointer
  (``u_wfq.rr_ptr``) starts a find-first over the 65 functions of a host, the
  winner's index picks its eligibility and so the push of the turn, and the
  index then selects which of the 65 tags is written. All of it falls in one
  cycle. About fifteen of the path's stages are an abc buffer followed by a
  gain buffer, which is the probe's known pessimism, but by the rule above
  the buffered figure decides. An earlier probe at 2,780 ps, on older RTL,
  gave 422 ps. The find-first now gives a one-hot winner, which writes the
  tag and residue and forms the push directly, with no encode, eligibility
  mux or index compare on the path. The re-run meets with 293 ps (raw
  573 ps), and the worst path moved to the turn queue shift
  (``u_turn.turn_func[2]`` to ``u_wfq.turn_q[131]``).

* Statistics, both builds. The first run missed by 82 ps (small, a pause-time
  write merged in front of the 64-bit increment) and 377 ps (large, the read
  select of the admission source's pipeline). The write is now registered
  before it lands, the admission source is split over two RAMs and its read
  data is registered, and the re-run meets 2,777 ps with 365 ps (small) and
  156 ps (large).
* Admission, large build (26 ps). The replication head used to find its
  lowest function with a prefix OR over the 260-bit remaining bitmap in the
  decision cycle, which missed by 237 ps over 605 endpoints. The function and
  the any and single flags are now registered beside the bitmap, picked by a
  balanced tree from the entry being loaded and from the bits left after the
  head function. abc had mapped the prefix OR as an OR chain about 40 gates
  deep, so the tree is written out in the RTL. The worst path is now the
  loaded frame's own find-first over its bitmap, through the unicast or
  multicast choice and the stage 0 slot mux. The small build has 389 ps, on
  the return of a replication reservation in flight into the wait timer of
  the entry in decision.
* TX token buckets. Each event read its function's tokens and unsent bytes
  through a mux over every function, then refilled, debited, clamped and
  compared in the same cycle, which left 85 ps in the small build with 34
  functions. The large build was not timed in that form. The counts are now read in the
  cycle the event is registered, with the counts written in that cycle
  forwarded, and FLR and the unlimited flag select among results computed
  without them. The outputs keep their cycle. This gives 555 ps in the small
  build and 416 ps in the large build.
* Queue manager, small build (320 ps, 252 ps before the withdraw by turn). A
  PD read from one bank decides the grant engine's commit and next read
  address, which addresses another PD bank. This is the one-cycle turnaround
  that lets a queue stream one frame per cycle, so it is not pipelined. The
  layout must keep the PD banks close to the grant engines. The worst path now
  starts at the turn register of a grant slot, which selects the slot's bit of
  ``withdraw_turns``. That bit holds back the idle read of a named active
  grant, so it reaches the PD read address. The TX instance (419 ps, 450 ps
  before) has the same worst path in the unit run, and the top level ties its
  mask to zero.
* Queue manager, large build (179 ps). The registered row index of a tiled
  PD bank selects the macro row that feeds the forwarding register
  (``u_tables.u_pd_store.fwd_data_q``). The raw figure (-7,769 ps) comes
  from single inverters that drive the free list's pointer and write address
  to 257 macro pins each, which gain buffering repairs.
* Registers, small build (466 ps). Each 64-bit event counter adds the copies
  of one event in one cycle.
* FLR, large build (187 ps). The sweep pointer picks the next function with a
  find-first over 260 functions from the pointer and writes it back.

The worst register and signal names come from the netlist, in which every
register keeps the name of the signal it holds and a RAM macro is shown by the
wrapper around it. The logic between them is renamed by abc, so the causes
above are taken from the RTL on either side.

Running the probe
-----------------

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_BUILDS``
     - ``small large``
     - Builds to run. The whole-top run is added when the small build is
       among them.
   * - ``SYNTH_JOBS``
     - 4
     - Units run side by side. One unit needs up to 2 GB, the whole small
       build about 3 GB.
   * - ``SYNTH_LIMIT``
     - 600
     - Seconds allowed for each of synthesis and timing of one unit.

A single unit runs with ``make synth-small-hum_acct``, or
``make synth-large-hum_queue_mgr.tx`` for a TX instance. Its netlist, cell
statistics and reports are placed in ``build/synth/<build>/<unit>/``:
``timing_raw.rpt`` and ``timing_buffered.rpt`` hold the worst slack, the ten
worst endpoints and the three worst paths in full.

``make synth`` fails when a tool is missing, when a step of any unit fails or
runs out of time, when a unit's results are missing and when any unit has
negative slack after buffering. It lists every such unit on the way out.

Layout
------

``make pnr`` takes every unit of the block through the stock OpenROAD flow
scripts (ORFS) on the ASAP7 platform, from RTL to a routed layout, at the
requirement's 360 MHz. The whole block is far past the 40,000 cells up to
which a block is laid out whole, so it is laid out unit by unit, each at the
reduced size of one configuration (``PNR_CFG`` in ``syn/pnr/config.mk``): 2
hosts of 8 functions, 2 classes, 32 queues, one network port, 512 cells on
each side in 8 banks and a 4-beat ingress skid FIFO. The RTL is the same as in
every other build, and only the configuration struct is smaller. A unit that
both directions share takes the view that its instance in the top takes
(``cfg_tx_view`` for the TX read engine, ``cb_cfg_rx`` for the cell buffer).

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout top
     - Instances in the top
     - Cells after synthesis
   * - ``flr``
     - ``hum_flr``
     - ``u_flr``
     - 3,532
   * - ``read_engine_tx``
     - ``hum_pnr_read_engine_tx`` around ``hum_read_engine``
     - ``u_tx_path.u_read_engine``
     - not yet run
   * - ``pfc_wdog``
     - ``hum_pnr_pfc_wdog``
     - ``u_pfc_wdog``
     - not yet run
   * - ``tokens``
     - ``hum_pnr_tokens`` around ``hum_tx_tokens``
     - ``u_tx_path.u_tokens``
     - not yet run
   * - ``tx_acct``
     - ``hum_tx_acct``
     - ``u_tx_path.u_acct``
     - 10,586
   * - ``read_engine``
     - ``hum_read_engine``
     - ``u_rx_read_engine``
     - 35,993
   * - ``acct``
     - ``hum_acct``
     - ``u_rx_acct``
     - 21,200
   * - ``stats``
     - ``hum_stats``
     - ``u_stats``
     - not yet run
   * - ``tx_ingress``
     - ``hum_tx_ingress``
     - ``u_tx_path.u_ingress``
     - not yet run
   * - ``rx_ingress``
     - ``hum_rx_ingress``
     - ``u_rx_ingress``
     - not yet run
   * - ``fetch_sched``
     - ``hum_pnr_fetch_sched`` around ``hum_tx_fetch_sched``
     - ``u_tx_path.u_fetch``
     - 38,476
   * - ``admission``
     - ``hum_pnr_admission`` around ``hum_rx_admission``
     - ``u_rx_admission``
     - not yet run
   * - ``cell_buffer``
     - ``hum_cell_buffer``
     - ``u_rx_cell_buffer`` and ``u_tx_path.u_cell_buffer``
     - 101,622 and 296 macros
   * - ``egress``
     - ``hum_egress``
     - ``g_host[*].u_egress`` and ``u_tx_path.g_port[*].u_egress``
     - 51,094
   * - ``csr``
     - ``hum_pnr_csr`` around ``hum_csr``
     - ``u_csr``
     - 22,592
   * - ``host_sched``
     - ``hum_pnr_host_sched`` around ``hum_rx_host_sched``
     - ``g_host[*].u_sched``
     - see below
   * - ``port_sched``
     - ``hum_pnr_port_sched`` around ``hum_tx_port_sched``
     - ``u_tx_path.g_port[*].u_sched``
     - see below
   * - ``queue_mgr``
     - ``hum_queue_mgr``, 32 queues, 2 classes, 1,056 PDs, 1 output
     - ``u_tx_path.u_queue_mgr`` (one output per port)
     - see below
   * - ``queue_mgr_rx``
     - ``hum_queue_mgr`` as above with 2 outputs
     - ``u_rx_queue_mgr`` (one output per host)
     - not yet run

Some notes on the units.

* A wrapper ``hum_pnr_<unit>`` is used only where the top ties some of a
  unit's ports or passes it a configuration struct. The configuration structs
  carry every function of the large build (8,700 bits for RX and 15,196 bits
  for TX in each copy), so each wrapper brings out only the fields its unit
  reads, for the functions, hosts, ports and classes of the build. The
  register block's wrapper brings out the active fields and the shadow
  weights that the schedulers read, and ties the commit acknowledges of the
  host schedulers the build does not have high, as the top does. The TX read
  engine's wrapper ties the admission, link and in-flight ports that the
  transmit path ties, and leaves open the outputs it leaves open.
* The RX and TX cell buffers are one netlist at these sizes, because only the
  cell and bank counts shape it, and so are the host and port egress adapters,
  whose host count only an assertion reads. Each is laid out once.
* The egress adapter has no size in the configuration. Its beat FIFO holds 8
  beats of 1,155 bits in flops, so it passes 40,000 cells at every size.
* The ingress skid FIFO is cut from 16 to 4 beats in ``PNR_CFG``, because its
  flops alone pass 40,000 cells at 16.
* ``hum_top`` and ``hum_tx_path`` hold a little logic of their own, which no
  layout covers: the registered reclaim count (a sum of four counts), the
  commit acknowledge and overflow vectors, the link stall flags and the
  per-port cell budget of the transmit path with its PCIe credit figure.

What is run
~~~~~~~~~~~

* One ORFS design configuration, ``syn/pnr/config.mk``, serves every unit and
  is chosen with ``PNR_UNIT``. The reduced configuration is given there and
  passed to the top with ``-G``. Yosys reads the RTL with the slang frontend,
  with ``-D HUM_RAM_MACROS`` and the RAM macro view of ``syn/hum_macros.f``.
  Generic synthesis runs with ``-noabc``, and ORFS maps with its own abc
  script. The platform's adder map is not used. An inferred memory may have
  up to 16,384 bits, because the adapters' beat FIFOs are flops, while every
  RAM over 4,096 bits is a macro through the RAM wrappers.
* Synthesis, placement, clock tree and repair use the slow corner (``WC``,
  SS libraries). Both the slow and the fast corner (``BC``, FF libraries) are
  timed at every stage. Macros get a 2 um halo.
  The core is filled to 40% and placed at a density of 0.55.
* Timing repair after the clock tree and after global route may add any
  number of buffers (``syn/pnr/repair.tcl`` passes ``-max_buffer_percent
  100``). Every output is held against a neighbour's capture at 450 ps, which
  takes several hold buffers per output, and in a small unit with many outputs
  that passes the default cap of 20% of the instances (``RSZ-0060``).
* One SDC, ``syn/pnr/hum.sdc``, has the 2,777 ps clock and a maximum and a
  minimum delay on every port, the reset included. A unit port meets another
  unit in the same clock domain, so 30% of the period (833 ps) is given to the
  logic on the far side for both inputs and outputs. The minimum input delay
  is 20 ps and the minimum output delay is -20 ps, which stand for a flop's
  clock to output delay and hold time at the fast corner. Inputs are driven
  by a ``BUFx2`` and every output carries 1 fF. The port delays start from a
  virtual clock whose source latency stands for the clock insertion delay of
  the neighbouring unit, 450 ps late and a per-unit early value at most the
  unit's own fast-corner tree, as the build flow note describes under *Layout
  constraints*. The first runs below took the port delays from the ideal edge
  of ``clk``, and their abc mapping had no delay target because the SDC did
  not name its period ``clk_period``. The TX port scheduler's second run and
  the queue manager's later runs had the 450 ps latency alone, and the TX port
  scheduler's third run the late and early values.
* After the final report, ``syn/pnr/corner_slack.tcl`` writes the worst setup
  and hold slack of each corner, the least insertion delay of the clock tree
  at each corner with the early latency that the SDC took, and the worst paths
  at each corner.
* The routed netlist is simulated in Icarus with the ASAP7 RVT cell models
  and behavioural views of the macros (``syn/pnr/asap7_macros_sim.v``) whose
  contents and idle outputs are unknown. Every flop starts at X, every input
  is held at zero and reset is asserted for 16 cycles. In each of the 200
  cycles after reset every output must be known, and a payload may be
  unknown only while its valid is low. A payload is an output named as a
  valid output with its last words replaced, for example ``grant`` and
  ``grant_valid``, ``flush_done_qid`` and ``flush_done_valid``, ``m_tdata``
  and ``m_tvalid``. A ready is never a payload, and a valid that is an input
  does not count.
* ``make pnr-gate-top`` takes the netlist of the whole small build from ``make
  synth`` (``build/synth/small/hum_top/netlist.v``) through the top-level
  testbench in Verilator, in place of ``hum_top`` in the same harness, and runs
  the smoke tests of both directions (``smoke`` and ``tx_smoke``) with their
  model, scoreboard, counter and statistics checks. The same netlist then goes
  through the reset check above in Icarus, where a payload of ``hum_top`` may
  be unknown only while the valid of its own host or port is low, and
  ``prdata`` only while ``pready`` is low. Each cell is simulated as its
  Liberty function (``syn/pnr/gate_cells.tcl``), because the netlist has
  1,355,689 cells (244,000 flops) and the platform's cell models did not fit
  in memory. A tool that runs past ``GATE_TOP_MEMORY`` fails the target.
  It has not passed yet. With a limit of 10 GB both Verilator builds stopped
  out of memory within two minutes, and on the shared 24 GB machine the
  Icarus compile was stopped from outside at 4.5 and 8.6 GB, so neither the
  tests nor the reset check has run on the netlist.

``make pnr`` fails when a unit's flow fails, when the route or final report
of a unit is missing, on any router DRC violation, on negative setup or hold
slack at either corner and when the gate-level check fails. The ORFS detailed
router stops with an error when a net is left unrouted, so a final report
means that every net is routed. ``syn/pnr/check.py`` prints one line per
unit.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNITS``
     - every unit of the table above
     - Units to lay out. The smaller ones go first, up to ``PNR_JOBS`` at
       once, and then the schedulers and queue managers one at a time.
   * - ``PNR_JOBS``
     - 2
     - Smaller units laid out side by side. A unit below 40,000 cells needs
       up to about 6 GB, and each large one 16 to 19 GB in detailed route, so
       the default suits a 24 GB machine.
   * - ``PNR_CORES``
     - 2
     - Threads given to each ORFS step
   * - ``GATE_TOP_NETLIST``
     - ``build/synth/small/hum_top/netlist.v``
     - Netlist of ``make pnr-gate-top``
   * - ``GATE_TOP_LIMIT``
     - 10800
     - Seconds allowed for ``make pnr-gate-top``
   * - ``GATE_TOP_MEMORY``
     - 16000000
     - Kilobytes of address space for each tool of ``make pnr-gate-top``

A single unit runs with ``make pnr-host_sched`` and its gate-level check with
``make pnr-gate-host_sched``. ORFS keeps its results, logs and reports under
``build/pnr/``, in ``results/asap7/hum_<unit>/base/`` and the matching
``logs`` and ``reports`` folders. ``6_corner_slack.rpt`` and
``6_corner_paths.rpt`` are in the reports folder.

Results of the unit layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units other than the schedulers and the queue managers were first laid
out in one session on a shared 8-core machine, each by ``make pnr-<unit>
pnr-gate-<unit> PNR_CORES=2``, up to five at a time. The whole of ``make pnr``
has not been run. RESULTS_TABLE

Layout results
~~~~~~~~~~~~~~

The first ``make pnr`` run had not finished any unit when these figures were
taken. The host scheduler and the queue manager ran side by side with one
thread each, under ``nice``, on a shared and heavily loaded 8-core machine.
The TX port scheduler was started on the second thread once the queue manager
had been stopped. Slack is the worst over both corners, in picoseconds, from
the ORFS metrics of the last stage that finished.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Stage reached
     - Setup slack
     - Hold slack
   * - ``host_sched``
     - 35,051, no macros
     - global route done, run stopped in detailed route
     - 109.9
     - 33.9
   * - ``queue_mgr``
     - 45,033 and 24 macros
     - clock tree done, stopped in global route
     - 0.4
     - -281.8
   * - ``port_sched``
     - 32,485, no macros
     - placement done, run stopped in clock tree
     - 439.2
     - 27.1
   * - ``port_sched``, second run
     - 33,181, no macros
     - clock tree done, stopped in global route
     - 346.6
     - 0.5
   * - ``port_sched``, third run
     - 39,021, no macros
     - finished, 0 router DRC violations
     - 508.4
     - -40.3
   * - ``port_sched``, fourth run
     - 39,021, no macros
     - finished, 0 router DRC violations
     - 459.5
     - 16.0
   * - ``port_sched``, fifth run
     - 38,973, no macros
     - finished, 0 router DRC violations
     - 277.0
     - 13.5
   * - ``host_sched``, second run
     - 48,712, no macros
     - global route done, run stopped
     - -99.06
     - not read
   * - ``host_sched``, fourth run
     - 47,899, no macros
     - finished, 0 router DRC violations
     - -32.9
     - 8.8
   * - ``host_sched``, fifth run
     - not noted (57,446 final), no macros
     - finished, 0 router DRC violations
     - -46.0
     - 8.9
   * - ``host_sched``, sixth run
     - 48,845 (57,635 final), no macros
     - finished, 0 router DRC violations
     - -33.2
     - 9.5
   * - ``queue_mgr``, third run at one output
     - 44,041 and 24 macros
     - detailed route, stopped in its second pass
     - -5.22 after global route
     - -83.18 after global route

* Host scheduler. Setup slack was 308 ps after placement, 218 ps after the
  clock tree and 110 ps after global route. Hold repair after the clock tree
  added 959 buffers, nearly all on paths from input ports
  (``take_q_cells`` from ``pcie_take_cells``, for example), and ended at
  +0.04 ps. The worst setup path after global route runs from the
  ``host_id`` port to the weight divider (``u_wfq.u_div.divisor[3]``).
* Queue manager. Setup slack was -16 ps after placement and +0.4 ps after the
  clock tree. Hold repair found 2,264 failing endpoints, worst -385 ps at a
  reset pin of the grant engine, and stopped at -281.8 ps at
  ``u_tables.e1_pd[12]``, the register that takes the ``enq`` port. The
  worst path is at the slow corner. The clock tree reaches that flop 458 ps
  after the clock edge, while the SDC lets ``enq`` change 20 ps after the
  ideal edge, and the path arrives at 200 ps with five hold buffers in it.
  Every input path needs added delay of the order of the clock insertion
  delay, which repair did not reach. This is a result of the port
  constraints as written, and the run is recorded as failing hold. It was
  stopped in global route to leave memory for the host scheduler's detailed
  route, which had reached 8 GB at half of its first pass.
* TX port scheduler, second run. It was started again on one thread with
  the SDC of the build flow note (*Layout constraints*), alone beside the
  synthesis runs, by ``make pnr-port_sched PNR_CORES=1``. abc now had the
  2,777 ps target, and synthesis gave 33,181 cells. Setup slack was 490 ps
  after placement and 347 ps after the clock tree, with no setup repair.
  After the tree, 24 endpoints failed hold, all of them outputs at the fast
  corner (worst -220 ps at ``commit_ack``), and no input failed. Repair added
  446 hold buffers and ended at +0.48 ps (``grant[25]``, fast corner). The
  tree reaches the flops after about 294 ps at the slow corner and 179 ps at
  the fast corner. The run was stopped in global route to end the session,
  so it has no routed result.
* TX port scheduler, third run, the first unit to finish. It ran at commit
  ``c828acc`` of the tree (before the start-tag bounds) by ``make
  pnr-port_sched PNR_CORES=3`` on an 8-core machine shared with simulations,
  in 59 minutes, with the early I/O latency at 150 ps. Hold repair after the
  clock tree found 141 failing endpoints and added 1,062 buffers (+0.19 ps),
  global route ended at +0.95 ps, and detailed routing finished with no
  violation. The final report gives setup +508.4 ps at the slow corner and
  +1,069.8 ps at the fast one, and hold +51.2 ps at the slow corner and
  -40.3 ps at the fast one (total -1,331.6 ps), on outputs (``grant[29]``
  arrives at 429.7 ps against a neighbour's capture at 450 ps plus the 20 ps
  hold), so routing took the hold margin that repair had left. The least
  insertion delay of the tree was 217.3 ps at the slow corner and 129.2 ps at
  the fast one, below the 150 ps early value, so the check also fails the run
  on its input hold. The routed netlist passed the gate-level reset check.
* TX port scheduler, fourth run, the first to pass the ``make pnr`` check. It
  ran at commit ``f2a4517`` (still before the start-tag bounds) with the early
  I/O latency at 125 ps and a hold repair margin of 60 ps
  (``HOLD_SLACK_MARGIN``), on three threads beside simulations. Repair after
  the clock tree added 5,188 hold buffers (+60.0 ps), global route ended at
  +60.0 ps, and detailed routing finished with no violation. The final report
  gives setup +459.5 ps at the slow corner and +1,044.7 ps at the fast one,
  and hold +118.7 ps and +16.0 ps. The tree's least insertion delay was
  218.6 ps at the slow corner and 130.7 ps at the fast one, above the early
  value at both. The routed netlist passed the gate-level reset check. No
  top-level test has run on it.
* Host scheduler, second to fourth runs. The second run, with the host
  number still a port of the layout wrapper, missed setup by 99.06 ps after
  global route on paths from ``host_id`` to the WFQ tags. The top ties the
  host number of each scheduler, so the wrapper now ties it too. The third
  run, before the review fixes of the turn engine, missed by 24.39 ps after
  global route from the ``func_weight`` port, and was stopped so that the
  fourth could run on the final code. The fourth run, at commit ``95d0b94``
  by ``make pnr-host_sched PNR_CORES=3``, met setup after the clock tree
  (4,807 hold buffers), missed by 3.96 ps (total -66.26 ps) after global
  route from the ``q_nonempty`` port, and had 13,193 routing violations
  after the detailed router's first pass. It finished in 103 minutes with no
  violation. The final report gives setup -32.9 ps at the slow corner (total
  -2,678.9 ps, worst from the ``func_weight`` port) and +785.0 ps at the fast
  one, and hold +116.0 ps and +8.8 ps, with 55,195 cells. The tree's least
  insertion delay was 223.2 ps at the slow corner and 135.7 ps at the fast
  one, below the default early value of 150 ps, so the check fails the run
  on that too. The routed netlist passed the gate-level reset check.
* TX port scheduler, fifth run, of the unit with its start-tag bounds. It ran
  at commit ``437d815`` with the settings of the fourth run, on three threads
  beside simulations, in 58 minutes. Repair after the clock tree found 3,971
  hold endpoints and added 5,260 hold buffers, and detailed routing finished
  with no violation. The final report gives setup +277.0 ps at the slow
  corner and +966.7 ps at the fast one, and hold +118.6 ps and +13.5 ps, with
  46,609 cells. The tree's least insertion delay was 212.5 ps at the slow
  corner and 125.7 ps at the fast one, at or above the 125 ps early value,
  and the run passes the ``make pnr`` check. The routed netlist passed the
  gate-level reset check. No top-level test has run on it. The TX port
  scheduler has not changed since that commit.
* Host scheduler, fifth and sixth runs, with ``HUM_IO_EARLY`` at 125 ps and
  the weight compares on registered copies, by ``make pnr-host_sched
  pnr-gate-host_sched PNR_CORES=3``. The fifth run, of an early form of those
  changes on commit ``de18d40``, missed setup by 13.7 ps after global route
  and by 46.0 ps at the end (total -6,503.8 ps, 713 endpoints), every one of
  them from an input port: ``cfg_commit`` to the tags (-46.0 ps),
  ``shadow_weight`` to the divider (-45.4 ps), ``q_nonempty`` to the turn
  entries and the turn queue (649 endpoints, -31.7 ps) and ``flr`` to the
  tags (-15.7 ps). The WFQ now takes a commit from a registered
  ``cfg_commit`` and compares registered shadow weights. The sixth run, at
  commit ``c4317e4``, missed by 3.14 ps after global route and finished in
  about 2 hours with no router violation. The final report gives setup
  -33.2 ps at the slow corner (total -757.2 ps, worst from the ``flr[3]``
  port to ``u_wfq.tag[0]``, with ``fin_q`` endpoints behind it) and +787.4 ps
  at the fast one, and hold +101.4 ps and +9.5 ps. The tree's least insertion
  delay was 218.2 ps at the slow corner and 131.9 ps at the fast one, above
  the 125 ps early value, so the run fails the check on setup only. The
  routed netlist passed the gate-level reset check. The turn engine changed
  after that commit (closed turns judged on settled flags, the last
  descriptor, turn numbers of turns that go on), and so did the WFQ's joiner
  test, and that code has not been laid out.
* Queue manager, third run at one output, at commit ``68520ae`` with the
  default early latency of 150 ps. Synthesis gave 44,041 cells. Setup slack
  was +0.42 ps and hold -128.6 ps after the clock tree, and -5.22 ps (total
  -30.79 ps) and -83.18 ps after global route, the hold failures on outputs
  such as ``pcie_take_valid`` and ``flush_done_qid``, where the 150 ps early
  latency is above the unit's tree. The detailed router's first pass ended
  with 13,347 violations, and the run was stopped in the second at 18.7 GB to
  free the machine. ``HUM_IO_EARLY`` is not set for this unit.
* The gate-level reset check has been run on the host scheduler's
  synthesized netlist and routed netlists of its fourth to sixth runs, and
  on the TX port scheduler's routed netlists of its third, fourth and fifth
  runs, and all passed. With reset held high from the start
  the same check fails on ``grant``, ``grant_valid``, ``pcie_credit`` and
  ``withdraw``, so it does see flops left at X.

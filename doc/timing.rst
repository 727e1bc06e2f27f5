Timing probe
============

We synthesize every receive-path unit on its own onto ASAP7 and time it
register to register at 360 MHz (2,780 ps). The probe shows which paths need
another pipeline stage long before a layout exists. There are no wires and no
clock skew in these figures, so the slack left here is the margin that wire
delay and skew will take.

What is run
-----------

``make synth`` runs the probe on both builds and prints one table. Each unit
goes through the same steps.

* Yosys 0.69 reads ``rtl/hum.f`` and ``syn/hum_macros.f`` with ``read_slang``,
  ``-D HUM_RAM_MACROS`` and the unit as top. The build is chosen with
  ``-G``, for example ``-G CFG=hum_pkg::HUM_CFG_SMALL``, so no wrapper is
  needed. RAMs over 4,096 bits become ``fakeram7_*`` and ``fakeregfile_*``
  macros, read as black boxes from their Liberty files.
* ``synth -flatten -booth -noabc``, then ``dfflibmap`` and ``abc -D 2780`` on
  the ASAP7 7.5-track RVT libraries of the slow corner (SS, 0.63 V, 100 C,
  NLDM): ``AO``, ``OA`` and ``SIMPLE`` of 2021-11-20, ``INVBUF`` of 2022-01-22
  and ``SEQ`` of 2022-01-23. These are the files the ASAP7 platform uses at
  its WC corner. The cells the platform never places (``*x1p*``, ``*xp*``,
  ``SDF*``, ``ICG*``) are kept out. abc sees a ``BUFx2`` driver and a 3.9 fF
  load on every output.
* OpenSTA, inside OpenROAD 26Q2, times the netlist with an ideal 2,780 ps
  clock and no input or output delays, so only paths from a register or a
  macro to a register or a macro are checked. The reset port is a false path.
* The netlist is timed twice. The raw figure is the Yosys netlist as it
  stands. The buffered figure follows ``repair_design -pre_placement``, which
  adds gain-based buffer trees with no wire load, because nothing is placed.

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
* No paths through unit ports, so paths between units are not seen.
* No timing-driven resizing (``repair_timing``) and no other corner.

Results
-------

Cells counts the mapped cells and macros before gain buffering. Slack is in
picoseconds, raw and after buffering. The worst path after buffering is given
by its start and end registers, or by the RAM wrapper that holds the macro.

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
     - Cause
   * - ``hum_wfq_selector``
     - 4,821
     - 0
     - 1,838
     - 1,803
     - ``g_stage[1].g_keys.key_q`` to ``g_stage[2].mask_q``
     - One three-slice stage of the minimum search over 17 keys
   * - ``hum_rx_host_sched``
     - 31,172
     - 0
     - 1,117
     - 796
     - ``turn_func`` to ``credit``
     - 17:1 credit mux on the turn function, 18-bit subtract and clamp,
       written back
   * - ``hum_queue_mgr``
     - 62,597
     - 72
     - 374
     - 520
     - ``g_out[0].u_engine.a`` to ``u_tables.u_pd_store.fwd_data_q``
     - Active slot selects the grant's credit and tail, the PD read data is
       compared with them, and the next read address goes into the PD store's
       forwarding compare
   * - ``hum_cell_buffer``
     - 65,250
     - 112
     - 844
     - 772
     - Link RAM of bank 2 to ``g_bank[7].u_link_bank.buf_next``
     - Link read data through the row and bank muxes into another bank's
       next-pointer buffer
   * - ``hum_rx_ingress``
     - 85,055
     - 0
     - 1,920
     - 1,862
     - ``u_skid.rd_ptr`` to ``skid_count``
     - Skid FIFO occupancy update
   * - ``hum_rx_admission``
     - 27,958
     - 0
     - 1,277
     - 1,038
     - ``s1`` to ``r_shared_used``
     - 34:1 mux of the function's shared-pool counter
   * - ``hum_acct``
     - 42,753
     - 0
     - 1,583
     - 1,467
     - ``rel_q`` to ``func_headroom_used``
     - Function decode of the release record, 16-bit subtract in every
       function counter
   * - ``hum_read_engine``
     - 18,470
     - 0
     - 1,810
     - 1,712
     - ``g_context[1].u_context.ptrq_rd_idx`` to
       ``u_release.u_read_ends.wr_ptr``
     - Pointer queue read select into the read-end FIFO
   * - ``hum_egress``
     - 40,914
     - 0
     - 2,218
     - 2,127
     - ``count`` to ``u_beats.slots``
     - Slot write enables fanned out to 1,024 data bits
   * - ``hum_csr``
     - 184,680
     - 0
     - 794
     - 469
     - ``count_q`` to ``count_q``
     - 64-bit counter plus the copies of one event
   * - ``hum_pfc_wdog``
     - 9,250
     - 0
     - 1,421
     - 1,416
     - ``count_rdata`` to ``wd_drop_count``
     - Stalled count read, limit compare, drop-mode count update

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
     - Cause
   * - ``hum_wfq_selector``
     - 16,349
     - 0
     - 1,119
     - 957
     - ``g_stage[6].ptr_q`` to ``out_index``
     - Tie break from the pointer over 65 candidates, then the index encode
   * - ``hum_rx_host_sched``
     - 162,196
     - 0
     - 760
     - 422
     - ``turn_func`` to ``deficit``
     - Class deficit of the turn function picked from 65 x 8, subtract,
       written back. Synthesis takes 704 s, over the limit.
   * - ``hum_queue_mgr``
     - 114,889
     - 587
     - -7,766
     - 92
     - Row register of PD bank 4 to the RAM of PD bank 3
     - PD read data decides the grant engine's commit and next read address,
       which enables one row of macros in another bank. Synthesis takes
       1,383 s, over the limit.
   * - ``hum_cell_buffer``
     - 307,055
     - 784
     - -6,433
     - 724
     - Link RAM of bank 0 to ``g_bank[10].u_link_bank.buf_next``
     - Link read data (2048x39 macro) through the 16-bank mux into another
       bank's next-pointer buffer
   * - ``hum_rx_ingress``
     - 103,350
     - 0
     - 1,848
     - 1,821
     - ``in_last`` to ``u_skid.slots``
     - Input beat fanned out to the 16 skid slots
   * - ``hum_rx_admission``
     - 42,776
     - 4
     - 1,086
     - 973
     - ``remaining`` to ``remaining``
     - Lowest set bit of the 260-bit copy bitmap by prefix OR, and its zero
       test
   * - ``hum_acct``
     - 146,902
     - 51
     - 612
     - 1,301
     - ``rel_q`` to ``func_shared_used``
     - 260-way function decode of the release record, 16-bit subtract in
       every function counter
   * - ``hum_read_engine``
     - 35,917
     - 0
     - 1,588
     - 1,477
     - ``g_context[0].u_context.ptrq_rd_idx`` to
       ``u_release.u_read_ends.wr_ptr``
     - Pointer queue read select into the read-end FIFO
   * - ``hum_egress``
     - 40,914
     - 0
     - 2,218
     - 2,127
     - ``count`` to ``u_beats.slots``
     - Slot write enables fanned out to 1,024 data bits
   * - ``hum_csr``
     - 209,651
     - 0
     - 807
     - 473
     - ``count_q`` to ``count_q``
     - 64-bit counter plus the copies of one event
   * - ``hum_pfc_wdog``
     - 44,757
     - 17
     - 1,002
     - 1,258
     - ``u_counts`` to ``wd_drop_count``
     - Stalled count read from the tiled RAM, limit compare, drop-mode count
       update

Critical paths
--------------

No unit misses 2,780 ps after buffering, in either build. The tightest paths
are these.

* Queue manager, large build (92 ps). A PD read from one bank passes the row
  and bank muxes, the grant engine compares its length and next pointer with
  the grant's credit, tail and PCIe room, and the result picks the next read
  address, which selects a bank and enables one of its macro rows. This is
  the one-cycle turnaround that lets a queue stream at one frame per cycle and
  lets the next grant start in the cycle its predecessor ends, so it is not
  pipelined. About a fifth of the path is buffering of the row select at its
  start and of the macro enables at its end. This leaves little for wire delay,
  so the layout of this unit must keep the PD banks close to the grant
  engines. The small build has 520 ps on the matching path. The write
  data of the PD banks no longer depends on the read address, which removed
  the previous worst path of this unit.
* Host scheduler, large build (422 ps). ``turn_func`` selects one of 65
  functions and then one of eight class deficits, the charge is subtracted and
  the result is written back, all in one cycle. The small build has 796 ps on
  the matching credit path.
* Cell buffer, large build (724 ps). A link word read from a 2048x39 macro
  (218 ps clock to data) passes the row mux and the 16-bank mux into the
  next-pointer buffer of another bank.
* Registers (469 ps). Each 64-bit event counter adds the copies of one event
  (up to 10 bits) in one cycle. The counter width does not change with the
  build. The TX tables roughly tripled the cell count, all of it flops and read
  muxes of the shadow and active copies.

In the raw netlists of the large queue manager and cell buffer, 8,460 and
6,144 endpoints fail by up to 7.8 ns. Each of these paths passes a net that
feeds the same pin of up to 256 macros from one small cell, such as the write
address of the free list (which also loops back to its own pointer register)
or the write data of the copy counts. Gain buffering clears all of them. The
accounts unit shows the same effect, because its worst raw path is the
read-add-write of the released counts RAM at 612 ps, which buffering lifts
above 1.3 ns.

The worst register and signal names come from the netlist, in which every
register keeps the name of the signal it holds and a RAM macro is shown by the
wrapper around it. The logic between them is renamed by abc, so the cause
column is taken from the RTL on either side.

Run times
---------

Wall-clock times are from an 8-core machine shared with simulations, so they
vary by a factor of two from run to run. The small build takes about 7 minutes
with four units side by side, and the large build about 19 minutes with
three. A unit takes under 1 GB in Yosys and under 2 GB in OpenROAD.

.. list-table::
   :header-rows: 1

   * - Unit
     - Small synthesis (s)
     - Small timing (s)
     - Large synthesis (s)
     - Large timing (s)
   * - ``hum_wfq_selector``
     - 8
     - 13
     - 52
     - 34
   * - ``hum_rx_host_sched``
     - 126
     - 59
     - 704
     - 187
   * - ``hum_queue_mgr``
     - 203
     - 119
     - 1,383
     - 131
   * - ``hum_cell_buffer``
     - 140
     - 123
     - 416
     - 428
   * - ``hum_rx_ingress``
     - 120
     - 132
     - 64
     - 119
   * - ``hum_rx_admission``
     - 52
     - 43
     - 58
     - 54
   * - ``hum_acct``
     - 56
     - 62
     - 210
     - 152
   * - ``hum_read_engine``
     - 25
     - 24
     - 33
     - 43
   * - ``hum_egress``
     - 24
     - 48
     - 22
     - 42
   * - ``hum_csr``
     - 225
     - 347
     - 110
     - 292
   * - ``hum_pfc_wdog``
     - 22
     - 36
     - 49
     - 248

The large host scheduler spends almost all of its time in abc and does not
finish within the 600 s limit, so ``make synth`` reports it as timed out.
Its figures above come from one run with a 1,800 s limit. The large queue
manager also runs past the limit since its grant engines were rebuilt (about
500 s in ``share`` and 300 s in abc), and its figures come from a run with a
2,400 s limit. The timing of the
large cell buffer takes between 200 s and 600 s depending on the load, most of
it in gain buffering.

Running the probe
-----------------

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_BUILDS``
     - ``small large``
     - Builds to run.
   * - ``SYNTH_JOBS``
     - 4
     - Units run side by side. One unit needs up to 2 GB.
   * - ``SYNTH_LIMIT``
     - 600
     - Seconds allowed for each of synthesis and timing of one unit.

A single unit runs with ``make synth-small-hum_acct``. Its netlist, cell
statistics and reports are placed in ``build/synth/<build>/<unit>/``:
``timing_raw.rpt`` and ``timing_buffered.rpt`` hold the worst slack, the ten
worst endpoints and the three worst paths in full.

``make synth`` fails when a tool is missing, when a step of any unit fails or
runs out of time, when a unit's results are missing and when any unit has
negative slack after buffering. It lists every such unit on the way out.

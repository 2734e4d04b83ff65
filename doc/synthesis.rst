Synthesis and timing
====================

The whole design, the journal, checkpoint, rebuild and footer logic included, is synthesized at the slow corner of
ASAP7 (RVT cells, SS libraries) with the RAM wrappers built from the platform's fakeram and fakeregfile macros
(``HSW_ASAP7_MACROS``), and the netlist is then timed by the layout tool's timing engine. The clock is 2,222 ps
(450 MHz). The whole design is too large for the layout flow, so units are placed and routed one at a time, each as
its own top (`Place and route by unit`_). All other figures come from a netlist and at most a rough placement.

Constraints
-----------

``syn/hsw_ftl.sdc`` holds one clock on ``clk_i`` with a period of 2,222 ps. Every input and output other than the
clock and reset has a maximum delay of a fifth of the period (444.4 ps) and a minimum delay of 20 ps outside the
block. The reset is released synchronously outside the block, so ``rst_ni`` is timed as recovery and removal, with
the same maximum and minimum delays as the other inputs. There are no false paths or multicycle paths. The
libraries, LEF files and cell choices are in ``syn/asap7.mk``.

Flow
----

.. list-table::
   :header-rows: 1

   * - target
     - what it does
     - results in ``build/``
   * - ``make synth``
     - synthesis of the full-size default build, flat
     - ``synth/hsw_ftl_top.v``, ``synth/synth.log``
   * - ``make synth-units``
     - the same synthesis with each of the twelve unit modules kept as a module, and a count of cells, registers
       and macros per unit (``syn/unit_counts.py``)
     - ``synth_units/units.txt``
   * - ``make sta``
     - timing of the ``make synth`` netlist in three views (below), with the worst path into each unit
       (``syn/sta.tcl``); it fails while any setup path misses
     - ``sta/summary.txt``, ``sta/units_*.txt``, ``sta/unit_paths_*.rpt``, ``sta/worst_paths_*.rpt``
   * - ``make pnr``
     - synthesis, place and route and an equivalence proof of each unit of ``PNR_UNITS`` (or ``UNIT=...``) on its
       own, with a table of the results (`Place and route by unit`_); it fails while any unit misses
     - ``pnr/table.txt``, ``pnr/UNIT/``
   * - ``make netlist-smoke``
     - the top-level test ``smoke`` on the ``make synth`` netlist, from a random two-state start (below)
     - ``netlist_sim/smoke/sim.log``
   * - ``make netlist-x``
     - the same test from X, failing on any control output that is X or Z after reset
     - ``netlist_sim/x/sim.log``

The timing script charges a path to the unit of its endpoint. Units are the first level of the flat register and
macro names (``u_map.u_cache.s3_op_q`` belongs to ``u_map``). Cells that synthesis named by number belong to no unit,
so the cell counts per unit come from ``make synth-units`` instead. Keeping the unit borders stops optimisation across
them, so that netlist is a little different from the flat one.

The netlist is timed in three views.

* Written. The netlist exactly as synthesis wrote it. It drives macro address pins and wide selects from single small
  cells with 70 to 100 loads, which gives slews of several nanoseconds, so this view measures unbuffered fanout and
  not logic depth.
* Buffered. ``repair_design -pre_placement`` adds buffers by fanout. There are no wires and the clock is ideal. This
  view is optimistic and shows logic depth alone.
* Placed. The die is sized for 45% utilization, ``global_placement`` places cells and macros together (not timing
  driven), wire loads come from the platform's ``setRC.tcl`` through ``estimate_parasitics -placement``, and
  ``repair_design`` buffers again. There is no timing repair and the clock is still ideal. This view is pessimistic
  and noisy, because a small change of the netlist moves the placement. For example, ``u_regs`` went from +42 ps to
  -667 ps between two runs whose RTL differed only in the scheduler and one FIFO index.

A path that fails the buffered view is a real logic-depth problem. A path that fails only the placed view by a few
hundred picoseconds may close with timing-driven placement and repair, and is a candidate for pipelining if it keeps
failing after layout.

``make synth`` takes ``SYNTH_BUILD`` to synthesize one of the reduced builds (``no_hot_cold``, ``no_wear_level``,
``no_refresh``, ``minimal``) into ``synth_<build>/``, and ``SYN_THREADS`` for the number of threads.

Both targets are heavy. On a quiet machine ``make synth`` took 6 minutes with 5.0 GB resident, and on a loaded one
20 minutes. ``make sta`` took 11.5 minutes with a peak of 6.5 GB resident (about 9 GB of address space), most of it in
global placement and the second ``repair_design``. One run was killed for lack of memory while other jobs held most of
the machine's 23 GB, so nothing else large should run beside it.

Results by unit
---------------

The figures after the fixes come from one run of ``make synth`` and the written and buffered views of ``make sta``
on the design with the fixes of the next section, apart from the credit meter's charge register, which came a commit
later and has not been synthesized. The placed view of that netlist did not finish (below). That design is also
older than the last merge of the other units' work (the splits of the rebuild and the superblock manager, and the
failure and checkpoint work), which was not synthesized either. The last column comes from one full ``make sta`` run
on the design just before the fixes. Slack is the worst setup slack of any path ending in the unit, in picoseconds.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - slack without wires
     - slack placed
     - failing endpoints placed
     - slack placed before the fixes
   * - AXI mux (``u_axi_mux``)
     - ``hsw_axi_mux``
     - +563.8
     - not run
     - not run
     - +177.6
   * - checkpoint (``u_ckpt``)
     - ``hsw_checkpoint``
     - +564.8
     - not run
     - not run
     - -394.1
   * - flash scheduler (``u_sched``)
     - ``hsw_flash_sched``
     - +360.3
     - not run
     - not run
     - -1,800.3
   * - format control (``u_format_ctrl``)
     - ``hsw_format_ctrl``
     - +951.2
     - not run
     - not run
     - -229.9
   * - format fill (``u_format``)
     - ``hsw_format``
     - +492.4
     - not run
     - not run
     - +387.2
   * - GC engine (``u_gc``)
     - ``hsw_gc_engine``
     - +603.6
     - not run
     - not run
     - -206.9
   * - intake (``u_intake``)
     - ``hsw_cmd_intake``
     - +356.4
     - not run
     - not run
     - -307.7
   * - journal (``u_journal``)
     - ``hsw_journal``
     - +273.0
     - not run
     - not run
     - -110.6
   * - map update and cache (``u_map``)
     - ``hsw_map_update``
     - +337.0
     - not run
     - not run
     - -545.9
   * - rebuild (``u_rebuild``)
     - ``hsw_rebuild``
     - +329.5
     - not run
     - not run
     - -900.4
   * - refresh (``g_refresh``)
     - ``hsw_refresh``
     - +657.2
     - not run
     - not run
     - +142.4
   * - registers (``u_regs``)
     - ``hsw_regs``
     - +230.9
     - not run
     - not run
     - -668.8
   * - superblock manager (``u_sbm``)
     - ``hsw_sb_manager``
     - +513.7
     - not run
     - not run
     - -672.0
   * - system stream arbiter (``u_sys_arb``)
     - ``hsw_sys_arb``
     - +1,044.7
     - not run
     - not run
     - +120.8
   * - system-op arbiter (``u_sysop_arb``)
     - ``hsw_sysop_arb``
     - +1,483.9
     - not run
     - not run
     - -59.6
   * - validity tracker (``u_valid``)
     - ``hsw_valid_tracker``
     - +436.0
     - not run
     - not run
     - -67.4
   * - victim selector (``u_victim``)
     - ``hsw_victim_select``
     - +306.6
     - not run
     - not run
     - -507.8
   * - watermarks (``u_wm``)
     - ``hsw_wm_ctrl``
     - +336.9
     - not run
     - not run
     - -261.9
   * - wear leveling (``g_wear``)
     - ``hsw_wear``
     - +300.8
     - not run
     - not run
     - -116.1
   * - write allocator (``u_alloc``)
     - ``hsw_write_alloc``
     - +322.1
     - not run
     - not run
     - -1,036.4
   * - whole design
     -
     - +230.9
     - not run
     - not run
     - -1,800.3

The netlist after the fixes has 1,227,986 cells, 241,111 of them registers, and 1,013 RAM macros. Synthesis's own
estimate, which includes wires, a clock tree and port buffers, meets the clock with 40 ps to spare, and its latest
path runs in the wear leveling's histogram (``g_wear.u_wear.min_q`` to ``bins_q``). Before the fixes, hold slack was
+10.5 ps in the buffered view and +10.8 ps placed, both with an ideal clock, which says nothing yet about hold after
clock tree synthesis. The written view misses by about 445,000 ps in both runs, which only shows that some net of
the raw netlist drives far more loads than one cell can.

``make synth`` on the design as it stands now, after the changes of the later rounds, gives 1,314,252 cells, 257,559 of
them registers, and 1,007 RAM macros, and meets the clock by synthesis's estimate with 31 ps to spare. Its latest path
runs in the rebuild's walk (``u_rebuild.u_walk.row_index_q`` to ``req_o``). ``make sta`` was not run on that netlist.

``make synth-units`` ran once on the same design and once more on the design as it stands now, which adds the
later work of the other units (the splits of the rebuild and the superblock manager, and the failure and checkpoint
work). Keeping the twelve unit modules apart, the first run gave 1,234,771 cells in all, of them 243,032 registers
and 1,013 RAM macros, and the second 1,296,608 cells, 253,509 registers and 1,003 macros. The top-level logic holds
everything outside those twelve modules, among it the checkpoint, journal, rebuild, wear leveling, refresh and format
control. No array of the write allocator, scheduler, map update, intake or validity tracker moved into a RAM between
the two runs (see below), so their differences come from other RTL changes.

.. list-table::
   :header-rows: 1

   * - module
     - cells, first run
     - registers, first run
     - macros, first run
     - cells now
     - registers now
     - macros now
   * - ``hsw_axi_mux``
     - 5,749
     - 1,303
     - 0
     - 5,827
     - 1,303
     - 0
   * - ``hsw_cmd_intake``
     - 92,334
     - 20,272
     - 0
     - 92,123
     - 20,272
     - 0
   * - ``hsw_flash_sched``
     - 216,174
     - 48,601
     - 40
     - 216,747
     - 48,709
     - 40
   * - ``hsw_format``
     - 1,231
     - 236
     - 0
     - 1,233
     - 236
     - 0
   * - ``hsw_gc_engine``
     - 31,483
     - 8,247
     - 10
     - 31,461
     - 8,247
     - 10
   * - ``hsw_map_update``
     - 115,194
     - 23,015
     - 26
     - 116,549
     - 23,027
     - 26
   * - ``hsw_regs``
     - 18,609
     - 3,770
     - 0
     - 18,683
     - 3,770
     - 0
   * - ``hsw_sb_manager``
     - 25,598
     - 5,835
     - 224
     - 32,299
     - 7,294
     - 224
   * - ``hsw_valid_tracker``
     - 50,181
     - 11,800
     - 81
     - 53,231
     - 12,456
     - 87
   * - ``hsw_victim_select``
     - 23,370
     - 3,879
     - 226
     - 29,301
     - 4,971
     - 226
   * - ``hsw_wm_ctrl``
     - 5,555
     - 823
     - 0
     - 5,709
     - 828
     - 0
   * - ``hsw_write_alloc``
     - 443,987
     - 69,956
     - 271
     - 457,046
     - 70,140
     - 255
   * - top-level logic
     - 205,306
     - 45,295
     - 135
     - 236,399
     - 52,256
     - 135
   * - total
     - 1,234,771
     - 243,032
     - 1,013
     - 1,296,608
     - 253,509
     - 1,003

Paths fixed in the RTL
----------------------

Each fix below keeps the cycle behaviour, except the trim issue, which gains one cycle of latency. The slack
figures before a fix come from the ``make sta`` runs made on the way, each on the netlist of its time.

.. list-table::
   :header-rows: 1

   * - unit and module
     - path before
     - fix
   * - map cache, ``hsw_map_exec``
     - write-stage op register (the stream field of ``s6_op_q``) through the slot select, the line merge, the bypass
       into stage 5, the 16-way entry select and the CAS compare to ``s6_landed_q`` (-474.9 ps placed)
     - the old entry is selected from the registered lines, and only the one entry the write stage changes is
       bypassed; an assertion compares it with the full bypassed line in every test. The path is no longer among
       the map's three worst
   * - validity tracker, ``hsw_valid_victim``
     - P1 match through the victim round robin and the 64-way tag select to ``victim_tag_q`` (-197.8 ps placed)
     - the victim's tag is no longer registered; P0 finds the victim's line among its own tag matches through a
       registered one-hot copy of the victim. The tracker then meets the placed view (+30.9 ps)
   * - scheduler, ``hsw_sched_channel``
     - load register to a list head through the die pick, the class choice of the picked die (age compares), the
       head select and the 32-way link select, then the list update (-546 ps placed, 6,633 failing endpoints)
     - every die's class, head and next link are worked out in parallel from registers, and the pick only selects
       among them
   * - scheduler, ``hsw_sched_channel``
     - list state through the pick to the wait and taint counters, whose add and subtract followed the late pop
       (-355 ps placed)
     - both counter values are formed ahead and the pop selects
   * - validity tracker, ``hsw_valid_dram``
     - fill queue read pointer through the queue's select and a 40-bit add of the bitmap base to the DRAM request
       register (-76 ps placed)
     - the line address is summed as the request is queued, for fills and for write-backs
   * - validity tracker, ``hsw_valid_victim``
     - the P1 match encoded to a slot and decoded again ahead of the victim round robin and the 64-way tag select
       (+237 ps without wires, -59 ps placed)
     - the slot is masked straight from the one-hot match
   * - intake, ``hsw_intake_trim_issue``
     - trim select index through the 64-way select of the range and a 32-bit subtract to the trim request
       (-232 ps placed)
     - the selected range is registered first and the count is formed in the next cycle
   * - common, ``hsw_fifo``
     - no timing change: the write index of the RAM form's output buffer could pass its two entries
     - one index bit, and an assertion that the slot is in range

The fixes below move events by one cycle. The first three were tried once before and taken back, because
``random_mix`` then stopped with 33 host commands waiting for write credits (README, known issues). That stop came
from the watermark controller metering in urgent mode with no victim left, which is fixed, and with all three back
in ``random_mix`` passes on both its seeds. The slack figures in the middle column come from the ``make sta`` run of
the design before these fixes, apart from the intake's port path, which is from an earlier run.

.. list-table::
   :header-rows: 1

   * - unit and module
     - path before
     - fix
   * - intake, ``hsw_cmd_intake``
     - host command port (444 ps of input delay) through a long wire to the 64 table entries (``last_q``,
       ``state_q``), -307.7 ps placed (-591.7 ps in an earlier run)
     - the command lands in a register at the port and enters the table one cycle later; the write credit is
       still taken at the port
   * - scheduler, ``hsw_sched_status``
     - a channel's status FIFO through the status decode, the lane arbitration over eight channels and the payload
       select to the scheduler's completion registers (``sysop_beat_o``), -1,800.3 ps placed
     - the lane requests and payloads leave each channel from a register, one cycle later
   * - map cache, ``hsw_map_banks``
     - the lookup stage's hit, chain and victim decision through the bank read enable and the write-buffer drain
       choice to the data RAM macros' address pins (-545.9 ps placed, -1,324.2 ps in an earlier run)
     - every way the op may use is read, so enable and address need no decision, which moves the write-buffer
       drains
   * - intake, ``hsw_intake_map_issue``
     - a map lane's output register through the range compares against the four trim windows, the port choice,
       the map update engine's arbitration and op select to the cache's first stage (-957.9 ps placed in the
       run before)
     - the window check is registered and sees the windows of the cycle before. An op that overlaps a younger
       trim keeps its dependency until the trim is done, so the check only ever holds an op a cycle longer
   * - GC engine, ``hsw_gc_engine``
     - the unit RAM's row select and the GC buffer handle sum to the outcome FIFO (-674.0 ps placed in the run
       before), and the response FIFO through the relocation table lookups and the release choice to the buffer
       pool's write (-206.9 ps placed)
     - outcomes enter their FIFO from a register, and released buffers reach the pool a cycle later
   * - victim selector, ``hsw_victim_select``
     - the event pop (which waits for the info RAM's read data and, through the forced-victim gap, on a register
       of the register file) to the read enables and addresses of the close-order and link RAMs (-507.8 ps placed)
     - the event pop, the list operation's read and the candidate read never meet, so the enables and addresses
       select on state alone; an assertion holds that at most one of them reads
   * - watermarks, ``hsw_wm_meter``
     - the allocator's footer state through its charge logic to the meter's balance sum and clamp (-261.9 ps
       placed)
     - the charge enters the balance a cycle later, from a register

Paths still missing
-------------------

The placed view of the design after the fixes did not finish: three tries were killed for lack of memory while other
jobs filled the machine, so the fixes of this chapter are timed without wires only. The list below is therefore the
placed view before the fixes, one row per unit that misses, with the worst path charged to the unit of its endpoint
(several start in another unit). The flash scheduler, map, intake, GC engine, victim selector and watermark rows are
the paths that the fixes above address.

.. list-table::
   :header-rows: 1

   * - unit
     - worst path (start to end)
     - slack placed
     - failing endpoints
   * - flash scheduler
     - ``u_sched.g_channel[5].u_channel.u_status.u_sts_fifo.g_flops.read_ptr_q`` to ``u_sched.sysop_beat_o[7]``
     - -1,800.3 ps
     - 4,114
   * - write allocator
     - ``u_alloc.u_lookup.lookup_ppa_q[10]`` to ``u_alloc.u_lookup.u_handles.g_macros.g_row[58].g_col[0].g_128x64.u_macro/ren_in``
     - -1,036.4 ps
     - 16,747
   * - rebuild
     - ``u_rebuild.u_seq.direct_valid_q`` to ``u_rebuild.u_walk.req_o[169]``
     - -900.4 ps
     - 4,240
   * - superblock manager
     - ``u_sbm.u_pool.nonempty_q[7]`` to ``u_sbm.u_pool.head_q[34]``
     - -672.0 ps
     - 436
   * - registers
     - ``pwdata_i[0]`` to ``u_regs.u_exc_queue.entry_q[51]``
     - -668.8 ps
     - 554
   * - map update and cache
     - ``u_map.u_cache.s3_op_q[89]`` to ``u_map.u_cache.u_exec.u_banks.g_bank[3].u_bank.g_macros.g_row[0].g_col[0].g_256x256.u_macro/addr_in[0]``
     - -545.9 ps
     - 662
   * - victim selector
     - ``u_regs.wear_ctrl_q[11]`` to ``u_victim.u_close_ram.g_macros.g_row[6].g_col[1].g_128x64.u_macro/raddr_in[0]``
     - -507.8 ps
     - 138
   * - checkpoint
     - ``u_rebuild.u_seq.direct_valid_q`` to ``u_ckpt.step_q[0]``
     - -394.1 ps
     - 15
   * - intake
     - ``hcmd_i[66]`` to ``u_intake.last_q[706]``
     - -307.7 ps
     - 2,019
   * - watermarks
     - ``u_alloc.u_footer.e_zero_q`` to ``u_wm.u_meter.balance_q[12]``
     - -261.9 ps
     - 26
   * - format control
     - ``u_format_ctrl.fop_mid_q[7]`` to ``u_format_ctrl.state_q[1]``
     - -229.9 ps
     - 8
   * - GC engine
     - ``u_gc.u_response_fifo.g_flops.read_ptr_q[2]`` to ``u_gc.u_buf_pool.g_ram.buffer_q[3]``
     - -206.9 ps
     - 22
   * - wear leveling
     - ``g_wear.u_wear.min_q[0]`` to ``g_wear.u_wear.bins_q[617]``
     - -116.1 ps
     - 695
   * - journal
     - ``u_map.win_started_q[1]`` to ``u_journal.u_records.g_flops.storage_q[1746]``
     - -110.6 ps
     - 60
   * - validity tracker
     - ``u_valid.u_count_ram.g_macros.bypass_q`` to ``u_valid.cnt_evt_o[85]``
     - -67.4 ps
     - 5
   * - system-op arbiter
     - ``u_rebuild.u_seq.direct_valid_q`` to ``u_sysop_arb.ckpt_flight_q``
     - -59.6 ps
     - 1

The map request path from the intake (-957.9 ps in the run before this one) does not show among the map's worst
paths in this run, as the placement moves between runs; its window compares are now registered (above). The paths
of the write allocator, superblock manager, checkpoint, journal, rebuild, system-op arbiter, format control,
registers, validity tracker and wear leveling are not changed here.

Place and route by unit
-----------------------

The full design is about 1.3 million cells with 1,007 RAM macros, far more than the layout flow can take, so
``make pnr`` lays out the twenty units of the top level one at a time, each as its own top. Each unit is synthesized
with the same libraries, cell choices and SDC as ``make synth``, so its ports get the delays of every other port
(444.4 ps maximum and 20 ps minimum). The netlist then goes through the stock OpenROAD-flow-scripts for ASAP7 from
``syn/pnr/config.mk``: floorplan and macro placement, timing-driven global placement with repair, clock tree
synthesis, global and detailed route, and the final report. Both corners are timed and repaired (``CORNERS = WC
BC``, SS at 0.63 V and 100 C, FF at 0.77 V and 25 C), and the RAM macros come in through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``. A hook at the end of the final report (``syn/pnr/unit_report.tcl``) writes cells, registers,
macros, area, nets left without wires and the worst setup and hold slack at each corner, with the parasitics that the
final report extracts from the routed layout. ``syn/pnr/pnr_table.py`` reads that file, the router's DRC report and
the proof's status of every unit into ``pnr/table.txt``, and fails on a missing report.

A unit meets when every net is routed, the router leaves no DRC marker, setup and hold slack are not negative at
either corner, and the routed netlist (``6_final.v``) is proved equal to the unit's RTL. The proof compares the
netlist with a reference written from the same RTL, sizes and libraries, with the synthesis stages as hints, and the
RAM macros are compared at their pins. ``make pnr-unit`` fails when its unit misses, and ``make pnr`` when any unit
does. A flow run is stopped after 40 minutes (``PNR_TIMEOUT``) and the unit then counts as missed.

``make pnr`` runs three units at a time (``PNR_JOBS``) on two threads each (``PNR_CORES``), largest first, and
writes each unit's output to ``pnr/UNIT.log``. The whole list took 30 minutes on 8 cores and left 31 GB of results
in ``build/pnr``. The largest flow, the write allocator's, peaked at 2.9 GB resident in a separate run.

Floorplan and flow settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The die is sized for 40% utilization and placed at a density of 0.55, with a 2 um halo around the RAM macros. The
settings below differ by unit, and each has its reason beside it in ``syn/pnr/config.mk``.

* RAM macro pins. The fakeram and fakeregfile macros have every signal pin on M4 in one column at an edge, 24 nm
  from the ends of the macro's own M4 supply stripes. Left alone, the router drops onto such a pin from M5 or M3,
  and the via's landing with its minimum-area patch runs into the stripe, which leaves shorts and spacing markers
  that no later pass can move. ``syn/pnr/macro_pins.tcl`` (run after the power grid) blocks V3 and V4 over the pin
  column of every macro, so each pin is entered along M4 from outside.
* Pin-limited units. The AXI mux, the format fill, the format control and the two arbiters have more ports than a
  die at 40% can take, so their utilization (4%, 15%, 1.5%, 5% and 12%) is set by the pin count.
* Clock tree of macro-heavy units. An input port is timed from the ideal clock with 20 ps of minimum delay, so every
  path from an input into a register needs hold buffers as long as the clock tree's latency at that register, and
  these buffers then sit on the setup paths of the same endpoints. Left unbounded, the tree spent skew on timing and
  reached 540 to 830 ps at the latest registers in these units. The write allocator, rebuild, superblock manager and victim
  selector bound the skew to 60 ps, which keeps the tree between 350 and 515 ps, and the last two, which are mostly RAM
  macros, also place the clock port at the middle of an edge (``syn/pnr/clock_pin.tcl``).
* The rebuild is placed at a density of 0.45, because at 0.55 its clock tree and hold buffers found no room beside
  some registers among the macros.
* The map update engine's hold repair keeps 5 ps in hand (``HOLD_SLACK_MARGIN``), because hold is repaired on
  global-route parasitics and the routed wires took a few picoseconds off a macro write pin at BC.

Reduced sizes
~~~~~~~~~~~~~

The flash scheduler, write allocator and rebuild grow with the channel count and are far past 40,000 cells at full
size (about 217,000 and 444,000 cells for the first two in the last ``make synth-units`` count), so they run on 2 channels of 2 dies instead of 8 of 8.
``PNR_REDUCED`` in the Makefile sets the package's ``NumChannels``, ``DiesPerChannel``, ``ChannelWidth``,
``DieInChannelWidth`` and ``DieWidth``, and ``syn/pnr/sizes.py`` writes a copy of ``hsw_pkg`` with these values into
the unit's build folder, which synthesis and the reference of the proof then read. All other sizes stay as shipped.
The reduced builds are not simulated, and a path that grows with the channel count (such as the scheduler's status
lanes over eight channels) is shorter there than in the full design. Every other unit runs at full size, among them
the intake, map update engine, validity tracker, superblock manager and journal, which are past 40,000 cells
too.

Results
~~~~~~~

The rows below come from one run of ``make pnr`` from a clean checkout of the committed design and settings. Slack
is the worst of any path at that corner, in picoseconds, and cells count every placed cell but fill and tap cells
(hold buffers included, so the count is well above synthesis's in units with many macros).

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - cells
     - registers
     - RAM macros
     - setup WC, hold WC, setup BC, hold BC
     - DRC markers
     - equivalence
     - result
   * - ``hsw_write_alloc``
     - 2 channels of 2 dies
     - 179,131
     - 32,536
     - 48
     - +169.1, +51.3, +820.8, +3.1
     - 0
     - proved
     - met
   * - ``hsw_rebuild``
     - 2 channels of 2 dies
     - 158,119
     - 24,654
     - 107
     - +37.0, +66.4, +715.8, +11.8
     - 0
     - proved
     - met
   * - ``hsw_map_update``
     - full size
     - 147,933
     - 22,597
     - 26
     - +26.7, +50.5, +823.8, +1.1
     - 0
     - proved
     - met
   * - ``hsw_flash_sched``
     - 2 channels of 2 dies
     - 80,903
     - 15,981
     - 8
     - +195.1, +62.2, +1,081.4, +12.7
     - 0
     - proved
     - met
   * - ``hsw_cmd_intake``
     - full size
     - 108,422
     - 20,272
     - 0
     - +237.4, +61.4, +1,062.1, +27.8
     - 0
     - proved
     - met
   * - ``hsw_valid_tracker``
     - full size
     - 84,333
     - 12,624
     - 87
     - +128.9, +64.5, +989.2, +9.5
     - 0
     - proved
     - met
   * - ``hsw_victim_select``
     - full size
     - 67,075
     - 5,197
     - 226
     - +23.6, +50.9, +777.1, +13.1
     - 0
     - proved
     - met
   * - ``hsw_sb_manager``
     - full size
     - 96,563
     - 9,839
     - 224
     - +32.2, +64.2, +815.6, +9.5
     - 0
     - proved
     - met
   * - ``hsw_journal``
     - full size
     - 50,413
     - 7,390
     - 0
     - +41.8, +76.7, +721.3, +34.7
     - 0
     - proved
     - met
   * - ``hsw_gc_engine``
     - full size
     - 42,980
     - 8,270
     - 10
     - +3.6, +74.5, +919.7, +21.3
     - 0
     - proved
     - met
   * - ``hsw_checkpoint``
     - full size
     - 33,768
     - 5,640
     - 0
     - +50.9, +55.1, +852.8, +21.2
     - 0
     - proved
     - met
   * - ``hsw_regs``
     - full size
     - 32,637
     - 5,508
     - 0
     - +53.1, +78.2, +791.1, +26.0
     - 0
     - proved
     - met
   * - ``hsw_axi_mux``
     - full size, 4% utilization
     - 17,644
     - 1,304
     - 0
     - +822.5, +80.0, +1,114.8, +33.6
     - 0
     - proved
     - met
   * - ``hsw_wm_ctrl``
     - full size
     - 7,954
     - 969
     - 0
     - +55.7, +42.9, +933.1, +18.7
     - 0
     - proved
     - met
   * - ``hsw_wear``
     - full size
     - 7,493
     - 1,050
     - 0
     - +367.6, +73.0, +1,319.5, +25.5
     - 0
     - proved
     - met
   * - ``hsw_refresh``
     - full size
     - 8,993
     - 832
     - 32
     - +281.9, +78.9, +1,200.8, +13.5
     - 0
     - proved
     - met
   * - ``hsw_format``
     - full size, 15% utilization
     - 1,891
     - 234
     - 0
     - +488.5, +12.8, +1,270.3, +10.4
     - 0
     - proved
     - met
   * - ``hsw_format_ctrl``
     - full size, 1.5% utilization
     - 948
     - 104
     - 0
     - +735.4, +23.7, +1,278.1, +19.0
     - 0
     - proved
     - met
   * - ``hsw_sysop_arb``
     - full size, 5% utilization
     - 941
     - 1
     - 0
     - +1,057.7, +10.2, +1,196.0, +12.4
     - 0
     - proved
     - met
   * - ``hsw_sys_arb``
     - full size, 12% utilization
     - 750
     - 3
     - 0
     - +1,020.2, +24.3, +1,177.1, +20.5
     - 0
     - proved
     - met

Every unit meets. The thinnest margins are the map update engine's hold at BC (+1.1 ps), the write allocator's hold
at BC (+3.1 ps) and the GC engine's setup at WC (+3.6 ps). In the superblock manager and the victim selector most
placed cells are hold buffers on input paths (synthesis gives 40,790 and 29,337 cells), as the clock tree
setting above explains.

Registers and RAMs
------------------

Arrays of more than 4,096 bits sit in RAM wrappers (``hsw_ram_sp``, ``hsw_ram_1r1w``), and ``hsw_fifo`` keeps a FIFO
of more than 4,096 bits in a 1R1W RAM. A wrapper builds a smaller array from flops. A wrapper that uses macros adds
registers of about twice its width, because it holds every write for a cycle and bypasses a read of the held address
(the macro leaves a read and a write of one address in one cycle undefined). For example, the op RAM of a scheduler
channel, 32 entries of 205 bits, carries 418 such registers in each of the eight channels.

We went through the write allocator, scheduler, map update, intake and validity tracker for arrays held in flops. The
table gives, per instance, every one of more than about 4,096 bits, and the smaller ones that add up to most of their
unit's registers. The size is entries x width in the default build, before synthesis removes constant and unread
bits. None of them can be served by a one-port or 1R1W RAM without copies per reader or a change of cycle timing at
the unit's ports, and none was moved.

.. list-table::
   :header-rows: 1

   * - unit and array
     - entries x width
     - access per cycle
     - why it stays in flops
   * - write allocator, entry fields and placement ring of a stream bank (``hsw_alloc_stream_bank``, four copies)
     - 128 x 90 in 20 arrays, the largest ``base_q`` (128 x 21)
     - one write of a whole entry at allocation and about a dozen field updates at other entries. Reads come at
       about twenty entries in the cycle of the request (allocation query, issue head and its pair, durable head,
       failure and its pair, completion, release, lookup, footer writer, pins, and one beat read per channel)
     - several reads per cycle. Each field array is under 4,096 bits, and a copy per reader would be flops too
   * - write allocator, re-placement buffer ``unit_q`` (``hsw_alloc_replace``)
     - 32 x 171
     - the PPA of every entry is compared with the lookup, and the source of every entry with each clear; handles
       are read at three entries (request, drop, lookup hit)
     - every entry compared every cycle
   * - scheduler, host-read pool ``entry_q`` (``hsw_sched_read_pool``)
     - 64 x 64
     - one write at push, and up to eight reads (one pop per channel), each a cycle after its pop
     - eight reads per cycle, and at the limit rather than above it
   * - scheduler, system-op RAM ``u_sys_ram`` (``hsw_sched_beats``, eight copies)
     - 8 x 213
     - one write at sysop accept and one read at the pick of a system op
     - already a 1R1W wrapper, under the limit. Its rows could join the channel's op RAM only with a second write
       port, because an op accept and a sysop accept can reach one channel in the same cycle. Up to eight sysop
       accepts can follow each other, which a single hold register would not cover
   * - map update, line state (``hsw_map_lines``)
     - 256 sets x 20 (valid, dirty, lock and a 2-bit age per way)
     - the lookup set is read, updated and written in one cycle, the clean sweep reads a second set, and the write
       stage marks a line in a third
     - control state cleared at reset, two reads and two writes per cycle
   * - map update, write-back lines ``wb_data_q`` (``hsw_map_dram``)
     - 8 x 512
     - an evicted line and a line of the clean can be written in the same cycle, at different entries, and the head
       line is read as two DRAM beats
     - two writes per cycle, and at the limit
   * - intake, dependency matrix ``dep_q`` (``hsw_cmd_intake``)
     - 64 x 64
     - every row is tested for zero to find ready commands, and a retiring command clears its column in every row
     - every bit accessed every cycle
   * - intake, sequence numbers ``seq_q``
     - 64 x 64
     - written at insert and by the map response, at two different slots, and read by the durability scan
     - two writes per cycle, and at the limit
   * - intake, ranges ``lba_q`` and ``last_q``
     - 64 x 32 each
     - a new command's range is compared with every entry, and the trim and map issue read them at the picked slots
     - every entry compared every cycle
   * - intake, ``ppa_q``
     - 64 x 32
     - the block of every entry is compared with each read-queue superblock, and the read issue reads one entry
     - every entry compared every cycle
   * - intake, ``handle_q``
     - 64 x 32
     - written at insert and by the buffer lookup, read by both map lanes, the read issue and the completion
     - four reads and two writes per cycle, and under the limit
   * - validity tracker, bitmap cache tags ``tag_q`` (``hsw_valid_bitmap``)
     - 1,536 bits, the largest array in flops
     - the tag of every slot is compared with the first stage's key
     - every entry compared every cycle, and under the limit

The four stream banks hold 46,080 of these bits, about two thirds of the allocator's registers. To put their fields in
RAMs, every reader would have to send its entry a cycle ahead, and the readers of one stream would have to share a
port, which changes when the allocator answers the scheduler's beat reads and the footer writer. That redesign was not
attempted.

Outside these five units, the largest arrays in flops in the flat ``make synth`` netlist (grouped by array name on the
design before the credit meter's charge register) are ``u_rebuild.u_dirty_ram``, a 1R1W wrapper at the limit of
4,096 bits, ``u_rebuild.u_walk.data_base_q`` (2,560 bits), and the FIFOs ``u_journal.u_records``,
``u_map.u_cache.u_dram.u_fill_queue`` and ``u_gc.u_scan.u_chunk_fifo`` (2,256, 2,176 and 2,160 bits), all under the
limit.

Array indexes past the end
--------------------------

Synthesis warns where an index has enough bits to pass the end of an array whose size is not a power of two, once per
array. One array is left, ``pages_i`` (11 bits) in ``rtl/alloc/hsw_alloc_sb_open.sv``. That is the only such warning
of ``make synth`` and of ``make elab`` (default build, the build with all three options left out, and the macro
build) on the design as it stands, and of the synthesis tool's lint of the GC engine, victim selector, intake, map
update, watermark controller and scheduler channel on their own.

The scheduler's three request sources (``source_valid``, ``source_channel`` and ``source_op`` in
``hsw_flash_sched``) were read by a 2-bit index. Their arrays now have four entries, the fourth never valid, and
every read carries an assertion that the index names one of the three sources. The map cache's MSHR table
(``hsw_map_mshr``) and waiter lists (``hsw_map_waiters``) had five such arrays of 48 entries behind a 6-bit id.
They are now 64 rows deep, writes touch only the first 48, and synthesis removes the other rows as constants (the
register count did not change). Every read by id carries an assertion that the id is below 48. The lint's case list found one write in ``hsw_fifo`` whose index could pass the end of the two-entry output
buffer, which is now one bit wide with an assertion on the slot.

Gate-level simulation
---------------------

``make netlist-smoke`` and ``make netlist-x`` run the top-level testbench's ``smoke`` test on the netlist of
``make synth``, with the platform's functional cell models (the RVT files and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``), the RAM macro models of ``rtl/common/macros`` and no timing. The
TT cell models are used with an SS netlist, which is fine because only the function matters here. The testbench
reads nothing but the ports in this build (``verification.rst``, Gate-level simulation). ``SYNTH_BUILD`` picks the
netlist, and the testbench then gets that build's parameters. Both targets are outside CI, because each takes far
longer than a few minutes.

We first ran the full-size default netlist. The simulator spent about 25 minutes and 12 GB before the test printed
its first line, and ``smoke`` had not finished when we stopped it at 30 minutes (13.1 GB at the peak). The design
has no size parameter, since the geometry is fixed in ``hsw_pkg``, so the smallest netlist the same script can make
is the ``minimal`` build, without the hot/cold split, wear leveling and refresh. It has 7% fewer cells. The runs below
were made on a machine shared with other jobs (load average about 30 on 8 cores), so the times are long.

.. list-table::
   :header-rows: 1

   * - command
     - netlist
     - result
     - time
     - peak memory
   * - ``make synth SYN_THREADS=4``
     - default, 1,292,272 cells (251,798 registers)
     - estimate meets 2,222 ps with 43 ps to spare
     - 12 min 14 s
     - 5.1 GB
   * - ``make synth SYNTH_BUILD=minimal SYN_THREADS=4``
     - minimal, 1,198,204 cells (239,918 registers)
     - estimate meets 2,222 ps with 55 ps to spare
     - 9 min 49 s
     - 4.9 GB
   * - ``make netlist-smoke``
     - default
     - stopped at 30 minutes, test not finished
     - 30 min 51 s
     - 13.1 GB
   * - ``make netlist-x SYNTH_BUILD=minimal SIM_THREADS=4``
     - minimal
     - fails: ``axi_arvalid_o`` is X from 10,375 cycles after reset, and no port moves for 100,000 cycles after
       that
     - 7 min 48 s
     - 3.2 GB
   * - ``make netlist-smoke SYNTH_BUILD=minimal SIM_THREADS=4``
     - minimal
     - stopped: the test's first line came after about 22 minutes, and format (9,507 cycles in the X run) had not
       finished about 18 minutes later
     - 40 min 38 s
     - 12.4 GB

The random two-state start is what makes ``netlist-smoke`` slow. From X the ``minimal`` netlist ran about 110,000
cycles in under five minutes, and with the two-state start it did not reach 9,507 cycles in 18. So no run of
``smoke`` on a netlist has passed yet.

The X run formats the drive without fault (9,507 cycles) and keeps every output known until the first host writes
reach the validity tracker. Then the first commit record carries an X ``old_ppa``, so the tracker's ``pop_count_q``
and ``phase_set_q`` go X when it pops, the bitmap stage's key and match follow, the bitmap fill queue's count goes X,
and from there the DRAM read request and ``axi_arvalid_o``. We traced the X by hand through a dump of the cycles
before it. The ``old_ppa`` comes from the map cache (``u_map.u_cache.u_exec.s6_old_q`` from ``s5_line_q``), whose
line was already X from the data RAM macros, and whose ``s3_hit_q`` and write-buffer valid (``wbuf_valid_q``) were
X before the dumped window. The same test from X passes on the RTL, with and without the RAM macro models, so either
the map cache reads RAM contents that were never written and the RTL hides it by treating an X condition as false,
or the gates spread an X that the RTL logic would mask. Which of the two it is has not been found yet.

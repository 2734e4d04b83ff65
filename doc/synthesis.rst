Synthesis and timing
====================

The whole design, the journal, checkpoint, rebuild and footer logic included, is synthesized at the slow corner of
ASAP7 (RVT cells, SS libraries) with the RAM wrappers built from the platform's fakeram and fakeregfile macros
(``HSW_ASAP7_MACROS``), and the netlist is then timed by the layout tool's timing engine. The clock is 2,222 ps
(450 MHz). Nothing has been placed and routed yet, so every figure here comes from a netlist and at most a rough
placement.

Constraints
-----------

``syn/hsw_ftl.sdc`` holds one clock on ``clk_i`` with a period of 2,222 ps. Every input and output other than the
clock and reset has a maximum delay of a fifth of the period (444.4 ps) and a minimum delay of 20 ps outside the
block. The reset is released synchronously outside the block, so ``rst_ni`` has a maximum input delay only and is
timed as recovery. There are no false paths or multicycle paths. The libraries, LEF files and cell choices are in
``syn/asap7.mk``.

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

``make synth-units`` ran once on the same design. Keeping the twelve unit modules apart gives 1,234,771 cells in all,
of them 243,032 registers and 1,013 RAM macros. The top-level logic holds everything outside those twelve modules,
among it the checkpoint, journal, rebuild, wear leveling, refresh and format control.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - registers
     - RAM macros
   * - ``hsw_axi_mux``
     - 5,749
     - 1,303
     - 0
   * - ``hsw_cmd_intake``
     - 92,334
     - 20,272
     - 0
   * - ``hsw_flash_sched``
     - 216,174
     - 48,601
     - 40
   * - ``hsw_format``
     - 1,231
     - 236
     - 0
   * - ``hsw_gc_engine``
     - 31,483
     - 8,247
     - 10
   * - ``hsw_map_update``
     - 115,194
     - 23,015
     - 26
   * - ``hsw_regs``
     - 18,609
     - 3,770
     - 0
   * - ``hsw_sb_manager``
     - 25,598
     - 5,835
     - 224
   * - ``hsw_valid_tracker``
     - 50,181
     - 11,800
     - 81
   * - ``hsw_victim_select``
     - 23,370
     - 3,879
     - 226
   * - ``hsw_wm_ctrl``
     - 5,555
     - 823
     - 0
   * - ``hsw_write_alloc``
     - 443,987
     - 69,956
     - 271
   * - top-level logic
     - 205,306
     - 45,295
     - 135
   * - total
     - 1,234,771
     - 243,032
     - 1,013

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

Registers and RAMs
------------------

Arrays of more than 4,096 bits sit in RAM wrappers (``hsw_ram_sp``, ``hsw_ram_1r1w``), and ``hsw_fifo`` keeps a FIFO
of more than 4,096 bits in a 1R1W RAM. The largest arrays still in flops are listed below, one row per instance. We
grouped the register names of the flat ``make synth`` netlist by array name, on the design before the credit meter's
charge register, which adds 5 register bits.

.. list-table::
   :header-rows: 1

   * - array
     - bits
     - why it stays in flops
   * - ``u_intake.dep_q`` (``hsw_cmd_intake``)
     - 4,096
     - the 64 x 64 dependency matrix is read as whole rows to find ready commands and cleared by column when a
       command retires, so every bit is accessed each cycle
   * - ``u_intake.seq_q`` (``hsw_cmd_intake``)
     - 4,096
     - written at allocation and by the map response in the same cycle, at two different slots, and read by the
       durability scan, which is two writes and one read per cycle against the wrapper's one write port
   * - ``u_sched.u_read_pool.entry_q`` (``hsw_sched_read_pool``)
     - 4,096
     - read by all eight channels in one cycle
   * - ``u_map.u_cache.u_dram.wb_data_q`` (``hsw_map_dram``)
     - 4,096
     - eight write-back lines, written from two sources (evicted lines and the map clean) and read whole as the two
       beats of a DRAM write; at the limit, not above it. Whether the two writes can meet in one cycle, which the
       wrapper's one write port could not take, was not checked
   * - ``u_rebuild.u_dirty_ram`` (``hsw_ram_1r1w``)
     - 4,096
     - a RAM wrapper at the limit, which keeps arrays of up to 4,096 bits in flops
   * - ``u_alloc.u_replace.unit_q``
     - 3,232
     - under the limit
   * - ``u_rebuild.u_walk.data_base_q``
     - 2,560
     - under the limit
   * - ``u_alloc.g_stream[0..3].u_stream.u_bank.base_q``
     - 2,432 each
     - under the limit
   * - ``u_journal.u_records``, ``u_map.u_cache.u_dram.u_fill_queue``, ``u_gc.u_scan.u_chunk_fifo`` (``hsw_fifo``)
     - 2,256, 2,176 and 2,160
     - FIFOs under the limit

No array in flops is above 4,096 bits, so nothing moved into a RAM wrapper. The registers are spread over many
smaller arrays. Summed over their copies, the largest are the system-op beat RAMs of the eight scheduler channels
(11,584 bits, 1,448 each) and the base, block and page arrays of the write allocator's four stream banks (9,728, 6,144
and 4,608 bits).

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

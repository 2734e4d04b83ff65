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

Both targets are heavy. On a quiet machine ``make synth`` took 6 minutes with 5.0 GB resident, and on a loaded one
20 minutes. ``make sta`` took 11.5 minutes with a peak of 6.5 GB resident (about 9 GB of address space), most of it in
global placement and the second ``repair_design``. One run was killed for lack of memory while other jobs held most of
the machine's 23 GB, so nothing else large should run beside it.

Results by unit
---------------

The figures come from two netlists of this design, because the placed view could not be finished on the final one.
The column without wires comes from one run of ``make synth`` and of ``make sta``'s first two views on the RTL
committed with this document, after the durability units and the other units' last changes joined. That run's placed
view, and a second try of it, were killed for lack of memory while other jobs filled the machine. The placed columns
therefore come from an earlier run of ``make synth`` and ``make sta``, on the same RTL in the intake, map, scheduler
channel and bitmap cache except the two exact fixes of the map write stage and the bitmap victim below, and on the
other units as they stood before their last changes. Slack is the worst setup slack of any path ending in the unit, in
picoseconds.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - slack without wires
     - slack placed (earlier netlist)
     - failing endpoints placed
   * - AXI mux (``u_axi_mux``)
     - ``hsw_axi_mux``
     - +531.5
     - +72.6
     - 0
   * - checkpoint (``u_ckpt``)
     - ``hsw_checkpoint``
     - +417.5
     - -808.1
     - 1,301
   * - flash scheduler (``u_sched``)
     - ``hsw_flash_sched``
     - +348.0
     - -1,153.9
     - 2,263
   * - format control (``u_format_ctrl``)
     - ``hsw_format_ctrl``
     - +967.8
     - not in that netlist
     - -
   * - format fill (``u_format``)
     - ``hsw_format``
     - +552.9
     - +298.2
     - 0
   * - GC engine (``u_gc``)
     - ``hsw_gc_engine``
     - +568.0
     - -441.6
     - 186
   * - intake (``u_intake``)
     - ``hsw_cmd_intake``
     - +375.0
     - -591.7
     - 8,743
   * - journal (``u_journal``)
     - ``hsw_journal``
     - +314.8
     - -236.2
     - 216
   * - map update and cache (``u_map``)
     - ``hsw_map_update``
     - +385.1
     - -474.9
     - 684
   * - rebuild (``u_rebuild``)
     - ``hsw_rebuild``
     - +358.4
     - -814.9
     - 853
   * - refresh (``g_refresh``)
     - ``hsw_refresh``
     - +823.0
     - -249.4
     - 103
   * - registers (``u_regs``)
     - ``hsw_regs``
     - +254.1
     - -309.2
     - 513
   * - superblock manager (``u_sbm``)
     - ``hsw_sb_manager``
     - +503.3
     - -889.2
     - 525
   * - system stream arbiter (``u_sys_arb``)
     - ``hsw_sys_arb``
     - +1,013.3
     - -285.7
     - 1
   * - system-op arbiter (``u_sysop_arb``)
     - ``hsw_sysop_arb``
     - +1,408.8
     - +653.5
     - 0
   * - validity tracker (``u_valid``)
     - ``hsw_valid_tracker``
     - +379.0
     - -197.8
     - 30
   * - victim selector (``u_victim``)
     - ``hsw_victim_select``
     - +252.6
     - -880.3
     - 203
   * - watermarks (``u_wm``)
     - ``hsw_wm_ctrl``
     - +299.4
     - +85.3
     - 0
   * - wear leveling (``g_wear``)
     - ``hsw_wear``
     - +347.2
     - -539.4
     - 832
   * - write allocator (``u_alloc``)
     - ``hsw_write_alloc``
     - +379.1
     - -1,297.0
     - 30,872
   * - whole design
     -
     - +252.6
     - -1,297.0
     - 47,325

The final netlist of ``make synth`` has 1,221,714 cells, 238,339 of them registers, and 1,013 RAM macros.
Synthesis's own estimate, which includes wires, a clock tree and port buffers, meets the clock with 67 ps to spare.
Hold slack is +10.5 ps in the buffered view with an ideal clock, which says nothing yet about hold after clock tree
synthesis. The written view misses by 444,726 ps, which only shows that some net in the raw netlist drives far more
loads than one cell can. The earlier netlist had 1,155,920 cells and 226,789 registers. ``make synth-units`` was not
run after the durability units joined, so there are no cell counts per unit for either netlist (the last ones, from
before the durability units, had 649,998 cells in all).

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
       bypassed; an assertion compares it with the full bypassed line in every test
   * - validity tracker, ``hsw_valid_victim``
     - P1 match through the victim round robin and the 64-way tag select to ``victim_tag_q`` (-197.8 ps placed)
     - the victim's tag is no longer registered; P0 finds the victim's line among its own tag matches through a
       registered one-hot copy of the victim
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

Three more fixes were tried and taken back. Each moves an event by one cycle, and with each of them ``random_mix``
stops with 33 host commands waiting for write credits that never come (README, known issues). Until that stop is
understood their paths stay open.

.. list-table::
   :header-rows: 1

   * - unit and module
     - path
     - fix tried
   * - intake, ``hsw_cmd_intake``
     - host command port (444 ps of input delay) through a long wire to the 64 table entries (``state_q``),
       -591.7 ps placed, 8,743 failing endpoints
     - the command lands in a register at the port and enters the table one cycle later
   * - scheduler, ``hsw_sched_status``
     - a channel's status FIFO through the status decode, the lane arbitration over eight channels and the payload
       select to the scheduler's completion registers (``sysop_beat_o``), -1,153.9 ps placed
     - the lane requests and payloads leave each channel from a register, one cycle later
   * - map cache, ``hsw_map_banks``
     - the lookup stage's hit, chain and victim decision through the bank read enable and the write-buffer drain
       choice to the data RAM macros' address pins (-1,324.2 ps placed in an earlier run)
     - every way the op may use is read, so enable and address need no decision, which moves the write-buffer
       drains

Paths still missing
-------------------

These are the worst placed paths of the units that still miss, from the earlier run. A path is charged to the unit
of its endpoint, so several start in another unit.

.. list-table::
   :header-rows: 1

   * - unit
     - worst path (start to end)
     - slack placed
   * - write allocator
     - a stream bank's issue pointer (``u_alloc.g_stream[2].u_stream.u_bank.issue_ptr_q``) to the program request
       register (``u_alloc.prog_q``)
     - -1,297.0 ps
   * - flash scheduler
     - a channel's status FIFO read pointer through the status decode and the lane arbitration to
       ``u_sched.sysop_beat_o`` (the registered fix was taken back, see above)
     - -1,153.9 ps
   * - superblock manager
     - checkpoint state (``u_ckpt.state_q``) to the read enable of the open-sequence RAM in ``hsw_sb_table``
     - -889.2 ps
   * - victim selector
     - register file's wear control (``u_regs.wear_ctrl_q``) to the read address of the close-order RAM
     - -880.3 ps
   * - rebuild
     - the link RAM's row select (``u_rebuild.u_link_ram``) to ``u_rebuild.u_order.head_seq_q``
     - -814.9 ps
   * - checkpoint
     - the map write stage's stream field (``u_map.u_cache.u_exec.s6_op_q``) through the allocator's slot pop to
       the checkpoint units' system request (``u_ckpt.u_units.sys_req_o``)
     - -808.1 ps
   * - intake
     - host command port to the command table's states (the registered fix was taken back, see above)
     - -591.7 ps
   * - wear leveling
     - lowest erase count (``g_wear.u_wear.min_q``) to the histogram bins (``bins_q``)
     - -539.4 ps
   * - map update and cache
     - the register file's page count (``u_regs.geo_pages_q``) to the map DRAM port's request register
       (``u_map.u_cache.u_dram.req_q``), behind the write-stage path fixed above, whose fix was not timed placed
     - -364.0 ps
   * - GC engine
     - the allocator's re-placement pins (``u_alloc.u_replace.pins_q``) to ``u_gc.ext_idx_q``
     - -441.6 ps
   * - registers
     - APB address port (444 ps of input delay) to the exception queue (``u_regs.exc_q``)
     - -309.2 ps
   * - system stream arbiter
     - the map write stage's stream field to ``u_sys_arb.prefer_ckpt_q``
     - -285.7 ps
   * - refresh
     - the read-count RAM's bypass register to ``g_refresh.u_refresh.u_requests.count_q``
     - -249.4 ps
   * - journal
     - the allocator's footer-read channel (``u_alloc.ftr_rd_channel_q``) to ``u_journal.ent_state_q``
     - -236.2 ps
   * - validity tracker
     - P1 match to the victim tag register, fixed above, but the fix was not timed placed
     - -197.8 ps

The paths that end in the map write stage's consumers cannot be cut at the map: the slot pop must reach the
allocator in the commit cycle, so they are cut after the allocator's slot logic or at the consumer. The synthesis
estimate's latest path on the final netlist runs from the journal's head register (``u_journal.head_q``) to the
allocator's durability cap (``u_alloc.u_durable.cap_limit_q``).

Registers and RAMs
------------------

Arrays of more than 4,096 bits sit in RAM wrappers (``hsw_ram_sp``, ``hsw_ram_1r1w``), and ``hsw_fifo`` keeps a FIFO
of more than 4,096 bits in a 1R1W RAM. The largest arrays still in flops are listed below, one row per instance, from
the register names of the flat netlist. The list was taken before the durability units joined and was not taken
again; only the names of arrays that moved into new modules were brought up to date.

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
     - its access pattern has not been checked against the wrappers yet
   * - ``u_map.u_cache.u_dram.u_fill_queue`` (``hsw_fifo``)
     - 2,176
     - a FIFO under the 4,096-bit limit
   * - ``u_gc.u_scan.u_chunk_fifo`` (``hsw_fifo``)
     - 2,160
     - a FIFO under the 4,096-bit limit
   * - ``u_valid.u_dram.wb_data_q``, ``u_map.u_cache.u_exec.u_banks.wbuf_data_q``, ``u_map.u_cache.u_lines.age_q``,
       ``u_intake.lba_q``, ``last_q``, ``ppa_q``, ``handle_q``
     - 2,048 each
     - under the limit

No array in flops is above 4,096 bits, so nothing moved into a RAM wrapper. The registers are spread over many
smaller arrays. The map cache holds about 21,600 register bits, each of the write allocator's three stream banks about
7,900, the scheduler's host-read pool 5,400 and each of its eight channels about 2,900.

Array indexes past the end
--------------------------

Synthesis warns where an index has enough bits to pass the end of an array whose size is not a power of two, once per
array. The list below comes from the synthesis tool's lint of the whole design (default build, the build with all
three options left out, and the macro build) and of the write allocator, map update, intake, validity tracker and
scheduler modules on their own. Four arrays are left, none of them in the intake, the map, the scheduler channel or
the bitmap cache.

.. list-table::
   :header-rows: 1

   * - file
     - arrays read (array size)
   * - ``rtl/alloc/hsw_alloc_sb_open.sv``
     - ``pages_i`` (11 bits)
   * - ``rtl/sched/hsw_flash_sched.sv``
     - ``source_valid``, ``source_channel``, ``source_op`` (3 sources)

The map cache's MSHR table (``hsw_map_mshr``) and waiter lists (``hsw_map_waiters``) had five such arrays of 48
entries behind a 6-bit id. They are now 64 rows deep, writes touch only the first 48, and synthesis removes the
other rows as constants (the register count did not change). Every read by id carries an assertion that the id is
below 48. The lint's case list found one write in ``hsw_fifo`` whose index could pass the end of the two-entry output
buffer, which is now one bit wide with an assertion on the slot.

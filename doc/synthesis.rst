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

All figures come from one run each of ``make synth`` and ``make sta`` on this design with the durability units in
it. That run was made just before the last merge of the other units' work, which split ``hsw_rebuild`` and changed
five lines of ``hsw_wear``, and was not repeated after it. Two earlier tries of the placed view were killed for lack of
memory while other jobs filled the machine. Slack is the worst setup slack of any path ending in the unit, in
picoseconds.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - slack without wires
     - slack placed
     - failing endpoints placed
   * - AXI mux (``u_axi_mux``)
     - ``hsw_axi_mux``
     - +531.5
     - +144.3
     - 0
   * - checkpoint (``u_ckpt``)
     - ``hsw_checkpoint``
     - +417.5
     - -1,672.2
     - 1,315
   * - flash scheduler (``u_sched``)
     - ``hsw_flash_sched``
     - +348.0
     - -1,729.2
     - 13,620
   * - format control (``u_format_ctrl``)
     - ``hsw_format_ctrl``
     - +967.8
     - +418.7
     - 0
   * - format fill (``u_format``)
     - ``hsw_format``
     - +552.9
     - +394.4
     - 0
   * - GC engine (``u_gc``)
     - ``hsw_gc_engine``
     - +568.0
     - -674.0
     - 94
   * - intake (``u_intake``)
     - ``hsw_cmd_intake``
     - +375.0
     - -300.8
     - 286
   * - journal (``u_journal``)
     - ``hsw_journal``
     - +314.8
     - -503.4
     - 121
   * - map update and cache (``u_map``)
     - ``hsw_map_update``
     - +385.1
     - -957.9
     - 4,425
   * - rebuild (``u_rebuild``)
     - ``hsw_rebuild``
     - +358.4
     - -561.0
     - 5,510
   * - refresh (``g_refresh``)
     - ``hsw_refresh``
     - +823.0
     - -92.1
     - 102
   * - registers (``u_regs``)
     - ``hsw_regs``
     - +254.1
     - -259.2
     - 523
   * - superblock manager (``u_sbm``)
     - ``hsw_sb_manager``
     - +503.3
     - -609.2
     - 461
   * - system stream arbiter (``u_sys_arb``)
     - ``hsw_sys_arb``
     - +1,013.3
     - -660.3
     - 2
   * - system-op arbiter (``u_sysop_arb``)
     - ``hsw_sysop_arb``
     - +1,408.8
     - -224.3
     - 1
   * - validity tracker (``u_valid``)
     - ``hsw_valid_tracker``
     - +379.0
     - +30.9
     - 0
   * - victim selector (``u_victim``)
     - ``hsw_victim_select``
     - +252.6
     - -174.5
     - 38
   * - watermarks (``u_wm``)
     - ``hsw_wm_ctrl``
     - +299.4
     - +30.7
     - 0
   * - wear leveling (``g_wear``)
     - ``hsw_wear``
     - +347.2
     - -394.3
     - 772
   * - write allocator (``u_alloc``)
     - ``hsw_write_alloc``
     - +379.1
     - -1,305.9
     - 17,841
   * - whole design
     -
     - +252.6
     - -1,729.2
     - 45,111

The netlist has 1,221,714 cells, 238,339 of them registers, and 1,013 RAM macros. Synthesis's own estimate, which
includes wires, a clock tree and port buffers, meets the clock with 67 ps to spare. Hold slack is +10.5 ps in the
buffered view and +10.9 ps placed, both with an ideal clock, which says nothing yet about hold after clock tree
synthesis. The written view misses by 444,726 ps, which only shows that some net of the raw netlist drives far more
loads than one cell can. ``make synth-units`` was not run after the durability units joined, so there are no cell
counts per unit (the last ones, from before the durability units, had 649,998 cells in all).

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
       -591.7 ps placed in an earlier run, 8,743 failing endpoints
     - the command lands in a register at the port and enters the table one cycle later
   * - scheduler, ``hsw_sched_status``
     - a channel's status FIFO through the status decode, the lane arbitration over eight channels and the payload
       select to the scheduler's completion registers (``sysop_beat_o``), -1,153.9 ps placed in an earlier run and
       -1,729.2 ps in the last
     - the lane requests and payloads leave each channel from a register, one cycle later
   * - map cache, ``hsw_map_banks``
     - the lookup stage's hit, chain and victim decision through the bank read enable and the write-buffer drain
       choice to the data RAM macros' address pins (-1,324.2 ps placed in an earlier run)
     - every way the op may use is read, so enable and address need no decision, which moves the write-buffer
       drains

Paths still missing
-------------------

These are the worst placed paths of the units that still miss. A path is charged to the unit of its endpoint, so
several start in another unit.

.. list-table::
   :header-rows: 1

   * - unit
     - worst path (start to end)
     - slack placed
   * - flash scheduler
     - a channel's status FIFO read pointer through the status decode, the lane arbitration over eight channels and
       the payload select to ``u_sched.sysop_beat_o`` (the registered fix was taken back, see above)
     - -1,729.2 ps
   * - checkpoint
     - the system stream's slot descriptor FIFO in the allocator (``u_alloc.g_stream[2].u_stream.u_gen.u_desc``) to
       the checkpoint units' system request (``u_ckpt.u_units.sys_req_o``)
     - -1,672.2 ps
   * - write allocator
     - a stream bank's issue pointer (``issue_ptr_q``) to the program request register (``u_alloc.u_program.prog_q``)
     - -1,305.9 ps
   * - map update and cache
     - the intake's map request register (``u_intake.u_map_issue.lane_out_q``) through the trim-window check, the
       port choice, the map update engine's arbitration and the op select to the cache's first stage
       (``u_map.u_cache.p1_op_q``)
     - -957.9 ps
   * - GC engine
     - the unit RAM's row select to the outcome FIFO
     - -674.0 ps
   * - system stream arbiter
     - the system stream's slot descriptor FIFO to ``u_sys_arb.prefer_ckpt_q``
     - -660.3 ps
   * - superblock manager
     - the allocator's re-placement state (``u_alloc.u_replace.valid_q``) to the free pool's heads
     - -609.2 ps
   * - rebuild
     - the intake's map request register to the rebuild merge's stream state
     - -561.0 ps
   * - journal
     - the system stream's slot descriptor FIFO to ``u_journal.ent_state_q``
     - -503.4 ps
   * - wear leveling
     - the allocator's re-placement state to ``g_wear.u_wear.evt_valid_q``
     - -394.3 ps
   * - intake
     - the intake's map request register through the map update engine's grant back to the command table's states
     - -300.8 ps
   * - registers
     - APB address port (444 ps of input delay) to the exception queue (``u_regs.u_exc_queue.entry_q``)
     - -259.2 ps
   * - system-op arbiter
     - rebuild's footer read request to ``u_sysop_arb.ckpt_flight_q``
     - -224.3 ps
   * - victim selector
     - the info RAM's bypass register to the close-order RAM's read enable
     - -174.5 ps
   * - refresh
     - the read-count RAM's bypass register to ``g_refresh.u_refresh.u_requests.count_q``
     - -92.1 ps

The validity tracker now meets the placed view (+30.9 ps), and the map write stage's path is no longer the map's
worst. The intake's port path of an earlier run (-591.7 ps) is not among the intake's worst paths in this one, as the
placement, which does not place the pins, moves between runs. The
map request path from the intake runs through two units that are timed here: a register between the intake's lanes
and the map update engine's arbitration would cut it, at one cycle more per host map op, which has not been tried.
The synthesis estimate's latest path runs from the journal's head register (``u_journal.head_q``) to the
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

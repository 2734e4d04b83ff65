Synthesis and timing
====================

The whole design is synthesized at the slow corner of ASAP7 (RVT cells, SS libraries) with the RAM wrappers built
from the platform's fakeram and fakeregfile macros (``HSW_ASAP7_MACROS``), and the netlist is then timed by the
layout tool's timing engine. The clock is 2,222 ps (450 MHz). Nothing has been placed and routed yet, so every figure
here comes from a netlist and at most a rough placement.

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

Results by unit
---------------

All figures come from one run each of ``make synth``, ``make sta`` and ``make synth-units`` on the RTL committed
with this document. Slack is the worst setup slack of any path ending in the unit, in picoseconds.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - cells without macros
     - registers
     - macros
     - slack without wires
     - slack placed
     - failing endpoints placed
   * - AXI mux (``u_axi_mux``)
     - ``hsw_axi_mux``
     - 4,903
     - 1,272
     - 0
     - +1071.9
     - -39.0
     - 2
   * - intake (``u_intake``)
     - ``hsw_cmd_intake``
     - 91,624
     - 20,089
     - 0
     - +350.5
     - +1.7
     - 0
   * - flash scheduler (``u_sched``)
     - ``hsw_flash_sched``
     - 149,914
     - 29,222
     - 40
     - +273.3
     - -708.9
     - 5,336
   * - format (``u_format``)
     - ``hsw_format``
     - 1,222
     - 236
     - 0
     - +372.0
     - +122.8
     - 0
   * - GC engine (``u_gc``)
     - ``hsw_gc_engine``
     - 31,272
     - 8,119
     - 10
     - +508.9
     - -210.4
     - 41
   * - map update and cache (``u_map``)
     - ``hsw_map_update``
     - 107,835
     - 22,332
     - 26
     - +259.9
     - -1324.2
     - 6,992
   * - registers (``u_regs``)
     - ``hsw_regs``
     - 9,907
     - 2,355
     - 0
     - +360.0
     - -134.7
     - 486
   * - superblock manager (``u_sbm``)
     - ``hsw_sb_manager``
     - 19,203
     - 4,879
     - 64
     - +378.6
     - -102.7
     - 8
   * - validity tracker (``u_valid``)
     - ``hsw_valid_tracker``
     - 50,566
     - 11,690
     - 81
     - +311.2
     - -72.1
     - 22
   * - victim selector (``u_victim``)
     - ``hsw_victim_select``
     - 22,092
     - 3,733
     - 162
     - +226.5
     - -236.6
     - 58
   * - watermarks (``u_wm``)
     - ``hsw_wm_ctrl``
     - 1,282
     - 185
     - 0
     - +320.0
     - +172.4
     - 0
   * - write allocator (``u_alloc``)
     - ``hsw_write_alloc``
     - 162,544
     - 31,596
     - 203
     - +487.9
     - -672.3
     - 7,403
   * - top-level glue
     - ``hsw_ftl_top``
     - 360
     - 0
     - 0
     -
     -
     -
   * - total
     -
     - 652,724
     - 135,708
     - 586
     - +226.5
     - -1324.2
     - 20,348

The whole netlist of ``make synth`` has 649,998 cells, counting the 586 RAM macros, and 135,506 of them are registers.
Synthesis's own estimate, which includes wires, a clock tree and port buffers, meets the clock with 13 ps to spare.
The written view misses by 4,886.1 ps. Hold slack is +20.4 ps in the buffered view with an ideal clock, which says
nothing yet about hold after clock tree synthesis.

Paths fixed in the RTL
----------------------

Each fix below keeps the cycle behaviour, except the trim issue, which gains one cycle of latency. The slack
figures before a fix come from the ``make sta`` runs made on the way, each on the netlist of its time.

.. list-table::
   :header-rows: 1

   * - unit and module
     - path before
     - fix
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
   * - validity tracker, ``hsw_valid_bitmap``
     - the P1 match encoded to a slot and decoded again ahead of the victim round robin and the 64-way tag select
       (the unit's worst path without wires, +237 ps, and -59 ps placed)
     - the slot is masked straight from the one-hot match, after which the path is no longer the unit's worst
       without wires
   * - intake, ``hsw_cmd_intake``
     - trim select index through the 64-way select of the range and a 32-bit subtract to the trim request
       (-232 ps placed)
     - the selected range is registered first and the count is formed in the next cycle
   * - common, ``hsw_fifo``
     - no timing change: the write index of the RAM form's output buffer could pass its two entries
     - one index bit, and an assertion that the slot is in range

Paths still missing
-------------------

These are the worst paths of the other units after the rough placement, with the slack of ``make sta``'s placed
view. None has been changed yet.

.. list-table::
   :header-rows: 1

   * - unit and module
     - worst path (start to end)
     - slack placed
   * - map cache, ``hsw_map_cache``
     - third pipeline stage op register (``s3_op_q``) to the address of a data RAM bank macro
     - -1,324.2 ps
   * - scheduler, ``hsw_flash_sched`` with ``hsw_sched_channel``
     - a channel's status FIFO through the channel's status decode to the erase completion register of the top
     - -708.9 ps
   * - write allocator, ``hsw_write_alloc``
     - a stream bank's issue pointer to the program request register (``prog_q``)
     - -672.3 ps
   * - victim selector, ``hsw_victim_select``
     - the close-sequence RAM's output row select (in ``hsw_ram_1r1w``) through the age subtraction to
       ``age_lo_q``
     - -236.6 ps
   * - GC, ``hsw_gc_scan``
     - the chunk FIFO's head through the scan's pop decision back to the FIFO's read pointer
     - -210.4 ps
   * - registers, ``hsw_regs``
     - APB select to the exception queue (``exc_q``), with 444 ps of input delay
     - -134.7 ps
   * - superblock manager, ``hsw_sb_manager``
     - request register (``req_q``) back to itself
     - -102.7 ps
   * - AXI mux, ``hsw_axi_mux``
     - write-order FIFO pointer to the W slice
     - -39.0 ps

Three more paths are known. The bitmap cache's victim choice in ``hsw_valid_bitmap`` still misses by
72.1 ps in the placed view, now through the round robin over 64 slots and the 64-way tag select behind it. It would
have to be chosen two cycles ahead, with the slots touched in between masked again. The synthesis estimate's latest
path (13 ps to spare) runs from the inner product register of ``hsw_victim_mul`` to the 16 x 16 limb products of
the score multiplier, and the RAM wrapper's select over 32 macro rows is the first part of the victim selector's path
above. Either fix adds a cycle of latency that ``hsw_victim_select`` would have to absorb.

Registers and RAMs
------------------

Arrays of more than 4,096 bits sit in RAM wrappers (``hsw_ram_sp``, ``hsw_ram_1r1w``), and ``hsw_fifo`` keeps a FIFO
of more than 4,096 bits in a 1R1W RAM. The largest arrays still in flops are listed below, one row per instance, from
the register names of the flat netlist.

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
   * - ``u_valid.u_dram.wb_data_q``, ``u_map.u_cache.u_banks.wbuf_data_q``, ``u_map.u_cache.age_q``,
       ``u_intake.lba_q``, ``last_q``, ``ppa_q``, ``handle_q``
     - 2,048 each
     - under the limit

No array in flops is above 4,096 bits, so nothing moved into a RAM wrapper. The registers are spread over many
smaller arrays. The map cache holds about 21,600 register bits, each of the write allocator's three stream banks about
7,900, the scheduler's host-read pool 5,400 and each of its eight channels about 2,900.

Array indexes past the end
--------------------------

Synthesis warns where an index has enough bits to pass the end of an array whose size is not a power of two, once per
array. It prints at most 20 such warnings per run, so the full list was taken from the synthesis tool's lint on each
unit module. There are 28 arrays, in the write allocator, the map and the scheduler's top.

.. list-table::
   :header-rows: 1

   * - file
     - arrays read (array size)
   * - ``rtl/alloc/hsw_write_alloc.sv``
     - ``stg_planes``, ``stg_pad_rank``, ``rel_programmed``, ``rel_released``, ``rel_pinned``, ``rel_planes``,
       ``rel_pad_rank``, ``issue_valid``, ``issue_local``, ``issue_planes``, ``issue_block``, ``issue_page``,
       ``cpl_block``, ``cpl_page``, ``cpl_planes``, ``cpl_pad_rank``, ``close_sb``, ``close_seq`` (3 streams)
   * - ``rtl/alloc/hsw_alloc_sb_open.sv``
     - ``pages_i`` (11 bits)
   * - ``rtl/map/hsw_map_cache.sv``
     - ``mshr_line_q``, ``mshr_way_q`` (48 MSHRs)
   * - ``rtl/map/hsw_map_waiters.sv``
     - ``head_q``, ``nonempty_q``, ``replay_count_q`` (48 MSHRs)
   * - ``rtl/map/hsw_map_update.sv``
     - ``eligible`` (3 sources)
   * - ``rtl/sched/hsw_flash_sched.sv``
     - ``source_valid``, ``source_channel``, ``source_op`` (3 sources)

The intake, the validity tracker's DRAM port and bitmap cache, the FIFO, the RAM wrappers, the scheduler's channel
and read pool and the victim multiplier have none. The lint's case list found one write in ``hsw_fifo`` whose index could pass the end of
the two-entry output buffer, which is now one bit wide with an assertion on the slot.

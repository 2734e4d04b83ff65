Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only the requirements and the
plan. They worked concrete cases through it and reported faults they could show. A second reading of the plan added
the cases R17 to R22. The plan was fixed as the table says. The last column names the test or run that covers each
row, or says that it does not exist yet. Test names refer to ``dv/tests.txt`` and ``dv/unit/*/tests.txt``, run by
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A read right after a write finds the new PPA, but the staging copy of the commit record lags or the staging
       index aliases an older die-page, so the read returns erased NAND or another LBA's buffer
     - high
     - staging and record places reserved before issue, handle written into the staging entry in the commit cycle,
       full die-page address in every entry
     - ``buffered_read``, ``random_mix``
   * - R2
     - A checkpoint copies a map entry that GC moved after the checkpoint began, to a die-page not yet programmed. A
       power cut after the anchor leaves the entry pointing at erased flash
     - high
     - ``C_end`` noted after cleaning, record and anchor programmed once all streams are durable to ``C_end``
     - ``checkpoint`` unit bench, ``ckpt_traffic``, ``power_anchor_before``, ``power_anchor_after``
   * - R3
     - A trim spanning a checkpoint is skipped at replay because its sequence is below ``C`` while half its range was
       copied still mapped
     - high
     - one sequence per trim taken at walk start, ``C`` lowered below the oldest walking trim
     - ``power_trim_ckpt``, ``trim_large``
   * - R4
     - A superblock that opens before ``C`` and closes after it is judged closed from a table copied later, and rebuild
       skips it
     - high
     - open and close sequence per superblock, replay when either is above ``C``
     - ``power_sb_across_c`` (a known failure: rebuild returns an older version)
   * - R5
     - A footer or a padded die-page completes before an earlier die-page on a busy die, and rebuild trusts the footer
       or stops at the first erased die-page
     - high
     - footer programmed after every data die-page completed, rebuild scans each die and plane to its own first
       erased page
     - ``power_skew_footer``, ``power_skew_fua``, ``power_footer_gap``, footer order checked by the die model in every test
   * - R6
     - A GC buffer named by a BUFFER_HIT returns to the pool and is refilled before the front end has copied it
     - high
     - pins on GC buffers too, held until the front end's copy-done (see R20)
     - ``gc_buffer_hit``
   * - R7
     - A superblock is erased while a host read that got one of its PPAs still waits on its die
     - high
     - erase waits until no in-flight host read holds an address in the superblock
     - ``erase_waits_read``
   * - R8
     - A failed CAS gives the GC engine no answer and its relocation slot never frees
     - medium
     - every op answers its issuer, a CAS answers landed or discarded
     - ``gc_overwrite_race``, ``map_unit_cas``
   * - R9
     - The credit meter lags and the pool drifts into urgent mode during the change from 28% to 7% OP
     - high
     - credits from each victim's own valid count, proportional term on the free count, pads and system stream
       charged to the host
     - ``flat_28``, ``flat_7``, ``flat_28_to_7`` (known failures: the pool reaches the reserve, and the drop run's windows fall to 0.31 of the mean)
   * - R10
     - A 32-bit sequence wraps and an old footer looks newer than ``C``
     - high
     - 64-bit sequence everywhere with plain compares
     - ``power_seq_high`` (a known failure)
   * - R11
     - A plane fails partway through a stripe with later die-pages of that die already bound, and those units are
       never re-placed, so flushes hang
     - high
     - re-place every bound unprogrammed unit of the failed block, void their footer entries, journal the drop page
     - built: the next page of the die is programmed without the failed plane and its units there are re-placed too, the plane leaves the superblock two pages above the failure, and that page is journaled. ``alloc_program_fail`` and ``alloc_sys_units`` pass; ``program_fail_stripe`` and ``fail_later_pages`` are known failures in the flash model's footer checks (``dv/known_failures.txt``)
   * - R12
     - The journal and checkpoints take superblocks from the pool, and at the reserve no erase can pass its barrier
     - high
     - system stream counted in the watermarks, urgent leaves room for the GC write point and one checkpoint
     - system stream built and held as ``WM_SPAN.SYS_ROOM``; ``trim_urgent``. Small pools still stall (``urgent_reads``, ``uncorrectable_read`` are known failures)
   * - R13
     - Random bitmap clears miss a blocking bitmap cache, the record queue fills and commit stalls past the hit
       latency
     - high
     - record places reserved before issue, non-blocking bitmap cache with 32 misses, increments in flops
     - hit-latency assertion in every test, ``map_throughput``
   * - R14
     - The map budget left out relocation CAS misses, so 64 commands in flight cannot reach one per 8 cycles
     - high
     - 48 MSHRs, 32 fills outstanding, data RAM banked by way, throughput run at 28% OP with fast dies
     - ``map_throughput`` (reports MSHR peak)
   * - R15
     - A host read waits for an op-table entry and then enters behind a second GC program
     - high
     - a host-read pool outside the op table
     - ``read_latency_gc``, ``sched_random`` unit bench
   * - R16
     - One staging entry per stream and die deadlocks a program failure, and aliases on one die
     - high
     - two entries per stream and die, failed units to a re-placement buffer
     - ``one_die_buffered``, ``alloc_program_fail``, ``fail_one_die`` (program failures with one die in use at the top level); the re-placement buffer holds 32 units, because a failed die-page's units wait there until the whole die-page is captured. The ``fail_*`` tests are known failures in the flash model's footer checks
   * - R17
     - GC sets an LBA uncorrectable by CAS, nothing durable records it, the unit is reused, and rebuild replays the old
       map entry onto another LBA's data
     - high
     - journal record ``{lba, seq, uncorrectable}`` counted in the all-streams watermark and replayed as a SET
     - journal record and replay built; ``power_gc_uncorr`` (a known failure)
   * - R18
     - ``C_end`` is noted before the map pages are programmed, a later eviction writes a newer unprogrammed PPA into
       the checkpoint
     - high
     - note ``C_end`` after the last map page is programmed
     - ``checkpoint`` unit bench
   * - R19
     - A re-placement CAS is discarded by a newer write, and the failed slot either never counts as durable (flush
       hangs) or counts too early (flushed data lost)
     - high
     - the failed slot counts once the superseding write or trim is programmed or journaled
     - ``fail_overwrite_trim`` (a known failure); the failure logic holds both watermarks until the superseding update is durable
   * - R20
     - A GC buffer answered BUFFER_HIT is refilled while the front end still copies it, because the pin ended when the
       completion left
     - high
     - copy-done port from the front end, pin held until it arrives
     - ``gc_buffer_hit``
   * - R21
     - Steady host reads to one die keep its program from ever issuing, so flush and GC hang
     - high
     - after 64 consecutive host reads on a die with other work waiting, the oldest waiting op goes next
     - ``read_no_starve``, ``sched_random`` unit bench
   * - R22
     - Writes waiting for credit fill the command table and the port, and reads and trims behind them wait for GC
     - high
     - write credits exported to the front end, at most 56 outstanding, eight entries kept for other commands, and
       separate read and write lanes from the intake to the map, so a write waiting for a slot does not hold reads
     - ``urgent_reads``, ``urgent_reads_deep``

Durability review
-----------------

The chapter ``durability.rst`` was reviewed later in the same way, by a reviewer who got only the requirements,
``durability.rst``, ``architecture.rst`` and ``interface.rst``, and read no RTL or test. The reviewer ran nothing.
Every case below was worked from the text of the plan. Where the fix column says "open", the plan and the design are
unchanged and the README lists the case among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A superblock opened after ``C`` is erased before the next checkpoint. A stream's chain of previous-superblock
       links stops there, so older superblocks of the stream are not replayed and a flushed write reads an older
       version
     - high
     - rebuild orders every replayed superblock with a header, in segments where a link ends at a superblock that
       is not replayed
     - ``power_rebuild_cut``, ``power_seq_high``, ``power_random_gc``
   * - D2
     - With periodic checkpoints off (the reset value), more than 63 superblocks open after the last ``C`` and
       rebuild fails with info 3, so firmware must format
     - high
     - the checkpoint engine starts a checkpoint by itself after 32 superblock grants since the last ``C``
     - ``ckpt_grant_bound`` (74 superblocks written after format with periodic checkpoints off), ``checkpoint``

       Top-level test: ``power_many_superblocks``
   * - D3
     - A cut during rebuild's own checkpoint leaves a new system superblock with no previous link at the head of the
       system chain, and the older journal superblocks are cut off
     - high
     - the segment order of D1
     - ``power_rebuild_cut`` cuts at a drawn point of rebuild; no test places the cut inside rebuild's checkpoint
   * - D4
     - A plane retired after a program failure keeps page 0 of an earlier life of its superblock, and the header scan
       can take that stale header, so the current life is not replayed
     - high
     - rebuild keeps the header with the highest open sequence, with its link, stream and erase count
     - ``rebuild_unit`` (a plane of superblock 33 on every die with an older life's header, read after the current
       one)

       Top-level test: ``power_stale_header``
   * - D5
     - A failed anchor program followed by a cut on the next page makes rebuild hand out a torn page as the next
       anchor page (programmed twice), and the read-back of a failed program is not specified, so the anchor scan
       can stop below a newer anchor
     - high
     - a failed program reads back torn. Rebuild reads every page of both anchor superblocks, and the next anchor
       page is one above the highest page whose anchor unit reads as an anchor or torn
     - ``rebuild_unit`` (a torn anchor unit two pages above the newest anchor, past an erased page, on another die)

       Top-level test: ``power_anchor_fail``
   * - D6
     - A block of an anchor superblock that fails every program is never retired, so the checkpoint engine erases it
       and starts over without end
     - high
     - a failed anchor program or erase marks its plane in the superblock's bad-block row, the next attempt takes the
       next good plane or die, and a superblock with no good plane left raises exception 10 and is not used again
     - ``checkpoint`` (random anchor program and erase failures, one superblock lost, then both),
       ``anchor_fail_cut`` (anchor program failures at the dies, rows checked, three cuts),
       ``ckpt_anchor_plane_dead``. ``power_anchor_fail`` still fails, because the mark is lost in a cut before the
       next checkpoint copies it

       Top-level tests: ``ckpt_anchor_plane_dead``, ``power_anchor_fail``
   * - D7
     - JOURNAL_UNITS resets to 0 and format accepts it, so trims are not durable and a flushed trim comes back as data
     - medium
     - JOURNAL_UNITS resets to 32, and FORMAT and REBUILD_CTRL.START refuse 0 with the configuration error
     - ``regs_map``, ``regs_map_seed3``

       Top-level test: ``format_journal_units``
   * - D8
     - The checkpoint record leaves out the superblock that holds the record, so read as written, map-table units
       in that superblock are never found
     - medium
     - the engine already lists every superblock in which a part unit completed, the record's own included, and the
       chapter said otherwise. The text now says what the engine does
     - ``checkpoint`` (the record's list compared with the superblocks of every part unit that completed)

       Top-level test: ``power_record_parts``
   * - D9
     - Rebuild checks the checkpoint's parts by counting units that read OK, so a duplicate left by a failed program
       can hide a missing map unit
     - high
     - rebuild keeps a presence byte per part index in its scratch and fails with info 2 when any byte is still zero
     - ``rebuild_unit`` (a second copy of superblock-table unit 16 in place of unit 17), ``power_ckpt_duplicate``
   * - D10
     - A superblock erased after the checkpoint and free at the cut comes back with the checkpoint's older erase count
     - low
     - rebuild loads a free superblock with the table image's erase count plus one, so a count can be one too high.
       It is still too low after two or more erases since the checkpoint (README, Power loss)
     - ``rebuild_unit`` (the load of every free superblock), ``power_erase_counts``
   * - D11
     - The order of erases during format is not specified. If the anchors are erased last, a cut during format lets
       rebuild load the old map over erased blocks
     - medium
     - format erases the anchor superblocks first and waits for those erases before it reads the next row
     - ``format_cut_anchor`` (a flash-port monitor checks the order, then a cut in the second format must give
       info 1). On its seed the order already held before the change

       Top-level test: ``power_format_cut_mid``
   * - D12
     - REBUILD_CTRL.START written while the block is ready and running traffic has no specified outcome
     - medium
     - START is ignored while STATUS.READY is 1, and REBUILD_STATUS keeps its value
     - ``regs_map``, ``regs_map_seed3``

       Top-level test: ``rebuild_start_ready``
   * - D13
     - A SEQ_INIT near 2^64 lets the sequence wrap to 0, which stands for none
     - low
     - FORMAT refuses SEQ_INIT at or above 2^63 with the configuration error
     - ``regs_map``, ``regs_map_seed3``

       Top-level test: ``format_seq_init_high``

Wear and free-pool review
-------------------------

The rows WV1 to WV10 come from a review of the free-pool, victim-choice and wear changes, by a reviewer who got only
the requirements and the changed sections of ``architecture.rst`` and ``interface.rst``. Each case was then checked
against the RTL of ``rtl/sb`` and ``rtl/wear`` and against the whole specification. Where the fix column says "open",
the design is unchanged and the case stands among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix or the reason for none
     - covered by
   * - WV1
     - A rebuild of a drive whose counts all lie between 1000 and 1003. The wear histogram's minimum restarted at 0,
       every loaded count landed in the top bin, and after rebuild the minimum climbed only to 63, a spread of 940
     - high
     - fault of the design, fixed. The histogram is indexed by the low six bits of the count, the first superblock
       that rebuild adds sets the minimum, and a lower one moves it down without moving a bin
     - ``wear_unit`` (a rebuild with every count from 1000 up, which read a minimum of 63 before the fix),
       ``power_erase_counts_worn``
   * - WV2
     - A superblock at the minimum loses its last good block in an erase. The histogram had no removal, so its count
       held the minimum for good and forcing never stopped
     - high
     - fault of the design, fixed. The return event of a superblock left with no good block is flagged, and the
       histogram takes it out. A failed erase alone retires only the failed blocks and adds one to the count, which
       the interface now states. Rebuild already left retired superblocks out. The highest count is not lowered
     - ``wear_unit`` (the superblock at the lowest count leaves use, and the minimum must follow the rest). No
       top-level test
   * - WV3
     - A drive that only reads, FORCE_GAP 1. After one refresh victim the next waits for an ordinary victim, which
       never comes because GC never starts. The same in urgent mode with only full superblocks closed
     - high
     - fault of the design, fixed. A refresh victim does not wait for the gap while GC does not run or every closed
       superblock is in the full bucket. The new-maximum pause gates only the wear request, which both chapters now
       say
     - ``victim_select`` (four refresh requests in a row with GC idle and FORCE_GAP 1, the second was never taken
       before the fix), ``refresh``
   * - WV4
     - Free superblocks at 12 and 80, then one freed at 11. The base moves to 11, whose list is the top list that
       already holds the one at 80, so 80 is granted first. WEAR_SPREAD of 62 or 63 allows a spread outside the
       64-count window
     - high
     - fault of the design, open. Counts that span more than 63 share lists, and no small change keeps their order.
       The interface now says that the order is free past that span, and that the exact minimum and the limit of
       WEAR_SPREAD + 2 need WEAR_SPREAD of 61 or below. The build without ``WearLevelEn`` has no bound on the span
     - ``free_pool_wide`` (fails, known failure)
   * - WV5
     - A system superblock at the minimum that is not among the tracked system grants, after a rebuild or while the
       stream holds more superblocks than are tracked. Only the stall rule reaches it, after as many rounds as there
       are superblocks, and the spread passes WEAR_SPREAD + 2. The chapters named two and four tracked grants
     - high
     - fault of the design, open. The RTL tracks four grants, and both chapters now say four. The interface now says
       that the limit does not hold in this case. Tracking every superblock the stream holds, and restoring them at
       rebuild, is not built
     - no test
   * - WV6
     - Free superblocks at 12 and 60, the one at 12 granted, then 100 freed while the base still climbs from 12. It
       joins the top list, which stands for 76 once the base reaches 60, and is granted before one freed at 80
     - medium
     - fault of the design, fixed. Pushes wait while the base climbs, at most 63 cycles. The same bench found that
       the first push into an empty pool was placed against the base left from before and could join the wrong
       list. It is now placed by its own count
     - ``free_pool`` (the case above, which failed before the fix, and 20,000 random pushes and grants on each of
       three seeds)
   * - WV7
     - FORCE_GAP 4 in urgent mode. The architecture could be read as F O F O F and the interface as F O O O O F
     - medium
     - fault of the document only. The selector needs ``max(FORCE_GAP, 1)`` ordinary victims in urgent mode. Both
       chapters now give that rule with this example
     - no test checks the gap in urgent mode (``victim_select`` runs outside it)
   * - WV8
     - S = 256 gives *k* = 3 and ``S >> k`` = 32, a bucket that does not exist, so the full bucket is unclear
     - medium
     - fault of the document only. The selector excludes ``min(31, S >> k)``, bucket 31 here (counts 248 to 256),
       which frees at most S/32. The interface now gives that form and this example
     - no test with S a power of two (the unit bench has S = 4,080)
   * - WV9
     - FORCE_GAP 0 with a tracked system grant at the minimum asks for a checkpoint at every erase. The text does not
       say whether requests queue
     - medium
     - fault of the document for the queue. The checkpoint engine keeps one pending flag for all request sources, so
       requests never queue, which both chapters now say. Checkpoints can still run back to back, at most one per
       round, while a system superblock sits at the minimum. That cost has not been measured, and no limit of one
       per CKPT_SB superblocks erased is built, so it is open
     - no test
   * - WV10
     - Refresh requests pending at every forced slot. Refresh always went first, so no wear victim was ever picked
     - low
     - fault of the design, fixed. When both ask in one slot they take turns, refresh first unless the last forced
       victim was a refresh victim
     - ``victim_select`` (refresh and wear asking in eight forced slots in a row, where wear took none before the
       fix)

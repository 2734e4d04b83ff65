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
     - system stream built and held as ``WM_SPAN.SYS_ROOM``. The superblock manager keeps one superblock above the reserve that only a waiting erase record may take, GC and cold stop one above it and the host and the system stream two above it, so only failure handling takes the reserve. ``trim_urgent``, ``urgent_idle_exit``, ``urgent_idle_exit_small`` and the ``reserve_soak_*`` lines pass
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
     - journal record and replay built; ``power_gc_uncorr``, ``power_gc_uncorr_ckpt_first``,
       ``power_gc_uncorr_ckpt_second``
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
     - first a checkpoint started by the engine after 32 superblock grants, which cost about 12% more programs on a
       full-size drive; now rebuild replays any number of superblocks through four reused image areas per stream,
       and that checkpoint is gone (rows RB1 to RB14 review the new scheme)
     - ``power_many_superblocks_small``, ``power_many_superblocks``, ``power_many_superblocks_large`` (up to 129
       superblocks replayed with no checkpoint since format), ``power_replay_one_die``, ``rebuild_unit``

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

       Top-level tests: ``power_anchor_fail``, ``power_anchor_series`` (twelve cuts during anchor programs)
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
     - ``format_journal_units``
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
     - every erase of a victim or a released superblock is journaled with its new count, and the erase waits until
       that record is programmed. Rebuild folds the counts of erase records above ``C`` into the loaded table image,
       and a superblock with a header takes the header's count. A superblock torn at the cut is loaded for erase one
       higher, without a record, so repeated cuts that tear it again can leave it ahead of its dies
     - ``rebuild_unit`` (erase records above and at ``C``, the load of every free superblock),
       ``power_erase_counts``, ``power_erase_counts_exact`` (exact counts after two erases since the checkpoint)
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
     - ``rebuild_start_ready``
   * - D13
     - A SEQ_INIT near 2^64 lets the sequence wrap to 0, which stands for none
     - low
     - FORMAT refuses SEQ_INIT at or above 2^63 with the configuration error
     - ``format_seq_init_high``

Rebuild and format drain review
-------------------------------

Two more chapters were reviewed in the same way, each by a reviewer who got only the requirements and that
chapter: the durability chapter as redesigned for rebuild through reused image areas (rows RB1 to RB14), and the
reset and "Formatting again" sections of ``interface.rst`` (rows FM1 to FM17). Each case was then worked against
the whole specification and the RTL. A row marked "not a fault" names what answers it. A row marked "open" keeps
its fault in the design, and the README lists it among the known issues with its failing test. The RB tests run
on the rebuild of this tree, whose journal reader, chain order and placement are those of the redesign.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - RB1
     - A plane fails a program after ``C``, GC erases the superblock and it closes its next life whole with a
       footer, then a flush and a cut come with no checkpoint between. The footer step and the stream reader take
       the checkpoint's bad-block word, and the fold of the retirement record runs beside them, so the footer's
       entries can get the PPAs of a plane the life did not use
     - high
     - open. Proposed: fold every retirement record above ``C`` before step 5, or keep the good-plane mask of the
       life in its footer and scan on a mismatch
     - ``review_footer_retired_plane`` (program failure) and ``review_footer_erase_fail`` (erase failure) make the
       case and pass. In both the superblock was granted again long after its retirement record, so the fold had
       landed before the reader fetched the row. No test forces the race
   * - RB2
     - A journal die-page fails on its lowest plane. Its units are programmed again behind units of its later
       planes that hold newer records, the journal source of the merge is out of order, and a trim replayed late
       unmaps a later write
     - high
     - fixed. The journal reader (``hsw_rebuild_journal``) reads up to 32 units ahead into slots of their own and
       replays the one with the lowest spare sequence, so a retried unit, which at most 31 others overtake, is
       replayed in order. Stopping new units on the write side would not help, because the units on the die-page's
       other planes are programmed in the same operation as the failed one
     - ``review_journal_retry`` passes (it failed before with 512 LBAs reading UNMAPPED)
   * - RB3
     - A relocation that has its sequence but lands after the checkpoint's clean is in neither the copy nor the
       replay
     - none
     - not a fault. A relocation's CAS commits in the map pipeline, taking its sequence and slot, before its die-page
       is programmed (``architecture.rst``, GC relocation), so every change at or below ``C`` is in a line that is
       dirty when the clean starts. The durability chapter does not say so (wording proposed to the integrator)
     - no directed test. ``power_random_gc`` and ``power_rebuild_cut`` cut during GC with checkpoints running
   * - RB4
     - A trim walking across two checkpoint starts gives both the same ``C``. The later, unfinished checkpoint
       programs a map unit into a superblock listed by the earlier one, and rebuild takes it as a part of the
       anchored checkpoint
     - high
     - fixed. A part unit's spare ``lba`` holds the low 10 bits of its checkpoint's generation above a 22-bit index,
       and step 2 and the presence check take only units with the anchor's bits
     - ``review_ckpt_same_c`` passes (it failed before with LBA 5 mapped to an erased unit). ``rebuild_unit`` adds a
       later checkpoint's map units with the same ``C`` and checks the loaded map
   * - RB5
     - An image or a journal unit is read from DRAM before the writes that built it have been answered
     - none
     - not a fault. A channel controller writes a unit to DRAM before its status beat (``interface.rst``,
       Flash-operation ports), and the scan counts its own writes until their B responses before it reports done
       (``hsw_rebuild_image``). The chapter does not say so (wording proposed)
     - no directed test
   * - RB6
     - A stream reader with a full buffer stalls the shared R channel, and the merge deadlocks
     - none
     - not a fault. A reader asks for a burst only when its buffer has room for every beat in flight
       (``hsw_rebuild_stream``), and R is never stalled inside the block. The chapter does not say so (wording
       proposed)
     - no directed test
   * - RB7
     - Two superblocks with the same open sequence tie in a later segment pass, and the older one is replayed last
     - none
     - not a fault. The tie rule (the one that links to the other heads) is applied in every pass
       (``hsw_rebuild_order``). The chapter states it for the first pass only (wording proposed)
     - no directed test
   * - RB8
     - Superblock 4,095 equals the 0xFFF end of a link, so a chain through it stops early
     - none
     - not a fault. Superblock 4,095 never holds data (``interface.rst``, Geometry and addresses), so it is never on
       a chain
     - none needed
   * - RB9
     - A superblock of more than 2^20 units overflows its 16 MiB image area
     - none
     - not a fault. GEO_PAGES is at most 1,024 and a superblock spans at most 64 dies of 16 units a page, which is
       2^20 units, the 20-bit offset of a PPA. The chapter should state the bound (wording proposed)
     - none needed
   * - RB10
     - Whole-range trims or GC, refresh and wear moves without host writes start no checkpoint, so
       CKPT_INTERVAL does not bound rebuild time as the chapter says
     - figure
     - document fault. CKPT_INTERVAL counts host write units only, so it bounds the host writes replayed and
       nothing else (wording proposed)
     - none
   * - RB11
     - The per-superblock rebuild time is fitted over runs that also change GEO_BLOCKS and LBA_COUNT
     - figure
     - document fault. The measured points stand, the fit does not predict a fixed geometry (wording proposed). No
       run at a fixed geometry was made here
     - none
   * - RB12
     - A free superblock's erase count is loaded one above the table image at every rebuild, so it grows with each
       power cycle without any erase
     - low
     - fault of the design, fixed with D10. A free superblock is loaded with the folded image's count unchanged,
       since every erase since the checkpoint has an erase record on flash
     - ``review_erase_count_rebuilds`` (every free superblock equal to its dies after each of three cuts, which read
       2 and 3 against 0 before the fix)
   * - RB13
     - A scanned unit reads UNCORRECTABLE with a spare that is not torn
     - none
     - not a fault. The spare has its own code (``interface.rst``, Flash-operation ports), so its LBA and sequence
       are replayed and the LBA reads UNCORRECTABLE like its data. The chapter should say so (wording proposed)
     - no directed test
   * - RB14
     - REBUILD_BASE off a 4 KiB boundary makes every unit read a burst that crosses 4 KiB
     - medium
     - REBUILD_CTRL.START refuses a REBUILD_BASE that is not 4 KiB aligned with the configuration error, and the
       register table says so
     - ``review_rebuild_base``
   * - FM1
     - A write still buffered at the FORMAT keeps a hazard-tracker entry, and a read after the format hits the old
       buffer
     - none
     - not a fault. The tracker holds commands in flight only, which step 1 empties, and a read finds buffered
       data through the map and staging, which format rebuilds. "Formatting again" now says so
     - ``review_format_buffered`` (40 writes buffered at the FORMAT read UNMAPPED after it)
   * - FM2
     - A failed anchor program leaves older anchors on a plane that the bad-block row then marks bad. Format does
       not erase that block, its generation starts again at 1, and a rebuild after a later cut loads the old
       checkpoint
     - high
     - fixed. Generations count on through a format from the highest one known (ANCHOR_GEN, or the highest anchor a
       failed rebuild read), kept through the datapath reset by the format sequencer. Erasing the marked planes was
       not taken, since a program or erase of a failed block is not allowed. After a reset firmware starts a rebuild
       before it formats a drive that may hold anchors (power-on sequence)
     - ``review_format_anchor`` passes (it failed before, loading generation 2 of the old drive).
       ``review_format_after_failed_rebuild`` covers a format after a failed rebuild, and it fails when the
       generation a failed rebuild read is not kept. ``checkpoint`` formats with a kept generation of 7 and checks
       that the first anchor is 8
   * - FM3
     - An AXI burst half sent at step 2 is withdrawn or cut by the reset, or orphan W beats meet the next AW
     - none
     - not a fault. The hold keeps every request already shown, a granted burst is sent whole (W may go ahead of
       AW), and the reset waits until no AW, W or AR is valid and every AW and AR is answered. "Formatting again"
       now says so
     - ``format_in_flight``, ``review_format_buffered``
   * - FM4
     - A BUF_RELEASE can leave after firmware has taken its buffer back, so the front end frees it twice
     - medium
     - the datapath reset now waits until no release is queued in the allocator or shown at the completion port.
       No release of the old drive leaves after step 3, and firmware takes back what it still holds when
       FORMAT_BUSY falls
     - ``review_format_buffered``, ``review_format_release`` (completion backpressure). Both passed before the
       change as well, so no failing run was seen
   * - FM5
     - A release shown at the completion port at step 3 loses its valid without a handshake, or leaves after the
       format
     - medium
     - fixed with FM4 (assertion ``NoReleaseAtReset`` in ``hsw_format_ctrl``)
     - as FM4
   * - FM6
     - An erase suspended for a host read has no status in step 2
     - none
     - not a fault. The channel controller resumes the erase by itself, so it ends with its status. The flash-port
       section now says so
     - no test of a format during a suspended erase
   * - FM7
     - ``rst_ni`` with bursts and flash operations outstanding lets stale answers meet new requests
     - medium
     - document fault. The integrator must reset the AXI slave side and the channel controllers with ``rst_ni``,
       which "Clock, reset and parameters" now says
     - ``reset_mid_traffic`` (the testbench's models are reset with the block)
   * - FM8
     - A front end that never sends a copy-done or never takes a completion keeps the drain waiting
     - none
     - not a fault. Both are front-end rules of the ports, and ``rst_ni`` is the way out. No abort is added.
       "Formatting again" now says so
     - none
   * - FM9
     - A full exception queue stalls the drain or the format
     - none
     - not a fault. Sources never wait, a full queue drops and counts (``interface.rst``, APB4 slave and
       interrupt). Old entries describe the old drive, which "Formatting again" now says
     - ``stats_exceptions``
   * - FM10
     - A DRAM error response during the format has no outcome
     - none
     - not a fault. It is counted, raises exception 8 and is taken as OKAY (``interface.rst``, DRAM error
       responses), and firmware formats again
     - ``dram_error`` (outside a format)
   * - FM11
     - Credits and ENABLE across a second format are unspecified
     - none
     - document fault. The intake keeps its credit count, the FORMAT write sets ENABLE from its data, and the port
       reopens when READY and ENABLE are both 1. "Formatting again" now says so
     - ``review_format_buffered``, ``format_in_flight``
   * - FM12
     - REBUILD_CTRL.START written during a format
     - none
     - not a fault. START is ignored while a format runs (``durability.rst``, Rebuild). The register table now
       says so too
     - no test of START during a format. ``rebuild_start_ckpt`` checks START during a checkpoint and
       ``rebuild_start_ready`` while ready
   * - FM13
     - A command taken at the port in the cycle of the FORMAT write is not waited for, or waited for forever
     - high
     - the command waited in the intake's port register for a READY that never came, so the drain hung. The intake
       now enters it, and it runs in step 1. "Formatting again" gives the cycle
     - ``review_format_buffered`` (hung at the cycle watchdog before the change)
   * - FM14
     - A program or erase failure whose status arrives in step 2 loses its bad-block row
     - low
     - fixed. The drain lets the superblock manager's DRAM requests pass, and the datapath reset waits until no row
       update is queued or in flight and no retirement waits at the manager. An anchor failure in step 2 still loses
       its row, as after a power cut. "Formatting again" says so
     - ``review_format_drain_fail``
   * - FM15
     - Whether statistics count the events of steps 1 and 2
     - none
     - document fault. They do, from the FORMAT write. "Formatting again" now says so
     - ``review_format_buffered`` (unit counters against the flash model from the FORMAT write)
   * - FM16
     - Whether new GC victims and other background work start in step 1
     - none
     - document fault. The datapath runs as usual in step 1. "Formatting again" now says so
     - ``format_in_flight``
   * - FM17
     - Registers changed during a format, and a FORMAT with an illegal configuration while one runs
     - low
     - document fault. The configuration is checked at the FORMAT write, the drive runs on a copy of the settings
       taken there, so a register written during a format takes effect at the next FORMAT or START, and an ignored
       FORMAT raises nothing and leaves CTRL as it was. The power-on sequence now says so
     - ``format_journal_units`` (a refused FORMAT), ``settings_latch_geometry`` (a FORMAT written during a format)

Validity tracker review
-----------------------

The change that gave the validity tracker 128 record credits and a 32-line write-back buffer was reviewed in the same
way, by a reviewer who got only the requirements and the architecture chapter (the section on record credits and the
bitmap cache, and the tracker's other mentions). The reviewer did not see ``interface.rst``, the RTL or the tests,
and ran nothing. Each case was then checked against the RTL and the whole specification. Most were already handled
by the design and missing only from the chapter, which now describes them. Where the fix column says "open", the
design is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - VT1
     - A line is written back, forwarded back while that write-back waits for its B, changed and written back again.
       The older copy could land last in DRAM, or a later miss could be forwarded the older entry, and a bit update
       is lost
     - high
     - no design fault. Every write-back uses local AXI ID 0, so both writes and their B responses stay in order. A
       forward and every push clear the forward match of older entries of the line, so only the newest entry can
       be forwarded (assertion ``OneWriteBackMatch``). The chapter now states both rules
     - the validity tracker's unit bench, since removed, held W while records ran and made 1 and 19 second
       write-backs of a waiting line on its two seeds, and a copy of the RTL whose pushes cleared no older match
       failed it. At the top level ``OneWriteBackMatch``, ``ClearFindsBitSet`` and ``SetFindsBitClear`` run in every
       test, but no test is sure to make the case. The ID rule itself is not tested
   * - VT2
     - A miss on a line whose eviction is still on its way to the buffer reads the stale DRAM copy. A miss that
       matches a buffer entry whose B frees it in the same cycle forwards another line's data
     - high
     - no design fault. A lookup waits in P0 while the op in P1 may evict its line and while P2 pushes it. Room for
       every op in the pipeline is reserved at issue, so no push can reuse a matched entry before its forward reads
       it. Open: the bitmap cache pipeline has no cycle-by-cycle protocol model, which the requirements ask for
     - tracker bench (its DRAM fails a read of a line whose write-back has no B yet). Phase 5 saw 2 matches per seed
       taken in the cycle the entry's B freed it, with the bitmap right
   * - VT3
     - Bit ops on one line apply out of record order: a secondary miss refills and overwrites an earlier set, a
       clear lands before its set, or back-to-back hits lose an update
     - high
     - no design fault. A miss allocates its slot in P1, so later ops on the line hit the filling slot, and the fill
       merges DRAM data under the mask of written bits. P2 and the counter RAM bypass the last write of the same slot
       or superblock. New assertions ``ClearFindsBitSet`` and ``SetFindsBitClear`` check the old value of every
       update whose line the cache holds
     - ``smoke``, ``random_mix``, ``counts_vs_map``,
       ``map_throughput``, ``dram_error``, ``format_twice``, ``trim_large``, ``power_trim_ckpt``, all with the new
       assertions
   * - VT4
     - A fill returns while its victim is dirty and the write-back buffer is full, so its R beat is dropped or
       ``rready`` falls
     - high
     - no design fault. The victim is chosen and evicted when the miss allocates, into a buffer place reserved at
       issue, and the fill lands in its own slot. Fill data passes a 32-place queue, one place per MSHR (assertion
       ``FillDataNeverFull``)
     - tracker bench phase 5 (buffer full for about 28,000 cycles with fills outstanding)
   * - VT5
     - A forward holds the buffer RAM's read port while it waits for an eviction place, W prefetch never gets the
       port, no B can come back, and the tracker hangs
     - high
     - no design fault. A forward reads the RAM in exactly one cycle, P1, and its eviction place was reserved at
       issue, so it never waits. Each forward uses up one buffer match, so forwards cannot hold the port for long
     - tracker bench phase 5 (W held for 2,500 cycles at a time, with the buffer full, and drained each time)
   * - VT6
     - A bitmap fill or write-back answered SLVERR or DECERR leaves junk or stale bits, and the exception does not
       say which line
     - high
     - no fault against the specification. ``interface.rst`` (DRAM error responses) counts the response, raises
       exception 8 with the AXI ID and goes on, and firmware formats or resets if the tables can't be trusted. The
       ID names the tracker and the MSHR, not the line. The chapter now says so
     - ``dram_error``, ``stats_exceptions``
   * - VT7
     - The chapter does not say when a counter changes relative to its bit, or whether it follows the record or the
       bit transition, so two checkers disagree on when counters equal popcounts
     - medium
     - document fault, fixed in the chapter: counters move by the record when it leaves the queue, bits follow a
       few cycles later, and the DRAM copy matches after the sweep or a clean. The old-value assertions of VT3
       catch a lost or doubled update. The clean port exists, but the top level still holds it low
     - ``counts_vs_map``, the end-of-test popcount check of every test in which GC ran, tracker bench
   * - VT8
     - An UNMAP from the trim walker that finds its entry unmapped leaves no record and never returns its credit
     - medium
     - no design fault. Every op that took a credit and leaves no record, a no-op UNMAP or a discarded CAS, returns
       it in the write stage (``hsw_map_commit``). The chapter now says so
     - ``trim_large``, ``random_mix``. Neither was checked here for trims of more than 128 unmapped entries
   * - VT9
     - Rebuild's recount credits run beside the engine's over one 128-place queue, and a recount set can land after
       a host write's clear of the same unit
     - medium
     - no design fault. The recount starts after rebuild's SETs and map clean, with the command port closed until
       rebuild ends, and the credits go back to rebuild while it runs. Rebuild waits for all 128 before it ends. The
       chapter now describes the recount path
     - ``rebuild_unit``, tracker bench phase 4, power-cut tests that compare counters with popcounts after rebuild
   * - VT10
     - The budget was sized at a third of the target's record rate and assumes one relocation per host write, two
       beats per bitmap line and no AXI share
     - medium
     - chapter budget redone at the target from the measured per-record rates (a bitmap line is one beat). Open: at
       the target about two thirds of the MSHRs and write-back lines are in use on average, and the margin is
       estimated, not measured. At r = 1.93 the map cache's 32 fills suffice only if half of all map ops hit
     - ``map_throughput_gc`` (figures), tracker bench phase 3 (0.49 records and 0.143 fills per cycle sustained)
   * - VT11
     - ``map_throughput_gc`` is bound by metering, GC slots and the dies, so it cannot show whether the map path
       meets the target with 128 relocations in flight
     - medium
     - open. No bench drives the map path alone at 8 cycles per command with relocations in flight.
       ``map_throughput_gc`` stays a known failure
     - none yet
   * - VT12
     - A format drops queued records, dirty lines and unsent write-backs, and counters or bitmaps from before the
       format survive
     - medium
     - no design fault. The format waits for every AXI burst, resets the datapath, zero-fills the used bitmap rows in
       DRAM, and walks zero into the counter and stream RAMs. The valid total is cleared. The chapter now lists
       these steps
     - ``format_twice`` (counters against DRAM popcounts at the end), tracker bench phase 2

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
     - ``power_erase_counts_worn``, a known failure, which wears to 66 erases and not to 1,000. The wear unit's
       bench, since removed, made the case (it read a minimum of 63 before the fix)
   * - WV2
     - A superblock at the minimum loses its last good block in an erase. The histogram had no removal, so its count
       held the minimum for good and forcing never stopped
     - high
     - fault of the design, fixed. The return event of a superblock left with no good block is flagged, and the
       histogram takes it out. A failed erase alone retires only the failed blocks and adds one to the count, which
       the interface now states. Rebuild already left retired superblocks out. The highest count is not lowered
     - no test. The wear unit's bench, since removed, made the case (the superblock at the lowest count leaves
       use, and the minimum must follow the rest)
   * - WV3
     - A drive that only reads, FORCE_GAP 1. After one refresh victim the next waits for an ordinary victim, which
       never comes because GC never starts. The same in urgent mode with only full superblocks closed
     - high
     - fault of the design, fixed. A refresh victim does not wait for the gap while GC does not run or every closed
       superblock is in the full bucket. The new-maximum pause gates only the wear request, which both chapters now
       say
     - ``refresh_series`` (four superblocks in turn reach REFRESH_READS with GC idle and FORCE_GAP 1),
       ``refresh``
   * - WV4
     - Free superblocks at 12 and 80, then one freed at 11. The base moves to 11, whose list is the top list that
       already holds the one at 80, so 80 is granted first. WEAR_SPREAD of 62 or 63 allows a spread outside the
       64-count window
     - high
     - fault of the design, open. Counts that span more than 63 share lists, and no small change keeps their order.
       The interface now says that the order is free past that span, and that the exact minimum and the limit of
       WEAR_SPREAD + 2 need WEAR_SPREAD of 61 or below. The build without ``WearLevelEn`` has no bound on the span
     - no test. The free pool's bench, since removed, made the case and failed on it. ``interface.rst`` now leaves
       the order free past 64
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
     - no test. The free pool's bench, since removed, made the case, which failed before the fix
   * - WV7
     - FORCE_GAP 4 in urgent mode. The architecture could be read as F O F O F and the interface as F O O O O F
     - medium
     - fault of the document only. The selector needs ``max(FORCE_GAP, 1)`` ordinary victims in urgent mode. Both
       chapters now give that rule with this example
     - no test checks the gap in urgent mode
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
     - no test. The victim selector's bench, since removed, made the case (refresh and wear asking in eight forced
       slots in a row, where wear took none before the fix)

Checkpoint copies and erase records review
------------------------------------------

The rows E1 to E15 come from a review of the changed durability chapter, by a reviewer who got only the requirements,
``durability.rst``, ``interface.rst`` and the changes to both. The changes covered the two copies of every checkpoint
unit, the journaled erase records and the rows that the format's drain keeps. Where the fix column says "open", the
design is unchanged and the case stands among the known issues. Rows E2, E5 to E7, E9 to E11 and the first half of
E14 concern the erase records.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix or the reason for none
     - covered by
   * - E1
     - Copy 1 of map unit 5 has a good spare and bad data. Its spare-only read returns OK, so it joins a run, and its
       data read lands in DRAM over copy 0, which had already read OK and set presence byte 5. Rebuild succeeds with
       1,024 wrong entries
     - high
     - fault of the design, fixed. A spare-only read reports the spare's code alone, as the interface states. Each
       run is read into its die's slot of rebuild scratch, and only a unit whose data read returns OK is copied to
       its place and sets its presence byte, so copy 1 never reaches MAP_BASE in either order of the two copies'
       statuses and DRAM writes
     - ``power_gc_uncorr_ckpt_data``, ``power_gc_uncorr_ckpt_data_first``, ``power_gc_uncorr_ckpt_data_second``
       and ``power_gc_uncorr_ckpt_data_minimal``
   * - E2
     - Every erase needs a system-stream slot for its record, and the system stream was refused at the reserve. With
       the pool at the reserve and the system superblock full, the record was never programmed, so no erase gave a
       superblock back and every flush and checkpoint hung
     - high
     - fault of the design, fixed. The superblock manager grants the system stream from the reserve while the record
       stage offers an erase record or the barrier head waits for its record. Each such grant is paid back by the
       erase. Program failures that use up the whole reserve can still empty the pool
     - ``trimwait_op7`` (listed for a later stop at WM_RESERVE + 1), which takes the pool to the reserve for a
       waiting record many times on seed 5 (seen with a temporary probe). The superblock manager's bench that made
       the case (a GC request refused and a system request taken with the record held) was removed
   * - E3
     - FORMAT with a full journal FIFO. A failure that reports in the drain waits to hand its retirement records to
       the journal, whose ring writes are held, so the row never reaches DRAM and step 3 never starts
     - high
     - fault of the design, fixed. The journal's ring writes are not held in the command drain, only once the ports
       are held. From then on a retirement of the allocator or of an erase failure no longer waits for the journal,
       and its record is dropped, since the held journal could not program it before the reset anyway. Without the
       fix the allocator stopped after handing the first plane of a multi-plane failure to the manager, and an erase
       failure kept the manager busy, which held the reset for good. The interface now states the rule
     - no test makes a full journal FIFO inside the hold. ``review_format_drain_fail``, ``format_in_flight`` and
       ``smoke`` pass with the change
   * - E4
     - An anchor, or a journal unit above ``C``, whose spare reads OK but whose data does not. Rebuild loads the
       older anchor, or drops the unit's trims, marks, retirements and erase records, and reports success
     - high
     - fault of the design, open. Journal units and anchors still have one copy, and rebuild does not fail on
       such a unit. The chapter now states the anchor rule and no longer says that one unit never costs the map
     - ``power_gc_uncorr_journal`` (fails, known failure). No test for the anchor case
   * - E5
     - An erase record is programmed but the erase does not finish on every good plane before a cut (one die erased,
       another's erase still queued, or an erase failure that leaves the old page 0 readable before a checkpoint
       copies the retirement). The surviving header wins, so the superblock loads one count below the erased dies
     - medium
     - open. Placement would have to flag a superblock whose page 0 reads erased on a plane that its row shows good,
       and take the larger of the header's and the folded count for it. The case stands among the known issues
     - no test
   * - E6
     - On an idle drive every erase record takes ``L + 1``. A system superblock released by one checkpoint (count 8)
       and, after reuse, by the next (count 9) leaves two records of one sequence in two system superblocks. Units
       of equal sequence fold in no defined order, so the image could end at 8 against the dies' 9
     - medium
     - fault of the design, fixed. The erase fold reads the image word and writes the larger count, so the order
       no longer matters
     - ``rebuild_unit`` (a record with a lower count folded after a higher one of the same superblock, which failed
       before the fix)
   * - E7
     - Every erase that finds no other record costs a journal unit with ``flush``, a system die-page of one unit and
       15 pads on the test geometries, which is charged to host credits and write amplification
     - medium
     - open. A record handed at the victim pick rides in an ordinary unit only if other records fill that unit
       before the victim finishes. The journal sends a partly filled unit out only when a flush, the erase barrier
       or a checkpoint waits, so on a drive whose journal holds nothing else (``gc_steady`` has no trims) the barrier
       would still force an early unit and a padded die-page for each erase. Holding erases until their records fill
       a unit costs free superblocks that the small test pools do not have. The C model writes the same die-pages,
       and ``gc_steady`` stays within 5% of it. The ``flat_28`` and ``flat_7`` rates are among the known issues
     - ``gc_steady`` (figures in ``verification.rst``)
   * - E8
     - Two copies at full geometry fill about 6 superblocks, so with CKPT_SB at 3 (or its reset value 1) every
       checkpoint at once requests the next, and the urgent room is 3 superblocks short
     - medium
     - fault of the document, fixed for the value. The interface now gives CKPT_SB as the superblocks of both
       copies plus the pads, with the full-geometry value 6. Counting only the closed system superblocks that the
       next checkpoint could release is open
     - no test at full geometry
   * - E9
     - Nothing stated that the erase fold finishes before placement reads the image, so placement could read a word
       whose fold write was still unanswered on another AXI ID
     - medium
     - fault of the document only. Both record types go through ``hsw_rebuild_retire``, which answers idle only when
       its queue is empty and its last write has its response, and the merge ends step 6 only then. The chapter now
       says so
     - ``rebuild_unit`` (erase records folded before placement)
   * - E10
     - The barrier's view of the cap had no stated latency, so a copy that lags the handshake could show no cap and
       let the erase start before its record was programmed
     - medium
     - fault of the document only. The barrier takes the journal's own cap, which covers a record from the cycle it
       is taken, and decides on a compare of the cap from at least two cycles after the handshake. The chapter now
       gives this wait
     - no test now. The superblock manager's bench checked that no erase starts before its record is programmed,
       with a journal model that programmed records late, and was removed in the same round
   * - E11
     - The ports table said rebuild uses the release port to have superblocks erased, and a release keeps its
       count, so a rebuild built that way would load every torn superblock one count low
     - medium
     - fault of the document only. The RTL already erases rebuild's superblocks only through ``SbLoadErase``, which
       raises the count at the load, and only the checkpoint drives the release port. The chapter now says so
     - ``power_fail_soak``, ``review_erase_count_rebuilds``
   * - E12
     - The two copies of a unit share a die, one page apart in the same block, when the die-pages between their
       starts are a multiple of the dies in use. One block failure then fails the rebuild
     - low
     - fault of the document, and of the design for the placement. The false claim is gone, and the chapter gives
       when the copies share a die. Padding until copy 1 starts on another die is open
     - no test
   * - E13
     - The chapter said both copies carry the same data, while copy 1 is read from DRAM later and can differ
     - low
     - fault of the document, fixed. The copies are two fuzzy snapshots within ``C`` to ``C_end``. The record is
       written once and both record copies are programmed from it, and a retirement after the record is in neither
       copy and does not restart the checkpoint
     - ``power_gc_uncorr_ckpt_first``, ``power_gc_uncorr_ckpt_second`` (each rebuild loads one copy only)
   * - E14
     - The chapter said a released superblock is erased without the victim barrier, while the erase records put it
       in the barrier, and it did not say whether releases queue behind victims
     - low
     - fault of the document only. A release skips the ``all_durable`` and read waits but passes the record stage
       and shares the 16-entry queue with victims in the order taken, so it can wait behind a victim. The chapter
       now says so. Format step 2 said the block issues no new DRAM request while the manager's requests pass, and
       it now excepts the superblock manager's requests
     - no test
   * - E15
     - The checkpoint cycle counts, the REBUILD_CYCLES tables and the ``journal_storm_wide`` room figure were
       measured before the copies were doubled
     - low
     - fault of the document, fixed by marking them. Each such figure now says that it was taken before checkpoint
       units were written twice. Only the REBUILD_CYCLES of ``power_trim_ckpt`` was measured again (111,314 against
       108,473)
     - ``power_trim_ckpt``

Settings, GC pool, checkpoint copy and copy-done review
-------------------------------------------------------

The rows RC1 to RC13 come from a review of four later changes, by a reviewer who got only the requirements and
``interface.rst``, ``durability.rst`` and ``architecture.rst``: the settings copied at FORMAT or START, the GC pool
of 16 handles, rebuild's scratch slots for checkpoint part units, and the format drain's count of matched
copy-dones. Every case was worked from the documents and none was run by the reviewer. Where the fix column says
"open", the design is unchanged and the case stands among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 38 6 30 22

   * - #
     - failing case
     - severity
     - fix or the reason for none
     - covered by
   * - RC1
     - GEO_BLOCKS may be 2 or 3 on one die of 4 pages. FORMAT is accepted, and its checkpoint cannot get two system
       superblocks, so FORMAT_BUSY stays high until reset
     - high
     - fixed. FORMAT and REBUILD_CTRL.START refuse a geometry whose superblocks that can hold data number
       ``2W + WM_RESERVE + 2 + max(CKPT_SB - 1, 1)`` or fewer (``interface.rst``, Power-on sequence), so a drive
       with WM_RESERVE 2 and CKPT_SB 2 or less needs 16 blocks per plane
     - ``format_geometry_too_small``, ``format_geometry_too_small_no_hot_cold``
   * - RC2
     - Firmware writes a new BBT_BASE for the next format. A plane that fails during the drain gets its row at the
       old base, and the new format erases and uses it
     - medium
     - fixed. While a FORMAT whose BBT_BASE differs from the one in use drains, the manager sets each row it
       writes at the old base in the row at the new base too, by a second read-modify-write that keeps firmware's
       bits, for every update answered from the cycle before the FORMAT write on (``interface.rst``, Formatting
       again). Both tests saw the failed planes marked at both bases and not erased by the format. Before, the rows
       were written at the old base only and the format erased both blocks again. Anchor rows, which the checkpoint
       engine writes, still go to the old base only
     - ``later_bbt_drain_fail``, ``later_bbt_drain_fail_in_flight``
   * - RC3
     - The checkpoint record stores no geometry, so a START whose geometry differs from the format's can rebuild a
       wrong map and report success
     - medium
     - fixed. The record keeps the channels, dies per channel, blocks per plane and pages per block, and rebuild
       fails with info 3 when they differ from the registers, before it loads any part. Before, both rebuilds
       reported DONE with flushed LBAs lost (713 and 2,128 of 4,608)
     - ``later_rebuild_geometry_blocks``, ``later_rebuild_geometry_channels``, ``rebuild_unit``
   * - RC4
     - "A refused FORMAT changes nothing" meets the statistics, REBUILD_STATUS and the FREE_COUNT low mark, which
       the documents tie to "the last FORMAT write"
     - low
     - open in the documents. The design restarts them only at an accepted FORMAT
     - ``format_refused_keeps_ctrl``
   * - RC5
     - The settings copy before the first FORMAT or START is not stated, the values in use cannot be read back,
       and the alignments of FOOTER_BASE and MAP_BASE are not checked at FORMAT
     - low
     - alignments fixed: FORMAT and START refuse MAP_BASE off 64 bytes and FOOTER_BASE off 4 KiB with a
       configuration error (before, both were taken, units were programmed from unaligned DRAM addresses and a map
       burst crossed 4 KiB). The test saw the block idle before the first FORMAT with every setting written. The
       copy before the first FORMAT and the read-back of the values in use stay open in the documents
     - ``later_idle_before_format``, ``later_format_base_align``
   * - RC6
     - WM_RAW_UNITS, WM_RAW_RECIP, SB_TOTAL and CKPT_SB, which derive from the geometry, act at once, so writing
       them ahead for the next format changes the running drive's watermarks
     - medium
     - documented: the Power-on sequence now says that values written ahead change the running drive's watermarks
       at once. They are run-time settings by design. The test saw the values for a
       drive of twice the blocks move the running drive's urgent watermarks from 4/5 to 7/8 and its start watermarks
       from 7/12 to 10/15 within 2,100 cycles
     - ``later_wm_run_time``
   * - RC7
     - With the pool dry and the allocator holding part of a group, cold relocations that land afterwards could
       make a split possible that a test made only when the pool ran dry would miss
     - medium
     - not seen in the runs. Whether the split condition is re-tested every cycle was not checked against the
       design
     - ``gc_pool_small``, ``gc_pool_20``, ``gc_pool_small_no_hot_cold``
   * - RC8
     - Whether each split GC read counts as one read for read-disturb refresh is not stated
     - low
     - documented: each part of a split GC read counts as one read (Wear leveling and refresh). The test saw one
       refresh victim for one superblock brought to REFRESH_READS by host
       reads, with split GC reads running. Every GC read goes to a victim, whose request is dropped and whose erase
       clears its count, so how a split read counts is not seen at the ports
     - ``later_refresh_split_reads``
   * - RC9
     - Read literally, a die's next part-unit read waits until its slot is read out, and a copy with unreadable
       data is never read out, so that die's walk would stop
     - medium
     - the rebuild goes on past a bad copy in every run with one, so the fault is in the wording
     - ``rebuild_ckpt_copy_bad_data_*``, ``power_gc_uncorr_ckpt_data_first``, ``power_gc_uncorr_ckpt_data_second``
   * - RC10
     - "The place ends up holding the whole of one copy" needs the two copies' writes to one place to land in order,
       and the documents give no wait between them
     - low
     - open in the documents
     - ``rebuild_ckpt_copy_bad_data_*`` (both orders of the two copies' statuses)
   * - RC11
     - The journal unit address REBUILD_BASE + 8 KiB contradicts the 32 slots given elsewhere
     - low
     - documented: the merge section now names the 32 slots from REBUILD_BASE + 8 KiB. The tests saw 11 journal
       units of one rebuild read into 11 separate 4 KiB slots from
       REBUILD_BASE + 8 KiB, and 47 units into exactly the 32 slots, as the Rebuild scratch section gives
     - ``later_journal_slots``, ``later_journal_slots_wide``
   * - RC12
     - No document says when ``hcopy_ready_o`` may be low. If it fell with READY, the format drain would never get
       its copy-dones
     - low
     - open in the documents. The drain runs with copy-dones taken in every format test with a BUFFER_HIT open
     - ``review_format_buffered``, ``copy_done_across_reset_four``
   * - RC13
     - Whether a command taken in the cycle of a FORMAT write counts before or after the statistics restart, and
       whether commands that complete INVALID count in statistics 0 to 3, is not stated
     - low
     - open in the documents
     - ``stats_count_at_accept``

Verification
============

The block is checked at two levels. A top-level testbench drives ``hsw_ftl_top`` through its ports against a C
reference model, and the seven hardest units have benches of their own. Both were written from ``interface.rst`` and the
plan, and the top-level testbench and the map path's unit bench were written without reading the RTL. Every test runs
in the simulator with the design started from a random two-state value, and ``make test`` runs them all. The
testbench also runs in Verilator, which measures line and branch coverage (`Coverage`_). The runner starts the longest tests
first, by the run times of ``dv/test_times.tsv``, which ``dv/run_tests.py --record-times`` writes.

A seed passes when the simulator exits 0 with a PASS line and no error line. A failing test stays in the suite as a
line of ``dv/known_failures.txt`` in the form ``name | message | reason``, where the message is an exact substring
of a log line or a Python regular expression between slashes. The runner reports such a test as KNOWN, which does
not fail the run, only when the log of every failing seed ends with the testbench's closing FAIL line and every error
line in it shows the message. Any other error line (a watchdog, an assertion or another check), a time limit or a
run stopped at the error limit is a FAIL, and its line gives the expected message and what was seen instead. An
entry that names no test of the lists also fails the run. A listed test that passes is reported as passing, with a
note to remove its line.

Each test compiles the design again, because the simulator compiles and runs in one call and keeps no image that
a later run could load (``tools/README.rst``). The cost is small: elaborating the design
with the testbench took 0.7 s where ``smoke`` took 5 s in all, so compiling once would save about 0.7 s a test,
about 2 minutes of the suite's 3.6 hours of simulation in ``dv/test_times.tsv``.

Top-level testbench
-------------------

The testbench (``dv/tb/``) holds a firmware model on APB, a front-end model, a DRAM model and eight channel
controllers with their dies. The C reference model (``dv/cmodel/``) runs over DPI.

* The firmware model programs a scaled geometry (typically 2 channels of 2 dies, 16 to 96 blocks, 4 to 64 pages),
  preloads the bad-block rows, formats and enables the block. It sets LBA_COUNT from the test's over-provisioning
  (``+op``, 28% unless given) by the capacity rule of ``interface.rst``, unless a test names the count itself.
  On 2 channels of 2 dies with 16 blocks and WM_RESERVE 2 the rule gives no capacity, so the tests there, none of
  which is about capacity, name the count of 28% with only the write points and the reserve held back (2,903 LBAs
  with 16 pages, 1,428 with 8 and 691 with 4). These drives export more LBAs than the rule allows, and none of the
  tests fills them. In the failure, statistics and DRAM-error tests it also
  runs an interrupt handler beside the test, which pops the exception queue whenever ``irq_o`` is high and reads
  EXC_STATUS before every pop, because a pop clears the overflow bit. The handler and a test's own drain take turns,
  so their status, data and pop accesses never interleave.
* The front end owns the host buffers. Every write carries a 64-bit tag of LBA and sequence number, which the dies
  store and return on read. It honours write credits, copy-done and BUF_RELEASE, and stalls completions at random.
* The DRAM model is an AXI4 slave with 150-cycle latency, random backpressure on every channel and out-of-order
  responses between IDs. Its memory is sparse and starts zero. A power cut loses it, and from then on a beat that has
  not been written since reads as ``0xDEAw_nnnn`` in each 32-bit word (``w`` the word, ``nnnn`` the low bits of the
  beat number, its address over 32), so stale or unwritten data never reads as a clean zero.
* The dies model busy times, erase suspend, per-plane status and failure injection on fixed seeds. Program
  failures can be drawn per plane from the seed (``+prog_fail_rate``) or aimed at one kind of die-page
  (``+fail_kind`` host, gc, pad, footer or sys, every ``+fail_every``-th of them), on one plane or on every plane of
  the die (``+fail_all_planes``). A test can also fail the next program of one kind, journal and checkpoint
  die-pages included, or the next erase of a superblock other than the anchors, on its lowest plane. A unit whose
  ``data_ref`` is a DRAM address is stored as the 4 KiB read from the DRAM model when the program starts, and a read
  with a DRAM ``data_ref`` writes the stored unit back before its status leaves. A read with the pad ``data_ref``
  returns only the spare. Host and GC units keep their 64-bit tag. Dies can be slowed one by one (``+slow_dies``,
  ``+slow_factor``) so that die-pages complete out of placement order.

The checkers enforce the rules of the requirements.

* Every read returns the latest acknowledged tag, and trimmed units read UNMAPPED (C model).
* No two LBAs read back from one physical unit at the end of a test.
* Pages of a block are programmed in order, no unit is programmed twice without an erase, and no block that holds the
  only copy of a mapped LBA is erased (die model with the C model).
* No block is programmed or erased after a program or erase failure on it. A plane retired by a program failure
  leaves the superblock's slot layout at the superblock's next erase.
* Without an injected failure, the lowest free count since format (FREE_COUNT) stays at or above WM_RESERVE at the
  end of every test. With failures, a free count below the reserve must come with a reserve-used exception.
* A completed flush or FUA write finds every write acknowledged before it programmed, or a newer write of the same
  LBA programmed, or a newer trim over it journaled (the case of a failed unit whose re-placement was discarded,
  which ``interface.rst`` lets the flush complete on). The die model tells the reference model when a journal unit
  holding a trim record is programmed.
* A FUA write completes with its own unit not programmed only if a host-stream program has failed since it was
  accepted and a write of its LBA accepted after it is programmed, or a trim over it accepted after it is journaled
  (its re-placement was discarded). Its unit must then never be programmed, because that would show that the
  re-placement landed.
* A write buffer is released only after its unit is programmed, or, for a unit whose program failed, once its LBA has
  been written or trimmed again (the discarded re-placement of ``interface.rst``).
* No host read waits behind more than one GC program on its die, counted from the read's acceptance at the command
  port to its flash request (read-latency monitor).
* Every valid and ready output is low in reset.
* A cycle watchdog ends a test that makes no progress.
* Valid counters equal the valid units seen at read-back (``counts_vs_map``, through the observability points that
  ``interface.rst`` names, since the counters are not visible at the ports).
* Valid counters equal the popcounts of the bitmaps in DRAM, read by the documented layout, at the end of every test
  in which GC ran, once GC is idle. GC can take a new victim on an idle drive whose pool is low, and the DRAM bitmaps
  trail the counters until the tracker's write-backs are answered, so after the read-back STATUS.GC_ACTIVE must read
  0 at every poll, 64 cycles apart, for 4 tPROG + 4 tREAD + 2,000 cycles before the comparison. A poll that reads
  GC_ACTIVE set counts as idle only when no flash operation other than a host read has started for 20 (tPROG +
  tERASE) + 20,000 cycles. When GC has not stayed idle that long within 150,000 cycles, the comparison is skipped with
  a line in the log.
* Footers are checked as they are programmed. Every footer entry must equal the spare of its slot, entries past the
  last slot must be zero, the footer's close sequence must not be below a data sequence of its superblock, and a
  footer die-page may start only when every data die-page of the superblock has returned its status, failed ones
  included. The entry of a slot whose program failed must be the spare that program carried with the void flag. In a
  superblock hit by a program failure the model only asks that no data die-page is in flight when the footer starts
  and none comes after it, because a die that lost its block skips its later die-pages. A plane that fails at page
  *p* keeps its slots in pages *p* and *p* + 1 and leaves the slot numbering from *p* + 2, and the entry of its slot
  in page *p* + 1, which is never programmed, must carry the void flag with the data or pad flag. No data unit may sit
  in the footer area. Journal, checkpoint, footer and anchor units must come from DRAM.
* The header slices in page 0 must agree across the planes, dies and programs of a superblock, ``aux`` must be zero
  elsewhere, and every data unit's sequence must lie above its superblock's open sequence.
* In ``power_header_links``, a new header's previous-superblock link must name the superblock whose header the
  same stream wrote last since reset, or 0xFFF for the stream's first one. A stream writes its
  page-0 headers in grant order, so this is the link the durability chapter asks for. The other tests count these
  links but do not check them, because the fault it finds would fail every test that fills three superblocks of
  one stream, and rebuild only depends on the links in the power-cut tests, which check the map itself.
* A journal unit must hold records of known types in sequence order with empty words only at its end, its spare must
  carry the last record's sequence, a trim record must match a trim the front end sent and an uncorrectable record
  an LBA that GC read uncorrectable.
* An anchor must carry its magic, generation and ``C`` as in its spare, and point at a programmed checkpoint record
  with the same ``C`` and ``C_end``.

Power loss
----------

A power cut is a reset during which the DRAM model loses its contents. On the reset edge every die tears what is
running on it. A program still busy on its die leaves every unit of its die-page reading UNCORRECTABLE with spare
type 7 (``SpareTorn``) and garbage in the other spare fields, and it can't be programmed again. An erase still busy
leaves every page of its blocks reading the same way until the next erase, and a program into such a block is an
error. A program whose die has finished stays programmed even when the block never took its status, because a real
die leaves it that way. Reads in flight change nothing. The front end drops every command that has not completed.

The firmware model then rebuilds. It programs the registers as for format, leaves the bad-block table alone (rebuild
loads it from the checkpoint), writes REBUILD_CTRL.START and polls REBUILD_STATUS until DONE or FAILED. FAILED ends
the test. Each rebuild's REBUILD_CYCLES is printed, and the test's last line lists them all.

At DONE, before CTRL.ENABLE, the testbench reads the map table that rebuild left in DRAM. Every entry must be
unmapped, uncorrectable or the PPA of a programmed data unit whose spare names that LBA, no PPA may appear twice, and
every mapped unit's bitmap bit must be set. The valid counters must equal both the bitmap popcounts and the number of
map entries in each superblock. After ENABLE every LBA is read through the host port. Unless a program ran
meanwhile, the PPA of each read must be the one in the map table, and each superblock's valid counter must equal
the number of reads from it that the reference model accepted. An erase alone does not stop these two checks,
because it only takes superblocks without valid units. Both are skipped, with a line in the log, when a program
ran or a read was a buffer hit. A scratch run that flipped one bitmap bit and copied one map entry onto a second LBA
before the check (``power_format_cut``, not committed) failed on the counter, the bitmap bit and the shared PPA.

With ``+power_debug`` the testbench lists, after each rebuild, every superblock's page-0 header as the dies stored
it, its data units with their streams and sequence range, and the map-table entries that point into it.
``+debug_lba=HEX`` lists every unit of one LBA on flash, the journal trims over it and the anchors.

The reference model checks each of those reads against the rule of ``durability.rst``. For every LBA it keeps the
versions that a rebuild may still return. The oldest of them (the floor) is the newest version acknowledged before
the arrival of the last completed flush, or a later completed FUA write. Every version accepted after the floor, up
to the last one sent before the cut, may come back, and nothing older may. A trim version reads UNMAPPED. When every
write before the flush was acknowledged before the flush arrived and the LBA saw nothing after it, exactly one version
is left. UNCORRECTABLE is allowed only for an LBA whose unit had a failure injected. The version read becomes the
LBA's only version, and the checks of ordinary operation carry on from there. A cut during a rebuild, or before the
read-back, keeps the same versions.

Directed faults for these tests are set per LBA in the die model: the next program of a data unit of a listed LBA
fails on its plane (``force_fail_lba``), or stores it uncorrectable (``force_uncorr_lba``). The durability cases
also use faults set per place. Every program and erase of a listed block plane fails (``fail_always``), the next
anchor programs fail (``anchor_fail_next``), and a read of a listed PPA returns the unit stored at another PPA
(``read_alias``) or UNCORRECTABLE (``read_uncorr``). Every unit of a plane whose program failed reads back as a torn
unit does, UNCORRECTABLE with spare type 7, and a failed plane of an anchor superblock is never to be programmed or
erased again, because its bad-block bit is set. A cut before the next checkpoint has copied that bit makes the die
model forget the failure, since the rebuild loads the older bad-block row and the anchor may go to that plane again.

A failed plane of any other superblock is never to be programmed or erased again either, once the block can know of
the failure after a cut: a checkpoint's bad-block units have started after it, or the journal unit holding its
retirement record was programmed whole. A cut before both leaves the block no record of it, so the die model then
keeps the plane failing every later program and erase (as ``fail_always``) instead of flagging its use, and the
block must handle those failures as new ones. ``power_fail_soak`` prints how many planes were left failing that way.

Every checkpoint record must give ``ceil(GEO_BLOCKS / 128)`` superblock-table and bad-block units, and every footer
unit must carry its superblock's slot count in ``aux``. The die model checks both in every test.

In ``power_record_parts`` the die model also checks every checkpoint record it is given. Words 2 to 4 must name
exactly the system superblocks that took part units of that checkpoint since the record before it.

Cuts happen at a cycle drawn from the seed or at a named event of the die model:

.. list-table::
   :header-rows: 1

   * - event
     - when it is counted
   * - ``data_full``
     - the block takes the status of the last data die-page of a superblock
   * - ``footer_accept``, ``footer_done``
     - a footer program reaches its die, the block takes its status
   * - ``ckpt_record_done``
     - the block takes the status of a checkpoint record program
   * - ``anchor_accept``, ``anchor_done``
     - an anchor program reaches its die, the block takes its status
   * - ``anchor_erase_accept``
     - an erase of anchor superblock 0 or 1 reaches its die

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``smoke``, ``write_read_overwrite``
     - format, writes, reads and overwrites
   * - ``buffered_read``, ``one_die_buffered``
     - reads right after writes on every die and stream, and with one die in use (R1, R16)
   * - ``random_mix``
     - random reads, writes, trims, flushes and FUA with backpressure on every port and bad blocks
   * - ``trim_large``, ``flush_fua``
     - large trims with traffic, flush and FUA durability
   * - ``gc_steady``
     - steady random overwrite with GC, write amplification against the C model, with every programmed unit counted
       by kind on both sides (`Write-amplification model`_)
   * - ``reset_mid_traffic``
     - reset in mid-traffic, outputs in reset, an APB access in the first cycle after reset, format and traffic again
   * - ``read_latency_gc``, ``read_no_starve``
     - the read-latency target under GC, and steady reads to one die not starving a program there (R15, R21)
   * - ``map_throughput``
     - the map-throughput target with fast dies, 150-cycle DRAM and backpressure
   * - ``flat_28``, ``flat_7``
     - the flat-throughput target at 28% and 7% over-provisioning. Every LBA is written once in order, then 10,000
       (``flat_28``) or 20,000 (``flat_7``) uniform random overwrites precondition the drive, and 8,192 random
       overwrites are measured. Every window of 1,024 completed writes must reach 0.70 of the run's mean rate, and
       the free count must stay above WM_RESERVE
   * - ``flat_28_to_7``
     - the same target through a drop from 28% to 7% over-provisioning at run time (see `Over-provisioning drop`_)
   * - ``map_throughput_ckpt``
     - the same target with periodic checkpoints (interval of one write) running back to back through the window,
       also counted over the cycles in which the map clean sweeps
   * - ``map_throughput_gc``
     - the map-throughput target with GC running, on the default geometry of 2 channels of 2 dies
   * - ``map_throughput_gc_full``
     - the map-throughput target with GC in steady state on 8 channels of 8 dies (`Mapping throughput with GC`_)
   * - ``wide_traffic``
     - writes, overwrites, reads, trims, flushes and FUA writes with GC on 8 channels of 8 dies (16 blocks of 4
       pages), with the end-of-test checks. Each superblock's valid counter must also equal the number of LBAs read
       back from it, and every die must have taken host reads, host programs and GC programs
   * - ``ckpt_request_not_ready``
     - CKPT_CTRL.REQUEST before the first format and right after REBUILD_CTRL.START starts no checkpoint, then the
       rebuild is checked as after any cut
   * - ``power_replay_one_die``
     - with periodic checkpoints off, 72 superblocks written in LBA order after format on one die. No checkpoint may
       complete in that time, then a flush, a cut and a rebuild
   * - ``format_cut_anchor``
     - a second FORMAT after traffic and a checkpoint. A monitor at the flash ports checks that no data-block erase
       is sent while an anchor-block erase has no status, and a cut at the first data-block erase must give rebuild
       failure info 1
   * - ``power_format_anchor_switch``
     - checkpoints until the anchors fill superblock 1, then FORMAT while the next checkpoint's first anchor in
       superblock 0 is on the die. The power fails as the format's erase of superblock 0 on the anchor's die
       returns its status, and rebuild must fail with info 1 rather than load an older checkpoint from
       superblock 1. Firmware then formats again
   * - ``ckpt_release_queued``
     - back-to-back checkpoints with slow erases, so that table dumps meet superblocks whose release waits for its
       erase. None may read closed or be released twice (seen at the top's internal release and dump ports)
   * - ``anchor_fail_cut``
     - anchor programs failing at the dies, three rounds of traffic, flush and cut. Every anchor plane that failed in
       a round must be marked in its bad-block row before the cut, and each rebuild must be exact
   * - ``gc_buffer_hit``, ``erase_waits_read``, ``gc_overwrite_race``
     - GC buffers pinned until copy-done, erase waiting for an in-flight read, host writes and trims during
       relocation (R6, R7, R8, R20)
   * - ``urgent_reads``
     - reads and trims keep flowing while writes wait for credits in urgent mode (R22)
   * - ``program_fail_stripe``, ``erase_fail``, ``uncorrectable_read``
     - failure injection. ``erase_fail`` checks each erase failure's exception, its bad-block row and counter 25
   * - ``fail_later_pages``, ``fail_flush_waits``
     - program failures partway through a stripe with later die-pages of the die already bound, and flushes sent
       while re-placements are open
   * - ``fail_gc_program``, ``fail_footer``, ``fail_pad``, ``fail_system``
     - failures of a GC program, a footer, a die-page carrying pads and a journal or checkpoint page
   * - ``fail_overwrite_trim``
     - host overwrites and trims of units that wait for re-placement, so their CAS is discarded and the buffer released
   * - ``fail_die_block``
     - every plane of a die fails at once, so the die loses its block in the open superblock
   * - ``fail_soak``
     - random traffic with program and erase failures on two seeds, with the read-latency monitor and every other
       checker on
   * - ``fail_one_die``
     - ``fail_soak`` with one channel of one die, the review's case of a program failure with one die in use
   * - ``retire_no_footer``
     - program failures in open superblocks. A monitor at the flash ports checks that no footer program follows a
       failed data, pad or system program of the same superblock life, and that other superblocks keep theirs
   * - ``retire_erase_journal``
     - erase failures after format. The journal units sent to the dies must hold one retirement record with drop
       page 0 for every failed plane outside the anchor superblocks
   * - ``retire_footer_cut``
     - footer programs fail, then a flush and a cut, twice. Rebuild must scan the superblocks whose footer does not
       read whole and give the exact map
   * - ``retire_anchor_cuts``
     - 12 power cycles, each cut while an anchor program runs on its die. Every rebuild gives the exact map, and the
       rows of the anchor superblocks keep only their factory-bad planes, so no plane is given up for a torn unit
   * - ``retire_bad_cut``
     - factory-bad planes, one of them the plane that anchors of superblock 1 would take first, and three cuts (two at
       a drawn cycle, one during an anchor program). The dies flag any operation on a factory-bad block, so every
       read of rebuild must leave them out, and each rebuild gives the exact map
   * - ``power_random_gc_bad``
     - ``power_random_gc`` on 24 superblocks with 8 factory-bad planes drawn by the testbench and periodic
       checkpoints, so the scans and header walks meet bad planes in replayed superblocks
   * - ``power_erase_fail``
     - an erase failure, a flush and a cut. After the rebuild the bad-block row still has the failed plane's bit,
       counters 23 to 25 read 0 (they start over at reset), and the superblock is used again without the failed block
   * - ``power_fail_footer``
     - the footer die-page of a host superblock fails, the next superblock takes data, then a flush and a cut
   * - ``power_fail_system``
     - a journal die-page and a checkpoint die-page fail, then a cut with the checkpoint record programmed and its
       anchor not yet, and after a second pair of failures a cut right after the next anchor
   * - ``power_fail_flush_trim``
     - eight writes whose program fails while a flush waits on them, each LBA trimmed as soon as its failure is seen,
       then a cut. Every flush completes, at least one re-placement is discarded for its trim, a flush whose
       re-placement was discarded finds the trim's journal record programmed, and every trimmed LBA reads UNMAPPED
       after the rebuild
   * - ``power_fail_soak``, ``power_fail_soak_more``
     - random traffic with program and erase failures from the seed and two cuts at drawn cycles, on eight seeds in
       two lines of four, with the read-latency monitor and every other checker on
   * - ``counts_vs_map``
     - valid counters against the read-back map
   * - ``power_random_gc``
     - steady overwrite with GC, flushes, FUA and periodic checkpoints, three cuts at drawn cycles on each of three
       seeds
   * - ``power_footer_gap``
     - cuts after the last data die-page of a superblock and before its footer, with the footer program on its die,
       and right after the footer
   * - ``power_anchor_before``
     - a cut once the checkpoint record is programmed and before the anchor, then one with the anchor program on its
       die
   * - ``power_anchor_after``
     - a cut right after the anchor program, then one during the erase of the next anchor superblock once the current
       one is full
   * - ``power_rebuild_cut``
     - a cut at a drawn point of a rebuild, then a full rebuild
   * - ``power_trim_ckpt``
     - a trim over every LBA with a checkpoint starting during its walk, writes in its range and a flush, then a cut
   * - ``power_sb_across_c``
     - a superblock opened before a checkpoint's ``C`` and closed after it, flushed, then a cut
   * - ``power_skew_footer``, ``power_skew_fua``
     - one or two dies ten times slower, cuts around footers and right after FUA writes complete
   * - ``power_seq_high``
     - SEQ_INIT 2,048 below 2\ :sup:`32`, traffic across it, a cut, and the sequence after rebuild
   * - ``power_gc_uncorr``
     - GC meets injected uncorrectable units, their victims are erased and reused, then cuts, on three seeds. The die
       model draws the uncorrectable units among every unit type, and the test prints how many checkpoint, journal,
       anchor, footer and pad units were drawn
   * - ``power_gc_uncorr_journal``
     - the faults of ``power_gc_uncorr_data``, and the die model makes every journal unit that holds a record
       uncorrectable. Journal units have no second copy, so it is a known failure
   * - ``power_gc_uncorr_ckpt_first``, ``power_gc_uncorr_ckpt_second``
     - the faults of ``power_gc_uncorr_data``, and the die model makes the first (or the second) programmed copy of
       every checkpoint unit and record uncorrectable, so every rebuild must load the other copy
   * - ``power_gc_uncorr_ckpt_data``, ``power_gc_uncorr_ckpt_data_second``, ``power_gc_uncorr_ckpt_data_minimal``
     - the faults of ``power_gc_uncorr_data``, and the die model makes the data of the second copy of every
       checkpoint unit uncorrectable while its spare-only reads still return OK. Rebuild must load the first copy
   * - ``power_gc_uncorr_ckpt_data_first``
     - the same with the data of the first copy uncorrectable, so rebuild must load the second
   * - ``power_gc_uncorr_data``
     - the same faults with ``+uncorr_data_only``, which keeps the drawn uncorrectable units to data units, on three
       seeds
   * - ``power_gc_buffers``
     - slow programs and a small GC buffer pool, cuts while landed relocations wait in GC buffers
   * - ``reset_rebuild_exact``
     - a reset without DRAM loss in mid-traffic after a flush, so half the LBAs must read exactly their flushed version
   * - ``power_format_cut``
     - a cut right after format, then a cut after 100 flushed writes
   * - ``power_header_links``
     - the previous-superblock link of every header written by every stream, through four superblocks of host data,
       a cut, a rebuild and more traffic
   * - ``power_chain_gap``
     - four host superblocks of data after format, the fifth overwritten until GC has erased it, a flush and a cut.
       The fourth, written once and flushed, must be replayed across the erased one
   * - ``power_prog_fail``
     - program failures at a drawn rate, a flush after the first failure above page 1, then a cut. The failed
       plane's units below the retirement page must stay mapped and read back
   * - ``power_cex_unc_journal``
     - the model counterexample ``map_cex_unc_journal``: one LBA's unit is stored uncorrectable, GC reads it, a
       flush, the unit is erased and programmed again, then a cut. The LBA must map to the uncorrectable value
   * - ``power_cex_trim_record_flush``
     - the model counterexample ``map_cex_trim_record_flush``: a write, a trim of its LBA, the write's program
       failing, then a flush and a cut. The LBA must read UNMAPPED
   * - ``power_many_superblocks``
     - D2: 66 superblocks opened after format's checkpoint (four times rebuild's 16 image areas and more) with
       periodic checkpoints off and no trims, a flush and a cut. No checkpoint may complete meanwhile, every LBA must
       read exactly its flushed version, and rebuild must replay at least the superblocks opened since ``C``. The test
       prints the superblocks replayed and REBUILD_CYCLES
   * - ``power_many_superblocks_small``, ``power_many_superblocks_large``
     - the same with 24 superblocks on 48 blocks and with 128 superblocks on 160 blocks, for rebuild time against
       the superblocks replayed
   * - ``power_stale_header``
     - D4: a plane fails above page 0 in a superblock's first life, GC frees it, a checkpoint, another stream takes
       the superblock, a flush and a cut
   * - ``power_anchor_fail``
     - D5: an anchor program fails and the cut comes during the next anchor program, then an anchor program fails,
       its checkpoint completes and a cut follows. ANCHOR_GEN after each rebuild names the anchor it had to load
   * - ``ckpt_anchor_plane_dead``
     - D6: plane 0 of die 0 fails every program and erase in both anchor superblocks from before format. Format and
       every requested checkpoint complete across two anchor switches, then a cut
   * - ``format_journal_units``
     - D7: JOURNAL_UNITS resets to 32, trims flushed with that value survive a cut, and a FORMAT with JOURNAL_UNITS
       0 raises the configuration exception and erases nothing
   * - ``power_record_parts``
     - D8: checkpoints until a record lands in a superblock that holds map-table units of its own checkpoint, every
       record list checked, then a cut
   * - ``power_ckpt_duplicate``
     - D9: after a cut, one map-table unit of the last checkpoint reads back once more at a pad and both copies of
       another read UNCORRECTABLE. Rebuild must fail with info 2, and the drive is formatted again
   * - ``power_erase_counts``
     - D10: GC erases before and after a checkpoint, a cut with no die busy. Each erase count in the table image of
       the rebuild's checkpoint, and ERASE_COUNT, lie between the dies' count and one above it
   * - ``power_erase_counts_worn``
     - D10 on a worn drive: GC with wear leveling (WEAR_SPREAD 2, FORCE_GAP 1) goes on until every superblock has
       been erased 66 times, so every count lies above the wear histogram's window from zero, then the same checks
       after the rebuild
   * - ``power_format_cut_mid``
     - D11: a drive with data is formatted again after a reset, and the power fails once data blocks are being
       erased. Rebuild must fail with info 1, and the drive is formatted again
   * - ``rebuild_start_ready``
     - D12: REBUILD_CTRL.START written while ready with host traffic, after format and after a rebuild, changes
       neither REBUILD_STATUS nor REBUILD_CYCLES
   * - ``format_seq_init_high``
     - D13: FORMAT with SEQ_INIT at 2\ :sup:`63` and at 2\ :sup:`64` - 1 raises the configuration exception and
       erases nothing, then SEQ_INIT just below 2\ :sup:`63` formats and survives a cut
   * - ``power_retired_open``
     - F1: a plane fails at page 2 of the open host superblock, its retirement exception, a checkpoint, a flush and a
       cut with the superblock still open. Every data unit of that plane below the failed page must be mapped
   * - ``power_erase_counts_exact``
     - D10: after a checkpoint, writes over a hot range half a superblock wide make GC erase the same few
       superblocks until at least two of them are free and were erased twice or more since the checkpoint, then a
       flush and a cut with no die busy. Every erase count in the table image of the rebuild's checkpoint, and
       ERASE_COUNT, must equal the erases the dies counted since format (Rebuild, placement)
   * - ``power_format_anchor``
     - FORMAT written in the anchor step of a checkpoint that has just switched anchor superblocks, after the first
       anchor in the new one and after a drawn number of erases of the one it left, while one of those erases is
       still to come or on its die. A cut follows at a drawn anchor erase of that format or at its first data erase.
       Four rounds, which alternate between the switch to superblock 1 and the switch back to 0. Rebuild must give
       the old map exactly (loading the newest anchor, seen as ANCHOR_GEN one above it), fail with info 1, or find
       the formatted drive (format's anchor, every LBA UNMAPPED), and never load an older anchor, as the Power loss
       section of the durability chapter states for every cut during a format. On its seed one round rebuilds the old map and three fail with info 1. The
       formatted drive has not come up on the seeds run (76, 79, 80)
   * - ``power_bad_blocks``
     - eight factory-bad planes from ``+bad_blocks``, steady overwrite with GC, flushes and FUA, three cuts at drawn
       cycles, each rebuild checked for the exact map. The die model fails a test on any operation on a factory-bad
       block. The test first hands the die model's header check a read of one such block and expects exactly that
       check to fire, and it fails if no superblock with a factory-bad plane was in use at the first cut. It passes on
       seed 77, where 4 of the 7 factory-bad planes outside the anchors were in superblocks with a header at the first
       cut and all three rebuilds gave the exact map
   * - ``power_anchor_series``
     - twelve cuts, each with an anchor program on its die, with traffic and a requested checkpoint before each, so
       the anchor pages run out and the anchor superblocks switch on the way. Every rebuild is checked for the exact
       map, and after each one the bad-block rows of superblocks 0 and 1 in DRAM may mark no plane that is neither
       factory-bad nor one whose program or erase the dies reported as failed. It passes on seed 78, with 6 anchor
       superblock switches in the 12 cuts and no anchor plane marked bad without a reported failure
   * - ``power_fail_soak_seeds``
     - ``power_fail_soak`` on six more seeds (201 to 206), beside the eight of ``power_fail_soak`` and
       ``power_fail_soak_more``. The failures come from ``+fail_seed`` and are the same on every seed, while the
       traffic and the cut points differ
   * - ``wear_level``, ``wear_level_nogap``, ``wear_level_static``
     - every LBA written once, then a hot share overwritten and the rest never written again (a quarter hot in the
       first two, with FORCE_GAP 1 and 0, half in the third, over 40,000 commands): the largest erase-count spread
       seen at the dies against WEAR_SPREAD + 2, ERASE_COUNT against the dies' own count, wear victims relocated to
       the cold stream and read back
   * - ``refresh``
     - reads concentrated on one closed superblock force it out once REFRESH_READS reads reached it, refresh victims
       equal the superblocks that reached the threshold, and the data reads back
   * - ``stats_exceptions``, ``dram_error``
     - every statistic against the front end's, dies' and DRAM model's own counts, and every exception by code, with
       erase failures, uncorrectable units and DRAM error responses injected. Victims are compared with the erases
       after format less the checkpoint releases of system superblocks. Map hits and misses are only checked to
       cover the host map ops. The throttle counter is compared with the testbench's count of enabled cycles in which
       the block's own count of credits (granted less writes accepted) is zero and none is granted, within four cycles
       per write of CTRL.ENABLE
   * - ``format_twice``
     - a second FORMAT without a reset after a drive has run with GC, then ERASE_COUNT, traffic, a full read-back and
       the statistics, which restart at the FORMAT write
   * - ``format_in_flight``
     - a FORMAT written while host commands, GC and a checkpoint are in flight. The open commands complete, READY
       returns without a reset, ERASE_COUNT reads 0, write buffers whose release never left are taken back by the
       firmware model, and every LBA not written since reads UNMAPPED
   * - ``stats_throttle``
     - statistic 15 read back to back through bursts of 1 to 256 writes, against the testbench's count by the rule of
       ``interface.rst``, with every read interval that disagrees traced cycle by cycle
   * - ``format_refused_keeps_ctrl``
     - on a formatted drive with one LBA written, CTRL = 0, GEO_PAGES = 3 and CTRL = FORMAT and ENABLE. One
       configuration error, CTRL still 0, READY set and FORMAT_BUSY clear, statistics 0 to 3 not restarted, and a READ
       offered for 2,000 cycles is not taken and no credit is granted. GEO_PAGES is written back, the drive enabled,
       and its data must read back
   * - ``format_ignored_keeps_ctrl``
     - a FORMAT with ENABLE 0 and, while it runs, one with ENABLE 1. After a flush and a cut, a FORMAT with ENABLE 1
       written while the rebuild runs. Neither may raise an exception or set CTRL.ENABLE, and once the block is ready
       a READ offered for 2,000 cycles is not taken and no credit is granted. Both drives are then read back
   * - ``settings_while_disabled``, ``settings_while_disabled_no_hot_cold``
     - after format, CTRL.ENABLE set and cleared at once, then GEO_PAGES written 300 times alternately 8 and 4, with
       gaps of 0 to 3 cycles drawn from the seed, while the write points open their first superblocks. With the
       formatted value written back and the drive enabled, 600 writes and their reads must pass with no exception, on
       six seeds of each build
   * - ``stats_count_at_accept``
     - with completions held, 70 READs are offered and the port takes 65 (the test fails if it takes 64 or fewer).
       Statistics 0 to 3 must equal the testbench's count of handshakes at once, after CTRL.ENABLE is cleared and
       after the completions are released. The table is then filled again and FORMAT written, and the statistics must
       read 0 through the drain and the format
   * - ``urgent_idle_exit_small``, ``urgent_idle_exit_small_no_hot_cold``
     - one die of 24 blocks of 4 pages, WM_START, WM_URGENT, WM_SPAN, WM_GAIN and the shifts of WM_METER at their
       reset values, CKPT_SB by its rule, WM_RESERVE 2 and LBA_COUNT at 28%. The first 60% of the LBAs are written,
       then 100 overwrites among them and a flush, and the host goes idle. Within the dies' time to relocate and erase
       every data superblock four times (154,880 cycles), GC must leave urgent mode, and then no program or erase may
       follow for 100,000 cycles. FREE_COUNT, polled over APB and by its lowest value since format, must stay at or
       above WM_RESERVE, with no exception. Four seeds of each build
   * - ``idle_settle_*`` (50 lines)
     - an idle drive within the capacity rule on 1 to 4 dies of 16 to 48 blocks of 4 or 8 pages (and one of 2 channels
       of 2 dies with 64 blocks of 16 pages), WM_RESERVE 1 to 3, 7%, 28% and 50% OP, 60% or 95% of LBA_COUNT written,
       greedy and cost-benefit victims, wear leveling with FORCE_GAP 4 and 0, both builds. After the fill, 100
       overwrites with 8 trims and a flush, GC_URGENT and GC_ACTIVE must read 0 within the dies' time to relocate
       every data superblock four times and stay 0 for 100,000 quiet cycles, FREE_COUNT must stay at or above
       WM_RESERVE with no exception, every LBA must read back as the model has it, and a second burst must complete
       and settle again. LBA_COUNT comes from the specification's formula and is checked against the testbench's
   * - ``reserve_soak_*`` (12 lines)
     - one die of 24 blocks of 4 pages, one die of 32 blocks of 8 pages and 2 channels of 2 dies of 24 blocks, 7% and
       28% OP, WM_RESERVE 1 to 3, both builds: every LBA written, then rounds of full-rate random writes with FUA
       writes, flushes and reads, a large trim at the first urgent status of a round on a coin flip (always in the first
       round that sees urgent mode), checkpoint requests at random and idle gaps of up to 40,000 cycles. With no failure
       injected the free count, polled and by its lowest value since format, must stay at or above WM_RESERVE with no
       exception, and some command must complete in every 100,000 cycles. Two lines inject program failures and check
       only that exception 5 follows a failure and that no data is lost. One line fills the victim selector's event
       queue to its hold level
   * - ``headroom_full_victim_*`` (4 lines)
     - one die of 32 blocks of 4 or 8 pages and 2 channels of one die, 28% and 7% OP, WM_RESERVE 2, the default
       build, with half the data superblocks (70% on two dies) given one or two factory-bad planes. Every LBA is
       written, then rounds of full-rate overwrites of half the LBAs while the other half is read, with
       REFRESH_READS 24, WEAR_SPREAD 2 and FORCE_GAP 0 forcing out full superblocks. The free count, sampled every
       cycle at ``free_count``, must stay at or above WM_RESERVE with no exception, some command must complete in
       every 200,000 cycles and every LBA must read back. Picks are taken at ``pick_valid`` and each victim's units
       are followed to the GC and cold programs that take them. The test fails unless a full victim held more units
       than a superblock with bad planes that it opened
   * - ``headroom_retire_journal``, ``headroom_retire_journal_ring16``
     - one die of 32 blocks of 4 pages, 28% OP, WM_RESERVE 2, CKPT_INTERVAL 0, JOURNAL_UNITS 1 and 16. Every LBA is
       written and a tenth trimmed, then the rest is overwritten at full rate, with a burst of 300 single-LBA trims
       of the trimmed LBAs whenever the free count is at the host floor (WM_RESERVE + 2, up to 12 bursts). While the
       pool is at that floor and the trims not yet in a programmed journal unit fill the ring's places and 12
       FIFO entries, the next host program fails on one plane (up to 8). Every retirement record must reach a
       journal unit on flash with the drop page two above the failed page, the failure exceptions and counters must
       match the dies, some command must complete in every 200,000 cycles and every LBA must read back
   * - ``headroom_journal_floor``, ``headroom_journal_floor_ring16``, ``headroom_journal_floor_no_trims``
     - the same traffic with no failure injected, the last line without the trim bursts: the free count at or above
       WM_RESERVE, no exception, commands completing and the read-back
   * - ``headroom_reserve_limit``
     - one die of 32 blocks of 4 pages, 28% OP, WM_RESERVE 1: every LBA written, then full-rate overwrites in which
       three host programs in a row fail whenever the free count is at the host floor (WM_RESERVE + 2) or below (up to 40).
       Exception 5 must come once per fall of ``free_count`` below WM_RESERVE and name the count it fell to, and
       FREE_COUNT's lowest value must equal the lowest count sampled. A drive that stops completing commands after
       the pool has fallen below WM_RESERVE has reached the limit the reserve sets, which is reported. Any other
       stall fails, and without a stall the failures are matched and every LBA read back
   * - ``trimwait``, ``trimwait_op7`` and their ``_no_hot_cold`` twins
     - one die of 32 blocks of 4 pages, 28% and 7% OP, WM_RESERVE 2, JOURNAL_UNITS 1. Every LBA is written and a
       tenth trimmed, then writes hold the pool at the host floor while single-LBA trims of the trimmed LBAs fill the
       journal. When the journal reports no room, no other trim is open, GC's last victim still counts valid units
       and no erase is due, a trim of one LBA of that victim's highest page is sent (up to 200 attempts). The case is
       reached when such a trim waits 2,000 cycles at the host floor with no journal room; otherwise the test fails
       with "conditions unmet". Some command must complete in every 200,000 cycles, the free count must stay at or
       above WM_RESERVE with no exception, and every LBA must read back
   * - ``recfill_ring1``, ``_ring4``, ``_ring16``, ``_interval_ring4`` and their ``_no_hot_cold`` twins
     - one die of 24 blocks of 4 pages (32 on the interval lines), 28% OP, WM_RESERVE 2, JOURNAL_UNITS 1, 4 and 16.
       Every LBA is written and then overwritten at full rate; at the host floor two single-LBA trims of unmapped
       LBAs and a flush go every 300 cycles, and a checkpoint is requested while a victim is in flight (CKPT_INTERVAL
       48 on the interval lines). Erase records are followed from the DRAM writes into the journal ring to the
       completion of the program that carries them, and no erase may be sent before its record's program has
       completed. The case is reached when the pool is at the host floor with an erase record waiting in the ring,
       a checkpoint busy and a flush open with trim records not yet on flash. Some command must complete in every
       200,000 cycles, the free count must stay at or above WM_RESERVE with no exception, and every LBA must read
       back
   * - ``rplread_landing``, ``rplread_discard``, ``rplread_held``
     - 2 channels of 2 dies, 32 blocks of 8 pages, 28% OP, WM_RESERVE 2. Each round writes 128 fresh LBAs with the
       program of one of them made to fail, and keeps READs going, one every 2 cycles and one per LBA every 32
       cycles at most, to the LBAs not yet programmed, first those on the failed plane and those not yet sent to a
       die. Between them go READs of units already programmed. The round ends once every unit of the burst is
       programmed, which must happen within 100,000 cycles. Every READ is checked against the reference model, so a
       re-placed unit must read BUFFER_HIT or OK with its data. In ``rplread_discard`` each LBA of the failed plane
       gets a WRITE or a TRIM behind two READs of it once the die reports the failure, and the READs sent before it
       must return the older data. In ``rplread_held`` the copies of hits on those LBAs in the 1,000 cycles after
       the failure are held 6,000 cycles, and the block must not release a buffer before its copy-done. The
       re-placement CAS answers are taken from the allocator's map port for coverage. A line fails unless some CAS
       has READs of its LBA accepted within 64 cycles before and after it (``rplread_landing``), some CAS is
       discarded and some READ is still open when the WRITE or TRIM of its LBA is accepted (``rplread_discard``),
       or some held hit comes before its unit's CAS (``rplread_held``)
   * - ``rplread_random``
     - the same drive with random writes, reads, trims, 5% FLUSH and 5% FUA over LBAs 0 to 1,499, 40 commands
       outstanding, three READs in five of the last 128 LBAs written, and 8% of the programs other than anchors
       failing on their lowest plane, 14 at most. The program failures are matched as in every ``fail_*`` test
   * - ``sysbound_op7``, ``sysbound_op7_requests``, ``sysbound_op7_requests_minimal``
     - one die of 24 blocks of 4 pages, WM_RESERVE 2, WM_START 0x000C0008, WM_URGENT 0x00060004, 128 GC buffers,
       JOURNAL_UNITS 1, CKPT_INTERVAL 0 and 7% OP by the capacity rule. Every LBA is written once, LBAs 0 to 30 are
       trimmed, and random writes of the others follow at full rate with 32 commands outstanding. Whenever
       FREE_COUNT reads 4 or less (read every 64 cycles) two one-LBA trims of unmapped LBAs and a FLUSH are queued,
       one group per 300 cycles at most and while fewer than two of its FLUSHes are open. The ``_requests`` lines
       also write CKPT_CTRL.REQUEST every 2,000 cycles at the floor while GC is active. Some command must complete
       in every 200,000 cycles, and the peak of closed system-stream superblocks seen at the flash ports is printed
   * - ``flushstorm_op7_ring1`` to ``flushstorm_op28_ring16_minimal`` (12 lines)
     - one die of 24 blocks of 4 pages, WM_RESERVE 2, 128 GC buffers, CKPT_INTERVAL 0, at 7% and 28% OP, with
       JOURNAL_UNITS 1, 4 and 16, on the default and the minimal builds: random writes with frequent FLUSHes and
       trims of unmapped LBAs, and CKPT_CTRL.REQUEST every 2,000 cycles at the floor while GC is active. Commands
       must keep completing, and the monitor below must not fire
   * - ``smoke_sys_bound`` and any line with ``+sys_bound_check``
     - a monitor of the flash ports counts closed system-stream superblocks (a superblock whose programs carry the
       system stream in their spare, closed once its last data die-page is programmed and released by an erase of
       one of its blocks, anchors 0 and 1 and superblock 4,095 left out) and fails the test once the count passes
       the closed system-stream superblocks that the capacity rule holds back. The count restarts at a reset and at
       FORMAT
   * - ``urgent_traffic_exit_small``, ``urgent_traffic_exit_small_no_hot_cold``
     - one die of 24 blocks of 4 pages with 60% of LBA_COUNT written, then random overwrites paced at one per 200
       cycles. Once GC has packed the data, STATUS.GC_URGENT must fall and stay 0 through the measured writes, with
       WM_URGENT_CUR equal to the model's capped watermarks and the free count at or above WM_RESERVE
   * - ``dry_stop_trim_resume_*`` (4 lines)
     - one die of 24 blocks of 4 pages at 28% OP and one channel of 2 dies at 10%, WM_RESERVE 2, both builds, two
       seeds. LBAs are written in order in whole superblocks without a flush, and full superblocks are forced out by
       refresh until GC's write points hold their superblocks and the free count is below start_on, with one more
       superblock of new LBAs after the last pick. Every closed data superblock is then full by the model. Within
       the last GC work, 1,024 cycles and 256 more, STATUS must read GC_ACTIVE, GC_URGENT and THROTTLE 0 and no flash
       or AXI request may follow for 60,000 cycles. A trim of the first half of the first superblock must then give
       exactly one ordinary victim, picked at a count between the trimmed one and S - 1 and erased, after which GC
       stops again in the same bound. Every LBA is read back
   * - ``dry_stop_host_writes_*`` (4 lines)
     - the same drives, with room left for new LBAs. Once GC has stopped, the rest of LBA_COUNT is written in bursts
       of up to 32, each sent with all 56 credits back, and STATUS must read GC_ACTIVE, GC_URGENT and THROTTLE 0 in
       every poll, with no throttle cycle counted. Overwrites of the first half of the first superblock must then give
       GC a victim from that superblock, and FREE_COUNT, polled and by its lowest value since format, must stay at or
       above WM_RESERVE. Every LBA is read back
   * - ``dry_stop_wear_*`` (4 lines)
     - the same drives filled with whole superblocks. With WEAR_SPREAD 61 checkpoint requests cycle the free pool
       until the dies have seen an erase-count spread of 3, GC must stop as above, and WEAR_SPREAD 1 with FORCE_GAP 0
       must then force a wear victim, the oldest closed superblock, full at its pick and relocated to the cold stream
       where it exists. ERASE_COUNT must match the dies' counts and every LBA is read back
   * - ``format_geometry_too_small``, ``format_geometry_smallest`` (and ``_no_hot_cold`` lines)
     - FORMAT on 2 and 3 blocks and on the largest refused number, START on it, and FORMAT on 16 blocks with
       WM_RESERVE 3 must each raise one configuration error, start nothing and keep CTRL. The smallest legal geometry
       with a capacity by the rule (one die of 4 pages) is then formatted, every LBA at 28% written, overwritten twice
       over at random and flushed, and the idle drive must settle as in ``urgent_idle_exit_small``
   * - ``geo_bound_*`` (24 lines)
     - FORMAT at the bounds of the geometry registers, on both builds: one die of 24 blocks of 4 pages, the smallest
       blocks per plane (2W + WM_RESERVE + 6) of one die of 4 pages at WM_RESERVE 0, 1, 2 and 200, the largest
       WM_RESERVE that one die of 24 blocks and 2 channels of 2 dies of 16 blocks accept, 897 blocks with WM_RESERVE
       882 (884 without the cold stream), where CKPT_SB is 3, and 8 channels of 8 dies at the smallest blocks for
       WM_RESERVE 1. Each neighbour outside a bound (one block fewer and 4,097 blocks, WM_RESERVE one higher, 3 and
       1,025 pages, 0 and 9 channels or dies) must raise one configuration error at FORMAT and at START and start
       nothing. The format must end within 4 x GEO_BLOCKS x (tERASE + tPROG) + 100,000 cycles with no exception. Every
       LBA (28% by the capacity rule, or half a superblock where the rule gives none) is written, overwritten by half,
       flushed and read back against the model, and a requested checkpoint must complete. The idle drive must then
       reach GC_ACTIVE and GC_URGENT 0 within the dies' time to relocate and erase every superblock not free four
       times, and keep them 0 with no flash operation or AXI burst for 100,000 cycles, with the free count at or
       above WM_RESERVE. A flushed burst, a power cut and a rebuild follow. Four ``_one_superblock`` lines write a
       whole superblock of LBAs at the smallest geometry of WM_RESERVE 2 and of the CKPT_SB 3 case, and two
       ``_long_burst`` lines make the burst 400 writes at the smallest geometry of WM_RESERVE 2 (known failures)
   * - ``later_bbt_drain_fail``, ``later_bbt_drain_fail_in_flight``
     - RC2: GC running on slow dies, the bad-block rows copied to a new base and BBT_BASE written, then a FORMAT, and
       the next program and erase that finish in the drain fail. After READY the row at the new base must mark each
       failed plane and the dies must have seen no erase of it. The ``_in_flight`` line fails an erase before the
       FORMAT instead, and copies the rows and writes the FORMAT while that row's write to the old base is
       unanswered. Its copy also marks one more plane of the same die, which must stay marked and unerased
   * - ``later_rebuild_geometry_blocks``, ``later_rebuild_geometry_channels``
     - RC3: every LBA written and flushed, a cut, and START with GEO_BLOCKS 24 instead of 48, or with one channel
       instead of two. The test takes a refused START, a failed rebuild or an exact read-back, and fails on DONE with
       LBAs that read other than the model allows. Both rebuilds fail with info 3
   * - ``later_idle_before_format``
     - RC5: every setting written and a checkpoint requested after reset, with no FORMAT. For 20,000 cycles no AXI or
       flash request, STATUS 0, no exception and a closed command port. The FORMAT then takes the MAP_BASE written
       last, and after a checkpoint 512 map entries at that base name units of their own LBAs
   * - ``later_format_base_align``
     - RC5: FORMAT with MAP_BASE 32 bytes off 64 and with FOOTER_BASE 2 KiB off 4 KiB. The documents do not list
       either as a configuration error, so the test takes one configuration error, or a drive that keeps to the AXI
       and flash-port rules and reads its data back. A known failure
   * - ``later_wm_run_time``
     - RC6: half the LBAs written, then WM_RAW_UNITS, WM_RAW_RECIP, SB_TOTAL and CKPT_SB written for a drive of twice
       the blocks. Before, after and with the values restored, WM_STATE and the watermarks in use must equal the
       watermark table of ``interface.rst`` computed by the testbench (checked first on the specification's worked
       example), and they must change with the values written
   * - ``later_refresh_split_reads``
     - RC8: 16 GC buffers, so GC splits die-page reads under steady overwrite, then REFRESH_READS + 40 host reads of
       the fullest closed superblock. The superblock must be forced out and erased, and the refresh victims must equal
       the superblock lives whose host reads reached REFRESH_READS. The test fails if no read was split
   * - ``later_journal_slots``, ``later_journal_slots_wide``
     - RC11: 12 (48) trims each followed by a flush, then a cut. Every journal unit that the rebuild reads must land
       on a 4 KiB slot from REBUILD_BASE + 8 KiB to + 136 KiB, each unit in a slot of its own when there are 32 or
       fewer and all 32 slots used when there are more, and no other unit may be read into the slots
   * - ``review_format_buffered``, ``review_format_release``
     - FM1, FM4, FM13: 40 writes buffered and a port that takes a command in every cycle when FORMAT is written with
       ENABLE set. The open commands complete, READY returns, the buffered LBAs read UNMAPPED, and no release follows
       the firmware model taking back the buffers it still holds. The second line adds completion backpressure
   * - ``review_format_anchor``
     - FM2: a failed anchor program marks a plane that still holds older anchors, a second FORMAT, traffic, a flush
       and a cut. The rebuild must load the new drive's anchor
   * - ``review_format_drain_fail``
     - FM14: GC running on slow dies, a FORMAT, and the next program and erase that finish in the drain fail on their
       lowest plane. After READY the bad-block row at BBT_BASE marks every failed plane, the die model saw no erase of
       it since the failure, and the die model's check of programs and erases on failed blocks holds through a fill
       and random traffic on the new drive
   * - ``review_format_after_failed_rebuild``
     - FM2 after a power cut: a failed anchor program, a cut, a rebuild that fails with info 2 (LBA_COUNT changed), a
       FORMAT with the failed plane marked bad, traffic, a flush and a cut. Format's first anchor must be above every
       old anchor left on flash, and the rebuild must load the new drive's anchor. The test fails if no old anchor is
       left, since the case did not arise then
   * - ``review_erase_count_rebuilds``
     - RB12: three cuts with no erase between them. Every free superblock's count in the rebuild's table image
       equals the dies' count
   * - ``review_journal_retry``
     - RB2: 2,600 LBAs each trimmed and then written while a journal die-page fails on its lowest plane, then a flush
       and a cut. Every LBA must read its write
   * - ``review_footer_retired_plane``
     - RB1: a host program fails after a checkpoint, GC empties and erases the superblock, its next life closes with a
       footer, then a flush and a cut with no checkpoint since the failure. The failed plane is kept off the die that
       holds the footer. The test fails if a checkpoint ran in between, since the case then did not arise
   * - ``review_ckpt_same_c``
     - RB4: a trim of all LBAs from 1,024 up walks across two checkpoint starts. LBA 5 is written after the first
       completes, and the cut comes once the second has programmed its first map units. No LBA may map to a unit that
       was never programmed
   * - ``review_footer_erase_fail``
     - RB1 with an erase failure: GC's erase of a victim fails on one plane off the footer's die, the superblock's
       next life closes with a footer, then a flush and a cut with no checkpoint since the failure
   * - ``review_rebuild_base``
     - RB14: START with REBUILD_BASE off a 4 KiB boundary raises the configuration exception and reads no flash, then
       the drive rebuilds from an aligned base
   * - ``regs_access``
     - the register table of ``interface.rst`` at the APB port before format: every reset value, the writable bits of
       each RW register (all ones, all zeros, random byte strobes on LBA_COUNT), writes to RO registers ignored
       without PSLVERR, the bits of CTRL and CKPT_CTRL that read 0, and PSLVERR with 0 read data on reserved, unmapped
       and unaligned offsets. Then FORMAT with no channel, with 3 pages a block and with 15 GC buffers, and
       REBUILD_CTRL.START with no die, each refused with one configuration error of info 0, irq_o high until the pop,
       and READY and FORMAT_BUSY left low. Then 276 such FORMAT writes with nothing popped, which must leave 16
       entries, a dropped count of 255 and the overflow bit, and 16 pops that each take one configuration error, the
       first clearing the dropped count and the overflow bit. No write credit and no ready command port before
       ENABLE. A legal format and traffic follow
   * - ``status_after_reset``
     - STATUS read four times in the first 300 cycles after reset, before anything is written, against the 0 of the
       power-on sequence
   * - ``journal_serials``
     - a storm of 3,000 trims with no flush after 256 writes, then one flush. The journal units that the dies take
       after format must carry serial numbers from 0 with none missing or repeated, come from their place in the
       ring (``JOURNAL_BASE + 4096 x (serial mod 16)`` for the testbench's 16 units), hold one record per trim, and
       be full unless a checkpoint ran during the storm
   * - ``journal_flush_empty_unit``
     - 128 trims fill one journal unit, which goes out without flush, and a FLUSH then finds no record to send. The
       dies must take exactly two journal units: serial 0 with 128 records and serial 1 with none
   * - ``journal_ring_one_unit``, ``journal_ring_two_units``
     - JOURNAL_UNITS 1 (or 2): 400 writes, five rounds of a trim of two units and a flush, a cut, a rebuild with
       every register written again, and five more rounds. The DRAM model's area check (``+dram_regions``) fails on
       any write of the block outside the areas of ``interface.rst`` and ``durability.rst``, the journal ring of
       JOURNAL_UNITS places included
   * - ``copy_done_across_reset``, ``copy_done_across_reset_four``
     - 400 writes and a flush, then pairs of a write and a read of one LBA until one (or four) reads complete
       BUFFER_HIT while the front end takes 3,000 cycles to copy. ``rst_ni`` is pulsed for 4 cycles with DRAM and
       flash kept, and the front end sends the owed copy-dones 1 to 40 cycles after the release. After the rebuild
       and its read-back, 300 random commands and 8 reads of written LBAs are in flight when a FORMAT with ENABLE is
       written, with copies still taking 3,000 cycles. Every command open at the FORMAT must complete within 50,000
       cycles and READY must return. Writes and reads on the new drive follow, every write buffer must be released
       within 50,000 cycles of a flush, and the final read-back ends the test
   * - ``rebuild_ckpt_copy_bad_data_*``
     - 1,200 random commands over 1,500 LBAs, a flush, a requested checkpoint, 200 more commands, a flush and a quiet
       drive, then a cut. The die model makes one copy of a map-table (``map``), superblock-table (``sbt``) or
       bad-block (``bbt``) unit of the newest anchor's checkpoint UNCORRECTABLE in its data only, and holds back the
       data read of the good copy (``bad_first``) or of the bad one (``bad_last``) by 5,000 cycles, its DRAM data and
       status with it, and fails if the reads then come in the other order. Rebuild must complete, and every LBA must
       read as the power-loss rule allows
   * - ``write_no_credit``
     - the completion port is held until the front end has spent every credit on open writes, then one more WRITE is
       sent without a credit. It must complete INVALID once the port is released, and the final read-back shows that
       it left the map alone
   * - ``rebuild_start_ckpt``
     - REBUILD_CTRL.START written while a requested checkpoint shows CKPT_STATUS.BUSY, in three rounds with writes
       between. REBUILD_STATUS and REBUILD_CYCLES must keep their values, READY must stay set, and the checkpoint must
       complete
   * - ``victim_choice_greedy``, ``victim_choice_cost_benefit``
     - after a fill, the oldest full superblock is trimmed to 5/8 of S and the newest to 5/12 of S, then overwrites
       spread one LBA at a time over the other full superblocks lower the free count until GC reads a victim. Greedy
       must take the newest first (the lower bucket) and cost-benefit the oldest, whose ``(S - c) x age / c`` is
       higher. The overwrites leave every other superblock at 3/4 of S or more, so its score stays below the oldest
       one's
   * - ``victim_choice_third``
     - ``victim_choice_cost_benefit`` with the second newest full superblock also trimmed, to 1/2 of S, so the oldest
       sits in the third lowest bucket that holds a superblock and must still be taken first
   * - ``victim_choice_seq_high``
     - ``victim_choice_cost_benefit`` with SEQ_INIT 4,096 below 2\ :sup:`32`, so the sequence crosses into its high
       word during the fill. The oldest superblock closed below 2\ :sup:`32` and the newest above it, and the oldest
       must still be taken first
   * - ``victim_choice_aged``
     - cost-benefit with wide ages: after the fill one LBA is trimmed again and again, each trim taking a sequence
       number, until the oldest superblock is 65,836 sequence numbers old. The oldest is trimmed to 1/2 of S and the
       newest to 5/8 of S, and the oldest must be taken first. The newest stays below 2\ :sup:`16` and the oldest only
       just passes it, so a score that dropped the age's high half would take the newest
   * - ``refresh_series``
     - a drive that only reads, with FORCE_GAP 1 and GC idle: reads concentrated on four closed superblocks in turn,
       each of which must be erased after it reaches REFRESH_READS, and refresh victims must equal the superblocks
       that reached it
   * - ``smoke_macros``
     - ``smoke`` on the macro build of the RAM wrappers (``HSW_ASAP7_MACROS`` with the simulation models of the
       platform's RAM macros)
   * - ``smoke_*``, ``random_mix_*``, ``erase_fail_*``, ``fail_overwrite_trim_*``, ``power_format_cut_*``
     - the same tests on each reduced build (``no_hot_cold``, ``no_wear_level``, ``no_refresh``, ``minimal``), passed
       to the testbench as parameters by the runner's ``build=`` field. ``wear_level`` and ``refresh`` need the
       feature they test and are not run on the builds without it

Every ``fail_*`` test matches the exceptions of code 2 and 3 one for one with the failed programs and erases seen at
the dies, checks counters 23 (planes retired after a program failure), 24 and 25 against the dies' own record, fails
on an exception-queue overflow, and checks that every re-placement CAS was answered. The failure tests with power
cuts run the same match over the failures since the last reset, once per run before a cut or at the end, because the
counters and the exception queue start over at a cut. ``power_fail_system`` only matches its program-failure
exceptions, before each round's checkpoint starts.

Over-provisioning drop
----------------------

The requirement asks for flat throughput through a run-time drop from 28% to 7% over-provisioning. In
``flat_28_to_7`` the drive has the geometry of ``flat_7`` (2 dies, 256 blocks of 8 pages, WM_RESERVE 1) and exports
the 7% LBA count of the capacity rule from format on, 53,791 LBAs. The host first uses only the 41,644 LBAs of the
28% count and later starts writing the others, as a host does that grows its data set into a drive it has not
filled. The run has five phases:

1. Preconditioning, not measured. The 41,644 LBAs are written once in order, then 20,000 uniform random overwrites
   go to them, as in ``flat_7``. The testbench then waits until every write has completed.
2. Steady state at 28%: 8,192 random overwrites of the same LBAs.
3. Widening: the 12,147 new LBAs are written in order, and each is followed by one random overwrite of one of
   the LBAs written so far. One write in two adds an LBA, so this phase takes 24,294 writes and the effective OP falls
   evenly from 28% to 7% while the random overwrite of steady state goes on.
4. Settling: 20,000 random overwrites of all 53,791 LBAs, the preconditioning count of ``flat_7``, after which the
   7% state counts as settled.
5. Steady state at 7%: 8,192 random overwrites of all LBAs.

Phases 2 to 5 are one measured run of 60,678 writes with no pause between phases. Every window of 1,024 consecutive
completed writes in it, those over the widening and the settling included, must reach 0.70 of the mean rate of the
whole run, and the free count must stay above WM_RESERVE throughout. The counts are those of ``flat_7`` and the
rate of one new LBA in two writes, and they were set before the run was measured. For each block of 1,024 writes
the testbench prints the cycles taken, the range of the free count, start_on, urgent entries and cycles, the cycles
in which writes were allowed without metering, the credits granted, the picks with their mean valid count, effective
OP, the victim valid ratio and the valid total.

Mapping throughput with GC
--------------------------

The mapping-throughput requirement is about the map path, so its test must run on a drive whose flash can take the
load. ``map_throughput_gc`` runs on the testbench's default 4 dies, where the dies are busy about two thirds of the
window at 12 cycles per command, so the flash and not the map path sets its rate. ``map_throughput_gc_full`` runs on
the specification's 8 channels of 8 dies with 4 planes each. We use the specification's die count because it sets
how many programs and reads run at once, and so how much GC and host traffic the flash can absorb behind the map
path. Blocks and pages are scaled down instead, which changes the number of superblocks but not the parallelism.

.. list-table::
   :header-rows: 1

   * - condition
     - setting
   * - geometry
     - 8 channels x 8 dies x 4 planes, 32 blocks of 4 pages, 28% over-provisioning (49,939 LBAs)
   * - die timings
     - read 30, program 150, erase 300 cycles
   * - DRAM
     - 150-cycle latency, random AXI backpressure (20% stall and 20% gap on every channel)
   * - host
     - at most 64 commands in flight, no issue gap, 10% completion stall
   * - map hit rate
     - about 50%: half the commands go to 2,048 hot LBAs, half anywhere, over an LBA space about three times the
       map cache's reach of 16,384 LBAs. The test fails as a condition unmet outside 0.40 to 0.60
   * - GC
     - steady state: every LBA written once and then 40,000 random overwrites before the window, watermarks as in
       ``map_throughput_gc``, up to 128 relocations in flight (the allocator's limit). GC must relocate in the window
   * - window
     - 8,000 commands, half reads and half writes, from the end of preconditioning until the last one is accepted

The test reports the figures below over the window and fails if fewer than one command per 8 cycles is accepted.

.. list-table::
   :header-rows: 1

   * - figure
     - how it is counted
   * - cycles per command
     - window cycles over host commands accepted in the window (target 8 or fewer)
   * - map hit rate
     - statistics MAP_HITS over MAP_HITS plus MAP_MISSES across the window
   * - relocations in flight
     - peak and mean over the window's cycles, from the allocator's relocation pool
   * - record queue full
     - cycles in which the validity tracker's record queue was full
   * - die busy
     - busy die cycles over window cycles times 64 dies
   * - host write-credit wait
     - cycles in which the front end had no write credit from the watermark meter

The last run (``make test TESTS=map_throughput_gc_full``, seed 81, 94 s) gave the figures below. The map path met
the rate, but the run fails as a condition unmet, because the hit rate of statistics 5 and 6 was 0.38. Those
counters take in the GC CASes as well as the host ops. Host ops hit 0.59 of the time, while the CASes, which go to
the LBAs of victims and so mostly miss, hit 0.23 and made 59% of the lookups. The test is listed in
``dv/known_failures.txt`` until it is settled which of the two rates the requirement means.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cycles per command
     - 7.11 (7,999 commands in 56,834 cycles)
   * - map hit rate
     - 0.38 (host ops 0.59, GC CASes 0.23)
   * - relocations in flight
     - peak 121, mean 78.0 (11,420 GC units in the window)
   * - record queue full
     - 0 cycles
   * - die busy
     - 0.10
   * - host write-credit wait
     - 46,029 of 56,834 cycles

Write-amplification model
-------------------------

The C model places every unit that the block programs, so ``gc_steady`` can compare all programs over host writes
on the same command stream. It works on transactions. A die-page counts as programmed as soon as it is full or
padded, and a checkpoint runs whole at the point where it is triggered. The model writes:

* host units at their acceptance, and GC units as victims are relocated at the meter's pace (``S - c`` host credits
  and the proportional term for each victim), into the GC stream, or into the cold stream from a GC-stream victim
  when the build has ``HotColdEn``. Pads and system units take host credits as host writes do;
* the footer of every superblock it closes, system superblocks included. That is ``F = ceil(T/256)`` footer units
  and the pads after unit ``F - 1`` in its plane;
* a journal unit for every 128 trim and erase records. A full unit goes with flush when it takes the ring's last
  place (JOURNAL_UNITS, at most 32). Every erase of a victim adds its erase record and then waits like a flush, and the
  superblocks a checkpoint releases add their records together and wait once. When a flush, a FUA write, an erase or a checkpoint waits, the open unit goes
  early with flush, or an empty unit does when the open one holds no record and an earlier unit still waits in a
  part-filled system die-page;
* a checkpoint at format, every CKPT_INTERVAL host write units counted from the start of the last checkpoint (with
  CKPT_CTRL.PERIODIC set), on every CKPT_CTRL.REQUEST written after format, at the end of every rebuild, and
  whenever more than CKPT_SB + 1 closed system superblocks wait (at most one per command). Each writes the map table
  (``ceil(LBA_COUNT x 4 / 4096)`` units), ``ceil(GEO_BLOCKS / 128)`` superblock-table units and as many bad-block
  units, the last of them with flush, then the record with flush and one anchor unit. It releases up to 64 system superblocks closed before it
  started;
* pads of the host stream's part-filled die-page at a flush and behind a FUA write's unit, of the system stream's
  die-page behind a unit with flush, and of the GC and cold streams' die-pages when an erase barrier or a checkpoint
  waits while the GC engine writes nothing into that stream (see the questions below).

Victims come from 32 buckets by valid count, *c* in bucket ``min(31, c >> k)`` with ``k = max(0, ceil(log2(S)) -
5)``, and never from the bucket of a full superblock. Closed system-stream superblocks are in no bucket. Each bucket
is kept in the order its superblocks entered it, at their close or when a falling count moved them in from another
bucket, and its head is the first. Each bucket also has a tracked minimum, changed by exactly two events. When a
superblock of the bucket closes, moves in or loses a valid unit, it becomes the tracked minimum if the bucket has none
or its count is lower than the tracked one. When a superblock leaves the bucket (its count moved it to a lower one,
or it was picked), the tracked minimum is cleared if it was that superblock. A cleared minimum stays empty until the
next event, so a superblock with a low count can sit unseen behind the head.

Greedy takes, from the lowest bucket that holds a superblock, its tracked minimum if that count is lower than the
head's, and the head otherwise. Cost-benefit (CTRL.COST_BENEFIT, ``+cost_benefit=1``) takes a candidate from each of
the four lowest buckets that hold a superblock, the tracked minimum or the head where there is none, and picks the
highest ``(S - c) x age / c``. The age is the distance in sequence numbers since the close, saturated to 32 bits. An
empty superblock beats every other, and the candidate of the lower bucket wins a tie. ``gc_steady`` runs greedy, and
at its S = 1,008 a bucket is 32 units wide.

Every grant, to any stream, takes the free superblock with the lowest erase count, and among equal counts the one
freed first. A count more than 63 above the lowest free count is taken as the lowest plus 63. Format puts the
superblocks into the pool in ascending number, and a checkpoint releases its system superblocks in ascending number.
Erase counts start at 0 and every release adds one.

The model has no events for uncorrectable and retirement records, program failures and their re-placements and
pads, wear-leveling and refresh victims, or the checkpoint that the wear unit asks for. After a cut it keeps its
own layout and only adds the rebuild's checkpoint. It starts no checkpoint on a count of superblock grants. Its free
pool hands out its last WM_RESERVE superblocks like any other, where the block refuses them to host and GC writes.

``gc_steady`` prints a table with each kind of programmed unit for the block and for the model, and each one's share
of all programmed units: host, GC (and the cold part of it), pads of each stream, footer units and the pads of footer
die-pages, journal units, the four checkpoint parts and anchors. It also prints the model's checkpoints by trigger.
The block's units are counted at the flash ports by spare type, the spare's stream and the checkpoint part, and
units of a failed plane are left out. A pad in a die-page with footer units counts as a footer pad. The spare of a
system-stream pad does not tell a journal pad from a checkpoint pad, so the block has one figure for both. The
write amplification is all programmed units over host writes, each side's own, and the test misses its target when
the two differ by more than 5%.

In the last run of ``make test TESTS=gc_steady`` (the final ``.ci/run`` of this round) the two differ by 3.4% (block
2.368, model 2.291), inside the target of 5%. Every erase waits for a journal unit that holds its erase record, so both
sides write about one journal unit and a padded system die-page for each victim (47 and 45 journal units, 761 and
731 system pads), and each wrote one checkpoint with both copies of its units in the window. The block relocates
1,167 units more, while the model's victims hold 25.8 fewer valid units at the pick on average (4.4% below the
block's), and the block pads the host stream 212 times against the model's 6. The figures of the probe below are
from the run before. The testbench's probe of the victim
selector found 1 of the block's 48 picks with a lower count still listed, 0.2 units above it on average over all
picks. The model, driven from a scratch C program on
the same geometry with a ``rand()`` stream (not kept), also took the lowest count of its closed superblocks at each
of its 107 picks. 15 of them came from a tracked minimum below the head. The same test with the model as it was before
the tracked minimum and the free pool order (a scratch copy, same design and seed) gave the model 2.271, 25,020 GC
units and 542.4 valid units at the pick, so on this stream the two rules move the model's figure by 0.1%.

.. list-table:: ``make test TESTS=gc_steady`` (seed 9, 50,077 LBAs, 20,000 measured writes, greedy)
   :header-rows: 1

   * - units
     - block
     - model
   * - host
     - 19,996
     - 20,000
   * - GC (all relocations)
     - 25,781
     - 24,614
   * - of which cold stream
     - 14,880
     - 13,507
   * - pads, host stream
     - 212
     - 6
   * - pads, GC stream
     - 139
     - 93
   * - pads, cold stream
     - 128
     - 46
   * - pads, system stream
     - 761
     - 731
   * - footer
     - 188
     - 180
   * - journal
     - 47
     - 45
   * - checkpoint map table
     - 98
     - 98
   * - checkpoint superblock table
     - 2
     - 2
   * - checkpoint bad-block table
     - 2
     - 2
   * - checkpoint record
     - 2
     - 2
   * - anchor
     - 1
     - 1
   * - total
     - 47,357
     - 45,820
   * - write amplification
     - 2.368
     - 2.291
   * - victims in the window
     - 48
     - 48
   * - mean valid units at pick
     - 581.6
     - 555.8
   * - mean free superblocks
     - 4.95
     - 4.48

The same line of the test list with ``+cost_benefit=1``, run from a scratch list through ``make test`` and not kept
in ``dv/tests.txt``, gave block 2.250 and model 2.263 (0.6% apart), 24,432 and 24,914 GC units, and 561.7 and 543.3
valid units at the pick. The block's probe there reported 4 of 48 picks with a lower count listed, which cost-benefit
allows.

Several rules of the specification leave the count open, and the model settles them as follows:

* Whether closed system-stream superblocks sit in the buckets is not stated. They are never victims, but if the block
  keeps them there, "the lowest bucket that holds a superblock" could be one that holds only system superblocks. The
  model keeps them out.
* Greedy uses the tracked minimum only when its count is below the head's, while cost-benefit takes the tracked
  minimum whenever the bucket has one, even at a count above the head's. The model follows the text for both, but
  the difference may not be intended.
* The cost-benefit score could be compared exactly or after an integer division by *c*, which turns near ties into
  ties. The model compares exactly. The text says the earlier candidate wins a tie, and the model takes that to mean
  the lower bucket.
* The age of the cost-benefit score is a "sequence distance", but the text does not say which numbers count (host
  and GC units, journal records, system units). The model counts placed data units and trim records.
* The order "freed" is not stated for the superblocks that format puts into the pool, nor among the superblocks that
  one checkpoint releases together. The model takes ascending superblock number in both cases, and it counts
  superblocks with capped erase counts (over the lowest plus 63) as equal, freed-first among them.
* The erase barrier and a checkpoint pad a stream after 512 cycles without a commit. The model has no cycles, so it
  pads the GC and cold streams that the current victim does not write and never pads the host stream for them. On
  a scratch C driver of the earlier model these pads added 1% to its figure.
* A FLUSH pads the host die-page at once, but writes sent before it that have not yet taken their sequence can fill
  that die-page first in the block. The model counts every write sent before the flush as placed.
* Whether a CKPT_CTRL.REQUEST written while a checkpoint runs is kept or dropped is not stated. Every checkpoint of
  the model is over before the next command, so the question does not arise there.
* When one checkpoint fills more than CKPT_SB + 1 system superblocks, as with 4 pages per block and CKPT_SB at 0
  (``counts_vs_map``, ``power_trim_ckpt``), the system-stream rule asks for the next checkpoint after every one,
  because the superblocks a checkpoint closes after its ``C`` are only released by the next. The model then runs one
  checkpoint per command.
* The pads of a footer die-page could count as pads, which are charged to the host credits, or with the footer,
  which is not. The model does not charge them.

Unit benches
------------

The requirements give a bench of its own only to the hardest units, and seven keep one: the map cache and update
engine (``dv/unit/map/``), the write allocator (``alloc``), the flash scheduler (``sched``), the GC engine (``gc``),
the checkpoint engine (``ckpt``), rebuild (``rebuild``) and the watermark controller (``wm``). The map path has the
fullest bench, with its own reference model, random and directed tests, a 150-cycle DRAM with backpressure and
reordering, resets in mid-traffic with an op in the first cycle after, and five directed cases from the pipeline
model (``map_cex_*``). It measures the read-hit stream (one op per cycle) and the fills outstanding (32). The other
six have the benches written to debug them, each with a reference model in the bench.

Removed benches
~~~~~~~~~~~~~~~

The benches of the common blocks, ``map_smoke``, the command intake, the journal, the register file, the superblock
manager with the victim selector, the validity tracker and wear leveling were removed. Before that we compared their
cases with the top-level tests by reading both, and moved into new top-level tests those that the ports can show and
that no top-level test made. The table gives, for each case, the top-level test that makes it now, or the reason the
ports cannot show it. Where a case is still open, the table says so, and `Not covered yet`_ lists it too. The planted
faults of these units name top-level tests in the mutant table (`Mutants and models`_).

.. list-table::
   :header-rows: 1

   * - bench
     - case
     - top-level test, or why not at the ports
   * - common
     - FIFO order, full and empty under random pushes and pops
     - every test, through the FIFOs' own handshake assertions
   * - common
     - the FIFO's count, its clear, and a push and a pop in every cycle in its RAM form
     - not at the ports: the count is internal, and no port figure rests on one FIFO's rate
   * - common
     - the AXI mux: clients arbitrated onto one port, the client in the ID's top bits, responses routed back by ID
     - ``smoke``, ``random_mix`` (AXI backpressure), ``map_throughput`` (150-cycle DRAM). The DRAM model checks burst
       type, size, alignment, 4 KiB crossings and stable payloads on every burst
   * - common
     - the format fill: bursts of 16 beats or fewer, at most 32 bursts waiting for B, the fill client's ID
     - not checked at the ports, because ``interface.rst`` sets no burst length or outstanding limit for the fill
   * - common
     - the format fill writes every byte of the tables
     - ``smoke`` (reads of unwritten LBAs return UNMAPPED) and ``counts_vs_map`` (valid counts from zero). A byte
       written twice cannot be seen at the ports
   * - common
     - the RAM wrappers: a read sees the word from before a write to the same address in the same cycle
     - not at the ports, a rule of the wrapper's own pins. ``smoke`` and ``smoke_macros`` run both builds of the
       wrappers
   * - ``map_smoke``
     - host, GC and trim ops against a reference with 150-cycle DRAM, conflicting sets, reset under traffic
     - ``map_throughput``, ``gc_overwrite_race``, ``reset_mid_traffic``, and in the map bench ``map_unit_large_mix``,
       ``map_unit_set_thrash`` and ``map_unit_reset``
   * - ``map_smoke``
     - the read-hit stream of one op per cycle
     - not at the ports, where the target is one command per 8 cycles. ``map_unit_read_hit`` measures it
   * - ``map_smoke``
     - one set filled with twelve lines
     - not aimed at from the ports, because ``interface.rst`` does not give the set index. ``map_unit_set_thrash``
       fills every set past its ways with seven lines
   * - intake
     - reads return the latest older write or trim of their LBA, flush and FUA complete only once durable, every
       command completes once, credits within the limit
     - ``random_mix``, ``write_read_overwrite``, ``flush_fua``, ``trim_large``, ``buffered_read``, ``write_no_credit``
   * - intake
     - the slot picker's round robin (the search starts after the slot last taken)
     - not at the ports. The picker orders commands of different LBAs, whose completions may leave in any order, and
       nothing at the ports depends on which goes first (mutant m09)
   * - intake
     - the credit bank while credits are metered, one grant per credit pulse
     - ``stats_throttle`` (withheld cycles against the rule of ``interface.rst``), ``urgent_reads``, ``random_mix``
       (mutant m10)
   * - intake
     - the erase barrier's answer two cycles after its query, and no read in flight missed
     - the timing is internal. No erase of a block with a host read in flight is checked by the die model in every
       test, and ``gc_buffer_hit`` and ``erase_waits_read`` aim at it. ``erase_waits_read`` produces the race for 1 of
       284 victims
   * - journal
     - records in arrival order, serials, the ring place of each unit, full units and flushes
     - ``journal_serials``, ``journal_flush_empty_unit``, ``trim_large``, ``random_mix`` (mutants m31, m32, m34)
   * - journal
     - a failed unit handed again from the same place with the same spare
     - ``review_journal_retry``
   * - journal
     - the record rate under a storm of one trim every other cycle
     - ``journal_serials`` sends the storm. The rate has no figure at the ports
   * - journal
     - a journal of no units
     - not at the ports: FORMAT refuses JOURNAL_UNITS 0 (``format_journal_units``)
   * - regs
     - the register map, reset values, read-only and reserved offsets, PSLVERR, the exception queue's depth,
       overflow and dropped count
     - ``regs_access``, ``status_after_reset``
   * - regs
     - statistics against their sources, and every counter from 0 again at FORMAT
     - ``stats_exceptions``, ``dram_error``, ``format_twice``, ``stats_throttle``
   * - regs
     - CKPT_CTRL.REQUEST, START while ready or with an illegal setting, a rebuild that fails and the FORMAT after it
     - ``ckpt_request_not_ready``, ``rebuild_start_ready``, ``review_rebuild_base``, ``format_journal_units``,
       ``power_ckpt_duplicate``, ``power_format_cut_mid``, and ``rebuild_start_ckpt`` for START while a checkpoint
       runs
   * - regs
     - one legal FORMAT at each bound of every geometry field, and one step past each bound
     - the steps past the bounds in ``regs_access``. Of the legal bounds only 8 channels of 8 dies run
       (``map_throughput_gc_full``, ``wide_traffic``): 4,096 blocks a plane or 2,047 pages a block need DRAM tables and format times
       far past a test's length, so they are open
   * - regs
     - the high word of a statistic latched by the read of its low word, and the carry into it
     - not at the ports in a test's length: a counter must pass 2\ :sup:`32`, and the fastest counts one a cycle
       (mutant m91)
   * - regs
     - the order in which exceptions of one cycle enter the queue
     - not at the ports: the order is fixed but not given by ``interface.rst``, and the testbench cannot make two
       sources fire in one cycle
   * - sb
     - grants by erase count, a grant's erase count and open sequence, format of the pool, the reserve refused to
       host and GC
     - ``wear_level``, ``format_twice`` (ERASE_COUNT against the dies' count), ``power_erase_counts``, and the
       lowest FREE_COUNT against WM_RESERVE in the final checks of every test
   * - sb
     - erases only after the victim's barrier and read query, no block erased twice in one life, bad planes left out
     - the die model in every test (no erase of a block with valid data or a read in flight, no operation on a
       factory-bad block), ``erase_fail``, ``retire_erase_journal``, ``power_bad_blocks``
   * - sb
     - the bad-block row update and journal record of every erase failure, its exception and counter 25
     - ``erase_fail``, ``retire_erase_journal``, ``power_erase_fail``
   * - sb
     - the free pool's exact order while the free counts lie within 64, with pushes right behind grants while the
       base climbs (``free_pool``)
     - not made. The order is seen at the ports as the erase count of each superblock opened, but no top-level test
       checks every grant against it, and wearing superblocks 64 counts apart takes far longer than a test
   * - sb
     - free counts 69 apart (``free_pool_wide``, a known failure of the bench)
     - dropped with the bench, because ``interface.rst`` leaves the order free past 64 and the test asked for more
   * - sb
     - greedy and cost-benefit choice over the buckets with their tracked minimums
     - ``victim_choice_greedy`` and ``victim_choice_cost_benefit``: two superblocks in different buckets, where each
       policy must take a different one first, ``victim_choice_third`` with the oldest in the third lowest bucket,
       ``victim_choice_aged`` with ages past 2\ :sup:`16` and ``victim_choice_seq_high`` with the sequence crossing
       2\ :sup:`32` (which kills mutant m83). Tracked minimums against heads within one bucket are not made
   * - sb
     - a busy read query, after which the erase barrier asks again at once
     - not made. No busy answer came in ``random_mix``, ``gc_buffer_hit``, ``gc_overwrite_race``,
       ``read_latency_gc``, ``urgent_reads``, ``one_die_buffered``, ``erase_fail`` or ``erase_waits_read``, so no
       top-level test runs the barrier's repeated query
   * - sb
     - victims by reason against counter 13 and counters 19 to 22
     - ``stats_exceptions``, ``wear_level``, ``refresh``
   * - sb
     - refresh requests one after another with GC idle and FORCE_GAP 1 (review row WV3)
     - ``refresh_series``
   * - sb
     - refresh and wear asking together in eight forced slots (review row WV10)
     - not made. It needs a superblock over REFRESH_READS at each forced slot while the spread is over WEAR_SPREAD,
       which no test arranges
   * - valid
     - counters and DRAM bitmaps against the map under mixed traffic with relocation, backpressure and reset
     - ``counts_vs_map``, ``random_mix``, ``reset_mid_traffic``, and after each rebuild the power tests (mutants
       m26 to m29, m54, m55)
   * - valid
     - a line written back, forwarded back and written back again before the first B (review row VT1)
     - not aimed at from the ports. ``random_mix`` stalls AXI, and the ``OneWriteBackMatch``, ``SetFindsBitClear``
       and ``ClearFindsBitSet`` assertions run in every test, but no test holds W long enough to be sure of it
   * - valid
     - the tracker's sustained rate of one record every four cycles
     - ``map_throughput``, whose target includes the tracker's records. The rate alone is not at the ports
   * - valid
     - the recount that rebuild runs
     - every power test, through the valid counts and bitmaps checked after each rebuild
   * - wear
     - ERASE_COUNT from every erase, anchors left out, a retired superblock's count kept as the highest
     - ``wear_level``, ``format_twice``, ``power_erase_counts``, ``erase_fail``
   * - wear
     - a superblock at the lowest count that leaves use with no good block (review row WV2)
     - not made. It needs every plane of one superblock to fail its erase while that superblock holds the lowest
       count
   * - wear
     - a rebuild that loads counts from 1,000 up (review row WV1)
     - ``power_erase_counts_worn`` wears every superblock to 66 erases or more and passes (ERASE_COUNT 67 to 82 at
       its cut on seed 70). Counts from 1,000 up are not reached
   * - wear
     - a checkpoint asked for while a held superblock keeps the lowest count, and the pause after a new maximum
     - not checked at the ports. ``wear_level`` and ``wear_level_static`` run with it, and only the spread is
       checked

Mutants and models
------------------

``dv/mutants/mutants.tsv`` holds 90 deliberate test bugs drawn across the units by ``dv/mutants/draw.py`` (30 in the
first draw, most of the rest in later draws that the table's comment lines name with their seeds, and m51 to m53, m71,
m73 and m116 chosen by hand), and ``make mutants`` runs each in a copy of the RTL against its test. Rows m19, m20, m43 and
m72 left the table when their lines went, with the pool's wait while its base climbs, the erase barrier's retry wait,
the wear histogram's wrapped bins and rebuild's part-unit reads into scratch. Every unit of ``draw.py`` has drawn rows, and each holds at least its share of
30 by lines of logic. The wear unit's three rows all sat in the refresh counter, so draw 17 added two in wear leveling
(m114 and m115), which ``wear_level`` kills.

The rows of the units whose benches were removed name top-level tests, and each was run against them. m83 (the
cost-benefit score) survived the first victim tests and is killed by ``victim_choice_seq_high``. m20 sat in the erase
barrier's wait of 8 cycles after a busy read query and survived every top-level test it was run against. We removed
the wait rather than test it, because it changed no outcome. Intake takes a query on any cycle and answers exactly two
cycles later from registers, the barrier never has two queries open, and the erase waits for the read with or without
the wait, which only moved the erase up to 8 cycles later. A survivor needs a test that kills it or a proof that it is
equivalent. m17, m21, m44 and m45 survive their tests and each has a proof in ``dv/mutants/equiv/`` whose header gives
the reason, which ``make mutants`` runs after the table and fails on anything but a proof. Two rows are waived, each
with its reason in the table: m09 (the intake's round robin, which only orders commands whose completions may leave in
any order) and m91 (the statistics' high-word latch, which needs a counter past 2\ :sup:`32`). A later draw can number
its rows from a given id (``--first-id``), so that work on several units at once draws into separate id ranges.

The map-protocol models are described in ``protocol_models.rst``. Their counterexamples that concern built parts are directed tests in the map bench, and
``map_cex_unc_journal`` and ``map_cex_trim_record_flush`` are the top-level tests ``power_cex_unc_journal`` and
``power_cex_trim_record_flush``. The rest (``map_cex_replace_*`` and the other power-cut cases) wait for
retirement.

Coverage
--------

Line and branch coverage of the RTL is measured by Verilator, because the simulator counts neither. ``make
coverage`` builds the top-level testbench in Verilator (``build/coverage``) with the cover points of
``dv/tb/hsw_tb_cover.sv`` bound into it and runs every top-level test of ``dv/tests.txt`` that this build can run,
with the plusargs and seeds of the list, two runs at a time. It then merges the data files of the runs and prints a
table per unit. Every run must pass. ``dv/coverage/run.py`` prints each test it leaves out and the reason. These are
the tests of the four reduced builds and of the build with the RAM macro models, whose parameters or sources differ,
and the known failures of ``dv/known_failures.txt``, whose data would stay out of the merge anyway. The three probe
defines (``HSW_TB_WA_PROBE``, ``HSW_TB_MAP_PROBE`` and ``HSW_TB_COUNTERS``) are compiled in together, because the
probes only read internal signals, so the tests that need one of them run in the same build. Verilator draws the
testbench's random numbers in its own way, so a test sees other traffic than it does in ``make test``. The testbench
itself is not measured (``dv/coverage/coverage.vlt``). ``make coverage COVERAGE_TESTS="smoke random_mix"`` builds
and runs the named tests only.

We count a source line as covered when any instance of its module ran it. Branches are the arms of every ``if``,
``?:`` and ``case``, as Verilator marks them, again merged over instances. The target is 90% of the lines and 90% of
the branches of the whole design, on the default build. Lines that no test can reach are listed in
``dv/coverage/exclusions.txt`` with the reason for each (a line, a range or a pattern on the source text of one
file), and the report fails on a rule without a reason or one that matches nothing. It also fails when a cover
point of the test plan was never hit.

Verilator inlines every task and function that a process calls, and the build is arranged around that. The main
process of the testbench top dispatches every test, so it became one C++ coroutine of about 1.5 million lines, which
the C++ compilers ran out of memory on. ``dv/coverage/split_tests.py`` therefore writes a copy of ``hsw_tb_top.sv``
into ``build/coverage/dv/tb`` in which each test runs in an initial block of its own, started by the main process
after reset. The flash model's clocked process had the same problem. It walks the 8 channels and 64 dies in loops,
and Verilator unrolled them with the per-packet functions copied into every iteration, which made one C++ function
of about 520,000 lines. gcc could only build that at -O0, and the model then ran at about 900 cycles a second. The
build now leaves loops of more than 1,000 statements rolled (``--unroll-stmts 1000``) and compiles the per-cycle code
at -O2 and the code that runs once, the test processes among it, at -O0. The runs start from zeros (``+verilator+rand+reset+0``) rather than random values, because Verilator sees no
reset edge at time zero. From random values the first clock edge ran with the datapath reset released and the
assertions on, and ``OneFirstPerCycle`` of ``hsw_alloc_sb_events`` fired there. ``build/coverage/missed_lines.txt``
lists every missed line, and ``build/coverage/annotated`` holds the sources with their counts.

The same Verilator run lints the testbench with ``-Wall`` and the waivers of ``lint/verilator.vlt`` and
``lint/benches.vlt``, and the build fails on any warning. The copy of the testbench top sits under a ``dv/`` folder
so that the bench waivers apply to it as they do to the original. ``make lint-tb`` runs the same lint on its own,
and slang on the testbench with the cover points. On the whole list its Verilator stage was stopped after 40
minutes with nothing printed, so the target has not passed. We ran the same lint on copies of the testbench top that
start 25 or 26 tests each, in five parts that together start all 126 tests of the coverage build. Each part took 7
to 14 minutes and printed no warning, and slang on the testbench was clean. A warning that only two tests'
processes in one build can raise would not be seen that way.

The cover points watch the ports and the top-level signals of the block, and a few states of the die model at a
power cut.

.. list-table::
   :header-rows: 1

   * - cover point
     - what it counts
   * - ``RelocLostToWrite``, ``RelocLostToTrim``
     - a GC relocation discarded by its conditional update, with no trim walking or while one walks (host overwrite
       or trim during that LBA's relocation)
   * - ``ProgramFailMidStripe``
     - a data die-page above page 0 that reports PROGRAM_FAIL on a plane
   * - ``ReplaceLanded``, ``ReplaceDiscarded``
     - a re-placement after a program failure that lands, and one that a host write or trim overtook
   * - ``CutBeforeFooter``, ``CutDuringFooter``
     - a power cut after the last data die-page of a superblock completed and before its footer reached its die,
       and one with a footer program on its die
   * - ``TrimLargeUrgent``
     - a TRIM of 1,024 LBAs or more accepted in urgent mode
   * - ``ReadHostBuffer``, ``ReadGcBuffer``
     - a read answered BUFFER_HIT from a host write buffer, and from a GC buffer
   * - ``CutDuringCheckpoint``, ``CutDuringRebuild``, ``CutMidTraffic``
     - a reset while a checkpoint runs, while a rebuild runs, and while host commands are open
   * - ``CheckpointDuringTrim``, ``CheckpointInUrgent``
     - a checkpoint that starts while a trim walks, and one that starts in urgent mode
   * - ``EraseWaitsRead``
     - an erase of a freed superblock held back by a host read still in flight
   * - ``ReadSuspendsErase``
     - a host read sent with ``suspend_ok``
   * - ``SequenceCrosses32``
     - the sequence counter passing 2\ :sup:`32`
   * - ``MshrsAllUsed``, ``FillsAt32``
     - all 48 MSHRs in use, and 32 map line fills outstanding
   * - ``ProgramFailOneDie``
     - a program failure with one die in use
   * - ``UrgentEntered``
     - the block entering urgent mode
   * - ``ProgramFailAllPlanes``, ``ProgramFailFooter``, ``ProgramFailPad``, ``ProgramFailSystem``
     - a program failure on every plane of a die-page, and on a footer, pad, journal or checkpoint die-page
   * - ``EraseFail``, ``HostReadUncorrectable``, ``CommandInvalid``, ``DramErrorResponse``
     - an erase failure, a host read completed UNCORRECTABLE, a command completed INVALID, and an AXI error response
   * - ``ExceptionOverflow``, ``ExceptionReadConfig`` to ``ExceptionReadRetired``
     - EXC_STATUS read with its overflow bit set, and an exception of each code (1 to 9) read from EXC_DATA
   * - ``RebuildDone``, ``RebuildFailed``
     - a rebuild that ends DONE, and one that ends FAILED
   * - ``WearVictim``, ``RefreshVictim``
     - a victim picked for wear leveling, and one for refresh
   * - ``ApbFirstCycle``
     - an APB access in the first cycle after reset

Results
~~~~~~~

``make coverage`` has not been run whole. With the 107 tests of the whole list in one build, Verilator's own stage
had not finished after 24 minutes (600 s of CPU on a machine shared with other jobs) and was stopped. Its time grows
faster than the number of tests: the same stage in lint mode took 57 s of CPU for the first 10 tests of the list and
167 s for the first 30. Why is not known yet. The figures below come from the steps of ``make coverage``, run one
by one as the target now runs them, with ``COVERAGE_TESTS`` naming 28 tests chosen to reach every unit: ``smoke``, ``random_mix``, ``trim_large``,
``flush_fua``, ``regs_access``, ``stats_exceptions``, ``dram_error``, ``program_fail_stripe``, ``erase_fail``,
``uncorrectable_read``, ``fail_system``, ``fail_pad``, ``fail_footer``, ``fail_one_die``, ``power_format_cut``,
``power_sb_across_c``, ``power_fail_footer``, ``power_rebuild_cut``, ``power_trim_ckpt``, ``rebuild_start_ready``,
``format_twice``, ``refresh``, ``journal_serials``, ``ckpt_traffic``, ``urgent_reads``, ``trim_urgent``,
``gc_overwrite_race`` and ``review_format_buffered``. Its Verilator stage took about 2 minutes, the C++ compiler 16
minutes with three jobs (19 minutes of CPU), and the 30 runs 15 minutes two at a time, all on the shared machine.
Every run passed. No exclusion rule was applied. The target itself, run as ``make coverage COVERAGE_TESTS=smoke``,
built, ran both seeds, merged and reported in 7 minutes, and failed as it should (77.1% of lines, 64.3% of
branches and 43 cover points not hit).

.. list-table:: 28 tests (30 runs) on the coverage build (``make coverage`` steps with ``COVERAGE_TESTS``)
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
   * - alloc
     - 935
     - 98.2
     - 435
     - 95.4
   * - ckpt
     - 501
     - 96.0
     - 306
     - 90.8
   * - common
     - 259
     - 75.7
     - 133
     - 75.9
   * - gc
     - 259
     - 97.3
     - 136
     - 94.1
   * - intake
     - 433
     - 100.0
     - 187
     - 99.5
   * - journal
     - 208
     - 100.0
     - 85
     - 98.8
   * - map
     - 782
     - 99.4
     - 321
     - 97.8
   * - rebuild
     - 1,628
     - 96.8
     - 818
     - 93.2
   * - regs
     - 366
     - 99.2
     - 206
     - 98.5
   * - sb
     - 876
     - 91.4
     - 464
     - 87.3
   * - sched
     - 527
     - 99.6
     - 206
     - 99.5
   * - top
     - 37
     - 100.0
     - 29
     - 93.1
   * - valid
     - 530
     - 96.6
     - 232
     - 94.8
   * - wear
     - 135
     - 91.1
     - 77
     - 81.8
   * - wm
     - 316
     - 99.1
     - 150
     - 94.7
   * - total
     - 7,792
     - 96.4
     - 3,785
     - 93.3

Both totals are above the target of 90%. The superblock manager's branches (87.3%), the wear leveler's (81.8%) and
the common modules are below it, and the files with the most missed lines are the victim selector (50) and the two
RAM wrappers (63 together). The target still fails, because 10 of the 45 cover points of the test plan were not hit:
``ApbFirstCycle``, ``CutDuringCheckpoint``, ``CutDuringFooter``, ``EraseWaitsRead``, ``ExceptionReadRebuildFail``,
``ExceptionReadReserveUsed``, ``RebuildFailed``, ``ReplaceDiscarded``, ``SequenceCrosses32`` and ``WearVictim``.
Whether the tests outside the 28 hit them was not measured. ``EraseWaitsRead`` is the case that ``erase_waits_read``
is after, and that test was a known failure when the coverage was measured, so the coverage runs left it out.

The speed of the Verilator model was measured on a build of ``smoke`` alone, with ``perf`` on the model and
the sizes of its generated C++. Before the change, 520,000 of the model's 615,000 lines of C++ were one function, mostly the
flash model's clocked process, and ``smoke`` (about 55,000 cycles) took 59 s of CPU at -O0. ``perf`` then spread the time over the
design's clocked and combinational functions, none above about 4%, the assertion sampling among them, so no single
testbench construct dominated. With the long loops left rolled the model has 141,000 lines, its largest function
63,000, the C++ took 19 minutes of CPU at -O2 with three jobs, and ``smoke`` ran in 13 s of CPU, about 4,300 cycles a
second. The test processes, which the first build compiled at -O2 along with the per-cycle code, are now compiled at
-O0 (``dv/coverage/slow_tests.py``).

Formal proofs
-------------

The two progress properties of the requirements are checked in SymbiYosys on small harnesses under ``formal/``, one
around the units whose ports carry each property, partly by unbounded proofs and partly by bounded ones. Two more
harnesses prove bounds that the RTL asserts and the other checks rely on: the count events that reach the victim
selector's queue after its room flag falls, and the free pool levels of the superblock manager's grants. A harness
instantiates the unit as it is, leaves every other port free apart from the assumptions listed below, and counts
events at the unit's ports only, so the properties do not depend on how the unit is split inside. The event queue and
grant harnesses are the exception, since the asserted bounds are about the units' own registers, and they cut
internal signals free and name those registers. ``make formal`` runs every task of ``formal/proofs.txt`` through
``formal/prove.py`` and fails on any result other than a pass, so a failed, undecided or timed-out proof fails the
target (1,200 s a task). CI runs it beside lint and elaboration. It runs four tasks at a time (``FORMAL_JOBS``), and
the twelve tasks passed in 290 s of wall time on a machine with a load average near 36, most of it in
``relocation_progress`` (278 s), ``relocation_cas`` (245 s) and ``meter_landings_from_ports_induction`` (185 s)
(``make formal``). The time varies with the load. In an earlier run beside two simulations ``relocation_cas`` took
536 s. Once the event queue and grant level tasks were added, the seventeen tasks passed in 76 s of wall time, three
at a time with a load near 18, and the five new ones took from 1 s (``event_queue_induction``) to 29 s
(``event_queue_reach``). The same properties, with each proof's assumptions turned into assertions, are bound into
every design that holds the units (``formal/hsw_progress_bind.sv``, listed in ``dv/tb/hsw_tb.f``), so every top-level
test also checks them in the simulator and shows whether the rest of the design keeps the assumptions.

.. list-table::
   :header-rows: 1

   * - proof
     - units
     - properties
     - engine and depth
   * - ``credit_gate``
     - ``hsw_intake_credit``
     - a credit that is due reaches the front end in the next cycle; never more than 56 credits outstanding; no
       credit passed on while metered that the meter did not pay
     - k-induction, depth 4 (unbounded)
   * - ``meter_idle``
     - ``hsw_wm_ctrl`` with ``hsw_wm_meter``
     - metering ends once GC has had no victim for 1,024 cycles, and GC reads as stopped then if the selector has
       no ordinary victim; nothing is metered, paid or run before ready
     - k-induction, depth 4 (unbounded)
   * - ``meter_landings``
     - ``hsw_wm_ctrl`` with ``hsw_wm_meter``
     - while metered, the meter pays within ``(S + 2) x c + 2`` landings of a victim with ``0 < c < S``, counted
       from the cycle in which the pick's proportional term or a charge reaches the meter's balance
     - bounded, depth 38
   * - ``meter_landings_from_ports``
     - ``hsw_wm_ctrl`` with ``hsw_wm_meter``
     - the bound of ``interface.rst``: while metered, the meter pays within ``(S + 2) x c + 6`` landings of a victim
       with ``0 < c < S``, counted from the cycle after the pick or the charge at the ports
     - bounded, depth 40
   * - ``meter_landings_induction``, ``meter_landings_from_ports_induction``
     - ``hsw_wm_ctrl`` with ``hsw_wm_meter``
     - the two bounds above, for every *c* at *S* = 16, with fewer than ``c + 2S + 128`` landings after a pick
     - k-induction, depth 4 (unbounded)
   * - ``relocation_progress``
     - ``hsw_gc_engine``
     - a GC read takes only free pool buffers, one per unit; a filled buffer gets its CAS within 8 cycles in which
       the map port is ready; every answered CAS is reported landed or discarded within 8 cycles; no report
       without an answer
     - bounded, depth 17
   * - ``relocation_cas``
     - ``hsw_gc_engine``
     - each CAS names a filled buffer with its unit's LBA and kind, and a relocation id not in use
     - bounded, depth 17
   * - ``relocation_cas_ppa``
     - ``hsw_gc_engine``
     - each CAS names its unit's address as the expected one
     - bounded, depth 14
   * - ``event_queue_induction``
     - ``hsw_valid_tracker`` with ``hsw_victim_select``
     - at most 4 count events reach the selector in a run of cycles with its room flag low
       (``EventsAfterRoomBounded``), and the 64-place queue never overflows (``EventQueueNoOverflow``)
     - k-induction, depth 4 (unbounded)
   * - ``event_queue``
     - ``hsw_valid_tracker`` with ``hsw_victim_select``
     - the same properties from reset
     - bounded, depth 80
   * - ``grant_levels``
     - ``hsw_sb_manager``
     - a grant that is not for failure handling is taken only while the pool holds more than ``WM_RESERVE``
       (``ReserveKept``), one more unless an erase record waits (``RecordHeadroomKept``), and two more for the host
       and the system stream (``HostHeadroomKept``); the pool count after such a grant is at least its level, and
       apart from a format it falls only by one after a grant
     - k-induction, depth 8 (unbounded)

Host credits never starve while GC frees space, as the three credit proofs put together: the meter pays a credit
within ``(S + 2) x c + 6`` landings of the pick or the charge (unbounded at *S* = 16), the gate
passes a due credit to the front end in the next cycle unless 56 are already outstanding, and metering ends when GC
has no victim to pace it.
Every relocation completes or is discarded, as the chain of the relocation proofs from the read's beat to the CAS,
its answer and the report, within their depths.

Five more tasks (``meter_covers``, ``meter_covers_from_ports``, ``relocation_covers``, ``event_queue_reach`` and
``grant_covers``) show that the proofs reach what they are meant to check, because a proof whose assumptions never let
the unit work passes without checking anything. The GC engine makes its first CAS 13 cycles after reset, its first
landed and discarded reports 16 cycles after reset and takes a buffer again 17 cycles after reset.
``relocation_progress`` and ``relocation_cas`` run to depth 17, which holds both reports but not the reuse of a
buffer. At depth 18 ``relocation_progress`` passed once in 371 s and once ran past 600 s on the loaded machine. The
check of the expected address stays at depth 14 (the first CAS only) in ``relocation_cas_ppa``, because at depth 17 it
had checked cycle 15 but not cycle 16 after ten minutes on the loaded machine, where the other CAS checks passed depth
17 in under three minutes each. The simulator checks that address in every CAS of every top-level test.

``event_queue_reach`` is a bounded run with its case written as an assertion that the run must break (sby's
``expect fail``), and ``formal/prove.py`` passes a row of the kind ``reach`` only when the run finds that trace. A
cover of the same case with the SMT engine had found nothing at step 70 after 10 minutes on a machine with a load
near 46, where ``abc bmc3`` finds the trace in seconds.

The bound at the ports is four landings longer than the meter's own. A charge can leave the balance at the debt
limit, and the pick's proportional term reaches the balance 4 cycles after the pick (a charge 1 cycle after it is
seen), so the landings in those cycles may be paid for and then taken back. Counted from the ports, a victim with
*c* = 1 at *S* = 16 took 21 landings to its first credit against the meter's own 20, and ``interface.rst`` gives
``(S + 2) x c + 6`` (24 here), which allows one landing for each of the 4 cycles. ``meter_covers_from_ports``
reaches 20 and 21 landings without a credit 30 and 31 cycles after reset, so the depth of 40 holds the case that
broke the shorter bound. 22 landings were not reached within 40 cycles, and a run with the bound at
``(S + 2) x c + 5`` also passed to depth 38.

The properties of ``credit_gate`` and ``meter_idle`` need lemmas for induction, because our port counts must be tied
to the unit's own registers. The lemmas name ``outstanding_q``, ``front_q`` and ``bank_q`` of ``hsw_intake_credit``
and ``idle_q`` of ``hsw_wm_ctrl``. The landing proofs by induction (``LANDING_LEMMAS``) name the meter's count,
margin, gain and balance registers and its pick stages. They split the landings in the meter's window into those
taken in a cycle that released a credit, which the releases bound, and those taken while the margin was negative,
which the value the margin holds bounds, and they count the early landings at the ports (at most 4) apart. They are proved like the properties, so a change of those registers makes the
proof fail rather than pass. Without them ``abc pdr`` did not close the gate's proof in five minutes, nor the idle
proof in the two minutes it ran.

Event queue and grant levels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The validity tracker sequences a record or a close only while the victim selector's room flag is high, and each one
sends at most one count event four cycles later, through the counter stages C0, C1 and C2 and the output register.
The flag is registered from the queue count and falls once the count passes 58, so at most four events are still on
their way when it falls, and the queue holds at most 60 in that cycle. For example, with 59 events queued and one
more arriving, the flag falls in the next cycle with 60 queued, and the four in flight fill the queue to exactly 64.
``event_queue_reach`` finds this case 70 cycles after reset, so the bounded run goes to depth 80.

The harness joins the tracker and the selector as ``hsw_ftl_top`` wires them, with the filter that keeps the closes
of system superblocks out of the queue. The tracker's record, close and chunk queue heads, the bitmap cache's
``op_ready`` and the counter RAM's read data are cut, so they are free in every cycle, and the selector's pop is free.
The proof therefore holds for any mix of records, closes and chunk reads and for any drain rate. The induction needs
five lemmas: while the flag is low the late events and those in flight add up to at most four, the queue and the
events in flight fit in 64 places, a high flag means at most 59 queued, the selector's own count of late events
equals ours, and the queue's count is the sum of its RAM count, pending read and output buffer.

The grant levels are a comparison in the cycle of the grant, so ``grant_levels`` closes by induction on the whole
superblock manager with every input free. The harness derives the kind of each grant from the ports (the failure
flag, and a retirement or erase record refused in the cycle before) and from the erase barrier's record wait, and a
lemma checks that this matches the manager's own ``failure_grant`` and ``record_waits``. It also follows the pool
count into the next cycle, because the pop of the grant is what moves the pool toward the reserve. Apart from a
format, the count falls by one after each grant and otherwise stays or rises by one, counted modulo its 13 bits,
which hold all 4,096 superblocks (the pool asserts ``CountInRange``). ``grant_covers`` reaches a grant at each level
with the pool one above it, and a failure grant of the last superblock, within 8 cycles of reset. It fills the pool
through the rebuild's load port.

A copy of the tracker that sequences records without the room flag (mutant m119) failed ``event_queue`` at step 67 on
``LemmaLateInFlight``, and with the lemmas taken out the selector's ``EventQueueNoOverflow`` failed at step 70. A
copy of the manager that lets GC down to the reserve (mutant m118) failed ``grant_levels`` at step 6 on
``RecordHeadroomKept``, and a copy of the free pool that counts one more pop in the cycle after each pop left
``grant_levels`` undecided on ``PoolFallsOnlyByGrant``, whose induction step failed while the base case of 8 cycles
found no trace. These copies are not kept.

Geometry and assumptions
~~~~~~~~~~~~~~~~~~~~~~~~

Every harness starts in reset and may take a reset again at any cycle. It holds the geometry and policy registers
constant, since firmware writes them before the block is enabled, and their values are free within the limits
below.

* ``credit_gate``: the controller allows writes and pays credits only while the block is ready, pays only while it
  meters, and only a write that took a credit completes as one.
* ``meter_idle``, ``meter_landings`` and ``meter_landings_from_ports``: one channel of one or two dies, two to four
  pages per block (*S* from 16 to 112), and a picked victim holds at most *S* valid units. The block is not ready in
  the first 7 cycles after reset, because it becomes ready only when a format or rebuild has finished, and the
  controller needs 4 cycles to derive *S* from the geometry. The watermark calculator is cut out, so its published
  watermarks are free and the proofs hold for any values it could publish. The landing proofs fix one die of two
  pages (*S* = 16), so that the bound for *c* = 1 (20 and 24 landings) lies within the depth. Only a victim picked
  while the block is ready counts. ``meter_landings`` restarts its count when a pick's proportional term or a charge
  reaches the balance, and ``meter_landings_from_ports`` when the pick or the charge is seen at the ports. The two
  induction tasks count the same way and also assume fewer than ``c + 2S + 128`` landings after a pick.
* ``event_queue``, ``event_queue_induction`` and ``event_queue_reach``: no count event reaches the selector in the
  cycle in which a format starts (``EnvNoEventAtFormat``), because the selector empties its queue in that cycle and
  takes no event. The selector's format and the tracker's (a format or the rebuild's clear) are otherwise free.
* ``grant_levels`` and ``grant_covers``: nothing beyond the reset at the start. The configuration is free in every
  cycle, and the pool count after a grant is compared with the reserve of the grant's cycle.
* ``relocation_progress``, ``relocation_cas`` and ``relocation_cas_ppa``: one channel of one or two dies, two to four pages per block, one
  to three GC buffers counted from handle 0. The package is read with 8 relocation slots and 4 read ids instead of
  128 and 32. The bitmap port answers each request once, in order, the dies return one beat per unit of each read
  with the last one marked, the map answers each CAS once, and the write allocator returns only buffers of landed
  relocations, each once.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The landing bounds are proved unbounded only at *S* = 16, because the lemmas are written for that size. The
  induction also assumes fewer than ``c + 2S + 128`` landings after a pick, since a victim and one older victim
  cannot land more. Without that bound the harness lets landings go on without end, and with *c* below *S* / 2 the
  meter's margin then grows until its register wraps. ``hsw_meter_sva`` checks the bound in every top-level test
  (``EnvLandingsAfterPick``). The bounded proofs (``meter_landings`` and ``meter_landings_from_ports``) need no
  such assumption, but cover only victims with *c* = 1 within 38 and 40 cycles of reset. To show that the lemmas do
  not make any bound provable, the induction was run with the port bound at ``(S + 2) x c + 2`` and with a bound of
  6 landings, and both failed. The meter's own count also passed at ``(S + 2) x c + 1``, so its bound has a
  landing to spare.
* The relocation proofs end just after the first reports, before a buffer is taken again, and a report that never
  comes shows only 8 cycles after its answer, which is past the depth. A copy of the engine that never reports a
  landed relocation passed ``relocation_progress``, while a copy whose CAS carries a wrong LBA failed
  ``relocation_cas`` at cycle 12 (both before the engine was split, at the depths of then). Induction did not
  reach them. With ``abc pdr`` ``relocation_progress`` was still open at frame 18 after 250 s, and k-induction to
  depth 20 had not finished its step at depth 7 after four minutes, both on a machine with a load near 45. Closing
  them needs lemmas that tie every buffer the harness follows to the entries of the engine's outcome and response
  queues, its unit table and its buffer pool, which we have not written. The handle base and the 128 relocation
  slots and 32 read ids are not in the proof.
* The victim-done report and the erase barrier are not proved. Neither is the time from a victim's pick to its
  first read, which depends on the bitmap port.
* The event proof cuts the tracker's input queues, so it says nothing about their stamps and order, which the
  tracker's own assertions and bench check. Nor does it show progress: a selector that stops popping keeps the flag
  low and holds the tracker's records for as long as it stops.
* ``grant_levels`` shows that no grant passes its level and that the pool count follows the pop. It does not show
  that the pool stays above the reserve, since failure handling may still empty it, and the flat-throughput runs
  measure that. That the pool count equals the superblocks in its lists is asserted (``CountMatchesLists``) but not
  proved.
* A copy of the meter that releases no credit in a cycle with a landing failed ``meter_landings`` at cycle 35, and a
  copy of the controller with an idle limit of 1,025 failed ``meter_idle`` (both before the meter registered its
  charge). These copies are not kept.

Assertions in the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hsw_credit_gate_sva``, ``hsw_meter_sva`` and ``hsw_reloc_sva`` count the same port events as the harnesses, at the
full size of the block. In simulation the relocation checker takes the interface's bound of 2\ :sup:`20` cycles for
each step, because with 128 relocations in flight a CAS can wait hundreds of cycles for the map port. With the
checkers bound, ``smoke``, ``random_mix``, ``gc_steady`` and ``power_format_cut`` passed with none of them firing
on the design before the merge of the GC engine's split. ``gc_steady`` ran past the runner's limit of 2,400 s on
the loaded machine, so it was run again by the simulator's own command line without the limit. On the merged
design ``smoke`` and ``random_mix`` passed, and ``power_format_cut`` and ``gc_steady`` ran past the runner's limits
of 600 s and 2,400 s on the loaded machine with no checker firing before they were stopped.
A copy of the credit checker that counted one credit too many fired ``OutstandingWithinLimit`` in ``smoke``, which
shows the binding reaches the unit inside the top level. Since ``hsw_meter_sva`` counts from the pick and the charge
at the ports with the bound of ``(S + 2) x c + 6``, ``smoke``, ``random_mix``, ``stats_throttle``, ``flat_7``,
``gc_steady``, ``flat_28``, ``trim_large``, ``trim_urgent``, ``urgent_reads``, ``gc_overwrite_race``,
``write_no_credit`` and ``fail_overwrite_trim_minimal`` passed with it bound. ``smoke``, ``random_mix``, ``flat_7``
and ``gc_steady`` passed again once it also checked ``EnvLandingsAfterPick``.

``hsw_event_queue_sva`` checks the event proof's assumption and counts the late events at the selector's ports, and
``hsw_grant_sva`` checks the pool level after each grant and the count's steps at the manager's ports. ``smoke``,
``format_twice``, ``reserve_soak_one_die``, ``reserve_soak_event_queue_no_hot_cold``, ``trim_urgent``,
``format_in_flight``, ``power_format_cut``, ``review_format_after_failed_rebuild`` and ``review_format_buffered``
passed with both bound. A copy of the grant checker with every level raised by 4,096 fired in ``smoke``, and a copy
of the event checker that allowed no late event fired in ``reserve_soak_event_queue_no_hot_cold``, which shows that
both bindings reach their units and that the soak lowers the room flag with events still on their way.

Gate-level simulation
---------------------

The netlist of ``make synth`` runs in the simulator under the same top-level testbench (``make netlist-smoke`` and
``make netlist-x``). It is read with the platform's functional cell models and the RAM macro models of
``rtl/common/macros``, with specify paths and timing checks off, so the run is zero-delay. The flat netlist keeps no
internal nets, so the testbench is built with ``HSW_TB_NO_PROBES`` and checks only what it sees at the ports: the
reference model, the die model's checks and the final read-back. The tests that need a probe (the failure tests, the
flat-throughput test and ``power_many_superblocks``) stop with an error in that build rather than pass unchecked.
``HSW_TB_NETLIST`` instantiates the block without parameters, so the testbench is given the parameters of the build
that was synthesized.

``netlist-smoke`` starts every register and RAM word from a random two-state value, as ``make test`` does.
``netlist-x`` starts everything from X and runs the test with ``+known_outputs`` and ``+reset_check``. From the
first rising edge after ``rst_ni`` is released, ``+known_outputs`` fails the test on an X or Z on any output below.
The test also fails if no cycle after reset was checked.

.. list-table::
   :header-rows: 1

   * - outputs
     - must be known
   * - ``hcmd_ready_o``, ``hcmd_wr_credit_o``, ``hcpl_valid_o``, ``hcopy_ready_o``
     - every cycle
   * - ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_arvalid_o``, ``axi_bready_o``, ``axi_rready_o``
     - every cycle
   * - ``fop_req_valid_o``, ``fop_sts_ready_o`` (all eight channels)
     - every cycle
   * - ``pready_o``, ``irq_o``
     - every cycle
   * - ``pslverr_o``, and ``prdata_o`` on a read
     - in an access phase with ``pready_o`` high
   * - ``hcpl_o``, ``axi_aw_o``, ``axi_w_o``, ``axi_ar_o``, ``fop_req_o[c]``
     - while the matching valid is high

A scratch run of ``smoke`` on the RTL that forced ``axi_rready`` to X for two cycles failed on it, and the same
test from X on the RTL passes (56,285 cycles checked). The runs of the netlist and their results are in
``synthesis.rst`` (Gate-level simulation).

Not covered yet
---------------

* Cases of the removed unit benches that the ports can show but no top-level test makes (`Removed benches`_): the
  free pool's order grant by grant, tracked minimums against heads within one bucket, refresh and wear asking in one
  forced slot, a superblock at the lowest count leaving use, rebuilt erase counts from 1,000 up, a tracker line
  written back twice before its first B, and legal FORMATs at the bounds of the geometry.
* Reads after a rebuild that hit a GC buffer are left out of the comparison with the map table, because no PPA is
  seen for them.
* Gate-level simulation with the testbench's internal probes, which the flat netlist does not keep, and with
  timing.
* Reads answered BUFFER_HIT are left out of the end-of-test uniqueness check, because no PPA is seen for them.
* After a cut the reference model judges every LBA on its own. It does not check that a trim comes back whole or
  not at all, nor that the versions that come back are those of a prefix of the command stream.
* The valid counters are compared with the model's reads after a cut only when GC programmed nothing during the
  read-back. On small geometries GC often runs right after a rebuild, and the comparison is then skipped.
* The LBA and sequence of a footer entry for a slot in the page after a program failure, on the failed plane, which
  was never programmed. Only its flags are checked.
* The lowest free count after a rebuild, because FREE_COUNT keeps its minimum since format and a rebuild refills the
  pool from zero.
* A GC relocation landing inside the range of a trim that waits for journal room is made in the map bench
  (``map_unit_cas`` and ``map_unit_journal_room``). ``trimwait`` sends trims over its victim's LBAs while the journal
  has no room, but whether its relocations land inside a waiting trim's range was not counted. A temporary probe saw
  none in
  ``headroom_journal_floor``, ``headroom_retire_journal``, ``trim_urgent``, ``trim_large``, ``power_fail_system``,
  ``power_fail_soak``, ``power_random_gc``, ``reserve_soak_one_die`` and ``reserve_soak_event_queue_no_hot_cold``.
* Whether GC takes futile victims on an idle drive only while a write point waits for a superblock at the floor, as
  ``interface.rst`` allows. A temporary probe in ``sysbound_op7_requests_minimal`` (seed 2) saw GC take ten victims in
  a row after the read-back, with no host command open and the free count between 2 and 4. Each was a superblock of
  the GC stream that had just closed with 34 of its 48 units valid, more than the 18 that make a victim futile on
  that geometry. No test checks that a write point was waiting meanwhile.

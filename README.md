# Hacksaw-FTL

Hacksaw-FTL is a hardware flash translation layer for a write-intensive caching NVMe SSD, written in SystemVerilog
for ASAP7 at 450 MHz. It keeps a page-level map of 4 KiB units over 8 channels of 8 dies with 4 planes each, tracks
validity per superblock, runs garbage collection with conditional relocation, paces host writes against GC, schedules
the flash operations, and keeps the map durable with footers, a journal and checkpoints that a power-on rebuild
replays. Firmware configures it over APB and handles the exceptions it raises.

```
 host cmd --> intake + hazards --> map update <--> map cache <--+
 host cpl <--'     ^                  |  commit records       AXI mux --> AXI4 256-bit (DRAM)
 copy-done -->     |                  +--> validity tracker --+
                   |                  +--> write alloc + staging + footers --> flash scheduler --> 8 flash-op ports
 APB --> regs      |                  +--> journal ----------------^   ^            ^
          |        |                  '--> GC engine <-- victim select <-- wear, refresh
          v        |                          ^       superblock manager, checkpoint, rebuild
    watermarks ----' (host write credits)     '------ valid counts
```

## Features

- Command intake with a 64-entry table, same-LBA and trim-range hazards, write credits to the front end, separate
  read and write lanes to the map, and completion and buffer-release arbitration.
- Mapping cache of 16K entries (1,024 lines, 4-way, write-back) with 48 MSHRs, waiter chains and 32 line fills
  outstanding, and a map update engine that commits READ, EXCHANGE, CAS and trim UNMAP in one total order with 64-bit
  sequence numbers. A SET port for rebuild and a range clean for checkpoints that runs beside host traffic.
- Validity tracker with on-chip counters, a running total, a 128-entry commit-record queue, and DRAM bitmaps behind a
  non-blocking bitmap cache with 32 MSHRs and a 32-line write-back buffer that writes its dirty lines back when idle
  and on request.
- Write points for host, GC, cold (behind `HotColdEn`) and system streams, die-page staging with buffer-hit lookup
  and pins held until the front end's copy-done, pads for flush, FUA, the erase barrier and checkpoints, superblock
  headers in page 0, footers staged in DRAM and programmed after every data die-page, and durability watermarks
  capped by the journal.
- Journal of trims and GC uncorrectable marks in a DRAM ring, programmed into the system stream when a unit fills or
  a flush, the erase barrier or a checkpoint waits.
- Checkpoints (periodic, on request, after format and after rebuild, and when the system stream holds too many
  closed superblocks) that clean the map cache and program two copies of the map table and the superblock and
  bad-block tables of the configured geometry in different die-pages, with two copies of the record and an anchor in
  two reserved superblocks programmed once everything they name is durable. Rebuild reads the parts into scratch and
  copies into place only units whose data reads OK, so one unreadable copy of a checkpoint unit costs nothing.
- Power-on rebuild that finds the newest anchor, loads the checkpoint, reads every superblock header on all dies at
  once, orders each stream by its previous-superblock links (in segments where GC has erased a linked superblock),
  and replays any number of superblocks written since the checkpoint through four reused DRAM image areas per
  stream: footer reads and die-by-die scans fill the areas while the merge takes the streams and the journal by
  sequence into the map. It reads only planes that were good at the checkpoint or retired after it, then recounts
  validity and writes a checkpoint.
- Greedy and cost-benefit victim choice over 32 valid-count buckets with a tracked minimum per bucket, forced
  victims from static wear leveling and read-disturb refresh (each behind its build parameter, with a bounded share
  of GC, also in urgent mode), GC relocation with 128 relocations in flight, and a superblock manager with a free pool
  that hands out the least worn superblock by exact erase count, erase barrier, reserve and anchor superblocks.
- Retirement after a program failure: the units of the failed die-page and of the next page of that die are
  re-placed by conditional update into fresh slots of the same stream, the plane leaves the open superblock two
  pages above the failure, and the bad-block table, the journal and a retirement exception record it. Erase
  failures mark the block bad, and the reserve of free superblocks goes only to failure handling.
- Flash scheduler with per-die queues, a host-read pool outside the op table, read priority with a starvation bound,
  erase suspend, and a system-op port for rebuild and anchor writes.
- Watermark controller that tracks effective over-provisioning and a weighted victim valid ratio in fixed point,
  recomputes the start, stop and urgent watermarks with hysteresis against the over-provisioning that LBA_COUNT
  leaves, meters host credits per victim with a proportional term on the free count, pays back the superblocks a
  checkpoint releases, and keeps pacing the host at the metered rate for a bounded time after GC pauses.
- APB register file whose geometry, DRAM bases, GC pool, watermarks and durability settings reach the datapath only
  at an accepted FORMAT or REBUILD_CTRL.START, 32 64-bit statistics read coherently, exception queue with a count of dropped entries and
  interrupt, DRAM error responses reported as exceptions, and a C register header (`include/hsw_regs.h`).
- Format at any time, also without a reset: the block lets the commands in flight finish (and an anchor switch
  erase the superblock it left), drains its DRAM and flash ports and its buffer releases, resets everything but the
  register file and the command intake, and formats from there.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/hsw_ftl.f` is the file list, `rtl/hsw_ftl_top.sv` the top |
| `include/` | the C register header |
| `doc/` | `interface.rst` (ports, registers, behaviour at the ports), `durability.rst` (on-flash formats, journal, checkpoints, rebuild), `architecture.rst`, `design_review.rst`, `protocol_models.rst`, `verification.rst`, `synthesis.rst` |
| `dv/` | top-level testbench (`tb/`), C reference model (`cmodel/`), unit benches (`unit/`), protocol models (`model/`), mutants (`mutants/`), test runner |
| `formal/` | SymbiYosys harnesses of the progress properties and of the event queue and grant level bounds, with their task list and runner, and the same properties as assertions bound into the testbench |
| `lint/` | Verilator waivers for the design and for the benches, each with its reason, and the bench lint script |
| `syn/` | timing constraints, the ASAP7 library settings, the timing script, the per-unit cell count, and the layout flow's settings, hooks and results table (`syn/pnr/`) |
| `tools/` | the team tool settings and their notes (see `tools/README.rst`) |

## Running

The test command is `make test`. CI runs `make lint elab formal test mutants` through `.ci/run`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build, the four reduced builds and every unit bench, and slang on the top-level testbench |
| `make lint-tb` | Verilator `-Wall` on the top-level testbench as the coverage build takes it, and slang on the testbench with the cover points (outside CI; on the whole test list Verilator had not finished after 40 minutes) |
| `make elab` | the synthesis tool reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test in the simulator on fixed seeds, the reduced builds included, longest first by `dv/test_times.tsv`; ends with `N passed, N failed` |
| `make model` | the Murphi map-protocol models (outside CI; needs the Debian package rumur) |
| `make formal` | the SymbiYosys proofs of the progress properties, the victim selector's event queue bound and the superblock manager's grant levels, listed in `formal/proofs.txt` (`doc/verification.rst`) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test, and the equivalence proofs |
| `make synth` | slow-corner synthesis of the full-size design with the ASAP7 RAM macros (outside CI; constraints in `syn/`) |
| `make synth-units` | the same synthesis with each unit kept as a module, and cells, registers and macros per unit (outside CI) |
| `make sta` | slow-corner timing of the `make synth` netlist without wires and after a rough placement, worst path per unit (outside CI; fails while a path misses) |
| `make pnr` | each of the twenty units of the top level (`PNR_UNITS`, or `UNIT=...`) synthesized, placed and routed on its own through the stock OpenROAD flow at both ASAP7 corners, and its routed netlist proved equal to its RTL; three units at a time on two threads each, about 30 minutes on 8 cores and 31 GB of disk (outside CI; `doc/synthesis.rst`, Place and route by unit; fails while a unit misses) |
| `make netlist-smoke` | `smoke` on the synthesized netlist with the platform's cell models and a random two-state start, port checks only (outside CI; `doc/synthesis.rst`, Gate-level simulation) |
| `make netlist-x` | the same from X, failing on any control output that is X or Z after reset (outside CI) |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, from Verilator running every default-build top-level test of `dv/tests.txt`, two at a time; `COVERAGE_TESTS="..."` builds and runs named tests only (outside CI; `doc/verification.rst`, Coverage) |

`make test TESTS="smoke gc_steady"` runs only the named tests.

## Measured results

The simulation figures were measured by `make test` on scaled geometries (one to sixty-four dies) in a run of the
whole suite on the design before the re-placement changes of the write allocator, as `.ci/run` runs it: 351 passed,
0 failed, 21 listed. The synthesis and place-and-route rows come from one run each of `make synth` and `make pnr` on
that design (commit 4fa1b48). The write allocator has changed since, and neither target has been run on it again
(Known issues, Layout). Every unit was placed and routed on its own, three of them on 2 channels
of 2 dies, so the figures show that each unit closes at 450 MHz against the SDC's port delays, not that the block
does as a whole. The `make sta` row is older (`doc/synthesis.rst`).

| target (requirements) | measured | test |
|---|---|---|
| map path accepts one host command per 8 cycles or fewer (150-cycle DRAM, about 50% map hits, AXI backpressure, 64 commands) | without GC: 4.43 cycles per command at a 0.56 hit rate, MSHR peak 47, 32 fills outstanding, AXI 0.21 read and 0.19 write beats per cycle | `map_throughput` |
| the same, with GC running and up to 128 relocations in flight, on the specification's 8 channels of 8 dies | 5.17 cycles per command at a 0.46 hit rate, relocations in flight peak 110 and mean 81.2 | `map_throughput_gc_full` |
| the same on 4 dies, where the dies are busy about two thirds of the window | 8.71 cycles per command at a 0.59 hit rate, relocations in flight peak 128 and mean 32.3, dies busy 0.70 of the window: missed, listed (the flash bounds it there) | `map_throughput_gc` |
| the same without GC, with checkpoints running back to back | 4.82 cycles per command at a 0.55 hit rate with 5 checkpoints completed in the window, and 4.63 while the map clean swept | `map_throughput_ckpt` |
| write amplification within 5% of the C model (28% over-provisioning, 80 blocks of 64 pages), every programmed unit on both sides | block 2.099, model 2.005, 4.7% apart, mean valid units at pick 513.6 against 465.8, with every erase waiting for its journaled record | `gc_steady` |
| flat throughput over every window of 1,024 commands at 28%, free pool above the reserve | worst window 0.769 of the mean (0.0235 writes per cycle), free pool at 3 or more with the reserve at 1 | `flat_28` |
| the same at 7% | worst window 0.783 of the mean (0.0072 writes per cycle), free pool at 3 or more | `flat_7` |
| the same through a drop from 28% to 7% (the run the test plan defines) | worst window 0.505 of the mean (0.0111 writes per cycle), free pool at 3 or more: missed, listed | `flat_28_to_7` |
| no read waits behind more than one GC program on its die | at most 1, counted from command acceptance (3,940 reads sent to dies, 46 behind one) | `read_latency_gc` |
| map cache hit in 12 cycles or fewer | 6 cycles for reads, 9 for writes, held by an assertion in every test | `map_unit_read_hit` |
| at least 32 line fills outstanding | 32, with 48 MSHRs in use | `map_unit_fill_stress` |
| after a flush, a power cut at any point rebuilds the exact map | passes for a cut right after format, a trim spanning a checkpoint, cuts before, during and after a footer program, FUA writes on skewed dies, a cut during rebuild, sequences above 2^32, a reset in mid-traffic, cuts around and during anchor programs (twelve in a row), GC buffers in flight, cuts at drawn cycles under steady GC, GC meeting uncorrectable units of every type, one copy of every checkpoint unit unreadable, a superblock open across `C`, every header link, a superblock freed in the middle of a chain, factory-bad blocks, FORMAT during an anchor switch, a journal unit rewritten after a program failure, two checkpoints with one `C`, program and erase failures with cuts on 14 seeds, and up to 129 superblocks replayed with no checkpoint since format | `power_format_cut`, `power_trim_ckpt`, `power_footer_gap`, `power_skew_footer`, `power_skew_fua`, `power_rebuild_cut`, `power_seq_high`, `reset_rebuild_exact`, `power_anchor_before`, `power_anchor_after`, `retire_anchor_cuts`, `power_anchor_series`, `power_gc_buffers`, `power_random_gc`, `power_gc_uncorr`, `power_gc_uncorr_data`, `power_gc_uncorr_ckpt_first`, `power_gc_uncorr_ckpt_second`, `power_sb_across_c`, `power_header_links`, `power_chain_gap`, `power_bad_blocks`, `retire_bad_cut`, `power_format_anchor_switch`, `review_journal_retry`, `review_ckpt_same_c`, `power_fail_soak`, `power_fail_soak_more`, `power_fail_soak_seeds`, `power_many_superblocks_large` |
| rebuild time against superblocks replayed (2 channels of 2 dies, 4-page blocks, no checkpoint since format) | 78,986 cycles from START to the end of rebuild's checkpoint with 25 superblocks replayed, 170,881 with 67 (more than the 16 image areas four times over) and 297,766 with 129 | `power_many_superblocks_small`, `power_many_superblocks`, `power_many_superblocks_large` |
| one clock near 450 MHz (2,222 ps) in ASAP7 | full size: 1,314,252 cells including 1,007 RAM macros (257,559 registers), estimated by synthesis to meet 2,222 ps with 31 ps to spare | `make synth` |
| every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, routed netlist proved equal to the RTL, unit by unit | all twenty units met, the flash scheduler, write allocator and rebuild on 2 channels of 2 dies and the others at full size: 0 markers, worst setup slack +3.6 ps (GC engine, slow corner) and worst hold slack +1.1 ps (map update engine, fast corner), every routed netlist proved (`doc/synthesis.rst`, Place and route by unit) | `make pnr` |
| the same, timed | on the design of several rounds ago: worst setup slack +230.9 ps with fanout buffers and no wires; after a rough placement -1,800.3 ps with 16 of 20 units missing (`doc/synthesis.rst`) | `make sta` |

In `gc_steady` both sides count host, GC, pad, footer, journal, checkpoint and anchor units, and the C model follows
the specification's victim rule (tracked bucket minimum), free-pool order and checkpoint triggers
(`doc/verification.rst`, Write-amplification model). Neither side wrote a checkpoint in that test's window in the last run.

## Known issues

Each line is a missing feature, a missed target, a failing test (kept in the suite and listed in
`dv/known_failures.txt` with the message it fails on, so that this failure alone does not fail `make test`) or a
weakness found on the way, with its reason.

### Targets missed

- With GC running on 4 dies (`map_throughput_gc`) the block takes more than 8 cycles per command (Measured
  results), because the dies are busy about 0.70 of the window there and bound the rate. The requirement's figure is
  measured on the specification's 8 channels of 8 dies (`map_throughput_gc_full`), which meets it. The testbench's
  stimulus depends on the order in which processes run within a time step (the bench models use blocking
  assignments in clocked processes, `lint/benches.vlt`), so a testbench change that only adds a clocked process can
  move these figures.
- Through the drop from 28% to 7% (`flat_28_to_7`) the worst window stays below 0.70 of the run's mean (Measured
  results). The slow windows come right after the widening, where checkpoint and pad charges to the host bunch up while the
  pool holds only 4 to 8 free superblocks. A controller that computed its watermarks against the over-provisioning
  that LBA_COUNT leaves, held the space of unwritten LBAs free, scaled the proportional term by what the victim
  frees, paid back superblocks released by a checkpoint and paced the host through GC pauses reached 0.661 of the
  mean, with `flat_7` at 0.754. It was not taken into the design, because it ran GC on a partly written drive as if
  it were full, slowed `buffered_read`, `one_die_buffered` and `urgent_reads` past their time limits, and tripped
  the barrier's VictimQueueNoOverflow assertion in `power_trim_ckpt`. Its payback of released superblocks and its
  gain scaled by the victim's free units are fixes of real mismatches that are still open.

### Power loss and failures

- Every erase of a victim or a released superblock waits for a journal unit with its erase record, which costs a
  system die-page of pads whenever no other record shares the unit. A superblock whose page 0 was torn at a cut is
  erased by rebuild without a record, so its count can run one ahead of its dies for every cut that tears it again
  before that erase completes (review row D10).
- Journaling every erase before it is issued costs host write rate (Measured results give the figures with it). An
  erase that waited for its record only at its return to the pool would overlap the journal program with the erase,
  but a cut in between would leave that superblock one count low. Since the erase barrier asks for the journal unit
  only once its victim is durable, `flat_28` gives 0.0235 writes per cycle.
- The erase barrier holds 16 finished victims and 16 recorded superblocks. More than 32 victims finishing within
  one journal program, for example empty superblocks picked in a row after a very large trim, would overflow it
  (VictimQueueNoOverflow). No test makes such a burst. An erase record also needs room in the system stream, which
  may take the pool down to the reserve while a record waits, and the erase behind the record pays it back. That
  this always frees the erase was found by reasoning. `urgent_idle_exit_small` reaches the reserve this way, but no
  test checks, as the superblock manager's removed bench did, that no erase starts before its record is programmed.
- A superblock whose erase record is programmed but whose erase did not complete on every good plane before a cut
  (one die erased and another's erase still queued, or an erase failure that left the old page 0 readable before a
  checkpoint copied the retirement) is loaded with the count of the surviving header, one below the erased dies
  (review row E5, found by reasoning, no test). Placement would need to flag page 0 reading erased on a plane that
  the row shows good.
- Journal units and anchor records are written once. One journal unit that reads back uncorrectable loses the trims,
  uncorrectable marks and retirements in it that are newer than the loaded checkpoint, so a trimmed LBA can read its
  older data after a rebuild. An unreadable newest anchor makes rebuild fall back to the one before it, which can
  fail the rebuild or miss journal records that the newest checkpoint released. Checkpoint units and records have two
  copies (`doc/durability.rst`, Checkpoint copies). `power_gc_uncorr_journal` fails this way: with every journal unit
  that holds a record unreadable, LBAs read versions older than the last flush after the first cut. One run of
  `power_gc_uncorr` (seed 104) lost GC's uncorrectable record of an LBA the same way, and the LBA then mapped to a
  unit that GC had erased.
  The anchor case was found by reading the rebuild steps, not by a test.
- The two copies of a checkpoint unit share a die, one page apart in the same block, when the die-pages from the
  start of copy 0 to the start of copy 1 are a multiple of the dies in use. A failure of that block then fails the
  rebuild. Found by reasoning, no test.
- After power-on, firmware must start a rebuild before it formats a drive that may hold anchors. Format then numbers
  its anchors above every generation that rebuild saw. A format straight after reset starts from generation 1, and
  an old anchor left on a plane marked bad could then outrank the new drive's (review row FM2).
- Rebuild time now grows with the superblocks written since the last checkpoint, about 2,000 cycles for each
  superblock of 256 units on 2 channels of 2 dies. Only CKPT_INTERVAL and the system-stream bound limit it, and
  CKPT_INTERVAL counts host writes only, so a long run of trims, or refresh and wear relocations under a read-only
  load, can make a rebuild long (review rows RB10 and RB11).
- A stream reader can still read a footer image's bad-block row after the merge has folded a later retirement into
  it, when the superblock has no record between `C` and that retirement (found by reasoning, no test).
- A retirement that the journal takes only after the checkpoint record is written (for example with the journal
  full) could be missing from the record's list of retirements, and the scans would skip that plane. A walk of the
  checkpoint's own system superblocks can meet rows the checkpoint has already loaded, and a plane with part units
  in it could be skipped, failing the rebuild with info 2. Both were found by reasoning, with no test.
- A failure that was not yet durable at a cut (in no checkpoint and in no programmed journal unit) is found again
  only when its plane fails again. An anchor erase failure that no checkpoint has copied is forgotten at a cut, and a
  later anchor could be programmed on that block.
- A plane retired before a format can still pass the page-0 header check of a later life if that format reused
  SEQ_INIT. The clear of a stale plane's page-0 entries has no test.
- Rebuild does not check the record's table unit counts against GEO_BLOCKS, and it can now raise exception 5
  (reserve used), which no test checks.
- In a build without the cold stream, the host stream re-places the units of a failed program through its own
  slots. A failed die-page is deferred while the re-placement buffer lacks room for its failed planes' units, and
  that room can depend on the die-page's own staging entry, so the stream could still hang. Only a rule that asked
  room for the whole die-page was seen to hang (`fail_overwrite_trim_no_hot_cold`, now passing), and no test shows
  the narrower case.
- HOST_DURABLE is held while a host-stream program failure is handled, and the all-streams watermark while any
  program failure is handled. This is safe but slows flushes in that time. Failures that overlap keep the hold up
  without a break: in the allocator bench with 3% of programs failing and system units (`alloc_sys_units` with one more
  random draw at each re-placement answer) the all-streams watermark stayed held for over 20,000 cycles.
- A superblock in which a program fails gets no footer, and a superblock opened after an erase failure that no
  checkpoint has copied is scanned rather than read from its footer, which takes longer.
- The superblock of a failed erase goes back to the pool only once the journal has taken its retirement records,
  and while the journal has no room it waits, together with the bad-block row updates queued behind it. No test
  fills the journal while an erase fails.
- A format waits for every host command, DRAM burst and flash operation in flight, so a front end that never sends
  an owed copy-done holds it up without end. An anchor program or erase of a running checkpoint that fails during
  the format's drain loses its bad-block row, so the format erases that anchor block again (review row FM14).
- The power-loss rule names the versions of writes accepted after the last completed flush. A write accepted before
  the flush arrived and acknowledged after it can also come back, and the reference model allows it.
- A stream whose header links are corrupt can be ordered with its segments overlapping in sequence. The allocator
  writes links in grant order, so no such headers are expected, and no test makes them.
- With one anchor superblock left, each switch erases the block that holds the only valid anchor, and a cut before
  the next anchor program leaves none (rebuild failure info 1). Anchor failures raise no exception 2 or 3 and are
  not counted in statistics 24 and 25. Superblock loss is tested only in the checkpoint unit bench.

- The footer writer waits for room in the re-placement buffer only at the start of a die-page with a failed plane.
  A die-page with a failed plane can still wait for room partway through its walk, and a loop like the one that hung
  `fail_die_block` (a fully programmed die-page left unfooted behind the buffer, so the stream had no slot for the
  re-placements that would drain it) forms there in the allocator bench's `alloc_replace_land` (listed in
  `dv/known_failures.txt`), with many failures at once and most re-placements landing. No top-level test shows it.
- The footer writer walks failed die-pages in completion order. The walk of a failed die-page into which an earlier
  re-placement landed waits until the reads that this re-placement answered are done, so a front end that holds such
  a copy keeps every later failed die-page of every stream waiting, and the watermarks with them. In
  `alloc_replace_land`, where such reads hold their buffers for up to 3,000 cycles, the all-streams watermark had not
  reached a barrier's sequence after 20,000 cycles, the bench's limit, with the re-placement buffer full and the
  footer writer partway through a failed die-page.
- `headroom_reserve_limit` seed 4 (listed) stops at WM_RESERVE + 1 with 17 plane program failures handled, 56
  commands open and STATUS 0x1D, before failure handling has taken the pool into the reserve. With the write
  allocator of the design before the re-placement read-window change the same seed reaches the reserve limit as the
  test expects. The state matches the GC and cold headroom stop under Wear, pool and victim choice, but the cause has
  not been traced.
- A part-filled journal unit holding retirement records holds the durability cap until something asks the journal
  for a flush. In `fail_die_block` nothing did for about 100,000 cycles (seen with a temporary probe).

### Wear, pool and victim choice

- A drive that sees no trim, no erase and no checkpoint keeps the system stream's two superblocks from format at
  their count for good, because nothing writes to that stream. `power_erase_counts_worn` used to stop on the cycle
  watchdog for this reason: its test did not program the wear-leveling registers, so after format's checkpoint
  nothing erased those two superblocks and the least count stayed at 0 (host traffic and GC went on, seen with a
  temporary probe to 1,000,000 cycles). Every erase now journals a record, so the stream moves on, and the test
  passes with its cut at cycle 2,167,109 (seed 70).
- The free pool keeps its least-worn order only while the free superblocks' counts span 63 or less. Past that, a
  push below the pool's base changes what every list stands for. `doc/interface.rst` leaves the order free there,
  WEAR_SPREAD must be 61 or below, and the build without wear leveling has no bound on the span. No test checks the
  pool's order grant by grant since its unit bench was removed.
- A system superblock at the lowest count that is not among the last four system grants (after a rebuild, or while
  the stream holds more than four) is reached only by the stall rule, so the spread can pass WEAR_SPREAD + 2 (review
  row WV5, no test). `power_erase_counts_worn` ended with ERASE_COUNT reading 67 to 82 on 16 blocks with
  WEAR_SPREAD at 2, a spread that test does not check.
- While a system superblock holds the lowest count, checkpoints are requested every round and can run back to back.
  Their cost was not measured.
- Greedy takes the lower of the lowest bucket's head and its tracked minimum. A superblock with no count event since
  the tracked entry was last cleared is not seen, so a pick can pass over a lower count. In the last run of `gc_steady` 1 of 48 picks did, by 0.2 units on average
  over all picks.
- The free pool hands every stream its least worn superblock. Placing cold data on the most worn superblocks was
  built and measured, and it made the spread worse (`doc/architecture.rst`).
- No test checks the urgent-mode gap between forced victims or the full-bucket rule with S a power of two.
- `erase_waits_read` produces the race it is after only barely. Since the credit meter counts a victim as free only
  once its relocations have finished, a host read of a victim is rarely still in flight when GC has read it: 1 of 284
  victims in the last run, whose erase came 107,540 cycles after that read, with 314 host reads having reached a die
  in a block under GC.
- The block does not check LBA_COUNT against the geometry. A drive whose data fills every closed superblock has no
  ordinary victim, so host writes wait until trims lower a count. The capacity rule counts the headroom above the
  reserve and CKPT_SB + 1 closed system superblocks, and the urgent watermarks are capped at what packed data leaves
  (never below WM_RESERVE + 1 and + 2), but GC cannot always pack the data, since a superblock in the bucket of a full
  superblock is never an ordinary victim, and the start watermarks, floored at urgent_off + 2, have no such cap. An
  idle drive on the smallest geometries therefore stays below start_on, or below urgent_off once urgent mode began,
  and GC stops there because it has no ordinary victim. One die of 16 blocks of 4 pages without the cold stream, for
  example, idles at 4 free superblocks against urgent watermarks 4 and 5 with STATUS showing neither GC_ACTIVE nor
  GC_URGENT. Host writes that wait for a superblock on a drive without an ordinary victim meet the same stop, so
  STATUS does not show urgent mode while they wait (found by reasoning, not tested). Under host writes the cap is not
  enough on small superblocks: `urgent_traffic_exit_small` and its `_no_hot_cold` twin (listed) stay in urgent mode
  in 80% to 94% of the polls on one die of 4 pages. Erase records share journal units, but each relocation's pads
  and journal units still cost about 0.28 of a superblock there, against victims about 0.85 valid. Since GC stops
  when it has no ordinary victim, STATUS.GC_URGENT at 0 no longer shows that a drive has left urgent mode, and the
  idle checks of `urgent_idle_exit` and `idle_settle` read STATUS alone.
- The 20 testbench lines on 2 channels of 2 dies with 16 blocks and WM_RESERVE 2 (`smoke` and others) run on a
  geometry that has no capacity by the rule, with an explicit LBA_COUNT, and do not fill the drive. Four
  `victim_choice_*` lines and `power_gc_uncorr_journal` keep their earlier LBA_COUNT, which is within the capacity.
- The review of the settings copy, the GC pool of 16, rebuild's scratch slots and the copy-done count left rows RC2
  to RC13 (`doc/design_review.rst`), whose fix column gives the state of each. With BBT_BASE moved for the next
  format, the rows that the superblock manager writes in the drain reach both tables (RC2), but an anchor row that
  the checkpoint engine writes in the drain reaches only the old one, so the format erases that anchor plane again
  (found by reasoning, not tested). WM_RAW_UNITS, WM_RAW_RECIP and WM_METER written ahead for the next format
  change the running drive's watermarks at once, as documented (`later_wm_run_time`, RC6).
- The smallest-geometry check counts the closed superblocks of the first checkpoint from CKPT_SB as firmware wrote
  it. A CKPT_SB below its rule lets FORMAT accept a geometry whose first checkpoint leaves more closed superblocks
  than the check counts, and no test runs such a drive. One die of 897 blocks of 4 pages, where CKPT_SB is 3, takes
  a WM_RESERVE of 882 at most (884 without the cold stream). There `geo_bound_ckpt3` (24 LBAs) and
  `geo_bound_ckpt3_one_superblock` (48 LBAs, one superblock) and their twins format in 370,989 cycles (`make test`),
  and their LBAs are written, checkpointed, cut and rebuilt. Their flushed second burst of 16 writes completes in
  312 to 479 cycles. A burst of 400 overwrites in its place hangs, though, on the smallest geometry of WM_RESERVE 2
  with 24 LBAs (`geo_bound_blocks_reserve2_long_burst` and its twin, listed). That drive has no capacity by the rule
  of `doc/interface.rst` (Capacity and over-provisioning), which makes no LBA_COUNT safe to fill, but the block then
  stops with host commands open rather than refusing anything. The host stream then holds no
  superblock and the free count sits at its level, GC has no closed superblock to take because the host data sits in
  the superblocks of the GC and cold write points, and the system stream requests no checkpoint because no more than
  CKPT_SB + 1 of its superblocks are closed. Runs outside the test list saw the same with 48 LBAs and at 897 blocks
  with WM_RESERVE 882 (884 without the cold stream). By the CKPT_SB rule with fewer than 1,025 LBAs, 5, 6 and 7
  pages reach CKPT_SB 3 only above 1,920, 2,944 and 3,968 blocks, which the testbench's bitmap area of 1,792
  superblocks does not hold, so only 4 pages are run.
- The reserve soak (`reserve_soak_*`) passes on its 12 lines, and on extra seeds of three of them (40 to 42, 21, 22
  and 26 to 28, 23 to 25) that failed before the reserve rule changed. Its two lines with program failures only check
  that exception 5 follows a failure.
- Only failure handling takes the free pool below WM_RESERVE. Program failures that use up the whole reserve can
  still leave the pool empty with an erase held, which is the limit the reserve sets: `headroom_reserve_limit` (one
  die, WM_RESERVE 1) takes the pool to 0 on all four seeds, each fall with its exception 5, and the block then stops
  granting write credits with 33 writes queued. The retirement record of a program failure that waits for the
  journal does not let the system stream take the reserve, as an erase failure's does. `headroom_retire_journal`
  injects 8 program failures with the pool at the host floor and the journal full and passes, every record reaching
  flash, but its `_ring16` line (listed) never finds the journal full at the host floor, so it does not reach its
  case. In `erase_fail` the system stream never asked for a superblock while an erase failure's record waited, so no
  test reaches that grant.
- GC's relocations pass a trim that waits for journal room and land, inside its range too (`doc/durability.rst`,
  Journal), but an uncorrectable GC CAS waits for room because it writes a journal record. It waits at the head of
  GC's map port, so the relocations queued behind it wait as well. If the journal then waits for a system superblock
  with the pool at the host floor and no finished victim to bring an erase record, the block stops (found by
  reasoning, no test). The trim-wait probe, which sends a trim of one of the victim's LBAs while the journal has no
  room, never holds such a trim for 2,000 cycles on `trimwait` and `trimwait_no_hot_cold` (listed, conditions
  unmet). On `trimwait_op7` and its twin (listed) the drive stops first at WM_RESERVE + 1 in the state of the next
  bullet.
- GC and cold share one superblock of headroom above the erase record's. The write point that gets it finishes its
  victim and that erase frees a superblock for the other, which holds only while one superblock holds the units of
  the victims in flight. GC holds up to two victims and relocates each only into its own stream's write point, so
  two victims picked a few cycles apart can exceed it, and the drive then stops at WM_RESERVE + 1 with the victims
  part-relocated and GC or cold refused a superblock. This stop is listed on `headroom_full_victim_op7` seed 9 (cold
  refused; its other seeds and the other `headroom_full_victim` lines pass), on the four seeds of `trimwait_op7` and
  `trimwait_op7_no_hot_cold`, on both seeds of `recfill_ring1`, `recfill_ring4` and `recfill_ring16` and on seed 1
  of `recfill_ring4_no_hot_cold` and `recfill_ring16_no_hot_cold`. Holding GC to one victim at the pool floor does
  not close it alone: builds that did so (not shipped) stopped with one cold victim waiting part-relocated for a cold
  superblock while the headroom superblock was held elsewhere (`headroom_full_victim` and `headroom_retire_journal`
  seed 2, which the shipped design passes). A mend also needs a refused relocation to go to the other GC-side write
  point.
- Closed system-stream superblocks are not bounded, so a drive within the capacity rule can stop for good under
  frequent flushes. The watermark controller asks for a checkpoint only once more than CKPT_SB + 1 of them wait, one
  more than the rule holds back, and while the checkpoint runs the journal die-pages of FLUSHes (one unit and 15
  pads each), the erase records and the checkpoint's own units close more, of which the checkpoint frees none. On one
  die of 24 blocks of 4 pages (CKPT_SB 2) the flash ports show 10 to 12 closed against the 3 held back, after which
  the system stream is refused a superblock at WM_RESERVE + 2 while the checkpoint still runs, GC has no victim
  because every closed data superblock is full, and no command completes (`sysbound_op7` and its two twins, all
  seeds). The testbench's monitor of the bound (`+sys_bound_check`) fires on every flush-storm line, at 7% and at 28%
  OP (the `flushstorm_*` lines, listed), and some of their seeds stop the same way or at WM_RESERVE + 1 in the state
  of the bullet above. In runs outside the list with writes alone the count reached 8. A mend must enforce a bound in the design (the
  journal's share of the system stream while a checkpoint is due or running, and a way for the checkpoint to finish
  at the floor) and hold back that bound in the capacity rule and the watermarks' limit term. It is not done yet.
- The system stream takes the pool down to WM_RESERVE only for a waiting erase record, and the erase behind it pays
  the superblock back. While the record waits at WM_RESERVE + 1 or below the checkpoint engine gets no system-stream
  slot, so the checkpoint's flushed units cannot fill that superblock ahead of the record (`doc/interface.rst`,
  Garbage collection and throttle). The journal units ahead of the record can still fill it on a drive whose system
  superblock holds fewer die-pages than those units take, which is at most two with one journal place and three with
  32 (found by reasoning, no test). The `recfill` lines, which drive that wait at the host floor with a checkpoint
  running, no longer stop at WM_RESERVE; `recfill_interval_ring4`, its twin and
  `recfill_ring1_no_hot_cold` pass, and the others stop at WM_RESERVE + 1 as the previous bullet says.

### Layout

- `make pnr` lays out each of the twenty units on its own, never the block as a whole, which at about 1.3 million
  cells and 1,007 RAM macros is beyond the flow. Paths between units are timed only against the SDC's port delays
  (444.4 ps maximum, 20 ps minimum), and each unit's clock tree starts at its own port.
- The flash scheduler, write allocator and rebuild are laid out on 2 channels of 2 dies (`PNR_REDUCED`). These
  builds are not simulated, and paths that grow with the channel count are shorter there than at full size.
- Some margins are thin: the map update engine's hold at the fast corner (+1.1 ps, with the hold repair keeping 5 ps
  in hand), the write allocator's hold at the fast corner (+3.1 ps) and the GC engine's setup at the slow corner
  (+3.6 ps). A small change in one of these units can tip it.
- Input ports are timed from the ideal clock, so every path from an input into a register carries hold buffers as
  long as the unit's clock tree (about 450 ps in the superblock manager and the victim selector). Most placed cells
  of those two units are such buffers (96,563 and 67,075 placed against 40,790 and 29,337 synthesized).
- The hook that keeps vias off the RAM macros' pin columns (`syn/pnr/macro_pins.tcl`) relies on the platform's
  fakeram and fakeregfile macros having all their signal pins in one M4 column at an edge. Another macro would need
  it checked.
- `make sta` was not run again on the current netlist.
- The write allocator's re-placement buffer, release engine, lookup and footer writer changed after the last
  `make synth` and `make pnr`, so their rows describe the design before (commit 4fa1b48). One `make pnr
  UNIT=hsw_write_alloc` on an intermediate version of the change missed setup at the slow corner by 70.4 ps (hold
  +56.1 and +10.9 ps, setup at the fast corner +712.3 ps, 0 markers, proved equal), on the path from the
  re-placement answer port through the 32-way entry select into the durability state's sequence compares, behind
  about 340 ps of hold buffers on the input. That state now takes the answer a cycle late. The design as it stands
  has not been synthesized or laid out: a second run, started while the whole test suite was running, did not reach
  the router within the flow's 40-minute limit and was stopped.

### Verification and closure

- `make coverage` is outside CI and has not been run whole. With all 107 default-build top-level tests in one
  Verilator build, Verilator's own stage had not finished after 24 minutes and was stopped, and its time grows faster
  than the number of tests (57 s of CPU for 10 tests, 167 s for 30, in lint mode). The steps of the target run with
  `COVERAGE_TESTS` naming 28 tests gave 96.4% of the RTL's lines and 93.3% of its branches against the 90% target,
  but 10 of the test plan's 45 cover points were not hit, so the target fails. That build took about 18 minutes and
  its 30 runs 15 minutes two at a time on the shared machine, so coverage is not in `.ci/run`. The tests of the
  reduced builds and of `smoke_macros` (other parameters or sources) and the known failures are left out of the
  coverage runs, and the unit benches are not run under Verilator.
- Verilator's `-Wall` lint of the top-level testbench is outside `make lint`. It runs in the coverage build and in
  `make lint-tb`, on the coverage build's copy of the testbench top. On the whole list `make lint-tb` was stopped
  after 40 minutes with Verilator still running, so it has not passed. The same lint run in five parts of 25 or 26
  tests, which together start all 126 tests of the coverage build, printed no warning (7 to 14 minutes a part), but
  a warning that needs two tests' processes in one build would not show that way. Verilator lints only the coverage
  build's define set, and slang lints every define set.
- The benches of the common blocks, `map_smoke`, the command intake, the journal, the register file, the
  superblock manager and victim selector, the validity tracker and wear leveling were removed, and
  `doc/verification.rst` gives the top-level test of each of their cases. Some cases the ports can show are not made
  by any top-level test: the free pool's order, tracked minimums within one bucket, refresh and wear asking in one
  forced slot, a superblock at the lowest count leaving use, rebuilt counts from 1,000 up, and a tracker line
  written back twice before its first B. Mutants m09 (the intake's round
  robin) and m91 (the statistics' high-word latch) are waived, because no port shows them within a test. No top-level
  test gets a busy answer from the erase barrier's read query (none came in `random_mix`, `gc_buffer_hit`,
  `gc_overwrite_race`, `read_latency_gc`, `urgent_reads`, `one_die_buffered`, `erase_fail` or `erase_waits_read`),
  so the barrier's repeated query runs in no test.
- `make netlist-x` fails on the `minimal` netlist: started from X, `axi_arvalid_o` turns X 10,375 cycles after
  reset, when the first host writes reach the validity tracker with an X `old_ppa` from the map cache, and the block
  then hangs. The same test from X passes on the RTL. Whether the RTL reads RAM contents that were never written or
  the gates are pessimistic is not known yet (`doc/synthesis.rst`, Gate-level simulation).
- `make sta` was not run on the last two rounds' changes, which add untimed logic: the free pool's rotate and 64-to-1
  push mux, the per-bucket minimum compares, the walker's die pick across 64 dies, the rebuild's replay and share
  modules, the erase barrier's record stage and the checkpoint copies. `make synth` ran once on the design before the
  erase records and checkpoint copies, for the gate-level runs (1,292,272 cells, estimated by synthesis to meet
  2,222 ps with 43 ps to spare), and the figures of `doc/synthesis.rst`, Results by unit, are still those of an
  older design.
- No netlist has passed `smoke` yet. `make netlist-smoke` was stopped on the full-size default netlist after 30
  minutes and on the `minimal` netlist after 40, both before the end of format, because the random two-state start
  slows the simulator far below the run from X. The design has no size parameter to make a smaller netlist of the
  default build, so the `minimal` build (7% fewer cells) is the reduced netlist.
- Of the progress properties, the credit gate and the end of metering when GC is idle are proved unbounded. The
  meter's bound on landings, `(S + 2) x c + 6` counted from the pick and the charge at the ports, is proved
  unbounded only at S = 16, and only with the assumption that fewer than c + 2S + 128 relocations land after a pick,
  which the testbench checks. The relocation proofs are bounded on a reduced package, to depth 17, which holds the
  first landed and discarded reports, but the check of a CAS's expected address only to depth 14 (the first CAS),
  because deeper it did not finish in ten minutes. A report that never comes would show only past these depths, and
  induction did not close the proofs in the minutes it ran. The same properties run as assertions in every
  top-level test.
- The bound on count events after the victim selector's room flag falls (`EventsAfterRoomBounded`, with
  `EventQueueNoOverflow`) is proved unbounded, but on a harness that cuts the validity tracker's input queues, bitmap
  cache and counter RAM reads, and it assumes that no event reaches the selector in the cycle a format starts, which
  the testbench checks. The superblock manager's grant levels (`ReserveKept`, `RecordHeadroomKept`) are proved
  unbounded on the whole unit, with the pool count falling only by a grant's pop or a format, but they only show
  that no grant passes its level. That the pool count equals the superblocks in its lists is asserted, not proved.
- The bitmap cache pipeline has no protocol model. Its ordering is covered by the tracker bench and its assertions,
  and the tracker's margin at one host command per 8 cycles is estimated, not measured.
- The write-amplification model does not write the pads a stream gets after 512 idle cycles, so the block's
  host-stream pads in `gc_steady` are a difference the model does not explain, and its free pool does not hold back
  the WM_RESERVE superblocks from host and GC grants.
- The failure tests count re-placements at internal signals of the top level (`rpl_req_valid`, `rpl_rsp`,
  `u_alloc.rpl_hold_host`), which `doc/interface.rst` does not name as observability points, and it names the
  relocation probe `u_gc.reloc_fresh_q` where the testbench reads `u_gc.u_alloc.reloc_fresh_q`.
- The stripe builder counts cold-stream units with the GC units, so the cold-stream counter reads 0. The statistics
  test checks map hits and misses only against the number of host map ops.
- `hsw_sb_manager`, `hsw_write_alloc` and `hsw_valid_tracker` (603 lines of logic) sit at the guide of about 600
  lines of logic.
- The Verilator rule BLKSEQ is waived for `dv/` in `lint/benches.vlt` (about 470 blocking assignments in bench
  models).
- Several tests run for minutes (`gc_steady`, the flat-throughput runs, the soak lines), so `make test` does not fit
  the ten-minute aim, and CI does not fit its half hour.
- The message model of the map protocol is searched to a depth of 20 rules without liveness, and the models were
  written alongside the RTL rather than before it.
- Mutants: m17, m21, m44 and m45 survive their tests and are proved equivalent (`dv/mutants/equiv/`), and m09 and
  m91 are waived (see above). Rows m51 to m53, m71, m73, m116 (the smallest-geometry check), m117 (the urgent cap), m118, m119 (the validity tracker's hold on the victim selector's event queue), m120 (the free pool's low-water mark), m121 (the release of the futile-victim holds at the pool floor), m122 (GC's stop when it has no ordinary victim), m123 (the re-placement entry's linger after its CAS answer) and m124 (the release engine's check of a landed re-placement's new staging entry) were chosen by hand, beside the drawn rows of their units, and m118 (GC let into the erase record's headroom) is killed only by the superblock manager's RecordHeadroomKept assertion (in `reserve_soak_one_die`), since the testbench's own checks pass with it. A copy with m118 also fails the `grant_levels` proof, and one with m119 fails `event_queue` (`doc/verification.rst`). m114 is run against `wear_level_nogap` as well as `wear_level` and `format_twice`, m118 against `reserve_soak_one_die`, and m119 against `reserve_soak_event_queue_no_hot_cold`, whose seed 37 fills the victim selector's event queue past its hold level on the design where erase records share journal units (seeds 20 and 21 no longer did, and m119 survived them in a CI run). m19, m20, m43
  and m72 left the table when their lines went. m94 (the format drain's count of flash operations) survived `smoke` once the
  format waited for an anchor switch, and `format_in_flight` now kills it. The last full mutant run was of the merged
  design before the allocator's hang fix, and afterwards only the allocator and register rows were run again, and
  then the rows of the units whose benches were removed, against their top-level tests.
- The 16-entry exception queue drops entries under a burst that firmware does not pop in time, as specified. The
  drops are counted, but the info of a dropped entry is lost.
- A checkpoint could once release a system superblock a second time after it had been erased and reused for data. A
  superblock waiting in the release queue now reads as erasing in the table dumps. `ckpt_release_queued` checks
  that none is dumped as closed or released twice, but it does not go on to the reuse for data that destroyed data.
- The tests take their LBA count from the capacity rule of `doc/interface.rst`, which leaves out the anchors, the
  open and pre-opened superblocks of every write point, the reserve, the two superblocks above it and CKPT_SB + 1
  closed system superblocks before the over-provisioning applies. Tests on geometries where it gives no capacity
  name a larger count of their own and do not fill the drive.
- The credit meter charges pads and journal and checkpoint units to the host, but not footer units (under 1/256 of
  the data), and the superblocks a checkpoint releases come back with no credit.
- A die-page is not sent to the scheduler while the previous page of its die and block is still being programmed,
  so that a failure can still take planes out of it. This costs a few cycles per program on a busy die.
- The watermark controller stops metering in urgent mode once GC has had no victim for 1,024 cycles. That case was
  seen once in `random_mix` before the fix, and no test in the suite reaches it now.

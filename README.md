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
- Validity tracker with on-chip counters, a running total, and DRAM bitmaps behind a non-blocking bitmap cache that
  writes its dirty lines back when idle and on request.
- Write points for host, GC, cold (behind `HotColdEn`) and system streams, die-page staging with buffer-hit lookup
  and pins held until the front end's copy-done, pads for flush, FUA, the erase barrier and checkpoints, superblock
  headers in page 0, footers staged in DRAM and programmed after every data die-page, and durability watermarks
  capped by the journal.
- Journal of trims and GC uncorrectable marks in a DRAM ring, programmed into the system stream when a unit fills or
  a flush, the erase barrier or a checkpoint waits.
- Checkpoints (periodic, on request, after format and after rebuild) that clean the map cache and program the map
  table, superblock table and bad-block table, with the record and an anchor in two reserved superblocks programmed
  once everything they name is durable.
- Power-on rebuild that finds the newest anchor, loads the checkpoint, reads every superblock header on all dies at
  once, orders each stream by its previous-superblock links (in segments where GC has erased a linked superblock),
  reads the footer of each closed superblock into DRAM and scans the others die by die, merges the streams and the
  journal by sequence into the map, recounts validity and writes a checkpoint.
- Greedy and cost-benefit victim choice, forced victims from static wear leveling and read-disturb refresh (each
  behind its build parameter, with a bounded share of GC), GC relocation with 128 relocations in flight, and a
  superblock manager with a free pool by erase count, erase barrier, reserve and anchor superblocks.
- Re-placement of the units of a failed die-page by conditional update into fresh slots, with the failed plane
  recorded in the bad-block table and the journal (partial, see the known issues).
- Flash scheduler with per-die queues, a host-read pool outside the op table, read priority with a starvation bound,
  erase suspend, and a system-op port for rebuild and anchor writes.
- Watermark controller that tracks effective over-provisioning and a weighted victim valid ratio in fixed point,
  recomputes the start, stop and urgent watermarks with hysteresis, and meters host credits per victim with a
  proportional term on the free count.
- APB register file, 32 64-bit statistics read coherently, exception queue with a count of dropped entries and
  interrupt, DRAM error responses reported as exceptions, and a C register header (`include/hsw_regs.h`).
- Format at any time, also without a reset: the block lets the commands in flight finish, drains its DRAM and flash
  ports, resets everything but the register file and the command intake, and formats from there.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/hsw_ftl.f` is the file list, `rtl/hsw_ftl_top.sv` the top |
| `include/` | the C register header |
| `doc/` | `interface.rst` (ports, registers, behaviour at the ports), `durability.rst` (on-flash formats, journal, checkpoints, rebuild), `architecture.rst`, `design_review.rst`, `protocol_models.rst`, `verification.rst`, `synthesis.rst` |
| `dv/` | top-level testbench (`tb/`), C reference model (`cmodel/`), unit benches (`unit/`), protocol models (`model/`), mutants (`mutants/`), test runner |
| `lint/` | Verilator waivers for the design and for the benches, each with its reason, and the bench lint script |
| `syn/` | timing constraints, the ASAP7 library settings, the timing script and the per-unit cell count |
| `tools/` | the team tool settings and their notes (see `tools/README.rst`) |

## Running

The test command is `make test`. CI runs `make lint elab test mutants` through `.ci/run`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build, the four reduced builds, every unit bench and the top-level testbench |
| `make elab` | the synthesis tool reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test in the simulator on fixed seeds, the reduced builds included; ends with `N passed, N failed` |
| `make model` | the Murphi map-protocol models (outside CI; needs the Debian package rumur) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test, and the equivalence proofs |
| `make synth` | slow-corner synthesis of the full-size design with the ASAP7 RAM macros (outside CI; constraints in `syn/`) |
| `make synth-units` | the same synthesis with each unit kept as a module, and cells, registers and macros per unit (outside CI) |
| `make sta` | slow-corner timing of the `make synth` netlist without wires and after a rough placement, worst path per unit (outside CI; fails while a path misses) |
| `make verilator-smoke` | Verilator build of the top-level testbench running `smoke`, the build for coverage (outside CI; the C++ build is long) |

`make test TESTS="smoke gc_steady"` runs only the named tests.

## Measured results

The simulation figures were measured by `make test` on scaled geometries (one to four dies). The timing figures come
from the synthesized netlist at the slow corner (`doc/synthesis.rst`). Nothing has been placed and routed, so they do
not show that the design closes at 450 MHz.

| target (requirements) | measured | test |
|---|---|---|
| map path accepts one host command per 8 cycles or fewer (150-cycle DRAM, about 50% map hits, AXI backpressure, 64 commands) | without GC: 4.36 cycles per command at a 0.53 hit rate, MSHR peak 46, 32 fills outstanding, AXI 0.22 read and 0.18 write beats per cycle | `map_throughput` |
| the same, with GC running and up to 128 relocations in flight | 12.51 cycles per command at a 0.46 hit rate, relocations in flight peak 124 and mean 63.2: missed | `map_throughput_gc` |
| the same without GC, with checkpoints running back to back (4 completed in the window) | 5.48 cycles per command over the window at a 0.55 hit rate, and 4.29 (2,869 commands in 12,315 cycles) while the map clean swept | `map_throughput_ckpt` |
| write amplification within 5% of the C model (28% over-provisioning, 80 blocks of 64 pages), every programmed unit on both sides | block 3.329, model 3.364, 1.0% below (before the model wrote the durability units: block 3.316 without footers, journal and checkpoint units, model 2.966) | `gc_steady` |
| flat throughput over every window of 1,024 commands at 28%, free pool above the reserve | worst window 0.903 of the mean, but the free pool reached the reserve: missed | `flat_28` |
| the same at 7% | worst window 0.784 of the mean, but the free pool reached the reserve: missed | `flat_7` |
| the same through a drop from 28% to 7% | worst window 0.309 of the mean, free pool at the reserve: missed | `flat_28_to_7` |
| no read waits behind more than one GC program on its die | at most 1, counted from command acceptance (3,951 reads, 254 behind one) | `read_latency_gc` |
| map cache hit in 12 cycles or fewer | 6 cycles for reads, 9 for writes, held by an assertion in every test | `map_unit_read_hit` |
| at least 32 line fills outstanding | 32, with 48 MSHRs in use | `map_unit_fill_stress` |
| after a flush, a power cut at any point rebuilds the exact map | passes for a cut right after format, a trim spanning a checkpoint, cuts before, during and after a footer program, FUA writes on skewed dies, a cut during rebuild, sequences above 2^32, a reset in mid-traffic, cuts around the anchor program, GC buffers in flight, cuts at drawn cycles under steady GC, GC meeting uncorrectable units, a superblock open across `C` and a check of every header link | `power_format_cut`, `power_trim_ckpt`, `power_footer_gap`, `power_skew_footer`, `power_skew_fua`, `power_rebuild_cut`, `power_seq_high`, `reset_rebuild_exact`, `power_gc_buffers`, `power_anchor_before`, `power_anchor_after`, `power_random_gc`, `power_gc_uncorr`, `power_sb_across_c`, `power_header_links` |
| rebuild time (2 channels of 2 dies, 4 pages per block, closed superblocks read from their footers) | 108,420 cycles from START to the end of rebuild's checkpoint with 96 superblocks, 47,287 to 47,675 with 48, and 94,582 with 48 when everything written since format is replayed | `power_trim_ckpt`, `power_skew_footer`, `power_seq_high` |
| one clock near 450 MHz (2,222 ps) in ASAP7 | full size: 649,998 cells including 586 RAM macros (135,506 registers), estimated by synthesis to meet 2,222 ps with 13 ps to spare, before the durability units joined | `make synth` |
| the same, timed | worst setup slack +226.5 ps with fanout buffers and no wires; -1,324.2 ps after a rough placement, with 9 of 12 units missing (`doc/synthesis.rst`), before the durability units joined | `make sta` |

The write-amplification figure of `flat_7` was taken by the watermark work on its own branch. In `gc_steady` both
sides count footers, journal units, checkpoints and anchors, and the model holds the system stream's two superblocks
out of the pool as the durability chapter does (`doc/verification.rst` lists what the model writes).

## Known issues

Each line is a missing feature, a missed target, a failing test (kept in the suite and listed in
`dv/known_failures.txt`, so it does not fail `make test`) or a weakness found on the way, with its reason.

### Features not complete

- Program-failure handling is partial. The units of a failed die-page are re-placed by conditional update and the
  plane is recorded in the bad-block table and the journal, but the failed plane is not dropped from the rest of its
  open superblock, so later die-pages of that die are still programmed on the failed block. Both durability
  watermarks are held while any failure is handled. There is no retirement exception, the reserve is not limited to
  failure handling, and a failed footer die-page is not re-placed (`program_fail_stripe`, `fail_later_pages`,
  `fail_gc_program`, `fail_flush_waits`, `fail_overwrite_trim` fail).
- The credit meter's input for journal, checkpoint and footer units is tied to the pad lane, so those units are not
  charged to the host.
- The `coverage`, `formal` and `pnr` targets, equivalence checking of netlists and gate-level simulation do not exist.
  The netlist is timed (`make sta`), but not placed and routed.
- The large modules are not split: `hsw_cmd_intake`, `hsw_sb_manager`, `hsw_map_cache` and `hsw_write_alloc` are
  past the 600-line guide. `hsw_rebuild` has its step sequencer in `hsw_rebuild_seq` now and is 743 lines, of which
  318 are the port lists of its nine units.

### Power loss

- In a run of `power_gc_uncorr` before footers were read and before the last merge, its second rebuild left one LBA
  mapped to a unit that had since been erased and reused for a checkpoint unit. The test passes now, but that cause
  was not found.
- Footer reads run before the scans, not beside them. With no bad plane every superblock's footer sits on the last
  die, so that die reads the footers back to back while the other dies wait, and a scanned superblock is read one
  superblock at a time (its dies in parallel).
- A plane retired in an open superblock is bad for the whole superblock in rebuild once a checkpoint has copied the
  bad-block row, because rebuild reads every page of a superblock with the row the checkpoint loaded and skips
  retirement records. Flushed units on that plane below the failed page are then not replayed (found by reading,
  no test yet).
- A stream whose header links are corrupt (a superblock linking to one with a higher open sequence that is not on
  the chain) can be ordered with its segments overlapping in sequence, and the merge then applies records out of
  order. The allocator writes links in grant order, so we expect no such headers from it, and no top-level test
  makes them.
- The power-loss rule of the durability chapter names the versions of writes accepted after the last completed
  flush. A write accepted before the flush arrived and acknowledged after it can also come back, and the reference
  model allows it.
- The durability chapter (`doc/durability.rst`) was written after the design review and has had no review of its own.

### Targets missed

- With GC running (`map_throughput_gc`) the block accepts one command per 12.5 cycles, not 8. Host writes wait for
  credits that GC earns at about 0.085 relocations per cycle. The dies are busy under a third of the time, so the
  limit is the relocation pipeline's latency with 128 slots (about 750 cycles each).
- At 28% and 7% over-provisioning (`flat_28`, `flat_7`) the windows hold, but the free pool falls to the reserve.
  Urgent mode leaves two superblocks above the reserve for GC's write points, while the GC and cold streams each hold
  an open and a pre-opened superblock. Raising `WM_SPAN.GC_ROOM` to 4 has not been run.
- Through the drop from 28% to 7% (`flat_28_to_7`) the worst window is 0.31 of the run's mean, because the dies bound
  the host rate and at 7% it is about a fifth of the rate at 28%.
- Static wear leveling does not hold the erase-count spread within WEAR_SPREAD + 2 (`wear_level`,
  `wear_level_nogap`). The free pool orders superblocks by erase-count buckets of powers of two.
- After a rough placement, paths miss 2,222 ps in the map cache (-1,324 ps), the scheduler (-709 ps), the write
  allocator (-672 ps), the victim selector (-237 ps), GC (-210 ps), the register file (-135 ps), the superblock
  manager (-103 ps), the validity tracker (-72 ps) and the AXI mux (-39 ps). That placement is neither timing driven
  nor repaired. The journal, checkpoint, rebuild and footer logic was synthesized only on its own, not timed in the
  full netlist.

### Small pools

- The two anchor superblocks and the system stream's open and pre-opened superblocks come out of the same pool as
  data. On the small geometries of several tests (16 to 48 blocks) GC then relocates without freeing or the host gets
  no credit, and the test stops at its watchdog or its time limit (`uncorrectable_read`, `urgent_reads`,
  `urgent_reads_deep`, `gc_overwrite_race`, `erase_waits_read`, `counts_vs_map`, `stats_exceptions`,
  `dram_error`). The testbench gives the anchors no data capacity when it sets the LBA count, but not the system
  stream.
- The start and stop watermarks are capped at half of the free space the write points leave, but the urgent
  watermarks are not. A drive whose data leaves less than that runs GC in urgent mode without end.

### Weaknesses

- An erase failure of an anchor block is not handled. The checkpoint engine programs its anchor there anyway, and if
  every page of that block fails it erases the same block again and starts over, so a block that never takes a
  program stalls every later checkpoint (CKPT_STATUS.BUSY stays set). The newest valid anchor is kept meanwhile
  (`checkpoint`, phase "anchor programs failing"). No test fails an anchor erase.
- Every checkpoint writes the whole superblock table image (4,096 entries, 32 units) and 32 bad-block units, whatever
  GEO_BLOCKS is. At 24 superblocks the image dump took about 5,500 of the 9,000 cycles of a checkpoint
  (`power_sb_across_c`).
- The 16-entry exception queue drops entries under a burst of erase failures or DRAM errors, as specified, and counts
  them in EXC_STATUS. `erase_fail`, `erase_fail_no_wear_level`, `erase_fail_no_refresh` and `dram_error` pop too
  slowly and treat the overflow as an error, so they fail.
- A format stops the block only at port boundaries. It waits for every host command, DRAM burst and flash operation
  in flight, so a front end that never sends an owed copy-done holds the format up without end.
- The stripe builder counts cold-stream units with the GC units, so the cold-stream counter reads 0. With `HotColdEn`
  at 0 the cold stream's slot generator is still instantiated with a constant enable.
- The statistics test checks map hits and misses only against the number of host map ops, and does not check the
  throttle counter.
- Synthesis warns that an index can pass the end of 28 arrays whose size is not a power of two (list in
  `doc/synthesis.rst`). The out-of-range values are not reached in simulation, but no assertion shows it yet.
- The Verilator rule BLKSEQ is waived for `dv/` in `lint/benches.vlt` (about 470 blocking assignments in bench
  models).
- Several tests run long (`gc_steady`, the flat-throughput runs and `map_throughput_gc` take minutes each), so
  `make test` does not fit the ten-minute aim.
- The message model of the map protocol is searched to a depth of 20 rules without liveness, and the models were
  written alongside the RTL rather than before it.
- Mutants: m17 and m21 are waived as equivalent with proofs. m44 and m45 (watermark meter) are also proved
  equivalent (`dv/mutants/equiv/`), which puts the table over its limit of two waivers; they are listed in
  `dv/mutants/known_survivors.txt`. Rows m51 to m53 and m71 to m73 were chosen by hand rather than drawn.

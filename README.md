# Hacksaw-FTL

Hacksaw-FTL is a hardware flash translation layer for a write-intensive caching NVMe SSD, written in SystemVerilog
for ASAP7 at 450 MHz. It keeps a page-level map of 4 KiB units over 8 channels of 8 dies with 4 planes each, tracks
validity per superblock, runs garbage collection with conditional relocation, throttles host writes against GC and
schedules the flash operations. Firmware configures it over APB and handles the exceptions it raises.

```
 host cmd --> intake + hazards --> map update <--> map cache <--+
 host cpl <--'     ^                  |  commit records       AXI mux --> AXI4 256-bit (DRAM)
 copy-done -->     |                  +--> validity tracker --+
                   |                  +--> write alloc + staging --> flash scheduler --> 8 flash-op ports
 APB --> regs      |                  '--> GC engine <-- victim select          ^
          |        |                          ^       superblock manager -------'
          v        |                          '------ valid counts
    watermarks ----' (host write credits)
```

## Features

- Command intake with a 64-entry table, same-LBA and trim-range hazards, write credits to the front end, separate
  read and write lanes to the map, and completion and buffer-release arbitration.
- Mapping cache of 16K entries (1,024 lines, 4-way, write-back) with 48 MSHRs, waiter chains and 32 line fills
  outstanding, and a map update engine that commits READ, EXCHANGE, CAS and trim UNMAP in one total order with 64-bit
  sequence numbers.
- Validity tracker with on-chip counters and DRAM bitmaps behind a non-blocking bitmap cache.
- Write points for host, GC and cold streams (cold behind `HotColdEn`), die-page staging with buffer-hit lookup and
  pins held until the front end's copy-done, pads for flush, FUA and the erase barrier, and durability watermarks.
- Greedy and cost-benefit victim choice, GC relocation with 128 relocations in flight, superblock manager with a free
  pool by erase count, erase barrier and reserve.
- Flash scheduler with per-die queues, a host-read pool outside the op table, read priority with a starvation bound,
  and erase suspend.
- Watermark controller with start, stop and urgent thresholds and per-victim host credit metering.
- Static wear leveling (erase-count spread from an incremental histogram, oldest closed superblock forced out) and
  read-disturb refresh (read counts per superblock), each behind its build parameter, with the forced share of GC
  bounded by a register.
- APB register file, 32 64-bit statistics read coherently, exception queue and interrupt, DRAM error responses
  reported as exceptions, and a C register header (`include/hsw_regs.h`).
- Watermark controller that tracks effective over-provisioning and a weighted victim valid ratio, recomputes the
  start, stop and urgent watermarks from them, and meters host write credits against GC with a proportional term.
- APB register file, 64-bit statistics, exception queue and interrupt, and a C register header
  (`include/hsw_regs.h`).

What is not built yet is listed under [Known issues](#known-issues).

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/hsw_ftl.f` is the file list, `rtl/hsw_ftl_top.sv` the top |
| `include/` | the C register header |
| `doc/` | `interface.rst` (ports, registers, behaviour at the ports), `architecture.rst`, `design_review.rst`, `protocol_models.rst`, `verification.rst`, `synthesis.rst` |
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
| `make test` | every unit and top-level test in the simulator on fixed seeds; ends with `N passed, N failed` |
| `make model` | the Murphi map-protocol models (outside CI; needs the Debian package rumur) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test |
| `make synth` | slow-corner synthesis of the full-size design with the ASAP7 RAM macros (outside CI; constraints in `syn/`) |
| `make synth-units` | the same synthesis with each unit kept as a module, and cells, registers and macros per unit (outside CI) |
| `make sta` | slow-corner timing of the `make synth` netlist without wires and after a rough placement, worst path per unit (outside CI; fails while a path misses) |
| `make verilator-smoke` | Verilator build of the top-level testbench running `smoke`, the build for coverage (outside CI; the C++ build is long) |

`make test TESTS="smoke gc_steady"` runs only the named tests.

## Measured results

The simulation figures were measured by `make test` on a scaled geometry (2 channels of 2 dies). The timing figures
come from the synthesized netlist at the slow corner (`doc/synthesis.rst`). Nothing has been placed and routed, so
they do not show that the design closes at 450 MHz.
The simulation figures were measured by `make test` on scaled geometries (one to four dies). The synthesis
figure is the synthesis tool's own estimate at the slow corner. Nothing has been placed, routed or timed after
layout, so it does not show that the design closes at 450 MHz.

| target (requirements) | measured | test |
|---|---|---|
| map path accepts one host command per 8 cycles or fewer (150-cycle DRAM, about 50% map hits, AXI backpressure, 64 commands and 128 relocations in flight) | without GC: 4.18 cycles per command at a 0.53 hit rate, MSHR peak 47, 32 fills outstanding, AXI 0.24 read and 0.12 write beats per cycle | `map_throughput` |
| the same, with GC running at 28% over-provisioning | 12.51 cycles per command at a 0.46 hit rate, relocations in flight peak 124 and mean 63.2, MSHR peak 46, 32 fills outstanding: missed | `map_throughput_gc` |
| write amplification within 5% of the C model (28% over-provisioning, 80 blocks of 64 pages) | block 2.888, model 2.922, 1.2% below the model; mean victim valid count at pick 658.7 against the model's 664.4 of 1,008 units | `gc_steady` |
| flat throughput over every window of 1,024 commands at 28%, free pool above the reserve | worst window 0.903 of the mean, but the free pool reached the reserve (1): missed | `flat_28` |
| the same at 7% | worst window 0.784 of the mean, but the free pool reached the reserve (1): missed | `flat_7` |
| the same through a drop from 28% to 7% | worst window 0.309 of the mean, free pool minimum 1 (reserve 1): missed | `flat_28_to_7` |

`flat_7` was measured with an earlier limit on the credit meter's proportional term (three quarters of a victim's
credits, where the final design takes half). The other rows are from the final design, and `gc_steady` and `flat_28`
gave the same figures under both limits.
| no read waits behind more than one GC program on its die | at most 1, counted from command acceptance (3,949 reads, 12 behind one) | `read_latency_gc` |
| map cache hit in 12 cycles or fewer | 6 cycles for reads, 9 for writes, held by an assertion in every test | `map_unit_read_hit` |
| at least 32 line fills outstanding | 32, with 48 MSHRs in use | `map_unit_fill_stress` |
| one clock near 450 MHz (2,222 ps) in ASAP7 | full size: 649,998 cells including 586 RAM macros (135,506 registers), estimated by synthesis to meet 2,222 ps with 13 ps to spare | `make synth` |
| one clock near 450 MHz (2,222 ps) in ASAP7 | worst setup slack +226.5 ps with fanout buffers and no wires; -1,324.2 ps after a rough placement, with 9 of 12 units missing (table in `doc/synthesis.rst`) | `make sta` |

## Known issues

Each line is a missing feature, a missed target, a failing test (kept in the suite and listed in
`dv/known_failures.txt`, so it does not fail `make test`) or a weakness found on the way, with its reason.

### Features not built yet

- The journal, footers, checkpoints, anchor records and power-on rebuild. After any reset firmware must format, so a
  power cut loses the drive's contents, and there are no power-cut tests.
- Block retirement and re-placement after a program failure. A failed program loses its units: their buffers are
  released, flushes complete without them and the block is programmed again (`program_fail_stripe` fails).
- The system stream for journal and checkpoints, and its share of the watermarks.
- The adaptive watermarks (effective over-provisioning and the weighted victim valid ratio) and the proportional term
  of the credit meter. The thresholds come from registers, and the meter follows one victim at a time.
- The system stream for journal and checkpoints. The watermarks hold room for it and for one checkpoint (registers
  `WM_SPAN.SYS_ROOM` and `WM_METER.CKPT_SB`), and the credit meter's input for system-stream, pad and footer units
  is tied to the pad statistics lane until they exist.
- Static wear leveling and read-disturb refresh. `WearLevelEn` and `RefreshEn` exist but change nothing yet.
- The map cache's range clean and the SET op, which checkpoints and rebuild need.
- The `coverage`, `formal` and `pnr` targets, equivalence checking and gate-level simulation. The netlist is timed
  (`make sta`), but not placed and routed.

### Targets missed or not measured

- With GC running (`map_throughput_gc`) the block accepts one command per 12.5 cycles, not 8. Host writes wait for
  credits that GC earns at about 0.085 relocations per cycle, and reads queue behind them in the front end's
  queue. The dies are busy under a third of the time, so the limit is the relocation pipeline's latency with 128
  slots (about 750 cycles each), not the dies.
- At 28% and 7% over-provisioning (`flat_28`, `flat_7`) the windows hold, but the free pool falls to the reserve.
  Urgent mode leaves two superblocks above the reserve for GC's write points, while the GC and cold streams each
  hold an open and a pre-opened superblock and the engine works on two victims, so the pool swings by about four
  superblocks. Raising `WM_SPAN.GC_ROOM` to 4 should keep it clear at the cost of two more free superblocks, which
  has not been run.
- Through the drop from 28% to 7% (`flat_28_to_7`) the worst window is 0.31 of the run's mean. The dies bound the
  host rate, and at 7% it is about a fifth of the rate at 28% (0.0053 against 0.0253 writes per cycle in `flat_7`
  and `flat_28`), so the last windows run far below the mean of the whole run. The free pool also reaches the
  reserve, as at 7%.

### Weaknesses

- The start and stop watermarks are capped at half of the free space the write points leave, but the urgent
  watermarks are not, because they hold the reserve, GC's write points, the system stream and a checkpoint. A drive
  whose data leaves less than that runs GC in urgent mode without end, and once its closed superblocks are full the
  host gets no credits at all (`buffered_read` on 16 blocks of 8 pages did this, so it now runs on 24 blocks). A
  victim that frees under 1/32 of a superblock pauses GC only outside urgent mode.
- The proportional term pays the older of the two victims in the GC engine at the newer victim's rate, and the
  credit balance is cleared whenever metering stops.
- `gc_steady`, the flat-throughput runs and `map_throughput_gc` are long. `gc_steady` took from 187 s to 25 minutes
  depending on the machine's load, and the others 8 to 25 minutes on a loaded machine, so with them `make test`
  does not fit the ten-minute aim.
- With an intermediate version of the credit meter, `erase_fail` (seed 27) ended with bad-block table row 16 lacking
  die 0 plane 3 after two erase failures in superblock 16. It passes with the final meter and on the previous
  controller. The table update is outside the watermark controller and the cause is not known.
- Reads answered BUFFER_HIT are never in the end-of-test uniqueness check. `erase_waits_read` only loosely exercises
  its race.
- The synthesis check warns (120 times) that an index can pass the end of an array whose size is not a power of two
  (three data streams, 48 MSHRs). The out-of-range values are not reached in simulation, but no assertion shows it
  for every such read.
- A second FORMAT without a reset clears the victim lists, erase counts and read counts, but the write points keep
  the superblocks they held open and the validity tracker forgets them, so the first write after it trips the
  tracker's assertions (`format_twice` fails).
- Static wear leveling does not hold the erase-count spread within WEAR_SPREAD + 2 on a skewed workload with a cold
  region (`wear_level`, `wear_level_nogap` fail). The free pool orders superblocks by erase-count buckets of powers
  of two, not by exact count.
- The stripe builder counts cold-stream units with the GC units, so the cold-stream counter reads 0.
- With `HotColdEn` at 0 the cold stream's slot generator is still instantiated, with a constant enable, rather than
  removed by a generate block, so its removal is left to synthesis.
- The erase-count minimum is exact only while the spread stays below 64, and a DRAM error burst raises one exception
  per beat, which can overflow the 16-entry exception queue.
- The statistics test checks map hits and misses only against the number of host map ops, and does not check the
  throttle counter. The AXI multiplexer's own bench sends no error responses, so error detection is tested only at the
  top level (`stats_exceptions`, `dram_error`).
- `hsw_cmd_intake`, `hsw_sb_manager`, `hsw_map_cache` and `hsw_write_alloc` are past the 600-line guide.
- Synthesis warns that an index can pass the end of 28 arrays whose size is not a power of two (three data streams,
  three sources, 48 MSHRs), in `hsw_write_alloc`, `hsw_alloc_sb_open`, `hsw_map_cache`, `hsw_map_waiters`,
  `hsw_map_update` and `hsw_flash_sched` (list in `doc/synthesis.rst`). The out-of-range values are not reached in
  simulation, but no assertion shows it for these reads yet.
- A second FORMAT without a reset does not clear the victim lists, and DRAM error responses are not handled.
- `hsw_cmd_intake`, `hsw_sb_manager`, `hsw_map_cache` and `hsw_write_alloc` are past the 600-line guide and not split
  yet.
- After a rough placement, paths miss 2,222 ps in the map cache (-1,324 ps, data RAM address from the third pipeline
  stage), the scheduler (-709 ps, channel status FIFO to the erase completion register), the write allocator
  (-672 ps, issue pointer to the program request), the victim selector (-237 ps, close-sequence RAM to the age
  register), GC (-210 ps), the register file (-135 ps, from the APB inputs), the superblock manager (-103 ps), the
  validity tracker (-72 ps, bitmap cache victim choice) and the AXI mux (-39 ps). That placement is neither timing
  driven nor repaired, and its figures move by a few hundred picoseconds between netlists, so these are candidates
  for pipelining, not measured failures after layout. Without wires every unit meets with 226 ps or more.
- The Verilator rule BLKSEQ is waived for `dv/` in `lint/benches.vlt`. About 470 blocking assignments keep model
  state within one process in the unit benches and in the testbench's DRAM, die and host models, and rewriting those
  models has not been done. The testbench top's flags and probes that other processes read use nonblocking
  assignments.
- The message model of the map protocol is searched to a depth of 20 rules without liveness, and the models were
  written alongside the RTL rather than before it.
- Two of the 33 mutant rows are waived as equivalent, with proofs (`dv/mutants/equiv/`); the other 31 are killed
  by their tests (`make mutants`). The three rows of the wear unit were run alone (`make mutants MUTANT_UNITS=wear`).
- Two of the 30 mutant rows are waived as equivalent, with proofs (`dv/mutants/equiv/`); the other 28 are killed
  by their tests (`make mutants`). Of the three rows later drawn from the watermark controller, m33 is killed by
  `wm_ctrl`, while m31 and m32 survive. Both are equivalent (a clamp and a saturating subtraction compared with `>=`
  in place of `>`), with proofs in `dv/mutants/equiv/`, but they are not waived because the table allows two
  waivers, so `make mutants` reports them. Row m30's line moved into `hsw_wm_meter` with new text, so `make
  mutants` reports it as gone.

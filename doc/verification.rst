Verification
============

The block is checked at two levels. A top-level testbench drives ``hsw_ftl_top`` through its ports against a C
reference model, and the hardest units have benches of their own. Both were written from ``interface.rst`` and the
plan, and the top-level testbench and the map path's unit bench were written without reading the RTL. Every test runs
in the simulator with the design started from a random two-state value, and ``make test`` runs them all. The
testbench also builds in Verilator, which will measure line and branch coverage.

Top-level testbench
-------------------

The testbench (``dv/tb/``) holds a firmware model on APB, a front-end model, a DRAM model and eight channel
controllers with their dies. The C reference model (``dv/cmodel/``) runs over DPI.

* The firmware model programs a scaled geometry (typically 2 channels of 2 dies, 16 to 96 blocks, 4 to 64 pages),
  preloads the bad-block rows, formats and enables the block.
* The front end owns the host buffers. Every write carries a 64-bit tag of LBA and sequence number, which the dies
  store and return on read. It honours write credits, copy-done and BUF_RELEASE, and stalls completions at random.
* The DRAM model is an AXI4 slave with 150-cycle latency, random backpressure on every channel and out-of-order
  responses between IDs. Its memory is sparse and starts zero.
* The dies model busy times, erase suspend, per-plane status and failure injection on fixed seeds.

The checkers enforce the rules of the requirements.

* Every read returns the latest acknowledged tag, and trimmed units read UNMAPPED (C model).
* No two LBAs read back from one physical unit at the end of a test.
* Pages of a block are programmed in order, no unit is programmed twice without an erase, and no block that holds the
  only copy of a mapped LBA is erased (die model with the C model).
* No host read waits behind more than one GC program on its die, counted from the read's acceptance at the command
  port to its flash request (read-latency monitor).
* Every valid and ready output is low in reset.
* A cycle watchdog ends a test that makes no progress.
* Valid counters equal the valid units seen at read-back (``counts_vs_map``, through the observability points that
  ``interface.rst`` names, since the counters are not visible at the ports).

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
     - steady random overwrite with GC, write amplification against the C model
   * - ``reset_mid_traffic``
     - reset in mid-traffic, outputs in reset, an APB access in the first cycle after reset, format and traffic again
   * - ``read_latency_gc``, ``read_no_starve``
     - the read-latency target under GC, and steady reads to one die not starving a program there (R15, R21)
   * - ``map_throughput``
     - the map-throughput target with fast dies, 150-cycle DRAM and backpressure
   * - ``gc_buffer_hit``, ``erase_waits_read``, ``gc_overwrite_race``
     - GC buffers pinned until copy-done, erase waiting for an in-flight read, host writes and trims during
       relocation (R6, R7, R8, R20)
   * - ``urgent_reads``
     - reads and trims keep flowing while writes wait for credits in urgent mode (R22)
   * - ``program_fail_stripe``, ``erase_fail``, ``uncorrectable_read``
     - failure injection. Program failure handling is not built, so ``program_fail_stripe`` is a known failure
   * - ``counts_vs_map``
     - valid counters against the read-back map
   * - ``wear_level``, ``wear_level_nogap``
     - skewed overwrite with a cold region: the erase-count spread seen at the dies against WEAR_SPREAD + 2, ERASE_COUNT
       against the dies' own count, wear victims relocated to the cold stream and read back. Both are known failures
   * - ``refresh``
     - reads concentrated on one closed superblock force it out once REFRESH_READS reads reached it, refresh victims
       equal the superblocks that reached the threshold, and the data reads back
   * - ``stats_exceptions``, ``dram_error``
     - every statistic against the front end's, dies' and DRAM model's own counts, and every exception by code, with
       erase failures, uncorrectable units and DRAM error responses injected. Map hits and misses are only checked to
       cover the host map ops, and the throttle counter is not checked
   * - ``format_twice``
     - a second FORMAT without a reset, then traffic and a full read-back. A known failure
   * - ``smoke_*``, ``random_mix_*``, ``erase_fail_*``
     - the same tests on each reduced build (``no_hot_cold``, ``no_wear_level``, ``no_refresh``, ``minimal``), passed
       to the testbench as parameters by the runner's ``build=`` field

Unit benches
------------

The map path (``dv/unit/map/``) has the fullest bench, with its own reference model, random and directed tests, a
150-cycle DRAM with backpressure and reordering, resets in mid-traffic with an op in the first cycle after, and five
directed cases from the pipeline model (``map_cex_*``). It measures the read-hit stream (one op per cycle) and the
fills outstanding (32). The other units have the benches their designers wrote to debug them (``dv/unit/*/``), each
with a reference model in the bench.

Mutants and models
------------------

``dv/mutants/mutants.tsv`` holds 33 deliberate test bugs drawn across the units by ``dv/mutants/draw.py`` (30 in the
first draw, three more from the wear unit in the second), and ``make mutants`` runs each in a copy of the RTL against
its test. The map-protocol models are described in
``protocol_models.rst``. Their counterexamples that concern built parts are directed tests in the map bench. The rest
(``map_cex_replace_*``, ``map_cex_trim_record_flush``, ``map_cex_unc_journal`` and the power-cut cases) wait for
retirement, the journal and rebuild.

Not covered yet
---------------

* Power cuts and rebuild, checkpoints and the journal, since those parts are not built.
* The flat-throughput runs at 7%, at 28% and through the change from 28% to 7% over-provisioning.
* Line and branch coverage, SymbiYosys proofs and gate-level simulation, which are not in the flow yet.
* Reads answered BUFFER_HIT are left out of the end-of-test uniqueness check, because no PPA is seen for them.

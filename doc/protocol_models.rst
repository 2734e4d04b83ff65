Map protocol models
===================

Every map change in Hacksaw-FTL goes through one ordered path: the map
update engine and the map cache pipeline behind it. We checked that path in
two Murphi models. They were written at the same time as the RTL of the map
path, not before it, so their findings were fed back into the design and the
specification afterwards. The message model
(``dv/model/map_msg.m``) follows map ops, commit records, buffers and the
erase barrier between units, one message at a time. The pipeline model
(``dv/model/map_pipe.m``) follows the map cache clock by clock. Both are run
by ``make model``, which is outside CI, and the rules they found are listed
below as rules of the specification.

Running the models
------------------

``make model`` builds each model with rumur, compiles the generated checker
with ``gcc -O2 -mcx16`` and runs it under a 300 s limit in ``build/model/``.
An error, a counterexample or a time-out fails the target. The make fragment
is ``dv/model/model.mk``.

``make model-rules`` takes each protocol rule that the models depend on,
clears it in a copy of the model under ``build/model/rules/`` and expects a
counterexample. A copy that passes or times out fails the target. It shows
that each check below can fail.

Measured on the project machine (8 threads) with
``make -f dv/model/model.mk model``:

============  ==============================  ==========  ========
model         search                          states      run time
============  ==============================  ==========  ========
map_msg       breadth first, depth 20 rules   13,698,687  80 s
map_pipe      complete                        645,883     127 s
============  ==============================  ==========  ========

Message model
-------------

The model holds two LBAs and five superblocks of one slot each. Two host
command slots issue writes, reads, a trim of both LBAs and flushes. A GC
engine with one relocation slot and one GC buffer picks closed superblocks
greedily, reads a valid unit, and sends a CAS. Each program succeeds or
fails, and one failure is allowed per run, after which the unit is re-placed
by CAS (``map[lba] == failed_ppa``). One GC read per run may return
uncorrectable, which sets the entry to the uncorrectable value by CAS.

Map ops wait in one input queue in arrival order. An op commits atomically
when no older op on its LBA is ahead of it and its stream has a slot. An
EXCHANGE binds its slot and handle at commit and is acknowledged there. A
READ returns the entry, and the staging lookup, the die read and the
front end's copy are later steps, so every event can fall between them. A
trim takes its window at walk start and unmaps one LBA per UNMAP. A CAS
inside the unwalked part of the window is discarded. A message that arrives
in a state that does not expect it (a CAS answer to an idle relocation, a
copy-done for an unpinned entry, a program status for a slot whose buffer
left staging) is an error.

The erase barrier waits for a zero valid count, no relocation in flight,
every slot bound before the count fell to zero programmed (``all_durable``)
and no in-flight host read holding a PPA of the superblock.

The checks are:

* ownership: a unit is valid exactly when one LBA maps to it;
* data: a mapped unit holds the newest version of its LBA, a host read or
  BUFFER_HIT copy returns the version that was newest at its map READ, and
  reads of trimmed or never-written LBAs return unmapped;
* order: a host op never commits ahead of an older host op on its LBA, and
  no commit lands on an LBA between its trim's walk start and its UNMAP;
* durability: when a flush completes, and from then on, every LBA has a
  durable record at least as new as its version at the flush's arrival;
* deadlock: a state with no enabled rule is an error.

Versions are tracked as ages (0 is the newest, saturating at 2), so a read
that should see a version three or more behind is not told apart from one
two behind.

Pipeline model
--------------

We modelled a three-stage map pipeline: lookup (tag compare, MSHR match),
read (data RAM) and write (modify, commit, data RAM write). The cache has
one set of two ways over three lines of two entries each, one MSHR with a
waiter chain of two, and a DRAM queue of two requests that complete in any
order and after any delay. Every cycle the environment may offer one op on
any entry. Each op reads its entry and writes it back incremented, so the
value read tells how many ops came before it.

The pipeline does only what the plan states:

* a hit goes from lookup to read, and passes a miss parked on another line;
* a miss takes the MSHR and a way, writes back a dirty victim and sends the
  fill. Later ops on the line join the waiter chain, and the chain stays
  attached until it has drained;
* waiters replay into the read stage ahead of new ops once the fill is in;
* the write stage forwards its result to an op on the same entry in the
  read stage.

The checks are that every op reads the value left by the previous op on its
entry, that no entry's newest value is lost through eviction, write-back or
refill, and that from every reachable state the pipeline can drain
(liveness).

What the models leave out
-------------------------

* Journal, checkpoint, power cut and rebuild. Durable records are
  programmed units plus trim and uncorrectable records, which are taken as
  journaled when their trim walk starts or their CAS lands. The durability
  check asks for a durable record and does not replay one.
* FUA, more than one trim window, trims of part of the LBA range, and the
  checkpoint's CLEAN and rebuild's SET ops.
* Die-pages, planes, staging index aliasing and program order inside a
  block. A superblock is one slot, and each slot has its own staging entry.
* The validity tracker's record queue and the DRAM bitmaps. Valid bits
  change at commit.
* Credits and the watermark controller. The free pool thresholds below
  stand in for them.
* The message model is searched to depth 20 only. Its deadlock check does
  not find livelocks, and it proves no liveness property.
* The pipeline model has one MSHR and one set, and values count modulo 2,
  so a value two ops old is not told from the right one. AXI backpressure
  shows only as DRAM delay.

Findings and rules for the specification
-----------------------------------------

Each rule below is needed by the models. The first group was found while
the models were built, and the model now carries the rule. The second group
confirms rules already in the plan, and ``make model-rules`` shows the
counterexample when the rule is taken out.

Found while building the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Re-placement inside a trim window. A write to L is acknowledged, a trim of
L starts, and the write's program fails before the walker reaches L. The
re-placement CAS is discarded because L is in the unwalked window, so the
map still holds the failed PPA until the UNMAP. We decided to discard it
like a GC CAS, because landing it would take a sequence above the trim's
and rebuild would map L again. Intake holds reads of L, so nobody sees the
failed PPA in the meantime.

Failed unit reached by GC. In the same case the failed unit is still valid
when its superblock closes, and GC picked it and read the failed page.
Rule: a re-placement entry is retired only after a commit record names its
failed PPA as ``old_ppa`` (its own CAS, a host overwrite or the trim's
UNMAP) and no host read holds that PPA, and the superblock holding it is
not closed before then.

Flush and a discarded re-placement. A write W1 to L is acknowledged, a
flush arrives, W1's program fails, and the re-placement is discarded
because W2 (or the trim) already replaced L. If the failed slot then counts
as programmed, the flush completes while W2's slot is unprogrammed, and a
power cut brings back the version before W1. Rule: a failed slot whose
re-placement is discarded counts as programmed once ``host_durable`` (and
``all_durable`` for the erase barrier), trim records included, has reached
the sequence current at the discard.

Trim record durability. In the same case with a trim instead of W2, the
flush needs the trim record. Rule: a trim's record is one journal record
at the trim's sequence, written at walk start, and ``host_durable`` does
not pass that sequence until it is journaled.

Reservation and arrival order. At the free pool limit a host EXCHANGE waited
for a slot at the map input, the re-placement CAS of the same LBA queued
behind it, and the erase barrier waited for the re-placement, so nothing
could move. Rule: an op counts as arrived, for the per-LBA order, when map
update accepts it with its reservation. A port waiting for a reservation
does not hold back ops from other ports, on its LBA or any other.

Free pool reserves. With the pool at its last superblocks, a re-placement
found no slot while the victim's barrier waited for it, and later GC found
none in the middle of a victim. Rule: host writes stop two superblocks
above empty, GC one above while the re-placement reserve is unused, and
only re-placement takes the last. The model also lets GC drop a victim on
which no relocation has started when a closed superblock with fewer valid
units appears. That is policy, not protocol, and the GC engine may differ.

Pinned failed entry. A BUFFER_HIT pinned a staging entry whose program then
failed. Rule: a failed staging entry keeps its pins until their copy-dones
arrive, and its buffer is released only when neither the failed entry nor
the re-placement entry holds it.

Read of a re-placed unit. A read got the failed PPA, the re-placement
landed and was retired before the staging lookup, and the read went to the
die for the failed page. The rule on retiring re-placement entries above
covers it.

Evicting a draining line (pipeline). A miss on line C chose the way of line
A while A's waiters were still replaying after its fill. Rule: a way is
not replaced while an MSHR owns it, which lasts until its waiter chain has
drained, or while an op in, or entering, the read or write stage uses its
line.

Refill behind a write-back (pipeline). A dirty line X was evicted and
missed again while its write-back was outstanding, and DRAM answered the
fill first. Rule: a fill of a line waits for the write response of that
line's outstanding write-back.

Waiter chain and new hits. With waiters replaying ahead of new ops, a hit
on a line whose chain is draining cannot pass it even if the chain lets go
of the line when the fill returns. The specification must keep one of the
two (we keep both).

Design review cases
~~~~~~~~~~~~~~~~~~~

The model holds, with the decisions as written, for read after write from
staging (review 1, without staging index aliasing), a GC buffer under a
BUFFER_HIT (review 6, with the pin held until copy-done), a host read of a
superblock being freed (review 7), and every CAS answered (review 8, by
construction and the deadlock check to depth 20). It also holds for an LBA
set to uncorrectable by a GC CAS whose unit is then reused, but only with
the rule that the uncorrectable CAS takes a sequence number and leaves a
journal record, because the spare and footer records alone let an older
copy or the format state come back after a power cut.

Counterexamples and directed tests
----------------------------------

Each counterexample becomes a directed test.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - stimulus and expected result
   * - ``map_cex_replace_in_trim``
     - Write L, start a trim of L, fail the program of L's die-page before
       the walker reaches L. The CAS is discarded, L reads unmapped after
       the trim, and the failed unit is never read by GC.
   * - ``map_cex_replace_gc_failed``
     - As above, with GC due on the superblock of the failed page. The
       superblock is not closed before the UNMAP clears the failed PPA.
   * - ``map_cex_replace_discard_flush``
     - Write L, flush, write L again, fail the first write's program. The
       flush completes only after the second write's die-page is
       programmed, and after a power cut L reads the second write.
   * - ``map_cex_trim_record_flush``
     - Write L, start a trim of L, flush, fail the write's program. The
       flush completes only after the trim record is journaled, and after a
       power cut L reads unmapped.
   * - ``map_cex_reservation_order``
     - Hold the free pool at the host stop level with a host write to L
       waiting, then fail the program of L's slot while a victim drains.
       The re-placement commits, the victim is erased and the write
       completes.
   * - ``map_cex_replace_reserve``
     - Fail a program with the pool at GC's stop level. The re-placement
       takes the reserve, the reserve-used exception is raised and GC
       continues.
   * - ``map_cex_failed_entry_pin``
     - BUFFER_HIT on a staged write, then fail its program and delay the
       copy-done. The copy-done is accepted and the handle is released
       only after it.
   * - ``map_cex_replace_read_hold``
     - A read gets the failed PPA, the re-placement lands and programs
       before the lookup. The lookup still answers BUFFER_HIT from the
       re-placement entry.
   * - ``map_cex_copy_done_pin``
     - BUFFER_HIT on a host handle and on a GC buffer, program completes,
       copy-done held back. No BUF_RELEASE and no GC buffer reuse before
       the copy-done.
   * - ``map_cex_erase_read_hold``
     - A read maps to a victim unit and waits behind a long die op while
       the victim drains. The erase waits for the read's completion.
   * - ``map_cex_cas_in_trim``
     - GC CAS for an LBA inside an unwalked trim window. It is discarded,
       and after a power cut the LBA reads unmapped.
   * - ``map_cex_unc_journal``
     - GC read of L returns uncorrectable, flush, the superblock is erased
       and reused for another LBA, power cut. L reads UNCORRECTABLE.
   * - ``map_cex_evict_draining``
     - Two misses on line A, then a miss on line C in the cycle A's fill
       returns, in a set with both ways in use. A's way is not chosen
       until A's waiters have left the write stage.
   * - ``map_cex_same_entry_bypass``
     - Back-to-back ops on one entry. The second sees the first's result.
   * - ``map_cex_fill_after_writeback``
     - Evict dirty line X, miss on X again, and return the AXI read before
       the write-back's response. The fill waits, and X keeps its value.

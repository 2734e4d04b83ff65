Hacksaw-FTL architecture
========================

Hacksaw-FTL keeps the logical-to-physical map of a write-intensive caching SSD in hardware. Every map change, whether
a host write, a trim or a garbage-collection relocation, passes through one map pipeline that gives it a place in a
single total order. That order decides hazards at run time, sets the order of units within each write stream, and is
what a rebuild after power loss replays. Firmware configures the block and handles the exceptions it raises.

The ports and registers are specified in ``interface.rst``. This document explains how the block works inside.

.. code-block:: text

    host cmd --> intake + hazards --> map update <--> map cache <--+
    host cpl <--'     ^                  |  commit records       AXI mux --> AXI4 256-bit
                      |                  +--> validity tracker --+
     APB --> regs     |                  +--> write alloc + staging --> flash sched --> 8 flash-op ports
              |       |                  '--> GC engine <-- victim select       ^
              v       |                          ^    superblock mgr -----------'
        watermarks ---' (host credits)           '--- valid counts

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - command intake and hazard tracker
     - ``hsw_cmd_intake``
     - 64-entry command table, same-LBA and trim-range hazards, write credits, read resolution (unmapped, staged
       buffer or flash), flush and FUA completion, completion and release arbitration, in-flight read query for the
       erase barrier
   * - map update engine
     - ``hsw_map_update``
     - arbitrates map ops, runs them atomically in the map cache, binds sequence number and slot at commit, walks
       trims, emits commit records
   * - mapping cache
     - ``hsw_map_cache``
     - 16K entries in 1,024 lines of 64 bytes, 4-way, write-back, 48 MSHRs with waiter chains
   * - validity tracker
     - ``hsw_valid_tracker``
     - valid counters per superblock and the DRAM bitmap behind a non-blocking bitmap cache
   * - superblock manager
     - ``hsw_sb_manager``
     - superblock table, free pool by erase count, bad-block rows, format, erase barrier and erase
   * - victim selector
     - ``hsw_victim_select``
     - closed superblocks in 32 valid-count buckets, each with a tracked minimum, and in close order, greedy or
       cost-benefit pick, forced victims with their share bounded
   * - wear leveling and refresh
     - ``hsw_wear``, ``hsw_refresh``
     - erase-count histogram with the lowest and highest count, read counter per superblock, forced-victim requests
   * - GC relocation engine
     - ``hsw_gc_engine``
     - bitmap scan, die-page reads into GC buffers, conditional relocation
   * - write-point allocator and stripe builder
     - ``hsw_write_alloc``
     - write points per stream, slot generation, die-page staging, program issue and completion, pads, durability
       watermarks
   * - flash scheduler
     - ``hsw_flash_sched``
     - operation table, per-die queues by class, host-read pool, the eight channel drivers
   * - watermark controller
     - ``hsw_wm_ctrl``
     - effective OP and victim valid ratio, computed start, stop and urgent watermarks with hysteresis, host
       credit metering, reserve
   * - registers and statistics
     - ``hsw_regs``, ``hsw_stats``, ``hsw_exc_queue``, ``hsw_format_ctrl``
     - APB register file, 32 64-bit counters, exception queue, format sequencing and the datapath reset
   * - shared
     - ``hsw_axi_mux``, ``hsw_format``, ``hsw_ram_sp``, ``hsw_ram_1r1w``, ``hsw_fifo``, ``hsw_pkg``
     - DRAM arbitration, format fill, RAM wrappers, FIFOs, types

The map protocol
----------------

Map ops reach the map update engine from the intake (READ for host reads, EXCHANGE for host writes), from the GC
engine (CAS for relocations) and from the trim walker inside the engine (UNMAP). Each op is executed atomically on its
entry inside the cache pipeline. Ops on different lines may complete in any order, so a hit passes a miss. Ops on one
line complete in arrival order, through the MSHR waiter chain and a same-entry bypass in the read-modify-write
stages.

An op that changes the map commits in the cache pipeline's write stage. At that point an EXCHANGE or a successful CAS
takes the next 64-bit sequence number and the next slot of its stream's write point. Before the op issues, the engine
reserves that slot and a place in the validity tracker's record queue, so a commit never stalls. The write allocator
publishes up to 63 precomputed slots per stream and the engine pops one at each commit, so within a stream both
placement order and sequence order are commit order.

A CAS lands only if the map still points at the expected PPA and its LBA is outside the unwalked part of every trim
that has started its walk. A discarded CAS returns its reservations and leaves no record, and every op answers its
issuer. A trim takes one sequence number when its walk starts, because replay treats the whole trim as one record.

Each commit emits a record ``{kind, lba, old_ppa, new_ppa, seq, stream, handle}``. The validity tracker clears the old
unit's bit and sets the new one. The write allocator writes the handle into the slot's staging entry in the commit
cycle, so a read that finds the new PPA one cycle later already resolves to the buffer. The intake acknowledges the
write from the engine's response.

Durability ports
~~~~~~~~~~~~~~~~

The engine also serves the journal, the checkpoint engine and rebuild. A trim reports ``{lba, count, seq}`` in the
cycle it takes its sequence number, and an uncorrectable CAS (which takes a sequence number but no slot) reports
``{lba, seq}`` in its commit cycle, next to its commit record. Both wait for the journal's room, as the journal
section of ``durability.rst`` explains. The engine also shows the sequence of the oldest trim still walking, which
the checkpoint needs for its ``C``. Trims start in sequence order, so each running trim keeps its start rank and the
oldest is the one at rank 0.

A SET writes an entry unconditionally for rebuild. It takes no sequence number, no slot and no record place, and it
emits no commit record. It goes through the cache like any other op, so ops on one line still complete in arrival
order. The engine pulses ``set_done`` as each SET leaves the write stage and keeps ``set_idle`` high while no SET is
in flight, so rebuild can tell when its last SET has landed. Since SETs complete in any order across lines, the
pulses carry no tag.

A CLEAN writes back every line that is dirty when the request is accepted and whose 16 LBAs meet the range
``[first, last]``. A sweeper visits the 256 sets in turn. For each set it reads the valid and dirty flops and sends
one clean slot per dirty way into the pipeline. The slot reads the tag in the lookup stage, and if the line is in
range and still dirty it takes a write-back buffer, reads the line and hands it to the write-back in the write stage,
where the copy includes every op ahead of it. It also clears the dirty bit there. Clean slots take the pipeline entry
only in cycles that no host op, replay or install wants, except that a slot that has waited 15 cycles is forced in,
so a clean always progresses and takes at most one entry in 16 from other work. In the map bench with 150-cycle DRAM
and back-to-back cleans, 4,989 host ops were accepted in 20,000 cycles with a host op waiting, against 4,927 without
a clean (``make test TESTS=map_unit_clean_throughput``). When the last slot has passed, the
sweeper notes every write-back still open, including evictions that happened during the sweep, and pulses
``clean_done`` once all of them have been answered. A clean line can be written again and evicted while its clean
write-back is still open. AXI keeps no order between IDs, so the second write-back of a line waits at the head of
the write-back queue until the first one's B response.

Format sets the next sequence number to SEQ_INIT (1 if SEQ_INIT is 0, because sequence 0 stands for none). Rebuild
loads the highest sequence it has seen with ``seq_load``, and numbering continues above it.

.. list-table::
   :header-rows: 1

   * - port
     - user
     - handshake
   * - ``trim_rec``, ``unc_rec``
     - journal
     - valid only
   * - ``jrnl_room``
     - journal
     - level
   * - ``set_req`` (``map_set_req_t``), ``set_done``, ``set_idle``
     - rebuild
     - valid/ready, pulse, level
   * - ``seq_load``
     - rebuild
     - valid only, while no map change is in flight
   * - ``clean_req`` (``map_clean_req_t``), ``clean_done``
     - checkpoint
     - valid/ready (one clean at a time), pulse
   * - ``trim_oldest_valid``, ``trim_oldest_seq``
     - checkpoint
     - level

Hazards
-------

The intake holds a younger command whose LBA matches an older command that has not yet executed at the map, and a
command whose LBA lies in a pending trim or in the unwalked part ``[cursor, last]`` of an active one. A read issues
after the older write to its LBA has committed and then finds the PPA through the map. A write waits for an older read
of its LBA to pass the map, so the read returns the older data.

Reads and writes leave the intake for the map in two lanes, each with its own select and output register. A write
goes to the map port first, but once it has waited four cycles there, which happens when its stream has no slot or
the record queue no room, a waiting read may take the port. The write is withdrawn until then. A read on the port is
never withdrawn. Without the lanes a write stuck on slots in urgent mode held every read behind it, and those reads
waited behind many GC programs. Ops of different LBAs may pass each other this way, which the hazard rules allow.

Buffered data
-------------

A host write is acknowledged at commit. Its data stays in the front end's buffer until the die-page holding it is
programmed. Staging holds two die-page entries per stream and die, indexed directly by ``(stream, die, page bit 0)``,
and each entry carries its full die-page address. A read whose PPA is staged or being programmed is answered
BUFFER_HIT with the staged handle, found by that index and an address compare. A hit pins the entry until the front
end's copy-done for that read arrives. Neither a host buffer's release nor a GC buffer's return to the pool happens
while it is pinned.

Garbage collection
------------------

The victim selector keeps each closed superblock in one of 32 valid-count buckets, each a list in the order the
superblocks entered it. A bucket spans ``2^k`` counts (``interface.rst`` gives *k*), which on the test geometries is
8 to 32 units, so the head of a bucket is not always its lowest count. Each bucket therefore also tracks a minimum in
flops: the superblock and count of the lowest count event it has taken. A count event or a link into the bucket
replaces the entry when its count is lower or the entry is empty, and the entry is emptied when its superblock
leaves the bucket (moved down, or picked). A superblock that has taken no event since the entry was emptied is not
seen by it, so greedy reads the count of the lowest non-empty bucket's head as well and takes the lower of the two,
the head on a tie. Cost-benefit scores one superblock from each of the four lowest non-empty buckets, the tracked
minimum where the bucket has one and otherwise its head, by ``(1 - u) * age / u``, compared by cross-multiplication in
a pipeline. Neither looks at the bucket of a full superblock, since a victim from there frees less than a sixteenth
of a superblock and still costs an erase. When the data fills more closed superblocks than the drive's capacity
allows, this turns endless relocation of full victims into a visible stop.

Take a bucket of 32 counts holding A (head, 600), B (590) and C (585), with C's last event before the entry was
emptied. B's next event (589) fills the entry with B. Greedy reads A's count and picks B, since 589 is below 600, and
the entry is emptied. Had A's count been 589, A would have been picked. C is missed in both cases until its next
event, because finding it would mean walking the list. Count events keep their cost of one cycle, as the tracked
minimum is a compare against one register per bucket, and the bucket moves stay as rare as before. In ``gc_steady``
before this change 9 of 52 picks left a lower count listed, on average 0.7 units below the pick over all picks, so
on that run the head of the bucket was nearly always its lowest count already. After it none of 50 picks did.

The GC engine reads the victim's bitmap 256 bits at a time through the validity tracker's cache, groups valid units
by die-page and issues one multi-unit read per die-page into GC buffers from the firmware's pool. Each read returns
the LBA of every unit in its spare. The engine then issues a CAS that moves the LBA to a GC-stream slot only if the map
still points at the old unit. A landed relocation keeps its buffer until its program completes, and a discarded one
frees it at once. An uncorrectable unit is set to the uncorrectable map value by a CAS that takes no slot.

A small pool needs care, because landed relocations keep their buffers in the partly filled GC and cold die-pages
(up to 15 each), and these are programmed only once more relocations fill them. The read allocator takes a buffer
and a relocation slot per unit, one unit a cycle. When the pool runs dry and the units of the die-page not yet read,
added to the units bound in those open die-pages, exceed GC_BUF_COUNT, the buffers still to come back cannot cover
the die-page. The allocator then reads the units it holds at once under a fresh read id and carries on with the rest
of the die-page. A shortage of relocation slots never splits a read, since every slot in use comes back once its CAS
is answered. This leaves one deadlock: the open die-pages of both streams hold the whole pool and no relocation is in
flight. The die-page of the stream that the waiting die-page goes to holds at most 15 units, fewer than the pool, so
the other stream's die-page holds some buffers, and the engine asks the write allocator to pad that one. A pool of
46 buffers or more (16 + 2 x 15) never splits a read or pads. Take a pool of 16 with 9 units in the cold die-page and
7 in the GC die-page, and a host-stream victim whose next die-page has 12 valid units. GC waits with no buffer, so
the cold die-page is padded and its 9 buffers come back after the program. The 12 units are then read as 9, which
fill the GC die-page, and 3 once that die-page is programmed.

A victim is finished when its valid count is zero and nothing of it is in flight. The superblock manager then waits
until the all-streams durability watermark reaches the sequence number at which the count fell to zero, so that a
power cut can never replay a map entry into an erased block. It pads partly filled die-pages meanwhile. It also waits
until no host read holding one of its addresses is in flight, erases the superblock and returns it to the free pool.
With ``HotColdEn``, data relocated out of a GC-stream superblock goes to the cold write point.

Wear leveling and refresh
-------------------------

Both features work by forcing a victim, so neither needs a data path of its own. The victim selector takes a forced
victim ahead of its normal choice once a number of ordinary victims have gone since the last forced one. That number
is FORCE_GAP outside urgent mode and ``max(FORCE_GAP, 1)`` in urgent mode, so with FORCE_GAP at 4 the victims run
F O O O O F in both modes, and with FORCE_GAP at 0 they run F O F in urgent mode. That counter is the bound on forced
work that keeps it from eating into host throughput. In urgent mode it also keeps a run of full forced victims, each
of which frees nothing, from holding the pool at the urgent watermark. Forced victims used to wait while GC was
urgent, and a small drive that runs urgent most of the time then forced almost none. Every victim carries its reason
(greedy, cost-benefit, wear or refresh) to the GC engine and the statistics.

A refresh victim waits for the gap only while an ordinary victim can come, that is while GC runs and some closed
superblock lies below the full bucket. Otherwise the gap would never fill. On a drive that only reads, GC never
starts, so after one refresh victim the next superblock that reached REFRESH_READS would wait for good. When refresh
and wear both ask in the same slot they take turns, refresh first unless the last forced victim was a refresh
victim, so a stream of refresh requests cannot hold wear leveling off.

``hsw_wear`` watches the erase events of the superblock manager, each giving a superblock and its new erase count. We
never search the count table for the extremes. The highest count only grows, so a compare per event keeps it. The
lowest comes from a histogram of 64 bins holding how many superblocks sit at each count, indexed by the low six bits
of the count, so the bins cover a window of 64 counts from the minimum and wrap. An erase moves one superblock up a
bin, and while the minimum's bin is empty the minimum goes up by one per cycle. No bin moves. For example, with
counts {5, 5, 6, 7}, bins 5 to 7 hold 2, 1 and 1. After both superblocks at 5 are erased, bin 5 is empty and the
minimum becomes 6. Format resets the histogram and sends every superblock in at count 0, except the two anchor
superblocks. The checkpoint engine erases those on its own, never through the pool, so counted in they would hold
the minimum at 0 for good. An erase that leaves a superblock no good block takes it out of the histogram, since it
leaves use and would otherwise hold the minimum where it was. Counts more than 63 above the minimum share the top
bin, so the minimum is only guaranteed while the spread stays below 64. The limit of WEAR_SPREAD + 2 keeps it there
only for WEAR_SPREAD of 61 or below, although the field takes values up to 63.
When the spread passes WEAR_SPREAD the selector forces the head of its close-order list. That list is a second
doubly linked list over the same superblocks as the buckets, appended when a superblock is listed and unlinked when
it is picked, so its head is always the superblock closed longest ago. A wear victim's data goes to the cold stream
when the split is built.

The free pool hands out the least worn free superblock to every stream. It keeps one list per erase count, so the
order is exact to one erase. With the power-of-two erase-count buckets it had before, a superblock at 8 and one at 15
looked alike, and ``wear_level`` saw spreads of 10 to 16. Data that stays long therefore lands on superblocks that are
behind and keeps them behind until wear leveling forces it out. That is what the close-order list is for: the
superblock closed longest ago holds the data written or moved longest ago, and, taken from the least worn, it is also
among the least worn. Forcing it frees a superblock that is behind, which the next grant takes.

We also tried the opposite placement, GC, cold and system grants from the most worn end and host grants from the
least worn, so that data that stays long rests on superblocks that are ahead. It does not fit forcing by close order.
The superblock closed longest ago then sits on a superblock that was the most worn when it was taken, and forcing it
wears the top further, while the least worn superblocks are held open or free where forcing cannot reach them. With
that placement ``wear_level_static`` (half of the LBAs overwritten) reached a spread of 15 to 18 against 4 with least
worn first, and ``wear_level`` and ``wear_level_nogap`` each missed the limit on one of the variants tried. With GC
data on the least worn end and only cold and system data on the most worn, the GC stream's open superblock held the
minimum instead.

The lists are indexed by the low six bits of the count and cover a window of 64 counts from the pool's base. The base
is the lowest count the pool holds. It climbs one count per cycle over empty lists, and a push below it, or into an
empty pool, sets it to the pushed count. The least worn superblock is the head of the first non-empty list from the
base, found by rotating the 64 non-empty flags by the base. Within a list the order is first in, first out. A count
more than 63 above the base joins the top list. For example, with free superblocks at 12, 12, 13 and 15 the base
is 12 and the next two grants take the superblocks at 12, the one freed first going first. A superblock freed at 11
then moves the base down to 11 and is the next grant.

Pushes wait while the base climbs, which takes at most 63 cycles after a grant empties the base's list. A push
placed against a base still below the lowest count would misjudge the window. With 12 and 60 free, a grant of the
one at 12 and a push of 100 while the base stood at 13, the one at 100 went to the top list and was granted before
one freed at 80 afterwards. The free pool's unit bench found this case, and it was removed with that bench. No
top-level test checks the pool's order grant by grant.

The order is exact while the free superblocks' counts lie within 64 of each other. Past that it is not kept, and no
small change keeps it. With 12 and 80 free, the one at 80 sits in the top list, which is list 11. A superblock freed
at 11 then moves the base to 11 and joins the same list behind it, so the one at 80 is granted first, which
``interface.rst`` allows. Wear leveling keeps the free counts within 64 of each other while WEAR_SPREAD
is 61 or below and its limit holds. The build without ``WearLevelEn`` has no such bound.

Forcing cannot reach a superblock that a write point holds open, and the system stream keeps its open and pre-opened
superblocks until checkpoints fill them and its closed ones until a checkpoint releases them. ``hsw_wear`` keeps the
superblock and erase count of the last four grants to the system stream, taken from the request and the grant, and
drops an entry when its superblock is erased (its release). While an entry's count equals the minimum and the spread
is over the threshold, every round of FORCE_GAP + 1 erases asks the checkpoint engine for a checkpoint. Each
checkpoint fills part of the open system superblock and releases the closed ones, so the stream moves on within a few
rounds. Before this rule the superblocks the stream took at format held the minimum at 0 while everything else wore
on. For a superblock held by another write point, ``hsw_wear`` counts rounds while the spread is over the threshold,
and when as many rounds as there are superblocks pass without the minimum rising, it asks for a checkpoint too and
counts again.

An erase that sets a new maximum while the spread is over the threshold widens it. When the host is idle, the
minimum can sit where no forced victim reaches it, in the host stream's open superblock for instance. Every forced
victim then only raises other counts, and with FORCE_GAP at 0 nothing bounded the forcing, so on an idle drive it ran
without end (``wear_level_nogap`` reached a spread of 17 in its read-back before this rule). Such an erase therefore
stops forcing until the minimum rises, the spread falls back within the
threshold or the host stream is granted a superblock. While the host writes, this holds forcing back for at most one
host superblock after each new maximum. The pause holds back wear victims only, and refresh victims go on.

Rebuild adds every loaded superblock to the histogram in superblock order, not by count. The first one sets the
minimum and a lower one later moves it down. Because the bins wrap, no bin has to move for that, and every count
within 64 of the lowest loaded one lands in its own bin. The minimum does not climb until rebuild has finished. Take a
drive whose counts all lie between 1000 and 1003, loaded 1003 first. The minimum starts at 1003, drops to 1000 with
the first such superblock, and after rebuild reads 1000 with the highest count at 1003, as before the cut. Before
this, the minimum restarted at 0 and every count landed in the top bin, so the drive came back with a spread of 940
(``power_erase_counts_worn`` aims at it but reaches only 66 erases, and is a known failure on the cycle
watchdog).

The system stream's entries restart empty after a rebuild, so a system superblock from before it is reached only by
the stall count. The same holds for a system superblock that is not among the last four grants, which happens when
the stream holds more than four (open, pre-opened, and up to ``CKPT_SB + 2`` closed ones waiting for a checkpoint).
In both cases the spread can pass WEAR_SPREAD + 2 before the stall count asks for a checkpoint. With 46 superblocks
in use and FORCE_GAP at 1 that is 92 erases on the other superblocks. We have not built the fix, which would track
every superblock the stream holds and restore them at rebuild.

Checkpoint requests from ``hsw_wear`` do not queue. The checkpoint engine keeps one pending flag for all its request
sources, set by any request and cleared when a checkpoint starts, so requests that come while one runs give one more
checkpoint after it. While a system superblock sits at the minimum this can still mean checkpoints back to
back, one per round of FORCE_GAP + 1 erases at most. Their cost has not been measured.

``hsw_refresh`` keeps a 24-bit read count per superblock in a 4,096-deep RAM. Host reads and GC die-page reads are
counted as they go to the scheduler, and erases clear the count. They reach the RAM through three small queues and one
read-modify-write per cycle. The RAM returns the old word when the write of the previous cycle hit the same address,
so that write is forwarded. The read that brings a count to REFRESH_READS queues a refresh request, and a request that
finds its superblock open or already a victim is dropped, so the request is made again each time the count passes a
multiple of 1,024 above the threshold.

With ``WearLevelEn`` or ``RefreshEn`` at 0 the module is not built and its request is tied off. With ``HotColdEn`` at 0
the cold write point is not built, and wear victims relocate into the GC stream.

Exceptions and DRAM errors
--------------------------

Each unit reports exceptions on its own lane, and the register file queues every lane that fires in a cycle in lane
order. The AXI multiplexer checks the response of every R beat and B response. SLVERR and DECERR raise an exception
with the AXI ID, are counted, and are handed to the client as OKAY, so no client needs an error path. Read data is used
as returned.

We do not hold the sources back when the 16-entry queue is full. An erase failure comes with an erase completion
that the superblock manager must finish, and a DRAM error comes with a response that the multiplexer must pass on, so
neither can wait for firmware. The register file drops the entry instead, sets the overflow bit and counts the drop.
The statistics counters of program failures, erase failures, DRAM errors and uncorrectable GC units count every
exception of their kind, queued or not, so firmware can still account for each one.

Format and the datapath reset
-----------------------------

A second format has to start from a clean slate, and nearly every unit holds state that a format would otherwise have
to clear by hand: write points with open and pre-opened superblocks, staging, footer staging, re-placement buffers,
slot reservations in the map engine, the watermark controller's average and meter, the victim lists and more. Rather
than give each unit a format clear, ``hsw_format_ctrl`` resets them. On a FORMAT it first waits until the command
table is empty (commands taken at the port, less those that the intake has retired), then holds new DRAM requests at
the inputs of the AXI multiplexer and new flash operations between requests at the channel ports, and waits until
every AXI burst and every flash operation has been answered and the ports have been quiet for 15 cycles. Only then does it pull the datapath reset low for three
cycles and start the format walks. Nothing is in flight outside the block at that point, so the reset can lose no
response, and the datapath comes out of it exactly as after power-on.

The register file and the command intake stay on ``rst_ni``. The registers must survive, and the intake mirrors the
write credits that the front end holds, which a reset would throw away. The intake is idle by then, and nothing it
holds refers to the units that were reset. The datapath reset comes from a flop, so it asserts with ``rst_ni`` and
releases one cycle after it. While it is low, ``hsw_format_ctrl`` keeps ``bready`` and ``rready`` high at the port,
since the port promises them high outside reset.

A request that a client has already shown to the multiplexer keeps its place until it is taken, because the
multiplexer checks that a request is never withdrawn. A flash request that has started goes to its last beat for the
same reason.

Placement, scheduling and failures
----------------------------------

Each write point owns one open superblock and pre-opens the next, so a superblock boundary never stalls the map.
Superblock requests from the GC and cold write points go ahead of the host's, and a refused request is withdrawn so
it never blocks another stream. The superblock manager grants a host superblock only while the free pool is above the
reserve plus two (one for an erase record and one that the GC and cold write points share), and a GC or cold
superblock while it is above the reserve plus one. Firmware must therefore keep the GC start threshold above the
reserve plus two. A
die-page is issued as a multi-plane program once its 16 units are bound, and its staging entry stays until the program
completes. Flush and FUA pad the host stream's partly filled die-page at once. The erase barrier pads a stream only after 512
cycles without a commit on it, because steady traffic fills die-pages by itself and padding every stream for every
victim wasted as many units as the host wrote. Padding consumes slots, so the write allocator
first holds new reservations on that stream and waits until the map engine has none outstanding.

The flash scheduler keeps an operation table for GC reads, programs and erases, and per die a queue for each class.
Host reads do not use the table. They sit in a 64-entry pool, one list per die in arrival order, so a full table never
hides a read. One operation per die is outstanding at the channel, except that a host read may be sent with
``suspend_ok`` to a die that is erasing. A host read goes ahead of every queued operation and host work goes ahead of
GC work, so a read waits behind at most the one operation already running on its die. After 64 host reads in a row on
a die with other work waiting, the oldest waiting operation goes next, so steady reads cannot starve programs, GC or
flushes. Among table operations a host program goes first, then an erase, then GC reads and GC programs. Erases go
ahead of GC work because a finished victim that waits for its erase frees nothing, and under steady GC an erase at the
back of the line waited about 15,000 cycles.

A program failure is reported as an exception, and the data units of the failed planes are placed again. From the
completion on, the failed die-page's staging entry answers lookups only for its failed planes, and the units of the
other planes are read from the die. The footer writer reads the failed die-page back as it does for every data
die-page and gives each data unit of a failed plane (LBA, sequence, buffer handle, failed PPA and its staging entry)
to the re-placement buffer of 32 entries. From the cycle after its capture a unit is answered by the re-placement
buffer, ahead of the staging entry, so a read never falls between the two and reads that come later no longer pin the
staging entry. Once the whole die-page has been read back and the staging entry's last pin is gone, its hold ends.
Only then do the captured units issue their CAS (``map[lba] == failed_ppa``) with their own handles on the map
engine's GC port, with the top id bit set to steer the answer back. Reads of the units therefore cannot hold their
re-placement back for longer than the copies already under way take, however often they come. The buffer holds 32
units because a whole die-page (16 units) waits in it before any of its CAS can go. A CAS that lands binds a fresh
slot of the same stream and commits like a relocation, so the buffer is released when the new die-page has been
programmed and no read that the re-placement buffer answered still holds it. If that new die-page fails in turn, the
footer writer reads it back only once those reads are done, because a unit captured a second time could be discarded
and its buffer given back under them.
A failed die-page whose failed planes hold more units than the buffer has room for goes back to the end of the
footer writer's queue before its walk starts. We count the room for the failed planes only (four units a plane, at
most the units the die-page holds), never for a whole die-page. Asking for a whole die-page hung the host stream in
the build without the cold stream: the units already buffered waited for host slots, and the next host slot needed
the staging entry of the very die-page that kept being deferred.
A discarded CAS (the host wrote or trimmed the LBA meanwhile) gives the buffer back once no read holds it. Until its
CAS is answered, and in the cycle after, a lookup of the failed PPA hits in the re-placement buffer. Such a hit
carries a system-stream stage id that names the entry, and its unpin goes back to that entry. The extra cycle is there
for a read that took the failed PPA from the map just before the CAS. The map engine answers its ops in order, one a
cycle, and a read's lookup reaches the buffer two cycles after its map answer, so such a read looks the PPA up at the
latest one cycle after the CAS answer (the LookupWithinLinger assertion checks that no later lookup comes). After a
landed CAS the buffer belongs to the new slot's staging entry. The release engine treats that entry as pinned while
the re-placement entry still has pins or is in its extra cycle, and the entry goes back to the release engine's queue
once they are over, because a release refused meanwhile is not tried again.

While a failure is being handled, both durability watermarks are held. They move on once every failed die-page has
been read back, every CAS has been answered, each landed replacement is programmed (its stream's lowest open sequence
has passed the new sequence) and, for a discarded CAS, the all-streams watermark has reached the sequence current at
the answer, which covers the write or trim that superseded the unit. Meanwhile we ask for a pad on the streams that
still hold a replacement, so a partly filled die-page does not stall a flush.

Every failed program, data, footer, pad or system, also retires its failed planes. The allocator queues one
retirement per failed plane (superblock, die, plane and the failed page). The superblock manager sets the plane's bit
in the superblock's bad-block row in DRAM with the same read-modify-write that an erase failure uses, so the block is
left out once the superblock is erased and granted again, and the journal writes a retirement record. Both take the
record from a small fork in the top level. Retirements may fill only half of the row-update queue, because an erase
failure must always find room there.

A failed plane leaves its superblock two pages later. Take a failure of plane 2 of die 5 at page 10. Staging holds
two die-pages per stream and die, so page 11 of die 5 may already be set aside, and page 12 cannot be, because it
needs the entry that page 10 still holds. We therefore drop the plane at page 12 in every case. Pages 10 and 11 keep
their slots on plane 2, and from page 12 on the slot generator treats plane 2 of die 5 as a bad plane, so slot
numbering and the die-page units follow the reduced mask. The end of the data die-pages and the footer size stay
where the mask at open put them. The slot generator keeps a second running count over the mask at open for that
decision, because a boundary moved by the drop could lie behind die-pages the walk had already set aside.

Page 11 is never programmed on plane 2. Its program leaves the plane out of the mask, and its units there are
re-placed like those of page 10, with void footer entries. To make that possible, a die-page is never issued while
the previous page of the same die and block is still being programmed, so the scheduler never holds a program that
a failure could still change. When the walk reaches page 11 only after the failure, it sets the die-page aside with
plane 2 in its slot layout and marks the plane as one to leave out. A die-page with no plane left is not sent at all,
and the allocator completes it itself as failed on every plane, so its units go the same way. The retirement record
names page 12 as the drop page.

A drop inside the footer die-pages can leave them fewer units than the footer needs. The footer is then cut short
and the superblock still closes, like one whose footer die-page failed. A footer die-page that fails or loses a
plane also leaves the footer incomplete.

A stream that still holds units in its re-placement buffer asks for superblocks as a failure request, which the
superblock manager grants from the reserve. Every other request is refused at the reserve. Once the bad-block row of a
plane retired after a program failure has been written, the superblock manager raises a retirement exception. An
erase failure marks the block bad in the bad-block table, raises the erase-failure exception, and the superblock is
used without it.

Durability
----------

The host durability watermark is the highest sequence number at or below which every host-stream slot is programmed.
The all-streams watermark adds the GC and cold streams. Die-pages complete out of order across dies, so the write
allocator tracks the oldest unprogrammed die-page of each stream in placement order. A FLUSH completes when the host
watermark reaches the sequence number current at its arrival. A FUA write completes when the watermark reaches its own
sequence number.

Watermarks and throttle
-----------------------

The watermark controller (``hsw_wm_ctrl``) decides when GC runs and how fast the host may write while it does. It
has three parts. ``hsw_wm_calc`` keeps effective over-provisioning and the weighted victim valid ratio and derives the
watermarks from them, ``hsw_wm_meter`` turns victims and relocations into host write credits, and the top holds the
hysteresis flags. The formulas and register fields are in ``interface.rst``.

Effective OP comes from the validity tracker's running total of valid units, which every commit record moves by at
most one, and from the raw capacity. Firmware programs the reciprocal of the raw capacity as a mantissa and a shift,
so the controller needs a multiply and no divide. We do all of the arithmetic with one serial shift-add multiplier
and one serial restoring divider (for a victim's ratio ``c / S`` and the superblock counts of the urgent cap), since
the inputs change slowly and a recompute of about 150 cycles is far shorter than a victim. A pick first folds the victim's ratio into the average, then the
four products run one after another and the new watermarks are published together.

The start watermark sits a span above urgent that grows with effective OP, so a drive with more free space (after
a large trim, for instance) keeps more free superblocks ready for bursts. The stop threshold sits above start by a
term that shrinks as victims get fuller, because each full victim frees little and a long run toward a high stop
threshold costs write amplification. Both are capped at half of the free space that the write points leave
(``reach``), which is what keeps them reachable for any setting: if the data grows until the cap falls below the
floor, GC runs continuously and the host is metered, but neither stalls. The urgent watermarks keep room above the
reserve for the GC write points, the system stream and one checkpoint, but are capped at the free superblocks that
the data leaves once packed, beside the write points and ``CKPT_SB + 1`` closed system superblocks. Without the cap a
small drive never reached urgent_off and stayed in urgent mode while the host wrote. The cap never goes below the
reserve plus two. It may put urgent_on at the host floor of the superblock manager, because a host or system request
refused there also ends the pause after a futile victim.

While GC runs, writes are metered. Each victim pays ``(1 - u) x S`` credits as its relocations land, so one
superblock freed is matched by the host writes it absorbs and the free count holds still. A proportional term at each
pick moves the count toward ``start_on - 1``, which corrects drift from pads, from victims whose count fell during
their relocation, and from the second victim in the GC engine, whose tail is paid at the newer victim's rate. The
term counts a victim whose relocations have finished as free while it waits for the erase barrier and its erase,
since nothing more is written for it. A victim that is still relocating is not counted. Counting every victim from
its pick held the free pool at the urgent watermark, and the pre-opens of the GC write points then took it down to
the reserve (``flat_28``, ``flat_7``). A
negative term never takes more than half of what its victim frees. Without that limit a drive whose data keeps the
pool below the setpoint (a small drive at low OP, for instance) would owe credits for every victim, and the host
would starve while GC relocated nearly full victims. Pads and
the journal and checkpoint units of the system stream are charged as host cost. Footer units are not, and the
checkpoint size and system-stream room are registers whose superblocks are simply held free.

Write amplification depends mostly on how many superblocks sit free or in GC, because each one is space that the
victims cannot use. In an earlier run of ``gc_steady`` (``make test``) the victims' valid counts at their picks
agreed with the C model within 1% (658.7 and 664.4 of 1,008 units), and pads added under 1% of the host units. The gap
came from the pool. With the pool held between start and stop, or with a model whose pool drifts to its floor, the two
differed by 10% to 20%. Holding both at ``start_on - 1`` with the second victim counted brought them within 1.2%. In
the latest run (block checkpoints on, the model without them) the block's victims held 562.6 units at their pick and
the model's 541.6, and no pick left a lower count listed in the selector, so that gap does not come from the victim
choice.

The system stream takes superblocks for the journal and for checkpoints, and only a checkpoint gives closed ones
back. With no periodic checkpoint, every erase that waits on a journal record pads a die-page of the journal, and on
a 48-superblock test drive those superblocks took the spare space in a few hundred victims, after which GC relocated
full victims without end (``urgent_reads``). So the controller counts closed system superblocks (close events of the
system stream less releases) and requests a checkpoint once more than ``CKPT_SB + 1`` wait. The margin keeps a
checkpoint's own superblocks, which close after its ``C``, from asking for the next one.

Two rules replace the firmware rules of the previous release. A victim that frees under 1/32 of a superblock pauses GC
outside urgent mode until the host has taken a superblock, so GC cannot grind on full victims toward a stop threshold
it cannot reach. Without host writes, a victim that frees less than the pads and records programmed over the last two
picks pauses GC in urgent mode too, until the host writes or a trim completes. On an idle drive every victim pays a
padded GC die-page and the padded journal die-page of its erase record, about 30 units on one die of 4 pages (S = 48),
and urgent GC that took such victims ran without end and drove the pool below the reserve (``urgent_idle_exit``).
Under host writes the cost test is left out, because the GC write points also pad there while GC waits for credits,
and holding GC let the host drain the pool (``flat_7``). A host without a write credit does not count as quiet, since
it may be waiting for one. And since the urgent and start watermarks always stay above the host floor of the
superblock manager (the reserve plus an erase record and the GC write points' superblock), GC always runs before the host is refused a superblock.

Storage
-------

.. list-table::
   :header-rows: 1

   * - storage
     - shape
   * - map cache data
     - four banks (one per way) of 256 x 512 bits, single port
   * - valid counters, superblock table, victim lists, read counts
     - 4,096-deep RAMs
   * - bitmap cache lines and their masks of written bits
     - 64 x 512 bits, 1R1W
   * - bitmap write-back lines, bitmap fill data
     - 32 x 256 bits and 32 x 261 bits, 1R1W
   * - validity record queue
     - 128 x 130 bits, 1R1W
   * - staging
     - per channel 64 die-page entries of 16 units
   * - DRAM
     - map table (4 bytes per LBA), bitmaps (1 bit per PPA value), bad-block table (32 bytes per superblock)

Every RAM sits behind a wrapper (``hsw_ram_sp``, ``hsw_ram_1r1w``). Arrays over 4,096 bits map to ASAP7 fakeram
macros for synthesis and to behavioural models in simulation.

Budgets
-------

At 450 MHz one host command per 8 cycles is 56 M commands/s. With about 165 cycles per miss, host misses alone keep
about 10 fills in flight. At 28% over-provisioning there is about one relocation per host write, and its CAS nearly
always misses, which brings the need to about 30 fills, so the cache has 48 MSHRs and up to 32 fills outstanding (one
per AXI ID). The relocation rate of ``map_throughput_gc`` was nearly two per host write, and the figures for that case
are given with the validity tracker's own budget below. A 32-bit add takes about half of the 2.222 ns cycle at
the slow corner, so the 64-entry hazard compare, the bucket choice, the 64-bit sequence compares and the cost-benefit
multiply are pipelined over two or more stages.

Record credits and the bitmap cache
-----------------------------------

Every host write and every landed relocation sends one commit record to the validity tracker, which clears the bit of
the old address and sets the bit of the new one. The set lands on the line that its write point is filling, so it
nearly always hits the bitmap cache. The clear of a host write lands on a random line. It misses, takes an MSHR for
the line fill and usually evicts a dirty line into the write-back buffer. The clears of relocations walk the victim's
lines in order and mostly hit. With 150-cycle DRAM an MSHR is held for about 165 cycles and a write-back entry for
about 175 (means in ``map_throughput_gc``).

Bitmap cache
~~~~~~~~~~~~

A bitmap line is 256 bits, one AXI beat, and covers 256 units of one superblock. The cache holds 64 lines in fully
associative slots. The record sequencer turns each record into at most two bit ops (the clear, then the set) and
hands them to the cache one per cycle in record order, next to the GC engine's chunk reads. Every op goes down a
three-stage pipeline. P0 compares the line's key with every tag and every write-back entry, P1 picks the slot and
reads it, and P2 changes the bit and writes the line back into the slot.

A miss allocates its slot in P1. The slot takes the new tag at once and is marked filling, and the fill request
leaves with the MSHR index as its AXI ID. A later op on that line is then a hit on the filling slot, so there are no
secondary misses and no waiter chains. Each slot keeps a mask of the bits that ops have written since the
allocation, and the fill merges the DRAM data under that mask when it returns. Bit ops therefore never wait for a
fill, and the ops on one line apply in record order however the fill falls among them. Two rules keep that order
through the pipeline:

* A lookup waits in P0 while the op in P1 has the same key or may evict the lookup's line, and while the op in P2
  pushes that line into the write-back buffer. The tags and the buffer show these changes one or two cycles later.
* P2 takes the line from the last RAM write when that write went to its own slot, because the RAM returns the old
  data for a read in the cycle of the write. Back-to-back ops on one line thus see each other.

The counter pipeline has the same bypass for back-to-back updates of one superblock.

Before an op enters P0 it must find a free MSHR and a free write-back place for itself and for every op ahead of it
that may still take one. A miss therefore never waits for room once it is in the pipeline, and a victim never waits
for a place in the buffer. The victim is chosen round robin among slots that are neither filling nor held by a chunk
read, so a fill always finds its own slot. Fill data goes through a 32-place queue, one place per MSHR, so every R
beat is taken in the cycle it arrives and ``rready`` stays high.

Write-back buffer
~~~~~~~~~~~~~~~~~

An evicted dirty line, and a dirty line that the sweep or a clean writes back (``durability.rst``), goes into the
32-line write-back buffer. Its lines sit in a RAM whose read port serves forwards to the cache first and otherwise
prefetches W beats into a two-beat queue. An entry stays until its B response. A miss whose line is in the buffer
takes it from there (a forward) instead of reading DRAM, so a fill never overtakes the write-back of the same line.

A line can be written back a second time while its first write-back still waits for its B response, for example
when it was forwarded, changed and evicted again, or swept again. Two rules make this safe:

* Every write-back uses local AXI ID 0. AXI keeps writes of one ID in order, so the newer copy of the line lands
  after the older one, and the B responses retire the entries oldest first.
* A forward clears the forward match of its entry, and every push clears the match of older entries with the same
  key. At most one entry can be forwarded for a line (assertion ``OneWriteBackMatch``), and it is always the newest.

An entry that P0 matched cannot be reused before its forward reads it, even if its B response frees it in the same
cycle. The room reserved at issue means that every push before the forward goes to another free place.

Counters
~~~~~~~~

Counters change when their record leaves the queue. Within three cycles the counter pipeline lowers the count of
the old unit's superblock by one and raises that of the new unit's superblock by one, each only where the record has
a clear or a set. The bits follow a few cycles later, in P2 of their ops. The counters move by the record and never
by a bit transition. In the cache, P2 checks the old value of every bit whose line it holds. A clear must find the
bit set and a set must find it clear (assertions ``ClearFindsBitSet`` and ``SetFindsBitClear``), so a lost or
duplicated bit update stops the simulation instead of showing up later as a wrong count.

The DRAM bitmap trails the cache. Counters equal the popcounts of the DRAM bitmap once every record has left the
queue and the dirty lines have been written back, either by the sweep after 64 quiet cycles or by a clean
(``durability.rst``). The testbench compares them at the end of every test in which GC ran, after the read-back,
which sends no records, and once GC has stayed idle for a settle time (``verification.rst``).

Record credits
~~~~~~~~~~~~~~

The record queue has 128 places, and the map engine holds them as credits. The engine takes a credit when it issues
an op that may change the map (an EXCHANGE, a CAS, or an UNMAP of the trim walker) and gets it back when the tracker
takes the record off its queue. An op that takes a credit and leaves no record returns its credit in the write stage.
That covers a discarded CAS and an UNMAP that finds its entry already unmapped. A credit is therefore held while the
op waits in the map cache (about 165 cycles on a miss) and then while its record waits in the tracker.

The sequencer also holds records and closes while the victim selector's 64-place event queue has fewer than six free
places. A record or close sends at most one count event, four cycles after it leaves its queue, and the selector's
room flag is registered, so at most five events arrive after the flag was computed and no event is lost (assertions
``EventQueueNoOverflow`` and ``EventsAfterRoomBounded``, proved in ``event_queue_induction``). The tracker can send
an event every cycle, as it does through a large trim, while an event that moves a superblock to another bucket takes
the selector five cycles and no event leaves the queue while a pick runs. Large trims in urgent mode, where both
happen at once, overflowed the queue before this hold was added (``reserve_soak_four_dies_op7_no_hot_cold``), and
``reserve_soak_event_queue_no_hot_cold`` fills it to the hold level and overflows it without the hold. The selector
drains its queue without waiting on any other unit, so the hold only delays credits for a bounded time and cannot
close a loop back to the map engine. Chunk reads are not held.

Rebuild uses the same queue for its recount. Its count pass clears the counters with the tracker's format walk,
zeroes the used bitmap rows in DRAM, and then reads the map table and sends one write record per mapped LBA, with the
tracker in recount mode, so each record raises its superblock's count in the counter RAM. The recount starts only
after rebuild's SETs and its map clean have finished, and the command port stays closed until rebuild ends, so the
map engine holds all 128 credits and sends no records meanwhile. While the recount runs, the credits go back to rebuild instead of the engine, and rebuild
ends the recount only after all 128 have come back.

Format and DRAM errors
~~~~~~~~~~~~~~~~~~~~~~

A format waits until every AXI burst already issued is answered and then resets the datapath. The reset drops the
queued records, the cache lines and the write-back entries that were never sent. Both sides of the credits are reset
with them. The format fill then zeroes the used bitmap rows in DRAM, and the tracker's format walk writes zero into
the counter RAM and the stream RAM over 4,096 cycles. The running total of valid units is cleared too.

An R beat or B response with SLVERR or DECERR from the tracker's port is handled like any other client's
(``interface.rst``, DRAM error responses). It is counted and raises one exception with the AXI ID, whose client field
names the tracker and whose local ID names the MSHR of a fill or 0 for a write-back. The fill data is installed as
returned, and the write is taken as done. The tracker does not keep the line address, so firmware can't tell which
superblock is affected. It treats the bitmaps and counters as suspect and formats or resets the block.

Why 128 credits and 32 write-back lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With 32 credits and an eight-line write-back buffer the engine ran short of credits. In ``map_throughput_gc``
(``make test``) the tracker wrote back about one line for every three records, the buffer was full in 29% of the
window, and bit updates were held in 54% of it. The queue backed up, and host EXCHANGEs and GC CASes waited for a
credit in 33% and 40% of the window. We therefore changed the tracker as follows.

* The record queue has 128 places. Up to 66 changes were in the map cache at once in that test (10.9 on average), so
  the credits cover them as well as the tracker's own backlog.
* The write-back buffer holds 32 lines in a RAM, and write data still leaves from a flop.
* The 32 MSHRs stay. Each fill carries its MSHR index as its AXI ID, which has five bits for a client, and the test
  used 6.2 on average with a peak of 32.

The table gives the figures of ``map_throughput_gc`` before and after the change.

.. list-table::
   :header-rows: 1

   * - figure
     - 32 credits, 8 write-back lines
     - 128 credits, 32 write-back lines
   * - cycles per command
     - 12.55
     - 12.28
   * - map cache hit rate
     - 0.53
     - 0.53
   * - relocations in flight, peak and mean
     - 128, 60.3
     - 128, 54.4
   * - record queue full, cycles of the window
     - 1,568 of 100,407
     - 0 of 98,236
   * - cycles an EXCHANGE or a CAS waited for a credit
     - 32,720 and 39,852
     - 0 and 0
   * - write-back buffer full, cycles
     - 29,544
     - 96
   * - bitmap ops held in the tracker, cycles
     - 54,684
     - 2,732

Credits no longer hold up the engine, but the rate has barely moved, because host writes are not waiting for the
map path. While GC runs the watermark controller meters host writes against landed relocations, and in the window
the front end had no write credit in 92% of the cycles. The relocation rate is set by GC itself. Its CASes found no
free slot of the GC stream in 28% of the cycles, with 30 slots published on average, and the dies were busy in 67%
of their cycles. The die work grows with the commands, so the same window at 8 cycles per command would need the
dies for about 103% of their time (0.67 x 12.28 / 8). This estimate comes from the measured busy share and was not
run. The window ran at a third of the target's record rate, so it shows neither that the map path meets the target
nor that it misses it. No bench drives the map path alone at the target with relocations in flight.

Tracker budget at the target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test window gives the tracker's rates per record, and we scale them to the target. We take every command to be
a write, which is the worst case, so the target brings 0.125 host writes per cycle and 0.125 x (1 + r) records per
cycle, where r is the number of relocations per host write. The Budgets section assumes r of about 1 at 28%
over-provisioning. ``map_throughput_gc`` had r = 1.93 (7,580 relocations for 3,934 host-side records). A bitmap
miss comes almost only from the clear of a host write (3,818 misses for 3,934 host-side records), so the fill rate
follows the host writes and not r.

.. list-table::
   :header-rows: 1

   * - figure
     - measured in ``map_throughput_gc``
     - target, r = 1 (estimate)
     - target, r = 1.93 (estimate)
   * - records per cycle
     - 0.117
     - 0.25
     - 0.37
   * - bit ops per cycle (one P0 issue per cycle)
     - 0.24
     - 0.50
     - 0.73
   * - bitmap fills per cycle, and MSHRs in use (mean, of 32)
     - 0.038, 6.2
     - 0.121, 20
     - 0.121, 20
   * - write-backs per cycle, and buffer lines in use (mean, of 32)
     - 0.046, 7.9
     - 0.121 to 0.143, 21 to 25
     - 0.121 to 0.143, 21 to 25
   * - credits held (mean, of 128)
     - 12.6
     - 27
     - 40
   * - tracker AXI beats per cycle, R and W
     - 0.038, 0.046
     - 0.121, 0.121 to 0.143
     - 0.121, 0.121 to 0.143
   * - whole DRAM port, R and W beats per cycle
     - 0.108, 0.205
     - 0.23, 0.44
     - 0.34, 0.64

The measured column is ``map_throughput_gc`` (``make test``, seed 35). Means in use follow from rate times hold
(about 162 cycles for an MSHR and 173 for a write-back entry in that window). Write-backs range from one per miss to
the window's 1.14 per host-side record, which includes the sweep. Credits are held about 108 cycles in that window
(10.9 changes in the cache and 1.7 records queued at 0.117 records per cycle), and the estimate keeps that hold time,
although queueing in the map cache will lengthen it at the higher rate. The whole-port row scales the window's totals
by the record rate. A tracker line is one beat, so its AXI share is one beat per fill and per write-back.

The tracker's unit bench, since removed, measured its sustained rate. With a fixed 150-cycle DRAM and no
backpressure it took one record per 2.06 cycles, with 585 fills in 4,089 cycles (0.143 per
cycle) and a peak of 31 fills. That is more than the 0.37 records and 0.121 fills per cycle of the worst column, but
the bench had fewer misses per record and no backpressure. At the target the mean use of MSHRs and write-back lines
reaches about two thirds of each, so their peaks will fill them, and ops will then be held until a fill returns or
a B response frees a place. Nothing is lost, but the margin has not been measured at that rate. The bit ops take
about three quarters of P0's issue slots at r = 1.93, and fills and chunk reads take part of the rest.

The map cache's own fill budget depends on r in the same way. At the requirement's 50% hit rate over every map op,
0.125 x (1 + r) x 0.5 x 165 gives 21 fills in flight at r = 1 and 30 at r = 1.93, against 32 AXI IDs. If every
relocation CAS missed, as the Budgets section assumes, r = 1.93 would need about 50, more than the 32 the cache can
issue. The window already reached the peak of 32 fills.

Rules from the design review
----------------------------

The design review settled these rules for durability and failure handling. The journal, checkpoints, rebuild and
failure handling follow them as ``durability.rst`` and `Placement, scheduling and failures`_ describe. Rebuild
replays a plane below a retirement's drop page by scanning every plane whose page 0 carries the superblock's header,
rather than by keeping the old plane mask.

* A GC CAS that marks an LBA uncorrectable writes a journal record ``{lba, seq, uncorrectable}``. The record counts in
  the all-streams watermark, so the victim's erase waits for it, and rebuild replays it as a SET to the uncorrectable
  value.
* A checkpoint notes ``C_end`` only after the last map-table page has been programmed, retries included, and programs
  its record and anchor only once the all-streams watermark has reached ``C_end``.
* After a re-placement CAS is discarded, the failed slot counts as programmed only once the write or trim that
  superseded it is programmed or journaled.
* A checkpoint's start sequence ``C`` is one below the oldest trim still walking if that is lower than the current
  sequence. The superblock table carries open and close sequence numbers, and rebuild replays a superblock whose
  header open sequence is above ``C`` or whose table entry is open or closed above ``C``.
* The footer is programmed only after every data die-page of its superblock has completed, and rebuild scans each die
  and plane up to its own first erased page.
* A re-placement CAS whose LBA lies in an unwalked trim window is discarded like a GC CAS, and the map keeps the
  failed address until the walk unmaps it.
* A re-placement entry is retired only after a commit record names its failed address as ``old_ppa`` and no read
  holds that address, and its superblock does not close before then.
* A trim is one journal record at its sequence number, and the host watermark does not pass that number before the
  record is journaled.
* An op joins the per-LBA order only when the map update engine accepts it with its reservation, so a port stalled on
  a reservation never blocks another port.
* A failed staging entry keeps its pins until their copy-dones arrive, and a buffer is released only when neither the
  failed entry nor the re-placement entry holds it.

The map protocol models (``protocol_models.rst``) found these rules. The two rules of the cache pipeline they found
are built: a way is not replaced while its MSHR still replays waiters or while an op in the read or write stage uses
its line, and a fill waits for the write response of the same line's outstanding write-back.


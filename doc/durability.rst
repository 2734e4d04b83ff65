Durability, checkpoints and rebuild
===================================

Every map change is durable once the unit that records it is programmed, because a data unit's spare holds its LBA
and sequence number. A trim and an uncorrectable mark have no unit of their own, so they go into the journal. Each
superblock ends with a footer that lists the LBA and sequence of every slot, so rebuild can read a closed superblock
in a few units instead of scanning it. Checkpoints copy the map table, the superblock table and the bad-block table
into flash now and then, and an anchor record in one of two reserved superblocks points at the newest checkpoint.
After a power cut firmware starts rebuild, which loads the newest checkpoint and replays every record newer than it in
sequence order.

This chapter fixes the formats on flash and in DRAM, the order of events, and what rebuild does. Byte offsets are
little-endian. A "word" is one 256-bit AXI beat (32 bytes).

Streams and units
-----------------

There are four write streams: host, GC, cold (built with ``HotColdEn``) and system. The system stream carries journal
units, checkpoint units and their pads. Like the others it owns an open superblock and pre-opens the next, and its
die-pages are programmed in placement order. It is granted a superblock at the host stream's level, and at a lower
one while an erase record waits (see `Journal`_).

The journal and the checkpoint engine hand the write allocator one 4 KiB unit at a time on its system-unit port
(``sys_unit_req_t``): the unit's DRAM address and the spare to store. The allocator binds the unit to the next system
slot, stages it, and programs the die-page once its 16 units are bound or once a request with ``flush`` set is bound
(the rest of the die-page is padded). When the program completes, every unit of it is reported back with its PPA
(``sys_unit_cpl_t``), in any order. A failed program reports ``ok`` low and the issuer hands the unit again.

The system stream asks for its first superblock only when the first unit arrives after reset, so a build or a test
that never hands a system unit keeps those superblocks in the pool. From then on it keeps an open and a pre-opened
superblock like the other streams, and it asks for them ahead of the host stream.

.. list-table:: System-unit port of ``hsw_write_alloc``
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``sys_req_valid_i``, ``sys_req_i``
     - in
     - one unit, bound in the cycle ready is high, so a waiting request may be replaced
   * - ``sys_req_ready_o``
     - out
     - the unit is bound in this cycle
   * - ``sys_cpl_valid_o``, ``sys_cpl_o``
     - out
     - one programmed unit with its client, tag, PPA and ``ok``, with no ready
   * - ``cap_valid_i``, ``cap_seq_i``
     - in
     - the journal's oldest record whose unit is not programmed yet
   * - ``ckpt_pad_i``
     - in
     - the checkpoint asks for partly filled die-pages to be padded

Ready is low while no system slot is published, while the stream's pad engine holds its slots, and in a cycle in which
a data commit writes the staging RAM of the channel that the next system slot is on. A unit with ``flush`` set asks for
the pad in the cycle after its bind, and ready stays low until the padded die-page has gone to the scheduler. The
allocator ignores the request's ``spare.stream`` and ``spare.aux``. It writes ``StreamSys`` and, in page 0, the header
slice in their place.

Completions of one die-page come in unit order, one per cycle, once its footer entries have been read back (see
`Footers`_). Die-pages complete in the order their programs do. ``ok`` is low for each unit on a plane whose program
failed.

System units do not move ``host_durable`` or ``all_durable``, because a journal record is covered by the cap instead.
While ``cap_valid_i`` is high both watermarks stay below ``cap_seq_i``. The cap has to show a record in the cycle in
which ``seq_cur`` first shows the record's sequence. The cap reaches the watermark registers three cycles after it
arrives, and the pipeline takes at least nine cycles to carry a new sequence to a watermark, so there is slack.

The checkpoint pad works like the erase barrier's. Each stream that has had no slot pop, commit or bind for 512 cycles
gets its partly filled head die-page padded. A stream that is still being written fills its die-pages with data and
needs no pad.

Superblock header
-----------------

Page 0 of every block carries the superblock header in the ``aux`` field of its spares, whatever the unit type. The
header is 96 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 63:0
     - open sequence, the last sequence number assigned when the superblock was granted
   * - 75:64
     - previous superblock of the same stream (``0xFFF`` for none)
   * - 91:76
     - erase count
   * - 95:92
     - zero

Unit *u* (0 to 3) of each plane carries header bits ``[24u+23:24u]``, so one good plane of page 0 on any die gives the
whole header. The stream is the spare's own ``stream`` field. The previous-superblock link lets rebuild order the
superblocks of a stream without a search. It is ``0xFFF`` for the first superblock a stream opens after reset.

The open sequence and the erase count come with the superblock manager's grant (``sb_grant_t``), so the header agrees
with the superblock table. The previous-superblock link is the superblock that the same stream was granted before, in
grant order. The allocator forgets it only at reset. The write points keep their superblocks while the block is not
ready (at the end of format or rebuild until CTRL.ENABLE is set, or when firmware clears it), so the link must survive
that too, or the next superblock would cut its stream's chain and rebuild would lose the older superblocks. Data,
pad, footer and system units of page 0 all carry their slice.

Spares
------

.. list-table::
   :header-rows: 1

   * - unit
     - stype
     - flags
     - lba
     - seq
   * - data
     - DATA
     - 0
     - its LBA
     - its commit sequence
   * - pad
     - PAD
     - 0
     - 0
     - 0
   * - footer unit *k*
     - FOOTER
     - 0
     - *k*
     - close sequence of the superblock
   * - journal unit
     - JOURNAL
     - 0
     - journal serial number (counts from 0 after format)
     - sequence of its last record, 0 if it holds none
   * - checkpoint unit *i* of part *p*
     - CHECKPOINT
     - *p* (0 map table, 1 superblock table, 2 bad-block table, 3 checkpoint record)
     - *i* in bits 21:0, bits 9:0 of the checkpoint's generation in bits 31:22
     - the checkpoint's ``C``
   * - anchor
     - ANCHOR
     - 0
     - generation
     - the checkpoint's ``C``

The generation bits are there because two checkpoints can have the same ``C``. A trim that walks across two
checkpoint starts lowers ``C`` to one below its own sequence in both. A map unit can need 22 bits of index (LBA_COUNT
up to 2\ :sup:`32`), which leaves 10 for the generation. Only the anchored checkpoint and the one after it, which
has not yet written its anchor, can share superblocks and ``C``, so the low bits are enough.

Outside page 0, ``aux`` is zero, except in a footer unit, where it holds the superblock's slot count (the number of
footer entries before the zero fill). A spare that reads back with stype 7 (``SpareTorn``) belongs to a die-page whose
program or erase was cut by power loss.

Footers
-------

When a superblock is opened, ``ceil(T/256)`` of its *T* good units are set aside for the footer. The data die-pages
are the leading die-pages in placement order that fit whole into the remaining ``T - ceil(T/256)`` units, and every
later die-page belongs to the footer. Slot *j* is the *j*-th good unit of the data die-pages. Every write stream has
footers, the system stream included, because rebuild reads the system units' spares from there too.

Footer entry *j* is 16 bytes: LBA (bytes 0 to 3), flags (bytes 4 to 7) and sequence (bytes 8 to 15), all as in the
slot's spare. Footer unit *k* holds entries ``256k`` to ``256k + 255``, and the footer has ``F = ceil(T/256)`` footer
units. Entries past the last slot are zero. The footer die-page that holds unit ``F - 1`` is programmed only on the
planes that hold footer units, with pads after ``F - 1`` in its last plane, and later footer die-pages stay erased. This
keeps a small superblock from spending a whole die-page of pads on one footer unit.

.. list-table:: Footer entry flags
   :header-rows: 1

   * - bits
     - meaning
   * - 0
     - the slot holds a data or system unit
   * - 1
     - void: the program of the slot's plane failed
   * - 2
     - pad
   * - 10:8
     - the unit's spare type (``spare_type_e``)
   * - 14:12
     - the unit's spare flags
   * - others
     - zero

A zero entry has none of bits 0 and 2 set, so rebuild can tell it from a slot.

Program failures change the layout of an open superblock. A failure of plane *q* of die *d* at page *p* drops *q*
from the superblock at page ``D = p + 2`` (nothing is dropped when *D* is past the last page), and the retirement
record's field c holds *D*. Pages *p* and *p* + 1 of that plane keep their slots, page *p* + 1 is programmed
without the plane, and from page *D* on the plane counts as bad, so slot numbering follows the reduced mask. The
end of the data die-pages stays where the mask at open put it, so it never depends on how far the write point had
got when the failure came. For example, with 4 dies of 4 good planes and 4 pages, ``T = 256`` and ``F = 1``, so the
first 15 die-pages are data and die 3's page 3 is the footer. A failure of plane 0 on die 0 at page 1 drops the
plane at page 3, and die 0's page 3 then holds 12 slots. A die-page that has lost every plane is not programmed.

A footer numbered over the reduced mask cannot be read back with the mask that rebuild loads, so a superblock in
which any program fails before its footer is released gets no footer at all. This covers data, pad and system
die-pages, whether or not the failure dropped a plane. The footer entries are still staged, but the footer
die-pages complete without a program and stay erased, and the superblock closes as usual. Rebuild finds no footer
that reads whole and scans the superblock page by page. For example, a single failed pad die-page at page 1 of
die 2 leaves the whole superblock without a footer.

A footer die-page whose own program fails, or which loses a plane because a data die-page on its die failed one
page below it, leaves a footer that does not read whole (the failed plane reads back torn, a dropped plane erased).
The superblock still closes, and rebuild scans it in the same way. Footer die-pages of the same superblock that have
not been issued by then are not programmed.

In footer staging a slot whose program failed keeps the entry of the unit that the failed program carried (LBA,
sequence, bit 0 or 2, spare type and flags), with bit 1 (void) added, and so does a slot on a plane left out of the
page after a failure. Because such a superblock gets no footer, a footer that is programmed never holds a void entry.

The allocator writes a die-page's entries to footer staging in DRAM when that die-page's program completes, one
two-beat burst per good plane. The footer die-pages are programmed only after every data die-page of the superblock
has completed and every staging write has been acknowledged. Their units take their data straight from staging
(``data_ref`` DRAM). The superblock closes when the footer program completes, and its close sequence is the last
sequence number assigned when the footer was released for programming, which is after its last data unit took its
sequence. If a footer die-page fails, the superblock still closes, and rebuild reads it page by page.
Only a die-page with a failed plane waits for room in the re-placement buffer before its entries are written. A
die-page whose planes all programmed is written without that wait, because the buffer drains only into new slots of
the stream, and those can wait for this die-page to be footed.

Staging has one 16 MiB area for each write stream and superblock context, which is enough for the largest superblock
(2\ :sup:`20` entries). A write point holds up to four superblocks at a time (open, pre-opened, and two waiting for
their footers), so there are 16 areas and footer staging takes 256 MiB from ``FOOTER_BASE``, which must be 4 KiB
aligned.

.. list-table:: Footer staging layout
   :header-rows: 1

   * - item
     - DRAM address
   * - area of stream *s*, context *c*
     - ``FOOTER_BASE + (4s + c) * 2^24``
   * - entry *j*
     - area ``+ 16j``
   * - footer unit *k*
     - area ``+ 4096k``

When the walk reaches the first footer die-page, the allocator also zeroes entries from the last slot up to the end of
footer unit ``F - 1``, so a reused area never shows the entries of an earlier superblock. The footer is released only
after this fill has been acknowledged as well.

For example, a superblock of 8 dies with all planes good and 16 pages has ``T = 2048`` units and ``F = 8``. Its data
die-pages hold 2,032 slots (127 die-pages). The last die-page holds footer units 0 to 7 on its first two planes, and its
other two planes stay erased. Footer unit 7 holds entries 1,792 to 2,047, of which 2,032 to 2,047 are zero.

A system superblock closes with stream ``StreamSys``. It holds no mapped data, so the top level keeps its closing count
event from the victim selector. It stays closed until a checkpoint releases it.

A footer die-page holds no record, so a stream's durability watermark does not wait for its program. Until the footer
is released, though, the die-page sits in the stream's program order ahead of the next superblock's data, and the
watermark holds its last value while such a die-page is the oldest one not yet issued.

Journal
-------

A journal record is one word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - type: 0 empty, 1 trim, 2 uncorrectable, 3 retirement, 4 erase
   * - 63:32
     - a: trim start LBA, uncorrectable LBA, or retired or erased superblock
   * - 95:64
     - b: trim count, ``{die, plane}`` of a retirement, or the erase count that an erase gives its superblock
   * - 127:96
     - c: page at which a retired plane was dropped
   * - 191:128
     - sequence number
   * - others
     - zero

A unit holds 128 records in sequence order. A trim's record is made when the trim takes its sequence number at the
start of its walk, and an uncorrectable record when GC's uncorrectable CAS commits (it takes a sequence number). The
journal stages records in a DRAM ring and hands a unit to the system stream when it is full, or, with ``flush`` set,
when it holds records and a flush, a FUA write, the erase barrier or a checkpoint waits. A unit handed over is final.
The next record starts the next unit with the next serial number.

The durability watermarks never pass a record that is not programmed. While the oldest unprogrammed record has
sequence *s*, ``host_durable`` and ``all_durable`` stay below *s*, from the cycle the record's sequence is assigned.

The journal (``hsw_journal``) receives each record in the cycle its sequence number is taken and keeps it in a
16-entry FIFO. A write engine copies the FIFO into the open unit of the ring in bursts of up to 16 words, as soon as
4 records wait, a record has waited 64 cycles, or a flush, the erase barrier or a checkpoint asks for one. Unit *k*
of the ring is at ``JOURNAL_BASE + 4096 k``, and the ring wraps after JOURNAL_UNITS units. We track up to 32 units
from the moment they are opened until they are programmed, so the ring uses at most 32 places whatever
JOURNAL_UNITS says. Thirty-two places cover two system die-pages, which keeps a trim storm of one record every other
cycle from waiting on programs (the journal's unit bench, since removed, found room low in 1 of 60,000 cycles of such
a storm, before checkpoint units were written twice). A unit is handed to the system stream only after every write of its words has been
answered, and a place is reused only after the unit in it has been programmed.

A unit that goes out before it is full is filled up with empty (all-zero) words, so the words after its last
record read as type 0 and a stale record of an earlier lap never follows it. For example, a FLUSH that arrives while
the open unit holds 3 trims makes the journal write 125 empty words behind them and hand the unit with ``flush``.
Only one such early unit is in flight at a time. A FLUSH that keeps waiting therefore does not turn every new record
into a unit of its own, and the records that arrive meanwhile go out when the early unit has been programmed.

The hand-over rules are these:

* A full unit carries ``flush`` when a flush, the erase barrier or a checkpoint is waiting at that moment, or when
  it takes the last place the ring has, since no later unit could then carry one.
* While the last unit handed without ``flush`` is not yet programmed and a request waits with no record to send, an
  empty unit (no records, spare sequence 0) is handed with ``flush``, so that the part-filled system die-page
  holding the earlier unit is programmed.
* A unit whose program fails (``ok`` low) is handed again with ``flush``, from the same place and with the same
  spare. Completions may come in any order.
* The serial number and the ring place count from 0 after format, after every reset and at an accepted
  REBUILD_CTRL.START. The journal opens its first unit straight after a reset, before firmware has programmed
  JOURNAL_UNITS, so START restarts the ring as format does. Rebuild orders units by their spare
  sequence, not by serial.

A retried unit lands behind the units that were bound after it, and those can hold newer records. On a 4-plane
die-page a failure on plane 0 puts units 0 to 3 behind units 4 to 15, for example. Since the ring tracks at most 32
units, a retried unit is overtaken by at most 31 others, and rebuild's journal reader restores sequence order within
that window (see `Rebuild`_, step 6).

Trims and uncorrectable marks never wait inside the journal. Instead the map engine holds the start of a trim walk
and the admission of an uncorrectable CAS while the journal has no room, which it reports once 12 or more records
wait in the FIFO. At most two uncorrectable CAS ops are in flight. A retirement record has no sequence number of its
own and is given one above the last assigned, so it sorts behind every change made before it.

A trim waiting for its start holds back every later host map change, but GC's relocations pass it while the journal
has no room. The journal drains only through the system stream, and with the pool at the host floor the system stream
gets a superblock only for an erase record, which only a finished victim brings. If the relocations waited behind the
trim, GC could not finish its victim and the pool would never move. The trim still starts only once every change in
flight has committed, so its sequence lies above every relocation that passed it. A relocation inside the waiting
trim's range lands like any other. Its commit record clears the victim's unit under a sequence below the trim's, and
the walk later unmaps the new unit under the trim's sequence, so replay in sequence order still ends with the LBA
unmapped (see `Rebuild`_, step 6). The victim's erase waits for ``all_durable`` to pass the relocation's sequence, as
for every relocation, so the old unit is never erased while the newest durable state of the LBA points at it. Only a
trim that has started discards a relocation, and only inside the part of its range that it has not walked yet,
because there the relocation would take a sequence above the trim's. For example, with JOURNAL_UNITS 1 and the pool
at 3 free superblocks (WM_RESERVE 2), a storm of single-LBA trims can keep 12 records in the FIFO while the one
journal unit waits for a system superblock. GC's relocations still land, and the erase record of the victim they
finish lets the system stream take a superblock (``make test TESTS=headroom_journal_floor`` runs this storm).

Retirement records come from two places. A program failure retires its plane at the drop page *D* (see `Footers`_).
An erase failure outside format retires each failed plane with field c set to 0, which marks the block bad for every
later life of the superblock. The superblock manager hands these records to the journal once the bad-block row is
written and before the superblock goes back to the free pool, so their sequence lies below every sequence of the
superblock's next life. The allocator's records go first when both wait. An erase failure during format needs no
record, because format's checkpoint copies the bad-block table.

Every erase of a finished victim or of a superblock released by a checkpoint is journaled before it is issued. A
record stage at the entry of the erase barrier takes finished victims first and then releases, one at a time. For
each it raises the erase count by one in the superblock table, hands the journal an erase record with the raised
count and puts the superblock in a 16-entry queue. The record takes the sequence one above the last assigned, like a
retirement, and goes after the other records of the same cycle. The head of the queue waits until its record is
programmed, which it sees when the cap is not valid, lies above the record's sequence, or equals it on a trim or an
uncorrectable record. Only then does it read the bad-block row and start the erase. The barrier takes the cap straight from the journal, not from the write
allocator's copy, which lags by three cycles. The journal's cap covers a record from the cycle it takes it. A
superblock reaches the queue head at least one cycle after that handshake, and the head compares the cap in two
registered stages and decides only in its third cycle there, so the cap it judges by is from at least two cycles
after the handshake and already covers its record. A victim also waits for ``all_durable`` as before. Format's
erases need no record, and rebuild's own erases get none either (see `Merge, recount and placement`_). They join the
queue without one.

Erase and retirement records borrow a sequence that nobody has taken yet, while a trim or an uncorrectable mark owns
the sequence it takes. The journal takes an owner's record in the cycle its sequence is assigned and never in the same
cycle as an erase record, so every borrowed record of a sequence enters the journal ahead of its owner's, and a cap on
the owner means the borrowed records are programmed. The journal reports with the cap whether its record owns its
sequence, and an assertion in the journal checks the order. The head therefore does not wait for a trim record that
shares its sequence. For example, a single-LBA trim that takes sequence 0x132c right after an erase record did can sit
in a journal unit with no system slot while the pool is at WM_RESERVE, and the erase must not wait for it, because it
is the erase that pays the slot back. Rebuild needs nothing more. The erase record only raises its superblock's count,
and the trim only unmaps LBAs, none of which points into the erased superblock, because its valid count reached zero
before the record was made. Replay in either order gives the same result, and a cut that loses the trim record loses
no acknowledged state, because ``host_durable`` stays below the trim's sequence until its unit is programmed. Other
erase and retirement records of the same sequence still hold the head until the cap lies above it.

The head asks the journal for an early unit (``barrier_req``) only once it is durable, because its record cannot
help before then, and the records of the victims that finish meanwhile join the same unit. A head that is not
durable asks only while the cap lies at or below its own sequence, because a journal record then holds its
``all_durable``. An assertion checks that such a head asks.

Because of this order, the count of every superblock that may have been erased since the checkpoint is on flash
at a cut: in the table image, in an erase record above ``C``, or in the header of its next life, which carries the
count the grant read. For example, a superblock at count 7 in the image that was erased, used, collected and erased
again before the cut left records with counts 8 and 9, and rebuild loads it with 9. A record programmed before a
cut whose erase was not issued leaves the superblock with its header, and the header's count wins. The header also
wins when the cut comes after some dies were erased while another still holds page 0, or after an erase failure
that left the old page 0 readable before a checkpoint copied the retirement. Such a superblock loads one count below
its erased dies. Placement does not detect this case, which the README lists among the known issues.

The cost is one journal unit with ``flush`` for each group of erase records that goes out together, which is a
system die-page of 16 units with its pads on the test geometries. ``make test TESTS=urgent_traffic_exit_small``
(seed 1) programs 237 journal units for 440 erases.

Every erase needs a slot on the system stream, and only an erase gives the pool a superblock back. So while the record
stage offers an erase record that the journal cannot take yet, or the queue head waits for its record to be
programmed, the superblock manager grants the system stream a superblock down to the reserve, below the level at which
GC and cold are refused (``interface.rst``, Garbage collection and throttle). A victim at the head that is not yet
durable counts too, because the oldest unprogrammed journal record can be what holds its ``all_durable`` wait. Only
these grants take the pool down to WM_RESERVE, and each is paid back by the erase behind the record, so the record
always finds room and the reserve stays whole for program and erase failures. For the same reason the checkpoint
engine's units are held back from the system stream while a record waits with the pool at WM_RESERVE + 1 or below, so
the superblock taken for the record carries journal units first. The system stream is otherwise refused
at the host stream's level, because its pre-opened superblock would take the headroom that GC needs to finish a
victim. ``make test TESTS=urgent_idle_exit_small`` takes the pool down to WM_RESERVE this way on seed 4, once (seen
with a temporary probe).

The durability cap is the sequence of the oldest record not yet programmed, taken from the oldest unprogrammed unit
with records, else the FIFO head, else the record arriving in that cycle. The cap is therefore valid in the cycle the
record's sequence is assigned, which is one cycle before ``seq_cur`` shows it. The write allocator keeps both
watermarks below the cap while it is valid. The journal registers each completion before it acts on it, because
completions leave the allocator late in the cycle, so a unit counts as programmed, and the cap moves past its
records, one cycle after its completion arrives.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``trim_rec_valid``, ``trim_rec``
     - map engine to journal
     - a trim took its sequence number (start LBA, count, sequence)
   * - ``unc_rec_valid``, ``unc_rec``
     - map engine to journal
     - an uncorrectable CAS committed (LBA, sequence)
   * - ``retire_valid``, ``retire_ready``, ``retire``
     - failure handling to journal
     - a plane of a superblock was retired after a failed program at a page
   * - ``erase_rec_valid``, ``erase_rec_ready``, ``erase_rec``
     - superblock manager to journal
     - a superblock will be erased, with its raised erase count (``erase_rec_t``)
   * - ``jrnl_room``
     - journal to map engine
     - a trim may start and an uncorrectable CAS may be admitted
   * - ``flush_req``, ``barrier_req``, ``ckpt_req``
     - intake, superblock manager, checkpoint to journal
     - a flush or FUA, the erase barrier, or a checkpoint waits on durability
   * - ``sys_req``, ``sys_cpl``
     - journal and write allocator
     - units handed to the system stream and their completions (client ``SysClientJournal``, tag is the table entry)
   * - ``cap_valid``, ``cap_seq``
     - journal to write allocator
     - sequence of the oldest unprogrammed record

JOURNAL_UNITS resets to 32, and FORMAT and REBUILD_CTRL.START refuse 0 with the configuration error, so trims and
uncorrectable marks are always journaled. A ring of fewer than 32 units works, but under a trim storm the records then
wait for programs. The journal itself still treats 0 as off (records dropped, room always reported, no cap), but it
never sees 0, because it reads the copy of JOURNAL_UNITS taken at an accepted FORMAT or START (``interface.rst``,
Power-on sequence).

Checkpoints
-----------

A checkpoint starts every CKPT_INTERVAL host write units (0 disables it), on CKPT_CTRL.REQUEST, at the end of a format
and at the end of a rebuild. The watermark controller also requests one when closed system superblocks pile up
(``interface.rst``, garbage collection). One runs at a time. A REQUEST written while STATUS.READY is 0 (before the
first format or rebuild, or while one runs) is dropped. Only format and rebuild set the anchor position, and a
checkpoint started before that would program an anchor into a page that may hold the anchor rebuild needs.

1. ``C`` is the last sequence number assigned, or one below the sequence of the oldest trim still walking if that is
   lower.
2. The map cache cleans the whole LBA range (every line dirty at the start is written back and acknowledged). Host
   traffic continues.
3. The superblock table is written to its image in DRAM (``CKPT_BASE``).
4. The map table (``ceil(LBA_COUNT * 4 / 4096)`` units from ``MAP_BASE``), the superblock table image and the
   bad-block table (from ``BBT_BASE``) are handed to the system stream twice, as two copies (see `Checkpoint copies`_).
   A unit that fails is handed again.
5. When the last of them has been programmed, ``C_end`` is the last sequence number assigned.
6. The checkpoint waits until ``all_durable`` reaches ``C_end``, asking for pads meanwhile.
7. The checkpoint record (part 3, one unit) is handed to the system stream with ``flush`` and programmed, and then
   its second copy in the same way.
8. The anchor record is programmed in the next page of the current anchor superblock. The checkpoint is complete when
   that program completes. LAST_C and ANCHOR_GEN are updated.
9. System superblocks closed at or before ``C`` are released: they are erased and go back to the free pool.

The copy is fuzzy. Each map-table entry is at least as new as ``C`` and at most as new as ``C_end``, and every record
that can appear in it is durable before the anchor points at it.

Both tables cover the configured geometry only. A superblock-table entry and a bad-block row are 32 bytes each, so a
unit holds 128 superblocks, and each table takes ``ceil(GEO_BLOCKS / 128)`` units, superblocks 0 to 127 in unit 0 and
so on. The last unit is always written whole. Its superblock-table entries at or above GEO_BLOCKS read as retired
with every other field zero (the dump port's rule), and its bad-block rows there are copied from DRAM as they are.
The record gives both counts, and rebuild loads exactly the units the record
names without comparing them with GEO_BLOCKS. For example, a drive of 24 superblocks writes one unit of each table,
and a drive of 4,096 writes 32 of each. On the 24 superblocks of ``make test TESTS=power_sb_across_c`` the requested
checkpoint took 3,087 cycles from the engine's busy to idle, against 9,274 when both tables were written whole.
Format's checkpoint went from 7,990 to 2,578 cycles and rebuild's from 9,835 to 4,362. These figures were taken
before every checkpoint unit was written twice (see `Checkpoint copies`_) and were not measured again.

Nothing bounds how many superblocks are written between two checkpoints. Rebuild replays any number of them with a
fixed amount of DRAM, because it reuses each image area as soon as the merge has read it (see `Rebuild`_), so the
engine does not start checkpoints of its own to keep the replay set small. The replay set still grows with the
time since the last checkpoint, and so does rebuild time, which CKPT_INTERVAL bounds.

A periodic checkpoint needs both CKPT_CTRL.PERIODIC and a nonzero CKPT_INTERVAL. The engine counts host write units
(commits of host writes) from the start of the last checkpoint, so a trigger that arrives while one runs starts the
next one as soon as it ends. Format and rebuild use the same engine. Format's checkpoint starts when the table fill,
the validity tracker and the superblock manager have finished, and STATUS.FORMAT_BUSY stays set until it is done, so
READY rises only after a checkpoint exists. The allocator's ready input is also held high while a checkpoint runs,
because the system stream opens superblocks only when the block is ready. Before READY only the system stream asks for
superblocks, and it may take them from the reserve. After a power cut every write point starts empty, and without this
rule the GC and cold write points would open and pre-open superblocks that nothing writes until READY. On a small pool
they could leave the system stream at the reserve, so the rebuild's checkpoint never ended and READY never rose. An
earlier run of ``make test TESTS=retire_footer_cut`` hung that way, with 5 free superblocks after placement, a reserve
of 1, and GC and cold taking 4 of them (seen with a temporary probe). A superblock that the system stream takes from
the reserve comes back when the checkpoint releases the system superblocks of the one before it. A REBUILD_CTRL.START
written while a checkpoint runs is ignored like one written during a format. A FORMAT written then is taken, and the
checkpoint is dropped when the format resets the datapath (``interface.rst``, Formatting again).

Format's checkpoint keeps two superblocks in the system stream (its open and its pre-opened one) on top of the two
anchor superblocks, so four superblocks never hold host data from the first checkpoint on. A geometry must leave room
for them.

The checkpoint stages in DRAM under CKPT_BASE:

.. list-table::
   :header-rows: 1

   * - offset
     - contents
   * - 0 to 0x1_FFFF
     - superblock table image, ``ceil(GEO_BLOCKS / 128)`` units, room for 32
   * - 0x2_0000
     - checkpoint record, one unit
   * - 0x2_1000
     - anchor unit

We hand units with up to 32 in flight, each under its own tag, and a unit that completes with ``ok`` low is handed
again under the same tag ahead of new units. A unit goes with ``flush`` when nothing else of its copy is left to hand
after it (the last bad-block unit of a copy, a record copy, or the last retry), so no unit waits in a part-filled
die-page. ``C_end`` is
taken when the last completion of step 4 arrives. The superblock list of the record names each superblock once, and
its order can differ from the order of use where completions cross a superblock boundary. A superblock is listed
when one of its map-table, superblock-table or bad-block units completes with ``ok`` high, so the record's own
superblock is listed whenever it also holds such a unit. The record's unit alone does not list its superblock,
because the anchor points at the record directly. A unit whose program failed does not list the superblock it was
sent to, and its retry lists the superblock it lands in.

Step 9 releases what the table dump of step 3 showed as a system superblock in state closed with a close sequence at
or below ``C``. The candidates wait in a 64-entry queue, and any beyond 64 are found again by the next checkpoint.
A released superblock does not wait for ``all_durable`` or for host reads, because it holds no host data and the
new anchor already points past it. It still passes the erase barrier's record stage and queue, so its erase record
is programmed before its erase (see `Journal`_). Releases share the 16-entry queue with finished victims in the order
the record stage took them, so a release can wait behind a victim whose ``all_durable`` wait has not ended.

Superblock table image entry (one word per superblock, 128 words per unit):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 2:0
     - state (``sb_state_e``)
   * - 9:8
     - stream
   * - 31:16
     - erase count
   * - 127:64
     - open sequence
   * - 191:128
     - close sequence, 0 while not closed

Checkpoint record, word 0: magic ``0x4853_5743`` (bits 31:0), map units (63:32), superblock-table units (95:64),
bad-block units (127:96), ``C`` (191:128), ``C_end`` (255:192). Word 1: number *n* of system superblocks listed (31:0,
at most 48), generation (63:32), LBA_COUNT (95:64), number *m* of planes retired after ``C`` (127:96, at most 16),
and the geometry the drive runs on: channels (159:128), dies per channel (191:160), blocks per plane (223:192) and
pages per block (255:224).
Words 2 to 4: the *n* system superblocks that hold a part unit of this checkpoint (map table, superblock table or
bad-block table), the record's own superblock included when it holds one, 16 bits each, in the order their first
units completed. Words 5 and 6: the *m* planes, eight to a word in 32-bit fields, each with the superblock in bits
19:8, the die in bits 7:2 and the plane in bits 1:0.

The bad-block units are copied after ``C``, so a plane retired while the checkpoint runs can be marked in them
although it was good at ``C`` and may hold data newer than ``C`` below its failed page. Rebuild reads only the planes
that were good at ``C`` (see `How rebuild reads the flash`_), so the record names these planes: every retirement
that the journal takes from the checkpoint's start until the record is written. A checkpoint that sees more than 16
does not write its record and starts over at step 1 with a new ``C``. Retirements are rare, so this costs little,
and a retirement that comes later is not in the copied table at all.

Checkpoint copies
~~~~~~~~~~~~~~~~~

Every checkpoint unit is programmed twice, so a copy of a checkpoint unit that reads back UNCORRECTABLE, in its data
alone or in its spare as well, does not fail the rebuild. The parts go out as two full copies, map table, superblock table and bad-block table
in that order, then all of them again, and the record goes out twice after them. Both copies of a unit carry the same
spare, so rebuild need not tell them apart. Their data can differ, because each copy is read from DRAM when its
die-page is programmed, while host writes go on. The copies are two fuzzy snapshots, and a map-table entry of either
lies between ``C`` and ``C_end``. A bad-block row can differ only in a plane retired after the checkpoint started,
which the record lists, so rebuild reads that plane in either case. The superblock-table image does not change between
the copies. A model or checker must therefore never compare the two copies with each other.

The second copy of the parts is handed only once every unit of the first has completed with ``ok`` high, and the
second record copy only once the first has. The die-page that holds the last unit of a copy is padded and programmed
before the next copy starts, so the two copies of a unit never share a die-page. The record is written to DRAM once,
after both copies of the parts, and both record copies are programmed from that one image. Retirements that the
journal takes after the record is written are in neither record copy and in neither bad-block copy, so they reach
the row through the journal, and they do not restart the checkpoint.

Consecutive die-pages of the system stream change channel first, so the copies of a unit usually sit on different
dies. They share a die when the die-pages from the start of copy 0 to the start of copy 1 are a multiple of the dies
in use, for example 4 die-pages of parts (64 units) on 4 dies, or 1 die-page of parts followed by 3 journal die-pages.
Both copies then sit in one block of one die, and a failure of that block loses both. Rebuild then fails with info 2.
For example, with 6 map units and one unit of each table on 2 dies, copy 0 fills 8 units of a die-page, which is then
padded, and copy 1 starts in the next die-page, on the other die.

The anchor names both record copies (`Anchor`_), and rebuild reads the second when the first does not read OK or
fails its checks. For the parts it takes whichever copy reads OK (see `How rebuild reads the flash`_). A checkpoint
therefore costs ``2 x (ceil(LBA_COUNT / 1024) + 2 x ceil(GEO_BLOCKS / 128) + 1)`` unit programs plus the pads of
four flushed die-pages. The reference model counts the same units for write amplification. CKPT_SB must cover
these programs, as the watermark section of ``interface.rst`` gives.

Journal units and anchors have no second copy in this release. A journal unit that reads UNCORRECTABLE gives rebuild
no records (see `Merge, recount and placement`_), so a trim, an uncorrectable mark or a retirement in it that is newer
than ``C`` is lost. A trimmed LBA can then read its older data after the rebuild, and a plane retired after ``C`` is
read as good. Rebuild does not detect this case and reports success.

For anchors the rule is this: rebuild loads the anchor with the highest generation whose unit reads OK with an ANCHOR
spare. An anchor whose spare reads ANCHOR with a higher generation but whose data does not read OK is passed over
without a failure, and the anchor before it is loaded if it is still on flash. Its checkpoint and the journal units
after its ``C`` may already have been released by the newest checkpoint, so rebuild fails with info 1 or 2, or loads
a map that misses the records of those journal units. Both cases are listed as known issues in the README, and ``make
test TESTS=power_gc_uncorr_journal`` shows the journal case, in which LBAs read versions older than the last flush
after a cut.

Anchor
------

Superblocks 0 and 1 are the anchor superblocks. Format erases them before any other superblock and keeps them out of
the free pool. An anchor record is one unit programmed on the first die in placement order whose block has a good
plane, in its first good plane, unit 0, in the next page of the current anchor superblock. Pages are counted per
superblock, so every attempt, whether it succeeds or fails, takes the next page whatever die and plane it lands on.
Anchor unit word 0: magic ``0x4853_5741`` (31:0), generation (63:32), PPA of the first checkpoint record copy
(95:64), PPA of the second copy (127:96), ``C`` (191:128), ``C_end`` (255:192). The generation counts up by one
with every anchor, and a format does not start it again. Format's first anchor takes the generation one above the highest one known when the format began: ANCHOR_GEN
(the last anchor written, or the one rebuild loaded), or the highest generation that a failed rebuild read in its
step 1. The format sequencer keeps that value through the datapath reset. After a reset with neither, the first
format starts at 1.

The rule is needed because format does not erase a plane of superblock 0 or 1 that its bad-block row marks bad, and
such a plane keeps every anchor it held. For example, an anchor program that fails in page 2 on plane 0 of die 0
marks that plane bad, and the anchor of page 1 on it stays through the next format. A later rebuild reads that plane,
since firmware gives it only the factory-bad rows. If generations started again at 1, that anchor would outrank the
new drive's first ones and rebuild would load the old drive's checkpoint. With the rule, every anchor on a plane that
rebuild reads is below the new drive's. After a power-on, firmware must therefore start a rebuild before it formats,
even if it expects the rebuild to fail, so that the block learns the highest generation on flash. ``make test
TESTS=review_format_anchor`` formats again with the rows left as the block wrote them, then cuts the power after a
flush, and checks that rebuild loads the new drive's anchor. ``make test TESTS=review_format_after_failed_rebuild``
does the same after a cut and a failed rebuild.

When the pages of the current superblock run out, the other anchor superblock is erased and used from page 0. That
happens only if an anchor has been programmed in the current superblock since it was taken (or it holds the anchor
that rebuild loaded). Otherwise the other superblock still holds the newest valid anchor, so we erase the current
superblock again and start over at its page 0. For example, if the superblock we just switched to fails all its
anchor programs, a cut at any point still finds the anchor written before the switch. A switch erases every good
block of the superblock on every die in use, one die at a time, so that no die keeps pages of an earlier life above
the page the anchor has reached when a failure moves it to that die.

Once the superblock we switched to holds its first anchor, the engine erases every good block of the superblock it
left, in the same anchor step, and only then reports the checkpoint complete. After a rebuild it does the same with
the other superblock after its first anchor, since that one can hold anchors from before the cut. Outside that one
step, only one anchor superblock holds anchors. This matters for format, which erases superblock 0 and then 1, so a
cut between the two erases never finds an older anchor in the second one. A FORMAT written during that step waits
until the step has erased the superblock it left (see `Power loss`_).

The die and plane come from the superblock's bad-block row, which the engine reads from BBT_BASE at the start of each
anchor step. A program or erase that fails sets the failed plane's bit in that row, and the engine writes the row
back to BBT_BASE (one 32-byte write) before the next attempt, which therefore lands on the next good plane of the
die, or on the next die with a good plane. The row then goes into the next checkpoint's bad-block table. For
example, with 2 channels of 2 dies and every plane good, an anchor program that fails at page 5 on die 0 plane 0
makes the next attempt program page 6 on die 0 plane 1.

A superblock whose row has no good plane left on the dies in use raises exception 10 (superblock with no good block,
info the superblock), once, and the engine uses the other anchor superblock only. If the lost superblock held no
anchor of its own since it was taken, the newest valid anchor is in the other one, which the switch then erases, so a
cut between that erase and the next anchor program finds no valid anchor (rebuild failure info 1). With one anchor
superblock left every switch has the same window. If neither superblock has a good plane, the checkpoint ends without
an anchor: CKPT_STATUS.BUSY clears, the completed count, LAST_C and ANCHOR_GEN keep their values, and nothing is
released, because the previous anchor still names the previous checkpoint. Anchor program and erase failures raise
no exception 2 or 3 and are not counted in statistics 24 and 25. Which superblocks are lost is forgotten at format and
when rebuild hands over an anchor, and found again from the rows.

An anchor spare carries no header (``aux`` is zero), because an anchor superblock has no write point. The engine
(``hsw_ckpt_anchor``) uses tag 32 for the anchor program and 33 for the erase, and a small arbiter in front of the
system-op port gives rebuild priority and steers beats by the top tag bit.

After a rebuild, the rebuild unit hands the engine the anchor it found (``anchor_pos_t``: superblock, next page,
generation and ``C``). The next page is one above the highest page of that superblock in which the anchor unit (unit
0 of a plane) on some die reads OK with an ANCHOR spare or reads torn, so a torn or failed page is never programmed
twice. It can equal the page count, and the engine then switches superblocks. LAST_C and ANCHOR_GEN show the loaded
values until the rebuild's own checkpoint completes.

An anchor plane is retired only when a program or erase on it reports a failure. A unit that a power cut tore costs
its page and nothing more: rebuild reads it as torn, and the next page moves past it as above, while its plane stays
good. Giving up a plane for every torn unit would use up the anchor superblocks over enough power cycles. ``make test
TESTS=retire_anchor_cuts`` cuts power during an anchor program in each of 12 power cycles and checks after every
rebuild that the rows of superblocks 0 and 1 hold only their factory-bad planes.

A reported failure stays marked across a power cut only once a later checkpoint has copied its row into the
bad-block table, because the row is written after the current checkpoint's table units. If the cut comes before
that, the rebuild loads a table without the bit and the plane counts as good again. The failed page reads torn, so
the next anchor page is above it in any case. A later anchor may then go to that plane at a higher page, where it
either fails again, and the plane is marked again and the engine moves on to the next good plane at the next page,
or succeeds and is a valid anchor. Either way nothing is lost but a page. ``make test TESTS=power_anchor_fail``
covers this: its first anchor program fails and the cut comes during the next attempt, before any checkpoint has
copied the row.

Superblock table ports
----------------------

The superblock manager keeps, for every superblock, its state, stream, erase count, open sequence and close
sequence. The open sequence is the last sequence number assigned when the grant is issued, and it travels in the
grant (``sb_grant_t.open_seq``) together with the erase count, so the header the allocator writes and the table
agree. The close sequence comes from the close event. The checkpoint reads the table through the dump port, and
rebuild writes it through the load port, which also has superblocks erased (``SbLoadErase``). Only the checkpoint
drives the release port.

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``dump_valid_i``, ``dump_sb_i``
     - read the entry of one superblock, one request per cycle, never stalled
   * - ``dump_rsp_valid_o``, ``dump_rsp_o``
     - the entry (``sb_entry_t``), two cycles after its request, in request order
   * - ``load_valid_i``, ``load_ready_o``, ``load_i``, ``load_place_i``
     - write one entry (``sb_entry_t``) and place the superblock (``sb_load_e``)
   * - ``release_valid_i``, ``release_ready_o``, ``release_sb_i``
     - erase a closed superblock and return it to the free pool

A dump reads the sequences of an entry as zero where they do not apply: the open sequence and the stream outside the
states open, closed, victim and erasing, and the close sequence outside closed, victim and erasing. A superblock that a
release or a rebuild erase has queued reads as erasing from the cycle after the queue takes it, although the manager
marks it erasing only when its erase starts. Otherwise a checkpoint that dumps the table in between would take it as a
candidate again and release it a second time, possibly after it has been reused for data. A superblock at or
above GEO_BLOCKS reads as retired with every other field zero.

The load port takes one entry per cycle while ``load_ready_o`` is high, which is low during a format. Its placement
decides the superblock's next step:

.. list-table::
   :header-rows: 1

   * - ``load_place_i``
     - effect
   * - ``SbLoadKeep``
     - the entry is written as given (a superblock closed with data, or an anchor superblock as reserved)
   * - ``SbLoadFree``
     - the superblock is written as free and joins the pool with the entry's erase count, so it must already be erased
   * - ``SbLoadErase``
     - the superblock is written as closed with the entry's erase count plus one and queued for erase, then returns
       to the pool with that count

A release has its count raised and journaled in the erase barrier (see `Journal`_). It then reads the
superblock's bad-block row, erases its good blocks and returns it to the pool with its count, and it pulses
``sb_freed_o`` like a finished victim. A released superblock must be closed, so rebuild loads a system superblock
as closed with stream system and a close sequence no higher than the highest sequence it found, and the next
checkpoint releases it. Rebuild erases only through ``SbLoadErase``, which raises the count at the load and then
goes the same way without a record. Rebuild must not load the anchor superblocks for
erase. A superblock with valid data goes to the victim selector through the count events, not through these ports.

Bitmap write-back
-----------------

The validity bitmaps are kept in DRAM behind the validity tracker's 64-line write-back cache, and we write dirty lines
back without waiting for their eviction, so the DRAM copy catches up whenever the tracker goes quiet. After 64 cycles
with no commit record and no bitmap chunk request, a walker steps over the cache slots one per cycle and writes every
dirty line back, leaving it cached and clean. A new record or request stops the walk, which picks up where it stopped
after the next 64 quiet cycles. A checkpoint asks for the same walk at once by pulsing ``bm_clean_req_i``. The clean
covers every commit record the tracker has taken up to and including the request cycle, and ``bm_clean_done_o``
pulses for one cycle once those bits, and every bitmap write queued before, have been acknowledged by DRAM. Bit updates
keep priority over the walk, but a clean that has found no free cycle for 16 cycles takes one. A request that arrives
while a clean is running joins it, and one done pulse answers both. The top level holds the request low until the
checkpoint engine drives it.

.. list-table:: Clean port of ``hsw_valid_tracker``
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``bm_clean_req_i``
     - in
     - one-cycle request to write back the bitmap lines dirty at this point
   * - ``bm_clean_done_o``
     - out
     - one-cycle pulse when the requested lines are in DRAM

Power loss
----------

A power cut is a reset with the DRAM contents lost. A die-page program in flight reads back with every unit
UNCORRECTABLE and spare stype 7 (torn). A block whose erase was in flight reads the same on every page until it is
erased again. A read in flight has no effect on flash. Commands not yet completed at the host port are lost.
Every unit of a plane whose program reported PROGRAM_FAIL reads back the same way as a torn one (UNCORRECTABLE,
stype 7), never ERASED and never OK.

After a rebuild every LBA reads the version it had when the last completed FLUSH arrived (or UNMAPPED if trimmed by
then), or the version of a write or trim to it accepted after that. A completed FUA write, or a later version, reads
back. An LBA with no write or trim accepted after the last completed flush reads exactly its flushed version.

A cut during a format has one of two outcomes. Rebuild finds the newest anchor and rebuilds the map exactly as
it was before the format, by the rule above, or it finds no valid anchor, fails with info 1, and firmware formats
again. It never loads an older checkpoint. Two rules give this. Format erases the anchor superblocks first and waits
for them before it erases any other, so while the newest anchor can still be read every other block is as it was.
And when format starts its erases only one anchor superblock holds anchors (see `Anchor`_), so once the newest
anchor is erased no older one is left.

The second rule needs care in the anchor step that switches superblocks, which holds anchors in both from its first
anchor in the new superblock until it has erased the one it left. A FORMAT written in that window waits for the
erase to finish before it stops the ports (step 2 of the format sequence in ``interface.rst``). Otherwise the
datapath reset could cut the erase short. For example, with the newest anchor in page 0 of superblock 0 and older
ones still in superblock 1, a cut after format had erased superblock 0 would let rebuild load the checkpoint of
superblock 1's last anchor. ``make test TESTS=power_format_anchor_switch`` writes FORMAT at that point and cuts the
power as the format's erase of superblock 0 on the anchor's die returns its status, before superblock 1 is erased
there. Rebuild fails with info 1.

System operations
-----------------

Rebuild and the checkpoint engine reach the flash through the scheduler's system-op port, which takes a read, a
program or an erase at an explicit address (``sysop_req_t``, valid/ready) and returns ``sysop_beat_t`` beats. These
ops have a class of their own. On its die a system op waits only for host reads, and it goes ahead of every op of the
op table. The scheduler holds one system op per die, so ``sysop_ready`` is low while the die named by the request
already has one queued or running. An issuer that wants every die busy therefore sends each op to a die it knows to
be free, and rebuild keeps one op in flight on each die.

Unit *k* of an op is its *k*-th set bit of ``unit_mask``, counting from 0 at the lowest. Its data moves between
flash and DRAM at ``dram_base + 4096 * k``.

.. list-table::
   :header-rows: 1

   * - opcode
     - units sent to the die
     - beats returned
   * - READ
     - ``data_ref`` DRAM at ``dram_base + 4096 * k``, or the pad pattern for every unit when ``spare_only`` is set
     - a header beat, then one beat per unit with its result and spare, ``last`` on the final one
   * - PROGRAM
     - ``data_ref`` DRAM at ``dram_base + 4096 * k``, spare as given with ``lba`` increased by *k*
     - a header beat with ``last``
   * - ERASE
     - none, planes from ``plane_mask``
     - a header beat with ``last``

For READ and PROGRAM the planes sent are the planes of ``unit_mask``, and the request's ``plane_mask`` is ignored.
A one-unit program stores its spare unchanged, which is what the anchor needs (``lba`` holds the generation).

The header beat carries the op's result and per-plane results. Every beat also names the die. Beats of one op arrive
in order, while beats of different ops, on other dies, may interleave, so the issuer sorts them by ``tag`` or die. The issuer can hold beats back
with ``sysop_beat_ready``. A beat leaves the scheduler only if ready was high in the cycle before, so one more beat
can still arrive in the cycle after ready falls. Beats held back keep the die's status waiting at its flash-op port.
On the flash-op port a system op uses op id 320 + die.

Rebuild and the checkpoint engine share the port and never issue at the same time. Tags 0 to 31 belong to rebuild
and tags 32 to 63 to the checkpoint, so each takes only the beats of its own tags.

Rebuild
-------

Firmware programs the registers and writes the bad-block table of its factory-bad blocks as for format, and writes
REBUILD_CTRL.START instead of CTRL.FORMAT. The command port
stays closed until rebuild ends. Rebuild runs these steps, with its flash reads spread over every die through the
scheduler's system-op port:

1. Read every page of both anchor superblocks and keep the valid anchor with the highest generation. None found is
   a rebuild failure (info 1).
2. Read the checkpoint record and load its parts into DRAM (map table to MAP_BASE, superblock table image, bad-block
   table to BBT_BASE). Both record copies unreadable or wrong, or a part unit with neither copy read OK, is a rebuild
   failure (info 2).
3. Read the header from page 0 of every block of every superblock.
4. A superblock is replayed when its header's open sequence is at or above ``C``, or when the checkpoint's table
   shows it open, or closed with a close sequence above ``C``. The superblocks of each stream are ordered by walking
   the previous-superblock links back from the one with the highest open sequence. A link ends at ``0xFFF``, at a
   superblock that is not replayed, or at one whose header names another stream or a higher open sequence. Every
   replayed superblock with a header is ordered, so a stream whose links end early is ordered in segments, each
   older than the one found before it.
5. A replayed superblock with a readable footer is read from its footer. Any other is read die by die and plane by
   plane, each up to its own first erased or torn page, and its spares are written into a footer image in DRAM.
6. A merge over the four streams, the system stream contributing the journal's records, applies every record with
   sequence above ``C`` in sequence order: a data entry sets the LBA to its PPA, a trim sets every LBA of its range to
   unmapped, an uncorrectable record sets its LBA to the uncorrectable value.
7. The map cache is cleaned, the bitmaps and valid counters are recomputed from the map table, and each superblock is
   put where it belongs: erased and never opened since (free pool), holding data or needing an erase (closed, with its
   valid count, to the victim selector), system (released at the next checkpoint).
8. The sequence counter continues above the highest sequence seen, and a checkpoint is written.

A rebuild failure raises the rebuild-failure exception with its info, sets REBUILD_STATUS.FAILED, and leaves the block
not ready. Firmware must then format.

REBUILD_CTRL.START checks the geometry, the GC buffer pool and JOURNAL_UNITS as CTRL.FORMAT does, and raises the
configuration exception when they are illegal. A START written while STATUS.READY is 1 is ignored like one written during a format or a
checkpoint, and REBUILD_STATUS keeps its value.
REBUILD_STATUS.BUSY is set from START until the rebuild unit reports done or failed. DONE and FAILED with its info
hold until the next START or FORMAT, and REBUILD_CYCLES holds the count of the last rebuild. READY rises when a
rebuild reports done, which it does after its checkpoint has completed.

How rebuild reads the flash
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The step sequencer (``hsw_rebuild_seq``) runs the steps in order, and ``hsw_rebuild`` ties the units of each step
together and shares the ports among them. Most flash reads come from a die walker (``hsw_rebuild_walk``) that keeps
one system op in flight on every die in use and moves each die through a list of superblocks page by page. When a read
ends, rebuild gives the walker a verdict for that die: go to the next page, drop the rest of this superblock on this
die (its page read back erased), or read some units of the page into DRAM first. The scheduler returns the beats of
one op back to back on its channel, so the verdict is built in one set of registers per channel
(``hsw_rebuild_scan``).

The dies treat any operation on a factory-bad block as an error, so every walk reads a superblock only on the planes
that its row at BBT_BASE leaves good. The walker asks the sequencer for the row of the superblock the dies are at
(one 32-byte DRAM read under an ID of its own, put between the requests of the footer step and the presence bytes),
and a die starts a superblock only once that row is there. The dies move on to the next superblock together, once no
die is left on the current one, and the row of the next superblock is read while they read the current one, so the
DRAM read is mostly hidden. A die with no good plane left in its reads moves on to the next superblock without a
read. Which table the rows come from depends on the step:

.. list-table::
   :header-rows: 1

   * - step
     - rows at BBT_BASE
   * - 1, the anchor walk
     - the factory-bad table that firmware wrote before START
   * - 2, the walk of the checkpoint's system superblocks
     - the factory-bad table, or the checkpoint's rows where the walk has already loaded them
   * - 3, the header walk, and 5, the scans
     - the checkpoint's table, less the planes that its record lists as retired after ``C``

The checkpoint's table with the record's planes taken out is the set of planes bad at ``C``. A plane bad at ``C`` is
never read again. It holds either a factory-bad block, or pages of an earlier life, or pages of this life written
before its failure, whose records are all at or below ``C`` and so already in the loaded map table. A plane retired
after ``C`` is read, because its pages below the failure can hold flushed records newer than ``C``. In step 2 a row
loaded from the checkpoint marks the factory-bad planes too, and a plane it marks beyond those failed before the
bad-block units that hold its row were programmed. The walk reaches a superblock before the units of the superblocks
listed after it, so we expect such a row only for superblocks with no part units on that plane (found by reasoning,
not by a test).

Step 1 reads unit 0 of every plane in every page of both anchor superblocks on every die in use. It does not stop
at an erased page, because a failed anchor program can sit below a newer anchor. The candidate is the unit with the
highest generation (spare ``lba``) that reads OK with an ANCHOR spare. Rebuild then reads that unit into DRAM and
checks its magic and generation. Because every die is scanned, an anchor on a later die (the first die's block bad
on every plane) is still found.

The same reads give the next anchor page. In the superblock of the best anchor we take the highest page in which
unit 0 of some plane on some die reads OK as an anchor or reads torn (UNCORRECTABLE with spare type 7, which is how
a failed program reads back), and the next page is the one above it. Other unreadable units do not count, since a
bad plane can read that way on every page. For example, with the newest anchor in page 0, a failed anchor program in
page 1 and an erased page 2, the next page is 2. If a failed program on another die also sits in page 3, the next
page is 4. When the next page equals the pages per block, no page is left and the checkpoint engine switches to the
other anchor superblock.

A torn anchor unit marks no plane bad. A cut program and a failed one read back alike, so rebuild cannot tell the
two apart, and it leaves both planes good (see `Anchor`_).

Step 2 reads the first checkpoint record copy into DRAM and checks that it reads OK with a CHECKPOINT spare of part 3
and sequence ``C``, that its magic is right, and that its ``C``, generation and LBA_COUNT equal the anchor's and the
register's, with at most 48 superblocks listed. When any of this fails, the second copy is read into the same place
and checked the same way. A copy that passes these checks must also give the channels, dies per channel, blocks per
plane and pages per block that START took, or the rebuild fails with info 3 before any part unit is read. The
second copy is not read then, because it holds the same geometry. Every later step finds its units through the
geometry, so a drive formatted on 48 blocks per plane and started with GEO_BLOCKS 24 reported DONE without the check
and lost 713 of its 4,608 flushed LBAs (``make test TESTS=later_rebuild_geometry_blocks``).
The parts are then found by walking every page of the listed system
superblocks with spare-only reads. In each die-page rebuild takes the first run of consecutive units of one part
with sequence ``C``, the anchor's generation bits and consecutive indices, reads the run with one op into its die's
slot of rebuild scratch (see `Rebuild scratch`_), and reads the rest of the die-page again from the unit after the
run. A die-page of journal and checkpoint units mixed costs a read per run. Such a second read never ends the walk on its die, even when every unit it covers reads
erased, because the first read already found the page programmed. That happens after a program failure, when the
units after the run sit on a plane that was left out of this page. For example, a plane that fails at page 1 of
die 1 is left out of page 2 there, and a run of units 0 to 11 in page 2 is followed by a read of units 12 to 15
that returns only erased units, yet page 3 of die 1 can still hold part units. The parts go to MAP_BASE (map
table), CKPT_BASE (superblock table image) and BBT_BASE (bad-block table), unit *i* of a part at its base + 4096 *i*.

A spare-only read reports the result of the spare's own code and does not decode the data (``interface.rst``,
Flash-operation ports), so a copy can pass the walk and still read UNCORRECTABLE in its data read. The data read
therefore never writes a part in place. Its units land in the die's slot, and only a unit whose data read returns OK
with the checkpoint's spare (part, ``C`` and generation bits) is copied from the slot to its place, in 512-byte
bursts through a 4 KiB buffer. A copy whose data does not read OK stays in the slot, so its place holds what the
other copy wrote, or nothing yet, whichever order the two copies' statuses and DRAM writes come in. When both copies
read OK, both are copied, one unit after the other, and the place ends up holding the whole of one of them. For
example, map unit 5 reads OK from copy 0 on die 1 and UNCORRECTABLE from copy 1 on die 2. Copy 0 goes from die 1's
slot to MAP_BASE + 20,480, and copy 1 is left in die 2's slot. ``make test TESTS="power_gc_uncorr_ckpt_data
power_gc_uncorr_ckpt_data_first"`` make the data of the second or the first copy of every part unit unreadable while
their spares read OK. They do not choose the order in which the two copies' statuses arrive, so both orders rest on
these seeds and on the reasoning above.

A die's slot holds one data read. The die's next data read waits until every unit of the one before has been read
back out of the slot, so a copy never reads a slot that a later read has overwritten. The copies run while the dies
read on, and each copied unit costs 128 word reads and 128 word writes of DRAM on top of its flash read. The buffer
holds eight bursts, so with a DRAM read latency of *L* cycles the copies move at most 128 words every *L* cycles. In
``make test TESTS=power_many_superblocks_large`` (*L* = 150, 36 part units, so 72 units copied) the copies made the
rebuild 13,772 cycles longer, about 190 cycles a unit.

The generation bits keep out the parts of a later checkpoint with the same ``C``. For example, checkpoint 7 completes
while a large trim walks, and checkpoint 8 starts before the trim ends, so both have ``C`` one below the trim's
sequence. Checkpoint 8 programs map unit 0 into a superblock that checkpoint 7 lists, and power is cut before its
anchor. Rebuild loads anchor 7 and skips that unit, whose generation bits are 8 (``make test
TESTS=review_ckpt_same_c``).

Rebuild keeps one presence byte per part index (``hsw_rebuild_presence``), map units first, then the superblock
table units, then the bad-block units. The bytes are zeroed before the walk starts, and every unit copied into place
sets its own byte to 1 once the copy's writes have been issued. After the walk, and after the last copy and byte write
have been answered, all bytes are read back, and a single zero byte fails the rebuild with info 2. Both copies of a
unit set the same byte, so one readable copy is enough, and a unit whose copies are both unreadable leaves its byte at
zero however many other units were read. A copy left by a failed program reads back torn and sets nothing. For
example, with 10 map units, 2 superblock-table units and 2 bad-block units (256 superblocks), bad-block unit 1 has
byte 10 + 2 + 1 = 13. While the copies queue up, rebuild holds the scheduler's beats back as it does for the images.

Step 3 reads page 0, all 16 units, of every superblock on every die in use. The header is taken from any plane whose
four units all read OK with a spare that is not torn or an anchor. It goes into the link RAM, one entry per
superblock (``sb_link_t``), with the stream of that plane's unit 3. Anchor superblocks 0 and 1 get no entry.

Planes and dies can disagree where a plane retired in an earlier life of the superblock, which is never erased again
and keeps that life's page 0, is not marked in the row, so a header can be stale. Of all the headers found for a
superblock we keep the one with the highest open sequence, and its link, stream and erase count with it. Each header
found is compared with the entry already in the link RAM, which is read back one cycle before the write, and it
replaces the entry only when its open sequence is higher. The last write is bypassed, since headers from different
channels can arrive in consecutive cycles.

Step 4 (``hsw_rebuild_order``) streams the superblock table image from CKPT_BASE, one word per superblock, beside
the link RAM, and marks each replayed superblock. A table state of CLOSED or VICTIM counts as closed. Per stream
the replayed superblock with a header and the highest open sequence heads the chain. A superblock opened before any
sequence was taken after ``C`` has open sequence ``C`` and still holds newer records, which is why the replay set
takes open sequences at or above ``C``. A pre-opened superblock can share its open sequence with the one before it,
so of two with the same open sequence the one that links to the other heads the chain. The chain is then followed back
through the previous-superblock links, and each superblock taken gets a forward link (``next_sb``) to its newer
neighbour, so the later steps can walk each stream oldest first. A superblock already on a chain also ends the
chain, which keeps a corrupt loop of links finite.

A link often ends before the oldest replayed superblock of a stream, because GC erases superblocks in the middle of
a stream's history and the next superblock granted after an erased one still names it. For example, host superblocks
6, 7 and 21 opened in that order, 7 has been collected and erased, and 6 still holds data newer than ``C``. The walk
from 21 stops at 7, and 6 would be lost. So once every stream's chain has been followed, we pass over the link RAM
again (one superblock per cycle) and take per stream the replayed superblock with a header, not yet on a chain, with
the highest open sequence. Its segment is followed back the same way, and its newest superblock gets a forward link
to the oldest superblock of the chain so far, because within a stream open sequences do not decrease in grant order.
The passes repeat until one finds nothing, so a stream with *k* segments costs *k* passes of GEO_BLOCKS cycles. The
stream's chain then runs from the oldest segment's oldest superblock to the first segment's head.

Step 5 reads footers (``hsw_rebuild_footer``) and scans (``hsw_rebuild_image``) side by side
(``hsw_rebuild_collect``), and step 6 runs beside them (see `Image areas`_). The footer step picks the superblocks,
oldest first in each stream, and for each read its bad-block word from BBT_BASE (as loaded from the checkpoint), count the good units *G* of a
page row and *T* = pages x *G*, and find the footer die-pages as the allocator placed them. Walking back from the
last die-page in placement order, we stop at the first die-page at which the die-pages walked hold ``F =
ceil(T/256)`` units or more. The footer units are then the first *F* good units from that die-page on, in
placement order, so each footer die-page is read with one data read whose ``unit_mask`` holds its footer units and
whose ``dram_base`` is the image area plus 4096 times the index of its first footer unit (tag 4). Footer unit *k*
therefore lands where staging kept it, at area + 4096 *k*, and the image has exactly the footer's layout. For
example, with 2 channels of 2 dies, every plane good and 4 pages, *G* = 64, *T* = 256 and *F* = 1, so the footer
is unit 0 of page 3 on the last die, and one read of one unit images the whole superblock.

A footer read counts only if every unit of it reads OK with a FOOTER spare whose ``lba`` is the unit's footer index
and whose ``aux`` is the slot count of the loaded bad-block row, *T* less the units of the footer die-pages found
above. Since a footer is programmed after every data die-page of its superblock has completed, such a footer covers
the whole superblock, and its slots are numbered over the planes that the loaded row gives. The slot count catches a
row that lacks a plane the superblock left out when it opened. That happens when an erase fails after the checkpoint
copied the row, because the retirement record is then only in the journal and reaches the row when the merge takes
it, which can be after the footer read. For example, with 2 channels of 2 dies and 4 pages, a superblock opened without plane 1 of die 0 has 224
slots, and the loaded row gives 240, so its footer does not count and the scan reads it. A superblock that is still
open reads ERASED there, and a footer cut by the power loss reads torn or uncorrectable. Both are scanned instead, as
below, and a scan zero-fills the area first, so a failed footer read leaves nothing behind. Footer reads of different
superblocks overlap. We keep one read in flight per die and issue the next one as soon as its die has returned the
last beat of the one before, so when the footers sit on the same die (as they do when no plane is bad) that die reads
them back to back. The footer step reads only the footer, and entries whose void flag is set are dropped by the stream
readers in step 6, because the slot's plane failed and its re-placement carries the record.

The scans do not wait for the footer step to end. They take the superblocks in the order the footer step picked
them, through a queue, and each waits only until every footer read of its own superblock has returned. A superblock whose footer was read whole is passed
over, and any other is scanned at once, while the footer reads of later superblocks go on. The footer reads and the
scan share the system-op port, the link RAM and the DRAM request port. A footer read and a footer row read go ahead
of the scan's requests, except that a DRAM request of the scan that is already shown keeps the port until it is
taken.

The scan (``hsw_rebuild_image``) builds a footer image of every picked superblock whose footer did not read whole.

A scan reads the planes that were good at ``C``, as above, and still checks page 0 of each. Every plane that was good
when the superblock opened carries the superblock's header there, while a plane whose erase failed after ``C`` still
holds the pages of an earlier life, which must not be replayed. For each superblock rebuild takes the header that step
3 kept, zero-fills the image (pages x 16 x dies in use x 16 bytes), and walks every die with spare-only reads of those
planes. A plane ends at the first page where one of its units reads ERASED or has a torn spare, and also at page 0
when a unit's ``aux`` is not its slice of the header or its stream differs. A die stops when all its planes have
ended. Every unit read before its plane ends becomes the entry of its slot, written as a one-beat burst with the
strobes of its half word. The slot of unit *u* of plane *p* on die *d* in page *g* is ``g * G + 16 * (dies in use
before d) + 4 * p + u``, where *G* is 16 times the number of dies in use. Entries have the footer's format: LBA, flags
(bit 0 for a data, journal or checkpoint unit, bit 2 for a pad, the spare type in bits 10:8 and the spare flags in
bits 14:12) and sequence. Slots of a plane that ended stay zero and are skipped by the merge.

For example, plane 2 of die 1 fails its program at page 5 of an open host superblock while a checkpoint runs, after
its ``C``, and the checkpoint copies the row with that plane marked and lists the plane in its record. After a cut,
the scan reads the plane up to page 5, whose units read back torn, and pages 0 to 4 of the plane are replayed. Had
the plane failed before ``C``, its pages would hold nothing newer than ``C`` and the scan would leave it out. A
plane whose erase failed after ``C`` shows an older header on page 0 and ends there.

A plane counts only if all four units of its page 0 carry their slices of the header, which is the whole 64-bit
open sequence (units 0 to 2), the link and the erase count (units 2 and 3). The units arrive in order, so when unit 1,
2 or 3 differs, the units before it have already left their entries. We then write zeros over the plane's four slots
(one 64-byte write at the slot of unit 0) behind those entries, and nothing of the plane is replayed. For example, a
stale plane whose open sequence agrees with the current one in its low 24 bits passes unit 0, fails at unit 1, and
its unit-0 entry is cleared again.

A stale plane would therefore have to show the current header exactly. Within the life that began with the last
format this cannot happen. The sequence counter is 64 bits wide and never wraps, so the open sequences of two lives
of one superblock are equal only when no sequence was assigned between the two grants, and then the erase count
differs, since the superblock was erased in between (unless the count has reached 65,535, where it stays). A plane
retired before the last format (left out of its erases because firmware kept it in the bad-block table) can match
only if that format started from the same SEQ_INIT and the superblock was granted again at the same sequence with
the same link and erase count. No test makes a plane that passes unit 0 and fails a later unit, because that needs
2\ :sup:`24` sequences between the two lives, so the clear has not been exercised.

Rebuild holds the scheduler's beats back while its entry queue is nearly full, so the scan runs on every die at once
without losing an entry when DRAM writes are slow.

Image areas
~~~~~~~~~~~

A footer image is needed only from the moment its superblock is picked until the merge has read it, so rebuild keeps
a fixed set of image areas and reuses them, and a replay set of any size fits. Rebuild scratch holds 16 areas of
16 MiB, four per stream. Area 4\ *s* + *k* of stream *s* (*k* from 0 to 3) sits at REBUILD_BASE + (4\ *s* + *k* +
1) x 2\ :sup:`24`, so REBUILD_BASE needs 272 MiB of DRAM. Each stream uses its four areas as a ring in chain order,
so its *n*-th replayed superblock, counting the oldest as 0, goes into area 4\ *s* + (*n* mod 4).

The footer step picks the next superblock of a stream only while that stream has fewer than four superblocks picked
and not yet read whole by its reader. It takes the streams in turn and passes over a stream with no area free or no
superblock left. The stream reader of step 6 starts on a superblock once its image is built (its footer read whole
or its scan finished) and frees the area after the last word of the image has come back. A reader that waits for
an image offers no record, so the merge waits with it and still applies every record in sequence order.

The areas are split by stream because the merge can wait on any stream. A stream whose reader is ahead can fill only
its own four areas. A stream the merge waits on has read every image in its ring, so each of its areas is either
free, and the footer step picks into it at the stream's next turn, or holds a pick whose footer read or scan is on
its way. Neither step can therefore wait on the other for good.

For example, host superblocks 10 to 19 are replayed, oldest first, with GC superblocks 40 and 41. The footer step
puts host 10 to 13 into areas 0 to 3 and GC 40 and 41 into areas 4 and 5, and then holds host 14 back until the host
reader has read the image of 10. Host 14 then goes into area 0, host 15 into area 1 once 11 has been read, and so
on, while the merge takes host and GC records by sequence as before.

With steps 5 and 6 side by side (``hsw_rebuild_replay``), the footer reads, the scan and the merge share the
system-op port (journal unit reads first, then footer reads, then the die walker), the link RAM (footer step, scan,
stream readers) and the DRAM port, which takes the two steps in turn (``hsw_rebuild_share``). Write data leaves in
the order of the write requests, and read data and write answers are routed by DRAM ID. Rebuild goes on to the clean once every reader has finished, every picked
superblock has its image and the last footer read has returned.

Merge, recount and placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Step 6 (``hsw_rebuild_merge``) runs one reader per stream (``hsw_rebuild_stream``). A reader walks its chain oldest
first, reads each image in 8-word bursts on its own DRAM ID (stream + 1), and gives every entry its PPA with a slot
iterator that steps unit, good plane, die and page in placement order. The good planes are those of the loaded
bad-block word for an image read from a footer, and every plane of the dies in use for a scanned one. It keeps entries
with bit 0 set, spare type DATA and a sequence above ``C``. The system stream's reader keeps JOURNAL entries above
``C`` instead and hands each unit to the journal reader (``hsw_rebuild_journal``), which reads the unit into one of 32
slots of 4 KiB from REBUILD_BASE + 8 KiB with a system op (tag 3), then its 128 records from DRAM. A trim record above
``C`` becomes a SET to unmapped for every LBA of its range, and an uncorrectable record a SET to the uncorrectable
value, all at the record's sequence. A journal unit that does not read OK gives no records.

The merge needs each source in sequence order, but a journal unit that was programmed again after a failure sits
behind up to 31 newer units (see `Journal`_). The journal reader therefore reads up to 32 units ahead, each into a
4 KiB slot of its own, and replays the buffered unit with the lowest spare sequence whenever all 32 slots are full or
the system stream has no unit left. A unit then waits for at most 31 others, so this gives sequence order. When two
readable copies of a unit (the same serial and spare sequence) come one after the other, the second is skipped.
Picking a unit takes 32 cycles, one slot a cycle, against 128 record reads for the unit. ``make test TESTS=review_journal_retry`` fails a
journal die-page on plane 0 and checks that every LBA trimmed and then written reads its write after the cut.

An erase record above ``C`` goes to the same fold. The fold reads the superblock's word of the loaded
superblock-table image (at ``CKPT_BASE``) and writes the larger of the image's count and the record's into bytes 2
and 3, with the strobes of those bytes. Records of one sequence can reach it in either order, because neither the
journal reader nor the segment pass orders units of equal sequence. On an idle drive every erase record takes
``L + 1``, so a system superblock released by one checkpoint, reused and released by the next leaves records 8 and
9 at one sequence. A count only rises between formats, so the larger count is the newer one, and both orders fold
to 9. Placement reads the folded image. An erase record at or below ``C`` is already in the image, because the
manager raises the count in the cycle the record takes its sequence, before the checkpoint takes ``C`` and dumps the
table.

A retirement record above ``C`` (a program failure, or an erase failure with drop page 0) names a plane that the
checkpoint's copy of the bad-block table may still show as good. The journal reader offers it to the merge at its
own sequence like a trim, and when the merge takes it, it goes to the bad-block fold (``hsw_rebuild_retire``) instead
of the map engine. The fold sets bit ``4 * die + plane`` in the superblock's row at BBT_BASE with a read and a write
of the row's word. It takes one record at a time, retirements and erase records alike, and waits for each write to
be answered, so two records of one superblock never race, and it queues up to 8 records before the merge waits for
it. Step 6 ends only after the fold is empty and its last write, of a row or of an erase count, has been answered.
Placement and rebuild's own checkpoint therefore read the folded tables, and a placement read of a superblock's
image word never meets an unanswered fold write of it on another AXI ID.

The scans read their rows while the merge runs, and a scan must still read a plane retired after ``C``, so the
record has to wait for its place in the merge. Its plane's pages below the failure hold records between ``C`` and
the retirement, and the merge reaches the retirement only after their superblock's reader has offered them, which
is after the scan has read the row. For example, a program failure at page 4 of plane 2 of die 0 in superblock 18
leaves flushed records in pages 0 to 3 of that plane. If the fold ran as soon as the journal reader found the
record, the scan of superblock 18 could start later and skip the plane, and those records would be lost.

Once every source that is not finished (host, GC and cold readers, and the journal reader) offers a record, the
lowest sequence goes to the map engine as a SET (``map_set_req_t``) and its source moves on. A trim keeps its place
until its last LBA is sent. The highest sequence among all entries read is kept for step 8.

When the last SET has landed (the map engine's SET idle flag), rebuild cleans the whole LBA range through the CLEAN
port and waits for its done pulse. The checkpoint engine uses the same port, never at the same time, so the top
must give the done pulse only to the one that asked for the clean.

The recount (``hsw_rebuild_count``) then pulses the validity tracker's format input, which zeroes the counter RAM
and drops the bitmap cache, and zero-fills the used rows of every superblock's bitmap in DRAM (pages x 4 words from
the superblock's base). After both, it reads the map table (whose entries DRAM holds inverted) and hands the tracker a
write record (old PPA unmapped, new PPA the entry) for every mapped LBA, taking the tracker's queue credits. The tracker's ``recount_i`` is held
meanwhile. In recount the tracker raises the superblock's count in the counter RAM rather than in an open counter,
and sends no count event. At the top the records share the tracker's commit input with the map engine, which is idle
during rebuild, and the credits go to rebuild while it counts. While the counter RAM is cleared, STATUS shows
FORMAT_BUSY.

Placement (``hsw_rebuild_place``) then takes every superblock below GEO_BLOCKS in order, with its word of the
superblock table image, its link RAM entry and a flag set by the header scan when page 0 read back anything but
ERASED on some die. It loads the superblock table through the load port:

.. list-table::
   :header-rows: 1

   * - superblock
     - loaded as
     - placement
   * - 0 and 1
     - reserved
     - keep
   * - retired in the table image
     - retired
     - keep
   * - with a header, data stream
     - closed, with the header's stream, erase count and open sequence, close sequence the highest sequence seen
     - keep, and a close event to the validity tracker
   * - with a header, system stream
     - closed, as above
     - keep (the next checkpoint releases it)
   * - no header, page 0 not erased (a torn erase or program)
     - closed, with the folded image's erase count
     - erase
   * - no header, page 0 erased
     - free, with the folded image's erase count
     - free

After a rebuild, every superblock that was not torn at the cut has exactly the erase count that its dies have seen
since format. ``make test TESTS=power_erase_counts_exact`` checks this with superblocks erased twice since the
checkpoint, and ``make test TESTS=review_erase_count_rebuilds`` over three cuts with no erase between. A torn
superblock is loaded for erase, and the superblock manager raises its count by one as it writes the entry, so the
wear unit adds it at the loaded count and its erase moves it up one. This erase is not journaled. The rebuild's
checkpoint copies the count, but a cut before that erase completes leaves the superblock torn again, and the next
rebuild adds one more. Its count can therefore run ahead of the dies by one for every such cut. A count of 65,535
stays there.

A close event that arrives while ``recount_i`` is high, for a superblock without an open counter, reads its recounted
count from the counter RAM and sends it on as a closing count event, so the victim selector holds every data
superblock with its count, including those whose count is zero and that now need an erase. The close queue keeps
the recount flag of each event, because placement's last close events leave the queue after ``recount_i`` has
fallen. Every load also adds the superblock to the wear unit's erase-count histogram. The loads come in superblock
order, not by erase count, so the wear unit holds its minimum while rebuild is busy.

Last, the sequence counter is loaded with the higher of the highest sequence seen and ``C_end``, so the next
sequence assigned is above both. In the same cycle the anchor found in step 1 is handed to the checkpoint engine as
``anchor_pos_t``: its superblock, generation and ``C``, and the next anchor page of step 1. The next cycle starts the
checkpoint, and
rebuild is done (REBUILD_STATUS.DONE) when the checkpoint engine reports that checkpoint complete.

A scanned superblock does not recover the void flag of a failed slot. The failed unit's own spare, if it reads
back, becomes an entry, and its re-placement, which has a higher sequence, wins in the merge.

Rebuild scratch
~~~~~~~~~~~~~~~

The anchor unit is read to REBUILD_BASE, the checkpoint record to REBUILD_BASE + 4096 and the journal units to 32
slots of 4 KiB from REBUILD_BASE + 8192 (up to REBUILD_BASE + 139,264). Runs of checkpoint part units are read to one
slot of 64 KiB per die, die *d* at REBUILD_BASE + 4 MiB + 65,536 *d* (up to REBUILD_BASE + 8 MiB). The presence
bytes of the checkpoint parts start at REBUILD_BASE + 8 MiB (up to 4 MiB and 64 bytes for the largest LBA_COUNT).
The 16 image areas follow from REBUILD_BASE + 16 MiB.

Rebuild system-op tags are 0 (walker spare-only read), 1 (walker data read), 2 (a single unit read by the step
itself), 3 (a journal unit read by the merge) and 4 (a footer read).

Failure information
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - info
     - cause
   * - 1
     - no anchor unit reads OK with an ANCHOR spare, or the best one has a wrong magic or generation
   * - 2
     - neither checkpoint record copy reads OK and passes its checks, or neither copy of a part unit was read OK
   * - 3
     - the checkpoint record's geometry differs from GEO_CH_DIE, GEO_BLOCKS or GEO_PAGES

Status of this release
~~~~~~~~~~~~~~~~~~~~~~

Every step is built, and REBUILD_CTRL.START and the checkpoint engine are wired at the top. Footers are read as
described in step 5, beside the scans and the merge. Rebuild still scans one superblock at a time (every die of it in
parallel).

The unit testbench (``make test TESTS=rebuild_unit``) runs a whole rebuild on 2 channels of 2 dies with 8 pages per
block, 64 superblocks, die reads of 20 to 120 cycles, DRAM reads of 40 cycles and a checkpoint model that ends 200
cycles after its start. It checks the loaded parts, the headers, the replay set and chains (a GC stream in two
segments among them), which images came from a footer (one closed superblock with a whole footer and one whose
footer was torn), every image word as it stands when the scan reports the image built, the area each superblock
took in its stream's ring (the GC stream replays 7 superblocks through its 4 areas and the cold stream 5), the SETs (data and journal records) in sequence order, the clean after the last
SET, the recount records and zeroed bitmap rows, every superblock's placement and close event, the anchor handed on,
the sequence loaded and the checkpoint started, against its own model. With the record's geometry or the registers'
changed it expects info 3 and no write to the tables in DRAM, no SET and no placement. At the top level the power-cut tests compare the
valid counters left by the recount with the bitmap popcounts at the end of each rebuild (``verification.rst``, Power
loss).

At the top level REBUILD_CYCLES is printed by every power-cut test (the line ``power: N cuts, REBUILD_CYCLES per
rebuild: ...``). The figures below were taken before checkpoint units were written twice, which adds the reads of the
second copy to step 2. Only ``power_trim_ckpt`` was run again, and it gave 111,314 cycles against 108,473, and
117,958 once part units were copied into place through scratch. On 2 channels of 2 dies with 4 pages per block, with
the footer reads beside the scans, ``make test TESTS=power_trim_ckpt`` (96 superblocks) gave 108,473 cycles and ``make test TESTS=power_skew_footer`` (48
superblocks) 47,545 to 47,739. With the footer reads before the scans they gave 108,760 and 47,308 to 47,796. The gain
is small there because footers and scans together take only about 2,300 cycles of a rebuild in these tests. Most of
the time goes to the merge, the recount and the placement (about 41,000, 20,000 and 15,000 cycles in
``power_trim_ckpt``, seen with a temporary probe of the step changes that is not part of the design). The earlier
figures for ``make test TESTS=power_seq_high`` (48 superblocks, everything since format replayed, 94,582) and ``make
test TESTS=power_format_cut`` (16 superblocks of 8 pages, 27,343 and 30,584) were not measured again. These figures
predate the reused image areas.

With the image areas reused and the merge beside the footer reads, rebuild time grows with the superblocks replayed.
On 2 channels of 2 dies with 4 pages per block, sequential writes and no checkpoint since format, the three sizes of
``power_many_superblocks`` gave:

.. list-table::
   :header-rows: 1

   * - test
     - blocks
     - superblocks replayed
     - REBUILD_CYCLES
   * - ``power_many_superblocks_small``
     - 48
     - 25
     - 80,378
   * - ``power_many_superblocks``
     - 96
     - 67
     - 171,875
   * - ``power_many_superblocks_large``
     - 160
     - 129
     - 299,102

That is about 2,100 cycles per superblock of 256 units on top of about 28,000. The figures include the copies of the
checkpoint part units, whose number grows with the geometry too (10, 20 and 36 units, each copied twice). In the unit testbench the whole
rebuild went from about 51,400 to 42,000 cycles when the merge started beside the footer reads and scans.

Reading only good planes costs the dies a wait at the start of every superblock of a walk. ``make test
TESTS=retire_footer_cut`` (48 superblocks, two cuts) gave REBUILD_CYCLES of 63,921 and 88,194 before the change,
74,433 and 101,452 with the row of each superblock read only when the dies reached it, and 68,006 and 93,152 with
the next row read ahead. The rest of the cost is the wait for the slowest die at each superblock of the header walk,
and one row read before each scanned superblock.

Registers
---------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - contents
   * - 0x080
     - CKPT_CTRL
     - RW
     - bit 0 REQUEST (write 1, reads back 0, dropped while STATUS.READY is 0), bit 1 PERIODIC enable
   * - 0x084
     - CKPT_INTERVAL
     - RW
     - host write units between checkpoints, 0 for none
   * - 0x088
     - CKPT_STATUS
     - RO
     - bit 0 BUSY, bits 31:16 checkpoints completed (wraps)
   * - 0x08C
     - REBUILD_CTRL
     - RW
     - bit 0 START (write 1, reads back 0)
   * - 0x090
     - REBUILD_STATUS
     - RO
     - bit 0 BUSY, bit 1 DONE, bit 2 FAILED, bits 11:8 failure info
   * - 0x094
     - REBUILD_CYCLES
     - RO
     - clock cycles of the last rebuild, from START to the end of its checkpoint
   * - 0x098, 0x09C
     - FOOTER_BASE
     - RW
     - DRAM base of footer staging (low, high)
   * - 0x0A0, 0x0A4
     - JOURNAL_BASE
     - RW
     - DRAM base of the journal ring
   * - 0x0A8, 0x0AC
     - CKPT_BASE
     - RW
     - DRAM base of checkpoint staging (superblock table image, record, anchor)
   * - 0x0B0
     - JOURNAL_UNITS
     - RW
     - units in the journal ring (resets to 32, 0 refused)
   * - 0x0B4, 0x0B8
     - LAST_C
     - RO
     - ``C`` of the last completed checkpoint
   * - 0x0BC
     - ANCHOR_GEN
     - RO
     - generation of the last anchor written or loaded
   * - 0x070, 0x074
     - REBUILD_BASE
     - RW
     - DRAM base of rebuild scratch (footer images)
   * - 0x078, 0x07C
     - SEQ_INIT
     - RW
     - first sequence number after format. FORMAT refuses a value at or above 2\ :sup:`63`, so the sequence never
       wraps to 0, which stands for none

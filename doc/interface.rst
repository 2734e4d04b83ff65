Hacksaw-FTL interface specification
===================================

Hacksaw-FTL maps 4 KiB logical units (LBAs) to physical units on NAND. It sits between an NVMe front end, a DRAM
controller, eight flash channel controllers and the firmware. The front end sends commands that name buffers rather
than carry data, and the channel controllers move the data between those buffers and the dies. The block decides
where every unit goes, keeps the map in DRAM behind an on-chip cache, and reclaims space by garbage collection.

This document describes what is seen at the ports and registers of ``hsw_ftl_top``. The types named here are the
packed structs and enums of ``hsw_pkg`` (``rtl/common/hsw_pkg.sv``), which is part of this specification.

Clock, reset and parameters
---------------------------

The block has one clock, ``clk_i`` (450 MHz target), and one asynchronous active-low reset, ``rst_ni``, released
synchronously by the integrator. There is a single reset domain. A FORMAT also resets the datapath from a register
inside the block (see `Formatting again`_), which is not seen at the ports.

While ``rst_ni`` is low every ready and valid output is low, so no port accepts or offers a transfer. A reset in
mid-traffic aborts every command, drops the contents of the map cache and the on-chip tables, and is handled like a
power cut. The integrator must reset the AXI slave side and every channel controller with ``rst_ni``, as AXI asks of
a master and a slave in one reset domain. The block keeps no record of what it had outstanding, so an R beat, a B
response or a flash status that answers a request from before the reset would be taken as the answer to a new one. Work accepted before the reset is lost unless it was durable (see `Durability and power loss`_). After a
reset the APB port accepts an access in the first cycle, and the block waits for firmware to format it or to start a
rebuild from flash (REBUILD_CTRL, see ``durability.rst``).

.. list-table:: Build parameters
   :header-rows: 1

   * - parameter
     - default
     - effect
   * - ``HotColdEn``
     - 1
     - relocated data from GC-stream superblocks goes to a separate cold write point
   * - ``WearLevelEn``
     - 1
     - static wear leveling (``hsw_wear``), removed when 0
   * - ``RefreshEn``
     - 1
     - read-disturb refresh (``hsw_refresh``), removed when 0

Geometry and addresses
----------------------

The block is built for 8 channels of 8 dies with 4 planes each. A NAND page holds four units, and the four planes of
a die are programmed and read together as one die-page of 16 units. The channels and dies in use, the blocks per plane
and the pages per block are registers, so tests and small drives can run a reduced geometry.

A physical address (PPA) is 32 bits, ``{block[11:0], page[9:0], die[5:0], plane[1:0], unit[1:0]}``, where die is
``{die_in_channel[2:0], channel[2:0]}``. A superblock is block *b* of every plane in use, so its number is the block
field. The low 20 bits are the offset inside a superblock. Units are placed in increasing offset order, skipping
channels and dies not in use and bad planes, so consecutive die-pages of a stream change channel first.

Two map values are reserved: ``0xFFFF_FFFF`` is unmapped and ``0xFFFF_FFFE`` is uncorrectable. Both fall in
superblock 4,095, which never holds data. Superblocks 0 and 1 hold anchor records and never hold data either, so they
are not counted in FREE_COUNT.

The last die-pages of each superblock in placement order are set aside for its footer (physical-to-logical entries).
The footer holds ``ceil(units/256)`` units rounded up to whole die-pages and is not counted as data capacity. It is
programmed from footer staging in DRAM at ``FOOTER_BASE`` (256 MiB) when the superblock's data is programmed.

Capacity and over-provisioning
------------------------------

Firmware sets the number of LBAs the drive exports (LBA_COUNT). The block does not check it against the geometry, but
GC can only free space if the host data fits in the superblocks that can hold it, with room to spare. We define the
capacity as the data units of every superblock less those of the superblocks that never hold host data or that the
block keeps from it:

- superblocks 0 and 1 (anchor records) and superblock 4,095 where the geometry has it,
- the open and the pre-opened superblock of every write point, that is host, GC, cold (with ``HotColdEn``) and the
  system stream,
- the WM_RESERVE superblocks of the reserve,
- the headroom of two superblocks above the reserve, because the host and the system stream are granted a new
  superblock only while the pool holds more than WM_RESERVE + 2,
- CKPT_SB + 1 closed system-stream superblocks, because they go back to the pool only through a checkpoint and that
  many may wait before the watermark controller requests one.

With *S* the data units of a superblock without bad planes and *W* the number of write points (4 with ``HotColdEn``,
3 without), the capacity is the sum of the data units of the superblocks with data capacity, less
``(2W + WM_RESERVE + 2 + CKPT_SB + 1) x S``. CKPT_SB is taken from its rule in `Garbage collection and throttle`_
with LBA_COUNT set to the capacity without the ``CKPT_SB + 1`` term. No LBA_COUNT within the capacity is larger, and
CKPT_SB grows with LBA_COUNT, so this is an upper bound. An over-provisioning of *OP* percent means ``LBA_COUNT =
floor(capacity x (100 - OP) / 100)``. The over-provisioned part holds the free pool down to its watermarks and the
invalid units in closed superblocks.

For example, 2 channels of 2 dies with 48 blocks of 4 pages give superblocks of 256 units, of which one die-page of
16 is the footer, so *S* is 240. Superblocks 2 to 47 hold 11,040 data units. With ``HotColdEn`` and WM_RESERVE at
1, the write points, the reserve and the headroom take 11 superblocks, which leaves 8,400 units. For that LBA_COUNT
CKPT_SB is ``ceil((2 x (9 + 2 x 1) + 64) / 240) = 1``, so 13 superblocks are held back in all. The capacity is 7,920
units, and 28% OP exports 5,702 LBAs. At full size the held-back superblocks are a fraction of a percent of the
drive, but on the small geometries of the tests they are more than a quarter of it. A drive whose LBA_COUNT passes
the capacity can fill every closed superblock with valid data, and GC then finds no victim that frees space.

A geometry can have no capacity at a given WM_RESERVE, and then every LBA_COUNT passes it. No over-provisioning makes
such a drive safe to fill, so the host must keep the data it writes well below what the free pool can spare. For
example, 2 channels of 2 dies with 16 blocks of 16 pages have 14 superblocks with data capacity, and with
``HotColdEn`` and WM_RESERVE at 2 all 14 are held back. At WM_RESERVE 1 the same geometry has a capacity of one
superblock.

With *M* the capacity in superblocks and the data at LBA_COUNT, GC can pack the data so that at least
``WM_RESERVE + 2 + floor(M x OP / 100)`` superblocks are free, once no more than CKPT_SB + 1 closed system-stream
superblocks wait. The urgent watermarks are capped at what the packed data leaves (see `Garbage collection and
throttle`_) and never fall below WM_RESERVE + 1 and WM_RESERVE + 2, so packed data lets urgent mode end. GC cannot
always pack the data, though, because a superblock in the bucket of a full superblock is never an ordinary victim.
For example, one die of 24 blocks of 4 pages with WM_RESERVE 2 has CKPT_SB 2 and M = 7, and at 28% OP (241 LBAs) its
data fills 6 superblocks, which leaves 5 free.

Host command port
-----------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - description
   * - ``hcmd_valid_i``, ``hcmd_ready_o``
     - in, out
     - valid/ready handshake. Ready is low in reset and while the block is not ready (STATUS.READY and CTRL.ENABLE)
   * - ``hcmd_i``
     - in
     - ``host_cmd_t``: opcode (READ, WRITE, TRIM, FLUSH), fua, tag, lba, count (TRIM only), buf_handle
   * - ``hcmd_wr_credit_o``
     - out
     - one-cycle pulse granting one write credit

Reads and writes cover one 4 KiB unit. A TRIM covers ``count`` units from ``lba``. A WRITE with ``fua`` set is a
forced-unit-access write. The tag is the front end's name for the command and is returned in its completion. Tags of
commands in flight must differ.

Write credits keep writes that wait for garbage collection from filling the command table. The front end starts with
no credits after reset. It may send a WRITE only while it holds a credit, and sending it consumes the credit. READ,
TRIM and FLUSH need none. The block never has more than 56 write credits outstanding (granted and not yet completed),
so eight of the 64 command-table entries are always left for other commands. While GC is idle credits are granted
as fast as writes complete. While GC runs, and in urgent mode, the watermark controller meters them (see `Garbage
collection and throttle`_). A WRITE sent without a credit completes INVALID.

A command whose LBA is at or beyond LBA_COUNT, and a TRIM with count 0 or with ``lba + count`` beyond LBA_COUNT,
completes INVALID without touching the map.

Host completion port
--------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - description
   * - ``hcpl_valid_o``, ``hcpl_ready_i``
     - out, in
     - valid/ready handshake, any backpressure allowed
   * - ``hcpl_o``
     - out
     - ``host_cpl_t``: kind (CMD_DONE, BUF_RELEASE), tag, status, buf_handle

Every command gets exactly one CMD_DONE. Completions of different commands may leave in any order. When both a
CMD_DONE and a BUF_RELEASE are waiting, they alternate.

.. list-table:: Completion status
   :header-rows: 1

   * - status
     - meaning
   * - OK
     - the command completed. For a READ the data is in the command's buffer
   * - UNMAPPED
     - a READ of an LBA that was never written or was trimmed. No data is moved
   * - BUFFER_HIT
     - a READ whose data is still in a buffer inside the drive. ``buf_handle`` names that buffer (a host write buffer
       or a GC buffer) and the front end copies the unit from it
   * - UNCORRECTABLE
     - a READ whose data could not be corrected, or an LBA marked uncorrectable by GC
   * - INVALID
     - LBA out of range, or a WRITE without a credit

A BUF_RELEASE hands a write buffer back to the front end after the die-page holding its data has been programmed.
Its tag is 0 and its status OK. There is exactly one BUF_RELEASE for every handle of a WRITE that completed OK. A
WRITE that completes INVALID gets no BUF_RELEASE, and its buffer is the front end's again at that CMD_DONE. The front
end must not reuse a write buffer before its release.

Copy-done port
--------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - description
   * - ``hcopy_valid_i``, ``hcopy_ready_o``
     - in, out
     - valid/ready handshake
   * - ``hcopy_tag_i``
     - in
     - tag of a READ that completed BUFFER_HIT

For every CMD_DONE with status BUFFER_HIT the front end sends exactly one copy-done with the read's tag once it has
finished copying the named buffer. The buffer stays pinned until then. No BUF_RELEASE of that host handle leaves, and
no GC buffer is refilled, before the copy-done arrives. A tag answered BUFFER_HIT is not reused until its copy-done
has been sent. GC buffers are recycled inside the block, so without this handshake a slow copy could read another
LBA's data. A copy-done whose tag names no READ waiting for one, such as a copy-done owed from before a reset, is
taken and changes nothing.

AXI4 master
-----------

The DRAM port is an AXI4 master with 256-bit data, 40-bit addresses and 8-bit IDs. Every burst is INCR with 32-byte
beats. The signals are ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*`` and ``axi_r*`` with the payload structs
``axi_ax_t``, ``axi_w_t``, ``axi_b_t`` and ``axi_r_t``. All five channels may be back-pressured by the slave, except
that ``axi_bready_o`` and ``axi_rready_o`` are always high outside reset. Responses with different IDs may return in
any order. The ID's top three bits name the internal client.

DRAM holds three tables at bases given by registers.

.. list-table:: DRAM tables
   :header-rows: 1

   * - table
     - address of an element
     - contents
   * - map table
     - ``MAP_BASE + lba * 4``
     - one 32-bit entry per LBA, stored inverted, so all-zero DRAM reads as unmapped
   * - validity bitmap
     - ``BITMAP_BASE + sb * 128 KiB + offset / 8``
     - one bit per PPA offset, 1 when the unit holds valid data. Bit *n* of the beat at byte address *A* is offset
       ``(A - sb_base) * 8 + n``
   * - bad-block table
     - ``BBT_BASE + sb * 32``
     - 256 bits per superblock, bit ``die * 4 + plane`` set when that block is bad

Firmware writes the bad-block table of its factory-bad blocks before format, and again before REBUILD_CTRL.START,
because rebuild reads the anchor superblocks only on the planes it leaves good. The block sets a row's bit when an
erase or a program on that plane fails (see `Program failures`_), and outside format it also journals a retirement
record for each failed plane, so rebuild knows the block is bad in the superblock's later lives. While a FORMAT that
moves BBT_BASE drains, the rows the block writes go to both bases (see `Formatting again`_). A superblock whose
erase leaves it no good block on the channels and dies in use is marked retired in the superblock table and never
goes back to the free pool.
An erase that fails during format raises exception 3, counts in statistic 25 and gets its row, like any other.

Flash-operation ports
---------------------

There is one port per channel, each a request channel and a status channel.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - description
   * - ``fop_req_valid_o[c]``, ``fop_req_ready_i[c]``
     - out, in
     - request beats of channel *c*
   * - ``fop_req_o[c]``
     - out
     - ``fop_req_beat_t``: last, data
   * - ``fop_sts_valid_i[c]``, ``fop_sts_ready_o[c]``
     - in, out
     - status beats of channel *c*
   * - ``fop_sts_i[c]``
     - in
     - ``fop_sts_beat_t``: last, data

A request is a header beat (``fop_hdr_t`` in the low bits of ``data``) followed, for READ and PROGRAM, by one beat
(``fop_unit_t``) per set bit of ``unit_mask``, lowest unit index first. Unit index *i* is plane ``i / 4``, unit
``i % 4``. ERASE has only the header, which then carries ``last``. ``plane_mask`` is the set of planes that have a
unit in ``unit_mask`` (for ERASE, the planes to erase). ``die`` is the full six-bit die number and its channel bits
equal the port index.

For READ a unit beat gives the destination in ``data_ref``. For PROGRAM it gives the source and the spare to store.
``data_ref`` is a host buffer handle, a GC buffer handle, a DRAM address or the pad pattern. The channel controller
moves the data. A READ unit whose ``data_ref`` is the pad pattern returns only its spare in the status, and its data
goes nowhere. A READ unit with a DRAM ``data_ref`` must be written to DRAM before its status beat is sent. The spare of a programmed unit carries ``{type, stream, flags, aux, lba, seq}`` (``spare_t``).

The beats are packed as below, bit 0 the least significant. ``last`` is bit 170 of a request beat and bit 131 of a
status beat, and a header sits in the low bits of ``data`` with the bits above it 0.

.. list-table:: Request header (``fop_hdr_t``, 60 bits)
   :header-rows: 1

   * - bits
     - field
     - values
   * - 59:51
     - op_id
     - 0 to 383 (see below)
   * - 50:49
     - opcode
     - READ 0, PROGRAM 1, ERASE 2
   * - 48:43
     - die
     - ``{die_in_channel, channel}``
   * - 42:39
     - plane_mask
     - bit *p* for plane *p*
   * - 38:27
     - block
     -
   * - 26:17
     - page
     -
   * - 16:1
     - unit_mask
     - bit *i* for unit index *i*
   * - 0
     - suspend_ok
     - 1 on a READ that may suspend an ERASE

.. list-table:: Request unit beat (``fop_unit_t``, 170 bits)
   :header-rows: 1

   * - bits
     - field
     - values
   * - 169:168
     - data_ref kind
     - host buffer 0, GC buffer 1, DRAM 2, pad pattern 3
   * - 167:128
     - data_ref address
     - the buffer handle in the low 32 bits (host, GC), the DRAM byte address (DRAM), or 0 (pad)
   * - 127:0
     - spare
     - ``spare_t``, below

.. list-table:: Spare (``spare_t``, 128 bits)
   :header-rows: 1

   * - bits
     - field
     - values
   * - 127:125
     - type
     - DATA 0, PAD 1, FOOTER 2, JOURNAL 3, CHECKPOINT 4, ANCHOR 5, TORN 7
   * - 124:123
     - stream
     - host 0, GC 1, cold 2, system 3
   * - 122:120
     - flags
     - ``durability.rst``, Spares
   * - 119:96
     - aux
     - ``durability.rst``, Spares
   * - 95:64
     - lba
     -
   * - 63:0
     - seq
     -

.. list-table:: Status header (``fop_sts_hdr_t``, 24 bits) and status unit beat (``fop_sts_unit_t``, 131 bits)
   :header-rows: 1

   * - beat
     - bits
     - field
   * - header
     - 23:15
     - op_id
   * - header
     - 14:12
     - result
   * - header
     - 3p + 2 : 3p
     - result of plane *p*
   * - unit
     - 130:128
     - result
   * - unit
     - 127:0
     - stored spare

A result is OK 0, PROGRAM_FAIL 1, ERASE_FAIL 2, UNCORRECTABLE 3 or ERASED 4. A program fails on every plane whose
result is not OK when the header's result is not OK either. An erase fails only on a plane whose result is
ERASE_FAIL, so a channel controller that reports a failed erase with any other code loses the failure.

A status is a header beat (``fop_sts_hdr_t``: op_id, result, one result per plane) followed, for READ only, by one
beat per requested unit in the same order, with the unit's result (OK, UNCORRECTABLE or ERASED) and its stored spare.
The spare area has its own code, so a unit whose data is UNCORRECTABLE still returns its spare. A unit read with the
pad pattern reports the result of the spare's code alone, because its data is not decoded, so it can read OK there
and UNCORRECTABLE when its data is read. The block may hold
``fop_sts_ready_o`` low.

The block keeps at most one operation outstanding per die, from the request's acceptance to the last beat of its
status. The only
exception is a READ with ``suspend_ok`` set, which may be sent to a die whose outstanding operation is an ERASE. The
channel controller then suspends the erase and resumes it by itself after the read, so the erase still ends with
its one status and the block never sends a resume. Statuses of different dies on one channel may return in any order, tied
to their requests by ``op_id``. Op ids 0 to 255 name entries of the block's operation table, 256 + die names the
host read of that die and 320 + die names the system operation (rebuild or anchor) of that die. Pages of a block are programmed in increasing order on every plane.

APB4 slave and interrupt
------------------------

The APB4 slave has a 12-bit address and 32-bit data (``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``,
``pwdata_i``, ``pstrb_i``, ``pprot_i``, ``pready_o``, ``prdata_o``, ``pslverr_o``). It has no wait states. An access to
an unmapped or unaligned address answers PSLVERR and reads 0. ``pprot_i`` is ignored. Writes to read-only registers
are ignored. ``irq_o`` is high while the exception queue is not empty.

.. list-table:: Registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4853_5701
     - block identity and version 1
   * - 0x004
     - BUILD
     - RO
     - build
     - bit 0 HotColdEn, bit 1 WearLevelEn, bit 2 RefreshEn
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE, bit 1 FORMAT (write 1 to start, reads 0), bit 2 REBUILD and bit 3 CHECKPOINT (reserved, read 0),
       bit 4 COST_BENEFIT (victim choice, 0 greedy)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 READY, bit 1 FORMAT_BUSY, bit 2 GC_ACTIVE, bit 3 GC_URGENT, bit 4 THROTTLE (host writes need credits,
       only while READY and CTRL.ENABLE are 1)
   * - 0x010
     - GEO_CH_DIE
     - RW
     - 0x88
     - [3:0] channels in use (1 to 8), [7:4] dies per channel (1 to 8)
   * - 0x014
     - GEO_BLOCKS
     - RW
     - 0x1000
     - [12:0] blocks per plane (2 to 4,096, and above the smallest drive of `Power-on sequence`_)
   * - 0x018
     - GEO_PAGES
     - RW
     - 0x400
     - [10:0] pages per block (4 to 1,024)
   * - 0x01C
     - LBA_COUNT
     - RW
     - 0
     - number of LBAs exported
   * - 0x020, 0x024
     - MAP_BASE_LO, _HI
     - RW
     - 0
     - map table base, 40 bits, 64-byte aligned
   * - 0x028, 0x02C
     - BITMAP_BASE_LO, _HI
     - RW
     - 0
     - bitmap base, 40 bits
   * - 0x030, 0x034
     - BBT_BASE_LO, _HI
     - RW
     - 0
     - bad-block table base, 40 bits
   * - 0x038
     - GC_BUF_BASE
     - RW
     - 0
     - first GC buffer handle
   * - 0x03C
     - GC_BUF_COUNT
     - RW
     - 128
     - [8:0] GC buffer handles in the pool (16 to 511)
   * - 0x040
     - WM_START
     - RW
     - 0x000C_0008
     - [12:0] start_on floor, [28:16] start_off floor, in free superblocks
   * - 0x044
     - WM_URGENT
     - RW
     - 0x0006_0004
     - [12:0] urgent_on floor, [28:16] urgent_off floor
   * - 0x048
     - WM_RESERVE
     - RW
     - 2
     - [12:0] free superblocks kept for failure handling
   * - 0x04C
     - FREE_COUNT
     - RO
     - 0
     - [12:0] free superblocks, [28:16] lowest value since format, at most [12:0] in every read
   * - 0x050, 0x054
     - SEQ_LO, _HI
     - RO
     - 0
     - last assigned sequence number
   * - 0x058, 0x05C
     - HOST_DURABLE_LO, _HI
     - RO
     - 0
     - host durability watermark
   * - 0x060
     - EXC_STATUS
     - RO
     - 0
     - [7:0] entries in the exception queue, [23:16] exceptions dropped (saturates at 255), bit 31 overflow. The
       last two hold until the next EXC_POP
   * - 0x064
     - EXC_DATA
     - RO
     - 0
     - head entry, [31:28] code, [27:0] info, 0 when empty
   * - 0x068
     - EXC_POP
     - WO
     - none
     - any write pops the head entry and clears the dropped count and overflow
   * - 0x0C0
     - WM_RAW_UNITS
     - RW
     - 0
     - raw capacity in units (*R*)
   * - 0x0C4
     - WM_RAW_RECIP
     - RW
     - 0
     - [23:0] RECIP, [29:24] SHIFT, with RECIP = round(2^(16 + SHIFT) / R)
   * - 0x0C8
     - WM_SPAN
     - RW
     - 0x1212_1002
     - [7:0] START_MIN, [15:8] START_MAX, [19:16] STOP_MIN, [23:20] URGENT_HYST, [27:24] GC_ROOM, [31:28] SYS_ROOM
   * - 0x0CC
     - WM_GAIN
     - RW
     - 0x0004_0000
     - [15:0] START_GAIN, [31:16] STOP_GAIN, in superblocks
   * - 0x0D0
     - WM_METER
     - RW
     - 0x3301_0000
     - [12:0] SB_TOTAL superblocks, [20:16] CKPT_SB, [27:24] EWMA_SHIFT, [31:28] KP_SHIFT
   * - 0x0D4
     - WM_STATE
     - RO
     - 0
     - [15:0] effective OP, [31:16] victim valid ratio, both Q0.16
   * - 0x0D8
     - WM_START_CUR
     - RO
     - 0
     - [12:0] start_on, [28:16] start_off in use
   * - 0x0DC
     - WM_URGENT_CUR
     - RO
     - 0
     - [12:0] urgent_on, [28:16] urgent_off in use
   * - 0x070, 0x074
     - REBUILD_BASE_LO, _HI
     - RW
     - 0
     - DRAM base of rebuild scratch (272 MiB whatever the number of superblocks replayed), 40 bits, 4 KiB aligned
   * - 0x078, 0x07C
     - SEQ_INIT_LO, _HI
     - RW
     - 0
     - first sequence number after format, below 2^63
   * - 0x080
     - CKPT_CTRL
     - RW
     - 0
     - bit 0 REQUEST (write 1 to start a checkpoint, reads 0, dropped while STATUS.READY is 0), bit 1 PERIODIC
   * - 0x084
     - CKPT_INTERVAL
     - RW
     - 0
     - host write units between periodic checkpoints, 0 for none
   * - 0x088
     - CKPT_STATUS
     - RO
     - 0
     - bit 0 BUSY, [31:16] checkpoints completed (wraps)
   * - 0x08C
     - REBUILD_CTRL
     - RW
     - 0
     - bit 0 START (write 1 to start rebuild, reads 0, ignored while STATUS.READY is 1 and while a format, a rebuild
       or a checkpoint runs)
   * - 0x090
     - REBUILD_STATUS
     - RO
     - 0
     - bit 0 BUSY, bit 1 DONE, bit 2 FAILED, [11:8] failure info
   * - 0x094
     - REBUILD_CYCLES
     - RO
     - 0
     - clock cycles of the last rebuild, from START to the end of its checkpoint
   * - 0x098, 0x09C
     - FOOTER_BASE_LO, _HI
     - RW
     - 0
     - DRAM base of footer staging, 40 bits, 4 KiB aligned
   * - 0x0A0, 0x0A4
     - JOURNAL_BASE_LO, _HI
     - RW
     - 0
     - DRAM base of the journal ring, 40 bits
   * - 0x0A8, 0x0AC
     - CKPT_BASE_LO, _HI
     - RW
     - 0
     - DRAM base of checkpoint staging, 40 bits
   * - 0x0B0
     - JOURNAL_UNITS
     - RW
     - 32
     - units in the journal ring, 1 or more
   * - 0x0B4, 0x0B8
     - LAST_C_LO, _HI
     - RO
     - 0
     - ``C`` of the last completed checkpoint, or of the anchor loaded by rebuild
   * - 0x0BC
     - ANCHOR_GEN
     - RO
     - 0
     - generation of the last anchor written or loaded
   * - 0x0E0
     - WEAR_CTRL
     - RW
     - 0x0400
     - [5:0] WEAR_SPREAD (erase-count spread that forces a wear victim, 0 off), [15:8] FORCE_GAP (ordinary
       victims between two forced ones)
   * - 0x0E4
     - REFRESH_READS
     - RW
     - 0
     - [23:0] reads of a superblock that force a refresh victim, 0 off
   * - 0x0E8
     - ERASE_COUNT
     - RO
     - 0
     - [15:0] lowest and [31:16] highest erase count of the superblocks in use, anchors left out
   * - 0x100 + 8i
     - STAT_i_LO
     - RO
     - 0
     - statistics counter *i* (0 to 31), bits [31:0]. Reading it latches the high half
   * - 0x104 + 8i
     - STAT_i_HI
     - RO
     - 0
     - bits [63:32] latched by the last read of STAT_i_LO

WEAR_SPREAD reads 0 and ignores writes in a build without ``WearLevelEn``, and REFRESH_READS does the same without
``RefreshEn``. ERASE_COUNT reads 0 without ``WearLevelEn``. Offsets 0x0EC to 0x0FC and 0x200 to 0x2FF are reserved
and answer PSLVERR.

.. list-table:: Statistics counters
   :header-rows: 1

   * - i
     - counts
   * - 0, 1, 2, 3
     - host writes, host reads, trims, flushes accepted
   * - 4
     - reads answered BUFFER_HIT
   * - 5, 6
     - map cache hits and misses
   * - 7, 8
     - relocations landed and discarded
   * - 9, 10, 11
     - host, GC and pad units programmed
   * - 12, 13
     - superblock erases, format's erases of every superblock included, and victims picked
   * - 14
     - uncorrectable host reads
   * - 15
     - cycles in which a write credit was withheld by the throttle
   * - 16, 17, 18
     - cold-stream, system-stream and footer units programmed (all three read 0 in this release)
   * - 19, 20, 21, 22
     - victims picked by greedy choice, by cost-benefit, for wear leveling and for refresh
   * - 23
     - planes retired after a program failure
   * - 24, 25
     - program and erase operations that failed
   * - 26
     - DRAM error responses
   * - 27
     - uncorrectable units met by GC
   * - 28 to 31
     - reserved, read 0

Host writes, reads, trims and flushes are counted when the command is accepted. Counter 4 counts a read answered
BUFFER_HIT when the staging lookup that follows the map's answer finds the unit. Units programmed are counted when
their program completes, on the planes that took it and reported no failure. A unit is counted 6 cycles after the
block takes its program's status, or later when statuses of several channels arrive together, so units of a program
whose status came in the last cycles before a FORMAT write can count after the restart. The stripe builder counts
cold-stream units with the GC units, so counter 16 stays 0. Counter 11 counts the pads of the die-pages of every
stream, the system stream included, and not those of footer die-pages. The units of the system stream and of footers
are not counted otherwise, so counters 17 and 18 are tied to 0. Victims by reason add up to counter 13. Counter 12
does not count the checkpoint engine's erases of the anchor superblocks after format.

The throttle counter counts cycles in which READY and ENABLE are both 1 and the front end holds no write credit. A
credit is held from the cycle of its ``hcmd_wr_credit_o`` pulse through the cycle in which the WRITE that spends it is
accepted, so a cycle with a credit pulse is never counted.

Each counter is 64 bits wide and counts from reset or from the last FORMAT write. A command accepted in the access
phase of the FORMAT write counts before the restart. A read of the low word latches the high word of the same cycle,
so software reads low then high and gets one coherent value even when a carry passes between the two reads.

The exception queue holds 16 entries. Exceptions that fire in the same cycle enter in a fixed order. When the queue
is full a new exception is dropped, unless a pop in the same cycle makes room. Each dropped exception sets the
overflow bit and adds one to the dropped count of EXC_STATUS, and a write to EXC_POP clears both (with the queue
empty it clears only them). A read of EXC_POP returns 0. The sources are never held back, because an erase failure
or a DRAM error response cannot wait.

A dropped entry is still counted. Program failures, erase failures, DRAM error responses and uncorrectable GC units
are counted one for one in statistics counters 24, 25, 26 and 27 whether their entries were queued or not, so
firmware that finds the overflow bit set compares those counters with the entries it popped by code, and the
difference is what was dropped. The other codes come once per event (configuration error, rebuild failure, reserve
used) or have no counter of their own (uncorrectable host read, whose counter 14 also counts reads of LBAs that GC
marked), and the dropped count covers them. For example, after 20 erase failures in a burst with nothing popped,
EXC_STATUS reads 16 entries, 4 dropped and overflow set, and counter 25 reads 20. The info field of a dropped entry
(die, block or AXI ID) is not kept, so firmware that needs it must pop at least as fast as exceptions arrive.

.. list-table:: Exceptions
   :header-rows: 1

   * - code
     - name
     - info
   * - 1
     - configuration error
     - 0. FORMAT or REBUILD_CTRL.START was written with an illegal geometry or GC pool, with JOURNAL_UNITS 0, with
       MAP_BASE not 64-byte aligned or with FOOTER_BASE not 4 KiB aligned, FORMAT with SEQ_INIT at or above 2^63, or
       START with REBUILD_BASE not 4 KiB aligned, and nothing started.
       A geometry is also illegal when its superblocks that can hold data number
       ``2W + WM_RESERVE + 2 + max(CKPT_SB - 1, 1)`` or fewer (see `Power-on sequence`_)
   * - 2
     - program failure
     - ``{die, block, page}``
   * - 3
     - erase failure
     - ``{die, block, 10'b0}``
   * - 4
     - uncorrectable host read
     - the read's tag. A READ of an LBA that GC already marked uncorrectable completes UNCORRECTABLE without a new
       exception
   * - 5
     - reserve used
     - the free count when it fell below WM_RESERVE
   * - 6
     - rebuild failure
     - the failure info of REBUILD_STATUS (1 no valid anchor, 2 both copies of the checkpoint record, or of one part unit, missing or unreadable,
       3 the geometry differs from the one the drive was formatted with)
   * - 7
     - uncorrectable unit met by GC
     - low 28 bits of its LBA
   * - 8
     - DRAM error response
     - ``{write, resp[1:0], id[7:0]}`` of the R beat or B response. The top three bits of the ID name the client
   * - 9
     - plane retired
     - ``{4'b0, planes[3:0], die[5:0], 2'b0, block[11:0]}``, one plane per exception, once its bad-block row is
       written after a program failure (at both bases while a FORMAT that moves BBT_BASE drains). The row write can
       finish after the last host command that the failure touched has completed, so the exception may come that
       late
   * - 10
     - superblock with no good block
     - the superblock, once per loss. Raised by the checkpoint engine when an anchor superblock has no good plane
       left on the dies in use after anchor program or erase failures (``durability.rst``, Anchor)

Program failures
----------------

A program that fails on one or more planes raises exception 2 with the die, block and page of its die-page. The data
units on the failed planes are not lost. Their buffers stay held, and the block writes each of them again into a fresh
slot of the same stream with a compare-and-swap on its map entry. The same happens to the units bound on those planes
in the next page of the same die, which is programmed without the failed planes. A READ of such a unit completes HIT
from its buffer until the new slot is programmed. This includes a READ that took the unit's old location from the map
before the compare-and-swap, whether the compare-and-swap then landed or was discarded. A FLUSH, or a FUA write,
completes only once every unit written before it is programmed, replacements included. While a failed host-stream
program still has units to re-place or replacements not yet programmed, HOST_DURABLE does not advance, so flushes
take longer but never complete early.
The all-streams watermark waits in the same way for a failure in any stream. A failure in the GC or cold stream
does not hold HOST_DURABLE, because the unit it was relocating stays readable in its victim, which is not erased
before the all-streams watermark passes.

If the host writes or trims the LBA before its replacement lands, the CAS is discarded and the buffer is released to
the front end. The unit's data will never be read again, so a flush then waits for the newer write or trim instead.
A FUA write whose re-placement was discarded this way completes once that newer write is programmed, or the newer
trim's journal record is, and every earlier host write is programmed. Statistics 7 and 8 (relocations landed and
discarded) count re-placements too. A superblock in which any program fails while it is open gets no footer. Its
footer die-pages are never sent to the dies, so they read ERASED, and rebuild scans the superblock instead
(``durability.rst``, Footers).

The failed plane is marked bad in the superblock's bad-block table row in DRAM, statistic 23 counts one retirement
per failed plane, and exception 9 follows once the row is written. The plane is dropped from its open superblock two
pages above the failed page, as ``durability.rst`` describes, and no later program or erase goes to the failed
block. The block is left out every time the superblock is granted again. Program failures of pads, footers and
system units retire their planes the same way. A failed system unit is reported to its issuer, which writes it again.
A stream with units still to re-place may take superblocks from the reserve, down to an empty pool (see the grant
levels under `Garbage collection and throttle`_).

Power-on sequence
-----------------

1. Release reset. The block is idle, STATUS is 0, and the host command port is not ready.
2. Program the geometry, LBA_COUNT, the DRAM bases, the GC buffer pool and the watermarks.
3. Write the bad-block table rows into DRAM.
4. Write CTRL.FORMAT. The block zero-fills the map table and the used rows of every bitmap, clears the valid counters,
   erases every good block of superblocks 0 to GEO_BLOCKS - 1 (the anchor superblocks 0 and 1 first, and the others
   only once those erases have finished), fills the free pool with every superblock but the anchor superblocks 0 and
   1, and writes a first checkpoint. STATUS.FORMAT_BUSY is high meanwhile. An illegal configuration raises a
   configuration error instead.
5. When STATUS.READY is 1, set CTRL.ENABLE. The host command port becomes ready and write credits start.

A drive must also have enough superblocks to run. Besides the anchor superblocks 0 and 1, and superblock 4,095 where
the geometry has it, some superblocks can never hold host data. These are the open and pre-opened superblock of each
of the *W* write points (4 with ``HotColdEn`` and 3 without), the WM_RESERVE superblocks of the reserve, the two that
host and system grants leave above the reserve for GC, and the closed superblocks of the first checkpoint. That
checkpoint fills CKPT_SB superblocks (see `Garbage collection and throttle`_), the system stream's open one and
``CKPT_SB - 1`` more, and the last of them stays open. It therefore leaves ``CKPT_SB - 1`` closed superblocks, and we
count at least one. The journal superblocks that later wait for a checkpoint are not counted here, so the limit lets
the format finish and the host write, but it does not keep a drive at the limit running under sustained overwrite. At
least one superblock must be left for host data, so FORMAT and REBUILD_CTRL.START raise a configuration error unless
the superblocks that can hold data (GEO_BLOCKS less 2, or less 3 at 4,096 blocks) number more than
``2W + WM_RESERVE + 2 + max(CKPT_SB - 1, 1)``. The check compares the written registers only (GEO_BLOCKS, WM_RESERVE
and the CKPT_SB field of WM_METER), so bad blocks play no part in it, and LBA_COUNT enters it only through the CKPT_SB
that firmware derives from it. Firmware must therefore write CKPT_SB by its rule before the FORMAT or START. A smaller
value lets the check accept a geometry on which the first checkpoint leaves more closed superblocks than it counts.

For example, with WM_RESERVE 2 and CKPT_SB 2 or less a drive needs 16 blocks per plane, or 14 without ``HotColdEn``,
whatever its channels, dies and pages. With LBA_COUNT within the capacity, CKPT_SB is at most 2 at this limit, except
on one die of 4 to 7 pages with more than 896 blocks per plane. One die of 897 blocks of 4 pages (S = 48) with up to
1,024 LBAs has CKPT_SB ``ceil((2 x (1 + 2 x 8) + 64) / 48) = 3``, so it takes a WM_RESERVE of 882 at most, or 884
without ``HotColdEn``. On one die of 4 pages (S = 48), where each checkpoint fills two superblocks, a drive at the
limit gets a capacity from the rule of `Capacity and over-provisioning`_ that GC cannot serve at 28% OP, because the
system stream and the headroom above the reserve take most of its spare superblocks.

Because the anchor superblocks are erased first, a cut during format normally leaves no valid anchor, and rebuild
then fails with info 1. A block that the bad-block rows mark bad is not erased, though, and it keeps the anchors it
held. Format's anchors therefore count on from the highest generation the block knows (ANCHOR_GEN, or the highest
anchor that a failed rebuild read), so no such anchor outranks them (``durability.rst``, Anchor). After a reset
ANCHOR_GEN is 0, so firmware that formats a drive which may hold anchors starts a rebuild first, and formats after
it ends, whether it succeeds or fails. A drive that was never formatted holds no anchors and needs no rebuild.

The configuration is checked at the FORMAT write, and the drive runs on a copy of its settings taken at that write:
the geometry, LBA_COUNT, MAP_BASE, BITMAP_BASE, BBT_BASE, the GC buffer pool, WM_START, WM_URGENT, WM_RESERVE,
FOOTER_BASE, JOURNAL_BASE, CKPT_BASE, REBUILD_BASE, JOURNAL_UNITS and SEQ_INIT. An accepted REBUILD_CTRL.START takes
the same copy. Firmware may write these registers at any time, enabled or not, and reads return what it wrote, but a
value written after the FORMAT or START takes effect only at the next accepted FORMAT or START. For example, firmware
can program the next format's geometry on a formatted drive with CTRL.ENABLE at 0 while GC and checkpoints still run
on the old one. The drive that a FORMAT replaces drains on its old copy (see `Formatting again`_). The other writable
registers take effect at once: CTRL.ENABLE and COST_BENEFIT, CKPT_CTRL, CKPT_INTERVAL, WM_RAW_UNITS to WM_METER,
WEAR_CTRL and REFRESH_READS. Values of WM_RAW_UNITS to WM_METER written ahead for the next format therefore change
the running drive's watermarks at once.

A FORMAT write while a format or a rebuild runs is ignored and raises no exception, whatever the configuration. Any
other FORMAT write with an illegal configuration raises a configuration error. A refused or ignored FORMAT write
changes nothing, CTRL.ENABLE and COST_BENEFIT included.

Formatting again
~~~~~~~~~~~~~~~~

Firmware may format again without a reset, at any time, even with host commands in flight. An accepted FORMAT write
is a write of CTRL, so it also sets ENABLE from its data. READY falls in the cycle after the APB access phase of the
FORMAT write, and the host command port's ready falls with it. A command taken in that access phase is accepted and
runs in step 1 like the others. STATUS.FORMAT_BUSY stays high through these steps:

1. The commands already accepted run to completion and leave their CMD_DONE as usual. A READ answered BUFFER_HIT
   counts as running until its copy-done arrives. The rest of the block runs as usual meanwhile. GC finishes the
   victims it holds and picks only forced ones (wear leveling and refresh may force victims), the journal and a
   running checkpoint go on, and the write points still take new superblocks, so a write accepted just before the
   FORMAT still gets one. A checkpoint that has
   just programmed its first anchor in the other anchor superblock also finishes erasing the superblock it left
   (``durability.rst``, Power loss).
2. The block issues no new flash operation and no new DRAM request except the superblock manager's (see below), and waits until every AXI burst has its last R
   beat or its B response and every flash operation its status. An AXI or flash request already shown keeps its
   valid until it is taken, and every burst granted before the hold is sent whole, its AW and all its W beats (which
   may go ahead of the AW). A flash request already started is sent to its last beat. A suspended erase needs nothing
   from the block, because the channel controller resumes it. The block also waits until every BUF_RELEASE of a
   die-page programmed so far has left the completion port.
3. Every unit except the register file (with the exception queue and the statistics counters) and the command intake
   is reset, as at power-on, and the settings copied at the FORMAT write take effect. Whatever GC, the journal or a
   checkpoint was doing is dropped, a checkpoint started in step 1 included.
4. Format runs as in step 4 of the power-on sequence.

The second format therefore starts from the same state as a first format after reset. Every LBA reads UNMAPPED, the
sequence number starts again from SEQ_INIT, every erase count restarts at 0, and the map table, bitmaps, valid
counters, superblock table, free pool, victim lists, write points, staging, footer staging, journal, checkpoint
state, watermark state, erase-count histogram and read counters are all rebuilt from nothing. The hazard tracker
holds only commands in flight, which step 1 has emptied, and a read finds buffered data through the map and
staging, so no write buffer of the old drive is ever named by a BUFFER_HIT after the format.

The registers, the exception queue and the write credits are kept. The intake keeps its count of outstanding
credits, so the credits that the front end holds stay valid and count against the limit of 56. Credits are granted
again once READY and ENABLE are both 1, and the command port reopens at the same time, so firmware that wrote the
FORMAT with ENABLE set need not write CTRL again. Entries in the exception queue from before step 3 describe the old
drive. The statistics counters restart from 0 at the FORMAT write and count the events of steps 1 and 2 as well.

The drain depends on the front end, which must send the copy-done of every BUFFER_HIT and take every completion.
Nothing can cut it short, so a front end that breaks this rule keeps FORMAT_BUSY high until ``rst_ni``. A DRAM error
response during the drain or the format is handled as at any other time (see `DRAM error responses`_), so firmware
that sees exception 8 while FORMAT_BUSY is high formats again once READY is 1.

Every BUF_RELEASE of a die-page programmed before step 3 leaves before step 3, and no BUF_RELEASE of the old drive
leaves after it. Write buffers whose die-page was not programmed get none, so firmware takes back every write buffer
still held when FORMAT_BUSY falls, or flushes before it formats.

A program or erase failure whose status arrives in step 2 still gets its bad-block row. The drain never holds the
superblock manager's DRAM requests, and step 3 waits until every row update that the manager has queued, and every
retirement that the write allocator has not yet handed to it, is written to DRAM. Neither waits on the journal once
the ports are held. From then on a retirement goes only to the manager, and its journal record is dropped, because
the journal's ring writes are held and the reset clears the journal anyway. The format keeps the rows at
BBT_BASE, so it leaves the failed plane out of its erases and the new drive never programs it. The manager's other
requests pass in step 2 too, and are answered before step 3 like every request. An anchor program or erase of a running checkpoint
that fails in step 2 writes its row through the checkpoint engine, which the drain holds, so that row is lost and the
plane counts as good again, as after a power cut (``durability.rst``, Anchor).

Firmware can also give the new drive a bad-block table at another base, by copying the rows there and writing
BBT_BASE before the FORMAT. The old drive drains on its own copy of the settings, so steps 1 and 2 read and write
its rows at the old base. When the FORMAT's BBT_BASE differs from the one in use, the manager follows each row
update with a second read-modify-write that sets the same plane bits in the row at the FORMAT's base. This applies
to every row update whose write at the old base gets its B response at the AXI port in the cycle before the FORMAT
write's access phase or later, so it includes an update that was queued, or had its read or write on the way, when
the FORMAT was accepted. It is skipped for a superblock at or above the FORMAT's GEO_BLOCKS, whose row lies outside
the new table. Both writes finish before step 3, and the second keeps whatever firmware wrote in that row, so a
plane that fails in a superblock whose row firmware has already copied is added to the copy. The exception 9 of such
a plane follows the second write. For example, with the table moved from 0x0F00_0000 to 0x0310_0000, an erase of
superblock 15 that fails on die 1 plane 0 during the drain sets bit 4 of the row at 0x0F00_01E0 and then of the row
at 0x0310_01E0, and the format leaves that plane out.

A row update answered earlier is at the old base only, so firmware that copies the rows while the drive runs can
miss one written after it read that row. Once FORMAT_BUSY falls, firmware compares the two rows of every superblock
that an exception 3 or 9 of the old drive names. A plane marked only at the old base may have been erased by the
format and put in the pool, so firmware marks it at the new base and formats again. Anchor rows are not written at
the new base either. The checkpoint engine writes them at the old base only, so with the table moved an anchor plane
that fails in step 1 also counts as good in the new drive's table, and the format erases it again.

Map semantics
-------------

Commands to one LBA take effect in the order they were accepted at the command port. A READ returns the data of the
latest WRITE to its LBA accepted before it, or UNMAPPED if a TRIM covering it came later than that write. A write is
acknowledged (CMD_DONE OK) once its map update has committed. A FUA write is acknowledged once its data and every
earlier host write are programmed (for a FUA write whose re-placement was discarded, see `Program failures`_).

Every map change takes a 64-bit sequence number when it commits. A TRIM takes one sequence number when it starts, for
its whole range. The sequence number never wraps.

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - case
     - outcome
   * - READ after WRITE of one LBA
     - the read waits until the write has committed and returns its data, from the buffer (BUFFER_HIT) while the
       die-page is not yet programmed, or from flash
   * - WRITE after READ of one LBA
     - the write waits until the read has looked up the map, so the read returns the older data
   * - two WRITEs of one LBA
     - committed in arrival order. The older write's buffer is still released after its die-page is programmed
   * - TRIM and a READ or WRITE in its range
     - in arrival order. A command that arrives after a TRIM covering its LBA waits until that trim has completed,
       and a TRIM waits until every older command in its range has executed at the map
   * - FLUSH and later writes
     - a FLUSH completes once every write acknowledged before its arrival is programmed. Writes accepted after it may
       or may not be durable when it completes
   * - host WRITE or TRIM during a relocation of that LBA
     - the host wins. The relocation is discarded by its conditional update (the map no longer points at the old
       place, or the LBA is inside the unwalked range of a trim that has started) and its GC buffer is reused. A
       relocation that meets a trim still waiting for its start lands, and the trim then unmaps its new place
       (``durability.rst``, Journal)
   * - BUFFER_HIT and BUF_RELEASE of one handle
     - the BUFFER_HIT leaves first and the release waits for its copy-done
   * - erase of a superblock and a host read that holds one of its addresses
     - the erase waits until that read has completed (for BUFFER_HIT, until its copy-done)
   * - GC read of a unit and a host read of the same unit
     - order free, both read the same programmed data

Durability and power loss
-------------------------

The host durability watermark is the highest sequence number at or below which every host-stream unit is programmed
and every journal record is programmed. A FLUSH records the last assigned sequence number on arrival and completes
when the watermark reaches it. The block pads a partly filled die-page when a flush or FUA write waits.

After a power cut followed by rebuild, each LBA reads as its value at the last completed flush, or a value it had
later. The formats on flash, the rebuild sequence and the exact rule are in ``durability.rst``.

Garbage collection and throttle
-------------------------------

The watermark controller keeps two figures in Q0.16. Effective over-provisioning is ``op = ((R - V) x RECIP) >>
SHIFT``, capped at 0xFFFF, where *V* is the number of valid units, so it rises with trims and falls as the host
writes new LBAs. The victim valid ratio *v* is a weighted average of each victim's ratio ``u = floor(c x 65536 / S)``
(capped at 0xFFFF), where *c* is the victim's valid count at its pick and *S* the data units of a superblock from the
geometry. At each pick it becomes ``v + ((u - v) >>> EWMA_SHIFT)``.

The watermark controller runs only while READY and CTRL.ENABLE are both 1. After reset and after every format,
WM_STATE and the watermarks in use read 0 until its first recompute, and GC picks no ordinary victim until then.
Whenever READY or ENABLE falls, *v* restarts from 0 and GC stops picking ordinary victims, while the last watermarks
stay readable.

The watermarks, in free superblocks, are recomputed from these at each pick and at least every 1,024 cycles. With
``G = max(GC_ROOM, 2)``, *W* the number of write points (4 with ``HotColdEn``, 3 without) and *P* the lowest valid
count of the victim selector's full bucket, ``min(31, S >> k) << k`` with *k* as below:

.. list-table::
   :header-rows: 1

   * - value
     - computation
   * - room
     - ``WM_RESERVE + G + SYS_ROOM + CKPT_SB``
   * - urgent_on_raw
     - ``max(WM_URGENT.on, room + 1)``
   * - urgent_off_raw
     - ``max(WM_URGENT.off, urgent_on_raw + max(URGENT_HYST, 1))``
   * - total
     - ``floor(R / S)``
   * - packed
     - ``floor(V / P)``
   * - limit
     - ``max(WM_RESERVE + 2, total - packed - 2W - CKPT_SB - 1)``, the difference taken as 0 when negative
   * - urgent_on
     - ``min(urgent_on_raw, limit - 1)``
   * - urgent_off
     - ``min(urgent_off_raw, limit)``
   * - span
     - ``min(START_MAX, max(1, START_MIN + ((op x START_GAIN) >> 16)))``
   * - reach
     - ``(spare - hold) / 2`` (0 when spare is at most hold), with ``spare = (op x SB_TOTAL) >> 16`` and
       ``hold = 2 + 2G + SYS_ROOM``
   * - start_raw
     - ``max(WM_START.on, urgent_off + span)``
   * - stop_raw
     - ``max(WM_START.off, start_raw + max(STOP_MIN, 1) + (((0xFFFF - v) x STOP_GAIN) >> 16))``
   * - start_off
     - ``min(stop_raw, max(reach, urgent_off + 2))``
   * - start_on
     - ``min(start_raw, start_off - 1)``

Every value saturates at 8,191, total and packed included. WM_START and WM_URGENT are floors of the raw values. The
reach term caps the start watermarks at half of the free space that the write points leave, so a stop threshold never
asks GC for more than the data allows. The limit term caps the urgent watermarks at the free superblocks that the data
leaves once GC has packed it. Packed data fills *packed* superblocks at most, because GC can take every closed
superblock with fewer than *P* valid units. The write points hold 2W superblocks and the system stream up to CKPT_SB +
1 closed ones before a checkpoint is requested, so once GC has packed the data at least ``total - packed - 2W -
CKPT_SB - 1`` superblocks are free. The limit keeps urgent_on above the reserve. Where the limit does not bind, urgent
leaves room above the reserve for GC's write points, the system stream and one checkpoint. The values in use read back
from WM_START_CUR and WM_URGENT_CUR. Note that the limit counts neither the invalid units that GC needs to work with
while the host writes nor the pads and erase records of each relocation. On small superblocks those cost more than a
nearly full victim frees, so GC under host writes may never pack the data and the drive can stay in urgent mode (one
die of 4 pages, S = 48, for example).

For example, take 1,000 superblocks of S = P = 240 units (R = 240,000) with 172,800 valid units, so op = 0.28
(0x47AE), SB_TOTAL = 1,000, the reset policy, CKPT_SB 1 and the cold stream. Spare is 280, hold 7 and reach 136. With
WM_RESERVE 2, room is 6 and urgent_on_raw and urgent_off_raw are 7 and 8. Total is 1,000 and packed 720, so limit is
270 and urgent stays at 7 and 8. Start_on is 10 and start_off with *v* = 0.7 is 13. On one die of 24 blocks of 4 pages
(S = P = 48, R = 1,056) with 248 valid units, CKPT_SB 2 and WM_RESERVE 2, room is 7, total 22 and packed 5. The limit
of ``22 - 5 - 8 - 3 = 6`` lowers urgent from 8 and 9 to 5 and 6.

GC runs from below start_on until the free count reaches start_off, and in urgent mode, which starts below urgent_on
and ends at urgent_off. GC that has had no victim for 1,024 cycles and has no ordinary victim (every closed superblock
is in the victim selector's full bucket, see below) stops whatever the watermarks say. STATUS.GC_ACTIVE, GC_URGENT and
THROTTLE then read 0 until a superblock enters a lower bucket, or until a wear or refresh victim is picked, which
starts the 1,024 cycles again. Outside urgent mode a victim that frees 1/32 of a superblock or less (``c + (S >> 5) >= S``)
stops GC until the free count falls below its value at that pick, so at most one such victim is relocated for each
superblock the host takes. A pick is quiet when no host write was accepted, and the front end held a write credit in
every cycle, since the previous pick. A quiet pick whose victim frees 1/32 of a superblock or less, or fewer units
(``S - c``) than the pad, journal and checkpoint units programmed since the pick before the previous one, stops GC in
urgent mode too, until the host writes or a trim completes. The free count does not end this stop, because GC's own
write points take superblocks. While it lasts, STATUS.GC_URGENT reads 0, GC takes no ordinary victim and host writes
are not metered. On an idle drive those units are what a relocation costs, since the erase barrier pads the GC write
points' die-pages and the journal die-page of the erase record. For example, on one die of 4 pages (S = 48) a
relocation pads about 30 units there, so a victim with more than 18 valid units is futile. Neither stop holds while
the host or system stream waits for a superblock because the pool is at its floor (no more than WM_RESERVE + 2 free).
Accepted host writes then wait for a superblock that only relocation can free, and the free count cannot fall, so GC
takes victims, futile ones included. A refusal ends a stop that is in force, no pick made within 256 cycles of a
refusal starts one, and a pick is not quiet if a refusal came since the previous pick. The 256-cycle window spans the
grants of other streams, during which the write allocator does not ask again. A drive whose data fills every closed
superblock may then relocate futile victims for as long as the host waits, which the capacity rule allows. Note that a
write point asks for its next superblock before the open one is full, and that request counts too, so a drive that
idles at the floor while the host write point waits for its next superblock never stops GC after a futile victim.

The victim selector keeps closed superblocks in 32 buckets by valid count, *c* in bucket ``min(31, c >> k)`` with
``k = max(0, ceil(log2(S)) - 5)``. A bucket lists its superblocks in the order they entered it, and its head is the
first. Each bucket also tracks a minimum: a count event of one of its superblocks (its count fell, or it closed or
moved into the bucket) makes that superblock the tracked minimum if the bucket has none or the new count is lower than
the tracked one, and a superblock that leaves the bucket (moved to a lower one, or picked) clears the tracked minimum
if it was it. Greedy (COST_BENEFIT 0) takes, from the lowest bucket that holds a superblock, its tracked minimum if
that count is lower than the head's, and otherwise the head. Cost-benefit takes from each of the four lowest buckets
that hold a superblock its tracked minimum, or its head where it has none, and picks the one with the highest ``(S -
c) x age / c``, where *age* is the sequence distance since its close, saturated to 32 bits. An empty superblock beats
every other, and the earlier candidate wins a tie. An ordinary victim never comes from the bucket of a full superblock
(``min(31, S >> k)``), because it would free less than S/16 of a superblock at the cost of an erase. Wear and refresh
victims may come from any bucket. With S = 240, for example, *k* is 3 and only superblocks with all 240 units valid
are passed over. With S = 256, *k* is 3 and ``S >> k`` is 32, so bucket 31 is passed over, which holds counts 248 to
256. A drive whose closed superblocks are all in that bucket has no ordinary victim until trims or overwrites lower a
count.

For example, with S = 1,008 (*k* = 5) bucket 18 holds counts 576 to 607. If it is the lowest bucket and holds A (head,
600) and B, whose last event brought it to 590 after the tracked minimum was cleared, greedy picks B. A superblock at
585 whose last event came before the clear is not seen until its next event.

Closed system-stream superblocks go back to the pool only through a checkpoint. CKPT_SB is the number of system
superblocks that one checkpoint fills. Both copies count, so it is ``ceil((2 x (ceil(LBA_COUNT / 1024) + 2 x
ceil(GEO_BLOCKS / 128)) + 64) / S)``, where 64 stands for the pads of the four flushed die-pages. For example, the
full geometry at 28% OP (S = 1,044,480, about 3.0 M map units) needs 6, and a smaller value makes checkpoints run back
to back. When more than ``CKPT_SB + 1`` of them wait, the watermark controller requests a checkpoint, as a write of CKPT_CTRL.REQUEST would, and requests the
next one only after that checkpoint has run. This bounds the space the journal takes when CKPT_INTERVAL is 0 or long.

While GC runs and has work, in urgent mode as well, host write credits are metered. A victim with valid count
*c* grants ``S - c`` credits in proportion to its relocations: each landed relocation adds ``S - c`` to an
accumulator, and a credit is released each time the accumulator holds *c*, which then drops by *c*. A victim with no
valid units grants *S* at its pick. At each pick a proportional term adds ``e x (S >> KP_SHIFT)`` credits, where
``e`` is the free count, plus the victims whose relocations have all finished and that are not yet back in the
free pool, less ``(start_on - 1)``,
limited to -8 to 7. A negative term takes at most ``floor((S - c) / 2)``, half of what the victim grants. Pad units and system-stream units (journal and
checkpoint) are taken from the credits as host cost. Footer units are not, since they are under 1/256 of the data. The credits owed may fall to -S, which the next releases
pay first, and may rise to 2S. Metering stops when GC stops, and when GC has had no victim for 1,024 cycles, in urgent
mode too, because the host must be able to fill and close its open superblock before GC has a victim again. The
superblock manager still refuses the host a new superblock at its grant level (see below). Reads, trims and flushes are never throttled.

While metering, every landed relocation of a victim with ``c < S`` brings the next credit closer, so after
``(S + 2) x c + 6`` landings without a pick, a charge or a credit the meter has paid at least one credit. Landings are
counted from the cycle after the pick or the charge. The bound is four landings longer than the meter's own
``(S + 2) x c + 2``, which it keeps from the cycle in which a change reaches the credits. The pick's proportional term
reaches them four cycles after the pick and a charge one cycle after it, and up to four landings (one a cycle) can
come in between, whose credits a negative term or a charge may then take back. For example, with S = 16 and c = 1 a
credit comes within 24 landings. The GC engine returns every relocation slot within 2^20 cycles of taking it. Both
bounds are assertions.

A superblock freed by GC is erased only after every map change that emptied it is durable (its relocations are
programmed and the host writes and trims that overwrote its data are programmed), and after every host read that holds
one of its addresses has completed. The block pads partly filled die-pages while a victim waits on this barrier.

GC takes a GC buffer and a relocation slot for each valid unit of a die-page and reads the die-page's valid units
in one GC read. A landed relocation keeps its buffer until its die-page is programmed. When the pool runs short, that
is, the units of a die-page not yet read and the units bound in the partly filled GC and cold die-pages together
exceed GC_BUF_COUNT, GC may read one die-page in several reads, each with its own subset of the units. When the
partly filled GC and cold die-pages hold every buffer of the pool and no relocation is in flight, the block pads the
one of the stream that the waiting die-page does not go to. GC thus keeps running with every pool size from 16 to
511 and every geometry, as long as the front end sends its copy-dones.

The superblock manager grants a superblock only while the free pool holds more than the level of the request, so a
grant never takes the pool below that level. Only failure handling may use the reserve, and a free count below
WM_RESERVE raises exception 5.

.. list-table:: Superblock grant levels
   :header-rows: 1

   * - request
     - granted while the free count is above
   * - a stream with units still to re-place, the system stream while the retirement record of an erase failure
       waits for the journal, and the system stream before READY (the checkpoint of a format or a rebuild)
     - 0
   * - the system stream while an erase record waits for the journal or for its unit to be programmed
     - WM_RESERVE
   * - the GC and cold write points
     - WM_RESERVE + 1
   * - the host stream, and the system stream otherwise
     - WM_RESERVE + 2

Every erase needs its record programmed in the system stream (``durability.rst``, Journal), and only an erase gives
the pool a superblock back. So we keep the one superblock above the reserve for the record. Only a waiting record
takes the pool down to WM_RESERVE, and the erase behind it pays that superblock back, so a record always finds room
and GC's victims always get through the erase barrier. The journal and the checkpoint engine take turns on the
system stream, and a checkpoint's flushed units could fill the superblock taken for the record before the record's
journal unit gets a slot. So while an erase record waits and the free count is at WM_RESERVE + 1 or below, the
checkpoint engine gets no system-stream slot. A record waits while the erase barrier offers it to the journal, and
while it belongs to the head of the erase queue and the journal's cap does not lie above it. For example, on one die
of 4 pages the system stream's superblock holds three die-pages, which a checkpoint's two flushed record copies and
one journal unit ahead of the record would fill. The superblock above that is kept for the GC and cold write points.
Each victim is relocated into one of them, so the write point that gets it finishes its victim, and that erase gives
the other one a superblock. Where the limit does not bind, urgent_on is at least ``WM_RESERVE + 3``, so GC is in
urgent mode before the host is refused a superblock. For example, with
WM_RESERVE 2 the host is refused a superblock at 4 free superblocks, GC and cold at 3, and an erase record at 2.

An erase waits for its own record, not for a trim or uncorrectable record that takes the same sequence after it. Such
a trim can land in a journal unit that gets no slot while the pool is at WM_RESERVE, and only the erase gives that slot
back.

Wear leveling and refresh
-------------------------

Both features force a superblock out as a victim ahead of the normal choice, and the GC engine then relocates it
like any other victim. After a forced victim, FORCE_GAP ordinary victims outside urgent mode, and ``max(FORCE_GAP, 1)``
in urgent mode, must be picked before the next forced one. This bounds the forced share of GC work to
``1 / (FORCE_GAP + 1)`` of the victims, and to one half in urgent mode with FORCE_GAP at 0. With FORCE_GAP at 0 there
is no bound outside urgent mode. For example, with FORCE_GAP at 4 the victims run F O O O O F in both modes, and with
FORCE_GAP at 0 they run F O F in urgent mode. Urgent mode counts here while GC is stopped for want of an ordinary
victim too, although STATUS.GC_URGENT then reads 0. A forced victim may be picked while GC is otherwise idle.

A refresh victim does not wait for the gap while no ordinary victim can be picked, that is while GC does not run or
every closed superblock is in the bucket of a full superblock. Such refresh victims are outside the bound above. A
wear victim always waits for the gap. When both features want a victim in the same slot they take turns. Refresh goes
first unless the last forced victim was a refresh victim, in which case wear goes first.

Static wear leveling (``WearLevelEn``) follows the erase count of every superblock in use except the anchor
superblocks 0 and 1, which only the checkpoint engine erases, when its anchor records move to the other one.
ERASE_COUNT shows the lowest and highest count. Format sets every count to 0, and each later erase adds one, a failed
erase included. A superblock whose erase leaves it no good block leaves use and no longer counts for the lowest
count. The highest count keeps any value it has reached. Rebuild sets both from the counts it loads, in any order. While
the highest count is more than WEAR_SPREAD above the lowest, the block forces the oldest closed superblock (the one
closed longest ago) as a wear victim. With ``HotColdEn`` its data goes to the cold stream. For example, with
WEAR_SPREAD at 2, a drive whose counts run from 10 to 13 forces victims until the superblocks at 10 have been erased.
Note that wear leveling can keep pace only if the forced share is at least the share of the superblocks that hold data
never rewritten. The lowest count is exact while the spread stays below 64, which the limit below keeps only for
WEAR_SPREAD of 61 or below.

The free pool orders its superblocks by erase count, in every build. Every grant, to any stream, takes a free
superblock with the lowest count, and among free superblocks of equal count the one freed first. For example, with
free superblocks at 12, 12, 13 and 15, the next two grants take the two at 12 in the order they were freed, then the
one at 13. The order is exact while the counts of the free superblocks lie within 64 of each other. Past that the
order is free. For example, with free superblocks at 12 and 80, a superblock freed at 11 may be granted after the one
at 80.

An erase that sets a new highest count while the spread is over WEAR_SPREAD stops forcing until the lowest count
rises, the spread falls to WEAR_SPREAD or below, or the host stream is granted a superblock. Without this, forced
victims on an idle drive whose lowest count sits in an open superblock would raise the other counts without end. The
pause holds back wear victims only.

A forced victim can only be a closed superblock, so a superblock that a write point holds open keeps its count until
it closes. The system stream holds its open and pre-opened superblocks from one checkpoint to the next, because they
carry the newest checkpoint, and it moves on only as checkpoints and journal pages fill them. So while the spread is
over WEAR_SPREAD, the block asks for a checkpoint of its own at the end of every round of FORCE_GAP + 1 erases while
one of the last four superblocks granted to the system stream and not yet erased is at the lowest count. It also asks
for one each time as many rounds as there are superblocks in use pass without the lowest count rising (in that many
rounds every closed superblock could have been forced once). With 46 superblocks in use and FORCE_GAP at 1, that is
one checkpoint per 92 erases while the lowest count stays put. After a rebuild only system grants made since count for
the first rule.

These requests merge with every other checkpoint request. A request while one is pending joins it, and any number of
requests while a checkpoint runs give one more checkpoint after it. So checkpoints can run back to back but never
queue.

With wear leveling on, WEAR_SPREAD at 61 or below and forced victims allowed to keep pace, the erase-count spread stays
at or below WEAR_SPREAD + 2. The limit does not hold while a system superblock at the lowest count is not among the
last four system grants, after a rebuild or while the system stream holds more than four superblocks, because only
the second rule above reaches it. The ``wear_level``, ``wear_level_nogap`` and ``wear_level_static`` tests of
``make test`` check this limit.

Read-disturb refresh (``RefreshEn``) counts the read operations sent to each superblock, host reads and GC reads
alike, one per die read, so a GC read that the buffer pool splits into parts counts once per part. An erase clears the
count. The read that brings a superblock's count to REFRESH_READS forces it as a refresh victim. While it is not
erased, a read that brings the count above REFRESH_READS to a multiple of 1,024 asks again. Counts saturate at 2^24 -
1. A request for a superblock that is open or already a victim is dropped.

The read counts are kept on chip only. After a power cut or a reset they restart at 0 and build up again from the
reads that follow, so a superblock that was read often before the cut can be refreshed up to REFRESH_READS reads
late.

DRAM error responses
--------------------

An R beat or B response with SLVERR or DECERR is counted (statistics counter 26) and raises one exception (code 8)
that names its AXI ID and response. The block then goes on as if the response were OKAY. Read data is used as
returned, and a write is taken as done. Firmware decides from the exception whether the DRAM tables can still be
trusted, and formats or resets the block if not.

Observability for testbenches
-----------------------------

A few internal registers are named here so that a testbench can sample them by hierarchical reference. They are not
ports, and a netlist need not keep them.

.. list-table::
   :header-rows: 1

   * - path below ``hsw_ftl_top``
     - contents
   * - ``u_map.u_cache.mshr_used_q``
     - MSHRs in use
   * - ``u_map.u_cache.fills_outstanding_q``
     - map line fills in flight
   * - ``u_map.u_cache.stat_hit_o``, ``u_map.u_cache.stat_miss_o``, ``u_map.u_cache.s3_op_q.src``
     - a map cache hit or miss as statistics 5 and 6 count it, and the source of its op (host, GC, trim, set)
   * - ``u_valid.u_count_ram.g_array.mem_q[sb]``
     - valid count of a closed superblock (behavioural RAM build)
   * - ``u_valid.open_valid_q``, ``u_valid.open_sb_q``, ``u_valid.open_count_q``
     - valid counts of open superblocks, one entry each where ``open_valid_q`` is set
   * - ``free_count``
     - free superblocks, as FREE_COUNT reads
   * - ``pick_valid``, ``pick.count``
     - a victim pick and its valid count at the pick
   * - ``u_gc.reloc_fresh_q`` less ``u_gc.reloc_pool_count``
     - relocations in flight
   * - ``u_valid.u_rec_queue.count_q``, ``u_map.inflight_q``, ``u_map.credit_ok``
     - records waiting in the validity tracker, map changes in the cache, a record credit free
   * - ``u_valid.u_bitmap.mshr_free_q``, ``u_valid.u_bitmap.p1_alloc``, ``u_valid.u_dram.wb_count_q``
     - free bitmap MSHRs, a bitmap cache miss, write-back lines waiting for their B response
   * - ``u_map.eligible``, ``u_map.grant``, ``u_map.slot_ok``
     - map engine requesters that may issue (host, GC, trim, set), the one granted, and streams with a free slot
   * - ``u_intake.cmd_valid_q``, ``u_intake.free_avail_q``, ``u_intake.u_credit.throttle_o``
     - a command at the port register, a free table entry, no write credit left at the front end

=======================
Mudminnow-FTL interface
=======================

``mm_top`` is seen from outside through four AXI4-Stream ports to the NVMe front
end and the channel controllers, one AXI4 master to DRAM, one APB slave for the
registers and one interrupt line. All ports are synchronous to ``clk``, and
``rst_n`` is the only reset. Host data does not cross any of these ports. The
block moves buffer addresses, map entries and flash descriptors only.

All ``tdata`` words are packed structs of ``mm_pkg``. The first field of a struct
is the most significant. Field widths are fixed in the package and do not change
with the parameters. Reserved fields are driven as zero and ignored on input.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Parameter
     - Default
     - Legal values
   * - ``CHANNELS``
     - 16
     - power of two, 4 to 32
   * - ``WAYS``
     - 8
     - power of two, 1 to 8
   * - ``PLANES``
     - 4
     - 1, 2 or 4
   * - ``PAGES_PER_BLOCK``
     - 256
     - power of two, up to 256
   * - ``SUPERBLOCKS``
     - 4,096
     - power of two, up to 4,096
   * - ``CACHE_SLOTS``
     - 65,536
     - power of two, 1,024 to 65,536
   * - ``LOGICAL_PAGES``
     - 1,875,000,000
     - at least 1, and at most (SUPERBLOCKS - 2 x MAP_VICTIM_MIN - 10 -
       REBUILD_FLOOR) x (DATA_SLOTS - UNIT_SLOTS)

The derived sizes used below are DIES = CHANNELS x WAYS, SLOTS_PER_SB = DIES x
PLANES x 4 x PAGES_PER_BLOCK, and MAP_PAGES = LOGICAL_PAGES / 4,096 rounded up
(457,764 at the default). A program unit holds UNIT_SLOTS = PLANES x 4 slots.
DATA_SLOTS is SLOTS_PER_SB less the whole program units that the summary of
four bytes per slot fills (523,776 at the default), and MAP_VICTIM_MIN = 1 + 4 x
MAP_PAGES / DATA_SLOTS rounded down (4 at the default). The rebuild floor is
REBUILD_FLOOR = 8 x MAP_PAGES x PLANES / DATA_SLOTS rounded up, plus 2 (30 at
the default, 3 at ``top_gc``). The bound on ``LOGICAL_PAGES`` holds at the
lowest ``FREE_CRITICAL`` of MAP_VICTIM_MIN + 2.
A higher ``FREE_CRITICAL`` lowers the number of LPNs that may hold data (see
`Registers`_), and the architecture derives both in the reserve argument.
A PPA has the fields superblock, page, die, plane and
slot from the most significant down, each as wide as the base-2 logarithm of its
count, and the bits above them are zero. The die number is way x CHANNELS +
channel.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 26 10 14 50

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_cmd_tvalid``, ``s_cmd_tready``
     - in, out
     - 1, 1
     - command port handshake
   * - ``s_cmd_tdata``
     - in
     - 128
     - command descriptor
   * - ``m_cpl_tvalid``, ``m_cpl_tready``
     - out, in
     - 1, 1
     - completion port handshake
   * - ``m_cpl_tdata``
     - out
     - 128
     - completion descriptor
   * - ``m_fw_tvalid``, ``m_fw_tready``
     - out, in
     - 1, 1
     - flash work port handshake
   * - ``m_fw_tdata``
     - out
     - 128
     - flash work header or slot beat
   * - ``m_fw_tlast``
     - out
     - 1
     - last beat of a descriptor
   * - ``m_fw_tdest``
     - out
     - 5
     - channel (die mod CHANNELS)
   * - ``s_fs_tvalid``, ``s_fs_tready``
     - in, out
     - 1, 1
     - flash status port handshake
   * - ``s_fs_tdata``
     - in
     - 128
     - flash status descriptor
   * - ``m_axi_*``
     - out, in
     -
     - AXI4 master to DRAM (see `DRAM port`_)
   * - ``s_apb_*``
     - in, out
     -
     - APB slave (see `Registers`_)
   * - ``irq``
     - out
     - 1
     - level interrupt

The stream ports follow AXI4-Stream. A transfer takes place in a cycle where
valid and ready are both high. Once valid is high it stays high, with a stable
payload, until the transfer. The flash status port is always ready once the block
is out of reset and swept, and the AXI read data and write response channels are
always ready from the second edge after reset. The other ports may apply
backpressure.

Command port
============

A command is one 128-bit beat.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 127:103
     - reserved
     - zero
   * - 102
     - ``hint_cold``
     - write: place the data in the host-cold stream
   * - 101:98
     - ``opcode``
     - 0 read, 1 write, 2 trim, 3 flush
   * - 97:88
     - ``tag``
     - command tag, 0 to 1,023
   * - 87:72
     - ``count``
     - number of 4 KiB pages, 1 to 65,535
   * - 71:40
     - ``lpn``
     - first logical page
   * - 39:0
     - ``buffer``
     - read: 4 KiB frame number of the read buffer (bits 39:28 zero). Write:
       write-buffer slot of the first page

Page i of a command (0 to count - 1) is logical page lpn + i.

- A read places page i in DRAM frame buffer + i, either by a flash read into that
  frame or by a descriptor that asks the front end to fill it.
- A write takes page i from write-buffer slot (buffer + i) mod ``WB_SLOTS``. The
  front end must have written the data before it sends the command, and must not
  change the slot until the slot is freed. The write completes once all its pages
  are applied to the map, which is before they are programmed.
- A trim unmaps its pages and completes once they are applied to the map and
  their journal records are written. A later read of them returns zeros.
- A flush completes once every write and trim accepted before it has completed
  and every journal record made for them, and for the directory and
  block-table changes they caused, is acknowledged. It programs no map page and
  no image, and erases nothing. Its ``count``, ``lpn``, ``buffer`` and
  ``hint_cold`` are ignored.

A power cut keeps the flash, the write buffer and the journal region. Once a
flush has completed, the following hold after a cut for every write and trim
accepted before the flush:

- The data of each write is in flash or in a write-buffer slot that the block
  has not released.
- Each trim page has a ``JR_TRIM`` record in the journal with the version the
  map applied, and its DRAM write was answered before the trim completed.
- Every journal record accepted before the flush completed its epoch is in the
  journal. This includes the ``JR_SB_OPEN`` of every superblock that a program
  of those writes reached, and a record for every directory and block-table
  change made by then, because each change is journaled before it is made.
- The flush itself has programmed no map page and no image and erased nothing.

After a rebuild, each such LPN reads as its write or trim, or as a later one.
Map entries newer than the last full checkpoint come back through the token
scan, trims through the journal, and unreleased write-buffer slots through the
replay of the front end.

The outcome for the other commands is given below for reads sent after the
rebuild and after the front end has replayed its kept trims and unfreed ring
slots.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command at the cut
     - A later read of each of its pages returns
   * - Write in flight
     - its data or a later update. A slot of it already released holds
       programmed data, which the token scan finds, and every other slot is
       still unfreed at the cut and is replayed.
   * - Trim in flight
     - zeros or the value before the trim, page by page. Only completed trims
       are kept, so software sends the trim again to be sure of zeros.
   * - Flush in flight
     - nothing more than the last completed flush gives. The writes and trims
       before it fall in the row below.
   * - Write or trim completed after the last completed flush
     - its own value, a later update or the value before it. A write whose
       slot is still unfreed and a trim that the front end still keeps are
       replayed, so they read as their own value or a later update.

A write goes to the host-cold stream when ``hint_cold`` is set or ``count`` is
at least ``COLD_PAGES``, and to the host-hot stream otherwise. The stream changes
placement only and does not change the result of a later read.

A command is in flight from the cycle it is accepted until its command
completion is accepted on the completion port, that cycle included. Up to 1,024
commands of any kind can be in flight. A command is checked for opcode, count,
range and tag, in that order. One that fails a check completes at once with
that status and touches no page, and it is in flight like any other command
until that completion is accepted. A refused write releases none of its
write-buffer slots, so the front end frees them itself at its error completion.
A flush is checked for opcode and tag only.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Status
     - Condition
   * - 0
     - ``ST_OK``
     - completed
   * - 1
     - ``ST_UNCORRECTABLE``
     - at least one page could not be read
   * - 2
     - ``ST_RANGE``
     - lpn + count is above ``LOGICAL_PAGES`` (compared without overflow), so
       the last legal LPN is 1,874,999,999 at the default
   * - 3
     - ``ST_BAD_OPCODE``
     - opcode above 3
   * - 4
     - ``ST_ZERO_COUNT``
     - count is 0
   * - 5
     - ``ST_TAG_BUSY``
     - a command with the same tag is in flight. That command is not affected,
       and the order of the two completions is free.

Page operations of the active commands are issued to the map at up to one per
cycle, taking the commands round robin. A one-page read therefore waits behind at
most one page of each other active command before its page is issued.

Completion port
===============

Each completion is one 128-bit beat.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 127:66
     - reserved
     - zero
   * - 65:63
     - ``kind``
     - 0 command done, 1 read page from write buffer, 2 read page zero, 3
       write-buffer slot released
   * - 62:53
     - ``tag``
     - command tag (zero for a release)
   * - 52:49
     - ``status``
     - command done: the worst page status of the command, or its error. Zero
       otherwise
   * - 48:47
     - ``action``
     - command done of a read: 0 none, 1 zero, 2 write buffer, for its last page.
       Zero otherwise
   * - 46:31
     - ``page``
     - page index within the command, for a page descriptor or a command done
       that carries an action. Zero otherwise
   * - 30:0
     - ``wb_slot``
     - write-buffer slot, for a read from the write buffer (page descriptor or
       action 2) and for a release. Zero otherwise

The front end acts on the descriptors as follows.

- Read page from write buffer: copy write-buffer slot ``wb_slot`` to frame
  buffer + ``page`` of the command.
- Read page zero: fill that frame with zeros.
- Command done: the command is finished. For a read, each page read from flash
  has been written into its frame by the channel controllers before this
  descriptor is sent. A command done with an action asks for that action on the
  last page before the command is finished.
- Slot released: the slot may be freed. The front end frees slots in ring order,
  so a slot is freed once it and all slots before it in the ring are released.

The front end sends write commands in ring order, so that the first slot of a
write follows the last slot of the write sent before it. The block uses this
order only to find the oldest slot it has not released. When every slot before
that slot in the ring has been released and the slot sits in a partly filled
program unit, the block pads and programs the unit without waiting for
``PAD_TIMEOUT``. The pad comes once the unit has been open for 64 cycles, and
the release follows its program and compare-and-swap. When
writes accepted in four different ring epochs still hold slots, later writes
share the epoch of the newest, and the release can also wait for the programs
of those writes. A front end that sends writes out of ring order can see its
releases later, and ``PAD_TIMEOUT`` bounds the wait in every case.

A page that is uncorrectable gets no page descriptor, and its command completes
with ``ST_UNCORRECTABLE``. The page descriptors of a command come before its
command done. The release of a slot comes after each read-page-from-write-buffer
descriptor (or command done with action 2) that names the slot for a read that
saw it, so the front end must take the data of a slot before it acts on a later
release of the same slot. Between different commands, and between releases and
the command done of the write that filled the slot, the order is free.

Flash work port
===============

A read or an erase is one beat. A program is one header beat followed by PLANES
x 4 slot beats, plane by plane and slot by slot within a plane. ``m_fw_tlast`` is
high on the last beat of each descriptor, and ``m_fw_tdest`` carries the channel
for all beats.

Header beat:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 127:119
     - reserved
     - zero
   * - 118:117
     - ``op``
     - 0 read, 1 program, 2 erase
   * - 116:105
     - ``op_id``
     - operation id, returned with the status
   * - 104:97
     - ``die``
     - die number (way x CHANNELS + channel)
   * - 96:89
     - ``page``
     - page within the block (read, program)
   * - 88:87
     - ``plane``
     - read: plane read
   * - 86:85
     - ``slot``
     - read: first slot read
   * - 84
     - ``whole_page``
     - read: all four slots of the plane page, starting at slot 0
   * - 83:80
     - ``plane_mask``
     - program, erase: bit p set when plane p takes part
   * - 79:67
     - ``block[3]``
     - physical block of plane 3
   * - 66:54
     - ``block[2]``
     - physical block of plane 2
   * - 53:41
     - ``block[1]``
     - physical block of plane 1
   * - 40:28
     - ``block[0]``
     - physical block of plane 0
   * - 27:0
     - ``dest``
     - read: DRAM frame of the first 4 KiB read

A read uses ``block[plane]`` and writes one slot, or four slots for a whole page,
into the frames starting at ``dest``. Map-page loads are whole-page reads and
host reads are one-slot reads. A program writes each plane of ``plane_mask`` at
``page`` of its block. An erase erases the block of each plane in ``plane_mask``.
Block fields of planes that do not take part are zero.

Slot beat of a program:

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 127:109
     - reserved
     - zero
   * - 108:81
     - ``source``
     - DRAM frame holding the data of the slot (zero for a pad)
   * - 80:0
     - ``token``
     - token for the spare area of the slot

The token is stored with the slot and returned by a later read of it.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Token bits
     - Field
     - Meaning
   * - 80:79
     - ``kind``
     - 0 data, 1 map page, 2 summary, 3 pad or checkpoint image
   * - 78:48
     - ``id``
     - data: LPN. Map page: map page number. Summary: superblock number.
       Image: 0x7FFF_FFFF. Zero for a pad
   * - 47:0
     - ``version``
     - data: version of the write. Map page: the version counter when the
       write-back started (the last version stamped), or during a rebuild a
       version of its own. A relocated slot or map page keeps the
       version of its old copy. Summary: index of the slot within the summary. Image: index of the
       slot within the image. Zero for a pad

A host slot is sourced from its write-buffer slot and a GC slot from its
relocation frame in the GC buffer. A map page that is written back is sourced
from the four frames of its map-cache slot, and a relocated map page from its
four consecutive relocation frames. A summary slot is sourced from the summary
buffer of its superblock. A slot of a summary unit that lies past the end of
that buffer is a pad, with source 0.

The block keeps at most ``DIE_CAP`` operations outstanding per die, and reads to
a die are sent ahead of waiting programs and erases to it. An ``op_id`` is not
reused until its status has been accepted.

Flash status port
=================

Each status is one 128-bit beat, sent once the operation has finished.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 127:100
     - reserved
     - zero
   * - 99:88
     - ``op_id``
     - operation id from the header
   * - 87:85
     - ``status``
     - 0 ok, 1 program fail, 2 erase fail, 3 uncorrectable read, 4 erased
       page (a read of a page not programmed since its erase)
   * - 84:81
     - ``fail_mask``
     - program and erase fail: bit p set when plane p failed
   * - 80:0
     - ``token``
     - read: token of the first slot read. Zero otherwise

A channel controller sends the status of a read only after its DMA writes into
DRAM are visible to later AXI reads of the block. The block accepts each
status. A status whose ``op_id`` is not in flight is dropped, and an assertion
flags it.

Status 4 is given to a read of a page that was not programmed since its erase,
and its token is zero. The rebuild records such a slot as erased. Every other
unit handles status 4 exactly like status 3, so a host read of an erased page
completes with ``ST_UNCORRECTABLE`` and a map-page load of one is handled as an
uncorrectable map page.

A program fail or erase fail is counted, raised as an interrupt and handled
with a spare block or a retire (see "Failure handling" in ``architecture.rst``).
The data of a failed program is programmed again elsewhere, and reads return it
from the write buffer or its buffer until then.

To rebuild a lost summary, GC reads the token of every slot the summary page
covers with one-slot reads into its token frame. Such a read can name an erased
slot or a slot whose program failed. The controller must answer it with status
3 or 4, or with status 0 and the token it finds. The map never names an erased slot,
so such a slot is found dead whatever token it returns.

DRAM port
=========

The AXI4 master has a 256-bit data bus and a 40-bit byte address. Each burst
is INCR with 32-byte beats (size 5). Up to 128 reads are outstanding. The ID is
ten bits, the client index in bits 9:7 and an id of that client in bits 6:0.
Reads of one ID return in order, and the block assumes no order between reads
and writes or between different IDs.

.. list-table::
   :header-rows: 1
   :widths: 44 10 46

   * - Signals
     - Dir
     - Notes
   * - ``awvalid``, ``awready``, ``awid[9:0]``, ``awaddr[39:0]``, ``awlen[7:0]``,
       ``awsize[2:0]``, ``awburst[1:0]``
     - out
     - write address (``awready`` in)
   * - ``wvalid``, ``wready``, ``wdata[255:0]``, ``wstrb[31:0]``, ``wlast``
     - out
     - write data in AW order (``wready`` in)
   * - ``bvalid``, ``bready``, ``bid[9:0]``, ``bresp[1:0]``
     - in
     - write response (``bready`` out, high from the second edge after reset)
   * - ``arvalid``, ``arready``, ``arid[9:0]``, ``araddr[39:0]``, ``arlen[7:0]``,
       ``arsize[2:0]``, ``arburst[1:0]``
     - out
     - read address (``arready`` in)
   * - ``rvalid``, ``rready``, ``rid[9:0]``, ``rdata[255:0]``, ``rresp[1:0]``,
       ``rlast``
     - in
     - read data (``rready`` out, high from the second edge after reset)

All signal names carry the prefix ``m_axi_``. The DRAM is expected to answer
OKAY. A read beat or write response with SLVERR or DECERR is taken and used as
if it were OKAY, and it raises ``IRQ_STATUS`` bit 11. The block does not retry,
so after such an error software must not trust the map or the tables in DRAM.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Client
     - Index
     - Read budget
   * - mm_xlt
     - 0
     - 96
   * - mm_mshr
     - 1
     - 8
   * - mm_gtd
     - 2
     - 8
   * - mm_blk
     - 3
     - 8
   * - mm_alloc
     - 4
     - 0
   * - mm_gc
     - 5
     - 8

A client with a budget of 0 is never granted a read. Index 6 (mm_ckpt) is kept
for the third release.

DRAM layouts
============

Region bases are 4 KiB aligned and set by registers. All values are little
endian. Software places the regions so that they do not overlap, with the sizes
below.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Region
     - Base register
     - Size (at the default geometry)
   * - map cache
     - ``CACHE_BASE``
     - ``CACHE_SLOTS`` x 16 KiB (1 GiB)
   * - directory
     - ``DIR_BASE``
     - MAP_PAGES x 4 bytes, rounded up to 4 KiB (1.75 MiB)
   * - block table
     - ``BLK_BASE``
     - ``SUPERBLOCKS`` x DIES x ``PLANES`` x 8 bytes (16 MiB)
   * - summary buffers
     - ``SUMMARY_BASE``
     - 4 x S, with S as in `Summaries`_ (8 MiB)
   * - GC buffer
     - ``GC_BASE``
     - 2 x G + 260 KiB, with G as in `GC buffer`_ (4 MiB + 260 KiB)
   * - journal
     - ``JOURNAL_BASE``
     - ``JOURNAL_SIZE`` in use (2 MiB at reset)
   * - write buffer
     - ``WB_BASE``
     - ``WB_SLOTS`` x 4 KiB
   * - rebuild region
     - ``REBUILD_BASE``
     - as in `Rebuild region`_, used during a rebuild only

Map cache
---------

Map-cache slot s (s = set x 16 + way) is placed at ``CACHE_BASE`` + s x 16,384.
When map page m sits in slot s, the entry of LPN L (m is L / 4,096 rounded
down) is the 32-bit word at ``CACHE_BASE`` + s x 16,384 + (L mod 4,096) x 4. A
32-byte line holds eight entries. Which set and way hold a map page is internal
to the block, and so is the content of a slot that is not RESIDENT.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Entry bits
     - Meaning
   * - 31 = 0, 30:0
     - PPA of the data. 0x7FFF_FFFF means unmapped and 0x7FFF_FFFE means
       uncorrectable
   * - 31 = 1, 30:0
     - write-buffer slot holding the data until its program completes

Directory
---------

The entry of map page m is the 32-bit word at ``DIR_BASE`` + m x 4, for m from 0
to MAP_PAGES - 1. Bit 31 is zero, and bits 30:0 hold the PPA of slot 0 of the
plane page that holds the newest flash copy, 0x7FFF_FFFF if the page was
never written, or 0x7FFF_FFFE if the page was lost to an uncorrectable read
while its map superblock was relocated. A miss of a lost page completes as for an
uncorrectable map page, and its next write-back replaces the marker. A format
writes 0x7FFF_FFFF into all entries.

Once a page that was not resident has been lost, every LPN of it that is not
written or trimmed afterwards reads as uncorrectable. The directory then holds
either the marker or a later copy of the page whose untouched entries hold
0x7FFF_FFFE. Which of the two it holds is internal to the block.

Every write-back writes its ``JR_DIR_DELTA`` record before the entry. A
relocation of a map page by GC writes none, and neither does a write-back
during a rebuild (see `Reset and initialization`_). A copy written back during
a rebuild carries a version of its own as its stamp, above every version and
every other copy that the rebuild saw.

The block reports a write-back or a map-page relocation as done only once the
DRAM has acknowledged the write of its entry. Until then the entry in DRAM
names the old copy, which may already be erased, and the page stays resident,
so no load reads the old entry. Once a write-back on request has
finished, the entries in DRAM therefore name a flash copy of every map page that
was dirty when the request was taken, with no write of them still in flight.

Block table
-----------

The 64-bit entry of the block of superblock sb in plane p of die d is placed at
``BLK_BASE`` + ((sb x DIES + d) x PLANES + p) x 8.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Bits
     - Field
     - Meaning
   * - 12:0
     - physical block
     - block used for the pages before the switch page
   * - 25:13
     - spare block
     - 0x1FFF when there is none
   * - 33:26
     - switch page
     - first page read from the spare
   * - 36:34
     - state
     - bit 34 remapped (a spare is named), bit 35 summary lost, bit 36 retired
   * - 52:37
     - erase count
     -
   * - 63:53
     - valid slots
     - 0 to PAGES_PER_BLOCK x 4 (1,024 at the default)

A format writes physical block = sb, no spare, state good, erase count 0 and
valid count 0, except for the blocks of the factory bad-block table (see
`Factory bad blocks`_). The valid counts in DRAM may lag while changes are
queued, and they are exact once traffic is quiet.

A program fail writes the spare and the switch page into the entry of the failed
block and sets the state to remapped. When the entry already served from a
spare with switch page 0, that spare first moves into the physical block field.
An erase fail writes the spare with switch page 0. The erase of a superblock
sets the switch page of every entry that names a spare to 0, so the spare then
serves the whole block, and writes the erase count after the erase into every
entry.

A fail that finds no spare sets the retired bit in the entry of its block and
leaves the other fields as they are. A superblock with the bit set in any entry
is retired at its next erase and never returns to the free pool, so the mark
survives a reset and is what a format that keeps grown bad blocks reads.

The summary-lost bit is set in the entry of a block whose summary program
failed, as part of the remap of that fail, and cleared by the erase. GC and the
rebuild do not read the summary page of such a block, or a summary page whose
read is uncorrectable. They read the token of every slot that the page covers
instead and check each against the map as usual. A summary is never programmed
again, and GC never erases a victim whose live slots were not all moved. A
victim whose valid count stays above zero after a token read with a status
other than ok or erased is kept out of the pool without an erase until writes
or trims take its count to zero, or until the next format or rebuild.

Each change other than a valid count is journaled before it is written:
a remap or a retired bit in ``JR_REMAP`` with the whole resulting entry and an
erase in ``JR_SB_ERASE`` with the new erase count. The erase itself starts
only after a ``JR_SB_ERASE_START`` of its superblock.

A superblock with a lost summary page is marked in the block unit, not in its
entries. A summary page is lost when its program fails, or when its plane has no
spare left after a fail of that superblock. Such a superblock is always marked
for retirement too, so software sees it in ``STAT_RETIRED`` and through
``IRQ_STATUS`` bit 9. GC rebuilds its summary from the tokens of its slots and
moves its live data as usual.

Summaries
---------

The open superblock of stream k (0 host-hot, 1 host-cold, 2 GC, 3 map) has its
summary buffer at ``SUMMARY_BASE`` + k x S, where S is SLOTS_PER_SB x 4 rounded
up to a whole 4 KiB frame. It holds 4 bytes per slot in PPA order within the
superblock: the LPN of a data slot, the map page number of a map page, or
0xFFFF_FFFF for a pad. The words for the summary's own slots are not written. The buffer is programmed into the
last program units of the superblock (32 units at the default geometry).

When S is not a whole number of program units, the last summary unit has slots
past the end of the buffer. These slots are pads with a pad token and source 0
(slots 1 to 3 of the single summary unit at one plane and 256 slots per
superblock).

Write buffer and read buffers
-----------------------------

Write-buffer slot w is the 4 KiB at ``WB_BASE`` + w x 4,096, for w from 0 to
``WB_SLOTS`` - 1, used as a ring. Read buffers are frames that the front end
names in each read command.

Later regions
-------------

GC buffer
---------

The GC buffer at ``GC_BASE`` holds the summary of the data victim at offset 0,
the summary of the map victim at offset G, and 64 relocation frames of 4 KiB
from offset 2 x G, where G is SLOTS_PER_SB x 4 bytes rounded up to a whole 16
KiB plane page, because summaries are read page by page. A map page being
relocated takes four consecutive frames. The token frame of 4 KiB at offset 2 x
G + 256 KiB takes the data of the token reads that rebuild a lost summary, and
its content is never used. Software reserves 2 x G + 260 KiB for the region. Its
content is internal to the block.

Journal
-------

The journal is a circular log of 128-bit records in power-protected DRAM. Record
slot i lies at ``JOURNAL_BASE`` + i x 16, for i from 0 to N - 1, where N is the
``JOURNAL_SIZE`` in use divided by 16. One 256-bit DRAM beat holds two records,
slot 2k in bits 127:0 and slot 2k + 1 in bits 255:128. ``JOURNAL_SIZE`` is a
multiple of 32 bytes of at most 8 MiB, so N is even and at most 2^19. Records
are written in slot order with sequence numbers that rise by one per record,
and the slot after N - 1 is slot 0.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 127:124
     - kind
     - ``journal_kind_e`` of ``mm_pkg``. Kind 0 (``JR_NONE``), kind 9
       (``JR_BLK_DELTA``, kept as a code only) and kinds above 13 are never
       written.
   * - 123:104
     - sequence
     - sequence number, modulo 2^20
   * - 103:8
     - payload
     - the payload of the kind (below), zero-extended
   * - 7:0
     - check
     - CRC-8 of bits 127:8, polynomial x^8 + x^2 + x + 1 (0x07), initial value
       0xFF, taken from bit 127 down, no reflection and no final XOR

A slot holds a valid record when its kind is 1 to 13 and its check matches. An
all-zero slot fails the check because of the initial value. A format writes
zeros over the whole journal before the first record, and the writer then starts
at slot 0 with sequence 0.

Every change of the directory or the block table, other than a valid count, has
its record acknowledged before the change is written to DRAM or acted on. A
record carries the new value of each field it changes. The open record of a
superblock is acknowledged before the first program descriptor of that
superblock is sent, and its close record before the superblock can become a GC
victim. The erase-start record of a superblock is acknowledged before its
first erase descriptor is sent, and its erase record before the erased
superblock returns to the free pool. The remap record of a failed program or
erase is acknowledged before the block-table entry is written, and so before
any program reaches the spare. A fail without a spare writes its ``JR_REMAP``
with the retired bit set before the superblock is marked for retirement. The
retire record is acknowledged before the erased superblock is kept out of the
free pool.

Payloads
~~~~~~~~

Payload bits count from bit 0 of the payload (record bit 8). Bits not listed
are zero.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Kind
     - Payload bits
     - Field
   * - ``JR_TRIM`` (1)
     - 78:48
     - LPN
   * -
     - 47:0
     - version that the map applied to the trim
   * - ``JR_UNC`` (2)
     - 79
     - map flag
   * -
     - 78:48
     - LPN (flag 0) or map page number (flag 1)
   * -
     - 47:0
     - version that the map applied. Flag 1 marks every entry of the map page
       and carries the last version stamped when the read failed. A rebuild
       applies it to every LPN of the page whose slot holds no write of a
       higher version.
   * - ``JR_SB_OPEN`` (3), ``JR_SB_CLOSE`` (4), ``JR_SB_ERASE`` (5),
       ``JR_SB_RETIRE`` (6), ``JR_SB_ERASE_START`` (13)
     - 31:16
     - erase count after the erase (erase only)
   * -
     - 15
     - checkpoint superblock (open and close only)
   * -
     - 14
     - some block of the erase failed (erase only)
   * -
     - 13:12
     - stream (open and close of a stream superblock, and erase start, which
       carries 3 for a map victim and 0 otherwise)
   * -
     - 11:0
     - superblock
   * - ``JR_REMAP`` (7)
     - 58:47
     - superblock
   * -
     - 46:39
     - die
   * -
     - 38:37
     - plane
   * -
     - 36:0
     - bits 36:0 of the resulting block-table entry: state 36:34, switch page
       33:26, spare block 25:13, physical block 12:0
   * - ``JR_DIR_DELTA`` (8)
     - 49:31
     - map page number
   * -
     - 30:0
     - new directory entry (PPA of slot 0 of the plane page of the new copy)
   * - ``JR_CKPT_START`` (10)
     - 82:35
     - version counter of mm_xlt when the record is accepted (the next version
       it hands out)
   * -
     - 34:32
     - cause: bit 0 a trim or mark waits at the reserve, bit 1 the fill reached
       ``JOURNAL_HIGH``, bit 2 ``CKPT_CLOSES`` closes
   * -
     - 31:0
     - checkpoint number, 0 for the first checkpoint after a reset and one
       more for each start. After a rebuild the numbers go on from the newest
       start record that the rebuild replayed.
   * - ``JR_CKPT_ROOT`` (11)
     - 87:68
     - sequence number of the start record
   * -
     - 67:65
     - part number
   * -
     - 64
     - last part
   * -
     - 63:60
     - part 0: zero. Later parts: count of superblocks in this part (1 to 5)
   * -
     - 59:0
     - part 0: PPA of the first slot of the image in bits 30:0, and the
       physical block that holds each own-table slot of the image (see
       `Checkpoint image`_) in bits 43:31 and 56:44. Bits 56:44 are zero when
       the image has one own-table slot. Later parts: up to five 12-bit
       superblocks from bit 0, zero past the count
   * - ``JR_MAP_LOST`` (12)
     - 79
     - 1
   * -
     - 78:48
     - map page number
   * -
     - 47:0
     - last version stamped when the page was lost. A rebuild applies it as a
       ``JR_UNC`` with the map flag.

A root names the image of its checkpoint in part 0 and lists every superblock
that was open when its checkpoint started or was opened since in parts 1 to 7,
in the order the writer holds them. Checkpoint superblocks (open and close
records with bit 15 set) are never listed. A root with no superblock to list is part 0
alone with the last-part bit set. A root is complete only when all its parts
are valid and consecutive.

The mark in ``JR_SB_ERASE`` of a failed erase is informational. The spares of
the failed blocks come as ``JR_REMAP`` records with switch page 0.

``JR_SB_ERASE_START`` changes no table entry. A rebuild whose replay ends a
superblock on it takes the slots of a data superblock as erased, whatever
they read, and loads the superblock as closed, so GC erases it again before
it is used (see "Rebuild" in ``architecture.rst``).

Checkpoint image
~~~~~~~~~~~~~~~~

An image is the directory followed by two copies of the block table, written
to consecutive PPAs of a checkpoint superblock from the PPA that root part 0
names. D is MAP_PAGES x 4 bytes rounded up to whole 4 KiB slots (448 at the
default), B is the block table rounded up the same way (4,096), and K is B
rounded up to a multiple of DIES x PLANES x 4 slots (4,096).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Image slot i
     - Content
   * - below D
     - the 4 KiB at ``DIR_BASE`` + i x 4,096
   * - D to D + B - 1
     - the 4 KiB at ``BLK_BASE`` + (i - D) x 4,096
   * - D + B to D + K - 1
     - pad
   * - D + K to D + K + B - 1
     - the 4 KiB at ``BLK_BASE`` + (i - D - K) x 4,096

At the default geometry an image takes 8,640 slots. The program units of an
image carry token kind 3 with id 0x7FFF_FFFF in every slot beat that is not a
pad, with the checkpoint number of its start record in bits 47:16 of the
version and the image slot index in bits 15:0. Pads, and the slots past the
end of the image in its last unit, carry kind 3 with id 0. A checkpoint superblock has no summary, and its erase is an
ordinary erase descriptor. An image is programmed between its start record and
its root, and a flush never causes one. It holds every directory and
block-table change whose record lies before its start record. A change made
later can be in it too, and the replay writes the same value again.

Images are appended in whole program units, from the first unit of a
checkpoint superblock that no earlier image has used. Program unit u of a
superblock holds page u / DIES of die u mod DIES, so the slots of an image are
consecutive PPAs. An image that does not fit in the units left goes into a new
checkpoint superblock, which is opened only after a ``JR_SB_CLOSE`` of the old
one. When a program of an image fails, the whole image is written again from
its first slot at the next unused unit, and the root names the copy whose
programs all succeeded. A closed checkpoint superblock is erased only after a
root whose image lies in another superblock has been acknowledged.

The own-table slots of an image in checkpoint superblock sb are the slots that
hold the block-table entries of sb, image slot D + (sb x DIES x PLANES x 8) /
4,096 and, when DIES x PLANES is 1,024, the slot after it. Root part 0 names
the physical block that each of them was programmed into, which also holds its
second copy at slot + K.

A rebuild reads each image slot below D + B with a one-slot read straight into
its place in the directory or the block table. It first writes the entry of the
block of each own-table slot with the block that the root names (no spare,
switch page 0), reads the own-table slots, and reads every other slot once they
have been answered, each through the entries that they brought. A block-table
slot that reads bad is read again from its second copy into the same place,
and a bad own-table slot after its entry has been written again from the root.
A root whose part 0
holds 0x7FFF_FFFF names no image. The rebuild then formats the directory and
the block table, as it does when no root is found, and replays the journal
from the start record of that root.

A slot whose read returns a status other than 0, or a token other than the one
above with the checkpoint number of the start record of the root, is bad, and
its content is never used. A bad directory slot, and a block-table slot whose
two copies are bad, are lost and set bit 3 of ``REBUILD_RESULT``. A lost
block-table slot also sets bit 5. A block-table slot whose second copy reads
well sets neither bit and costs nothing. Before the replay, the rebuild writes
every entry of a lost slot as follows, and then runs to its end as usual.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Lost slot
     - Entries written
     - Effect after the rebuild
   * - directory
     - 0x7FFF_FFFE (lost map page)
     - as for any lost map page (see `Directory`_)
   * - block table
     - physical block = superblock, no spare, switch page 0, state 0, erase
       count 0, valid count 0
     - valid counts recounted, the other fields as after a format without
       the bad-block table

The journal replay then sets every entry that a record after the start record
names, so a ``JR_DIR_DELTA`` of a map page of a lost directory slot brings that
page back. Otherwise every LPN of a lost map page reads the newest write that
the token scan finds for it and that was stamped after the start record of the
root, zeros when a trim in the replay is newer than that write, and
uncorrectable when neither exists. A map-page copy found by the scan does not
replace the marker.

With bit 5 set the block table no longer says which blocks serve from a spare,
so a read can return data of another write, spares can be given out twice, and
retired bits and erase counts are lost. Software must not use the map and
formats the drive, as with bit 2. With bit 3 alone the losses are those of the
lost map pages above, and software that cannot accept them formats the drive.

A scanned data token whose LPN is not below ``LOGICAL_PAGES``, or a map-page
token whose page number is not below the number of map pages, can only come
from a damaged slot. The rebuild drops such a token before it reaches the
directory or mm_xlt and sets bit 4 of ``REBUILD_RESULT``. The rest of the
rebuild runs as usual. The slot is never applied, so a write whose token was
damaged is not brought back.

Rebuild region
~~~~~~~~~~~~~~

The rebuild region is used only while a rebuild runs. Its base comes from
``REBUILD_BASE``, and it starts with the trim list. Entry i of the trim list is
the 16 bytes at ``REBUILD_BASE`` + i x 16 and holds the i-th ``JR_TRIM``,
``JR_UNC`` or ``JR_MAP_LOST`` record of the replay in journal order, without its
check: kind in bits 119:116, sequence number in bits
115:96, payload in bits 95:0 and zero in bits 127:120. The list holds at most
one entry per journal slot, so it takes at most ``JOURNAL_SIZE`` bytes.

The rest of the region starts at T, which is ``REBUILD_BASE`` +
``JOURNAL_SIZE`` rounded up to 4 KiB. It holds the following parts.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Part
     - Offset from T
     - Content
   * - read frames
     - 0
     - 256 frames of 4 KiB that flash reads of the rebuild write. Token reads
       write frame 0, whose content is never used. Frames 1 to 255 are left to
       the later steps.
   * - token table
     - 1 MiB
     - one 16-byte entry per slot of each scanned superblock
   * - map-token list
     - 1 MiB + K x S x 16
     - one 16-byte entry per map-page copy found by the scan
   * - directory copy
     - 1 MiB + K x S x 16 + L x 16, rounded up to 4 KiB
     - the directory as the replay left it, one 4-byte entry per map
       page
   * - chosen copies
     - the directory copy plus 4 x the number of map pages, rounded up to
       4 KiB
     - one 16-byte entry per map page, laid out as a token-table entry, with
       status 0 and the token of the copy that the map-page step chose, or
       zero where the step kept the copy that the replay names

S is SLOTS_PER_SB, K the number of scanned superblocks and L the number of
map-token list entries. The scanned
superblocks are those of the scan list in ascending superblock number, and a
superblock listed more than once is scanned once. Its scan index k is its
position in that order, from 0 to K - 1. The entry of slot s (the PPA without
its superblock field) of the superblock with index k lies at T + 1 MiB + (k x S
+ s) x 16. Since S is a power of two, the address takes a shift and two adds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Token table entry
   * - 127:84
     - zero
   * - 83:81
     - status of the one-slot read: 0, 3 (uncorrectable) or 4 (erased)
   * - 80:0
     - token of the slot with status 0, zero otherwise

A map-token list entry is written for slot 0 of every scanned plane page whose
read returns status 0 and token kind 1. Entries are appended in the order the reads
complete, so their order is not defined. Entry j lies at T + 1 MiB + K x S x 16
+ j x 16.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Map-token list entry
   * - 127:112
     - zero
   * - 111:81
     - PPA of the copy (slot 0 of its plane page)
   * - 80:0
     - token of the copy (kind 1, map page number, stamp)

K is at most ``CKPT_CLOSES`` + 69 (see "Checkpoints" in ``architecture.rst``),
and the map-token list holds at most one entry per four slots, so software
reserves T - ``REBUILD_BASE`` + 1 MiB + (``CKPT_CLOSES`` + 69) x S x 20 bytes
+ 8 KiB + 20 x the number of map pages for the region. At the default geometry
and ``CKPT_CLOSES`` of 16 the table and the list take 850 MiB, the directory
copy 1.75 MiB and the chosen copies 7 MiB.

Head and tail
~~~~~~~~~~~~~

Sequence numbers compare as 20-bit serial numbers (a is newer than b when
(a - b) mod 2^20 lies between 1 and 2^19 - 1). Because N is at most 2^19, every
valid record of the journal compares without ambiguity.

The writer keeps at most 16 beats (32 records) in flight and acknowledges
records in sequence order after their write responses. A power cut can therefore
leave a hole only among the 32 slots before the newest valid record. A rebuild
reads every slot and finds the head as follows:

1. The newest valid record is found by sequence number.
2. Walking back from it over at most 32 slots, the slot at distance d must
   hold a valid record whose sequence number is that of the newest record
   minus d. The head is the record just older than the oldest slot that
   fails, or the newest record if none fails. Records past the head were never
   acknowledged and are ignored. In the first lap after a format (no valid
   record lies after the newest one in slot order) the walk stops at slot 0,
   and if slot 0 fails no record was acknowledged.
3. Walking back from the head, the latest complete root is found. Its start
   sequence number names the start record from which the journal is replayed.

The tail is the start record of the latest checkpoint whose root was
acknowledged. The writer never overwrites a slot at or after the tail, so every
record from the tail to the head is intact.

Room
~~~~

The fill is the number of records from the tail to the newest record accepted,
the tail record included, and the room is N minus the fill. Until the first
root after a format is acknowledged, the tail is the slot of sequence 0. The
reserve R keeps room for everything that one checkpoint can cause while it runs
(see "Journal room" in ``architecture.rst``):

    R = W + 512

where W is the number of map-cache ways within ``CACHE_LIMIT``, the ways field
times the number of sets in use. At the reset values W is 65,536 and R is
66,048 records. The last 256 records of R are the rebuild room. No record
takes it in normal operation, and the records of a rebuild and of the first
checkpoint after it may.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Records
     - Accepted while the room is
   * - ``JR_TRIM``, ``JR_UNC``
     - above R
   * - ``JR_DIR_DELTA``, ``JR_MAP_LOST``, ``JR_SB_OPEN``, ``JR_SB_CLOSE``,
       ``JR_SB_ERASE_START``, ``JR_SB_ERASE``, ``JR_SB_RETIRE``, ``JR_REMAP``
     - above 272, and above 16 from a rebuild hand-over to the next root
   * - ``JR_CKPT_START``, ``JR_CKPT_ROOT``, and ``JR_SB_OPEN`` and
       ``JR_SB_CLOSE`` of checkpoint superblocks
     - above 256, and above 0 from a rebuild hand-over to the next root

While the room is at or below R, mm_mshr starts only the write-backs that a way
owes the running checkpoint, so evictions and threshold write-backs wait.
mm_ckpt also holds back a ``JR_SB_OPEN`` once 16 opens, and a
``JR_SB_ERASE_START`` or ``JR_SB_ERASE`` once 32 records of the two erase
kinds, have been accepted since the running checkpoint's start record, until its root
is acknowledged. Opens of checkpoint superblocks are neither
counted nor held. Opens of streams other than the map stream
already wait in mm_alloc once 10 have been accepted, so that the map stream
keeps at least 4.

mm_csr keeps ``JOURNAL_SIZE``, ``JOURNAL_HIGH`` and ``CACHE_LIMIT`` as written
and hands the block clamped values, which are also what a read returns:

- The journal in use holds at least R + 256 records, rounded up to an even
  count. A smaller ``JOURNAL_SIZE`` reads back as that size in bytes (1,060,864
  at the reset ``CACHE_LIMIT``).
- ``JOURNAL_HIGH`` in use is at most N - R for the size in use. A larger value
  reads back as N - R.
- ``CACHE_LIMIT`` is never clamped. A write of it changes R, and with it the
  values in use of the two journal registers.

The clamps take effect one cycle after the write. Software writes
``CACHE_LIMIT`` first, reads ``JOURNAL_SIZE`` back, and reserves that many
bytes at ``JOURNAL_BASE`` before the format, since the journal in use can be
larger than the value written.

Checkpoint triggers
~~~~~~~~~~~~~~~~~~~

A checkpoint starts when ``CTRL.enable`` is set, none is running and any of
these holds:

- The fill has reached the ``JOURNAL_HIGH`` in use. A value of 0 therefore
  starts a checkpoint whenever none runs.
- ``CKPT_CLOSES`` or more ``JR_SB_CLOSE`` records have been accepted since the
  last start record was accepted. Closes of checkpoint superblocks count, and
  so do closes accepted while a checkpoint runs. The count is cleared when a
  start record is accepted, and it starts at 0 after a reset, so closes
  accepted before a reset or a power cut do not count.
- A ``JR_TRIM`` or ``JR_UNC`` record waits at the reserve.

A flush never starts a checkpoint. The start record sets every cause bit whose
condition holds in the cycle the sequence takes the trigger. A trigger that
holds while a checkpoint runs is taken once its root is acknowledged.

The start record is accepted within 16 records from the first cycle in which a
trigger holds and no checkpoint runs. ``JOURNAL_FILL`` counts accepted records,
and it leads the records acknowledged by at most 34 (32 in flight, one in the
accepted stage and one even record waiting for its pair). A trim or mark that
waits at the reserve is accepted only after the root of the checkpoint it
started moves the tail, and no cycle bound is given for that.

Flush
~~~~~

mm_ckpt answers a flush request once every record accepted up to the cycle of
the request has been acknowledged. The request is raised when every write and
trim accepted before the flush has completed, and each of those commands
completed only after its own records. Their directory and block-table changes
were journaled before they were made. A flush programs nothing and erases
nothing, and it writes no record of its own.

Updates that complete after the flush was accepted are not covered by it, and
neither are write-backs still in flight. A write-back that has not updated the
directory leaves the map entries it carries to the token scan of a rebuild.

Registers
=========

The APB slave has a 12-bit address and 32-bit registers. Each access completes
without wait states (``pready`` high), except one whose access phase falls on
the first edge after reset (see `Reset and initialization`_), and a read has no
side effect. The slave answers with ``pslverr`` high, and the access changes
nothing, in two cases:

- a read or write of an offset that no register occupies (the read returns 0),
- a write to a register of access RO.

The access types are RO (read only), RW, W1C (write 1 to clear a bit), RC (a
write of any value clears the counter, and is not an error) and WO (reads 0).
Bits outside the fields given below read 0 and ignore writes, and
``include/mm_regs.h`` gives each field mask.

.. list-table::
   :header-rows: 1
   :widths: 12 22 11 13 42

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4D_0001
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 enable. Bit 1 format (write 1 to start, reads 0). Bit 2 keep
       grown bad blocks across the format started by the same write (reads 0,
       see `Grown bad blocks across a format`_)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - bit 0 init done (all sweeps finished), bit 1 format busy (from the
       write that starts a format until it ends), bit 2 format
       done (directory, block table and journal written, held until reset),
       bit 3 ready (commands accepted), bit 4
       rebuild busy, bit 5 rebuild done (held until reset)
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bits 11:0, one per event (see `Interrupts`_)
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 11:0, same bits as ``IRQ_STATUS``
   * - 0x014
     - ``UNC_LPN``
     - RO
     - 0
     - bits 30:0, LPN of the latest uncorrectable read of a data page. Host
       reads set it,
       and so do GC reads of a data slot whose swap to the uncorrectable value
       won. A GC read whose swap lost, and an uncorrectable map-page read, leave
       it unchanged. When a host read and a GC read report in the same cycle,
       the host read's LPN is kept.
   * - 0x018
     - ``FREE_COUNT``
     - RO
     - 0
     - bits 12:0, free superblocks above the rebuild floor, reserves not
       counted. It reads 0 while the pool holds REBUILD_FLOOR superblocks or
       fewer. The pool sweeps change it after reset (see `Reset and
       initialization`_)
   * - 0x020, 0x024
     - ``CACHE_BASE_LO``, ``_HI``
     - RW
     - 0
     - map-cache base, address bits 31:0 in ``_LO`` and 39:32 in bits 7:0 of
       ``_HI``, as for every base below. Each base must be 4 KiB aligned
   * - 0x028, 0x02C
     - ``DIR_BASE_LO``, ``_HI``
     - RW
     - 0
     - directory base
   * - 0x030, 0x034
     - ``BLK_BASE_LO``, ``_HI``
     - RW
     - 0
     - block-table base
   * - 0x038, 0x03C
     - ``SUMMARY_BASE_LO``, ``_HI``
     - RW
     - 0
     - summary buffers base
   * - 0x040, 0x044
     - ``GC_BASE_LO``, ``_HI``
     - RW
     - 0
     - GC buffer base
   * - 0x048, 0x04C
     - ``JOURNAL_BASE_LO``, ``_HI``
     - RW
     - 0
     - journal base
   * - 0x050, 0x054
     - ``WB_BASE_LO``, ``_HI``
     - RW
     - 0
     - write-buffer base
   * - 0x058
     - ``WB_SLOTS``
     - RW
     - 0
     - bits 30:0, write-buffer ring size in slots
   * - 0x05C
     - ``COLD_PAGES``
     - RW
     - 32
     - bits 15:0, writes of at least this many pages go to the host-cold
       stream
   * - 0x060
     - ``PAD_TIMEOUT``
     - RW
     - 4096
     - bits 15:0, cycles before a partly filled program unit is padded. At 0
       a partly filled unit is padded at once. A GC unit, and a map unit
       while a map superblock is relocated, is padded only once no relocation
       of the victim is on its way, so each victim ends with at most one
       padded unit at any setting
   * - 0x064
     - ``DIRTY_WAYS``
     - RW
     - 8
     - bits 4:0, dirty ways in a set above which a write-back starts. At 16
       and above no write-back starts on this count
   * - 0x068
     - ``FREE_LOW``
     - RW
     - 8
     - bits 12:0, low watermark in superblocks, compared with
       ``FREE_COUNT``. GC takes data victims while ``FREE_COUNT`` is below it,
       and also while it is at or below ``FREE_CRITICAL``, so either order of
       the two watermarks is legal
   * - 0x06C
     - ``FREE_CRITICAL``
     - RW
     - 6
     - bits 12:0, critical watermark in superblocks, compared with
       ``FREE_COUNT`` and at least MAP_VICTIM_MIN + 2 (6 at the default
       geometry). Host streams take no superblock while ``FREE_COUNT`` is at
       or below it. At a higher value at most (SUPERBLOCKS -
       ``FREE_CRITICAL`` - MAP_VICTIM_MIN - 8 - REBUILD_FLOOR) x (DATA_SLOTS -
       UNIT_SLOTS) LPNs may hold data (written and not trimmed
       since the format), or host writes can stay held at the watermark
       (values for the built geometries in the reserve argument of the
       architecture)
   * - 0x070
     - ``DIE_CAP``
     - RW
     - 2
     - bits 3:0, operations outstanding per die at the controller. At 0 no
       flash operation is sent
   * - 0x074
     - ``WEAR_THRESHOLD``
     - RW
     - 64
     - bits 15:0, erase-count gap that starts a wear-leveling swap. A swap
       starts when the highest erase count of a free superblock exceeds the
       lowest of a closed one by more than this
   * - 0x078
     - ``CACHE_LIMIT``
     - RW
     - 0x1F10
     - bits 4:0 ways a map miss may take in each set (1 to 16), bits 12:8 the
       number of low set-index bits in use (values from the set-index width up
       mean all sets). A test and diagnostic setting that shrinks the map cache
       without a new build. Software leaves it at its reset value. It sets the
       journal reserve (`Room`_) and the map pages in each pass of the swaps
       of a rebuild.
   * - 0x080, 0x084
     - ``BAD_TABLE_BASE_LO``, ``_HI``
     - RW
     - 0
     - factory bad-block table base (see `Factory bad blocks`_)
   * - 0x088
     - ``SPARE_LIMIT``
     - RW
     - 0x1FFF
     - bits 12:0 spares of each plane that may be used, factory and run-time
       together. A plane whose count of used spares has reached the limit has
       no spare left for a program or erase fail.
   * - 0x08C
     - ``BAD_TABLE_COUNT``
     - RW
     - 0
     - bits 23:0 entries in the factory bad-block table, read by the next
       format
   * - 0x090
     - ``JOURNAL_SIZE``
     - RW
     - 0x20_0000
     - bits 23:5, journal size in bytes (see `Journal`_), written only before
       a format. Reads back the size in use, clamped as in `Room`_
   * - 0x094
     - ``JOURNAL_HIGH``
     - RW
     - 65,024
     - bits 19:0, fill in records that starts a checkpoint. Reads back the
       value in use, at most the record count minus the reserve (`Room`_)
   * - 0x098
     - ``CKPT_CLOSES``
     - RW
     - 16
     - superblock closes that start a checkpoint, bits 15:0. A write of 0 is
       stored as 1 and reads back 1
   * - 0x09C
     - ``REBUILD``
     - RW
     - 0
     - bit 0 start (write 1 while ``CTRL.enable`` is 0, init done is set
       and no format runs, reads 0). A start at any other time is ignored
   * - 0x0A0
     - ``REBUILD_RESULT``
     - RO
     - 0
     - bit 0 the replay started from a complete root, bit 1 no record was
       acknowledged, bit 2 the journal is inconsistent and nothing was
       replayed, bit 3 a slot of the image named by the root read
       uncorrectable, erased or with a wrong token and was replaced (see
       `Checkpoint image`_), bit 4 a scanned token
       named an LPN or map page past the map and was dropped, bit 5 both
       copies of a block-table slot of the image were lost, bits 31:12
       sequence number of the head. Valid once rebuild done is set
   * - 0x0A4, 0x0A8
     - ``REBUILD_BASE_LO``, ``_HI``
     - RW
     - 0
     - rebuild region base (see `Rebuild region`_)
   * - 0x0F0
     - ``STAT_SNAPSHOT``
     - WO
     - 0
     - bit 0 copies every statistic to ``SNAP_*`` in one cycle. Bit 1 clears
       every counter in the same cycle (see `Statistics`_)
   * - 0x100 to 0x190
     - ``STAT_*``
     - RC
     - 0
     - 32-bit counters (see `Statistics`_). 0x15C is unmapped
   * - 0x168
     - ``JOURNAL_FILL``
     - RO
     - 0
     - records from the tail to the newest record accepted
   * - 0x194
     - ``SPARES_LEFT``
     - RO
     - see below
     - bits 12:0, fewest spares left in any plane
   * - 0x200 to 0x294
     - ``SNAP_*``
     - RO
     - 0
     - copy of the statistic at the offset minus 0x100, taken by the latest
       ``STAT_SNAPSHOT`` write with bit 0 set. 0x25C is unmapped

Statistics
----------

Every counter is 32 bits wide and wraps from 0xFFFF_FFFF to 0, and none
saturates. The unit named in the table below sends each event through a flop,
and the counts are exact once the block is idle. A counter can take more than
one in a cycle (``STAT_SLOTS_*`` up to 16, ``STAT_UNC_READS`` up to 2).

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 52

   * - Offset
     - Name
     - Unit
     - Counts
   * - 0x100
     - ``STAT_COMMANDS``
     - mm_cmd
     - commands accepted, including those completed at once with an error
       status (range, opcode, count or busy tag)
   * - 0x104
     - ``STAT_PAGE_OPS``
     - mm_cmd
     - page operations issued to the map (read, write and trim pages)
   * - 0x108
     - ``STAT_MAP_HITS``
     - mm_xlt
     - tag hits of every lookup and update that reaches the tags (the page
       operations, the write-buffer swaps of mm_alloc, GC and the rebuild),
       replays not counted
   * - 0x10C
     - ``STAT_MAP_MISSES``
     - mm_xlt
     - tag misses of the same requests, coalesced and parked ones included
       (replays not counted)
   * - 0x110
     - ``STAT_WRITEBACKS``
     - mm_mshr
     - map-page write-backs started
   * - 0x114
     - ``STAT_PROGRAMS``
     - mm_alloc
     - programs issued
   * - 0x118
     - ``STAT_FLASH_READS``
     - mm_sched
     - read descriptors issued
   * - 0x11C
     - ``STAT_SLOTS_HOT``
     - mm_alloc
     - host-hot data slots programmed, pads excluded
   * - 0x120
     - ``STAT_SLOTS_COLD``
     - mm_alloc
     - host-cold data slots programmed, pads excluded
   * - 0x124
     - ``STAT_SLOTS_GC``
     - mm_alloc
     - GC slots programmed, pads excluded
   * - 0x128
     - ``STAT_SLOTS_MAP``
     - mm_alloc
     - map-stream slots programmed, pads excluded
   * - 0x12C
     - ``STAT_ERASES``
     - mm_gc
     - superblock erases finished
   * - 0x130
     - ``STAT_GC_VICTIMS``
     - mm_gc
     - victims taken by GC, wear-leveling victims and released checkpoint
       superblocks included
   * - 0x134
     - ``STAT_MAP_VICTIMS``
     - mm_gc
     - map superblocks taken as victims
   * - 0x138
     - ``STAT_WEAR_SWAPS``
     - mm_gc
     - wear-leveling victims taken
   * - 0x13C
     - ``STAT_RELOCATED``
     - mm_gc
     - slots and map pages whose relocation swap won
   * - 0x140
     - ``STAT_LOST_SWAPS``
     - mm_gc
     - relocation swaps that lost to a newer write or trim
   * - 0x144
     - ``STAT_MAP_RESERVE_OPENS``
     - mm_gc
     - times the map stream opened its reserve
   * - 0x148
     - ``STAT_PROG_FAILS``
     - mm_fail
     - program statuses with status 1 (program fail)
   * - 0x14C
     - ``STAT_ERASE_FAILS``
     - mm_fail
     - erase statuses with status 2 (erase fail)
   * - 0x150
     - ``STAT_RETIRED``
     - mm_fail
     - superblocks retired at their erase
   * - 0x154
     - ``STAT_REMAPS``
     - mm_fail
     - block-table remaps written for program and erase fails. Factory remaps
       and refused remaps, which write only the retired bit, are not counted
   * - 0x158
     - ``STAT_MAP_LOST``
     - mm_gc
     - map pages lost to an uncorrectable read during map-superblock
       relocation, whose directory entry took the lost-page marker
   * - 0x160
     - ``STAT_CHECKPOINTS``
     - mm_ckpt
     - checkpoints whose root was acknowledged
   * - 0x164
     - ``STAT_JOURNAL_RECORDS``
     - mm_ckpt
     - journal records acknowledged. The write-backs and uncorrectable map
       fills of a rebuild count too, although they take no journal slot
   * - 0x16C
     - ``STAT_READ_COMMANDS``
     - mm_cmd
     - read commands accepted and not completed at once with an error status
   * - 0x170
     - ``STAT_WRITE_COMMANDS``
     - mm_cmd
     - write commands, as for reads
   * - 0x174
     - ``STAT_TRIM_COMMANDS``
     - mm_cmd
     - trim commands, as for reads
   * - 0x178
     - ``STAT_FLUSH_COMMANDS``
     - mm_cmd
     - flush commands, as for reads
   * - 0x17C
     - ``STAT_READ_PAGES``
     - mm_cmd
     - read pages issued to the map
   * - 0x180
     - ``STAT_WRITE_PAGES``
     - mm_cmd
     - write pages issued to the map
   * - 0x184
     - ``STAT_TRIM_PAGES``
     - mm_cmd
     - trim pages issued to the map
   * - 0x188
     - ``STAT_COALESCED``
     - mm_xlt
     - tag misses that found their map page loading and joined its miss entry
       (replays not counted), a part of ``STAT_MAP_MISSES``
   * - 0x18C
     - ``STAT_UNC_READS``
     - mm_cmd, mm_gc
     - host read pages that completed uncorrectable (a failed flash read or an
       entry holding the uncorrectable value), and GC reads of a data slot
       whose swap to the uncorrectable value won. Each raises ``IRQ_STATUS``
       bit 1
   * - 0x190
     - ``STAT_MAP_UNC_FILLS``
     - mm_mshr
     - map-page fills with the uncorrectable value, after a failed flash read
       or from a directory entry that holds the lost-page marker

The slot counters count the slots of each program that mm_alloc issues, in the
planes of its mask. Data that is programmed again after a program fail counts
again, just as the new program counts in ``STAT_PROGRAMS``, so the four
counters give the slots written to flash. Pads, summary slots and the slots of
checkpoint images count in none of them.

The page counters add up to ``STAT_PAGE_OPS``, and the four command counters
add up to ``STAT_COMMANDS`` less the commands completed at once with an error
status. Two statistics are levels rather than counters. They are not cleared,
and a write to them is an RO write.

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 52

   * - Offset
     - Name
     - Unit
     - Level
   * - 0x168
     - ``JOURNAL_FILL``
     - mm_ckpt
     - records from the tail to the newest record accepted, bits 19:0
   * - 0x194
     - ``SPARES_LEFT``
     - mm_fail
     - min(``SPARE_LIMIT``, 8,191 - ``SUPERBLOCKS``) less the most spares
       used by one plane since the last format (factory and run-time spares
       together), or 0 when that is negative. After a reset it reads
       min(``SPARE_LIMIT``, 8,191 - ``SUPERBLOCKS``) until the first format or
       rebuild. It follows a spare taken or a ``SPARE_LIMIT`` write within
       three cycles

A write of any value to a counter clears it, and an event of the counter in
that cycle is lost. Software that needs a consistent set uses
``STAT_SNAPSHOT`` instead:

- A write with bit 0 set copies every counter and both levels into
  ``SNAP_*`` in one cycle. Each copy holds the value of its statistic in the
  access cycle of the write and keeps it until the next such write.
- A write with bit 1 set clears every counter in the same cycle. An event of
  that cycle is not lost, because the cleared counter starts from it. With
  both bits set, the copies and the cleared counters split the events exactly,
  so successive snapshots add up to the totals.
- A write with neither bit set does nothing. The copies read 0 after reset.

Interrupts
----------

Each event sets its bit in ``IRQ_STATUS`` whatever ``IRQ_ENABLE`` holds, and
software clears a bit by writing 1 to it. An event in the cycle of the write
keeps its bit set. ``irq`` is a flop and is high in the cycle after any bit of
``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.

.. list-table::
   :header-rows: 1
   :widths: 6 20 16 58

   * - Bit
     - Name
     - Unit
     - Raised
   * - 0
     - ``POOL_EMPTY``
     - mm_blk
     - once each time a host stream is refused a superblock
   * - 1
     - ``READ_UNC``
     - mm_cmd, mm_gc
     - with every update of ``UNC_LPN``, one for each event counted in
       ``STAT_UNC_READS``
   * - 2
     - ``MAP_UNC``
     - mm_mshr
     - by each fill counted in ``STAT_MAP_UNC_FILLS``
   * - 3
     - ``PROGRAM_FAIL``
     - mm_sched
     - by every program status with status 1
   * - 4
     - ``ERASE_FAIL``
     - mm_sched
     - by every erase status with status 2
   * - 5
     - ``SPARES_OUT``
     - mm_fail
     - each time a failed plane gets no spare and its superblock is marked for
       retirement
   * - 6
     - ``JOURNAL_FULL``
     - mm_ckpt
     - in each cycle in which a record other than a trim or mark waits because
       the room is down to the limit of its class (`Room`_)
   * - 7
     - ``REBUILD_DONE``
     - mm_rebuild
     - when a rebuild ends (``STATUS`` bit 4 falls), with ``REBUILD_RESULT``
       valid in the same cycle
   * - 8
     - ``REBUILD_ERROR``
     - mm_rebuild
     - together with bit 7 when the rebuild ends with ``REBUILD_RESULT`` bit 2
       (inconsistent journal) or bit 3 (bad image slot) set
   * - 9
     - ``RETIRED``
     - mm_fail
     - by each superblock counted in ``STAT_RETIRED``
   * - 10
     - ``MAP_LOST``
     - mm_gc
     - by each map page counted in ``STAT_MAP_LOST``
   * - 11
     - ``DRAM_ERROR``
     - mm_csr
     - by each read beat or write response that arrives with SLVERR or DECERR

A superblock marked for retirement is retired at its next erase, so bit 5 is
raised first and bit 9 later.

Reset and initialization
========================

``rst_n`` is asserted asynchronously and must be released synchronously to
``clk``. The block has one clock and one reset domain, so a reset always covers
all of it. A reset returns every control flop and every register to its reset
value, the statistics and their snapshot copies included. It leaves the
on-chip RAMs, which the sweeps overwrite before use, the DRAM regions and the
flash as they are.

No port accepts a transfer while ``rst_n`` is low or at the first rising edge of
``clk`` after ``rst_n`` rises (edge 1 below). Until then every valid and every
ready that the block drives is low, and so is ``irq``. The first edge at which
each port can take a transfer is as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Port
     - Signal
     - First transfer
   * - command
     - ``s_cmd_tready``
     - once all sweeps are done, ``CTRL.enable`` is set and no format or
       rebuild runs (``STATUS.ready``)
   * - flash status
     - ``s_fs_tready``
     - once the scheduler sweep is done
   * - DRAM read data and write response
     - ``m_axi_rready``, ``m_axi_bready``
     - edge 2
   * - APB
     - ``s_apb_pready``
     - edge 2
   * - completion, flash work, DRAM AR, AW and W
     - ``m_cpl_tvalid``, ``m_fw_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``,
       ``m_axi_wvalid``
     - edge 2 at the earliest

The registers can be accessed from the first cycle after ``rst_n`` rises, since
a setup phase in that cycle has its access phase at edge 2. An APB access phase
that is under way when ``rst_n`` falls, or that falls on edge 1, waits with
``pready`` low and completes at edge 2. It then returns the value of the
register after reset, and a write takes effect exactly once.

After reset each unit sweeps its tables, and ``STATUS.init_done`` is set once
all sweeps are done. The pool sweep links every superblock into the free pool
and then takes the two reserves from it, so ``FREE_COUNT`` rises from 0 while
the sweep runs and reads ``SUPERBLOCKS`` - 2 - REBUILD_FLOOR from init done
until the first superblock is taken. A format sweeps the pool in the same way and leaves out
the retired superblocks it keeps.

Some work of the old drive goes on after ``CTRL.enable`` is cleared:

- GC finishes the victim it holds, which can take longer than an erase.
- Every slot placed in a program unit is programmed and answered. A partly
  filled unit is padded within ``PAD_TIMEOUT``, and a failed program gets its
  remap.
- A running checkpoint finishes the write-back of its dirty map pages.

A format waits for all of it with format busy set, so that no completion of
the old drive reaches the tables of the new one. GC takes no new victim and no
checkpoint writes its start record while format busy is set. A checkpoint takes
its superblock and programs its image only while ``CTRL.enable`` is set, and
the format drops a checkpoint that is still running, as a reset would.

No root can be relied on to free journal room during this wait, and no victim
returns a superblock to the pool, so the block gives the old drive what it has
left:

- A record that finds no room in the journal (`Room`_), or that the open limit
  of a running checkpoint holds, is acknowledged without being written, and so
  is every later record until the format clears the journal. ``JOURNAL_FILL``
  does not count them.
- Superblocks are taken down to an empty pool. Host streams pass
  ``FREE_CRITICAL``, and every stream can take the rebuild floor.

A take that meets an empty pool with its reserve used still waits, and format
busy then stays set until a reset. The old drive is given up at the format
write. A power cut before format busy clears can leave a journal that does not
match the flash, so after such a cut software formats again and does not start
a rebuild.

A format also returns the parts of the block that hold the old map, pool or
streams to their state after reset. The map-cache tags are swept again, so no
map page stays cached, every stream takes a new superblock from the new pool
at its next write, and GC keeps no pending victim. Format done waits for the
tag sweep. A format written without a reset therefore leaves the block as a
reset and a format would, except that the registers, the statistics and the
interrupt status keep their values, the versions of mm_xlt and the checkpoint
numbers go on from the last ones handed out, and closes accepted before the
format count toward ``CKPT_CLOSES``. The first root after the format names a
start record written after it.

Software starts the block as follows:

1. Write the region bases, ``WB_SLOTS`` and any other settings.
2. Place the factory bad-block table in DRAM and write its base and entry
   count to ``BAD_TABLE_BASE`` and ``BAD_TABLE_COUNT``.
3. Write 1 to ``CTRL.format`` while ``CTRL.enable`` is 0.
4. Poll ``STATUS`` until format busy is clear. Format done is held from the
   first format until reset, so only format busy shows the end of a later one.
5. Write 1 to ``CTRL.enable``. Commands are accepted from then on.

The pool sweep of a format takes every superblock as erased and erases
nothing, so the flash of a drive that was written must be erased before
``CTRL.enable`` is set after the format, for example when a rebuild ends with
``REBUILD_RESULT`` bit 2 or bit 5, or with bit 3 and software chooses to
format. After a reset the erase can come before the format. After traffic
without a reset the block can still send programs until format busy clears, so
the erase must come after that.

After a power cut (third release) the block is started with a rebuild instead
of a format:

1. Reset the block, the front end, the DRAM interconnect and the channel
   controllers together.
2. Write the region bases, ``REBUILD_BASE`` included, ``WB_SLOTS`` and the
   other settings, with the same ``JOURNAL_BASE`` and ``JOURNAL_SIZE`` as
   before the cut.
3. Place the factory bad-block table in DRAM and write ``BAD_TABLE_BASE`` and
   ``BAD_TABLE_COUNT``, as for a format. A rebuild that finds no root formats
   the block table and maps the table again.
4. Poll ``STATUS`` until init done is set.
5. Write 1 to ``REBUILD.start`` while ``CTRL.enable`` is 0.
6. Poll ``STATUS`` until rebuild done is set, and read ``REBUILD_RESULT``. With
   bit 2 or bit 5 set the map must not be used, and software formats the
   drive. With bit 3 alone the map can be used with the losses
   given in `Checkpoint image`_.
7. Write 1 to ``CTRL.enable``.
8. The front end replays its kept trims and unfreed ring slots as ordinary
   commands (see `Front-end duties after a power cut (third release)`_).

A start is ignored before init done, during a format and while ``CTRL.enable``
is set, and a format is ignored while a rebuild runs. A rebuild must follow a
reset, because GC and the journal writer can still be busy for a while after
``CTRL.enable`` is cleared, and the rebuild takes over their paths. The command
port stays not ready from the start until ``CTRL.enable`` is written after
rebuild done, so a command sent during a rebuild waits on the port and is
accepted as usual once the block is enabled. When the fill has reached
``JOURNAL_HIGH`` at that write, the port stays not ready, and GC idle, until
the first checkpoint has finished its write-back step, about four cycles per
map-cache set in use.

From the hand-over after the map-page step to rebuild done, the rebuild works
through the translation pipeline, and the block writes map pages back as it
does for host traffic. No checkpoint runs before ``CTRL.enable`` is set, so
the write-backs and the ``JR_UNC`` of uncorrectable map fills of a rebuild are
acknowledged without a journal slot, and the journal reserve holds back no
write-back. A later rebuild finds the copies they wrote by the scan of the map
superblocks opened after the head. The rebuild room of the journal (`Room`_)
holds the open and close records of those map superblocks. The rebuild ends
with a write-back of every dirty map page, so the first checkpoint after it
writes back no page that the rebuild dirtied.

After a rebuild the journal writer clears up to 32 slots after the head
before its first record, so software must not expect the old contents of
those slots to survive. A superblock that the replay does not name and the
scan did not read is loaded as free when page 0 of each of its blocks reads
erased and the block table counts no valid slot in it. Every other superblock
that the replay does not show erased is loaded as closed and erased by GC
before it is written again.

Factory bad blocks
------------------

The factory bad blocks are listed in a table that software places in DRAM
before a format. Entry i is the 32-bit word at ``BAD_TABLE_BASE`` + 4 x i, for
i from 0 to ``BAD_TABLE_COUNT`` - 1. The base must be 4 KiB aligned like every
region, and its bits 11:0 are ignored. Eight entries share a 256-bit beat, entry
8k in bits 31:0.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 31:22
     -
     - ignored
   * - 21:10
     - superblock
     - the superblock of the bad block
   * - 9:2
     - die
     -
   * - 1:0
     - plane
     -

A format first writes every block-table entry as good. It then reads the table
in entry order and maps each entry onto a spare of its own die and plane. The
spares of a plane are the physical blocks from ``SUPERBLOCKS`` up, taken in
table order, so the k-th in-range entry of a plane (counting from 0) gets block
``SUPERBLOCKS`` + k. Its block-table entry gets physical block = superblock,
that spare, switch page 0 and state remapped, and its bit in the
remapped-block bitmap is set. Every read, program and erase of the block then
addresses the spare. The rules for unusual tables are:

- The entries may come in any order. The order decides only which spare each
  block gets.
- An entry outside the geometry (superblock, die or plane out of range) is
  passed over and takes no spare.
- A block listed twice takes two spares and ends on the later one.
- A plane has 8,191 - ``SUPERBLOCKS`` spare numbers (0x1FFF means no spare).
  An entry of a plane whose spare numbers are used up is passed over, and its
  block stays in use, so software must not list more blocks of one plane.
  ``SPARE_LIMIT`` is not applied to the table. Spares taken at run time for
  program and erase fails continue from the next unused spare of the plane,
  and ``SPARE_LIMIT`` bounds the factory and run-time spares together.
- The table is read during the format only, and each format maps the table as
  it then stands. A count of 0 maps nothing.

Grown bad blocks across a format
--------------------------------

Software writes bit 2 of ``CTRL`` together with bit 1 to start a format that
keeps the grown bad blocks of the block table it replaces. Such a format reads
every entry of the old table before it writes the new one. The table must have
been written by an earlier format of the same geometry and ``BLK_BASE``.

- An entry in state remapped keeps its spare with switch page 0, so the spare
  serves the whole block, and its bitmap bit is set. Its physical block is the
  superblock.
- An entry keeps its retired bit. A superblock with the bit in any entry, which
  covers a superblock retired before the format and one marked since its last
  erase, stays out of the free pool.
- Every other field is written as in a plain format. The erase and valid counts
  are 0 and the summary-lost bit is clear, so wear leveling starts again from
  equal counts.
- The spare count of each plane continues one above the highest spare that a
  kept entry names, so a spare left behind by an erase fail is never taken
  again.
- The factory table is then mapped as in a plain format, on spares that follow
  the kept ones. A block listed again takes a new spare, so software that keeps
  grown bad blocks normally writes ``BAD_TABLE_COUNT`` as 0.

A format with bit 2 clear forgets the grown bad blocks and retired
superblocks and starts from the factory table alone.

Settings must not change while ``CTRL.enable`` is set, and a format must not be
started while a command is in flight. The block does not check the second
rule, and a format that meets commands in flight leaves the map and the pool
inconsistent.

A reset in mid-traffic drops all commands in flight, and none of them completes.
A descriptor that was partly sent on the flash work port is abandoned. The front
end, the DRAM interconnect and the channel controllers must be reset with the
block, so no completion, response or status from before the reset reaches it
afterwards. Dirty map-cache pages are lost, so software formats the drive again
before use (from the third release, a rebuild recovers the map instead).

Requests that meet
==================

Two requests meet when they touch the same LPN, map page, write-buffer slot or
DRAM line while both are in flight. The outcomes at the ports are as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Two writes, a write and a trim, or a read and a write or trim of one LPN,
       in flight together
     - The order is free. The page ends as exactly one of the writes or trims,
       and a read returns one of the values the entry held while the read was
       in flight. Commands with overlapping ranges are resolved page by page,
       so one command can win some pages and lose others.
   * - A read accepted after the completion of a write or trim of its LPN was
       accepted
     - The read sees that write or trim, or a later one.
   * - A flush and earlier writes and trims
     - The flush completes after the completions of all writes and trims
       accepted before it.
   * - A flush and later commands
     - Later commands are not held back, and their completions may come before
       the completion of the flush.
   * - A release of a write-buffer slot and a read that saw the slot
     - The release comes after the read-page-from-write-buffer descriptor (or
       the command done with action 2) of that read.
   * - A release and the command done of the write that filled the slot
     - The order is free.
   * - A read of a page whose data is still being programmed
     - The read gets the write buffer until the program completes and its entry
       moves to the PPA, and a flash read afterwards. Both return the same data.
   * - A request and the eviction of its map page
     - The request misses cleanly and the page is loaded from the location the
       directory holds, which is its newest flash copy. The result is as if no
       eviction had taken place.
   * - A request to a map page that is being written back
     - The request hits the WRITING page. An update is applied and dirties the
       page again, so it is written back later and is not lost when the page is
       evicted.
   * - A trim across a map page that is still loading
     - The trim page waits on the miss entry and is applied after the fill. The
       completion of the trim follows its application.
   * - Several misses to one map page
     - They share one flash read. Each completes as a hit would after the fill.
   * - An uncorrectable map page
     - Each page waiting on it completes with ``ST_UNCORRECTABLE``, and later
       reads of its 4,096 LPNs do too until each is written or trimmed. Writes
       and trims of them work as usual. The map-page uncorrectable interrupt is
       raised.
   * - A host write and a GC relocation of one LPN (second release)
     - The host write wins.
   * - Two commands with the same tag
     - The second completes with ``ST_TAG_BUSY`` and the first is not affected.

Front-end duties after a power cut (third release)
==================================================

The front end frees ring slots in ring order, and after a power cut it replays
each slot it has not freed, in ring order, once the rebuild is done. It also keeps
each completed trim in power-protected memory, in order with the ring slots,
until all earlier ring slots have been freed. After a power cut it replays the
kept trims and the unfreed slots together in that order.

Next-hop resolver interface specification
=========================================

The next-hop resolver sits between the label-switching engine's main output and the traffic manager.
For every frame it turns the 16-bit next hop that the engine gives into a destination (12 bits) for
the traffic manager, an adjacency (16 bits) for the egress rewrite and a backup flag. A next hop names
one path or an ECMP group. A group picks one of its paths with a flow hash of the frame's headers.
Every path has a primary and an optional backup, and a protection state per link or neighbour that
hardware events set down moves traffic to the backup within a few cycles. Software changes next hops
in transactions that take effect from an exact packet sequence number, as the engine's ILM does, so a
group change is hitless. The resolver never changes a frame's bytes. A frame it cannot resolve is
dropped with exactly one cause.

This document is the contract at the ports and registers of ``cal_nhr_top``. Where it is silent the
engine's specification (Calistoga-LSR interface specification) holds for the bus rules, the
transaction rules and the register conventions, and this document says where it departs.

Clock, reset and parameters
---------------------------

The block has one clock ``clk`` (533 MHz target) and one synchronous, active-high reset ``rst``.

==================  ========  ==============================================================
parameter           default   meaning
==================  ========  ==============================================================
``NH_ENTRIES``      16,384    next-hop table entries, a power of two from 4,096 to 65,536
``BUCKETS``         16,384    bucket table entries, a power of two from 4,096 to 65,536
``PATHS``           4,096     path table entries, a power of two from 2,048 to 65,536
==================  ========  ==============================================================

While ``rst`` is high no port accepts a transfer. From the first clock edge with ``rst`` high
``in_ready`` is low, the output shows no valid segment, the AXI ready signals are low and ``irq`` is
low, and protection events are ignored. A frame in flight on the output when reset arrives is cut
without an end, so the traffic manager must share the resolver's reset. A frame that the engine was
sending when the resolver's reset arrived continues on the engine's side, and the resolver's contract
checker hunts for the next start after reset, so the rest of it is discarded as one contract event.
``in_ready`` and the AXI ready signals rise one cycle after ``rst`` falls, and the first beat and the
first access after that are served normally.

After reset every counter is zero, every register holds its reset value, every protection group is
down and every event flag is clear. A reset of the resolver alone cannot know which links failed
before or during it, so software brings each group up once it knows the link is live. The tables are
cleared by a sweep (see `Clear sweep`_).

Ports
-----

Buses pack four segments ``s`` = 0 to 3 from bit 0 upwards, as the engine's do.

====================  =====  ======  ==============================================================
port                  dir    width   meaning
====================  =====  ======  ==============================================================
``clk``               in     1       clock
``rst``               in     1       synchronous reset, active high
``in_valid``          in     4       segment carries data
``in_start``          in     4       first segment of a frame
``in_end``            in     4       last segment of a frame
``in_empty``          in     20      unused bytes at the top of an end segment
``in_error``          in     4       MAC error or abort on this frame
``in_port``           in     8       source port, on start segments
``in_data``           in     1024    data, byte 0 of segment ``s`` in bits ``256*s+7:256*s``
``in_nh``             in     64      next hop, 16 bits per segment, on start segments
``in_ttl``            in     32      IP TTL metadata, 8 bits per segment, on start segments
``in_ttl_valid``      in     4       ``in_ttl`` of this start segment is meaningful
``in_ready``          out    1       the input beat is taken
``out_valid``         out    4       as the input
``out_start``         out    4       as the input
``out_end``           out    4       as the input
``out_empty``         out    20      as the input
``out_error``         out    4       as the input
``out_port``          out    8       source port, passed through
``out_data``          out    1024    data, unchanged
``out_dest``          out    48      destination, 12 bits per segment, on start segments
``out_adj``           out    64      adjacency, 16 bits per segment, on start segments
``out_backup``        out    4       the frame was sent to its path's backup
``out_ttl``           out    32      passed through from ``in_ttl``
``out_ttl_valid``     out    4       passed through from ``in_ttl_valid``
``out_ready``         in     1       the output beat is taken
``prot_valid``        in     4       one protection event per lane
``prot_group``        in     40      protection group of each lane, 10 bits per lane
``s_axi_*``           io             AXI4-Lite slave, 12-bit address, 32-bit data
``irq``               out    1       interrupt
====================  =====  ======  ==============================================================

The input ports connect port for port to the engine's main output (``out_nh`` to ``in_nh``).

The segmented bus
-----------------

Both buses follow the engine's bus rules: four 32-byte segments a beat, a frame from its start
segment through consecutive valid segments to its end segment, invalid segments and idle beats
anywhere, at most two start segments a beat, no FCS, metadata only on start segments. The differences
are these:

- A frame may start and end in one segment. Frames are at least 29 bytes, because a pop in the
  engine can leave 29 bytes. A beat can therefore end three frames.
- The input has a beat-level ready. A beat is taken in a cycle in which ``in_ready`` is high. The
  resolver holds ``in_ready`` high at 400 Gb/s whenever ``out_ready`` is high.
- The output places a frame's segments in order, but not necessarily in the segment positions they
  had at the input. A beat on the output carries at most two start segments.

On the output, a beat is transferred in a cycle in which ``out_ready`` is high, and a beat with any
valid segment is held unchanged while ``out_ready`` is low. ``error`` is set only on the end segment of
a frame, ``empty`` is zero except on end segments, and ``out_dest``, ``out_adj``, ``out_backup``,
``out_ttl`` and ``out_ttl_valid`` are zero except on start segments.

Input contract checking
~~~~~~~~~~~~~~~~~~~~~~~

The resolver uses the engine's contract checker, with the one-segment frame allowed.

=====================================================  =========================================================
violation                                              handling
=====================================================  =========================================================
valid segment without ``start`` outside a frame        discarded with every following segment up to the next
                                                       start (hunting), counted as one contract event
third or later ``start`` in one beat                   that frame is refused whole as CONTRACT and takes no
                                                       number, and its remaining segments are discarded. A
                                                       frame open at that start is aborted with cause
                                                       CONTRACT, as by a start inside a frame
start segment with nonzero ``empty`` and no ``end``    refused whole as CONTRACT, takes no number, and its
                                                       remaining segments are discarded without a count
``start`` inside a frame                               the open frame is aborted with cause CONTRACT after its
                                                       last segment, and the new frame begins
nonzero ``empty`` without ``end`` inside a frame       the open frame is aborted with cause CONTRACT before
                                                       this segment, one contract event is counted, and the
                                                       checker hunts without further counts
=====================================================  =========================================================

A segment with nonzero ``empty`` and no ``end`` among the discarded segments of a refused frame counts
one contract event, and the checker hunts. After reset the checker hunts. An aborted frame whose start
has left sends every segment it received, the last with ``error``. The output holds the last segment
of an open frame until the frame's next segment or its abort arrives, so the traffic manager never
sees a frame without an end.

Frames, numbers and windows
---------------------------

Every frame whose start segment is taken is accepted. Its first three segments (96 bytes, or fewer
when the frame is shorter) are its header window. The window completes in the beat that carries the
frame's third segment, its end segment or its abort, whichever comes first. A frame whose start
segment is the only one of the beat can therefore complete its window one or more beats later.

When the window completes, the frame takes its sequence number and its epoch (the committed tag).
Numbers count from 0 after reset with 32 bits and wrap, and are compared by the sign of their 32-bit
difference. Windows complete in arrival order, so numbers follow arrival order. Frames whose windows
complete in the same beat share an epoch, and so fall on the same side of a commit boundary. Two
frames that start in one beat fall on different sides when their windows complete in different
beats. A frame whose window waits for input holds up no commit. ``SEQ_NEXT`` reads the next number to
be bound.

The resolver holds at most 120 frames and 64 beats of data in front of its output registers. A frame
counts from the edge that takes its start segment until the output moves the start into its output
registers or drops the frame, and a beat with data counts from the edge that takes it until the
output reads it from the data FIFO. ``in_ready`` is low when either limit could be exceeded by the
next beat, so no beat is refused and no queue overflows. The output holds up to four more frames and
20 more segments, so between the ports at most 124 frames (start taken, start not yet sent or dropped)
and 276 segments are held. With ``out_ready`` high and traffic at or below 400 Gb/s ``in_ready`` stays
high.

Resolution
----------

Each frame is resolved from its next hop (``in_nh`` of its start segment), its epoch and its flow
hash. The tables are these:

=============  ============  ================================================================
table          entries       content of an entry
=============  ============  ================================================================
NH             NH_ENTRIES    control nibble (sel, pend, tag, live) and two slots
buckets        BUCKETS       valid and a 16-bit path index
paths          PATHS         primary and backup hop
protection     1,024         down bit and event flag, in flops
=============  ============  ================================================================

An NH slot is 22 bits: a 2-bit type (DROP 0, PATH 1, GROUP 2, 3 undefined), a 16-bit index and a 4-bit
``k``. A PATH slot's index is a path index. A GROUP slot's index is the base of an array of 2^k
buckets, with the base a multiple of 2^k. A hop is 39 bits: valid, a 10-bit protection group, a 16-bit
adjacency and a 12-bit destination.

The control nibble and the epoch choose the slot exactly as in the engine's ILM. The frame uses slot
!sel when pend is set and tag equals its epoch, otherwise slot sel when live is set, and otherwise the
entry misses. The resolution then runs as follows, and the first cause that applies drops the frame:

1. A next hop at or above ``NH_ENTRIES`` is dropped as NH_RANGE. No table is read.
2. While the clear sweep runs, every frame is dropped as NH_MISS without a table read.
3. An entry that misses, or whose chosen slot is DROP or undefined, is dropped as NH_MISS.
4. A PATH slot gives the path index. A GROUP slot reads the bucket at ``base | (hash & (2^k - 1))``.
   A GROUP slot with ``k`` above 12, a base that is not a multiple of 2^k, or ``base + 2^k`` above
   ``BUCKETS`` is dropped as BUCKET_INVALID without a bucket read. A bucket that is not valid is
   dropped as BUCKET_INVALID. A valid bucket gives the path index.
5. A path index at or above ``PATHS``, or a path whose primary is not valid, is dropped as
   PATH_INVALID.
6. When the primary's protection group is up, the frame takes the primary's destination and
   adjacency with the backup flag clear. When it is down and the backup is valid and its group is up,
   the frame takes the backup's destination and adjacency with the backup flag set. Otherwise it is
   dropped as PATH_DOWN.

A frame aborted by the contract checker is dropped as CONTRACT whatever its resolution gave. A frame
with a MAC error (``in_error`` on its end segment) is resolved and forwarded as usual, with ``error``
on its end segment, and counted as forwarded and as an upstream error.

The resolver never searches a group for another live member. Software repairs a group whose member
failed, and until then the backup carries that member's traffic.

========  =================  ===========================================================
code      cause              condition
========  =================  ===========================================================
1         CONTRACT           the frame was aborted by a contract violation, or refused
2         NH_RANGE           next hop at or above ``NH_ENTRIES``
3         NH_MISS            no content for the frame's epoch, a DROP slot, or the sweep runs
4         BUCKET_INVALID     group out of range, or the bucket is not valid
5         PATH_INVALID       path index out of range, or the primary is not valid
6         PATH_DOWN          primary down and no usable backup
========  =================  ===========================================================

A dropped frame is removed from the output segment by segment, unless its start has already left
(only an aborted frame, see `Input contract checking`_).

The flow hash
-------------

The hash parses the frame's header window and builds a 512-bit key, then computes CRC-32 over it. Only
fields that lie wholly within the window and within the frame are used. A field that does not is left
at zero, as are fields of groups that ``HASH_FIELDS`` disables. Each type, label (four bytes), address,
protocol and flow label (four bytes) is a field of its own, and the two ports form one field of four
bytes. A type or label that does not lie within the window ends the parse with kind NONE, and the key
keeps the labels read before it. Fields enter the key in network byte order, their first byte in their
top bits.

Parsing:

- Byte 12 holds the first type. A type equal to either ``TAG_TYPES`` field is a VLAN tag, and at most
  two tags are walked. The type after the tags is the EtherType. A third tag type is taken as the
  EtherType of another kind.
- EtherType equal to ``ETYPE``: the label stack starts after it. Labels are read until the one with S
  set, at most eight. Each label whose value is 16 or more goes into key label lane i (its position in
  the stack, 0 for the top). Labels below 16 leave their lane at zero. When a label of value 7 (the
  entropy label indicator) is found at position i below 7 and label i + 1 lies in the window, label
  i + 1 is the entropy label, whatever its value. The key then holds the entropy label in lane 0,
  kind ENTROPY and nothing else, whatever follows. An indicator with S set, or at position 7, is
  skipped as a reserved label. After the label with S set, the payload's first nibble selects IPv4 (4)
  or IPv6 (6) when its byte lies within the window, and kind NONE otherwise. Eight labels without S
  end the parse with labels only.
- EtherType 0x0800 or 0x86DD: IPv4 or IPv6 follows the EtherType.
- Any other EtherType: the destination and source MAC addresses (bytes 0 to 5 and 6 to 11) are used,
  with kind MAC.

For IPv4 at offset ``o`` the fields are the source address (``o+12``), destination address (``o+16``) and
protocol (``o+9``). When the protocol is 6 or 17, the header length is 5 or more, the MF bit is clear
and the fragment offset is zero, the source and destination ports are the first four bytes at ``o + 4 x
IHL``. For IPv6 at offset ``o`` the fields are the flow label (low 20 bits of bytes ``o`` to ``o+3``), next
header (``o+6``), source address (``o+8``) and destination address (``o+24``). When the next header is 6 or
17 the ports are the first four bytes at ``o+40``. No extension header is walked.

Key layout, from bit 511 down (the CRC takes bit 511 first):

===========  ======  ===============================================================
bits         field   content
===========  ======  ===============================================================
511:352      label   lanes 0 to 7, lane 0 (top of stack) in 511:492
351:224      src     IPv6 source, IPv4 source in bits 255:224, source MAC in 271:224
223:96       dst     IPv6 destination, IPv4 destination in 127:96, destination MAC in 143:96
95:76        flow    IPv6 flow label
75:68        proto   IPv4 protocol or IPv6 next header
67:52        sport   source port
51:36        dport   destination port
35:32        kind    NONE 0, IPv4 1, IPv6 2, MAC 3, ENTROPY 4
31:0         zero    always zero
===========  ======  ===============================================================

Kind is IPv4 or IPv6 when the payload was selected as such, even if its fields lie outside the window,
and is not affected by ``HASH_FIELDS``.

``HASH_FIELDS`` groups: bit 0 labels (and the entropy rule), bit 1 addresses, bit 2 protocol and flow
label, bit 3 ports, bit 4 MAC addresses. With bit 0 clear, labels are walked as usual but none goes into
the key and the entropy rule does not apply. The other bits only clear their fields, so the protocol
or next header still decides whether the ports are taken when bit 2 is clear.

The CRC uses the polynomial 0x04C11DB7 with no reflection and no final inversion, starting from
``HASH_SEED``. For each key bit from 511 down to 0: ``f = crc[31] ^ key[i]``, ``crc = crc << 1``, and
when ``f`` is set ``crc ^= 0x04C11DB7``. The final ``crc`` is the hash.

Transactions
------------

Software writes 128-bit commands as ``CMD0`` to ``CMD3``. The write of ``CMD3`` pushes the command into
the 16-entry command FIFO, and commands execute in order. Bytes of ``CMD3`` that the write does not
strobe keep their value from the last accepted push, and a refused push leaves ``CMD3`` unchanged.

=======  =========  ==========================================================================
opcode   command    effect
=======  =========  ==========================================================================
0        NOP        dropped silently
2        STAGE      writes the inactive slot of one NH entry in the open transaction
3        COMMIT     publishes the open transaction at a sequence boundary, or aborts it if poisoned
4        ABORT      aborts the open transaction
5        BUCKET     writes one to four consecutive buckets
6        PATH       writes one path
7        DOWN       sets a protection group down
8        UP         brings a protection group up
=======  =========  ==========================================================================

Other opcodes are dropped and set ``ERR_BAD_OPCODE`` without poisoning. Fields (``CMDn`` holds bits
32n+31 to 32n, unnamed bits are written as zero):

=========  ==========  ==============================================================
command    bits        field
=========  ==========  ==============================================================
STAGE      15:0        next hop
           47:32       path index (PATH) or bucket base (GROUP)
           51:48       ``k`` (GROUP), zero otherwise
           53:52       slot type
BUCKET     15:0        first bucket
           17:16       entries minus one (0 to 3)
           23:20       valid bit of entries 0 to 3
           47:32       path of entry 0, entries 1 to 3 in 63:48, 79:64 and 95:80
PATH       15:0        path index
           43:32       primary destination
           59:44       primary adjacency
           60          primary valid
           75:64       backup destination
           91:76       backup adjacency
           92          backup valid
           105:96      primary protection group
           115:106     backup protection group
DOWN, UP   9:0         protection group
all        127:124     opcode
=========  ==========  ==============================================================

Transaction rules. The engine's rules hold for STAGE, COMMIT and ABORT, with these changes:

- There is no BLOCK and no block base. The NH index is the next hop itself, and next hops 0 to 15 are
  ordinary entries.
- A STAGE is refused before anything is written, sets one error flag and poisons the open transaction
  when the next hop is at or above ``NH_ENTRIES`` (``ERR_STAGE_RANGE``), when the slot is not valid
  (``ERR_STAGE_SLOT``: type 3, a GROUP with ``k`` above 12, a base that is not a multiple of 2^k or
  ``base + 2^k`` above ``BUCKETS``, or a PATH with a path index at or above ``PATHS``), or when it would
  be the 257th distinct entry (``ERR_STAGE_LIMIT``). The first that applies in that order is flagged. In
  a poisoned transaction every STAGE is refused with ``ERR_REFUSED_POISONED`` alone.
- A STAGE stores a DROP slot with its index and ``k`` as given.
- COMMIT waits until the previous transaction is retired (or its abort has landed) and every earlier
  write, staged or plain, has landed in both replicas. It then flips the committed tag and latches the
  boundary, the number of the first frame bound after the flip. Every frame numbered below the
  boundary uses the old slots of every entry of the transaction, and every frame at or past it the new
  ones, whichever pipe it takes. The boundary is latched within 64 cycles of the COMMIT reaching the
  head of the FIFO when the previous transaction has retired.
- The boundary has passed when every frame numbered below it has completed its path read in both
  pipes. The retire pass starts then. ``LAST_STATE`` becomes RETIRED when every retire write has
  landed in both replicas. A commit of an empty transaction also waits for its boundary to pass before
  RETIRED, as in the engine. RETIRED therefore means that no frame in flight can still
  read an entry that only the old slots, or the old content of a bucket or path, referenced.
- The boundary passes within 200 cycles of the commit, whatever ``out_ready`` does, because frames are
  numbered only when their windows are complete and no pipe stalls.

Plain writes. BUCKET and PATH write their table in both replicas, in command order with the stages.
A BUCKET whose last entry is at or above ``BUCKETS``, or that names a path at or above ``PATHS`` in a
valid entry, and a PATH whose index is at or above ``PATHS``, is refused whole with
``ERR_WRITE_RANGE`` and writes nothing. A plain write neither needs nor poisons a transaction. It lands
in the two replicas up to 20 cycles apart, and each frame sees it at its own read, not at a boundary.
A write to a bucket or path that a live slot references can therefore send the frames of one flow to
the old and the new entry alternately for a short time. To change a group without that, software
writes a new bucket array (and new paths) that nothing references, stages the NH entries to use it and
commits. After the commit's RETIRED the old array may be reused. An entry that an in-place write has
stopped referencing may be reused only after a later commit, an empty one serves, has retired.

Protection commands. DOWN sets the group's down bit. UP clears it when the group's event flag is
clear, and is otherwise refused with ``ERR_UP_REFUSED`` and changes nothing. Neither changes an
event flag. Each waits until every earlier write has landed in both replicas, so it takes effect in
command order with the table writes.

Command timing. A command counts in ``CMD_STATUS`` level until it has taken effect: a stage or plain
write until it has landed in both replicas, a DOWN or UP until the protection state shows it, a COMMIT
until its boundary is latched, an ABORT until its abort has landed. The write queues report landing
only as a whole, so a stage or plain write can go on counting after it has landed until both queues
have drained, and the level can then exceed the FIFO depth, by at most 15. The level falls to zero
only when every command has taken effect. A command that waits behind a COMMIT waits until that
COMMIT has latched its boundary, and a STAGE of the next transaction waits until the boundary of the
last commit has passed.

A command's error flag is set in ``ERR_FLAGS`` in the cycle after the command leaves the ``CMD_STATUS``
level, so a read whose address is taken after the read that found the command gone shows the flag.
``ERR_PUSH_FULL`` is set at the edge that raises the refused write's ``BVALID``.

A command pushed while the FIFO is full is refused with SLVERR and sets ``ERR_PUSH_FULL``, the
transaction open after the FIFO's last command is poisoned, and every later push is refused until
software clears ``ERR_PUSH_FULL``, as in the engine.

Clear sweep
~~~~~~~~~~~

After reset the resolver writes zero to every NH control word of both replicas and of the update
engine's shadow, to every bucket and to every path. Each table is cleared on its own port, one word a
cycle. Meanwhile every frame is dropped as NH_MISS without a table read and commands wait in the FIFO.
``CMD_STATUS`` bit 16 is set during the sweep and clears max(``NH_ENTRIES``/8, ``BUCKETS``,
``PATHS``) + 7 cycles after ``rst`` falls, counting the last edge with ``rst`` high as 0 (at the
16,391st edge with ``rst`` low at the defaults). A read whose address is taken at the edge before that
one, or later, shows it clear.

Protection
----------

The protection state holds one down bit and one event flag for each of 1,024 groups. The event port
has four lanes, each taking one event a cycle with no ready. An event sets its group's down bit and
its event flag, even when the group is down already, and increments the protection event counter.
Two lanes may name one group. The port never brings a group up.

When an event and a DOWN or UP command meet on one group in one cycle, the event wins: the group is
down and its flag is set, and the UP is refused with ``ERR_UP_REFUSED``.

Software reads the down bits and the flags in windows of 32 groups, and clears a flag by writing one to
it. A clear takes effect at the second clock edge after the edge that takes the last of the write's
address and data, which is also the first edge at which the write response can be taken. An event at
that edge or later keeps its flag, and an event before it is cleared with the flag. An UP waiting in
the command FIFO is refused if an event arrives before it executes, so a link that fails again while
software brings it up stays down. Software clears the flags of a group when it starts the group's
hold-down.

An event on the port in cycle t is used by every frame whose select stage is in cycle t + 2 or later.
A frame whose window completes in the beat taken in cycle w reaches its select stage in cycle w + 18
when neither the window queue nor its key FIFO holds it back. A protection change is not bound to a
sequence boundary, and the two pipes can see it up to one frame apart. A DOWN or UP command is used
by every frame whose select stage is two cycles or more after the cycle in which the command leaves
the ``CMD_STATUS`` level.

Counters and STICKY
-------------------

Counters are 64 bits, count from reset and wrap. A counter includes every frame that ended at the
output, and every protection event taken at the event port, more than 10 cycles before the read. A
read is taken at the edge that takes its address.

=====  ============================================================================
index  counts
=====  ============================================================================
0      forwarded frames (MAC errors included, backup included)
1-6    dropped frames with cause code 1 to 6
7      forwarded frames with the backup flag
8      forwarded frames with a MAC error (upstream errors)
9      protection events, one for each lane with ``prot_valid`` set
10     contract events (hunting runs outside a frame)
=====  ============================================================================

A frame is counted once under counter 0 or once under its cause. A refused frame counts under
CONTRACT. An aborted frame counts under CONTRACT only, even when part of it was sent.

``STICKY`` holds the first cause in input order since it was last cleared, with the engine's rules,
except that a refusal is named 4 cycles after the edge that takes its start segment. The cause of a
frame, whether accepted, refused or aborted, is placed at its start segment, and a hunting run at its
first segment. Places are ordered by beat and within a beat by segment. A cause named at the input is
shown only once every frame placed before it has left the output or been dropped, so a valid
``STICKY`` does not change until the next clear. A cause is shown to every read taken more than 10
cycles after the frame that names it ended at the output, or, for a cause named at the input, after
it was named and every frame placed before it had ended. After reset ``STICKY`` is clear.

Registers
---------

The AXI4-Lite slave follows the engine's conventions: 32-bit data, a 4 KB space, SLVERR for unmapped
addresses and for writes to read-only registers (such a read returns zero), byte strobes honoured for
read-write registers, W1C flags per byte, a flag set in the cycle of its clear stays set, address bits
1:0 and the protection fields ignored, one write and one read in progress at a time. Bits without a
field read zero and ignore writes. A clear of ``ERR_FLAGS`` takes effect at the edge that raises the
write's ``BVALID``, and a clear of ``STICKY`` one edge later, as for the event flags. A ``STICKY`` cause
taken at the edge of its clear is kept.

=======  ==================  ======  =========================================================================
offset   name                access  fields
=======  ==================  ======  =========================================================================
0x000    ID                  RO      0xCA154E01
0x004    CONFIG              RO      [7:0] log2 ``NH_ENTRIES``; [15:8] log2 command FIFO depth (4);
                                     [23:16] log2 data FIFO beats (6); [31:24] log2 entries per
                                     transaction (8)
0x008    SIZES               RO      [7:0] log2 ``BUCKETS``; [15:8] log2 ``PATHS``; [23:16] log2
                                     protection groups (10)
0x010    ETYPE               RW      [15:0] MPLS EtherType, reset 0x8847
0x014    TAG_TYPES           RW      [15:0] tag type 0, reset 0x8100; [31:16] tag type 1, reset 0x88A8
0x018    HASH_FIELDS         RW      [4:0] field groups, reset 0x1F
0x01C    HASH_SEED           RW      CRC start value, reset 0
0x020    CMD0                RW      command bits 31:0, reset 0
0x024    CMD1                RW      command bits 63:32, reset 0
0x028    CMD2                RW      command bits 95:64, reset 0
0x02C    CMD3                RW      command bits 127:96, reset 0, a write pushes the command
0x030    CMD_STATUS          RO      [4:0] FIFO level; [8] full, set while 16 commands wait in the FIFO, and
                                     a push is refused while it or ``ERR_PUSH_FULL`` is set; [16] sweep busy
0x034    ERR_FLAGS           W1C     sticky error flags, bit positions below
0x040    OPEN_ID             RO      identifier of the open transaction
0x044    OPEN_STATUS         RO      [8:0] entries staged; [16] poisoned
0x048    LAST_ID             RO      identifier of the last ended transaction, reset 0
0x04C    LAST_BOUNDARY       RO      boundary of the last committed transaction, reset 0
0x050    LAST_STATE          RO      [1:0] 0 none, 1 COMMITTED, 2 RETIRED, 3 ABORTED
0x058    SEQ_NEXT            RO      next sequence number to be bound
0x060    STICKY              W1C     [2:0] first cause since cleared, 0 when clear; [31] valid, write 1
                                     to clear
0x064    IRQ_ENABLE          RW      [0] raise ``irq`` while STICKY is valid; [1] raise ``irq`` while any
                                     event flag is set; reset 0
0x100    COUNTER_LO(i)       RO      counter i (0 to 10) bits 31:0 at 0x100 + 8i; the read latches 63:32
0x104    COUNTER_HI(i)       RO      bits 63:32 latched by the last low read of any counter
0x400    PROT_DOWN(w)        RO      down bits of groups 32w to 32w+31 at 0x400 + 4w, w = 0 to 31
0x480    PROT_FLAGS(w)       W1C     event flags of groups 32w to 32w+31 at 0x480 + 4w
=======  ==================  ======  =========================================================================

``ERR_FLAGS`` bits: 0 ``ERR_PUSH_FULL``, 1 ``ERR_STAGE_RANGE``, 2 ``ERR_STAGE_SLOT``, 3 ``ERR_STAGE_LIMIT``,
4 ``ERR_REFUSED_POISONED``, 5 ``ERR_WRITE_RANGE``, 6 ``ERR_BAD_OPCODE``, 7 ``ERR_UP_REFUSED``.

Status timing follows the engine: ``LAST_STATE`` becomes COMMITTED in the cycle the tag flips,
``LAST_BOUNDARY`` is valid from the second cycle after it, and ``LAST_ID`` and ``OPEN_ID`` change with
``LAST_STATE``. ``ETYPE``, ``TAG_TYPES``, ``HASH_FIELDS`` and ``HASH_SEED`` are meant to be set while no
traffic flows. A frame in flight when one of them changes may be hashed with the old or the new value.

The C header ``sw/cal_nhr_regs.h`` is generated from the RTL package.

Where requests meet
-------------------

===========================================================  =========================================================
meeting                                                      outcome
===========================================================  =========================================================
a stage write and a lookup of one NH entry, same cycle       the replica serves them in turn; the lookup sees the old
                                                             or the new control word and slot, and either gives the
                                                             frame the content its number entitles it to, because
                                                             staged content is invisible until the commit
a plain write and a read of one bucket or path, same cycle   the replica serves them in turn; the frame sees the old
                                                             or the new entry
an event and a command on one group, same cycle              the event wins; an UP is refused
four events in one cycle, on any groups                      every one is taken and counted
a commit and the two frames of one beat                      frames whose windows complete in the same beat fall on
                                                             one side of the boundary; frames of one beat whose
                                                             windows complete in different beats can fall on
                                                             different sides
three frame ends in one beat                                 every one is counted, and STICKY takes the first cause
a retire write and a lookup of the entry                     either order gives the same slot content
a counter read and its increment in one cycle                the read returns the value before the increment
a flag clear and an event on the group at the clear's edge   the flag stays set
===========================================================  =========================================================

Latency
-------

Start of frame in to start of frame out is at most 32 cycles for a frame that finds the output ready
and no earlier frame waiting. It is counted from the edge that takes the input start segment to the
edge that transfers the output start segment. A frame whose window completes in a later beat than its
start waits for that beat.

=======================================================  ======
stage                                                    cycles
=======================================================  ======
input register and contract checker, window complete     2
window queue                                             1
hash (parse, key and CRC)                                4
key FIFO                                                 1
NH read                                                  3
slot select                                              1
bucket read                                              3
path read                                                3
protection select                                        1
result FIFO and ordered merge                            1
output, attach and send                                  2
=======================================================  ======

The select stage is the protection select row. Each reserved write slot that a request meets adds one
cycle, and each queued window ahead of a frame adds up to one.

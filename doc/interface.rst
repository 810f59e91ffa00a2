Calistoga-LSR interface specification
=====================================

Calistoga-LSR switches MPLS frames at 400 Gb/s. Frames arrive on one 1,024-bit segmented bus that
carries four 100GbE receive streams and leave on a bus of the same kind towards the traffic manager.
Frames that need software attention leave on a third bus, the punt port. Each frame's top label is
looked up in the incoming label map (ILM), a direct-indexed table of ``ILM_ENTRIES`` entries, and the
label stack is swapped, pushed or popped. Software changes the ILM in transactions through a command
FIFO behind AXI4-Lite, and a transaction takes effect for every frame from one packet sequence number
on.

This document is the contract at the ports and registers. It is written so that the block can be
verified from it alone.

Clock, reset and parameters
---------------------------

The block has one clock ``clk`` (533 MHz target) and one synchronous, active-high reset ``rst``. There
is no clock crossing.

========================  ========  =====================================================
parameter                 default   meaning
========================  ========  =====================================================
``ILM_ENTRIES``           65,536    ILM entries, a power of two from 4,096 to 65,536
========================  ========  =====================================================

While ``rst`` is high no port accepts a transfer. Input beats are ignored, and from the first clock
edge with ``rst`` high both outputs show no valid segment, the AXI ready signals are low and ``irq``
is low. The AXI ready signals are driven from flops, so a handshake that completes at that first
edge is dropped with the rest of the block's state. A frame in flight on an output when reset arrives
is cut without an end, so a receiver and the AXI master must share the block's reset. The AXI ready
signals rise one cycle after ``rst`` falls, and the first access and the first input beat after
``rst`` falls are served normally. After reset the ILM is cleared by a sweep (see `Clear sweep`_),
every counter is zero and every register holds its reset value.

Ports
-----

Buses use the suffixes below, with four segments ``s`` = 0 to 3 packed from bit 0 upwards
(``in_data[256*s+255:256*s]``, ``in_empty[5*s+4:5*s]``, ``in_port[2*s+1:2*s]``).

====================  =====  ======  =========================================================
port                  dir    width   meaning
====================  =====  ======  =========================================================
``clk``               in     1       clock
``rst``               in     1       synchronous reset, active high
``in_valid``          in     4       segment carries data
``in_start``          in     4       first segment of a frame
``in_end``            in     4       last segment of a frame
``in_empty``          in     20      unused bytes at the top of an end segment
``in_error``          in     4       MAC error on this frame
``in_port``           in     8       source port, meaningful on a start segment
``in_data``           in     1024    data, byte 0 of segment ``s`` in bits ``256*s+7:256*s``
``out_*``             out            main output, same fields as the input
``out_nh``            out    64      next hop, 16 bits per segment, on start segments
``out_ttl``           out    32      IP TTL after pop of the bottom label, 8 bits per segment
``out_ttl_valid``     out    4       ``out_ttl`` of this start segment is meaningful
``out_ready``         in     1       the main output beat is taken
``punt_*``            out            punt port, same fields as the input
``punt_cause``        out    16      cause code, 4 bits per segment, on start segments
``punt_ready``        in     1       the punt beat is taken
``s_axi_*``           io             AXI4-Lite slave, 12-bit address, 32-bit data
``irq``               out    1       sticky cause interrupt
====================  =====  ======  =========================================================

The segmented bus
-----------------

A beat has four segments of 32 bytes. Segment 0 comes first and byte 0 of a segment is its first
byte. A frame starts at the bottom of a segment with ``start`` and occupies consecutive valid
segments up to the one with ``end``, whose ``empty`` gives the unused bytes at its top (0 to 31).
Invalid segments and idle beats may appear anywhere, inside a frame too. At most two segments of a
beat carry ``start``. Frames on all three buses exclude the FCS, which the receive MAC checks and
strips and the egress MAC generates. A frame is at least 33 bytes, so it spans at least two segments.
``error`` on any segment of a frame marks a MAC error on that frame. ``port`` is meaningful on the
start segment only, and the outputs carry the frame's source port there.

Output frames can be shorter than 33 bytes after a pop (29 bytes at least), and such a frame may
start and end in one segment.

Throughput figures count each frame's bus length plus 20 bytes of preamble and gap. This is stricter
than the wire, which also carries the 4-byte FCS, so 400 Gb/s of 64-byte frames is 595.2 M frames/s.

The input has no ready, because a MAC cannot be stopped. The two outputs follow the same rules as the
input and add a beat-level ready: a beat is transferred in a cycle in which ready is high, and while
ready is low a beat with any valid segment is held unchanged. On the outputs, as on the input,
invalid segments and idle beats may appear inside a frame. ``error`` is set only on the end segment of a frame that had a MAC error
or was aborted, and ``empty`` is zero except on end segments. An aborted frame leaves with the bytes
it received, edited as usual. Metadata fields are zero except on start segments, and ``out_ttl`` is zero when
``out_ttl_valid`` is clear.

Main output frames carry ``out_nh`` on their start segment. ``out_ttl_valid`` is set on the start
segment of a frame whose bottom label was popped in uniform mode, and ``out_ttl`` then holds the TTL
that uniform mode gives the IP header (the incoming top TTL minus one). The IP header itself is never
changed. Punted frames leave unmodified with their cause in ``punt_cause`` on the start segment.

Input contract checking
~~~~~~~~~~~~~~~~~~~~~~~

The block checks what the MACs promise and handles a violation as follows.

=====================================================  =========================================================
violation                                              handling
=====================================================  =========================================================
valid segment without ``start`` outside a frame        discarded with every following segment up to the next
(with or without ``error``)                            start (hunting), counted as one contract event
third or later ``start`` in one beat                   that frame is refused whole as CONTRACT and takes no
                                                       number, and its remaining segments are discarded
                                                       without a count. A frame open at that start is
                                                       aborted with cause CONTRACT, as by a start inside a
                                                       frame
frame that ends in its start segment                   refused whole as CONTRACT, takes no number
start segment with nonzero ``empty`` and no ``end``    refused whole as CONTRACT, takes no number, and its
                                                       remaining segments are discarded without a count
``start`` inside a frame                               the open frame is aborted with cause CONTRACT after its
                                                       last segment, and the new frame begins
nonzero ``empty`` without ``end`` inside a frame       the open frame is aborted with cause CONTRACT before
                                                       this segment, one contract event is counted, and the
                                                       checker hunts without further counts
=====================================================  =========================================================

A segment with nonzero ``empty`` and no ``end`` among the discarded segments of a refused frame counts
one contract event, and the checker hunts. Flags of a segment whose ``valid`` is clear are ignored.
After reset the checker hunts, so a frame cut by reset is never admitted. An aborted frame that was
being forwarded has already left in part and ends with ``error`` on its last segment. Segments
discarded outside a frame are not frames. Each hunting run increments the contract event counter once
and names the cause CONTRACT for ``STICKY``.

Admission and sequence numbers
------------------------------

A frame is admitted at its start segment when the data buffer has room, fewer than 512 frames are in
flight, and the key FIFO of its pipe has a free place. Otherwise the whole frame is refused with cause
OVERFLOW and takes no number. A frame that finds the data buffer full after admission loses its
remaining bytes and leaves truncated with ``error`` and cause OVERFLOW.

Admitted frames are numbered 0, 1, 2 and so on after reset, in arrival order, with a 32-bit number
that wraps. Two numbers are compared by the sign of their 32-bit difference. A frame's number is
bound when its header has been parsed (or the frame ended or was aborted before that), and at that
moment the frame also takes the committed transaction state and block base in force. A frame that
pauses after its first segment therefore holds up no commit. ``SEQ_NEXT`` reads the next number to
be bound.

Sizes of the queues that hold frames:

=================================  ==========
queue                              size
=================================  ==========
data buffer                        256 beats
frames in flight                   512
key FIFO per pipe                  32
result FIFO per pipe               256
punt queue                         128 beats
command FIFO                       16
=================================  ==========

The data buffer, the result FIFOs and the punt queue keep their entries in single-port SRAM macros,
two banks to each memory, so that one entry is written and one read in every cycle. Nothing of this
is seen at the ports, and every size and latency figure of this document holds as stated.

A data buffer place holds one input beat as it arrived, with up to four segments of up to three
frames. The data buffer and result FIFOs absorb the burst of short frames that follows four jumbo frames
ending together, with every frame pushing two labels, so such a burst at 400 Gb/s loses no frame
while the output is ready.

Parsing
-------

The parser reads the Ethernet header, walks at most two VLAN tags whose type matches ``TAG_TYPES``,
compares the EtherType with ``ETYPE`` and reads the label stack until a label with S set, at most four
labels, then the first nibble of the payload. Each MPLS label is 20 bits of label, 3 bits of TC, the S
bit and 8 bits of TTL, in network byte order. The top label starts at byte 14 + 4 x (number of tags).

Every frame that is not forwarded names exactly one cause. The start causes are decided in this order,
and the first that applies wins:

=====  ==================  ======  ==================================================================
code   cause               action  condition
=====  ==================  ======  ==================================================================
1      TRUNCATED           drop    the frame ends before a byte the parser needs
2      TAG_DEPTH           drop    a third tag type follows two tags
3      NOT_MPLS            punt    the EtherType after the tags is not ``ETYPE``
4      STACK_DEPTH         drop    four labels without S set
5      RESERVED_LABEL      punt    top label below 16
6      TTL_EXPIRED         punt    top label TTL of 1 or 0
7      OUT_OF_BLOCK        punt    top label below the block base, or at base + ``ILM_ENTRIES`` or above
8      ILM_MISS            drop    the entry holds no content for the frame (see `Lookup`_)
9      POP_PAYLOAD         punt    op POP on the bottom label, payload nibble neither 4 nor 6
=====  ==================  ======  ==================================================================

A tag is a type equal to either ``TAG_TYPES`` field followed by two bytes of tag control. The bytes
the parser needs depend on how far the walk goes, and a frame shorter than that is TRUNCATED:

- a third tag type: through that type (22 bytes)
- an EtherType other than ``ETYPE``: through the EtherType (14 + 4 x tags bytes)
- four labels without S: through the fourth label, with no byte after it
- otherwise: through the label with S set and one byte after it (the payload nibble)

Three further events at the frame's end replace the start cause, in this order of precedence:

=====  ==================  ======  ==================================================================
code   cause               action  condition
=====  ==================  ======  ==================================================================
10     CONTRACT            drop    the frame was aborted by a contract violation (also refusals)
11     OVERFLOW            drop    the frame was refused at admission or lost bytes to a full buffer
12     MAC_ERROR           drop    a frame headed for drop or punt has a MAC error
13     PUNT_OVERFLOW       drop    a punted frame did not fit in the punt queue
=====  ==================  ======  ==================================================================

An aborted frame that was being forwarded has already left in part. It ends with ``error`` and is
counted under its abort cause. A forwarded frame with a MAC error is forwarded with ``error`` on its end
segment and counted as forwarded and as an upstream error, never under a discard cause. A punted frame
with a MAC error, an abort, or one that does not fit in the punt queue, is removed from the punt queue
whole and never appears on the punt port.

The punt queue holds 128 beats. A punted frame is packed into queue beats that no other frame
shares, so frames are released and rolled back one by one, and a 9,216-byte frame fits alone. A frame is
released to the punt port only after its end is written, and the punt port drains at the input rate
while ``punt_ready`` is high. Punt port backpressure never stalls the main output.

``STICKY`` holds the first cause in input order since it was last cleared. Every cause has a place
in the input stream. The cause of a frame, whether admitted, refused or aborted, is placed at the
frame's start segment, and a run of discarded segments outside a frame is placed at its first
segment. Places are ordered by beat and, within a beat, by segment. Of the causes named after the
clear, ``STICKY`` holds the one with the earliest place, even when a cause with a later place is
named first. A refusal is named 7 cycles after the edge that takes its start segment, while the cause
of an admitted frame is named when its end passes the editor. A clear of ``STICKY`` takes effect at
the second clock edge after the edge that takes the last of the write's address and data, which is
also the first edge at which the write response can be taken. A cause named at that edge or later is
kept, so a clear while frames are in flight can be followed by the cause of a frame that started
before the write.
A cause named at the input is shown only once every frame placed before it has passed the editor,
so a valid ``STICKY`` does not change until the next clear. After reset ``STICKY`` is clear.

Lookup
------

The ILM index is the top label minus the block base in force for the frame. Each entry has a control
nibble and two slots.

==========  ====  ===============================================================================
field       bits  meaning
==========  ====  ===============================================================================
sel         1     active slot
pend        1     the inactive slot holds staged content
tag         1     transaction parity of the staged content
live        1     slot sel holds content written since reset
==========  ====  ===============================================================================

A slot holds an operation (INVALID 0, POP 1, SWAP 2, SWAP_PUSH1 3, SWAP_PUSH2 4), the swap label, two
push labels, a 16-bit next hop, the TTL mode (uniform or pipe), the TC mode (copy or set) and a TC
value. A frame takes the epoch E (the committed tag) when its number is bound. Its lookup uses slot
!sel when pend is set and tag equals E, otherwise slot sel when live is set, and otherwise misses. A
slot whose operation is INVALID also misses. A miss drops the frame with ILM_MISS.

Editing
-------

===========  ============  ==============================================================================
op           length        output label stack (top first)
===========  ============  ==============================================================================
SWAP         0             swap label, rest of the stack
SWAP_PUSH1   +4 bytes      push label 1, swap label, rest of the stack
SWAP_PUSH2   +8 bytes      push label 2, push label 1, swap label, rest of the stack
POP          -4 bytes      the rest of the stack, or the payload when the top label was the bottom
===========  ============  ==============================================================================

- The swapped label keeps the incoming TC and S and takes TTL = incoming TTL - 1.
- Pushed labels have S clear. Their TTL is the incoming top TTL - 1 in uniform mode and ``PIPE_TTL``
  in pipe mode. Their TC is the incoming top TC in copy mode and the slot's TC in set mode.
- Pop above the bottom of the stack writes the incoming top TTL - 1 into the exposed label in uniform
  mode and leaves its TTL alone in pipe mode. The exposed label takes the popped TC in copy mode and
  the slot's TC in set mode. Its label value and S bit are never changed.
- Pop of the bottom label rewrites the EtherType to 0x0800 for a payload nibble of 4 and to 0x86DD for
  6. Any other nibble punts the frame unmodified (POP_PAYLOAD). In uniform mode the output start
  segment carries ``out_ttl`` = incoming TTL - 1 with ``out_ttl_valid`` set.
- Every byte before the top label (addresses and tags) and every byte after the rewritten labels
  leaves unaltered, shifted by the length change. The frame's length changes by exactly that amount.

Frames leave each output in arrival order, and none is lost or duplicated except as counted.

Transactions
------------

Software changes the ILM with four commands, each 128 bits, written as ``CMD0``, ``CMD1`` and
``CMD2`` and then ``CMD3``, whose write pushes the command into the command FIFO. Commands are
executed in order.

=======  ========  =================================================================================
opcode   command   effect
=======  ========  =================================================================================
1        BLOCK     stages a new block base into the open transaction
2        STAGE     writes the inactive slot of the entry for ``label`` in the open transaction
3        COMMIT    publishes the open transaction at a sequence boundary, or aborts it if poisoned
4        ABORT     aborts the open transaction
=======  ========  =================================================================================

Command fields (bits of the 128-bit command, word ``CMDn`` holds bits 32n+31 to 32n):

=========  ===========  =====================================================================
bits       field        meaning
=========  ===========  =====================================================================
19:0       label        STAGE key label, or the BLOCK base
39:20      swap_label   label written by SWAP and the SWAP_PUSH ops
59:40      push_label1  pushed label directly above the swapped label
79:60      push_label2  outermost pushed label (SWAP_PUSH2)
95:80      nh           next hop
98:96      op           slot operation
99         ttl_pipe     1 for pipe TTL mode, 0 for uniform
100        tc_set       1 for TC set mode, 0 for copy
103:101    tc           TC value for set mode
123:104    reserved     written as zero
127:124    opcode       command
=========  ===========  =====================================================================

Transaction rules:

- The committed tag is 0 after reset. The open transaction's tag is always its complement and flips
  only at a commit.
- STAGE converts its label to an index with the newest base (the open transaction's BLOCK if it has
  one, otherwise the committed base), writes the inactive slot and marks the entry pending with the
  open tag. An entry staged twice in one transaction is rewritten and counted once.
- A STAGE is refused before anything is written, its error flag is set and the open transaction is
  poisoned when its label is below 16 (``ERR_STAGE_RESERVED``), when it falls outside the newest block
  (``ERR_STAGE_OUT_OF_BLOCK``), when it would be the 257th distinct entry (``ERR_STAGE_LIMIT``) or when
  the transaction is already poisoned (``ERR_REFUSED_POISONED``).
- A BLOCK after a STAGE in the same transaction is refused and poisons the transaction
  (``ERR_BLOCK_AFTER_STAGE``), because it would move the staged entries.
- In a poisoned transaction every STAGE and BLOCK is refused with ``ERR_REFUSED_POISONED`` alone.
  Otherwise a refused STAGE sets exactly one flag, the first that applies in the order reserved,
  out of block, limit.
- A STAGE stores the slot operation as given. Operations 5 to 7 are not defined and make the entry
  miss like INVALID.
- A command pushed while the FIFO is full is refused with SLVERR and sets ``ERR_PUSH_FULL``. The
  transaction that is open after the FIFO's last command is poisoned, and every later push is refused
  with SLVERR until software clears ``ERR_PUSH_FULL``. Software then ends the transaction with COMMIT
  (which aborts it) or ABORT.
- COMMIT waits until the previous transaction is retired (or its abort has landed) and every staged
  write has landed. It then flips the committed tag, switches the base if the transaction has a BLOCK,
  and latches the boundary: the number of the first frame bound after the flip. Every frame numbered
  below the boundary sees the old content of every entry of the transaction, and every frame at or past
  it sees the new content, whichever pipe it takes. ``LAST_BOUNDARY`` holds it.
- The boundary is latched within 64 cycles of the COMMIT reaching the head of the command FIFO when the
  previous transaction has retired.
- The boundary has passed when every frame numbered below it has done its lookup. Until then the
  next transaction's commands wait. The new base takes over for staging at the commit and for frames
  at the boundary.
- Retire: after the boundary has passed, each entry of the committed transaction gets sel set to the
  new slot, pend clear and live set. When all of them have landed in both replicas the state becomes
  RETIRED. A transaction may stage during the retire pass. An entry it stages that is still pending
  from the committed transaction is folded in the same write and skipped by the retire pass. Lookups
  see the same content before and after a retire or fold write.
- Abort (COMMIT of a poisoned transaction, or ABORT) clears pend on every entry the transaction
  staged, leaves sel alone and sets the state ABORTED. The next transaction stages only after the
  abort has landed. An aborted transaction's BLOCK is dropped. Aborts do not flip the tag.
- A transaction may hold no entries. Its COMMIT still latches a boundary, and the transaction becomes
  RETIRED once that boundary has passed, with no retire write.
- Transaction identifiers count ended transactions (committed or aborted) from 0 after reset.
  ``OPEN_ID`` is the identifier the open transaction will have.
- BLOCK moves every entry that the transaction does not stage, so a base change is make-before-break
  only for the entries it restages. Several BLOCKs before the first STAGE are allowed, and the last
  one counts.
- ABORT, like COMMIT, waits until the previous transaction is retired.

Status timing:

- ``LAST_STATE`` becomes COMMITTED in the cycle the tag flips, and ``LAST_BOUNDARY`` is valid from the
  second cycle after it. ``LAST_ID`` and ``OPEN_ID`` change in the cycle ``LAST_STATE`` changes to
  COMMITTED or ABORTED. An abort leaves ``LAST_BOUNDARY`` unchanged.
- RETIRED follows once every retire write has landed in both replicas.
- ``BASE`` shows the committed base once the boundary has passed.
- A command counts in the FIFO level until it has completed.

With the queues free, a BLOCK, a refused STAGE or a dropped opcode takes 3 cycles at the head of the
FIFO, an accepted STAGE 5, and a COMMIT flips the tag at the end of its fifth cycle and latches the
boundary at the end of its sixth. Each staged write still queued at a COMMIT adds up to 16 cycles
under full traffic.

Clear sweep
~~~~~~~~~~~

After reset the block writes every control word of both replicas to zero, one word (eight entries) a
cycle. Meanwhile every lookup misses without a RAM read, exactly as an empty table does, and commands
wait in the FIFO. ``CMD_STATUS.sweep_busy`` is set during the sweep and clears ``ILM_ENTRIES``/8 + 3
cycles after ``rst`` falls, counting the last edge with ``rst`` high as 0 (at the 515th edge with
``rst`` low at 4,096 entries, the 8,195th at 65,536). A read whose address is taken at the edge before
that one, or later, shows it clear.

Registers
---------

The AXI4-Lite slave has 32-bit data and a 4 KB space. Reads and writes of unmapped addresses, and
writes to read-only registers, answer SLVERR and change nothing, and such a read returns zero. A write to ``CMD3`` that is
refused answers SLVERR and leaves ``CMD3`` unchanged. Byte strobes are honoured for read-write
registers, and an unstrobed byte of a W1C register clears nothing. A flag set in the same cycle as
its clear stays set. Bits without a field read zero and ignore writes. Address bits 1:0 and the
protection fields are ignored. One write and one read are in progress at a time, and the write
address and data may arrive in either order.

=======  ==================  ======  =========================================================================
offset   name                access  fields
=======  ==================  ======  =========================================================================
0x000    ID                  RO      0xCA150100
0x004    CONFIG              RO      [7:0] log2 ``ILM_ENTRIES``; [15:8] log2 command FIFO depth (4);
                                     [23:16] log2 punt queue beats (7); [31:24] log2 entries per
                                     transaction (8)
0x010    ETYPE               RW      [15:0] MPLS EtherType, reset 0x8847
0x014    TAG_TYPES           RW      [15:0] tag type 0, reset 0x8100; [31:16] tag type 1, reset 0x88A8
0x018    PIPE_TTL            RW      [7:0] TTL of pushed labels in pipe mode, reset 255
0x020    CMD0                RW      command bits 31:0, reset 0
0x024    CMD1                RW      command bits 63:32, reset 0
0x028    CMD2                RW      command bits 95:64, reset 0
0x02C    CMD3                RW      command bits 127:96, reset 0, a write pushes the command
0x030    CMD_STATUS          RO      [4:0] FIFO level; [8] full; [16] sweep busy
0x034    ERR_FLAGS           W1C     sticky error flags, bit positions below
0x040    OPEN_ID             RO      identifier of the open transaction
0x044    OPEN_STATUS         RO      [8:0] entries staged; [16] poisoned; [17] holds a BLOCK
0x048    LAST_ID             RO      identifier of the last ended transaction, reset 0
0x04C    LAST_BOUNDARY       RO      boundary of the last committed transaction, reset 0
0x050    LAST_STATE          RO      [1:0] 0 none, 1 COMMITTED, 2 RETIRED, 3 ABORTED
0x054    BASE                RO      [19:0] committed block base, reset 0
0x058    SEQ_NEXT            RO      next sequence number to be bound
0x060    STICKY              W1C     [3:0] first cause since cleared, 0 when clear; [31] valid, write 1
                                     to clear
0x064    IRQ_ENABLE          RW      [0] raise ``irq`` while STICKY is valid
0x100    COUNTER_LO(i)       RO      counter i bits 31:0 at 0x100 + 8i; the read latches bits 63:32
0x104    COUNTER_HI(i)       RO      bits 63:32 latched by the last low read of any counter
=======  ==================  ======  =========================================================================

``ERR_FLAGS`` bits: 0 ``ERR_PUSH_FULL``, 1 ``ERR_STAGE_RESERVED``, 2 ``ERR_STAGE_OUT_OF_BLOCK``,
3 ``ERR_STAGE_LIMIT``, 4 ``ERR_REFUSED_POISONED``, 5 ``ERR_BLOCK_AFTER_STAGE``, 6 ``ERR_BAD_OPCODE``
(opcodes 5 to 15 are dropped and flagged without poisoning; opcode 0 is a no-operation and is
dropped silently).

``ETYPE``, ``TAG_TYPES`` and ``PIPE_TTL`` are meant to be set while no traffic flows. A frame in
flight when one of them changes may be handled with the old or the new value.

Counters are 64 bits, count from reset and wrap. A counter includes every frame that ended more than
10 cycles before the read. Counter i for i = 1 to 13 counts frames with cause code i.
Counter 0 counts forwarded frames, counter 14 forwarded frames with a MAC error, and counter 15 contract
events (hunting runs outside a frame). Refused frames count under CONTRACT or OVERFLOW. An aborted
frame counts under its abort cause only, even when part of it was forwarded.

Where requests meet
-------------------

=========================================================  =========================================================
meeting                                                    outcome
=========================================================  =========================================================
a stage write and a lookup on one entry, same cycle        the replica serves them in turn; the lookup sees the old
                                                           or the new control word, and both give the frame the
                                                           content its number entitles it to, because staged
                                                           content is invisible until the commit
a stage write and a lookup of a neighbour sharing its      as above; the control word is written whole from the
control word                                               shadow, so the neighbour's nibble is unchanged
a commit and the two frames of one beat                    both frames are bound in one cycle and fall on the
                                                           same side of the boundary
two frames ending in one beat, one counter                 both are counted
a counter read and its increment in one cycle              the read returns the value before the increment
a command push to a full FIFO                              refused with SLVERR, see `Transactions`_
a retire write and a lookup of the entry                   either order gives the same slot content
=========================================================  =========================================================

Latency
-------

Start of frame in to start of frame out is at most 32 cycles for a frame that finds the output ready
and no earlier frame waiting for output capacity. A burst of short frames that arrives faster than the
output can carry them after push of two labels waits for output capacity. That wait is queueing, and
its measured figure is reported separately. The per-stage count is given in the table below.

=====================================================  ======
stage                                                  cycles
=====================================================  ======
input register and contract checker to data buffer     2
header parse to descriptor (beat that completes it)    4
key checks and key FIFO                                2
ILM replica, request to response                       4
result formation and ordered merge                     1
editor, data buffer pop to output start segment        6
=====================================================  ======

Latency is counted from the clock edge that takes the input start segment to the edge that transfers
the output start segment. A frame whose start segment is the last valid segment of its beat waits one
more cycle in the editor, which holds the last segment of the open frame until the next segment
arrives. Each reserved write slot that a key meets adds one cycle.

Flits and messages
==================

Everything that crosses the link travels in 256-byte flits. The packer
(``tl_flit_pack``) turns the messages of the two virtual channels into a
stream of 16-byte slots and cuts that stream into flits, and the unpacker
(``tl_flit_unpack``) at the peer follows the stream and hands the messages to
the target and the tracker. The retry unit between them only adds the header
and the CRC, so the message stream is exactly the same on both sides.

``tl_flit_pack`` keeps the credit counters itself and has three parts.
``tl_flit_pack_fetch`` reads the write data ahead, ``tl_flit_pack_msg`` picks
the VC and cuts the messages into slots, and ``tl_flit_pack_beat`` cuts the
slot stream into beats. The types they share are in ``tl_flit_pack_pkg``.

Flit layout
-----------

A flit is sent as four 512-bit beats. Byte k of the flit is byte k mod 64 of
beat k/64, and byte 0 of a beat is bits 7:0. The flit is cut into sixteen
slots, and slot s holds bytes 16s to 16s+15, so beat b carries slots 4b to
4b+3.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Slot
     - Contents
   * - 0
     - flit header, written by the retry unit (the packer leaves it zero)
   * - 1 to 14
     - the message stream
   * - 15
     - bytes 240 to 251 zero, bytes 252 to 255 the CRC-32 of bytes 0 to 251,
       least significant byte first, written by the retry unit

The payload slots of consecutive data flits form one continuous stream. A
message is a whole number of slots, takes consecutive slots and may continue
from one flit into the next. Only data flits that the retry unit accepts
(good CRC and the expected sequence number) feed the stream, so a replayed
flit is seen once and in order.

Flit header
~~~~~~~~~~~

The header slot is ``flit_hdr_t``. Every credit field is a cumulative count
modulo 1024, and ``ack`` is the next sequence number the sender of the header
expects.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 1:0
     - 1 data, 2 control, 3 init. An all-zero header is never a valid flit.
   * - ``seq``
     - 9:2
     - sequence number of a data flit
   * - ``ack``
     - 17:10
     - cumulative acknowledgment
   * - ``nak``
     - 18
     - negative acknowledgment
   * - ``credits.rsp_hdr``
     - 28:19
     - response VC header credits returned
   * - ``credits.req_data``
     - 38:29
     - request VC data credits (64-byte lines) returned
   * - ``credits.req_hdr``
     - 48:39
     - request VC header credits returned
   * - ``init.credits.rsp_hdr``, ``.req_data``, ``.req_hdr``
     - 58:49, 68:59, 78:69
     - free space advertised in init flits
   * - ``init.seen``
     - 79
     - the sender has seen the peer's init
   * - ``init.max_width``
     - 81:80
     - maximum link width of the sender
   * - ``init.node``
     - 91:82
     - node ID of the sender
   * - reserved
     - 127:92
     - zero

Messages
--------

A message starts with a header slot whose bits 3:0 are its opcode. The
opcode says which VC the message belongs to and how many slots follow.

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 60

   * - Message
     - Opcode
     - VC
     - Slots
   * - padding
     - 0
     - none
     - ends the payload of its flit (see below)
   * - read
     - 1
     - request
     - 1
   * - write
     - 2
     - request
     - 1, then 2 strobe slots if ``sparse``, then 4 per line, lines_m1 + 1
       lines
   * - atomic
     - 3
     - request
     - 1, then 2 strobe slots if ``sparse``, then 4 (one line)
   * - read response
     - 9
     - response
     - 1, then 4 per line, lines_m1 + 1 lines
   * - write response
     - 10
     - response
     - 1
   * - atomic response
     - 11
     - response
     - 1, then 4 (one line)

Any other opcode is malformed. Strobe slots are sent only with a request that
carries data, so the ``sparse`` bit of a read is ignored. A write response
carries no line whatever its ``lines_m1`` field says, and atomics and atomic
responses carry exactly one line.

Data lines are the 64-byte lines of the request's span in ascending order,
from line ``addr[7:6]`` to line ``addr[7:6] + lines_m1`` of the 256-byte
block. Slot k of a line holds bytes 16k to 16k+15 of the line. The two strobe
slots hold 256 bits, where bit i stands for byte i of the block, so the first
strobe slot covers bytes 0 to 127. The bits of lines outside the span are
zero. Without strobe slots, a line's strobes are the bytes of
``[addr, addr + bytes_m1]`` that fall into it. An atomic carries ``addr`` =
AWADDR and ``bytes_m1`` = outbound size minus one, and its strobes are the
bytes of its outbound data, the ``bytes_m1 + 1`` bytes aligned to that size
that hold ``addr``. For example, an AtomicCompare of 2 bytes at ``0x...41``
(``bytes_m1`` = 1) strobes ``0x40`` and ``0x41``.

Request header
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 3:0
     - 1, 2 or 3
   * - ``sparse``
     - 4
     - strobe slots follow the header
   * - ``tag``
     - 12:5
     - read tag 0 to 255, or write tag 0 to 127 for writes and atomics
   * - ``cls``
     - 15:13
     - traffic class
   * - ``src_node``
     - 25:16
     - node ID of the requester
   * - ``dst_node``
     - 35:26
     - node ID the request is meant for
   * - ``addr``
     - 83:36
     - address of the first byte
   * - ``bytes_m1``
     - 91:84
     - bytes minus one, never past the end of the 256-byte block, or for an
       atomic its outbound size minus one
   * - ``lines_m1``
     - 93:92
     - lines spanned minus one
   * - ``size``
     - 96:94
     - AxSIZE
   * - ``atop``
     - 102:97
     - AWATOP of an atomic
   * - ``prot``
     - 105:103
     - AxPROT
   * - reserved
     - 127:106
     - zero

Response header
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 3:0
     - 9, 10 or 11
   * - ``tag``
     - 11:4
     - tag of the request
   * - ``cls``
     - 14:12
     - class of the request
   * - ``resp``
     - 16:15
     - response code from the target
   * - ``poison``
     - 17
     - the request failed at the target
   * - ``cmark``
     - 18
     - congestion mark
   * - ``lines_m1``
     - 20:19
     - lines of a read response minus one
   * - ``src_node``
     - 30:21
     - node ID of the target
   * - reserved
     - 127:31
     - zero

Padding
~~~~~~~

Where a header is due and the slot has opcode 0, the rest of that flit is
padding and the stream goes on in slot 1 of the next data flit. The packer
writes padding as all-zero slots, but the unpacker ignores whatever follows
the padding slot. A flit therefore always ends at a message boundary when it
is padded, and the packer never sends a flit that is padding from slot 1.

The unpacker treats a malformed header the same way: it pulses ``error_o``
for one cycle and drops the rest of the flit. The stream cannot be followed
past a header it does not understand, so this only guards against a peer
that breaks the format.

Example: a 256-byte write stream
--------------------------------

A 256-byte write that is not sparse takes 17 slots: its header and four lines.
With 14 payload slots per flit, the first write fills slots 1 to 14 of flit 0
and slots 1 to 3 of flit 1, the second write takes slots 4 to 14 of flit 1
and slots 1 to 6 of flit 2, and so on. Fourteen writes fill exactly seventeen
flits, so 14 x 256 bytes of data ride in 17 x 256 bytes of flits, which is
82.35%. The requirement is at least 75% at x4.

The packer keeps that rate at one beat per cycle. The loop testbench measures
82.35% both with the retry unit always ready and with it ready in 87% of the
cycles, and 10,000 beats in 10,000 cycles in the first case.

Virtual channels
----------------

The request VC carries reads, writes and atomics from the tracker, and the
response VC carries responses from the target. The packer chooses between
them round robin, one message at a time, and a message is always sent whole,
so messages of the two VCs never interleave inside the stream.

A message may start only when the peer's credits for its VC cover it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Message
     - Credits needed
   * - read
     - one request VC header credit
   * - write
     - one request VC header credit and lines_m1 + 1 data credits
   * - atomic
     - one request VC header credit and one data credit
   * - any response
     - one response VC header credit

Responses need no data credits because every read has a home for its data
before it is sent. A VC that lacks credits is simply skipped, so it never
holds up the other one.

Receiver rate budget
~~~~~~~~~~~~~~~~~~~~

One beat can carry up to four headers, while the unpacker gives each VC at
most one header and one line per cycle. We keep the two rates matched in the
packer rather than with deep queues at the receiver. Each VC has a balance of
tokens. Every beat sent adds one token, up to four. A message costs the
cycles the receiver needs for it, one for a message without data and one per
line otherwise, and it may start on any positive balance, which can leave the
VC in debt of up to three tokens.

Starting on a positive balance, rather than waiting until the balance covers
the whole cost, is what keeps the packer from stalling. Only sent beats bring
tokens, so a VC that waited for four tokens with nothing else in the stream
would wait forever. A message of n lines spans at least n + 1 beats and a
message without data at least one, so once a message's beats are sent its VC
is back to a positive balance, and a VC is never out of tokens when the
stream is empty.

The budget never slows a stream of writes, because a 256-byte write costs
four tokens and takes more than four beats. With 64-byte reads backlogged
and tags and credits free, x4 carries 129 reads in 48 flits (2.7 per flit,
one flit in three a control flit), below the 2.8 read responses of 64 bytes
that a flit of the other direction carries; x2 and x1 carry 4.0 per flit.
These figures were measured outside the registered tests.

Credits
-------

The packer keeps the peer's limit for each of the three credit counters as
the init credits from the peer's last init flit plus the cumulative returns
from the peer's last good header of any kind, modulo 1024. It counts the
credits it has used from zero, and the difference is what it may still use.
The limit is updated one cycle after the header arrives, which only delays a
return. A peer must not advertise more than 256 credits of each kind.

For the other direction the packer counts our own returns (the target's
``req_hdr_credit`` and ``req_data_credit`` pulses and the tracker's
``rsp_hdr_credit`` pulse) modulo 1024 in ``credit_cnt_o``, which the retry
unit puts into every header. ``init_credit_o`` is the free-space sample that
link control puts into our init flits.

The sample is taken once, in the cycle after reset and in the cycle after
each ``link_flush`` pulse, when every unit has dropped what it held. In that
same cycle the return count restarts, and it already counts a pulse of that
cycle, because the free space of the target and the tracker leaves out the
credit pulsed in the same cycle. The count is not restarted again when the
link becomes active. The sample plus every later return is therefore exactly
the space the peer may use.

For example, if the target has 200 free header entries in the sample cycle
and returns three header credits before the link comes up, our init flits
advertise 200 and our headers carry 3, and the peer may send 203 requests.
The first init flit after a flush may still carry old values: the return
counts from before the flush (for example 175/21/23 where the next init
carries 0/0/0), or a sample that the following inits do not repeat (255
where they carry 256). This does no harm, because the peer uses only the
last init flit and the last header before activation.

The peer's counters restart in the same way at its own link down. Headers
that arrive before our link is active may still come from before the peer's
restart, but the last init flit and the last header before activation always
come after it, because link control waits out the quiet time first, and
those are the values the packer uses. Once the link is active the packer
takes no init credits, and it skips an init flit with the seen bit clear
altogether. Such a flit comes from a peer that was reset and counts from a
new sample, and link down follows it.

Write data
----------

A write's lines are read from the request queue's data SRAM, one line per
cycle, with the fixed read latency ``WdataRdLatency`` (two cycles). The packer
reads up to five lines ahead, so the lines of the next write are ready when
the current one ends. Reads in flight count against those five, and a line
leaving the buffer frees its place for a read issued in the same cycle.

The lines wait in a ring buffer of 16 lines in register-file macros, and the
ring's read data is the head line that enters the slot stream. A line that
lands in cycle t is written at the end of t, read from the ring in t+1 and can
enter the slot stream in t+2, one cycle later than from a flip-flop buffer.
When the head is taken, the next line is read in the same cycle, so lines
still leave at one per cycle. The ring is deeper than the read-ahead because a
RAM is placed in a macro only above 4,096 bits, and 16 lines cost no more
macros than eight. Five lines is still the fewest that keep backlogged
256-byte writes at one beat per cycle (with four, 9,714 beats leave in 10,000
cycles in ``pack_loop_wstream``).

The strobes of a sparse write are written into its strobe queue entry while
its lines arrive, because the strobe slots go out before its first line. The
block of a write is returned on ``block_free`` when the data of its last line
has arrived.

Link down
---------

When ``link_flush`` pulses, the packer drops every message it holds, the
beats not yet taken by the retry unit and its peer credit limits, and starts
again at beat 0 of a new flit with a new message. A request the packer has
taken from the tracker is its own from then on, and on a flush the packer
discards it, because the tracker completes every outstanding tag with SLVERR.
The blocks of writes that the packer had taken but not finished reading are
returned on ``block_free``, one per cycle, in the order the writes were
taken, and the packer takes no new request until they are all back. A write
whose last line read was already issued returns its block as usual when the
read completes, so every block comes back exactly once.

The unpacker drops the message being received, every queued header and line
and its output registers. After a flush the stream restarts at the first
data flit, and nothing of the old stream comes out.

Unpacker outputs
----------------

The unpacker registers each beat, walks its four slots in one cycle and keeps
the message stream across flits. Headers enter a flip-flop queue per VC and
lines a RAM queue per VC behind them. A request line shares its RAM row with
its strobes. The RAM read data is the line output, and the header waits one
cycle in a register beside the read, so header and lines keep their order at
the outputs. The target and the tracker have no ready signal and must take
every header and line in the cycle it is valid. The read data stays until the
next read of that queue, which is at least one cycle later. Each VC presents
its messages in stream order with these rules:

- a message's lines come one per cycle at most, in order, in cycles after its
  header, possibly with gaps;
- the next header of the VC comes no earlier than the cycle of the previous
  message's last line, so a line in the same cycle as a header belongs to the
  message before it;
- ``last`` marks a message's last line.

Request lines carry their strobes, taken from the strobe slots of a sparse
request or derived from the span otherwise.

A lone read request reaches the target interface of the peer eight cycles
after the tracker hands it to the packer, without the link and retry delay:
four cycles in the packer, one between the units and three in the unpacker.
A flit is closed as soon as neither VC has anything ready, so a lone message
never waits for others to fill its flit.

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Buffer
     - Size
     - Purpose
   * - packer request queue
     - 2 messages
     - requests taken from the tracker, before their data is read
   * - packer assembly queue
     - 2 messages
     - requests whose data reads are all issued
   * - packer prefetch buffer
     - 5 lines in a ring of 16
     - write data read ahead, counted with reads in flight, in register-file
       macros (512 bits wide)
   * - packer strobe queue
     - 2 x 256 bits
     - strobes of sparse messages, filled line by line
   * - packer slot buffer
     - 16 slots
     - takes a line and the next header (up to 7 slots) per cycle, gives a
       beat of 3 or 4 slots
   * - packer beat queue
     - 2 beats
     - output register towards the retry unit
   * - unpacker header queues
     - 8 headers per VC
     - up to four headers arrive per beat
   * - unpacker line queues
     - 16 lines per VC
     - lines wait behind their headers, in register-file macros (576 and 512
       bits wide)

The line queues of both units are the common ring buffer ``tl_ring``. It
refuses a push when full, even in a cycle that pops, because that push would
write the address being read and the macro views do not say which word such a
read returns. Neither unit comes near full, and an assertion in the ring
checks that a read and a write never meet at one address.

The receiver budget bounds how far a VC can run ahead of the unpacker's
output, at four tokens plus a debt of three. The unit tests drive the
unpacker with the densest streams that the budget allows and saw at most four
headers and four lines in any queue. An assertion on every queue flags an
overflow. Eight lines per VC would be enough, but a RAM is placed in a macro
only above 4,096 bits and the smallest macro is 32 entries deep, so the line
queues are 16 deep at no extra cost.

Verification
------------

The loop testbench ``dv/unit/pack/tb_flit_loop.sv`` connects the packer to the
unpacker. It models the request queue (blocks, the data SRAM with its read
latency and the order of block returns), the target's responses, the peer's
credits and a retry unit that takes beats at random. It checks every beat on
the wire against its own model of the slot stream, including the zero header
and CRC slots and the zeros after padding, and every message that comes out
of the unpacker against what was sent. It also checks that no message starts
beyond the peer's credits and that ``credit_cnt_o`` and ``init_credit_o``
follow the sampling rule.

The unpacker testbench ``dv/unit/unpack/tb_flit_unpack.sv`` feeds the unpacker
from an encoder of its own that follows this chapter, with noise in the
header and CRC slots and after padding.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it shows
   * - ``pack_loop_random``
     - random reads, writes (sparse or not, any span) and atomics, and all
       three responses with data gaps, through the loop with a retry unit
       ready 80% of the time
   * - ``pack_loop_starve``
     - with the request VC's credits held back, responses keep flowing and no
       request is sent, and the same with the VCs swapped
   * - ``pack_loop_pad``
     - one message at a time: every flit is closed early and a read arrives
       within twelve cycles
   * - ``pack_loop_wstream``, ``pack_loop_wstream_paced``,
       ``pack_loop_wstream_x1``
     - backlogged 256-byte writes: at least 82% of flit bytes are write data
       with the retry unit ready always, 87% or 25% of the time (the last is
       about the pace of a x1 link), and one beat per cycle when it is always
       ready
   * - ``pack_loop_rstream``
     - the same with backlogged 256-byte read responses
   * - ``pack_loop_headers``
     - backlogged one-slot messages on both VCs and a retry unit ready 40% of
       the time, so the packer's rate budget alone keeps the unpacker's
       queues from overflowing (without the budget this test fails)
   * - ``pack_loop_flush``
     - link flushes at random under traffic: every block comes back exactly
       once and in order, and the stream restarts cleanly. Init flits of a
       reset peer arrive while the link is up and leave the credits alone.
   * - ``unpack_dense``, ``unpack_burst``, ``unpack_burst_req``
     - the densest streams the budget allows, many one-slot headers and
       bursts of 256-byte messages, one beat per cycle
   * - ``unpack_mixed``
     - random messages and gaps between beats, early flit closes, atomics at
       either half of their window
   * - ``unpack_bad``
     - unknown opcodes: one ``error_o`` pulse each, the rest of the flit
       dropped, the next flit read normally
   * - ``unpack_flush``
     - a flush after a message's first line: its header and first line come
       out, nothing more of it, and everything before it is complete

Results
~~~~~~~

The figures below come from the unit tests above (``make -f dv/dv.mk dv-test``),
from a generic synthesis of each unit alone with the script of ``make flops``
(``syn/flop_count.ys``) pointed at the unit's file list, and from
``make synth`` with ``SYNTH_TOP`` and ``SYNTH_LIST`` set to each unit.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Result
   * - write data in flit bytes, backlogged 256-byte writes
     - 82.35% (target at least 75%), with the retry unit ready always, 87%
       and 25% of the time
   * - beats sent while the retry unit is always ready
     - 10,000 in 10,000 cycles, for writes and for read responses
   * - lone read request, packer input to unpacker output
     - 8 cycles
   * - highest queue fill in the unpacker
     - 4 headers (of 8), 4 lines (of 16)
   * - flip-flops outside the macros, packer and unpacker
     - 4,410 and 3,546
   * - register-file macros, packer and unpacker
     - 12 and 25 (32 x 46)
   * - line and branch coverage of both units
     - not measured again since the line storage moved to RAM (it was 100%
       and 100% before)
   * - timing at the slow corner, estimated before layout
     - met in both units, with 5 ps to spare in the packer and 77 ps in the
       unpacker

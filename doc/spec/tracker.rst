Tracker
=======

The tracker (``tl_tracker``) gives every granted request a tag, sends it to
the packer, and turns the responses back into lines and write completions for
the ingress ports in AXI ID order. It has 256 read tags and 128 write tags
(writes and atomics share the write tags). Per port and ID, the requests are
chained in grant order, and a response is handed to its port only when every
older request of that chain has been handed out.

Every read has a home for its response data before it is sent, so the tracker
never has to hold back the response channel. A read that is the oldest of its
port and ID goes to the port's streaming buffer, and its lines go to R as soon
as they arrive. Any other read, and an oldest read that does not fit the
streaming buffer, reserves 64-byte lines in the shared response buffer and is
released from there when its turn comes.

The unit is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Job
   * - ``tl_tracker``
     - the tag tables, the line map and the shared response buffer, and the
       connections between the modules below
   * - ``tl_tracker_grant``
     - head fit flags, the registered head of each list and of the returned
       head, grant stage, room counters and room levels, write tags per port,
       port room, free tag and ready levels
   * - ``tl_tracker_send``
     - link and send stages, tag table entries, request message queue, and
       dropping of queued messages during a flush
   * - ``tl_tracker_flush``
     - flush sequence
   * - ``tl_tracker_chain``
     - one tag pool with its per-ID chains (one instance for reads, one for
       writes)
   * - ``tl_tracker_arrival``
     - response headers and lines, homes of the lines, header credits
   * - ``tl_tracker_release``
     - release of reserved reads into per-port lists of reads with their
       shared buffer lines
   * - ``tl_tracker_port``
     - per port: streaming buffer, release list, output FIFO, completion list,
       R and B output, retirement
   * - ``tl_tracker_write``
     - write tag chains, write tag table, write completions
   * - ``tl_tracker_port_arb``
     - round robin over the ports for shared buffer reads and read
       retirements

Grant pipeline
--------------

A grant goes through three cycles, after the cycle in which the fit flags of
its head were registered. The scheduler decides in the grant cycle from those
flags, which account for every grant up to two cycles before, and corrects
them itself for its grant of the cycle before (see the grant pipeline in the
Scheduler chapter). The tag count is debited in the grant cycle and the
response room in the next one.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - What happens
   * - G (grant)
     - ``grant_i`` names the list and the home (``grant_i.stream``). The head
       comes from the registers of the head each list shows, through a select
       by the grant. The tag count of its kind is debited, and the grant and
       its head are registered for the L stage. The fit flags and the head
       that each list shows next are registered.
   * - L (link)
     - The lowest free tag is taken and linked behind the tail of its port and
       ID. If the ID has no outstanding request, the tag becomes the head of a
       new chain. The ID table's tail is set to the new tag. The room debit
       of the registered grant (its lines in the streaming buffer of its
       port, or in the shared buffer and the port's share) is taken off the
       room counts.
   * - S (send)
     - The popped request arrives from the queue (``PopLatency`` = 2 after the
       grant). The request message is written into the message FIFO, and both
       copies of the read tag table, or the write tag table, are written. The
       write tag table lives in the first copy's RAM, above the read tags.

The grant also names its kind. A head grant (``GrantHead``) and a returned
grant (``GrantReturn``) go through all three stages, and the request queue
pops their entry on ``pop_valid_i`` and ``pop_i`` as before. A returned grant
takes its head from the registers of the returned head instead of those of a
class list, and ``grant_i.cls`` and ``grant_i.dir`` are the returned head's
own. A deferral (``GrantDefer``) is no grant for the tracker. It takes no tag
and no room, enters no stage and is followed by no pop. It does pop its class
list in the request queue, though, so for that list we register the flags of
the popped head, as after a head grant.

A tag retires in a cycle R when its last line (or its write completion) has
been handed to the port. The retirement frees the tag, and if the tag has a
successor in its chain, the successor becomes the head. If it has none, the ID
table entry is cleared. A reserved read or a write usually hands the head on
earlier, when it is taken for release (see Release and ports), and the
retirement then only frees the tag.

Three forwarding paths keep the pipeline correct. All three were found
necessary by the grant pipeline model (see the Protocol models chapter).

* The grant in the L stage is not yet in the ID table. The ``idle`` flag of
  every offered head therefore also compares the head's port and ID with the
  L stage. Without this, a read granted two cycles after an older read of its
  ID looks like the oldest, gets the streaming buffer, and its data can reach
  R before the older one's. The scheduler covers the read granted one cycle
  after.
* The room debit of the grant in the L stage is not yet in the room counts.
  The fit lookup of every offered head therefore adds that debit to the lines
  it asks for. Without this, two reads of one port granted two cycles apart
  both see the last free line, and the room is overdrawn.
* When the tail of a chain retires in the cycle that a new tag is linked
  behind it, the new tag becomes the head of the chain and no link is written.
  Without this, the new tag would be linked behind a freed tag, would never
  become the head, and its response would be lost.

Retirements are not forwarded into the flags. A read that retires in cycle t
shows as idle to the scheduler in cycle t+2, and a read of its ID granted
before that goes to the shared buffer. This costs a little room but is never
wrong, and it keeps the retirement handshake (``rd_line_ready_i``) off the
flags.

Head fit flags
--------------

In every cycle the tracker works out the fit flags of both heads that the
request queue offers for each list (``head_if_kept_i`` and
``head_if_popped_i``) and registers on ``head_fit_o`` the set of the head that
the list will show in the next cycle. The list named by ``grant_i`` takes the
popped head's set, and every other list the kept head's. The same select
registers the port, ID, atomic flag and ``lines_m1`` of the head (144
flip-flops), and a grant takes its head from these registers. The grant only
drives these selects in front of the registers. The fields are defined with
the grant pipeline in the Scheduler chapter.

The room is kept as registered levels: for every port, level k of the
streaming buffer says that k more lines fit, and likewise for the shared
buffer and for the port's cap. k runs from 1 to 12, which covers the debit in
L, the largest read and the largest debit still in flight at the scheduler.
The levels are built at the end of each cycle from the counts with the
L-stage debit and the room returned in that cycle, but without the grant of
that cycle. In the next cycle that grant is in L, and flag e of a head of n
lines is level d + n + e, d being the debit of its port in L. For example,
with 5 free lines in the streaming buffer of port 0 and a 4-line read of
port 0 in L, a 1-line read of port 0 has stream flag 0 set (level 5) and
flags 1 to 4 clear. It streams only if the scheduler has nothing in flight
that took streaming lines of port 0.

The cap field of a write head (a write or an atomic) holds the port's write
tag cap. Flag e is set when the write tags that the port holds, plus one,
plus e, stay within ``cfg_i.port_write_tags`` of the port. The scheduler uses
e = 1 when its grant in flight is a write or atomic of the same port. The
count is forwarded from the link stage like the room, with its own levels
(see Write tags and port room). The stream field of a write head is used for
atomics only, and its idle and shared fields are clear.

The cap is compared as ``used + k <= cap``, without a subtraction that would
wrap when a lowered cap falls under what a port already holds. A cap as large
as its pool (PORT_CAP of 256 lines or more, a write tag cap of 128) holds
nothing back, so all its flags are set, and the scheduler never takes a head
of that port as held by its cap. A new PORT_CAP
reaches the levels one cycle after the register and the flags one cycle
later. The directed tests in ``dv/unit/grant_stage`` run the scheduler and the
tracker together and check the scheduler's corrected status of every head in
every cycle against an exact model of tags and room. ``grant_room_forward``
grants 4-line reads back to back into the last shared lines, then reads of
ports 0 and 1 in turn up to their caps, then one-line reads into the last
line. ``grant_cap_lowered`` lowers port 0's cap under traffic, first to six
lines above its use and then under it, and raises it to two lines above the
use, with the model following the cap of two cycles before.
``grant_atomics`` grants atomics of one port back to back until its
streaming buffer is full.

The returned head is handled like one more list. ``ret_if_kept_i`` is the
returned head that the scheduler sees in the next cycle if it is not granted
in this one. We work out its flags with the same function as a class head of
its direction, with the same forwarding of the link stage, and register them
on ``ret_fit_o`` together with its port, ID, atomic flag and ``lines_m1``. A
returned grant takes its head from these registers. Like ``head_fit_o``,
``ret_fit_o`` in cycle t shows every grant of cycle t-2 and earlier, and the
scheduler corrects it for its grant of t-1. In the cycle of a returned
grant, and whenever ``ret_if_kept_i`` holds no head, the flags are registered
clear, because the request queue empties its register at the end of that
cycle. The scheduler ignores the cap flags of the
returned head. We still work them out, so that the returned head and a class
head with the same fields get the same flags.

``tags_free_o`` says whether at least one and at least two tags of each kind
are free. It is registered from a copy of the free tag counts that is debited
by the grant in the L stage, so like the flags it shows the grants up to two
cycles before, and the late grant stays out of its adders. Assertions check
that the copy agrees with the chains' own counts.

``ready_o`` is registered too. Bit k is set when the flush state of the next
cycle is idle and the message FIFO (``ReqMsgDepth`` = 6 entries) has room for
the grants in L and S, k more grants and one besides. A message that the
packer takes in the same cycle is not counted, so the tracker can refuse a
grant one cycle early. ``ready_o`` is low in reset and in the first cycle after
it. A reset clears every tag, chain and counter, so requests outstanding at
that moment are forgotten and their responses must not arrive afterwards.

Write tags and port room
------------------------

Each port has a count of the write tags its writes and atomics hold. A grant
adds to it in the link stage, and the tag leaves it when it retires, that is
when its port's write retirement is acknowledged, one cycle or more after the
B has been handed out. An atomic gives its tag back with its B, whether or
not its R line has been handed out yet, since its streaming line is counted
apart. A cap lowered below the count takes nothing back. It only stops new
grants until enough tags have retired. The per-port counts and the free
write tag count always add up to 128, which an assertion checks.

The counts feed six registered levels per port, built like the room levels:
level k is set when the count plus k stays within the cap. Six levels cover
the link stage debit, the head itself and the window of five flags. Level 1
also gives the write tag bit of the port room.

``port_room_o`` tells the request queue what each port can still take under
its caps, so that it loads only a port list front that fits. It is
registered at the end of each cycle from the room counts with the link stage
debit, but before the room returned in that cycle. The returned room comes
late, from the release and the ports, and leaving it out keeps these
registers off the tracker's latest path. It can only hold a load back by a
cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field of ``port_room_t``
     - Meaning
   * - ``cap_lines``
     - PORT_CAP of the port minus the shared lines the port holds, counting
       the link stage debit, saturating at 4 (zero when the cap is at or
       below the use)
   * - ``stream_lines``
     - free lines of the port's streaming buffer, saturating at 4
   * - ``write_tag``
     - the port's write tags in use are below its write tag cap

``port_room_o`` in cycle t includes every grant of cycle t-2 and earlier
(the grant of t-2 through the link stage debit), the write tags retired in
cycle t-1 and earlier, the lines returned in cycle t-2 and earlier, and the
caps of cycle t-1. It does not include the grants of cycles t-1 and t, so
the request queue takes its own returned grant of t-1 off it. For example,
with a PORT_CAP of 10 and port 2 holding 7 shared lines, a two-line shared
read of port 2 granted in cycle 5 shows in ``port_room_o`` in cycle 7, where
``cap_lines`` goes from 3 to 1.

``port_take_o`` feeds the scheduler's stall ages. Each port registers two
bits from its own handshakes: the read bit when a read line is handed to the
ingress (``rd_line_valid_o`` and ``rd_line_ready_i``), and the write bit when
a write done is handed over or a line of an atomic is, because an atomic's R
completes a write. The bits show in the cycle after the handshake.

The new ports of the unit are the following.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Type
     - Meaning
   * - ``ret_if_kept_i``
     - ``rq_ret_head_t``
     - the returned head that the scheduler sees in the next cycle if it is
       not granted in this one
   * - ``ret_fit_o``
     - ``head_fit_t``
     - flags of the returned head, registered, clear when it holds no head
   * - ``port_room_o``
     - ``port_room_t [NumPorts]``
     - room of each port under its caps, registered
   * - ``port_take_o``
     - 8 (bit 2 x port + direction)
     - the port took a response of that direction in the cycle before
   * - ``cfg_i.port_write_tags``
     - ``cfg_trk_t`` field
     - write tag cap of each port (the register block keeps it at 1 or
       more)

The tracker checks every grant against its own counts. A head grant of a
shared read must leave the port's shared lines within the PORT_CAP of two
cycles before the grant (``GrantWithinCap_A``), and a head grant of a write
or atomic must leave the port's write tags within the cap of two cycles
before (``GrantWithinWriteCap_A``), since its flags were built from that cap.
A returned grant ignores the caps, and a cap lowered after the head was
loaded can leave the port over the new cap by that request. For a returned
grant we therefore check the port against the cap from which the port room
of its load cycle was built, that is the cap of the cycle before the load
(``ReturnWithinLoadCap_A`` and ``ReturnWithinLoadWriteCap_A``). This holds
because no other request of the port and direction is granted between the
load and the grant (see Port isolation and deferral, Return). The caps and
the cap of each load are kept in simulation only.

Responses
---------

A response header reads the first copy of the read tag table (or, for a write
or an atomic, the write tag table) in the cycle it arrives. A write response
needs only the peer from its row. In the next cycle the
header is processed, and the RAM output is loaded into the context registers
of the response. Lines are not delayed. A line always arrives at least one
cycle after its header, so the first line may meet its context on the RAM
output in the cycle the header is processed, and later lines meet it in the
context registers. The last line of one response and the next header may
arrive in the same cycle, and the line then still uses the old context. Every
header is processed at line rate and never waits, so the response header
buffer of ``RspHdrEntries`` is reduced to this one-cycle delay. The tracker
returns a header credit on ``rsp_credit_o`` one cycle after the header is
processed, and ``rsp_free_o`` is 256 minus the header in the delay and minus
the credit pulsed in the same cycle. A free-space sample plus the pulses from
its own cycle on then counts every entry once, as the packer expects after a
link down. For example, a header whose pulse falls in the sample cycle is left
out of the sample and counted by the pulse.

The lines of a response go to one of three places:

* A streamed read and an atomic (other than AtomicStore) push their lines into
  the port's streaming buffer, 64 lines of 64 bytes in a 1R1W RAM FIFO.
* A reserved read writes each line into the shared buffer (256 lines) at the
  lowest free line. The line numbers are collected for the response and
  written into the line map, indexed by tag, with the last line. The tag is
  then marked done.
* The line of an AtomicStore is dropped, and its streaming line is returned.

A poisoned response is reported as SLVERR, or DECERR where the target
reported DECERR. Every response, read, write or atomic, is reported to the
congestion controller one cycle after its header is processed, on
``rsp_valid_o`` with its class (``rsp_cls_o``), its mark (``rsp_mark_o``, the
header's ``cmark``) and its peer (``rsp_peer_o``). The peer is written into
the first copy of the tag table with the rest of the entry, from the popped
entry of the request queue, and we take it from there rather than from the
response's ``src_node``, because a switch can deliver several nodes to one
target and a PEER_FIELD changed under traffic would credit the response to
another peer than the one charged.

Release and ports
-----------------

A reserved read can be released when it is done and the head of its chain.
Each cycle the release engine takes one such tag, round robin, among those
whose port has a free entry in its release list (``ReleaseDepth`` = 4 reads
per port). In the next cycle the tag reads the second copy of the read tag
table and the line map, and in the cycle after that the RAM outputs go into
the port's release list as one entry. An entry holds what the R beats need
(ID, response, piece, tag) and the shared buffer line of each of its lines,
but no data. The two cycles in flight are counted against the room of the
list, so the engine never stalls. Because the take looks at the port's room,
a port whose R channel is stalled holds only its own entries and never blocks
the release of other ports.

From the take on, the release list keeps the order of the reads of an ID, so
the successor of a taken tag does not wait for its retirement. One cycle after
the take the successor becomes the head of its chain, and if its response is
complete by then, the engine takes it in that same cycle ahead of the round
robin. A chain of reserved reads of one ID therefore leaves at one read per
cycle. After such a follow the round robin has the next turn if it has a tag,
to avoid starving the other ports behind a long chain. The successor is looked
up from the register of the first stage, so a read that is linked one cycle
after the take or later is made the head by the retirement instead.

Four entries are enough for one line per cycle. A one-line read holds its
entry from the take to the cycle in which its line is read, four cycles in
all, and a longer read holds it one more cycle for each further line, while
it also hands out that many more lines. For example, when port 0 holds 24
one-line reads of ID 7 whose responses have all arrived, the oldest streams,
and the other 23 leave the shared buffer in 23 consecutive cycles from the
first of them on.

We keep no data in flip-flops until a port can take it. Each port has an
output FIFO of ``OutputDepth`` = 2 lines, and it reads the next line from its
streaming buffer RAM, or from the shared buffer for the read at the head of
its release list, only when the FIFO will have room for it. The lines of that
read are read in order, and its entry is freed with the last one. The RAM
output goes into the FIFO in the next cycle, when the FIFO holds its lines of
this cycle plus the read already in flight minus the line handed out now. Because
the check counts the line handed out in the same cycle, two lines are enough
for one line per cycle. The price is a path from ``rd_line_ready_i`` to the
read enables of the streaming RAM and to the release read of the shared
buffer. The shared buffer has one read port, so one port per cycle gets a
release read, round robin. A shared line and its reservation are returned when
the line is read, and an entry of a flushed tag reads nothing and gives SLVERR
with zero data.

A piece, once started, keeps the port until its last line. For a release entry
we know at the read whether it is the last line of its piece. For the
streaming buffer we only know it when the line comes out of the RAM, so while
a stream read is in flight the port may only read the stream again. It does
that unless the release list is waiting and has the next turn, in which case
it waits one cycle for the answer. The turn alternates between the two
sources at piece boundaries. As an example, a port with a four-line streamed
piece in progress and a waiting release entry reads the four stream lines in
alternate cycles, then reads the release entry.

A read tag retires when the port hands out its last line. Each port can have
one retirement pending, and one read and one write retirement are processed
per cycle, round robin over the ports. A retiring line waits only while the
pending retirement of its port is not acknowledged in the same cycle, so a
port on its own retires a read in every cycle. The round robin over the ports
works out its grant a cycle ahead from the next state of every port's pending
flag and registers it, so the acknowledgement that gates ``rd_line_valid_o``
comes straight from a register. Streaming room is returned when a streamed line
leaves the output FIFO, so the 64 lines of the streaming buffer include the
lines in the FIFO.

Write completions work the same way without data. When a write response
arrives, its tag is marked done. A done write tag that heads its chain is
loaded into its port's completion list (``DoneDepth`` = 2 entries), and the
load makes its successor the head, because the list keeps the order from
there on. The tag retires when ``wr_done_o`` is taken. The list has room for the
next load while the one before is handed out, and a pending write retirement
holds back a completion only when it is not acknowledged in the same cycle,
so a port returns one B per cycle. Every write or atomic piece gets exactly
one completion with ``last`` = ``piece.last``. The ingress merges the pieces
of a burst into one B.

The release engine takes one read per cycle and the completions load one
write tag per cycle, for all ports together. This matches the unpacker, which
delivers at most one response line and one header per cycle.

Atomics take a write tag and one line of the port's streaming buffer for their
R data. The ingress keeps an atomic alone in its ID, so its R line is never
out of order. AtomicStore returns no R line. The streaming buffer always has a
line for an atomic, because its own ID has nothing outstanding and the other
15 IDs of the port hold at most 60 of the 64 lines.

Link flush
----------

``link_flush_i`` starts a sequence during which ``ready_o`` is low and the
message FIFO is drained without sending: each dropped write or atomic returns
its block on ``flush_free_*``. The steps are:

1. Drain. For three cycles, the responses already in the header delay are
   processed normally.
2. Fill. A response cut off by the flush is completed with SLVERR lines of
   zero data, and a reserved read cut off in this way reports SLVERR on all of
   its lines.
3. Atomics. Every atomic that returns data and got no response sends an SLVERR
   R line of zero data through its reserved streaming line, one per cycle, and
   is completed with SLVERR.
4. Mark. Every tag whose response never started is marked done and flushed.
   Flushed reads are released with SLVERR lines of zero data, and flushed
   writes complete with SLVERR.
5. Empty. The sequence ends when the message FIFO and the grant pipeline are
   empty.

So every outstanding tag completes exactly once. A response that was fully
received before the flush completes normally. New grants can follow as soon
as the link is active again, and they are chained behind the flushed tags of
their ID.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Array
     - Size
     - Kind
   * - Read tag table, first copy, with the write tag table (piece of an
       atomic) above the read tags, and the peer of every tag
     - 384 x 40 bits
     - 1R1W macros
   * - Read tag table, second copy
     - 256 x 34 bits
     - 1R1W macros
   * - Line map
     - 256 x 34 bits
     - 1R1W macros
   * - Shared response buffer
     - 256 x 512 bits (16 KiB)
     - 1R1W macros
   * - Streaming buffers
     - 4 x 64 x 554 bits (4 KiB of data each)
     - 1R1W macros
   * - Per-tag chain state (next pointer, flags, port)
     - 256 x 16 and 128 x 24 bits
     - flip-flops
   * - ID tables (busy, tail)
     - 64 x 9 and 64 x 8 bits
     - flip-flops
   * - Release lists
     - 4 x 4 x 83 bits
     - flip-flops
   * - Completion lists
     - 4 x 2 x 19 bits
     - flip-flops
   * - Output FIFOs
     - 4 x 2 x 555 bits
     - flip-flops

The tracker had 16,507 flip-flops by ``make flops`` before port isolation.
``make flops`` gives each unit's share of a generic synthesis of the whole
block with the PDK macros as black boxes. Returning one line and one B per
cycle per port made the release lists hold whole reads and added the
completion lists, about 500 flip-flops. About as many were saved because the
release pick no longer needs the length of every read tag, which had been
kept as 256 x 2 bits. Grouped by register name, the largest parts are the
per-tag chain state and ID tables of reads and of writes with their
completion fields, and the output FIFOs (4,456). The response arrival keeps a
busy flag for each of the 256 shared buffer lines.

Port isolation adds 144 flip-flops. We counted them with the same generic
synthesis run on the tracker alone, which gives 16,507 before the change and
16,651 after it. ``make flops`` has not been run again since.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Added state
     - Flip-flops
   * - write tag count per port (4 x 8 bits)
     - 32
   * - write tag levels (4 x 6)
     - 24
   * - cap flags of the eight write lists, constant before
     - 40
   * - returned-head flags (16) and its port, ID and ``lines_m1`` (8)
     - 24
   * - port room line fields (4 x 2 x 3 bits)
     - 24

The atomic flag of the returned head, like that of the class heads, serves
only the checks and is dropped by synthesis.

The output FIFOs used to hold three lines per port, and the arrival delayed
every header and line by two cycles, which cost 3,337 flip-flops more. Two
lines per port are enough once the room check counts the line handed out in
the same cycle, which saved 2,228 flip-flops. Loading the response context
straight from the tag table RAM removed the second header stage, and writing
lines straight from the unpacker removed both line stages, about 1,100
flip-flops in all. Neither change adds latency, and responses are processed a
cycle earlier.

We are still well above the tracker's share of the flip-flop target. What
remains is in arrays of 4,096 bits or less (the largest is the next pointers
of the read tags, 256 x 8 bits) that are read for all tags at once, such as
the releasable and eligible flags and the port and length of each tag, or at a
tag that is known only in the same cycle, such as the next pointer at
retirement. Such arrays stay in flip-flops. The output FIFOs could go entirely
if the ingress took lines against credits, because the tracker could then
drive its RAM outputs to the ingress without holding them.

Before that, the tracker had 30,587 flip-flops by the same count. Each port
held a release queue of four full lines (8,900 in all) and the streaming
buffer had its own prefetch stage of three lines (6,680). The two are now one
output FIFO per port, and the release queues keep line numbers in place of
data. The write tag table (128 x 22 bits, 2,838 flip-flops) was too small for
a macro on its own and now shares the RAM of the first read tag table copy,
which the arrival reads for read responses only. The message FIFO (6 entries,
821 flip-flops) is far below the macro size and stays in flip-flops.

Only the oldest read of each port and ID can stream, so a port with 16 IDs
never streams more than 16 reads. Each streaming buffer therefore holds 4 KiB,
exactly one read of 256 bytes per ID, and the rest of the read storage is the
16 KiB shared buffer, 32 KiB in all. The 256 read tags are all in use when the
responses are small enough. For example, with reads of 64 bytes on four ports,
each port streams 16 and reserves 64 lines for 64 more, which is 320 reads of
room for 256 tags. With reads of 256 bytes the same room holds 64 streamed and
64 reserved reads, 128 in all. A 48 KiB shared buffer kept 256 reads of 256
bytes in flight, but the requirements give 16 KiB, and the 32 macros more that
48 KiB takes come to about 9,000 um2. The trade is listed with the others in
the specification's overview.

PORT_CAP resets to 64 lines, a quarter of the shared buffer. Four busy ports
then fill the shared buffer together, while a port whose R channel is stalled
holds only its own quarter and the other ports keep their room. Software can
raise the cap of a port up to 256 lines when fewer ports are in use.

The free tags and free shared lines are found with a find-first over the
allocation flags that already exist, so there are no free-list RAMs. The
find-first is a binary tree, and the 256 lines of the shared buffer fill its
256 leaves exactly.

Verification
------------

The unit testbench (``dv/unit/tracker/tb_tracker.sv``) drives the tracker as
the request queue, scheduler, packer, unpacker and ingress would, and checks it
against a model written from the rules of this chapter and the unit contract.
The model keeps the outstanding requests per port and ID and checks that every
line and completion belongs to the oldest outstanding request of its ID, with
the right data, piece, ``line_last`` and response code, exactly once. It
checks every head status against what it knows: a read may stream only when it
has no older outstanding read of its ID, and no grant may over-commit the
streaming buffer, the shared buffer or the port's cap, counting only room
that must still be held. Tags in request messages must be free, header credits
and response events must all come back, and blocks of flushed writes must be
returned exactly once. Responses come back in random order after a random
latency, with poison and marks, and every ready is random.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Scenario
   * - ``tracker_random``
     - random reads, writes and atomics on 4 ports and 4 IDs, 20,000 cycles,
       four link flushes, seeds 1 to 3
   * - ``tracker_one_id``
     - the same on one port and one ID, so every grant collides
   * - ``tracker_many_ids``
     - 14 IDs per port at a low grant rate, so that most reads stream
   * - ``tracker_reset``
     - reset in mid-traffic: no transfer is offered or taken in reset, a grant
       offered in the first cycle after it is refused, and random traffic with
       flushes then runs from a clean state
   * - ``tracker_back_to_back``
     - three reads of one ID in consecutive cycles, answered youngest first
   * - ``tracker_retire_link``
     - the tail of an ID retires in the cycle a new read of that ID is linked,
       and one cycle before and after
   * - ``tracker_full_buffer``
     - port 1 fills the shared buffer with its R channel stalled; a non-oldest
       read of port 0 must see no room while the oldest read of its ID streams
       to R, and gets room once port 1 drains
   * - ``tracker_slow_port``
     - port 0 with RREADY held low while the other ports keep completing
   * - ``tracker_line_rate``
     - port 0 collects 16 streamed reads of four lines with RREADY low, then
       must hand out a line in every cycle in which RREADY is high, first with
       RREADY high throughout and then on alternate cycles
   * - ``tracker_chain_rate``
     - port 0 collects 24 reads of one ID with RREADY low (one line each,
       four lines each, then mixed), of which all but the oldest are
       reserved. From the first line of the second read on, a line must be
       handed out in every cycle in which RREADY is high, with RREADY high
       throughout and on alternate cycles
   * - ``tracker_done_rate``
     - port 0 collects 32 write responses with BREADY low, on one ID and then
       spread over all IDs. A B must then be handed out in every cycle in
       which BREADY is high, with BREADY high throughout and on alternate
       cycles
   * - ``tracker_after_flush``
     - random traffic cut by a link flush, then a read answered at once with
       its lines directly behind the header, 40 rounds, seeds 1 and 2
   * - ``trk_write_cap``
     - writes only, with BREADY of port 0 held low. Port 0 must stop exactly
       at its write tag cap while the other ports complete at least 40
       writes each in 400 cycles, and the cap flags of every port 0 write
       head are checked exactly. The cap of port 1 is then lowered under its
       use and raised again, and port 0 must go on once its B is taken. Three
       rounds with port 0 caps of 3, 7 and 11, then 5,000 cycles of random
       traffic under small caps with two flushes, seeds 1 and 2
   * - ``trk_port_room``
     - ``port_room_o`` checked exactly in every cycle while no response
       comes back, under small caps that change every 25 cycles, then reads
       of all 16 IDs of port 0 that leave 4 down to 0 free streaming lines.
       Every value of both line fields and both values of the write tag bit
       must be seen. 5,000 cycles of random traffic with two flushes follow,
       seeds 1 and 2
   * - ``trk_returned``
     - random traffic with a returned head and deferrals (one grant slot in
       ten), 20,000 cycles, four flushes, seeds 1 to 3. The cap of the
       returned head's port is lowered to one line and one write tag while
       the head waits, and raised 40 cycles later. Most heads are loaded with
       the port and direction of the latest grant, and class grants keep to
       the port of the grant before them, as for the fronts of peer lists.
       Returned grants, returns over a lowered cap, deferrals and loads
       after class grants of their port in both cycles before must all occur
   * - ``trk_peer_marks``
     - random traffic with 40% of the responses marked and 15% atomics,
       20,000 cycles, two flushes, seeds 1 and 2. Every read, write and
       atomic must be seen with and without a mark

The testbench also plays the request queue for the returned head. It loads a
head only when it fits ``port_room_o``, less what the grants of the current
and the previous cycle took from the port, and grants no other head of the
port and direction while the head is loaded. The returned head is copied into
a class list that is never granted, and its flags must equal that list's in
every cycle. Heads of the returned head's port are checked against the caps
of its load, the class heads against the caps of two cycles before. The
scheduler's status of every write head includes its cap flag, and
``port_room_o`` is checked against the model in every test, exactly in the
phases of ``trk_port_room`` and as an upper bound elsewhere, because the
model frees room and write tags no later than the tracker. The head that the
tracker keeps for each list and for the returned head is compared with the
head shown, and the fit check of the top level (``tl_fit_check``) runs
beside the tracker. In every test ``port_take_o`` must equal the read line and
write done handshakes of the cycle before, with atomic lines on the write bit. Every granted request is given a random
peer, and every response header must give exactly one response event, two
cycles after the header, with the class, peer and mark that the testbench
granted and sent.

Every test starts the tracker from random register values and runs with
assertions on. The assertions cover the tag tables (no double allocation,
retirement only of a chain head, consistent free count), the room counters
(the shared room adds up, no buffer ever overflows) and the handshakes.

Results
~~~~~~~

All 27 runs of the table above pass in the simulator, with random start
state and assertions on. The seven runs of ``trk_write_cap``,
``trk_port_room`` and ``trk_returned`` grant about 32,500 requests between
them. The three ``trk_returned`` runs load 1,889 returned heads and grant
all but the last of each run, 40 of them past a lowered cap, and make 6,048
deferrals. 78 of the loads follow class grants of their port in both cycles
before. The two ``trk_peer_marks`` runs check 15,545 response events, 6,179
of them marked and 439 of them atomics. ``trk_write_cap`` checks the cap flags of about 2,100 write heads
exactly in each run, and ``trk_port_room`` checks 5,392 port room values
exactly. The figures below are from the eighteen runs of the
tests before them. Between them they grant about 49,000 requests,
including about 630 atomics, and complete about 11,500 lines and 2,500 write
pieces with SLVERR after link flushes. Before each flush the packer stalls for
a few cycles and the returned blocks are held back, so the flush finds
messages queued. Lint with Verilator ``-Wall`` and slang is clean, and the
elaboration check finds no latch, loop, undriven or multiply driven net.
Deliberate faults, each applied to a copy of the RTL, were caught as follows:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Caught by
   * - grant forwarding removed from the oldest-of-ID status
     - ``tracker_back_to_back`` (a read streams behind an older one)
   * - retirement forwarding removed from the link stage
     - ``tracker_retire_link`` (requests still outstanding at the end)
   * - output FIFO of two lines with the old room check, which ignores the
       line handed out
     - ``tracker_line_rate`` (31 cycles without a line while RREADY was high)
   * - the first line of a response counted from the old context's count
     - ``tracker_after_flush`` (``LastLineMatches_A`` and wrong ``line_last``)
   * - the earlier release and completions, where the head of a chain passed
       on only at retirement, the release list held lines, a pending
       retirement held back the next one and a port had one completion
       register
     - ``tracker_chain_rate`` (154 cycles without a line while RREADY was
       high, in one round) and ``tracker_done_rate`` (62 cycles without a B
       while BREADY was high, in one round)
   * - a deferral taken as a grant
     - ``trk_returned``
   * - returned-head flags kept in the cycle of its grant
     - ``trk_returned``
   * - a deferral that does not pop its class list in the flag select
     - ``trk_returned``
   * - a returned grant that takes the head of its class list
     - ``trk_returned``
   * - write cap flags without the link stage debit
     - ``trk_write_cap``
   * - ``cap_lines`` built without the link stage debit
     - ``trk_port_room``
   * - ``stream_lines`` built without the link stage debit
     - ``trk_port_room``
   * - a testbench that loads the returned head without looking at
       ``port_room_o``
     - ``trk_returned`` (``ReturnWithinLoadCap_A`` and
       ``ReturnWithinLoadWriteCap_A``)

The same testbench runs in Verilator for line and branch coverage
(``dv/coverage/run.py``, which ``make coverage`` runs over every test, here
limited to the 25 runs with ``--only``). All 25 pass there as well, and they
reach all 556 line and branch points of the tracker's own modules (473 before
port isolation) and all 20 of ``tl_fit_check``. After the peer was added to
the tag table only ``trk_returned`` and ``trk_peer_marks`` were run there
again. They pass and reach all line and branch points of the tracker's own
modules between them.

Synthesis of the tracker alone
(``make synth SYNTH_TOP=tl_tracker SYNTH_LIST=rtl/tl_tracker.f``) meets
450 MHz at the slow corner. Its figures after synthesis and layout are in
the table of routed units in the README (``make pnr``). Neither was run
again for port isolation. The unit synthesis for layout
(``make tools-pnr-synth-tl_tracker``) was run, and its estimate meets the
2.22 ns clock with 35 ps to spare after the change (3 ps before it, with
16,651 registers against 16,507). Its latest path is the same in both runs,
from ``rd_line_ready_i`` to the cap levels. The write tag counts take their
retirements from a register, and the port room is built before the returned
room, so the new logic stays off that path. Paths to watch are the
registered fit flags of the offered heads, the round robin over 128 write
tags, the follow of the successor of a released read, which reads the next
pointer and the done flag behind the first stage, the find-first of a free tag
in the link stage, the find-first over the 256 busy flags of the shared buffer
in the arrival, and the path from ``rd_line_ready_i`` through the room check
and the release read pick over the four ports to the read address of the
shared buffer.

Retry and link control
======================

The retry unit (``tl_retry``) sits between the packer and the PCS. It numbers
data flits, keeps them until the peer acknowledges them, checks the CRC of
everything it receives and replays from the oldest unacknowledged flit on a
NAK or a replay-timer expiry. It has a transmitter (``tl_retry_tx``) and a
receiver (``tl_retry_rx``), which share only the ack and NAK state. Link
control (``tl_link_ctrl``) runs the initialization handshake and decides when
the link is up. The rules below were checked with a message model first (see
Link protocol model).

The sizes of the unit are parameters of ``tl_retry``, with the package values
as defaults. Only the proof uses other values.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``SequenceWidth``
     - 8
     - width of the sequence numbers, which wrap at ``2**SequenceWidth``
   * - ``ReplayDepth``
     - 64
     - flits in the replay buffer, at most ``2**(SequenceWidth-1)``
   * - ``FlitBeats``
     - 4
     - beats per flit
   * - ``TimerWidth``
     - 16
     - width of the replay timer

The bound on ``ReplayDepth`` is what lets the receiver tell a flit that is
ahead from a replayed duplicate (see Receiver). Header fields keep their full
width, and the unit uses their low ``SequenceWidth`` bits.

Transmitter
-----------

At every flit boundary the transmitter picks what to send next:

1. the next flit of a replay, if one is running;
2. otherwise a new data flit from the packer, if the link is active and fewer
   than 64 flits are unacknowledged;
3. otherwise a control flit, or an init flit while link control asks for
   them.

A flit goes out as four beats through one output register in front of the PCS,
one beat per cycle while the PCS is ready. In that register we write the
header slot over slot 0 and the CRC over bytes 252 to 255, so a replayed flit
carries the ack, NAK and credits of the moment it is sent, exactly like a new
one. The packer leaves both slots zero.

A new data flit takes the next sequence number, starting from 0 at each
activation and wrapping at 256. Its beats are written into the replay buffer
as they are accepted, at line ``{seq[5:0], beat}`` of a one-port RAM of 256
lines of 512 bits (16 KiB, ``tl_ram_1rw``). The header and CRC are not
stored. A control or init flit carries no sequence number and is never
replayed. We send a control flit in every slot that has no data flit, so the
peer always sees traffic, which its receive timeout relies on.

The header of every flit carries:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``kind``
     - data, control, or init while ``send_init_i`` is high
   * - ``seq``
     - the flit's sequence number, zero in control and init flits
   * - ``ack``
     - the next sequence number our receiver expects
   * - ``nak``
     - set in the first header after the receiver opened a NAK episode
   * - ``credits``
     - ``credit_cnt_i`` from the packer, as it is when the flit goes out
   * - ``init``
     - ``init_i`` in init flits, zero otherwise

Acks and replays
~~~~~~~~~~~~~~~~

Every good header from the peer, while the link is active, brings an ack. The
ack is taken when it lies between the oldest unacknowledged flit and the next
new one, and frees every flit before it. An ack outside that window cannot
come from the current session and is ignored.

A NAK or a replay-timer expiry asks for a rewind. The rewind waits for the end
of the flit in progress and then restarts transmission at the oldest
unacknowledged flit, which for a NAK is the flit after the NAK's own ack. A
second NAK during a replay restarts it from its own point in the same way.
New data flits wait while a rewind is pending or a replay runs.

During a replay the buffer is read ahead, one beat per cycle, into a
two-beat FIFO, because the RAM output is registered before the CRC logic. A
read may be issued into the entry that is being emptied in the same cycle,
so two entries are enough for one beat per cycle.
Reads happen only between a rewind and the moment the newest flit's last beat
has been read, and new flits are written only outside that span, so the one
port never sees a read and a write in the same cycle. If an ack arrives in the
middle of a replay, the replay still sends the flits that were just
acknowledged. The peer drops them as duplicates, and the buffer still holds
them because no new flit can be written during a replay.

The replay timer counts while flits are unacknowledged and no replay is
pending or running, and restarts whenever the ack advances. It expires after
``REPLAY_TIMEOUT`` cycles (0 turns it off).

Retrain request
~~~~~~~~~~~~~~~

After a bad flit the peer sends one NAK and no other until the expected flit
arrives, so on a lane that corrupts everything only timer replays follow the
first NAK. We therefore count NAKs received and timer expiries together, as
one run of failures that only good traffic ends. When the count reaches
``RETRAIN_COUNT`` (0 turns it off), ``retrain_o`` pulses for one cycle and the
count starts again from zero.

The count also starts again from zero when the link shows good traffic, which
is one of these:

* The ack advances. A NAK in the same header reports a flit lost after the
  acknowledged ones, so it is counted as the first event of the new run.
* For ``QUIET_TIME`` cycles in a row no flit is unacknowledged, no rewind is
  pending, no replay runs and no NAK arrives. A quiet time of 0 turns this
  case off.

The second case is for NAKs of control and init flits, which can arrive while
nothing is outstanding and the ack cannot advance. Without it such NAKs would
add up over any length of time. Example: with ``RETRAIN_COUNT`` at 2 and a
quiet time of 1,024 cycles, two NAKs 500 cycles apart on an idle link ask for
a retrain, and two NAKs 2,000 cycles apart do not. Our own receiver sends a
second NAK only after a data flit has been delivered, and the ack of that flit
restarts the count anyway, so with a peer like ours the case removes at most
one old NAK.

Quiet alone is weak evidence, which is why we wait the quiet time and not the
replay timeout. After its NAK the peer stays silent until one of our data
flits arrives, and the good headers it sends us travel on the other lane, so
neither shows that our flits get through. If every flit we send is corrupted,
the peer receives no good flit from about the time it sends its NAK and takes
the link down at its receive timeout, half its quiet time. We see that link
down (the peer's first init, or our own receive timeout if both directions are
bad) about half a quiet time after the NAK, well before the quiet case could
restart the count. A dead lane therefore never takes its own NAK out of the
count, as long as the peer's quiet time is not longer than ours. While flits
are unacknowledged the quiet case cannot happen at all, and on a dead lane the
ack never advances, so expiries go on adding up until the count is reached.

With the reset values this count cannot fire on a lane that corrupts every
flit in one direction. The first NAK comes after a round trip and each timer
replay after ``REPLAY_TIMEOUT`` (512 cycles), while the peer, which receives
no good flit, reaches its receive timeout after 512 cycles and takes the link
down. Link control on the receiving side therefore also asks for a retrain,
after half the receive timeout without a good flit (see Link control).

The retrain loses every flit on the lanes while it runs, and that includes the
replay that the same NAK or expiry started. We therefore leave the first NAK or
expiry after our own retrain request out of the count. It still rewinds, and
the replay it starts goes out after the retrain. Without this rule a count of 1
never recovers: the lost replay times out, the expiry asks for the next
retrain, and that retrain loses the next replay while both sides stay active.
On a lane that stays bad the count goes on from the following event, so a
retrain is still requested after every ``RETRAIN_COUNT + 1`` events. An ack
that advances ends the exception along with the count, and the quiet case
clears the count but leaves the exception in place.

The replay after the uncounted expiry reaches the peer only if the retrain is
over by then, so a retrain must take less than ``REPLAY_TIMEOUT`` cycles. At
the reset values the receive timeout asks for the same (see Quiet time and
receive timeout). A retrain that link control requests for silence is not one
of ours, and the NAK or expiry after it is counted.

Note that link control goes back to active at the first good header after the
request, which is often a flit that was already in the receive path. The
retrain state therefore shows for a few cycles only, and the transmitter does
not use it to tell when the retrain is over.

Receiver
--------

A flit starts with the beat that carries ``sof`` and has four beats. A ``sof``
in the middle of a flit, or beats that arrive outside any flit, mean that
beats were lost. Each such break counts once as a bad flit, and the receiver
waits for the next ``sof``.

Each beat is registered at the input and added to a running CRC-32, and the
flit is written into a staging RAM (``tl_ram_1r1w``, 16 lines of 512 bits) at
line ``{slot, beat}``. The RAM has four flit slots. The receive slot moves on
after the last beat of a flit, so a flit that breaks off is overwritten by the
next one. When the last beat is in, the CRC of bytes 0 to 251 is compared with
bytes 252 to 255, least significant byte first, which is zlib's ``crc32`` of
the same bytes. A flit is good when the CRC matches and its kind is not zero.

The header of every good flit goes out on ``rx_hdr_valid_o``/``rx_hdr_o``,
whatever the link state, for the packer's credits and for link control. While
the link is active the receiver also acts on it:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Flit
     - Action
   * - good, data, expected sequence number
     - delivered, expected number advances, NAK episode ends
   * - good, data, ahead by 1 to 127
     - dropped, a NAK episode opens if none is open
   * - good, data, any other number
     - a replayed duplicate, dropped without a NAK
   * - bad (CRC, zero kind or a break)
     - dropped, a NAK episode opens if none is open
   * - good, control or init
     - ack, NAK and credits used, nothing delivered

Opening an episode asks the transmitter for one NAK. A delivered flit is read
out of its slot one beat per cycle, and ``rx_beat_o`` is the RAM read data.
It leaves on ``rx_beat_valid_o`` as four consecutive beats with their index.
The flit is checked in the cycle after its last beat, so its first read
follows the write of its last beat by a cycle. While it is read out, the next
flit is written into the following slot, so delivery never waits and a slot
is never read and written in the same cycle.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From
     - Cycles
   * - packer beat accepted to the same beat on ``pcs_tx``
     - 1
   * - last beat on ``pcs_rx`` to the header on ``rx_hdr_o`` and the first
       beat on ``rx_beat_o``
     - 3

Link control
------------

Link control follows the states below, which ``LINK_STATUS.STATE`` shows.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Code
     - State
     - Behavior
   * - 0
     - down
     - PCS link-up low or ``ENABLE`` clear. Nothing is sent.
   * - 1
     - quiet
     - init flits with the seen bit clear. Every received flit is ignored for
       ``QUIET_TIME`` cycles.
   * - 2
     - init
     - init flits whose seen bit says whether a peer init has arrived since
       the quiet time. A peer init with its seen bit set makes the link
       active.
   * - 3
     - active
     - data flows. Init flits go on in idle slots until the first non-init
       flit arrives from the peer.
   * - 4
     - retrain
     - active, with a retrain requested from the PCS. Back to active at the
       next good flit.

A retrain is requested in the active state when ``retrain_o`` of the retry
unit pulses, or when no good flit has arrived for half the receive timeout
(256 cycles with the reset quiet time). Both are turned off by a
``RETRAIN_COUNT`` of 0. The timer that measures the silence is not restarted
by the retrain, so a lane that stays bad still takes the link down at the full
receive timeout and the quiet time rule below holds unchanged.

An init flit carries our node ID, ``MAX_WIDTH``, the seen bit and the
packer's free-space sample (``init_credit_i``). The peer's node ID and
maximum width are taken from its inits in the init state. The width asked of
the PCS is the smallest of ``MAX_WIDTH``, ``REQ_WIDTH`` and, once active, the
peer's maximum. ``link_width_o`` follows ``pcs_width_i``.

An active link goes down when:

* PCS link-up falls or ``ENABLE`` is cleared (to the down state);
* an init with the seen bit clear arrives, which means the peer was reset;
* the unpacker reports a broken message stream;
* no good flit has arrived for the receive timeout.

In each case ``link_flush_o`` pulses exactly once, in the cycle in which
``link_active_o`` falls, and the link goes to the quiet state unless PCS
link-up is low. An init with the seen bit set is ignored while active, because
up to a round trip of them can still be on the wire after activation. A link
that goes down before it was active does not flush.

On the flush the retry unit drops its replay buffer contents, the pending NAK
and the rewind, and restarts both sequence numbers at 0. A flit in progress on
``pcs_tx`` is finished so that the PCS stream stays flit-aligned, but its
packer beats and replay beats are gone with the flush. We therefore send the
rest of the flit as zero beats and write the inverted CRC into its last beat.
The peer may still be active in the old session when this flit arrives, and a
correct CRC over the old header would make it deliver a data flit of zeros.
With the inverted CRC it counts one bad flit and opens a NAK episode if none
is open. Example: a flush comes after beat 1 of a data flit has gone out.
Beats 2 and 3 follow as zeros, beat 3 with the CRC inverted, and the first
init flit starts with ``sof`` after them.

While ``pcs_link_up_i`` is low the transmitter loads no beat. If the link is
also down, it empties its output register and drops the flit in progress,
padded or not, because the PCS has lost its earlier beats anyway. The first
beat after link-up returns starts a flit. Link control takes the link down in
the cycle after link-up falls, so the one cycle in which the link still reads
active while link-up is low loads nothing. A reset of the transmitting side
cuts its flit in progress too, since no logic runs in reset, and the beats
after the reset start with ``sof``. The peer counts the cut flit as one bad
flit.

The packer takes its free-space sample in the cycle after the flush and
advertises that fixed sample in the inits until the next flush, but the first
init after a flush may still carry old values (see Flits and messages,
Credits). Link control never flushes at activation, which would take
a second sample and lose the returns counted since the first.

Quiet time and receive timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quiet time keeps flits of the previous session out of a new handshake.
The model showed that it is not enough alone: if every seen-clear init that
we send during our quiet time is lost, a peer still in its old session keeps
sending seen-set inits, and one of them would complete our handshake after
the quiet time. The receive timeout closes that case. An active side that
receives no good flit for the timeout goes down, so a peer in the old session
has left it by one timeout after our seen-clear inits should have reached it.

The receive timeout is half of ``QUIET_TIME``. The quiet time must be longer
than the longest round trip plus the receive timeout, that is longer than
twice the longest round trip. With the reset value of 1,024 cycles the
receive timeout is 512 cycles and round trips up to 512 cycles (1.1 us) are
covered, against the specification's 600 ns (270 cycles). The receive timeout
must also be longer than any gap in the peer's flits while the link is
healthy, which a lane retrain (a few hundred cycles in the lane model) comes
closest to.

Example: side A is reset while B is active. A comes out of reset into the
quiet state and sends seen-clear inits. B takes the first one that arrives
intact, goes down and starts its own quiet time. Any seen-set init that B sent
before that reaches A within the round trip, inside A's quiet time, and is
ignored. If none of A's inits gets through, B stops receiving good flits and
goes down after 512 cycles, still within A's 1,024-cycle quiet time.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Counted in
   * - bad flit received, in any state
     - CRC_ERRORS
   * - header sent with the NAK bit
     - NAKS_SENT
   * - header received with the NAK bit while active
     - NAKS_RECEIVED
   * - replay started (see below)
     - REPLAYS
   * - replay-timer expiry
     - TIMEOUTS
   * - retrain requested
     - RETRAINS, and the RETRAIN interrupt
   * - active link goes down
     - LINK_DOWNS, and the LINK_DOWN interrupt
   * - link becomes active
     - the LINK_UP interrupt

A replay is counted when a replayed data flit is loaded that does not follow
the data flit sent before it, so REPLAYS counts the jumps that show on
``pcs_tx``. A NAK during a replay can ask for a rewind to the very flit that
the replay would have sent next, and a rewind can be overtaken by a second one
before its first flit goes out. Neither changes the flit stream, and neither
is counted again. Example: the replay sends flits 224 and 225, then a NAK with
ack 226 rewinds to 226. The stream goes on with 226, and REPLAYS grows by one
for the whole replay.

Area
----

Go-back-N keeps one flat 16 KiB one-port buffer and two sequence counters,
where selective replay would need a receive reorder buffer of the same size
and per-flit state on both sides. The receive staging sits in twelve 32x46
register-file macros rather than 2,560 flops (a 2,048-bit ring and the
512-bit beat register in front of the unpacker). The RAM wrapper keeps arrays
of 4,096 bits or less in flops, so the staging RAM has four flit slots where
one would do, and the macros are 32 lines deep whatever the depth. The replay
FIFO holds two beats (1,024 bits). The unit has 2,486 flip-flops outside the
macros, against 5,038 with the staging in flops (Yosys generic synthesis of
``tl_retry``, as ``make flops`` counts them).

Verification
------------

The retry testbench (``dv/unit/retry/tb_retry.sv``) connects one retry unit to
a peer model written from this chapter over two lanes with a delay. The peer
numbers, acknowledges, NAKs and replays like a second retry unit. The lanes
drop and corrupt flits, and the lane into the unit also cuts flits short or
loses their first beat. Every expected CRC is built from zlib values written
by ``gen_vectors.py`` at test time. The testbench checks every beat that the
unit sends (payload, header fields and CRC), that the peer receives every
packer flit once and in order, that the unit delivers every peer flit once and
in order and passes on every good header, and that the number of NAKs sent
equals the number of error episodes that a model of the receiver predicts. In
runs without a link down it also counts the replays on ``pcs_tx`` by the rule
under Status and compares them with the replay events. The peer model can set
the NAK bit in its headers at chosen cycles and can hold its ack. The retrain
count tests record, at every ``retrain_o`` pulse, the NAK and expiry events
since the start of the stimulus, which for the k-th pulse must be
``RETRAIN_COUNT + (k - 1) * (RETRAIN_COUNT + 1)``.
The link control testbench (``dv/unit/link_ctrl/tb_link_ctrl.sv``) drives
headers directly.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it shows
   * - ``retry_basic``
     - 700 flits each way with PCS backpressure and gaps, sequence wrap, and
       init and control flits around activation
   * - ``retry_errors``
     - corrupted, lost and cut flits both ways: replays, NAK episodes and
       exact error counts
   * - ``retry_dense``
     - back-to-back beats and a short lane, so NAKs arrive during replays,
       and with the PCS always ready every flit (replays included) leaves in
       four consecutive cycles
   * - ``retry_retrain``
     - every flit to the peer corrupted for 5,000 cycles: one NAK, then timer
       replays, and the retrain request within the burst only
   * - ``retry_retrain_loss``
     - a retrain count of 1 and lanes that lose every flit both ways for 200
       cycles after each retrain request: all flits arrive, no more retrains
       than corrupted flits outside a burst of total corruption, and at least
       two retrains within it
   * - ``retry_replay_count``
     - NAK bits forced into the peer's headers every 15 to 75 cycles on top
       of corrupted flits, so that rewinds land inside running replays and
       some restart at the flit the replay sends next: the replay events
       equal the replays on ``pcs_tx``
   * - ``retry_nak_isolated``
     - a count of 2, the replay timer at 300 and a quiet time of 256
       cycles. Ten NAKs forced while nothing is unacknowledged, 400 to 800
       cycles apart, give no retrain
   * - ``retry_nak_close``
     - the same at a count of 3 with the NAKs 0 to 200 cycles apart: the
       retrains come with the 3rd and the 7th NAK, and no other
   * - ``retry_retrain_exact``
     - every flit to the peer corrupted for 10,000 cycles while the packer
       is busy, at a count of 4: the first NAK and the timer replays ask for
       retrains at exactly 4, 9, 14 and so on events
   * - ``retry_restart_outstanding``
     - the peer holds its ack for 10,000 cycles, with one forced NAK at the
       start. The expiries come further apart than the quiet time, and the
       retrains still come at 4, 9, 14 and so on events, so the count never
       restarts while flits are unacknowledged
   * - ``retry_link_down``
     - three link downs with flits unacknowledged: the next session starts
       at sequence 0 and no flit of the old session is sent again. Half of
       the flushes land inside a flit. Every ``sof`` on ``pcs_tx`` comes
       exactly four beats after the previous one, and a flit cut by a flush
       carries the inverse of the CRC of what was sent
   * - ``retry_link_down_data``
     - the same with the packer busy until the flush, so most flushes cut a
       data flit
   * - ``retry_link_down_pcs``
     - PCS link-up falls at each flush or two cycles after it, inside the
       pad: the flit in progress is dropped and the first beat after link-up
       returns carries ``sof``
   * - ``props_retry``, ``props_retry_full``
     - the go-back-N proof harness (see Proofs) in the simulator, at the
       proof size and at full size
   * - ``lc_handshake``
     - quiet time, inits ignored during it, activation, width, inits until
       the first non-init flit
   * - ``lc_stale_init``
     - after a reset, seen-set inits and data of the old session during and
       after the quiet time do not activate the link
   * - ``lc_seen_set_ignored``
     - seen-set inits keep an active link up, a seen-clear init takes it down
       with one flush
   * - ``lc_rx_timeout``
     - no retrain with headers just inside half the receive timeout, one
       retrain per longer gap, and link down one timeout after the last
       header
   * - ``lc_credit_sample``
     - one flush per link down and none at activation, and the sample in
       every init
   * - ``lc_pcs_down``, ``lc_unpack_error``, ``lc_retrain``, ``lc_width``
     - the other causes of link down, retrain and width selection

Results
~~~~~~~

All tests above pass in the simulator. Coverage is from Verilator over the
same tests with seed 1, and timing from a synthesis of each unit alone at the
slow corner against the 2.22 ns clock, with 30% of the cycle taken at every
port. The coverage, register and timing figures below are from the unit with
its staging in flops and without the pad at a flush, and have not been
measured again. The flip-flop count of the current unit is given under Area.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Result
   * - line coverage, ``tl_retry_tx``, ``tl_retry_rx``, ``tl_link_ctrl``
     - 100%, 100%, 100%
   * - branch coverage, same order
     - 58 of 59, 32 of 32, 32 of 33
   * - registers, ``tl_retry`` and ``tl_link_ctrl``
     - 5,423 and 40
   * - timing at the slow corner
     - met in both units, 83 ps of slack in ``tl_retry``

The two branches not covered are the saturation of the replay timer and of
the link control timer at 65,535 cycles, which no test runs long enough to
reach.

Proofs
~~~~~~

Two retry units at a 3-bit sequence, a replay buffer of 4 flits and one beat
per flit are joined by a channel that can lose or corrupt any flit in either
direction (``dv/formal/retry_props.sv``). The proof shows that the receiver
delivers every beat exactly once and in order and nothing that the packer has
not handed over, and that every data flit on the wire carries the sequence
number of its flit, lies in the replay window, and either follows the last
data flit, goes back by at most the replay depth, or skips only flits already
delivered. It is a bounded proof. Its depth, and the cover run that shows that
the depth reaches a sequence wrap after a loss and a NAK during a replay, are
given in the Tartu-LSL verification plan, Proofs.

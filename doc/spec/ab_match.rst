A/B matcher (lh_ab_match)
=========================

Each feed has one ``lh_ab_match``. It takes the stamped messages of both lines of its feed, one per cycle, and pairs
the line A and line B copies of each sequence number. A pair becomes one pair record with line A's stamp, the skew of
B against A and both decision latencies. A message that finds no partner becomes one one-sided record, which says why
(late, duplicate, aged by sequence, aged). Every record is also offered to the feed's histogram unit as a sample.

The pairing table has ``WINDOW`` (4,096) slots, indexed by sequence[11:0]. Each slot has a state (empty, pending or
paired) held in reset flops, and a payload word held in SRAM. A pending slot holds one message waiting for its
partner. A paired slot remembers the sequence that was paired there, so that a later copy of it is seen as a
duplicate.

Lookups and scrub visits go through one pipeline that accepts one operation per cycle. The pipeline forwards every
slot write still in flight to later reads of the same slot, so the outcome of every operation is exactly that of
handling the operations one at a time, in the order they were accepted. The rest of this section describes the
matcher in those terms, and gives the cycle at which each effect is seen at the ports.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - core clock, synchronous active-low reset
   * - ``i_tod``
     - in
     - time bus (``tod_bus_t``)
   * - ``i_elapsed``
     - in
     - elapsed count from the counter (``elapsed_t``), used only for age-out and for the exactness of
       table stamps
   * - ``i_cfg``
     - in
     - configuration (``match_cfg_t``). ``flush`` and ``resync`` are one-cycle pulses.
   * - ``i_msg_valid``, ``o_msg_ready``, ``i_msg``
     - in, out, in
     - stamped messages (``smsg_t``). A message is accepted in a cycle with both valid and ready high.
   * - ``o_rec_valid``, ``o_rec``
     - out
     - records (``rec_t``, laid out as ``rec_pair_t`` or ``rec_solo_t``), one cycle each, with no ready
   * - ``i_rec_level``
     - in
     - entries held in this matcher's FIFO in the record writer, or 16 while the writer's main FIFO is
       backed up, used only by the scrubber
   * - ``o_smp_valid``, ``o_smp``
     - out
     - histogram sample (``hist_smp_t``), in the same cycle as its record
   * - ``o_sts``
     - out
     - status and counters (``match_sts_t``)

The parameter ``FEED`` (0 or 1) is written to the source field of every record.

``o_msg_ready`` is low while ``i_rst_n`` is low and in the first cycle after it rises, and high in every other cycle.
So a message offered in the first cycle out of reset is accepted in the second.

Operations and timing
---------------------

In every cycle the matcher starts at most one operation:

* If ``i_msg_valid`` and ``o_msg_ready`` are high, the message is accepted and looked up.
* Otherwise, if ``o_msg_ready`` would be high, ``i_cfg.scrub_en`` is high and the scrubber's gate is open (see
  below), the scrubber visits the slot at its pointer, and the pointer moves on by one, from 4,095 back to 0.

Below, an operation "of cycle c" is the one started in cycle c. Its record, if it makes one, is on ``o_rec`` in cycle
c + 7, with its sample on ``o_smp`` in the same cycle. Records leave in the order their operations started, and each
operation makes at most one record. The matcher never stalls, so ``o_msg_ready`` does not depend on traffic,
commands or ``i_rec_level``.

H and its valid bit in ``o_sts`` show the outcome of the operation of cycle c from cycle c + 3, and ``pending`` and
the counters from cycle c + 4. ``cnt_stamp_invalid`` counts a record in cycle c + 8, one cycle after the record, and
``cnt_scrub_pause`` counts a paused cycle c from cycle c + 2.

High-water sequence
-------------------

The matcher keeps the highest sequence it has seen, H, with a valid bit. Sequences are compared with serial number
arithmetic (RFC 1982) on 32 bits. For a sequence s let d = (H - s) mod 2^32. Then:

* s is *late* when d is at least 4,096 and below 2^31, that is, s is at or below H - ``WINDOW``.
* s is *ahead* when d is 2^31 or more, that is, s is after H. We take the midpoint d = 2^31 as ahead.
* Otherwise s is in the window [H - 4,095, H].

While H is not valid no sequence is late, and every sequence is ahead. Every lookup that is not late and is ahead
sets H to its sequence and makes H valid. Reset and resync clear the valid bit. So the first lookup after them loads
H and installs, whatever its sequence. A flush keeps H, so that copies older than the window are still reported as
late after it. Resync is for a feed that restarts at a new sequence.

Lookup outcomes
---------------

A lookup of message m with sequence s reads slot s[11:0]. A stored entry holds sequence t, where t[31:12] comes from
the payload and t[11:0] is the slot index.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - the lookup finds
     - outcome and slot after it
     - record
   * - s late (whatever the slot holds)
     - late, slot untouched
     - one-sided for m, reason late
   * - an empty slot
     - install, pending m
     - none
   * - pending t = s from the other line
     - pair, paired s
     - pair of the entry and m
   * - pending t = s from the same line
     - duplicate, slot untouched
     - one-sided for m, reason duplicate
   * - paired t = s
     - duplicate, slot untouched
     - one-sided for m, reason duplicate
   * - pending t different from s
     - install, pending m
     - one-sided for the entry t, reason aged by sequence
   * - paired t different from s
     - install, pending m
     - none

Note that an entry t that differs from s at the same slot is always older than the window, because both cannot lie
in the same 4,096 sequences. A third or later copy of a paired sequence is a duplicate for as long as the slot is not
reused, and a late message once H has moved on by the window.

Scrubber
--------

The scrubber retires pending entries whose partner will not come. A visit to a slot whose state is pending, with
entry t, retires it when either holds:

* t is out of the window: H is valid and (H - t) mod 2^32 is 4,096 or more.
* t has aged out on the elapsed count, as described below.

A retired slot becomes empty and gives one one-sided record for t, reason aged. A visit to an empty or paired slot,
or to a pending entry that is in the window and not aged, changes nothing.

**Gate.** The scrubber may start a visit in cycle c only if

    ``i_rec_level`` (of cycle c) + P < 8, where P is the number of operations started in cycles c - 1 and c - 2
    plus the number of records made by operations started in cycles c - 3 to c - 9, counting only operations
    started since the last reset.

P counts the records that are in our own pipeline or that left it too recently to show in ``i_rec_level``. So the
scrubber never brings the record writer's FIFO for this matcher above half of its 16 entries, and the FIFO keeps
room for the records of lookups, which never wait. A cycle in which the scrubber would have visited but the gate is
closed is a paused cycle. It adds one to ``cnt_scrub_pause`` and leaves the pointer where it is. This matters when one
line of a feed is lost. The scrubber then retires an entry for every message of the other line, and without the gate
those records would overflow the FIFO while the other feed's pairs also need the record writer.

The gate must also yield to the memory side. When much of the table ages out together, for example after a burst on
one line alone, both scrubbers could retire an entry in every cycle without a lookup, and together with line-rate lookups that is more than the writer can put into
memory. The record writer therefore reports ``i_rec_level`` as 16 while its own main FIFO is backed up (see the record
writer's section), which keeps the gate closed until the lookups' records have drained. Note that the main FIFO also
fills while the ring has no free buffer, so the scrubbers pause until software posts one.

**Age-out.** Entries age on the elapsed count of ``i_elapsed``, never on the bus time. The count is in whole
nanoseconds since reset and is moved by no phase step, absolute set, slew or UTC change, so a step or set of any
size or sign neither ages an entry nor holds one back, and pending entries outlive steps. The matcher works on
the count in slots of 1,024 ns, and bits [21:10] of the count are called its slot number below.

* An install by the lookup of cycle c keeps the slot number of ``i_elapsed.count`` in cycle c + 1 in its entry, as
  the entry's install slot I. This holds for an install that evicts an entry too.
* A visit of cycle c takes the slot number N of ``i_elapsed.count`` in cycle c, and the threshold

      T = bits [20:10] of min(``i_cfg.age_out_ns``, 2,097,151), with ``age_out_ns`` of cycle c.

  The entry has aged out when (N - I) mod 4,096 is greater than T. The difference is read unsigned, because an
  age is never negative.

The threshold is in whole slots, so the programmed time holds to within one slot. An entry that has waited W ns
on the count is never aged while W is at most 1,024 T, and always aged once W reaches 1,024 (T + 1). For
example, the default ``age_out_ns`` of 100,000 gives T = 97, and an entry becomes aged after a wait between
99,329 and 100,352 ns. The scrubber visits each slot at least once in every 4,096 visits, so at low traffic it is
retired within about 12 us after that.

``age_out_ns`` keeps all 32 bits as written, but a value of 2,097,151 (2^21 - 1) or more acts as 2,097,151, so
T is at most 2,047 and the longest age-out is about 2.1 ms. Every wait below 4,096 slots (4.19 ms) is compared
exactly, which covers the longest age-out plus more than 2 ms of scrubber round and pauses. Past that the slot
difference wraps: an entry whose wait passes 4.19 ms, for example behind a long scrubber pause, reads young again
and is retired up to 4.19 ms late.

Records
-------

A table entry keeps only the low 8 bits of its stamp's seconds and the low 30 bits of its ns (ns are below 10^9, so
none are lost). When an entry goes into a record, the full seconds are rebuilt from the bus seconds S on ``i_tod``
in cycle c + 2, for the operation of cycle c. The rebuilt seconds are the one value from S - 254 to S + 1 whose low
8 bits match. So a stamp up to 254 s behind the bus is rebuilt exactly, and so is a stamp that is ahead of the bus
but still within the next second. The second case comes up when a stamp lies just past a second boundary that the
bus has not reached yet, which a byte time set above the wire's or a receive latency set below the real one can
cause. For example, with S = 1,000 (low bits 232), stored low bits 233 give 1,001, and stored low bits 235 give 747.
The rebuild is exact only while no step or set has happened since the stamp was taken, which the exactness rule
below checks. An incoming message always keeps its own full stamp.

**Exactness.** An incoming message is always exact. A table entry's stamp (the pending entry of a pair, or the
entry of an aged-by-sequence or aged record) is judged on ``i_tod`` and ``i_elapsed`` of cycle c + 2, the cycle
whose bus rebuilds its seconds. Let N be the slot number of the count, I the entry's install slot, A = (N - I)
mod 4,096 its age in slots, and M = min((count >> 10) - (mark >> 10), 4,096) the age of the mark in slots, taken
at the full 64-bit width. The stamp is exact when both of these hold:

* its epoch equals the bus epoch, and
* ``i_elapsed.mark_valid`` is low, or A < M, or A = M and the step or set before the last one did not fall in the
  slot of the last one (compared on count >> 10 at the full width).

The second rule catches the 4-bit epoch coming round again after 16 steps or sets, which pending entries outlive.
An entry installed in a slot before that of the last step or set is always taken as older than it. An entry
installed in the same slot can only have seen its epoch come round if at least 16 steps or sets fell between its
install and the last one, all in that slot. So we only need to know whether the one before the last fell in the
same slot. If it did not, the epoch alone decides, and a step or set alone in its slot never costs an exact
stamp. If it did, every entry installed in that slot is taken as older, before or after the steps, which can take
exactness from a stamp that had it but never gives exactness to one that lacks it.

The matcher sees a new step or set on ``i_elapsed`` when ``mark`` changes or ``mark_valid`` rises, and keeps the
slot of the mark it replaces. After reset, and until a second step or set, there is no step or set before the
last one.

For example, take a set at elapsed count 5,000,000,000, in the slot from 4,999,999,488 to 5,000,000,511, with the
step before it at 4,999,990,000, ten slots earlier. An entry installed at count 5,000,000,400 with the new epoch
is exact, and so is one installed at 5,000,000,600 in the next slot. One installed at 5,000,000,400 from a message
stamped before the set carries the old epoch and is not exact. Had the step instead been at 4,999,999,700, in the
same slot as the set, the entry at 5,000,000,400 would not be exact whatever its epoch, and the one at
5,000,000,600 would still be exact.

**Pair record** (``rec_pair_t``). Line A's message is called A and line B's is B, whichever was pending.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - value
   * - ``hdr.rtype``
     - ``REC_PAIR``
   * - ``hdr.source``
     - ``FEED``
   * - ``hdr.epoch``
     - A's epoch
   * - ``hdr.reason``
     - ``REASON_NONE``
   * - ``hdr.flags``
     - as in the flag table below
   * - ``seq``
     - the sequence
   * - ``stamp_a``
     - A's stamp, with rebuilt seconds if A was the pending entry
   * - ``skew``
     - B's stamp minus A's stamp as a signed record interval: the difference in 2^-16 ns shifted right by 8
       (floor), saturated to 32 bits. When the seconds of the two stamps differ by more than one, it is
       0x7FFF_FFFF if B's seconds are the later and 0x8000_0000 otherwise. The seconds are compared as unsigned
       48-bit numbers.
   * - ``lat_a``, ``lat_b``
     - A's and B's decision latency as carried by the messages

**One-sided record** (``rec_solo_t``) for message x, which is the incoming message for late and duplicate, and the
entry for aged by sequence and aged.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - value
   * - ``hdr.rtype``
     - ``REC_SOLO``
   * - ``hdr.source``
     - ``FEED``
   * - ``hdr.epoch``
     - x's epoch
   * - ``hdr.reason``
     - ``REASON_LATE``, ``REASON_DUPLICATE``, ``REASON_AGED_SEQ`` or ``REASON_AGED``
   * - ``seq``
     - x's sequence
   * - ``stamp``
     - x's stamp, with rebuilt seconds if x was an entry
   * - ``latency``
     - x's decision latency
   * - ``reserved_w5``, ``reserved_w7``
     - zero

**Flags** (``hdr.flags``). "Exact" is as defined above. Bits 15 to 13 are zero.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - bit
     - pair record
     - one-sided record
   * - ``RF_STAMP_VALID`` (0)
     - A is exact
     - x is exact
   * - ``RF_SKEW_VALID`` (1)
     - A and B are exact, have the same epoch, and have all three stamp flags clear
     - 0
   * - ``RF_LAT_A_VALID`` (2)
     - A's ``lat_valid``
     - x's ``lat_valid``, whatever x's line, since the record has one latency
   * - ``RF_LAT_B_VALID`` (3)
     - B's ``lat_valid``
     - 0
   * - ``RF_WIN_A`` (4), ``RF_WIN_B`` (5)
     - A's and B's winner flag
     - x's winner flag in the bit of x's line, 0 in the other
   * - ``RF_LINE_B`` (6)
     - 1 when the lookup that made the pair was line B's, so B arrived second
     - 1 when x is on line B
   * - ``RF_FLAGS_A`` (9:7), ``RF_FLAGS_B`` (12:10)
     - A's and B's ``stamp_flags_t`` (epoch_cross, stale, sof_bad from bit 9 or 12 down)
     - x's stamp flags in the field of x's line, 0 in the other

A pair whose table stamp is not exact, or whose messages carry different epochs or any stamp flag, still makes its
pair record, with the skew marked invalid, so the histogram skips it. A B-first pair across a step (B pending from
before it, A arriving after it) therefore keeps A's own exact stamp, and only its skew is invalid. An A-first pair
across a step reports A's stamp not exact.

A message stamped from an invalid SOF entry, for example just after a hard reset, carries the decision epoch and
a stamp of the end offset alone, as the message stamper's section gives. Its record's epoch and exactness bits
therefore follow the rules above like those of any other message, and its ``sof_bad`` flag is passed on.

``cnt_stamp_invalid`` counts the records that leave with ``RF_STAMP_VALID`` clear. Note that the matcher never
clears ``RF_STAMP_VALID`` for the stamp flags of a message, which are passed on in ``RF_FLAGS_A`` and ``RF_FLAGS_B``.

Histogram samples
-----------------

With every record the matcher offers one sample. ``o_smp_valid`` is high in the record's cycle if either half of the
sample is valid, and a half that is not valid is zero.

* Latency: for a pair, the latency of A if A's winner flag is set, otherwise that of B if B's winner flag is set. For
  a one-sided record, x's latency if x's winner flag is set. The half is valid when that message's ``lat_valid`` is
  set, and there is no latency sample when no message of the record is the winner.
* Skew: for a pair record with ``RF_SKEW_VALID`` set, the record's skew. One-sided records have no skew sample.

Steps and sets
--------------

A step or set "of cycle t" below is one that ``i_tod`` first shows in cycle t, by its new epoch. ``i_elapsed`` shows
its mark in the same cycle (``mark`` equals ``count`` there). Neither stalls a lookup or changes the outcome of any
operation, and H does not depend on the time. What changes is only which stamps are exact.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - the step or set of cycle t meets
     - outcome
   * - a lookup of cycle c that pairs with or evicts an entry
     - The entry's stamp is judged on cycle c + 2. So a step of cycle c + 2 or earlier counts for it, and one
       of cycle c + 3 or later does not. For an entry installed before the step, that makes the stamp not exact
       for a lookup of cycle t - 2 or later, and exact (by the rules above) for one of cycle t - 3 or earlier.
       The incoming message keeps its own stamp.
   * - a lookup of cycle c that installs
     - The install takes the count of cycle c + 1. An install whose count lies in the slot of the mark is
       judged by its epoch alone, unless the step or set before fell in that slot too, in which case a record
       made from it later reports its stamp not exact. An install in a later slot than the mark's is exact,
       provided its epoch is the bus epoch.
   * - a scrub visit of cycle c
     - The visit ages its entry on the count of cycle c alone, so an entry at the threshold is kept and one a
       slot past it is retired, whatever the step. A retired entry's stamp is judged on cycle c + 2 like any
       table stamp.

Flush and resync
----------------

A pulse of ``i_cfg.flush`` or ``i_cfg.resync`` in cycle p empties every slot in one cycle and adds the number of
pending entries to ``cnt_flushed``. Resync also clears the valid bit of H. The command sits between the operations of
cycles p - 1 and p. Every operation started in cycle p - 1 or earlier is handled against the table before the
command, and any entry it installs is counted in ``cnt_flushed``. Every operation started in cycle p or later sees
the emptied table. Records of the earlier operations still leave as usual. The dropped entries make no record and
never age out, and a later copy of one of their sequences installs as a new entry, which ages from its own
install. Neither command stalls a lookup. The status shows ``pending`` of 0 and the new ``cnt_flushed`` from cycle
p + 3, and a cleared H from cycle p + 2. A pulse of both at once acts as resync.

Reset
-----

Reset empties every slot, clears H and its valid bit, the scrubber pointer and every counter, and drops every
operation in the pipeline. A record whose cycle on ``o_rec`` is the first cycle with ``i_rst_n`` low is still shown
in that cycle. No record of an operation started before the reset appears after that cycle. The payload SRAM is not
cleared, and nothing reads it for an empty slot. Reset also clears the matcher's copies of the time bus and of ``i_elapsed``, so a
cycle with ``i_rst_n`` low counts as time 0 in epoch 0, with a count of 0 and no mark, wherever ``i_tod`` or
``i_elapsed`` is taken above. After a one-cycle reset the copies therefore never show the time from before the
reset. Pending entries are dropped without a record or a count, and entries installed after the reset age from
the count that ``i_elapsed`` then shows (the counter restarts it at 0 with the same reset at the top). ``i_cfg.age_out_ns`` is followed
through reset, so the first visits after reset already use it.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - meaning
   * - ``high_valid``, ``high_seq``
     - H and its valid bit
   * - ``pending``
     - slots now pending (0 to 4,096)
   * - ``cnt_lookups``
     - lookups
   * - ``cnt_installs``
     - lookups that installed their message, including those that evicted an entry
   * - ``cnt_pairs``
     - pair records
   * - ``cnt_late``
     - late lookups
   * - ``cnt_dup``
     - duplicate lookups
   * - ``cnt_aged_seq``
     - entries evicted by a newer sequence
   * - ``cnt_aged``
     - entries retired by the scrubber
   * - ``cnt_flushed``
     - pending entries dropped by flush and resync
   * - ``cnt_stamp_invalid``
     - records sent with ``RF_STAMP_VALID`` clear
   * - ``cnt_scrub_pause``
     - paused scrubber cycles

Counters are 32 bits and wrap. Two identities hold at all times once the pipeline is idle:
``cnt_lookups = cnt_installs + cnt_pairs + cnt_late + cnt_dup``, and
``pending = cnt_installs - cnt_pairs - cnt_aged_seq - cnt_aged - cnt_flushed`` since the last reset (mod 2^32).

Limits
------

* Age-out has a resolution of 1,024 ns, and ``age_out_ns`` is clamped to 2,097,151 ns.
* Ages are compared exactly below 4,096 slots (4.19 ms). An entry that waits longer, with the scrubber paused by
  its gate or disabled, reads young again and is retired up to 4.19 ms late.
* The mark rule holds only while the last step or set is less than 4,096 slots behind. An entry that has waited
  4.19 ms or more across exactly 16 steps or sets, the last of them 4.19 ms or more ago, is taken as exact. With the
  scrubber running, every entry ages out before that.
* The mark rule judges an entry by its install slot, not by the time of its stamp. A message that is stamped
  before 16 steps or sets and installed after the last of them, in a later slot or in its slot when it is alone
  there, keeps an exact stamp in the wrong epoch.
* The rebuilt seconds are exact for stamps whose seconds lie from S - 254 to S + 1, S being the bus seconds.
* A change of ``age_out_ns`` applies to visits started from the cycle it shows on ``i_cfg``.

Implementation
--------------

The pipeline has a read stage and a resolve stage. In the issue cycle the payload SRAM is read. The payload is 4,096
words of 128 bits, held in 64 rows of two 64x64 register file macros, so the word read passes a 64-to-1 row select
on its way into the read stage. In synthesis the path from the macros through the row select, the forwarding and the
age compare takes less than half the cycle (see the build page), so it needs no stage of its own. In the next cycle
the slot state is read from the flops, and the writes of the two operations ahead, which the SRAM read cannot yet
show, are forwarded over it. The operation just ahead is still being resolved at that point, so the read stage also
prepares that operation's view of the slot and of H, and the resolve stage picks it when that operation wrote the
same slot. The slot write is registered and lands one cycle after the resolve stage. The record stage rebuilds the
entry's seconds and forms the subns part of the skew with its borrow, takes the rest of the skew through the shared
timestamp subtractor (two cycles), and packs the record. The subtractor is given the registered borrow in place of
the subns values, so that no subns borrow chains into its ns difference. The counters are updated from registered
outcome flags one cycle after the resolve stage, which keeps their adders off the resolve path.

``i_elapsed`` is registered once, next to the bus copy, and ``age_out_ns`` is clamped into a registered
threshold. The age-out compare (a 12-bit subtract of the install slot and a compare with the threshold) sits in
the read stage after the SRAM read and the forwarding. An
entry that the operation just ahead installs takes the slot number that this compare uses, so its age is 0 and it
is taken as not aged without a compare. The record stage forms the entry's slot age in its first stage and the
full-width age of the mark in two stages (the low 27 bits first), compares the two in a third and applies the
result to the flags in the last. Alongside, a copy of the last cycle's mark finds each new mark, and the 54-bit
compare of its slot with that of the mark before it is registered before it sets the flag that marks two steps
or sets in one slot. That flag is ready two cycles after the mark shows, in the same cycle as the mark age.

The design's assertions check that the resolve stage always sees a table shadow plus the write in flight, at every
distance between operations, that a lookup either installs its message or reports it, that a pending entry leaves
the table exactly when a record reports it, the slot state encoding, that a flush leaves every slot empty, and that
the scrubber never starts a visit with the gate closed. They also check the age rule against ``i_elapsed`` and
``age_out_ns`` of the visit's cycle, the install slot against ``i_elapsed`` of the cycle after the lookup, and the
exactness flags of every record against the rules above, computed at full width without the pipeline.

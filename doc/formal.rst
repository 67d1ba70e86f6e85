Formal proofs
=============

We prove with SymbiYosys the properties that simulation is least likely to break on its own: that
queues lose, duplicate and reorder nothing, that every record is either delivered or counted, that an
arbiter serves a waiting requester within a bound, and that the matcher's table reads see the newest
write at any distance. ``make formal`` runs every proof and then runs the same properties as concurrent
assertions in the simulator. It fails if any proof task ends in anything but a pass, including a
counterexample, an undecided induction, a time-out or a missing tool, and if the simulation fails.

How a proof is built
--------------------

Each proof has a ``.sby`` file and a checker module in ``dv/formal``. The checker is bound into the unit
with ``bind``, so the RTL is read unchanged, and it sees the unit's ports and, by name, the internal state
that the induction needs. Yosys reads the design with its slang front end, which defines ``SYNTHESIS``,
so the units' own assertions are left out and only the checker's count. The checker holds its
properties as immediate assertions over the current cycle. History is kept in auxiliary registers (for
example a count of pushes minus pops), never in sequences.

Every checker forces reset in the first cycle and lets the prover drive every input freely after that,
reset included, except where the table of assumptions below says otherwise. Ordering is proved by
following one item. An undriven ``pick`` signal lets the prover choose any push (or any record, or any
slot) as the followed one, and the checker records its data and how many items are ahead of it. When
that many items have left, the next one out must be the followed item with its data. Because the choice
is free, the proof holds for every item. Similarly a register with no reset and no load gives a free but
fixed address or slot.

Every proof task runs in prove mode, so a pass is a k-induction proof for all traces of any length from
reset, not a bounded check. The depth in the tables is the induction length. The checkers also assert
the invariants that the induction step needs (pointer and count agreement, where the followed item sits
in storage), and these are proved like the rest. Each proof has a cover task as well, which must reach
every cover statement of its checker within the stated depth. It shows that the interesting cases (a
full queue, a loss record going out, forwarding from each pipeline distance) are reachable, so that
the assertions about them are not vacuous.

Results
-------

The times are wall-clock seconds of each task, measured by ``make formal`` on an eight-core machine with
the proofs running side by side (``FORMAL_JOBS=2`` tasks per proof). ``build/formal/summary.txt`` holds the
same table after a run. The matcher's figures were measured by the script that ``make formal`` runs for each
proof (``dv/formal/run.sh --jobs 2 lh_ab_match``) on that proof alone, once its checker took the age rule.

.. list-table::
   :header-rows: 1
   :widths: 18 12 34 10 10 16

   * - proof
     - task
     - unit and size
     - mode and depth
     - result
     - time (s)
   * - ``lh_fifo``
     - ``d4``, ``d5``, ``d16``
     - ``lh_fifo`` at depths 4 and 5 (width 4) and 16 (width 8)
     - prove, 8
     - pass
     - 1, 1, 2
   * - ``lh_fifo``
     - ``cover``
     - depth 5
     - cover, 12
     - pass
     - 1
   * - ``lh_fifo``
     - ``d5_late``, ``d16_late``
     - ``lh_fifo`` with ``LATE_PUSH`` at depths 5 (width 4) and 16 (width 8)
     - prove, 8
     - pass
     - 2, 2 (CPU)
   * - ``lh_fifo``
     - ``cover_late``
     - depth 5, ``LATE_PUSH``
     - cover, 12
     - pass
     - 1 (CPU)
   * - ``lh_rr_arb``
     - ``n2`` to ``n5``
     - ``lh_rr_arb`` with 2, 3, 4 and 5 requesters
     - prove, 4
     - pass
     - 1, 1, 2, 2
   * - ``lh_rr_arb``
     - ``cover``
     - 4 requesters
     - cover, 8
     - pass
     - 2
   * - ``lh_ram_1r1w``
     - ``flops``
     - 64 x 40, flops
     - prove, 3
     - pass
     - 1
   * - ``lh_ram_1r1w``
     - ``tile32x46``
     - 64 x 259, 2 x 6 tiles of the 32x46 macro (main record FIFO shape)
     - prove, 3
     - pass
     - 5
   * - ``lh_ram_1r1w``
     - ``tile64x64``
     - 64 x 111, 1 x 2 tiles of the 64x64 macro (SOF table shape)
     - prove, 3
     - pass
     - 2
   * - ``lh_ram_1r1w``
     - ``tile128x64``
     - 4,096 x 118, 32 x 2 tiles of the 128x64 macro (pairing table shape)
     - prove, 3
     - pass
     - 57
   * - ``lh_rec_dma_srcq``
     - ``d4``, ``d16``
     - matcher record queue at depth 4 and at the built depth 16, 256-bit records
     - prove, 12 and 6
     - pass
     - 90, 33
   * - ``lh_rec_dma_srcq``
     - ``cover``
     - depth 4
     - cover, 14
     - pass
     - 7
   * - ``lh_rec_dma_intake``
     - ``prove``
     - as built (two 16-entry matcher queues, 64-entry main FIFO)
     - prove, 4
     - pass
     - 2
   * - ``lh_rec_dma_intake``
     - ``cover``
     - as built
     - cover, 10
     - pass
     - 3
   * - ``lh_lane_route``
     - ``prove``
     - as built (4 lanes, 2 feeds)
     - prove, 4
     - pass
     - 2
   * - ``lh_lane_route``
     - ``cover``
     - as built
     - cover, 10
     - pass
     - 3
   * - ``lh_ab_match``
     - ``prove``
     - as built (4,096-slot window), payload SRAM cut open
     - prove, 2
     - pass
     - 439 (with the age rule)
   * - ``lh_ab_match``
     - ``cover``
     - as built
     - cover, 8
     - pass
     - 87 (with the age rule)
   * - ``lh_ptp_engine_dreq``
     - ``prove``
     - as built
     - prove, 10
     - pass
     - 2
   * - ``lh_ptp_engine_dreq``
     - ``cover``
     - as built
     - cover, 16
     - pass
     - 1
   * - ``lh_tod``
     - ``prove``
     - as built (48-bit seconds, 40-bit addend, 64-bit elapsed count)
     - prove, 8
     - pass
     - 57
   * - ``lh_tod``
     - ``cover``
     - as built
     - cover, 16
     - pass
     - 24

   * - ``lh_msg_stamp``
     - ``prove``
     - as built
     - prove, 6
     - pass
     - 3 (CPU)
   * - ``lh_msg_stamp``
     - ``cover``
     - as built
     - cover, 10
     - pass
     - 2 (CPU)
   * - ``lh_hist``
     - ``prove``
     - 8 bins, 3-bit counts
     - prove, 8
     - pass
     - 9 (CPU)
   * - ``lh_hist``
     - ``cover``
     - 8 bins, 3-bit counts
     - cover, 20
     - pass
     - 23 (CPU)
   * - ``lh_rec_dma_burst``
     - ``bounds``
     - as built
     - prove, 4
     - pass
     - 3
   * - ``lh_rec_dma_burst``
     - ``records``
     - as built
     - prove, 2
     - pass
     - 213 (CPU)
   * - ``lh_rec_dma_burst``
     - ``cover``
     - as built
     - cover, 36
     - pass
     - 62
   * - ``lh_rec_dma_fetch``
     - ``prove``
     - as built (8-entry cache, 16-bit ring indices, any power-of-two ring)
     - prove, 4
     - pass
     - 5
   * - ``lh_rec_dma_fetch``
     - ``cover``
     - as built
     - cover, 14
     - pass
     - 1
   * - ``lh_rec_dma_cpl``
     - ``prove``
     - 5-entry write log (3 data bursts and 2 write-backs in flight), 8-buffer table, any power-of-two ring
     - prove, 4
     - pass
     - 145
   * - ``lh_rec_dma_cpl``
     - ``cover``
     - as ``prove``
     - cover, 24
     - pass
     - 27
   * - ``lh_rec_dma``
     - ``prove``
     - as built, with the intake, main FIFO, descriptor fetch and completion unit cut
     - prove, 4
     - pass
     - 26 (CPU)
   * - ``lh_rec_dma``
     - ``cover``
     - as above
     - cover, 40
     - pass
     - 26 (CPU)

The whole target took 3 minutes 15 seconds of wall time before the counter, Delay_Req scheduler, stamper,
histogram, burst writer and descriptor fetch proofs were added, of which the simulation took about 12 seconds.
The ``lh_ptp_engine_dreq``, ``lh_tod``, ``lh_rec_dma_burst`` and ``lh_rec_dma_fetch`` rows were measured
later with ``make formal-proofs``, one proof at a time on one core with ``FORMAL_JOBS=1``, where the tasks of
a proof run one after the other, and each time there is the task's end less the previous task's end. The rows
marked CPU were measured each task alone with one job, and give its CPU seconds (user and system). The
``records`` task of the burst writer takes 213 seconds of CPU, more than the two minutes a proof task is
allowed in CI, and is listed as a known issue. Its cost lies in the record count invariants, not in the
followed record, because without the followed record's assertions the task still took 230 seconds. The
Yices engine had used 227 seconds of CPU and Boolector 400 seconds of wall time without an answer when
they were stopped, and an induction depth of 1 (228 seconds) or summing the write commands by physical
slot instead of by queue position (287 seconds) did not help either. The ``lh_rec_dma_cpl`` rows were
measured with ``make formal-proofs`` on the shared eight-core machine, and both tasks together took 150 s
of CPU. Its bounds run in one task with the followed burst and buffer, because on their own they took
longer to prove. The ``lh_tod`` rows were measured again the same way after the elapsed count was added,
on the shared eight-core machine, and the two tasks took 75 s of CPU together (54 s for ``prove``).

Properties
----------

FIFO
~~~~

``lh_fifo`` is checked against a count of pushes minus pops. ``o_count`` equals that count, which never
exceeds ``DEPTH``, ``o_ready`` is high exactly when it is below ``DEPTH`` and ``o_valid`` exactly when it is
not zero. The write pointer is the read pointer plus the count, modulo ``DEPTH``. A followed entry sits in
its slot with its data while it is held, and leaves on the pop that comes after exactly the entries that
were ahead of it, with its data on ``o_data``. So nothing is lost, duplicated or reordered. A head that is
not popped holds its value. Depth 5 covers the pointer wrap of a depth that is not a power of two.
The tasks ending in ``_late`` run the same checker with ``LATE_PUSH`` set, where the entry at the write
pointer loads the input in every cycle with room. The followed entry's check shows that these loads
never reach an entry that is still held, a full queue included.

Round-robin arbiter
~~~~~~~~~~~~~~~~~~~

``lh_rr_arb`` grants at most one requester, only one that asks, and always one when any asks, and
``o_gnt_idx`` names the grant. The mask is always the set of requesters above the last accepted grant.
For each requester the checker counts the accepted grants that went to others while it kept asking. That
count never exceeds N - 1, so a requester that keeps asking is granted within N accepted grants, which is
within N cycles when every grant is accepted. The cover task reaches the bound, so it is exact.

RAM wrapper
~~~~~~~~~~~

For a followed address of ``lh_ram_1r1w``, a read returns the word last written there, as it was before a
write to the same address in the same cycle, and ``o_rd_data`` holds between reads. The four tasks cover
the flop build and every macro tiling the design instantiates. The macro simulation models are read with
their checks for unknown enables and addresses taken as false, because the prover is two-valued. The
make target writes that copy under ``build/formal/models`` and fails if a check is left.

Matcher record queue
~~~~~~~~~~~~~~~~~~~~

``lh_rec_dma_srcq`` handles every offered record in exactly one way: queued, dropped, or lost while the
ring is not running. A record is dropped only when the queue is full or a frozen loss record is still
waiting, and a record is never queued while drops are open unless their loss record is frozen ahead of
it in the same cycle. The open interval freezes in the first cycle that allows it. The open drop count
equals the number of drops since the last freeze, and the drops not yet carried out by a loss record
equal the open count plus the frozen count, so every drop is reported by exactly one loss record. A
loss record never carries a zero count. For a followed item, which may be a record or a loss record,
the item leaves after exactly the items that entered before it, and is of the right kind with the right
record or count. The head is valid exactly when an item is held, and ``o_empty`` is exact.

Record intake
~~~~~~~~~~~~~

``lh_rec_dma_intake`` grants a histogram input only when no matcher queue has a record and only while the
ring is running. At most one record is taken per cycle, only from a source that presents one. Nothing is
taken without room for it and the staged record in the main FIFO, a matcher record is taken whenever
there is room, and a histogram record is taken whenever there is room, the ring runs and no matcher
record waits. The main FIFO never overflows. The record pushed into the main FIFO is the one taken in the
cycle before, with its source and loss flag. A waiting matcher queue is passed by at most one grant to
the other.

Stamper
~~~~~~~

``lh_msg_stamp`` returns one stamp for every accepted event and no other. The checker shifts each
acceptance, with the event's tag and sequence number, through four registers that reset clears. A
stamp leaves exactly when the last of them holds an acceptance, so four cycles after it, and it
carries that event's tag and sequence number. An event still in flight when reset comes gets no
stamp, and ``o_evt_ready`` is low throughout reset, so nothing is accepted then. The depth of 6
covers the whole pipeline, so no invariant on the stamper's own state is needed.

Histograms
~~~~~~~~~~

``lh_hist`` is proved with 8 bins and 3-bit counts (``BINS`` and ``CNT_W``), so that a dump is a header
and two records per histogram and a count saturates at 7. The prover picks one histogram and one bin,
free but fixed. The checker maps every sample to its bin itself, with the base and shift of that cycle,
and counts the samples that land in the picked bin since the last snapshot. At a snapshot that count,
with the sample of the snapshot's own cycle, becomes the snapshot's count, and counting starts again
from zero. Both counts saturate as the bins do. The dump record that holds the picked bin must carry
exactly the snapshot's count, and it must go out exactly once between one snapshot and the next. So
every sample is counted once, in the dump of the snapshot it came before or in the live bins after it.

A snapshot request is taken in its own cycle when no dump is running. During a dump it is held as
pending, and the pending request starts the next snapshot in the first idle cycle. That is the case of
a request that meets a dump still in progress, and the cover task reaches a dump of a nonzero count for
a snapshot that waited. It also reaches a saturated count, a skew dump, and a snapshot taken with
samples of the picked bin still in the update pipeline.

For the induction the checker keeps its own copy of the four update stages (valid, hit and bank), and
proves that it matches the unit's. The live count equals the live bank's bin plus the hits on their
way to it. The frozen bank holds the snapshot's count plus its hits in flight until the dump clears
the bin, and zero afterwards. Only a stage that the drain has not yet passed can carry the frozen bank,
and the read stage's count is the stored one, forwarded or not.

Lane router
~~~~~~~~~~~

``lh_lane_route`` pops no lane during reset and only lanes that present a head, at most one lane per feed
and cycle. Each feed's output holds exactly the messages popped for it and not yet delivered, at most
one, and only messages of its own feed. A followed popped message waits at its own feed's output, with
its data, until it is delivered, so every message is delivered exactly once and in the order popped. A
waiting lane head sees at most three cycles in which its feed's output could load without taking it.

Matcher
~~~~~~~

For a followed slot of ``lh_ab_match``, the checker keeps the slot state and payload as the write stage
leaves them, cleared by a flush or resync. Whenever an operation on that slot reaches the resolve stage,
the state it resolves against is the checker's copy updated with the write still in the write stage, and
so is the payload whenever the slot is not empty. This holds for any distance between two operations on
the slot, scrubber visits included, which is the case in design review row DR-07.

For messages and entries, every operation has at most one outcome, and a lookup either installs its
message or reports it in a record, never both and never neither. An operation that finds a pending entry
reports it in a record exactly when it replaces it (pair, eviction or retirement), and only then writes
the slot, with the state that outcome calls for. A record about an entry is asked for only when the
entry is pending. Every record request leaves the record stage exactly four cycles later as one record,
a pair record for a pair and a one-sided record otherwise. Together with forwarding, so that no operation
sees an entry that was already replaced, each message ends up in at most one record.

Age-out is proved for every slot, not only the followed one. A scrub visit that finds a pending entry
takes it as aged exactly when its age in slots, the slot number of ``i_elapsed`` in the visit's own cycle
less the entry's install slot (mod 4,096), is above the threshold of ``age_out_ns`` in that cycle, with
every value from 2,097,151 up giving 2,047. This holds whichever write the entry came from, including the
write of the operation just ahead, which the read stage takes as not aged without a compare. The visit
retires the entry exactly when it is aged or out of the window, and every install (with or without an
eviction) keeps the slot number of ``i_elapsed`` in the cycle after its lookup. The checker keeps the
count's slot number and ``age_out_ns`` of the last two cycles for this. The prover drives ``i_elapsed``
freely, so the proof holds for any count, including ones that jump or go back, and for steps and sets of
any kind, since the bus time plays no part.

The checker also proves the invariants that tie the state flops, the SRAM copy of the write and the
record pipeline to its own copies.

Time-of-day counter
~~~~~~~~~~~~~~~~~~~

``lh_tod`` is proved at full width, with the register and servo commands free. The bus time never goes
backward from one cycle to the next, except in a cycle that shows ``stepped`` and where the seconds wrap
from 2^48 - 1 to 0. The checker ties ``stepped`` to the commands the step unit accepted, so it is high only
five cycles after an applied step or three cycles after an applied set, and a jump that the counter does
not flag fails the proof. The ns field is always below 10^9.

The slew is checked on the increment the counter adds each cycle (``eff_r``). Outside the cycle after a
set, it differs from the addend it rides on by at most that addend shifted right by 9, so the slew speeds
up or slows down the time by at most 1/512 of the addend in use. A snapshot holds the bus
time, epoch and UTC seconds of the cycle of its ``snap_req``, all from that same cycle, until the next
request.

The elapsed count is checked against a 96-bit sum that the checker keeps of the addend alone
(``addend_d1_r``, the addend in use one cycle later), so the count equals that sum three cycles later in
ns whatever steps, sets, slews and UTC changes the prover drives, and it wraps only with the sum at 2^64 ns.
``mark_valid`` is high exactly from the first cycle with ``stepped`` on, the mark equals the count in every
cycle with ``stepped``, holds in every other cycle, and is zero while ``mark_valid`` is low.

To close the induction the checker also proves that the slew limit follows the current addend, that the
registered step never exceeds it, that the counter's ns lanes and the step unit's offset stay below 10^9,
that the counter's copies less 10^9 match the registers they stand for, and that each lane of the elapsed
count and its registered carry agree with the checker's sum of the matching cycle. The cover task reaches a
second step or set that moves the mark.

Delay_Req scheduler
~~~~~~~~~~~~~~~~~~~

``lh_ptp_engine_dreq`` sends a request only when none is outstanding and only while the transmitter is not
busy, so at most one Delay_Req is ever outstanding. The checker keeps its own copy of the outstanding
request and its age, which is 1 in the cycle after the request and holds at all-ones. Whenever that age
has reached a nonzero ``i_timeout``, the request ends in that cycle (expired, abandoned or answered). The
register is free in the proof and can change in any cycle, so the bound is the register's current value.
For example, a request of age 50 ends in the cycle the register drops to 20. A fixed register of T ends
every request within T cycles of its request. The scheduler's state is idle exactly when no request is
outstanding, the due bit is never set under an outstanding request, and ``age_r`` equals the checker's
age. The covers reach an end by timeout, an end after the register was lowered below the age, an
abandoned request and an answered one.

Record burst writer
~~~~~~~~~~~~~~~~~~~

``lh_rec_dma_burst`` is proved as built, with the record FIFO in front of it and the completion unit's
B signals replaced by free inputs. The checker counts the data bursts and the write-backs issued and not
yet answered. At most 32 data bursts and 4 write-backs are ever outstanding, ``o_data_out`` and
``o_wb_out`` equal the checker's counts, and a data burst and a write-back never issue in one cycle.

For the records, the checker keeps the count of the FIFO and the number of records that belong to a
burst but are not yet on W. Every queued record is in exactly one of two places: not yet in a burst
(``unassigned_r``) or in a burst that has issued and not yet been written. The records in bursts equal
the beats of the queued data commands less the beats already sent, and the unit's count of data
commands is exact. A pop of the FIFO is exactly one of a W beat and a discard, never both, and a discard
happens only when no burst holds records. A followed record reaches the head of the FIFO and leaves by
one pop, and if it leaves as a beat it is on W with its data in the next cycle. So every record the unit
takes is either written in exactly one burst or reported on ``o_discard``. The top counts a discard as
lost with its source and weight, which the proof does not cover.

Descriptor fetch
~~~~~~~~~~~~~~~~

``lh_rec_dma_fetch`` is proved as built. The checker counts the ring entries that the software has
posted through the tail and the unit has not fetched. A read is issued only while that count is
nonzero, so the fetch index never passes the tail, and the count always equals the ring distance from
the fetch index to the tail. Every index stays inside the ring. The response index trails the fetch
index by exactly the reads in flight, which are the reads accepted on AR and not yet answered plus the
one waiting on AR, and the cache entries and reads in flight together never exceed the 8-entry cache.

Record completion
~~~~~~~~~~~~~~~~~

``lh_rec_dma_cpl`` is proved with its write log cut to 5 entries (``LOG_DEPTH``), with the built 8-buffer
table and 16-bit ring indices. The checker stands in for the burst writer. It keeps the open buffer, the
writes issued and not yet logged in issue order, and the data bursts and write-backs in flight, and it
allows at most 3 data bursts and 2 write-backs in flight, which fill the log. The smallest ring the checker
allows is 2 descriptors, so the head wraps after two write-backs, and the table pointers wrap after 8
buffers.

The proof shows that the log never overflows and holds exactly the logged writes without a B.
``o_axi_bready`` is high exactly when there is one, and every write in flight is either in the log or
waiting to be logged. The table never holds more than 8 buffers. The write-backs in flight are exactly the
buffers between the done and write-back pointers, and ``o_table_room`` and ``o_idle`` are exact. For each
buffer the unit's count of bursts without a B equals the checker's, which equals the data writes of that
buffer in the log or waiting for it. The ring index of the next write-back, and that of the next buffer
taken, are the head plus the buffers before them, modulo the ring size.

For the rest the checker follows one data burst and one buffer. The data burst is picked freely as it is
logged and waits in the log behind exactly the writes logged before it. The B that answers it is the first
one after those, is taken as a data response with the burst's own buffer, beats and weights, and credits the
buffer only if it is OKAY and no error has come since the last clear or reset. A burst that is not credited
goes out on ``o_lost`` with its weights in the next cycle, and a failed one on the error outputs with the
address of its first beat, which is its buffer's address plus the bytes credited before it.

The buffer is picked freely as it is taken. Its table entry holds exactly the bytes and weights of the
bursts credited to it, and the status bits the record writer's section gives: ``ERROR`` after a close on
an error or a data response that was not credited, ``LOSS`` after a credited burst with a loss record,
``BAD``, ``TIMEOUT`` and ``RESET``. Its write-back is issued after exactly the buffers taken before it,
only once it is closed and every data burst into it has been answered, and never a second time. It goes to
the descriptor of the buffer's ring index with the buffer's byte count and status. The B of the
write-back is the next one after those of the earlier write-backs, and it moves the head to the index
after the buffer. If it fails, the buffer's credited weights go out on ``o_lost`` and the error outputs
carry the descriptor address. Together with the free choice of burst and buffer, this means every B is
matched to exactly one write, every credited record is counted in exactly one buffer, and the descriptors
are written back in ring order with none skipped.

The induction also needs the order of the log. The checker proves that the data writes in the log and
those waiting for it come in table order, that the head data write always belongs to the current run,
that the run registers hold their buffer's table entry, and that buffers after the run have no credit yet.
So the run registers are exact, which the unit's own assertion checks in simulation only. The cover task
reaches a full log, a full table meeting a B, the table pointers wrapping, the head wrapping on a ring of
2, a credited and a lost followed burst, a buffer written back with bytes, one with bytes and ``ERROR``,
and a failed write-back that loses a nonzero weight. The interrupt moderation and the counters are not
part of the proof.

Record writer top
~~~~~~~~~~~~~~~~~

``lh_rec_dma`` is proved with its own logic and the burst writer as built, and with the intake, the main
FIFO, the descriptor fetch and the completion unit cut. A cut unit's outputs are free, so the prover may
drive them in any way the assumptions below allow. Most of those assumptions are properties that the
unit's own proof shows, and the table says which. Two rest on no proof (the main FIFO's count and
valid, and the completion unit's decoding of B), and one is a rule of the memory side. The cut keeps the proof
small, because the sub-units' state (a 64-entry main FIFO, two 16-entry queues, the buffer table)
would otherwise have to be carried through the induction with all of its invariants.

The checker adds up every loss event by source as it happens: a matcher record offered while the ring is
not running counts one, a record that the burst writer discards counts its weight (one, or the count of a
loss record), and a loss from the completion unit counts the weight it reports. The sum always equals
``cnt_lost`` plus the two staging registers in front of it. So every loss is counted exactly once, in its
own source's counter, with its weight, and it reaches ``cnt_lost`` within two cycles. The sums wrap at
2^32 like the counters, so the equality holds in every cycle, and a missed or doubled event of nonzero
weight breaks it. In the same way ``cnt_drop`` of each feed equals the drops of that feed, and
``cnt_loss_records`` the loss records that the queues made. A discard happens only outside ``RUNNING``,
and it carries the source and weight of the record at the head of the main FIFO.

For the AXI ports the checker notes the kind of each command as the burst writer issues it and counts the
writes accepted on AW and not yet answered on B, by kind. At most 32 data bursts and 4 write-backs are
outstanding at the ports, the burst writer's ``o_data_out`` and ``o_wb_out`` equal those counts plus the
command still waiting on AW, and a write-back is a single beat. The cover task reaches 32 outstanding data
bursts, 4 outstanding write-backs, a discarded loss record with a count above one, a loss from a
response, and a record lost at the input in the cycle of a discard of the same source.

Assumptions
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - proof
     - assumption and reason
   * - all
     - reset is asserted in the first cycle
   * - ``lh_rec_dma_srcq``
     - ``i_head_pop`` only while ``o_head_valid`` is high, as the intake guarantees (the intake proof
       shows it pops only a presented head)
   * - ``lh_rec_dma_intake``
     - ``i_q_count`` moves like a FIFO count, up by the pushes of the intake and down by pops that the
       prover chooses, and never below zero
   * - ``lh_ab_match``
     - the payload SRAM is a cut point, so its read data is free, except that a read of the followed slot
       returns the word last written to that slot before the read. The ``lh_ram_1r1w`` task
       ``tile128x64`` proves that guarantee for the wrapper at the pairing table's shape
   * - ``lh_ram_1r1w``
     - addresses stay inside the array, as the wrapper's own assertions require of its users
   * - ``lh_ptp_engine_dreq``
     - ``i_resp_accept`` only while the state is ``DREQ_TIMED``, as the engine's receive unit asserts
   * - ``lh_hist``
     - the followed bin is one of the ``BINS`` bins
   * - ``lh_rec_dma_burst``
     - a B response answers an issued write of its kind, at most one per cycle. The record FIFO is a
       first-in first-out queue (``i_q_valid`` only while it holds a record, the followed record's
       data at its head whenever ``i_q_valid`` is high), and it is pushed only when not full, as the
       intake proof shows. The valid may lag the count, as it does in the main FIFO, whose prefetch
       buffer fills two cycles after a push
   * - ``lh_rec_dma_fetch``
     - the ring size is a power of two and changes only with a clear, the tail moves only forward and
       never laps the fetch index, each response is a single beat for an accepted read, and a clear
       comes only from a stopped ring with no read in flight, as the top's drain logic gives
   * - ``lh_rec_dma_cpl``
     - a buffer is taken only with table room and no buffer open, bursts and closes go to the open buffer, a
       close gives at most one reason, a write-back is issued only when the unit asks for one and never
       in the cycle of a data burst, and at most 3 data bursts and 2 write-backs are in flight, as the
       burst writer gives (its proof shows the built limits of 32 and 4). Each write is logged after its
       issue, in issue order, and a data write with 1 to 8 beats, as the burst writer's command queue
       gives, which no proof covers. A B comes only for a logged write, because a write is logged as its
       last W beat is loaded and the memory may answer only after that beat. The ring size is a power of
       two that changes only with a clear, and a clear comes only from a drained ring (no buffer open,
       no write in flight, the table empty), as the top's drain logic gives
   * - ``lh_rec_dma``
     - a matcher record is lost exactly when it is offered outside ``RUNNING``, and a drop only comes
       with an offered record in ``RUNNING`` (source queue proof). The main FIFO is pushed only below
       64 records (intake proof), its count moves with the pushes and pops, and its head is valid
       only while it holds a record. The main FIFO itself has no proof, see below. Every B handshake
       is decoded as exactly one response of the kind of an outstanding write (``o_b_data`` or
       ``o_b_wb``), which is the completion unit's B matching and not proved here. The memory answers
       only a write whose address and last beat it has taken

Simulation
----------

Each checker is also written as concurrent assertions in ``dv/formal/<proof>_sva.sv``, bound into the same
unit with the same auxiliary registers. In simulation the followed item is picked by an LFSR and picked
again once it has left. The payload SRAM assumption of the matcher proof is an assertion there, checked
against the real RAM, and so is the scheduler's assumption on ``i_resp_accept``. The harness
``tb_lh_formal_sva`` holds three FIFOs (depths 5 and 16, and a late-push FIFO of depth 5), a four-way
arbiter, a flop RAM and a macro RAM, the record intake, the lane router, a matcher, a Delay_Req scheduler
with a model of the transmitter, a time-of-day counter, a stamper, a histogram unit, a burst writer behind
a 64-entry record FIFO with a random memory that answers each logged write, and a descriptor fetch with a
random tail and memory. The cocotb test ``test_lh_formal_sva`` drives them with random traffic for 12,000
cycles with two resets in mid-traffic. The histogram unit runs at its built size (64 bins, 40-bit counts),
its checker moves to another bin and histogram at every reset, and half of the samples are aimed at the
followed bin so that it sees updates back to back. The test keeps its own scoreboards of the FIFOs and the
lane router, and at the end checks that each checker followed at least ten items through, so that no
assertion passed only for want of traffic. The matcher's age rule is the exception. Its traffic is flushed or
resynced every few hundred cycles, so scrub visits find a pending entry only a few times a run (9 and 19 at
seeds 1 and 2) and never one old enough to retire. The test logs those counts without a minimum, and the
same rule is checked with both outcomes by the matcher's own assertions in its unit tests.
``make formal`` runs it at seeds 1 and 2 from a random initial state, and both pass.

The harness also holds a completion unit behind a second burst writer and record FIFO. Its log has the
built 36 entries, so the limits are 32 data bursts and 4 write-backs. The test answers each logged write
after a random wait and fails about one response in a hundred, stops the ring after a failure, and
clears it with a new ring size of 2, 4 or 8 once it has drained. The closing check asks for at least ten
followed bursts credited and ten lost, and ten followed buffers written back with bytes and ten with
``ERROR``.

The harness also holds a whole record writer with a random memory (ready, response latency and rare
error responses that change at random, slow phases that fill the queues) and a software model that
posts descriptors behind ``RING_HEAD``, pauses the ring and resets it now and then and after every
error. Its own stream of random numbers leaves the other units' traffic unchanged. Every sub-unit
checker is bound in it too, so the assumptions of the top proof and of the sub-unit proofs are checked
there against the real units. The ring has two entries, because the fetch proof takes the ring size as
fixed outside a clear and the top's size register leaves reset at one index bit (see below). The test
checks that at least ten discards, discarded loss records, losses from responses, answered data bursts
and answered write-backs were seen.

Not covered
-----------

No proof covers the timing path (the parser, the PTP engine past its Delay_Req scheduler, the servo, the pulse
per second) or the feed receive units. The stamper proof checks when a stamp leaves and whose it is, not its
time, its flags or the decision latency, which the stamper's unit tests check against the model. The histogram
proof follows bin counts only, not the header's totals, saturation flags, time or merged count. In the matcher
the proofs do not check the late and window decisions or the record contents against a reference, which the
matcher's unit tests do. The exactness of table stamps, with its full-width mark age, is checked only by the
matcher's own assertions and its unit tests, in simulation. In the counter they do not check that the bus time advances by the right amount, the slew
rate register, the addend clamp or the UTC offset, which the counter's unit tests do.

In the record writer they do not cover the completion unit's interrupt moderation and counters. The burst
writer's bounds, and the top's bounds at the AXI ports, rest on B responses that the completion unit decodes
as one response of the kind of an outstanding write. The completion proof shows that matching under its own
assumptions, the burst writer's issue order among them, which no proof covers, and the top proof takes it as
an assumption. The top proof checks the loss counters against the loss events of the cut units, and it does
not follow a record from the top's inputs to W across those units. That path rests on the intake, source
queue and burst writer proofs taken together, and on the main FIFO (``lh_rec_dma_ramq``), which has no proof
of its own and is checked only by its assertions in simulation. ``RING_HEAD`` is not proved to stay behind the
fetch index and the tail. The fetch proof assumes that the ring size changes only with a clear, and the top
does not give that: its size register leaves reset at one index bit and follows ``RING_LOG2`` in the next
cycle, and software may write ``RING_LOG2`` while the ring is stopped. After a reset the fetch index and the
tail are at zero, but that case is not proved, and nothing in the hardware stops a ``RING_LOG2`` write after a
tail write while the ring is stopped. The burst writer's addresses and buffer closing are checked only by its
own assertions in the unit tests.

The ``*_sva.sv`` files are bound only in the harness above, and the unit and top-level suites do not
yet include them.

Formal proofs
=============

We prove with SymbiYosys the properties that simulation is least likely to break on its own: that
queues lose, duplicate and reorder nothing, that every record is either delivered or counted, that an
arbiter serves a waiting requester within a bound, that the matcher's table reads see the newest
write at any distance, and that the record writer's AW and W ports and the AXI4-Lite register port keep the
protocol's handshake rules. ``make formal`` runs every proof and then runs the same properties as concurrent
assertions in the simulator. It fails if any proof task ends in anything but a pass, including a
counterexample, an undecided induction, a time-out or a missing tool, and if the simulation fails. The burst
writer's ``axi_reset`` task found AWVALID and WVALID high in the first cycle of a reset, because they came straight
from flops that the reset clears only at the end of that cycle. Every valid output of the block is now gated with
the reset, as the register port's were, and the task passes. A task that fails on a known weakness of the RTL
would go in ``FORMAL_KNOWN_FAIL`` in the Makefile, which ``make formal`` runs and ``make formal-ci`` leaves out.
None does at present.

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
reset, not a bounded check. The depth in the tables is the induction length. The two checks of
``lh_rec_dma_e2e`` are the exception: they run in bmc mode, so a pass there covers only the traces of at
most that many cycles from reset. The burst writer's ``axi_reset`` also runs in bmc mode, because a failure
of its one rule shows within a few cycles of reset. The checkers also assert
the invariants that the induction step needs (pointer and count agreement, where the followed item sits
in storage), and these are proved like the rest. Each proof has a cover task as well, which must reach
every cover statement of its checker within the stated depth. It shows that the interesting cases (a
full queue, a loss record going out, forwarding from each pipeline distance) are reachable, so that
the assertions about them are not vacuous.

Results
-------

On the release commit named in the README, ``make -j2 formal`` passed all 60 tasks and then the formal simulation
at seeds 1 and 2, in 28.9 minutes of wall time and 43.4 minutes of CPU, beside the release's other runs. The
table below keeps the per-task figures of the earlier runs it names.

The times are wall-clock seconds of each task, measured by ``make formal`` on an eight-core machine with the proofs
running side by side (``FORMAL_JOBS=2`` tasks per proof). ``build/formal/summary.txt`` holds the same table after a
run. The matcher's figures were measured by the script that ``make formal`` runs for each proof
(``dv/formal/run.sh --jobs 2 lh_ab_match``) on that proof alone, once its checker took the flag for two steps or
sets in one slot. The ``tile64x64_deep`` figure is CPU time from
``make -j2 formal-proofs FORMAL_PROOFS="lh_ram_1r1w lh_ab_match"`` on a machine shared with other work, where the
task took 544 s of wall time. The 128x64 tiling it replaced, 32 rows instead of 64, took 57 s. ``make formal-ci``
leaves the task out.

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
     - ``tile64x64_deep``
     - 4,096 x 128, 64 x 2 tiles of the 64x64 macro (pairing table shape)
     - prove, 3
     - pass
     - 341 (CPU)
   * - ``lh_rec_dma_srcq``
     - ``d4``, ``d16``
     - matcher record queue at depth 4 and at the built depth 16, 256-bit records
     - prove, 12 and 6
     - pass
     - 126, 59 (CPU)
   * - ``lh_rec_dma_srcq``
     - ``cover``
     - depth 4
     - cover, 14
     - pass
     - 3 (CPU)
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
     - 348 (with the one-slot flag)
   * - ``lh_ab_match``
     - ``cover``
     - as built
     - cover, 8
     - pass
     - 105 (with the one-slot flag)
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
   * - ``lh_rec_dma_burst``
     - ``axi``
     - as built
     - prove, 4
     - pass
     - 4
   * - ``lh_rec_dma_burst``
     - ``axi_reset``
     - as built
     - bmc, 4
     - pass (failed before the valids were gated with the reset)
     - 1
   * - ``lh_rec_dma_burst``
     - ``cover_axi``
     - as built
     - cover, 24
     - pass
     - 16
   * - ``lh_rec_dma_fetch``
     - ``prove``
     - as built (8-entry cache, 16-bit ring indices, any power-of-two ring, resized while unused)
     - prove, 4
     - pass
     - 6 (CPU)
   * - ``lh_rec_dma_fetch``
     - ``cover``
     - as built
     - cover, 14
     - pass
     - 3 (CPU)
   * - ``lh_rec_dma_cpl``
     - ``prove``
     - 5-entry write log (3 data bursts and 2 write-backs in flight), 8-buffer table, any power-of-two ring
     - prove, 4
     - pass
     - 53 (CPU)
   * - ``lh_rec_dma_cpl``
     - ``cover``
     - as ``prove``
     - cover, 24
     - pass
     - 62 (CPU)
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
   * - ``lh_rec_dma_ramq``
     - ``d4``, ``d8``
     - main FIFO through the flop RAM, at depth 4 with 8-bit entries and at depth 8 with the built 259-bit
       entries
     - prove, 8
     - pass
     - 4, 57 (CPU)
   * - ``lh_rec_dma_ramq``
     - ``cover``
     - depth 4
     - cover, 16
     - pass
     - 5 (CPU)
   * - ``lh_rec_dma_e2e``
     - ``records``
     - as built, with the descriptor fetch and completion unit cut, ring of 2
     - bmc, 11
     - pass
     - 151 (CPU)
   * - ``lh_rec_dma_e2e``
     - ``ring``, ``ring4``
     - as built, with the intake and main FIFO cut, rings of 2 and 4
     - bmc, 20
     - pass
     - 74, 147 (CPU)
   * - ``lh_rec_dma_e2e``
     - ``cover_records``, ``cover_ring``, ``cover_ring4``
     - as the three tasks above
     - cover, 12, 16 and 16
     - pass
     - 29, 125, 150 (CPU)
   * - ``lh_ptp_parse``
     - ``prove``
     - as built, frames of any length, 32-bit counters
     - prove, 6
     - pass
     - 9 (CPU)
   * - ``lh_ptp_parse``
     - ``cover``
     - as built
     - cover, 12
     - pass
     - 46 (CPU)
   * - ``lh_ts_tx``
     - ``prove``
     - as built, 32-bit timeout, all four frame kinds
     - prove, 10
     - pass
     - 14
   * - ``lh_ts_tx``
     - ``cover``
     - as built
     - cover, 32
     - pass
     - 139
   * - ``lh_ptp_pdelay_req``
     - ``prove``
     - requester with a 4-bit timer (``TIMER_W=4``)
     - prove, 16
     - pass
     - 5
   * - ``lh_ptp_pdelay_req``
     - ``cover``
     - requester with a 4-bit timer
     - cover, 40
     - pass
     - 14
   * - ``lh_ptp_pdelay_resp``
     - ``prove``
     - responder as built
     - prove, 10
     - pass
     - 13
   * - ``lh_ptp_pdelay_resp``
     - ``cover``
     - responder as built
     - cover, 20
     - pass
     - 15
   * - ``lh_csr_axil``
     - ``prove``
     - as built
     - prove, 4
     - pass
     - 1
   * - ``lh_csr_axil``
     - ``cover``
     - as built
     - cover, 10
     - pass
     - 2

The counter and histogram proofs run on Yices. The counter's ``prove`` and ``cover`` tasks took 19.6 s and 4.9 s
of CPU there, against 36.3 s and 15.3 s on Bitwuzla, and the histogram's 4.5 s and 5.1 s against 6.4 s and
15.3 s, each pair side by side on the shared machine. The table keeps the times measured on Bitwuzla.

The whole target took 3 minutes 15 seconds of wall time before the counter, Delay_Req scheduler, stamper,
histogram, burst writer and descriptor fetch proofs were added, of which the simulation took about 12 seconds.
The ``lh_ptp_engine_dreq``, ``lh_tod`` and ``lh_rec_dma_burst`` rows were measured
later with ``make formal-proofs``, one proof at a time on one core with ``FORMAL_JOBS=1``, where the tasks of
a proof run one after the other, and each time there is the task's end less the previous task's end. The rows
marked CPU were measured each task alone with one job, and give its CPU seconds (user and system). The
``records`` task of the burst writer takes 213 seconds of CPU, more than the two minutes a proof task is
allowed in CI, and is listed as a known issue. Its cost lies in the record count invariants, not in the
followed record, because without the followed record's assertions the task still took 230 seconds. The
Yices engine had used 227 seconds of CPU and Boolector 400 seconds of wall time without an answer when
they were stopped, and an induction depth of 1 (228 seconds) or summing the write commands by physical
slot instead of by queue position (287 seconds) did not help either. Its bounds run in one task with the
followed burst and buffer, because on their own they took longer to prove. The ``lh_tod`` rows were measured
again the same way after the elapsed count was added, on the shared eight-core machine, and the two tasks took
75 s of CPU together (54 s for ``prove``).

The ``lh_rec_dma_srcq``, ``lh_rec_dma_cpl``, ``lh_rec_dma_ramq`` and ``lh_rec_dma_e2e`` rows were measured on
the shared eight-core machine under load, and give each task's CPU seconds as SymbiYosys reports them for the
task run alone with ``sby``, or in a run of ``dv/formal/run.sh`` with one job as the difference from the task
before it (a task's CPU seconds are not its own when tasks of one proof run side by side). Five tasks take
more than the two minutes a proof task is allowed in CI: the matcher queue's ``d4`` (126 s, also without its
two checks of the running state), and the ``records`` (151 s), ``ring4`` (147 s), ``cover_ring`` (125 s) and
``cover_ring4`` (150 s) tasks of ``lh_rec_dma_e2e``. The completion unit's rows were measured again after its
ring-size rule changed, with ``make build/formal/proofs/lh_rec_dma_cpl/summary.txt`` and ``FORMAL_JOBS=1`` on the
shared eight-core machine, and give the process time SymbiYosys reports for each task. With
``make formal-proofs`` and ``FORMAL_JOBS=1`` the whole ``lh_rec_dma_e2e`` proof took 590 s of wall time. The
``records`` task gets dearer with every step, about 90 s for its eleventh step alone, and run for 20 steps it
was still on its twelfth step when it was stopped after six minutes. Yices and ABC's ``bmc3`` were slower than
Bitwuzla on it.

The ``lh_ptp_parse`` rows were measured with ``make formal-proofs`` and ``FORMAL_PROOFS`` set to the one proof,
on the shared eight-core machine with at most one other run of ours beside them, and give the CPU seconds of each
task. The ``lh_ts_tx`` rows were measured the same way, with ``FORMAL_JOBS=1`` and one simulation of ours
beside it, after the transmitter took its frame registers at the request, and give the process time SymbiYosys
reports for each task. The cover task took 126 s of wall time and reached its last cover (a report exactly T + 23
counted cycles after its request) at step 25. Before that change it took 247 s of CPU and reached its last cover
at step 30.

After the peer delay mechanism was added, the ``lh_ts_tx``, ``lh_ptp_pdelay_req`` and ``lh_ptp_pdelay_resp`` rows
were measured with ``make build/formal/proofs/NAME/summary.txt``, one proof after the other with
``FORMAL_JOBS=1``, on the shared eight-core machine, and give each task's wall-clock seconds from the summary. The
responder's rows were measured again after its correction add was split. The parser's two tasks passed in the same
way in 2 s and 15 s, and the table keeps their earlier CPU figures.

The burst writer's ``axi``, ``axi_reset`` and ``cover_axi`` rows and the ``lh_csr_axil`` rows were measured with
``make formal-proofs``, ``FORMAL_PROOFS`` set to those two proofs, the burst writer's other three tasks in
``FORMAL_SKIP`` and ``FORMAL_JOBS=1``, on the shared eight-core machine. They give each task's wall-clock seconds.
SymbiYosys gave process times of 3, 4 and 14 s for ``axi``, ``axi_reset`` and ``cover_axi`` in the same run, and
1 and 2 s for the two ``lh_csr_axil`` tasks. That ``axi_reset`` figure is from its failing run. After the valids
were gated it passed in 1 s of wall time, run alone the same way.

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
ring is not running. A record is queued or dropped only while the ring runs, so an offered record is lost
exactly when the ring is not running. A record is dropped only when the queue is full or a frozen loss
record is still waiting, and a record is never queued while drops are open unless their loss record is
frozen ahead of it in the same cycle. The open interval freezes in the first cycle that allows it.
The open drop count equals the number of drops since the last freeze, and the drops not yet carried out by a loss record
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

Main record FIFO
~~~~~~~~~~~~~~~~

``lh_rec_dma_ramq`` is proved through the flop build of the RAM wrapper, at depth 4 with 8-bit entries and
at depth 8 with the built 259-bit entry. The built FIFO (64 entries) uses the 32x46 macros, and the RAM
proof shows that the macro tiling reads like the flops. The checker counts pushes minus pops. ``o_count``
equals that count, which never exceeds the depth, and ``o_valid`` is high only while the count is not
zero. ``o_valid`` may lag a push by up to three cycles, because a record first goes into the RAM, is read
and then enters the three-entry prefetch buffer, and ``o_valid`` follows that buffer alone.

The followed entry is picked as it is pushed, with the number of entries ahead of it. The oldest entries
sit in the prefetch buffer, the next one may be on its way from the RAM (``inflight_r``), and the rest
are in the RAM from the read pointer on. The checker asserts that the followed entry is in the place its
position gives, with its data, and that it leaves on the pop after exactly the entries ahead of it. For
the induction it also proves that the RAM count, the read in flight and the buffer count add up to the
total, that the buffer and the read in flight never exceed three entries, and that the pointers of the
RAM and of the buffer agree with their counts. The proof assumes a push only below the depth, which the
intake proof shows. The cover task reaches a full FIFO with the followed entry last, its pop out of a
full FIFO, a read in flight behind two buffered entries and a push and pop in one cycle while streaming.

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

The record stage's flag for two steps or sets in one slot is proved against the checker's own
reference. The checker follows the marks on the matcher's copy of ``i_elapsed``, keeps the mark before the
last one at the full 64 bits, and takes the two marks as in one slot when bits [63:10] are equal. Whenever
the mark of two cycles before was valid, the record stage's flag must equal that reference of two cycles
before, which is when the record stage applies it to the exactness of a table stamp. The prover drives the
count and the marks freely, so this holds for marks in any order and at any distance, including a new mark
in every cycle. The rest of the exactness rule, the epoch compare and the mark age, is not proved. It is
checked by the matcher's own assertions in simulation.

The checker also proves the invariants that tie the state flops, the SRAM copy of the write and the
record pipeline and its copy of the last mark to its own copies.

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
age. The port identity that a Delay_Resp is compared with (``o_resp_port``) equals the checker's copy of
``i_own_port`` from the request cycle while the request is outstanding, and ``i_own_port`` itself while none
is. ``i_own_port`` is free as well, so it can change in any cycle. The covers reach an end by timeout, an end
after the register was lowered below the age, an abandoned request, an answered one, and one answered after the
identity changed.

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

Record writer's AW and W ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``axi`` task of ``lh_rec_dma_burst`` checks the AXI4 rules at the burst writer's AW and W ports, which are
the record writer's write ports. Once AWVALID is high without AWREADY, it is high in the next cycle with AWADDR
and AWLEN unchanged. WVALID holds in the same way, with WDATA, WSTRB and WLAST. A data burst starts on a beat
boundary and ends at or before the next 256-byte boundary, so it never crosses 4 KB, and a write-back is one
beat. No W beat is offered while no issued burst waits for one.

The bursts are followed like the queue entries of the other proofs. The prover picks any command as it issues,
and the checker notes its AWLEN and address and how many issued bursts have not yet had their WLAST taken. The
command stays on AW as issued until its handshake. Once exactly those bursts have finished, the next W beats
belong to the followed burst. It gets AWLEN + 1 beats, with WLAST high on the last of them only. Because the
pick is free, this holds for every burst, so the W bursts come in AW order with the lengths that AW gave. AXI4
lets W beats come before their AW handshake, and the cover task reaches that case.

The task assumes that a descriptor which the fetch does not mark bad has a 256-byte aligned buffer. That is
the fetch's check on arrival, which no proof covers. For the induction the checker also proves that the bursts
not yet finished on W are the queued write commands plus a last beat on W, that every queued command has 1 to
8 beats (a write-back exactly one), that the open buffer's address is beat aligned, and where the followed
command waits. The cover task reaches a full 8-beat burst, a stalled AW, a stalled W beat, W beats ahead of
their AW handshake and a write-back behind other bursts.

The ``axi_reset`` task checks that AWVALID and WVALID are low in every cycle of reset, as AXI4 and the reset
section of the interface page ask. Before the valids were gated with the reset it failed at step 2. Reset was
released for one cycle, in which a write-back issued while AWREADY was low, and asserted again in the next
cycle. AWVALID was high in that cycle, because ``aw_valid_r`` is cleared only by the clock edge at the end of the
first reset cycle. The burst writer now drives AWVALID and WVALID low whenever the reset is low, and the task
passes.

Register port
~~~~~~~~~~~~~

``lh_csr_axil`` is proved as built, with the master's side of the AXI4-Lite port free, so the master need not
even hold its valids. The checker counts the address and data handshakes not yet written and the writes not
yet answered. At most one write is in progress, and AWREADY and WREADY are high only when there is room. The
register write comes in exactly the cycle in which both handshakes are in, with the address of the AW
handshake and the data and strobes of the W handshake. BVALID is high exactly while a performed write waits
for its response, so it holds until BREADY and every write gets exactly one response.

A read passes through decode, select and return. The register groups see exactly one read request per AR
handshake, in the next cycle and with its address. RVALID is high exactly in the return phase, with the data
the groups gave in the select cycle, unchanged until RREADY. Every response is OKAY. In every cycle of reset
the three readies and both valids are low. From the second cycle out of reset an idle channel is ready, so a
lone request is never held off. For the induction the checker proves that the unit's held flags, valids,
readies and held words agree with its own. The cover task reaches AW before W, W before AW, both in one cycle,
a stalled and a taken response on B and on R, and a read and a write answered in one cycle.

Descriptor fetch
~~~~~~~~~~~~~~~~

``lh_rec_dma_fetch`` is proved as built. The checker counts the ring entries that the software has
posted through the tail and the unit has not fetched. A read is issued only while that count is
nonzero, so the fetch index never passes the tail, and the count always equals the ring distance from
the fetch index to the tail. Every index stays inside the ring. The response index trails the fetch
index by exactly the reads in flight, which are the reads accepted on AR and not yet answered plus the
one waiting on AR, and the cache entries and reads in flight together never exceed the 8-entry cache.

The ring size may change while the ring is unused, which it is from a reset or a clear up to the first
tail write, and the checker keeps its own copy of that flag. While it is set, the fetch, response and
tail indices are zero and nothing is posted, in flight or cached, so a new size meets no index. The
cover task reaches a fetch past the first entry of a ring whose size changed after a clear of a ring
that had fetched.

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
taken, are the head plus the buffers before them, modulo the ring size. The ring size may change in a clear or
reset cycle and then until the first buffer is taken, because the record writer takes a new size in the cycle
after a restart and follows ``RING_LOG2`` up to the first tail write. Until that first buffer the table, the
head and both ring indices are zero, so a new size meets no index.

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

The checker also keeps the kinds of the writes issued and not yet answered, in issue order. Every B
handshake is decoded as exactly one of ``o_b_data`` and ``o_b_wb``, never without a handshake, and as the
kind of the oldest of those writes, so a data response comes only while a data burst is in flight and a
write-back response only while a write-back is. The log and the writes not yet logged hold the same
kinds in the same order. With one AXI ID the memory answers in AW order, and the burst writer issues on AW
in issue order, so the B is decoded as the kind of the write it answers. This rests on the proof's
assumption that writes are logged in issue order.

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
unit's own proof shows, as the table below gives, and one is a rule of the memory side. The cut keeps the proof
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

Every assumption that the top proof makes about a cut unit is a property of that unit's own proof:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - assumption of the top proof
     - where it is proved
   * - a matcher record is lost exactly when it is offered outside ``RUNNING``
     - ``lh_rec_dma_srcq``: one outcome per offered record, ``a_lost_stopped``, ``a_queued_running``,
       ``a_drop_running``
   * - a drop only comes with an offered record in ``RUNNING``
     - ``lh_rec_dma_srcq``: ``a_one_outcome``, ``a_drop_running``
   * - the main FIFO is pushed only below 64 records
     - ``lh_rec_dma_intake``: ``a_no_overflow``
   * - the main FIFO's count moves with the pushes and pops
     - ``lh_rec_dma_ramq``: ``a_count``
   * - the main FIFO's head is valid only while it holds a record
     - ``lh_rec_dma_ramq``: ``a_valid``
   * - a B handshake is decoded as exactly one of ``o_b_data`` and ``o_b_wb``
     - ``lh_rec_dma_cpl``: ``a_b_one``, ``a_b_fire``
   * - ``o_b_data`` only with a data burst outstanding at the ports, ``o_b_wb`` only with a write-back
     - ``lh_rec_dma_cpl``: ``a_b_kind``, under its assumption that writes are logged in issue order

The last row holds under the completion proof's own assumptions, and one of them, that the burst writer
logs its writes in issue order, is not proved. The step from the oldest write issued to the oldest write
outstanding at the ports uses the memory rule below and the AXI rule that writes of one ID are answered
in AW order. The main FIFO proof runs at depths 4 and 8, not at the built 64 entries, and the intake
proof in turn assumes the main FIFO's count, which the main FIFO proof shows.

Record writer across its sub-units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lh_rec_dma_e2e`` checks the paths that the cut proofs leave open, with bounded tasks on the whole
record writer as built. Each keeps the units its property runs through and cuts the others, with the
same assumptions as the top proof. The ring size is fixed from the first cycle, at two descriptors
(``RING_LOG2`` of 1) in the ``records`` and ``ring`` tasks and at four (``RING_LOG2`` of 2) in ``ring4``.

The ``records`` task keeps the intake with its two matcher queues, the main FIFO and the burst writer,
and cuts the descriptor fetch and the completion unit. The checker counts the items of each source (its
records and loss records) from the cycle they enter a matcher queue, or a histogram record is taken,
until their pop from the main FIFO. A followed record is picked freely as it enters, with the items of
its source ahead of it, counting a loss record frozen in the same cycle. It must leave the main FIFO as
itself after exactly those items, and then either be discarded, which the top proof counts as lost, or
wait on W with its data until the beat is taken. So within the bound no accepted record is lost,
duplicated or reordered within its source on its way to W, and one that does not reach W is discarded and
counted. That a record leaves at all is not checked, because a bounded check cannot show it. Drops at a
full matcher queue are reported in a loss record, which the matcher queue proof shows.

The ``ring`` and ``ring4`` tasks keep the descriptor fetch, the burst writer and the completion unit, and
cut the intake and the main FIFO. Software moves the tail only forward and never past ``RING_HEAD``. The
head, the fetch index and the fetch unit's copy of the tail stay inside the ring, and the ring distance
from the head to the fetch index never exceeds that to the tail, so ``RING_HEAD`` never passes the fetch
index and the fetch index never passes the tail.

The records cover task reaches a matcher record and a histogram record taken on W (in 8 and 7 cycles), a
record that leaves behind others of its source, and a discarded followed record. The ring cover tasks
reach the head's first move, its wrap (in 12 cycles on the ring of two and 14 on the ring of four) and a
ring fetched up to a full tail.

PTP parser
~~~~~~~~~~

``lh_ptp_parse`` is proved as built, for frames of any length and with its 32-bit counters, so no maximum frame
length was needed. The checker shifts every last beat through five registers that reset clears, so it knows in
every cycle which frames are owed an outcome. A descriptor on ``o_msg_valid`` and a pulse on ``evt_drop`` come
only four cycles after a last beat, and never together. Five cycles after a last beat exactly one of the fifteen
outcome counters has gone up by one, and ``CNT_FRAMES`` with it. In every other cycle no counter moves, and a
counter never moves by more than one. So every frame is counted once and in frame order, and nothing is counted
without a frame. Reset clears every counter.

The counter that moves agrees with the pulses of the cycle before. A descriptor comes exactly when ``CNT_SYNC``,
``CNT_FOLLOW_UP``, ``CNT_DELAY_RESP`` or ``CNT_PDELAY`` moves, and it is the counter of the descriptor's message
type, ``CNT_PDELAY`` standing for all three peer delay types. A drop
pulse comes exactly when one of the six drop counters moves (MAC error, truncated, bad version, bad timestamp,
fragment and extension header). A frame with the MAC error flag on its last beat counts in ``CNT_MAC_ERR``, and
no other frame does, which ties that outcome to the frame it belongs to. For the induction the checker proves
that the input stage, the held beat, the decision stage and the registered outcome hold a last beat exactly when
its shift register says so, and that the registered outcome is one of the fifteen.

That ``CNT_FRAMES`` equals the sum of the other counters follows from these steps, because all of them leave
reset at zero and ``CNT_FRAMES`` moves exactly when one other counter does. As an assertion of its own, over
fifteen 32-bit counters, it kept Bitwuzla's induction busy for ten minutes without an answer, and Yices for
three minutes in its first induction step, before each was stopped, so the checker does not hold it. Beyond the
MAC error, the proof does not check which outcome a frame gets, nor the descriptor fields or the SOF time, which
the parser's unit tests check against its model.

Timing transmitter
~~~~~~~~~~~~~~~~~~

With the peer delay frames the checker also follows the kind of the request in flight. It proves that a request
is taken only while no frame is held, in the transmitter's order (a Follow_Up once its Pdelay_Resp has reported
ok and no answer has been taken since, then a Delay_Req, then our Pdelay_Req, then a Pdelay_Resp), that each ready
comes exactly in its own take cycle, and that every taken request gets one announcement and one report of its
kind and sequenceId, with the Delay_Req and Pdelay_Req counters each moving by one per request of their own
kind. A frame has as many beats as its kind, transport and tag give, 4 to 8. The frame copy is that of the
request cycle, and for a Follow_Up that of its Pdelay_Resp, with the peer delay destinations for every peer
delay kind. The report comes within T + 24 counted cycles of the request. The paragraphs below describe the
Delay_Req part as it was first proved. Where they give a bound of T + 23 cycles or a frame of 4 to 7 beats, the
proof now states T + 24 and 4 to 8 beats for every kind.

``lh_ts_tx`` is proved as built with every input free, the frame registers, ``TIMEOUT``, ``tready`` and the
sideband included, so the registers may change in every cycle. The checker follows the request in flight from its
acceptance through its first beat and last beat to its report. A request is taken only when none is in flight,
``o_dreq_busy`` is high exactly while one is, and ``o_dreq_sent_valid`` comes exactly in the cycle after each taken
request. Beats come only for a request whose last beat has not yet gone, ``tvalid`` stays high from the first beat
to the last, and a frame has 4 to 7 beats with ``tlast`` on the last. A report comes only after the last beat,
with the request's sequenceId, and it ends the request. ``evt_abandon`` comes only with a report whose ``ok`` is
low. So every request that no reset ends gives one frame and one report, and neither comes without a request.

The bound is proved in the parts that the transmitter's section gives, and as a whole. The first beat is valid
exactly 9 cycles after the request, not earlier and not later, whatever the registers do in between. The frame
takes one cycle with ``tready`` high per beat, at most 7. The report comes at most T + 8 cycles after the last
beat, where T is the ``TIMEOUT`` value the unit loaded at the last beat, at its full 32 bits. So the report comes
at most T + 23 cycles after the request, not counting the cycles in which ``tvalid`` is high and ``tready`` low.
The checker also keeps its own copy of the frame registers of the request cycle and proves that the unit's frame
copy equals it from the cycle after the request to the report. The frame image is built from that copy alone,
so a write after the request cannot reach the frame. The cover task reaches a first beat exactly 9 cycles after
its request with the frame registers changed in each of the 8 cycles between, a first beat held by ``tready``, a
report exactly T + 8 cycles after the last beat, and one exactly T + 23 counted cycles after the request with a
register change while the frame was built, each with T above zero, so the limits are exact.

For the induction the checker proves that the unit's state follows the request, that the sum wait counts down
from the request, that the beats sent and the beats left add up to 4, 6 or 7, and that the timeout count is T
less the cycles since the last beat. The checker's count of cycles that are not stalls equals the request's age
until the first beat is valid, then 9 plus the beats sent, and after the last beat 8 plus the frame's beats plus
the cycles since the last beat. The sideband window is armed exactly from the first beat until a sideband is
taken, a taken sideband sits in the stage of the t3 pipeline that its age gives, and it was taken at most T
cycles after the last beat. The proof does not check the frame bytes, the checksums, the value of t3 or the
counters, which the transmitter's unit tests check.

Peer delay requester
~~~~~~~~~~~~~~~~~~~~

``lh_ptp_pdelay_req`` is proved with its timer cut to 4 bits, so a request is due every 16 cycles at most, and
every other input free. At most one request is open at a time, and a take never comes while one is open.
``o_preq_valid`` stays high from the due time until the take unless a clear withdraws it. Every taken request ends
in exactly one outcome counter (``CNT_SAMPLE``, ``CNT_MULTI``, ``CNT_EPOCH``, ``CNT_LOST`` or
``CNT_REQ_ABANDONED``), only while it is open, and within a bound of the timer period plus the arithmetic
pipeline. ``CNT_REQ_SENT`` moves at most once per request, and ``o_link_valid`` comes exactly with
``CNT_SAMPLE``. The cover task reaches each of the five outcomes and a request held past one whole period. The
proof does not check the sample's value, the checks on the descriptors or the registers of the last exchange,
which the unit tests check against their model.

Peer delay responder
~~~~~~~~~~~~~~~~~~~~

``lh_ptp_pdelay_resp`` is proved as built against a reference queue of two requests and a transmitter that keeps
to one frame at a time. At most two requests wait and ``o_waiting`` counts them. Each taken request gets its
Pdelay_Resp asked for exactly once, before anything else of it, and at most one Follow_Up, only after an ok report
of its Pdelay_Resp with t2 and t3 in one epoch. The fields of both answers, the Follow_Up's correction included,
equal the reference's, the valids are held until ready except after a clear, and every counter pulse comes with
its event. The cover task reaches all nine of its cover statements. These properties also run as concurrent
assertions in the responder's unit suite, which binds them, rather than in the formal simulation harness.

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
       ``tile64x64_deep`` proves that guarantee for the wrapper at the pairing table's shape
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
     - the ring size is a power of two and changes only while the ring is unused, from a reset or a clear
       up to the first tail write after it (a tail write holds the size from its own cycle on), as the
       top gives and its assertion checks. The tail moves only forward and never laps the fetch index, each response is a single beat for an accepted read, and a clear
       comes only from a stopped ring with no read in flight, as the top's drain logic gives
   * - ``lh_rec_dma_cpl``
     - a buffer is taken only with table room and no buffer open, bursts and closes go to the open buffer, a
       close gives at most one reason, a write-back is issued only when the unit asks for one and never
       in the cycle of a data burst, and at most 3 data bursts and 2 write-backs are in flight, as the
       burst writer gives (its proof shows the built limits of 32 and 4). Each write is logged after its
       issue, in issue order, and a data write with 1 to 8 beats, as the burst writer's command queue
       gives, which no proof covers. A B comes only for a logged write, because a write is logged as its
       last W beat is loaded and the memory may answer only after that beat. The ring size is a power of
       two that changes only in a clear or reset cycle and until the first buffer is taken after it, as
       the top's size rule gives, and a clear comes only from a drained ring (no buffer open, no write in
       flight, the table empty), as the top's drain logic gives
   * - ``lh_rec_dma``
     - a matcher record is lost exactly when it is offered outside ``RUNNING``, and a drop only comes
       with an offered record in ``RUNNING`` (source queue proof). The main FIFO is pushed only below
       64 records (intake proof), its count moves with the pushes and pops, and its head is valid
       only while it holds a record (main FIFO proof). Every B handshake is decoded as exactly one
       response of the kind of an outstanding write (``o_b_data`` or ``o_b_wb``), as the completion
       proof shows. The memory answers only a write whose address and last beat it has taken

   * - ``lh_rec_dma_ramq``
     - a push only while the count is below the depth, as the intake proof shows
   * - ``lh_rec_dma_e2e``
     - ``RING_LOG2`` is 1 (2 in ``ring4``) from the first cycle. The tail moves only forward and never past
       ``RING_HEAD``. The memory answers only a write whose address and last beat it has taken, and
       only an accepted read, with a single beat. The ``records`` task takes the completion unit's B
       decoding and the ``ring`` task the main FIFO's count and valid and the intake's room, each as
       in the top proof

Simulation
----------

Each checker is also written as concurrent assertions in ``dv/formal/<proof>_sva.sv``, bound into the same
unit with the same auxiliary registers. In simulation the followed item is picked by an LFSR and picked
again once it has left. The FIFO and main FIFO checkers take their followed entry from one shared
module, ``lh_follow_sva``, each with an LFSR seed of its own. The payload SRAM assumption of the matcher
proof is an assertion there, checked against the real RAM, and so is the scheduler's assumption on
``i_resp_accept``. The harness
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
resynced every few hundred cycles, so scrub visits find a pending entry only a few times a run (2 and 6 at
seeds 1 and 2 in ``make formal-sim``) and never one old enough to retire. The test logs those counts without a
minimum, and the same rule is checked with both outcomes by the matcher's own assertions in its unit tests.
The matcher's elapsed input carries a new mark with a chance of 0.6% in each cycle, so that about half of the
marks follow one in the same slot (36 of 68 at seed 1, 25 of 57 at seed 2), and the closing check asks for ten
new marks of each kind. The scheduler's port identity changes with a chance of 2% in each cycle, from a stream
of its own, and the closing check asks for ten Delay_Resps accepted after the identity changed under their
request (14 at seed 1 and 18 at seed 2).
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
there against the real units. The ring has eight entries and ``RING_LOG2`` stays at 3, resets included, so
the whole record writer never changes its ring size there. The stand-alone completion unit takes a new size
at each clear, and the stand-alone descriptor fetch takes a new
size at random while its ring is unused, as the top would, and the closing check asks for at least ten
such changes. The test checks that at least ten discards, discarded loss records, losses from responses, answered data bursts
and answered write-backs were seen.

The main FIFO's checker is bound into the whole record writer's main FIFO, at its built 64 entries on the
macros. There it checks the count, the valid, the prefetch buffer and the followed entry in the buffer, on its
way from the RAM and at the output, but not its RAM word, which the RAM proof covers. The ``lh_rec_dma_e2e``
checks are bound into the whole record writer too. They follow four records at a time, each picked by its own
LFSR from any of the four sources, so that enough of them meet a discard. The closing check asks for at least
ten followed main FIFO entries, ten records followed from the inputs to W and ten to a discard.

The harness also holds a parser and a Delay_Req transmitter, which draw from their own stream of random
numbers. The parser sees frames of every format (L2, IPv4 with an IHL of 5 or 6, IPv6, up to two tags) and
every message type, with truncated frames, wrong versions, timestamps of a second or more, fragments,
extension headers, other ports, MAC errors and random bytes, and with gaps between beats. The transmitter sees
requests while busy and idle, a MAC that stalls two beats in five, a sideband 0 to 40 cycles after the first
beat or none at all, stray sidebands, timeouts of 0 to 30 cycles, and frame register changes, rare at times and
in every cycle at others. The test checks that at least ten descriptors, drops and counted frames were seen, and
ten reports with t3, ten abandoned requests, ten first beats at the bound, ten stalled beats and ten reports of
frames during whose build a frame register changed.

Deliberate test bugs
--------------------

To show that the parser proof can fail, one deliberate test bug was applied to a copy of the RTL, and the proof
task was run on that copy outside the make targets. The formal simulation was also run at seed 1 on a copy of the
tree with that bug in. The transmitter's test bugs are F4 and F5 of the table further down. The register port and the burst writer's ``axi`` task were
tried the same way, against the prover only. The product files stay unchanged, and ``make formal`` does not run
these.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - proof
     - test bug
     - result
   * - ``lh_ptp_parse``
     - ``msg_valid_r <= judge_valid_r && accept`` becomes ``msg_valid_r <= accept``, so a descriptor can go
       out without a judged frame
     - the base case fails at step 5 on ``a_msg_when``. The simulation fails on ``a_msg_when``,
       ``a_count_msg`` and ``a_count_type``, and on the unit's own assertions
   * - ``lh_csr_axil``
     - ``rvalid_nxt = rd_select_r || (rvalid_r && !r_fire)`` becomes ``rd_select_r || rvalid_r``, so RVALID
       never falls
     - the induction fails on ``a_r_exact``, ``a_rvalid_r`` and ``a_ar_ready_idle``, so the task does not pass
   * - ``lh_rec_dma_burst`` ``axi``
     - ``aw_len_r <= 8'(len) - 8'd1`` becomes ``aw_len_r <= 8'(len)``, so AWLEN is one beat too long
     - the base case fails at step 3 on ``a_track_aw``
   * - ``lh_rec_dma_burst`` ``axi``
     - ``w_rec_last`` is also set at beat 6, so a 7- or 8-beat burst ends early
     - the induction fails on ``a_track_last`` (the base case of 4 steps is too short for a burst of seven beats),
       so the task does not pass

The main FIFO, completion and end-to-end checks were run in the same way against one deliberate one-line test
bug each, and the transmitter proof against two, listed in ``dv/formal/planted.tsv``. ``make formal-planted`` (``dv/formal/planted.sh``) applies each
to its own copy of ``rtl`` and ``dv/formal`` under ``build/formal/planted`` and fails unless the named task
finds a counterexample. The completion proof's base case needs more than its four steps to reach a write-back,
so its copy runs at depth 8.

.. list-table::
   :header-rows: 1
   :widths: 6 18 40 36

   * - bug
     - proof and task
     - change
     - result
   * - F1
     - ``lh_rec_dma_ramq`` ``d4``
     - the main FIFO reads ahead while the prefetch buffer and the read in flight already hold three
       entries (``<`` to ``<=`` in ``rd_en``)
     - counterexample, ``a_prefetch_room``
   * - F2
     - ``lh_rec_dma_cpl`` ``prove``
     - ``b_wb`` decoded from the head write alone, without the B handshake
     - counterexample, ``a_b_fire``
   * - F3
     - ``lh_rec_dma_e2e`` ``records``
     - the intake pops the head of every matcher queue that presents one, not only the granted one
     - counterexample, ``a_track_pop``
   * - F4
     - ``lh_ts_tx`` ``prove``
     - the frame unit copies the frame registers one cycle after the request, so a write in the request cycle
       reaches the frame
     - counterexample, ``a_frame_copy``. The formal simulation at seed 1 on a copy of the tree fails on
       ``a_frame_copy`` and on the frame unit's own UDP checksum assertion
   * - F5
     - ``lh_ts_tx`` ``prove``
     - the sum wait is one cycle longer, so the first beat comes 10 cycles after the request
     - counterexample, ``a_build_wait``. The formal simulation at seed 1 on a copy of the tree fails on
       ``a_first_beat_exact``, ``a_total_bound``, ``a_build_wait`` and the count invariants, and on the unit's own
       ``a_first_beat_fixed``

Not covered
-----------

No proof covers the rest of the timing path (the PTP engine past its Delay_Req scheduler, the servo, the pulse
per second) or the feed receive units. The stamper proof checks when a stamp leaves and whose it is, not its
time, its flags or the decision latency, which the stamper's unit tests check against the model. The histogram
proof follows bin counts only, not the header's totals, saturation flags, time or merged count. In the matcher
the proofs do not check the late and window decisions or the record contents against a reference, which the
matcher's unit tests do. The exactness of table stamps, with its full-width mark age, is checked only by the
matcher's own assertions and its unit tests, in simulation. In the counter they do not check that the bus time advances by the right amount, the slew
rate register, the addend clamp or the UTC offset, which the counter's unit tests do.

In the record writer they do not cover the completion unit's interrupt moderation and counters. The burst
writer's bounds, and the top's bounds at the AXI ports, rest on B responses that the completion unit decodes
as one response of the kind of an outstanding write. The completion proof shows that decoding under its own
assumptions, and one of them, that the burst writer logs its writes in issue order and with 1 to 8 beats, is
covered by no proof. The main FIFO is proved at depths 4 and 8, not at its built 64 entries.

The path of a record from the top's inputs to W, and ``RING_HEAD`` against the fetch index and the tail, are
checked only by the bounded ``lh_rec_dma_e2e`` tasks, so a fault that needs more than their depth from reset
(11 cycles for the records and 20 for the ring) is not found there. Within that depth the main FIFO holds only
a few records, and the ring is fixed at two or four descriptors. Induction was not tried on them, because it
would need the invariants of every kept unit at once, and the burst writer's record invariants alone take its
``records`` task over three minutes. The top's rule for the ring size (a new size only while the ring is
unused) is checked by its own assertions in simulation and not proved, and the ``lh_rec_dma_e2e`` tasks hold
``RING_LOG2`` fixed from the first cycle. The completion proof takes a new size only in a clear or reset cycle
and until the first buffer is taken after it, which the top's rule implies, because no buffer can be taken
before the tail write that freezes the size. The burst writer's addresses and buffer closing are checked only
by its own assertions in the unit tests.

The ``*_sva.sv`` files are bound only in the harness above, and the unit and top-level suites do not
yet include them. The burst writer's ``axi`` checks and the ``lh_csr_axil`` checker have no copy there yet
(``FORMAL_NO_SIM`` in the Makefile). The burst writer's own assertions check the AW and W hold rules and the
256-byte bound in simulation, and the register port's own assertions check its hold rules and one response per
request, but the WLAST count per burst is checked only by the prover.

The descriptor fetch's AR port has no proof of the AXI4 rules. Its own assertions check that ARVALID and
ARADDR hold in simulation. The register groups behind ``lh_csr_axil`` have no proof. The state machines of
the PTP engine's receive side, the servo sequencer and the pulse per second, and the FIFOs of the PTP engine's
queue and the pulse per second, have no proof either.

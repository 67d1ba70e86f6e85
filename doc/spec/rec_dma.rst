Record writer (lh_rec_dma)
==========================

The record writer takes 32-byte records from the two matchers and the two histogram units and
writes them into buffers that software hands over on a ring of descriptors in memory. Records
leave over the 256-bit AXI4 master in INCR bursts of up to eight beats. Each buffer is written
back with its byte count and a status word once every burst into it has been answered, and the
buffers complete strictly in ring order. A record that cannot reach memory is never dropped
silently: it is either reported by a loss record that reaches memory or added to a loss counter.

The unit runs on ``i_clk`` and holds every piece of control state in flops reset by the
synchronous active-low ``i_rst_n``. The main record FIFO sits in ``lh_ram_1r1w``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``i_tod`` (``tod_bus_t``)
     - in
     - Time bus. It is registered once on entry, and the loss records take their drop times
       from that copy. Reset clears the copy.
   * - ``i_cfg`` (``dma_cfg_t``)
     - in
     - Configuration from the register block. ``ring_reset`` and ``tail_wr`` are one-cycle
       pulses, and the other fields are levels.
   * - ``i_mrec_valid[f]``, ``i_mrec[f]``
     - in
     - Matcher records of feed f, one per cycle at most. There is no ready. Each offered record
       is taken, dropped or counted lost in the cycle it is offered.
   * - ``o_mrec_level[f]``
     - out
     - Records held in the 16-entry queue of matcher f (0 to 16), or 16 while the main FIFO
       holds 16 records or more. It depends on registers only.
   * - ``i_hrec_valid[f]``, ``o_hrec_ready[f]``, ``i_hrec[f]``
     - in/out
     - Histogram records of feed f, valid/ready. ``o_hrec_ready`` depends on the current
       ``i_hrec_valid`` of both histogram inputs (round robin), never the other way round.
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - AXI4 master, the same signals as on ``lh_tsu``.
   * - ``o_sts`` (``dma_sts_t``)
     - out
     - State, error report, head pointer, counters and the three event pulses.

Descriptors and buffers
-----------------------

A descriptor is 32 bytes in little-endian words. Descriptor n sits at ``RING_BASE + 32 * n``
(the low five bits of ``RING_BASE`` are ignored), and the ring holds ``2^RING_LOG2`` of them.
A ``RING_LOG2`` of 0 acts as 1, and values above 16 act as 16. The unit takes a new size only
while the ring is unused, see Ring size below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bytes
     - Field
     - Meaning
   * - 0 to 7
     - ``addr``
     - Buffer address. It must be a multiple of 256.
   * - 8 to 11
     - ``length``
     - Buffer length in bytes. It must be a multiple of 256 and at least 4096.
   * - 12 to 15
     - ``control``
     - Bit 0 (``DESC_CTRL_IRQ``) raises the completion interrupt at once for this buffer.
   * - 16 to 19
     - ``byte_count``
     - Written by the record writer: bytes of records that reached memory.
   * - 20 to 23
     - ``status``
     - Written by the record writer, see below. Software writes 0 when it posts.
   * - 24 to 31
     - reserved
     - Never read or written by the record writer.

The write-back is one beat to the descriptor address with ``WSTRB`` = ``0x00FF0000``, so it
changes bytes 16 to 23 only. Every write-back has ``DONE`` set, and the other bits say why the
buffer ended or what it holds.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Name
     - Set when
   * - 0
     - ``DONE``
     - always
   * - 1
     - ``ERROR``
     - the buffer was open when the ring stopped on an error, or a data burst into it was
       answered with an error, or answered at all after the first write error since the last
       ring reset
   * - 2
     - ``LOSS``
     - at least one loss record lies within its first ``byte_count`` bytes
   * - 3
     - ``BAD``
     - the descriptor broke the address or length rule; ``byte_count`` is 0
   * - 4
     - ``TIMEOUT``
     - the buffer was closed by the buffer timeout
   * - 5
     - ``RESET``
     - the buffer was open when a ring reset started

A buffer closed because it is full has ``DONE`` alone (plus ``LOSS`` where it applies). Only
the first ``byte_count`` bytes of a buffer are valid. In a buffer without ``ERROR`` that is
every byte written into it.

Software posts descriptors by writing ``RING_TAIL`` with the index after the last one posted.
The record writer keeps its own copy of the tail, masked to the ring size, from each write.
The ring is empty when the fetch index equals the tail, so software must keep one entry unused.
``RING_HEAD`` is the index after the last descriptor whose write-back has been answered.

Record path
-----------

Matcher inputs
~~~~~~~~~~~~~~

Each matcher input has a 16-entry queue, an open loss interval and one loss slot. A record
offered in cycle c is handled in cycle c by exactly one of these rules.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition in cycle c
     - Outcome
   * - state is not ``RUNNING``
     - counted lost (``cnt_lost[f]`` + 1)
   * - queue not full, and either no open interval or an empty loss slot
     - queued
   * - otherwise
     - dropped (``cnt_drop[f]`` + 1), added to the open interval

The open interval holds the drop count, the time of its first drop and the time and epoch of
its last drop. In any cycle with an open interval, an empty loss slot and no drop, the interval
moves into the slot (``cnt_loss_records`` + 1) and the slot notes how many records are queued
ahead of it. The loss record goes out after those records and before every record queued later.
A record arriving in the cycle the interval moves is queued behind the loss record. While the
slot is still full, records that arrive with an open interval are dropped too, because they
must not overtake the drops that the next loss record will report.

For example, with the queue full, records 100 to 104 are dropped in consecutive cycles. In the
next cycle without a drop, a loss record with count 5 enters the slot behind the 16 queued
records, and record 105 follows it.

The loss record (``rec_loss_t``) has ``rtype`` = ``REC_LOSS``, ``source`` = f, ``epoch`` = the
epoch of the last drop, ``count``, ``first_drop`` and ``last_drop``, and zero elsewhere.

A step does not close the open interval. An interval that spans a step carries the epoch of its
last drop only, and ``first_drop`` is the bus time of the first drop in its own epoch. So after a
backward step ``first_drop`` can be later than ``last_drop``. For example, a drop at
100.000 000 500 s in epoch 6, a step of -454 ns, and a drop one cycle later at 100.000 000 049 s in
epoch 7 give one loss record with count 2, epoch 7 and ``first_drop`` after ``last_drop``.

The loss slot takes no queue entry, so ``o_mrec_level`` counts records only. The matcher queues
drain in every state. Outside ``RUNNING`` their records and loss records are discarded and
counted as described under Accounting.

The matchers' scrubbers read ``o_mrec_level`` and hold their one-sided records back while it
(plus their own records in flight) is 8 or more. A queue level alone protects the queue but not
the memory side. With a 1 us write latency the 32 data bursts in flight carry about 0.75 records
per cycle, and line-rate lookups already take 0.53 of that. When a servo step ages every pending
entry at once, the two scrubbers take the rest, the main FIFO stays full, and each queue drains
only at its share of the memory rate. A frame of pairs then overflows the 8 entries that the gate
keeps free. We therefore report every matcher level as 16 while the main FIFO holds 16 records or
more, which is two full bursts waiting for the memory side. Both gates close, and the write
bandwidth goes to lookup records until the memory side catches up.

Arbitration and the main FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per cycle moves into the main FIFO (64 entries) through a register stage. A matcher
queue with a record at its head always wins over the histogram inputs, and each class takes
turns by round robin. A histogram input is granted only in ``RUNNING`` and only when neither
matcher queue has a record. Nothing is granted when the main FIFO and the stage are full.

Bursts
~~~~~~

The open buffer is the oldest descriptor taken from the cache. The next one is taken as soon
as no buffer is open, the ring is running and the completion table (8 buffers from open to
answered write-back) has room. A bad descriptor at the head of the cache goes straight to the
table as a closed buffer with ``BAD`` and is written back in its place in the ring.

Records in the main FIFO that are not yet part of a burst are *unassigned*. The room of a burst
is the number of beats to the next 256-byte boundary of the write address. A burst of
min(unassigned, room) beats is issued when the open buffer exists, the ring is running, fewer
than 32 data bursts are in flight, and either the unassigned records fill the room or the flush
timer has reached ``FLUSH_TIME``. The flush timer counts cycles in which at least one record is
unassigned and restarts at every burst. So a lone record waits ``FLUSH_TIME`` cycles, and no
record waits more than twice ``FLUSH_TIME``.

Buffers are 256-byte aligned multiples of 256 bytes, so every burst ends on or before the
buffer end and never crosses a 256-byte boundary. The W beats of a burst go out back to back,
because they are already in the FIFO. W beats may be presented before their AW is accepted.

A write-back takes the address channel ahead of a waiting data burst. At most four write-backs
are in flight, on slots of their own.

Closing and completing a buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The open buffer closes when

* the burst that fills it is issued,
* ``BUF_TIMEOUT`` cycles have passed since its last burst, it holds at least one burst and no
  burst is issued in that cycle (``TIMEOUT``),
* the ring leaves ``RUNNING`` (``RESET`` for a ring reset, ``ERROR`` for an error). This
  happens even when the buffer holds no record.

Records still unassigned when a buffer closes by timeout go into the next buffer.

A closed buffer is written back once every data burst into it has been answered and every
earlier buffer's write-back has been issued. A write-back whose B handshake is in cycle t
advances ``RING_HEAD`` and counts one completion in ``cnt_completions`` in cycle t + 1,
whatever its response. Status is sampled in the decode cycle of a register read, so a
``RING_HEAD`` read accepted in cycle t or later returns the new index.

With a free descriptor available, a record is in memory and its buffer written back within
2 x ``FLUSH_TIME`` + ``BUF_TIMEOUT`` + 2 x (memory write latency) + 20 cycles of being offered.

Interrupt
~~~~~~~~~

Completions are counted as pending from their write-back response on, and a timer counts the
cycles in which at least one completion is pending. ``evt_done`` pulses for one cycle, one cycle
after a cycle in which

* the pending count, with a write-back response of that cycle counted in, is at or above
  ``IRQ_COUNT`` (0 acts as 1),
* a write-back response completes a descriptor with ``DESC_CTRL_IRQ``, or
* ``IRQ_TIME`` is not 0, completions are pending and the timer has reached ``IRQ_TIME``.

A pulse clears the pending count and the timer, and it also covers a write-back response that
arrives in the cycle the timer fires. So a lone completion whose response arrives in cycle t, with
``IRQ_COUNT`` above 1, pulses in cycle t + ``IRQ_TIME`` + 2, and further responses before then
share that pulse. With ``IRQ_TIME`` at 0 only the count and the descriptor bit raise the
interrupt. Neither the pending count nor the timer is cleared by a ring reset.

The count is compared in every cycle, not only when a response arrives. Software that lowers
``IRQ_COUNT`` to the pending count or below therefore gets a pulse at once, even when no further
completion comes. A register write whose last handshake is in cycle h reaches the unit in cycle
h + 2, and ``evt_done`` then pulses in cycle h + 3. The pending count never passes 254, because
the count pulses once it reaches ``IRQ_COUNT``, which is at most 255.

``evt_err`` pulses two cycles after an error response (once when a B and an R error arrive in
the same cycle), and ``evt_drop`` one cycle after each cycle with a drop.

Ring states
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Behaviour
   * - ``STOPPED``
     - After a hard reset and at the end of a ring reset. Nothing is fetched or written.
       It moves to ``RUNNING`` in the cycle after ``ENABLE`` is seen high.
   * - ``RUNNING``
     - Normal operation. ``ENABLE`` is not looked at; a running ring is stopped by a ring reset.
   * - ``ERROR``
     - Entered on the first error response while running. No descriptor is fetched and no data
       burst is issued, but bursts already issued complete and every closed buffer is written
       back. Only a ring reset leaves it.
   * - ``RESETTING``
     - Entered on a ring reset from any other state. It ends in ``STOPPED``.

An error response whose handshake is in cycle t, while the state is ``RUNNING``, makes the state
``ERROR`` in cycle t + 2. Data bursts and descriptor reads that were decided in cycle t + 1 or
earlier still go out, so every data burst and descriptor read of the running ring is first
presented on AW or AR in cycle t + 2 at the latest. Write-backs go on in ``ERROR``.

A ring reset pulse is taken in any state except ``RESETTING`` and changes the state in the next
cycle. A descriptor read or data burst decided in the pulse cycle may still be presented in the next
cycle, and a descriptor it reads is not used. The pulse clears the error code and error address. It
wins over an error response in the same cycle, which is counted and pulses ``evt_err`` but changes
neither the state nor the error report, so the first error after the pulse is the one reported. In
``RESETTING`` and ``ERROR`` the unit

1. counts matcher records offered as lost and grants no histogram input,
2. closes the open buffer and lets the issued bursts finish,
3. discards unassigned records, loss records and open intervals into ``cnt_lost`` by source,
4. writes back every closed buffer in ring order, including those waiting for write-back.

A ring reset then waits until no AXI transaction is outstanding and every queue is empty, and in
that cycle clears the fetch index, the tail copy, ``RING_HEAD``, the descriptor cache and the
sticky write error. A tail write during ``RESETTING`` is lost, so software waits for
``STOPPED`` before posting again.

Ring size
---------

The fetch index, the tail copy, the write-back index and ``RING_HEAD`` all wrap at the ring
size, so the unit keeps its own copy of the size and changes it only while all four are at zero
and no descriptor read, burst or write-back is in flight. We call the ring unused from a hard
reset, and from the end of a ring reset, until the first tail write is taken. While the ring is
unused, and during a hard reset, the size in use follows ``i_cfg.ring_log2`` one cycle late: the
value of cycle c is in use in cycle c+1, unless ``tail_wr`` is high in cycle c. So a size that
is held through a hard reset never changes. The first tail write is masked with the
size in use in its own cycle, and it freezes that size. From then on ``RING_LOG2`` can still be
written and reads back the value written, but the size in use stays until the end of the next
ring reset. The cycle that ends a ring reset (the one that clears the fetch index) takes the
``ring_log2`` of that cycle, which is in use from the next cycle. A tail write in that cycle is
lost, like any tail write during ``RESETTING``.

On the register bus a ``RING_LOG2`` write in cycle w reaches ``i_cfg.ring_log2`` in cycle w+1,
and the size is in use in cycle w+2. The register block raises ``tail_wr`` one cycle after a
``RING_TAIL`` write, so even a tail write in cycle w+1 is masked with the new size. The usual
order after a hard reset (``RING_LOG2``, then ``RING_TAIL``, then ``ENABLE``) therefore needs no
ring reset, and neither does a new size written after a ring reset has ended.

.. list-table:: A ``RING_LOG2`` write in each ring state
   :header-rows: 1
   :widths: 36 64

   * - State at the write
     - Size in use
   * - ``STOPPED``, unused
     - the new size, from the second cycle after the register write
   * - ``RUNNING``, unused (``ENABLE`` set before the first tail write)
     - the new size, as in ``STOPPED``. Nothing is fetched or written before a tail write, so
       the change is safe and software may post in either order
   * - ``STOPPED`` after a tail write
     - unchanged until the end of the next ring reset, which takes the register's value then
   * - ``RUNNING`` after a tail write
     - as above
   * - ``ERROR``
     - as above
   * - ``RESETTING``
     - the end of this ring reset takes the register's value, so the new size is in use once
       the state is ``STOPPED``

Software that wants a new size after the first tail write therefore writes ``RING_LOG2`` and
pulses ``RING_RESET``, in either order, and waits for ``STOPPED`` before it posts again. No
write is lost at the end of a ring reset: one that reaches ``i_cfg.ring_log2`` after the
clearing cycle finds the ring unused. A ``RING_LOG2`` write that is not followed by a ring
reset stays in the register and takes effect at the next ring reset, whenever that comes.

Errors
------

Any response other than ``OKAY`` is an error. The first error since the last ring reset sets the
error code and address, and each error increments ``cnt_bresp_err`` or ``cnt_rresp_err``.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Error
     - Code
     - Address and effect
   * - data burst B
     - ``0x1r``
     - Address of the burst's first beat. From this response on, every data response (OKAY or
       not) credits no bytes and counts its records lost, and its buffer gets ``ERROR``.
   * - write-back B
     - ``0x2r``
     - Descriptor address. The records credited to that buffer are counted lost, because
       software never sees its status. The head still advances. Later data responses are
       treated as after a data error.
   * - descriptor R
     - ``0x3r``
     - Descriptor address. That descriptor and later ones are not used. Bursts already issued
       complete and are credited normally.

In each code r is the two-bit response. Because every write uses AWID 0, responses return in
issue order. So after a write error the buffers complete in ring order: the buffer holding the
failed burst gets ``ERROR`` and the bytes of the bursts before it, every later buffer that
was written into gets ``ERROR`` and zero bytes, and earlier buffers whose bursts were all
answered before the error complete normally.

For example, buffer K is full with its last 10 bursts unanswered and buffer K+1 is open with
14 bursts in flight, and the first of the 10 fails. K completes with ``DONE | ERROR`` and
``byte_count`` = 256 x 6 (its first six bursts), and K+1 with ``DONE | ERROR`` and 0 bytes. The
records of the failed burst, of the nine after it and of the 14 bursts of K+1 are counted lost.

Accounting
----------

For each source s, once the unit is idle, this identity holds (counters wrap at 2^32 and the
identity holds modulo 2^32):

  records produced by s = records of s in the first ``byte_count`` bytes of every buffer whose
  write-back reached memory + the counts of the loss records of s in those bytes +
  ``cnt_lost[s]``

For a histogram source, "produced" counts accepted records, and there are no loss records.

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Case
     - Counted in
   * - matcher record offered outside ``RUNNING``
     - ``cnt_lost[s]`` + 1
   * - matcher record dropped at a full queue
     - ``cnt_drop[s]`` + 1, later reported by a loss record
   * - queued record or histogram record discarded by a ring reset or an error
     - ``cnt_lost[s]`` + 1
   * - loss record discarded, or open interval dropped by a ring reset or an error
     - ``cnt_lost[s]`` + its count
   * - record or loss record in a burst answered with an error, or answered after one
     - ``cnt_lost[s]`` + 1 or + its count
   * - record or loss record credited to a buffer whose write-back failed
     - ``cnt_lost[s]`` + 1 or + its count

``cnt_lost`` changes two cycles after the event and ``cnt_drop`` one cycle after.
``cnt_drop[s]`` equals the sum of all loss intervals of s, delivered or lost.

Other counters: ``cnt_records`` counts record beats (loss records included) of data bursts
credited with an OKAY response, ``cnt_bursts`` data bursts issued, ``cnt_bad_desc`` bad
descriptors taken, and ``cnt_completions`` write-back responses. ``cnt_bursts`` counts a burst one
cycle after its address is first presented on AW, and ``cnt_records`` counts a burst two
cycles after its B response.

AXI use
-------

All transactions use ID 0, ``AxSIZE`` = 32 bytes, INCR, normal (not exclusive) access with
``AxLOCK`` = 0, ``AxCACHE`` = ``0b0011`` and ``AxPROT`` = 0. Descriptor reads are single beats (``ARLEN`` = 0), up to eight in flight.
``RREADY`` is always high. ``BREADY`` is high while a write awaits its response, from the cycle
after its last W beat is first presented, which is the earliest cycle a response may come.
At most 32 data bursts and 4 write-backs are in flight, counted from AW issue to B.

Reset
-----

A hard reset returns to ``STOPPED`` with every counter, pointer and queue cleared. AXI
transactions in flight are abandoned, so the memory side must be reset with the unit. In the
first cycle after reset a matcher record is counted lost, ``o_hrec_ready`` is low and no AXI
valid is high. Reset also clears the unit's copy of the time bus, so after a one-cycle reset no
loss record can take a drop time from before it. ``RING_BASE`` and the timing
fields must only change while the ring is ``STOPPED``. The unit takes two cycles to follow a
new ``RING_BASE``, so it must be written at least two cycles before ``ENABLE`` is set, which
the register block's write timing ensures.

Implementation
--------------

The AW ready of the memory side arrives late in the cycle, so it decides only whether a write
command is pushed into the 8-entry command queue, and moves its pointers. The free entry at the
queue's write pointer takes the command in every cycle, pushed or not.

Each W beat's record weight is steered to its source's field as the beat is loaded, and the burst
sums are formed one cycle later from registers alone. In the completion unit, a data response
adds its weights and bytes to those of the last credited response when both are for the same
buffer, and to zero otherwise, instead of to the table entry. This is exact because the buffers
take their bursts one after another and the responses come in AW order, so the credits of a buffer
come in one run. Whether the head write continues the last run is decided as it becomes the head,
and the head's buffer address is read from the table then too. An assertion compares the bases
with the table at every data response.

The record writer's parameters set the depth of each matcher queue (``MATCH_QUEUE_DEPTH``, 16), of the
main FIFO (``MAIN_FIFO_DEPTH``, 64, a power of two) and the number of data bursts in flight
(``DATA_BURSTS``, 32). The defaults give the design described here. They may only be lowered, and
only the layout of the whole unit lowers them (the build page). The completion unit's parameter
``LOG_DEPTH`` is the number of writes its log holds, which the record writer sets to ``DATA_BURSTS``
plus the 4 write-backs, 36 by default. The formal proof of the completion unit sets it lower.

Verification
------------

The unit testbench (``make test-dma``, suite ``dma``) drives the unit with its own AXI memory
model (programmable read and write latency, random ready, error responses by transaction) and a
software ring model, on two fixed seeds and from a random initial state. The memory model
checks the AXI rules above, and every test checks the accounting identity, per-source order,
and that each gap in a matcher's sequence is explained by the loss record before it (exactly,
in the tests without discards).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - ``test_quiet_feed``
     - lone records from each source become visible within the bound above; one interrupt
       per completion
   * - ``test_full_ring_drops``
     - exhausted ring, drops and loss records, histogram records waiting
   * - ``test_ring_reset_mid_traffic``
     - ring reset with bursts in flight, and with a frozen loss record queued (its count is
       kept in ``cnt_lost``)
   * - ``test_bresp_error_ring_order``
     - a failed burst in a full buffer with the next buffer open, at 0.55 records per cycle
       and 1 us latency
   * - ``test_ring_reset_meets_bresp_error``
     - a data burst answered with an error in the cycle of a ring reset pulse leaves no error
       report, and the next run's first error is reported
   * - ``test_rresp_error``
     - a failed descriptor read
   * - ``test_writeback_error``
     - a failed write-back
   * - ``test_bad_descriptors``
     - misaligned, short and ragged buffers between good ones
   * - ``test_hist_while_stopped``
     - histogram records while stopped, with an exhausted ring and in the error state
   * - ``test_line_rate_latency``
     - 0.55 records per cycle with 1 us read and write latency and 4 KB buffers: no drop
   * - ``test_scrubbers_behind_lookups``
     - two matcher sources at 0.53 records per cycle of lookups whose scrubbers retire an entry in
       every cycle the gate allows, with 1 us latency: no drop and no loss record
   * - ``test_hard_reset_mid_traffic``
     - hard reset with bursts in flight, and a record in the first cycle after it
   * - ``test_irq_time``
     - ``IRQ_TIME`` moderation: lone and grouped completions pulse by time, a run of bad
       descriptors by count, then traffic with flagged descriptors. Every ``evt_done`` pulse is
       compared, to the cycle, with the rule under Interrupt applied to the observed write-back
       responses.
   * - ``test_desc_irq_flag``
     - ``DESC_CTRL_IRQ`` with ``IRQ_TIME`` at 0: pending completions below ``IRQ_COUNT`` never
       pulse, a flagged buffer pulses one cycle after its response and restarts the count, and
       flagged bad descriptors pulse too
   * - ``test_irq_count_lowered``
     - ``IRQ_COUNT`` lowered to the pending count and to 0 with ``IRQ_TIME`` off, each pulsing one cycle
       after the unit sees it, 255 completions at a count of 255, and ``RING_HEAD`` against every
       write-back response to the cycle
   * - ``test_error_stop_latency``
     - a data burst error and a descriptor read error in traffic: the state and every new AW and AR
       around the response, to the cycle
   * - ``test_min_latency``
     - write and read responses in the first cycle allowed, with random ready on AW, W and B
   * - ``test_short_reset_drop_times``
     - a one-cycle reset during drops, with the harness bus restarting from zero and a record in
       the first cycle after it, then drops as soon as the queues fill: every later loss record
       carries drop times from after the reset

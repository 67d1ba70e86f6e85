Pulse per second and event capture (lh_pps)
===========================================

``lh_pps`` drives the pulse-per-second output from the time bus and stamps rising edges of an external event
input. Both work from the unit's registered copy of the bus. The pulse is not made by watching the seconds
change, which would put it at least two cycles late. Instead we compare the bus's remaining time in the second
with the distance the counter covers in the next few cycles, found from the addend, and start the pulse when the
boundary is exactly the programmed lead plus the pipeline depth away. The event path passes the pin through the
synchronizer, stamps each rising edge with the bus copy less the synchronizer's delay at the current addend, and
queues the stamps in a 16-entry FIFO that software reads through the registers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``i_clk``
     - logic
     - Core clock, 333 MHz
   * - ``i_rst_n``
     - logic
     - Synchronous reset, active low
   * - ``i_tod``
     - ``tod_bus_t``
     - Time bus from ``lh_tod``
   * - ``i_addend``
     - logic [39:0]
     - Addend in use (``tod_sts_t.addend``), 2^-32 ns per cycle
   * - ``i_cfg``
     - ``pps_cfg_t``
     - Configuration levels, and the ``evt_pop`` pulse
   * - ``i_locked``
     - logic
     - Servo lock, a level
   * - ``i_ext_event``
     - logic
     - External event pin, asynchronous
   * - ``o_pps``
     - logic
     - Pulse per second, registered
   * - ``o_sts``
     - ``pps_sts_t``
     - Status, counters and event pulses, registered, and the FIFO head through the FIFO's read mux

.. list-table:: ``pps_cfg_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``enable``
     - Pulses may start
   * - ``lock_gate``
     - Pulses start only while ``i_locked`` is 1
   * - ``lead`` (12 bits)
     - Cycles by which the pulse rises ahead of the bus second, 0 to 4,095
   * - ``width`` (32 bits)
     - Pulse length in cycles. 0 gives one cycle, as does 1.
   * - ``evt_enable``
     - Rising edges of the event pin are captured
   * - ``evt_pop``
     - One-cycle pulse that removes the FIFO head

Conventions
-----------

Cycle 0 is the first cycle in which ``i_rst_n`` is high. bus(x) is ``i_tod`` in cycle x and a(x) is ``i_addend``
in cycle x. For the rules below, cycles before 0 have bus(x) = 0 with epoch 0 and no flags, a(x) = 3.0 ns,
``lead`` = 0, and every ``i_cfg`` level and ``i_locked`` at 0. A value "in cycle n" is what a flop holds during
cycle n, and the pin is "high in cycle c" when it is high at the rising clock edge that ends cycle c. Times are
written as integers: tail(x) = ns(x)·2^16 + subns(x) is the position of bus(x) in its second, in 2^-16 ns, and
C = 10^9·2^16 is one second in the same unit.

Pulse position
--------------

The unit looks N = ``lead`` + 4 cycles ahead. The 4 is its own depth: the bus copy, the compare, the claim and
the pulse register. For every bus cycle x,

``T(x) = ((lead(x-4) + 4) · a(x-4)) >> 16`` and ``hit(x) = tail(x) ≥ C - T(x)``.

T is N addends in 2^-16 ns, truncated, computed from the ``lead`` and addend of cycle x-4. hit(x) says that the
bus is no more than N increments short of the next second. The unit keeps the last claimed second L (reset 0)
and decides in cycle x+2:

- claim the next second if hit(x) and sec(x)+1 (modulo 2^48) differs from L, or else
- claim the current second if bus(x) is the first cycle of a forward step or set (``stepped`` is 1 and sec(x) is
  above sec(x-1)) and sec(x) differs from L.

A claim sets L to the claimed second from cycle x+3, whether or not a pulse follows. The pulse starts if, in
addition, ``enable`` was 1 in cycle x+1, ``lock_gate`` was 0 or ``i_locked`` was 1 in cycle x+1, and ``o_pps`` is
low in cycle x+3. It is then high in cycles x+4 to x+3+w, where w is ``width`` of cycle x+2 or 1 if that is 0,
and ``cnt_pulses`` counts it in cycle x+4. Once started a pulse always runs its full width, whatever happens to
the enables, the lock or the bus.

In normal running the addend is steady, rem(x) = C - tail(x) falls by a each cycle, and the first cycle with
hit is x = m - N, where m is the first bus cycle of the new second (the one with ``sec_edge``). So ``o_pps``
rises in cycle m - ``lead``, and with ``lead`` = 0 it rises together with the bus second. For example, at the
nominal 3.0 ns and ``lead`` = 10, T is 42 ns, the pulse is decided on the bus cycle that reads 999,999,958 ns or
more, and it rises ten cycles before the bus reads the new second.

The bus truncates the time to 2^-16 ns and T is truncated as well. When N·a is not a whole number of 2^-16 ns,
a remaining time that lies above T by less than the bus's lost low bits is not yet a hit, and the pulse rises one
cycle later, in m - ``lead`` + 1. With the nominal addend N·a is always whole and this never happens. With other
addends it happens for about (N·a mod 2^16)/a of the seconds, below 1 in 190,000. The prediction also uses the
addend in use rather than the bus's increment, so during a slew (at most 1/512 of the addend per cycle) or in the
few cycles after an addend change the pulse can move by a cycle, and by up to N/512 cycles for a long lead under
a slew at the full limit.

Steps and sets
--------------

Every second gets at most one pulse in a row, and a step or set gives one clean pulse or none, never a short
one. The cases follow from the rules above:

- A step or set that lands inside the window of the next second (hit in its first cycle) claims that second at
  once. The pulse rises four cycles after the bus first shows the step, fewer than ``lead`` cycles ahead of the
  boundary, or even after it when the step lands within three increments of it.
- A forward step or set across one or more boundaries, landing outside the window, claims the second it lands in
  and gives one pulse four cycles after the bus shows it, unless that second already had its pulse.
- A backward step or set gives no pulse by itself. A step back from just after a boundary into the window before
  it finds that second already claimed, so the boundary does not pulse again when the counter reaches it.
  Only the last claimed second is remembered, so a step back by more than one second pulses again at the
  seconds it repeats.
- A step that stays within its second changes nothing, except that a step into the window claims the next
  second early, as above.
- A claim that meets a pulse still high is used up without a pulse, so pulses never merge and there is at
  least one low cycle between them.

Forward and backward are judged on the seconds as unsigned numbers, so a step across the wrap at 2^48 seconds
counts as backward.

The same holds at the start. After reset L is 0, so the first boundary of a counter started from zero is
claimed at second 1, and a set to a calendar date claims the date's second and pulses once if enabled.

Enable and lock
---------------

``enable``, ``lock_gate`` and ``i_locked`` act only on the start of a pulse. While they forbid it, claims still
advance L, so a pulse enabled in the middle of a window waits for the next second instead of rising late.

Event capture
-------------

The pin passes ``lh_sync2`` (two flops, reset to 0) and an edge register, and the unit keeps the bus copy that
every unit keeps. A rising edge in cycle c0 means the pin is high in c0 and low in c0-1, where the pin counts as
low before cycle 0, so a pin already high during reset gives an edge in cycle 0. The edge is taken if
``evt_enable`` was 1 in cycle c0+1, and the capture is formed in cycle c0+3 from the bus copy and the addend copy
of that cycle, which hold bus(c0+2) and a(c0+2).

The capture therefore sees the bus two cycles after the cycle in which the pin rose. The pin crosses three flops
before the capture (the synchronizer's two and the edge register) and the bus copy is one flop behind the bus. We
take that delay off at the addend in use:

``V = bus(c0+2) - d`` with ``d = (2 · a(c0+2)) >> 16`` in 2^-16 ns,

normalized to (sec, ns, subns), and V = 0 when bus(c0+2) is less than d. The entry holds V and epoch(c0+2).
With a steady increment equal to the addend, V is bus(c0), or bus(c0) plus 2^-16 ns when the truncated low bits
of the bus carry. For example, a pin that rises in the cycle in which the bus reads 5.000000300 s at the nominal
addend is stamped 5.000000300 s, because the capture reads 5.000000306 s and d is 6 ns. An edge in cycle 0
after a reset of the whole block is stamped 0, because the bus still reads 0 two cycles later.

The entry is pushed in cycle c0+5. If the FIFO then holds 16 entries the capture is dropped, even if a pop falls in
the same cycle, and ``cnt_overflow`` counts it and ``evt_overflow`` is high in cycle c0+6. Otherwise the entry
shows in ``evt_level`` from cycle c0+6 and ``cnt_events`` counts it and ``evt_event`` is high in cycle c0+6.
Edges can arrive every second cycle and each one is taken.

``evt_pop`` in cycle p removes the head, so ``evt_level`` is one lower in cycle p+1. A pop on an empty FIFO does
nothing. ``evt_time`` and ``evt_epoch`` show the head while ``evt_valid`` (level above 0) is 1 and read 0
otherwise.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - After reset
   * - ``pulse``
     - ``o_pps``
     - 0
   * - ``locked``
     - ``i_locked`` of the cycle before
     - 0
   * - ``last_sec``
     - The last claimed second L
     - 0
   * - ``evt_valid``, ``evt_level``
     - FIFO not empty, and entries in it (0 to 16)
     - 0
   * - ``evt_time``, ``evt_epoch``
     - FIFO head
     - 0
   * - ``cnt_pulses``
     - Pulses started
     - 0
   * - ``cnt_events``
     - Captures stored
     - 0
   * - ``cnt_overflow``
     - Captures dropped with the FIFO full
     - 0
   * - ``evt_event``, ``evt_overflow``
     - One-cycle pulses for the interrupt status (``IRQ_PPS_EVENT``, ``IRQ_PPS_OVERFLOW``)
     - 0

Every copy the unit keeps of its inputs is reset, so a one-cycle reset leaves nothing of the time before it.

Latency summary
---------------

.. list-table::
   :header-rows: 1

   * - Cause
     - Effect
   * - bus cycle x with a claim
     - L in x+3, and if the pulse starts, ``o_pps`` and ``cnt_pulses`` in x+4
   * - ``lead`` or ``i_addend`` in cycle y
     - T of bus cycle y+4
   * - ``enable``, ``lock_gate``, ``i_locked`` in cycle y
     - the claim of bus cycle y-1 (made in y+1)
   * - ``width`` in cycle y
     - the pulse of bus cycle y-2 (starting in y+2)
   * - pin rising in cycle c0
     - ``evt_level``, ``cnt_events`` and ``evt_event``, or the overflow, in c0+6
   * - ``evt_pop`` in cycle p
     - ``evt_level`` and head in p+1

Registers
---------

The register group sits at ``CSR_PPS_BASE`` (0x0B00). Control registers take effect in the cycle after the
write is taken, ``i_cfg`` being driven from flops of the group. The FIFO is read as four words from the head.
Reading ``EVT_NS`` latches the head, its epoch and whether the FIFO held an entry. ``EVT_SEC_LO``, ``EVT_SEC_HI`` and
``EVT_SUBNS`` return the latched copy, and reading ``EVT_SUBNS`` pops the entry when the latch holds one and then
marks the latch empty, so a second read of it pops nothing. Software reads the four words in order and finds in
bit 31 of ``EVT_SUBNS`` whether the words were an entry. A pop reaches the unit in the cycle after the read of
``EVT_SUBNS``, so ``EVT_NS`` must not be read in that same next cycle (reads over the AXI4-Lite port are further
apart). ``LAST_SEC_LO`` latches ``LAST_SEC_HI`` in the same way.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``PPS_CTRL``
     - RW
     - 0
     - bit 0 ``enable``, bit 1 ``lock_gate``, bit 2 ``evt_enable``
   * - 0x04
     - ``PPS_LEAD``
     - RW
     - 0
     - bits 11:0 ``lead`` in cycles
   * - 0x08
     - ``PPS_WIDTH``
     - RW
     - 33,333,333
     - ``width`` in cycles (reset 100 ms)
   * - 0x0C
     - ``PPS_STATUS``
     - RO
     - 0
     - bit 0 ``pulse``, bit 1 ``locked``, bit 2 ``evt_valid``, bits 12:8 ``evt_level``
   * - 0x10
     - ``PPS_LAST_SEC_LO``
     - RO
     - 0
     - L bits 31:0, latches the upper bits
   * - 0x14
     - ``PPS_LAST_SEC_HI``
     - RO
     - 0
     - bits 15:0 latched L bits 47:32
   * - 0x20
     - ``PPS_EVT_NS``
     - RO
     - 0
     - head ns, latches the entry
   * - 0x24
     - ``PPS_EVT_SEC_LO``
     - RO
     - 0
     - latched seconds bits 31:0
   * - 0x28
     - ``PPS_EVT_SEC_HI``
     - RO
     - 0
     - bits 15:0 latched seconds bits 47:32
   * - 0x2C
     - ``PPS_EVT_SUBNS``
     - RO, pops
     - 0
     - bits 15:0 latched subns, bits 19:16 latched epoch, bit 31 latched valid
   * - 0x30
     - ``PPS_CNT_PULSES``
     - RO
     - 0
     - ``cnt_pulses``
   * - 0x34
     - ``PPS_CNT_EVENTS``
     - RO
     - 0
     - ``cnt_events``
   * - 0x38
     - ``PPS_CNT_OVERFLOW``
     - RO
     - 0
     - ``cnt_overflow``

Assertions
----------

The RTL checks with concurrent assertions that a started pulse counts down its width and then drops, that the
pulse rises only from a claim, that every stamp plus the delay equals the bus copy it was taken from (or the
stamp is zero and the copy was below the delay), and that stamps keep their ns below 10^9. ``lh_fifo`` checks
that it is never pushed when full or popped when empty, and the register group checks that a pop lasts one
cycle and follows a read of ``EVT_SUBNS``.

Unit testbench
--------------

The testbench in ``dv/unit/pps`` drives the time bus cycle by cycle from a Python bus model, runs ``lh_pps``
behind its register group, and compares ``o_pps`` and every status field in every cycle with a model written
from this section. The register offsets come from the C header. It runs with ``make test-pps`` on seeds 1
and 2, from a random initial state. Besides the model, the tests check the results against the bus itself:
the pulse against the first bus cycle of the second for leads 0 to 4,095 at the nominal addend (exactly
``lead`` cycles ahead) and at twelve other addends (``lead`` cycles ahead, or one later exactly where the
counter's hidden low bits call for it), a constructed case of each kind, widths 0 to 2,999, enable and lock
gating including changes in the middle of a window and of a pulse, steps landing from fourteen increments
before to nine after a boundary from outside and inside the window, backward steps after a boundary, sets
to a calendar date, into a window, backward and during a pulse, stamps against the bus of the pin's cycle
(equal, or one 2^-16 ns above) under five addends and across a second boundary, a burst of twenty edges two
cycles apart (sixteen stored, four overflows), a capture dropped by a full FIFO despite a pop in its push
cycle, an edge in the first cycle after reset with the counter restarted and running and with the pin held
through reset, a one-cycle reset at power-up from the random state and one in mid-operation, and 30,000 cycles of
random commands, steps, sets, edges and reads.

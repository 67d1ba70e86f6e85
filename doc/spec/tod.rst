Time-of-day counter (lh_tod)
============================

``lh_tod`` keeps the block's time and publishes it on the time bus. Inside, a counter adds a rate addend
every cycle, nominally 3.0 ns with a resolution of 2^-32 ns. The published time is the counter plus a phase
offset. A step changes the offset, a set reloads the counter and clears the offset, and a slew spreads a
correction over many cycles by adjusting the per-cycle increment. Every unit takes its time from the bus, so
everything in this section is about predicting the bus cycle by cycle.

The counter's 112-bit add is split into three lanes (fraction, nanoseconds, seconds), each taking the
registered carry of the lane below. The offset is added in the same skewed form with the offset delayed per
lane, and the lanes are re-aligned before the bus register. The bus never shows a half-carried or
half-stepped value. Steps and sets go through a short pipeline of their own, off the counter's path, and
reach every lane in the same cycle. Seconds are added in two 24-bit halves wherever they are summed (the
counter, the offset, the step check and the UTC seconds), with the carry between the halves taken from a
register, because a 48-bit ripple add does not fit in one cycle. The same reason shapes the slew logic. The
64-bit negates of the slew amount and of the remaining amount skip their carry from byte to byte (a new
amount is registered together with its byte carries), the lesser of the slew rate and the limit is
registered ahead of the countdown, and the step joins the increment through a carry-select add whose upper
half is formed for both carries. Each ns lane tests its wrap at 10^9 with a single add, because the addend's
and the offset's ns are also held in registers with 10^9 already taken off. None of this shows in the timing
below.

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
   * - ``i_cfg``
     - ``tod_cfg_t``
     - Commands from the register block. The ``*_wr`` and ``snap_req`` members are one-cycle pulses and the
       fields that go with them are read only in the pulse cycle. ``slew_rate`` is a level and is read in
       every cycle.
   * - ``i_servo``
     - ``servo_cmd_t``
     - Commands from the servo. ``own`` is a level, ``addend_wr`` and ``step_wr`` are one-cycle pulses read
       with their fields in the pulse cycle.
   * - ``o_tod``
     - ``tod_bus_t``
     - Time bus, registered
   * - ``o_elapsed``
     - ``elapsed_t``
     - Step-free elapsed count in ns and its mark, registered
   * - ``o_sts``
     - ``tod_sts_t``
     - Status, counters and event pulses, all registered

Conventions
-----------

Cycle 0 is the first cycle in which ``i_rst_n`` is high. A value "in cycle n" is what a flop holds during
cycle n. A pulse "in cycle k" is high during cycle k and acts at the rising edge that ends it. Pulses in
cycles with ``i_rst_n`` low are ignored, and a pulse in cycle 0 is taken normally.

Times inside the counter are integers in units of 2^-32 ns. A bus time (sec, ns, subns) is formed from such
a value V by ``ns_total = V >> 32``, ``sec = ns_total / 10^9`` (modulo 2^48), ``ns = ns_total mod 10^9`` and
``subns = V[31:16]``. The subns field is truncated, never rounded.

Published time
--------------

Three sequences describe the bus.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - A(n)
     - Counter value in cycle n. A(0) = 0 and A(n+1) = A(n) + e(n).
   * - e(n)
     - Increment of cycle n, e(n) = c(n-2) + σ(n-1)·s(n-1), where c is the addend in use, s the slew step
       and σ(n) the sign (+1 or -1) of the slew amount loaded last, as held in cycle n. At reset e(0) = 3.0 ns,
       c(n) = 3.0 ns for n < 0 and σ = +1.
   * - O(n)
     - Phase offset in cycle n, a signed value with a whole number of 2^-16 ns. O(0) = 0.

The published value is P(n) = A(n) + O(n), and the bus shows it four cycles later:
``o_tod.now`` in cycle m is P(m-4) in the format above, and 0 for m < 4. Since P(0) = 0, the bus reads 0 in
cycles 0 to 4, 3 ns in cycle 5, 6 ns in cycle 6, and so on, until a command changes something.

Rate addend and clamp
---------------------

The addend is a 40-bit value, 8 bits of ns and 32 bits of fraction. A write (``addend_wr``) records the
requested addend and a range write (``clamp_wr``) records ``addend_min`` and ``addend_max``, both in the cycle
after the pulse. One cycle later the addend in use c is recomputed as the requested addend clamped to the
range. A value below the minimum gives the minimum, otherwise a value above the maximum gives the maximum, so
a range with its minimum above its maximum gives the minimum for low values and the maximum for the rest.
A range write re-clamps the last requested addend.

With a pulse in cycle k, c changes in cycle k+2, and ``cnt_clamp`` counts one in cycle k+2 if the clamped
value differs from the requested one. Pulses of both kinds in one cycle cause one recomputation. The new
addend first sets e(k+4), so the bus increment from cycle k+8 to k+9 is the first at the new rate.
``o_sts.addend`` shows c.

Slew
----

A slew write (``slew_wr``) gives a signed 64-bit amount V in 2^-16 ns. The remaining amount R is kept in
2^-32 ns. With the pulse in cycle k, R(k+2) = abs(V)·2^16, s(k+2) = 0 and σ(k+2) is the sign of V. In every
later cycle without a new load,

``s(n) = min(R(n-1), r(n-1), λ(n-1))`` and ``R(n) = R(n-1) - s(n)``,

where r(n) is ``slew_rate`` as sampled at the start of cycle n (the input of cycle n-1, in 2^-32 ns per
cycle) and λ(n) = c(n) >> 9 is the limit, 1/512 of the addend in use. The first slewed increment is e(k+4),
seen between bus cycles k+8 and k+9. When nothing interferes, the steps add up to exactly abs(V)·2^16.

The limit keeps message stamps in order. During a slew the bus runs at e/c of the rate that the addend alone
gives, while a stamp adds its end offset at the nominal byte time. If the bus ran much slower, the first message of a frame
could be stamped before the last message of the frame before. Between two SOFs the bus covers at least
(1 - 1/512) of the wire time of the frame plus its 20 bytes of preamble and gap, and that is more than the
frame itself for every frame up to 10,000 bytes. The limit also keeps the increment positive, so the bus
moves forward during any slew, and it holds when the addend changes in the middle of one.

A new slew write replaces whatever remains. At its load cycle k+2, R takes the new amount and s is 0, so the
old remainder is dropped. The old slew's last step s(k+1) still enters e(k+2), with the old sign σ(k+1).

A set cancels a slew. At the set's load cycle L, R(L) = 0, s(L) = 0 and e(L) = c(L-2), so the step computed
in cycle L-1 is dropped too. When a set and a slew load fall in the same cycle, the set wins.

``o_sts.slew_remain`` in cycle n is σ(n-1)·⌊R(n-1)/2^16⌋, truncated toward zero, and ``o_sts.slew_active`` is
R(n-1) ≠ 0.

For example, with the nominal addend and ``slew_rate`` set to 0x0100_0000 (2^-8 ns), a slew of -10 ns runs
for 2,560 cycles with increments of 2.99609375 ns, and the bus then reads 10 ns less than it would have. A
``slew_rate`` above the limit (0x0180_0000 at the nominal addend) is held to the limit.

Step
----

A step (``step_wr``) adds D = step_sec·10^9 + step_ns + step_subns/2^16 ns to the offset, with step_sec
signed. So -1.5 ns is step_sec = -1, step_ns = 999,999,998, step_subns = 0x8000.

With the pulse in cycle k, the step is refused if ``step_ns`` is 10^9 or more, or if ``o_tod.now`` of cycle k
plus D is below zero. Otherwise the new offset is swapped in whole, O(k+3) = O(k+2) + D, and ``cnt_step``
counts it in cycle k+3. The bus shows the step from cycle k+7, which has ``stepped`` set.

A step that brings the cycle-k bus time to exactly zero is taken. Because the counter never moves backward,
a taken step can never bring the bus below zero.

Set
---

A set (``set_wr``) loads the time T = ``set_time``. It is refused if ``set_time.ns`` is 10^9 or more.
Otherwise, with the pulse in cycle k, the counter is loaded at L = k+3 with A(L) = T and O(L) = 0, and the
values P(L-2) and P(L-1) that the bus has yet to show are replaced by T as well. So the bus shows T in cycles
k+5, k+6 and k+7, with ``stepped`` set in k+5, and T + c(k+1) in cycle k+8. ``cnt_set`` counts it in cycle
k+3.

For example, a set to 5 s in cycle 10 shows 5.000000000 s in cycles 15 to 17 and 5.000000003 s in cycle 18.

Command spacing and refusals
----------------------------

Steps and sets share one pipeline and are taken one at a time. A step or set taken in cycle j makes the unit
busy in cycles j+1 to j+6, which is until the bus shows it. A step or set pulse in a busy cycle is refused,
and when ``step_wr`` and ``set_wr`` are high together the set is taken and the step refused. These are
counted in cycle k+1. A step or set refused by its check is counted in cycle k+3, and it still made the unit
busy.

``cnt_refused`` adds every refused command, including the servo's and the register addend writes refused
while the servo owns the counter (next section), and it can go up by more than one in a cycle. ``evt_refused``
is high in each cycle in which ``cnt_refused`` goes up for a register command. ``evt_servo_refused`` is high in
each cycle in which it goes up for a servo step. Both can be high together.

Servo commands
--------------

The servo drives the counter through ``i_servo`` rather than through the registers. While ``own`` is 0 its
``addend_wr`` and ``step_wr`` are ignored, neither taken nor counted, and the registers work as described
above. While ``own`` is 1:

- A servo ``addend_wr`` takes the place of a register addend write, with the same timing and clamp. A
  register ``addend_wr`` in such a cycle is refused and counted in cycle k+1 on ``evt_refused``, whether or
  not the servo writes in the same cycle. The range write (``clamp_wr``) stays with the registers and
  re-clamps the servo's last request like any other.
- A servo ``step_wr`` is a step as above, with the same checks, latency, busy cycles and epoch increment.
  A register step or set in the same cycle wins and the servo step is refused, and a servo step in a busy
  cycle is refused. Both refusals are counted in cycle k+1, a refusal by the check in cycle k+3, each on
  ``evt_servo_refused``. A taken servo step makes the unit busy for register commands in the same way.
- ``evt_servo_taken`` is high in cycle k+3, the cycle in which ``cnt_step`` counts the servo's step.

Slews, sets, UTC changes and snapshots stay with the registers whatever ``own`` is. A register step or set
while the servo owns the counter is taken as usual and reaches the servo as an epoch change on the bus.

``own`` is read in the cycle of each pulse, so a register addend write in the cycle in which ``own`` falls
from 1 is taken, and one in the cycle in which it rises is refused. For example, with ``own`` at 1, a
register step and a servo step in cycle 100 give ``cnt_step`` one more in cycle 103 for the register's
step, ``evt_servo_refused`` in cycle 101, and a bus that shows only the register's step from cycle 107.

Bus flags
---------

.. list-table::
   :header-rows: 1

   * - Field
     - Value in cycle m
   * - ``stepped``
     - 1 in the first cycle that shows a step (k+7) or a set (k+5)
   * - ``epoch``
     - ``epoch`` of cycle m-1 plus ``stepped`` of cycle m, modulo 16
   * - ``sec_edge``
     - 1 when the seconds differ from those of cycle m-1 and ``stepped`` is 0, so only for a rollover by
       counting

A rollover that coincides with the first cycle of a step or set is not flagged as ``sec_edge``, even if
the seconds go up by one.

Elapsed count
-------------

``o_elapsed`` gives the matchers a time base for their age-out that steps and sets never move, because a
step larger than the age-out would otherwise retire every pending entry at once. It is a count of ns since
reset with a 32-bit fraction kept inside the unit. Together they form E(n) in 2^-32 ns, with E(0) = 0 and
E(n+1) = E(n) + c(n-1), where c(n) = 3.0 ns for n < 0 as above. Only the addend in use advances it. The
slew, steps, sets, UTC changes and snapshots never move it.

``o_elapsed.count`` in cycle m is E(m-3) >> 32, modulo 2^64, and 0 for m < 3. With the nominal addend it
reads 0 in cycles 0 to 3, 3 ns in cycle 4, 6 ns in cycle 5, and so on. Each cycle it moves by the whole ns of
the addend or one more. With an addend or range pulse in cycle k, c changes in k+2 and the increment from
cycle k+6 to k+7 is the first at the new rate, two cycles ahead of the bus. The 96-bit add runs in three
32-bit lanes skewed like the counter's, and the count is re-aligned before its output register, so it never
shows a half-carried value.

``mark_valid`` is 0 after reset. In every cycle with ``o_tod.stepped``, ``mark`` takes the count of that same
cycle and ``mark_valid`` goes to 1, and both hold until the next such cycle. So in the first bus cycle of a
step (k+7) or a set (k+5), ``mark`` equals ``count``. A refused step or set never shows on the bus and leaves
both as they were. For example, with the nominal addend, a set in cycle 10 after reset shows in cycle 15 and
marks 36 ns, the count of cycle 15.

A reset of any length clears the count, the fraction, ``mark`` and ``mark_valid``.

UTC offset
----------

The bus is TAI. ``o_sts.utc_sec`` in every cycle is the bus seconds of that cycle minus ``o_sts.utc_offset``
of that cycle, modulo 2^48, and ``utc_offset`` is signed.

A UTC write (``utc_wr``) in cycle k stores ``utc_pending`` and ``utc_apply_sec`` and sets ``utc_pending`` in
the status from cycle k+1. In the first cycle m ≥ k+2 whose bus seconds are at or above ``utc_apply_sec``,
``utc_offset`` takes the pending value and ``utc_pending`` clears. So the new offset applies from the first
bus cycle of its second, or in cycle k+2 when that second has already been reached. A second write before
then replaces the pending value and second, and no switch happens in the cycle right after a write.

Snapshot
--------

A snapshot request (``snap_req``) in cycle k sets ``snap_time``, ``snap_epoch`` and ``snap_utc_sec`` in cycle
k+1 to the bus time, epoch and ``utc_sec`` of cycle k. ``snap_valid`` is set in cycle k+1 and stays set until
reset, and ``evt_snap`` is high in cycle k+1 only.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - After reset
   * - ``addend``
     - Addend in use c, after clamping
     - 3.0 ns
   * - ``utc_offset``, ``utc_sec``
     - UTC offset in force and UTC seconds of the bus
     - 0
   * - ``utc_pending``
     - A UTC change is waiting for its second
     - 0
   * - ``slew_active``, ``slew_remain``
     - Slew in progress and remaining amount in 2^-16 ns
     - 0
   * - ``snap_time``, ``snap_epoch``, ``snap_utc_sec``, ``snap_valid``
     - Last snapshot
     - 0
   * - ``cnt_step``, ``cnt_set``
     - Steps and sets applied
     - 0
   * - ``cnt_refused``
     - Steps and sets refused, the servo's included, and register addend writes refused while the servo
       owns the counter
     - 0
   * - ``cnt_clamp``
     - Addend recomputations that had to clamp
     - 0
   * - ``evt_refused``, ``evt_snap``
     - One-cycle event pulses for the interrupt status
     - 0
   * - ``addend_min``, ``addend_max``
     - Clamp range in force, from the cycle after the range write (k+1)
     - 2.9 ns, 3.1 ns
   * - ``evt_servo_taken``, ``evt_servo_refused``
     - A servo step counted in ``cnt_step``, and a servo step refused
     - 0

Counters are 32 bits and wrap. The clamp range resets to 2.9 ns (0x2_E666_6666) and 3.1 ns
(0x3_1999_999A), rounded to 2^-32 ns. After reset the time, offset and epoch are 0 and no slew, step, set or
UTC change is in progress, whatever the length of the reset, one cycle included. The bus register itself is
reset, so ``o_tod`` reads time 0 in epoch 0 from the cycle after the first reset cycle. A reset in mid-operation
drops every command in flight, and a command in the first cycle after reset is taken.

Latency summary
---------------

.. list-table::
   :header-rows: 1

   * - Pulse in cycle k
     - First effect
   * - ``addend_wr``, ``clamp_wr``, servo ``addend_wr``
     - ``addend`` and ``cnt_clamp`` in k+2, elapsed count increment from k+6 to k+7, bus increment from k+8
       to k+9, a refusal in k+1
   * - ``slew_wr``
     - ``slew_active`` in k+3, first slewed bus increment from k+8 to k+9
   * - ``step_wr``
     - ``cnt_step`` in k+3, bus, ``stepped`` and the elapsed mark in k+7, refusal in k+1 or k+3
   * - servo ``step_wr``
     - ``cnt_step`` and ``evt_servo_taken`` in k+3, bus, ``stepped`` and the elapsed mark in k+7,
       ``evt_servo_refused`` in k+1 or k+3
   * - ``set_wr``
     - ``cnt_set`` in k+3, bus, ``stepped`` and the elapsed mark in k+5, refusal in k+1 or k+3
   * - ``utc_wr``
     - ``utc_pending`` in k+1, switch in k+2 at the earliest
   * - ``snap_req``
     - Snapshot fields and ``evt_snap`` in k+1

Assertions
----------

The RTL checks these properties with concurrent assertions. The bus time never goes backward in a cycle
without ``stepped``, except where the seconds wrap from 2^48 - 1 to 0. The bus ns field stays below 10^9,
as do the ns lanes inside the counter and the offset. A ``sec_edge`` moves the seconds by exactly one, and
the epoch changes only with ``stepped``. The slew step stays within the limit of the addend it is added
to, ``utc_sec`` matches the bus seconds less the offset in force, and only one step or set is in the
pipeline at a time. The split seconds sums of a step and of its check against zero are compared with plain
sums. From cycle m-1 to m the elapsed count moves by the whole ns of c(m-5) or one more, so it never goes
backward except where it wraps at 2^64. In a cycle with ``stepped`` the mark equals the count,
in any other cycle it holds, and it is 0 while ``mark_valid`` is 0.

Unit testbench
--------------

The testbench in ``dv/unit/tod`` drives ``lh_tod`` from cocotb and compares every output, in every cycle,
with a Python model written from this section. It runs with ``make test-tod`` on seeds 1 and 2, from a random
initial state. The tests cover the count from reset, the rollover under the minimum, nominal, maximum and
random addends, a negative slew across the rollover with the rate both below and above the limit, steps
landing from six cycles before to six cycles after a rollover and sets from four before to four after,
refused steps and sets (below zero, invalid ns, busy and same-cycle), addend writes during a slew, addends
outside the range, a UTC change at a second boundary, snapshots, reset in mid-operation followed by a command
in cycle 0, 40,000 cycles of random commands, and the seconds crossing 2^24 and wrapping at 2^48 under steps,
sets and UTC offsets of either sign. The servo port has tests of its own: servo and register addend writes
with ``own`` at 0, at 1, in the same cycle and with ``own`` toggling, a servo step against a register step and
a register set in the same cycle, servo steps in every busy cycle after a register step and register steps in
every busy cycle after a servo step, servo steps refused by either check, servo steps landing around the
rollover (each moving the epoch on), and 20,000 cycles of random register and servo commands.

The elapsed count and its mark are compared with the model in every cycle of every test. Their own tests
cover the count from reset, addend writes of 0, 2^-32 ns, the largest value and values outside the range,
range writes and servo writes, and taken and refused steps, sets and servo steps, with each mark checked
against the count of its first bus cycle. In two of them the count is also held, cycle by cycle, to a second
model that sees only the addend and range writes, through steps of both signs, sets, slews, UTC changes,
snapshots and 15,000 cycles of random commands. Resets at points from the pulse of a step or set to after
it shows are followed by a step, a set or an addend write in cycle 0.

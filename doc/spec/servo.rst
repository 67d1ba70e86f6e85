Servo (lh_servo)
================

``lh_servo`` disciplines the time-of-day counter from the PTP engine's measurements. Each measurement
gives the master-to-slave difference ms = t2 - t1 and, now and then, a fresh slave-to-master difference
sm = t4 - t3. From these the servo keeps a filtered path delay, forms the offset, and writes a new rate
addend to ``lh_tod``, or commands a phase step when the offset is too large to pull in by rate. In
peer-to-peer mode the filtered delay is the link delay instead, fed by the engine's peer delay requester
apart from the Sync measurements (see Peer-to-peer mode).

The servo runs once per Sync, so the arithmetic is done on a small sequential datapath: one adder that
works on 68-bit operands in two 34-bit halves, and one multiplier that builds exact products of up to
48 by 32 bits from 17 by 17 bit partial products, one per cycle. A micro-sequencer steps through the
operations of an update. The update's results are held back and committed in one cycle, a fixed number
of cycles after the measurement, whichever path the update took.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - logic
     - Core clock and synchronous active-low reset
   * - ``i_tod``
     - ``tod_bus_t``
     - Time bus. Only ``epoch`` and ``stepped`` are used
   * - ``i_tod_sts``
     - ``tod_sts_t``
     - Counter status. ``addend``, ``addend_min``, ``addend_max``, ``evt_servo_taken`` and
       ``evt_servo_refused`` are used
   * - ``i_cfg``
     - ``servo_cfg_t``
     - Settings from the servo registers
   * - ``i_restart``
     - logic
     - One-cycle pulse that re-initializes the servo (the PTP restart)
   * - ``i_meas_valid``, ``i_meas``
     - logic, ``ptp_meas_t``
     - One measurement per pulse, from the engine
   * - ``i_p2p``
     - logic
     - Delay mechanism in force, 0 for end-to-end and 1 for peer-to-peer, from the engine. Taken when the
       servo re-initializes
   * - ``i_link_valid``, ``i_link``
     - logic, ``link_sample_t``
     - One link delay sample per pulse, from the engine's peer delay requester. ``seq_id`` is not used
   * - ``o_cmd``
     - ``servo_cmd_t``
     - Addend and step commands to ``lh_tod``, registered
   * - ``o_sts``
     - ``servo_sts_t``
     - Status, counters, event pulses and the update trace, registered

Arithmetic
----------

Intervals are in 2^-16 ns, as ``ival_t``. Frequencies are in 2^-48 ns per cycle, so an addend A
(40 bits, 2^-32 ns) is the frequency A·2^16. Everything is an integer. The rules below are exact, and the
bit-exact model follows them literally.

* Expressions are evaluated exactly, with no intermediate width.
* ``x >> k`` is the floor of x / 2^k, also for negative x.
* The servo keeps ``fbase``, ``integ``, ``favg``, ``d``, ``ms_a`` and the last offset ``e`` as signed
  64-bit registers. An assignment to one of them keeps the value modulo 2^64, as a signed number
  (``wrap64``). With settings in their documented ranges and measurements from the engine, no value
  comes near that limit.
* ``sat48(x)`` limits x to the range -2^47 to 2^47 - 1.
* ``clamp(x)`` is ``lo`` when x < ``lo``, otherwise ``hi`` when x > ``hi``, otherwise x, with
  ``lo`` = ``addend_min``·2^16 and ``hi`` = ``addend_max``·2^16 + 0xFFFF. Every clamp of an update uses
  the bounds that ``i_tod_sts`` shows in cycle a, in which its measurement arrives (see Timing), whatever is
  written later. A holdover entry uses those of the cycle before its start. Note that ``clamp(x) >> 16``
  equals the addend x >> 16 clamped to ``addend_min`` .. ``addend_max``.

Two constants are used.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - K
     - 216,172,782
     - round(3·2^56 / 10^9). Removing an offset e within one Sync interval of 2^L s takes a frequency
       change of -e·K / 2^(24+L)
   * - R[n], n = 1..16
     - 16777216, 8388608, 5592405, 4194304, 3355443, 2796203, 2396745, 2097152, 1864135, 1677722,
       1525201, 1398101, 1290555, 1198373, 1118481, 1048576
     - round(2^24 / n), the reciprocal of a spacing of n Sync intervals

L is the measurement's ``log_interval``. The servo works for L from -16 to 3.

State
-----

.. list-table::
   :header-rows: 1

   * - Variable
     - Initial value
     - Meaning
   * - ``state``
     - START
     - START (0), FREQ (1), DELAY (2), TRACK (3) or HOLDOVER (4)
   * - ``fbase``
     - ``i_tod_sts.addend``·2^16
     - Frequency estimate without the integrator
   * - ``integ``
     - 0
     - Integral term
   * - ``favg``
     - ``fbase``
     - Average of fbase + integ, used in holdover
   * - ``d``, ``d_valid``
     - 0, 0
     - Filtered mean path delay
   * - ``dev``
     - 0
     - Running deviation of the offset, unsigned 32 bits
   * - ``locked``, ``lock_cnt``
     - 0, 0
     - Lock flag and samples inside the lock window (8 bits)
   * - ``out_cnt``
     - 0
     - Consecutive outliers (8 bits)
   * - ``ms_a``, ``seq_a``
     - 0, 0
     - Anchor of the frequency estimate
   * - ``trig_seq``, ``trig_valid``
     - 0, 0
     - sequenceId of the Sync that gave the frequency estimate
   * - ``step_wait``
     - 0
     - A step command is waiting for the counter
   * - ``holdover``
     - 0
     - Holdover status
   * - ``after_step``
     - 0
     - The last step has not yet been followed by an anchor
   * - ``e``
     - 0
     - Last offset
   * - ``link_seen``, ``link_clean``
     - 0, 0
     - Link samples taken since the first frequency estimate: at least one, and the one that started the
       filter again

Reset sets these values with ``fbase`` = ``favg`` = 3.0 ns (the counter's reset addend). A restart pulse,
and ``enable`` going from 0 to 1, set them again with the addend in use at that cycle. Both abandon an update
in progress without committing it. Counters are cleared by reset only.

The addend in use is ``i_tod_sts.addend`` of the cycle of the pulse (or of the rising ``enable``), r. An addend
write of the servo's own on ``o_cmd`` in cycles r - 1 to r + 1 has not reached it yet, so the servo then starts
from the addend before that write while the counter runs on the written one. The difference (one update's
change) is left in ``fbase`` for the tracking integrator to take up.

While ``enable`` is 0 the servo ignores measurements and bus steps, counts nothing, issues no command and
holds ``o_cmd.own`` low, so register writes own the addend. The servo acts on ``enable`` and on a restart
pulse one cycle after they change, in the cycle ``own`` follows ``enable``. So a measurement in cycle a is
taken only when ``enable`` is 1 in cycles a - 1 and a and no restart pulse comes in cycle a, and the
re-initialization of a rising ``enable`` or of a restart pulse in cycle r shows in cycle r + 2. The same
holds for bus steps and for the counter's answers to a step: the servo sees one in cycle b only when
``enable`` is 1 in cycles b - 1 and b and no restart pulse comes in cycle b. In the cycle of a restart pulse
or of a rising ``enable`` the re-initialization takes the place of a bus step (which is then not counted in
``cnt_extern_step``) and of a refusal (not counted in ``cnt_step_refused``), as it takes the place of a
measurement. Reset initializes the servo too, so an ``enable`` that is already 1 in the last reset cycle is
not a rising edge, and a measurement in the first cycle after reset is taken. If ``enable`` goes low in the
cycle an update commits, the update's state changes and counts are kept, but its commands are not sent
because ``own`` is already low when they would go out.

``enable`` going low also ends a step wait, as a restart does. While ``enable`` is 0 the counter's answers are
ignored, so nothing else could end the wait, and the status would show a wait that never ends. With ``enable``
falling in cycle e, ``step_wait`` shows 0 from cycle e + 2. A step committed in the cycle ``enable`` goes low
is not sent, so it starts no wait. Its other state changes and ``cnt_step`` are kept as for any update in
that cycle, and ``step_wait`` stays 0.

Update
------

A measurement m is handled in these steps.

1. Drops. m is dropped and counted in ``cnt_drop_epoch`` if ``m.epoch`` differs from the bus epoch of the
   cycle in which it arrives, or if ``step_wait`` is 1. Otherwise it is dropped and counted in
   ``cnt_drop_interval`` if L is outside -16..3. Otherwise it is dropped and counted in ``cnt_drop_busy``
   if it arrives less than 160 cycles after the last accepted measurement, or while holdover is being
   entered. A dropped measurement changes nothing else. An accepted measurement clears the quiet timer.

2. Coarse. If ``m.coarse`` is 1, the servo steps by the negation of (s, n, f) = (``coarse_sec``,
   ``coarse_ns``, ``coarse_subns``), which is (-s, 0, 0) when n = f = 0, (-s - 1, 10^9 - n, 0) when f = 0
   and n > 0, and (-s - 1, 10^9 - 1 - n, 2^16 - f) when f > 0. The seconds are kept modulo 2^48 and the
   ns modulo 2^32. The step actions follow, and the update ends.

3. Delay. If ``m.sm_fresh`` = 1, ``trig_valid`` = 1 and (``m.sm_seq_id`` - ``trig_seq``) mod 2^16 is in
   1..32767, then with sample = (ms + sm) >> 1, ``d`` = wrap64(d + ((sample - d) >> W_d)) if ``d_valid``,
   else ``d`` = sample. ``d_valid`` = 1 in both cases.

4. Offset. e = wrap64(ms - d) if ``d_valid``, else wrap64(ms). ae = \|e\| (up to 2^63).

5. By state.

   * START. If ``after_step`` is 0 and ae > ``step_thresh``·2^16, step(-e). Otherwise ``ms_a`` = ms,
     ``seq_a`` = ``m.seq_id``, ``after_step`` = 0, and the state becomes FREQ.
   * FREQ. n = (``m.seq_id`` - ``seq_a``) mod 2^16. If n = 0 or n > 16, the anchor is replaced
     (``ms_a`` = ms, ``seq_a`` = ``m.seq_id``) and ``cnt_freq_skip`` counts. Otherwise

     - q = (sat48(ms - ms_a)·R[n]) >> 24
     - u = sat48((-q·K) >> (24 + L))
     - ``fbase`` = wrap64(fbase + u), ``favg`` = ``fbase``, and clamp(fbase) >> 16 is written as the addend
     - ``trig_seq`` = ``m.seq_id``, ``trig_valid`` = 1
     - the state becomes TRACK if ``d_valid``, else DELAY.

   * DELAY. If ``d_valid`` is 0, nothing more. Otherwise the state becomes TRACK and the measurement is
     handled as in TRACK.
   * HOLDOVER. ``holdover`` = 0, ``lock_cnt`` = 0, the state becomes TRACK, and the measurement is handled
     as in TRACK.
   * TRACK, in order:

     a. Outlier. If ``locked``, ``outlier_mult`` ≠ 0, ae > ``outlier_floor``·2^16,
        ae·16 > dev·``outlier_mult`` and ``out_cnt`` < ``outlier_max``, then ``out_cnt`` and
        ``cnt_outlier`` count one and the update ends. Otherwise ``out_cnt`` = 0.
     b. Step. If ae > ``step_thresh``·2^16, step(-e) and the update ends.
     c. Deviation. ``dev`` = dev + ((min(ae, 2^32 - 1) - dev) >> 4).
     d. Rate. With (kp, ki) the track gains when ``locked`` and the acquire gains otherwise:

        - u = sat48((-sat48(e)·K) >> (24 + L))
        - p = (u·kp) >> 16 and i = (u·ki) >> 16
        - x = fbase + integ + i and s = clamp(x)
        - ``integ`` = wrap64(s - fbase)
        - y = s + p and f = clamp(y), and f >> 16 is written as the addend
        - ``cnt_clamp`` counts one if s ≠ x or f ≠ y
        - ``favg`` = wrap64(favg + ((fbase + integ - favg) >> W_f)), with the new ``integ``
        - ``upd_valid`` is pulsed with ``upd_offset`` = e and ``upd_freq`` = f.

     e. Lock. If not ``locked``: when ae ≤ ``lock_window``·2^16, ``lock_cnt`` counts one, and when it
        reaches ``lock_count`` (``lock_cnt`` ≥ ``lock_count`` after the count), ``locked`` = 1 and
        ``evt_lock`` is pulsed. Otherwise ``lock_cnt`` = 0.

W_d is ``delay_shift`` and W_f is ``favg_shift``. Every completed update counts in ``cnt_update``, whichever
path it took, and the last offset register takes e in every update that reached step 4.

Step
----

step(v) commands a phase step of v = wrap64(-e), in 2^-16 ns. The step fields are

* ``step_subns`` = v mod 2^16,
* ``step_sec`` = -3 + the number of k in {-2, -1, 0, 1, 2} with v ≥ k·10^9·2^16,
* ``step_ns`` = ((v - step_sec·10^9·2^16) >> 16) mod 2^32.

For v between -3 s and 3 s this is the exact normalized form, with ``step_ns`` below 10^9. Offsets of
two seconds or more come from the engine as coarse measurements, so v stays well inside that range. A v
outside it gives a ``step_ns`` that the counter refuses.

The step actions, for a coarse step too, are: ``o_cmd.step_wr`` with the step fields, and in the same cycle
``o_cmd.addend_wr`` with clamp(fbase) >> 16; ``integ`` = 0, ``locked`` = 0, ``lock_cnt`` = 0,
``out_cnt`` = 0, ``dev`` = 0, ``holdover`` = 0, ``after_step`` = 1, the state becomes START,
``step_wait`` = 1, and ``cnt_step`` and ``evt_step`` are raised. ``fbase``, ``favg`` and ``d`` are kept.

After a step, START takes the next accepted measurement as its anchor whatever its offset, and FREQ makes
no step check. The reason is the drift of one Sync interval: at a 1 s interval a 50 ppm error drifts 50 us
between two Syncs, far beyond any useful step threshold, so a step check there would step at every Sync.
A large phase that remains after the frequency estimate is stepped by TRACK, which then anchors and
estimates again.

``step_wait`` clears when the counter refuses the step (``evt_servo_refused``, counted in
``cnt_step_refused``), or when it has taken it (``evt_servo_taken``) and the bus then shows ``stepped``.
Measurements during the wait are dropped as above, because they may straddle the step.

A restart and ``enable`` going low end the wait too (see State). An answer that arrives after that finds no
wait and is ignored. A refusal is then not counted, and the ``stepped`` cycle of a step the counter took is a
bus step that the servo did not command, seen under the same conditions as any other (see State). So no
answer can end a later wait, and an update whose measurement came before that ``stepped`` cycle is
discarded, because the epoch did change.

Bus steps that the servo did not command
----------------------------------------

A register step or set changes the bus epoch too. Every ``stepped`` cycle on the bus other than the one
that ends a ``step_wait`` is such a step. It puts the servo in START with ``integ`` = 0, ``locked`` = 0,
``lock_cnt`` = 0, ``out_cnt`` = 0, ``dev`` = 0 and ``holdover`` = 0, keeps ``fbase``, ``favg``, ``d`` and
``after_step``, and counts in ``cnt_extern_step``. No addend is written. An update in progress at that
time (but not a holdover entry, see Holdover) is not committed and its measurement counts in
``cnt_drop_epoch`` instead of ``cnt_update``, because its epoch is no longer the bus epoch. The datapath
still counts as busy until that update's commit cycle would have come.

A bus step in the update's commit cycle, a + 159 (see Timing), also comes before the update. An update
computed from a measurement taken before a step must not be applied after it, so the step wins in that cycle
as it does earlier. The update commits nothing and sends no command, its measurement counts in
``cnt_drop_epoch``, and the step puts the servo in START and counts in ``cnt_extern_step``. A bus step in cycle
b shows in the status in cycle b + 2, so both counts show in cycle a + 161, and cycle a + 160 shows none of
the update. A bus step from cycle a + 160 on finds the update committed.

A bus step in the cycle a measurement arrives changes the bus epoch of that cycle, so that measurement is
dropped for its epoch. A dropped measurement leaves the datapath free, and one of the new epoch in the next
cycle is accepted unless an update is still in flight. If one is, the same step discards it, and
``cnt_drop_epoch`` counts both measurements in one cycle.

Holdover
--------

The quiet timer counts cycles since the last accepted measurement. When ``holdover_timeout`` is not zero,
the state is FREQ, DELAY or TRACK, and the timer reaches or passes ``holdover_timeout``·1024, the servo enters
holdover: ``fbase`` = ``favg``, ``integ`` = 0, ``locked`` = 0, clamp(favg) >> 16 is written as the addend,
``holdover`` = 1, the state becomes HOLDOVER, and ``cnt_holdover`` and ``evt_holdover`` are raised. The
counter then runs on the averaged frequency with no phase correction. The next accepted measurement leaves
holdover through step 5, with a step only if the offset is beyond ``step_thresh``. A timeout lowered below the
time already waited starts holdover at once.

The entry is a short run of the datapath (see Timing), and what happens during it follows the ideal order,
in which the entry takes place at once when the timer expires. A bus step that the servo did not command
still finds the entry made: it is completed, with its addend, ``cnt_holdover`` and ``evt_holdover``, and the
bus step then puts the servo in START as above, so ``holdover`` ends at 0 and ``fbase`` keeps the value
``favg`` gave it. A restart or ``enable`` going low abandons the entry instead, and nothing of it is written
or counted.

Peer-to-peer mode
-----------------

In peer-to-peer mode ms already carries the upstream link delays and residence times through the Sync and
Follow_Up corrections, and the servo subtracts the delay of our own link, which the engine measures with
Pdelay_Req. Each link delay sample s enters the delay filter on its own, in a short run of the datapath
between updates:

* ``d`` = s if the sample starts the filter (see below), otherwise ``d`` = wrap64(d + ((s - d) >> W_d)).
* ``d_valid`` = 1, and ``cnt_link`` counts one. We say the sample is taken.

The update is the one of end-to-end mode with ``m.sm_fresh`` read as 0, so step 3 never changes ``d`` and
step 4 gives e = wrap64(ms - d) once a link sample has been taken. The servo therefore waits in DELAY after
its frequency estimate until the first link sample, and ``link_wait`` (``d_valid`` = 0 in peer-to-peer mode)
shows that wait. Bus steps, step waits and holdover leave link samples alone. A sample taken in holdover
updates ``d``, and the servo stays in HOLDOVER. When samples stop, ``d`` keeps its value and every update
goes on using it.

The mode is taken from ``i_p2p`` as the servo acts on a restart pulse or a rising ``enable``, one cycle later
(see State). For a restart pulse in cycle r it is ``i_p2p`` of cycle r + 1, so the engine may switch its
registered mode with the pulse or one cycle after it. Reset sets end-to-end mode. The re-initialization clears
``d`` and ``d_valid``, so the filter never mixes the two mechanisms. In end-to-end mode every link sample is
counted in ``cnt_link_drop`` and changes nothing else.

Filter start
~~~~~~~~~~~~

A sample starts the filter when ``d_valid`` is 0, and once more at the second sample taken after the first
frequency estimate since the re-initialization:

* a sample taken with ``trig_valid`` = 1, ``link_seen`` = 1 and ``link_clean`` = 0 starts the filter and sets
  ``link_clean``,
* every sample taken with ``trig_valid`` = 1 sets ``link_seen``.

The reason is the one of the end-to-end filter, on a smaller scale. A link delay measured before the frequency
estimate carries our frequency error times half the peer's turnaround t3 - t2. At 50 ppm that is 0.05 ns for a
hardware responder that answers in 2 us, but 250 ns for a peer that takes the 10 ms that IEEE 802.1AS allows,
and the filter would still hold about 4 ns of it after 64 samples. The servo cannot see when an exchange
began. The requester releases a sample when its request closes, which is before it sends its next Pdelay_Req
(see Requester in Peer delay), so the second sample taken after the estimate comes from an exchange that began
no earlier than about one update (160 cycles) before the estimate was committed, which leaves an error of
femtoseconds. Until then the earlier samples serve, so the servo does not have to wait for a clean sample to
leave DELAY.

Link sample timing
~~~~~~~~~~~~~~~~~~

A sample in cycle x is seen under the same conditions as a measurement: ``enable`` is 1 in cycles x - 1 and x,
and no restart pulse comes in cycle x. In peer-to-peer mode a seen sample is placed in a one-entry waiting
slot, where it waits from cycle x + 2. A waiting sample starts its run in the first cycle s in which the
datapath is idle, that is, no update, holdover entry or other link run holds it. An update of a measurement of
cycle a holds the datapath from its start in cycle a + 1 to its commit cycle a + 159, and a holdover entry
that starts in cycle h holds it from h to h + 15. A link run holds it from s + 1 to s + 6. The run commits in
cycle s + 6, so ``d``, ``d_valid``, ``link_wait`` and ``cnt_link`` show the sample in cycle s + 7. On an idle
datapath a sample of cycle x shows in cycle x + 9.

An update or holdover entry that starts in cycles s + 1 to s + 5 ends the run without effect, and the sample
waits again. A link run therefore never delays an update or a holdover entry, nor makes a measurement busy, and
the timing of both is the same in the two modes. An update uses ``d`` as the status shows it in cycle a + 2, which includes a run that commits in
the update's start cycle. Samples come at most once per peer delay interval and Syncs at least 5,086 cycles
apart, so a sample normally waits for at most one update.

Samples that are not taken are counted in ``cnt_link_drop``, which shows each count two cycles after the
cycle of the decision:

.. list-table::
   :header-rows: 1

   * - Case
     - Sample counted
   * - Seen in end-to-end mode (decided in x + 1, shown in x + 3)
     - That sample
   * - Seen while another waits, and the waiting one does not start its run in that cycle
     - The waiting one, which the newer one replaces
   * - A run ended by an update or holdover entry while a newer sample waits or is seen in that cycle
     - The sample of the ended run
   * - A restart pulse, or ``enable`` low, as the servo acts on it (see State)
     - The waiting sample and the sample of a run in progress

A restart pulse in cycle r empties the slot and ends the run in cycle r + 1, so a run that commits in cycle
r is taken, and the samples lost show in cycle r + 3. The count can rise by two in one cycle.

Timing
------

Cycle a is the cycle in which ``i_meas_valid`` is high. The measurement is compared with the bus epoch of
cycle a, and with ``step_wait`` as it is in cycle a + 1. An accepted measurement's results show in cycle
a + 160, all in that cycle: the ``o_cmd`` pulses, the status fields, the counters and the event and
``upd_valid`` pulses. Cycle a + 159 is the update's commit cycle. A restart pulse or ``enable`` going low in
it comes after the update (see State), and a bus step in it comes before (see Bus steps that the servo did not
command). A dropped measurement is counted in cycle a + 2. A measurement that arrives less than
160 cycles after the last accepted one is dropped as busy, and one that arrives 160 cycles after it sees
the state that the update left.

The quiet timer counts from the arrival of the last accepted measurement. Holdover starts in cycle
a + ``holdover_timeout``·1024, with a the arrival of that measurement, and shows, with its addend write, in
cycle a + ``holdover_timeout``·1024 + 16. A measurement that arrives in those 16 cycles, from the start on,
is dropped as busy. One that arrives in the cycle before the start is accepted, and holdover does not
start. With Sync intervals of at least 2^-16 s (5,086 cycles) two measurements come closer than 160 cycles
only in a burst.

With start the cycle in which holdover starts, a bus step in cycle start - 1 comes first, leaves the servo in
START and so prevents the entry. A bus step from cycle start on is seen after the entry, which still shows
in cycle start + 16. A restart pulse, or ``enable`` low, in any cycle from start - 1 to start + 14 abandons
the entry. A restart pulse from start + 15 on comes after the entry, and ``enable`` low in start + 15
keeps the entry but not its addend write, as for an update (see State).

A restart pulse or ``enable`` going low abandons the update or holdover entry in progress, and the busy time
ends with it. A measurement that State lets through (from cycle r + 1 after a restart pulse in cycle r) is
accepted however soon it follows the last accepted one. A bus step that the servo did not command is
different: the update it discards keeps the datapath busy until its commit cycle (see Bus steps that the
servo did not command).

``o_cmd`` and ``o_sts`` are registers. ``o_cmd.own`` follows ``enable`` one cycle later. The pulses
``addend_wr`` and ``step_wr`` last one cycle, and their data fields hold their last values between pulses.

Coupling to lh_tod
------------------

The counter takes ``o_cmd`` on its own port, and the servo sees the result in ``i_tod_sts`` and on the bus.

* While ``own`` is 1, the counter refuses register addend writes and takes the servo's. While it is 0,
  the servo sends nothing.
* A servo step goes through the same checks and busy rules as a register step and increments the epoch.
  The counter reports it taken (``evt_servo_taken``, three cycles after ``step_wr``) or refused
  (``evt_servo_refused``, one or three cycles after). A taken step shows on the bus with ``stepped`` four
  cycles after it is reported taken.
* When a register step or set meets a servo step, the register command wins and the servo step is refused.
  The servo then sees the register's epoch change as a step it did not command.
* Register slews run while the servo is enabled. The servo sees them as offset and pulls against them.
* ``addend_min`` and ``addend_max`` bound every addend the servo writes.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``state``, ``locked``, ``holdover``, ``step_wait``
     - As in the state table
   * - ``last_offset``
     - e of the last update that reached step 4
   * - ``delay``, ``delay_valid``
     - d and ``d_valid``
   * - ``freq``
     - The addend last written (40 bits)
   * - ``fbase``, ``favg``, ``integ``, ``dev``
     - The frequency state
   * - ``cnt_update``
     - Completed updates
   * - ``cnt_drop_epoch``, ``cnt_drop_interval``, ``cnt_drop_busy``
     - Dropped measurements, by reason
   * - ``cnt_freq_skip``, ``cnt_outlier``, ``cnt_clamp``
     - Anchors replaced, outliers dropped, updates that clamped
   * - ``cnt_step``, ``cnt_step_refused``, ``cnt_extern_step``, ``cnt_holdover``
     - Steps commanded, steps refused by the counter, steps not commanded, holdover entries
   * - ``link_wait``
     - Peer-to-peer mode and no link sample taken since the re-initialization
   * - ``cnt_link``, ``cnt_link_drop``
     - Link samples taken into the filter, and link samples not taken (see Peer-to-peer mode)
   * - ``evt_step``, ``evt_lock``, ``evt_holdover``
     - One-cycle pulses for the interrupt status (bits 12, 13, 11)
   * - ``upd_valid``, ``upd_offset``, ``upd_freq``
     - Trace of each rate update in TRACK: e and f (before >> 16)

Registers
---------

The servo registers are at 0x0A00. Pairs of words are read low word first, and reading the low word
latches the high word. ``cnt_link`` and ``cnt_link_drop`` are read as ``SERVO_CNT_LINK`` and
``SERVO_CNT_LINK_DROP`` in the peer delay group (see Registers in Peer delay).

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and meaning
   * - 0x00
     - ``SERVO_CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x04
     - ``SERVO_KP_ACQ``
     - RW
     - 0x6000
     - [15:0] proportional gain while not locked, in 2^-16
   * - 0x08
     - ``SERVO_KI_ACQ``
     - RW
     - 0x1000
     - [15:0] integral gain while not locked, in 2^-16
   * - 0x0C
     - ``SERVO_KP_TRK``
     - RW
     - 0x0C00
     - [15:0] proportional gain while locked
   * - 0x10
     - ``SERVO_KI_TRK``
     - RW
     - 0x0060
     - [15:0] integral gain while locked
   * - 0x14
     - ``SERVO_FILTER``
     - RW
     - 0x0404
     - [3:0] delay_shift W_d, [11:8] favg_shift W_f
   * - 0x18
     - ``SERVO_STEP_THRESH``
     - RW
     - 1000
     - Step threshold in ns
   * - 0x1C
     - ``SERVO_LOCK_WINDOW``
     - RW
     - 30
     - Lock window in ns
   * - 0x20
     - ``SERVO_LOCK_COUNT``
     - RW
     - 32
     - [7:0] samples inside the window that make the lock
   * - 0x24
     - ``SERVO_OUTLIER``
     - RW
     - 0x0440
     - [7:0] outlier_mult in 2^-4 (0 turns the filter off), [15:8] outlier_max
   * - 0x28
     - ``SERVO_OUTLIER_FLOOR``
     - RW
     - 50
     - Offsets up to this many ns are never outliers
   * - 0x2C
     - ``SERVO_HOLDOVER_TIMEOUT``
     - RW
     - 0
     - Holdover after this many 1024-cycle periods without a measurement, 0 = never
   * - 0x40
     - ``SERVO_STATUS``
     - RO
     - 0
     - [2:0] state, [4] locked, [5] holdover, [6] delay valid, [7] step wait, [8] waiting for the first link
       delay sample (peer-to-peer mode)
   * - 0x44, 0x48
     - ``SERVO_OFFSET_LO``, ``_HI``
     - RO
     - 0
     - Last offset e, signed, 2^-16 ns
   * - 0x4C, 0x50
     - ``SERVO_DELAY_LO``, ``_HI``
     - RO
     - 0
     - Filtered delay d, signed, 2^-16 ns. The link delay in peer-to-peer mode
   * - 0x54, 0x58
     - ``SERVO_FREQ_FRAC``, ``_NS``
     - RO
     - 0x3_0000_0000
     - Addend last written, [7:0] of the high word
   * - 0x5C, 0x60
     - ``SERVO_FBASE_LO``, ``_HI``
     - RO
     - 0x3_0000_0000_0000
     - fbase, 2^-48 ns per cycle
   * - 0x64, 0x68
     - ``SERVO_FAVG_LO``, ``_HI``
     - RO
     - 0x3_0000_0000_0000
     - favg, 2^-48 ns per cycle
   * - 0x80
     - ``SERVO_CNT_UPDATE``
     - RO
     - 0
     - Completed updates
   * - 0x84
     - ``SERVO_CNT_DROP_EPOCH``
     - RO
     - 0
     - Measurements dropped for their epoch or a step in progress
   * - 0x88
     - ``SERVO_CNT_DROP_INTERVAL``
     - RO
     - 0
     - Measurements dropped for a logSyncInterval outside -16..3
   * - 0x8C
     - ``SERVO_CNT_DROP_BUSY``
     - RO
     - 0
     - Measurements dropped while an update was running
   * - 0x90
     - ``SERVO_CNT_FREQ_SKIP``
     - RO
     - 0
     - Frequency anchors replaced
   * - 0x94
     - ``SERVO_CNT_OUTLIER``
     - RO
     - 0
     - Outliers dropped
   * - 0x98
     - ``SERVO_CNT_CLAMP``
     - RO
     - 0
     - Rate updates that clamped
   * - 0x9C
     - ``SERVO_CNT_STEP``
     - RO
     - 0
     - Steps commanded
   * - 0xA0
     - ``SERVO_CNT_STEP_REFUSED``
     - RO
     - 0
     - Steps refused by the counter
   * - 0xA4
     - ``SERVO_CNT_EXTERN_STEP``
     - RO
     - 0
     - Bus steps the servo did not command
   * - 0xA8
     - ``SERVO_CNT_HOLDOVER``
     - RO
     - 0
     - Holdover entries

Settings are read while an update runs, so software should change them between updates or with the servo
disabled. The reset gains, lock window and lock count were chosen with the bit-exact model for a Sync interval
of 2^-16 s, the interval of the top-level simulation.

Datapath
--------

The adder stage takes two 68-bit operands, each chosen by the micro-sequencer from the servo's registers
with an optional arithmetic shift, inversion, saturation or clamp selection, and adds them with a carry-in.
The operands are registered, the low 34 bits are added in the next cycle, and the high 34 bits with the
registered carry in the cycle after, so one operation takes three cycles. The result goes to a named
temporary register, and the sign of the result can be kept as a flag for later branches and selections.
Comparisons are subtractions whose sign is kept.

The multiplier takes a 48-bit signed and a 32-bit unsigned operand. It forms 17 by 17 bit signed partial
products of 16-bit slices, one per cycle, and adds them column by column into a 36-bit accumulator that
shifts out 16 bits of product at each new column. A full product takes six partial products, and one with
a 16-bit second operand takes three. The negated, shifted product (-P) >> k is formed without a
negation as the bitwise inverse of P >> k plus one when the low k bits of P are zero.

Assertions
----------

The RTL checks with concurrent assertions that the command pulses last one cycle and come only with
``own`` set, that no command is issued while ``step_wait`` is set, that updates commit exactly 160 cycles
after their measurement, that the addend written lies inside the clamp range, that ``locked`` is set only in
TRACK, and that the multiplier's product equals the plain product of its operands. For the order of events
they check that no update commits in a cycle with a bus step the servo did not command, that an update held
back that way is counted with the step, that no update runs during a step wait, that ``step_wait`` rises
exactly with a step command that goes out, and that it is 0 one cycle after the servo sees ``enable`` low.
For link samples they check that a link run starts only on an idle datapath and never overlaps an update,
that one left alone commits six cycles after its start, that an update in peer-to-peer mode leaves ``d``
as it found it, that the mode changes only as the servo re-initializes, that no sample waits or runs in
end-to-end mode, and that at most two samples are dropped in one cycle.

Unit testbench
--------------

The testbench in ``dv/unit/servo`` drives ``lh_servo`` alone from cocotb, stands in for ``lh_tod`` (taking
steps and addends and showing them on the bus and in the status), and compares every command pulse at its
cycle and the whole status at every update with the bit-exact model. A plant model of a master with a
frequency error and path delays closes the loop. It runs with ``make test-servo`` on seeds 1 and 2. The
cases are DR-17 at a real 1 s interval, DR-11 with a lost Sync inside the frequency estimate, DR-13 steps
across -3 s to 3 s, outlier bursts shorter and longer than ``outlier_max``, holdover entry, its boundaries
and re-acquisition, the frequency clamp, logSyncInterval -7 to +1 with the bounds and intervals outside
them, a coarse step from zero to a 2026 date, register steps between and during updates, restart and
enable, refused steps, busy drops, and a reset while locked followed by a measurement in the first cycle.
Directed cases place a bus step in each cycle around an update's commit cycle and in the cycle of a
measurement, with and without an update in flight. Others send the counter's answers to a servo step after a
restart and while ``enable`` is low, and take ``enable`` low while a step waits and in a step's commit cycle.
Range cases move ``addend_min`` just above or ``addend_max`` just below the addend in use in each cycle from a to the
cycle after an update's commit, in one step and with the two bounds six cycles apart.

The peer-to-peer cases take their expected values from the bit-exact servo with the link sample rules of
Peer-to-peer mode, written into the testbench from this section, and check each link sample's show cycle and
filtered delay, and each update's offset, against a separate computation of those rules. They cover a lock from
+50 ppm at a 1 s interval and from -50 ppm at 2^-16 s, the wait in DELAY for the first sample and the delay kept
when samples stop, a sample in every cycle from 9 before a measurement to 171 after it, pairs of samples that
replace one another or meet an ended run, a sample in every cycle around a holdover entry, restarts that change
the mode (with ``i_p2p`` following the pulse by a cycle once) and that meet a waiting or running sample, samples
while ``enable`` is low, and a peer with a 10 ms turnaround. The measurements of the cases around updates and
holdover entries carry ``sm_fresh`` = 1, which must be ignored.

The servo registers have a smoke test of their own, ``make test-servo_csr`` on seeds 1 and 2. It checks the
reset values against the C header, random writes with byte strobes against the read-back and the settings
vector, the status word and counters, the latch of each pair by its low word, and zero reads at unused
offsets.

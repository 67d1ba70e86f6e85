Histograms (lh_hist)
====================

Each feed has one ``lh_hist``. It keeps a latency histogram and a skew histogram of the samples that its matcher
offers, and on a snapshot it sends both histograms to the record writer as one header record and 22 bin records.
Every histogram has 64 bins and two banks. Samples are counted in the active bank while the other bank, once frozen
by a snapshot, is dumped and cleared. A snapshot therefore loses no sample, however long the record writer holds the
dump back.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - port
     - direction
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - core clock, synchronous active-low reset
   * - ``i_tod``
     - in
     - time bus. The unit registers it once and uses only that copy, called the bus copy below.
   * - ``i_cfg``
     - in
     - configuration (``hist_cfg_t``). ``snap_req`` is a one-cycle pulse.
   * - ``i_smp_valid``, ``i_smp``
     - in
     - one sample per cycle (``hist_smp_t``). ``lat_valid`` and ``skew_valid`` say which of the two values it carries.
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - out, in, out
     - dump records, valid/ready. A record is transferred in a cycle with both valid and ready high.
   * - ``o_sts``
     - out
     - status and counters (``hist_sts_t``)

The parameters are ``FEED`` (0 or 1), which selects the record source ``SRC_HIST0`` or ``SRC_HIST1``, and ``CNT_W``,
the width of a bin count (default ``HIST_CNT_W``, 40). A smaller ``CNT_W`` is only for tests of saturation.
``BINS`` is the number of bins in each histogram (default ``HIST_BINS``, 64). It must be a power of two, and a
smaller value is only for the formal proof, where it shortens the dump to ``BINS`` / 6 records per histogram,
rounded up. At the defaults the logic is the same as without the parameter, so the built design does not
change.

Binning
-------

A latency sample is taken when ``i_smp_valid``, ``i_smp.lat_valid`` and ``i_cfg.enable`` are high in the same cycle,
and a skew sample likewise with ``skew_valid``. Each is mapped to a bin with the base and shift presented in
``i_cfg`` in that cycle:

* The difference d = value - base is formed exactly. The latency and its base are unsigned 32-bit numbers, and the
  skew and its base are signed 32-bit numbers.
* A negative d goes to bin 0.
* Otherwise the bin is d >> shift (shift 0 to 31), and any result above 63 goes to bin 63.

So bin 0 also holds underflow and bin 63 overflow. With the skew defaults (base -8192, shift 10) each bin is 4 ns
wide, bin 0 holds skews below -28 ns and bin 63 holds skews of 220 ns and above.

A bin count saturates at 2^CNT_W - 1. Each histogram keeps a saturation flag per bank, which is set by any update
that leaves its bin at that maximum. Each histogram also keeps a 40-bit total per bank, the number of samples
counted in that bank, which saturates at 2^40 - 1 and does not stop at a saturated bin. With ``enable`` low samples
are ignored and not counted anywhere, and snapshots work as usual.

A sample presented in cycle c is counted in the bank that is active in cycle c. Its bin is written at the end of
cycle c+4, and the saturation bit of ``o_sts`` shows its effect from cycle c+5. The sample counters count it from
cycle c+1. One latency and one skew sample can be taken every cycle, without stalls.

Snapshots
---------

A snapshot is requested by ``i_cfg.snap_req`` or by the period timer, and each of them counts as one request.
The period timer counts second boundaries. A boundary is a cycle in which the bus copy has ``sec_edge`` set, that is
the cycle after ``i_tod.sec_edge``. Every boundary adds one to the timer, and the boundary at which the count
reaches ``i_cfg.snap_period`` raises a request and restarts the count from zero. With ``snap_period`` 0 the timer is
held at zero, and the first request after a period N is written comes at the Nth boundary. If the period is lowered
to a value at or below the count, the next boundary raises the request.

In a cycle s in which the unit is idle (``dump_busy`` low), it takes a snapshot if a request arrives in s or one is
pending. The snapshot:

* It makes the other bank active from cycle s+1. Samples presented in cycle s and earlier are in the frozen bank,
  and later ones are not.
* It records the bus copy of cycle s (``i_tod`` of cycle s-1, or time 0 in epoch 0 if ``i_rst_n`` was low in
  cycle s-1) and its epoch as the snapshot time.
* It takes the snapshot index, the number of snapshots taken since reset modulo 2^16 (0 for the first).
* It raises ``dump_busy`` and adds one to ``cnt_snapshots`` from cycle s+1.

The unit then waits until the last update of the frozen bank has been written. The header record goes out on
``o_rec`` from cycle s+6, followed by the latency bin records and then the skew bin records. A new record is loaded in
every cycle in which the output holds no record or its record is accepted, so with ``i_rec_ready`` held high record
k (the header being record 0) is presented in cycle s+6+k. Loading a bin record clears the bins it carries in the
frozen bank, and loading the header clears the bank's totals and saturation flags. When the dump ends the frozen bank
is empty and ready to become active again.

The dump ends in the cycle e in which the last skew bin record is accepted. ``dump_busy`` falls and ``evt_done``
pulses for one cycle in cycle e+1.

Requests that meet a dump
-------------------------

While ``dump_busy`` is high, a request does not start a snapshot. The first request marks a snapshot as pending, and
every later request until that snapshot is taken is merged into it. The pending snapshot is taken in cycle e+1, when
the unit is idle again. The header's merged field gives the number of requests merged into its snapshot, and
``cnt_merged`` counts all merged requests. The rules are:

* A snapshot taken from idle with no pending snapshot takes the first request of its cycle. A second request in
  that cycle (register and period timer together) is merged into it.
* A pending snapshot takes the request that made it pending. Every request after that, including requests in the
  cycle it is taken, is merged into it.

The merged field saturates at 65,535, ``cnt_merged`` wraps at 2^32.

Records
-------

Every record is 256 bits, word 0 in bits 31:0. The header record is ``rec_hist_hdr_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - word
     - bits
     - content
   * - 0
     - 3:0, 7:4, 11:8, 15:12, 31:16
     - type 4 (``REC_HIST_HDR``), source, snapshot epoch, 0, flags (bit 16 latency saturated, bit 17 skew saturated)
   * - 1, 2, 3
     - all
     - snapshot time: ns, seconds 31:0, then {seconds 47:32, subns}
   * - 4, 5
     - all
     - latency total 31:0, skew total 31:0
   * - 6
     - 15:0, 23:16, 31:24
     - 0, latency total 39:32, skew total 39:32
   * - 7
     - 15:0, 31:16
     - snapshot index, merged requests

A bin record (``rec_hist_bins_t``) holds six consecutive bins of one histogram. The latency histogram goes first as
11 records with first bins 0, 6, ..., 60, and the skew histogram follows in the same way. The last record of each
histogram carries bins 60 to 63 and two zero counts.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - bits
     - content
   * - 3:0
     - type 5 (``REC_HIST_BINS``)
   * - 7:4
     - source
   * - 8
     - 1 for the skew histogram, 0 for latency
   * - 9
     - 0
   * - 15:10
     - first bin
   * - 16+40j+39 : 16+40j
     - count of bin first bin + j, for j from 0 to 5, zero-extended from ``CNT_W``

Status
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - meaning
   * - ``dump_busy``
     - a snapshot has been taken and its dump has not ended
   * - ``snap_pending``
     - a snapshot waits for the running dump
   * - ``active_bank``
     - bank receiving samples, 0 after reset
   * - ``lat_sat``, ``skew_sat``
     - saturation flag of the active bank
   * - ``cnt_snapshots``
     - snapshots taken
   * - ``cnt_merged``
     - requests merged
   * - ``cnt_lat_samples``, ``cnt_skew_samples``
     - samples taken (with ``enable`` high)
   * - ``evt_done``
     - one-cycle pulse after each dump ends

The counters are 32 bits wide and wrap.

Reset
-----

A cycle with ``i_rst_n`` low clears every count, total and flag of both banks, makes bank 0 active, drops any
running dump and pending snapshot, and clears the period timer and all counters. The records of a dump cut short
this way are not sent. ``o_rec_valid`` is low from the cycle after the first reset cycle. A sample or a
``snap_req`` presented while ``i_rst_n`` is low is ignored, and one presented in the first cycle with ``i_rst_n``
high is taken as usual. The contents of the count flops are never used before a reset has cleared them.

Reset also clears the bus copy, as it clears the time bus. A snapshot taken in the first cycle after reset therefore
records time 0 in epoch 0, and never the time from before a one-cycle reset, while the bus keeps running or not.

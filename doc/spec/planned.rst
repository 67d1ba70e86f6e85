Timing-path units not built yet
-------------------------------

The PTP parser, the PTP engine, the servo, the Delay_Req transmitter and the pulse-per-second unit are not built.
Their ports on ``lh_tsu`` are fixed already, and the following rules bind them when they are built. The cases that
show each rule are in the test plan.

* The engine holds at most one Delay_Req outstanding. It expires, and is counted as lost, when the next Delay_Req is
  due or after the timeout register, whichever comes first. The transmitter reports every request it abandons because
  no transmit sideband arrived.
* The servo's frequency estimate divides the change between two offsets by their actual spacing in Sync intervals,
  taken from the sequenceIds, so a lost Sync does not double it.
* The servo takes its first frequency estimate from differences of the master-to-slave offset (t2 minus t1) alone.
  The mean path delay average starts with the first measurement whose t2 and t3 both fall after that frequency
  correction was applied. A delay computed while the frequency error was still uncorrected is wrong by the drift
  between t2 and t3 (12.5 us for a 50 ppm error and a Delay_Req half of a 1 s interval after the Sync), and with a
  weight of 1/16 about 260 ns of it would still be in the average after 60 samples.
* A phase step carries 16 bits of subns, so it never rounds by more than 2^-17 ns.

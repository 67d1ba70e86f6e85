"""Pulse per second and event capture (lh_pps), from its specification.

The model runs over a recorded stretch of the unit's inputs. Cycle 0 is the first cycle after reset; for cycles
before it the bus reads 0 in epoch 0, the addend is 3.0 ns, and every configuration level and the lock are 0.
"""

from dataclasses import dataclass

from .tod import IVAL_PER_SEC, SEC_MOD, SUBNS_BITS, Ts

PIPE = 4  # the bus copy, the compare, the claim and the pulse register
FIFO_DEPTH = 16
ADDEND_NOMINAL = 3 << 32
WIDTH_RESET = 33_333_333


@dataclass(frozen=True)
class Bus:
    time: Ts
    epoch: int
    stepped: bool


@dataclass(frozen=True)
class PpsCfg:
    enable: bool = False
    lock_gate: bool = False
    lead: int = 0
    width: int = WIDTH_RESET
    evt_enable: bool = False


RESET_BUS = Bus(Ts(0, 0, 0), 0, False)


@dataclass
class Claim:
    bus_cycle: int  # x, the bus cycle that made the claim
    second: int
    started: bool


@dataclass
class Capture:
    pin_cycle: int
    time: Ts
    epoch: int
    stored: bool


class PpsModel:
    """`bus(x)`, `addend(x)`, `cfg(x)`, `locked(x)` and `pin(x)` give the inputs of cycle x >= 0."""

    def __init__(self, bus, addend, cfg, locked, pin=None):
        self._bus = bus
        self._addend = addend
        self._cfg = cfg
        self._locked = locked
        self._pin = pin or (lambda x: False)

    def bus(self, x):
        return RESET_BUS if x < 0 else self._bus(x)

    def addend(self, x):
        return ADDEND_NOMINAL if x < 0 else self._addend(x)

    def cfg(self, x):
        return PpsCfg() if x < 0 else self._cfg(x)

    def locked(self, x):
        return False if x < 0 else self._locked(x)

    def pin(self, x):
        return False if x < 0 else self._pin(x)

    def pulses(self, last_cycle):
        """Claims and pulses decided from bus cycles 0 to `last_cycle`. Returns (claims, [(first high cycle,
        width)]) and leaves the last claimed second in `self.last`."""
        last = 0
        high_until = -1
        claims = []
        pulses = []
        prev = self.bus(-1)
        for x in range(last_cycle + 1):
            bus = self.bus(x)
            lead = self.cfg(x - PIPE).lead
            reach = ((lead + PIPE) * self.addend(x - PIPE)) >> 16
            tail = (bus.time.ns << SUBNS_BITS) + bus.time.subns
            hit = tail >= IVAL_PER_SEC - reach
            second = None
            if hit and (bus.time.sec + 1) % SEC_MOD != last:
                second = (bus.time.sec + 1) % SEC_MOD
            elif bus.stepped and bus.time.sec > prev.time.sec and bus.time.sec != last:
                second = bus.time.sec
            prev = bus
            if second is None:
                continue
            level = self.cfg(x + 1)
            start = level.enable and (not level.lock_gate or self.locked(x + 1)) and high_until < x + 3
            last = second
            claims.append(Claim(x, second, start))
            if start:
                width = self.cfg(x + 2).width or 1
                pulses.append((x + 4, width))
                high_until = x + 3 + width
        self.last = last
        return claims, pulses

    def captures(self, last_cycle, pops=()):
        """Captures of the rising edges in cycles 0 to `last_cycle`, in order, and whether each was stored.
        `pops` lists the cycles of evt_pop pulses."""
        out = []
        level = 0
        pushes = {}
        for c0 in range(last_cycle + 1):
            if self.pin(c0) and not self.pin(c0 - 1) and self.cfg(c0 + 1).evt_enable:
                bus = self.bus(c0 + 2)
                delay = (2 * self.addend(c0 + 2)) >> 16
                units = bus.time.units() - delay
                time = Ts.from_units(units) if units >= 0 else Ts(0, 0, 0)
                pushes[c0 + 5] = Capture(c0, time, bus.epoch, False)
        pop_set = set(pops)
        for t in range(last_cycle + 6):
            capture = pushes.get(t)
            full = level == FIFO_DEPTH
            if t in pop_set and level > 0:
                level -= 1
            if capture is not None:
                capture.stored = not full
                if not full:
                    level += 1
                out.append(capture)
        return out

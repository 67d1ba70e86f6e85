"""Decoders for the packed nets between the units that the top-level tests probe (read only)."""

from env import sample as read_int  # noqa: F401

CNT_W = 32


class Packed:
    """Field extraction from a packed struct read as one integer, fields listed from the most significant."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width, _ in fields)
        self.slices = {}
        low = self.width
        for name, width, signed in fields:
            low -= width
            self.slices[name] = (low, width, signed)

    def decode(self, value, names=None):
        out = {}
        for name in names or self.slices:
            low, width, signed = self.slices[name]
            field = (value >> low) & ((1 << width) - 1)
            if signed and field >> (width - 1):
                field -= 1 << width
            out[name] = field
        return out


TS = [("sec", 48, False), ("ns", 32, False), ("subns", 16, False)]
TOD_BUS = Packed(TS + [("epoch", 4, False), ("sec_edge", 1, False), ("stepped", 1, False)])
SERVO_CMD = Packed([("own", 1, False), ("addend_wr", 1, False), ("addend", 40, False), ("step_wr", 1, False),
                    ("step_sec", 48, True), ("step_ns", 32, False), ("step_subns", 16, False)])
MEAS = Packed([("coarse", 1, False), ("ms", 64, True), ("sm", 64, True), ("sm_fresh", 1, False),
               ("seq_id", 16, False), ("sm_seq_id", 16, False), ("log_interval", 8, True), ("epoch", 4, False),
               ("coarse_sec", 48, True), ("coarse_ns", 32, False), ("coarse_subns", 16, False)])
ELAPSED = Packed([("count", 64, False), ("mark_valid", 1, False), ("mark", 64, False)])
TOD_STS = Packed([
    ("addend", 40, False), ("utc_offset", 16, True), ("utc_sec", 48, False), ("utc_pending", 1, False),
    ("slew_active", 1, False), ("slew_remain", 64, True), ("snap_sec", 48, False), ("snap_ns", 32, False),
    ("snap_subns", 16, False), ("snap_epoch", 4, False), ("snap_utc_sec", 48, False), ("snap_valid", 1, False),
    ("cnt_step", CNT_W, False), ("cnt_set", CNT_W, False), ("cnt_refused", CNT_W, False),
    ("cnt_clamp", CNT_W, False), ("evt_refused", 1, False), ("evt_snap", 1, False), ("addend_min", 40, False),
    ("addend_max", 40, False), ("evt_servo_taken", 1, False), ("evt_servo_refused", 1, False)])


class ServoInputs:
    """The servo's ``enable`` and restart pulse, cycle by cycle, from the register writes the block took: the
    servo's CTRL and the engine's RESTART, each in force from the cycle two after its later handshake."""

    def __init__(self, env):
        self.r = env.csr.r
        self.points = [(-(1 << 40), False)]
        self.restarts = set()
        env.csr_write_hooks.append(self._on_write)

    def _on_write(self, wr):
        r = self.r
        addr = wr.addr & 0xFFFC
        cycle = wr.cycle + 2
        if addr == r.LH_SERVO_CTRL and wr.strb & 1:
            enable = bool(wr.data & r.LH_SERVO_CTRL_ENABLE_MASK)
            self.points = [p for p in self.points if p[0] < cycle] + [(cycle, enable)]
        elif addr == r.LH_ENGINE_CTRL and wr.strb >> 1 & 1 and wr.data & r.LH_ENGINE_CTRL_RESTART_MASK:
            self.restarts.add(cycle)

    def reset(self, cycle):
        """A block reset: enable low from `cycle` on."""
        self.points = [p for p in self.points if p[0] < cycle] + [(cycle, False)]

    def enable(self, cycle):
        value = False
        for start, level in self.points:
            if start <= cycle:
                value = level
        return value

"""Transaction-level reference model of Loggerhead-TSU, written from its specification."""

from .tod import Ts, bytes_to_ival, ival_to_rival, ival_to_rlat  # noqa: F401

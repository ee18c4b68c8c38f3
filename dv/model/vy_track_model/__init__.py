"""Transaction model of the read-reference tracker vy_track."""

from .replay import Result, check_trace
from .tracker import Handshakes, Tracker

__all__ = ["Handshakes", "Result", "Tracker", "check_trace"]

"""Top-level environment of mfl_lsu: reference model, core stub, DTLB and L2 models, scoreboard."""

from .config import BUILDS, Knobs
from .core import Counters, OpResult
from .lsu_env import LsuEnv
from .model import MemOp, PageMap, RefModel
from .scoreboard import CheckError
from .streams import AddressPool, random_mix, readback, sweep

__all__ = [
    "AddressPool", "BUILDS", "CheckError", "Counters", "Knobs", "LsuEnv", "MemOp", "OpResult",
    "PageMap", "RefModel", "random_mix", "readback", "sweep",
]

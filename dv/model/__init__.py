from .admission import Copy, Frame, RxAdmission, RxConfig, alpha_of, HEADROOM, MIN, SHARED
from .build import Build, load
from .wfq import HostWfq, TurnsAhead

__all__ = ["Build", "Copy", "Frame", "HEADROOM", "HostWfq", "MIN", "RxAdmission", "RxConfig",
           "SHARED", "TurnsAhead", "alpha_of", "load"]

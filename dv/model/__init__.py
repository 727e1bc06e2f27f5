from .admission import Copy, Frame, RxAdmission, RxConfig, alpha_of, HEADROOM, MIN, SHARED
from .build import Build, load
from .wfq import HostWfq

__all__ = ["Build", "Copy", "Frame", "HEADROOM", "HostWfq", "MIN", "RxAdmission", "RxConfig",
           "SHARED", "alpha_of", "load"]

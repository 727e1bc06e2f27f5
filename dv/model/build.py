"""Build sizes and field widths, read from the package so the model never drifts."""

import re
from dataclasses import dataclass
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "hum_pkg.sv"


def _package_text():
    return PACKAGE.read_text()


def _localparams(text):
    found = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text):
        found[name] = int(value)
    return found


def _struct_value(text, name):
    match = re.search(name + r"\s*=\s*'\{(.*?)\};", text, re.S)
    if not match:
        raise KeyError(f"{name} not found in {PACKAGE.name}")
    fields = {}
    for key, value in re.findall(r"(\w+)\s*:\s*(\d+)", match.group(1)):
        fields[key] = int(value)
    return fields


@dataclass(frozen=True)
class Build:
    name: str
    hosts: int
    ports: int
    funcs_per_host: int
    functions: int
    classes: int
    queues: int
    rx_cells: int
    rx_banks: int
    tx_cells: int
    tx_banks: int
    tag_w: int
    tag_frac: int
    skid_beats: int
    egress_frames: int
    default_headroom: int
    rep_entries: int
    widths: dict

    @property
    def cell_bytes(self):
        return self.widths["CELL_BYTES"]

    @property
    def max_frame(self):
        return self.widths["MAX_FRAME"]

    @property
    def min_frame(self):
        return self.widths["MIN_FRAME"]

    @property
    def quantum(self):
        return self.widths["QUANTUM_BYTES"]

    def host_of(self, func):
        return func // self.funcs_per_host

    def pf_of(self, host):
        return host * self.funcs_per_host + self.funcs_per_host - 1

    def funcs_of(self, host):
        base = host * self.funcs_per_host
        return list(range(base, base + self.funcs_per_host))

    def queue(self, func, tclass):
        return func * self.classes + tclass

    def cells(self, length):
        return (length + self.cell_bytes - 1) // self.cell_bytes


_FIELDS = ("hosts ports funcs_per_host functions classes queues rx_cells rx_banks tx_cells "
           "tx_banks tag_w tag_frac skid_beats egress_frames default_headroom rep_entries").split()


def load(name):
    """name is 'large' or 'small'."""
    text = _package_text()
    fields = _struct_value(text, "HUM_CFG_" + name.upper())
    missing = [f for f in _FIELDS if f not in fields]
    if missing:
        raise KeyError(f"HUM_CFG_{name.upper()} lacks {missing}")
    return Build(name=name, widths=_localparams(text), **{f: fields[f] for f in _FIELDS})

"""The register description rtl/regs/fl_ddrc_regs.rdl, compiled with systemrdl-compiler for one
configuration: every register with its offset, access type and fields (bit range, reset value,
access type). Used by the register generator (make regs) and by test_regmap_rdl."""

import os
from dataclasses import dataclass

from systemrdl import RDLCompiler
from systemrdl.rdltypes import AccessType, OnWriteType

from dv.model.fl_cfg import FlCfg

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
RDL = os.path.join(REPO, "rtl", "regs", "fl_ddrc_regs.rdl")
TOP = "fl_ddrc"
# Parameters of the description, taken from the configuration's top-level parameters.
PARAMS = ["NUM_PORTS", "NUM_RANKS", "DQ_W", "DEVICE_X16", "BG_W", "BA_W", "ROW_W", "COL_W",
          "RDQ_DEPTH", "WB_LINES", "ROB_DEPTH"]

# Access types of doc/registers.rst.
RW = "RW"
RO = "RO"
W1C = "W1C"
W1P = "W1P"


@dataclass
class Field:
    name: str
    lsb: int
    msb: int
    reset: int
    access: str
    absent: bool
    desc: str
    reserved: int = None    # reserved encoding (fl_reserved): a write of it keeps the field

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb



@dataclass
class Register:
    name: str
    offset: int
    title: str
    desc: str
    section: str
    shadow: str
    fields: list

    @property
    def reset(self):
        """Reset value as read: W1P fields and absent fields read 0."""
        v = 0
        for f in self.fields:
            if f.access != W1P and not f.absent:
                v |= f.reset << f.lsb
        return v

    @property
    def reserved_bits(self):
        """Bits that no field describes, present or absent: reserved (write 0, read 0)."""
        m = 0
        for f in self.fields:
            m |= f.mask
        return ~m & 0xFFFFFFFF

    def mask(self, *access):
        """Bits of the present fields with one of the access types."""
        m = 0
        for f in self.fields:
            if f.access in access and not f.absent:
                m |= f.mask
        return m

    @property
    def access(self):
        """The register's type in the page's tables: RO when every field is read-only, W1C or
        W1P when every field is, RW otherwise."""
        kinds = {f.access for f in self.fields}
        return kinds.pop() if len(kinds) == 1 and kinds <= {RO, W1C, W1P} else RW



def _access(f):
    if f.get_property("singlepulse"):
        return W1P
    if f.get_property("onwrite") == OnWriteType.woclr:
        return W1C
    sw = f.get_property("sw")
    if sw == AccessType.r:
        return RO
    if sw == AccessType.rw:
        return RW
    raise ValueError(f"{f.get_path()}: access {sw} is not one of the register map's types")


def _udp(node, name, default=None):
    return node.get_property(name) if name in node.list_properties(include_udp=True) else default


def compile_rdl(params=None):
    """The elaborated top node; params overrides parameters (None: camera-soc defaults)."""
    rdlc = RDLCompiler()
    rdlc.compile_file(RDL)
    return rdlc.elaborate(TOP, parameters=params or {}).top


def cfg_params(cfg):
    return {k: cfg.params[k] for k in PARAMS}


def registers(cfg=None, top=None):
    """Every register of the description, by offset, for a configuration (FlCfg or a name)."""
    if top is None:
        if isinstance(cfg, str):
            cfg = FlCfg(cfg)
        top = compile_rdl(cfg_params(cfg) if cfg is not None else None)
    regs = []
    for r in top.registers():
        fields = [Field(f.inst_name, f.lsb, f.msb, f.get_property("reset") or 0, _access(f),
                        bool(_udp(f, "fl_absent", False)), f.get_property("desc") or "",
                        _udp(f, "fl_reserved"))
                  for f in r.fields()]
        regs.append(Register(r.inst_name, r.absolute_address, r.get_property("name"),
                             r.get_property("desc") or "", _udp(r, "fl_section", ""),
                             _udp(r, "fl_shadow"), fields))
    regs.sort(key=lambda x: x.offset)
    return regs

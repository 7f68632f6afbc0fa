"""Configuration of one Flint-DDRC build: the top-level parameters (read from the shipped
parameter list rtl/cfg/<name>.f, the same list the Verilator build uses) and the derived
constants of the architecture document, section "Configurations"."""

import math
import os

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

CONFIG_NAMES = {"camera-soc": "camera_soc", "doorbell-cam": "doorbell_cam",
                "camera_soc": "camera_soc", "doorbell_cam": "doorbell_cam"}


def param_file(name):
    return os.path.join(REPO, "rtl", "cfg", CONFIG_NAMES[name] + ".f")


def read_params(name):
    """Parameters of a shipped configuration as a dict of ints."""
    params = {}
    with open(param_file(name)) as f:
        for line in f:
            line = line.strip()
            if line.startswith("-G") and "=" in line:
                key, val = line[2:].split("=", 1)
                params[key] = int(val, 0)
    return params


class FlCfg:
    """Parameters and derived constants; attribute names follow the architecture document."""

    def __init__(self, name="camera_soc", params=None):
        self.name = CONFIG_NAMES.get(name, name)
        p = dict(params) if params is not None else read_params(self.name)
        self.params = p
        self.NUM_PORTS = p["NUM_PORTS"]
        self.AXI_DATA_W = p["AXI_DATA_W"]
        self.AXI_ID_W = p["AXI_ID_W"]
        self.AXI_ADDR_W = p["AXI_ADDR_W"]
        self.PORT_RD_OUT = p["PORT_RD_OUT"]
        self.PORT_WR_OUT = p["PORT_WR_OUT"]
        self.DQ_W = p["DQ_W"]
        self.NUM_RANKS = p["NUM_RANKS"]
        self.BG_W = p["BG_W"]
        self.BA_W = p["BA_W"]
        self.ROW_W = p["ROW_W"]
        self.COL_W = p["COL_W"]
        self.RDQ_DEPTH = p["RDQ_DEPTH"]
        self.WB_LINES = p["WB_LINES"]
        self.ROB_DEPTH = p["ROB_DEPTH"]
        self.DEVICE_X16 = p["DEVICE_X16"]
        # Derived constants.
        self.ECC_W = 8 if self.DQ_W == 64 else 7
        self.LINE_BYTES = self.DQ_W
        self.LINE_W = 8 * self.LINE_BYTES
        self.LINE_WORDS = 8
        self.WORD_BYTES = self.DQ_W // 8
        self.OFF_BITS = int(math.log2(self.LINE_BYTES))
        self.LADDR_W = self.AXI_ADDR_W - self.OFF_BITS
        self.RANK_BITS = 1 if self.NUM_RANKS > 1 else 0
        self.MAP_W = self.RANK_BITS + self.BG_W + self.BA_W + self.ROW_W + self.COL_W - 3
        self.NBG = 1 << self.BG_W
        self.NBA = 1 << self.BA_W
        self.DFI_LANE_W = self.DQ_W + 8
        self.DFI_DATA_W = 2 * self.DFI_LANE_W
        self.DFI_MASK_W = self.DFI_DATA_W // 8
        self.LANE_BYTES = self.DFI_LANE_W // 8
        self.AXI_BYTES = self.AXI_DATA_W // 8
        self.MAX_SIZE = int(math.log2(self.AXI_BYTES))
        self.MAP_LIMIT_RESET = 1 << self.MAP_W

    def verilator_params(self):
        return {k: v for k, v in self.params.items()}

    def __repr__(self):
        return f"FlCfg({self.name})"

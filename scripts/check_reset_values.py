#!/usr/bin/env python3
"""Reset values against the interface specification (Timing tables, Configuration, Register constraints)."""
import itertools
import re
import sys

REGMAP = sys.argv[1] if len(sys.argv) > 1 else "rtl/include/phc_regmap.vh"

# timing table fields in register order, with the legal range of each (None where only a constraint applies)
FIELDS = [
    ("RL", 1, 63), ("WL", 2, 63), ("RCDRD", 2, 255), ("RCDWR", 2, 255), ("RP", 1, 255),
    ("RAS", 2, 255), ("RC", 1, 255), ("RTP", 1, 255), ("WR", 1, 255), ("RRDS", 1, 255),
    ("RRDL", 1, 255), ("FAW", 1, 255), ("CCDS", 2, 255), ("CCDL", 2, 255), ("WTRS", 1, 255),
    ("WTRL", 1, 255), ("RTW", 1, 255), ("RFCAB", 1, 1023), ("RFCPB", 1, 1023), ("RREFD", 1, 255),
    ("MRD", 1, 255), ("XP", 1, 255), ("XS", 1, 1023), ("CKESR", 1, 255), ("PD", 1, 255),
    ("REFIAB", None, None), ("REFIPB", None, None), ("REFWAIT", None, None),
]

# configuration fields, signed where the fields are two's complement
CONFIG = {
    "MAP_MODE": (0, 1), "REF_MODE": (0, 2), "REF_ORDER": (0, 1), "REF_POST": (1, 8),
    "REF_PULL": (0, 8), "CONT_EN": (0, 1), "CONT_ON": (-16, 15), "CONT_OFF": (-16, 15),
    "WM_HIGH": (1, 32), "WM_LOW": (0, 31), "MIN_BATCH": (0, 63), "AGE_CAP": (1, 4095),
    "PD_EN": (0, 1), "PD_IDLE": (1, 1023), "RESET_HOLD": (0, (1 << 20) - 1),
}
SIGNED = {"CONT_ON", "CONT_OFF"}

failures = []


def fail(text):
    failures.append(text)
    print("FAIL " + text)


def read_regmap(path):
    text = open(path).read()
    tables = []
    for point in range(3):
        match = re.search(r"localparam \[28\*16-1:0\] PHC_TBL_RST_P%d = \{([^}]*)\};" % point, text)
        if not match:
            sys.exit("no reset table of point %d in %s" % (point, path))
        # the concatenation starts with the highest field
        values = [int(v) for v in re.findall(r"16'd(\d+)", match.group(1))][::-1]
        if len(values) != len(FIELDS):
            sys.exit("point %d: %d values, expected %d" % (point, len(values), len(FIELDS)))
        tables.append(dict(zip((name for name, _, _ in FIELDS), values)))

    config = {}
    for name in CONFIG:
        match = re.search(r"localparam \[(\d+):0\] PHC_CFG_RST_%s = \d+'([bd])(\d+);" % name, text)
        if not match:
            sys.exit("no reset value of %s in %s" % (name, path))
        width = int(match.group(1)) + 1
        value = int(match.group(3), 2 if match.group(2) == "b" else 10)
        if name in SIGNED and value >= 1 << (width - 1):
            value -= 1 << width
        config[name] = value
    return tables, config


def half(interval):
    return (interval - 1) >> 1


def check_ranges(tables, config):
    for point, table in enumerate(tables):
        for name, low, high in FIELDS:
            if low is not None and not low <= table[name] <= high:
                fail("point %d: %s %d outside %d to %d" % (point, name, table[name], low, high))
    for name, (low, high) in CONFIG.items():
        if not low <= config[name] <= high:
            fail("configuration: %s %d outside %d to %d" % (name, config[name], low, high))


def check_mode(tables, config, mode, pd_enable, cont_enable):
    label = "REF_CTRL.MODE %d, PD.EN %d, CONT_EN %d" % (mode, pd_enable, cont_enable)
    post = config["REF_POST"]
    pull = config["REF_PULL"]
    checks = 0

    if cont_enable and not -pull <= config["CONT_OFF"] < config["CONT_ON"] <= post:
        fail("%s: continuous-mode thresholds -%d <= OFF %d < ON %d <= P %d broken" %
             (label, pull, config["CONT_OFF"], config["CONT_ON"], post))
    checks += 1
    if not config["WM_LOW"] < config["WM_HIGH"]:
        fail("%s: watermarks LOW %d < HIGH %d broken" % (label, config["WM_LOW"], config["WM_HIGH"]))
    checks += 1
    if mode == 0:
        return checks

    for point, t in enumerate(tables):
        close = max(t["RAS"], t["RTP"], t["WL"] + 2 + t["WR"])
        extra = t["PD"] + t["XP"] + 1 if pd_enable else 0
        start = max(t["REFWAIT"] + close, extra) + max(t["RP"], 2)
        if mode == 1:
            interval = t["REFIAB"]
            claim = start + t["RFCAB"] + 1
            bound = "all-bank"
        else:
            interval = t["REFIPB"]
            claim = start + max(t["RREFD"], t["RRDS"]) + 1
            bound = "per-bank"
        if not half(interval) > claim:
            fail("%s, point %d: debt bound, %s mode, (tREFI - 1) >> 1 = %d is not above %d" %
                 (label, point, bound, half(interval), claim))
        checks += 1

        start = t["XS"] + 8 * t["MRD"]
        if not start < (post + pull) * half(interval):
            fail("%s, point %d: refresh start after SRX, tXS + 8 x tMRD = %d is not below %d" %
                 (label, point, start, (post + pull) * half(interval)))
        checks += 1

        if mode == 2:
            limit = (16 - post - pull - 1) * half(t["REFIPB"])
            if not t["RFCPB"] < limit:
                fail("%s, point %d: per-bank refresh recovery, tRFCpb %d is not below %d" %
                     (label, point, t["RFCPB"], limit))
            checks += 1
    return checks


def main():
    tables, config = read_regmap(REGMAP)
    check_ranges(tables, config)
    checks = len(FIELDS) * 3 + len(CONFIG)
    for mode, pd_enable, cont_enable in itertools.product((0, 1, 2), (0, 1), (0, 1)):
        checks += check_mode(tables, config, mode, pd_enable, cont_enable)
    print("reset values: %d checks, %d failures" % (checks, len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

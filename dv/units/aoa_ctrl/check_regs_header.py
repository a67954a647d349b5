#!/usr/bin/env python3
"""Check that the estimator's register header matches lh_aoa_pkg."""
import re
import subprocess
import sys
import tempfile

PKG = "rtl/lh_aoa_pkg.sv"
HEADER = "sw/lh_aoa_regs.h"

# Package constant -> header expression that must have the same value
SAME = {
    "ID_VALUE": "LH_AOA_ID_VALUE",
    "ELEM_MAP0_RESET": "LH_AOA_ELEM_MAP0_RESET",
    "ELEM_MAP1_RESET": "LH_AOA_ELEM_MAP1_RESET",
    "CAL_RESET": "LH_AOA_CAL_RESET",
    "RESULT_MAGIC": "LH_AOA_RESULT_MAGIC",
    "LIST_MAGIC": "LH_AOA_LIST_MAGIC",
    "CHAN_MAGIC": "LH_AOA_CHAN_MAGIC",
    "CHAN_CTX_BYTES": "LH_AOA_CHAN_CTX_BYTES",
    "HDR_BYTES": "LH_AOA_HDR_BYTES",
    "ENTRY_BYTES": "LH_AOA_ENTRY_BYTES",
    "ENTRY_MAX": "LH_AOA_CAP_MAX",
    "NUM_ELEM": "LH_AOA_NUM_ELEM",
    "NUM_SRC": "LH_AOA_NUM_SRC",
    "QUEUE_DEPTH": "LH_AOA_QUEUE_DEPTH",
    "SRC_STRIDE": "LH_AOA_SRC_STRIDE",
    "CAL_FRAC_W": "LH_AOA_CAL_FRAC_BITS",
    "STATUS_QUEUED_LSB": "LH_AOA_STATUS_QUEUED_SHIFT",
    "LAST_FLAGS_HEADER_ERROR": "LH_AOA_LAST_FLAGS_HEADER_ERROR",
}

# Bit positions in the package, single-bit masks in the header
BITS = {
    "CTRL_PUSH": "LH_AOA_CTRL_PUSH",
    "CTRL_ABORT": "LH_AOA_CTRL_ABORT",
    "CTRL_COUNT_CLEAR": "LH_AOA_CTRL_COUNT_CLEAR",
    "STATUS_IDLE": "LH_AOA_STATUS_IDLE",
    "STATUS_BUSY": "LH_AOA_STATUS_BUSY",
    "IRQ_JOB_DONE": "LH_AOA_IRQ_JOB_DONE",
    "IRQ_ERROR": "LH_AOA_IRQ_ERROR",
    "CFG_CAL_EN": "LH_AOA_CFG_CAL_EN",
    "LAST_FLAGS_HEADER_ERROR": "LH_AOA_LAST_FLAGS_HEADER_ERROR",
}

# Result header flags, from bit 0 of the struct upwards
HDR_FLAGS = ["VALID", "ABORTED", "AXI_ERROR", "HEADERS_ONLY", "OVERFLOW", "MISMATCH", "STALE",
             "FORMAT", "LIST_AXI_ERROR", "LIST_OVERFLOW"]
ENTRY_FLAGS = ["INVISIBLE", "ELEM_ERROR", "ENTRY_ERROR", "FORMAT"]


def sv_value(text):
    text = text.strip()
    m = re.fullmatch(r"(?:\d+)?'s?([hdb])([0-9a-fA-F_]+)", text)
    if m:
        return int(m.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[m.group(1)])
    return int(text.replace("_", ""), 0)


def main():
    pkg = open(PKG).read()
    consts = {}
    for name, value in re.findall(r"localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", pkg):
        try:
            consts[name] = sv_value(value)
        except ValueError:
            pass

    checks = []
    for name, value in consts.items():
        if name.startswith("REG_"):
            macro = {"REG_SRC_BASE": "LH_AOA_SRC_BASE", "REG_CAL_BASE": "LH_AOA_CAL_BASE"}.get(
                name, "LH_AOA_" + name[4:])
            checks.append((name, macro, value))
    for name, macro in SAME.items():
        if name in BITS:
            continue
        checks.append((name, macro, consts[name]))
    for name, macro in BITS.items():
        checks.append((name, macro, 1 << consts[name]))
    for bit, flag in enumerate(HDR_FLAGS):
        checks.append(("header flag " + flag, "LH_AOA_HDR_" + flag, 1 << bit))
    for bit, flag in enumerate(ENTRY_FLAGS):
        checks.append(("entry flag " + flag, "LH_AOA_ENTRY_" + flag, 1 << bit))
    for name in ["MAGIC", "SEQ", "TIME_LO", "TIME_HI"]:
        checks.append(("HW_" + name, "LH_AOA_HW_" + name, consts["HW_" + name]))

    # The struct order of the header flags in the package
    struct = re.search(r"typedef struct packed \{(.*?)\} lh_aoa_hdr_flags_t;", pkg, re.S).group(1)
    fields = re.findall(r"logic(?:\s*\[[^\]]*\])?\s+(\w+);", struct)
    if [f.upper() for f in reversed(fields) if f != "reserved"] != HDR_FLAGS:
        print("header flag order in the package differs: %s" % fields)
        return 1

    source = '#include <stdio.h>\n#include "%s"\nint main(void) {\n' % HEADER
    for name, macro, _ in checks:
        source += '  printf("%%llu\\n", (unsigned long long)(%s));\n' % macro
    source += "  return 0;\n}\n"
    with tempfile.TemporaryDirectory() as tmp:
        with open(tmp + "/check.c", "w") as f:
            f.write(source)
        subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I.", "-o", tmp + "/check",
                        tmp + "/check.c"], check=True)
        values = subprocess.run([tmp + "/check"], check=True, capture_output=True,
                                text=True).stdout.split()

    errors = 0
    for (name, macro, expected), seen in zip(checks, values):
        if int(seen) != expected:
            print("%s: package %#x, header %s %#x" % (name, expected, macro, int(seen)))
            errors += 1
    print("register header: %d values checked, %d differ" % (len(checks), errors))
    return 1 if errors or len(values) != len(checks) else 0


if __name__ == "__main__":
    sys.exit(main())

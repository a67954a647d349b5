#!/usr/bin/env python3
"""Check that the register header matches the register map in lh_pkg."""
import re
import sys

PKG = "rtl/lh_pkg.sv"
HEADER = "sw/lh_isac_regs.h"

# Package name -> header macro, where the two differ beyond the prefix
RENAMED = {
    "CT_CTX_STRIDE": "LH_ISAC_CT_CTX_STRIDE",
    "MAP_CTX_STRIDE": "LH_ISAC_MAP_CTX_STRIDE",
    "MAP_HDR_OFFSET": "LH_ISAC_MAP_HDR_OFFSET",
    "LIST_CTX_STRIDE": "LH_ISAC_LIST_CTX_STRIDE",
    "MAP_HDR_MAGIC": "LH_ISAC_MAP_HDR_MAGIC",
    "LIST_HDR_MAGIC": "LH_ISAC_LIST_HDR_MAGIC",
    "CHAN_CTX_STRIDE": "LH_ISAC_CHAN_CTX_STRIDE",
    "CHAN_HDR_OFFSET": "LH_ISAC_CHAN_HDR_OFFSET",
    "CHAN_HDR_MAGIC": "LH_ISAC_CHAN_HDR_MAGIC",
    "HDR_STAMP_WORD": "LH_ISAC_HDR_W_STAMP_LO",
    "MAP_HDR_BYTES": "LH_ISAC_MAP_HDR_BYTES",
    "LIST_HDR_BYTES": "LH_ISAC_LIST_HDR_BYTES",
    "DET_CAP_MAX": "LH_ISAC_DET_CAP_MAX",
    "ID_VALUE": "LH_ISAC_ID_VALUE",
    "CP_DEFAULT_COUNT": "LH_ISAC_CP_COUNT_RESET",
    "CP_LONG": "LH_ISAC_CP_LONG_RESET",
    "CP_NORMAL": "LH_ISAC_CP_NORMAL_RESET",
    "SCALE_QPSK": "LH_ISAC_SCALE_QPSK_RESET",
    "SCALE_QAM16": "LH_ISAC_SCALE_QAM16_RESET",
    "SCALE_QAM64": "LH_ISAC_SCALE_QAM64_RESET",
    "SCALE_QAM256": "LH_ISAC_SCALE_QAM256_RESET",
    "SCALE_QAM1024": "LH_ISAC_SCALE_QAM1024_RESET",
    "RANGE_START_MAX": "LH_ISAC_RANGE_START_MAX",
    "NUM_CTX": "LH_ISAC_NUM_CTX",
    "CP_TABLE_DEPTH": "LH_ISAC_CP_TABLE_DEPTH",
    "NUM_SCALES": "LH_ISAC_NUM_SCALES",
    "GUARD_R_MAX": "LH_ISAC_CFAR_GUARD_R_MAX",
    "TRAIN_R_MAX": "LH_ISAC_CFAR_TRAIN_R_MAX",
    "GUARD_D_MAX": "LH_ISAC_CFAR_GUARD_D_MAX",
    "TRAIN_D_MAX": "LH_ISAC_CFAR_TRAIN_D_MAX",
    "CFAR_K_RESET": "LH_ISAC_CFAR_K_RESET",
    "ALPHA_R_RESET": "LH_ISAC_CFAR_ALPHA_R_RESET",
    "ALPHA_D_RESET": "LH_ISAC_CFAR_ALPHA_D_RESET",
    "DET_CAP_RESET": "LH_ISAC_DET_CAP_RESET",
}

# Bit positions in the package, single-bit masks in the header
BITS = {
    "CTRL_ENABLE": "LH_ISAC_CTRL_ENABLE",
    "CTRL_COMMIT": "LH_ISAC_CTRL_COMMIT",
    "CTRL_ABORT": "LH_ISAC_CTRL_ABORT",
    "CTRL_CYCLES_CLEAR": "LH_ISAC_CTRL_CYCLES_CLEAR",
    "STATUS_IDLE": "LH_ISAC_STATUS_IDLE",
    "STATUS_RUNNING": "LH_ISAC_STATUS_RUNNING",
    "STATUS_COMMIT_PENDING": "LH_ISAC_STATUS_COMMIT_PENDING",
    "IRQ_FRAME_DONE": "LH_ISAC_IRQ_FRAME_DONE",
    "IRQ_MAP_DONE": "LH_ISAC_IRQ_MAP_DONE",
    "IRQ_SYM_DROPPED": "LH_ISAC_IRQ_SYM_DROPPED",
    "IRQ_AXI_ERROR": "LH_ISAC_IRQ_AXI_ERROR",
    "IRQ_LIST_OVERFLOW": "LH_ISAC_IRQ_LIST_OVERFLOW",
    "IRQ_REF_ERROR": "LH_ISAC_IRQ_REF_ERROR",
    "FCFG_CLUTTER_EN": "LH_ISAC_FRAME_CFG_CLUTTER_EN",
    "FCFG_COEF_EN": "LH_ISAC_FRAME_CFG_COEF_EN",
    "FCFG_COEF_BANK": "LH_ISAC_FRAME_CFG_COEF_BANK",
    "FCFG_WIN_EN": "LH_ISAC_FRAME_CFG_WIN_EN",
    "FCFG_WIN_BANK": "LH_ISAC_FRAME_CFG_WIN_BANK",
    "FCFG_CHAN_EN": "LH_ISAC_FRAME_CFG_CHAN_EN",
    "CG_XFORM_FORCE": "LH_ISAC_CG_XFORM_FORCE",
    "CG_DOPPLER_FORCE": "LH_ISAC_CG_DOPPLER_FORCE",
    "CG_CFAR_FORCE": "LH_ISAC_CG_CFAR_FORCE",
    "CCFG_MODE": "LH_ISAC_CFAR_CFG_MODE_OS",
}

SHIFTS = {
    "STATUS_CTX_LIVE_LSB": "LH_ISAC_STATUS_CTX_LIVE_SHIFT",
    "FCFG_FLEN_LSB": "LH_ISAC_FRAME_CFG_FLEN_SHIFT",
    "CCFG_K_LSB": "LH_ISAC_CFAR_CFG_K_SHIFT",
    "CCFG_GUARD_R_LSB": "LH_ISAC_CFAR_CFG_GUARD_R_SHIFT",
    "CCFG_TRAIN_R_LSB": "LH_ISAC_CFAR_CFG_TRAIN_R_SHIFT",
    "CCFG_GUARD_D_LSB": "LH_ISAC_CFAR_CFG_GUARD_D_SHIFT",
    "CCFG_TRAIN_D_LSB": "LH_ISAC_CFAR_CFG_TRAIN_D_SHIFT",
}


def sv_value(text, known):
    def literal(m):
        return str(int(m.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[m.group(2)]))

    text = re.sub(r"(\d+)?'([hdb])([0-9a-fA-F_]+)", literal, text.strip())
    text = re.sub(r"\b[A-Z]\w*\b", lambda m: str(known[m.group(0)]), text)
    return int(eval(text.replace("/", "//"), {"__builtins__": {}}))


def c_value(text, macros):
    text = re.sub(r"UINT(32|64)_C\(([^)]*)\)", r"(\2)", text)
    text = re.sub(r"\(uint32_t\)", "", text)
    for name in sorted(macros, key=len, reverse=True):
        text = text.replace(name, "(%d)" % macros[name])
    return eval(text, {"__builtins__": {}})


def main():
    pkg = {}
    for m in re.finditer(r"localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);",
                         open(PKG).read()):
        try:
            pkg[m.group(1)] = sv_value(m.group(2), pkg)
        except (KeyError, SyntaxError, ValueError):
            pass
    header = {}
    for m in re.finditer(r"#define\s+(LH_ISAC_\w+)\s+(.+)", open(HEADER).read()):
        body = m.group(2).split("/*")[0].strip()
        try:
            header[m.group(1)] = c_value(body, header)
        except Exception:
            pass

    pairs = []
    for name, value in pkg.items():
        if name.startswith("REG_"):
            pairs.append((name, value, "LH_ISAC_" + name[4:]))
    pairs += [(n, pkg[n], c) for n, c in RENAMED.items()]
    pairs += [(n, 1 << pkg[n], c) for n, c in BITS.items()]
    pairs += [(n, pkg[n], c) for n, c in SHIFTS.items()]

    errors = 0
    for name, value, macro in pairs:
        if macro not in header:
            print("missing %s for %s" % (macro, name))
            errors += 1
        elif header[macro] != value:
            print("%s = %#x but %s = %#x" % (macro, header[macro], name, value))
            errors += 1
    print("checked %d constants, %d mismatches" % (len(pairs), errors))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

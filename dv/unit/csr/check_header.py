#!/usr/bin/env python3
"""Compare the C register header with the register map include and the register block ports."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HEADER_DIR = os.path.join(ROOT, "sw")
HEADER = os.path.join(HEADER_DIR, "ard_ddrc_regs.h")
DUMP_C = os.path.join(os.path.dirname(os.path.abspath(__file__)), "check_header.c")
REGS_VH = os.path.join(ROOT, "rtl", "include", "ard_regs.vh")
DEFS_VH = os.path.join(ROOT, "rtl", "include", "ard_defs.vh")
CSR_V = os.path.join(ROOT, "rtl", "csr", "ard_csr.v")
CSR_ECC_V = os.path.join(ROOT, "rtl", "csr", "ard_csr_ecc.v")

# Header fields and the register block port that carries each, with the number of copies
RTL_FIELDS = {
    "ARD_CFG_BANK_ORG": ("csr_bank_org", 1),
    "ARD_CFG_TWO_RANKS": ("csr_two_ranks", 1),
    "ARD_CFG_MAP": ("csr_map", 1),
    "ARD_CFG_BL32": ("csr_bl32", 1),
    "ARD_CFG_ECC_EN": ("csr_ecc_en", 1),
    "ARD_CFG_ROW_BITS": ("csr_row_bits", 1),
    "ARD_CFG_REF_PER_BANK": ("csr_ref_per_bank", 1),
    "ARD_ECC_BASE_LINE": ("csr_ecc_base", 1),
    "ARD_PAGE_POLICY": ("csr_page_policy", 1),
    "ARD_PAGE_TIMER": ("csr_page_timer", 1),
    "ARD_SCHED_WR_HI": ("csr_wr_hi", 1),
    "ARD_SCHED_WR_LO": ("csr_wr_lo", 1),
    "ARD_SCHED_RANK_GROUP": ("csr_rank_group", 1),
    "ARD_REF_LIMIT": ("csr_ref_limit", 1),
    "ARD_REF_EN": ("csr_ref_en", 1),
    "ARD_PWR_PD_IDLE": ("csr_pd_idle", 1),
    "ARD_PWR_SR_IDLE": ("csr_sr_idle", 1),
    "ARD_AGE_LIMIT": ("csr_age_limit", 1),
    "ARD_SEQ_MRW_COUNT": ("csr_mrw_count", 1),
    "ARD_FREQ_TIMEOUT": ("csr_freq_timeout", 1),
    "ARD_CTRL_INIT_START": ("csr_init_start", 1),
    "ARD_CTRL_QUIESCE": ("csr_quiesce_req", 1),
    "ARD_CTRL_FREQ_START": ("csr_freq_start", 1),
    "ARD_CTRL_FREQ_TARGET": ("csr_freq_target", 1),
    "ARD_STATUS_ACTIVE_SET": ("seq_tim_sel", 1),
    "ARD_MRR_DATA": ("seq_mrr_data", 8 // 8),
    "ARD_QOS_CLASS": ("csr_qos_class", 8),
    "ARD_QOS_MAX_RD": ("csr_qos_max_rd", 8),
    "ARD_QOS_DEADLINE_VAL": ("csr_qos_deadline", 8),
    "ARD_QOS_RATE": ("csr_qos_rate", 8),
    "ARD_QOS_DEPTH": ("csr_qos_depth", 8),
    "ARD_TSET_VALUE": ("csr_tim_act", 32),
    "ARD_ECC_CTRL_SCRUB_EN": ("csr_scrub_en", 1),
    "ARD_ECC_CTRL_DRAIN_AFTER": ("csr_ecc_drain_after", 1),
    "ARD_ECC_CTRL_INIT_BUSY": ("scrub_init_busy", 1),
    "ARD_ECC_CTRL_INIT_DONE": ("scrub_init_done", 1),
    "ARD_ECC_CTRL_FLUSH_BUSY": ("ecc_flush_busy", 1),
    "ARD_SCRUB_LINE": ("csr_scrub_start", 1),
    "ARD_SCRUB_INTERVAL": ("csr_scrub_interval", 1),
    "ARD_ERR_INFO_SYNDROME": ("dp_err_syndrome", 2),
    "ARD_ERR_INFO_UE": ("dp_err_ue", 2),
    "ARD_ERR_INFO_SOURCE": ("dp_err_src", 1),
    "ARD_ERR_INFO_PORT": ("dp_err_port", 1),
}

# Fields that share one register word, where the name prefix does not tell
FIELD_WORDS = {
    "ARD_ECC_CTRL_SCRUB_EN": "ECC_CTRL",
    "ARD_ECC_CTRL_INIT_START": "ECC_CTRL",
    "ARD_ECC_CTRL_CNT_CLEAR": "ECC_CTRL",
    "ARD_ECC_CTRL_DRAIN_AFTER": "ECC_CTRL",
    "ARD_ECC_CTRL_INIT_BUSY": "ECC_CTRL",
    "ARD_ECC_CTRL_INIT_DONE": "ECC_CTRL",
    "ARD_ECC_CTRL_FLUSH_BUSY": "ECC_CTRL",
    "ARD_SCRUB_LINE": "SCRUB_LINE",
    "ARD_SCRUB_INTERVAL": "SCRUB_RATE",
    "ARD_ERR_ADDR_WORD": "ERR_ADDR",
    "ARD_ERR_INFO_SYNDROME": "ERR_INFO",
    "ARD_ERR_INFO_UE": "ERR_INFO",
    "ARD_ERR_INFO_SOURCE": "ERR_INFO",
    "ARD_ERR_INFO_PORT": "ERR_INFO",
    "ARD_ERR_INFO_OVERFLOW": "ERR_INFO",
    "ARD_ERR_INFO_VALID": "ERR_INFO",
    "ARD_QOS_CLASS": "QOS_CFG",
    "ARD_QOS_MAX_RD": "QOS_CFG",
    "ARD_QOS_DEADLINE_VAL": "QOS_DEADLINE",
    "ARD_QOS_RATE": "QOS_TOKEN",
    "ARD_QOS_DEPTH": "QOS_TOKEN",
}


def verilog_value(text, known):
    text = text.strip()
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F_]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    if re.fullmatch(r"[A-Za-z_]\w*(\s*[*+]\s*[A-Za-z_]\w*)*", text):
        try:
            return eval(text, {}, dict(known))  # only names already parsed
        except NameError:
            return None
    return None


def parse_vh(path):
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
            if match:
                value = verilog_value(match.group(2), values)
                if value is not None:
                    values[match.group(1)] = value
    return values


def parse_ports(path):
    widths = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*(?:input|output)\s+(?:reg\s+)?(?:\[\s*(\d+)\s*:\s*0\s*\]\s*)?(\w+)", line)
            if match:
                widths[match.group(2)] = int(match.group(1)) + 1 if match.group(1) else 1
    return widths


def header_names(path):
    names = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"#define\s+(ARD_\w+)\s+\S", line)
            if match and not match.group(1).endswith("_H"):
                names.append(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", help="folder for the compiled dump program")
    args = parser.parse_args()

    build = args.build or tempfile.mkdtemp(prefix="ard_hdr_")
    os.makedirs(build, exist_ok=True)
    exe = os.path.join(build, "check_header")
    print(f"check_header: compiling {os.path.relpath(DUMP_C, ROOT)}")
    subprocess.run(["cc", "-O2", "-Wall", "-I", HEADER_DIR, DUMP_C, "-o", exe], check=True)
    dump = {}
    for line in subprocess.run([exe], check=True, capture_output=True, text=True).stdout.splitlines():
        name, value = line.split()
        dump[name] = int(value, 16)

    regs = parse_vh(REGS_VH)
    defs = parse_vh(DEFS_VH)
    ports = parse_ports(CSR_V)
    ports.update(parse_ports(CSR_ECC_V))
    passed = 0
    failed = 0

    def check(cond, what):
        nonlocal passed, failed
        if cond:
            passed += 1
        else:
            failed += 1
            print(f"FAIL: {what}")

    # Every header constant is printed
    print("check_header: header constants against the register map")
    names = header_names(HEADER)
    for name in names:
        check(name in dump, f"{name} missing from the dump program")

    # Plain constants equal the include files
    for name in names:
        if name not in dump or name.endswith("_SHIFT") or name.endswith("_MASK"):
            continue
        if name in regs:
            check(dump[name] == regs[name], f"{name} = {dump[name]:#x}, register map {regs[name]:#x}")
        elif name in defs:
            check(dump[name] == defs[name], f"{name} = {dump[name]:#x}, definitions {defs[name]:#x}")
        else:
            check(False, f"{name} has no counterpart in the register map")

    # Field positions and masks
    print("check_header: field positions, masks and widths")
    words = {}
    for name in names:
        if not name.endswith("_MASK"):
            continue
        base = name[: -len("_MASK")]
        mask = dump[name]
        shift_name = base + "_SHIFT"
        lsb = (mask & -mask).bit_length() - 1
        width = bin(mask).count("1")
        check(mask != 0 and mask >> lsb == (1 << width) - 1, f"{name} is not one contiguous field")
        if shift_name in dump:
            check(dump[shift_name] == lsb, f"{shift_name} does not match its mask")
            if base + "_LSB" in regs:
                check(dump[shift_name] == regs[base + "_LSB"], f"{shift_name} against {base}_LSB")
            elif base in regs:
                check(dump[shift_name] == regs[base], f"{shift_name} against {base}")
            else:
                check(base in RTL_FIELDS, f"{shift_name} has no counterpart")
        else:
            check(lsb == 0 and base in RTL_FIELDS, f"{base} has a mask without a shift")
        if base + "_W" in regs:
            check(width == regs[base + "_W"], f"{name} width against {base}_W")
        elif base in regs and not (base + "_LSB") in regs:
            check(width == 1, f"{name} of a single-bit field is {width} bits")
        if base in RTL_FIELDS:
            port, copies = RTL_FIELDS[base]
            check(port in ports and ports[port] == width * copies,
                  f"{name} width {width} against port {port} ({ports.get(port)} bits, {copies} copies)")
        word = FIELD_WORDS.get(base, base.split("_")[1])
        for other, other_mask in words.get(word, []):
            check(other_mask & mask == 0, f"{name} overlaps {other}")
        words.setdefault(word, []).append((name, mask))

    # Every register-map entry reaches the header
    for name in regs:
        if name.endswith("_W"):
            continue
        shift = name[: -len("_LSB")] + "_SHIFT" if name.endswith("_LSB") else name + "_SHIFT"
        check(name in dump or shift in dump, f"{name} of the register map is not in the header")
    for name in defs:
        if name.startswith("ARD_T_"):
            check(dump.get(name) == defs[name], f"timing field {name}")

    # Address helpers
    print("check_header: address helpers")
    for port in range(defs["ARD_NPORT"]):
        for reg in ("CFG", "DEADLINE", "TOKEN"):
            expect = regs["ARD_REG_QOS_BASE"] + port * regs["ARD_REG_QOS_STRIDE"] + regs["ARD_QOS_" + reg]
            check(dump.get(f"ARD_REG_QOS({port},{reg})") == expect, f"ARD_REG_QOS({port},{reg})")
        check(dump.get(f"ARD_REG_CNT_RT_LAT({port})") == regs["ARD_REG_CNT_RT_LAT_BASE"] + 4 * port,
              f"ARD_REG_CNT_RT_LAT({port})")
        for reg in ("LATE", "BOUND"):
            base = regs[f"ARD_REG_CNT_RT_{reg}_BASE"]
            check(dump.get(f"ARD_REG_CNT_RT_{reg}({port})") == base + 4 * port, f"ARD_REG_CNT_RT_{reg}({port})")
    for tset in range(defs["ARD_NSET"]):
        for field in range(defs["ARD_TIM_N"]):
            expect = regs["ARD_REG_TSET_BASE"] + tset * regs["ARD_REG_TSET_STRIDE"] + 4 * field
            check(dump.get(f"ARD_REG_TSET({tset},{field})") == expect, f"ARD_REG_TSET({tset},{field})")
    for idx in range(regs["ARD_MRW_N"]):
        check(dump.get(f"ARD_REG_MRW({idx})") == regs["ARD_REG_MRW_BASE"] + 4 * idx, f"ARD_REG_MRW({idx})")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

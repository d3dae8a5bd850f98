#!/usr/bin/env python3
"""Check sw/kd_regs.h against the package and the register decoder."""

import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HEADER = os.path.join(ROOT, "sw", "kd_regs.h")
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "kd_pkg.sv")
DECODER = os.path.join(ROOT, "rtl", "ctl", "kd_ctl_regs.sv")
CONTROLLER = os.path.join(ROOT, "rtl", "ctl", "kd_ctl.sv")
TABLES = os.path.join(ROOT, "rtl", "ctl", "kd_ctl_tables.sv")
MODEL_LDPC = os.path.join(ROOT, "dv", "model", "kdmodel", "ldpc_fixed.py")

passed = 0
failed = 0


def check(condition, what):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {what}")


def read(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def sv_number(text):
    """Value of a SystemVerilog literal such as 12'h0C0, 4'd1 or 51."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(1)]
        return int(match.group(2), base)
    return int(text, 0)


def header_defines(text):
    """Plain numeric defines of the header."""
    values = {}
    for name, body in re.findall(r"^#define\s+(\w+)\s+(.+)$", text, re.M):
        body = body.strip()
        if "(" in name or body.endswith("\\"):
            continue
        expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
        if not re.fullmatch(r"[0-9A-Fa-fx()<\s]+", expression):
            continue
        values[name] = eval(expression, {"__builtins__": {}})
    return values


def package_params(text):
    params = {}
    for name, value in re.findall(
            r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);", text):
        try:
            params[name] = sv_number(value)
        except ValueError:
            pass
    return params


def package_enum(text, type_name):
    match = re.search(r"typedef\s+enum[^{]*\{([^}]*)\}\s*" + type_name + r"\s*;", text, re.S)
    members = {}
    for name, value in re.findall(r"(\w+)\s*=\s*([0-9]+'[dhb][0-9a-fA-F]+)", match.group(1)):
        members[name] = sv_number(value)
    return members


def struct_widths(text, type_name, params):
    """Field widths of a packed struct, in declaration order."""
    match = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*" + type_name + r"\s*;", text, re.S)
    widths = {}
    enum_widths = {"kd_fmt_e": 2, "kd_bw_e": 3}
    for line in match.group(1).splitlines():
        line = line.strip().rstrip(";")
        if not line:
            continue
        parts = line.split()
        name = parts[-1]
        if parts[0] in enum_widths:
            widths[name] = enum_widths[parts[0]]
            continue
        dims = re.search(r"\[([^:\]]+):0\]", line)
        if dims:
            high = dims.group(1).replace("-1", "").strip()
            widths[name] = params[high] if high in params else int(high) + 1
        else:
            widths[name] = 1
    return widths


def concat_layout(block, widths):
    """Shift of each field of a concatenation listed from the top bit down."""
    fields = [item.strip() for item in block.split(",") if item.strip()]
    layout = {}
    position = 0
    for field in reversed(fields):
        key = field.split(".")[-1]
        # A comparison such as "rxv.sig.fmt == FMT_LONG" is one bit of that field
        width = 1 if "==" in field else widths[key]
        key = key.split("==")[0].strip()
        layout[key] = (position, width)
        position += width
    return layout, position


def run():
    header_text = read(HEADER)
    package_text = read(PACKAGE)
    decoder_text = read(DECODER)
    tables_text = read(TABLES)
    defines = header_defines(header_text)
    params = package_params(package_text)

    print("test_regs: addresses")
    addresses = {name: value for name, value in params.items()
                 if name.startswith("REG_") or name.startswith("TBL_")}
    check(len(addresses) >= 25, f"package lists {len(addresses)} addresses")
    for name, value in sorted(addresses.items()):
        key = "KD_" + name
        check(defines.get(key) == value,
              f"{key} is {defines.get(key)!r}, package has 0x{value:03X}")

    print("test_regs: control, interrupt and build fields")
    for name in ("RX_ENABLE", "ID_FILTER", "RA_FILTER", "SMOOTHING", "AGC_ENABLE", "LDPC_ENABLE"):
        check(defines.get("KD_CTRL_" + name) == 1 << params["CTRL_" + name], f"CTRL {name}")
    for name in ("RX_START", "SIG_VALID", "RX_END", "RX_ERROR", "OVERFLOW", "CHAIN_ERROR"):
        check(defines.get("KD_IRQ_" + name) == 1 << params["IRQ_" + name], f"IRQ {name}")
    check(defines["KD_IRQ_MASK"] == (1 << params["IRQ_BITS"]) - 1, "IRQ mask")
    check(defines["KD_BUILD_MAGIC"] == params["BUILD_MAGIC"], "BUILD magic")
    errors = dict(re.findall(r"localparam int unsigned ERR_(\w+) = (\d+);", read(CONTROLLER)))
    error_width = int(errors.pop("W"))
    check(len(errors) == error_width, "every ERR_STATUS bit is named")
    for name, bit in errors.items():
        check(defines.get("KD_ERR_" + name) == 1 << int(bit), f"ERR_STATUS {name}")
    check(defines["KD_EVENT_COUNTERS"] == params["NUM_EVENT_COUNTERS"], "event counter count")
    check(defines["KD_DUTY_COUNTERS"] == params["NUM_UNITS"], "duty counter count")
    units = package_enum(package_text, "kd_unit_e")
    for name, value in units.items():
        check(defines.get("KD_" + name) == value, f"unit {name}")
    reasons = package_enum(package_text, "kd_end_e")
    for name, value in reasons.items():
        check(defines.get("KD_" + name) == value, f"end reason {name}")
        check(defines.get("KD_EVENT_" + name) == value + 1, f"event counter of {name}")
    fronts = package_enum(package_text, "kd_front_e")
    for name, value in fronts.items():
        check(defines.get("KD_" + name) == value, f"front state {name}")
    backs = package_enum(package_text, "kd_back_e")
    for name, value in backs.items():
        check(defines.get("KD_" + name) == value, f"back state {name}")
    fields = package_enum(package_text, "kd_sig_field_e")
    check(len(fields) == defines["KD_SIG_FIELDS"], "every SIG field is named")
    for name, value in fields.items():
        check(defines.get("KD_SIG_" + name) == value, f"SIG field {name}")

    build = re.search(r"REG_BUILD:.*?register_image\s*=\s*\{([^}]*)\}", decoder_text, re.S)
    build_widths = {"BUILD_MAGIC": 16, "BUILD_VERSION": 4, "2'(CHAINS)": 2, "2'(MAX_BW)": 2,
                    "4'(MAX_MCS)": 4, "4'(FFT_LOG2_MAX)": 4}
    build_names = {"BUILD_MAGIC": "MAGIC", "BUILD_VERSION": "VERSION", "2'(CHAINS)": "CHAINS",
                   "2'(MAX_BW)": "MAX_BW", "4'(MAX_MCS)": "MAX_MCS",
                   "4'(FFT_LOG2_MAX)": "FFT_LOG2"}
    layout, total = concat_layout(build.group(1), build_widths)
    check(total == 32, "BUILD is 32 bits")
    for key, (shift, width) in layout.items():
        name = build_names[key]
        check(defines.get(f"KD_BUILD_{name}_SHIFT") == shift, f"BUILD {name} shift")
        check(defines.get(f"KD_BUILD_{name}_MASK") == ((1 << width) - 1) << shift,
              f"BUILD {name} mask")

    print("test_regs: reset values")
    reset_block = re.search(r"if \(!rst_n\) begin(.*?)end else if \((?:write_strobe|config_write)\)",
                            decoder_text, re.S)
    resets = dict(re.findall(r"^\s*(\w+)\s*<=\s*([^;]+);", reset_block.group(1), re.M))
    check(resets.get("ctrl", "").replace(" ", "") == "CTRL_W'(1)<<CTRL_AGC_ENABLE",
          "CTRL reset in the decoder")
    check(defines["KD_CTRL_RESET"] == 1 << params["CTRL_AGC_ENABLE"], "CTRL reset")
    check(resets.get("chan") == "BW_2MHZ" and defines["KD_CHAN_RESET"] == 0, "CHAN reset")
    widths = package_enum(package_text, "kd_bw_e")
    for name in ("2MHZ", "4MHZ", "8MHZ", "1MHZ"):
        check(defines.get("KD_CHAN_" + name) == widths["BW_" + name], f"CHAN value of {name}")
    check(defines["KD_CHAN_WIDTH_MASK"] == 7 and "REG_CHAN: register_image[2:0] = chan;"
          in decoder_text, "CHAN is three bits")
    formats = package_enum(package_text, "kd_fmt_e")
    for name, key in (("S1G_SHORT", "FMT_SHORT"), ("S1G_LONG", "FMT_LONG"), ("S1G_1M", "FMT_1M")):
        check(defines.get("KD_FORMAT_" + name) == formats[key], f"format value of {name}")
    check(re.search(r"REG_RXV3:\s*begin\s*register_image\[1:0\]\s*=\s*rxv\.sig\.fmt;",
                    decoder_text) is not None and defines["KD_RXV3_FORMAT_MASK"] == 3
          and defines["KD_RXV3_FORMAT_SHIFT"] == 0, "RXV3 holds the format in [1:0]")
    check(defines["KD_DET_CFG_RESET"] == sv_number(resets["det_cfg"]), "DET_CFG reset")
    agc = (sv_number(resets["agc_target"]) | sv_number(resets["ed_threshold"]) << 8
           | sv_number(resets["manual_gain"]) << 16)
    check(defines["KD_AGC_CFG_RESET"] == agc, "AGC_CFG reset")
    check(defines["KD_CARRIER_CFG_RESET"] == sv_number(resets["carrier_margin"]),
          "CARRIER_CFG reset")
    check(defines["KD_DET_CFG_RESET"] & 0xFF == 0x80, "detection threshold reset 0x80")
    check(defines["KD_DET_CFG_RESET"] >> 8 == 3, "rise margin reset 3")
    check(agc == 51 | 40 << 8 | 64 << 16, "AGC_CFG reset fields")

    print("test_regs: LDPC registers")
    check(re.search(r"reg_cfg\.ldpc_enable\s*=\s*ctrl\[CTRL_LDPC_ENABLE\]", decoder_text)
          is not None, "CTRL bit drives cfg.ldpc_enable")
    caps = {"2MHZ": (0, 11), "4MHZ": (1, 8), "8MHZ": (2, 5), "1MHZ": (3, 11)}
    iteration_mask = (1 << params["LDPC_ITER_W"]) - 1
    combined = 0
    for width, (index, spec_reset) in caps.items():
        shift = params[f"LDPC_CAP_{width}_LSB"]
        reset = params[f"LDPC_CAP_{width}_RESET"]
        field = "ldpc_cap_" + width.lower()
        combined |= reset << shift
        check(reset == spec_reset, f"{width} cap reset {reset}, specified {spec_reset}")
        check(defines.get(f"KD_LDPC_CFG_CAP_{width}_SHIFT") == shift, f"LDPC_CFG {width} shift")
        check(defines.get(f"KD_LDPC_CFG_CAP_{width}_MASK") == iteration_mask << shift,
              f"LDPC_CFG {width} mask")
        check(defines.get(f"KD_LDPC_CFG_CAP_{width}_RESET") == reset, f"LDPC_CFG {width} reset")
        check(resets.get(field) == f"LDPC_CAP_{width}_RESET", f"{field} reset in the decoder")
        check(re.search(field + r"\s*<=\s*written\[LDPC_CAP_" + width + r"_LSB\+:LDPC_ITER_W\]",
                        decoder_text) is not None, f"{field} written from its field")
        check(re.search(r"register_image\[LDPC_CAP_" + width + r"_LSB\+:LDPC_ITER_W\]\s*=\s*"
                        + field + ";", decoder_text) is not None, f"{field} read from its field")
        check(re.search(r"reg_cfg\.ldpc_iteration_cap\[" + str(index) + r"\]\s*=\s*at_least_one\("
                        + field + r"\)", decoder_text) is not None,
              f"{field} drives cfg.ldpc_iteration_cap[{index}]")
    check(defines.get("KD_LDPC_CFG_RESET") == combined,
          f"LDPC_CFG reset 0x{defines.get('KD_LDPC_CFG_RESET', 0):08X}, fields give 0x{combined:08X}")

    # Compare the reference model's reset caps with the package, in the model's width order
    model_caps = re.search(r"^RESET_CAPS = \(([\d, ]+)\)", read(MODEL_LDPC), re.M)
    package_caps = tuple(params[f"LDPC_CAP_{width}_RESET"] for width in caps)
    listed = tuple(int(cap) for cap in model_caps.group(1).split(",")) if model_caps else ()
    check(len(listed) >= 3 and listed == package_caps[:len(listed)],
          f"reference model reset caps {listed}, package {package_caps}")
    if len(listed) < len(package_caps):
        print(f"test_regs: SKIP the model lists {len(listed)} reset caps, so the 1 MHz cap of "
              f"the package ({package_caps[3]}) is not compared with it")
    for register, source in (("CODEWORDS", "ldpc_codewords"), ("FAILED", "ldpc_failed"),
                             ("ITERATIONS", "ldpc_iterations")):
        block = re.search(r"REG_LDPC_" + register + r":\s*begin(.*?)end", decoder_text, re.S)
        check(block is not None and f"register_image = {source};" in block.group(1)
              and "read_only = 1'b1;" in block.group(1), f"LDPC_{register} is a read-only counter")

    print("test_regs: field positions in the decoder")
    for field, name in (("agc_target", "TARGET_DB"), ("ed_threshold", "ED_THRESHOLD_DB"),
                        ("manual_gain", "MANUAL_GAIN")):
        slice_match = re.search(field + r"\s*<=\s*written\[(\d+):(\d+)\]", decoder_text)
        high, low = int(slice_match.group(1)), int(slice_match.group(2))
        check(defines[f"KD_AGC_CFG_{name}_SHIFT"] == low, f"AGC_CFG {name} shift")
        check(defines[f"KD_AGC_CFG_{name}_MASK"] == ((1 << (high - low + 1)) - 1) << low,
              f"AGC_CFG {name} mask")
    status = dict((name, int(bit)) for bit, name in
                  re.findall(r"register_image\[(\d+)\]\s*=\s*(\w+);", decoder_text))
    check(defines["KD_STATUS_IDLE"] == 1 << status["receiver_idle"], "STATUS idle")
    check(defines["KD_STATUS_CCA_BUSY"] == 1 << status["cca_busy"], "STATUS cca_busy")
    check(defines["KD_STATUS_OUTSTANDING"] == 1 << status["outstanding"], "STATUS outstanding")
    front = re.search(r"register_image\[(\d+):(\d+)\]\s*=\s*front_state", decoder_text)
    back = re.search(r"register_image\[(\d+):(\d+)\]\s*=\s*back_state", decoder_text)
    check(defines["KD_STATUS_FRONT_SHIFT"] == int(front.group(2)), "STATUS front shift")
    check(defines["KD_STATUS_BACK_SHIFT"] == int(back.group(2)), "STATUS back shift")

    sig_widths = struct_widths(package_text, "kd_sig_fields_t", params)
    rxv_widths = dict(sig_widths)
    rxv_widths.update({"seq": params["TAG_W"], "rssi": params["RSSI_W"],
                       "cfo": params["CFO_W"], "snr": params["SNR_W"], "sfo": params["SFO_W"]})
    names = {
        "RXV0": {"length": "LENGTH", "mcs": "MCS", "bw": "BW", "fmt": "FORMAT",
                 "aggregation": "AGGREGATION", "sgi": "SHORT_GI", "smoothing": "SMOOTHING",
                 "traveling": "TRAVELING", "response": "RESPONSE", "uplink": "UPLINK",
                 "id": "ID"},
        "RXV1": {"cfo": "CFO", "rssi": "RSSI"},
        "RXV2": {"sfo": "SFO", "snr": "SNR", "seq": "SEQ", "coding": "CODING", "stbc": "STBC",
                 "mu": "MU", "ndp": "NDP"},
    }
    for register, fields in names.items():
        block = re.search(r"REG_" + register + r":\s*begin\s*register_image\s*=\s*\{([^}]*)\}",
                          decoder_text, re.S)
        layout, total = concat_layout(block.group(1), rxv_widths)
        check(total == 32, f"{register} is 32 bits")
        for key, (shift, width) in layout.items():
            name = fields[key]
            if width == 1:
                check(defines.get(f"KD_{register}_{name}") == 1 << shift, f"{register} {name}")
            else:
                check(defines.get(f"KD_{register}_{name}_SHIFT") == shift,
                      f"{register} {name} shift")
                check(defines.get(f"KD_{register}_{name}_MASK") == ((1 << width) - 1) << shift,
                      f"{register} {name} mask")

    print("test_regs: tables")
    check(defines["KD_SIG_FIELDS"] == params["SIG_FIELDS"], "SIG fields")
    check(defines["KD_SIG_FORMATS"] == params["SIG_FORMATS"], "SIG formats")
    check(defines["KD_TP_WIDTHS"] == params["TP_WIDTHS"], "pilot widths")
    check(defines["KD_TP_MAX_PATTERNS"] == params["TP_MAX_PATTERNS"], "pilot patterns")
    check(defines["KD_TP_MAX_PILOTS"] == params["TP_MAX_PILOTS"], "pilots per pattern")
    check(defines["KD_SIG_FORMAT_STRIDE"] == 0x80, "SIG format stride")
    check(re.search(r"pilot_width\s*=\s*paddr\[10:9\]", tables_text) is not None
          and defines["KD_TP_WIDTH_STRIDE"] == 0x200, "pilot width stride")
    check(re.search(r"pilot_pattern\s*=\s*paddr\[8:4\]", tables_text) is not None
          and defines["KD_TP_PATTERN_STRIDE"] == 0x10, "pilot pattern stride")
    check(re.search(r"image\[16\+:SUBCARRIER_W\]", tables_text) is not None
          and defines["KD_TP_PILOT_ODD_SHIFT"] == 16, "odd pilot position")
    check(defines["KD_TP_PILOT_MASK"] == (1 << params["SUBCARRIER_W"]) - 1, "pilot mask")
    check(defines["KD_SIG_CRC_COVERED_MASK"] == 0x3F << 24, "CRC covered bits")
    check(re.search(r"layout_format\s*=\s*paddr\[8\]\s*\?\s*2'\(SIG_LAYOUT_1M\)\s*:\s*"
                    r"\{1'b0,\s*paddr\[7\]\}", tables_text) is not None
          and params["SIG_LAYOUT_1M"] == 2, "1 MHz layout in the third table")
    check(re.search(r"tables\.crc\s*=\s*\(bw == BW_1MHZ\)\s*\?\s*crc_1mhz\s*:\s*crc;",
                    tables_text) is not None, "1 MHz CRC entry given to the parser at 1 MHz")
    check(defines["KD_TP_WIDTH_1MHZ"] == 3, "1 MHz pilot width index")

    print("test_regs: header compiles and its address macros agree")
    compiler = shutil.which("cc")
    check(compiler is not None, "a C compiler is on PATH")
    if compiler is None:
        return
    program = r'''
#include <stdio.h>
#include "kd_regs.h"
int main(void) {
  printf("%u %u %u %u %u %u %u %u %u %u %u\n",
         KD_TBL_SIG_LAYOUT_ADDR(1, 17), KD_TBL_TP_COUNT_ADDR(2),
         KD_TBL_TP_PILOTS_ADDR(2, 31, 3), KD_REG_DUTY(KD_UNIT_MPDU),
         KD_REG_EVENT(KD_EVENT_END_OVERFLOW), (unsigned)sizeof(uint32_t),
         KD_REG_DUTY(KD_UNIT_LDPC), KD_LDPC_CFG_RESET, KD_TBL_SIG_LAYOUT_1M_ADDR(18),
         KD_TBL_TP_COUNT_ADDR(KD_TP_WIDTH_1MHZ), KD_TBL_TP_PILOTS_ADDR(KD_TP_WIDTH_1MHZ, 31, 3));
  return 0;
}
'''
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "probe.c")
        binary = os.path.join(work, "probe")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write(program)
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I",
                                os.path.join(ROOT, "sw"), source, "-o", binary],
                               capture_output=True, text=True, check=False)
        check(build.returncode == 0, "header compiles: " + build.stderr.strip())
        if build.returncode != 0:
            return
        output = subprocess.run([binary], capture_output=True, text=True, check=False).stdout
        values = [int(value) for value in output.split()]
        expected = [
            params["TBL_SIG_LAYOUT"] + 0x80 + 4 * 17,
            params["TBL_TP_COUNT"] + 8,
            params["TBL_TP_PILOTS"] + 2 * 0x200 + 31 * 0x10 + 12,
            params["REG_DUTY_BASE"] + 4 * units["UNIT_MPDU"],
            params["REG_EVENT_BASE"] + 4 * (reasons["END_OVERFLOW"] + 1),
            4,
            params["REG_DUTY_BASE"] + 4 * units["UNIT_LDPC"],
            combined,
            params["TBL_SIG_LAYOUT_1M"] + 4 * 18,
            params["TBL_TP_COUNT"] + 12,
            params["TBL_TP_PILOTS"] + 3 * 0x200 + 31 * 0x10 + 12,
        ]
        check(values == expected, f"address macros give {values}, expected {expected}")
        check(expected[10] < 0x1000 and expected[0] < params["TBL_SIG_CRC"]
              and expected[8] < 0x600, "last table entries stay inside their ranges")


if __name__ == "__main__":
    try:
        run()
    except (AttributeError, KeyError, TypeError, ValueError) as error:
        failed += 1
        print(f"FAIL could not parse a source: {error!r}")
    print(f"test_regs: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)

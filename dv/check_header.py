#!/usr/bin/env python3
# =============================================================================
# check_header.py : C register header against the RTL package
# =============================================================================

import re
import shutil
import subprocess
import sys

PKG, CSR, HEADER = "rtl/erw_pkg.sv", "rtl/erw_csr.sv", "include/erw_regs.h"

# Header expression and RTL expression of each pair. Release 1.1 and the ID
# words of both builds are those of the interface specification, section 10.
PAIRS = """
ERW_ID_MAGIC                                ID_MAGIC
ERW_ID_VERSION                              ID_VERSION
ERW_ID_VERSION                              0x11
ERW_ID_MAGIC_MASK                           ID['ID_MAGIC']
ERW_ID_VERSION_MASK                         ID['ID_VERSION']
ERW_ID_MAJOR_MASK                           ID['ID_VERSION'] & ID['ID_VERSION'] << 4
ERW_ID_MINOR_MASK                           ID['ID_VERSION'] & ID['ID_VERSION'] >> 4
ERW_ID_HAS_GF32                             ID['HAS_GF32']
ERW_ID_HAS_HARQ                             ID['HAS_HARQ']
ERW_ID_HAS_ENC                              ID['HAS_ENC']
id_word(ERW_ID_HAS_GF32 | ERW_ID_HAS_HARQ | ERW_ID_HAS_ENC)   ID_WORD
id_word(ERW_ID_HAS_GF32 | ERW_ID_HAS_HARQ | ERW_ID_HAS_ENC)   0xE7110007
id_word(0)                                  ID_WORD_MIN
id_word(0)                                  0xE7110000
ERW_CTRL_ENABLE                             1 << ENABLE_BIT
ERW_STATUS_HALTED                           STATUS['halted']
ERW_STATUS_IDLE                             STATUS['idle']
ERW_STATUS_CTX_BUSY_MASK                    STATUS['ctx_busy']
ERW_OFFSET_MASK                             ones_below(OFFSET_W)
ERW_OFFSET_RESET                            OFFSET_RESET
ERW_FRAME_TIMEOUT_MASK                      ones_below(TIMEOUT_W)
ERW_FRAME_TIMEOUT_RESET                     TIMEOUT_RESET
ERW_IRQ_ALL                                 ones_below(IRQ_W)
width(ERW_ERR_INFO_STATUS_MASK)             STATUS_W
width(ERW_ERR_INFO_SLOT_MASK)               SLOT_W
width(ERW_ERR_INFO_SEQ_MASK)                SEQ_W
ERW_FATAL_INFO_WRITE | ERW_FATAL_INFO_RING_MASK | ERW_FATAL_INFO_RESP_MASK   FATAL_INFO_MASK
ERW_NUM_HARQ_PROC                           NUM_PROC
ERW_HARQ_VALID_MASK                         HARQ_STATUS['harq_valid']
ERW_HARQ_READY_MASK                         HARQ_STATUS['harq_ready']
ERW_HARQ_CLEAR_MASK                         ones_below(NUM_PROC)
ERW_NUM_DESC_RINGS                          NUM_RINGS
ERW_RING_CPL                                CPL_RING
ERW_RING_URGENT                             CLASS_URGENT
ERW_RING_NORMAL                             CLASS_NORMAL
ERW_RING_BACKGROUND                         CLASS_BACKGROUND
ERW_RING_BASE_MASK                          RING_BASE_MASK
ERW_RING_PTR_MASK                           ones_below(RING_PTR_W)
ERW_RING_SIZE_MAX                           ones_below(RING_PTR_W)
ERW_RING_ENTRY_BYTES                        AXI_DATA_W // 8
ERW_NUM_ET_SETS                             ET_SETS
ERW_REG_ET_SET(1)                           REG_ET_SET1
ERW_REG_ET_SET(2)                           REG_ET_SET2
ERW_REG_ET_SET(3)                           REG_ET_SET3
ERW_ET_SET_STALL_WINDOW_MASK                ones_below(ET_STALL_W) << ET_STALL_LSB
ERW_ET_SET_FROZEN_COUNT_MASK                ones_below(ET_FROZEN_W) << ET_FROZEN_LSB
ERW_ET_SET_THRESHOLD_ITER_MASK              ones_below(ITER_W) << ET_ITER_LSB
ERW_ET_SET_THRESHOLD_COUNT_MASK             ones_below(UNSAT_W) << ET_COUNT_LSB
width(ERW_ET_SET_STALL_WINDOW_MASK)         width(et_rules_t['stall_window'])
width(ERW_ET_SET_FROZEN_COUNT_MASK)         width(et_rules_t['frozen_count'])
width(ERW_ET_SET_THRESHOLD_ITER_MASK)       width(et_rules_t['threshold_iter'])
width(ERW_ET_SET_THRESHOLD_COUNT_MASK)      width(et_rules_t['threshold_count'])
ERW_ET_SET_WORD(15, 15, 31, 1023)           0x03FF1FFF
ERW_ET_SET_WORD(1, 2, 3, 4)                 0x00040321
ERW_NUM_CODES                               NUM_CODES
ERW_CODE_MAX_ROWS                           MAX_ROWS
ERW_CODE_MAX_COLS                           MAX_COLS
ERW_CODE_HDR(0)                             CT_WIN_BASE + 4 * CT_WORD_HDR
ERW_CODE_HDR(15)                            CT_WIN_BASE + 15 * CT_ENTRY_BYTES + 4 * CT_WORD_HDR
ERW_CODE_CMD(0)                             CT_WIN_BASE + 4 * CT_WORD_CMD
ERW_CODE_CMD(15)                            CT_WIN_BASE + 15 * CT_ENTRY_BYTES + 4 * CT_WORD_CMD
ERW_CODE_BLK(0, 0, 0)                       CT_WIN_BASE + 4 * CT_WORD_BLK
ERW_CODE_BLK(1, 2, 3)   CT_WIN_BASE + CT_ENTRY_BYTES + 4 * (CT_WORD_BLK + 2 * MAX_COLS + 3)
ERW_CODE_BLK(15, 5, 31)   CT_WIN_BASE + 15 * CT_ENTRY_BYTES + 4 * (CT_WORD_BLK + 5 * MAX_COLS + 31)
width(ERW_CODE_HDR_Z_MASK)                  width(code_hdr_t['z'])
width(ERW_CODE_HDR_NB_MASK)                 width(code_hdr_t['nb'])
width(ERW_CODE_HDR_MB_MASK)                 width(code_hdr_t['mb'])
width(ERW_CODE_BLK_SHIFT_MASK)              width(code_blk_t['shift'])
width(ERW_CODE_BLK_COEF_MASK)               width(code_blk_t['coef'])
8 * sizeof['erw_desc']                      total(desc_t)
8 * sizeof['erw_cpl']                       total(cpl_t)
erw_desc['tag']                             desc_t['tag']
erw_desc['e']                               desc_t['e']
erw_desc['k0']                              desc_t['k0']
erw_desc['s']                               desc_t['s']
erw_desc['p']                               desc_t['p']
at(erw_desc['slot_seq'], ERW_DESC_SLOT_MASK)             desc_t['slot']
at(erw_desc['slot_seq'], ERW_DESC_SEQ_MASK)              desc_t['seq']
at(erw_desc['code_flags'], ERW_DESC_CODE_MASK)           desc_t['code']
at(erw_desc['code_flags'], ERW_DESC_ENCODE)              desc_t['encode']
at(erw_desc['code_flags'], ERW_DESC_HARQ_COMBINE)        desc_t['harq_combine']
at(erw_desc['code_flags'], ERW_DESC_ET_DISABLE)          desc_t['et_disable']
at(erw_desc['nc_set'], ERW_DESC_NC_MASK)                 desc_t['nc']
at(erw_desc['nc_set'], ERW_DESC_ET_SET_MASK)             desc_t['et_set']
at(erw_desc['cap'], ERW_DESC_CAP_MASK)                   desc_t['cap']
erw_cpl['tag']                              cpl_t['tag']
erw_cpl['status']                           cpl_t['status']
erw_cpl['latency']                          cpl_t['latency']
at(erw_cpl['slot_seq'], ERW_CPL_SLOT_MASK)               cpl_t['slot']
at(erw_cpl['slot_seq'], ERW_CPL_SEQ_MASK)                cpl_t['seq']
at(erw_cpl['iter_flags'], ERW_CPL_ITERS_MASK)            cpl_t['iters']
at(erw_cpl['iter_flags'], ERW_CPL_UNSAT)                 cpl_t['unsat']
at(erw_cpl['iter_flags'], ERW_CPL_HARQ_RESET)            cpl_t['harq_reset']
at(erw_cpl['rule'], ERW_CPL_RULE_MASK)                   cpl_t['rule']
at(erw_cpl['u_last'], ERW_CPL_U_LAST_MASK)               cpl_t['u_last']
"""

HELPERS = {"ones_below": lambda size: (1 << size) - 1, "width": lambda value: bin(value).count("1"),
           "total": lambda fields: sum(bin(value).count("1") for value in fields.values()),
           "low_bit": lambda value: (value & -value).bit_length() - 1, "__builtins__": {}}
errors = []
mismatches = []


def sv_eval(text, names):
    text = re.sub(r"(\d*)'([hdb])([0-9a-fA-F_]+)",
                  lambda m: str(int(m[3].replace("_", ""), {"h": 16, "d": 10, "b": 2}[m[2]])), text)
    return eval(text.replace("/", "//"), dict(HELPERS), names)


def ranges_width(ranges, names):
    size = 1
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", ranges):
        size *= sv_eval(high, names) - sv_eval(low, names) + 1
    return size


# =============================================================================
# RTL package and register block
# =============================================================================

def read_rtl(defines):
    names, widths, keep, text = dict(HELPERS), {}, [], ""
    for line in open(PKG):
        directive = re.match(r"\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", line)
        if directive and directive[1] == "endif":
            keep.pop()
        elif directive and directive[1] == "else":
            keep[-1] = not keep[-1]
        elif directive:
            keep.append((directive[2] in defines) == (directive[1] == "ifdef"))
        elif all(keep):
            text += line
    csr = open(CSR).read()

    # Parameters are left unset where the value is not a plain expression
    for kind, ranges, name, value in re.findall(
            r"localparam\s+(int|bit|logic)\s*((?:\[[^\]]*\])*)\s*(\w+)\s*=\s*([^;]+);", text + csr):
        try:
            names[name] = sv_eval(value, names)
            widths[name] = {"int": 32, "bit": 1}.get(kind) or ranges_width(ranges, names)
        except Exception:
            names[name] = None
    for ranges, body, name in re.findall(r"typedef enum logic\s*(\[[^\]]*\])\s*\{(.*?)\}\s*(\w+);",
                                         text, re.S):
        widths[name] = ranges_width(ranges, names)
        names.update((member, sv_eval(value, names))
                     for member, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body))

    # Bit masks of the packed struct fields, low field last
    for body, name in re.findall(r"typedef struct packed \{(.*?)\}\s*(\w+);", text, re.S):
        fields, low = {}, 0
        try:
            for line in reversed(body.strip().splitlines()):
                kind, ranges, field = re.fullmatch(r"\s*(\w+)\s*((?:\[[^\]]*\])*)\s*(\w+);",
                                                   line).groups()
                size = widths[kind] if kind != "logic" else ranges_width(ranges, names)
                fields[field], low = ((1 << size) - 1) << low, low + size
            names[name] = fields
        except Exception:
            names[name] = None

    # Read words that the register block assembles
    names["ENABLE_BIT"] = int(re.search(r"ctrl_enable_q <= w_data_q\[(\d+)\]", csr)[1])
    high, low = re.search(r"\[([^:\]]+):(\d+)\]\s+ring_base_q\b", csr).groups()
    names["RING_BASE_MASK"] = (1 << sv_eval(high, names) + 1) - (1 << int(low))
    names["STATUS_W"] = widths["status_e"]
    for register in ("ID", "STATUS", "HARQ_STATUS"):
        items = re.search(rf"\bREG_{register}:[^;]*?\{{([^{{}}]*)\}}", csr)[1]
        fields, low, word = {}, 0, 0
        for item in reversed([item.strip() for item in items.replace("stat_i.", "").split(",")]):
            literal = re.fullmatch(r"(\d+)'[bdh]\w+", item)
            size = int(literal[1]) if literal else widths.get(item) or \
                names["width"](names["jobq_stat_t"][item])
            word |= (sv_eval(item, names) if literal or item in names else 0) << low
            fields[item], low = ((1 << size) - 1) << low, low + size
        names[register], names[register + "_WORD"] = fields, word
    return names


# =============================================================================
# C header
# =============================================================================

def read_header():
    names, struct = dict(HELPERS, sizeof={}), None
    names["at"] = lambda member, field: field << names["low_bit"](member)
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m[0].count("\n"), open(HEADER).read(), flags=re.S)
    for number, raw in enumerate(text.replace("\\\n", " ").splitlines(), 1):
        line = re.sub(r"\(uint\d+_t\)", "", raw.strip())
        line = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", line)
        line = re.sub(r"\((\w+)\) \? (\w+) : (\w+)", r"(\2 if \1 else \3)", line)
        define = re.fullmatch(r"#define (ERW_\w+)(\([\w, ]*\))? +(.+)", line)
        member = re.fullmatch(r"uint(8|16|32)_t +(\w+);", line)
        opening = re.fullmatch(r"(?:struct|enum) (\w+) \{", line)
        constant = re.fullmatch(r"(ERW_\w+) += (\d+),?", line)
        try:
            if define:
                body = f"lambda {define[2][1:-1]}: {define[3]}" if define[2] else define[3]
                names[define[1]] = eval(body, names)
            elif member and struct:
                size = int(member[1]) // 8
                end = -(-names["sizeof"].get(struct, 0) // size) * size + size
                names["sizeof"][struct] = end
                names.setdefault(struct, {})[member[2]] = ((1 << 8 * size) - 1) << 8 * (end - size)
            elif opening or line == "};":
                struct = opening and opening[1]
            elif constant:
                names[constant[1]] = int(constant[2])
            elif not re.match(r"$|#(if|ifndef|elif|else|endif|include|define ERW_REGS_H$)\b|"
                              r"(_Static|static)_assert\(", line):
                raise ValueError
        except Exception:
            errors.append(f"{HEADER} line {number} not understood: {raw.strip()}")
    return names


# =============================================================================
# Comparison
# =============================================================================

def compare():
    rtl, minimum, header = read_rtl(set()), read_rtl({"ERW_MIN_BUILD"}), read_header()
    rtl["ID_WORD_MIN"] = minimum["ID_WORD"]
    header["id_word"] = lambda flags: (header["ERW_ID_MAGIC"] << header["ERW_ID_MAGIC_SHIFT"] |
                                       header["ERW_ID_VERSION"] << header["ERW_ID_VERSION_SHIFT"] |
                                       flags)
    pairs = [re.split(r"\s{2,}", row) for row in PAIRS.strip().splitlines()]

    # Names that either side holds
    for group, skip in (("REG_", {"REG_RING_BASE"}), ("ST_", set()), ("RULE_", set())):
        names = {n for n in rtl if n.startswith(group)}
        names |= {n[4:] for n in header if n.startswith("ERW_" + group)}
        pairs += [(f"ERW_{n}", n) for n in sorted(names - skip)
                  if not callable(header.get("ERW_" + n))]
    names = {n for n in rtl if n.startswith("IRQ_")}
    names |= {n[4:] for n in header if n.startswith("ERW_IRQ_")}
    pairs += [(f"ERW_{n}", f"1 << {n}") for n in sorted(names - {"IRQ_W", "IRQ_ALL"})]

    # Ring registers and header shifts against their masks
    pairs += [(f"ERW_REG_RING_{n}({r})", f"REG_RING_BASE + {r} * RING_STRIDE + 4 * RING_REG_{n}")
              for r in range(rtl["NUM_RINGS"] + 1) for n in ("BASE", "SIZE", "HEAD", "TAIL")]
    pairs += [(n, f"low_bit({n[:-6]}_MASK)", "header") for n in header if n.endswith("_SHIFT")]

    for left, right, *side in pairs:
        try:
            values = eval(left, header), eval(right, header if side else rtl)
            verdict = "ok  " if values[0] == values[1] else "FAIL"
        except NameError as error:
            values, verdict = ("-", "-"), f"FAIL {error.name} not found:"
        except Exception as error:
            values, verdict = ("-", "-"), f"FAIL {error!r}:"
        values = [f"{value:#x}" if isinstance(value, int) else value for value in values]
        print(f"{verdict} {left:48} {values[0]:>12}   {right:44} {values[1]:>12}")
        if verdict != "ok  ":
            mismatches.append(left)
    return len(pairs)


# =============================================================================
# Header as C11 and C++11
# =============================================================================

def compile_header():
    for compiler, standard, language in (("gcc", "c11", "c"), ("g++", "c++11", "c++")):
        if not shutil.which(compiler):
            print(f"skip {compiler} not found")
            if compiler == "gcc":
                errors.append("gcc not found")
            continue
        command = [compiler, f"-std={standard}", "-Wall", "-Wextra", "-Werror", "-pedantic",
                   "-fsyntax-only", "-Iinclude", "-x", language, "-"]
        result = subprocess.run(command, input='#include "erw_regs.h"\n', capture_output=True,
                                text=True, timeout=60)
        print(("ok   " if result.returncode == 0 else "FAIL ") + " ".join(command) + result.stderr)
        if result.returncode != 0:
            errors.append(f"{HEADER} as {language}")


if __name__ == "__main__":
    count = 0
    try:
        count = compare()
        compile_header()
    except Exception as error:
        errors.append(f"check could not run: {error!r}")
    for error in errors:
        print("FAIL " + error)
    print(f"{HEADER}: {count} pairs compared, {len(mismatches)} differ, "
          f"{len(errors)} other failures")
    sys.exit(1 if errors or mismatches or not count else 0)

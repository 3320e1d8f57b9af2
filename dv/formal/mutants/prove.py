#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proof of one mutant row
# =============================================================================

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import mutants  # noqa: E402

# Row, miter, RTL files in read order, registers that may differ (the miter
# holds their lemmas), induction depth and cover depth
ROWS = {
    "27": ("miter_out", ["erw_pkg.sv", "erw_rst_sync.sv", "erw_out.sv"], ["ctx_q"], 1, 12),
    "32": ("miter_cnu32_cfg", ["erw_pkg.sv", "erw_cnu32_cfg.sv"],
           ["level_c1_q[7]", "row_c1_q[7]", "clamp_c1_q[7]", "we_c1_q"], 1, 12),
    "40": ("miter_harq_comb", ["erw_pkg.sv", "erw_harq_comb.sv"], ["s3_z4_q"], 1, 8),
    "43": ("miter_enc", ["erw_pkg.sv", "erw_rst_sync.sv", "erw_sram_sp_model.sv", "erw_ram_sp.sv",
                         "erw_enc_pack.sv", "erw_enc.sv"],
           ["read_pend_q"], 1, 28),
    "46": ("miter_sched", ["erw_pkg.sv", "erw_rst_sync.sv", "erw_sched_cnu.sv", "erw_sched_term.sv",
                           "erw_sched.sv"], [], 1, 24),
}

# Rows whose miter is written from the module's ports. An entry holds the
# defines and parameters of the read, input assumptions, extra miter logic,
# outputs compared only under a condition, lemmas and cover goals.
PORT_MITERS = {
    # The record bank of erw_cnu32 takes slot s of group g only where
    # COLS_PER_BEAT * g + s < ROWS32, so slot 7 of group 3 (delta row 32)
    # never lands, and the row outputs are compared as the bank takes them.
    # The mutated condition is a constant of the loop indices and differs
    # only there, so slot 7 of the first configuration stage may differ in
    # group 3 alone.
    "32": {
        "defines": [],
        "params": {},
        "assume": [],
        "logic": [
            "localparam int SLOT_ROW_W = $bits(c2v_row_t);",
            "localparam int SLOT_CLAMP_W = 3 * C2V_W;",
            "",
            "logic [1:0][COLS_PER_BEAT-1:0] lands;",
            "",
            "always_comb begin",
            "  for (int c = 0; c < 2; c++) begin",
            "    for (int s = 0; s < COLS_PER_BEAT; s++) begin",
            "      lands[c][s] = group_valid_o[c] && row_we_o[c][s] &&",
            "                    COLS_PER_BEAT * int'(group_o[c]) + s < ROWS32;",
            "    end",
            "  end",
            "end",
        ],
        "compare": {
            "copy_bank_o": ["assert (!copy_o[0] || copy_bank_o[0] == copy_bank_o[1]);"],
            "group_bank_o": ["assert (!group_valid_o[0] || group_bank_o[0] == group_bank_o[1]);"],
            "group_o": ["assert (!group_valid_o[0] || group_o[0] == group_o[1]);"],
            "row_we_o": ["assert (lands[0] == lands[1]);"],
            "row_o": [
                "for (int s = 0; s < COLS_PER_BEAT; s++) begin",
                "  assert (!lands[0][s] ||",
                "          row_o[0][s*SLOT_ROW_W+:SLOT_ROW_W] == row_o[1][s*SLOT_ROW_W+:SLOT_ROW_W]);",
                "end",
            ],
            "clamp_o": [
                "for (int s = 0; s < COLS_PER_BEAT; s++) begin",
                "  assert (!lands[0][s] || clamp_o[0][s*SLOT_CLAMP_W+:SLOT_CLAMP_W] ==",
                "          clamp_o[1][s*SLOT_CLAMP_W+:SLOT_CLAMP_W]);",
                "end",
            ],
        },
        "lemmas": [
            "gold.we_c1_q[COLS_PER_BEAT-2:0] == mutant.we_c1_q[COLS_PER_BEAT-2:0]",
            "gold.group_c1_q == BEAT_W'(BEATS32 - 1) || (gold.we_c1_q == mutant.we_c1_q "
            "&& gold.row_c1_q[COLS_PER_BEAT-1] == mutant.row_c1_q[COLS_PER_BEAT-1] "
            "&& gold.clamp_c1_q[COLS_PER_BEAT-1] == mutant.clamp_c1_q[COLS_PER_BEAT-1] "
            "&& gold.level_c1_q[COLS_PER_BEAT-1] == mutant.level_c1_q[COLS_PER_BEAT-1])",
        ],
        "cover": ["lands[0][COLS_PER_BEAT-2] && group_o[0] == BEAT_W'(BEATS32 - 1)"],
    },
    # The FORMAL define keeps the invariant block of the scheduler in both
    # copies, and their own assertions are removed, because the copies differ
    # only in what those assertions check. The block does not elaborate in
    # reasonable time at full size, so the scheduler is read at the size of
    # the interlock proof. A committed code has 1 to MAX_ROWS block rows, and
    # the lemmas keep the row table read inside its MAX_ROWS entries, because
    # past them neither copy holds a defined value.
    "46": {
        "defines": ["FORMAL"],
        "params": {"NumCols": 3, "NumWords": 2},
        "assume": ["!(dec_cmd_valid_i && dec_cmd_ready_o[0]) || (gold.dec_cmd_i.hdr.mb != '0 "
                   "&& gold.dec_cmd_i.hdr.mb <= ROW_W'(MAX_ROWS))"],
        "lemmas": ["2'(gold.front_q) == 2'd0 || gold.job_last_row_q < ROW_W'(MAX_ROWS)",
                   "!gold.cand_valid_q || (2'(gold.front_q) == 2'd3 "
                   "&& gold.cand_layer_q <= gold.job_last_row_q)",
                   # The ready and the row request are registers that follow
                   # the front state, and a command is taken only when idle
                   "!gold.ready_q || 2'(gold.front_q) == 2'd0",
                   "gold.row_rd_valid_q == (2'(gold.front_q) == 2'd1 && !gold.req_done_q)"],
        "cover": ["gold.iss_o.valid", "gold.wb_o.valid", "gold.rows_legal != mutant.rows_legal"],
    },
}

# Traces are written from the witness by the simulator, because the solver
# takes minutes to dump a trace through the encoder's memory on a busy machine

# A port left open in the miter would be a free input of each copy on its own
STRICT = "-Werror=unconnected-port"

FF_TYPES = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff"}
ASYNC_TYPES = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}


def fail(message):
    print(f"mutant proof: {message}")
    sys.exit(1)


# =============================================================================
# Sources: the RTL, the mutated copy and the miter
# =============================================================================

def stage(row, files, miter, src):
    shutil.rmtree(src, ignore_errors=True)
    (src / "rtl").mkdir(parents=True)
    for path in list((ROOT / "rtl").glob("*.sv")) + list((ROOT / "rtl").glob("*.svh")):
        shutil.copy2(path, src / "rtl" / path.name)
    if row["id"] not in PORT_MITERS:
        shutil.copy2(HERE / f"{miter}.sv", src / f"{miter}.sv")

    text = mutants.mutate((ROOT / "rtl" / row["file"]).read_text(), row)
    if text is None:
        fail(f"row {row['id']}: line gone from {row['file']}")
    module = Path(row["file"]).stem
    text, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M)
    if count != 1:
        fail(f"row {row['id']}: module {module} not found once in {row['file']}")
    (src / "mutant").mkdir()
    (src / "mutant" / f"{module}_mutant.sv").write_text(text)
    if module + ".sv" not in files:
        fail(f"row {row['id']}: {row['file']} is not read by {miter}")
    return module


# =============================================================================
# Start state and register classes
# =============================================================================

# Flip-flops without reset power up to any value, but to the same value in
# both copies, so the miter assumes them equal in its first cycle.
#
# The registers that the mutated line feeds are listed per row and may differ
# (the miter holds their lemmas). In the induction step every other register
# is equal in both copies. A register whose next value does not depend within
# one cycle on a listed register is then computed by identical logic from
# equal values, so it is equal in the next cycle as well, and the miter
# assumes it equal in every cycle. Proving it instead would ask the solver to
# show two copies of a datapath equal, which took most of the run time. The
# registers that do depend on a listed register within one cycle are asserted
# equal, which makes the outputs inductive. A memory is classed by its write
# ports in the same way, and share() keeps one array of it for both copies.
def cone(netlist, differ):
    def listed(name):
        return any(name == d or name.startswith((d + "[", d + ".")) for d in differ)

    readers = {}
    for name, cell in netlist["cells"].items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for bit in bits:
                    readers.setdefault(bit, []).append(name)
    reached = set()
    front = []
    for name, cell in netlist["cells"].items():
        if name.startswith("$driver$") and listed(name[len("$driver$"):]):
            front += cell["connections"]["Q"]
    for memory in netlist.get("memories", {}):
        if listed(memory):
            reached.add(memory)
    for name, cell in netlist["cells"].items():
        if cell["type"].startswith("$memrd") and cell["parameters"]["MEMID"].lstrip("\\") in reached:
            front += cell["connections"]["DATA"]
    # Forward through logic within one cycle, stopping at registers and memories
    seen = set()
    while front:
        bit = front.pop()
        if not isinstance(bit, int) or bit in seen:
            continue
        seen.add(bit)
        for name in readers.get(bit, []):
            if name in reached:
                continue
            reached.add(name)
            cell = netlist["cells"][name]
            if cell["type"].startswith("$memwr"):
                reached.add(cell["parameters"]["MEMID"].lstrip("\\"))
                continue
            if cell["type"] in FF_TYPES | ASYNC_TYPES:
                continue
            if cell["type"].startswith("$memrd") and int(cell["parameters"]["CLK_ENABLE"], 2):
                fail(f"memory read port {name} with a register, which the cone does not follow")
            for port, bits in cell["connections"].items():
                if cell["port_directions"].get(port) == "output":
                    front += bits
    return listed, reached


def couple(module, files, src, yosys, differ, defines, params):
    reads = " ".join(f"rtl/{name}" for name in files)
    overrides = "".join(f" -G {name}={value}" for name, value in params.items())
    script = (f"read_slang {defines} -I rtl {reads} --top {module}{overrides}; "
              f"proc; flatten; write_json couple.json")
    proc = subprocess.run([yosys, "-q", "-p", script], cwd=src, capture_output=True, text=True)
    if proc.returncode != 0:
        fail(f"register list of {module}: {proc.stderr.strip()[-400:]}")
    netlist = json.loads((src / "couple.json").read_text())["modules"][module]
    listed, reached = cone(netlist, differ)
    unreset = []
    matched = []
    steady = []
    memories = {}
    for name, memory in sorted(netlist.get("memories", {}).items()):
        if "$" in name:
            fail(f"memory of {module} without a signal name: {name}")
        if not listed(name):
            memories[name] = "matched" if name in reached else "steady"
            continue
        first = memory["start_offset"]
        unreset += [f"{name}[{first + index}]" for index in range(memory["size"])]
    for name, cell in sorted(netlist["cells"].items()):
        kind = cell["type"]
        if kind.startswith("$mem"):
            continue
        if kind not in FF_TYPES | ASYNC_TYPES:
            continue
        if not name.startswith("$driver$"):
            fail(f"register of {module} without a signal name: {name}")
        signal = name[len("$driver$"):]
        # Locals of unnamed blocks are written before they are read and
        # cannot be named from the miter, so they are left free
        if "$" in signal:
            continue
        if kind in FF_TYPES:
            unreset.append(signal)
        if listed(signal):
            continue
        if name in reached:
            matched.append(signal)
        else:
            steady.append(signal)
    lines = [f"      assume (gold.{name} == mutant.{name});" for name in unreset]
    (src / "couple.svh").write_text("\n".join(lines) + "\n")
    lines = [f"    assume (gold.{name} == mutant.{name});" for name in steady]
    lines += [f"    assert (gold.{name} == mutant.{name});" for name in matched]
    (src / "match.svh").write_text("\n".join(lines) + "\n")
    return len(unreset), matched, steady, memories, netlist["ports"]


# =============================================================================
# Miter written from the ports
# =============================================================================

# Both copies share every input, and every output is compared in every cycle.
# Ports are declared as plain vectors of their packed width.
def port_miter(miter, module, ports, facts, src):
    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input"]
    outputs = [(name, len(port["bits"])) for name, port in ports.items()
               if port["direction"] == "output"]
    if any(port["direction"] not in ("input", "output") for port in ports.values()):
        fail(f"{module} has a port that is neither input nor output")
    # A unit laid out on its own takes its reset as arst_ni
    reset = "arst_ni" if "arst_ni" in dict(inputs) else "rst_ni"
    if "clk_i" not in dict(inputs) or reset not in dict(inputs):
        fail(f"{module} has no clk_i or rst_ni")

    params = facts["params"]
    lines = [f"module {miter}", "  import erw_pkg::*;", "("]
    lines += [f"  input logic {vector(width)}{name}," for name, width in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    lines += [f"  logic [1:0]{vector(width)}{name};" for name, width in outputs]
    settings = ", ".join(f".{name}({value})" for name, value in params.items())
    settings = f" #({settings})" if params else ""
    for index, (copy, name) in enumerate([(module, "gold"), (f"{module}_mutant", "mutant")]):
        connections = [f"    .{port}({port})" for port, _ in inputs]
        connections += [f"    .{port}({port}[{index}])" for port, _ in outputs]
        lines += ["", f"  {copy}{settings} {name} (", ",\n".join(connections), "  );"]
    lines += [
        "", "  logic init_q = 1'b1;", "",
        "  always_ff @(posedge clk_i) begin", "    init_q <= 1'b0;", "  end", "",
        "  always_comb begin", "    if (init_q) begin", f"      assume (!{reset});",
        "      `include \"couple.svh\"", "    end", "  end", ""]
    lines += [f"  {line}" if line else "" for line in facts.get("logic", [])]
    lines += ["", "  always_comb begin"]
    lines += [f"    assume ({rule});" for rule in facts["assume"]]
    compare = facts.get("compare", {})
    for name in compare:
        if name not in dict(outputs):
            fail(f"{module} has no output {name}, which the row compares under a condition")
    for name, _ in outputs:
        if name in compare:
            lines += [f"    {line}" for line in compare[name]]
        else:
            lines += [f"    assert ({name}[0] == {name}[1]);"]
    lines += [f"    assert ({rule});" for rule in facts["lemmas"]]
    lines += ["    `include \"match.svh\"", "  end", "",
              "  always_comb begin", "    if (!init_q) begin"]
    lines += [f"      cover ({goal});" for goal in facts["cover"]]
    lines += ["    end", "  end", "", "endmodule", ""]
    (src / f"{miter}.sv").write_text("\n".join(lines))


# =============================================================================
# Proof and cover
# =============================================================================

def read_script(miter, module, files, defines, strip):
    reads = " ".join([f"rtl/{name}" for name in files] +
                     [f"mutant/{module}_mutant.sv", f"{miter}.sv"])
    prepare = ["chformal -remove c:gold.* c:mutant.*"] if strip else []
    return [f"read_slang {defines} -I rtl {reads} --top {miter} {STRICT}", *prepare,
            f"prep -top {miter}", "flatten"]


# Every register but the listed ones shares one flip-flop in the proof model:
# the mutant's copy is removed and its readers take the original's output. A
# held register needs nothing more. For a matched register the next values of
# both copies are asserted equal, which is what keeps the two flip-flops
# equal. Logic of both copies that then reads the same signals collapses in
# the solver, which sees two copies only of the cone of the mutated line. A
# register whose two flip-flops do not match in kind is left to match.svh.
# An unknown value, such as the output of a memory model after a cycle
# without enable, is taken as zero in both copies, because the two copies of
# a macro hold the same word where the model says unknown.
#
# Memories outside the listed registers are shared in the same way. The
# mutant's read ports read the original's memory and its write ports are
# removed. For a memory in the cone of the mutated line, the write ports of
# both copies are asserted to write the same word to the same address in
# every cycle, which keeps the two memories equal without a comparison of
# every word.
def cell(kind, params, inputs, output):
    def width(bits):
        return format(len(bits), "032b")

    ports = {name: "input" for name in inputs}
    connections = dict(inputs)
    parameters = {}
    for name in params:
        parameters[f"{name}_WIDTH"] = width(inputs[name])
        parameters[f"{name}_SIGNED"] = format(0, "032b")
    if output:
        ports["Y"] = "output"
        connections["Y"] = output
        parameters["Y_WIDTH"] = width(output)
    return {"hide_name": 1, "type": kind, "attributes": {}, "parameters": parameters,
            "port_directions": ports, "connections": connections}


def share_memories(module, memories, fresh):
    cells = module["cells"]
    checks = {}
    for name, kind in sorted(memories.items()):
        gold_id = f"\\gold.{name}"
        copy_id = f"\\mutant.{name}"
        decls = module.get("memories", {})
        gold = decls.get(f"gold.{name}")
        copy = decls.get(f"mutant.{name}")
        if not gold or not copy or (gold["width"], gold["size"], gold["start_offset"]) != \
                (copy["width"], copy["size"], copy["start_offset"]):
            fail(f"memory {name} differs between the copies")
        ports = {gold_id: {}, copy_id: {}}
        for key, item in list(cells.items()):
            memid = item["parameters"].get("MEMID")
            if memid not in ports:
                continue
            if item["type"].startswith("$meminit"):
                fail(f"memory {name} has an initial value, which is not shared")
            if item["type"].startswith("$memwr"):
                ports[memid][int(item["parameters"]["PORTID"], 2)] = key
            elif item["type"].startswith("$memrd"):
                item["parameters"]["MEMID"] = gold_id
            else:
                fail(f"memory {name} is not unpacked ({item['type']})")
        if sorted(ports[gold_id]) != sorted(ports[copy_id]):
            fail(f"memory {name} has different write ports in the copies")
        for index, key in sorted(ports[copy_id].items()):
            gold_port = cells[ports[gold_id][index]]
            copy_port = cells.pop(key)
            same = dict(copy_port["parameters"], MEMID=gold_id)
            if same != gold_port["parameters"] or \
                    gold_port["connections"]["CLK"] != copy_port["connections"]["CLK"]:
                fail(f"write port {index} of memory {name} differs between the copies")
            if kind != "matched":
                continue
            g = gold_port["connections"]
            m = copy_port["connections"]
            tag = f"{name}${index}"
            width = len(g["DATA"])
            any_en, addr_eq, en_eq, data_eq = ([fresh + step] for step in range(4))
            g_data = list(range(fresh + 4, fresh + 4 + width))
            m_data = list(range(fresh + 4 + width, fresh + 4 + 2 * width))
            fresh += 4 + 2 * width
            checks.update({
                f"$share$any${tag}": cell("$reduce_or", ["A"], {"A": g["EN"]}, any_en),
                f"$share$addr${tag}": cell("$eq", ["A", "B"], {"A": g["ADDR"], "B": m["ADDR"]},
                                           addr_eq),
                f"$share$en${tag}": cell("$eq", ["A", "B"], {"A": g["EN"], "B": m["EN"]}, en_eq),
                f"$share$gdata${tag}": cell("$and", ["A", "B"], {"A": g["DATA"], "B": g["EN"]},
                                            g_data),
                f"$share$mdata${tag}": cell("$and", ["A", "B"], {"A": m["DATA"], "B": m["EN"]},
                                            m_data),
                f"$share$data${tag}": cell("$eq", ["A", "B"], {"A": g_data, "B": m_data},
                                           data_eq),
            })
            for label, check, enable in (("addr", addr_eq, any_en), ("en", en_eq, ["1"]),
                                         ("data", data_eq, ["1"])):
                checks[f"$share$assert${label}${tag}"] = {
                    "hide_name": 1, "type": "$assert", "attributes": {}, "parameters": {},
                    "port_directions": {"A": "input", "EN": "input"},
                    "connections": {"A": check, "EN": enable}}
        del decls[f"mutant.{name}"]
    cells.update(checks)
    return fresh


def share(miter, module, files, src, yosys, defines, strip, steady, matched, memories):
    script = "; ".join(read_script(miter, module, files, defines, strip) +
                       ["async2sync", "dffunmap", "setundef -zero", "memory_unpack",
                        "write_json miter.json"])
    proc = subprocess.run([yosys, "-q", "-p", script], cwd=src, capture_output=True, text=True)
    if proc.returncode != 0:
        fail(f"miter read: {proc.stderr.strip()[-400:]}")
    design = json.loads((src / "miter.json").read_text())
    cells = design["modules"][miter]["cells"]
    fresh = max([bit for cell in cells.values() for bits in cell["connections"].values()
                 for bit in bits if isinstance(bit, int)] + [0]) + 1
    remap = {}
    checks = {}
    for name in steady + matched:
        gold = cells.get(f"$driver$gold.{name}")
        copy = cells.get(f"$driver$mutant.{name}")
        if not gold or not copy or gold["type"] != "$dff" or copy["type"] != "$dff" or \
                gold["parameters"] != copy["parameters"]:
            continue
        if len(gold["connections"]["Q"]) != len(copy["connections"]["Q"]):
            continue
        remap.update(zip(copy["connections"]["Q"], gold["connections"]["Q"]))
        if name in matched:
            width = len(gold["connections"]["D"])
            signed = format(0, "032b")
            checks[f"$share$eq${name}"] = {
                "hide_name": 1, "type": "$eq", "attributes": {},
                "parameters": {"A_SIGNED": signed, "A_WIDTH": format(width, "032b"),
                               "B_SIGNED": signed, "B_WIDTH": format(width, "032b"),
                               "Y_WIDTH": format(1, "032b")},
                "port_directions": {"A": "input", "B": "input", "Y": "output"},
                "connections": {"A": gold["connections"]["D"], "B": copy["connections"]["D"],
                                "Y": [fresh]}}
            checks[f"$share$assert${name}"] = {
                "hide_name": 1, "type": "$assert", "attributes": {}, "parameters": {},
                "port_directions": {"A": "input", "EN": "input"},
                "connections": {"A": [fresh], "EN": ["1"]}}
            fresh += 1
        del cells[f"$driver$mutant.{name}"]
    for cell in cells.values():
        for port, bits in cell["connections"].items():
            cell["connections"][port] = [remap.get(bit, bit) for bit in bits]
    cells.update(checks)
    for net in design["modules"][miter]["netnames"].values():
        net["bits"] = [remap.get(bit, bit) for bit in net["bits"]]
    share_memories(design["modules"][miter], memories, fresh)
    (src / "shared.json").write_text(json.dumps(design))
    return len(remap)


def sby_file(miter, induction, depth, limit):
    return "\n".join([
        "[tasks]", "prove", "cover", "",
        "[options]", "prove: mode prove", f"prove: depth {induction}", "cover: mode cover",
        f"cover: depth {depth}", f"timeout {limit}", "vcd_sim on", "",
        "[engines]", "smtbmc bitwuzla", "",
        "[script]", "read_json shared.json", f"hierarchy -top {miter}", "memory_collect",
        "opt_clean", "",
        "[files]", "shared.json", ""])


# The limit holds for the whole task, the design read included. On a time-out
# the task's process group is stopped, and the verdict is TIMEOUT.
def run_sby(sby, src, work, task, limit):
    start = time.time()
    proc = subprocess.Popen([sby, "-f", "miter.sby", "-d", str(work / task), task], cwd=src,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=limit + 30)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        try:
            output, _ = proc.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            output, _ = proc.communicate()
        (work / f"{task}.log").write_text(output)
        return "TIMEOUT", time.time() - start
    (work / f"{task}.log").write_text(output)
    status = work / task / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    return verdict, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--row", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--limit", type=int, default=300)
    args = parser.parse_args()

    if args.row not in ROWS:
        fail(f"row {args.row} has no miter")
    rows = {r["id"]: r for r in mutants.read_table()}
    if args.row not in rows:
        fail(f"row {args.row} is not in the mutant table")
    row = rows[args.row]
    miter, files, differ, induction, depth = ROWS[args.row]

    work = Path(args.out).resolve() / f"row{args.row}"
    src = work / "src"
    (work / "result").unlink(missing_ok=True)
    facts = PORT_MITERS.get(args.row, {"defines": [], "params": {}})
    defines = " ".join(f"-D {name}" for name in ["SYNTHESIS"] + facts["defines"])
    module = stage(row, files, miter, src)
    unreset, matched, steady, memories, ports = couple(module, files, src, args.yosys, differ,
                                                       defines, facts["params"])
    if args.row in PORT_MITERS:
        port_miter(miter, module, ports, facts, src)
    shared = share(miter, module, files, src, args.yosys, defines, args.row in PORT_MITERS,
                   steady, matched, memories)
    (src / "miter.sby").write_text(sby_file(miter, induction, depth, args.limit))

    proof, proof_time = run_sby(args.sby, src, work, "prove", args.limit)
    cover, cover_time = run_sby(args.sby, src, work, "cover", args.limit)
    print(f"row {args.row} ({row['file']}): {proof} by {induction}-induction in "
          f"{proof_time:.0f} s, cover {cover} at depth {depth} in {cover_time:.0f} s, "
          f"{len(matched)} registers in the cone of the mutated line matched, {len(steady)} "
          f"outside it held equal ({shared} bits shared), {len(memories)} memories shared, "
          f"{unreset} without reset coupled at the start")
    passed = proof == "PASS" and cover == "PASS"
    (work / "result").write_text(("PASS" if passed else "FAIL") + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

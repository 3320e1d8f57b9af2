#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proof of one mutant row
# =============================================================================

import argparse
import json
import re
import shutil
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
    "27": ("miter_out", ["erw_pkg.sv", "erw_out.sv"], ["ctx_q"], 1, 12),
    "32": ("miter_cnu32_cfg", ["erw_pkg.sv", "erw_cnu32_cfg.sv"],
           ["level_c1_q[7]", "row_c1_q[7]", "clamp_c1_q[7]", "we_c1_q"], 1, 12),
    "40": ("miter_harq_comb", ["erw_pkg.sv", "erw_harq_comb.sv"], ["s3_z4_q"], 1, 8),
    "43": ("miter_enc", ["erw_pkg.sv", "erw_sram_sp_model.sv", "erw_ram_sp.sv", "erw_enc_pack.sv",
                         "erw_enc.sv"],
           ["read_pend_q"], 1, 24),
    "46": ("miter_sched", ["erw_pkg.sv", "erw_sched.sv"], [], 1, 24),
}

# Rows whose miter is written from the module's ports
PORT_MITERS = {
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
                   "&& gold.cand_layer_q <= gold.job_last_row_q)"],
        "cover": ["gold.iss_o.valid", "gold.wb_o.valid", "gold.rows_legal != mutant.rows_legal"],
    },
}

TIMEOUT = 1800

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
# Start state of the registers without reset
# =============================================================================

# Flip-flops without reset power up to any value, but to the same value in
# both copies, so the miter assumes them equal in its first cycle. Every
# other register is asserted equal in both copies, which makes the outputs
# inductive; those that the mutant can change are left to the miter.
# Memories have no reset and are treated word by word in the same way.
def couple(module, files, src, yosys, differ, defines, params):
    reads = " ".join(f"rtl/{name}" for name in files)
    overrides = "".join(f" -G {name}={value}" for name, value in params.items())
    script = (f"read_slang {defines} -I rtl {reads} --top {module}{overrides}; "
              f"proc; flatten; write_json couple.json")
    proc = subprocess.run([yosys, "-q", "-p", script], cwd=src, capture_output=True, text=True)
    if proc.returncode != 0:
        fail(f"register list of {module}: {proc.stderr.strip()[-400:]}")
    netlist = json.loads((src / "couple.json").read_text())["modules"][module]
    unreset = []
    matched = []
    for name, memory in sorted(netlist.get("memories", {}).items()):
        if "$" in name:
            fail(f"memory of {module} without a signal name: {name}")
        first = memory["start_offset"]
        words = [f"{name}[{first + index}]" for index in range(memory["size"])]
        unreset += words
        if not any(name == d or name.startswith(d + ".") for d in differ):
            matched += words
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
        if not any(signal == d or signal.startswith((d + "[", d + ".")) for d in differ):
            matched.append(signal)
    lines = [f"      assume (gold.{name} == mutant.{name});" for name in unreset]
    (src / "couple.svh").write_text("\n".join(lines) + "\n")
    lines = [f"    assert (gold.{name} == mutant.{name});" for name in matched]
    (src / "match.svh").write_text("\n".join(lines) + "\n")
    return len(unreset), len(matched), netlist["ports"]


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
    if "clk_i" not in dict(inputs) or "rst_ni" not in dict(inputs):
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
        "  always_comb begin", "    if (init_q) begin", "      assume (!rst_ni);",
        "      `include \"couple.svh\"", "    end", "  end", "",
        "  always_comb begin"]
    lines += [f"    assume ({rule});" for rule in facts["assume"]]
    lines += [f"    assert ({name}[0] == {name}[1]);" for name, _ in outputs]
    lines += [f"    assert ({rule});" for rule in facts["lemmas"]]
    lines += ["    `include \"match.svh\"", "  end", "",
              "  always_comb begin", "    if (!init_q) begin"]
    lines += [f"      cover ({goal});" for goal in facts["cover"]]
    lines += ["    end", "  end", "", "endmodule", ""]
    (src / f"{miter}.sv").write_text("\n".join(lines))


# =============================================================================
# Proof and cover
# =============================================================================

def sby_file(miter, module, files, induction, depth, defines, strip):
    reads = " ".join([f"rtl/{name}" for name in files] +
                     [f"mutant/{module}_mutant.sv", f"{miter}.sv"])
    prepare = ["chformal -remove c:gold.* c:mutant.*"] if strip else []
    copies = [f"rtl/{name} rtl/{name}" for name in files + ["erw_assert.svh"]]
    copies += [f"mutant/{module}_mutant.sv mutant/{module}_mutant.sv",
               f"{miter}.sv {miter}.sv", "couple.svh couple.svh", "match.svh match.svh"]
    return "\n".join([
        "[tasks]", "prove", "cover", "",
        "[options]", "prove: mode prove", f"prove: depth {induction}", "cover: mode cover",
        f"cover: depth {depth}", f"timeout {TIMEOUT}", "vcd_sim on", "",
        "[engines]", "smtbmc bitwuzla", "",
        "[script]", f"read_slang {defines} -I rtl {reads} --top {miter} {STRICT}", *prepare,
        f"prep -top {miter}", "",
        "[files]", *copies, ""])


def run_sby(sby, src, work, task):
    start = time.time()
    proc = subprocess.run([sby, "-f", "miter.sby", "-d", str(work / task), task], cwd=src,
                          capture_output=True, text=True)
    (work / f"{task}.log").write_text(proc.stdout + proc.stderr)
    status = work / task / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    return verdict, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--row", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--yosys", default="yosys")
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
    unreset, matched, ports = couple(module, files, src, args.yosys, differ, defines,
                                     facts["params"])
    if args.row in PORT_MITERS:
        port_miter(miter, module, ports, facts, src)
    (src / "miter.sby").write_text(sby_file(miter, module, files, induction, depth, defines,
                                            args.row in PORT_MITERS))

    cover, cover_time = run_sby(args.sby, src, work, "cover")
    proof, proof_time = run_sby(args.sby, src, work, "prove")
    print(f"row {args.row} ({row['file']}): {proof} by {induction}-induction in "
          f"{proof_time:.0f} s, cover {cover} at depth {depth} in {cover_time:.0f} s, "
          f"{matched} registers matched, {unreset} without reset coupled at the start")
    passed = proof == "PASS" and cover == "PASS"
    (work / "result").write_text(("PASS" if passed else "FAIL") + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

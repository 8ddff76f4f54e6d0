#!/usr/bin/env python3
# Mutation testing

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "note"]
BANNER = ("# Deliberate test bugs. Each row is a one-line RTL fault that make mutants applies to a copy "
          "under build/mutants/, never to rtl/. Rows are drawn by dv/mutants/mutate.py draw.")
MAX_WAIVED = 2
SKIP_WORDS = re.compile(r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|localparam|parameter|"
                        r"typedef|import|function|endfunction|task|endtask|genvar|generate|endgenerate|for|"
                        r"begin|end|endcase|default\s*:\s*;|always_ff|always_comb|always_latch|`)\b")
SKIP_TEXT = re.compile(r"\$|\bassert\b|\bassume\b|\bcover\b|\bdisable\b")
CONTROL_NAME = re.compile(r"valid|ready|state|busy|done|kill|flush|squash|stall|grant|req|ack|_en\b|enable|wake|"
                          r"trap|retire|head|tail|ptr|count|full|empty|pending|live|accept|hold|settled|sel")
KEYWORDS = {"assign", "if", "else", "case", "unique", "priority", "begin", "end", "inside", "or", "and", "not"}


# Fault operators, tried in this fixed order

def invert_condition(text, in_reset=False):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth, start = 0, match.end() - 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start] + "(!" + text[start:index + 1] + ")" + text[index + 1:]
    return None


def swap_and_or(text, in_reset=False):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    return text[:match.start()] + ("||" if match.group() == "&&" else "&&") + text[match.end():]


def change_comparison(text, in_reset=False):
    assignment = re.match(r"\s*[\w.\[\]:+\-\s]*?<=", text)
    offset = assignment.end() if assignment and "(" not in assignment.group() else 0
    swap = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    match = re.compile(r"(?<![<>=!\-|])(==|!=|<=|>=|<|>)(?![<>=])").search(text, offset)
    if not match:
        return None
    return text[:match.start()] + swap[match.group()] + text[match.end():]


def off_by_one(text, in_reset=False):
    body = text.split("=", 1)
    if len(body) < 2:
        return None
    match = re.search(r"(\d+)'d(\d+)|(?<!['\w])(\d+)(?![\w'])", body[1])
    if not match:
        return None
    if match.group(1):
        width, value = int(match.group(1)), int(match.group(2))
        value = value + 1 if value + 1 < 2 ** width else value - 1
        literal = f"{width}'d{value}"
    else:
        literal = str(int(match.group(3)) + 1)
    start = len(body[0]) + 1
    return text[:start] + body[1][:match.start()] + literal + body[1][match.end():]


def drop_term(text, in_reset=False):
    match = re.search(r"(?<=[\w\])])\s*(\|\||&&|\||&)\s*[!~]?[A-Za-z_]\w*(?:\.\w+|\[[^\]]*\])*(?![\w.\[(])", text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def swap_reset_value(text, in_reset):
    if not in_reset:
        return None
    swap = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", text)
    if not match:
        return None
    return text[:match.start(1)] + swap[match.group(1)] + text[match.end(1):]


def signal_to_constant(text, in_reset=False):
    body = re.search(r"(<=|=)(?!=)", text)
    if not body:
        return None
    for match in re.finditer(r"(?<!['\w.])[a-z_]\w*(?:\.\w+|\[[^\]]*\])*(?!\s*(?:\(|::|\w))", text[body.end():]):
        if match.group() not in KEYWORDS:
            start = body.end() + match.start()
            end = body.end() + match.end()
            return text[:start] + "'0" + text[end:]
    return None


OPERATORS = {operator.__name__: operator for operator in (
    invert_condition, swap_and_or, change_comparison, off_by_one, drop_term, swap_reset_value, signal_to_constant)}


# Table access

def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: cannot read mutant row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = [BANNER, "\t".join(COLUMNS)] + ["\t".join(row[key] for key in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


# Drawing

def shuffle(build, seed, label, items, count):
    key = f"{seed}:{label}".encode()
    source = build / f"random_{hashlib.sha256(key).hexdigest()[:16]}.bin"
    source.write_bytes(hashlib.shake_256(key).digest(1 << 16))
    listing = build / "candidates.txt"
    listing.write_text("".join(item + "\n" for item in items))
    return subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                          check=True, capture_output=True, text=True).stdout.split()


def scan_lines(path):
    in_reset, reset_depth, skip_depth = False, 0, 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.split("//", 1)[0].rstrip()
        words = len(re.findall(r"\bbegin\b", text)) - len(re.findall(r"\bend\b", text))
        if re.match(r"\s*`ifndef\s+SYNTHESIS|\s*(property|sequence)\b", text) or (
                skip_depth and re.match(r"\s*`if(n)?def\b", text)):
            skip_depth += 1
        elif skip_depth and re.match(r"\s*`endif|\s*(endproperty|endsequence)\b", text):
            skip_depth -= 1
            continue
        current = in_reset
        if in_reset and reset_depth < 0:
            in_reset = not text.strip()
        elif in_reset:
            reset_depth += words
            in_reset = current = reset_depth > 0 and not re.match(r"\s*end\s+else\b", text)
        if re.search(r"if\s*\(\s*[!~]\s*i_rst_n\s*\)", text):
            in_reset, reset_depth = True, (1 if words > 0 else -1)
            continue
        if skip_depth or not text.strip() or SKIP_WORDS.match(text) or SKIP_TEXT.search(text):
            continue
        yield number, text.strip(), current


def draw(args, root, build):
    table = root / "dv/mutants/mutants.tsv"
    rows = read_table(table) if table.exists() else []
    taken = {(row["file"], row["old"]) for row in rows}
    files = sorted(path for path in (root / "rtl").glob("avc_*.sv")
                   if path.name not in ("avc_pkg.sv", f"{args.clock_gate}.sv")
                   and (not args.files or path.name in args.files))
    classes = {"control": [], "data": []}
    lookup = {}

    # Collect mutable lines by class
    for path in files:
        relative = path.relative_to(root).as_posix()
        for number, text, in_reset in scan_lines(path):
            if (relative, text) in taken:
                continue
            operators = [name for name, apply in OPERATORS.items() if apply(text, in_reset)]
            if not operators:
                continue

            # Use signal_to_constant only where nothing else fits, because it fits almost every line
            operators = [name for name in operators if name != "signal_to_constant"] or operators
            target = re.match(r"\s*(?:assign\s+)?([\w.]+)", text)
            control = (re.search(r"\b(if|case)\b|[?!<>]|&&|\|\||==", text) or in_reset
                       or (target and CONTROL_NAME.search(target.group(1))))
            key = f"{relative}:{number}"
            classes["control" if control else "data"].append(key)
            lookup[key] = (relative, number, text, in_reset, operators)
    print(f"draw: {len(classes['control'])} control and {len(classes['data'])} data lines in {len(files)} files")

    # Draw half from control logic
    data_count = min(args.count - args.count // 2, len(classes["data"]))
    picks = [("control", key) for key in shuffle(build, args.seed, "control", classes["control"],
                                                 args.count - data_count)]
    picks += [("data", key) for key in shuffle(build, args.seed, "data", classes["data"], data_count)]
    serial = max([int(row["id"][1:]) for row in rows] + [0])
    for kind, key in picks:
        relative, number, text, in_reset, operators = lookup[key]
        serial += 1
        name = f"m{serial:02d}"
        operator = shuffle(build, args.seed, f"operator:{name}", operators, 1)[0]
        unit = Path(relative).stem.replace("avc_", "", 1)
        block_bench = {"avc_mau": "tb_mau", "avc_issue": "tb_issue"}.get(block_of({"file": relative}), "tb")
        bench = f"tb_{unit}" if (root / f"dv/tb_{unit}.f").exists() else block_bench
        rows.append({"id": name, "file": relative, "line": str(number), "old": text,
                     "new": OPERATORS[operator](text, in_reset), "operator": operator,
                     "test": f"{bench}:*", "note": f"{kind}, not run"})
        print(f"{name} {relative}:{number} {operator}")
    write_table(table, rows)
    print(f"draw: {len(picks)} rows added to {table.relative_to(root)}")


# Running

def apply(row, root, folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(root / "rtl", folder / "rtl")
    shutil.copytree(root / "dv", folder / "dv", ignore=shutil.ignore_patterns("mutants"))
    shutil.copytree(root / "formal", folder / "formal")
    path = folder / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


# Prove a mutant equal to the design with Yosys' equivalence engine
# The clock-gate cell is read as a black box, so a proof that needs its
# function stops with an error instead of passing.
ICG_STUB = "(* blackbox *)\nmodule ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK);\nendmodule\n"


# An issue-block file reads the packages and clock gate of the block's file list,
# and the block's top reads every unit of that list as well.
def rtl_sources(row, tree):
    name = Path(row["file"]).name
    if block_of(row) == "avc_issue":
        listed = (tree / "rtl/avc_issue.f").read_text().split()
        names = [entry for entry in listed if name == "avc_issue.sv" or entry == name
                 or entry.endswith("_pkg.sv") or entry == "avc_clock_gate.sv"]
    else:
        packages = ("avc_pkg.sv", "avc_mau_pkg.sv") if name.startswith("avc_mau") else ("avc_pkg.sv",)
        names = packages + ("avc_clock_gate.sv", name)
    return " ".join(str(tree / "rtl" / entry) for entry in names)


def prove(row, root, folder):
    module = Path(row["file"]).stem
    if Path(row["file"]).name == "avc_issue.sv":
        return prove_cut(row, root, folder)
    (folder / "icg_stub.v").write_text(ICG_STUB)
    steps = []
    for name, tree in (("gold", root), ("gate", folder)):
        steps += [f"read_verilog -lib {folder / 'icg_stub.v'}",
                  f"read_slang --top {module} {rtl_sources(row, tree)}", f"hierarchy -top {module}",
                  "proc", "memory", "flatten", "opt_clean", f"rename {module} {name}", f"design -stash {name}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
              "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"]
    with open(folder / "run.log", "w") as log:
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(steps)], stdout=log, stderr=subprocess.STDOUT)
    return "proved equivalent" if result.returncode == 0 else "proof failed"


# Prove the lane issue top with a miter of both copies, every register cut
# The equivalence engine did not finish in 30 minutes on the whole flattened
# block, so each register becomes an input that both copies share, and its next
# value an output. Identical logic then merges, and what is left is one
# combinational proof. It passes only if every output and next value agrees in
# every state, reachable or not. Clock gates are read as enables of their registers.
def prove_cut(row, root, folder):
    module = Path(row["file"]).stem
    steps = []
    for name, tree in (("gold", root), ("gate", folder)):
        steps += [f"read_verilog -sv {root / 'formal/asap7_icg_model.sv'}",
                  f"read_slang --top {module} {rtl_sources(row, tree)}", f"hierarchy -top {module}",
                  "proc", "memory", "flatten", "formalff -declockgate", "async2sync", "dffunmap",
                  "expose -cut -dff", "opt_clean", f"rename {module} {name}", f"design -stash {name}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter", "opt -fast",
              "sat -verify -prove-asserts -seq 1 miter"]
    with open(folder / "run.log", "w") as log:
        print(f"prove: cutting the registers of {module}", file=log, flush=True)
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(steps)], stdout=log, stderr=subprocess.STDOUT)
    return "proved equivalent" if result.returncode == 0 else "proof failed"


# Prove a reset-value mutant equal from reset with a miter of both copies
# Both copies start from one shared state with reset low and then see the same
# inputs, with the scan enable low as in function mode. Besides every output,
# the miter asserts that the copies hold equal registers, and that the mutated
# register differs only in the cycle after a reset, so that k-induction closes
# without a search for invariants. Any status but a pass is a failed proof.
PROOF_DEPTH = 3
PROOF_TIMEOUT = 1800


def miter_top(ports, outputs, register):
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    states = [name for name in ports if name.startswith("cmp_") and name[4:] not in outputs + [register]]
    escape = lambda name: name if re.fullmatch(r"\w+", name) else f"\\{name} "
    links = ([f".{name}({name})" for name, _ in inputs]
             + [f".cmp_{name}(outputs_equal[{index}])" for index, name in enumerate(outputs)]
             + [f".{escape(name)}(state_equal[{index}])" for index, name in enumerate(states)]
             + [f".cmp_{register}(mutated_equal)"])
    scan = ["    assume (!in_i_test_en);"] if "in_i_test_en" in ports else []
    return "\n".join(
        ["module miter_top ("] + [",\n".join(f"    input [{width - 1}:0] {name}" for name, width in inputs)]
        + [");", "  reg first = 1'b1;", "  reg after_reset = 1'b1;", "",
           "  always @(posedge in_i_clk) begin", "    first <= 1'b0;", "    after_reset <= !in_i_rst_n;", "  end", "",
           f"  wire [{len(outputs) - 1}:0] outputs_equal;", f"  wire [{len(states) - 1}:0] state_equal;",
           "  wire mutated_equal;", "", "  miter pair (", "      " + ",\n      ".join(links), "  );", "",
           "  always @* begin"] + scan
        + ["    if (first) assume (!in_i_rst_n && &state_equal && mutated_equal);",
           "    assert (&outputs_equal);", "    assert (&state_equal);",
           "    if (!after_reset) assert (mutated_equal);", "  end", "endmodule", ""])


def prove_from_reset(row, root, folder):
    module = Path(row["file"]).stem
    register = re.match(r"\w+", row["old"]).group()
    steps = []
    for name, tree in (("gold", root), ("gate", folder)):
        steps += [f"read_verilog -sv {root / 'formal/asap7_icg_model.sv'}",
                  f"read_slang -D SYNTHESIS --no-implicit-memories --unroll-limit=100000 --top {module} "
                  f"{rtl_sources(row, tree)}", f"prep -flatten -top {module}", "formalff -declockgate", "opt_clean",
                  f"rename {module} {name}", f"design -stash {name}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              f"tee -q -o {folder / 'outputs.txt'} select -list gold/o:*", "expose -dff gold gate",
              "miter -equiv -flatten -make_outcmp gold gate miter", "hierarchy -top miter",
              f"write_rtlil {folder / 'miter.il'}", f"write_json {folder / 'miter.json'}"]
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(folder / "run.log", "w") as log:
        print(f"prove: building the miter of {module} around {register}", file=log, flush=True)
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(steps)], stdout=log, stderr=subprocess.STDOUT,
                                env=environment)
        if result.returncode != 0:
            return "proof failed"
        ports = json.loads((folder / "miter.json").read_text())["modules"]["miter"]["ports"]
        outputs = [line.split("/", 1)[1] for line in (folder / "outputs.txt").read_text().split()]
        if row["operator"] != "swap_reset_value" or f"cmp_{register}" not in ports or not outputs:
            print(f"prove: not a reset value, or no register {register} or no outputs in the miter", file=log)
            return "proof failed"
        (folder / "miter_top.sv").write_text(miter_top(ports, outputs, register))
        (folder / "miter.sby").write_text(
            f"[options]\nmode prove\ndepth {PROOF_DEPTH}\ntimeout {PROOF_TIMEOUT}\n\n"
            "[engines]\nsmtbmc bitwuzla\n\n[script]\nread_rtlil miter.il\n"
            "read_verilog -sv -formal miter_top.sv\nprep -top miter_top\n\n"
            f"[files]\n{folder / 'miter.il'}\n{folder / 'miter_top.sv'}\n")
        try:
            subprocess.run(["sby", "-f", str(folder / "miter.sby")], stdout=log, stderr=subprocess.STDOUT,
                           env=environment, timeout=PROOF_TIMEOUT + 300)
        except subprocess.TimeoutExpired:
            return "proof failed"
    status = folder / "miter/status"
    return "proved equivalent" if status.exists() and status.read_text().split()[:1] == ["PASS"] else "proof failed"


def run_one(row, root, build):
    folder = build / row["id"]
    start = time.time()
    verdict = apply(row, root, folder)
    if not verdict and "proved equivalent" in row["note"]:
        verdict = (prove_from_reset if "proved equivalent from reset" in row["note"] else prove)(row, root, folder)
    elif not verdict:
        env = dict(os.environ, ROOT=str(folder), TEST_OUT=str(folder / "test"), JOBS="1", STOP_ON_FAIL="1")
        subprocess.run([str(folder / "dv/run_tests.sh")] + row["test"].split(","), env=env,
                       stdout=open(folder / "run.log", "w"), stderr=subprocess.STDOUT)
        words = {result.parent.name: result.read_text().split()
                 for result in sorted((folder / "test").glob("*/result"))}
        results = {name: word[0] for name, word in words.items() if "known" not in word}
        failed = [name for name, word in results.items() if word == "FAIL"]
        outcomes = [("BUILD", "no build"), ("TIMEOUT", "time-out"), ("CRASH", "crash")]
        verdict = (f"killed by {failed[0]}" if failed else "no test ran" if not results else
                   next((text for word, text in outcomes if word in results.values()), "survived"))
    # Write each line whole, because several threads report at once
    print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {verdict} ({time.time() - start:.0f} s)\n",
          end="", flush=True)
    return verdict


def block_of(row):
    name = Path(row["file"]).name
    return next((block for block in ("avc_mau", "avc_issue") if name.startswith(block)), "avc_vcu")


def run(args, root, build):
    table = root / "dv/mutants/mutants.tsv"
    if not table.exists():
        sys.exit(f"error: no mutant table at {table}")
    if "SIM_RUN" not in os.environ:
        sys.exit("error: SIM_RUN is not set; run through make mutants")
    rows = [row for row in read_table(table) if not args.id or row["id"] in args.id]
    if not rows:
        print("mutants: no rows selected")
        return 1
    print(f"mutants: {len(rows)} rows on {args.jobs} jobs")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(lambda row: run_one(row, root, build), rows))

    # Tally and record
    waived = [row for row, verdict in zip(rows, verdicts)
              if verdict == "survived" and "waived" in row["note"]]
    bad = [(row, verdict) for row, verdict in zip(rows, verdicts)
           if not verdict.startswith(("killed", "proved equivalent")) and row not in waived]
    (build / "results.tsv").write_text("".join(f"{row['id']}\t{verdict}\n" for row, verdict in zip(rows, verdicts)))
    if args.record:
        everything = read_table(table)
        verdict_of = {row["id"]: verdict for row, verdict in zip(rows, verdicts)}
        for row in everything:
            if row["id"] in verdict_of and not re.search(r"waived|proved equivalent", row["note"]):
                row["note"] = row["note"].split(",")[0] + ", " + verdict_of[row["id"]]
        write_table(table, everything)
    for row, verdict in bad:
        print(f"not killed: {row['id']} {verdict}, see {build / row['id'] / 'run.log'}")
    killed = sum(verdict.startswith("killed") for verdict in verdicts)
    proved = sum(verdict == "proved equivalent" for verdict in verdicts)
    print(f"mutants: {killed} killed, {proved} proved equivalent, {len(waived)} waived, "
          f"{len(bad)} not killed")
    # Each block keeps its own allowance of waivers
    over = False
    for block in ("avc_vcu", "avc_mau", "avc_issue"):
        mine = [verdict for row, verdict in zip(rows, verdicts) if block_of(row) == block]
        count = sum(block_of(row) == block for row in waived)
        if mine:
            print(f"mutants: {block} {len(mine)} rows, {sum(v.startswith('killed') for v in mine)} killed, "
                  f"{mine.count('proved equivalent')} proved equivalent, {count} waived")
        if count > MAX_WAIVED:
            print(f"mutants: {count} waived survivors in {block}, at most {MAX_WAIVED} allowed")
            over = True
    return 1 if bad or over else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=Path(__file__).absolute().parents[2], type=Path)
    parser.add_argument("--build", type=Path)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", default="andradite-1")
    drawing.add_argument("--clock-gate", default="avc_clock_gate")
    drawing.add_argument("--files", nargs="*", default=[], help="draw only from these RTL file names")
    running = commands.add_parser("run")
    running.add_argument("--record", action="store_true")
    running.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", os.cpu_count())))
    running.add_argument("id", nargs="*")
    args = parser.parse_args()
    root = args.root.resolve()
    build = (args.build or root / "build/mutants").resolve()
    build.mkdir(parents=True, exist_ok=True)
    if args.command == "draw":
        draw(args, root, build)
        return 0
    return run(args, root, build)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Replay stimulus from QEMU runs."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
VLEN = 256

GCC = "riscv64-unknown-elf-gcc"
QEMU = "qemu-system-riscv64"
CFLAGS = [
    "-march=rv64gcv", "-mabi=lp64d", "-mcmodel=medany", "-O1", "-g", "-ffreestanding", "-nostdlib",
    "-nostartfiles", "-fno-tree-vectorize", "-fno-tree-loop-distribute-patterns",
    "-mstringop-strategy=scalar", "-Wall", "-Wextra", "-Werror", "-Wl,--no-warn-rwx-segments",
]
QEMU_ARGS = [
    "-machine", "virt", "-cpu", "rv64,v=true,vlen=256,pmp=true", "-smp", "1", "-m", "128M",
    "-bios", "none", "-display", "none", "-monitor", "none", "-no-reboot", "-d", "int",
]

COLUMNS = ("program seq class mode eew src_eew idx_eew nf vl evl vstart group no_stop flag_fp "
           "flag_sat fault fof cause tval event out_vstart out_vl out_fflags out_vxsat plan mnemonic")

RECORD = re.compile(
    r"insn (?P<mnemonic>\S+) vtype=0x(?P<vtype>[0-9a-f]+) vl=(?P<vl>\d+) vstart=(?P<vstart>\d+) "
    r"plan=(?P<plan>-?\d+) trap=(?P<trap>[01]) cause=(?P<cause>\d+) tval=0x(?P<tval>[0-9a-f]+) "
    r"out_vstart=(?P<out_vstart>\d+) out_vl=(?P<out_vl>\d+) fflags=(?P<fflags>\d+) "
    r"vxsat=(?P<vxsat>[01])$")
DONE = re.compile(r"done records=(\d+) traps=(\d+)$")
EXCEPTION = re.compile(r"riscv_cpu_do_interrupt: hart:\d+, async:0, cause:([0-9a-f]+), "
                       r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+)")

# Arithmetic mnemonics: class, group mode, no_stop, flag_fp, flag_sat, narrowing
ARITH = {
    "vadd.vv": ("ALU", "RANGE", 0, 0, 0, 0),
    "vsadd.vv": ("ALU", "RANGE", 0, 0, 1, 0),
    "vsaddu.vv": ("ALU", "RANGE", 0, 0, 1, 0),
    "vssub.vv": ("ALU", "RANGE", 0, 0, 1, 0),
    "vssubu.vv": ("ALU", "RANGE", 0, 0, 1, 0),
    "vnclip.wi": ("ALU", "RANGE", 0, 0, 1, 1),
    "vnclipu.wi": ("ALU", "RANGE", 0, 0, 1, 1),
    "vsmul.vv": ("MAC", "RANGE", 0, 0, 1, 0),
    "vfadd.vv": ("MAC", "RANGE", 0, 1, 0, 0),
    "vfmul.vv": ("MAC", "RANGE", 0, 1, 0, 0),
    "vfdiv.vv": ("MAC", "RANGE", 0, 1, 0, 0),
    "vfsqrt.v": ("MAC", "RANGE", 0, 1, 0, 0),
    "vfncvt.f.f.w": ("MAC", "RANGE", 0, 1, 0, 1),
    "vmflt.vv": ("MAC", "SINGLE", 0, 1, 0, 0),
    "vmfeq.vv": ("MAC", "SINGLE", 0, 1, 0, 0),
    "vfredusum.vs": ("PERM", "SINGLE", 1, 1, 0, 0),
}


class ReplayError(Exception):
    pass


def memory_fields(mnemonic, sew):
    """Class, mode, eew, index eew, nf and whole-register count of a load or store."""
    cls = "LOAD" if mnemonic.startswith("vl") else "STORE"
    if match := re.fullmatch(r"vl(\d)re(\d+)\.v", mnemonic):
        return cls, "WHOLE", int(match[2]), int(match[2]), 1, int(match[1])
    if match := re.fullmatch(r"vs(\d)r\.v", mnemonic):
        return cls, "WHOLE", 8, 8, 1, int(match[1])
    if re.fullmatch(r"v[ls]m\.v", mnemonic):
        return cls, "MASK", 8, 8, 1, 0
    if match := re.fullmatch(r"v[ls][uo]x(?:seg(\d))?ei(\d+)\.v", mnemonic):
        return cls, "INDEXED", sew, int(match[2]), int(match[1] or 1), 0
    if match := re.fullmatch(r"v[ls](s?)(?:seg(\d))?e(\d+)(ff)?\.v", mnemonic):
        if not (match[1] and match[4]):
            mode = "STRIDED" if match[1] else "FOF" if match[4] else "UNIT"
            return cls, mode, int(match[3]), int(match[3]), int(match[2] or 1), 0
    return None


def decode(record):
    """Dispatch fields of one logged instruction."""
    mnemonic = record["mnemonic"]
    vtype = int(record["vtype"], 16)
    sew = 8 << ((vtype >> 3) & 7)
    vl = int(record["vl"])
    fields = {"vl": vl, "vstart": int(record["vstart"]), "group": "RANGE", "no_stop": 0,
              "flag_fp": 0, "flag_sat": 0, "nf": 1}
    memory = memory_fields(mnemonic, sew)
    if memory:
        cls, mode, eew, idx_eew, nf, whole = memory
        fields.update({"class": cls, "mode": mode, "eew": eew, "src_eew": eew, "idx_eew": idx_eew})
        if whole:
            fields["evl"] = whole * VLEN // eew
        elif mode == "MASK":
            fields["evl"] = (vl + 7) // 8
        else:
            fields["evl"] = vl
            fields["nf"] = nf
        return fields
    if mnemonic not in ARITH:
        raise ReplayError(f"no decoding for {mnemonic}")
    cls, group, no_stop, flag_fp, flag_sat, narrowing = ARITH[mnemonic]
    fields.update({"class": cls, "mode": "UNIT", "eew": sew, "src_eew": sew * (2 if narrowing else 1),
                   "idx_eew": sew, "evl": vl, "group": group, "no_stop": no_stop,
                   "flag_fp": flag_fp, "flag_sat": flag_sat})
    return fields


def build(program, out):
    elf = out / f"{program}.elf"
    command = [GCC, *CFLAGS, "-T", str(CASES / "link.ld"), "-I", str(CASES), "-o", str(elf),
               str(CASES / "start.S"), str(CASES / "runtime.c"), str(CASES / f"{program}.c")]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode:
        raise ReplayError(f"{program}: build failed\n{result.stderr}")
    return elf


def run(program, elf, out, timeout):
    uart = out / f"{program}.uart.log"
    trace = out / f"{program}.qemu.log"
    command = [QEMU, *QEMU_ARGS, "-D", str(trace), "-serial", f"file:{uart}", "-kernel", str(elf)]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        raise ReplayError(f"{program}: QEMU did not finish in {timeout} s")
    if result.returncode:
        raise ReplayError(f"{program}: QEMU exited with {result.returncode}\n{result.stderr}"
                          f"{uart.read_text() if uart.exists() else ''}")
    return uart.read_text().splitlines(), trace.read_text().splitlines()


def parse(program, uart, trace):
    """Stimulus rows of one run, with the notes on the address plan."""
    exceptions = [m.groups() for m in map(EXCEPTION.search, trace) if m]
    rows, notes, traps, done = [], [], [], None
    for number, line in enumerate(uart, 1):
        if line.startswith("program "):
            continue
        match = DONE.fullmatch(line)
        if match:
            done = (int(match.group(1)), int(match.group(2)))
            continue
        match = RECORD.fullmatch(line)
        if not match:
            raise ReplayError(f"{program}: cannot read UART line {number}: {line}")
        record = match.groupdict()
        fields = decode(record)
        plan = int(record["plan"])
        out_vl = int(record["out_vl"])
        fault, cause, tval, event = -1, 0, 0, "none"
        if record["trap"] == "1":
            fault, event = int(record["out_vstart"]), "trap"
            cause, tval = int(record["cause"]), int(record["tval"], 16)
            traps.append((cause, tval))
        elif fields["mode"] == "FOF" and out_vl < fields["vl"]:
            fault, cause, event = out_vl, 5, "trim"
        if fault >= 0 and not fields["vstart"] <= fault < fields["evl"]:
            raise ReplayError(f"{program}: line {number}: fault {fault} outside [vstart, evl)")
        if plan != fault and not (plan < 0 and fault < 0):
            seen = f"{event} at element {fault}" if fault >= 0 else "no fault"
            notes.append(f"{program} line {number} {record['mnemonic']}: the address plan puts the "
                         f"first fault at element {plan}, QEMU shows {seen}")
        fields.update(program=program, seq=len(rows), fault=fault, fof=int(fields["mode"] == "FOF"), cause=cause,
                      tval=f"{tval:x}", event=event, out_vstart=int(record["out_vstart"]), out_vl=out_vl,
                      out_fflags=int(record["fflags"]), out_vxsat=int(record["vxsat"]), plan=plan,
                      mnemonic=record["mnemonic"])
        rows.append([fields[name] for name in COLUMNS.split()])

    # The handler's records must agree with QEMU's own exception log
    if done is None:
        raise ReplayError(f"{program}: the program did not finish")
    if done[0] != len(rows):
        raise ReplayError(f"{program}: {len(rows)} records read, the program logged {done[0]}")
    if done[1] != len(traps) or len(exceptions) != len(traps):
        raise ReplayError(f"{program}: {len(traps)} trap records, {done[1]} counted by the handler, "
                          f"{len(exceptions)} exceptions in the QEMU log")
    for (cause, tval), (log_cause, _, log_tval) in zip(traps, exceptions):
        if (cause, tval) != (int(log_cause, 16), int(log_tval, 16)):
            raise ReplayError(f"{program}: trap cause {cause} tval {tval:#x} but QEMU logged "
                              f"cause {int(log_cause, 16)} tval {int(log_tval, 16):#x}")
    return rows, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="output folder")
    parser.add_argument("--timeout", type=int, default=60, help="seconds per QEMU run")
    args = parser.parse_args()

    # Check the tools
    missing = [tool for tool in (GCC, QEMU) if shutil.which(tool) is None]
    if missing:
        print(f"replay: error: {' and '.join(missing)} not on PATH", file=sys.stderr)
        return 1
    out = args.build.resolve()
    out.mkdir(parents=True, exist_ok=True)
    programs = sorted(path.stem for path in CASES.glob("*.c") if "int main(" in path.read_text())
    if not programs:
        print(f"replay: error: no program in {CASES}", file=sys.stderr)
        return 1

    # Build, run and convert each program
    rows, notes = [], []
    try:
        for program in programs:
            print(f"replay: building {program}", flush=True)
            elf = build(program, out)
            print(f"replay: running {program} on QEMU", flush=True)
            uart, trace = run(program, elf, out, args.timeout)
            program_rows, program_notes = parse(program, uart, trace)
            events = sum(row[19] != "none" for row in program_rows)
            print(f"replay: {program}: {len(program_rows)} instructions, {events} traps and trims",
                  flush=True)
            rows += program_rows
            notes += program_notes
    except ReplayError as error:
        print(f"replay: error: {error}", file=sys.stderr)
        return 1

    # Write the stimulus
    stimulus = out / "stimulus.txt"
    stimulus.write_text(f"# {COLUMNS}\n" + "".join(" ".join(map(str, row)) + "\n" for row in rows))
    for note in notes:
        print(f"replay: note: {note}")
    print(f"replay: {len(rows)} instructions from {len(programs)} programs in {stimulus}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

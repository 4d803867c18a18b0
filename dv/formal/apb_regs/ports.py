#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

BASE = "build/formal/apb_regs/base"
PACKAGE = "rtl/pg_pkg.sv"
REGS_FILES = ["rtl/pg_admission.sv", "rtl/pg_profile_store.sv", "rtl/pg_apb_channel.sv",
              "rtl/pg_apb_regs.sv"]

# name, top, parameters, files, outputs expected in the input cone
CASES = [
    ("base_channel", "pg_apb_channel", [], [f"{BASE}/pg_apb_channel.sv"], {"apb_read_data"}),
    ("base_profile_store_2profile", "pg_profile_store", ["PROFILE_COUNT=2"],
     [f"{BASE}/pg_profile_store.sv"], {"profile_read_data"}),
    ("channel", "pg_apb_channel", [], ["rtl/pg_apb_channel.sv"], set()),
    ("profile_store_2profile", "pg_profile_store", ["PROFILE_COUNT=2"],
     ["rtl/pg_profile_store.sv"], set()),
    ("profile_store", "pg_profile_store", [], ["rtl/pg_profile_store.sv"], set()),
    ("regs_reduced", "pg_apb_regs", ["CHANNELS=2", "PROFILE_COUNT=1"], REGS_FILES, set()),
    ("regs_noncoherent", "pg_apb_regs", ["COHERENT=0"], REGS_FILES, set()),
    ("regs", "pg_apb_regs", [], REGS_FILES, set()),
]


def port_name(line):
    return line.strip().split("/", 1)[-1].split("[", 1)[0]


def run_case(out_dir, name, top, parameters, files):
    stem = os.path.join(out_dir, name)
    params = " ".join(f"-G {parameter}" for parameter in parameters)
    script = (f"read_slang --top {top} {params} {PACKAGE} {' '.join(files)}; "
              f"hierarchy -top {top}; tcl dv/formal/apb_regs/ports.tcl")
    environment = dict(os.environ, PORTS_OUT=stem, TMPDIR="/tmp")
    for suffix in (".state", ".inputs", ".through"):
        if os.path.exists(stem + suffix):
            os.remove(stem + suffix)
    result = subprocess.run([os.environ.get("YOSYS", "yosys"), "-q", "-l", stem + ".log", "-p", script],
                            env=environment, capture_output=True, text=True)
    if result.returncode != 0:
        return None, f"yosys exited with {result.returncode}"
    try:
        state = int(open(stem + ".state").read().split()[0])
        inputs = [line for line in open(stem + ".inputs") if line.strip()]
        through = {port_name(line) for line in open(stem + ".through") if line.strip()}
    except (OSError, ValueError, IndexError) as problem:
        return None, f"unreadable probe result ({problem})"
    if state == 0 or not inputs:
        return None, f"{state} state cells and {len(inputs)} input bits, so nothing was probed"
    return through, f"{state} state cells, {len(inputs)} input bits"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal/apb_regs/ports")
    arguments = parser.parse_args()
    os.makedirs(arguments.out, exist_ok=True)
    failed = 0
    for name, top, parameters, files, expected in CASES:
        through, detail = run_case(arguments.out, name, top, parameters, files)
        if through is None:
            verdict = "FAIL"
        else:
            verdict = "PASS" if through == expected else "FAIL"
            detail += ", through: " + (", ".join(sorted(through)) or "none")
        failed += verdict == "FAIL"
        print(f"{verdict} {name} ({top} {' '.join(parameters)}): {detail}", flush=True)
    print(f"apb-regs-ports: {len(CASES) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

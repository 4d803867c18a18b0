#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

TABLE_FIELDS = ["id", "file", "line", "class", "old", "new", "test"]

UNIT_TESTS = [
    ("rtl/pg_ingress", "unit-ingress"),
    ("rtl/pg_sample_fifo", "unit-ingress"),
    ("rtl/pg_egress", "unit-egress"),
    ("rtl/pg_scheduler", "unit-scheduler"),
    ("rtl/pg_apb", "unit-apb-regs"),
    ("rtl/pg_admission", "unit-apb-regs"),
    ("rtl/pg_profile", "unit-apb-regs"),
    ("rtl/pg_commit", "unit-apb-regs"),
    ("rtl/pg_front", "unit-front-end"),
    ("rtl/pg_nco", "unit-front-end"),
    ("rtl/pg_farrow", "unit-front-end"),
    ("rtl/pg_mf", "unit-mf-bank"),
    ("rtl/pg_bmu", "unit-viterbi"),
    ("rtl/pg_vit", "unit-viterbi"),
    ("rtl/pg_error", "unit-loops"),
    ("rtl/pg_det", "unit-loops"),
    ("rtl/pg_loop", "unit-loops"),
    ("rtl/pg_lock", "unit-loops"),
]

# fixed operator list, tried in this order from a per-row starting point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|state|count|enable|credit|pending|hold|grant|ready|flush|full|"
    r"empty|done|phase|spacing|flight|index|age|reset|discard|select|rst_n|first|last|request")

SKIP_LINE = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|"
                       r"typedef|assert|assume|cover|`|\)|\(|end|begin|case|default|for\s*\()")


def unit_test(path):
    for prefix, target in UNIT_TESTS:
        if path.startswith(prefix):
            return target
    return None


def rtl_files():
    listed = subprocess.run(["git", "ls-files", "rtl/*.sv"], check=True, capture_output=True,
                            text=True).stdout.split()
    return sorted(p for p in listed if unit_test(p))


def candidates(paths=None, lines=None):
    rows = []
    for path in paths or rtl_files():
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                if lines is not None and (path, number) not in lines:
                    continue
                if SKIP_LINE.match(text) or not text.strip():
                    continue
                code = text.split("//")[0]
                if not any(old in code for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((path, number, kind, text.rstrip("\n")))
    return rows


# lines of the committed tree that still come from the given commit, found by blame so that
# later edits elsewhere in a file do not shift them
def commit_lines(commit, paths):
    full = subprocess.run(["git", "rev-parse", commit], check=True, capture_output=True,
                          text=True).stdout.strip()
    lines = set()
    for path in paths:
        blame = subprocess.run(["git", "blame", "--porcelain", "HEAD", "--", path], check=True,
                               capture_output=True, text=True).stdout
        for entry in blame.splitlines():
            match = re.match(r"([0-9a-f]{40}) \d+ (\d+)", entry)
            if match and match.group(1) == full:
                lines.add((path, int(match.group(2))))
    return lines


def shuffled(lines, seed):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((str(seed) * 4096).encode())
        source_name = source.name
    try:
        result = subprocess.run(["shuf", "--random-source", source_name], input="\n".join(lines),
                                check=True, capture_output=True, text=True)
    finally:
        os.unlink(source_name)
    return result.stdout.splitlines()


def mutate(text, start):
    code = text.split("//")[0]
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        position = code.find(old)
        if position < 0:
            continue
        if old == "!" and code[position:position + 2] == "!=":
            continue
        return text[:position] + new + text[position + len(old):]
    return None


TABLE_NOTE = ("# deliberate test bugs: each row is applied to a copy of the tree under "
              "build/mutants and never to the product RTL\n")


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, fieldnames=TABLE_FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(arguments):
    rows = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in rows}
    paths = arguments.files.split(",") if arguments.files else None
    if paths and any(unit_test(path) is None for path in paths):
        print("a file without a unit test was given")
        return 1
    lines = commit_lines(arguments.commit, paths or rtl_files()) if arguments.commit else None
    pool = [c for c in candidates(paths, lines) if (c[0], str(c[1])) not in taken]
    wanted = {"control": arguments.count // 2, "data": arguments.count - arguments.count // 2}
    keys = [f"{path}:{number}" for path, number, _, _ in pool]
    order = shuffled(keys, arguments.seed)
    by_key = {f"{path}:{number}": (path, number, kind, text) for path, number, kind, text in pool}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for key in order:
        path, number, kind, text = by_key[key]
        if wanted[kind] == 0:
            continue
        new = mutate(text, next_id)
        if new is None:
            continue
        rows.append({"id": str(next_id), "file": path, "line": str(number), "class": kind,
                     "old": text.strip(), "new": new.strip(), "test": unit_test(path)})
        wanted[kind] -= 1
        next_id += 1
        if not any(wanted.values()):
            break
    write_table(arguments.table, rows)
    print(f"{len(rows)} rows in {arguments.table}")
    if any(wanted.values()):
        print(f"too few candidate lines: {wanted['control']} control and {wanted['data']} data "
              f"faults not drawn")
        return 1
    return 0


# the tracked files a unit bench reads, besides its own folder
COPY_PATHS = ["Makefile", "include", "rtl", "dv/checkers"]


def session_seconds(session):
    ticks = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        # session, then own and reaped children's user and system ticks
        if int(fields[3]) == session:
            ticks += sum(int(value) for value in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


# The limit is on the CPU time of the mutant's own processes, which a hang raises and the load
# of the machine does not. The wall limit only catches a process that stops using the CPU.
def run_limited(command, log_path, environment, cpu_limit, wall_limit):
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment)
    timed_out = False
    seconds = 0.0
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if not timed_out:
            seconds = session_seconds(process.pid)
            if seconds > cpu_limit or time.monotonic() - start > wall_limit:
                timed_out = True
                os.killpg(process.pid, signal.SIGKILL)
        time.sleep(1)
    process.returncode = os.waitstatus_to_exitcode(status)
    return timed_out, process.returncode, max(seconds, usage.ru_utime + usage.ru_stime)


def bench_folder(test):
    return os.path.join("dv", "unit", test.removeprefix("unit-").replace("-", "_"))


def run_one(row, root, cpu_limit, wall_limit):
    work = os.path.join(root, "build", "mutants", f"m{int(row['id']):02d}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    paths = COPY_PATHS + [bench_folder(row["test"])]
    archive = subprocess.run(["git", "archive", "HEAD", "--"] + paths, check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line-gone", 0.0, ""
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)

    # The flags of a calling make would put the bench under its job server, or keep a failed
    # bench building the rest with -k, so they are dropped.
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["BUILD_JOBS"] = "1"
    environment.setdefault("CCACHE_DIR", os.path.join(root, "build", "ccache"))
    log_path = os.path.join(work, "mutant.log")
    timed_out, returncode, seconds = run_limited(["make", "-C", work, row["test"]], log_path,
                                                 environment, cpu_limit, wall_limit)
    if timed_out:
        return "timeout", seconds, ""
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    summary = re.findall(r"^(?:\w+: )?(\d+) passed, (\d+) failed", log, re.M)
    # a target can pass one bench before it builds the one with the mutated file, so any
    # compiler or Verilator error makes a build error whatever ran before it
    compile_error = re.search(r"^%Error: Exiting due to|^\S+:\d+:\d+: (?:fatal )?error:|build failed",
                              log, re.M)
    if compile_error:
        return "build-error", seconds, log[-400:]
    if "Assertion failed" in log or "watchdog" in log.lower() or any(int(f) > 0 for _, f in summary):
        return "killed", seconds, ""
    if returncode != 0 and not summary:
        return "build-error", seconds, log[-400:]
    if returncode == 0:
        return "survived", seconds, ""
    return "killed", seconds, ""


def run(arguments):
    rows = read_table(arguments.table)
    if arguments.tests:
        rows = [row for row in rows if row["test"] in arguments.tests.split(",")]
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids.split(",")]
    root = os.getcwd()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_one, row, root, arguments.cpu_limit, arguments.wall_limit)
                   for row in rows]
        for row, future in zip(rows, futures):
            outcome, seconds, detail = future.result()
            results.append((row, outcome))
            print(f"mutant {row['id']:>2} {row['test']:<16} {outcome:<11} {seconds:6.1f} s CPU "
                  f"{row['file']}:{row['line']}", flush=True)
            if detail:
                print(detail)
    waived = {row["id"]: row["reason"] for row in read_table(arguments.waivers)}
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    killed = sum(1 for _, outcome in results if outcome == "killed")
    excused = [row["id"] for row, outcome in results if outcome == "survived" and row["id"] in waived]
    for mutant in excused:
        print(f"mutant {mutant:>2} waived: {waived[mutant]}")
    others = len(results) - killed - len(excused)
    print(f"{len(excused)} waived")
    print(f"mutants: {killed} passed, {others} failed")
    return 0 if others == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--commit", default="")
    draw_parser.add_argument("--files", default="")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--tests", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--cpu-limit", type=int, default=600)
    run_parser.add_argument("--wall-limit", type=int, default=3600)
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count()))
    run_parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        return draw(arguments)
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())

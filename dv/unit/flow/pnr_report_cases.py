#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
FIXTURES = Path(__file__).resolve().parent / "fixtures"
REPORT = ROOT / "scripts" / "pnr_report.py"

FILES = {
    "summary": "signoff_timing.txt",
    "drc": "reports/asap7/{block}/base/5_route_drc.rpt",
    "route": "logs/asap7/{block}/base/5_2_route.log",
    "report": "logs/asap7/{block}/base/6_report.log",
    "sdc": "results/asap7/{block}/base/6_final.sdc",
}

BMU = "pg_bmu_project"
BMU_FLOP = "capture_ontime_s1[0]$_DFFE_PP_/CLK"
BMU_OTHER_FLOP = "proj_s3[144]$_DFFE_PP_/CLK"
DRC_ENTRY = ("  violation type: Metal Spacing\n"
             "    srcs: net:{net} net:{net}_n \n"
             "    bbox = ( 10.476, 4.32 ) - ( 10.512, 4.356 ) on Layer M2\n")


def missing(*keys):
    return [f"signoff_timing.txt: missing field '{key}'" for key in keys]


def timing_fields(corners, checks, fields):
    return [f"{corner} {check}_{field}" for corner in corners for check in checks for field in fields]


# Each case is a name, a block, its edits and the notes that the report must
# print for the block, none for a pass. An edit is a file, a pattern and its
# replacement, or a file and None to remove the file.
CASES = [
    ("pass", BMU, [], []),

    ("no recovery and removal section", BMU,
     [("summary", r"^(WC|BC) (recovery|removal)_\w+ .*\n", "")],
     missing(*timing_fields(("WC", "BC"), ("recovery", "removal"), ("wns", "tns", "endpoints")))),

    ("negative WC setup", BMU,
     [("summary", r"^WC setup_wns .*$", "WC setup_wns -12.4"),
      ("summary", r"^WC setup_tns .*$", "WC setup_tns -87.0")],
     ["WC setup slack -12.4 ps"]),

    ("negative BC hold", BMU,
     [("summary", r"^BC hold_wns .*$", "BC hold_wns -3.2"),
      ("summary", r"^BC hold_tns .*$", "BC hold_tns -9.6")],
     ["BC hold slack -3.2 ps"]),

    ("no reference latency", BMU,
     [("summary", r"^WC reference_latency_(min|max) .*\n", "")],
     missing("WC reference_latency_min", "WC reference_latency_max")),

    ("port delays from another pin", BMU,
     [("sdc", re.escape(f"-reference_pin [get_pins {{{BMU_FLOP}}}]"),
       f"-reference_pin [get_pins {{{BMU_OTHER_FLOP}}}]")],
     [f"6_final.sdc: port delays taken from {BMU_OTHER_FLOP}, not from the reference flop "
      f"{BMU_FLOP} of the summary"]),

    ("setup budgets do not compose", BMU,
     [("sdc", r"^set_input_delay 833\.0000 (.*) \[get_ports \{fresh_valid\}\]$",
       r"set_input_delay 700.0000 \1 [get_ports {fresh_valid}]")],
     ["6_final.sdc: input and output max 700 + 833 ps below the period, no margin left between blocks"]),

    ("hold budgets do not compose", BMU,
     [("sdc", r"^set_output_delay -20\.0000 (.*) \[get_ports \{proj_s3\[0\]\}\]$",
       r"set_output_delay 0.0000 \1 [get_ports {proj_s3[0]}]")],
     ["6_final.sdc: input and output min 20 + 0 ps above zero, no hold margin left between blocks"]),

    ("input without a drive", BMU,
     [("sdc", r"^set_driving_cell .* \[get_ports \{fresh_valid\}\]\n", "")],
     ["6_final.sdc: 1 inputs without a driving cell"]),

    ("output without a load", BMU,
     [("sdc", r"^set_load .* \[get_ports \{proj_s3\[0\]\}\]\n", "")],
     ["6_final.sdc: 1 outputs without a load"]),

    ("router DRC violations", BMU,
     [("route", r"Number of violations = 0\.\n(?=\[INFO DRT-0198\])", "Number of violations = 2.\n"),
      ("drc", r"\A", DRC_ENTRY.format(net="_0412_") + DRC_ENTRY.format(net="_1187_"))],
     ["2 DRC violations"]),

    ("unparsed report line", BMU,
     [("summary", r"^BC setup_wns (.*)$", r"BC setup_wns \1 ps")],
     ["signoff_timing.txt:19: unparsed line 'BC setup_wns 560.0 ps'", *missing("BC setup_wns")]),

    ("unrouted nets", BMU,
     [("summary", r"^unrouted_nets 0$", "unrouted_nets 3")],
     ["3 unrouted nets"]),

    ("DRC report against the router log", BMU,
     [("drc", r"\A", DRC_ENTRY.format(net="_0412_"))],
     ["5_route_drc.rpt: 1 violations listed, 0 in the log", "1 DRC violations"]),

    ("no final router count", BMU,
     [("route", r"^.*DRT-0199.*\n", "")],
     ["5_2_route.log: no final violation count"]),

    ("asynchronous pins not checked", BMU,
     [("summary", r"^async_pins 0$", "async_pins 6")],
     [f"{corner} {check} checked at 0 of 6 asynchronous pins"
      for corner in ("WC", "BC") for check in ("recovery", "removal")]),

    ("error in the final report step", BMU,
     [("report", r"(?=^Elapsed time)", "[ERROR RCX-0000] extraction stopped\n")],
     ["6_report.log: error in the final report step"]),

    ("reference latency none", BMU,
     [("summary", r"^WC reference_latency_(min|max) .*$", r"WC reference_latency_\1 none")],
     ["no WC reference latency min", "no WC reference latency max"]),

    ("field given twice", BMU,
     [("summary", r"^(WC setup_wns .*)$", r"WC setup_wns -50.0\n\1")],
     ["signoff_timing.txt:16: field 'WC setup_wns' given again"]),

    ("negative total slack beside a positive worst slack", BMU,
     [("summary", r"^WC setup_tns .*$", "WC setup_tns -120.0")],
     ["WC setup total negative slack -120.0 ps"]),

    ("asynchronous pins with no slack", BMU,
     [("summary", r"^async_pins 0$", "async_pins 6"),
      ("summary", r"^(WC|BC) (recovery|removal)_endpoints 0$", r"\1 \2_endpoints 6")],
     [f"{corner} {check} checked at endpoints with no slack"
      for corner in ("WC", "BC") for check in ("recovery", "removal")]),

    ("port delay on the falling edge", BMU,
     [("sdc", r"^set_input_delay 833\.0000 -clock \[get_clocks \{clk\}\] (.*) \[get_ports \{fresh_valid\}\]$",
       r"set_input_delay 833.0000 -clock [get_clocks {clk}] -clock_fall \1 [get_ports {fresh_valid}]")],
     ["6_final.sdc: unexpected line 'set_input_delay 833.0000 -clock [get_clocks {clk}] -clock_fall -max "
      f"-add_delay -reference_pin [get_pins {{{BMU_FLOP}}}] [get_ports {{fresh_valid}}]'",
      "6_final.sdc: set_input_delay -max on 3 of 4 ports"]),

    ("uncertainty with no value", BMU,
     [("sdc", r"^(set_clock_uncertainty -hold .*)$", r"set_clock_uncertainty\n\1")],
     ["6_final.sdc: unexpected line 'set_clock_uncertainty'"]),

    ("missing DRC report", BMU,
     [("drc", None, None)],
     [f"not finished, last step 6_report, missing {{build}}/{BMU}/" + FILES["drc"].format(block=BMU)]),
]


def apply_edit(root, block, key, pattern, replacement):
    path = root / FILES[key].format(block=block)
    if pattern is None:
        path.unlink()
        return None
    text, count = re.subn(pattern, replacement, path.read_text(), flags=re.MULTILINE)
    if count == 0:
        return f"edit of {path.name} matched nothing"
    path.write_text(text)
    return None


def run_case(work, name, block, edits, expected):
    build = work / re.sub(r"\W+", "_", name)
    shutil.rmtree(build, ignore_errors=True)
    shutil.copytree(FIXTURES / block, build / block)
    for edit in edits:
        problem = apply_edit(build / block, block, *edit)
        if problem:
            return False, problem
    try:
        result = subprocess.run([sys.executable, str(REPORT), "--build", str(build), "--name", "flow", block],
                                capture_output=True, text=True, timeout=60)
    except subprocess.TimeoutExpired:
        return False, "report timed out"
    if result.stderr.strip():
        return False, f"report wrote to stderr: {result.stderr.strip().splitlines()[-1]}"

    lines = result.stdout.splitlines()
    notes = sorted(line[len(block) + 2:] for line in lines if line.startswith(f"{block}: "))
    rows = [line.split() for line in lines if line.split()[:1] == [block]]
    verdict = rows[0][-1] if len(rows) == 1 else "none"
    wanted = sorted(note.replace("{build}", str(build)) for note in expected)
    if not expected:
        wanted_verdict, wanted_code = "PASS", 0
    else:
        wanted_verdict = "UNFINISHED" if wanted[0].startswith("not finished") else "FAIL"
        wanted_code = 1
    if (result.returncode, verdict, notes) != (wanted_code, wanted_verdict, wanted):
        return False, (f"exit {result.returncode} {verdict} ({listing(notes)}), expected exit {wanted_code} "
                       f"{wanted_verdict} ({listing(wanted)})")
    return True, f"{verdict}, {listing(notes) if len(notes) < 3 else f'{len(notes)} notes, {notes[0]} and the like'}"


def listing(notes):
    return "; ".join(notes) or "no note"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path, default=Path("build/flow"))
    arguments = parser.parse_args()
    arguments.work.mkdir(parents=True, exist_ok=True)
    failed = 0
    for name, block, edits, expected in CASES:
        try:
            passed, detail = run_case(arguments.work.resolve(), name, block, edits, expected)
        except (OSError, ValueError, re.error) as problem:
            passed, detail = False, f"case did not run ({problem})"
        failed += not passed
        print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}", flush=True)
    print(f"{len(CASES) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

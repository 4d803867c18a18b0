#!/usr/bin/env python3
"""Print the layout result of each block from the flow's reports and logs.

A block passes when every net is routed, the router leaves no DRC violation,
setup, hold, recovery and removal slack are not negative at the WC and BC
corners, every asynchronous pin is checked, and the port budgets of its final
constraints compose with those of a neighbouring block and are taken from the
reference flop that the timing summary names. The clock latency of that flop
and the range over all registers are printed for the assembly of the blocks.
A missing report, a missing field or a line that cannot be parsed fails the
block.
"""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")

SUMMARY_PATTERNS = [
    (re.compile(r"^design (\S+)$"), "design", str),
    (re.compile(r"^period (\d+)$"), "period", int),
    (re.compile(r"^input_ports (\d+)$"), "input_ports", int),
    (re.compile(r"^output_ports (\d+)$"), "output_ports", int),
    (re.compile(r"^async_pins (\d+)$"), "async_pins", int),
    (re.compile(r"^reference_pin (\S+)$"), "reference_pin", str),
    (re.compile(r"^(WC|BC) ((?:setup|hold|recovery|removal)_(?:wns|tns)|(?:recovery|removal)_endpoints"
                r"|(?:reference|clock)_latency_(?:min|max)) (-?\d+(?:\.\d+)?)$"), None, float),
    (re.compile(r"^(WC|BC) ((?:recovery|removal)_wns|(?:reference|clock)_latency_(?:min|max)) none$"),
     None, None),
    (re.compile(r"^(input|output)_(max|min)_path (-?\d+(?:\.\d+)?) (\S+)$"), None, float),
    (re.compile(r"^(input|output)_(max|min)_path none$"), None, None),
    (re.compile(r"^routed_nets (\d+)$"), "routed_nets", int),
    (re.compile(r"^unrouted_nets (\d+)$"), "unrouted_nets", int),
    (re.compile(r"^cells (\d+)$"), "cells", int),
    (re.compile(r"^area (\d+(?:\.\d+)?)$"), "area", float),
]

REQUIRED = ["design", "period", "input_ports", "output_ports", "async_pins", "reference_pin",
            "routed_nets", "unrouted_nets", "cells", "area"] + [
    f"{corner} {check}_{field}" for corner in CORNERS
    for check in ("setup", "hold", "recovery", "removal") for field in ("wns", "tns")] + [
    f"{corner} {check}_endpoints" for corner in CORNERS for check in ("recovery", "removal")] + [
    f"{corner} {clock}_latency_{limit}" for corner in CORNERS
    for clock in ("reference", "clock") for limit in ("min", "max")] + [
    f"{kind}_{limit}_path" for kind in ("input", "output") for limit in ("max", "min")]

SDC_DELAYS = [
    ("set_input_delay", "-max"),
    ("set_input_delay", "-min"),
    ("set_output_delay", "-max"),
    ("set_output_delay", "-min"),
]


def parse_summary(path, errors):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for pattern, key, kind in SUMMARY_PATTERNS:
            match = pattern.match(line)
            if not match:
                continue
            if key is not None:
                name, value = key, kind(match.group(1))
            elif pattern.pattern.startswith("^(WC|BC)"):
                name = f"{match.group(1)} {match.group(2)}"
                value = kind(match.group(3)) if kind else None
            else:
                name = f"{match.group(1)}_{match.group(2)}_path"
                value = kind(match.group(3)) if kind else None
            if name in values:
                errors.append(f"{path.name}:{number}: field '{name}' given again")
            values[name] = value
            break
        else:
            errors.append(f"{path.name}:{number}: unparsed line '{line}'")
    for key in REQUIRED:
        if key not in values:
            errors.append(f"{path.name}: missing field '{key}'")
    return values


def drc_count(report, log, errors):
    # the router's own count after its last iteration, checked against the
    # violations written to its DRC report
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", log.read_text())
    if not counts:
        errors.append(f"{log.name}: no final violation count")
        return None
    logged = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", report.read_text(), re.MULTILINE))
    if listed != logged:
        errors.append(f"{report.name}: {listed} violations listed, {logged} in the log")
    return max(logged, listed)


def sdc_budgets(path, values, errors):
    # Every non-clock port carries both limits, a drive or a load, and budgets
    # that add up with a neighbour's across the period. Any other command in
    # the final constraints could loosen them, so it fails the block until
    # this check knows it.
    clock = {}
    delays = {}
    driven = set()
    loaded = set()
    references = set()
    for line in path.read_text().replace("\\\n", " ").splitlines():
        words = line.split()
        if not words or words[0].startswith("#") or words[0] in ("current_design", "set_propagated_clock"):
            continue
        ports = " ".join(re.findall(r"\[get_ports \{([^}]*)\}\]", line)).split()
        numbers = [float(word) for word in words if re.fullmatch(r"-?\d+(?:\.\d+)?", word)]
        if words[0] == "create_clock" and "-period" in words:
            clock["period"] = float(words[words.index("-period") + 1])
        elif (words[0] == "set_clock_uncertainty" and len(words) > 2 and words[1] in ("-setup", "-hold")
              and numbers):
            clock[words[1]] = float(words[2])
        elif (words[0] in ("set_input_delay", "set_output_delay") and ports
              and ("-max" in words) != ("-min" in words)
              and re.search(r"-clock \[get_clocks \{clk\}\]", line)
              and not any(word in words for word in ("-clock_fall", "-rise", "-fall"))):
            limit = "-max" if "-max" in words else "-min"
            delays.setdefault((words[0], limit), {}).update((port, numbers[0]) for port in ports)
            pins = re.findall(r"-reference_pin \[get_pins (?:\{([^}]*)\}|([^]\s]+))\]", line)
            references.add(" ".join(braced or bare for braced, bare in pins) or "none")
        elif words[0] == "set_driving_cell" and "-lib_cell" in words and ports:
            driven.update(ports)
        elif words[0] == "set_load" and ports and numbers and numbers[0] > 0:
            loaded.update(ports)
        elif words[0] == "set_false_path":
            start, _, end = line.partition(" -to ")
            sources = " ".join(re.findall(r"\{([^}]*)\}", start)).split()
            ends = " ".join(re.findall(r"\{([^}]*)\}", end)).split()
            if (sources != ["rst_n"] or "-through" in words or not ends
                    or not all(re.search(r"reset_meta_n|rst_sync_n|reset_port_ready", name) for name in ends)):
                errors.append(f"{path.name}: false path other than from rst_n to the synchronizer flops")
        else:
            errors.append(f"{path.name}: unexpected line '{line.strip()}'")

    for command, limit in SDC_DELAYS:
        kind = "input" if command == "set_input_delay" else "output"
        expected = values.get(f"{kind}_ports")
        found = len(delays.get((command, limit), ()))
        if expected is not None and found != expected:
            errors.append(f"{path.name}: {command} {limit} on {found} of {expected} ports")
    undriven = set(delays.get(("set_input_delay", "-max"), ())) - driven
    if undriven:
        errors.append(f"{path.name}: {len(undriven)} inputs without a driving cell")
    unloaded = set(delays.get(("set_output_delay", "-max"), ())) - loaded
    if unloaded:
        errors.append(f"{path.name}: {len(unloaded)} outputs without a load")
    # The latency in the summary is read at the flop that the signoff run finds
    # by the rule of the constraints, so it must be the one the budgets use.
    reference = values.get("reference_pin")
    if reference is not None and references != {reference}:
        found = ", ".join(sorted(references)) or "none"
        errors.append(f"{path.name}: port delays taken from {found}, not from the reference "
                      f"flop {reference} of the summary")
    if len(clock) != 3 or len(delays) != 4:
        errors.append(f"{path.name}: no clock period, uncertainty or port delays")
        return

    # the tightest port of each side
    input_max = min(delays[("set_input_delay", "-max")].values())
    output_max = min(delays[("set_output_delay", "-max")].values())
    input_min = max(delays[("set_input_delay", "-min")].values())
    output_min = max(delays[("set_output_delay", "-min")].values())
    # Each block also charges the uncertainty at its own ports, so budgets that
    # add up to the period leave the setup uncertainty, and minimum delays that
    # add up to zero leave the hold uncertainty, to the wire and skew between blocks.
    if input_max + output_max < clock["period"]:
        errors.append(f"{path.name}: input and output max {input_max:g} + {output_max:g} ps "
                      f"below the period, no margin left between blocks")
    if input_min + output_min > 0:
        errors.append(f"{path.name}: input and output min {input_min:g} + {output_min:g} ps "
                      f"above zero, no hold margin left between blocks")


def block_result(build, block):
    errors = []
    root = build / block
    files = {
        "summary": root / "signoff_timing.txt",
        "drc_report": root / "reports" / PLATFORM / block / "base" / "5_route_drc.rpt",
        "route_log": root / "logs" / PLATFORM / block / "base" / "5_2_route.log",
        "final_log": root / "logs" / PLATFORM / block / "base" / "6_report.log",
        "final_sdc": root / "results" / PLATFORM / block / "base" / "6_final.sdc",
    }
    if not root.is_dir():
        return {}, None, ["not run"]
    missing = [path for path in files.values() if not path.is_file()]
    if missing:
        # a flow that stopped or is still running, named by its last step
        steps = sorted((root / "logs" / PLATFORM / block / "base").glob("[0-9]_*.log"))
        step = steps[-1].name.split(".")[0] if steps else "none"
        return {}, None, [f"not finished, last step {step}, missing {missing[0]}"]

    values = parse_summary(files["summary"], errors)
    drc = drc_count(files["drc_report"], files["route_log"], errors)
    sdc_budgets(files["final_sdc"], values, errors)
    if re.search(r"^\[ERROR", files["final_log"].read_text(), re.MULTILINE):
        errors.append(f"{files['final_log'].name}: error in the final report step")

    # pass criteria
    if values.get("unrouted_nets", 0) > 0:
        errors.append(f"{values['unrouted_nets']} unrouted nets")
    if values.get("routed_nets") == 0:
        errors.append("no routed net")
    if values.get("reference_pin") == "none":
        errors.append("no reference flop for the port budgets")
    if drc:
        errors.append(f"{drc} DRC violations")
    for corner in CORNERS:
        for field in ("setup_wns", "hold_wns"):
            slack = values.get(f"{corner} {field}")
            if slack is not None and slack < 0:
                errors.append(f"{corner} {field.split('_')[0]} slack {slack:.1f} ps")
        for check in ("setup", "hold", "recovery", "removal"):
            total = values.get(f"{corner} {check}_tns")
            worst = values.get(f"{corner} {check}_wns")
            if total is not None and total < 0 and (worst is None or worst >= 0):
                errors.append(f"{corner} {check} total negative slack {total:.1f} ps")
        for clock in ("reference", "clock"):
            for limit in ("min", "max"):
                key = f"{corner} {clock}_latency_{limit}"
                if key in values and values[key] is None and values.get("reference_pin") != "none":
                    errors.append(f"no {corner} {clock} latency {limit}")
        for check in ("recovery", "removal"):
            slack = values.get(f"{corner} {check}_wns")
            if slack is not None and slack < 0:
                errors.append(f"{corner} {check} slack {slack:.1f} ps")
            if (f"{corner} {check}_wns" in values and slack is None
                    and values.get(f"{corner} {check}_endpoints", 0) > 0):
                errors.append(f"{corner} {check} checked at endpoints with no slack")
            checked = values.get(f"{corner} {check}_endpoints")
            if checked is not None and checked < values.get("async_pins", 0):
                errors.append(f"{corner} {check} checked at {checked:.0f} of "
                              f"{values['async_pins']} asynchronous pins")
    for kind in ("input", "output"):
        if values.get(f"{kind}_ports", 0) == 0:
            continue
        for limit in ("max", "min"):
            key = f"{kind}_{limit}_path"
            if key in values and values[key] is None:
                errors.append(f"no {limit} {kind} delay path")
    return values, drc, errors


def number(value, form):
    return "-" if value is None else format(value, form)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=Path, default=Path("build/pnr-coherent"))
    parser.add_argument("--name", help="build name, by default from the --build folder")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()
    name = args.name or args.build.resolve().name.removeprefix("pnr-")

    header = ("block", "cells", "area um2", "routed/unrouted", "DRC", "WC WNS/TNS", "WC hold",
              "BC WNS/TNS", "BC hold", "async", "WC rec/rem", "BC rec/rem", "reference pin",
              "WC ref min/max", "WC clk min/max", "BC ref min/max", "BC clk min/max", "result")
    rows = []
    notes = []
    failed = 0
    for block in args.blocks:
        values, drc, errors = block_result(args.build, block)
        result = "PASS" if not errors else "FAIL" if values else "UNFINISHED"
        failed += bool(errors)
        rows.append((
            block,
            number(values.get("cells"), "d"),
            number(values.get("area"), ".1f"),
            f"{number(values.get('routed_nets'), 'd')}/{number(values.get('unrouted_nets'), 'd')}",
            number(drc, "d"),
            f"{number(values.get('WC setup_wns'), '.1f')}/{number(values.get('WC setup_tns'), '.1f')}",
            number(values.get("WC hold_wns"), ".1f"),
            f"{number(values.get('BC setup_wns'), '.1f')}/{number(values.get('BC setup_tns'), '.1f')}",
            number(values.get("BC hold_wns"), ".1f"),
            number(values.get("async_pins"), "d"),
            f"{number(values.get('WC recovery_wns'), '.1f')}/{number(values.get('WC removal_wns'), '.1f')}",
            f"{number(values.get('BC recovery_wns'), '.1f')}/{number(values.get('BC removal_wns'), '.1f')}",
            values.get("reference_pin", "-"),
            *(f"{number(values.get(f'{corner} {clock}_latency_min'), '.1f')}/"
              f"{number(values.get(f'{corner} {clock}_latency_max'), '.1f')}"
              for corner in CORNERS for clock in ("reference", "clock")),
            result,
        ))
        notes.extend(f"{block}: {error}" for error in errors)

    print(f"layout of the {name} build")
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for note in notes:
        print(note)
    print(f"{len(rows) - failed} of {len(rows)} blocks of the {name} build pass (slack and clock "
          f"latency in ps)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

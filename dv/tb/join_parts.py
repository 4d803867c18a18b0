#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

VERDICT = re.compile(r"^(PASS|FAIL) ")
SUMMARY = re.compile(r"^[0-9]+ passed, [0-9]+ failed$")


class JoinFailure(Exception):
    pass


def mode_change(texts):
    neighbours = [c for c in range(12) if c != 6]
    written = re.findall(r"^  shared run of (\d+) cycles written for (\d+) solo runs$", texts[0], re.M)
    if len(written) != 1 or int(written[0][1]) != len(neighbours):
        raise JoinFailure("part 1 did not write the shared run of the eleven neighbours")
    line = re.compile(r"^  channel (\d+): (\d+) beats, (\d+) differ from its solo run$", re.M)
    compared = {}
    for number, text in enumerate(texts, 1):
        for channel, beats, wrong in line.findall(text):
            compared.setdefault(int(channel), []).append((number, int(beats), int(wrong)))
    print(f"  shared run of {written[0][0]} cycles, {sum(len(v) for v in compared.values())} solo comparisons "
          f"over {len(texts)} parts")
    for channel in sorted(set(compared) | set(neighbours)):
        runs = compared.get(channel, [])
        if channel not in neighbours:
            raise JoinFailure(f"channel {channel} is not a neighbour but was compared")
        if len(runs) != 1:
            raise JoinFailure(f"channel {channel} compared with its solo run {len(runs)} times")
        if runs[0][0] == 1:
            raise JoinFailure(f"channel {channel} compared in part 1")
        if runs[0][2] != 0:
            raise JoinFailure(f"channel {channel} differs from its solo run")


def noise_only_3rc(texts):
    channels = 12
    least = 200000
    line = re.compile(r"^  channel +(\d+), noise amplitude +\d+: (\d+) jobs, STATUS reads in states 0/3/1/2: "
                      r"\d+/\d+/\d+/(\d+), first read in tracking at job (-?\d+), first lock event by job (-?\d+), "
                      r"LOCK_COUNT (\d+), LOSS_COUNT \d+, FALSE_COUNT \d+$", re.M)
    seeds = re.compile(r"^  (\d+) symbols a channel, noise seeds (\d+) to (\d+)$", re.M)
    jobs = {c: 0 for c in range(channels)}
    reported = set()
    first_seeds = []
    for number, text in enumerate(texts, 1):
        found = seeds.findall(text)
        if len(found) != 1:
            raise JoinFailure(f"part {number} does not give its noise seeds")
        first_seeds.append(int(found[0][1]))
        seen = []
        for channel, count, tracking_reads, first_tracking, first_lock, locks in line.findall(text):
            channel = int(channel)
            seen.append(channel)
            jobs[channel] = jobs.get(channel, 0) + int(count)
            if int(tracking_reads) or int(first_tracking) >= 0 or int(first_lock) >= 0 or int(locks):
                reported.add(channel)
        if sorted(seen) != list(range(channels)):
            raise JoinFailure(f"part {number} reports channels {' '.join(map(str, seen)) or 'none'}")
    total = sum(jobs.values())
    print(f"  {total} jobs on noise in all over {len(texts)} parts, fewest on a channel {min(jobs.values())}, "
          f"{len(reported)} of {channels} channels reported tracking")
    if len(set(first_seeds)) != len(first_seeds):
        raise JoinFailure("two parts ran the same noise")
    short = [str(c) for c in range(channels) if jobs[c] < least]
    if short:
        raise JoinFailure(f"channels {' '.join(short)} ran fewer than {least} jobs on noise")
    if reported:
        raise JoinFailure("a noise channel reported tracking")


RULES = {
    "mode_change": (4, mode_change),
    "noise_only_3rc": (4, noise_only_3rc),
}


def join(name, logs):
    build, _, test = name.partition(".")
    if build not in ("coherent", "noncoherent") or test not in RULES:
        raise JoinFailure(f"no join rule for {name}")
    parts, rule = RULES[test]
    texts = []
    problems = []
    for number, log in enumerate(logs, 1):
        print(f"== part {number} ==")
        try:
            text = Path(log).read_text()
        except (OSError, UnicodeDecodeError) as failure:
            print(f"  cannot read {log}: {failure}")
            problems.append(f"part {number} log unreadable")
            continue
        texts.append(text)
        for line in text.splitlines():
            # a part's own verdict is kept but marked, so the joined log has one verdict
            print(f"part {number}: {line}" if VERDICT.match(line) or SUMMARY.match(line) else line)
        verdicts = [line for line in text.splitlines() if VERDICT.match(line)]
        if verdicts != [f"PASS {name}"]:
            problems.append(f"part {number} did not pass")
    if len(logs) != parts:
        problems.append(f"{len(logs)} part logs, expected {parts}")
    if problems:
        raise JoinFailure(", ".join(problems))
    rule(texts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    try:
        join(args.name, args.logs)
    except JoinFailure as failure:
        print(f"FAIL {args.name} ({failure})")
        print("0 passed, 1 failed")
        return 0
    print(f"PASS {args.name}")
    print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

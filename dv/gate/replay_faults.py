#!/usr/bin/env python3
"""Replay faults on recording copies"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path


def flip(field, bit):
    return f"{int(field, 16) ^ (1 << bit):0{len(field)}x}"


def change_beat(lines, index, column, change):
    fields = lines[index + 1].split()
    fields[column] = change(fields[column])
    lines[index + 1] = " ".join(fields) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--replay", type=Path, required=True, help="replay executable")
    parser.add_argument("--record", type=Path, required=True, help="recording folder")
    parser.add_argument("--work", type=Path, required=True, help="folder for the copies")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per replay")
    args = parser.parse_args()

    # Read the recording and check its length
    beats_text = (args.record / "beats.hex").read_text().splitlines(keepends=True)
    info_text = (args.record / "info.txt").read_text()
    beats = len(beats_text) - 1
    blocks = sum(1 for line in beats_text[1:] if line.split()[2] == "1")
    cycles = len((args.record / "inputs.hex").read_text().splitlines()) - 1
    recorded = int(re.search(r"^cycles (\d+)$", info_text, re.M).group(1))
    if beats < 2 or cycles != recorded:
        sys.exit(f"FAIL gate-replay-selftest: {args.record} holds {beats} beats and {cycles} of "
                 f"{recorded} cycles")

    # Pick the middle beat, or the nearest one before it with TLAST low
    middle = beats // 2
    while beats_text[middle + 1].split()[2] != "0":
        middle -= 1

    # Replay an edited copy of the recording the way gate-replay-rtl runs it
    def run(name, edit_beats=None, edit_info=None, plusargs=()):
        copy = args.work / name
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(args.record, copy)
        if edit_beats:
            lines = list(beats_text)
            edit_beats(lines)
            (copy / "beats.hex").write_text("".join(lines))
        if edit_info:
            (copy / "info.txt").write_text(edit_info(info_text))
        command = [str(args.replay), "+verilator+rand+reset+2", "+verilator+seed+1",
                   f"+record={copy}", *plusargs]
        try:
            result = subprocess.run(command, capture_output=True, text=True,
                                    timeout=args.timeout)
            output = result.stdout + result.stderr
        except subprocess.TimeoutExpired:
            output = f"timed out after {args.timeout} s\n"
        (copy / "run.log").write_text(output)
        verdicts = [line for line in output.splitlines() if line.startswith("GATE REPLAY:")]
        return verdicts[-1] if verdicts else "no verdict", output

    # Replay a clean copy and find the cycle at which half the beats are in
    print(f"== {args.record}: {cycles} cycles, {beats} beats in {blocks} blocks", flush=True)
    verdict, output = run("clean", plusargs=("+progress=100",))
    half = None
    for match in re.finditer(r"^cycle (\d+) of \d+: (\d+) beats", output, re.M):
        if half is None and int(match.group(2)) >= beats // 2:
            half = int(match.group(1))
    print(f"clean copy: {verdict}", flush=True)
    if verdict != "GATE REPLAY: PASS" or half is None:
        sys.exit("FAIL gate-replay-selftest: the clean copy does not pass")

    # List each fault with the verdict it must give
    block_reason = r"(, \d+ blocks, \d+ expected)?\)$"
    faults = [
        ("tdata", f"TDATA bit 0 of beat {middle} inverted",
         dict(edit_beats=lambda lines: change_beat(lines, middle, 0, lambda field: flip(field, 0))),
         r"GATE REPLAY: FAIL \(1 beats differ\)$"),
        ("tuser", f"TUSER bit 0 of beat {middle} inverted",
         dict(edit_beats=lambda lines: change_beat(lines, middle, 1, lambda field: flip(field, 0))),
         r"GATE REPLAY: FAIL \(1 beats differ\)$"),
        ("tlast", f"TLAST of beat {middle} set",
         dict(edit_beats=lambda lines: change_beat(lines, middle, 2, lambda field: "1")),
         rf"GATE REPLAY: FAIL \(1 beats differ, {blocks} blocks, {blocks + 1} expected\)$"),
        ("removed", f"beat {middle} removed",
         dict(edit_beats=lambda lines: lines.pop(middle + 1)),
         r"GATE REPLAY: FAIL \(\d+ beats differ, 1 extra beats" + block_reason),
        ("added", f"beat {middle} written twice",
         dict(edit_beats=lambda lines: lines.insert(middle + 1, lines[middle + 1])),
         r"GATE REPLAY: FAIL \(\d+ beats differ, 1 beats missing" + block_reason),
        ("cycles", f"info.txt claims {cycles + 1} cycles",
         dict(edit_info=lambda text: re.sub(r"^cycles \d+$", f"cycles {cycles + 1}", text,
                                            flags=re.M)),
         rf"GATE REPLAY: FAIL \({cycles} input cycles read, {cycles + 1} recorded\)$"),
        ("watchdog", f"+max_cycles={half}",
         dict(plusargs=(f"+max_cycles={half}",)),
         rf"GATE REPLAY: FAIL \(watchdog at cycle {half}, \d+ beats missing" + block_reason),
    ]

    # Replay each fault on its own copy, which must fail for its own reason
    failed = 0
    for name, fault, edits, expected in faults:
        verdict, _ = run(name, **edits)
        good = re.match(expected, verdict) is not None
        failed += not good
        print(f"{'ok  ' if good else 'BAD '} {fault}: {verdict}", flush=True)

    # Give the verdict of the self-test
    if failed:
        sys.exit(f"FAIL gate-replay-selftest: {failed} of {len(faults)} faults not caught as "
                 f"expected, logs in {args.work}")
    print(f"gate-replay-selftest: all {len(faults)} faults fail as expected")


if __name__ == "__main__":
    main()

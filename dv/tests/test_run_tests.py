#!/usr/bin/env python3
"""Known-issue matching of run_tests.py on scripted testbench runs."""

import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))

SIGNATURE = (
    r"error/^1 first data tones checked against the QR store, expected 2$/ "
    r"error/^1 packets completed in the model, the test plans 2$/ "
    r"log/^model: packet tag 0 ends at set \d+, cause 2$/ "
    r"log/^cover: restart in phase PHASE_TRAINING$/ "
    r"log/^model: packet tag 1 ends at set \d+, cause 0$/ "
    r"log/^QR deadline: tag 1 data-pass QR done \d+ cycles before its first data tone$/ "
    r"log/^scoreboard: 2 packets, 7 blocks \(4 header\), \d+ beats compared, 0 mismatches, 0 dropped$/"
)

HEAD = """[0] test qr_deadline seed 7343 build MAX_STREAMS 4 BW40_EN 1
[67072500] model: packet tag 0 ends at set 2680, cause 2
[67072500] cover: restart in phase PHASE_TRAINING
[176847500] model: packet tag 1 ends at set 7071, cause 0
"""
QR_ERROR = "[189335000] ERROR 1 first data tones checked against the QR store, expected 2\n"
QR_LINE = "[189335000] QR deadline: tag 1 data-pass QR done 92 cycles before its first data tone\n"
COUNT_ERROR = "[189365000] ERROR 1 packets completed in the model, the test plans 2\n"
SCOREBOARD = ("[189365000] scoreboard: 2 packets, 7 blocks (4 header), 1728 beats compared, "
              "{} mismatches, 0 dropped\n")
STOP = """[189365000] %Fatal: oui_tb_top.sv:220: Assertion failed in oui_tb_top.unnamedblk1: test failed
%Error: dv/tb/oui_tb_top.sv:220: Verilog $stop
Aborting...
"""
MISMATCH = ("[170000000] ERROR seed 7343 packet 1 data 0 tone 12 stream 2: data at cycle 68000\n"
            "    expected 01 02 03 04 05 06\n    actual   01 02 03 04 05 07\n")
LATE_QR = ("[160000000] %Error: dv/tb/oui_probe_if.sv:277: Assertion failed in "
           "oui_tb_top.probe.a_qr_before_data: first data tone of tag 1 left the FFT before its "
           "data-pass QR was complete\n"
           "[189335000] ERROR tag 1: data-pass QR done at cycle 64012, first data tone at cycle 64010\n")


def verdict(errors):
    return ("TEST qr_deadline SEED 7343: FAIL ({} errors) first: 1 first data tones checked "
            "against the QR store, expected 2\n".format(errors))


# scripted runs: log text, how the run ends, its report and why it is not known
CASES = {
    "signature": (HEAD + QR_ERROR + QR_LINE + COUNT_ERROR + SCOREBOARD.format(0) + verdict(2)
                  + STOP, "exit 1", "KNOWN", ""),
    "llr_mismatch": (HEAD + MISMATCH + QR_ERROR + QR_LINE + COUNT_ERROR + SCOREBOARD.format(1)
                     + verdict(3) + STOP, "exit 1", "FAIL",
                     "an error outside the signature: seed 7343 packet 1"),
    "qr_late": (HEAD + LATE_QR + QR_ERROR + COUNT_ERROR + SCOREBOARD.format(0) + verdict(3)
                + STOP, "exit 1", "FAIL", "an error outside the signature: tag 1: data-pass"),
    "qr_assert": (HEAD + LATE_QR.splitlines(True)[0] + QR_ERROR + QR_LINE + COUNT_ERROR
                  + SCOREBOARD.format(0) + verdict(2) + STOP, "exit 1", "FAIL",
                  "an error outside the signature: [160000000] %Error"),
    "cause_3": (HEAD.replace("cause 2", "cause 3") + QR_ERROR + QR_LINE + COUNT_ERROR
                + SCOREBOARD.format(0) + verdict(2) + STOP, "exit 1", "FAIL",
                "the log does not show log/^model: packet tag 0"),
    "one_error": (HEAD + QR_ERROR + QR_LINE + SCOREBOARD.format(0) + verdict(1) + STOP,
                  "exit 1", "FAIL", "no error matches error/^1 packets completed"),
    "unprinted": (HEAD + QR_ERROR + QR_LINE + COUNT_ERROR + SCOREBOARD.format(0) + verdict(45)
                  + STOP, "exit 1", "FAIL", "the log prints 2 of its 45 errors"),
    "hang": (HEAD, "hang", "FAIL", "the run timed out"),
    "crash": (HEAD + QR_ERROR, "crash", "FAIL", "the run left no single verdict line"),
    "crash_at_end": (HEAD + QR_ERROR + QR_LINE + COUNT_ERROR + SCOREBOARD.format(0) + verdict(2),
                     "crash", "FAIL", "exit code -11"),
    "passes": (HEAD.replace("cause 2", "cause 0") + "TEST qr_deadline SEED 7343: PASS\n",
               "exit 0", "PASS", ""),
}

BENCH = """#!/usr/bin/env python3
import os, signal, sys, time
case = [a[6:] for a in sys.argv if a.startswith("+case=")][0]
folder = os.path.dirname(os.path.abspath(__file__))
with open(os.path.join(folder, case + ".txt")) as handle:
    sys.stdout.write(handle.read())
sys.stdout.flush()
end = open(os.path.join(folder, case + ".end")).read()
if end == "hang":
    time.sleep(60)
if end == "crash":
    os.kill(os.getpid(), signal.SIGSEGV)
sys.exit(int(end.split()[1]))
"""


def run_list(work, known_lines, names):
    """Run the scripted list against a known-issue file and return {run: status}."""
    known = os.path.join(work, "known.txt")
    with open(known, "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in known_lines))
    result = subprocess.run([sys.executable, os.path.join(HERE, "run_tests.py"),
                             "--list", os.path.join(work, "tests.txt"), "--known", known,
                             "--build", work, "--jobs", "2", "--timeout", "3",
                             "--only", "|".join(f"^{n}@" for n in names)],
                            capture_output=True, text=True, check=False)
    status = {}
    for match in re.finditer(r"^\[\d+/\d+\] (PASS|FAIL|KNOWN) +(\S+).*\n"
                             r"(?: +listed as a known issue, but (.*)\n)?", result.stdout, re.M):
        status[match.group(2)] = (match.group(1), match.group(3) or "")
    return status, result


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as work:
        # write the scripted testbench
        bench = os.path.join(work, "tb-default")
        os.makedirs(bench)
        with open(os.path.join(bench, "oui_tb"), "w", encoding="utf-8") as handle:
            handle.write(BENCH)
        os.chmod(os.path.join(bench, "oui_tb"), 0o755)
        with open(os.path.join(work, "tests.txt"), "w", encoding="utf-8") as handle:
            for name, (text, end, _, _) in CASES.items():
                with open(os.path.join(bench, name + ".txt"), "w", encoding="utf-8") as case:
                    case.write(text)
                with open(os.path.join(bench, name + ".end"), "w", encoding="utf-8") as case:
                    case.write(end)
                handle.write(f"{name} default +case={name}\n")
            handle.write("unlisted default +case=llr_mismatch\n")

        # match every case against the signature
        print("== runner: scripted runs against a known-issue signature", flush=True)
        names = list(CASES) + ["unlisted"]
        lines = [f"{name} {SIGNATURE} Pre-empted in its own training" for name in CASES]
        status, result = run_list(work, lines, names)
        for name in names:
            want, why = CASES[name][2:] if name in CASES else ("FAIL", "")
            got, got_why = status.get(f"{name}@default", ("none", ""))
            ok = got == want and got_why.startswith(why) and bool(got_why) == bool(why)
            print(f"{'PASS' if ok else 'FAIL'} runner: {name} reported {got}, expected {want}"
                  f"{', ' + got_why if got_why else ''}", flush=True)
            failures += not ok
        known_line = [l for l in result.stdout.splitlines() if "signature of known.txt" in l]
        print(f"{'PASS' if len(known_line) == 1 else 'FAIL'} runner: the known run names the "
              f"line it matched ({known_line[0].strip() if known_line else 'none'})", flush=True)
        failures += len(known_line) != 1
        if result.returncode != 1:
            print(f"FAIL runner: exit code {result.returncode} with unknown failures", flush=True)
            failures += 1

        # an empty list excuses nothing, and a known run alone passes the target
        status, result = run_list(work, ["# no known issue"], ["signature"])
        got = status.get("signature@default", ("none", ""))[0]
        ok = got == "FAIL" and result.returncode == 1
        print(f"{'PASS' if ok else 'FAIL'} runner: an empty list reports the run as {got}, "
              f"exit code {result.returncode}", flush=True)
        failures += not ok
        status, result = run_list(work, lines, ["signature"])
        ok = status.get("signature@default", ("none", ""))[0] == "KNOWN" and result.returncode == 0
        print(f"{'PASS' if ok else 'FAIL'} runner: a known run alone gives exit code "
              f"{result.returncode}", flush=True)
        failures += not ok

        # refuse a line without an error pattern or a reason
        for bad in ("signature log/cause 2/ No error pattern", f"signature {SIGNATURE}",
                    "signature error/(/ Bad expression"):
            status, result = run_list(work, [bad], ["signature"])
            ok = result.returncode == 1 and "cannot read the test list" in result.stdout
            print(f"{'PASS' if ok else 'FAIL'} runner: refuses '{bad[:40]}'", flush=True)
            failures += not ok

    print(f"{'FAIL' if failures else 'PASS'} test-runner: {failures} failures", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

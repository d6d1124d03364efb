#!/usr/bin/env python3
"""Runs a list of simulator tests in parallel and counts them."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

KNOWN_ROW = re.compile(r"#\s*known:\s*(?P<reason>.*?)\s*#\s*fails:\s*(?P<pattern>.+?)\s*$")
ERROR_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?%?(error|fatal)\b", re.I)


class ListError(Exception):
    pass


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, hash_mark, note = text.partition("#")
            words = name.split()
            known = None
            if "known:" in note:
                match = KNOWN_ROW.search(hash_mark + note)
                if not match:
                    raise ListError(f"{path}:{number}: a known row needs '# known: reason # fails: pattern'")
                try:
                    pattern = re.compile(match.group("pattern"))
                except re.error as error:
                    raise ListError(f"{path}:{number}: pattern does not compile: {error}")
                known = (match.group("reason"), pattern)
            tests.append((words[0], words[1:], known))
    return tests


def run_one(template, name, extra, seed, logdir, timeout, random_start):
    # the word random-start asks for the simulator's random register start values
    extra = [random_start if word == "random-start" else word for word in extra]
    cmd = (template + " " + " ".join(extra)).format(test=name, seed=seed)
    log = os.path.join(logdir, f"{name}.log")
    start = time.time()
    timed_out = False
    try:
        proc = subprocess.run(cmd, shell=True, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout)
        output = proc.stdout.decode(errors="replace")
        code = proc.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
        timed_out = True
    with open(log, "w") as handle:
        handle.write(f"$ {cmd}\n{output}")
    return name, code, timed_out, output, time.time() - start, log


# A row "name # known: reason # fails: pattern" excuses one failure. The test is
# KNOWN only when it ran to its end with exit status 0, printed no PASSED and no
# error line, and every FAILED line's text matches the pattern in full. The
# closing line "TEST name ENDED: n checks failed" must agree with the FAILED
# lines, so a testbench that stops at its first failure can have no known row.
def judge(name, code, timed_out, output, known):
    prefix = f"TEST {re.escape(name)}"
    passed_line = re.search(rf"^{prefix} PASSED\s*$", output, re.M)
    failed_lines = re.findall(rf"^{prefix} FAILED(?::\s?(.*?))?\s*$", output, re.M)
    ended = re.findall(rf"^{prefix} ENDED: (\d+) checks? failed\s*$", output, re.M)
    error_lines = [line for line in output.splitlines() if ERROR_LINE.match(line)]

    if code == 0 and passed_line and not failed_lines:
        return "PASS", ""
    if timed_out:
        reason = "wall-clock limit reached"
    elif failed_lines:
        reason = f"FAILED: {failed_lines[0]}"
        if len(failed_lines) > 1:
            reason += f" (and {len(failed_lines) - 1} more FAILED lines)"
    elif code != 0:
        reason = f"exit code {code}"
    else:
        reason = "no PASSED line"
    if known is None:
        return "FAIL", reason

    _, pattern = known
    others = [text for text in failed_lines if not pattern.fullmatch(text)]
    if timed_out:
        return "FAIL", f"{reason}, not the known failure"
    if others:
        return "FAIL", f"FAILED: {others[0]} ({len(others)} FAILED lines besides the known failure)"
    if not failed_lines:
        return "FAIL", f"{reason}, not the known failure"
    if error_lines:
        return "FAIL", f"error line besides the known failure: {error_lines[0].strip()}"
    if passed_line:
        return "FAIL", "PASSED and FAILED lines both printed"
    if code != 0:
        return "FAIL", f"known failure with exit code {code}"
    if len(ended) != 1:
        return "FAIL", "known failure without the testbench's closing line"
    if int(ended[0]) != len(failed_lines):
        return "FAIL", f"closing line counts {ended[0]} failed checks, {len(failed_lines)} FAILED lines seen"
    return "KNOWN", reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", required=True)
    parser.add_argument("--cmd", required=True, help="command with {test} and {seed}")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--logdir", required=True)
    parser.add_argument("--label", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--random-start", default="", help="options for a random start state")
    args = parser.parse_args()

    os.makedirs(args.logdir, exist_ok=True)
    tests = []
    try:
        for path in args.list:
            tests.extend(read_list(path))
    except ListError as error:
        print(f"{args.label} list error: {error}")
        return 2
    known = {name: note for name, _, note in tests if note}

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, args.cmd, name, extra, args.seed, args.logdir, args.timeout,
                            args.random_start)
                for name, extra, _ in tests]
        for job in concurrent.futures.as_completed(jobs):
            results.append(job.result())

    passed = failed = waived = stale = 0
    for name, code, timed_out, output, seconds, log in sorted(results):
        verdict, reason = judge(name, code, timed_out, output, known.get(name))
        if verdict == "PASS":
            passed += 1
            note = ""
            if name in known:
                stale += 1
                note = ", listed as a known issue: stale row"
            print(f"{args.label} PASS {name} ({seconds:.0f} s){note}")
        elif verdict == "KNOWN":
            waived += 1
            print(f"{args.label} KNOWN {name}: {reason} [{known[name][0]}] ({log})")
        else:
            failed += 1
            print(f"{args.label} FAIL {name}: {reason} ({log})")
    print(f"{args.label} known issues: {waived}")
    if stale:
        print(f"{args.label} stale known rows (test passes): {stale}")
    print(f"{args.label} totals {passed} {failed} {waived}")
    with open(os.path.join(args.logdir, "totals.txt"), "w") as handle:
        handle.write(f"{passed} {failed} {waived}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

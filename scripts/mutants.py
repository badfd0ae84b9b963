#!/usr/bin/env python3
"""RTL mutant draw and run."""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

# Unit of each RTL file prefix and the test that owns it
UNITS = {
    "nmb_agen": ("march", "march"),
    "nmb_march": ("march", "march"),
    "nmb_collar": ("collar", "collar"),
    "nmb_dgen": ("collar", "collar"),
    "nmb_diag": ("diag", "diag"),
    "nmb_rbus_merge": ("group", "group"),
    "nmb_group": ("group", "group"),
    "nmb_event": ("group", "group_infield"),
    "nmb_link": ("link", "link_random"),
    "nmb_host": ("host", "host"),
    "nmb_sched": ("sched", "sched"),
    "nmb_bira": ("bira", "bira"),
    "nmb_repair": ("repair", "repair"),
    "nmb_safe_group": ("safe_group", "top_safety_lockstep_engine"),
    "nmb_safe_central": ("safe_central", "top_safety_lockstep_sched"),
    "nmb_safe_compare": ("safe_central", "top_safety_lockstep_sched"),
    "nmb_safe_sched": ("safe_central", "top_safety_lockstep_sched"),
    "nmb_misr": ("misr", "misr"),
}

# Fixed operator list: (name, class, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", "control", r"==", "!="),
    ("ne-to-eq", "control", r"!=", "=="),
    ("and-to-or", "control", r"&&", "||"),
    ("or-to-and", "control", r"\|\|", "&&"),
    ("true-to-false", "control", r"1'b1", "1'b0"),
    ("false-to-true", "control", r"1'b0", "1'b1"),
    ("lt-to-le", "control", r" < ", " <= "),
    ("gt-to-ge", "control", r" > ", " >= "),
    ("drop-not", "control", r"!(?!=)", ""),
    ("xor-to-or", "data", r"\^", "|"),
    ("plus-to-minus", "data", r" \+ ", " - "),
    ("minus-to-plus", "data", r" - ", " + "),
    ("bitand-to-bitor", "data", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", "data", r"(?<![|])\|(?![|])", "&"),
    ("drop-invert", "data", r"~", ""),
    ("ones-to-zeros", "data", r"'1", "'0"),
]

CONTROL_HINT = re.compile(
    r"\b(if|case|valid|ready|state|busy|grant|stop|full|empty|last|done|count)\b|==|!=|&&|\|\|")
SKIP_LINE = re.compile(
    r"^\s*(//|module|endmodule|import|input|output|inout|logic|localparam|parameter|typedef|"
    r"assert|assume|cover|property|end|begin|function|endfunction|genvar|for\b|\)|\()")

# Reset branches are left out: a fault there is caught by any test
RESET_LINE = re.compile(r"if \(!?\s*rst_n|if \(!?\s*por_n|if \(!?\s*trst_n")

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]


def owner_of(path):
    name = os.path.basename(path)
    for prefix, owner in UNITS.items():
        if name.startswith(prefix):
            return owner
    return None, None


def unit_of(path):
    return owner_of(path)[0]


def candidates(root):
    rows = []
    for folder, _, files in os.walk(os.path.join(root, "rtl")):
        for name in sorted(files):
            path = os.path.relpath(os.path.join(folder, name), root)
            unit = unit_of(path)
            if unit is None or not name.endswith(".sv"):
                continue
            with open(os.path.join(root, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0].rstrip()
                    if not code or SKIP_LINE.match(code) or RESET_LINE.search(code):
                        continue
                    kind = "control" if CONTROL_HINT.search(code) else "data"
                    ops = [op for op in OPERATORS if op[1] == kind and re.search(op[2], code)]
                    if ops:
                        rows.append((path, number, kind, unit, code, ops))
    return rows


def shuf(lines, count, seed):
    # Draw with shuf and a fixed random source so that the draw can be repeated
    source = f"/tmp/mutant-seed-{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def shares(pool, count):
    # Give every unit at least three rows and the rest by its number of candidate lines
    units = sorted({c[3] for c in pool})
    sizes = {u: sum(1 for c in pool if c[3] == u) for u in units}
    share = {u: min(3, sizes[u]) for u in units}
    left = count - sum(share.values())
    total = sum(sizes.values())
    for u in sorted(units, key=lambda u: -sizes[u]):
        extra = min(left, round(count * sizes[u] / total) - share[u])
        if extra > 0:
            share[u] += extra
            left -= extra
    for u in sorted(units, key=lambda u: -sizes[u]):
        if left <= 0:
            break
        share[u] += 1
        left -= 1
    return share


def changed_lines(root, since):
    # Lines added or changed since a revision, from git's zero-context diff
    result = subprocess.run(["git", "-C", root, "diff", "-U0", since, "--", "rtl"],
                            capture_output=True, text=True, check=True)
    changed, path = set(), None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            match = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, length = int(match.group(1)), int(match.group(2) or "1")
            changed.update((path, number) for number in range(first, first + length))
    return changed


def draw(args):
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.root) if (c[0], str(c[1])) not in taken]
    if args.units:
        pool = [c for c in pool if c[3] in args.units.split(",")]
    if args.changed_since:
        changed = changed_lines(args.root, args.changed_since)
        pool = [c for c in pool if (c[0], c[1]) in changed]
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit, count in sorted(shares(pool, args.count).items()):
        for kind, kind_count in (("control", count - count // 2), ("data", count // 2)):
            keyed = {f"{c[0]}:{c[1]}": c for c in pool if c[3] == unit and c[2] == kind}
            if len(keyed) < kind_count:
                other = "data" if kind == "control" else "control"
                keyed.update({f"{c[0]}:{c[1]}": c for c in pool if c[3] == unit and c[2] == other})
            for key in shuf(sorted(keyed), kind_count, args.seed):
                path, number, line_kind, _, code, ops = keyed[key]
                pool = [c for c in pool if (c[0], c[1]) != (path, number)]
                name, _, pattern, replacement = ops[number % len(ops)]
                mutated = re.sub(pattern, replacement, code, count=1)
                rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                             "class": line_kind, "operator": name, "old": code.strip(),
                             "new": mutated.strip(), "test": owner_of(path)[1], "waiver": ""})
                next_id += 1
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"mutants: table holds {len(rows)} rows")


def copy_tree(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns("build", ".git")
    shutil.copytree(root, target, ignore=ignore)


def run_bounded(command, timeout, cwd=None):
    # Run in a session of its own, so that a time-out ends the simulator under make too
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def proofs_of(root, row):
    folder = os.path.join(root, "dv", "mutants", "eqy")
    return sorted(glob.glob(os.path.join(folder, f"mutant_{row['id']}_*.eqy")) +
                  glob.glob(os.path.join(folder, f"mutant_{row['id']}_*.ys")))


def prove(args, row, work, tag):
    # Prove a waived row equivalent with each of its eqy files, the copy as gate
    proofs = proofs_of(args.root, row)
    if not proofs:
        return "broken", f"{tag}: waived with no proof in dv/mutants/eqy"
    proof_dir = work + "-proof"
    if os.path.exists(proof_dir):
        shutil.rmtree(proof_dir)
    os.makedirs(proof_dir)
    copy_tree(args.root, os.path.join(proof_dir, "gold"))
    os.rename(work, os.path.join(proof_dir, "gate"))
    for proof in proofs:
        name = os.path.splitext(os.path.basename(proof))[0]
        shutil.copy(proof, proof_dir)
        # A Yosys script proves with equiv_induct and must end in equiv_status -assert
        if proof.endswith(".ys"):
            status, output = run_bounded(["yosys", "-q", "-l", name + ".log", "-s", os.path.basename(proof)],
                                         args.timeout, cwd=proof_dir)
            passed = status == 0
        else:
            status, output = run_bounded(["eqy", "-f", os.path.basename(proof)], args.timeout, cwd=proof_dir)
            passed = status == 0 and "DONE (PASS" in output
        if status is None or not passed:
            return "broken", f"{tag}: proof {name} did not pass (log {proof_dir}/{name})"
        print(f"mutant {row['id']}: {name} proved equivalent", flush=True)
    shutil.rmtree(proof_dir, ignore_errors=True)
    return "equivalent", f"{tag}: proved equivalent ({row['waiver']})"


def run_one(args, row):
    test = row["test"]
    tag = f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}, {row['operator']})"
    marker = os.path.join(args.build_dir, "..", test, "PASSED")
    if not row.get("waiver") and not os.path.exists(marker):
        return "skipped", f"{tag}: not run, the unit's own test {test} has not passed in this run"
    work = os.path.join(args.build_dir, row["id"])
    copy_tree(args.root, work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old"]:
        return "broken", f"{tag}: line no longer matches the table"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    for build in ("small",):
        check = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f", f"rtl/{build}.f",
             "--top-module", "nmb_top"], cwd=work, capture_output=True, text=True)
        if check.returncode != 0:
            return "broken", f"{tag}: does not build"
    if row.get("waiver"):
        return prove(args, row, work, tag)
    print(f"{tag}: running {test}", flush=True)
    command = ["make", "-s", "-C", work, f"sim-{test}", "BUILD_DIR=build", f"{test}_SEEDS={args.seed}"]
    status, _ = run_bounded(command, args.timeout)
    if status is None:
        return "survived", f"{tag}: survived (a wall-clock time-out is no kill, copy kept in {work})"
    shutil.rmtree(work, ignore_errors=True)
    if status == 0:
        return "survived", f"{tag}: survived"
    return "killed", f"{tag}: killed by {test}"


def timed(function, *args):
    started = time.monotonic()
    kind, message = function(*args)
    return kind, message, time.monotonic() - started


def run(args):
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows:
        print("mutants: the table is empty")
        return 1
    os.makedirs(args.build_dir, exist_ok=True)
    outcome = {"killed": [], "equivalent": [], "survived": [], "skipped": [], "broken": []}
    waived = [row for row in rows if row.get("waiver")]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived, at most two are allowed")
        return 1
    print(f"mutants: {len(rows)} rows, {args.jobs} at a time", flush=True)
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed, run_one, args, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            kind, message, seconds = future.result()
            print(f"{message} [{seconds:.0f} s]", flush=True)
            outcome[kind].append(futures[future])
    print(f"mutants: all rows done after {time.monotonic() - started:.0f} s")
    print(f"mutants: {len(outcome['killed'])} killed, {len(outcome['equivalent'])} proved equivalent,"
          f" {len(outcome['survived'])} survived, {len(outcome['broken'])} not building, stale or unproved,"
          f" {len(outcome['skipped'])} not run, of {len(rows)}")
    # Survivors are reported for the known-issues list, and rows that cannot run fail the step
    for row in sorted(outcome["survived"], key=lambda row: int(row["id"])):
        print(f"mutants: survivor {row['id']}: {row['file']}:{row['line']} {row['old']} -> {row['new']}")
    if not outcome["killed"] and not outcome["survived"]:
        print("mutants: no mutant could run")
        return 1
    return 1 if outcome["broken"] else 0


def relocate(args):
    # Follow lines that moved since the draw; a row whose text is gone leaves the table
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    kept = []
    for row in rows:
        path = os.path.join(args.root, row["file"])
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = [text.split("//")[0].strip() for text in handle]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            kept.append(row)
            continue
        matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if matches:
            best = min(matches, key=lambda m: abs(m - number))
            print(f"mutants: row {row['id']} moved from line {number} to {best}")
            row["line"] = str(best)
            kept.append(row)
            continue
        moved = [c for c in candidates(args.root) if c[3] == row["unit"] and c[4].strip() == row["old"]]
        if moved:
            row["file"], row["line"] = moved[0][0], str(moved[0][1])
            print(f"mutants: row {row['id']} moved to {row['file']}:{row['line']}")
            kept.append(row)
        else:
            print(f"mutants: row {row['id']} left the table, its line is gone: {row['old']}")
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(kept)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("--units", default="")
    p_draw.add_argument("--changed-since", default="")
    p_draw.add_argument("--root", default=".")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("--build-dir", required=True)
    p_run.add_argument("--timeout", type=int, default=300)
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    p_run.add_argument("--seed", type=int, default=1)
    p_run.add_argument("--root", default=".")
    p_relocate = sub.add_parser("relocate")
    p_relocate.add_argument("--table", required=True)
    p_relocate.add_argument("--root", default=".")
    args = parser.parse_args()
    if args.command == "relocate":
        return relocate(args)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())

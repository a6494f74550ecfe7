#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that should catch it."""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# A run that a unit target's loop reports as failed, before the loop goes on to the next run
FAILED_RUN = re.compile(r"^test-[\w-]+: .*\bFAILED\b")

PROOFS = ROOT / "dv" / "mutants" / "proofs.tsv"
GONE = "gone"
UNPLACED = "unplaced"
PROOFS_NOTE = ("# Written by dv/mutants/run.py (--prove, --record): rows proved equal to their original\n"
               "# unit, each with one digest of the row and of the unit's RTL. CI reuses a proof only while\n"
               "# the digest matches.\n")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True, check=True)
    for name in files.stdout.splitlines():
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def copies(dest, path, old):
    """Line numbers of every copy of a line in one file."""
    source = dest / path
    if not source.exists():
        return []
    return [number for number, text in enumerate(source.read_text().splitlines(), 1) if text.strip() == old]


def locate(dest, row):
    """Find the row's line in a copy of the tree.

    Return (path, line number), GONE when no copy of the line is left in its unit, or UNPLACED when
    copies are left but the row cannot tell which of them it was drawn at."""
    place, old = row[1], row[3]
    path = place.rsplit(":", 1)[0]
    index, count = (int(part) for part in row[5].split("/")) if len(row) > 5 else (1, 1)

    # Take the drawn copy while its file holds as many copies as at the draw
    own = copies(dest, path, old)
    if len(own) == count:
        return path, own[index - 1]

    # Follow a line that was unique to the one file of its unit that now holds it
    family = "_".join(Path(path).stem.split("_")[:2])
    candidates = sorted((dest / "rtl").glob(f"{family}.v")) + sorted((dest / "rtl").glob(f"{family}_*.v"))
    found = [(str(candidate.relative_to(dest)), number) for candidate in candidates
             for number in copies(dest, candidate.relative_to(dest), old)]
    if not found:
        return GONE
    if len(found) == 1 and count == 1:
        return found[0]
    return UNPLACED


def apply(dest, row):
    where = locate(dest, row)
    if where in (GONE, UNPLACED):
        return where
    path, number = where
    lines = (dest / path).read_text().splitlines(keepends=True)
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row[4] + "\n"
    (dest / path).write_text("".join(lines))
    return f"{path}:{number}"


def unit_sources(list_path, seen=None):
    """RTL files of a unit's file list, following nested lists."""
    seen = set() if seen is None else seen
    files = []
    for word in (ROOT / list_path).read_text().split():
        if word.endswith(".f") and word not in seen:
            seen.add(word)
            files += unit_sources(word, seen)
        elif word.endswith(".v"):
            files.append(word)
    return files


def unit_digest(unit, row):
    """Digest of the original unit's RTL, its include files and the row itself."""
    digest = hashlib.sha256("\t".join(row).encode())
    names = set(unit_sources(f"rtl/ij2_{unit}.f"))
    names.update(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "include").glob("*.vh"))
    for name in sorted(names):
        digest.update(name.encode() + b"\0" + (ROOT / name).read_bytes())
    return digest.hexdigest()[:20]


def read_proofs():
    proofs = {}
    if PROOFS.exists():
        for line in PROOFS.read_text().splitlines():
            if line and not line.startswith(("#", "id\t")):
                ident, unit, digest = line.split("\t")
                proofs[ident] = (unit, digest)
    return proofs


def write_proofs(proofs):
    lines = [f"{ident}\t{unit}\t{digest}" for ident, (unit, digest) in sorted(proofs.items())]
    PROOFS.write_text(PROOFS_NOTE + "id\tunit\tdigest\n" + "".join(line + "\n" for line in lines))


def unit_of(test):
    return test.split("-", 1)[1]


def run_one(row, timeout, proving):
    started = time.time()
    ident, verdict, note = run_row(row, timeout, proving)
    return ident, verdict, f"{note} ({time.time() - started:.0f} s)".strip()


def run_row(row, timeout, proving):
    ident, place, test = row[:3]
    unit = unit_of(test)

    # A row proved equal on this very RTL cannot be killed, so its test is not run again
    proof = read_proofs().get(ident)
    if not proving and proof is not None and (ROOT / "rtl" / f"ij2_{unit}.f").exists() and \
            proof == (unit, unit_digest(unit, row)):
        return ident, "equivalent", "proved equal to the original unit on this RTL (dv/mutants/proofs.tsv)"

    dest = ROOT / "build" / "mutants" / ident
    copy_tree(dest)
    applied = apply(dest, row)
    if applied == GONE:
        return ident, GONE, "no copy of the line is left in its unit"
    if applied == UNPLACED:
        return ident, UNPLACED, "copies of the line stand in its unit, but not as many as at the draw"
    moved = f"(line now at {applied}) " if applied != place else ""
    top = "ij2_band_geom" if unit == "geom" else f"ij2_{unit}"
    file_list = ("rtl/ij2_vote_bit.v rtl/ij2_vote_word.v rtl/ij2_band_geom.v" if unit == "geom"
                 else f"-f rtl/ij2_{unit}.f")
    lint = subprocess.run(["make", "--no-print-directory", "build-check", f"CHECK_TOP={top}",
                           f"CHECK_FILES={file_list}"], cwd=dest, capture_output=True, text=True)
    if lint.returncode != 0:
        return ident, "no-build", moved + lint.stdout[-200:] + lint.stderr[-200:]
    verdict, note = run_test(dest, test, timeout)
    if verdict != "survived" or not proving:
        return ident, verdict, moved + note
    return ident, *prove(dest, unit, moved, row)


def run_test(dest, test, timeout):
    """Run the test target; the first run it reports as failed ends it, because that kills the mutant."""
    # Keep the mutated unit's compiled testbenches in the copy, apart from the run's shared cache
    cache = dest / "build" / "sim_cache"
    process = subprocess.Popen(["make", "--no-print-directory", test, f"SIM_CACHE={cache}"], cwd=dest,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    timer = threading.Timer(timeout, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    first_failure = ""
    with open(dest / "test.log", "w") as log:
        for line in process.stdout:
            log.write(line)
            if FAILED_RUN.search(line):
                first_failure = line.strip()
                os.killpg(process.pid, signal.SIGKILL)
                break
    process.wait()
    process.stdout.close()
    shutil.rmtree(cache, ignore_errors=True)
    expired = not timer.is_alive() and not first_failure
    timer.cancel()
    if first_failure:
        return "killed", first_failure[:120]
    if expired and process.returncode < 0:
        return "timeout", "wall-clock limit, not a kill"
    if process.returncode != 0:
        return "killed", ""
    return "survived", ""


def prove(dest, unit, moved, row):
    """Check a surviving mutant's whole unit against the original unit for equivalence."""
    if not (ROOT / "rtl" / f"ij2_{unit}.f").exists():
        return "survived", moved + "no unit file list to prove it equivalent"
    print(f"mutants: {dest.name} survived, checking its unit for equivalence", flush=True)
    result = subprocess.run(["make", "--no-print-directory", f"mutant-equiv-{unit}", f"MUTANT_TREE={dest}"],
                            cwd=ROOT, capture_output=True, text=True)
    (dest / "equivalence.log").write_text(result.stdout + result.stderr)
    with PROOF_LOCK:
        proofs = read_proofs()
        if result.returncode == 0:
            proofs[row[0]] = (unit, unit_digest(unit, row))
        else:
            proofs.pop(row[0], None)
        write_proofs(proofs)
    if result.returncode == 0:
        return "equivalent", moved + "proved equal to the original unit"
    return "survived", moved + f"not proved equivalent, see {dest / 'equivalence.log'}"


PROOF_LOCK = threading.Lock()


def record(row):
    """Record a row whose two proofs were run again by hand in its copy, once both ended equal."""
    ident, _, test = row[:3]
    unit = unit_of(test)
    dest = ROOT / "build" / "mutants" / ident

    # The copy must hold today's unit with only this row applied
    fresh = ROOT / "build" / "mutants" / f"{ident}.fresh"
    copy_tree(fresh)
    applied = apply(fresh, row)
    names = set(unit_sources(f"rtl/ij2_{unit}.f"))
    names.update(str(path.relative_to(ROOT)) for path in (ROOT / "rtl" / "include").glob("*.vh"))
    stale = [name for name in sorted(names) if not (dest / name).exists() or
             (dest / name).read_bytes() != (fresh / name).read_bytes()]
    shutil.rmtree(fresh)
    if applied in (GONE, UNPLACED) or stale:
        return f"not recorded, the copy differs from the unit with the row applied: {' '.join(stale[:3])}"
    result = subprocess.run(["make", "--no-print-directory", f"mutant-verdicts-{unit}", f"MUTANT_TREE={dest}"],
                            cwd=ROOT, capture_output=True, text=True)
    print(result.stdout, end="")
    if result.returncode != 0:
        return "not recorded, a proof in the copy did not end equal"
    with PROOF_LOCK:
        proofs = read_proofs()
        proofs[ident] = (unit, unit_digest(unit, row))
        write_proofs(proofs)
    return "recorded in dv/mutants/proofs.tsv"


def known_ids():
    """Mutants listed as known survivors or waived equivalents, with their reasons."""
    path = ROOT / "dv" / "mutants" / "KNOWN_ISSUES"
    listed = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                listed[ident] = reason.strip()
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", nargs="*", help="run only mutants caught by these targets")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--listed", action="store_true", help="run only the rows listed in KNOWN_ISSUES")
    parser.add_argument("--prove", action="store_true",
                        help="check each survivor's unit against the original for equivalence")
    parser.add_argument("--record", nargs="*",
                        help="record these rows as proved, after both proofs were run again by hand in their copies")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    lines = (ROOT / args.table).read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith(("#", "id\t"))]
    if args.record:
        notes = {row[0]: record(row) for row in rows if row[0] in args.record}
        for ident in args.record:
            print(f"mutants: {ident} {notes.get(ident, 'not in the table')}")
        return 0 if all(note.startswith("recorded") for note in notes.values()) and \
            len(notes) == len(args.record) else 1
    if args.tests is not None:
        rows = [row for row in rows if row[2] in args.tests]
    if args.ids is not None:
        rows = [row for row in rows if row[0] in args.ids]
    if args.listed:
        rows = [row for row in rows if row[0] in known_ids()]

    # Start the listed survivors first, because they run their whole test target
    listed = known_ids()
    rows.sort(key=lambda row: row[0] not in listed)
    print(f"mutants: running {len(rows)}")
    counts = {}
    verdicts = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, note in pool.map(lambda row: run_one(row, args.timeout, args.prove), rows):
            counts[verdict] = counts.get(verdict, 0) + 1
            verdicts[ident] = verdict
            print(f"mutants: {ident} {verdict} {note}".rstrip(), flush=True)
    print(f"mutants: {counts}")
    listed = known_ids()
    passed = sum(1 for verdict in verdicts.values() if verdict in ("killed", "equivalent"))
    failed = 0
    for ident, verdict in sorted(verdicts.items()):
        if verdict in ("killed", "equivalent"):
            continue
        if verdict in (GONE, "no-build"):
            print(f"mutants: {ident} {verdict}, the row leaves the table")
            continue
        if verdict == UNPLACED:
            print(f"mutants: {ident} {verdict}, the row cannot be placed among the copies of its line")
            failed += 1
            continue
        if ident in listed:
            print(f"mutants: {ident} {verdict}, listed in KNOWN_ISSUES: {listed[ident]}")
        else:
            print(f"mutants: {ident} {verdict}, not caught and not listed")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

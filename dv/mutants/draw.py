#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

NOTE = ("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product, "
        "and run against its test.")

# fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|_q\s*<=\s*\w+_d|grant|busy|done|full|empty|count)\b")

# unit test that should catch a fault in each file family
UNIT_TESTS = [
    ("ij2_regs", "test-regs"),
    ("ij2_pix", "test-pix"),
    ("ij2_dwt", "test-dwt"),
    ("ij2_cstore", "test-cstore"),
    ("ij2_disp", "test-disp"),
    ("ij2_t1cm", "test-engine"),
    ("ij2_mq", "test-engine"),
    ("ij2_engine", "test-engine"),
    ("ij2_pcrd", "test-pcrd"),
    ("ij2_t2", "test-t2"),
    ("ij2_cs", "test-cs"),
    ("ij2_mem", "test-mem"),
    ("ij2_band_geom", "test-geom"),
]


def unit_test(path):
    name = Path(path).stem
    for prefix, target in UNIT_TESTS:
        if name == prefix or name.startswith(prefix + "_"):
            return target
    return None


def family_of(path):
    name = Path(path).stem
    for prefix, _ in UNIT_TESTS:
        if name == prefix or name.startswith(prefix + "_"):
            return prefix
    return None


def candidate_lines(files):
    """Yield (file, line number, text, is_control) for lines an operator applies to."""
    for path in files:
        in_port_list = True
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith(");"):
                in_port_list = False
            if in_port_list or not stripped or stripped.startswith("//"):
                continue
            if stripped.startswith(("localparam", "parameter", "`", "input", "output", "wire [", "reg [")):
                continue
            if not any(old in text.split("//")[0] for old, _ in OPERATORS):
                continue
            if "rst_n" in text:
                continue
            yield path, number, text, bool(CONTROL_WORDS.search(text))


def mutate(text):
    for old, new in OPERATORS:
        code = text.split("//")[0]
        if old in code:
            index = code.index(old)
            return text[:index] + new + text[index + len(old):]
    return None


def shuffled(lines, seed):
    """Order lines with the shuf command, seeded for a repeatable draw."""
    # Feed shuf a pseudo-random byte stream; a repeated digit string biases its shuffle badly
    source = Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 20))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=15)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    files = sorted(f for f in Path("rtl").glob("ij2_*.v") if unit_test(f))
    pool = {True: [], False: []}
    for path, number, text, control in candidate_lines(files):
        pool[control].append(f"{path}:{number}")
    print(f"draw: {len(pool[True])} control and {len(pool[False])} datapath lines in {len(files)} files")

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {row.split("\t")[1] for row in existing[2:]}
    rows = existing or [NOTE, "id\tplace\ttest\told\tnew\toccurrence"]
    next_id = len(rows) - 1

    # Deal the draw across the unit families in turn, alternating control and datapath lines,
    # so every unit gets a row before any gets a second
    families = sorted({prefix for prefix, _ in UNIT_TESTS})
    queues = {}
    for control in (True, False):
        for place in shuffled(pool[control], args.seed + int(control)):
            family = family_of(place.rsplit(":", 1)[0])
            queues.setdefault((family, control), []).append(place)
    order = shuffled(families, args.seed + 2)
    drawn = 0
    turn = 0
    while drawn < args.count and any(queues.values()):
        family = order[turn % len(order)]
        control = drawn % 2 == 0
        queue = queues.get((family, control)) or queues.get((family, not control)) or []
        turn += 1
        while queue:
            place = queue.pop(0)
            if place in taken:
                continue
            path, number = place.rsplit(":", 1)
            lines = Path(path).read_text().splitlines()
            text = lines[int(number) - 1]
            new = mutate(text)
            if new is None:
                continue
            row = f"M{next_id:02d}\t{place}\t{unit_test(path)}\t{text.strip()}\t{new.strip()}"

            # Number a line that stands more than once in its file, such as 1/2 for the first of two
            copies = [index for index, line in enumerate(lines, 1) if line.strip() == text.strip()]
            if len(copies) > 1:
                row += f"\t{copies.index(int(number)) + 1}/{len(copies)}"
            rows.append(row)
            next_id += 1
            drawn += 1
            taken.add(place)
            break
    table.write_text("\n".join(rows) + "\n")
    print(f"draw: table has {len(rows) - 2} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Unit port budget check

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PERIOD = 2222
EDGE_BUDGET = 600


def read_table(sdc_path):
    text = sdc_path.read_text()
    start = text.index("set unit_budgets {")
    body = text[start:text.index("\n}\n", start)]
    table = {}
    for match in re.finditer(r"(ij2_\w+) \{([^}]*)\}", body):
        words = match.group(2).split()
        table[match.group(1)] = {words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
    return table


def read_directions(module):
    text = re.sub(r"//[^\n]*", "", (ROOT / "rtl" / f"{module}.v").read_text())
    header = text[text.index(f"module {module}"):text.index(");")]
    directions = {}
    for match in re.finditer(r"\b(input|output)\s+(?:wire|reg)?\s*(?:\[[^\]]*\]\s*)?(\w+)", header):
        directions[match.group(2)] = match.group(1)
    return directions


def identifiers(expression):
    expression = re.sub(r"\[[^\]]*\]", "", expression)
    expression = re.sub(r"\d+'[bdh][0-9a-fA-F_]+", "", expression)
    return set(re.findall(r"[A-Za-z_]\w*", expression))


def read_top(units):
    text = re.sub(r"//[^\n]*", "", (ROOT / "rtl" / "ij2_top.v").read_text())
    connections = []
    for match in re.finditer(r"\b(ij2_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?(u_\w+)\s*\((.*?)\n\s*\);",
                             text, re.S):
        module, instance, body = match.groups()
        for port, expression in re.findall(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", body):
            connections.append((module, instance, port, identifiers(expression)))
    aliases = {}
    for target, expression in re.findall(r"assign\s+(\w+)\s*=\s*([^;]*);", text):
        aliases.setdefault(target, set()).update(identifiers(expression))
    return connections, aliases


def main():
    table = read_table(ROOT / "syn" / "ij2_top.sdc")
    units = sorted(table)
    directions = {unit: read_directions(unit) for unit in units}
    connections, aliases = read_top(units)
    print(f"check_budgets: {len(units)} units in the table, period {PERIOD} ps")

    # Sort every unit port into the nets it drives or reads
    drivers = {}
    readers = {}
    for module, instance, port, nets in connections:
        if module not in table or port in ("clk", "rst_n"):
            continue
        for net in nets:
            ends = drivers if directions[module][port] == "output" else readers
            ends.setdefault(net, set()).add((module, port))

    # Follow the top's assignments from the nets they read to the net they drive
    for target, sources in aliases.items():
        for source in sources:
            for end in drivers.get(source, ()):
                drivers.setdefault(target, set()).add(end)

    # Check every border between two units
    failures = 0
    borders = set()
    for net, sinks in readers.items():
        for driver in drivers.get(net, ()):
            for reader in sinks:
                if driver[0] == reader[0]:
                    continue
                borders.add((driver, reader))
    for (source, source_port), (sink, sink_port) in sorted(borders):
        output_delay = table[source].get(source_port)
        input_delay = table[sink].get(sink_port)
        if output_delay is None or input_delay is None:
            print(f"check_budgets: FAIL {source}.{source_port} -> {sink}.{sink_port}: not in the table")
            failures += 1
        elif output_delay + input_delay < PERIOD:
            print(f"check_budgets: FAIL {source}.{source_port} {output_delay} ps + "
                  f"{sink}.{sink_port} {input_delay} ps < {PERIOD} ps")
            failures += 1

    # Check that ports left out of the table face no other unit
    for unit in units:
        for port in directions[unit]:
            if port in ("clk", "rst_n") or port in table[unit]:
                continue
            if any(end[0] == unit and end[1] == port for end, _ in borders) or \
               any(end[0] == unit and end[1] == port for _, end in borders):
                print(f"check_budgets: FAIL {unit}.{port} faces another unit, keeps {EDGE_BUDGET} ps")
                failures += 1

    print(f"check_budgets: {len(borders)} borders, {failures} failed")
    print(f"{len(borders) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

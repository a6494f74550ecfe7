#!/usr/bin/env python3
"""Trace an unknown netlist output back to where the unknown began"""
import argparse
import bisect
import re
import sys
from collections import defaultdict


def cell_pins(models):
    outputs = {}
    for path in models:
        text = open(path).read()
        for match in re.finditer(r'^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule', text, re.S | re.M):
            name, body = match.group(1), match.group(3)
            outs = set()
            for decl in re.finditer(r'^\s*output\s+([^;]*);', body, re.M):
                outs |= {w.strip() for w in decl.group(1).split(',')}
            outputs[name] = outs
    outputs['MACRO'] = {'rd_out'}
    return outputs


def split_top(text):
    parts, depth, part = [], 0, ''
    for char in text:
        if char == '{':
            depth += 1
        elif char == '}':
            depth -= 1
        if char == ',' and depth == 0:
            parts.append(part)
            part = ''
        else:
            part += char
    if part.strip():
        parts.append(part)
    return parts


def net_list(expr):
    expr = expr.strip()
    if expr.startswith('{'):
        out = []
        for part in split_top(expr[1:-1]):
            out += net_list(part)
        return out
    return [expr.strip()]


def parse_netlist(path, outputs):
    drivers = {}
    cells = {}
    text = open(path).read()
    for match in re.finditer(r'^  (\w+) (\\\S+ |\w+) \((.*?)\n  \);', text, re.S | re.M):
        kind, name, body = match.group(1), match.group(2).strip(), match.group(3)
        if kind in ('wire', 'input', 'output'):
            continue
        pins = {}
        for pin in re.finditer(r'\.(\w+)\((.*?)\)(?:,\n|\n|$)', body, re.S):
            pins[pin.group(1)] = net_list(pin.group(2))
        outs = outputs.get(kind, outputs['MACRO'] if kind.startswith('fakeram') else set())
        cells[name] = (kind, pins)
        for pin, nets in pins.items():
            if pin in outs:
                for index, net in enumerate(nets):
                    drivers[net] = (name, pin, index)
    return cells, drivers


def parse_vcd(path, wanted=None):
    ids = {}
    names = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith('$var'):
                words = line.split()
                code, name = words[3], words[4]
                width = int(words[2])
                if width == 1:
                    ids.setdefault(code, []).append((name, None))
                else:
                    ids.setdefault(code, []).append((name, width))
            elif line.startswith('$enddefinitions'):
                break
        changes = defaultdict(list)
        time = 0
        for line in handle:
            if not line:
                continue
            c = line[0]
            if line.startswith('$dumpoff') and time > 0:
                break
            if c == '#':
                time = int(line[1:])
            elif time == 0:
                continue
            elif c in '01xzXZ':
                code = line[1:].strip()
                changes[code].append((time, c.lower()))
            elif c == 'b':
                value, code = line[1:].split()
                changes[code].append((time, value.lower()))
    series = {}
    for code, entries in ids.items():
        for name, width in entries:
            if width is None:
                series[name] = changes.get(code, [])
            else:
                base = name
                for time, value in changes.get(code, []):
                    value = value.rjust(width, value[0] if value[0] in 'xz' else '0')
                    for bit in range(width):
                        series.setdefault(f'{base}[{bit}]', []).append((time, value[width - 1 - bit]))
    return series


class Values:
    def __init__(self, series):
        self.series = series
        self.times = {k: [t for t, _ in v] for k, v in series.items()}

    def at(self, net, time):
        """Value of net just after all events at time settle."""
        if net in ("1'b0", "1'h0"):
            return '0'
        if net in ("1'b1", "1'h1"):
            return '1'
        s = self.series.get(net)
        if s is None:
            return '?'
        i = bisect.bisect_right(self.times[net], time) - 1
        return s[i][1] if i >= 0 else '?'

    def x_start(self, net, time):
        """Start of the unknown interval of net that holds at time."""
        s = self.series.get(net)
        if not s:
            return None
        ts = self.times[net]
        i = bisect.bisect_right(ts, time) - 1
        if i < 0 or s[i][1] not in 'xz':
            return None
        while i > 0 and s[i - 1][1] in 'xz':
            i -= 1
        return s[i][0]


SEQUENTIAL = ('DFF', 'SDF', 'DHL', 'DLL', 'ICG')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist')
    parser.add_argument('vcd')
    parser.add_argument('net')
    parser.add_argument('time', type=int)
    parser.add_argument('cells', nargs='+', help='cell models, for the direction of each pin')
    parser.add_argument('--period', type=int, default=2222)
    parser.add_argument('--depth', type=int, default=4000)
    parser.add_argument('--verbose', action='store_true')
    args = parser.parse_args()
    outputs = cell_pins(args.cells)
    print('x trace: reading the netlist', file=sys.stderr)
    cells, drivers = parse_netlist(args.netlist, outputs)
    print(f'x trace: {len(cells)} cells, reading the dump', file=sys.stderr)
    values = Values(parse_vcd(args.vcd))
    print('x trace: tracing', file=sys.stderr)
    start = args.net.strip()
    seen = set()
    stack = [(start, args.time, 0)]
    leaves = []
    unmasked = []
    while stack:
        net, time, depth = stack.pop()
        if (net, time) in seen or depth > args.depth:
            continue
        seen.add((net, time))
        began = values.x_start(net, time)
        if began is None:
            continue
        driver = drivers.get(net)
        if driver is None:
            leaves.append((began, net, 'no driver (port)'))
            continue
        name, pin, index = driver
        kind, pins = cells[name]
        if kind.startswith(SEQUENTIAL):
            clock_edge = began
            d_net = pins['D'][0]
            d_value = values.at(d_net, clock_edge - 1)
            resets = {p: values.at(pins[p][0], clock_edge) for p in ('RESETN', 'SETN') if p in pins}
            if d_value in 'xz':
                stack.append((d_net, clock_edge - 1, depth + 1))
            elif any(v in 'xz' for v in resets.values()):
                for p, v in resets.items():
                    if v in 'xz':
                        stack.append((pins[p][0], clock_edge, depth + 1))
            else:
                leaves.append((began, net, f'flop {kind} {name} D={d_value} at the edge, resets {resets}'))
            continue
        if kind.startswith('fakeram'):
            ins = {p: [values.at(n, began - 1) for n in nets] for p, nets in pins.items() if p != 'rd_out'}
            leaves.append((began, net, f'macro {name} bit {index}: ' +
                           ' '.join(f'{p}={"".join(reversed(v))[:40]}' for p, v in ins.items())))
            continue
        unknown_inputs = []
        for p, nets in pins.items():
            if p in outputs.get(kind, ()):
                continue
            for n in nets:
                if values.at(n, began) in 'xz':
                    unknown_inputs.append(n)
        if not unknown_inputs:
            leaves.append((began, net, f'{kind} {name} output unknown, no unknown input'))
        causal = [n for n in unknown_inputs if values.x_start(n, began) == began]
        if causal:
            unknown_inputs = causal
        else:
            known = {p: values.at(nets[0], began) for p, nets in pins.items() if p not in outputs.get(kind, ())}
            unmasked.append((began, net, kind, name, known))
        if args.verbose:
            print(f'{"  " * min(depth, 40)}{began} {net} <- {kind} {name} {unknown_inputs[:6]}')
        for n in unknown_inputs:
            stack.append((n, began, depth + 1))
    leaves.sort()
    unmasked.sort()
    print(f'x trace: {len(unmasked)} cells whose output turned unknown by a known input (an older unknown let through)')
    for item in unmasked[:40]:
        print('  unmasked', item)
    print(f'x trace: {len(seen)} (net, time) points, {len(leaves)} leaves, earliest first')
    shown = set()
    for began, net, why in leaves:
        key = (net, why)
        if key in shown:
            continue
        shown.add(key)
        print(f'{began} ({began // args.period}) {net} : {why}')


if __name__ == '__main__':
    main()

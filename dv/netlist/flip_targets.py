#!/usr/bin/env python3
"""Write the netlist flip task: one copy of a voted register is flipped by forcing its flop's output for one cycle."""

import argparse
import re
import sys
from pathlib import Path


def find_flop(netlist_text, copy_bit):
    """Return the flop instance that holds one bit of a voted copy and its output pin, or None."""
    pattern = re.compile(r'^\s*\w+\s+(\\' + re.escape(copy_bit) + r'\$\S*)\s+\((.*?)\);', re.M | re.S)
    found = pattern.findall(netlist_text)
    if len(found) != 1:
        return None
    instance, pins = found[0]
    outputs = re.findall(r'\.(QN?)\s*\(', pins)
    return (instance, outputs[0]) if len(outputs) == 1 else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist')
    parser.add_argument('out')
    parser.add_argument('targets', nargs='+', help='voted copy bits, such as u_regs.u_cfg.g_word[36].u_vote.copy_c_q[2]')
    args = parser.parse_args()

    print(f'flip targets: reading {args.netlist}', flush=True)
    text = Path(args.netlist).read_text()
    lines = ['// Single voted-copy flips in the synthesized top, written by dv/netlist/flip_targets.py',
             f'localparam int NETLIST_FLIPS = {len(args.targets)};', 'logic netlist_flip_value;', '',
             'task automatic netlist_flip(input int which);', '  case (which)']
    missing = []
    for index, target in enumerate(args.targets):
        flop = find_flop(text, target)
        if flop is None:
            missing.append(target)
            continue
        instance, pin = flop
        print(f'flip targets: {index} {target} held by {instance}, output {pin}', flush=True)
        # Invert the flop's output for one cycle rather than its D input, because synthesis may
        # feed all three copies from one net, and forcing that net would flip every copy alike.
        lines += [f'    {index}: begin',
                  f'      note("netlist", "flip {target}");',
                  '      @(negedge clk);',
                  f'      netlist_flip_value = ~u_dut.{instance} .{pin};',
                  f'      force u_dut.{instance} .{pin} = netlist_flip_value;',
                  '      @(posedge clk);',
                  '      @(negedge clk);',
                  f'      release u_dut.{instance} .{pin};',
                  '    end']
    lines += ['    default: fail("netlist", $sformatf("no flip target %0d", which));', '  endcase',
              'endtask', '']
    if missing:
        print('flip targets: no single flop holds ' + ', '.join(missing), flush=True)
        return 1
    Path(args.out).write_text('\n'.join(lines))
    return 0


if __name__ == '__main__':
    sys.exit(main())

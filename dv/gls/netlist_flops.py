#!/usr/bin/env python3
"""Flop list of a synthesized netlist for the reset test, and the test's verdict on the flops."""
import argparse
import re
import sys

MODULE = re.compile(r'^module\s+(\S+?)\s*\(')
INSTANCE = re.compile(r'^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($')
STATE_CELL = re.compile(r'^(DFF|SDF|DHL|DLL)')


def read_netlist(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = modules.setdefault(match.group(1), [])
                continue
            if current is None or line.startswith('endmodule'):
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ('module', 'assign', 'input', 'output', 'wire'):
                current.append((match.group(1), match.group(2)))
    return modules


def reference(name):
    return name + ' ' if name.startswith('\\') else name


def walk(modules, module, path, flops):
    for cell, name in modules[module]:
        if cell in modules:
            walk(modules, cell, path + [name], flops)
        elif STATE_CELL.match(cell):
            pin = 'QN' if 'QN' in cell or cell.startswith('SDF') else 'Q'
            flops.append((path + [name], pin))


def write_list(args):
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f'{args.top} is not in {args.netlist}')
    flops = []
    walk(modules, args.top, [], flops)
    if not flops:
        sys.exit(f'no flops found under {args.top}')
    with open(args.out, 'w') as out:
        for path, pin in flops:
            signal = '.'.join([args.instance] + [reference(name) for name in path] + [pin])
            label = '/'.join(name.lstrip('\\') for name in path)
            out.write(f'`SW_FLOP({signal}, "{label}")\n')
    print(f'{len(flops)} flops from {args.netlist}')


def read_state(path):
    state = {}
    with open(path) as dump:
        for line in dump:
            value, label = line.rstrip('\n').split(' ', 1)
            state[label] = value.lower()
    return state


def register(label):
    return re.sub(r'\$_[A-Z0-9_]+_$', '', re.sub(r'\[\d+\]', '', label))


def compare(args):
    unknown = read_state(args.unknown)
    zeros = read_state(args.zeros)
    ones = read_state(args.ones)
    if not unknown or set(unknown) != set(zeros) or set(unknown) != set(ones):
        print('FAIL the three runs did not dump the same flops')
        return 1

    # A flop is reset when it leaves reset with the same known value from all zeros and all ones
    reset = [label for label in unknown if zeros[label] in '01' and zeros[label] == ones[label]]
    wrong = [label for label in reset if unknown[label] != zeros[label]]
    left = sorted({register(label) for label in unknown if unknown[label] not in '01'} -
                  {register(label) for label in reset})
    with open(args.unreset, 'w') as out:
        out.write(''.join(name + '\n' for name in left))

    print(f'{len(unknown)} flops, {len(reset)} set by reset, '
          f'{sum(value not in "01" for value in unknown.values())} unknown after reset from X')
    print(f'{len(left)} registers without reset stay unknown ({args.unreset})')
    for label in wrong:
        print(f'FAIL {label} leaves reset as {unknown[label]} from X, {zeros[label]} from a known state')
    if wrong:
        print(f'FAIL {len(wrong)} reset flops differ from X')
        return 1
    print('PASS every reset flop known after reset from X')
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    listing = commands.add_parser('list')
    listing.add_argument('netlist')
    listing.add_argument('--top', required=True)
    listing.add_argument('--instance', default='dut')
    listing.add_argument('--out', required=True)
    verdict = commands.add_parser('compare')
    verdict.add_argument('unknown')
    verdict.add_argument('zeros')
    verdict.add_argument('ones')
    verdict.add_argument('--unreset', required=True)
    args = parser.parse_args()
    if args.command == 'list':
        write_list(args)
        return 0
    return compare(args)


if __name__ == '__main__':
    sys.exit(main())

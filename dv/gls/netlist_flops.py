#!/usr/bin/env python3
"""Reset test of a synthesized netlist: its harness and flop list, the RTL's reset values and the verdict."""
import argparse
import re
import sys

MODULE = re.compile(r'^module\s+(\S+?)\s*\(')
INSTANCE = re.compile(r'^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($')
DECLARATION = re.compile(r'^\s*(input|output|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;')
CONNECTION = re.compile(r'^\s*\.(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\),?$')
SELECT = re.compile(r'^(.*?)\s*\[(\d+)(?::(\d+))?\]$')
CONSTANT = re.compile(r"^(\d+)'")
STATE_CELL = re.compile(r'^(DFF|SDF|DHL|DLL)')
CELL_SUFFIX = re.compile(r'\$_[A-Z0-9_]+_$')


class Module:
    def __init__(self):
        self.cells = []
        self.ports = []
        self.ranges = {}
        self.scalars = set()
        self.connections = {}


def plain(name):
    return name.strip().lstrip('\\').strip()


def read_netlist(path):
    modules = {}
    current = None
    instance = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = modules.setdefault(match.group(1), Module())
                continue
            if current is None or line.startswith('endmodule'):
                continue
            if instance is not None:
                match = CONNECTION.match(line)
                if match:
                    current.connections[instance][plain(match.group(1))] = match.group(2)
                    continue
                instance = None
            match = DECLARATION.match(line)
            if match:
                kind, msb, lsb, name = match.groups()
                bounds = (0, 0) if msb is None else (int(msb), int(lsb))
                current.ranges[plain(name)] = bounds
                if msb is None:
                    current.scalars.add(plain(name))
                if kind != 'wire':
                    current.ports.append((kind, name, abs(bounds[0] - bounds[1]) + 1))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ('module', 'assign', 'input', 'output', 'wire'):
                current.cells.append((match.group(1), match.group(2)))
                instance = plain(match.group(2))
                current.connections[instance] = {}
    return modules


def reference(name):
    return name + ' ' if name.startswith('\\') else name


def bit_name(name, index):
    return f'{name}[{index}]'


def expand(module, expression):
    """Bits of a connection, least significant first, as name[index] or None for a constant."""
    expression = expression.strip()
    items = expression[1:-1].split(',') if expression.startswith('{') else [expression]
    bits = []
    for item in items:
        item = plain(item)
        constant = CONSTANT.match(item)
        if constant:
            bits += [None] * int(constant.group(1))
            continue
        select = SELECT.match(item)
        if select and plain(select.group(1)) in module.ranges:
            name, high = plain(select.group(1)), int(select.group(2))
            low = high if select.group(3) is None else int(select.group(3))
            step = 1 if high >= low else -1
            bits += [bit_name(name, index) for index in range(high, low - step, -step)]
            continue
        # Split nets are scalars named after their bit (\issue.ctx[12])
        if item in module.scalars:
            bits.append(item if select else bit_name(item, 0))
            continue
        if item in module.ranges:
            high, low = module.ranges[item]
            step = 1 if high >= low else -1
            bits += [bit_name(item, index) for index in range(high, low - step, -step)]
            continue
        bits.append(bit_name(item, 0) if not select else item)
    return list(reversed(bits))


def flop_bit(name):
    """Register bit of a flop, from the name that synthesis gave it after its output net."""
    name = CELL_SUFFIX.sub('', plain(name))
    return name if SELECT.match(name) else bit_name(name, 0)


def rtl_names(modules, chain, bit):
    """Names that the flattened RTL may give a flop's net, inside out through the ports of its modules."""
    names = []
    while True:
        path = [instance for _, instance in chain[1:]]
        names.append('.'.join(path + [bit]))
        select = SELECT.match(bit)
        module, _ = chain[-1]
        if len(chain) == 1 or not select or select.group(1) not in module.ranges:
            return names
        port = select.group(1)
        if not any(plain(name) == port for _, name, _ in module.ports):
            return names
        parent, _ = chain[-2]
        _, instance = chain[-1]
        connected = expand(parent, parent.connections[instance].get(port, "1'h0"))
        offset = int(select.group(2)) - min(module.ranges[port])
        if offset >= len(connected) or connected[offset] is None:
            return names
        bit = connected[offset]
        chain = chain[:-1]


def walk(modules, chain, path, flops):
    module, _ = chain[-1]
    for cell, name in module.cells:
        if cell in modules:
            walk(modules, chain + [(modules[cell], plain(name))], path + [name], flops)
        elif STATE_CELL.match(cell):
            inverted = 'QN' in cell or cell.startswith('SDF')
            names = rtl_names(modules, chain, flop_bit(name))
            flops.append((path + [name], 'QN' if inverted else 'Q', names))


# Harness

def write_harness(args, ports):
    qualified = dict(pair.split('=', 1) for pair in args.qualify)
    outputs = {name.lstrip('\\'): name for direction, name, _ in ports if direction == 'output'}
    for data, valid in qualified.items():
        if data not in outputs or valid not in outputs:
            sys.exit(f'{data} or {valid} is not an output of {args.top}')

    lines = []
    signal = {}
    for index, (direction, name, width) in enumerate(ports):
        if name == 'clk_i':
            signal[name] = 'clk'
        elif name == 'rst_ni':
            signal[name] = 'rst_n'
        elif direction == 'input':
            signal[name] = f"{width}'b0" if 'ready' not in name else f"{{{width}{{1'b1}}}}"
        else:
            signal[name] = f'port_{index}'
            lines.append(f'  wire [{width - 1}:0] port_{index};')

    lines.append(f'  {args.top} dut (')
    connections = [f'      .{reference(name)}({signal[name]})' for _, name, _ in ports]
    lines.append(',\n'.join(connections))
    lines.append('  );')

    # A reduction XOR is unknown when any bit is
    lines.append('  task check_ports;')
    lines.append('    begin')
    for direction, name, width in ports:
        if direction != 'output':
            continue
        port = signal[name]
        label = name.lstrip('\\')
        check = f'if (^{port} === 1\'bx) begin errors++; $display("FAIL %0t: {label} is %b", $time, {port}); end'
        if label in qualified:
            check = f"if ({signal[outputs[qualified[label]]]} !== 1'b0) {check}"
        lines.append(f'      {check}')
    lines.append('    end')
    lines.append('  endtask')
    with open(args.harness, 'w') as out:
        out.write('\n'.join(lines) + '\n')


def write_list(args):
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f'{args.top} is not in {args.netlist}')
    flops = []
    walk(modules, [(modules[args.top], None)], [], flops)
    if not flops:
        sys.exit(f'no flops found under {args.top}')
    with open(args.out, 'w') as out:
        for path, pin, names in flops:
            signal = '.'.join([args.instance] + [reference(name) for name in path] + [pin])
            label = '/'.join(plain(name) for name in path)
            candidates = ','.join(names)
            out.write(f'`SW_FLOP({signal}, "{pin} {candidates} {label}")\n')
    ports = modules[args.top].ports
    write_harness(args, ports)
    print(f'{len(flops)} flops and {len(ports)} ports from {args.netlist}')


# RTL reset values

def write_reference(args):
    """Every named net bit of the RTL at the end of the simulation, from the VCD that yosys wrote."""
    names = {}
    value = {}
    with open(args.vcd) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == '$var':
                width, code, name = int(words[2]), words[3], words[4].lstrip('\\')
                low = 0
                if words[5] != '$end':
                    bounds = words[5].strip('[]').split(':')
                    low = min(int(bound) for bound in bounds)
                names.setdefault(code, []).append((name, width, low))
            elif words[0][0] == 'b' and len(words) == 2:
                value[words[1]] = words[0][1:]
            elif words[0][0] in '01xz' and words[0][1:] in names:
                value[words[0][1:]] = words[0][0]
    if not names:
        sys.exit(f'no nets in {args.vcd}')

    known = 0
    total = 0
    with open(args.out, 'w') as out:
        for code, aliases in names.items():
            bits = value.get(code, 'x').lower()
            for name, width, low in aliases:
                fill = bits[0] if bits[0] in 'xz' else '0'
                for index, bit in enumerate(reversed(bits.rjust(width, fill))):
                    total += 1
                    known += bit in '01'
                    out.write(f'{name}[{index + low}] {bit}\n')
    print(f'{known} of {total} net bits of the RTL known after one reset cycle from x')


# Verdict

def register(bit):
    """Register of a bit, keeping the indices of generate blocks in its path."""
    path, dot, name = bit.rpartition('.')
    return path + dot + name.split('[', 1)[0]


def read_encodings(path, top):
    """State registers that synthesis re-encoded, from the encoding file of fsm_recode.

    Each entry maps the register's flattened RTL name to its old and new codes, both written most
    significant bit first. A one-hot code marks the bits that its decoding ignores with -."""
    encodings = {}
    name = None
    with open(path) as lines:
        for line in lines:
            words = line.split()
            if not words:
                continue
            if words[0] == '.fsm':
                module, signal = plain(words[1]), plain(words[2])
                path_name = module.split('$', 1)[1] if '$' in module else top
                instance = path_name.split('.', 1)[1] if '.' in path_name else ''
                name = '.'.join(part for part in (instance, signal) if part)
                encodings[name] = {}
            elif words[0] == '.map' and name is not None:
                encodings[name][words[1]] = words[2]
    return encodings


def check_encoded(name, codes, rtl, flops):
    """A re-encoded state register passes if it leaves reset in the code of the RTL's reset state."""
    old_width = len(next(iter(codes)))
    new_width = len(next(iter(codes.values())))
    reset_state = ''.join(rtl.get(f'{name}[{index}]', 'x') for index in reversed(range(old_width)))
    bits = {int(SELECT.match(bit).group(2)): (value, label) for value, bit, label in flops}
    left = ''.join(bits.get(index, ('?', None))[0] for index in reversed(range(new_width)))
    if any(value not in '01' for value in reset_state):
        if all(value in '01' for value in left):
            return 0, f'{name} re-encoded by synthesis, not set by the RTL reset, leaves it as {left}'
        return 0, f'{name} re-encoded by synthesis, not set by the RTL reset'
    if sorted(bits) != list(range(new_width)):
        return 1, (f'FAIL {name} re-encoded by synthesis into {new_width} bits, but the netlist has '
                   f'bits {",".join(str(index) for index in sorted(bits))}')
    if reset_state not in codes:
        return 1, f'FAIL {name} leaves the RTL reset as {reset_state}, which the encoding does not list'
    # The other bits of a one-hot code must be 0, or a second state would decode as active
    code = codes[reset_state].replace('-', '0')
    if left != code:
        return 1, f'FAIL {name} leaves reset as {left}, the code of RTL state {reset_state} is {code}'
    return 0, f'{name} re-encoded by synthesis, leaves reset as {left}, the code of RTL state {reset_state}'


def compare(args):
    rtl = {}
    register_values = {}
    with open(args.reference) as lines:
        for line in lines:
            bit, value = line.split()
            rtl[bit] = value
            register_values.setdefault(register(bit), set()).add(value)
    registers = set(register_values)
    known_registers = {name for name, values in register_values.items() if values & {'0', '1'}}
    uniform = {name: min(values) for name, values in register_values.items()
               if len(values) == 1 and values <= {'0', '1'}}
    flops = []
    with open(args.flops) as dump:
        for line in dump:
            value, pin, names, label = line.rstrip('\n').split(' ', 3)
            value = value.lower()
            if value in '01' and pin == 'QN':
                value = '10'[int(value)]
            named = [name for name in names.split(',') if name in rtl]
            flops.append((value, named[0] if named else names.split(',')[0], label))
    if not rtl or not flops:
        print('FAIL no nets from the RTL or no flops from the netlist')
        return 1

    # Re-encoded state registers are judged by their code, the rest bit by bit
    encodings = read_encodings(args.encodings, args.top)
    encoded = {name: [flop for flop in flops if register(flop[1]) == name] for name in encodings}
    total = len(flops)
    unknown_total = sum(flop[0] not in '01' for flop in flops)
    flops = [flop for flop in flops if register(flop[1]) not in encodings]

    # A flop whose net the RTL leaves known is set by the reset. A flop that synthesis named
    # differently, as in memory words it merged or a register it made, is judged by its register.
    # It must leave reset with the register's value when the reset sets every bit of the register
    # alike, may stay unknown when the reset sets no bit of it, and must otherwise be known.
    reset = [(value, bit, label) for value, bit, label in flops if rtl.get(bit, 'x') in '01']
    wrong = [(value, bit, label) for value, bit, label in reset if value != rtl[bit]]
    unnamed = [(value, bit, label) for value, bit, label in flops if bit not in rtl]
    alike = [(value, bit, label) for value, bit, label in unnamed if register(bit) in uniform]
    unlike = [(value, bit, label) for value, bit, label in alike if value != uniform[register(bit)]]
    unjudged = [(value, bit, label) for value, bit, label in unnamed if value not in '01' and
                register(bit) not in uniform and
                (register(bit) in known_registers or register(bit) not in registers)]
    unknown = [flop for flop in flops if flop[0] not in '01']
    unreset = sorted({register(bit) for _, bit, _ in unknown} - {register(bit) for _, bit, _ in reset})
    with open(args.unreset, 'w') as out:
        out.write(''.join(name + '\n' for name in unreset))

    print(f'{total} flops in the netlist, {unknown_total} unknown after reset from x')
    print(f'{len(reset)} flops set by the RTL reset, {len(unnamed)} named differently from the RTL '
          f'({len(alike)} of them in registers that the reset sets alike), '
          f'{len(unreset)} registers without reset ({args.unreset})')
    status = 0
    for name, codes in encodings.items():
        failed, message = check_encoded(name, codes, rtl, encoded[name])
        print(message)
        status |= failed
    for value, bit, label in wrong:
        print(f'FAIL {label} leaves reset as {value}, {bit} in the RTL as {rtl[bit]}')
        status = 1
    for value, bit, label in unlike:
        print(f'FAIL {label} leaves reset as {value}, the RTL reset sets every bit of '
              f'{register(bit)} to {uniform[register(bit)]}')
        status = 1
    for value, bit, label in unjudged:
        print(f'FAIL {label} is not named in the RTL, may be set by reset and leaves it unknown')
        status = 1
    if not reset:
        print('FAIL no flop set by the RTL reset found in the netlist')
        status = 1
    if status == 0:
        print('PASS every flop that the RTL reset sets leaves reset with its RTL value')
    return status


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    listing = commands.add_parser('list')
    listing.add_argument('netlist')
    listing.add_argument('--top', required=True)
    listing.add_argument('--instance', default='dut')
    listing.add_argument('--out', required=True)
    listing.add_argument('--harness', required=True)
    listing.add_argument('--qualify', nargs='*', default=[], metavar='DATA=VALID')
    rtl = commands.add_parser('reference')
    rtl.add_argument('vcd')
    rtl.add_argument('--out', required=True)
    verdict = commands.add_parser('compare')
    verdict.add_argument('flops')
    verdict.add_argument('reference')
    verdict.add_argument('--unreset', required=True)
    verdict.add_argument('--encodings', required=True, help='encoding file of fsm_recode')
    verdict.add_argument('--top', required=True)
    args = parser.parse_args()
    if args.command == 'list':
        write_list(args)
        return 0
    if args.command == 'reference':
        write_reference(args)
        return 0
    return compare(args)


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
"""Port path search and arrival share check"""

import argparse
import collections
import json
import re
import sys

REGISTERS = {
    '$adff', '$adffe', '$aldff', '$aldffe', '$dff', '$dffe', '$dffsr', '$dffsre', '$sdff', '$sdffce',
    '$sdffe', '$dlatch', '$adlatch', '$mem_v2', '$memwr_v2', '$check', '$print'
}
CLOCK = 'clk'

# Least part of the period between the two ends of a path
UNIT_MARGIN = 0.10
GLUE_MARGIN = 0.05


def search(netlist, top, mode):
    module = netlist['modules'][top]
    driver = {}
    sinks = []
    ports = sorted(module['ports'])

    # Find the driver of every bit
    for name, port in module['ports'].items():
        for bit in port['bits']:
            if port['direction'] == 'input':
                driver[bit] = ('source', top + '/' + name)
            else:
                sinks.append((top + '/' + name, bit))
    for name, cell in module['cells'].items():
        kind = cell['type']
        child = not kind.startswith('$')
        directions = cell.get('port_directions', {})
        for pin, bits in cell['connections'].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions.get(pin) == 'output':
                    if child:
                        driver[bit] = ('source', kind + '/' + pin)
                    elif kind in REGISTERS:
                        driver[bit] = ('register', None)
                    else:
                        driver[bit] = ('cell', name)
                elif directions.get(pin) == 'input' and child:
                    sinks.append((kind + '/' + pin, bit))

    # Walk back from every sink to the ports and child outputs
    # The sources of each cell are kept, so every cell is visited once. A cell
    # met again while its own inputs are open closes a loop and adds nothing.
    cell_sources = {}
    open_cells = set()

    def inputs_of(name):
        cell = module['cells'][name]
        for pin, bits in cell['connections'].items():
            if cell['port_directions'].get(pin) == 'input':
                for bit in bits:
                    if not isinstance(bit, str):
                        yield bit

    def sources(bit):
        kind, name = driver.get(bit, ('none', None))
        if kind == 'source':
            return {name}
        if kind != 'cell':
            return set()
        stack = [name]
        while stack:
            current = stack[-1]
            if current in cell_sources:
                stack.pop()
                continue
            if current not in open_cells:
                open_cells.add(current)
                for input_bit in inputs_of(current):
                    input_kind, input_name = driver.get(input_bit, ('none', None))
                    if input_kind == 'cell' and input_name not in cell_sources and input_name not in open_cells:
                        stack.append(input_name)
                continue
            found = set()
            for input_bit in inputs_of(current):
                input_kind, input_name = driver.get(input_bit, ('none', None))
                if input_kind == 'source':
                    found.add(input_name)
                elif input_kind == 'cell':
                    found |= cell_sources.get(input_name, set())
            cell_sources[current] = found
            open_cells.discard(current)
            stack.pop()
        return cell_sources[name]

    paths = collections.defaultdict(set)
    through_logic = collections.defaultdict(bool)
    for sink, bit in sinks:
        if sink.endswith('/' + CLOCK):
            continue
        if driver.get(bit, ('none',))[0] == 'cell':
            through_logic[sink] = True
        for source in sources(bit):
            if source != sink and not source.endswith('/' + CLOCK):
                paths[sink].add(source)

    lines = ['ports %s %s %s' % (mode, top, ' '.join(ports))]
    for sink in sorted(paths):
        operator = '<-' if through_logic[sink] else '='
        lines.append('path %s %s %s %s %s' % (mode, top, sink, operator, ' '.join(sorted(paths[sink]))))
    return lines


def read_shares(sdc_file):
    text = open(sdc_file).read()
    default = float(re.search(r'^set default_share (\S+)', text, re.M).group(1))
    tables = {'arrival_share': {}, 'unit_share': {}}
    for table, body in re.findall(r'^array set (\w+) \{(.*?)^\}', text, re.M | re.S):
        # Skip the bit ranges, which only lower the share of bits driven
        # straight from flops, so that no path ends at them
        if table not in tables:
            continue
        words = body.split()
        for index in range(0, len(words), 2):
            tables[table][words[index]] = float(words[index + 1])
    return default, tables['arrival_share'], tables['unit_share']


def check(sdc_file, path_files):
    default, by_name, by_unit = read_shares(sdc_file)

    def share(endpoint):
        if endpoint in by_unit:
            return by_unit[endpoint]
        return by_name.get(endpoint.split('/')[1], default)

    problems = set()
    ports = {}
    count = 0

    # Compare the shares at both ends of every path
    for path_file in path_files:
        for line in open(path_file):
            words = line.split()
            if words[0] == 'ports':
                ports[words[2]] = set(words[3:])
                continue
            mode, sink, operator, found = words[1], words[3], words[4], words[5:]
            for source in found:
                count += 1
                gap = share(sink) - share(source)
                if mode == 'unit':
                    need = UNIT_MARGIN
                elif operator == '<-':
                    need = GLUE_MARGIN
                else:
                    need = 0.0
                if gap < need - 1e-9:
                    problems.add('%s %s: %s at %.2f to %s at %.2f, %.2f of the period where %.2f is needed' %
                                 (mode, words[2], source, share(source), sink, share(sink), gap, need))

    # Check that every unit row names a port of a searched module
    for key in sorted(by_unit):
        unit, port = key.split('/')
        if unit not in ports:
            problems.add('row %s: %s was not searched' % (key, unit))
        elif port not in ports[unit]:
            problems.add('row %s: %s has no such port' % (key, unit))

    for problem in sorted(problems):
        print('share-check: ' + problem)
    print('share-check: %d ends of paths in %d files, %d problems' % (count, len(path_files), len(problems)))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest='command', required=True)
    paths = commands.add_parser('paths', help='list the paths of one netlist')
    paths.add_argument('netlist')
    paths.add_argument('top')
    paths.add_argument('mode', choices=['unit', 'parent'])
    paths.add_argument('--out', required=True)
    shares = commands.add_parser('check', help='check the shares against the paths')
    shares.add_argument('sdc')
    shares.add_argument('paths', nargs='+')
    args = parser.parse_args()

    if args.command == 'paths':
        netlist = json.load(open(args.netlist))
        lines = search(netlist, args.top, args.mode)
        with open(args.out, 'w') as handle:
            handle.write('\n'.join(lines) + '\n')
        print('share-check: %s (%s), %d paths' % (args.top, args.mode, len(lines) - 1))
        return 0
    return check(args.sdc, args.paths)


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
# Expected sample partition captures for a BIST run

import argparse
import sys
from pathlib import Path

import numpy as np

from blh_kyupy_flow import SampleNetlist, bits_to_vector, check_ring_taps, interval_loads, log


def read_run(path):
    """Read the run description: a pulses line and one line per interval."""
    pulses = 1
    intervals = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith('#'):
            continue
        if fields[0] == 'pulses' and len(fields) == 2:
            pulses = int(fields[1])
        elif fields[0] == 'interval' and len(fields) == 12:
            values = dict(zip(fields[2::2], fields[3::2]))
            intervals.append({
                'seed': int(values['seed'], 16),
                'patterns': int(values['patterns']),
                'tp_en': int(values['tp_en'], 16),
                'hold': int(values['hold']),
                'weight': int(values['weight']),
            })
        else:
            raise RuntimeError(f'{path}:{number}: bad line')
    if not intervals:
        raise RuntimeError(f'{path}: no intervals')
    return pulses, intervals


def main():
    parser = argparse.ArgumentParser(description='Expected captures of a sample partition run')
    parser.add_argument('run')
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--chains', type=int, required=True)
    parser.add_argument('--length', type=int, required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    try:
        check_ring_taps()
        pulses, intervals = read_run(args.run)
        weights = [0] * (args.chains // 8)

        # Compute every load from the PRPG, then its capture in kyupy
        loads = []
        tp_values = []
        labels = []
        for k, entry in enumerate(intervals):
            block = interval_loads(entry['seed'], entry['patterns'], args.chains, args.length,
                                   entry['hold'], entry['weight'], weights)
            for pattern in range(entry['patterns']):
                loads.append(block[pattern])
                tp_values.append(entry['tp_en'])
                labels.append((k, pattern))
        load_bits = np.array(loads, dtype=np.uint8)
        model = SampleNetlist(Path(args.netlist), args.chains, args.length, len(loads))
        captured = model.capture(load_bits, np.array(tp_values, dtype=np.int64), pulses)

        lines = ['# sample partition captures computed by kyupy',
                 f'chains {args.chains} length {args.length} pulses {pulses}']
        for slot, (k, pattern) in enumerate(labels):
            lines.append(f'P {k} {pattern} {tp_values[slot]:02x} {bits_to_vector(load_bits[slot])} '
                         f'{bits_to_vector(captured[slot])}')
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        Path(args.out).write_text('\n'.join(lines) + '\n')
    except (OSError, RuntimeError, ValueError, KeyError) as error:
        log(f'FAIL: {error}')
        return 1
    log(f'PASS: wrote {len(labels)} expected captures to {args.out}')
    return 0


if __name__ == '__main__':
    sys.exit(main())

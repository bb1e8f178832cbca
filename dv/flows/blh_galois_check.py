#!/usr/bin/env python3
# PRPG and MISR polynomial and signature checks

import argparse
import random
import re
import sys
import time
from pathlib import Path

import galois

ROOT = Path(__file__).resolve().parents[2]
PKG_PATH = ROOT / 'rtl' / 'blh_pkg.sv'
GF2 = galois.GF(2)


def log(message):
    print(message, flush=True)


def read_package(path):
    """Read the ring taps and the MISR polynomial from blh_pkg."""
    text = path.read_text()

    def int_param(name):
        match = re.search(rf'localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;', text)
        if not match:
            raise RuntimeError(f'{name} not found in {path}')
        return int(match.group(1))

    def int_list(name):
        match = re.search(rf'{name}\s*\[\s*\w+\s*\]\s*=\s*\'\{{([^}}]*)\}}', text)
        if not match:
            raise RuntimeError(f'{name} not found in {path}')
        return [int(value) for value in match.group(1).split(',')]

    match = re.search(r'MISR_POLY\s*=\s*(\d+)\'h([0-9A-Fa-f_]+)\s*;', text)
    if not match:
        raise RuntimeError(f'MISR_POLY not found in {path}')
    constants = {
        'prpg_w': int_param('PRPG_W'),
        'misr_w': int_param('MISR_W'),
        'tap_dst': int_list('RING_TAP_DST'),
        'tap_src': int_list('RING_TAP_SRC'),
        'misr_poly': int(match.group(2).replace('_', ''), 16),
    }
    if len(constants['tap_dst']) != len(constants['tap_src']):
        raise RuntimeError('RING_TAP_DST and RING_TAP_SRC differ in length')
    return constants


def ring_matrix(width, tap_dst, tap_src):
    """Transition matrix of the ring generator, next = A * state."""
    rows = [[0] * width for _ in range(width)]
    for bit in range(width):
        rows[bit][(bit - 1) % width] = 1
    for dst, src in zip(tap_dst, tap_src):
        rows[dst][src] ^= 1
    return GF2(rows)


def int_polynomial(value):
    """GF(2) polynomial whose coefficients are the bits of value."""
    return galois.Poly([int(bit) for bit in bin(value)[2:]], field=GF2)


def misr_polynomial(width, poly):
    return int_polynomial((1 << width) | poly)


def characteristic_polynomial(matrix):
    """Characteristic polynomial of a transition matrix with an irreducible one.

    galois' own characteristic_poly() does not finish at 64 x 64, so the
    minimal polynomial of one output sequence is found by Berlekamp-Massey
    instead. If it has full degree, is irreducible and annihilates the matrix,
    it is the minimal and so the characteristic polynomial.
    """
    width = matrix.shape[0]
    state = GF2.Zeros(width)
    state[0] = 1
    sequence = []
    for _ in range(4 * width):
        sequence.append(int(state[0]))
        state = matrix @ state
    poly = galois.berlekamp_massey(GF2(sequence))
    if poly.degree != width or not poly.is_irreducible():
        return poly, False

    # Evaluate the polynomial at the matrix by Horner's rule
    value = GF2.Zeros((width, width))
    for coefficient in poly.coeffs:
        value = value @ matrix
        if coefficient:
            value = value + GF2.Identity(width)
    return poly, not value.any()


def check_polynomials(constants):
    failures = 0
    width = constants['prpg_w']
    matrix = ring_matrix(width, constants['tap_dst'], constants['tap_src'])
    ring_poly, confirmed = characteristic_polynomial(matrix)
    log(f'ring generator taps dst {constants["tap_dst"]} src {constants["tap_src"]}')
    if not confirmed:
        log(f'  FAIL: sequence polynomial {ring_poly} is not the characteristic polynomial '
            'of an irreducible ring')
        failures += 1
    else:
        primitive = ring_poly.is_primitive()
        log(f'  characteristic polynomial {ring_poly}')
        log('  PASS: primitive' if primitive else '  FAIL: not primitive')
        failures += not primitive

    misr_poly = misr_polynomial(constants['misr_w'], constants['misr_poly'])
    primitive = misr_poly.is_primitive()
    log(f'MISR polynomial {misr_poly}')
    log('  PASS: primitive' if primitive else '  FAIL: not primitive')
    failures += not primitive
    return failures


def read_signature_dump(path):
    """Yield (header fields, signature, vectors) for every stream in a dump."""
    header = None
    vectors = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith('#'):
            continue
        fields = line.split()
        if fields[0] == 'S':
            if header is not None:
                raise RuntimeError(f'{path}:{number}: stream {header} has too few vectors')
            if len(fields) != 6:
                raise RuntimeError(f'{path}:{number}: bad stream header')
            header = {
                'partition': int(fields[1]),
                'interval': int(fields[2]),
                'pattern': int(fields[3]),
                'cycles': int(fields[4]),
                'signature': int(fields[5], 16),
                'line': number,
            }
            vectors = []
        else:
            if header is None or len(fields) != 1:
                raise RuntimeError(f'{path}:{number}: unexpected line')
            vectors.append(int(fields[0], 16))
        if header is not None and len(vectors) == header['cycles']:
            yield header, vectors
            header = None
    if header is not None:
        raise RuntimeError(f'{path}: last stream has {len(vectors)} of {header["cycles"]} vectors')


def remainder_signature(vectors, poly, chunk=8192):
    """Remainder of sum V_t(x) * x^(T-1-t) divided by the MISR polynomial.

    Long streams are summed in chunks, each reduced and then moved to its
    place by a power of x modulo the polynomial, to keep the division short.
    """
    count = len(vectors)
    x = galois.Poly([1, 0], field=GF2)
    remainder = galois.Poly([0], field=GF2)
    for first in range(0, count, chunk):
        last = min(first + chunk, count)
        total = 0
        for index in range(first, last):
            total ^= vectors[index] << (last - 1 - index)
        if total == 0:
            continue
        part = int_polynomial(total) % poly
        remainder += (part * pow(x, count - last, poly)) % poly
    return int(remainder % poly)


def check_dump(path, constants):
    poly = misr_polynomial(constants['misr_w'], constants['misr_poly'])
    streams = 0
    failures = 0
    start = time.time()
    for header, vectors in read_signature_dump(path):
        streams += 1
        expected = remainder_signature(vectors, poly)
        if expected != header['signature']:
            failures += 1
            log(f'MISMATCH {path}:{header["line"]} partition {header["partition"]} interval '
                f'{header["interval"]} pattern {header["pattern"]}: signature '
                f'{header["signature"]:016x}, remainder {expected:016x}')
    log(f'{path}: {streams} streams, {failures} mismatches, {time.time() - start:.1f} s')
    if streams == 0:
        log(f'FAIL: {path} holds no streams')
        return 1
    return failures


def misr_shift(vectors, width, poly):
    """Internal-XOR MISR, used only to build the self-test dump."""
    mask = (1 << width) - 1
    state = 0
    for vector in vectors:
        feedback = poly if (state >> (width - 1)) & 1 else 0
        state = ((state << 1) & mask) ^ feedback ^ vector
    return state


def write_self_test_dump(path, constants):
    """Write streams signed by a shift-register MISR, plus one corrupted stream."""
    rng = random.Random(20261220)
    width = constants['misr_w']
    lines = ['# galois self-test streams']
    corrupted = None
    for stream in range(6):
        cycles = [1, 2, 63, 64, 65, 20000][stream]
        vectors = [rng.getrandbits(width) for _ in range(cycles)]
        signature = misr_shift(vectors, width, constants['misr_poly'])
        if stream == 4:
            signature ^= 1 << rng.randrange(width)
            corrupted = len(lines) + 1
        lines.append(f'S 0 {stream} -1 {cycles} {signature:016x}')
        lines += [f'{vector:016x}' for vector in vectors]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text('\n'.join(lines) + '\n')
    return corrupted


def self_test(directory, constants):
    path = Path(directory) / 'galois_self_test.sig'
    write_self_test_dump(path, constants)
    log(f'self-test dump {path}: one stream of six carries a flipped signature bit')
    failures = check_dump(path, constants)
    if failures != 1:
        log(f'FAIL: self-test expected exactly 1 mismatch, got {failures}')
        return 1
    log('PASS: self-test flagged the corrupted stream and no other')
    return 0


def main():
    parser = argparse.ArgumentParser(description='PRPG and MISR checks with galois')
    parser.add_argument('--package', default=str(PKG_PATH))
    parser.add_argument('--dump', action='append', default=[],
                        help='signature dump to check (repeatable)')
    parser.add_argument('--self-test', metavar='DIR',
                        help='also check a generated dump with one corrupted stream')
    args = parser.parse_args()

    try:
        constants = read_package(Path(args.package))
        failures = check_polynomials(constants)
        if args.self_test:
            failures += self_test(args.self_test, constants)
        for dump in args.dump:
            failures += check_dump(dump, constants)
    except (OSError, RuntimeError, ValueError) as error:
        log(f'FAIL: {error}')
        return 1

    log('PASS: galois checks' if failures == 0 else f'FAIL: {failures} galois check failures')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())

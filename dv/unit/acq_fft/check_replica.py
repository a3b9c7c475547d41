#!/usr/bin/env python3
"""Check the replica samples of dm_acq_code against their definition.

The reference sums the input-rate replica over each resampler interval
directly (341/9375 half chips per input sample, the interval of input j being
floor(j * RATE / 2^32)), so it shares nothing with the hardware's per-output
recurrence.  Four frames per case: code A and B, each BOC(1,1) and BPSK.
"""
import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

RATE = 312749975
CASES = ((5, 77), (101, 131))


def replica(memory, slot, points, bpsk):
    length, base = (4092, 128 * slot) if slot < 100 else (1023, 12800 + 32 * (slot - 100))
    inputs = 225000 if points == 16384 else 56250
    j = np.arange(inputs, dtype=np.int64)
    half = (341 * j) // 9375
    chip = (half // 2) % length
    bits = (memory[base + chip // 32] >> (chip % 32)) & 1
    value = np.where(bits == 1, -1, 1)
    if not bpsk:
        value = value * np.where(half % 2 == 1, -1, 1)
    output = (j * RATE) >> 32
    return np.bincount(output, weights=value, minlength=points).astype(int)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--points', type=int, default=4096)
    parser.add_argument('--build', default='build/acq/replica')
    parser.add_argument('--seed', type=int, default=3)
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[3]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    memory = rng.integers(0, 2 ** 32, 13824, dtype=np.int64)
    (build / 'memory.hex').write_text('\n'.join(f'{int(w):08x}' for w in memory) + '\n')

    sources = [str(root / 'rtl' / name) for name in
               ('dm_acq_code.v', 'dm_acq_rotate.v', 'dm_acq_sine_rom.v', 'dm_acq_pulse_delay.v',
                'dm_ram_sp.v', 'dm_ram_model.v')]
    subprocess.run(['verilator', '--binary', '--timing', '-Wno-fatal', '-Wno-lint', '-Wno-style',
                    '--top-module', 'tb_acq_code', f'-GPOINTS={args.points}', '--Mdir',
                    str(build / 'obj'), '-o', 'tb', '-I' + str(root / 'rtl'),
                    str(root / 'dv/unit/acq_fft/tb_acq_code.sv')] + sources,
                   check=True, stdout=subprocess.DEVNULL)

    failures = 0
    runs = 0
    for slot_a, slot_b in CASES:
        out = build / f'out_{slot_a}.hex'
        subprocess.run([str(build / 'obj' / 'tb'), f'+memory={build / "memory.hex"}',
                        f'+out={out}', f'+slot_a={slot_a}', f'+slot_b={slot_b}'], check=True,
                       stdout=subprocess.DEVNULL)
        words = [int(line, 16) for line in out.read_text().split() if not line.startswith('//')]
        for number, (slot, bpsk) in enumerate(((slot_a, False), (slot_b, False),
                                               (slot_a, True), (slot_b, True))):
            got = np.array(words[number * args.points:(number + 1) * args.points])
            got = np.where(got >= 0x8000, got - 0x10000, got)
            expected = 256 * replica(memory, slot, args.points, bpsk)
            wrong = int(np.sum(got != expected))
            runs += 1
            failures += wrong != 0
            kind = 'BPSK' if bpsk else 'BOC(1,1)'
            print(f'slot {slot} {kind}: {wrong} of {args.points} samples differ: '
                  f'{"pass" if wrong == 0 else "FAIL"}')
    print(f'{runs - failures} passed, {failures} failed')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
"""Compare dm_trk_cordic results with the iteration rule of the dm_trk
specification and with floating-point atan2, magnitude and division."""
import math
import sys

ATAN = [round(2**20 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(16)]
GAIN = math.prod(math.sqrt(1 + 2.0**(-2 * i)) for i in range(16))


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def model(linear, x, y):
    x, y, z = x * 4, y * 4, 0
    if not linear and x < 0:
        z = -(1 << 19) if y < 0 else (1 << 19)
        x, y = -x, -y
    for i in range(16):
        up = y >= 0
        if linear:
            y, z = (y - (x >> i), z + (32768 >> i)) if up else (y + (x >> i), z - (32768 >> i))
        else:
            x, y, z = ((x + (y >> i), y - (x >> i), z + ATAN[i]) if up else
                       (x - (y >> i), y + (x >> i), z - ATAN[i]))
    angle = (z >> 4) & 0xFFFF
    quot = max(-32767, min(32767, z))
    return angle, (x >> 2) & 0x3FFFF, quot


def main(path):
    lines = [l.split() for l in open(path) if l[:1].isdigit()]
    if len(lines) < 1000:
        print(f"FAIL: only {len(lines)} results")
        return 1
    errors = 0
    worst_angle = worst_quot = worst_mag = 0.0
    for fields in lines:
        linear, x, y, angle, mag, quot = (int(f) for f in fields)
        expected = model(linear, x, y)
        seen = (angle, mag, wrap(quot, 16))
        if linear:
            seen = (expected[0], expected[1], seen[2])
            if seen[2] != expected[2]:
                errors += 1
            worst_quot = max(worst_quot, abs(seen[2] / 32768 - y / x))
        else:
            if seen[:2] != expected[:2]:
                errors += 1
            # small vectors are dominated by input quantization
            if math.hypot(x, y) >= 2048:
                # table rounding and the final floor give 1.5 LSB, and the
                # truncated shifts can move y by 4 input LSB in all
                truth = math.atan2(y, x) / (2 * math.pi) * 65536
                bound = 1.5 + 4 / math.hypot(x, y) / (2 * math.pi) * 65536
                worst_angle = max(worst_angle, abs(wrap(round(angle - truth), 16)) / bound)
                worst_mag = max(worst_mag, abs(mag / GAIN - math.hypot(x, y)) / math.hypot(x, y))
        if errors and errors < 5 and seen != expected:
            print("mismatch", fields, expected)
    print(f"{len(lines)} results, {errors} mismatches, worst angle error {worst_angle:.2f} of its bound, "
          f"worst quotient error {worst_quot:.2e}, worst relative magnitude error {worst_mag:.2e}")
    ok = errors == 0 and worst_angle <= 1 and worst_quot <= 2**-13 and worst_mag <= 2**-10
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

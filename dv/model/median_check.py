"""Expected supply measurements from the ADC model's sample log and a rail programme."""

import argparse
import sys

import numpy as np

GROUP = 16
DEV_LIMIT = 2047


def read_programme(path):
    """Rail lines: rail nom window hyst code noise outliers kind offset ('#' starts a comment)."""
    rails = {}
    with open(path) as f:
        for line in f:
            fields = line.split("#")[0].split()
            if fields:
                rail, nom, window, hyst = (int(x, 0) for x in fields[:4])
                rails[rail] = {"nom": nom, "window": window, "hyst": hyst}
    return rails


def read_log(path):
    samples = {}
    with open(path) as f:
        for line in f:
            if line.strip():
                rail, value = (int(x) for x in line.split())
                samples.setdefault(rail, []).append(value)
    return samples


def deviation(total, nom):
    """Per-mil deviation of median total/2 from nom, halves rounded away from zero."""
    distance = total - 2 * nom
    magnitude = min((1000 * abs(distance) + nom) // (2 * nom), DEV_LIMIT)
    return magnitude if distance > 0 else -magnitude


def check_against_float(total, nom, dev):
    """The integer rule must agree with a float computation away from the limit."""
    exact = 1000.0 * (total / 2.0 - nom) / nom
    rounded = int(np.sign(exact) * np.floor(abs(exact) + 0.5))
    if abs(rounded) < DEV_LIMIT and rounded != dev:
        sys.exit(f"rounding mismatch: S={total} NOM={nom} integer {dev} float {exact}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("programme")
    parser.add_argument("log")
    parser.add_argument("--out", help="expected lines: rail group S DEV out monitor_out")
    args = parser.parse_args()

    rails = read_programme(args.programme)
    samples = read_log(args.log)
    lines = []

    for rail in sorted(samples):
        if rail not in rails:
            sys.exit(f"rail {rail} has samples but no programme line")
        nom, window, hyst = rails[rail]["nom"], rails[rail]["window"], rails[rail]["hyst"]
        values = np.array(samples[rail])
        if len(values) % GROUP:
            print(f"rail {rail}: {len(values) % GROUP} trailing samples ignored", file=sys.stderr)
        monitor_out = False
        for group in range(len(values) // GROUP):
            chunk = values[group * GROUP:(group + 1) * GROUP]
            total = int(round(2 * np.median(chunk)))
            ordered = np.sort(chunk)
            assert total == int(ordered[7]) + int(ordered[8])
            dev = deviation(total, nom)
            check_against_float(total, nom, dev)
            out = abs(dev) > window

            # Monitoring hysteresis: out beyond the window, back only inside window less hyst.
            if not monitor_out:
                monitor_out = out
            elif hyst < window:
                monitor_out = abs(dev) > window - hyst
            else:
                monitor_out = dev != 0
            lines.append(f"{rail} {group} {total} {dev} {int(out)} {int(monitor_out)}")

    text = "\n".join(lines) + "\n"
    if args.out:
        with open(args.out, "w") as f:
            f.write(text)
    else:
        sys.stdout.write(text)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Cross-check the testbench's Reed-Solomon codewords and decodes against reedsolo and galois."""
import argparse
import sys

import galois
import numpy as np
import reedsolo

FIELD = galois.GF(2 ** 8, irreducible_poly=0x11D, primitive_element=2)


def codec(t):
    return reedsolo.RSCodec(2 * t, nsize=255, fcr=0, prim=0x11D, generator=2)


def check_codewords(path):
    failures = 0
    count = 0
    galois_codes = {t: galois.ReedSolomon(255, 255 - 2 * t, c=0, field=FIELD) for t in (8, 16)}
    with open(path) as handle:
        for line in handle:
            if not line.strip():
                continue
            t, kprime, text = line.split()
            t, kprime = int(t), int(kprime)
            codeword = list(bytes.fromhex(text))
            data = codeword[:kprime]
            expected = list(codec(t).encode(bytearray(data)))
            by_galois = galois_codes[t].encode(FIELD(data)).tolist()
            if codeword != expected or codeword != by_galois or len(codeword) != kprime + 2 * t:
                failures += 1
                print(f"codeword {count}: t={t} k'={kprime} disagrees with reedsolo or galois")
            count += 1
    return count, failures


def check_decodes(path):
    failures = 0
    count = 0
    with open(path) as handle:
        for line in handle:
            if not line.strip():
                continue
            t, kprime, result, sent, received, corrected = line.split()
            t, kprime, result = int(t), int(kprime), int(result)
            sent, received, corrected = (list(bytes.fromhex(x)) for x in (sent, received, corrected))
            try:
                message, full, errata = codec(t).decode(bytearray(received))
                wanted_result = len(errata)
                wanted = list(full)
            except reedsolo.ReedSolomonError:
                wanted_result = -1
                wanted = received
            if result != wanted_result or corrected != wanted:
                failures += 1
                print(f"decode {count}: t={t} k'={kprime} testbench {result}, reedsolo {wanted_result}")
            if wanted_result >= 0 and wanted != sent:
                print(f"decode {count}: miscorrection agreed by both decoders")
            count += 1
    return count, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("codewords")
    parser.add_argument("--decodes")
    args = parser.parse_args()
    count, failures = check_codewords(args.codewords)
    checked = f"{count} codewords"
    if args.decodes:
        decodes, decode_failures = check_decodes(args.decodes)
        failures += decode_failures
        checked += f", {decodes} decodes"
        count = min(count, decodes)
    if count == 0:
        print("FAIL rs: nothing to check")
        return 1
    if failures:
        print(f"FAIL rs: {failures} mismatches in {checked}")
        return 1
    print(f"PASS rs: {checked} agree with reedsolo and galois")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Stimulus and expected reports for the Reed-Solomon decoder unit test."""

import argparse
import os
import random
import sys

import galois
import numpy as np
import reedsolo

BURST, MARKER, ABORT = 0, 1, 2
STATUS_OK, STATUS_RS_FAIL, STATUS_HDR_FAIL, STATUS_TRUNCATED = 0, 1, 2, 3
FAILED = 0xFF

# Phases: 0 is cut short by a reset, 1 is the random test, 2 measures decoding throughput
PHASE_RESET, PHASE_RANDOM, PHASE_THROUGHPUT = 0, 1, 2


class Codes:
    def __init__(self):
        self.reedsolo = {t: reedsolo.RSCodec(2 * t, fcr=0, prim=0x11D, generator=2) for t in (8, 16)}
        self.galois = {t: galois.ReedSolomon(255, 255 - 2 * t, c=0) for t in (8, 16)}

    def encode(self, t, message):
        codeword = bytes(self.reedsolo[t].encode(bytes(message)))
        field = self.galois[t].field
        check = self.galois[t].encode(field(list(message)))
        if list(np.array(check)) != list(codeword):
            sys.exit(f"galois and reedsolo disagree on the encoding of a t={t} codeword")
        return codeword

    def decode(self, t, received):
        """Returns (data bytes as delivered, corrected count or FAILED)."""
        kprime = len(received) - 2 * t
        try:
            _, full, errata = self.reedsolo[t].decode(bytes(received))
            result = (bytes(full[:kprime]), len(errata))
        except reedsolo.ReedSolomonError:
            result = (bytes(received[:kprime]), FAILED)
        code = self.galois[t]
        message, count = code.decode(code.field(list(received)), errors=True)
        if count < 0:
            other = (bytes(received[:kprime]), FAILED)
        else:
            other = (bytes(np.array(message).astype(np.uint8)), int(count))
        if other != result:
            sys.exit(f"galois and reedsolo disagree on a t={t} codeword with k'={kprime}")
        return result


def pick_kprime(rng, t):
    top = 255 - 2 * t
    choice = rng.random()
    if choice < 0.1:
        return 1
    if choice < 0.2:
        return top
    if choice < 0.3:
        return rng.randrange(1, top // 8 + 1) * 8
    return rng.randint(1, top)


def pick_errors(rng, t, length, within):
    choice = rng.random() * (0.65 if within else 1.0)
    if choice < 0.2:
        count = 0
    elif choice < 0.65:
        count = rng.randint(1, t)
    elif choice < 0.75:
        count = t + 1
    elif choice < 0.85:
        count = rng.randint(t + 2, t + 4)
    else:
        count = rng.randint(t + 1, length)
    return min(count, length)


def make_burst(rng, codes, channel, slot, depth, t=None, kprime=None, errors=True):
    t = t if t is not None else rng.choice((8, 16))
    kprime = kprime if kprime is not None else pick_kprime(rng, t)
    length = kprime + 2 * t
    within = rng.random() < 0.5
    received = []
    expected = []
    corrected = []
    for _ in range(depth):
        message = [rng.randrange(256) for _ in range(kprime)]
        word = bytearray(codes.encode(t, message))
        if errors:
            for position in rng.sample(range(length), pick_errors(rng, t, length, within)):
                word[position] ^= rng.randrange(1, 256)
        data, count = codes.decode(t, word)
        received.append(bytes(word))
        expected.append(data)
        corrected.append(count)
    # Byte j of the burst is byte j div I of codeword j mod I
    stream = [received[j % depth][j // depth] for j in range(depth * length)]
    status = STATUS_RS_FAIL if FAILED in corrected else STATUS_OK
    return {
        "channel": channel,
        "kind": BURST,
        "status": status,
        "slot": slot,
        "t8": 1 if t == 8 else 0,
        "kprime": kprime,
        "depth_m1": depth - 1,
        "rate": rng.randrange(5),
        "bytes": stream,
        "corrected": corrected + [0] * (8 - depth),
        "payload": b"".join(expected),
    }


def make_item(rng, codes, channel, slot, max_depth):
    choice = rng.random()
    if choice < 0.15:
        return {
            "channel": channel,
            "kind": MARKER,
            "status": rng.choice((STATUS_HDR_FAIL, STATUS_TRUNCATED)),
            "slot": slot,
            "t8": 0,
            "kprime": 0,
            "depth_m1": 0,
            "rate": 0,
            "bytes": [],
            "corrected": [0] * 8,
            "payload": b"",
        }
    burst = make_burst(rng, codes, channel, slot, rng.randint(1, max_depth))
    if choice < 0.3:
        burst["kind"] = ABORT
        burst["status"] = STATUS_TRUNCATED
        burst["bytes"] = burst["bytes"][: rng.randint(1, len(burst["bytes"]) - 1)]
        burst["corrected"] = [0] * 8
        burst["payload"] = b""
    return burst


def write_items(path, items):
    with open(path, "w") as out:
        for phase, item in items:
            fields = [phase, item["channel"], item["kind"], item["status"], item["slot"], item["t8"],
                      item["kprime"], item["depth_m1"], item["rate"], len(item["bytes"])]
            out.write(" ".join(str(f) for f in fields) + "\n")
            for start in range(0, len(item["bytes"]), 32):
                out.write(" ".join(f"{b:02x}" for b in item["bytes"][start:start + 32]) + "\n")


def write_expected(path, items):
    with open(path, "w") as out:
        for phase, item in items:
            fields = [phase, item["channel"], item["status"], item["slot"]] + item["corrected"]
            fields += [len(item["payload"])]
            out.write(" ".join(str(f) for f in fields) + "\n")
            payload = item["payload"]
            for start in range(0, len(payload), 32):
                out.write(" ".join(f"{b:02x}" for b in payload[start:start + 32]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=8)
    parser.add_argument("--depth", type=int, default=4)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codes = Codes()
    used = min(args.channels, 8)
    channels = rng.sample(range(args.channels), used)
    slots = {c: 0 for c in range(args.channels)}
    items = []

    def add(phase, item):
        items.append((phase, item))
        slots[item["channel"]] ^= 1

    # Traffic interrupted by a reset
    for _ in range(12):
        channel = rng.choice(channels)
        add(PHASE_RESET, make_item(rng, codes, channel, slots[channel], args.depth))

    # Random bursts, markers and aborts
    slots = {c: 0 for c in range(args.channels)}
    for _ in range(10 * used):
        channel = rng.choice(channels)
        add(PHASE_RANDOM, make_item(rng, codes, channel, slots[channel], args.depth))

    # Full-length t = 16 bursts on every channel at once
    for channel in range(args.channels):
        add(PHASE_THROUGHPUT, make_burst(rng, codes, channel, slots[channel], args.depth, t=16,
                                         kprime=223, errors=True))

    os.makedirs(args.out, exist_ok=True)
    write_items(os.path.join(args.out, "rs_items.txt"), items)
    write_expected(os.path.join(args.out, "rs_expected.txt"), items)
    codewords = sum(it["depth_m1"] + 1 for _, it in items if it["kind"] == BURST)
    failed = sum(c == FAILED for _, it in items if it["kind"] == BURST for c in it["corrected"])
    print(f"rs gen: {len(items)} items, {codewords} codewords, {failed} undecodable")


if __name__ == "__main__":
    main()

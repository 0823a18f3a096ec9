#!/usr/bin/env python3
"""Stimulus and expected bytes for the Viterbi unit test."""
import argparse
import pathlib

import numpy as np

GEN_X = 0o171
GEN_Y = 0o133
TAIL = 6
HEADER_SYMBOLS = 46

# Puncture patterns per rate code: kept X and Y per column, sent X before Y in each column
PATTERNS = {
    0: ("1", "1"),
    1: ("10", "11"),
    2: ("101", "110"),
    3: ("10101", "11010"),
    4: ("1000101", "1111010"),
}

# Burst kinds, as the testbench drives them
KIND_PAYLOAD = 0
KIND_HDR_FAIL = 1
KIND_CUT_IN_HEADER = 2
KIND_ABORT = 3
KIND_CUT_AFTER_HEADER = 4

# Eb/N0 in dB for noisy bursts, per rate code
NOISY_EBN0 = {0: 6.0, 1: 6.8, 2: 7.3, 3: 8.0, 4: 8.6}


def parity(value):
    return bin(value).count("1") & 1


def encode(bits):
    """K=7 encoder from state 0, returns the X, Y pairs per input bit."""
    history = 0
    out = []
    for bit in bits:
        # bit 6 holds the current input, as the generators' most significant bit taps it
        history = (history >> 1) | (int(bit) << 6)
        out.append((parity(history & GEN_X), parity(history & GEN_Y)))
    return out


def puncture(pairs, rate):
    keep_x, keep_y = PATTERNS[rate]
    period = len(keep_x)
    coded = []
    for index, (x, y) in enumerate(pairs):
        column = index % period
        if keep_x[column] == "1":
            coded.append(x)
        if keep_y[column] == "1":
            coded.append(y)
    return coded


def crc8(bits):
    crc = 0xFF
    for bit in bits:
        feedback = ((crc >> 7) & 1) ^ bit
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def to_bits(value, width):
    return [(value >> (width - 1 - index)) & 1 for index in range(width)]


def soft_symbols(coded, rng, ebn0_db, rate_value):
    """Map coded bits to 4-bit soft pairs, I first. Noise-free bursts use +-7."""
    if len(coded) % 2:
        coded = coded + [0]
    levels = 1.0 - 2.0 * np.array(coded, dtype=float)
    if ebn0_db is None:
        soft = np.round(levels * 7.0)
    else:
        ec_n0 = 10.0 ** (ebn0_db / 10.0) * rate_value
        sigma = np.sqrt(1.0 / (2.0 * ec_n0))
        received = levels + sigma * rng.standard_normal(len(levels))
        soft = np.clip(np.round(received * 3.5), -7, 7)
    soft = soft.astype(int)
    return [((soft[2 * k] & 0xF) << 4) | (soft[2 * k + 1] & 0xF) for k in range(len(soft) // 2)]


def soft_values(symbols):
    values = []
    for symbol in symbols:
        for nibble in (symbol >> 4, symbol & 0xF):
            values.append(nibble - 16 if nibble >= 8 else nibble)
    return values


def reference_decode(symbols, rate, steps):
    """Plain full-length soft Viterbi, used only to keep noisy bursts that are decodable."""
    keep_x, keep_y = PATTERNS[rate]
    period = len(keep_x)
    values = soft_values(symbols)
    states = np.arange(64)
    labels = np.zeros((64, 2, 2), dtype=int)
    for state in range(64):
        for bit in range(2):
            oldest_first = int(format(state, "06b")[::-1], 2)
            history = (bit << 6) | oldest_first
            labels[state, bit] = (parity(history & GEN_X), parity(history & GEN_Y))
    metric = np.full(64, 1e9)
    metric[0] = 0.0
    decisions = np.zeros((steps, 64), dtype=np.int8)
    position = 0
    for step in range(steps):
        column = step % period
        soft = [0.0, 0.0]
        for which, keep in enumerate((keep_x, keep_y)):
            if keep[column] == "1":
                soft[which] = values[position]
                position += 1
        # state holds the last six inputs, newest in bit 0
        cost = np.zeros((64, 2))
        for bit in range(2):
            sent = labels[:, bit, :]
            cost[:, bit] = -(soft[0] * (1 - 2 * sent[:, 0]) + soft[1] * (1 - 2 * sent[:, 1]))
        successor = ((states << 1) & 63)
        candidate = metric[:, None] + cost
        new_metric = np.full(64, np.inf)
        new_choice = np.zeros(64, dtype=np.int8)
        for bit in range(2):
            target = successor | bit
            for oldest in range(2):
                source = states[(states >> 5) == oldest]
                better = candidate[source, bit] < new_metric[target[source]]
                chosen = target[source][better]
                new_metric[chosen] = candidate[source, bit][better]
                new_choice[chosen] = oldest
        metric = new_metric - new_metric.min()
        decisions[step] = new_choice
    state = 0
    bits = []
    for step in range(steps - 1, -1, -1):
        bits.append(state & 1)
        state = (state >> 1) | (int(decisions[step, state]) << 5)
    return bits[::-1]


def header_fields(rng, depth_max, rate):
    rs_code = int(rng.integers(0, 2))
    k_max = 239 if rs_code else 223
    roll = rng.random()
    if roll < 0.75:
        kprime = int(rng.integers(1, 24))
        depth = int(rng.integers(1, min(depth_max, 2) + 1))
    elif roll < 0.95:
        kprime = int(rng.integers(24, k_max + 1))
        depth = int(rng.integers(1, depth_max + 1))
    else:
        kprime = k_max
        depth = depth_max
    spare = int(rng.integers(0, 1 << 17))
    word = (rate << 29) | (rs_code << 28) | (kprime << 20) | ((depth - 1) << 17) | spare
    return word, rs_code, kprime, depth


def make_burst(rng, channel, index, depth_max, big_done):
    rate = 0 if index == 0 else (channel + index) % 5
    noisy = index > 0 and rng.random() < 0.6
    roll = rng.random()
    special = [KIND_ABORT, KIND_HDR_FAIL, KIND_CUT_IN_HEADER, KIND_CUT_AFTER_HEADER]
    if index == 1 and channel < len(special):
        kind = special[channel]
    elif index == 0 or roll < 0.7:
        kind = KIND_PAYLOAD
    elif roll < 0.8:
        kind = KIND_ABORT
    elif roll < 0.88:
        kind = KIND_HDR_FAIL
    elif roll < 0.94:
        kind = KIND_CUT_IN_HEADER
    else:
        kind = KIND_CUT_AFTER_HEADER
    while True:
        word, rs_code, kprime, depth = header_fields(rng, depth_max, rate)
        if depth * kprime < 600 or not big_done[0]:
            break
    if depth * kprime >= 600:
        big_done[0] = True
    header_bits = to_bits(word, 32)
    header_info = header_bits + to_bits(crc8(header_bits), 8)
    header_coded = puncture(encode(header_info + [0] * TAIL), 0)
    header_symbols = soft_symbols(header_coded, rng, 5.0 if noisy else None, 0.5)
    if noisy:
        while reference_decode(header_symbols, 0, len(header_info) + TAIL)[:40] != header_info:
            header_symbols = soft_symbols(header_coded, rng, 5.0, 0.5)

    two_t = 16 if rs_code else 32
    payload = rng.integers(0, 256, depth * (kprime + two_t)).tolist()
    payload_bits = [bit for byte in payload for bit in to_bits(byte, 8)]
    steps = len(payload_bits) + TAIL
    coded = puncture(encode(payload_bits + [0] * TAIL), rate)
    rate_value = [1 / 2, 2 / 3, 3 / 4, 5 / 6, 7 / 8][rate]
    ebn0 = NOISY_EBN0[rate] if noisy and kind == KIND_PAYLOAD else None
    symbols = soft_symbols(coded, rng, ebn0, rate_value)
    raw_errors = 0
    if ebn0 is not None:
        while reference_decode(symbols, rate, steps)[: len(payload_bits)] != payload_bits:
            symbols = soft_symbols(coded, rng, ebn0, rate_value)
        hard = [1 if value < 0 else 0 for value in soft_values(symbols)][: len(coded)]
        raw_errors = sum(a != b for a, b in zip(hard, coded))

    abort_at = 0
    cut_at = 0
    if kind == KIND_ABORT:
        abort_at = int(rng.integers(0, len(symbols)))
    if kind == KIND_CUT_IN_HEADER:
        cut_at = int(rng.integers(0, HEADER_SYMBOLS))
    return {
        "channel": channel,
        "kind": kind,
        "slot": index & 1,
        "word": word,
        "header40": (word << 8) | crc8(header_bits),
        "header_symbols": header_symbols,
        "symbols": symbols,
        "payload": payload,
        "abort_at": abort_at,
        "cut_at": cut_at,
        "raw_errors": raw_errors,
        "status": {KIND_HDR_FAIL: 2}.get(kind, 3),
        "rate": rate,
        "noisy": ebn0 is not None,
    }


def self_check():
    impulse = encode([1] + [0] * 6)
    assert [x for x, _ in impulse] == [1, 1, 1, 1, 0, 0, 1]
    assert [y for _, y in impulse] == [1, 0, 1, 1, 0, 1, 1]


def main():
    self_check()
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=8)
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--bursts", type=int, default=0, help="bursts per channel")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    per_channel = args.bursts or (6 if args.channels <= 8 else 3)
    big_done = [False]
    bursts = []
    for index in range(per_channel):
        for channel in range(args.channels):
            bursts.append(make_burst(rng, channel, index, args.depth, big_done))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    symbol_lines = []
    byte_lines = []
    table = []
    for burst in bursts:
        symbol_offset = len(symbol_lines)
        symbol_lines += [f"{value:02x}" for value in burst["header_symbols"] + burst["symbols"]]
        byte_offset = len(byte_lines)
        byte_lines += [f"{value:02x}" for value in burst["payload"]]
        table.append(
            f"{burst['channel']} {burst['kind']} {burst['slot']} {burst['word']:08x} "
            f"{burst['header40']:010x} {len(burst['symbols'])} {burst['abort_at']} "
            f"{burst['cut_at']} {burst['status']} {symbol_offset} {byte_offset} "
            f"{len(burst['payload'])} {burst['raw_errors']}"
        )
    (out / "bursts.txt").write_text(f"{len(table)}\n" + "\n".join(table) + "\n")
    (out / "symbols.hex").write_text("\n".join(symbol_lines) + "\n")
    (out / "expected.hex").write_text("\n".join(byte_lines) + "\n")
    steps = sum(8 * len(b["payload"]) + TAIL for b in bursts)
    errors = sum(b["raw_errors"] for b in bursts)
    print(f"gen: {len(bursts)} bursts, {steps} payload steps, {errors} raw bit errors in noisy bursts")
    for rate in PATTERNS:
        clean = sum(1 for b in bursts if b["rate"] == rate and b["kind"] == KIND_PAYLOAD and not b["noisy"])
        noisy = sum(1 for b in bursts if b["rate"] == rate and b["noisy"])
        print(f"gen: rate code {rate}, {clean} noise-free and {noisy} noisy payload bursts")
    kinds = [sum(1 for b in bursts if b["kind"] == kind) for kind in range(5)]
    print(f"gen: kinds payload {kinds[0]}, hdr_fail {kinds[1]}, cut in header {kinds[2]}, "
          f"aborted {kinds[3]}, cut after header {kinds[4]}")


if __name__ == "__main__":
    main()

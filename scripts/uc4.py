#!/usr/bin/env python3
"""Use case 4: soft-decoder frame error rate against a floating-point min-sum.

generate   writes the codeword sets dv/tests/cases/uc4/rber_*.bin.gz (fixed seed)
reference  decodes them with a NumPy floating-point layered min-sum
compare    reads the tb_ms logs of the RTL runs and prints the figures
"""

import argparse
import gzip
import pathlib
import re
import struct
import sys
import zlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT))
import ldpc_gen  # noqa: E402

CASES = ROOT.parent / "dv" / "tests" / "cases" / "uc4"
SEED = 4
CODEWORDS = 2000
POOL = 16
RBER_POINTS = (1.1e-2, 1.2e-2, 1.3e-2)
CIRC = 256
COLS = 144
ROWS = 12
CW_BYTES = 4608
INFO_BYTES = 4224
MAX_ITER = 20
NORM = 12

# Die model: a bit is weak with probability P_CAP and has a weakness uniform
# in [0, P_CAP); a read whose error rate is p flips the weak bits below p.
# Read 0 is at the default offset (curve value 1), reads 1 and 2 at P1 = FEh
# and 02h (0.5 and 2.5), all clipped at P_CAP.
P_CAP = 0.02
OFFSET_MULT = (1.0, 0.5, 2.5)

# LLR table: 0 and 7 can hide a bit that every read got wrong, so they get
# confidence 1. The mixed indices only occur on a correct read 1 and get 3.
# Index 1 and 6 never occur.
LLR_ENTRIES = (0b001, 0b000, 0b111, 0b111, 0b011, 0b011, 0b100, 0b101)
LLR_TABLE = sum(entry << (3 * index) for index, entry in enumerate(LLR_ENTRIES))

MAGIC = b"MNFUC4\0\0"


def case_path(rber):
    return CASES / ("rber_%.2e.bin.gz" % rber)


def to_bytes(bits):
    """Bits (COLS, CIRC) to the codeword image, bit k of word j in byte 32j + k/8."""
    return np.packbits(bits.reshape(COLS, CIRC // 8, 8)[:, :, ::-1], axis=2).reshape(-1).tobytes()


def to_bits(image):
    raw = np.frombuffer(image, dtype=np.uint8).reshape(COLS, CIRC // 8, 1)
    return np.unpackbits(raw, axis=2)[:, :, ::-1].reshape(COLS, CIRC)


def fill_crc(data):
    for sector in range(8):
        crc = zlib.crc32(bytes(data[512 * sector:512 * sector + 512]))
        crc = zlib.crc32(bytes(data[4096 + 16 * sector:4096 + 16 * sector + 12]), crc)
        data[4096 + 16 * sector + 12:4096 + 16 * sector + 16] = struct.pack("<I", crc)


def generate():
    columns, shifts, phi_inv, _ = ldpc_gen.build()
    rng = np.random.default_rng(SEED)
    pool = []
    for _ in range(POOL):
        data = bytearray(rng.integers(0, 256, CW_BYTES, dtype=np.uint8).tobytes())
        fill_crc(data)
        info = to_bits(bytes(data))[:ldpc_gen.INFO_COLS]
        codeword = ldpc_gen.encode(columns, shifts, phi_inv, info)
        assert ldpc_gen.syndrome_zero(columns, shifts, codeword)
        image = to_bytes(codeword)
        assert image[:INFO_BYTES] == bytes(data[:INFO_BYTES])
        pool.append(image)
    CASES.mkdir(parents=True, exist_ok=True)
    bits = COLS * CIRC
    for rber in RBER_POINTS:
        limits = [min(P_CAP, rber * m) for m in OFFSET_MULT]
        out = [MAGIC, struct.pack("<III4d", CODEWORDS, POOL, LLR_TABLE, rber, *limits)]
        out += pool
        for _ in range(CODEWORDS):
            weak = np.flatnonzero(rng.random(bits) < P_CAP)
            weakness = rng.random(weak.size) * P_CAP
            mask = sum((weakness < limit).astype(np.uint8) << n for n, limit in enumerate(limits))
            keep = mask != 0
            positions = weak[keep].astype("<u2")
            out.append(struct.pack("<HH", int(rng.integers(POOL)), positions.size))
            out.append(positions.tobytes())
            out.append(mask[keep].astype(np.uint8).tobytes())
        with gzip.GzipFile(case_path(rber), "wb", mtime=0) as handle:
            handle.write(b"".join(out))
        print("uc4: wrote %s" % case_path(rber).relative_to(ROOT.parent))


def read_case(rber):
    blob = gzip.open(case_path(rber), "rb").read()
    if blob[:8] != MAGIC:
        raise SystemExit("uc4: %s is not a codeword set" % case_path(rber))
    count, pool_size, table, _, *_ = struct.unpack_from("<III4d", blob, 8)
    offset = 8 + struct.calcsize("<III4d")
    pool = [to_bits(blob[offset + CW_BYTES * i:offset + CW_BYTES * (i + 1)]) for i in range(pool_size)]
    offset += CW_BYTES * pool_size
    cases = []
    for _ in range(count):
        index, size = struct.unpack_from("<HH", blob, offset)
        offset += 4
        positions = np.frombuffer(blob, dtype="<u2", count=size, offset=offset).astype(np.int64)
        offset += 2 * size
        masks = np.frombuffer(blob, dtype=np.uint8, count=size, offset=offset)
        offset += size
        cases.append((index, positions, masks))
    return pool, table, cases


def layers():
    columns, shifts, _, _ = ldpc_gen.build()
    result = [[] for _ in range(ROWS)]
    for column in range(COLS):
        for row, shift in zip(columns[column], shifts[column]):
            result[row].append((column, shift))
    return [sorted(layer) for layer in result]


def decode_batch(llr, layer_list):
    """Layered normalized min-sum in floating point over a batch (B, COLS, CIRC)."""
    batch = llr.shape[0]
    posterior = llr.astype(np.float64)
    messages = [np.zeros((len(layer), batch, CIRC)) for layer in layer_list]
    done = np.zeros(batch, dtype=bool)
    decided = posterior < 0
    for _ in range(MAX_ITER):
        for layer, r_old in zip(layer_list, messages):
            q = np.stack([np.roll(posterior[:, column], -shift, axis=1) for column, shift in layer])
            q -= r_old
            magnitude = np.abs(q)
            first = np.argmin(magnitude, axis=0)
            min1 = np.take_along_axis(magnitude, first[None], axis=0)[0]
            np.put_along_axis(magnitude, first[None], np.inf, axis=0)
            min2 = magnitude.min(axis=0)
            negative = q < 0
            product = np.logical_xor.reduce(negative, axis=0)
            position = np.arange(len(layer))[:, None, None]
            size = np.where(position == first[None], min2[None], min1[None]) * (NORM / 16.0)
            r_new = np.where(negative ^ product[None], -size, size)
            r_new[:, done] = r_old[:, done]
            r_old[...] = r_new
            for (column, shift), q_entry, r_entry in zip(layer, q, r_new):
                update = np.roll(q_entry + r_entry, shift, axis=1)
                posterior[~done, column] = update[~done]
        decided = posterior < 0
        failing = np.zeros(batch, dtype=bool)
        for layer in layer_list:
            syndrome = np.zeros((batch, CIRC), dtype=bool)
            for column, shift in layer:
                syndrome ^= np.roll(decided[:, column], -shift, axis=1)
            failing |= syndrome.any(axis=1)
        done |= ~failing
        if done.all():
            break
    return decided


def reference(points, limit):
    layer_list = layers()
    for rber in points:
        pool, table, cases = read_case(rber)
        cases = cases[:limit] if limit else cases
        values = np.array([(-1 if (table >> (3 * i + 2)) & 1 else 1) * (4 * ((table >> (3 * i)) & 3) + 2)
                           for i in range(8)], dtype=np.float64)
        errors = 0
        hard = 0
        for start in range(0, len(cases), 200):
            chunk = cases[start:start + 200]
            sent = np.stack([pool[index] for index, _, _ in chunk])
            index = np.zeros((len(chunk), COLS * CIRC), dtype=np.int64)
            for n, (_, positions, masks) in enumerate(chunk):
                index[n, positions] = masks
            index = index.reshape(len(chunk), COLS, CIRC) ^ (sent.astype(np.int64) * 7)
            hard += int(((index & 1) != sent).sum())
            decided = decode_batch(values[index], layer_list)
            errors += int((decided != sent.astype(bool)).any(axis=(1, 2)).sum())
        print("NUMPY RBER %.2e: %d codewords, %.1f bit errors, %d frame errors, FER %.4f"
              % (rber, len(cases), hard / len(cases), errors, errors / len(cases)))


def compare(logs):
    numpy_fer = {}
    rtl = {}
    for path in logs:
        for line in pathlib.Path(path).read_text().splitlines():
            match = re.match(r"^NUMPY RBER (\S+): (\d+) codewords, .* FER (\S+)$", line)
            if match:
                numpy_fer[float(match.group(1))] = (int(match.group(2)), float(match.group(3)))
            match = re.match(r"^UC4 RBER (\S+): (\d+) codewords, (\d+) model mismatches, .* FER (\S+)$", line)
            if match:
                rtl[float(match.group(1))] = (int(match.group(2)), int(match.group(3)), float(match.group(4)))
    ok = True
    for rber in RBER_POINTS:
        if rber not in numpy_fer or rber not in rtl:
            print("UC4 RBER %.1e: FAIL, a run is missing" % rber)
            ok = False
            continue
        count, mismatches, fer = rtl[rber]
        reference_count, reference_fer = numpy_fer[rber]
        good = (count == CODEWORDS and reference_count == CODEWORDS and mismatches == 0
                and fer <= 2 * reference_fer and 0 < reference_fer < 1)
        ok &= good
        print("UC4 RBER %.1e: RTL FER %.4f, NumPy FER %.4f, ratio %s, target at most 2: %s"
              % (rber, fer, reference_fer, "%.2f" % (fer / reference_fer) if reference_fer else "n/a",
                 "PASS" if good else "FAIL"))
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("generate", "reference", "compare"))
    parser.add_argument("--rber", type=float, action="append", help="only this point")
    parser.add_argument("--limit", type=int, default=0, help="first codewords only")
    parser.add_argument("logs", nargs="*")
    args = parser.parse_args()
    if args.step == "generate":
        generate()
        return 0
    if args.step == "reference":
        reference(args.rber or RBER_POINTS, args.limit)
        return 0
    return compare(args.logs)


if __name__ == "__main__":
    sys.exit(main())

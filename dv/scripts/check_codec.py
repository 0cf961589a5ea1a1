#!/usr/bin/env python3
# Codec cross-check against reedsolo

import argparse
import ctypes
import pathlib
import random
import re
import subprocess
import sys
import tempfile

import reedsolo

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
CODES = ((182, 10), (208, 16))


def load_codec(folder):
    header = (MODEL / "dnd_codec.h").read_text()
    max_parity = int(re.search(r"#define DND_CODEC_MAX_PARITY (\d+)", header).group(1))
    library = pathlib.Path(folder) / "libdnd_codec.so"
    command = ["cc", "-std=c99", "-O2", "-Wall", "-Werror", "-shared", "-fPIC",
               str(MODEL / "dnd_codec.c"), "-o", str(library)]
    print("building:", " ".join(command[:-3]), "dnd_codec.c", flush=True)
    subprocess.run(command, check=True)

    class Result(ctypes.Structure):
        _fields_ = [("accept", ctypes.c_int),
                    ("error_count", ctypes.c_int),
                    ("erasure_count", ctypes.c_int),
                    ("reg_length", ctypes.c_int),
                    ("fix_count", ctypes.c_int),
                    ("fix_pos", ctypes.c_uint8 * max_parity),
                    ("fix_value", ctypes.c_uint8 * max_parity)]

    class Solver(ctypes.Structure):
        _fields_ = [("reg_length", ctypes.c_int),
                    ("degree", ctypes.c_int),
                    ("root_count", ctypes.c_int),
                    ("lambda_", ctypes.c_uint8 * (max_parity + 1)),
                    ("omega", ctypes.c_uint8 * max_parity)]

    codec = ctypes.CDLL(str(library))
    codec.dnd_codec_gf_mul.argtypes = [ctypes.c_uint8, ctypes.c_uint8]
    codec.dnd_codec_gf_mul.restype = ctypes.c_uint8
    codec.dnd_codec_gf_alpha.argtypes = [ctypes.c_int]
    codec.dnd_codec_gf_alpha.restype = ctypes.c_uint8
    codec.Result = Result
    codec.Solver = Solver
    return codec


class Codec:
    def __init__(self, library):
        self.library = library

    def encode(self, n, data):
        out = (ctypes.c_uint8 * n)()
        source = (ctypes.c_uint8 * len(data))(*data)
        if self.library.dnd_codec_encode(n, len(data), source, out) != 0:
            raise ValueError("encode refused its arguments")
        return list(out)

    def syndromes(self, n, parity, word):
        out = (ctypes.c_uint8 * parity)()
        source = (ctypes.c_uint8 * n)(*word)
        if self.library.dnd_codec_syndromes(n, parity, source, out) != 0:
            raise ValueError("syndromes refused their arguments")
        return list(out)

    def correct(self, n, parity, word, erasures):
        buffer = (ctypes.c_uint8 * n)(*word)
        positions = (ctypes.c_uint8 * max(1, len(erasures)))(*erasures)
        result = self.library.Result()
        if self.library.dnd_codec_correct(n, parity, buffer, len(erasures), positions,
                                          ctypes.byref(result)) != 0:
            raise ValueError("correct refused its arguments")
        fixes = [(result.fix_pos[i], result.fix_value[i]) for i in range(result.fix_count)]
        return list(buffer), result, fixes


    def solve(self, n, parity, word, erasures):
        syndromes = (ctypes.c_uint8 * parity)(*self.syndromes(n, parity, word))
        positions = (ctypes.c_uint8 * max(1, len(erasures)))(*erasures)
        solver = self.library.Solver()
        if self.library.dnd_codec_solve(n, parity, syndromes, len(erasures), positions,
                                        ctypes.byref(solver)) != 0:
            raise ValueError("solve refused its arguments")
        return solver

    def evaluate(self, poly, point):
        value = 0
        for coefficient in reversed(poly):
            value = self.library.dnd_codec_gf_mul(value, point) ^ coefficient
        return value


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL:", message, flush=True)
        return condition


def reedsolo_decode(rs, word, erasures):
    try:
        _, full, _ = rs.decode(bytearray(word), erase_pos=list(erasures))
        return list(full)
    except reedsolo.ReedSolomonError:
        return None


def damage(rng, n, codeword, errors, erasures, region=None):
    # Damage the word, erased bytes only by chance
    positions = rng.sample(region if region is not None else range(n), errors + erasures)
    erased = sorted(positions[:erasures])
    word = list(codeword)
    for p in erased:
        word[p] ^= rng.randrange(256)
    for p in positions[erasures:]:
        word[p] ^= rng.randrange(1, 256)
    return word, erased


def check_encoder(codec, tally, rng, n, parity, count):
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    for _ in range(count):
        data = [rng.randrange(256) for _ in range(n - parity)]
        ours = codec.encode(n, data)
        theirs = list(rs.encode(bytearray(data)))
        tally.check(ours == theirs, f"RS({n},{n - parity}) encoder differs for data {data[:8]}...")
        word = [rng.randrange(256) for _ in range(n)]
        reference = reedsolo.rs_calc_syndromes(bytearray(word), parity, fcr=0, generator=2)[1:]
        tally.check(codec.syndromes(n, parity, word) == list(reference),
                    f"RS({n},{n - parity}) syndromes differ")
        tally.check(not any(codec.syndromes(n, parity, ours)),
                    f"RS({n},{n - parity}) codeword has nonzero syndromes")


def check_within(codec, tally, rng, n, parity, count, region=None, label="random"):
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    for _ in range(count):
        codeword = codec.encode(n, [rng.randrange(256) for _ in range(n - parity)])
        erasure_count = rng.randrange(parity + 1)
        error_count = rng.randrange((parity - erasure_count) // 2 + 1)
        word, erased = damage(rng, n, codeword, error_count, erasure_count, region)
        ours, result, fixes = codec.correct(n, parity, word, erased)
        theirs = reedsolo_decode(rs, word, erased)
        case = f"RS({n},{n - parity}) {label} e={error_count} f={erasure_count}"
        if not tally.check(result.accept == 1 and ours == codeword, f"{case}: codec missed"):
            continue
        tally.check(theirs == codeword, f"{case}: reedsolo gave another word")
        wrong = [p for p in range(n) if word[p] != codeword[p] and p not in erased]
        tally.check(result.error_count == len(wrong) and result.erasure_count == erasure_count,
                    f"{case}: counts e={result.error_count} f={result.erasure_count}")
        expected = sorted(set(erased) | set(wrong))
        tally.check([p for p, _ in fixes] == expected and
                    all(value == word[p] ^ codeword[p] for p, value in fixes),
                    f"{case}: fix list {fixes}")


def check_beyond(codec, tally, rng, n, parity, count, classes):
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    for _ in range(count):
        codeword = codec.encode(n, [rng.randrange(256) for _ in range(n - parity)])
        weight = parity + 1 + rng.randrange(6)
        erasure_count = rng.randrange(min(parity, weight) + 1)
        if (weight - erasure_count) % 2:
            erasure_count = max(0, erasure_count - 1)
        error_count = (weight - erasure_count + 1) // 2
        word, erased = damage(rng, n, codeword, error_count, erasure_count)
        ours, result, _ = codec.correct(n, parity, word, erased)
        theirs = reedsolo_decode(rs, word, erased)

        # Check that an accepted word is a codeword inside the radius
        if result.accept:
            tally.check(not any(codec.syndromes(n, parity, ours)) and
                        2 * result.error_count + result.erasure_count <= parity,
                        f"RS({n},{n - parity}) accepted a non-codeword beyond capacity")
        else:
            tally.check(ours == word, f"RS({n},{n - parity}) rejected word was changed")

        # Match any reedsolo word inside the radius, which is the unique answer
        if theirs is not None:
            moved = sum(1 for p in range(n) if theirs[p] != word[p] and p not in erased)
            tally.check(2 * moved + erasure_count > parity or ours == theirs,
                        f"RS({n},{n - parity}) codec missed a word inside the radius")

        if not result.accept and theirs is None:
            kind = "both fail"
        elif result.accept and ours == theirs:
            kind = "same miscorrection" if ours != codeword else "same correction"
        elif result.accept and theirs is None:
            kind = "codec only decodes"
        elif not result.accept:
            kind = "reedsolo only, past 2e+f"
        else:
            kind = "different words"
        classes[kind] = classes.get(kind, 0) + 1


def check_directed(codec, tally, rng, n, parity):
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    code = f"RS({n},{n - parity})"
    codeword = codec.encode(n, [rng.randrange(256) for _ in range(n - parity)])

    # Decode clean words, with and without erasures
    for erasure_count in (0, parity // 2, parity):
        erased = sorted(rng.sample(range(n), erasure_count))
        ours, result, fixes = codec.correct(n, parity, codeword, erased)
        tally.check(result.accept == 1 and ours == codeword and result.error_count == 0 and
                    [p for p, _ in fixes] == erased and all(v == 0 for _, v in fixes),
                    f"{code} clean word with {erasure_count} erasures")

    # Check the solver's locator against the fixes of correctable words
    for _ in range(40):
        erasure_count = rng.randrange(parity + 1)
        word, erased = damage(rng, n, codeword, rng.randrange((parity - erasure_count) // 2 + 1),
                              erasure_count)
        _, result, fixes = codec.correct(n, parity, word, erased)
        solver = codec.solve(n, parity, word, erased)
        poly = list(solver.lambda_)
        tally.check(solver.reg_length == result.reg_length == solver.degree == len(fixes) and
                    poly[0] == 1 and
                    all(codec.evaluate(poly, codec.library.dnd_codec_gf_alpha(p - n + 1)) == 0
                        for p, _ in fixes),
                    f"{code} solver locator disagrees with the fixes")

    # Damage only the parity bytes
    parity_region = range(n - parity, n)
    check_within(codec, tally, rng, n, parity, 40, parity_region, "parity bytes")

    # Fill the erasure capacity, then go one symbol past it
    word, erased = damage(rng, n, codeword, 0, parity)
    ours, result, _ = codec.correct(n, parity, word, erased)
    tally.check(result.accept == 1 and ours == codeword, f"{code} {parity} erasures")
    word, erased = damage(rng, n, codeword, 1, parity - 1)
    ours, result, _ = codec.correct(n, parity, word, erased)
    theirs = reedsolo_decode(rs, word, erased)
    tally.check(ours != codeword and (not result.accept or theirs == ours),
                f"{code} one symbol past capacity decoded differently from reedsolo")

    # Put one error in the shortened region, where no valid position shows its root
    for depth in range(1, 256 - n):
        long_word = codec.encode(n + depth, [rng.randrange(1, 256)] + [0] * (n + depth - parity - 1))
        word = [a ^ b for a, b in zip(long_word[depth:], codeword)]
        ours, result, _ = codec.correct(n, parity, word, [])
        tally.check(not result.accept and result.reg_length == 1 and ours == word,
                    f"{code} shortened root at position -{depth} accepted")
        tally.check(reedsolo_decode(rs, word, []) is None,
                    f"{code} reedsolo decoded a shortened root at -{depth}")


def main():
    parser = argparse.ArgumentParser(description="Cross-check the C codec against reedsolo.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=1500, help="random words per code and side")
    args = parser.parse_args()

    tally = Tally()
    with tempfile.TemporaryDirectory() as folder:
        codec = Codec(load_codec(folder))
        for n, parity in CODES:
            rng = random.Random(args.seed * 1000 + n)
            code = f"RS({n},{n - parity})"

            print(f"{code}: encoder and syndromes", flush=True)
            check_encoder(codec, tally, rng, n, parity, 50)

            print(f"{code}: directed words", flush=True)
            check_directed(codec, tally, rng, n, parity)

            print(f"{code}: {args.words} random words within capacity", flush=True)
            check_within(codec, tally, rng, n, parity, args.words)

            print(f"{code}: {args.words} random words beyond capacity", flush=True)
            classes = {}
            check_beyond(codec, tally, rng, n, parity, args.words, classes)
            for kind in sorted(classes):
                print(f"  {kind:24s}{classes[kind]:6d}", flush=True)

    print(f"{tally.passed} passed, {tally.failed} failed", flush=True)
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())

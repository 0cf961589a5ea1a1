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


def load_model(folder):
    header = (MODEL / "dnd_model.h").read_text()
    max_parity = int(re.search(r"#define DND_MAX_PARITY (\d+)", header).group(1))
    library = pathlib.Path(folder) / "libdnd_model.so"
    command = ["cc", "-std=c11", "-O2", "-Wall", "-Werror", "-shared", "-fPIC",
               str(MODEL / "dnd_model.c"), str(MODEL / "dnd_codec.c"), "-o", str(library)]
    print("building:", " ".join(command[:-4]), "dnd_model.c dnd_codec.c", flush=True)
    subprocess.run(command, check=True)

    class Geometry(ctypes.Structure):
        _fields_ = [("rows", ctypes.c_int),
                    ("cols", ctypes.c_int),
                    ("row_parity", ctypes.c_int),
                    ("col_parity", ctypes.c_int),
                    ("streams", ctypes.c_int)]

    class Confidence(ctypes.Structure):
        _fields_ = [("cutoff", ctypes.c_int),
                    ("row_limit", ctypes.c_int),
                    ("col_limit", ctypes.c_int)]

    class RowList(ctypes.Structure):
        _fields_ = [("candidates", ctypes.c_int),
                    ("count", ctypes.c_int),
                    ("overflow", ctypes.c_int),
                    ("pos", ctypes.c_uint8 * max_parity),
                    ("rank", ctypes.c_uint8 * max_parity)]

    class FailedList(ctypes.Structure):
        _fields_ = [("count", ctypes.c_int),
                    ("held", ctypes.c_int),
                    ("row", ctypes.c_uint8 * max_parity),
                    ("key", ctypes.c_uint32 * max_parity)]

    class WordResult(ctypes.Structure):
        _fields_ = [("accept", ctypes.c_int),
                    ("errors", ctypes.c_int),
                    ("erasures", ctypes.c_int),
                    ("reg_length", ctypes.c_int),
                    ("fix_count", ctypes.c_int),
                    ("fix_pos", ctypes.c_uint8 * max_parity),
                    ("fix_value", ctypes.c_uint8 * max_parity)]

    model = ctypes.CDLL(str(library))
    model.Geometry = Geometry
    model.Confidence = Confidence
    model.RowList = RowList
    model.FailedList = FailedList
    model.WordResult = WordResult
    model.max_dim = int(re.search(r"#define DND_MAX_DIM (\d+)", header).group(1))
    model.policy = {name: int(value) for name, value in
                    re.findall(r"DND_ERASE_(NONE|FLAGS|FAILED|WEIGHTED) = (\d+)", header)}
    return model


class Model:
    def __init__(self, library, geometry):
        self.library = library
        self.geometry = library.Geometry(*geometry)

    def confidence(self, cutoff, row_limit, col_limit):
        return self.library.Confidence(cutoff, row_limit, col_limit)

    def row_erasures(self, ranks, confidence, policy):
        rank_array = (ctypes.c_uint8 * len(ranks))(*ranks)
        row_list = self.library.RowList()
        self.library.dnd_rank_list(rank_array, len(ranks), confidence.cutoff, self.geometry.row_parity,
                                   ctypes.byref(row_list))
        positions = (ctypes.c_uint8 * self.library.max_dim)()
        count = self.library.dnd_row_erasures(ctypes.byref(self.geometry), ctypes.byref(confidence), policy,
                                              ctypes.byref(row_list), positions)
        cut = self.library.dnd_row_cut(ctypes.byref(self.geometry), ctypes.byref(confidence), policy,
                                       ctypes.byref(row_list))
        return row_list, list(positions[:count]), cut

    def col_erasures(self, failed, confidence, policy):
        size = self.library.max_dim
        flags = (ctypes.c_uint8 * size)()
        lost = (ctypes.c_uint8 * size)()
        score = (ctypes.c_uint16 * size)()
        for row, (row_lost, row_score) in failed.items():
            flags[row] = 1
            lost[row] = row_lost
            score[row] = row_score
        failed_list = self.library.FailedList()
        self.library.dnd_failed_list(ctypes.byref(self.geometry), flags, lost, score, ctypes.byref(failed_list))
        in_order = (ctypes.c_uint8 * size)(*sorted(failed))
        positions = (ctypes.c_uint8 * size)()
        count = self.library.dnd_col_erasures(ctypes.byref(self.geometry), ctypes.byref(confidence), policy,
                                              ctypes.byref(failed_list), in_order, positions)
        cut = self.library.dnd_col_cut(ctypes.byref(self.geometry), ctypes.byref(confidence), policy,
                                       ctypes.byref(failed_list))
        return failed_list, list(positions[:count]), cut

    def decode(self, n, parity, word, erasures, cut):
        source = (ctypes.c_uint8 * n)(*word)
        positions = (ctypes.c_uint8 * max(1, len(erasures)))(*erasures)
        result = self.library.WordResult()
        self.library.dnd_word_decode_cut(n, parity, int(cut), source, positions, len(erasures),
                                         ctypes.byref(result))
        corrected = list(word)
        if result.accept:
            for index in range(result.fix_count):
                corrected[result.fix_pos[index]] ^= result.fix_value[index]
        return result, corrected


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


# Selection rules written apart from the model

def weighted_count(suspects, limit, parity):
    return suspects if suspects <= limit else min(limit, parity - 2)


def rule_row_erasures(ranks, cutoff, row_limit, parity, policy):
    candidates = sorted((rank, col) for col, rank in enumerate(ranks) if rank <= cutoff)
    if policy == "FLAGS":
        return [col for _, col in candidates] if len(candidates) <= parity else []
    if policy == "WEIGHTED":
        return [col for _, col in candidates[:weighted_count(len(candidates), row_limit, parity)]]
    return []


def rule_cut(suspects, limit, policy):
    return policy == "WEIGHTED" and suspects > limit


def rule_failed_order(failed):
    def key(row):
        lost, score = failed[row]
        return (0, row) if lost else (1, -score, row)
    return sorted(failed, key=key)


def rule_col_erasures(failed, col_limit, parity, policy):
    order = rule_failed_order(failed)
    if policy == "FAILED":
        return sorted(order) if len(order) <= parity else []
    if policy == "WEIGHTED":
        return order[:weighted_count(len(order), col_limit, parity)]
    return []


def compare_decodes(model, tally, rs, n, parity, codeword, word, erased, cut, case, classes):
    result, ours = model.decode(n, parity, word, erased, cut)
    theirs = reedsolo_decode(rs, word, erased)

    # Refuse a cut word whose reedsolo correction uses the two parity symbols kept for detection
    capacity = parity - 2 if cut else parity
    if theirs is not None and 2 * sum(1 for p in range(n) if theirs[p] != word[p] and p not in erased) + \
            len(erased) > capacity:
        theirs = None
        if cut:
            classes["cut, refused past the margin"] = classes.get("cut, refused past the margin", 0) + 1
    parity = capacity

    errors = sum(1 for p in range(n) if word[p] != codeword[p] and p not in erased)
    if 2 * errors + len(erased) <= parity:
        classes["within capacity"] = classes.get("within capacity", 0) + 1
        tally.check(result.accept == 1 and ours == codeword and theirs == codeword and
                    result.errors == errors and result.erasures == len(erased),
                    f"{case}: e={errors} f={len(erased)} not corrected alike")
        return
    if result.accept:
        moved = sum(1 for p in range(n) if ours[p] != word[p] and p not in erased)
        tally.check(2 * moved + len(erased) <= parity and ours == theirs,
                    f"{case}: model accepted a word that reedsolo does not give")
        kind = "past capacity, same miscorrection" if ours != codeword else "past capacity, corrected"
    else:
        tally.check(theirs is None or
                    2 * sum(1 for p in range(n) if theirs[p] != word[p] and p not in erased) + len(erased) > parity,
                    f"{case}: model missed a word inside the radius")
        kind = "past capacity, both fail" if theirs is None else "past capacity, reedsolo only past 2e+f"
    classes[kind] = classes.get(kind, 0) + 1


def row_ranks(rng, n, cutoff, suspects):
    # Suspects at or below the cutoff, every other byte above it, with reliable bytes most common
    ranks = [8 if cutoff >= 8 or rng.random() < 0.7 else rng.randrange(cutoff + 1, 9) for _ in range(n)]
    chosen = rng.sample(range(n), suspects)
    for col in chosen:
        ranks[col] = rng.randrange(min(cutoff, 8) + 1)
    return ranks, chosen


def check_weighted_rows(model, codec, tally, rng, count, classes):
    n, parity = model.geometry.cols, model.geometry.row_parity
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    policy = model.library.policy
    directed = [(11, 10, 3), (11, 10, 0), (10, 10, 2), (11, 9, 2), (12, 8, 1), (5, 0, 2), (0, 0, 0),
                (14, 10, 3), (9, 10, 8), (3, 10, 8), (40, 10, 3)]
    for trial in range(count):
        if trial < len(directed) * 8:
            suspects, limit, cutoff = directed[trial % len(directed)]
        else:
            cutoff = rng.choice((0, 1, 2, 3, 4, 8))
            limit = rng.choice((0, 1, 5, 8, 9, 10, 10, 10))
            suspects = rng.randrange(17)
        name = "WEIGHTED" if trial % 4 else "FLAGS"
        confidence = model.confidence(cutoff, limit, parity)
        codeword = codec.encode(n, [rng.randrange(256) for _ in range(n - parity)])
        ranks, chosen = row_ranks(rng, n, cutoff, suspects)

        row_list, erased, cut = model.row_erasures(ranks, confidence, policy[name])
        expected = rule_row_erasures(ranks, cutoff, limit, parity, name)
        suspects = sum(1 for rank in ranks if rank <= cutoff)
        case = f"row {name} cutoff {cutoff} k={limit} candidates {row_list.candidates}"
        tally.check(erased == expected, f"{case}: model erased {erased}, rule gives {expected}")
        tally.check(bool(cut) == rule_cut(suspects, limit, name),
                    f"{case}: model cut {cut}, rule gives {rule_cut(suspects, limit, name)}")

        # Errors on most suspects and now and then on a byte outside them
        word = list(codeword)
        for col in chosen:
            if rng.random() < 0.75:
                word[col] ^= rng.randrange(1, 256)
        others = [col for col in range(n) if col not in chosen]
        for col in rng.sample(others, rng.choice((0, 0, 1, 2))):
            word[col] ^= rng.randrange(1, 256)
        compare_decodes(model, tally, rs, n, parity, codeword, word, erased, rule_cut(suspects, limit, name), case,
                        classes)


def failed_rows(rng, rows, count):
    scores = [rng.randrange(0, 1457) if rng.random() < 0.6 else rng.choice((40, 41, 300)) for _ in range(count)]
    return {row: (int(rng.random() < 0.15), score) for row, score in zip(rng.sample(range(rows), count), scores)}


def check_weighted_cols(model, codec, tally, rng, count, classes):
    n, parity = model.geometry.rows, model.geometry.col_parity
    rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
    policy = model.library.policy
    directed = [(17, 16), (16, 16), (16, 15), (17, 15), (15, 15), (20, 0), (5, 0), (24, 16), (14, 14), (15, 14),
                (17, 1), (30, 16)]
    for trial in range(count):
        if trial < len(directed) * 8:
            rows_failed, limit = directed[trial % len(directed)]
        else:
            rows_failed = rng.randrange(31)
            limit = rng.choice((0, 1, 8, 14, 15, 16, 16, 16))
        name = "WEIGHTED" if trial % 4 else "FAILED"
        confidence = model.confidence(0, model.geometry.row_parity, limit)
        failed = failed_rows(rng, n, rows_failed)

        failed_list, erased, cut = model.col_erasures(failed, confidence, policy[name])
        order = rule_failed_order(failed)
        held = min(len(order), parity)
        case = f"column {name} F={limit} failed rows {rows_failed}"
        tally.check(failed_list.count == rows_failed and failed_list.held == held and
                    list(failed_list.row[:held]) == order[:held],
                    f"{case}: ranked list {list(failed_list.row[:held])}, rule gives {order[:held]}")
        expected = rule_col_erasures(failed, limit, parity, name)
        tally.check(sorted(erased) == sorted(expected) and (name == "FAILED" or erased == expected),
                    f"{case}: model erased {erased}, rule gives {expected}")
        tally.check(bool(cut) == rule_cut(rows_failed, limit, name),
                    f"{case}: model cut {cut}, rule gives {rule_cut(rows_failed, limit, name)}")

        # Most failed rows hold an error in this column, and now and then a row that did not fail
        codeword = codec.encode(n, [rng.randrange(256) for _ in range(n - parity)])
        word = list(codeword)
        for row in failed:
            if rng.random() < 0.6:
                word[row] ^= rng.randrange(1, 256)
        others = [row for row in range(n) if row not in failed]
        for row in rng.sample(others, rng.choice((0, 0, 0, 1))):
            word[row] ^= rng.randrange(1, 256)
        compare_decodes(model, tally, rs, n, parity, codeword, word, erased, rule_cut(rows_failed, limit, name),
                        case, classes)


def check_traced_words(model, codec, tally, path):
    # Words past capacity that an uncut list let through, and that the cut rule refuses
    try:
        lines = [line.split() for line in path.read_text().splitlines() if line and not line.startswith("#")]
    except OSError as error:
        tally.check(False, f"traced words: {error}")
        return
    tally.check(len(lines) > 0, f"traced words: none in {path.name}")
    for label, length, parity, cut, word, erased, decode, sent in lines:
        n, parity, cut = int(length), int(parity), int(cut)
        word, decode, sent = (list(bytes.fromhex(text)) for text in (word, decode, sent))
        erasures = [] if erased == "-" else [int(p) for p in erased.split(",")]
        rs = reedsolo.RSCodec(parity, nsize=n, fcr=0, prim=0x11D, generator=2)
        held = 2 * sum(1 for p in range(n) if word[p] != sent[p] and p not in erasures) + len(erasures)
        passed = tally.check(len(word) == n and not any(codec.syndromes(n, parity, sent)) and held > parity,
                             f"{label}: not a word past capacity against a codeword as sent")

        result, ours = model.decode(n, parity, word, erasures, cut)
        theirs = reedsolo_decode(rs, word, erasures)
        passed &= tally.check(result.accept == 1 and ours == decode and theirs == decode and decode != sent,
                              f"{label}: model or reedsolo no longer gives the traced miscorrection")

        result, ours = model.decode(n, parity, word, erasures, 1)
        passed &= tally.check(result.accept == 0 and ours == word,
                              f"{label}: accepted although its list is marked cut")
        if passed:
            print(f"  {label}: f={len(erasures)} held 2e+f={held}, same miscorrection as reedsolo, refused when cut",
                  flush=True)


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

        model = Model(load_model(folder), (208, 182, 10, 16, 8))
        for label, check in (("rows", check_weighted_rows), ("columns", check_weighted_cols)):
            print(f"weighted {label}: {args.words} words with the erasures the model chooses", flush=True)
            rng = random.Random(args.seed * 1000 + 7 + len(label))
            classes = {}
            check(model, codec, tally, rng, args.words, classes)
            for kind in sorted(classes):
                print(f"  {kind:40s}{classes[kind]:6d}", flush=True)

        cases = ROOT / "dv" / "tests" / "cases" / "weighted_miscorrections.txt"
        print("traced words of the weighted comparison", flush=True)
        check_traced_words(model, codec, tally, cases)

    print(f"{tally.passed} passed, {tally.failed} failed", flush=True)
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Traced words decoded again in reedsolo

import argparse
import sys

import reedsolo


def decode(word, parity, erasures):
    rs = reedsolo.RSCodec(parity, nsize=len(word), fcr=0, prim=0x11D, generator=2)
    try:
        _, full, _ = rs.decode(bytearray(word), erase_pos=list(erasures))
        return list(full)
    except reedsolo.ReedSolomonError:
        return None


def weight(word, other, erasures):
    return sum(1 for p in range(len(word)) if word[p] != other[p] and p not in erasures)


def main():
    parser = argparse.ArgumentParser(description="Decode the words of a weighted-comparison trace in reedsolo.")
    parser.add_argument("trace", help="output of weighted_comparison SEED trace")
    args = parser.parse_args()

    tally = {}
    differ = 0
    heading = ""
    with open(args.trace) as lines:
        for line in lines:
            if line.startswith("trace: ") and not line.startswith("trace:  "):
                heading = line[7:].split(":")[0]
            if not line.startswith("word "):
                continue
            _, length, parity, cut, word, erased, ours, sent = line.split()
            parity, cut = int(parity), int(cut)
            word, ours, sent = (list(bytes.fromhex(text)) for text in (word, ours, sent))
            erasures = [] if erased == "-" else [int(p) for p in erased.split(",")]
            assert len(word) == int(length)

            # Compare reedsolo's word with the model's, and size both against the word as sent
            theirs = decode(word, parity, erasures)
            held = 2 * weight(word, sent, erasures) + len(erasures)
            moved = 2 * weight(word, ours, erasures) + len(erasures)
            if theirs is None:
                verdict = "reedsolo fails"
            elif theirs == ours:
                verdict = "reedsolo gives the same word"
            else:
                verdict = "reedsolo gives another word"
            if theirs != ours:
                differ += 1
            key = (verdict, f"f={len(erasures)}", f"2e+f={moved}", f"cut {cut}")
            tally[key] = tally.get(key, 0) + 1
            print(f"{heading}: f={len(erasures)} cut={cut} held 2e+f={held} accepted 2e+f={moved} {verdict}",
                  flush=True)

    print("\nwords by outcome:")
    for key in sorted(tally):
        print(f"  {tally[key]:5d}  " + ", ".join(key))
    print(f"{sum(tally.values())} words, {differ} where reedsolo differs from the model")
    return 1 if differ else 0


if __name__ == "__main__":
    sys.exit(main())
